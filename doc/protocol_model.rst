Protocol models
===============

The counter cache, the walker, the tracker's counter copies, the
re-encryption engine and the initialization engine share one protocol.
Counter lines, tree nodes and data lines move between DRAM, two caches,
write-back buffers and walk slots, and every accepted line must match the
counter and tree state that wrote it. A counter line holds the entries of two
pages and their shared extension, so the two pages of a line meet in one
cached item, one MSHR, one DRAM line, one tree leaf and one write-back. Two
Murphi models check this protocol.

- ``dv/model/ume_protocol.m`` is a message model. Every unit is a set of
  rules that fire in any order, and a message that arrives in a state that
  does not expect it is an error. It holds the counter line bit for bit at a
  small size: two page entries of major, base and written bits, and a shared
  extension whose entries each name a page and a line and hold the high part
  of its delta. It can also send its reads over two downstream channels with
  read slots of their own (see Two downstream channels).
- ``dv/model/ume_pipeline.m`` is a cycle model of the counter cache pipeline
  with its MSHR table, waiter lists, write-back entry and the walker's
  expected-MAC store. Every stage moves in one rule per clock cycle. It models
  the execute stage as built in one stage, and as a stage of its own with a
  bypass or a stall.

Each model carries switches that select the rules of the plan before the
review, so that you can see each faulty rule fail on its own case.

Running the models
------------------

``make model`` builds every configuration with rumur, compiles the verifier
with ``cc -O2 -mcx16``, runs it and stops at the first configuration that
fails. A configuration fails on any error, counterexample, unreached cover
point or run past five minutes. Every configuration is a target of
``dv/model/Makefile``, so you can run one alone (``make -C dv/model
compressed``) or several at once (``make -C dv/model -j3 -k``).
``make -C dv/model long`` runs two larger configurations. The generated files
and logs go to ``$(BUILD)/model`` (``build/model`` by default). Rumur comes
from the Debian package ``rumur``, and ``make model`` is not part of CI.

The configurations in the first table must pass. They run with four threads
unless ``THREADS`` sets another count. The figures below come from one run of
``make model -j2 -k THREADS=1`` from a clean build folder, two configurations
at a time, on an eight-core machine shared with other jobs at a load average
of about 15 to 20. Each line it prints gives the states, the rules fired and
the time of the search alone. All 21 configurations of the first table
passed, and all 35 of the second table failed with their expected messages.
The whole run took 39 minutes, about half of it compiling (30 to 60 s for
each verifier). Every state count of the earlier configurations is the same
as before the channels were added. With one thread ``pipeline_split`` came
within 11 s of the limit, so run it with two threads on a loaded machine.
``make -C dv/model long`` was not run for these figures.

.. list-table:: Configurations that must pass
   :header-rows: 1

   * - Run
     - Size
     - States
     - Rules fired
     - Time
   * - ``tree``
     - 3 pages in 2 counter lines under one level-1 node, requests to the
       first page of each line, 2 node levels in DRAM, 1-line counter and
       node caches, 2 walk slots, 3 entries, 3 requests
     - 3,807,189
     - 19,789,710
     - 160 s
   * - ``tree_merge``
     - as ``tree`` with 3 walk slots, 2 entries and 3 requests, so that two
       verify walks merge on one node
     - 1,807,509
     - 8,292,706
     - 78 s
   * - ``reenc``
     - 2 pages of 2 lines in one counter line, counters that overflow on the
       first write, wrong key IDs, 3 entries, 3 requests
     - 1,555,432
     - 5,216,933
     - 60 s
   * - ``reenc_long``
     - as ``reenc`` with 1 page and 4 requests
     - 2,976,995
     - 10,971,987
     - 99 s
   * - ``order``
     - 1 line, 3 entries, 3 requests
     - 2,860
     - 8,415
     - 0 s
   * - ``overflow_chain``
     - 3 pages of 1 line in 2 counter lines, counters that overflow on the
       first write, one read ID, a fixed order of 5 requests
     - 62,707
     - 260,582
     - 4 s
   * - ``line_errors``
     - 1 page of 2 lines, partial writes, 2 read errors, 1 retry, 3 requests
     - 916,586
     - 3,012,303
     - 30 s
   * - ``held_write``
     - 2 pages of 2 lines in one counter line, line 0 at minor 0 and line 1
       at the last minor, 3 entries, 3 requests, the master holding W beats
       for later reads
     - 602,352
     - 1,997,413
     - 23 s
   * - ``init_held_write``
     - 1 page of 2 lines that overflow on the first write, its counter line's
       second page outside the window, one initialization command, 3 entries,
       3 requests, W beats held as in ``held_write``
     - 421,091
     - 1,636,050
     - 13 s
   * - ``compressed``
     - 2 pages of 2 lines in one counter line, 1 extension entry, minors up
       to 2, page 0 at minors 2 and 0 (line 0 holds the entry) and page 1 at
       1 and 0, so that a rebase and both overflow causes are one write away,
       3 entries, 3 requests
     - 559,866
     - 1,880,321
     - 21 s
   * - ``init_edge``
     - 2 pages of 2 lines in one counter line that is not cached, counters
       that overflow on the first write, an initialization command over one
       page (an edge page), 1 downstream error on the edge fetch, 1 retry, 2
       entries, 3 requests
     - 4,099,240
     - 15,490,397
     - 146 s
   * - ``init_first``
     - a window of 3 pages of 1 line, no counter line cached or ever written,
       the first command over the whole window, then 2 requests, 2 entries
     - 6,567
     - 17,914
     - 0 s
   * - ``channels``
     - as ``tree`` with 2 entries and 3 requests, two channels of 2 read
       slots with 1 kept for metadata, map 2
     - 1,229,653
     - 5,505,786
     - 49 s
   * - ``channels_evict``
     - as ``channels`` with map 0, a fixed order of 4 requests, 2 data reads
       of other lines, and data reads of the level-1 node's channel held
       while an eviction is in progress
     - 1,369,153
     - 6,066,551
     - 57 s
   * - ``channels_evict_together``
     - as ``channels_evict`` with map 1
     - 1,366,577
     - 6,047,443
     - 58 s
   * - ``channels_evict_one``
     - as ``channels_evict`` with one channel of 2 read slots
     - 1,365,057
     - 6,036,863
     - 59 s
   * - ``pipeline``
     - 3 pages in 2 counter lines, 1-line cache, one execute stage, 5
       requests
     - 996,065
     - 19,667,876
     - 114 s
   * - ``pipeline_split``
     - as ``pipeline`` with a split execute stage and the bypass
     - 2,546,781
     - 48,854,996
     - 289 s
   * - ``pipeline_split_stall``
     - as ``pipeline`` with a split execute stage and the stall
     - 1,866,387
     - 35,867,420
     - 199 s
   * - ``pipeline_init``
     - as ``pipeline`` with 4 requests and an initialization command over
       counter line 0
     - 487,174
     - 9,844,090
     - 56 s
   * - ``pipeline_init_edge``
     - as ``pipeline_split`` with 4 requests and an initialization command
       over page 1, an edge page
     - 1,875,592
     - 38,248,226
     - 229 s
   * - ``tree_long`` (``long``)
     - as ``tree`` with 2 entries and 4 requests, W beats with their AWs
     - not run
     - not run
     - not run
   * - ``line_errors_long`` (``long``)
     - as ``line_errors`` with 4 requests, W beats with their AWs
     - not run
     - not run
     - not run

The configurations in the second table select an earlier rule and must fail
with the stated message. They run single-threaded, so that the search is
breadth first and reports the same shortest trace every time, and the log of
each run in ``$(BUILD)/model`` holds it. Rules of the busy answer and of the
counter copy that the per-line chain already covers are shown with the
increment taken at allocation (``INC_AFTER_W`` false), the design in which
they were found. ``held_write_at_alloc`` shows the hang of the design before
the chain with a read of another line of the held write's page. The same hang
across pages needs a third overflowing page, because the second overflow's
own beats wait behind the held ones, and is left to
``top_other_page_overtakes``.

