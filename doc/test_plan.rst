Test plan
=========

Testbench
---------

The block is verified against one transaction-level reference model written
from the interface specification. The model lives in the scenario generator
``dv/gen/gen_top_cases.py``. It holds the plaintext of every line, the major and
minor counters and key ID of every page, the major high-water mark, the key
slots, the lock and the error log, and it applies line reads and writes in
acceptance order as the specification's same-line rule defines. Ciphertext,
tags and tree MACs come from Python's cryptography package (AESGCM and AES).
The generator writes each scenario with everything the model expects to
``dv/tests/cases``, and ``make cases`` regenerates the files. The top-level
testbench only drives the ports and compares, so expected values never come
from the design. ``dv/top/README.rst`` describes its parts, the DRAM model and
the scenario operations.

The unit testbenches check their unit against models written in the testbench
itself. Where they need the cipher they use the testbench crypto package in
``dv/common``, which ``tb_crypto_model`` checks against vectors from Python's
cryptography package.

Where the specification leaves an order free, the model accepts every allowed
outcome. This covers responses of different IDs, lines in flight when the
engine locks, the boundary of an initialization command, and the order of
downstream transactions. Metadata write-backs are not predicted one by one.
Instead the testbench compares the metadata image in DRAM where the
specification fixes it, after a whole-window initialization and after a
granted quiesce. In every test without an attack or an injected downstream
error, any logged error, lock or unexpected SLVERR fails the test.

Each test prints its progress as it runs and ends with ``TEST PASSED`` or a
failure message. Random tests run on the fixed seeds listed in ``tests.txt``.

Results
-------

The result columns below give the outcome of the last ``make test`` on the
committed design, in which every run passed except the known issues of
``dv/known_issues.txt``, each with its reason. A test passes only when it
passes on every seed. A test marked planned does not exist yet.

Unit tests
----------

Only the hardest units get a testbench of their own. Each drives the unit's
channels from ``ume_pkg`` with random stalls on every ready and valid, and
most of them reset the unit in the middle of traffic.

