Test plan
=========

Testbench
---------

The block is verified against one transaction-level reference model written
from the interface specification. The model holds the plaintext of every line,
the major and minor counters and key ID of every page, the major high-water
mark, the key slots and the expected tree. It applies line reads and writes in
acceptance order, as the specification's same-line rule defines, so it can
predict every R beat, every B response and the exact ciphertext and tag of
every protected write that reaches DRAM. It computes ciphertext, tags and tree
MACs with the testbench crypto package (``dv/common``), which is itself checked
against vectors from Python's cryptography package (AESGCM and AES) written to
``dv/tests/cases`` by ``make cases``. Expected values never come from the
design.

The top-level testbench contains:

* an upstream master that issues INCR, WRAP and FIXED bursts of any size and
  length, narrow and unaligned transfers, several IDs at once, random
  backpressure on R and B, and requests with chosen key IDs,
* a sparse DRAM model behind the master port, whose first read beat comes 40
  cycles after AR at one beat per cycle by default, with random latency,
  response reordering across IDs, R beat interleaving, per-address delays, and
  SLVERR or DECERR injected on a chosen address for a chosen number of
  attempts,
* attack operations on that DRAM (snapshot, replay and splice of data lines,
  MAC lines, counter blocks and nodes),
* an APB driver, a key-load driver and a Q-channel driver,
* a traffic counter that classifies every downstream transaction as data or
  metadata by address,
* AXI protocol assertions on both ports, and the checks of the specification's
  reset, lock and ordering rules.

Where the specification leaves an order free, the model accepts every allowed
outcome. This covers responses of different IDs, lines in flight when the
engine locks, the boundary of an initialization command, and the order of
downstream transactions. Metadata write-backs are not predicted one by one.
Instead the model compares the metadata image in DRAM at the points where the
specification fixes it. After a whole-window initialization and after each
granted quiesce, DRAM must hold exactly the model's counter blocks, MAC lines
and levels 1 to 5 of the tree. After a partial initialization, this holds for
the region's data lines, MAC lines, counter blocks and the nodes wholly inside
it. In every test
without an attack or an injected downstream error, any logged error, lock or
unexpected SLVERR fails the test.

Each test prints its progress as it runs and ends with ``TEST PASSED`` or a
failure message. Random tests run on fixed seeds listed in ``tests.txt``.

Status
------

Every test and run below is planned, and a name here does not mean that it
exists or passes. A test that needs a part that is not built yet
(read-modify-write, re-encryption, Q-channel, warm reset, partial
initialization, statistics) checks the designed behaviour, stays in the suite
and is listed in the known issues until the part lands. Random tests leave
those parts out of their traffic until then.

Unit tests
----------