.. list-table:: Earlier rules that must fail
   :header-rows: 1

   * - Run
     - Rule it selects
     - Message
     - Test
   * - ``tree_no_snoop``
     - no overwrite of a waiting expected MAC (DR-01)
     - false mismatch on a counter line
     - ``update_overwrites_sampled_expected_mac``
   * - ``tree_refetch_early``
     - a fetch waits only for the write-back (second review, case 1)
     - false mismatch on a counter line
     - ``ctr_refetch_races_update_walk``
   * - ``tree_node_refetch_early``
     - as above, for nodes only
     - false mismatch on a tree node
     - ``node_refetch_races_update_walk``
   * - ``tree_install_early``
     - a node is installed when its own check passes (case 2)
     - data returned without a verified chain
     - ``replayed_node_installed_early``
   * - ``reenc_busy_at_alloc``
     - the busy page is checked at allocation (DR-03)
     - false mismatch on a data tag
     - ``overflow_read_behind_increment``
   * - ``reenc_busy_retry``
     - busy answer and retry when re-encryption ends (case 3), increment at
       allocation
     - false mismatch on a data tag
     - ``overflow_retry_behind_younger_write``
   * - ``reenc_busy_hold``
     - busy answer, younger requests to the page held in the tracker while
       an older one waits to retry, retries first, increment at allocation
     - false mismatch on a data tag
     - ``overflow_retry_behind_younger_write``
   * - ``reenc_owed_any``
     - busy answer and owed retries recorded as built, but after
       re-encryption any request to the page is served, not only the oldest
       owed retry, increment at allocation
     - false mismatch on a data tag
     - ``overflow_retry_behind_younger_write``
   * - ``reenc_no_discard``
     - no refetch when re-encryption ends (case 5)
     - false mismatch on a data tag
     - ``overflow_end_under_fetched_line``
   * - ``reenc_inc_before_key``
     - increment before the key ID compare (DR-05)
     - false mismatch on a data tag
     - ``wrong_key_write_keeps_counter``
   * - ``order_late_copy``
     - a read asks for its counter when it may fetch (DR-06), increment at
       allocation
     - false mismatch on a data tag
     - ``read_copy_behind_writes``
   * - ``overflow_chain_plan``
     - busy retry, and the engine waits for responses (case 4)
     - deadlock
     - ``overflow_chain_same_id``
   * - ``line_errors_skip``
     - the engine skips a line whose read failed (case 6)
     - false mismatch on a data tag
     - ``reenc_read_error_retried``, ``reenc_read_error_fatal``
   * - ``partial_errors_skip``
     - a partial write gives up when its old-line read fails (case 6)
     - false mismatch on a data tag
     - ``partial_write_read_error_retried``
   * - ``held_write_at_alloc``
     - a write takes its increment at allocation, and re-encryption waits
       for its data
     - deadlock
     - ``top_other_page_overtakes``
   * - ``held_write_gives_up``
     - a write without data gives up its copy when its page overflows
       (DR-29)
     - false mismatch in re-encryption
     - ``top_held_w_reenc_minor10``
   * - ``held_write_gives_up_restored``
     - as above, with the line's old minor given back to the engine (DR-30)
     - deadlock
     - ``top_held_w_read_then_reenc``
   * - ``held_write_queue_head``
     - counter requests leave in allocation order, and a request waits at
       the head of the queue, with the master holding beats for a read of
       another page (DR-31)
     - deadlock
     - ``top_held_w_line_chain``
   * - ``held_write_no_chain``
     - the requests of a line leave in any order (DR-31)
     - false mismatch on a data tag
     - ``top_held_w_line_chain``
   * - ``held_write_reenc_older``
     - re-encryption waits only for entries older than the overflowing write
       (DR-32)
     - false mismatch in re-encryption
     - ``top_held_w_young_read_copy``
   * - ``init_held_write_served``
     - the command neither waits for nor refuses a write without data (DR-33)
     - invariant "cached counter lines are current" failed
     - ``top_held_w_init_refuse``
   * - ``compressed_owned_ext``
     - a dense extension owned by one page, with two entries (DR-21)
     - page overflows with a free extension entry
     - ``top_ctr_ext_shared_pages``
   * - ``compressed_line_copy``
     - the overflow hands the whole counter line to the engine, which
       writes it back when the page is done
     - key and IV used twice
     - ``top_ctr_other_page_during_reenc``
   * - ``init_edge_dropped``
     - a failed edge fetch is dropped like a plain fill, and the stream goes
       on (DR-23)
     - invariant "every line decrypts to its latest value at rest" failed
     - ``top_init_edge_fetch_retried``
   * - ``init_first_odd_edge``
     - a page whose line-mate lies outside the window is an edge page (DR-20)
     - false mismatch on a counter line
     - ``top_init_odd_window_cold``
   * - ``pipeline_no_forward``
     - no forwarding into the compare stage
     - miss joins a free MSHR
     - ``ctr_waiters_drain_back_to_back``
   * - ``pipeline_split_no_bypass``
     - a split execute stage with neither bypass nor stall (DR-22)
     - stale counter returned
     - ``ctr_exec_back_to_back_same_line``
   * - ``pipeline_split_free_early``
     - a split execute stage whose MSHR is freed by its last waiter while a
       request that joined it is still in the execute stage
     - miss joins a free MSHR
     - ``ctr_split_join_behind_last_waiter``
   * - ``pipeline_split_blind``
     - a split execute stage whose compare does not see the fill or the miss
       in the execute stage
     - invariant "a dirty line has one owner" failed
     - ``ctr_split_two_misses_one_line``, ``ctr_split_hit_behind_fill``
   * - ``pipeline_split_page_bypass``
     - a split execute stage whose bypass matches the page, not the counter
       line
     - increment of the other page lost
     - ``ctr_exec_back_to_back_same_line``
   * - ``pipeline_snoop_settled``
     - the snoop misses an expected MAC still in flight
     - false mismatch on a counter line
     - ``ctr_update_meets_expected_in_flight``
   * - ``pipeline_init_served``
     - the counter cache serves a request to a line that an initialization
       command has dropped (DR-33)
     - dropped line installed again
     - ``top_held_w_init_refuse``
   * - ``channels_shared_reserve``
     - the reserved read slots are counted over both channels together
     - deadlock
     - ``top_ch_evict_parent_busy``
   * - ``channels_no_reserve``
     - no read slot is kept for metadata, two channels
     - deadlock
     - ``top_ch_evict_parent_busy_no_credits``
   * - ``channels_one_no_reserve``
     - no read slot is kept for metadata, one channel
     - deadlock
     - ``top_ch_evict_parent_busy_one``

The requirements' case of a dirty counter eviction racing a walk to its
parent has no earlier rule to fail without read slots. The ``tree`` runs
reach it (a cover point), and ``dirty_eviction_races_parent_walk`` tests it.
With read slots the last three variants fail on it (see Two downstream
channels).

Message model
-------------

The message model holds the following parts, at the sizes set by each
configuration.

- Tracker entries. A read keeps its expected value, its counter copy, its
  fetched line and tag, and its ID. A write keeps its value, its old and new
  counters and its key ID, and can be partial. Entries are ranked by
  allocation age. An entry sends its counter request from its own entry when
  its turn in its line's chain has come, and a write also needs its W beats.
- The master's W beats. The beats of a write arrive in a step of their own,
  in AW order, at any time after allocation. When a read is allocated, the
  master may hold the oldest unsent beats until that read returns, if the
  specification's rule for masters allows it. The read must not be to a line
  of a write whose beats are still to come, nor behind such a read on its ID.
  With ``MASTER_LINE`` false only reads of another page may be waited for,
  which was the rule before the chain.
- The counter channel, one FIFO in the order that the tracker sends.
- The counter cache. Its lines hold a counter line, a dirty bit and its
  version. One MSHR per counter line keeps the waiters of both pages in
  arrival order. The busy page is a register beside the lines, and the owed
  retries are kept per page.
- The counter line. Page 2g is page entry 0 of line g and page 2g+1 entry 1.
  Each entry has a major, a base and one written bit per line, and the
  ``EXT`` extension entries each hold a page, a line and a high delta. The
  increment, the rebase and both overflow causes follow the specification's
  counter updates step for step, with ``MINOR_MAX`` in place of 127 and
  ``EXT`` in place of 14. In a window with an odd page count the second entry
  of the last line stays zero.
