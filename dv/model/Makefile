# Protocol and pipeline models

ROOT := $(abspath ../..)
BUILD ?= build
OUT := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD)))/model
RUN := OUT=$(OUT) ./run.sh

PROTOCOL := ume_protocol.m stuck
PIPELINE := ume_pipeline.m stuttering

# Configurations, each at the smallest size where its requests collide
TREE := PAGES=3 FIRST_PAGES_ONLY=true ENTRIES=3 OPS=3
TREE_MERGE := PAGES=3 FIRST_PAGES_ONLY=true SLOTS=3 ENTRIES=2 OPS=3
TREE_LONG := PAGES=3 FIRST_PAGES_ONLY=true ENTRIES=2 OPS=4 W_LATE=false
OVERFLOW := TREE=false LINES=2 LEVELS=1 MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 ENTRIES=3 \
  WRONG_KEY=true OVERFLOW_RACES=true COPY_RACES=true
REENC := $(OVERFLOW) PAGES=2 CTR_LINES=1 OPS=3
REENC_LONG := $(OVERFLOW) PAGES=1 CTR_LINES=1 OPS=4
ORDER := TREE=false PAGES=1 LINES=1 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=3 MAJOR_MAX=1 COPY_RACES=true
CHAIN := TREE=false PAGES=3 LINES=1 LEVELS=1 CTR_LINES=2 ENTRIES=5 OPS=5 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=1 SCENARIO=1
ERRORS := TREE=false PAGES=1 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 OVERFLOW_RACES=true DN_ERRORS=2 PARTIAL=true
ERRORS_LONG := $(ERRORS) OPS=4 W_LATE=false
HELD := TREE=false PAGES=2 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 FRESH_LINE0=true HOLD_W=true \
  OVERFLOW_RACES=true COPY_RACES=true
INIT := TREE=false PAGES=1 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=3 HOLD_W=true INIT=true
FORMAT := TREE=false PAGES=2 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  EXT=1 MINOR_MAX=2 MAJOR_MAX=2 UNEVEN_START=true FORMAT_RACES=true OVERFLOW_RACES=true
EDGE := TREE=false PAGES=2 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=2 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=3 INIT=true CACHED_START=false EDGE_RACES=true \
  DN_ERRORS=1 ENGINE_ERRORS=false
FIRST := TREE=false PAGES=3 LINES=1 LEVELS=1 CTR_LINES=2 ENTRIES=2 OPS=2 \
  MINOR_MAX=1 MAJOR_MAX=2 INIT=true INIT_WHOLE=true FIRST_INIT=true CACHED_START=false

# Downstream channels with two read slots each, one of them kept for metadata
CHANNELS_ANY := PAGES=3 FIRST_PAGES_ONLY=true ENTRIES=2 OPS=3 CHANNELS=2 MAP=2 \
  CREDITS=2 RESERVED=1 CHANNEL_RACES=true HOLD_RACES=true
EVICT := PAGES=3 FIRST_PAGES_ONLY=true ENTRIES=2 OPS=4 SCENARIO=2 CREDITS=2 RESERVED=1 \
  BACKGROUND=2 HOLD_BUSY=true CHANNEL_RACES=true
EVICT_APART := $(EVICT) CHANNELS=2 MAP=0
EVICT_TOGETHER := $(EVICT) CHANNELS=2 MAP=1

.PHONY: all rules variants long

all: rules variants

# The rules the specification keeps
RULES := tree tree_merge reenc reenc_long order \
  overflow_chain line_errors held_write init_held_write compressed \
  init_edge init_first channels channels_evict channels_evict_together \
  channels_evict_one pipeline pipeline_split pipeline_split_stall \
  pipeline_init pipeline_init_edge
rules: $(RULES)

tree:
	@$(RUN) tree $(PROTOCOL) pass $(TREE)

tree_merge:
	@$(RUN) tree_merge $(PROTOCOL) pass $(TREE_MERGE)

reenc:
	@$(RUN) reenc $(PROTOCOL) pass $(REENC)

reenc_long:
	@$(RUN) reenc_long $(PROTOCOL) pass $(REENC_LONG)

order:
	@$(RUN) order $(PROTOCOL) pass $(ORDER)

overflow_chain:
	@$(RUN) overflow_chain $(PROTOCOL) pass $(CHAIN)

line_errors:
	@$(RUN) line_errors $(PROTOCOL) pass $(ERRORS)

held_write:
	@$(RUN) held_write $(PROTOCOL) pass $(HELD)