.. list-table::
   :header-rows: 1
   :widths: 24 10 52 14

   * - Test
     - Unit
     - Checks
     - Result
   * - ``tb_crypto_model``
     - dv/common
     - The testbench crypto package against AES and AESGCM vectors.
     - passes
   * - ``aes_lane_vectors``
     - crypto
     - One lane at two and at one rounds per stage against AES vectors, one
       block per cycle, and the clock enable after the last block.
     - passes
   * - ``aes_pool_order``
     - crypto
     - Jobs from every client on every lane, reset with results in flight,
       lane clock enables, and the share of each client under a flood.
     - passes
   * - ``ghash_vectors``
     - crypto
     - Line and node passes against GHASH values, one pass per cycle, reset
       with results in flight, the clock enable.
     - passes
   * - ``key_table_load``
     - crypto
     - Slot and tree key loads, a refused load, key and power reads, a reload
       while flows use the slot, and a warm reset in the middle of a load.
     - passes
   * - ``ctr_basic``
     - meta
     - Counter cache at full geometry with light traffic, answers in arrival
       order per page, one metadata-change pulse per answered increment.
     - passes
   * - ``ctr_evict``
     - meta
     - A tiny counter cache with evictions, refetch races, full MSHRs and full
       waiter lists.
     - passes
   * - ``ctr_overflow``
     - meta
     - Minors near 127, overflows, busy pages and owed retries with a record
       for every page.
     - passes
   * - ``ctr_spill``
     - meta
     - As ``ctr_overflow`` with two page records, so the spare record takes
       the rest.
     - passes
   * - ``ctr_race``
     - meta
     - Slow update walks and fast write-backs, so refetches meet their own
       eviction.
     - passes
   * - ``ctr_reset``
     - meta
     - Reset in the middle of traffic, then traffic again.
     - passes
   * - ``ctr_errors``
     - meta
     - Fill and write-back errors with retries, a write-back that always
       fails, failed verifies.
     - passes
   * - ``ctr_keys_inv``
     - meta
     - Key mismatches leave the block unchanged, then a page range is
       invalidated and reused.
     - passes
   * - ``ctr_lru``
     - meta
     - Dirty blocks of one set under pressure from newer blocks.
     - passes
   * - ``ctr_stream``
     - meta
     - Every page of a 4 MiB window incremented in order at full geometry.
     - passes
   * - ``mac_basic``, ``mac_evict``, ``mac_errors``, ``mac_reset``,
       ``mac_inv``, ``mac_stream``
     - meta
     - MAC cache at full and tiny geometry: partial lines, write allocation
       without a fetch, merges on read and eviction, fill and write-back
       errors, reset, invalidation and a stream over 1024 MAC lines.
     - passes
   * - ``walker``
     - tree
     - Verify walks to the on-chip level and to a cached node, merged walks,
       tampered blocks and nodes, read errors, update walks with failing
       fetches, a replay with a delayed level-3 fetch, the overwrite of a
       waiting expected MAC, racing update and verify walks, flush, reset,
       and initialization walks with the region drop over one page, a region
       across level-1 and level-2 node boundaries and the window's last pages.
     - passes
   * - ``walker_small``
     - tree
     - The same steps with a node cache of two sets of four ways.
     - passes
   * - ``tree_top``
     - tree
     - On-chip node and entry writes, the high-water mark, flags, the error
       log and lock, retained state under the warm reset, the cold reset.
     - passes
   * - ``front_end``
     - front
     - Burst splitting, each refusal reason, the key slot hold on reload,
       a second reload of a slot with requests held through the first, both
       overlap holds and a read behind a write without data, random bursts
       with reloads, answers out of order across IDs, reset in the middle of
       traffic.
     - passes
   * - ``tracker``
     - front
     - Protected and passthrough reads and writes against sealed lines,
       random traffic, tamper, downstream errors with retry and fatal,
       counter errors and key mismatch, an overflow with traffic on the page,
       requests behind retries, writes under lock, reset, single and streamed
       reads, partial protected writes, read bursts of one ID answered back
       to back while other IDs overtake, and the write latency for the
       record.
     - passes
   * - ``dn_arbiter``, ``dn_arbiter_full``
     - dn
     - Random traffic, metadata credits under slow reads, write shares, the
       lock with writes to every region, reset under traffic, at a small and
       at full size.
     - passes
   * - ``regs``
     - regs
     - Reset values, access rules, status and error log view, configuration
       kept by the warm reset, interrupts, the initialization command with
       starts while busy and in the last busy cycle, statistics with
       saturation and events around a clearing write, the quiesced status bit,
       reset in the middle of an access.
     - passes
   * - ``qchannel``
     - regs
     - The Q-channel controller against a model of the caches and walker:
       QACCEPTn in reset, a denial while initialization runs, the drain, the
       flush order, the drops, CLEAN, a locked engine, a lock in mid-flush
       and a warm reset in the stopped state.
     - passes
   * - ``init``, ``init_large``, ``init_arbiter``
     - init
     - Whole-window commands compared line by line, refusals, transient and
       persistent write errors, a lock in the middle and at the end, reset
       during a command, with and without the downstream arbiter.
     - passes
   * - ``init_partial``
     - init
     - Regions of one page, across level-1 and level-2 node boundaries and
       at the window's end, compared line by line with their update walks,
       region refusals, a start while a command runs.
     - passes
   * - ``reenc_clean``, ``reenc_stall``, ``reenc_tamper``,
       ``reenc_dn_retry``, ``reenc_read_fatal``, ``reenc_write_fatal``,
       ``reenc_lock``, ``reenc_hold``, ``reenc_reset``, ``reenc_lock_wait``,
       ``reenc_mac_error``, ``reenc_mac_error_next``, ``reenc_two_slots``
     - reenc
     - Clean pages back to back, heavy stalls, a tampered line or tag,
       transient and permanent read and write errors, a lock in the middle of
       a page and while old copies wait, a long wait on old copies, reset in
       the middle of a page, failed tag fills.
     - passes
   * - ``wrappers``
     - lib
     - RAM wrappers, the clock gate and the synchronizer.
     - passes
   * - ``qchannel_sequence``
     - regs
     - Grant after drain and flush, deny during initialization, locked grant,
       exit, reset into the stopped state.
     - planned

Top-level tests
---------------