- The walker. Verify walks hold the fetched counter line, the expected MAC
  and a flag that the parent is verified. Node fetches are shared by every
  walk that needs the node, which is how walks merge. Update walks carry the
  new MAC of their child up one level per step, with one hashing step
  between levels. The last walk slot is kept for update walks.
- The node cache, with nothing pinned.
- The write-back buffer for counter lines and nodes, and the queue of update
  walks that wait for a slot.
- The re-encryption engine, one line at a time. It takes the page's old
  major and old minors at the overflow and never writes the counter line.
- An initialization command over one page or over the whole window, in
  configurations without the tree. It refuses the region's writes whose W
  beats are not all in, waits for the other entries of the region and for
  re-encryption, raises the high-water mark, and drops the region's cached
  counter lines without writing them back. An edge page is then rewritten in
  the counter cache, which fetches its line first if it is not cached,
  opening the line's MSHR, with a downstream error and a retry on that fetch.
  Last it writes every line of the region and every counter line inside the
  region under the new major. Without the tree a counter line that is not
  cached is fetched straight from DRAM, and a line that DRAM holds behind the
  engine fails the check the tree would make.
- DRAM, which answers every request in any order and can fail a read.
- The downstream channels, read slots and request ports, in the
  configurations that set ``CHANNELS`` or ``CREDITS`` (see Two downstream
  channels).

Values are abstracted as follows.

- A data line holds the number of the write that produced it and the counter
  it was encrypted under. A tag holds the same three fields, and a tag check
  passes when line, tag and the entry's counter copy agree.
- A MAC is a version number. Every change to a counter line or node raises
  its version, a parent entry holds the version its MAC was computed over,
  and a check passes when the fetched version equals the expected one.
- The MAC cache always hits, so a tag is read from and written to one store.

.. list-table:: Checks of the message model
   :header-rows: 1

   * - Property
     - How it is checked
   * - No false mismatch
     - Any failed data tag, counter line, node or re-encryption check is an
       error, because the models contain no attacker.
   * - No stale acceptance
     - A read must return the value of the last write to its line allocated
       before it. A counter line or node must equal the latest version the
       engine wrote when it is installed.
   * - Counter format
     - Every increment raises the written line's minor by exactly one and
       changes no other minor of either page, so a rebase keeps every minor.
       An overflow by the entries-full cause is an error while any extension
       entry is free.
   * - No data without a verified chain
     - Every cached counter line and node carries a ghost bit that is set
       only when its check used a parent that was itself verified. A read may
       only return data whose counter copy came from such a line.
   * - Per-line order and no lost line
     - When the model is at rest, every line decrypts under its current
       counter to its latest value, and the tree authenticates every counter
       line and node that is not cached.
   * - No (key, IV) pair used twice
     - Every encryption marks its (line, major, minor). A second use is an
       error.
   * - Exclusive ownership of a dirty line
     - A counter line or node is never cached twice, and never cached while
       its write-back is pending.
   * - No deadlock
     - A state with no enabled rule is an error unless the model is at rest
       or locked. Beats that the master holds for a read are sent only once
       that read has returned, so a cycle of waits through them is a
       deadlock. In the eviction configurations DRAM holds data reads while
       an eviction is in progress, so an eviction that waits for a data read
       is a deadlock.
   * - Races reached
     - Cover points mark each race of the review and the requirements' case
       of a dirty counter eviction racing a walk to its parent, and in the
       new configurations a rebase, each overflow cause, a write of the other
       page of a line under re-encryption, an edge rewrite after a fetch, an
       edge fetch error and an edge rewrite while the other page is
       re-encrypted. The channel configurations add a dirty eviction while
       data reads fill their share of the parent's channel, an update walk's
       node fetch taking a reserved slot, and in ``channels`` a node fetch of
       an update walk waiting behind data reads and a master holding a fetch
       for a free channel behind one for a full channel. A cover point that
       is never hit fails the run.

Pipeline model
--------------

The pipeline model clocks the counter cache as three stages, or four with a
split execute stage (``SPLIT``).

.. list-table:: Counter cache stages in the model
   :header-rows: 1

   * - Stage
     - One execute stage
     - Split execute stage
   * - S1
     - Issue (a fill first, then a drained waiter, then a new request) and
       read of the tag and data RAM
     - as one stage
   * - S2
     - Tag compare, minor add, rebase and overflow, MSHR lookup
     - Tag compare and MSHR lookup
   * - S3
     - RAM write, response, MSHR allocation or join, fill install with
       eviction
     - Minor add, rebase and overflow, with the bypass from S4
   * - S4
     -
     - as S3 of one stage

The model has three pages in two counter lines (a window with an odd page
count) and a one-line cache. A line's value is the count of each of its
pages, which stands for that page's entry and its extension entries. An
increment adds one to its page's count and writes the whole line, so an
operation that starts from a stale line loses the other operation's count,
whichever page it was for. The format itself is checked in the message
model. With the bypass (``BYPASS``), an operation entering S4 takes the line
from the operation that leaves S4 in the same cycle when both are on the
same counter line. The compare stage then also sees the operation in S3 as
it will leave it: a fill there evicts the compared line, so a hit on it
becomes a miss, and a miss of the same line there opens the MSHR, so the
compared request joins it (``AHEAD``). An MSHR whose last waiter retires
stays open while a request that decided to join it is still in S3
(``KEEP_FOR_JOIN``). With the stall (``STALL``), S2 holds for one cycle while
S3 holds an operation of its counter line or a fill, so that every compare
sees the same state as in one execute stage.

A miss allocates an MSHR, which reads the expected MAC from the parent in one
cycle (it is in flight for that cycle) and fetches the line once no
write-back or update walk of that line is pending. A dirty victim takes the
write-back entry and starts an update walk that writes the parent entry
later. DRAM answers, write-backs and update writes happen in any cycle. The
model checks that every increment returns a new value, that every read
returns the latest count, that no operation loses the other page's count,
that answers leave in arrival order per counter line, that no line has two
MSHRs, that no check fails, and that it never stalls for good.

With ``INIT`` set, an initialization command over counter line 0 (pages 0
and 1) drops the line once nothing of those pages is in the channel, the
pipeline, the MSHRs, the write-back entry or the walker, and later writes
the line's new value to DRAM. In between, the compare stage refuses every
request to the region, and the model checks that no fill installs the
dropped line again. With ``INIT_EDGE`` also set, the command covers page 1
alone, an edge page. It keeps the line, refuses requests to page 1, and
sends one edge request for page 1 down the pipeline, which changes page 1's
count like an increment while page 0 goes on being served.

Two downstream channels
-----------------------

With ``CHANNELS`` set to 2 the message model sends every read to the channel
of its line: a tracker line read, a re-encryption read, a counter line fetch
and a node fetch. A read takes one of its channel's ``CREDITS`` read slots
and gives it back when DRAM answers. Data reads may hold at most
``CREDITS`` - ``RESERVED`` slots of a channel, so the other ``RESERVED``
slots stay free for metadata. Each channel answers its own reads in any
order, and the two channels are independent. Writes and write-backs take no
slot. With one channel and ``CREDITS`` set, the same slots apply to the
release's single port.

Masters send in request order. The walker's node fetches and the counter
cache's line fetches each wait in a request port of their own, and only the
oldest may take a slot. A fetch whose channel has no free slot therefore
holds every later fetch of its master, whatever their channel. The tracker
sends the oldest line read of each channel, so a full channel never holds a
read bound for the other one.

The channel of each line is set by ``MAP``. The configurations send requests
to pages 0 and 2, in counter lines 0 and 1, so the table lists those lines.

.. list-table:: Channel of each line
   :header-rows: 1

   * - Map
     - Counter line 0
     - Counter line 1
     - Level-1 node (their parent)
     - Level-2 node
     - Data, page 0
     - Data, page 2
   * - 0 (apart)
     - 0
     - 0
     - 1
     - 0
     - 1
     - 0
   * - 1 (together)
     - 1
     - 1
     - 1
     - 0
     - 1
     - 0
   * - 2 (mixed)
     - 0
     - 1
     - 1
     - 0
     - 1
     - 0