Only the hardest units get a testbench of their own. Each unit test drives the
unit's channels from ``ume_pkg`` with random stalls on every ready and valid.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Test
     - Unit
     - Checks
   * - ``aes_lane_vectors``
     - crypto
     - One lane against AES vectors at one and two rounds per stage, one block
       per cycle, with stalls.
   * - ``aes_pool_order``
     - crypto
     - Counter and raw jobs from all five clients, results on every lane,
       blocks of one job in any order, the guaranteed slot for lower classes.
   * - ``ghash_vectors``
     - crypto
     - Line and node modes against GHASH values from AESGCM, one pass per
       cycle, powers H^2 to H^5.
   * - ``key_table_load``
     - crypto
     - Slot and tree key loads, refused tree key load, reads of keys and
       powers, reload hold and busy drain.
   * - ``ctr_cache_order``
     - meta
     - Requests in order, waiters on one block answered in arrival order,
       MSHR merge, evictions and write-back buffer hits.
   * - ``ctr_cache_overflow``
     - meta
     - Overflow at minor 127, busy answers, the ``reenc_req_t`` hand-over and
       retries sent before younger requests to the page.
   * - ``ctr_cache_key_mismatch``
     - meta
     - A key mismatch leaves the block unchanged for reads and increments.
   * - ``mac_cache_alloc``
     - meta
     - Full writes allocate without a fetch, per-tag valid and dirty bits,
       write-back strobes, fill errors.
   * - ``walker_verify``
     - tree
     - Verify walks from every level, merges on one node, stop at the first
       cached ancestor, on-chip level 6, failure level and address.
   * - ``walker_update_overwrite``
     - tree
     - An update walk replaces the expected MAC of waiting slots, and two
       updates to one node apply in order.
   * - ``walker_top_down_commit``
     - tree
     - Nodes arriving bottom first are installed only after their parents
       are verified.
   * - ``tree_top_log``
     - tree
     - First-error log, clear, lock causes, retained state under both resets.
   * - ``front_split_bursts``
     - front
     - Burst to line splitting for INCR, WRAP, narrow and unaligned bursts,
       refusals, B and R assembly.
   * - ``front_alloc_order``
     - front
     - The overlap hold between AR and AW, including bursts in skid buffers.
   * - ``tracker_same_line``
     - front
     - Same-line order, reads in parallel, a read after an AW before its W
       data, counter copies kept for life.
   * - ``tracker_per_id_order``
     - front
     - R and B per ID across protected, passthrough and refused lines, no R
       interleaving between bursts.
   * - ``arbiter_credits``
     - dn
     - Weights, metadata credits, ID allocation, W order, interleaved R.
   * - ``arbiter_retry``
     - dn
     - Retries up to ``DN_RETRIES`` and the fatal report on the last one.
   * - ``regs_access``
     - regs
     - Every register's reset value, access type, strobes and PSLVERR rules.
   * - ``qchannel_sequence``
     - regs
     - Grant after drain and flush, deny during initialization, locked grant,
       exit, reset into the stopped state.
   * - ``init_engine_region``
     - init
     - Whole-window and partial regions, straddling nodes, refused starts,
       abort on lock.
   * - ``reenc_page``
     - init
     - The other 63 lines re-encrypted, waiting for old copies, abort on lock,
       retried reads and writes.

Top-level tests
---------------

Normal operation
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_passthrough``
     - Passthrough reads and writes with the window off and on, strobes, one
       line per downstream transaction.
   * - ``top_bringup``
     - Key loads, configuration, whole-window initialization, and the whole
       DRAM image (data, MAC lines, counter blocks, levels 1 to 5) against
       the model.
   * - ``top_cipher_vectors``
     - The worked example of the specification and further generated lines,
       byte for byte on both ports.
   * - ``top_tree_mac_vectors``
     - Tree MACs in DRAM after initialization against the worked example and
       generated nodes, zero entries outside the window.
   * - ``top_random``
     - Random protected and passthrough traffic on many IDs and key IDs with
       backpressure on every channel, checked against the model.
   * - ``top_bursts``
     - INCR, WRAP, narrow, unaligned and 64-line bursts, R beats carrying the
       whole half line.
   * - ``top_per_id_order``
     - R and B order per ID across protected, passthrough and refused lines.
   * - ``top_same_cycle_ar_aw``
     - AR and AW to one line in the same cycle, the read returns the new
       data.
   * - ``top_init_partial``
     - Initialization of a sub-region with straddling nodes and traffic
       outside the region.
   * - ``top_init_with_traffic``
     - Requests to the region before, at and after the start, refused while
       busy, served after.
   * - ``top_apb_registers``
     - Register map, reset values, locked configuration, PSLVERR cases,
       interrupts.
   * - ``top_partial_write``
     - Read-modify-write of partial protected lines, including all strobes
       low.

