Design review
=============

The architecture was reviewed before design work began. Each finding below is
a concrete case that broke it, worked step by step. The architecture was then
fixed, and each fix is now a rule of the interface specification. Rows DR-01
to DR-14 come from the first review, which looked at ordinary operation,
limits, errors with mode changes, and the budgets. Rows DR-15 to DR-20 come
from a second reading of the fixed architecture. Rows DR-21 to DR-25 are
counterexamples that the protocol models found in rules the review had not
stated. Rows DR-26 and DR-27 come from working cases through the
initialization of part of the window, which changed the architecture. Row
DR-28 comes from a top-level test of write data held by the master during
re-encryption, which changed the order of counter requests and the rules that
the specification sets for masters. Rows DR-29 to DR-33 come from a review of
the change that followed, in which a write takes its counter only once its W
beats are in, so that a master may hold them while it waits for other
responses. Rows DR-29 and DR-30 show why the other way reviewed, in which a
write gives up its counter copy when its page is re-encrypted, was not taken.
The top-level tests of rows DR-29 to DR-33 come with the tracker change, and
their results are those of the ``make test`` that lands it. Rows DR-34 to
DR-37 come from top-level tests of initialization commands while the master
holds write data, in which requests still waiting in the front end made a
command wait for those data or served a write that the command refuses. Rows
DR-38 to DR-42 come from a review of compressed counters, in which two pages
share one counter line, made before that change was designed. It worked
ordinary traffic, limits, errors, mode changes and the budgets through the new
format, and each fix below is now a rule of the specification's counter line,
counter update and initialization sections. Rows DR-43 to DR-45 come from a review of
two-channel interleaving, made before it was designed, which worked sequential
streams at every granule through a small cycle count, and cases of the
setting written at the wrong time and of reset. Row DR-46 comes from a
top-level test of initialization with two channels.

The last column names the tests and runs that cover each row and their result
on the committed design. Test results are those of the last ``make test``, in
which every test passed apart from those listed in ``dv/known_issues.txt``.
Model results are those of the runs of every ``make model`` configuration
with the held write data change, in which every configuration that must pass
passed and every earlier rule failed with its expected message. A model run named with "fails
as expected" selects the rule before the fix and shows the failing case. Rows FV-01 to FV-10 state the properties that
``make formal`` proves and that the bind checkers in ``dv/props`` assert in
every test, with the results of the last ``make formal``.

Rows DR-38 to DR-42 and FV-10, and the parts of other FV rows that changed
with compressed counters, give the results of the ``.ci/run`` of commit
f68a61c, the first full run of tests and proofs with compressed counters, and
of the protocol model runs of ``make model`` on the final models.