The one-channel model already lets DRAM answer every read and write in any
order, so two channels add no order of answers that the model did not have.
Slots and request ports only remove choices. Every safety check of the
earlier runs therefore carries over, and the channel runs are kept small and
check progress.

DRAM in the model answers every read sooner or later, so a wait for a slot
alone can never be a deadlock. To check the eviction argument, the eviction
configurations hold every data read on the level-1 node's channel in DRAM
while an update walk is queued or running (``HOLD_BUSY``), and two data reads
of other lines (``BACKGROUND``) can take slots on that channel at any time.
Their four requests write page 2, page 0 and page 2 again and then read
page 0, in counter lines 1, 0, 1 and 0, so every miss after the first evicts
a dirty counter line and its update walk needs the level-1 node. An eviction that waits for
a data read's answer then shows as a deadlock. With real DRAM it is a wait as
long as the data reads take, which traffic to other lines can keep up without
end.

Every channel configuration passes with a slot kept for metadata on each
channel. The three earlier rules fail as follows. Counted over both channels
(``channels_shared_reserve``), the rule lets data reads take both slots of
channel 1 while channel 0 holds none, because three data reads of four slots
are allowed.

#. Write page 2, then page 0. Counter line 0 is fetched first, with both
   nodes, and the write of page 0 lands, so counter line 0 is cached dirty.
#. The miss of page 2 evicts counter line 0, and the write of page 2 lands,
   so counter line 1 is cached dirty. Write page 2 again, which waits behind
   the first write of its line.
#. Read page 0. The update walk of counter line 0 writes the level-1 node,
   fetches the level-2 node over channel 0 and finishes. Installing the
   level-2 node evicts the dirty level-1 node. Counter line 0 is fetched
   again once its write-back has been acknowledged, and its install evicts
   counter line 1.
#. The update walk of counter line 1 needs the level-1 node. Its fetch enters
   the walker's port once the node's write-back has been acknowledged.
#. Two data reads of other lines take both slots of channel 1. DRAM holds
   them while the eviction is in progress, and the node fetch never gets a
   slot.

Without a reserved slot (``channels_no_reserve``) the same steps fail in two
channels. In one channel (``channels_one_no_reserve``) the first eviction
already fails, because its update walk waits for the level-2 node behind the
two data reads. The register's ``META_CREDITS`` of 0 acts as 1 for this
reason. In the run of the first table, ``channels_shared_reserve`` and
``channels_no_reserve`` each found their deadlock after 763,839 states and
3,457,414 rules fired in 33 s, and ``channels_one_no_reserve`` after 83,703
states and 315,443 rules fired in 4 s. The decision taken is rule 22 below, and ``top_ch_evict_parent_busy``
turns the cases into tests.

Rules confirmed
---------------

The specification keeps the following rules. The models pass with all of
them, and a model fails as listed above when the rule of a marked case is
dropped. Rules 1, 2, 10 (for a settled expected MAC), 12, 14 and 22 are the
plan's own. The others are new or sharpen a rule of the plan. Rules 7 and 8
come from counterexamples of the pipeline model while it was built, a
request that overtook the waiters of its line and a fill that evicted a
line whose waiters were still draining.

#. A write sends its increment from its own entry once its W beats are in
   and every older entry of its line has been answered. A read sends its
   request once every older write of its line has been answered. A busy
   answer is no answer. Requests of other lines and pages pass a waiting
   entry, and each entry keeps its copy for its whole life. A read takes its
   copy even while an older write to its line is still in flight (DR-06,
   DR-31).
#. The counter cache compares the key ID before it increments, so a refused
   write changes nothing (DR-05).
#. The counter cache owns the busy state of a page under re-encryption. It
   answers busy to a request for that page and records it in the page's
   owed list, in the order of first busy answers. Once re-encryption ends it
   serves only the oldest owed retry of the page and answers every other
   request to the page busy, which puts that request at the end of the list
   (DR-03, case 3). A request that finds the line's MSHR still draining
   joins the MSHR and is answered busy in its turn, so the owed list keeps
   arrival order. Busy is per page, and the other page of the line is
   served and written throughout.
#. When re-encryption of a page ends, every entry on that page without a
   counter copy drops its fetched or in-flight line and tag and fetches them
   again. The tracker must apply this before it accepts the next counter
   response for that page (case 5).
#. The re-encryption engine waits for every entry of the page that holds a
   copy with the old major, whatever its age, and a younger write waits for
   older entries of its line. Either waits only until that entry has verified
   its line (a read) or had its line write acknowledged (a write), never
   until its response has been returned (case 4, DR-32). A request still on
   its way to the counter cache is not waited for, because it is answered
   busy.
#. A read error on a line whose counter has already moved (a re-encryption
   read, or the old-line read or MAC fill of a partial write) is retried up
   to the retry count. After that the engine logs a downstream-fatal error
   with the line's address and locks (case 6).
#. A request whose counter line has an MSHR joins that MSHR even when the
   line is already installed, so that waiters keep arrival order. The MSHR
   stays allocated until its last waiter has left the pipeline.
#. A fill never evicts a line whose MSHR still has waiters to answer.
#. A fetch of a counter line or node waits until its write-back has been
   acknowledged and until no update walk, queued or running, still carries
   the item's MAC to its parent (case 1, both levels).
#. An update walk that writes entry c of node N, or an on-chip entry,
   overwrites the expected MAC of every walk or node fetch still waiting to
   check a child against (N, c). This includes an expected MAC whose read
   from the node cache is still in flight (DR-01).
#. A node is installed in the node cache, and a counter line is accepted,
   only after its parent has been verified. Fetches and checks still run in
   parallel, and installs follow from the top down (case 2).
#. Two update walks that reach one node write it in the order they started.
   A later walk writes a node only after every older one has written it.
#. The compare stage of the counter cache decides hit, data and MSHR join on
   the line as the operations ahead of it leave it. It takes the result of
   the operation in the write stage, and of the operation that left it one
   cycle before, when their counter line matches.
#. An overflow waits at the increment while the engine works on another
   page. With rules 1, 3 and 5 this cannot deadlock, even while the master
   holds W beats.
#. When an initialization command starts, every write of its region whose W
   beats are not all in is refused, and the command waits only for the other
   entries of the region. An increment after the command's drop would
   install the region's old counter line again (DR-33).
#. The extension is shared by both pages of a line, and an entries-full
   overflow happens only when every entry is taken (DR-21).
#. An overflow changes the overflowing page's entry and the extension
   entries that name it, in place in the cached line. The engine holds only
   the old major and minors, so the other page's increments during
   re-encryption stay in the line (``compressed_line_copy``).
#. With a split execute stage, the next operation on the same counter line,
   for either page, takes the line from the operation ahead of it or waits
   for it (DR-22). A bypass keyed by the page loses the other page's
   increment. The bypass alone is not enough: the compare stage must also
   see a fill in the execute stage, which evicts the line it compares, and a
   miss of its line there, which opens the MSHR it must join, and the MSHR
   must stay open for a request that has decided to join it. The stall
   instead holds the compare stage behind every operation of its line and
   every fill in the execute stage.
#. An edge page is one whose counter line holds another page inside the
   window and outside the region. A line whose other page lies outside the
   window is written whole, so the first command after a cold reset never
   fetches a line (DR-20).
#. The counter cache rewrites an edge page's entry, frees its extension
   entries and marks the line dirty before the command writes any data line
   of the page. A downstream error on the edge fetch is retried, and a fetch
   that still fails locks the engine (DR-23).
#. Every downstream read holds a read slot of its own channel until it is
   answered. The walker and the counter cache send their requests in order,
   so a request that waits for a slot holds the later ones of its master,
   whatever their channel. The tracker picks the oldest read of each channel
   on its own. A fetch enters its master's port only once its write-back has
   been acknowledged and no update walk still carries its MAC (rule 9). This
   cannot deadlock, because every slot is held by a read that DRAM answers,
   and no answer waits for a request (``channels``).
#. Each channel's arbiter keeps ``META_CREDITS`` read slots that data reads
   may not take, counted on that channel alone, and a value of 0 acts as 1.
   An update walk then waits only for metadata reads on its node's channel,
   never for a data read, whether the counter line and its parent share a
   channel or not (``channels_evict``, ``channels_evict_together``,
   ``channels_evict_one``). A reserve counted over both channels lets data
   reads fill the channel of the node (``channels_shared_reserve``), and no
   reserve lets them fill any channel (``channels_no_reserve``,
   ``channels_one_no_reserve``).