Normal operation
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Test
     - Checks
     - Result
   * - ``top_passthrough``
     - Passthrough bursts before setup and around a configured window,
       refusal of the metadata region and of FIXED bursts, the DRAM image.
     - passes
   * - ``top_bringup``
     - Refusals before the tree, key loads, whole-window initialization, the
       whole metadata image against the model, frozen layout registers,
       writes and read-back, refusals.
     - passes
   * - ``top_cipher_vectors``
     - The worked examples of the specification, byte for byte on both ports.
     - passes
   * - ``top_random``
     - Random protected and passthrough bursts on many IDs with backpressure
       on every channel.
     - passes
   * - ``top_bursts``
     - Multi-line INCR, narrow, unaligned and WRAP reads, with passthrough
       mixed in.
     - passes
   * - ``top_per_id_order``
     - R and B order per ID across protected and passthrough lines with
       memory reordering, and same-line order.
     - passes
   * - ``top_same_cycle_ar_aw``
     - AR and AW to one line in the same cycle. The read returns the new
       data.
     - passes
   * - ``top_partial_write``
     - Read-modify-write of partial and narrow protected writes, and a
       partial write over a tampered line.
     - fails, known issue
   * - ``top_init_partial``
     - Initialization of a sub-region for another key ID with traffic
       outside the region.
     - fails, known issue
   * - ``top_partial_merge``
     - Partial lines of every narrow size, unaligned INCR starts, the first
       and last lines of INCR and WRAP bursts and sparse strobes merged into
       the old data, read back at once, stored under the next minor, and
       their tags compared in DRAM once the MAC lines are evicted. Then a
       one-byte write over a tampered line fails, logs and locks.
     - fails, known issue
   * - ``top_partial_after_write``
     - Partial and narrow writes behind a full write of the same line, with
       its B or the write data held, behind a refused write, and a full
       write behind a partial one.
     - fails, known issue
   * - ``top_partial_overflow``
     - A partial write that overflows its page's minor counter, with reads
       of every line of the page in flight before and after it.
     - fails, known issue
   * - ``top_partial_tree_fail``
     - A line, its MAC line and its counter block replayed after they have
       left the caches, then a partial write of the line. It fails at
       level 1 with ``TREE_MAC``, locks, and writes nothing to the line.
     - fails, known issue
   * - ``top_wrap_first_line_twice``
     - WRAP bursts whose last beats come back to their first line, which is
       written once, as a full line when every strobe is set.
     - fails, known issue
   * - ``top_random_partial``
     - As ``top_random``, with protected write bursts of every size and
       kind and random strobes. WRAP bursts over several lines start at a
       line, so none comes back to its first line.
     - fails, known issue
   * - ``top_random_latency``
     - The traffic of ``top_random`` with a random latency for every DRAM
       read (4 to 300 cycles) and write response (2 to 150 cycles), drawn
       from a fixed seed.
     - passes
   * - ``top_overtake_cold_walk``
     - Reads and then writes of one ID to lines whose metadata is cached
       finish ahead of an older request of another ID that walks a cold
       counter block and cold level-1 and level-2 nodes. The log gives how
       long the cached requests waited.
     - fails, known issue
   * - ``top_write_latency``
     - Prints the cycles from the last W beat to B of single-line writes
       with counter and MAC hits, split at the memory. The requirements set
       no target for it.
     - passes
   * - ``top_tree_mac_vectors``
     - Tree MACs in DRAM against the worked example and generated nodes.
     - planned
   * - ``top_init_with_traffic``
     - Requests to the region before, at and after the start.
     - planned
   * - ``top_apb_registers``
     - Locked configuration and interrupts through the ports. Reset values and
       the PSLVERR cases are already checked by ``top_reset_first_cycle``.
     - planned
   * - ``top_refusals``, ``top_unsupported``
     - Every refusal reason with no downstream access, and exclusive
       accesses answered OKAY.
     - planned

Review rows and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The design review names, for each of its rows, the tests and runs that cover
it. The corner cases of the requirements are covered by
``top_replay_line_tree`` (a replayed line with its old MAC and counter,
caught at the tree), ``top_splice_lines`` (two spliced lines),
``top_overflow_reads_in_flight`` (a minor overflow with reads to the page in
flight), ``top_evict_walk_race`` (a dirty counter eviction racing a walk to
its parent) and ``top_key_reload_drain`` (a key slot reloaded while its
traffic drains).