Review rows and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - Checks
     - Rows
   * - ``top_replay_line_tree``
     - A data line, its MAC line and its counter block are replayed after the
       counter block has left the cache. The read fails at level 1 with
       ``TREE_MAC`` and the counter block's address. Variants also replay
       levels 1 to 4 and expect the next level up.
     - DR-02
   * - ``top_tamper_line``
     - One data line, then one tag, altered in DRAM. The read fails with
       ``DATA_TAG`` at the line's address and the engine locks.
     - none
   * - ``top_splice_lines``
     - Two data lines swapped in DRAM, with and without their tags, in one
       page and across pages. Each read fails with ``DATA_TAG`` at its own
       address.
     - none
   * - ``top_overflow_reads_in_flight``
     - 127 writes to one line, then reads to every line of the page around
       the 128th write. No error, correct data, and the page stored under the
       new major afterwards.
     - DR-03
   * - ``top_evict_walk_race``
     - A dirty counter block is evicted while a miss on a sibling page walks
       to their shared parent, with slow node fetches.
     - DR-01
   * - ``top_key_reload_drain``
     - A slot is reloaded with reads and writes in flight. Requests before the
       handshake use the old key, requests at and after it are held and use
       the new key.
     - none
   * - ``top_dma_read_then_write``
     - A read burst, then a write burst to the same lines whose W data is held
       until the reads return.
     - DR-04
   * - ``top_key_mismatch_write``
     - A write with a foreign key ID is refused, and the owner's next read
       succeeds.
     - DR-05
   * - ``top_read_behind_write``
     - Reads behind a write to their line, with younger writes to the line
       queued behind them.
     - DR-06
   * - ``top_dn_error_retry``
     - Transient and permanent errors on data writes, write-backs and update
       fetches. Retries succeed, or the engine locks with ``DN_FATAL``.
     - DR-07
   * - ``top_dn_read_error``
     - Errors on passthrough reads, protected data reads and metadata fills,
       answered without lock or retry.
     - none
   * - ``top_init_twice``
     - Two initializations of one region use different majors.
     - DR-08
   * - ``top_warm_reset_clean``
     - Quiesce, warm reset, data key reload, and reads of data written before.
     - DR-09
   * - ``top_warm_reset_dirty``
     - Warm reset after writes without a quiesce. The tree is invalid and no
       tampering is reported.
     - DR-09
   * - ``top_read_after_aw_full``
     - With every write entry busy, an AW waits in the skid buffer and a later
       AR to its line returns the new data.
     - DR-11
   * - ``top_lock_quiesce``
     - A quiesce after a lock is granted without flush.
     - DR-12
   * - ``top_evict_refetch``
     - An evicted counter block, then an evicted node, is refetched after its
       write-back is acknowledged but before its update walk has reached the
       parent. No error.
     - DR-15
   * - ``top_replay_subtree_delayed``
     - A level-1 node, its parent and two pages below are replayed while level
       3 is delayed. Neither read returns OKAY.
     - DR-16
   * - ``top_overflow_retry_order``
     - A read busy during re-encryption and younger writes to its line. The
       read gets minor 0 and the writes minors 1 and 2 in order.
     - DR-17
   * - ``top_overflow_three_pages``
     - Three pages overflow in turn with reads of one ID spread over them.
       Everything completes within a bound.
     - DR-18
   * - ``top_overflow_stalled_counter``
     - A read of a page under re-encryption whose counter request is stalled
       behind another page's overflow. No error, correct data.
     - DR-19
   * - ``top_reenc_dn_error``
     - Transient and permanent read and write errors during re-encryption.
     - DR-20
   * - ``top_partial_write_dn_error``
     - Transient and permanent errors on the data read and MAC fill of a
       partial write.
     - DR-20
   * - ``top_lock_behaviour``
     - After each lock cause, refusals, in-flight lines, no write after the
       eighth cycle, passthrough still served, log and interrupts.
     - none
   * - ``top_refusals``
     - Every refusal reason, SLVERR, no downstream access, counters unchanged.
     - none
   * - ``top_unsupported``
     - FIXED bursts refused, exclusive accesses answered OKAY.
     - none