Decisions
---------

The plan left the following open, and the models settle them as stated.

- With a plain busy answer and a retry, a younger request that is already
  in the counter channel reaches the counter cache after re-encryption ends
  but before the older retry. Holding younger requests in the tracker and
  sending retries first does not help, because that request has already
  left (``reenc_busy_hold``). The model first parked such a request in the
  line's waiter list (``BUSY_RULE`` 3), so that the tracker never saw the
  busy status. The built counter cache keeps the busy answer instead and
  records the owed retries of each page, and the model now checks that rule
  (``BUSY_RULE`` 4, the default). An entry that is answered busy waits in
  its own entry, and the tracker sends the retries of a page in any order
  once re-encryption has ended, so the counter cache alone puts them in order.
  Before the chain, counter requests of a page left in allocation order and
  the tracker held requests of a page under re-encryption in hold lanes
  (``INC_AFTER_W`` false, with ``HOLD_PER_PAGE``). The earlier rules of the
  busy answer (``reenc_busy_retry``, ``reenc_busy_hold``, ``reenc_owed_any``)
  are shown in that order, because the chain alone already keeps a younger
  request of a line behind an older one.
- The model sends requests from their entries as soon as the chain allows,
  including to a page under re-encryption, where they are answered busy. The
  built tracker may keep them back until re-encryption ends, which the model
  covers as a delay.
- The master holds W beats for one later read at a time, chosen when that
  read is allocated, and only the oldest unsent beats, since AXI sends beats
  in AW order.
- The command refuses the writes of its region that wait for W beats in the
  step in which it starts. The tracker takes this step in the second cycle
  of ``INIT_BUSY`` and takes the snapshot of the entries it waits for in the
  same cycle. The model of the command with neither the refusal nor the wait
  (``INIT_REFUSE`` false) shows why both are needed.
- The specification gives two rules for a request that meets a page under
  re-encryption while the line's MSHR is still draining: the busy answer
  and the MSHR join. The model joins the MSHR, as the drain has priority over
  new requests in the pipeline, and answers busy as the waiter drains. The
  waiters of the other page in the same MSHR are served in their turn.
- A verify walk starts at the miss. The walker fetches the ancestors while
  the counter cache fetches the line.
- A node fetch takes its expected MAC from its parent as soon as the parent
  is cached or has arrived, even before the parent is verified. Rule 11 keeps
  this safe.
- The data RAM returns old data when it is read and written in one cycle, so
  the compare stage needs the result of the operation that left the write
  stage one cycle before.
- A lock ends the run of a model, because after a lock the engine issues no
  protected or metadata write.
- The edge request takes the line's MSHR when the line is neither cached nor
  has an MSHR, and otherwise waits until the open MSHR has drained. Requests
  of the other page that arrive during the edge fetch join that MSHR, and the
  model lets them be answered before or after the rewrite.
- A failed edge fetch is retried up to the retry count, as an update walk's
  fetch is, and the command waits for the rewrite throughout. The other
  page's requests that wait on the fetch wait for the retry too.
- The command waits for any re-encryption to end, as the specification's
  first step says, but not for the MSHR of an edge line, which the edge
  request joins.
- The split execute stage takes the whole line from the operation that
  leaves the write stage. The bypass design also forwards the fill and miss
  decisions of the execute stage to the compare stage, and the stall design
  holds on the whole counter line and on fills. The choice between them is
  left to timing.
- The tree configurations send requests only to the first page of each
  counter line, because the tree sees counter lines and not pages. The two
  pages of a line meet in every configuration without the tree.
- A fetch waits for its write-back and for update walks before it enters its
  master's port (rule 21). If it waited at the head of the port instead,
  and the port let reads pass writes, the fetch would hold its own
  write-back. The model keeps write-backs out of the ports, so it does not
  show this case.
- The arbiters in the model grant any request that finds a slot. The
  weighted share only decides which of several such requests goes first,
  and the model already tries every order.

What the models leave out
-------------------------

The following are outside the models, and the tests must cover them.

- The front end, burst splitting, write IDs and AXI response order. Read IDs
  are kept only to order read responses. Requests are allocated in
  acceptance order whenever an entry is free, and requests that wait in the
  front end for an entry are not modelled, so the model cannot show the
  command waiting for an AW that waits there.
- MAC cache misses and evictions, key loads and reloads, the Q-channel flush
  and both resets. A key reload and a quiesce may wait for held W beats, and
  the specification allows that, but neither is modelled.
- Initialization with the tree, over a region of more than one page that is
  not the whole window, or more than once in a run. ``init_held_write`` with
  two pages ran past five minutes, so it runs with one page of two lines.
  The master then waits only for reads of the other line. The edge
  configuration has no held W beats. Regions with two edge pages need four
  pages and are not modelled.
- Attacks. The chain property stands in for replay and splicing, and the
  directed test for case 2 mounts the replay.
- Downstream errors on ordinary reads, fills and writes, and write retries.
  Only the edge fetch, re-encryption reads and partial-write reads fail.
- More than one node per level, more than one line in the tree
  configurations' caches, more than two lines per page, more than three
  pages, more than two extension entries and minors above 2. Each further
  entry or request multiplies the states by four to fourteen. The overflow
  case with three pages runs with a fixed request order, because with free
  requests it runs past five minutes (14 million states and growing).
- Pages of one counter line in the tree configurations (see Decisions).
- The victim rule that keeps a line under re-encryption in the cache. No
  configuration has both the tree, which evicts lines, and overflows.
- AES and GHASH resources and arbitration. A MAC computation is one step.
- The counter cache's spare record. The model has an owed list for every
  page, and its configurations have at most three pages.
- The re-encryption engine's waiting place. An overflow waits at the
  increment whenever the engine is busy, and stops the counter channel.
- Four lines in flight in the re-encryption engine (the model has one).
- Livelock. A cycle of states that never reaches rest is not reported.
- An increment with a wrong key ID at an overflow in the variant that
  increments before the compare.
- In the pipeline model, the bits of the format. A rebase or an overflow is
  one step of the execute stage like a plain minor add.
- For two channels, the channel function itself. Each line is given a
  channel by the map, which any address function can produce.
- Write slots and write-data order. Writes and write-backs take no slot and
  never wait in a master's port behind a read.
- The merge of answers, with at most one answer per master and cycle and the
  channels taking turns. It is a matter of cycles, and every answer is taken.
- MAC line fills, which the model does not make, and initialization's
  writes. Re-encryption reads take slots, but no channel configuration has an
  overflow, and a line read that is dropped in flight gives its slot back at
  once.
- A counter cache port with two fetches in it. Two walk slots leave one for
  verify walks, so the hold is reached at the walker's port only.
- More than 2 read slots per channel. The built ports have many more, so the
  data reads that the engine can have in flight may never fill a port's data
  share (see ``top_ch_evict_parent_busy``).
- Starvation. A fetch that waits while other metadata reads keep taking the
  reserved slots is a livelock, which the model does not report. With real
  DRAM, a reserve counted over both channels also fails only in this way,
  because the data reads are answered in the end.
- The straps, their capture at cold reset, the clock gate of channel 1 and
  the resets (DR-26, DR-27).

Directed tests
--------------

Each counterexample becomes one top-level test below. A test stays in the
suite from the start and is listed as a known issue until the units it needs
have landed.

The steps of the tests up to ``ctr_update_meets_expected_in_flight`` were
written for release 1.0's layout of one counter block per page, and the
addresses, sets and eviction steps of the common setup below are that
layout's. With compressed counters, the ten scenarios of
``dv/gen/gen_top_cases.py`` whose steps depend on that layout take page 2P
wherever a step names page P, in a window twice as large, which keeps every
counter-line, node and cache-set relation of the steps. The
tests of held write data and of compressed counters further below are
written for their own layout.

Common setup
~~~~~~~~~~~~

Every test starts with these steps.