.. list-table::
   :header-rows: 1
   :widths: 7 32 8 29 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-01
     - A dirty counter block is evicted and its update walk is slow. A miss
       on the same page reads the block's old MAC from the cached parent,
       fetches the new block after the write-back and fails its check. The
       engine locks with no attack.
     - critical
     - An update walk that writes an entry also replaces the expected MAC of
       every walk waiting on that entry. A node is installed once its check
       passes, within the top-down rule of DR-16.
     - * ``top_evict_walk_race`` passes.
       * ``top_update_overwrites_sampled_expected_mac`` passes.
       * ``walker`` and ``walker_small`` pass, including the overwrite of a
         waiting verify walk.
       * Model run ``tree`` passes, and ``tree_no_snoop`` fails as expected.
   * - DR-02
     - The requested tree GMAC uses the child's address as IV, which repeats
       whenever a node changes. A few versions of one node reveal HT, after
       which a replayed counter block can be made to pass.
     - critical
     - The tree MAC encrypts the GHASH value XOR the address under the tree
       key. The specification states this deviation and its reason.
     - * ``top_bringup`` passes. It compares every tree node in DRAM after
         initialization with the reference model.
       * ``top_replay_line_tree`` passes.
       * ``top_tree_mac_vectors`` is planned and not written.
   * - DR-03
     - A read of a page passes a busy check at allocation while an older
       write to the page is about to overflow. It then receives the new
       major while its line is still stored under the old one, and the tag
       check fails.
     - critical
     - Counter requests of one page reach the counter cache in allocation
       order, the cache marks the page busy and answers busy, and a busy
       entry drops what it fetched and retries after re-encryption.
     - * ``top_overflow_reads_in_flight`` passes.
       * ``ctr_overflow`` passes.
       * Model run ``reenc`` passes, and ``reenc_busy_at_alloc`` fails as
         expected.
   * - DR-04
     - A write burst to the same lines allocates before a half-allocated read
       burst. A DMA master that holds W data until its reads return
       deadlocks, and in the mirror case a read returns stale data.
     - major
     - The front end holds an AR or AW that overlaps the unallocated part of
       an accepted burst on the other channel until that part has entries.
     - * ``top_dma_read_then_write`` passes.
       * ``front_end`` passes, including both overlap holds.
   * - DR-05
     - A write with the wrong key ID increments the page owner's minor before
       it is refused. DRAM keeps the old line, and the owner's next read locks
       the engine, so any guest can lock it.
     - critical
     - The counter cache compares the key ID before it increments. Every
       other refusal is decided in the front end before any counter request.
     - * ``top_key_mismatch_write`` passes.
       * ``ctr_keys_inv`` passes.
       * Model run ``reenc`` passes, and ``reenc_inc_before_key`` fails as
         expected.
   * - DR-06
     - A read waiting behind a write to its line looks up its counter late,
       after a younger write has incremented it, and decrypts with a counter
       DRAM does not hold yet.
     - critical
     - Each entry receives its counter copy at allocation and keeps it.
       Younger writes wait for older reads of the line, and an overflow waits
       for entries holding old copies.
     - * ``top_read_behind_write`` and ``top_read_copy_behind_writes`` pass.
       * ``tracker`` passes, and the tracker proof passes.
       * Model run ``order`` passes, and ``order_late_copy`` fails as expected.
   * - DR-07
     - A data write, counter write-back or update walk's parent fetch fails
       downstream after the counters and the tree have moved on. The next
       read reports tampering.
     - major
     - These transactions are retried up to four times. After that the
       engine logs a downstream-fatal error with the address and locks.
     - * ``top_dn_error_retry`` passes.
       * ``tracker``, ``ctr_errors``, ``mac_errors``, ``walker`` and ``init``
         pass, each with retried and fatal downstream errors.
   * - DR-08
     - Two initializations of one region both assign the same major, so one
       (key, IV) pair encrypts two different lines. A cold reset followed by
       reloading the same key does the same.
     - major
     - The command raises the major high-water mark to the major it assigns.
       A cold reset clears every key, and the specification requires fresh
       keys after it.
     - * ``top_init_twice`` passes.
       * Not yet covered by a proof, because the pad-reuse proof is not
         written.
   * - DR-09
     - After a power-down only the tree top survives. The tree key is lost
       and can be reloaded only without a valid tree, so the first counter
       miss after wake fails at level 1 and locks.
     - major
     - A warm reset keeps the tree key, the high-water mark, the flags, the
       error log and the configuration. Without a granted quiesce it clears
       tree-valid instead of reporting false tampering.
     - * ``top_warm_reset_clean``, ``top_warm_reset_traffic`` and
         ``top_reset_first_cycle`` pass.
       * ``tree_top``, ``regs`` and ``key_table_load`` pass, so the units keep
         their retained state.
       * ``top_warm_reset_dirty``, ``top_warm_reset_first_access`` and
         ``top_quiesce_replay_warm`` pass.
   * - DR-10
     - The read line buffer and the pad buffer, built as single register
       files, need up to two reads per cycle, and two AES lanes can write one
       macro in the same cycle. One line every two cycles is out of reach.
     - major
     - The buffers are banked by beat and by pad block so that no port
       exceeds one access per cycle. The specification counts the accesses
       per port.
     - * ``top_throughput`` passes.
   * - DR-11
     - With every write entry busy, an AW waits in the skid buffer and a
       later AR to the same line finds nothing in the tracker and returns
       old data.
     - major
     - The DR-04 rule counts bursts still in a skid buffer as accepted and
       unallocated.
     - * ``top_read_after_aw_full`` passes.
   * - DR-12
     - A quiesce requested after a lock never completes, because the lock
       stops the metadata writes that the flush and re-encryption need.
     - major
     - When locked, re-encryption is aborted and the quiesce drains the
       tracker, drops dirty metadata and grants.
     - * ``top_lock_quiesce`` and ``qchannel`` pass.
       * ``reenc_lock`` passes, so re-encryption stops on a lock.
   * - DR-13
     - One key table port serves both the AES key read and the GHASH powers
       read of every line, about one read per cycle at the target, with
       collisions on the latency path.
     - minor
     - The keys and the powers sit in separate macros, read by the AES pool
       and the GHASH unit on their own ports.
     - * ``top_throughput`` and ``top_read_latency`` pass.
   * - DR-14
     - Two AES rounds per stage come to about 3 ns, the read latency path
       holds more registers than counted, and an idle count taken from the
       last B response fails while update walks still run.
     - minor
     - The lanes run two rounds per stage with a low-depth inverse in the
       tower field and the linear steps between two inversions folded into
       one XOR layer per column. The specification lists the latency path
       registers and defines an idle cycle to include background work.
     - * One lane alone meets the 2.60 ns clock by 99.0 ps
         (``make synth-unit UNIT=ume_aes_lane``) and the laid-out pool has no
         negative slack (``make pnr PNR_TOP=ume_aes_pool``). The whole-design
         synthesis of ``make synth`` still misses the clock in the lanes,
         listed in the README's known issues, and the laid-out whole design
         has no negative slack at either corner (``make pnr``).
       * ``top_read_latency`` and ``top_idle_gating`` pass.
   * - DR-15
     - A dirty counter block is evicted and its write-back is acknowledged
       while its update walk is still fetching the parent. A read refetches
       the new block and checks it against the parent's old entry before the
       update walk writes the new one. The same happens one level up for an
       evicted node. The engine locks with no attack.
     - critical
     - A fetch of an evicted counter block or node waits until its
       write-back is acknowledged and its new MAC has been written into its
       parent.
     - * ``top_evict_refetch`` and ``top_ctr_refetch_races_update_walk`` pass.
       * ``top_node_refetch_races_update_walk`` passes. It evicts level-2
         node 0 through level-1 nodes of its own node cache set.
       * ``ctr_race`` passes.
       * Model run ``tree`` passes, and ``tree_refetch_early`` and
         ``tree_node_refetch_early`` fail as expected.
   * - DR-16
     - A replayed level-1 node and its replayed parent arrive while level 3
       is delayed. The level-1 node matches the replayed parent and is
       installed, and a read of a second replayed page stops at it and
       returns replayed data with OKAY before the parent fails.
     - critical
     - Nodes are committed top down. A node is installed, or used to approve
       a child, only after its own parent has been verified. Fetches and
       hashes stay parallel.
     - * ``top_replay_subtree_delayed`` passes, with the replay caught at
         level 3 after a quiesce has flushed the caches.
       * ``walker`` passes, including a replay with a delayed level-3 fetch.
       * Model run ``tree`` passes, and ``tree_install_early`` fails as
         expected.
       * Not yet covered by a proof, because the chain proof is not written.
   * - DR-17
     - An older read gets busy during re-encryption. A younger write to the
       same line reaches the counter cache first after the page is done and
       takes minor 1, so the read's retry receives minor 1 while DRAM holds
       the line under minor 0. With two writes, DRAM ends behind the counter
       and the line is lost.
     - critical
     - The tracker holds younger counter requests to a page while an older one
       waits to retry, and sends retries oldest first. This alone fails in
       model run ``reenc_busy_hold``, because a younger request may already have
       left the tracker. The counter cache therefore keeps, for each busy page,
       the tags it answered busy in order. Once re-encryption ends it serves
       only the oldest owed retry and answers every other request to the page
       busy behind it (``ume_ctr_busy``). The protocol model checks this rule
       with the tracker sending retries in any order.
     - * ``top_overflow_retry_order`` and ``top_overflow_three_pages`` pass.
       * ``ctr_overflow`` and ``ctr_spill`` pass.
       * Model runs ``reenc``, ``reenc_long`` and ``line_errors`` pass with
         the built rule, and ``reenc_busy_retry``, ``reenc_busy_hold`` and
         ``reenc_owed_any`` fail as expected.
   * - DR-18
     - Three pages overflow in turn. A read that got busy on the first page
       is stuck behind increments waiting for the engine, while the engine
       waits for a read of the second page that cannot return before the
       first read on the same ID. Nothing moves again.
     - major
     - Re-encryption and same-line writes wait only until older entries have
       fetched and verified, or written, their data and tag, never for
       upstream responses.
     - * ``top_overflow_three_pages`` passes.
       * ``reenc_hold`` and ``tracker`` pass.
       * Model run ``overflow_chain`` passes, and ``overflow_chain_plan``
         deadlocks as expected.
   * - DR-19
     - A read of a page under re-encryption fetches its data under the old
       counter while its counter request is stalled behind an increment for
       another page. When the request is served the page is no longer busy,
       so the read pairs old ciphertext with the new counter and locks the
       engine.
     - critical
     - When a page's re-encryption ends, every entry on the page without a
       counter copy discards the data and tag it fetched or has in flight,
       and fetches them again.
     - * ``top_overflow_stalled_counter`` passes.
       * Model run ``reenc`` passes, and ``reenc_no_discard`` fails as
         expected.
   * - DR-20
     - A transient read error during re-encryption makes the engine skip a
       line whose old counter is then gone. The next read of that line fails
       its tag check as if attacked. A failed MAC fill for a partial write,
       whose counter is already incremented, does the same.
     - major
     - Re-encryption reads and writes, and the data read and MAC fill of a
       partial write, are retried and then lock the engine with the
       downstream-fatal cause.
     - * ``top_reenc_dn_error`` passes.
       * ``reenc_dn_retry``, ``reenc_read_fatal`` and ``reenc_write_fatal``
         pass.
       * ``top_partial_write_dn_error`` passes.
       * Model run ``line_errors`` passes, and ``line_errors_skip`` and
         ``partial_errors_skip`` fail as expected.
   * - DR-21
     - An update walk writes a parent entry in the cycle in which a new miss on
       the same counter block reads that entry from the node cache as its
       expected MAC. The miss keeps the old MAC, the refetched block fails its
       check and the engine locks with no attack.
     - critical
     - The overwrite of DR-01 also applies to an expected MAC whose read from
       the node cache is still in flight.
     - * ``top_ctr_update_meets_expected_in_flight`` passes.
       * Model run ``pipeline`` passes, and ``pipeline_snoop_settled`` fails as
         expected.
   * - DR-22
     - Two waiters on one counter block leave the MSHR in consecutive cycles.
       The data RAM returns the old block when it is read and written in one
       cycle, so the second waiter misses the first one's increment, and a
       request that arrives as the MSHR drains allocates a second MSHR for the
       block.
     - critical
     - The compare stage takes the result of the operation in the write stage,
       and of the one that left it a cycle before, when their block matches.
     - * ``top_ctr_waiters_drain_back_to_back`` passes.
       * Model run ``pipeline`` passes, and ``pipeline_no_forward`` fails as
         expected.
   * - DR-23
     - A block is installed while its MSHR still has waiters to answer. A new
       request for the block hits the installed copy and is answered ahead of
       the older waiters, so a younger write can increment a counter before an
       older read of its line takes its copy.
     - critical
     - A request whose block has an MSHR joins that MSHR even when the block is
       installed. The MSHR stays allocated until its last waiter has left the
       pipeline.
     - * ``ctr_basic`` and ``ctr_evict`` pass. Both check that every page is
         answered in arrival order.
       * Model run ``pipeline`` passes. The case was found while the model was
         built, and no configuration selects the earlier rule.
   * - DR-24
     - A fill into a full set evicts a block whose MSHR still has waiters to
       answer. The remaining waiters are then answered from a block that is no
       longer cached, or fetch it again behind its own write-back.
     - major
     - An installed block is pinned until its last waiter has been answered,
       and the victim is chosen only among unpinned ways.
     - * Model run ``pipeline`` passes. The case was found while the model was
         built.
       * ``top_fill_evicts_draining_block`` passes. Under LRU the block just
         filled is the newest of its set, so the test checks only that nothing
         hangs and that every read returns its data.
   * - DR-25
     - A page's re-encryption ends in the cycle in which an entry on the page
       without a counter copy receives its counter response. If the discard of
       DR-19 is applied after that response, the entry pairs the old ciphertext
       with the new counter and the engine locks.
     - critical
     - The tracker applies the discard of the page's fetched lines before it
       accepts the next counter response for that page.
     - * ``top_overflow_stalled_counter`` passes.
       * Model run ``reenc`` passes with this timing. No test forces the two
         events into one cycle.
   * - DR-26
     - A region initialization takes its major from the high-water mark when
       the command starts, while a write to a page of the region, accepted
       before the refusals began, is still on its way to an overflow. The
       overflow raises the mark to the same major, and two different lines are
       encrypted under one key and IV.
     - critical
     - The command takes its major only after every request accepted before
       the refusals has completed and any re-encryption has ended.
     - * ``init_partial`` passes.
       * ``top_init_one_page``, ``top_init_straddle`` and
         ``top_init_window_end`` pass.
       * No test forces an overflow into the drain of a region command.
   * - DR-27
     - A region initialization drops the region's cached nodes without writing
       them back. A dirty node that straddles the region's edge also holds the
       MACs of children outside the region, which are then lost, and the next
       read outside the region fails its check.
     - critical
     - The node drop removes only nodes wholly inside the region. Straddling
       nodes stay and are updated through update walks.
     - * ``walker`` passes with dirty straddling and inside nodes before the
         drop. A copy whose drop also removes straddling nodes fails it.
       * ``top_init_straddle`` passes.
   * - DR-28
     - A master sends an AW to line 5 of a page and holds its W beats until a
       later read of another page returns. Another ID overflows line 0 of the
       page, and a read of the page follows. Re-encryption waits for the held
       write, the read of the page waits for re-encryption, and because
       counter requests leave the tracker in allocation order, the read of
       the other page waits behind it. Nothing moves.
     - major
     - Counter requests leave the tracker in allocation order per page. A
       request that must wait for its page is set aside in one of two hold
       lanes, and requests to other pages go on. The rule that the
       specification sets for masters now covers only responses to later
       requests to the same page and responses ordered behind them on their
       ID. The specification lists the waits on other pages that remain
       when further pages overflow before the re-encryption ends.
     - * ``top_wdata_held_other_page`` passes. The reads of the other page
         finish about 5,500 cycles before the held write is answered.
       * ``top_overflow_w_held`` and ``top_wdata_held_overflow`` pass. A
         held W burst delays re-encryption of its page, which ends after the
         data arrives.
       * Model runs ``reenc`` and ``overflow_chain`` pass with the per-line
         chain of DR-31, which replaced the hold lanes, and
         ``held_write_at_alloc`` deadlocks as expected.
       * ``top_other_page_overtakes`` fails (listed in
         ``dv/known_issues.txt``). Reads of other pages are answered while
         one held page overflows, and wait for the held data once further
         pages overflow before its re-encryption ends.
   * - DR-29
     - A write gives up its counter copy when re-encryption of its page
       starts. Line 0 is at minor 10. An AW to line 0 increments it to 11 and
       its W beats are held. An AW to line 5 overflows the page, the first
       write gives up its copy, and re-encryption checks line 0, still stored
       under minor 10, against minor 11. The engine locks with no attack.
     - critical
     - Not taken. A write takes its increment only once its W beats are in,
       so every increment is followed by the write of its own line.
     - * ``top_held_w_reenc_minor10``.
       * Model run ``held_write`` passes, and ``held_write_gives_up`` fails as
         expected.
   * - DR-30
     - With the same way, an AR to line 0 accepted after the held write takes
       the write's new copy and waits for its data. The overflow makes the
       write give up its copy. Re-encryption waits for the read, the read for
       the write, and the write for the end of re-encryption.
     - critical
     - Not taken.
     - * ``top_held_w_read_then_reenc``.
       * Model run ``held_write_gives_up_restored`` deadlocks as expected. It
         gives the engine the line's old minor back, so that the hang is not
         hidden behind the mismatch of DR-29.
   * - DR-31
     - Once a write takes its increment after its data, a later request to
       its line must wait for the write's answer. Waiting at the head of the
       counter request queue or in a hold lane stops an AR to another page,
       and the master holds the W beats until that AR returns. If the
       requests of a line leave in no order instead, a read accepted after a
       write to its line takes its copy before the write increments, and
       fails its tag check once the write has landed.
     - critical
     - The entries of one line form a chain. A write sends its increment
       after every older entry of its line has been answered, a read after
       every older write of its line, and each waits in its own entry, so
       requests to other lines and pages pass it. The hold lanes of DR-28 are
       removed. The specification narrows the rule for masters to the lines
       of the held writes.
     - * ``top_held_w_line_chain`` on seeds 1 and 2.
       * ``top_other_page_overtakes``, ``top_wdata_held_other_page`` and
         ``top_held_w_long_hold``.
       * ``top_random_held_w`` on seeds 1, 2 and 3.
       * ``top_overflow_chain_write``, in which five pages overflow in a row
         and writes to those pages follow.
       * Model run ``held_write`` passes, ``held_write_queue_head`` deadlocks
         as expected and ``held_write_no_chain`` fails as expected.
       * Model run ``held_write_at_alloc`` deadlocks as expected. It takes the
         increment at allocation, as the design before this change did.
   * - DR-32
     - An AR to line 3 accepted after an AW that will overflow line 5 passes
       it while the write waits for its data, and takes the copy (M, x). The
       write then overflows the page. Re-encryption waits only for entries
       older than the write, rewrites line 3 under M + 1, and the read fails
       its check.
     - critical
     - Re-encryption waits for every entry on the page whose counter copy
       carries the old major, whatever its age. A request still on its way to
       the counter cache is not counted, because it is answered busy.
     - * ``top_held_w_young_read_copy`` on seeds 1 and 2.
       * Model run ``held_write`` passes, and ``held_write_reenc_older`` fails
         as expected. Its shortest trace uses a younger write of line 0
         instead of a read, which re-encryption checks under the minor the
         write has already taken.
   * - DR-33
     - An AW to a page of a region is accepted before ``INIT_BUSY`` rises,
       with its W beats held. The command does not wait for it, and the
       write's later increment fetches the region's old counter block after
       the command has dropped it. The block's write-back overwrites the new
       one, and every other line of the page fails its check.
     - critical
     - In the second cycle of ``INIT_BUSY`` every write line to the region
       whose W beats are not all in is refused with ``REFUSE_INIT``, and its
       beats are dropped when they arrive. The command waits only for the
       other requests to the region.
     - * ``top_held_w_init_refuse``, ``top_init_held_request`` and
         ``top_init_refused_held``.
       * Model run ``init_held_write`` passes, and ``init_held_write_served``
         fails as expected.
       * Model run ``pipeline_init`` passes, and ``pipeline_init_served`` fails
         as expected.
   * - DR-34
     - Every write entry is taken by writes whose W beats the master holds.
       An AW to a line of the region and then an AR to the same line are
       accepted before ``INIT_BUSY`` rises. The AW waits in the front end for
       a write entry, the AR waits behind it, and the command waits for the
       AR, so ``INIT_BUSY`` stays set until the master sends the held beats.
     - critical
     - In the first cycle of the command's region, every earlier AW of the
       region still in the front end is refused, and the refusal moves with
       the burst. An AR does not wait for a refused AW, so it is served ahead
       of the command with the line's data from before the command.
     - * ``top_init_skips_held_w``, ``top_init_held_request``,
         ``top_init_refused_held`` and ``top_init_front_queue``.
   * - DR-35
     - An AW to the region waits in the front end when the command starts,
       and it gets its write entry only after the command has ended. Its W
       beats arrive after ``INIT_BUSY`` rose, yet its lines are served.
     - major
     - The refusal of such an AW is decided in the command's first region
       cycle and kept however late its lines reach the tracker, including an
       AW held for a key reload.
     - * ``top_init_aw_front_after_end``, ``top_init_front_marks_kept`` and
         ``top_init_reload_region_write``.
   * - DR-36
     - Every read entry is taken by a read that waits for W beats the master
       holds. An AR to the region accepted before ``INIT_BUSY`` rose waits in
       the front end for a read entry, and the command waits for it.
     - critical
     - The tracker flags when every read entry waits for write data. While
       the flag is set and an AR waits for an entry, the command's drain
       leaves out the early ARs of the front end. One that reaches the region
       later is refused while the command runs and served after it.
     - * ``top_init_rd_full_held``.
   * - DR-37
     - An AR outside the region, accepted before the command, waits in the
       front end behind an AW of its line that has no write entry while the
       master holds W beats elsewhere, and the command waits for it.
     - critical
     - The drain leaves out an AR that waits in its slice for an older AW.
       Since an AR no longer waits for a refused AW of the region, such an AR
       lies outside the region, which an assertion checks.
     - * ``top_init_front_two_commands`` and ``top_random_init_held_w``.
   * - DR-38
     - An odd page count locks the first initialization. A 12 KiB window has
       pages 0 to 2. The whole-window command that must come first treats
       page 2 as an edge page, because counter line 1 also holds page 3. The
       counter cache fetches counter line 1, which was never written, and
       checks it against a tree that does not exist yet, so the engine
       reports tampering and locks after every cold reset.
     - critical
     - A counter line is an edge line only when its other page lies inside
       the window and outside the region. A line whose other page is outside
       the window is streamed whole with that page's entry zero, so a command
       issued while no tree is valid never sends an edge page. A counter line
       is inside the window when its first page is.
     - * ``top_cc_init_odd_window`` passes. A 13-page window is
         initialized whole after a cold reset and after a warm reset without
         a granted quiesce, each time with its last counter line corrupted
         in DRAM first. Nothing locks, ``entry[1]`` of the last line stays
         zero, and a region that ends on the last page has no edge page.
       * ``init`` with a 9-page window, ``init_large`` and ``init_partial``
         with a 65-page window, and ``init_edge`` with the 9-page window
         after a reset pass. Each fails if a whole-window command
         sends an edge page.
   * - DR-39
     - A dense extension owned by one page makes the other page thrash. Page
       A holds the extension for one hot line three writes ahead. Page B's
       hot line reaches delta 1, its next write needs high bits while the
       extension is held, and B overflows. After its re-encryption the same
       happens at every second write of that line, so 63 lines are
       re-encrypted per two writes.
     - major
     - The extension is 14 sparse entries {page, line, high}, shared by both
       pages. A line needs an entry only while it runs two or more writes
       ahead of its page's base, so both pages can be uneven at once, and
       only a 15th such line overflows early, by the entries-full cause.
     - * ``top_cc_uneven_pages`` passes. Both pages of one counter
         line take entries and a rebase frees one. Then 14 lines run two or
         more ahead across the two pages, and the 15th overflows its page by
         the entries-full cause. The other page keeps its entries and is
         served during the re-encryption, with a new entry, reads and a
         partial write.
       * ``ctr_format`` passes. It fills the extension from both pages
         before a 15th line overflows its page.
       * ``ctr_update_cases`` passes. It checks the counter update
         against the Python model ``dv/gen/gen_ctr_update_cases.py``,
         including 14 lines over both pages and a 15th that overflows.
   * - DR-40
     - A split execute stage loses an increment. With the minor add and the
       rebase in a stage of their own, an MSHR that answers eight waiting
       writes to one page in consecutive cycles computes the second
       increment from the line as it was before the first one's rebase or
       overflow.
     - major
     - The counter cache splits its execute stage into a read stage and an
       update stage. An operation that moves into the update stage behind
       one on the same set and way takes that operation's new line in the
       same cycle, and operations further behind take it from the forwarded
       write register. Nothing stalls, and counter answers leave one cycle
       later than before.
     - * ``ctr_format`` passes, with back-to-back writes of one line and of
         both pages of a line, from a hit and from a miss. The other
         ``ctr_*`` unit tests pass with the split stage.
       * ``top_cc_flat_passes``, ``top_cc_hot_line`` and
         ``top_cc_random_uneven`` on seeds 1 and 2 pass. Each
         checks that no rebase is missed and the counter statistics exactly.
       * The pipeline protocol model with the split update stage and its
         bypass (``pipeline_split``) passes, 2,546,781 states in 204 s.
         It found three faults in
         the split stage as first modelled (an MSHR freed under a joining
         request, a hit behind a fill in the execute stage, two misses on one
         line), which the unit tests ``ctr_split_join``,
         ``ctr_split_hit_fill`` and ``ctr_split_two_misses`` check in the
         design. They pass.
   * - DR-41
     - A failed edge fetch leaves a page behind its counters. The
       initialization stream zero-fills edge page 5 under the new major, and
       then the edge fetch of its counter line gets a downstream error and is
       dropped like a plain fill. The entry keeps the old counters, so the
       next read of page 5 reports tampering.
     - major
     - The edge page's entry is rewritten in the counter cache before any of
       the page's data lines is written. The edge fetch is retried as an
       update walk's fetch is, and a fetch whose retries are spent or that
       fails its check locks the engine and ends the command with
       ``INIT_CMD.FAILED``. The drain before the stream includes the
       re-encryption of a region page, so the edge page is never answered
       busy.
     - * ``top_cc_init_edge_retry`` passes. Edge fetches fail two
         and four times, are retried and the command ends with
         ``INIT_CMD.DONE``.
       * ``top_cc_init_edge_fatal`` passes. An edge fetch that fails
         five times ends the command with ``INIT_CMD.FAILED``, locks and logs
         ``DN_FATAL`` with the counter-line address.
       * ``top_cc_init_edge_lock`` passes. An edge line with a
         changed written bit ends the command with ``INIT_CMD.FAILED``,
         locks and logs ``TREE_MAC`` at level 1.
       * ``ctr_edge`` passes, with edge lines cached, missed, retried, spent
         and failing their check, beside a page under re-encryption.
       * ``init_edge`` passes. No data line of an edge page may be
         written before its edge answer, and a failed edge page or a lock
         while one waits ends the command with no write.
   * - DR-42
     - A high-water mark stored rather than raised. If a bump writes the
       bumped page's new major into the mark, an overflow of an old page can
       lower it below an earlier initialization's major, and a later
       initialization repeats IVs.
     - major
     - Every bump raises the mark to the new major only where that is
       higher, as every initialization does.
     - * ``top_cc_init_major_above`` passes. Two commands give
         majors 2 and 3, old pages overflow to major 2, and a
         re-initialization gets 4. An overflow to 5 then raises the mark,
         and a region with an edge page gets 6.
       * ``tree_top`` passes, with majors below, at and above the mark and
         zero from each source alone, and mixed pairs from both sources.
       * Proof ``hwm/rise`` passes, with its assertion that the mark equals
         the highest of the held mark and every major raised to it.
   * - DR-43
     - Large granules miss the throughput target. At 4 KiB a sequential
       stream's 32 read entries all lie on one channel while its oldest line
       is in the first half of a block, and one channel of 5 beats in 8
       cycles carries 0.31 lines per cycle against 0.475. A count gives about
       74% at 4 KiB and 2 KiB, 80 to 85% at 1 KiB, 88 to 95% at 512 B and
       95 to 100% at 256 B.
     - major
     - Granules of 128 B, 256 B and 512 B only, tested against channels of 3
       beats in 4 cycles. The specification counts 16 entries and at most 67
       cycles of entry life per channel, and the tracker takes a read beat
       from each channel in one cycle when they go to different banks of its
       read line buffer.
     - * ``top_tc_throughput_128`` and ``top_tc_throughput_256`` pass with
         1.000 and 0.969 beats per cycle against 0.950.
       * ``top_tc_throughput_512`` fails with 0.949 and is a known issue.
       * ``top_tc_throughput_one`` prints 0.750 for one such channel alone.
   * - DR-44
     - A register setting that locks at the first upstream request is
       written too late or too early. The first initialization writes both
       channels before any upstream request, so a later write of the register
       still takes effect and a command hangs or the engine locks on valid
       data. A passthrough request before the firmware's write fixes a
       two-channel system at one channel.
     - critical
     - The setting comes from straps captured while the cold reset is
       asserted, held until the next one and through a warm reset, and shown
       read-only in ``CHANNELS``. Each DRAM model of the testbench checks
       every address it receives against its channel.
     - * ``top_tc_warm_reset`` and ``top_tc_cold_reset`` pass. The straps
         change in mid-traffic, a warm reset keeps ``CHANNELS`` and a cold
         reset takes the new straps.
       * ``top_tc_start_x_one`` and ``top_tc_start_x_two`` pass, with the
         reserved granule code read as 256 B.
       * Every two-channel test, including ``top_random_2ch_g128``,
         ``top_random_2ch_g256`` and ``top_random_2ch_g512``, runs both
         models' address checks and passes.
   * - DR-45
     - The second port's logic misses its synchronous reset. Its clock gate
       is low in one-channel mode from the first reset edge, so its valids,
       credits and ID table keep power-up values.
     - critical
     - Every clock gate of the block is open while either reset is asserted,
       including the stage gates of the AES lanes, which were not before.
       The start from X runs in both modes.
     - * ``top_tc_start_x_one`` and ``top_tc_start_x_two`` pass, and the
         testbench checks in every top-level test that each gate enable is
         high in reset, port 1 of a one-channel run included.
       * ``top_tc_idle_gating`` and ``top_tc_idle_gating_one`` pass.
       * ``make gate-sim`` runs the reset from X in both modes (results in
         the README).
   * - DR-46
     - An initialization keeps the region's old dirty MAC tags. Writes of
       key 5 leave dirty MAC lines of pages 5 to 12 in the MAC cache, and a
       command over those pages ends with ``DONE``. The first read of a
       region line then fails its tag check and locks the engine, or the
       flush writes the old tags over the command's MAC lines.
     - critical
     - Found by ``top_tc_init_region`` in two-channel mode, and the cause
       fails in one-channel mode and on release 1.1 too. A write is answered
       once the MAC cache has taken its tag, so the region's drain passed
       while tags were still in the cache's queue and waiter lists. Each
       request now carries the epoch it was taken in, and the drop and the
       flush wait until the earlier epoch has left. The specification states
       the rule among its internal ordering rules.
     - * ``top_tc_init_region`` passes with seeds 1 and 2, after failing
         with both.
       * The MAC cache's new assertions that no tag is written or installed
         in the drop range once its sweep has started run in every test.
   * - FV-01
     - A tracker entry is completed twice, or a read allocated after a write
       to its line returns the line's older data.
     - critical
     - The tracker allocates only free entries, completes in allocation
       order per ID, and a read fetches only after every older write to its
       line has landed with its tag.
     - * Proof ``tracker/order``, ``tracker/data``, ``tracker/live`` and
         ``tracker/reach`` in ``make formal``, with two IDs.
       * ``a_rd_alloc_free``, ``a_wr_alloc_free``, ``a_rd_rsp_has_entry``,
         ``a_wr_rsp_has_entry``, ``a_wr_data_once``, ``a_rd_id_order``,
         ``a_wr_id_order``, ``a_rd_burst_whole`` and ``a_read_after_write``
         run in every test.
   * - FV-02
     - A counter handed out for a line is not above the last one, or an
       overflow re-encrypts its page under a major other than the next one.
     - critical
     - The counter cache steps the minor from the counter line it holds,
       takes the new line of the operation ahead of it in the update stage,
       forwards the line written by the last increment, and on overflow hands
       the page's key ID, old major and 64 old minors and the next major to
       re-encryption.
     - * Proof ``ctr_cache/counter`` and ``ctr_cache/reach`` in ``make
         formal``.
       * ``a_inc_rises``, ``a_inc_step``, ``a_major_step``,
         ``a_inc_from_last``, ``a_read_last``, ``a_reenc_major`` and
         ``a_reenc_known`` run in every test, and the
         re-encryption checker's ``a_write_other_line``, ``a_store_once``
         and ``a_done_all_lines`` check that exactly the other lines are
         stored.
   * - FV-03
     - A pad is generated twice for one key and IV, across writes,
       re-encryption, initialization and flush write-backs.
     - critical
     - Counters per line only rise, a rebase changes no minor, the
       high-water mark covers every major handed out, and every pad request
       carries a counter handed out by an increment, an overflow or
       initialization. The test plan gives the decomposition.
     - * Proofs ``ctr_cache/counter``, ``hwm/rise`` and ``tracker/chain`` in
         ``make formal``. ``hwm/rise`` asserts that the mark is the highest
         of the held mark and every major raised to it, and passes.
       * Proof ``rebase/prove`` (FV-10) passes.
       * ``a_iv_from_counter``, ``a_hwm_covers``, ``a_hwm_rises``, and the
         ``a_pad_counter`` assertions of re-encryption and initialization
         run in every test.
   * - FV-04
     - A protected read returns OKAY data whose counter was not verified or
       whose tag did not match.
     - critical
     - The tracker answers OKAY only for an entry whose counter came back
       verified and whose hash equals its MAC under the tag mask.
     - * Proof ``tracker/chain`` and ``tracker/chain_reach`` in ``make
         formal``.
       * ``a_verified_before_return`` runs in every test.
   * - FV-05
     - A tree walk does not finish within the walker's stated bound.
     - major
     - The walker states its bound in its source.
     - * No proof. See the gaps in the test plan.
       * ``a_walk_within_bound`` checks every verify walk in every test
         against the bound of the specification, with the DRAM read and
         write times stated by the testbench or measured in the run.
   * - FV-06
     - A verify or update walk accepted at the walker's port is not answered
       within the walk bound of the specification.
     - major
     - The bound is stated at the walker's ports in the specification, as V
       for a verify walk with the allowed waits added, and as the update walk
       bound for update walks.
     - * No proof. A k-induction proof and a PDR proof of each slot's age at
         a reduced walker (two slots, two DRAM levels) did not finish. See
         the gaps in the test plan.
       * ``a_walk_within_bound`` checks every verify and update walk in every
         test at the ports, with the node read, write-back and tree MAC times
         stated by the testbench or measured in the run.
   * - FV-07
     - Re-encryption writes a line before its old copy passed the check,
       writes one twice, touches the written line, writes under a counter
       other than the new major with minor 0, uses a key slot other than the
       page's, or writes after a failed check.
     - critical
     - Each line slot writes only after its old tag, hash, mask and pads
       agree under the page's old major and the line's old minor, every pad
       and hash uses the key slot of the page's key ID, and a failed check
       stops the page and is reported.
     - * Proof ``reenc/check`` and ``reenc/reach`` in ``make formal``, with
         free cipher and tag answers, bounded at 18 cycles (the first two
         lines of a page). Passes, with the check of the page's key slot.
       * ``a_read_once``, ``a_write_after_check``, ``a_write_new_pads``,
         ``a_page_key``, ``a_quiet_after_error`` and ``a_fail_reported`` run
         in every test.
   * - FV-08
     - A partial protected write stores bytes other than its strobed bytes
       over the old line, or stores after its old line failed its check.
     - critical
     - The tracker merges the strobed bytes onto the decrypted old line only
       after the old line's tag matched, and answers SLVERR otherwise.
     - * Proof ``tracker/merge`` and ``tracker/merge_reach`` in ``make
         formal``, bounded at 18 cycles. Passes.
       * ``a_merge_after_pass``, ``a_merge_bytes`` and
         ``a_merge_fail_slverr`` run in every test.
   * - FV-09
     - Initialization gives a page a major other than the high-water mark
       plus one or a base, written bit or extension entry other than zero,
       leaves the mark below it, or writes a line, MAC line, counter line or
       node outside its region.
     - critical
     - The engine takes the mark after the drain, raises it once, and
       derives every address from the region and its span.
     - * Proof ``init/check`` and ``init/reach`` in ``make formal``, bounded
         at 32 cycles (the mark and the first counter line). Passes.
       * ``a_hwm_raised``, ``a_write_after_raise``, ``a_data_in_region``,
         ``a_ctr_in_region``, ``a_mac_in_region``, ``a_node_in_region`` and
         ``a_done_region`` run in every test.
   * - FV-10
     - A rebase changes a minor, or two increments of one line give the same
       minor under one major.
     - critical
     - The counter update steps the written line's delta, rebases its page
       once every delta of the page is at least 1, and overflows at the
       minor limit or when the line needs an entry and none is free, by the
       rules of the specification's counter updates.
     - * Proof ``rebase/prove`` in ``make formal``, by induction at one
         counter line with four lines per page and two extension entries.
         Passes (9 s). Every counter line reached from reset keeps the
         format's rules, an increment steps its line's minor by one or
         overflows, a rebase changes no minor, an overflow clears only its
         own page, and a watched line is never given the same minor twice
         under one major.
       * ``ctr_update_props`` runs the same checks as concurrent assertions
         at that size and at full size under random steps, and passes.