Coverage of the review and the corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every row of the design review is covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Row
     - Tests and runs
   * - DR-01
     - ``top_evict_walk_race``, ``walker_update_overwrite``
   * - DR-02
     - ``top_tree_mac_vectors``, ``top_replay_line_tree``
   * - DR-03
     - ``top_overflow_reads_in_flight``, ``ctr_cache_overflow``
   * - DR-04
     - ``top_dma_read_then_write``, ``front_alloc_order``
   * - DR-05
     - ``top_key_mismatch_write``, ``ctr_cache_key_mismatch``
   * - DR-06
     - ``top_read_behind_write``, ``tracker_same_line``
   * - DR-07
     - ``top_dn_error_retry``, ``arbiter_retry``
   * - DR-08
     - ``top_init_twice``, ``formal_no_pad_reuse``
   * - DR-09
     - ``top_warm_reset_clean``, ``top_warm_reset_dirty``
   * - DR-10
     - ``top_throughput``
   * - DR-11
     - ``top_read_after_aw_full``
   * - DR-12
     - ``top_lock_quiesce``, ``qchannel_sequence``
   * - DR-13
     - ``top_throughput``, ``top_read_latency``
   * - DR-14
     - ``synth_aes_lane``, ``top_read_latency``, ``top_idle_gating``
   * - DR-15
     - ``top_evict_refetch``, ``model_tree_walk``
   * - DR-16
     - ``top_replay_subtree_delayed``, ``walker_top_down_commit``,
       ``formal_verified_before_return``
   * - DR-17
     - ``top_overflow_retry_order``, ``model_counter_order``
   * - DR-18
     - ``top_overflow_three_pages``, ``model_counter_order``
   * - DR-19
     - ``top_overflow_stalled_counter``, ``model_counter_order``
   * - DR-20
     - ``top_reenc_dn_error``, ``top_partial_write_dn_error``

The corner cases of the requirements are covered by ``top_replay_line_tree``
(a replayed line with its old MAC and counter, caught at the tree),
``top_splice_lines`` (two spliced lines), ``top_overflow_reads_in_flight``
(a minor overflow with reads to the page in flight), ``top_evict_walk_race``
(a dirty counter eviction racing a walk to its parent) and
``top_key_reload_drain`` (a key slot reloaded while its traffic drains).

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_cold_reset_idle``
     - Cold reset alone with no traffic. Outputs during reset and every
       register's reset value after it.
   * - ``top_cold_reset_traffic``
     - Cold reset alone at a random cycle of random traffic, then bring-up and
       traffic again.
   * - ``top_warm_reset_idle``
     - Warm reset alone with no traffic. Retained state kept, the rest
       cleared.
   * - ``top_warm_reset_traffic``
     - Warm reset alone at a random cycle of random traffic, with the clean
       flag set and clear.
   * - ``top_both_resets``
     - Both resets together, and each asserted while the other is.
   * - ``top_reset_first_cycle``
     - An AXI read, an AXI write, an APB access and a key load presented in
       the first cycle after each reset, each served as specified.

Measured targets
----------------

Each of these tests prints the figure it measured and fails below the target.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Measurement
   * - ``top_throughput``
     - A 64 KiB region is read once to fill the counter and MAC caches. Then
       2048 lines of that region are read as two-line bursts over 16 IDs with
       R always ready and the default DRAM timing. The test counts R beats
       from the first to the last beat of this phase and checks no metadata
       traffic and at least 0.95 beats per cycle.
   * - ``top_read_latency``
     - After the same warm-up, 256 single-line reads are issued one at a
       time. For each line the test counts cycles from the cycle its last
       downstream R beat is accepted to the cycle its first upstream R beat is
       valid, and checks that the maximum is at most 10. A second phase with
       eight reads outstanding on eight IDs reports the same figure without
       a limit.
   * - ``top_meta_traffic_read``
     - A 64 MiB window is initialized, which leaves the caches cold, and 1 MiB
       from its start is read as 8-line bursts. Metadata bytes counted on the
       master port, including the final flush, must be at most 16% of the data
       bytes.
   * - ``top_meta_traffic_write``
     - The same with full-line writes, at most 30%. Until the Q-channel lands
       the final flush cannot be run, and the result is reported as partial.
   * - ``top_idle_gating``
     - Read traffic after initialization stops, so no background work
       remains. From the first idle cycle, the AES lane, GHASH and walker
       clock-gate enables must all be low within 16 cycles, and RAM enables
       low in every idle cycle without an access. A second phase with write
       traffic uses ``o_qactive`` to find the first idle cycle once the
       Q-channel lands.

Formal proofs and models
------------------------