#. Apply the cold reset.
#. Over APB, set the window base to 0x4000_0000 with 4096 pages and the
   metadata base to 0x2_0000_0000.
#. Load the tree key, then a data key into slot 1.
#. Initialize the whole window and wait until initialization is done and the
   tree is valid.

Unless a step says otherwise, every access is one 64-byte line (``AxLEN`` 1,
``AxSIZE`` 5, INCR) with all strobes set, key ID 1 and AXI ID 0, and the DRAM
model answers after 40 cycles. Unless its expected outcome says otherwise,
each test ends with the following checks.

- Every read returned OKAY with the data last written to its line before it
  was accepted, and every write returned OKAY.
- The error log is empty, the engine is not locked and no interrupt is
  pending.

The testbench also checks every line and tag that reaches DRAM against the
reference model, which catches a reused (key, IV) pair.

The addresses follow the layout of the specification.

.. list-table:: Addresses used by the tests
   :header-rows: 1

   * - Item
     - Address
   * - Page P of the window
     - 0x4000_0000 + P * 0x1000
   * - Counter block of page P
     - 0x2_8000_0000 + P * 0x40
   * - Level-1 node 1 (pages 8 to 15)
     - 0x2_9000_0040
   * - Level-2 node 0 (pages 0 to 63)
     - 0x2_9200_0000
   * - Level-3 node 0
     - 0x2_9400_0000

Eviction steps follow the index of the specification's metadata caches. The
counter cache set of page p is p mod 64, and the node cache set of node n of
level k is (n mod 32) XOR k. Reading line 0 of pages P + 64k for k = 1 to 8
then evicts the counter block of page P, and reading line 0 of the pages
256k + 8n for k = 1 to 8 evicts level-1 node n. Level-1 node 3 + 32k falls in
set 2, which is the set of level-2 node 0, so reading line 0 of pages
24 + 256k for k = 1 to 16 evicts level-2 node 0. Sixteen fills are used there
because the node cache replaces round robin, and sixteen fills into a set
clear every way however many were free. A test whose race depends on internal
timing sweeps the stated delay and must pass at every value.

``ctr_refetch_races_update_walk``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A counter block is evicted dirty, and a read refetches it while its update
walk still waits for the parent (case 1).

#. Write line 0 of page 8 (0x4000_8000) with pattern A.
#. Evict level-1 node 1 by reading line 0 of pages 9 + 256k, k = 1 to 8.
#. Make the DRAM model hold every read of level-1 node 1 for 300 cycles.
#. Evict the counter block of page 8 by reading line 0 of pages 8 + 64k,
   k = 1 to 8.
#. D cycles after the last read of step 4 is accepted, read line 0 of
   page 8. Sweep D from 0 to 100 in steps of 10.

Expected: the read returns A.

``node_refetch_races_update_walk``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A dirty level-1 node is evicted and refetched before its new MAC reaches its
parent (case 1, one level up).

#. Write line 0 of page 8 with pattern A.
#. Evict level-2 node 0 by reading line 0 of pages 24 + 256k, k = 1 to 16.
#. Make the DRAM model hold every read of level-2 node 0 for D cycles.
   Sweep D from 200 to 800 in steps of 100.
#. Evict the counter block of page 8 by reading line 0 of pages 8 + 64k,
   k = 1 to 8. Its update walk writes level-1 node 1 and waits for level-2
   node 0.
#. Evict level-1 node 1 by reading line 0 of pages 9 + 256k, k = 1 to 8.
#. Read line 0 of page 9, whose counter block is not cached, so that
   level-1 node 1 is fetched again.
#. Read line 0 of page 8.

Expected: step 6 returns zeros and step 7 returns A.

``update_overwrites_sampled_expected_mac``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read misses on a counter block whose write-back has been acknowledged, and
its verify walk takes the expected MAC from the cached parent before the
update walk writes the new one (DR-01).

#. Write line 0 of page 8 with pattern A. Level-1 node 1 is now cached.
#. Start a stream of reads of line 0 to 63 of page 7, repeated, at one line
   every two cycles with ID 5. These hit in every cache and keep the AES pool
   busy, which slows the update walk.
#. Evict the counter block of page 8 by reading line 0 of pages 8 + 64k,
   k = 1 to 8.
#. D cycles after the last read of step 3 is accepted, read line 0 of
   page 8. Sweep D from 0 to 60 in steps of 4.
#. Stop the stream and read line 0 of page 8 again.

Expected: both reads of page 8 return A, and every read of the stream
returns zeros.

``replayed_node_installed_early``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A replayed level-1 node passes against its replayed parent while the
grandparent is late, and a second read must not trust it (case 2). The test
uses a quiesce to flush and empty the caches.

#. Write line 0 of pages 8 and 9 with patterns A8 and A9.
#. Request a quiesce, wait for the grant and wake the block.
#. Snapshot in the DRAM model the counter blocks of pages 8 and 9, level-1
   node 1, level-2 node 0, the MAC lines of the two lines and the two data
   lines.
#. Write line 0 of pages 8 and 9 with patterns B8 and B9.
#. Request a quiesce, wait for the grant and wake the block.
#. Restore the snapshot of step 3.
#. Make the DRAM model hold every read of level-3 node 0 for 500 cycles.
#. Read line 0 of page 8 with ID 0, and 50 cycles later read line 0 of
   page 9 with ID 1.

Expected: both reads return SLVERR and neither returns A8 or A9 with OKAY.
The error log holds a tree MAC error at level 3 for 0x2_9200_0000, and the
engine is locked.

``dirty_eviction_races_parent_walk``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the requirements' case of a dirty counter block that is evicted
while a walk of a sibling page fetches their common parent.

#. Write line 0 of page 8 with pattern A.
#. Read line 0 of pages 8 + 64k, k = 1 to 7, which fills the counter set of
   page 8.
#. Evict level-1 node 1 by reading line 0 of pages 9 + 256k, k = 1 to 8.
#. Make the DRAM model hold every read of level-1 node 1 for 100 cycles.
#. In back-to-back cycles, read line 0 of page 520 (its fill evicts the block
   of page 8) and line 0 of page 9.
#. Read line 0 of page 8.

Expected: step 5 returns zeros for both lines and step 6 returns A.

``overflow_read_behind_increment``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of another line of a page is allocated while the write that overflows
the page is still on its way to the counter cache (DR-03).

#. Write line 1 of page 8 with pattern C.
#. Write line 0 of page 8 127 times, each with a new pattern, waiting for
   each B. Its minor is now 127.
#. In back-to-back cycles, write line 0 of page 8 with pattern A (the
   overflow) and read line 1 of page 8 with ID 1.
#. Read every line of page 8.

Expected: the read of step 3 returns C, step 4 returns A for line 0, C for
line 1 and zeros elsewhere.

``overflow_retry_behind_younger_write``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An older read of a page under re-encryption must get its counter before a
younger write to its line (case 3).

#. Write line 1 of page 8 with pattern C.
#. Write line 0 of page 8 127 times, waiting for each B.
#. Make the DRAM model hold every read of lines 2 to 63 of page 8 for 100
   cycles, which slows re-encryption.
#. In consecutive cycles: write line 0 of page 8 with pattern A (the
   overflow), read line 1 of page 8 with ID 1, and write line 1 of page 8
   with pattern D and ID 2.
#. Read line 1 of page 8.

Expected: the read of step 4 returns C, and step 5 returns D.

``overflow_chain_same_id``
~~~~~~~~~~~~~~~~~~~~~~~~~~

Three pages overflow in turn while two reads of one ID hold old and no
counters (case 4).

#. Write line 0 of pages 8, 9 and 10 127 times each, in rotation, waiting
   for each B.
#. Make the DRAM model hold every read of page 8 for 100 cycles.
#. In consecutive cycles: write line 0 of page 8 (overflow of page 8), read
   line 1 of page 8 with ID 3, read line 1 of page 9 with ID 3, write line 0
   of page 9 (overflow of page 9) and write line 0 of page 10 (overflow of
   page 10).
#. Read line 0 of pages 8, 9 and 10.

Expected: every transfer completes within 20,000 cycles, and both reads of
step 3 return zeros in order.

``overflow_end_under_fetched_line``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read fetches its line under the old counter, and its counter request is
answered only after re-encryption has rewritten that line (case 5).

