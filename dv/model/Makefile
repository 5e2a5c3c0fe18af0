# Protocol and pipeline models

ROOT := $(abspath ../..)
BUILD ?= build
OUT := $(abspath $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD)))/model
RUN := OUT=$(OUT) ./run.sh

PROTOCOL := ume_protocol.m stuck
PIPELINE := ume_pipeline.m stuttering

# Configurations, each at the smallest size where its requests collide
TREE := ENTRIES=3 OPS=3
TREE_MERGE := SLOTS=3 ENTRIES=2 OPS=3
TREE_LONG := ENTRIES=2 OPS=4 W_LATE=false
OVERFLOW := TREE=false LINES=2 LEVELS=1 MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 ENTRIES=3 \
  WRONG_KEY=true OVERFLOW_RACES=true COPY_RACES=true
REENC := $(OVERFLOW) PAGES=2 CTR_LINES=2 OPS=3
REENC_LONG := $(OVERFLOW) PAGES=1 CTR_LINES=1 OPS=4
ORDER := TREE=false PAGES=1 LINES=1 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=3 MAJOR_MAX=1 COPY_RACES=true
CHAIN := TREE=false PAGES=3 LINES=1 LEVELS=1 CTR_LINES=3 ENTRIES=5 OPS=5 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=1 SCENARIO=1
ERRORS := TREE=false PAGES=1 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 OVERFLOW_RACES=true DN_ERRORS=2 PARTIAL=true
ERRORS_LONG := $(ERRORS) OPS=4 W_LATE=false
HELD := TREE=false PAGES=2 LINES=2 LEVELS=1 CTR_LINES=2 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=2 FRESH_LINE0=true HOLD_W=true \
  OVERFLOW_RACES=true COPY_RACES=true
INIT := TREE=false PAGES=1 LINES=2 LEVELS=1 CTR_LINES=1 ENTRIES=3 OPS=3 \
  MINOR_MAX=1 INIT_MINOR=1 MAJOR_MAX=3 HOLD_W=true INIT=true

.PHONY: all rules variants long

all: rules variants

# The rules the specification keeps
rules:
	@$(RUN) tree $(PROTOCOL) pass $(TREE)
	@$(RUN) tree_merge $(PROTOCOL) pass $(TREE_MERGE)
	@$(RUN) reenc $(PROTOCOL) pass $(REENC)
	@$(RUN) reenc_long $(PROTOCOL) pass $(REENC_LONG)
	@$(RUN) order $(PROTOCOL) pass $(ORDER)
	@$(RUN) overflow_chain $(PROTOCOL) pass $(CHAIN)
	@$(RUN) line_errors $(PROTOCOL) pass $(ERRORS)
	@$(RUN) held_write $(PROTOCOL) pass $(HELD)
	@$(RUN) init_held_write $(PROTOCOL) pass $(INIT)
	@$(RUN) pipeline $(PIPELINE) pass
	@$(RUN) pipeline_init $(PIPELINE) pass INIT=true REQUESTS=5

# Earlier rules, each of which must still fail where its case says
variants:
	@$(RUN) tree_no_snoop $(PROTOCOL) "false mismatch on a counter block" \
	  $(TREE) SNOOP_EXPECTED=false
	@$(RUN) tree_refetch_early $(PROTOCOL) "false mismatch on a counter block" \
	  $(TREE) FETCH_AFTER_PARENT=0
	@$(RUN) tree_node_refetch_early $(PROTOCOL) "false mismatch on a tree node" \
	  $(TREE) FETCH_AFTER_PARENT=1
	@$(RUN) tree_install_early $(PROTOCOL) "data returned without a verified chain" \
	  $(TREE) INSTALL_TOP_DOWN=false
	@$(RUN) reenc_busy_at_alloc $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=0
	@$(RUN) reenc_busy_retry $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=1 INC_AFTER_W=false
	@$(RUN) reenc_busy_hold $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) BUSY_RULE=2 INC_AFTER_W=false
	@$(RUN) reenc_owed_any $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) OWED_ORDER=false INC_AFTER_W=false
	@$(RUN) reenc_no_discard $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) DISCARD_AT_DONE=false
	@$(RUN) reenc_inc_before_key $(PROTOCOL) "false mismatch on a data tag" \
	  $(REENC) KEY_BEFORE_INC=false
	@$(RUN) order_late_copy $(PROTOCOL) "false mismatch on a data tag" \
	  $(ORDER) COPY_AT_ALLOC=false INC_AFTER_W=false
	@$(RUN) overflow_chain_plan $(PROTOCOL) deadlock \
	  $(CHAIN) BUSY_RULE=1 WAIT_VERIFIED=false
	@$(RUN) line_errors_skip $(PROTOCOL) "false mismatch on a data tag" \
	  $(ERRORS) RETRY_LINE_READS=false
	@$(RUN) partial_errors_skip $(PROTOCOL) "false mismatch on a data tag" \
	  $(ERRORS) RETRY_LINE_READS=false ENGINE_ERRORS=false
	@$(RUN) held_write_at_alloc $(PROTOCOL) deadlock \
	  $(HELD) INC_AFTER_W=false
	@$(RUN) held_write_gives_up $(PROTOCOL) "false mismatch in re-encryption" \
	  $(HELD) INC_AFTER_W=false KEEP_COPY=0
	@$(RUN) held_write_gives_up_restored $(PROTOCOL) deadlock \
	  $(HELD) INC_AFTER_W=false KEEP_COPY=1
	@$(RUN) held_write_queue_head $(PROTOCOL) deadlock \
	  $(HELD) CHAIN_RULE=0 MASTER_LINE=false
	@$(RUN) held_write_no_chain $(PROTOCOL) "false mismatch on a data tag" \
	  $(ORDER) CHAIN_RULE=1
	@$(RUN) held_write_reenc_older $(PROTOCOL) "false mismatch in re-encryption" \
	  $(HELD) REENC_WAITS_ALL=false
	@$(RUN) init_held_write_served $(PROTOCOL) \
	  'invariant "cached counter blocks are current" failed' \
	  $(INIT) INIT_REFUSE=false
	@$(RUN) pipeline_no_forward $(PIPELINE) "miss joins a free MSHR" FORWARD=false
	@$(RUN) pipeline_snoop_settled $(PIPELINE) "false mismatch on a counter block" \
	  SNOOP_IN_FLIGHT=false
	@$(RUN) pipeline_init_served $(PIPELINE) "dropped block installed again" \
	  INIT=true REQUESTS=5 INIT_REFUSE=false

# Larger runs, with W beats sent with their AWs
long:
	@$(RUN) tree_long $(PROTOCOL) pass $(TREE_LONG)
	@$(RUN) line_errors_long $(PROTOCOL) pass $(ERRORS_LONG)