.. list-table::
   :header-rows: 1
   :widths: 30 46 10 14

   * - Test
     - Checks
     - Rows
     - Result
   * - ``top_replay_line_tree``
     - A data line, its MAC line and its counter block are replayed after
       they have left the caches. The read fails at level 1 with
       ``TREE_MAC``. Replays of node levels are not run yet.
     - DR-02
     - passes
   * - ``top_tamper_line``
     - One ciphertext bit flipped in DRAM. The read fails with ``DATA_TAG``
       and the engine locks.
     - none
     - passes
   * - ``top_splice_lines``
     - Two data lines swapped in DRAM with their tags.
     - none
     - passes
   * - ``top_lock_behaviour``
     - After a lock, protected lines are refused with no DRAM access,
       passthrough is served, the log clears while the lock stays, and a tree
       key load is refused.
     - none
     - passes
   * - ``top_overflow_reads_in_flight``
     - Reads of every line of a page around its 128th write, and the page
       stored under the new major afterwards.
     - DR-03
     - passes
   * - ``top_overflow_retry_order``
     - A read busy behind an overflow and two younger writes to its line.
     - DR-17
     - passes
   * - ``top_overflow_three_pages``
     - Three overflows with reads of one ID spread over the pages.
     - DR-18
     - passes
   * - ``top_overflow_stalled_counter``
     - A read of a page under re-encryption allocated while a second overflow
       waits.
     - DR-19, DR-25
     - passes
   * - ``top_reenc_dn_error``
     - Transient and permanent read and write errors during re-encryption.
     - DR-20
     - passes
   * - ``top_partial_write_dn_error``
     - Transient and permanent errors on the old line and MAC fill of partial
       writes.
     - DR-20
     - fails, known issue
   * - ``top_evict_walk_race``
     - A fill that evicts a dirty counter block races a walk of a sibling
       page to their parent.
     - DR-01
     - passes
   * - ``top_update_overwrites_sampled_expected_mac``
     - A refetch whose walk has sampled the old parent entry, swept over the
       delay.
     - DR-01
     - passes
   * - ``top_evict_refetch``
     - Dirty counter blocks under one level-1 node with slow node fetches,
       pushed out and read at once.
     - DR-15
     - passes
   * - ``top_ctr_refetch_races_update_walk``
     - A counter block refetched while its update walk waits for the parent,
       swept over the delay.
     - DR-15
     - passes
   * - ``top_node_refetch_races_update_walk``
     - A level-1 node refetched while level-2 node 0 is held, swept over the
       delay. Level-2 node 0 is evicted through its own node cache set.
     - DR-15
     - passes
   * - ``top_replay_subtree_delayed``
     - Two pages, a level-1 node and its parent replayed while level 3 is
       late. Neither read returns OKAY.
     - DR-16
     - passes
   * - ``top_ctr_waiters_drain_back_to_back``
     - Waiters on an evicted counter block drain in consecutive cycles, and a
       read arrives as the MSHR drains.
     - DR-22
     - passes
   * - ``top_ctr_update_meets_expected_in_flight``
     - A refetch one cycle at a time after the eviction, so the update meets
       an expected MAC in flight.
     - DR-21
     - passes
   * - ``top_fill_evicts_draining_block``
     - Fills of two blocks of one full counter set meet while four waiters of
       one of them drain, swept over eight offsets.
     - DR-24
     - passes
   * - ``top_key_reload_drain``
     - A slot reloaded with traffic of two key IDs in flight.
     - none
     - passes
   * - ``top_dma_read_then_write``
     - Write data held until the earlier reads of its lines return.
     - DR-04
     - passes
   * - ``top_key_mismatch_write``
     - A write with a foreign key ID is refused and leaves the counter.
     - DR-05
     - passes
   * - ``top_read_behind_write``
     - Reads behind a write whose data is held, younger writes behind them.
     - DR-06
     - passes
   * - ``top_read_copy_behind_writes``
     - A read between two writes of its line with the first B held.
     - DR-06
     - passes
   * - ``top_dn_error_retry``
     - Protected writes retried up to four times, and one that fails every
       attempt and locks.
     - DR-07
     - passes
   * - ``top_dn_read_error``
     - Errors on passthrough reads and writes, protected data reads and
       metadata fills, answered without lock or retry.
     - none
     - passes
   * - ``top_init_twice``
     - A second whole-window initialization uses the next major.
     - DR-08
     - passes
   * - ``top_read_after_aw_full``
     - More writes than write entries with held data, and a read of a waiting
       AW's line.
     - DR-11
     - passes
   * - ``top_warm_reset_clean``
     - Quiesce, warm reset, key reload, and reads of data written before.
     - DR-09
     - passes
   * - ``top_warm_reset_dirty``
     - A quiesce sets ``CLEAN``, a write clears it, and a warm reset in the
       middle of write traffic then drops the tree with no tamper report.
       Refusals until a new initialization, then traffic.
     - DR-09
     - fails, known issue
   * - ``top_lock_quiesce``
     - A quiesce after a lock is granted without a flush.
     - DR-12
     - passes

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Test
     - Checks
     - Result
   * - ``top_cold_reset_traffic``
     - Cold reset alone with traffic in flight, requests waiting for the first
       cycle after it, then bring-up and traffic again.
     - passes
   * - ``top_warm_reset_traffic``
     - The same with the warm reset, the tree key kept.
     - passes
   * - ``top_reset_first_cycle``
     - Register reset values, PSLVERR, read-only and reserved bits, strobes,
       then each reset while idle with an AXI read and write, an APB access
       and a key load presented in the first cycle after it.
     - passes
   * - ``top_cold_reset_idle``, ``top_warm_reset_idle``, ``top_both_resets``
     - Each reset alone with no traffic, and both resets together.
     - planned
   * - ``top_warm_reset_first_access``
     - Warm reset alone in the middle of traffic. Passthrough and protected
       lines, an APB read and a key load in the first cycle after it, then
       the kept registers, the statistics, the Q-channel pins and a new
       initialization.
     - fails, known issue
   * - ``top_cold_reset_first_access``
     - The same with the cold reset, where every address is passthrough.
     - passes