#. Write line 40 of page 8 with pattern C.
#. Write line 0 of pages 8 and 9 127 times each, waiting for each B.
#. In consecutive cycles: write line 0 of page 8 (overflow, re-encryption of
   page 8 starts), write line 0 of page 9 (overflow, waits at the increment)
   and read line 40 of page 8.
#. Read line 40 of page 8 again.

Expected: both reads of line 40 return C.

``reenc_read_error_retried``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transient read error hits a line during re-encryption (case 6).

#. Write line 17 of page 8 with pattern C.
#. Write line 3 of page 8 127 times, waiting for each B.
#. Make the DRAM model answer the next read of line 17 of page 8 with
   SLVERR, once.
#. Write line 3 of page 8 (the overflow), and wait until re-encryption is
   done.
#. Read line 17 of page 8.

Expected: step 5 returns C.

``reenc_read_error_fatal``
~~~~~~~~~~~~~~~~~~~~~~~~~~

As ``reenc_read_error_retried``, but the DRAM model answers every read of
line 17 of page 8 with SLVERR from step 3 on.

Expected: the error log holds a downstream-fatal error for 0x4000_8440 and
the engine is locked. The read of step 5 returns SLVERR.

``partial_write_read_error_retried``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transient read error hits the old-line read of a partial write, whose
counter has already moved (case 6). This test needs read-modify-write.

#. Write line 5 of page 8 with pattern C.
#. Make the DRAM model answer the next read of line 5 of page 8 with SLVERR,
   once.
#. Write the low 32 bytes of line 5 of page 8 with pattern D (strobes of
   beat 1 clear).
#. Read line 5 of page 8.

Expected: the write returns OKAY and the read returns D in bytes 0 to 31 and
C in bytes 32 to 63. A second variant that fails every read of the line from
step 2 on must lock the engine with a downstream-fatal error for
0x4000_8140.

``wrong_key_write_keeps_counter``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write with the wrong key ID must not move the page's counter (DR-05).

#. Load a second data key into slot 2.
#. Write line 0 of page 8 with pattern A.
#. Write line 0 of page 8 with pattern B and key ID 2.
#. Read line 0 of page 8.

Expected: step 3 returns SLVERR and is counted as refused, and step 4
returns A. The error log is empty and the engine is not locked.

``read_copy_behind_writes``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read between two writes of its line takes its counter at allocation
(DR-06).

#. Make the DRAM model hold every write acknowledgment of line 0 of page 8
   for 200 cycles.
#. In consecutive cycles: write line 0 of page 8 with pattern A (ID 1), read
   line 0 of page 8 (ID 2) and write line 0 of page 8 with pattern B (ID 3).
#. Read line 0 of page 8.

Expected: the read of step 2 returns A, and step 3 returns B.

``ctr_waiters_drain_back_to_back``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Waiters on one counter block leave the MSHR in consecutive cycles, and each
must see the increment of the one before it. A request that arrives as the
MSHR drains must see the MSHR as the operation ahead leaves it (pipeline
forwarding).

#. Evict the counter block of page 8 by reading line 0 of pages 8 + 64k,
   k = 1 to 8.
#. In consecutive cycles: write line 0 of page 8 with pattern A, read line 0
   of page 8, write line 1 of page 8 with pattern B and write line 2 of
   page 8 with pattern C.
#. Read lines 0 to 2 of page 8.
#. Evict the counter block of page 8 again. Read line 4 of page 8, and D
   cycles later read line 5 of page 8, so that the second read reaches the
   counter cache as the MSHR of the first one drains. Sweep D from 0 to 80
   in steps of 2.

Expected: the read of step 2 returns A, step 3 returns A, B and C, and every
read of step 4 completes with zeros. Each write is encrypted under minor 1
of its own line.

``fill_evicts_draining_block``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill must not evict a block whose waiters are still being answered
(rule 8). The test runs eight rounds, on page P = 8(r + 1) in round r = 0
to 7, with a window of 584 pages.

#. Read line 0 of pages P + 1 and P + 513, which caches the level-1 nodes of
   pages P and P + 512, and of pages P + 64k, k = 1 to 7, which fills the
   counter set of page P with clean blocks.
#. Make the DRAM model hold every read of the counter block of page P for 200
   cycles and of page P + 512 for 200 - r cycles, so that in one of the rounds
   both fills arrive together.
#. In consecutive cycles, read lines 0 to 3 of page P with IDs 0 to 3 and
   line 0 of page P + 512 with ID 4.

Expected: every read completes with zeros, and the counter blocks are fetched
at least 88 times in all. The fill of page P + 512 meets the draining block of
page P only when the replacement policy can choose a block that was just
filled (for example a pseudo-LRU tree). Under the specified LRU the test
checks only that nothing hangs.

``ctr_update_meets_expected_in_flight``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An update walk writes a parent entry in the cycle in which a new miss on the
same block reads it as its expected MAC (pipeline snoop).

#. Write line 0 of page 8 with pattern A.
#. Evict the counter block of page 8 by reading line 0 of pages 8 + 64k,
   k = 1 to 8.
#. D cycles after the last read of step 2 is accepted, read line 0 of
   page 8. Sweep D from 0 to 40 in steps of 1.

Expected: the read returns A.

Held write data
~~~~~~~~~~~~~~~

The counterexamples of the held write data runs become the tests below. Each
holds the W beats of one write in the testbench master, and the cases are
given as the model found them. Page 8 is used, and every write of another ID
is sent with its data.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Test
     - Case
     - Expected
   * - ``top_held_w_reenc_minor10``
     - Line 0 is at minor 10 and line 5 at minor 127. An AW to line 0 is
       accepted with its W beats held, an AW to line 5 overflows the page,
       and a read of line 0 follows. Reads of the other lines of the page and
       of another page are sent while the beats are held.
     - Every read other than that of line 0 completes while the beats are
       held. After they are sent, line 0 reads back the held write's data,
       and no error is logged.
   * - ``top_held_w_read_then_reenc``
     - As above, with the read of line 0 accepted between the two AWs.
     - As above. The read of line 0 returns the held write's data.
   * - ``top_held_w_line_chain``
     - A read of a line is accepted after a write of that line whose beats
       are held, and reads of other pages and of other lines of the page
       follow. Then a write, a read, a write and a read of one line, with the
       first write's beats held, also on a line at minor 126 so that the
       second write overflows the page.
     - The reads of other lines and pages complete while the beats are held.
       Each read of the held line returns the data of the last write accepted
       before it.
   * - ``top_held_w_young_read_copy``
     - An AW overflows line 5 with its W beats held. Later reads of other
       lines of the page take their counters and are slowed in DRAM, and then
       the beats are sent.
     - Every read returns the data it was accepted after, and no error is
       logged. Re-encryption starts only after those reads have checked their
       lines.
   * - ``top_held_w_init_refuse``
     - An AW to a one-page region, with its W beats held, and a read of its
       line are accepted before an initialization command of the region
       starts. The beats are sent while the command writes the region.
     - The write returns SLVERR and is counted as refused. The read returns
       the line's data from before the write, and every line of the page
       reads as zeros after the command.

Compressed counters
~~~~~~~~~~~~~~~~~~~

The counterexamples of the compressed counter runs become the tests below.
They use the counter line layout of the specification: page P has its entry
in counter line P >> 1 at 0x2_8000_0000 + (P >> 1) * 0x40, so pages 16 and 17
share counter line 8 at 0x2_8000_0200, and the counter cache set of that line
is 8. Reading line 0 of pages 16 + 128k for k = 1 to 8 evicts it.

The tests of the suite that cover these cases were written from the
specification at the same time as the models, with a geometry of their own,
so their names and steps differ from the table. The counter cache cases are
unit tests, because their timing is set inside the cache.