init_held_write:
	@$(RUN) init_held_write $(PROTOCOL) pass $(INIT)

compressed:
	@$(RUN) compressed $(PROTOCOL) pass $(FORMAT)

init_edge:
	@$(RUN) init_edge $(PROTOCOL) pass $(EDGE)

init_first:
	@$(RUN) init_first $(PROTOCOL) pass $(FIRST)

channels:
	@$(RUN) channels $(PROTOCOL) pass $(CHANNELS_ANY)

channels_evict:
	@$(RUN) channels_evict $(PROTOCOL) pass $(EVICT_APART)

channels_evict_together:
	@$(RUN) channels_evict_together $(PROTOCOL) pass $(EVICT_TOGETHER)

channels_evict_one:
	@$(RUN) channels_evict_one $(PROTOCOL) pass $(EVICT)

pipeline:
	@$(RUN) pipeline $(PIPELINE) pass

pipeline_split:
	@$(RUN) pipeline_split $(PIPELINE) pass SPLIT=true

pipeline_split_stall:
	@$(RUN) pipeline_split_stall $(PIPELINE) pass SPLIT=true BYPASS=false STALL=true

pipeline_init:
	@$(RUN) pipeline_init $(PIPELINE) pass INIT=true REQUESTS=4

pipeline_init_edge:
	@$(RUN) pipeline_init_edge $(PIPELINE) pass INIT=true INIT_EDGE=true REQUESTS=4 SPLIT=true

# Earlier rules, each of which must still fail where its case says
VARIANTS := tree_no_snoop tree_refetch_early tree_node_refetch_early tree_install_early reenc_busy_at_alloc \
  reenc_busy_retry reenc_busy_hold reenc_owed_any reenc_no_discard reenc_inc_before_key \
  order_late_copy overflow_chain_plan line_errors_skip partial_errors_skip held_write_at_alloc \
  held_write_gives_up held_write_gives_up_restored held_write_queue_head held_write_no_chain held_write_reenc_older \
  init_held_write_served compressed_owned_ext compressed_line_copy init_edge_dropped init_first_odd_edge \
  channels_shared_reserve channels_no_reserve channels_one_no_reserve \
  pipeline_no_forward pipeline_split_no_bypass pipeline_split_free_early pipeline_split_blind pipeline_split_page_bypass pipeline_snoop_settled pipeline_init_served
variants: $(VARIANTS)

tree_no_snoop:
	@$(RUN) tree_no_snoop $(PROTOCOL) "false mismatch on a counter line" \
	  $(TREE) SNOOP_EXPECTED=false

tree_refetch_early:
	@$(RUN) tree_refetch_early $(PROTOCOL) "false mismatch on a counter line" \
	  $(TREE) FETCH_AFTER_PARENT=0

tree_node_refetch_early:
	@$(RUN) tree_node_refetch_early $(PROTOCOL) "false mismatch on a tree node" \
	  $(TREE) FETCH_AFTER_PARENT=1

tree_install_early:
	@$(RUN) tree_install_early $(PROTOCOL) "data returned without a verified chain" \
	  $(TREE) INSTALL_TOP_DOWN=false

reenc_busy_at_alloc:
	@$(RUN) reenc_busy_at_alloc $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=0

reenc_busy_retry:
	@$(RUN) reenc_busy_retry $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=1 INC_AFTER_W=false

reenc_busy_hold:
	@$(RUN) reenc_busy_hold $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=2 INC_AFTER_W=false

reenc_owed_any:
	@$(RUN) reenc_owed_any $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) OWED_ORDER=false INC_AFTER_W=false

reenc_no_discard:
	@$(RUN) reenc_no_discard $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) DISCARD_AT_DONE=false

reenc_inc_before_key:
	@$(RUN) reenc_inc_before_key $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) KEY_BEFORE_INC=false

order_late_copy:
	@$(RUN) order_late_copy $(PROTOCOL) "false mismatch on a data tag" \
	  $(ORDER) COPY_AT_ALLOC=false INC_AFTER_W=false

overflow_chain_plan:
	@$(RUN) overflow_chain_plan $(PROTOCOL) deadlock \
	  $(CHAIN) BUSY_RULE=1 WAIT_VERIFIED=false

line_errors_skip:
	@$(RUN) line_errors_skip $(PROTOCOL) "false mismatch on a data tag" \
	  $(ERRORS) RETRY_LINE_READS=false