Q-channel, initialization and key reload
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Test
     - Checks
     - Result
   * - ``top_quiesce_traffic``
     - A quiesce with reads, writes and a re-encryption in flight. Every
       accepted burst completes before the grant, the key port stays closed,
       ``CLEAN`` and ``QUIESCED`` are set, the metadata image is whole and the
       flush is counted in the statistics. Requests wait for the exit, and
       ``CLEAN`` holds until the first write.
     - fails, known issue
   * - ``top_quiesce_init_deny``
     - A quiesce during a whole-window initialization is denied, ``QDENY``
       holds until ``QREQn`` rises, traffic is served meanwhile and an
       initialization start is refused.
     - passes
   * - ``top_quiesce_replay_warm``
     - A line, its MAC line, counter block and level-1 to level-5 nodes
       rolled back while quiesced, then a warm reset. The read fails with
       ``TREE_MAC`` at level 6.
     - fails, known issue
   * - ``top_init_one_page``
     - One page initialized for another key ID while it is re-encrypted, with
       requests to it before and during the command and traffic to the pages
       around it.
     - fails, known issue
   * - ``top_init_straddle``
     - A region across a level-1 and a level-2 node edge with traffic around
       it, then a replay of a line from before the command, with its MAC line
       and counter block, caught at level 1.
     - fails, known issue
   * - ``top_init_window_end``
     - The last pages of a window whose last level-1 node is partly outside
       it, with traffic before the region and past the window end, then a
       replay of a data line from before the command, caught at its tag.
     - fails, known issue
   * - ``top_key_reload_owner``
     - The slot of the window's owner reloaded with its own, another key ID
       and passthrough in flight. Later requests use the new key, and a line
       written under the old key then fails its tag and locks.
     - passes
   * - ``top_key_reload_held_twice``
     - Writes accepted after one reload's handshake and still held when a
       second reload of the slot is taken. Each is stored under the key that
       its acceptance cycle names.
     - fails, known issue

Measured targets
~~~~~~~~~~~~~~~~

Each of these tests prints the figure it measured and fails when the target
is missed. The README gives the figures.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Test
     - Measurement
     - Result
   * - ``top_throughput``
     - After a warm pass over 64 KiB, protected R beats per cycle with no
       metadata traffic.
     - passes
   * - ``top_read_latency``
     - After the same warm-up, the cycles from the last downstream R beat of
       a line to its first upstream R beat over 256 single reads.
     - passes
   * - ``top_meta_traffic_read``
     - Metadata bytes over data bytes for 1 MiB of sequential reads from cold
       caches.
     - passes
   * - ``top_meta_traffic_write``
     - The same for writes, with the final flush.
     - passes
   * - ``top_idle_gating``
     - The AES, GHASH and walker clock-gate enables after 16 idle cycles,
       and all of them high in reset.
     - passes

Formal proofs
-------------