.. list-table:: Tests of the suite for each case
   :header-rows: 1

   * - Case of the table
     - Test in the suite
   * - ``top_ctr_ext_shared_pages``
     - ``top_cc_uneven_pages``
   * - ``top_ctr_other_page_during_reenc``
     - ``top_cc_overflow_other_page``, and the other page of
       ``top_cc_uneven_pages``
   * - ``top_init_edge_fetch_retried``
     - ``top_cc_init_edge_retry`` and, for spent retries,
       ``top_cc_init_edge_fatal``
   * - ``top_init_odd_window_cold``
     - ``top_cc_init_odd_window``
   * - ``ctr_exec_back_to_back_same_line``
     - the back-to-back writes of one line and of both pages and the
       whole-page pass of ``ctr_format``. The sequence of the table is not
       run as written.
   * - ``ctr_split_join_behind_last_waiter``
     - ``ctr_split_join``
   * - ``ctr_split_two_misses_one_line``
     - ``ctr_split_two_misses``
   * - ``ctr_split_hit_behind_fill``
     - ``ctr_split_hit_fill``

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Test
     - Case
     - Expected
   * - ``top_ctr_ext_shared_pages``
     - One write at a time, each after the B of the one before: write line 0
       of page 16 twice and line 0 of page 17 twice, so that both pages are
       uneven at once. Then write lines 1 to 6 of both pages twice each,
       which takes all 14 extension entries, and write line 7 of page 17
       twice. Keep reads of page 16 going throughout.
     - No overflow until the second write of line 7 of page 17, which
       overflows page 17 by the entries-full cause (``STAT_OVF_FULL`` goes up
       by one, ``STAT_OVF_LIMIT`` stays). Page 16 keeps its entries and is
       never answered busy, and every line reads back its last data.
   * - ``top_ctr_other_page_during_reenc``
     - Write line 0 of page 17 once and line 0 of page 16 127 times. Make the
       DRAM model hold every read of lines 1 to 63 of page 16 for 200 cycles.
       Write line 0 of page 16, which overflows page 16, then write line 0 of
       page 17 while page 16 is re-encrypted, wait until re-encryption is
       done and write line 0 of page 17 again.
     - Page 17 is never answered busy. Its writes are encrypted under minors
       2 and 3 of its unchanged major, so no (key, IV) pair repeats, and
       every line of both pages reads back its last data.
   * - ``top_init_edge_fetch_retried``
     - Write line 0 of page 17 with pattern A and evict counter line 8. Make
       the DRAM model answer the next read of 0x2_8000_0200 with SLVERR, once,
       and initialize the region of page 16 alone, which is an edge page.
     - ``INIT_CMD.DONE`` is set and ``FAILED`` is clear, counter line 8 is
       read twice, every line of page 16 reads as zeros and line 0 of
       page 17 returns A. A second variant fails every read of the line and
       must end with ``INIT_CMD.FAILED``, a downstream-fatal error for
       0x2_8000_0200 and the engine locked, with no data line of page 16
       written.
   * - ``top_init_odd_window_cold``
     - After a cold reset, set a window of three pages, load the keys and
       initialize the whole window. Read every line, then write and read
       line 0 of page 2. Repeat after a warm reset without a granted quiesce.
     - Both commands end with ``INIT_CMD.DONE``, ``STATUS.TREE_VALID`` is set
       and nothing is locked or logged. Counter line 1 is written whole and
       never read, with ``entry[1]`` and every extension entry zero.
   * - ``ctr_exec_back_to_back_same_line``
     - Evict counter line 8. In consecutive cycles write line 0 of page 16,
       read line 0 of page 16, write line 0 of page 17, read line 0 of
       page 16, and write line 1 of page 16 and line 1 of page 17, so that
       the waiters of one MSHR pass the execute stage back to back.
       Repeat with writes of all 64 lines of page 16 followed by a write of
       line 0 of page 17, so that the 64th write rebases the page while the
       next operation on the line follows it.
     - Each read returns the data of the write before it. Every write is
       encrypted under minor 1 of its own line (minor 1 for the rebased page
       as well), the counter line that reaches DRAM holds every increment of
       both pages, and every line reads back its data.
   * - ``ctr_split_join_behind_last_waiter``
     - Evict counter line 8. Read line 0 of page 16, and as its fill is
       installed and its MSHR drains, read line 0 of page 16 again so that
       the second read reaches the compare stage while the first one is in
       the write stage. Sweep the delay from 0 to 80 cycles in steps of 1.
     - Both reads return their data, and the counter line is fetched once.
   * - ``ctr_split_two_misses_one_line``
     - Evict counter line 9 (pages 18 and 19). Read line 0 of page 18 and, in
       the next cycle, line 0 of page 19, so that both misses meet in the
       compare and execute stages. Repeat with the two reads D cycles after a
       read of page 16 whose line is cached, for D from 0 to 8.
     - Both reads return zeros, and counter line 9 is fetched once.
   * - ``ctr_split_hit_behind_fill``
     - Write line 0 of page 16, then read line 0 of pages 16 + 128k for
       k = 1 to 7, which fills set 8 with counter line 8 least recently used.
       Read line 0 of page 1040, whose fill evicts counter line 8, and D
       cycles after that read is accepted read line 0 of page 16. Sweep D
       from 0 to 80 in steps of 1.
     - Every access returns its data, counter line 8 is written back once
       with its increment, and the later read of page 16 refetches it.

Two channels
~~~~~~~~~~~~

The counterexamples of the channel runs become the test below and its two
variants. They use the granule of 256 bytes, where the line at address a lies
on channel a[8] ^ a[16] ^ a[24]. With the layout of the specification and a
metadata base of 0x2_0000_0000, counter line g (0x2_8000_0000 + g * 0x40)
then lies on channel g[2] ^ g[10], level-1 node n (0x2_8800_0000 + n * 0x40)
on channel n[2] ^ n[10], and line l of page p below 4096 on channel
l[2] ^ p[4]. Pages 64 to 79 have counter lines 32 to 39 and level-1 node 4
(0x2_8800_0100) on channel 1. Counter lines 32 to 35 lie on channel 0, apart
from their parent, and 36 to 39 on channel 1, with it.

``top_ch_evict_parent_busy``
............................

Dirty counter lines are evicted while data reads fill port 1, the port of
their parent (``channels_shared_reserve``).

#. Start with ``+channels=2 +granule=1``, and set up as in the common setup
   with 8192 pages in the window.
#. Write line 0 of pages 64, 66, ..., 78 with patterns A0 to A7.
#. Make the DRAM model hold every read of lines 4 to 7 of pages 0 to 5 (24
   lines, all on channel 1) for 50,000 cycles, and read those lines with IDs
   32 to 55.
#. For j = 0 to 7 and m = 1 to 15, read line 0 of page 64 + 2j + 512m with
   ID 0. Each read fills counter set 32 + j and node set 5, so every dirty
   counter line of step 2 is evicted, and level-1 node 4 is evicted and
   fetched again over port 1 by their update walks.
#. Read line 0 of pages 64, 66, ..., 78.

Expected: every read of steps 4 and 5 completes while the reads of step 3
are still held, steps 4 and 5 return zeros and A0 to A7, and the DRAM model of
channel 1 sees at least one read of 0x2_8800_0100 during the hold. The reads
of step 3 return zeros after it. Nothing is locked or logged.

These are the model's steps. The test in ``dv/gen/gen_tc_cases.py`` places
them in the generator's address map, reads line 4 instead of line 0 in step 4
for pages from 4096 up so that those reads stay on channel 0, and raises
``META_CREDITS`` to 31, so that 33 held data reads (the 24 reads and the
old-line reads of 9 partial writes) fill the data share of port 1. It then
sends one more data read on channel 1, which must wait for the hold while the
update walks still fetch the node with the reserved IDs. With the credits at
30 that read is answered at once, which shows that the test tells the rules
apart. The engine's own data reads cannot fill a port's data share at smaller
credit values, so the two variants below show only that the evictions finish
while data reads are held.

``top_ch_evict_parent_busy_no_credits``
.......................................

As ``top_ch_evict_parent_busy``, with ``META_CREDITS`` written 0 before
step 3 (``channels_no_reserve``).

Expected: as ``top_ch_evict_parent_busy``, because a value of 0 acts as 1.

``top_ch_evict_parent_busy_one``
................................

As ``top_ch_evict_parent_busy_no_credits``, in one-channel mode
(``+channels=1``), so that the held reads and every metadata read share
port 0 (``channels_one_no_reserve``).

Expected: as ``top_ch_evict_parent_busy``, with every read on port 0.