The properties below run under SymbiYosys at small sizes (a 4-entry tracker,
two-way caches with two sets, two walk slots) with ``make formal``, and each is
also a concurrent assertion checked in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Run
     - Property
   * - ``formal_tracker_order``
     - No entry is lost or duplicated, and a same-line read after a write
       returns the new data.
   * - ``formal_counter_overflow``
     - Minors only increase, and an overflow bumps the major, clears the
       minors and re-encrypts exactly the other lines.
   * - ``formal_no_pad_reuse``
     - No (key, IV) pair is used twice for encryption, initialization
       included.
   * - ``formal_verified_before_return``
     - No data is returned unless its chain is verified to the on-chip
       levels.
   * - ``formal_walk_bound``
     - Every walk finishes within a stated bound, given bounded DRAM latency.
       The proof's depth is stated with its result.

Two Murphi models run with ``make model``, outside CI. ``model_tree_walk``
covers the counter cache, write-back buffer, walker and node cache with
eviction, refetch, replay and delayed fetches. ``model_counter_order`` covers
the tracker's counter channel, busy answers, retries and re-encryption. Each
counterexample they find becomes a top-level test.

Runs outside the tests
~~~~~~~~~~~~~~~~~~~~~~

``synth_aes_lane`` synthesizes one AES lane and the GHASH unit on their own at
the slow corner and reports the slack at 2.60 ns at two rounds per stage
(DR-14).

Cover points
------------

Coverage must reach 90% of lines and branches, and every cover point below must
be hit by at least one test.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``cp_same_cycle_ar_aw``
     - AR and AW to one line are accepted in one cycle.
   * - ``cp_read_before_wdata``
     - A read waits for the W data of an older write to its line.
   * - ``cp_overlap_hold``
     - The front end holds an AR or AW for an unallocated overlap.
   * - ``cp_tracker_full``
     - All read entries, or all write entries, are in use.
   * - ``cp_ctr_merge``
     - A counter request joins an outstanding fill.
   * - ``cp_walk_merge``
     - Two walks wait on one node.
   * - ``cp_walk_stop_level``
     - A walk stops at a cached ancestor, for each level 1 to 5, and at the
       on-chip level 6.
   * - ``cp_dirty_ctr_evict``
     - A dirty counter block is evicted.
   * - ``cp_dirty_node_evict``
     - A dirty node is evicted.
   * - ``cp_expected_overwrite``
     - An update walk replaces a waiting slot's expected MAC.
   * - ``cp_refetch_wait``
     - A fetch waits for a write-back and its parent update.
   * - ``cp_busy_retry``
     - An entry gets busy and retries.
   * - ``cp_reenc_discard``
     - An entry without a counter copy discards its fetch when re-encryption
       ends.
   * - ``cp_second_overflow_wait``
     - An overflow waits for the engine to finish another page.
   * - ``cp_key_hold``
     - A request is held for a slot reload.
   * - ``cp_refuse_reason``
     - Each refusal reason occurs.
   * - ``cp_error_cause``
     - Each logged cause occurs, and each tree level 1 to 6.
   * - ``cp_retry_count``
     - A downstream transaction succeeds after 1, 2, 3 and 4 retries, and
       fails after the last.
   * - ``cp_mac_partial_wb``
     - A MAC line is written back with partial strobes.
   * - ``cp_dn_interleave``
     - Downstream R beats of two IDs arrive interleaved.
   * - ``cp_aes_all_lanes``
     - All three AES lanes accept a block in one cycle.
   * - ``cp_aes_low_class_slot``
     - A lower AES client is served by its guaranteed slot while the tracker
       requests.
   * - ``cp_quiesce``
     - A quiesce is granted, denied, and granted while locked.
   * - ``cp_warm_clean``
     - A warm reset finds the clean flag set, and clear.
   * - ``cp_idle_gated``
     - All three clock-gate enables are low together.

Mutants
-------

``make mutants`` applies 30 one-line faults, shared among the units as in
``dv/mutants/README.rst``, to copies of the RTL, and runs the test named for
each. Every mutant must be killed by the tests above, or be shown equivalent,
with at most two waived.