The tracker proof in ``formal/tracker`` runs a tracker of two read and two
write entries on one protected and one passthrough line, with stand-ins for
the counter cache, MAC cache, AES pool and GHASH unit that answer at once. It
runs outside CI with ``sby -f formal/tracker/tracker.sby``. Every task passed
on the committed design.

.. list-table::
   :header-rows: 1
   :widths: 12 14 58 16

   * - Task
     - Depth
     - Property
     - Result
   * - ``order``
     - BMC, 21
     - No completion without an allocation, and a read fetches only after the
       writes allocated before it have landed.
     - passes
   * - ``data``
     - BMC, 16
     - Reads return, in order, the data of the last write allocated before
       them (three reads and two writes).
     - passes
   * - ``live``
     - BMC, 36
     - With a responsive environment the oldest read and the oldest write
       leave within 32 cycles.
     - passes
   * - ``reach``
     - cover, 20
     - A protected and a passthrough read return written data.
     - passes

The proofs below are planned. Each will also run as a concurrent assertion
in simulation.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Run
     - Property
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

Protocol models
---------------

``make model`` runs the two Murphi models of ``dv/model`` outside CI.
``doc/protocol_model.rst`` gives the size of each configuration, what the
models leave out and the test that each counterexample became. In the last
run every configuration of the first group passed, and every configuration of
the second group failed with its expected message. The two long
configurations (``tree_long`` and ``line_errors_long``) were not run.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Runs
   * - Must pass
     - ``tree``, ``tree_merge``, ``reenc``, ``reenc_long``, ``order``,
       ``overflow_chain``, ``line_errors``, ``pipeline``
   * - Earlier rule, must fail
     - ``tree_no_snoop``, ``tree_refetch_early``,
       ``tree_node_refetch_early``, ``tree_install_early``,
       ``reenc_busy_at_alloc``, ``reenc_busy_retry``, ``reenc_busy_hold``,
       ``reenc_owed_any``, ``reenc_no_discard``, ``reenc_inc_before_key``,
       ``order_late_copy``, ``overflow_chain_plan``, ``line_errors_skip``,
       ``partial_errors_skip``, ``pipeline_no_forward``,
       ``pipeline_snoop_settled``

The models check the counter cache's owed-retry rule as the specification
states it, except for the spare record, which only the tests reach.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the tests named in the row until one fails. The rows are
shared among the units as ``dv/mutants/README.rst`` fixes. In the last run 29
mutants were killed and one survivor is waived, within the limit of two.

.. list-table::
   :header-rows: 1
   :widths: 12 18 50 20

   * - Unit
     - Rows
     - Killed by
     - Result
   * - crypto
     - M15 to M19
     - ``key_table_load``, ``aes_pool_order``, ``aes_lane_vectors``
     - all killed
   * - meta
     - M10 to M14
     - ``ctr_evict``, ``ctr_basic``, ``mac_evict``
     - M12 waived as equivalent, the rest killed
   * - tree
     - M27 to M30
     - ``walker``
     - all killed
   * - front
     - M22 to M26
     - ``front_end``, ``tracker``
     - all killed
   * - reenc
     - M20, M21
     - ``reenc_clean``, ``reenc_mac_error_next``
     - all killed
   * - dn
     - M01 to M03
     - ``dn_arbiter``
     - all killed
   * - regs
     - M04 to M06
     - ``regs``
     - all killed
   * - init
     - M07 to M09
     - ``init``
     - all killed

M12 changes the fetch pick of the write-back buffer, which is used only while
no fetch is active, where both compares choose alike. ``waivers.txt`` records
the equivalence proof.

Coverage and cover points
-------------------------

Line and branch coverage is not run yet. The target is 90% of the RTL's lines
and branches, with every exclusion given a reason, and every cover point below
hit by at least one test. The cover points are planned.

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
   * - ``cp_owed_retry_order``
     - A request to a page that owes retries is answered busy behind the
       oldest owed retry.
   * - ``cp_reenc_discard``
     - An entry without a counter copy discards its fetch when re-encryption
       ends.
   * - ``cp_second_overflow_wait``
     - An overflow waits at the increment for the engine.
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

Runs outside the tests
----------------------

Each unit is synthesized alone at the slow corner against the 2.60 ns clock
with ``make synth-unit UNIT=<module>``, and the README lists the worst slack
of each. The AES lanes run one round per stage, because two rounds per stage
missed the clock when ``make synth`` timed the whole design (DR-14). The whole
design has not been placed or routed.