partial_errors_skip:
	@$(RUN) partial_errors_skip $(PROTOCOL) "false mismatch on a data tag" \
	  $(ERRORS) RETRY_LINE_READS=false ENGINE_ERRORS=false

held_write_at_alloc:
	@$(RUN) held_write_at_alloc $(PROTOCOL) deadlock \
	  $(HELD) INC_AFTER_W=false

held_write_gives_up:
	@$(RUN) held_write_gives_up $(PROTOCOL) "false mismatch in re-encryption" \
	  $(HELD) INC_AFTER_W=false KEEP_COPY=0

held_write_gives_up_restored:
	@$(RUN) held_write_gives_up_restored $(PROTOCOL) deadlock \
	  $(HELD) INC_AFTER_W=false KEEP_COPY=1

held_write_queue_head:
	@$(RUN) held_write_queue_head $(PROTOCOL) deadlock \
	  $(HELD) CHAIN_RULE=0 MASTER_LINE=false

held_write_no_chain:
	@$(RUN) held_write_no_chain $(PROTOCOL) "false mismatch on a data tag" \
	  $(ORDER) CHAIN_RULE=1

held_write_reenc_older:
	@$(RUN) held_write_reenc_older $(PROTOCOL) "false mismatch in re-encryption" \
	  $(HELD) REENC_WAITS_ALL=false

init_held_write_served:
	@$(RUN) init_held_write_served $(PROTOCOL) \
	  'invariant "cached counter lines are current" failed' \
	  $(INIT) INIT_REFUSE=false

compressed_owned_ext:
	@$(RUN) compressed_owned_ext $(PROTOCOL) "page overflows with a free extension entry" \
	  $(FORMAT) EXT=2 EXT_SHARED=false

compressed_line_copy:
	@$(RUN) compressed_line_copy $(PROTOCOL) "key and IV used twice" \
	  $(FORMAT) LINE_IN_PLACE=false

init_edge_dropped:
	@$(RUN) init_edge_dropped $(PROTOCOL) \
	  'invariant "every line decrypts to its latest value at rest" failed' \
	  $(EDGE) EDGE_RETRY=false

init_first_odd_edge:
	@$(RUN) init_first_odd_edge $(PROTOCOL) "false mismatch on a counter line" \
	  $(FIRST) EDGE_IN_WINDOW=false

channels_shared_reserve:
	@$(RUN) channels_shared_reserve $(PROTOCOL) deadlock \
	  $(EVICT_APART) RESERVE_PER_CHANNEL=false

channels_no_reserve:
	@$(RUN) channels_no_reserve $(PROTOCOL) deadlock \
	  $(EVICT_APART) RESERVED=0

channels_one_no_reserve:
	@$(RUN) channels_one_no_reserve $(PROTOCOL) deadlock \
	  $(EVICT) RESERVED=0

pipeline_no_forward:
	@$(RUN) pipeline_no_forward $(PIPELINE) "miss joins a free MSHR" FORWARD=false

pipeline_split_no_bypass:
	@$(RUN) pipeline_split_no_bypass $(PIPELINE) "stale counter returned" \
	  SPLIT=true BYPASS=false

pipeline_split_free_early:
	@$(RUN) pipeline_split_free_early $(PIPELINE) "miss joins a free MSHR" \
	  SPLIT=true KEEP_FOR_JOIN=false

pipeline_split_blind:
	@$(RUN) pipeline_split_blind $(PIPELINE) \
	  'invariant "a dirty line has one owner" failed' \
	  SPLIT=true AHEAD=false

pipeline_split_page_bypass:
	@$(RUN) pipeline_split_page_bypass $(PIPELINE) "increment of the other page lost" \
	  SPLIT=true BYPASS_LINE=false

pipeline_snoop_settled:
	@$(RUN) pipeline_snoop_settled $(PIPELINE) "false mismatch on a counter line" \
	  SNOOP_IN_FLIGHT=false

pipeline_init_served:
	@$(RUN) pipeline_init_served $(PIPELINE) "dropped line installed again" \
	  INIT=true REQUESTS=4 INIT_REFUSE=false

# Larger runs, with W beats sent with their AWs
LONG := tree_long line_errors_long
long: $(LONG)

tree_long:
	@$(RUN) tree_long $(PROTOCOL) pass $(TREE_LONG)

line_errors_long:
	@$(RUN) line_errors_long $(PROTOCOL) pass $(ERRORS_LONG)


.PHONY: $(RULES) $(VARIANTS) $(LONG)
