Test plan
=========

Testbench
---------

The block is verified against one transaction-level reference model written
from the interface specification. The model lives in the scenario generator
``dv/gen/gen_top_cases.py``. It holds the plaintext of every line, the
counter line of every two pages with both page entries (major, key ID, base
and written bits) and the extension entries, the major high-water mark, the
key slots, the lock and the error log. It applies line reads and writes in
acceptance order as the specification's same-line rule defines, and steps,
rebases and overflows its counter lines by the specification's counter
updates. At every barrier it checks each counter line against the format's
rules and every minor and major against a plain count of the writes to each
line. Ciphertext, tags and tree MACs come from Python's cryptography package
(AESGCM and AES), and the generator checks its metadata addresses, tree MAC
and counter updates against the specification's worked examples before it
writes anything. The top-level tests of compressed counters are written by
``dv/gen/gen_cc_cases.py``, which uses the same model.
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
engine locks, the boundary of an initialization command, the order of
downstream transactions, and the order of increments of different lines in
flight together.

The bursts between two syncs of a scenario form one group in flight. When the
order of a group's increments could change where the entries of a counter
line lie, the model leaves that counter line and the nodes above it
unpredicted until its extension is empty again. The ``UNEVEN`` count is left
unpredicted while it could differ. A minor-limit overflow in a group with
writes to other lines of its page also leaves all four counter statistics
unpredicted. The generator refuses a group in which an entries-full overflow
could happen, so a scenario that reaches it writes the lines one at a time.
Reads are predicted in every case, because same-line order fixes the data
that a read returns. In the committed scenarios the metadata comparison
skipped no image for this reason.

Metadata write-backs are not predicted one by one.
Instead the testbench compares the metadata image in DRAM where the
specification fixes it, after a whole-window initialization and after a
granted quiesce. In every test without an attack or an injected downstream
error, any logged error, lock or unexpected SLVERR fails the test.

Most tests of the engine's background work also run the testbench's wake
check, which their file lists turn on. Once ``o_qactive`` has shown an idle
cycle, the check fails the run when work starts before any input arrives, so
it catches an idle indication while a re-encryption, write-back or retry is
still owed.

Each test prints its progress as it runs and ends with ``TEST PASSED`` or a
failure message. Random tests run on the fixed seeds listed in ``tests.txt``.

Results
-------

The result columns below give the outcome of the last ``make test`` on the
committed design, run by ``.ci/run`` from a clean clone of commit fde491d,
whose RTL and tests are those of the committed design. It passed all 388 runs
of tests and seeds apart from ``top_tc_throughput_512``, which
``dv/known_issues.txt`` lists. A test passes only when it passes on every
seed. A test marked planned does not exist yet.

Unit tests
----------

Only the hardest units get a testbench of their own. Each drives the unit's
channels from ``ume_pkg`` with random stalls on every ready and valid, and
most of them reset the unit in the middle of traffic. The initialization and
re-encryption testbenches share one AES pool and one GHASH stand-in, and the
two metadata cache testbenches share one DRAM stand-in, all in
``dv/unit/common``. The tracker and walker testbenches keep stand-ins of
their own, because they answer in a fixed order or check the requests.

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
   * - ``aes_sbox_table``
     - crypto
     - The S-box against the table of FIPS-197, section 5.1.1, for all 256
       inputs, with the result in the standard basis and in the tower field.
     - passes
   * - ``aes_lane_vectors``
     - crypto
     - One lane at two and at one rounds per stage against AES vectors, one
       block per cycle, the shortest latency from input to result (6 and 11
       cycles), and the clock enable after the last block.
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
     - Bases near 127, overflows, busy pages and owed retries with a record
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
     - Key mismatches leave the counter line unchanged, then a region with an
       edge line at each end is invalidated, the edge lines stay cached, and
       the region is reused with new lines.
     - passes
   * - ``ctr_lru``
     - meta
     - Dirty counter lines of one set under pressure from newer lines.
     - passes
   * - ``ctr_stream``
     - meta
     - Every page of an 8 MiB window incremented in order at full geometry.
     - passes
   * - ``ctr_pages``
     - meta
     - One page of a counter line under re-encryption while the other page is
       read and written back to back and never answered busy, then the owed
       retries once the re-encryption ends.
     - passes
   * - ``ctr_format``
     - meta
     - Whole-page passes that rebase once each, hot lines that take entries,
       the specification's update example, the extension filled from both
       pages until a 15th line overflows its page by the entries-full cause,
       lines run into the minor limit, and back-to-back writes of one line
       and of both pages from a hit and from a miss. The four counter
       statistics are checked against the testbench's count.
     - passes
   * - ``ctr_edge``
     - meta
     - Edge pages of initialization on a cached and on a missed counter line,
       with the other page read while the fetch is out, fetches retried after
       downstream errors, retries spent with the downstream-fatal cause, a
       failed check, a tracker fill that fails before an edge fetch, and the
       other page under re-encryption. An invalidate from an odd page to an
       odd end keeps both edge lines, and a region that ends at an odd window
       end takes the last line whole.
     - passes
   * - ``ctr_split_join``
     - meta
     - A read that joins an MSHR while the MSHR's last waiter moves through
       the update stage, swept from 0 to 80 cycles behind the first read of
       a freshly invalidated line: each read answered once, the line fetched
       once (from the protocol model's split-stage variant).
     - passes
   * - ``ctr_split_two_misses``
     - meta
     - Misses on both pages of one line 0 to 8 cycles apart, alone and 0 to
       8 cycles behind a hit on another line: one MSHR and one fetch.
     - passes
   * - ``ctr_split_hit_fill``
     - meta
     - A read of a dirty, least recently used line 0 to 80 cycles behind a
       miss whose fill evicts it: right answers, at most one write-back that
       holds the increment, and a refetch exactly when the read came after
       the write-back. Both outcomes must be reached.
     - passes
   * - ``ctr_sweep_fill``
     - meta
     - A counter cache of two sets, with a dirty region line as the least
       recently used way of a set and a dirty line outside the region beside
       it. The verify answer of a miss on a third line of the set is released
       from 12 cycles before to 12 cycles after a drop of the region or a
       flush starts, one cycle apart, in each set. A dropped line is never
       written back once the drop has finished and is fetched again when
       read, the flush writes each dirty line back exactly once, no other
       line leaves the cache or loses an increment, and every sweep finishes.
       The victim must be evicted ahead of the drop in some runs and dropped
       in others. Two sets are used because an install can only start before
       a drop steps its first set, so only the first two sets it steps can
       meet the choice of a victim, and only with two sets does the drop end
       ahead of the write-back of such a victim.
     - passes
   * - ``ctr_busy_open_clear``
     - meta
     - A page outside a drop overflows early in the sweep and takes the free
       busy record that still names a region page from an earlier overflow.
       The page is answered busy during the sweep and after it, until its
       re-encryption ends, and its owed retries are served then.
     - passes
   * - ``ctr_update_powerup``
     - meta
     - The update stage starts from a power-up line whose step would leave a
       free extension entry that is not all zeros, held until reset has begun,
       then light traffic. No check of the update step fires before the first
       operation.
     - passes
   * - ``ctr_update_cases``
     - meta
     - The counter update module against steps written by the Python model
       ``dv/gen/gen_ctr_update_cases.py``: the specification's example,
       whole-page passes, hot lines, both pages uneven, rebases that free
       entries, 14 lines over both pages and a 15th that overflows, a line at
       the minor limit that would also find every entry taken, and random
       steps from random valid counter lines.
     - passes
   * - ``ctr_update_props``
     - meta
     - The properties of ``rebase/prove`` as concurrent assertions, at four
       lines per page with two entries and at full size, over 60,000 random
       steps each.
     - passes
   * - ``mac_basic``, ``mac_evict``, ``mac_errors``, ``mac_reset``,
       ``mac_inv``, ``mac_stream``
     - meta
     - MAC cache at full and tiny geometry: partial lines, write allocation
       without a fetch, merges on read, fill and write-back errors, reset,
       invalidation and a stream over 1024 MAC lines. Every write-back must
       strobe whole tags and no line may be read for a write-back. Where the
       lines outnumber the cache, some write-backs must carry partial strobes,
       and in the stream each carries exactly the tag that was written.
     - passes
   * - ``mac_sweep_fill``
     - meta
     - The checks of ``ctr_sweep_fill`` on the tiny MAC cache, with the fill,
       its victim and the kept line in set 0, the first set a sweep steps.
       A read taken before the sweep holds it back, and its fetch is answered
       from 20 cycles before to 8 cycles after the fill's, one cycle apart.
     - passes
   * - ``mac_fill_error_write_kept``
     - meta
     - A full write's tag joins the held fill of a read on the tiny MAC cache,
       and the fill's read fails on beat 1. The read is answered with an
       error and the write is not. A flush must write the line back once,
       strobing the written tag alone, and both tags must then read back,
       the read's own through a new fill.
     - passes
   * - ``mac_fill_error_retry``
     - meta
     - Four old-tag requests of partial writes wait on one fill whose first
       read fails. Each is sent again on its error answer, as the tracker
       does, up to 1 + ``DN_RETRIES`` times. The line must be read exactly
       twice and every request answered with its tag.
     - passes
   * - ``walker``
     - tree
     - Verify walks to the on-chip level and to a cached node, merged walks,
       tampered counter lines and nodes, read errors, update walks with failing
       fetches, a replay with a delayed level-3 fetch, the overwrite of a
       waiting expected MAC, racing update and verify walks, flush, reset,
       and initialization walks with the region drop over one counter line, a
       region from an odd page to an even page across level-1 and level-2
       node boundaries, with an edge line at each end updated by update walks,
       and the last 23 pages of a window whose last counter line holds one
       page. Verify walks reach level-6 nodes 0, 3, 6 and 7 and their root
       entries, cold and from a cached node, and a tampered level-5 node is
       caught against level 6.
       A root write goes first while an update write of level 6 waits:
       the testbench holds the tree MACs of a root write, of a lower update
       write in a higher slot and of node checks, and releases them in one
       cycle. The run fails if no root write went first or if a node check
       waits longer than (walk slots - 1) cycles behind on-chip update writes.
     - passes
   * - ``walker_small``
     - tree
     - The same steps with a node cache of two sets of four ways.
     - passes
   * - ``walker_slow_write``
     - tree
     - The steps of ``walker_small`` with DRAM writes answering three times
       more slowly than reads (30 to 180 cycles against 10 to 60). The
       testbench states its DRAM times to the bound checker (reads within
       700 cycles, writes within 220). The run fails unless it sees dirty
       node evictions, fetches held behind a write-back and commit fills
       waiting for a write-back place.
     - passes
   * - ``tree_top``
     - tree
     - Writes of the eight level-6 nodes and the eight root entries, the
       high-water mark with a major below, at and above it and zero from
       each source alone and with two majors raised in a cycle (either
       higher, and equal), flags, the error log and lock, retained state
       under the warm reset, the cold reset.
     - passes
   * - ``front_end``
     - front
     - Burst splitting, each refusal reason, requests waiting through an
       initialization start that the engine refuses and then served ahead of
       the next accepted command, the key slot hold on reload, a second
       reload of a slot with requests held through the first, both overlap
       holds and a read behind a write without data, random bursts with
       reloads, answers out of order across IDs, reset in the middle of
       traffic.
     - passes
   * - ``front_window_off``
     - front
     - With ``WIN_PAGES`` and ``META_BASE`` zero, reads and writes of address
       0, of the ends of the span that the metadata region covers while a
       window is set, and of the window's pages pass through unrefused. A
       window of one page then refuses the whole metadata region again and
       passes the line after its end.
     - passes
   * - ``front_tree_valid_at_accept``
     - front
     - Reads and writes accepted while ``STATUS.TREE_VALID`` is set wait in
       the front end while it falls, as under a whole-window start, and are
       served, and so is a read held for a key reload across the fall.
       Requests accepted while it is clear stay refused when it rises before
       they leave.
     - passes
   * - ``tracker``
     - front
     - Protected and passthrough reads and writes against sealed lines,
       random traffic, tamper, downstream errors with retry and fatal,
       counter errors and key mismatch, an overflow with traffic on the page,
       requests behind retries, writes under lock, reset, single and streamed
       reads, partial protected writes, read bursts of one ID answered back
       to back while other IDs overtake, and the write latency for the
       record. In every run of the testbench each request must come from an
       entry in use and carry its line, and an entry must leave with no
       answer owed and no request waiting at a port.
     - passes
   * - ``tracker_errors``
     - front
     - Tag failures, downstream write failures and failed MAC fills of the
       tracker that meet within two cycles, then at random at a high rate.
       Every failure is reported in the cycle after it reaches the report
       register, and failures that meet form one report.
     - passes
   * - ``tracker_worse_beat``
     - front
     - Reads of protected and passthrough lines whose two downstream beats
       answer different codes, in either order, with two channels, so that
       some lines bring one beat on each read port of the tracker. Each line
       must answer the worse code, with DECERR above SLVERR.
     - passes
   * - ``tracker_free_after_answers``
     - front
     - The lock while write entries wait for held counter answers and for
       old-line hashes that are held or not yet sent, followed by new lines.
       The same after a write runs out of retries during a region command.
       Reads that fail downstream while their pad and tag requests are held
       back. An entry must leave only once every request it sent has been
       answered.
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
       saturation and events around a clearing write, the 17 statistics at
       0x080 to 0x0C0 with an error at 0x0C4, the quiesced status bit, reset
       in the middle of an access.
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
       during a command, with and without the downstream arbiter. Every
       command checks that busy falls right after its result and that only
       a start that is not refused is reported as accepted. The windows of 9
       and 65 pages have an odd page count, and a whole-window command that
       sends an edge page fails the run. ``init_large`` also runs a region
       with an edge page at each end.
     - passes
   * - ``init_partial``
     - init
     - Regions of one page, across level-1 and level-2 node boundaries and
       at the window's end, compared line by line with their update walks,
       region refusals, a start while a command runs.
     - passes
   * - ``init_edge``
     - init
     - Regions with edge pages once a tree exists: an odd first page, an even
       last page, both, one page, and a region that ends on the window's last
       page, whose last line is not an edge line. The counter cache stand-in
       answers each edge page after a random delay, and no data line of an
       edge page may be written before its answer. A failed first or last
       edge page, and a lock while an edge page waits, end the command with
       ``INIT_CMD.FAILED``, the mark raised once and no write. A command
       after a failed edge page runs normally, and after a reset a 9-page
       window is initialized whole with no edge request.
     - passes
   * - ``reenc_clean``, ``reenc_stall``, ``reenc_tamper``,
       ``reenc_dn_retry``, ``reenc_read_fatal``, ``reenc_write_fatal``,
       ``reenc_lock``, ``reenc_hold``, ``reenc_reset``, ``reenc_lock_wait``,
       ``reenc_mac_error``, ``reenc_mac_error_next``, ``reenc_two_slots``
     - reenc
     - Clean pages back to back, heavy stalls, a tampered line or tag,
       transient and permanent read and write errors, a lock in the middle of
       a page and while old copies wait, a long wait on old copies, reset in
       the middle of a page, failed tag fills. Each page is re-encrypted from
       its key ID, old major and 64 old minors.
     - passes
   * - ``reenc_full``
     - reenc
     - A page re-encrypted after an entries-full overflow, whose old minors
       come from a counter line with all 14 entries taken and are all below
       127, then a page after a minor-limit overflow.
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
   * - ``top_unconfigured_passthrough``
     - After a cold reset with nothing configured, lines at 0 and across the
       span that ``META_BASE`` 0 would give the metadata region are written
       and read on port 0 with OKAY, with no refusal counted or signalled.
       The span is refused once a window is set and passes again when
       ``WIN_PAGES`` returns to zero.
     - passes
   * - ``top_bringup``
     - Refusals before the tree, key loads, whole-window initialization, the
       whole metadata image against the model, frozen layout registers,
       writes and read-back, refusals.
     - passes
   * - ``top_cipher_vectors``
     - The worked examples of the specification, byte for byte on both ports,
       and the tree MAC of counter line 0 in the metadata image after
       initialization.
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
   * - ``top_id_order_across_pages``
     - A read and a write of one page wait for its re-encryption, for the
       held data of a write to the read's line, for a slow counter fetch or
       for a slow DRAM write, while reads, writes, refused lines and
       passthrough lines of the same IDs on another page are ready earlier.
       Each ID keeps its order, and the run prints how far another ID
       overtook.
     - passes
   * - ``top_same_cycle_ar_aw``
     - AR and AW to one line in the same cycle. The read returns the new
       data.
     - passes
   * - ``top_partial_write``
     - Read-modify-write of partial and narrow protected writes, and a
       partial write over a tampered line. The writes go one line at a time,
       and the 16 lines written twice fill the extension, so the partial
       write of line 14 overflows its page by the entries-full cause.
     - passes
   * - ``top_init_partial``
     - Initialization of a sub-region for another key ID with traffic
       outside the region.
     - passes
   * - ``top_partial_merge``
     - Partial lines of every narrow size, unaligned INCR starts, the first
       and last lines of INCR and WRAP bursts and sparse strobes merged into
       the old data of a page written whole first, so that no merge takes an
       extension entry, read back at once, stored under the next minor, and
       their tags compared in DRAM once the MAC lines are evicted. Then a
       one-byte write over a tampered line fails, logs and locks.
     - passes
   * - ``top_partial_after_write``
     - Partial and narrow writes behind a full write of the same line, with
       its B or the write data held, behind a refused write, and a full
       write behind a partial one.
     - passes
   * - ``top_partial_overflow``
     - A partial write that overflows its page's minor counter, with reads
       of every line of the page in flight before and after it.
     - passes
   * - ``top_partial_tree_fail``
     - A line, its MAC line and its counter line replayed after they have
       left the caches, then a partial write of the line. It fails at
       level 1 with ``TREE_MAC``, locks, and writes nothing to the line.
     - passes
   * - ``top_wrap_first_line_twice``
     - WRAP bursts whose last beats come back to their first line, which is
       written once, as a full line when every strobe is set.
     - passes
   * - ``top_random_partial``
     - As ``top_random``, with protected write bursts of every size and
       kind and random strobes. WRAP bursts over several lines start at a
       line, so none comes back to its first line.
     - passes
   * - ``top_random_latency``
     - The traffic of ``top_random`` with a random latency for every DRAM
       read (4 to 300 cycles) and write response (2 to 150 cycles), drawn
       from a fixed seed.
     - passes
   * - ``top_random_held_w``
     - The traffic of ``top_random``, where three in ten protected write
       bursts first stop the W channel for a random time of up to 5,000
       cycles. Line 0 of four pages starts at minor 124 and takes a quarter
       of the single-line writes, so the four pages overflow. Every line of
       those pages is read back at the end. Their DRAM images are not
       compared, because the order of their other lines' increments against
       the overflow is free.
     - passes
   * - ``top_overtake_cold_walk``
     - Reads and then writes of one ID to lines whose metadata is cached
       finish ahead of an older request of another ID that walks a cold
       counter line and cold level-1 and level-2 nodes. The log gives how
       long the cached requests waited.
     - passes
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
     - A data line, its MAC line and its counter line are replayed after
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
     - passes
   * - ``top_evict_walk_race``
     - A fill that evicts the dirty counter line of page 16 races a walk of
       page 18, on the sibling line, to their parent.
     - DR-01
     - passes
   * - ``top_update_overwrites_sampled_expected_mac``
     - A refetch whose walk has sampled the old parent entry, swept over the
       delay.
     - DR-01
     - passes
   * - ``top_evict_refetch``
     - Dirty counter lines under one level-1 node with slow node fetches,
       pushed out and read at once, in a window of 2048 pages.
     - DR-15
     - passes
   * - ``top_ctr_refetch_races_update_walk``
     - A counter line refetched while its update walk waits for the parent,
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
     - Waiters on an evicted counter line drain in consecutive cycles, and a
       read arrives as the MSHR drains.
     - DR-22
     - passes
   * - ``top_ctr_update_meets_expected_in_flight``
     - A refetch one cycle at a time after the eviction, so the update meets
       an expected MAC in flight.
     - DR-21
     - passes
   * - ``top_fill_evicts_draining_block``
     - Fills of two counter lines of one full counter set meet while four
       waiters of one of them drain, swept over eight offsets.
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
   * - ``top_overflow_w_held``
     - An AW to a page whose W beats are held for 6,000 cycles while another
       ID sends an AW that overflows the page and reads of it go on. The
       overflow's data follows the held data, so no re-encryption has started
       4,500 cycles in, and the page ends under the new major.
     - DR-03
     - passes
   * - ``top_dn_read_error``
     - Errors on passthrough reads and writes, protected data reads and
       metadata fills, answered without lock or retry.
     - none
     - passes
   * - ``top_dn_read_error_beats``
     - Passthrough and protected reads whose two DRAM beats carry different
       codes, in both orders of every two of OKAY, SLVERR and DECERR, and a
       two-line read whose second line fails. Both upstream beats of the line
       carry the worse code, each line is read once, and nothing is logged or
       locked.
     - none
     - passes
   * - ``top_mac_fill_error_write``
     - With empty caches, a full write and a read of two lines of one MAC
       line, the write issued from 40 cycles before to 80 cycles after the
       read. The MAC line's read fails on beat 1, so the read is answered
       SLVERR and the write OKAY with no lock. After a flush DRAM holds the
       written tag, and both lines read back from cold caches.
     - none
     - passes
   * - ``top_mac_fill_error_partial_retry``
     - With empty caches, four 8-byte writes to lines of one MAC line wait
       on one fill whose first read fails, then on one whose first four
       reads fail. The MAC line is read again, every write is answered OKAY
       with no lock or log, and the lines read back before and after a
       flush.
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
     - passes
   * - ``top_lock_quiesce``
     - A quiesce after a lock is granted without a flush.
     - DR-12
     - passes
   * - ``top_dn_fatal_three``
     - Three lines whose writes fail every attempt, the last failures in
       consecutive cycles. After each cold reset three more fail within three
       cycles: a full write and two old-line reads, three counter line
       write-backs of a flush (pages 8, 10 and 12), and a data write, a MAC
       fill and an old-line read. Each time the log holds one of them, every
       attempt is counted, the interrupt rises and the engine locks.
     - DR-07
     - passes
   * - ``top_lock_ctr_in_flight``
     - Counter line 3 is put back to an older copy while the engine is
       quiesced. After the wake a read of page 6 fails at level 1 and locks
       the engine while twenty full and partial writes and five reads of
       other pages wait for counter fetches slowed by 400 cycles, and
       passthrough writes take the entries that the lock frees. Every burst
       in flight at the lock may end with SLVERR or its expected answer. The
       lock, the log and the interrupt are checked, passthrough lines are
       served, no window or metadata write is presented more than eight
       cycles after the lock, and no assertion of the design fires.
     - none
     - passes
   * - ``top_wdata_held_overflow``
     - One ID holds the data of a write for 6000 cycles while another ID
       overflows the same page and reads of the page go on. Re-encryption
       ends after the data arrives, and the page is stored under the new
       major.
     - DR-03
     - passes
   * - ``top_wdata_held_other_page``
     - As above, with reads of another page accepted behind a read of the
       page. They must finish before the held write is answered.
     - DR-28
     - passes
   * - ``top_other_page_overtakes``
     - Writes to two pages hold their W beats while later reads of other
       pages, including a page under re-encryption, and older writes of
       other pages must all be answered. This is done three times: with no
       overflow of a held page, with an overflow of a held page, and with
       that overflow followed by overflows of two more pages.
     - DR-28
     - passes
   * - ``top_held_w_reenc_minor10``
     - An AW to line 0 at minor 10 holds its W beats, a later AW overflows
       line 5 of the page and a read of line 0 follows it. Reads of other
       lines of the page and of another page are answered while the data is
       held. After the release the read returns the held data, no error is
       logged, and every line of the page is stored under the new major.
     - DR-29
     - passes
   * - ``top_held_w_read_then_reenc``
     - As ``top_held_w_reenc_minor10``, with the read of line 0 accepted
       between the held write and the overflowing write.
     - DR-30
     - passes
   * - ``top_held_w_line_chain``
     - A read waits behind a write to its line whose data is held, while
       reads of six other pages and of other lines of the page are answered.
       Then a write, a read, a write and a read on one line, all behind held
       data, once at a low minor and once at minor 126, so that the second
       write overflows the page. Each read returns the data of the write
       ahead of it.
     - DR-31
     - passes
   * - ``top_held_w_young_read_copy``
     - A write that overflows line 5 holds its data while later reads of
       slow lines of the page take their counters. The data is released
       before the reads return, and re-encryption must wait for them. Every
       read returns its data and no error is logged.
     - DR-32
     - passes
   * - ``top_held_w_init_refuse``
     - A write to a one-page region holds its data, and a read of its line
       follows, both accepted before ``INIT_BUSY`` rises. The command must
       not wait for them. The data is released once the command writes
       lines of the region, so both are refused with ``REFUSE_INIT``. After
       the command every line of the page reads as zeros under the new key.
     - DR-33
     - passes
   * - ``top_held_w_long_hold``
     - A write to page 6 holds its data for 20,000 cycles while pages 6 to 9
       overflow one after the other behind a slow overflow of page 5. Older
       writes and later reads of these pages, of six more pages and of other
       lines of page 6 are answered, and re-encryption has ended, before the
       hold ends. Afterwards every line of the eleven pages reads back as
       written.
     - DR-29 to DR-33
     - passes
   * - ``top_overflow_chain_write``
     - Line 0 of five pages overflows in a row, then writes to three of the
       pages wait for their re-encryption. Every write is answered and every
       line reads back.
     - none
     - passes
   * - ``top_reenc_tag``
     - A tampered line of a page under re-encryption is logged as
       ``REENC_TAG`` and locks the engine.
     - none
     - passes
   * - ``top_tree_mismatch_levels``
     - A counter line, in a bit of a free extension entry, and level-1 to
       level-4 nodes tampered in DRAM, each caught by a cold walk with
       ``TREE_MAC`` at level 1, 2, 3, 4 and 5.
     - none
     - passes
   * - ``top_owed_retry_order``
     - Reads and writes of many IDs meet a re-encryption, then trains of
       reads timed to its end.
     - DR-03
     - passes
   * - ``top_node_refetch_wait``
     - A walk to a level-1 node whose write-back is still on its way.
     - DR-15
     - passes
   * - ``top_mac_partial_wb``
     - Full writes allocate tags of MAC lines that are not cached, one line is
       evicted and the rest flushed. No MAC line is read, and DRAM holds the
       whole metadata image.
     - none
     - passes
   * - ``top_walk_slow_writes``
     - The DRAM answers every write three times later than a read. In six
       rounds, dirty counter lines of the even pages 16 to 30 are evicted by
       cold walks while level-1 node 1 and level-2 node 0, dirtied by their
       update walks, are evicted and walks of the same pages wait for their
       write-backs. Three rounds fail two write-backs of each node first, and
       two use random latency. A last phase makes six level-1 nodes of one
       node cache set dirty, fails each of their write-backs four times and
       evicts them together by eight fills of the set, with reads of their
       pages behind. The data is checked, the walker's bound checkers must not
       fire, every write-back must reach the DRAM with its retries, and
       level-1 node 1 and level-2 node 0 must be read again within ten cycles
       of one of their write responses, which shows a walk that waited for
       the write-back.
     - none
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
   * - ``top_apb_reset_waits``
     - After traffic, each reset (warm, cold, both) ends against an APB read
       of ``ID`` or ``ARB_SHARE`` whose setup phase falls in the last cycle of
       the reset or in one of the three cycles after it: two, one, zero and
       zero wait states, the kept or reset value, then every register and
       passthrough reads. With the reset of the APB port's active flag in
       ``ume_regs`` taken out on a copy of the RTL (a deliberate test bug, not
       in the product), it fails with one wait state too few after every
       reset, and the APB check's completion timing fails
       ``top_reset_first_cycle``, ``top_warm_reset_first_access``,
       ``top_cold_reset_first_access``, ``top_tc_warm_reset`` and
       ``top_tc_cold_reset``, whose reads of ``ID`` in the first cycle after a
       reset complete a cycle early.
     - passes
   * - ``top_cold_reset_idle``, ``top_warm_reset_idle``, ``top_both_resets``
     - Each reset alone with no traffic, and both resets together.
     - planned
   * - ``top_warm_reset_first_access``
     - Warm reset alone in the middle of traffic. Passthrough and protected
       lines, an APB read and a key load in the first cycle after it, then
       the kept registers, the statistics, the Q-channel pins and a new
       initialization.
     - passes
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
     - passes
   * - ``top_quiesce_init_deny``
     - A quiesce during a whole-window initialization is denied, ``QDENY``
       holds until ``QREQn`` rises, traffic is served meanwhile and an
       initialization start is refused.
     - passes
   * - ``top_quiesce_replay_warm``
     - A line, its MAC line, counter line and level-1 to level-5 nodes
       rolled back while quiesced, then a warm reset. The read fails with
       ``TREE_MAC`` at level 6.
     - passes
   * - ``top_qactive_owed_work``
     - Runs with the wake check, which fails when work starts with no input
       once ``o_qactive`` has shown an idle cycle. Line 7 of page 2 and
       line 9 of page 4 are written 128 times, so both pages overflow and the
       second waits for the re-encryption of the first, and then no input
       comes for 6,000 cycles. Both pages must be stored under their new
       majors. Then, in 28 rounds, a write evicts a dirty MAC line whose
       write-back fails once, at write latencies from 4 to 40 cycles, and no
       input comes for 400 cycles. Every failure must be retried in that
       time, and a quiesce then writes every MAC line of the set with its
       tags.
     - passes
   * - ``top_init_one_page``
     - One page initialized for another key ID while it is re-encrypted, with
       requests to it before and during the command and traffic to the pages
       around it.
     - passes
   * - ``top_init_held_request``
     - Every write entry waits for held data, and two writes and a read of
       the region wait in the front end when the command starts. The two
       writes have not sent their increments, so they are refused. The read
       is served ahead of the command with the data from before the first
       write while the data is still held, and the command ends before the
       data is released. Later requests to the region are refused, and the
       region then reads as zeros under the new key ID.
     - passes
   * - ``top_init_held_in_front``
     - Every read and write entry taken by slow lines, and a read and a write
       of the region accepted at the port while no entry is free. The read
       is served before the command. The write's W beats cannot be taken
       before it has an entry, which comes after the start, so it is
       refused.
     - passes
   * - ``top_init_refused_held``
     - Bursts wait in the front end while starts are refused for an empty
       region, a region past the window, an end page past 2^22 or 2^23, an
       unloaded slot and a denied quiesce request. Each refusal sets only
       ``INIT_CMD.REFUSED`` and ``INT_STATUS.INIT_DONE``, and the two after
       a quiesce leave ``CLEAN`` set. The bursts are served, and a start
       accepted while they still wait serves the reads, refuses the writes
       of its region, whose W beats wait for their entries, and refuses later
       requests to its region. In the last start the region's two writes
       wait behind held write data and are refused, the read between them is
       served ahead of the command, and the command ends while the data is
       still held.
     - passes
   * - ``top_init_reload_held``
     - A write outside the region held for a reload of the command's slot,
       while a slow read keeps the reload waiting. The command does not wait
       for the held write, the reload waits for the command, and the write
       is then stored under the new key.
     - passes
   * - ``top_init_straddle``
     - A region across a level-1 and a level-2 node edge (pages 120 to 151 of
       a 512-page window) with traffic around it, then a replay of a line
       from before the command, with its MAC line and counter line, caught at
       level 1.
     - passes
   * - ``top_init_window_end``
     - The last pages of a window whose last level-1 node is partly outside
       it, with traffic before the region and past the window end, then a
       replay of a data line from before the command, caught at its tag.
     - passes
   * - ``top_key_reload_owner``
     - The slot of the window's owner reloaded with its own, another key ID
       and passthrough in flight. Later requests use the new key, and a line
       written under the old key then fails its tag and locks.
     - passes
   * - ``top_key_reload_held_twice``
     - Writes accepted after one reload's handshake and still held when a
       second reload of the slot is taken. Each is stored under the key that
       its acceptance cycle names.
     - passes
   * - ``top_init_busy_edge``
     - A one-page command runs four times with the DRAM holding the response
       of its last write, so the testbench knows the cycle in which
       ``INIT_BUSY`` falls (the first cycle of ``o_irq`` with only
       ``INIT_DONE`` enabled, checked against back-to-back ``STATUS`` reads).
       Single-line and two-line reads and full and partial writes to the
       region are accepted in each of the last ten cycles of ``INIT_BUSY``
       and the first three after it. Each must be refused before the fall
       and served from it on, and the lines are read back. The run prints
       the offset at which every burst was accepted and fails when one of
       the last eight cycles or the first after is not hit. A last command
       is started so that a read is accepted in each of the four cycles
       before ``INIT_BUSY`` rises, which are served ahead of the command, and
       a read and a write in each of its first four cycles, which are
       refused. Writes go only from the rise on, because a write accepted
       just before it is served or refused by when its last W beat arrives.
       Two more starts put reads and writes on alternate cycles, both ways
       round.
     - passes
   * - ``top_init_drop_overflow``
     - A window of four pages. Page 2 overflows by the entries-full cause
       and its re-encryption ends, then a command over pages 2 and 3 starts
       while two 8-line reads of page 1 are accepted 2 and 17 cycles after
       ``INIT_BUSY`` rises. A write accepted 12 to 60 cycles after the rise,
       one offset in each of 13 rounds, overflows page 1 by the
       entries-full cause while the command drops the region's metadata, and
       three more reads of page 1 follow it. Every read returns its data with
       OKAY, nothing is logged, the command ends with ``DONE`` and every
       overflow counts in ``OVF_FULL``.
     - passes
   * - ``top_init_skips_held_w``
     - Every write entry is taken by writes outside the region whose data is
       held. A write to the region is accepted at the port without an entry,
       and a read of its line follows it, both with the page's key ID. The
       command, for the other key ID, refuses the write and serves the read
       ahead of it with the old data while the data is held. In the first
       round the command must end while the data is still held. In the
       second the data is released while the command runs, slowed by late
       DRAM responses in the region. The write is refused in both rounds,
       ``INT_STATUS.REFUSED`` is set, the ``REFUSED`` counter reads 1, and
       the line holds zeros under the command's key ID. Every line of the
       three pages reads back.
     - passes
   * - ``top_init_rd_full_held``
     - Sixteen writes outside the region hold their data, and 32 reads of
       their lines take every read entry. A four-line read of the region,
       two of whose lines hold data, is accepted at the port without an
       entry, and a command over the region for the same key ID starts. The
       command must end while the data is still held. After the release
       every read outside the region returns the written data, and the
       region read, which reaches the region only after the command, returns
       zeros with OKAY. No line is refused.
     - passes
   * - ``top_init_start_front_read``
     - After a quiesce the caches are empty and metadata reads take 200
       cycles more. Sixteen writes take every write entry and four 8-line
       reads every read entry on cold walks, and one more read and one more
       write are accepted at the port and wait in the front end. A command
       over the whole window then starts. The waiting read is served ahead
       of it with the old data, and the waiting write, whose data cannot
       have arrived, is refused. The ``REFUSED`` counter reads 1, and every
       line reads zeros after the command.
     - passes
   * - ``top_init_aw_front_after_end``
     - Every write entry is taken by writes outside the region whose DRAM
       responses take 12,000 cycles. A write to the region is accepted at
       the port without an entry, and a read of its line follows it. The
       read is served ahead of the command with the old data, and the
       command must end while the write still has no entry and its W beats
       still wait. The write then sends its data and is refused, and the
       line holds zeros under the command's key ID.
     - passes
   * - ``top_init_front_queue``
     - Fourteen writes outside the region hold their data, so a four-line
       write of the region gets two entries and waits in the front end for
       the rest. A write outside the region and a second write of the region
       queue behind it. One read of lines 8 to 20 follows both region
       writes. The command refuses both region writes and serves the read
       ahead of it with the old data while the data is held, and it must end
       before the data is released. The write outside the region and a read
       of its line accepted during the command are then served, and the
       ``REFUSED`` counter reads 5.
     - passes
   * - ``top_init_front_two_commands``
     - Every write entry waits for held data, and writes of pages 13, 14 and
       15 wait in the front end, with a read of page 14 behind its write.
       A command over page 13 and then one over page 14 must each end while
       the data is held. Each refuses its own page's write, the read of page
       14 is served ahead of the second command with the old data, and the
       write of page 15 is served after the release.
     - passes
   * - ``top_init_front_marks_kept``
     - The same without the read of page 14. The refusal of the page 13
       write must outlast the second command, and the page 14 write, which
       lies outside the first region, must be refused by the second.
     - passes
   * - ``top_init_reload_region_write``
     - A slow read keeps slot 5 in use while the slot is reloaded, and a
       write of the region with key ID 5 is held for the reload. A command
       over the region with slot 5 starts and ends before the reload. The
       held write then reaches the region and is refused, the line holds
       zeros under the old key, and writes of another page are served under
       the new key.
     - passes
   * - ``top_random_init_held_w``
     - Eight rounds over pages 8 to 15. Each round runs random single-line
       and two-line traffic with short holds of the W channel and then holds
       the data across one to three commands over random regions of one to
       three pages and both key IDs, some started right after the previous
       command ends. Reads and writes are accepted before each command,
       while it runs and between commands, and one key ID in ten is the
       wrong one. A held write is refused when a command over its page
       starts before its data arrives. Every command must end while data is
       held, except that in some rounds the data is released while the last
       command runs. Every line of the eight pages is read back and compared
       in DRAM at the end. A command starts only once every earlier burst
       has been accepted, and the test never fills the write entries, so no
       request meets the rise of ``INIT_BUSY`` and none waits in the front
       end. ``top_init_busy_edge`` covers the boundary.
     - passes

Compressed counters
~~~~~~~~~~~~~~~~~~~

These tests are written by ``dv/gen/gen_cc_cases.py``. Each one checks the
counter lines it works on against values worked out from the specification's
counter line and counter update sections, checks the four counter statistics,
and reads back every line it touched at the end. Each attack must be caught at
the tree, with ``TREE_MAC`` logged at level 1 with the counter-line address,
and must lock the engine.

.. list-table::
   :header-rows: 1
   :widths: 30 46 10 14

   * - Test
     - Checks
     - Rows
     - Result
   * - ``top_cc_update_example``
     - The specification's counter update example, write by write, with the
       counter line compared in DRAM after a flush at each step.
     - none
     - passes
   * - ``top_cc_flat_passes``
     - 130 whole-page write passes over one page, with a few lines of the
       other page of its counter line written first. The page stays flat
       with its base at the pass number and does not overflow through pass
       127. The first write of pass 128 overflows it by the minor-limit
       cause, exactly once, later passes write the lagging line first, and
       129 rebases are counted.
     - DR-40
     - passes
   * - ``top_cc_hot_line``
     - One line written 200 times while the other lines of its page stay
       cold. Its entry's ``high`` reaches 63, and it overflows at minor 127,
       at its 128th write, as a 7-bit minor would. It ends at minor 72 with
       ``UNEVEN`` at 2.
     - DR-40
     - passes
   * - ``top_cc_uneven_pages``
     - Both pages of one counter line uneven at once, and a rebase that frees
       an entry. Then 14 lines run two or more ahead across the two pages,
       and the 15th overflows its page by the entries-full cause. The other
       page keeps its entries and is served during the re-encryption, with a
       new entry, reads and a partial write, while ``REENC_BUSY`` is set.
     - DR-39
     - passes
   * - ``top_cc_overflow_other_page``
     - Page 8 overflows while page 9, the other page of its counter line, has
       reads, full writes and partial writes of one ID in flight. Single
       reads of page 9 with counter and MAC hits, timed during the
       re-encryption, must stay within the read-latency target of 10 cycles,
       and ``REENC_BUSY`` must still be set after them, so page 9 was never
       answered busy.
     - none
     - passes
   * - ``top_cc_init_edges``
     - A region of pages 5 to 10 whose edge lines hold dirty counters with
       entries on both pages, with traffic on pages 4 and 11. Page 4
       overflows just before the command and page 11 while it runs. The edge
       pages get their new entries, pages 4 and 11 keep their data and
       entries, and the region reads zeros under the new key ID. A second
       command over pages 13 to 18 keeps the entries of pages 12 and 19.
     - DR-41
     - passes
   * - ``top_cc_init_edge_retry``
     - Edge fetches that fail two and four times downstream are retried, the
       command ends with ``INIT_CMD.DONE``, and ``DN_ERRORS`` reads 6.
     - DR-41
     - passes
   * - ``top_cc_init_edge_fatal``
     - An edge fetch that fails five times ends the command with
       ``INIT_CMD.FAILED`` and locks, with ``DN_FATAL`` logged at level 0
       with the counter-line address.
     - DR-41
     - passes
   * - ``top_cc_init_edge_lock``
     - An edge line with a changed written bit in DRAM ends the command with
       ``INIT_CMD.FAILED`` and locks, with ``TREE_MAC`` logged at level 1
       with the counter-line address.
     - DR-41
     - passes
   * - ``top_cc_init_odd_window``
     - A 13-page window, whose last counter line holds only page 12,
       initialized whole after a cold reset and after a warm reset without a
       granted quiesce, each time with the last counter line changed in DRAM
       first. Nothing locks, ``entry[1]`` of the last line stays zero, and a
       region that ends on the last page has no edge page.
     - DR-38
     - passes
   * - ``top_cc_init_major_above``
     - Two commands give majors 2 and 3, older pages overflow from major 1
       to 2, below the mark, and a third command gets major 4. An overflow to
       major 5 raises the mark, and a region with edge lines then gets 6.
     - DR-42
     - passes
   * - ``top_cc_attack_replay``
     - A counter line replayed with a data line of its page and that line's
       MAC line.
     - none
     - passes
   * - ``top_cc_attack_splice``
     - Two counter lines swapped in DRAM.
     - none
     - passes
   * - ``top_cc_attack_ext_entry``
     - The ``high`` field of a used extension entry changed from 1 to 3 in
       DRAM.
     - none
     - passes
   * - ``top_cc_attack_written_bit``
     - A written bit cleared in DRAM, which would roll its line back to
       minor 0.
     - none
     - passes
   * - ``top_cc_random_uneven``
     - Random traffic in groups with at most one write per tested counter
       line in each group, on seeds 1 and 2. It reaches extension entries,
       rebases and both overflow causes, and the statistics are checked
       exactly.
     - DR-40
     - passes
   * - ``top_cc_random_uneven_latency``
     - The same traffic with a random latency for every DRAM read and write,
       on seeds 1 and 2.
     - DR-40
     - passes
   * - ``top_cc_storage``
     - A 1 MiB window initialized, written once in every page and flushed.
       Each of its 128 counter lines holds its image, and no other address of
       the counter region is read or written, so counters take 1/128 of the
       window (1/64 in release 1.0).
     - none
     - passes

Two-channel interleaving
~~~~~~~~~~~~~~~~~~~~~~~~

These tests are written by ``dv/gen/gen_tc_cases.py``. Each file list sets
the straps with ``+channels`` and ``+granule``, and each scenario first reads
``CHANNELS``, so a file list that does not match its scenario fails at once.
The reference model takes the channel of every line from the specification's
channel function, which the generator checks against the worked examples
before it writes anything. Addresses that a test needs on a given channel, for
example a data line whose counter line and MAC line lie on the other channel,
are chosen with that function, and the run log names each such line with its
channel.

The model also counts the line transactions that the engine must make on each
port: every line that reaches DRAM, and the lines of a re-encryption and of an
initialization, but no retry and no metadata line. ``chan_check`` requires at
least these counts on each port, so a test that needs both ports shows that
it used them, and ``chan_traffic`` prints each channel's share of data and
metadata lines. Where no metadata moves and no error is injected the counts
are exact, and those tests compare them with ``CH0_RD_LINES`` to
``CH1_WR_LINES``. In one-channel mode the tests check that port 1 counted
nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Test
     - Checks
     - Result
   * - ``top_tc_throughput_128``, ``top_tc_throughput_256``,
       ``top_tc_throughput_512``
     - The throughput measurement of ``top_throughput`` with two channels at
       each granule, each memory model giving the first beat 40 cycles after
       AR and at most 3 beats in any 4 cycles. At least 0.95 beats per cycle,
       no metadata traffic, half of the lines on each port, and the channel
       statistics exact.
     - 128 B and 256 B pass with 1.000 and 0.969, 512 B fails with 0.949
       (known issue)
   * - ``top_tc_throughput_one``
     - The same stream with one such memory model in one-channel mode. The
       figure is printed and not checked, because one model carries at most
       0.75 beats per cycle.
     - passes, 0.750
   * - ``top_tc_read_latency``
     - The measurement of ``top_read_latency`` in two-channel mode at 256 B,
       timed from the last beat on the port that carried each line, at most
       10 cycles.
     - passes, 10 cycles
   * - ``top_tc_meta_traffic_read``, ``top_tc_meta_traffic_write``
     - The 1 MiB streams of the metadata-traffic tests in two-channel mode at
       256 B, at most 16% and 30% with the flush, with each channel's share
       of data and metadata lines printed.
     - pass, 13.41% and 14.32%
   * - ``top_tc_idle_gating``, ``top_tc_idle_gating_one``
     - The steps of ``top_idle_gating`` in two-channel mode, with traffic on
       both channels, on channel 0 only and on channel 1 only before each
       idle check, and in one-channel mode. The channel 1 gate must be low
       after 16 idle cycles, and in one-channel mode low outside reset.
     - both pass
   * - ``top_tc_slow_channel``
     - Channel 1 answers 800 cycles after AR and B 400 cycles after the data,
       with 60% gaps on its readies and valids, while channel 0 answers after
       40. Reads and writes of other IDs to channel 0 finish before the first
       answer to an ID waiting on channel 1, also with twelve lines waiting
       there. IDs whose reads, writes and eight-line bursts alternate between
       the channels keep their order. Seeds 1 and 2.
     - passes
   * - ``top_tc_collide``
     - Both channels answer reads and writes 40 cycles after the request, at
       128 B, so that answers for the tracker meet: single-line reads in
       address order, writes in address order, a read of one channel and a
       write of the other in turn, and a random mix of one ID with gaps on the
       master's valids. Every response is checked, the channel statistics are
       exact and every line reads back. Seeds 1 and 2.
     - passes
   * - ``top_tc_dn_error``
     - Errors on channel 1 only, with traffic of channel 0 beside them:
       passthrough and protected read errors returned upstream, a passthrough
       write error, counter line and MAC line fills with no update waiting,
       a counter line fill of a full write, data writes retried one to four
       times, a partial write whose old line read and MAC line fill are
       retried, and a counter line write-back retried in a flush. Then a data
       write that fails every attempt locks the engine with ``DN_FATAL`` and
       its address, and after a cold reset so does a counter line
       write-back of a flush. ``DN_ERRORS`` counts every failed attempt.
     - passes
   * - ``top_tc_dn_update_fetch``
     - A dirty counter line evicted while its level-1 node, on channel 1, is
       not cached, so that its update walk fetches the node. The fetch fails
       twice and is retried, the line reads back, and then the same with
       another line whose parent fetch fails every attempt, which locks the
       engine with ``DN_FATAL`` and the node's address.
     - passes
   * - ``top_tc_evict_busy_channel``
     - Sixteen dirty counter lines on both channels, whose level-1 nodes lie
       on channel 1 and have been evicted, are evicted while channel 1 answers
       after 300 cycles and is filled with data reads of other pages. Every
       update walk finishes, every counter line is written back and its parent
       fetched again, the lines read back, and after a flush the counter lines
       and nodes in DRAM match the model.
     - passes
   * - ``top_tc_warm_reset``
     - A warm reset in the middle of protected and passthrough traffic on both
       ports, with the straps changed to one channel just before. Requests on
       both ports, an APB read and a key load in the first cycle after it.
       ``CHANNELS`` keeps the captured setting and traffic uses both ports
       again, then a cold reset takes the new straps and port 1 stays idle.
       Seeds 1 and 2.
     - passes
   * - ``top_tc_cold_reset``
     - The same with a cold reset, which takes two channels at 512 B in place
       of 128 B, and bring-up and traffic on both ports under the new setting.
       Seeds 1 and 2.
     - passes
   * - ``top_tc_start_x_one``, ``top_tc_start_x_two``
     - Each starts from unknown state in one mode (every flop of the RTL is
       unknown until the first reset, and the port checks fail on any unknown
       valid or ready). The register values after reset, ``CHANNELS``
       read-only, the unmapped offsets around the new registers, passthrough
       lines counted exactly per channel in ``PASS_LINES`` and the channel
       statistics, a write that clears them, and protected traffic. Then the
       straps of the other mode, a cold reset and the same again. The
       one-channel test ends with the reserved granule code, taken as 256 B.
     - passes
   * - ``top_tc_quiesce_flush``
     - A quiesce with reads and writes in flight while counter lines, MAC
       lines and nodes on both channels are dirty. Each port carries at least
       the write-backs of its dirty lines, the metadata image is whole, and
       after the exit every line is fetched and verified again.
     - passes
   * - ``top_tc_init_region``
     - An initialization of pages 5 to 12 for another key ID, with edge pages 5
       and 12 whose counter lines lie on channel 1, while the region holds
       dirty data, counter and MAC lines on both channels and traffic runs
       outside it. The region reads zeros, its neighbours keep their data, and
       the metadata image after a flush matches the model. Seeds 1 and 2.
     - passes
   * - ``top_tc_reenc_page``
     - A minor overflow of a page whose lines lie on both channels at 512 B,
       with reads of every line in flight. Each port carries the reads and
       writes of its lines, and the page is stored under the new major.
     - passes
   * - ``top_tc_tamper``
     - A flipped ciphertext bit of a line on channel 1 whose counter line and
       MAC line lie on channel 0, a flipped tag bit in a MAC line on
       channel 1, and a flipped bit of a counter line on channel 1, each after
       a cold reset. Each is caught and logged as the specification states.
     - passes
   * - ``top_tc_splice``
     - Two lines on different channels, each with its MAC line on the other
       channel, swapped in DRAM together with their tags after a flush.
     - passes
   * - ``top_tc_replay``
     - A line on channel 0 replayed with its counter line and MAC line on
       channel 1, caught at the tree with ``TREE_MAC`` at level 1.
     - passes
   * - ``top_ch_evict_parent_busy``
     - In a window of 8192 pages, line 0 of pages 64 to 78 (even) is written,
       which leaves counter lines 32 to 39 dirty on both channels with their
       level-1 node 4 on channel 1. ``META_CREDITS`` is set to 31, and 24
       reads and the old-line reads of 9 partial writes, all on channel 1, are
       held in DRAM for 50,000 cycles, so data reads take every read ID that
       data may take on port 1. Then 120 reads of counter sets 32 to 39 and
       node set 5 evict the dirty lines, and the written lines are read back.
       Every read of ID 0 must finish before the first held answer, port 1
       must read the node and the counter lines must be written back during
       the hold, and a further data read of channel 1 must wait for the hold.
       The held reads return zeros, the partial writes read back and the
       metadata after a flush matches the model.
     - passes, node read 8 times during the hold, further read answered
       after 49,107 cycles
   * - ``top_ch_evict_parent_busy_no_credits``
     - The same with ``META_CREDITS`` written 0 and no further read. The 33
       held reads leave 30 data IDs of port 1 open, so the test shows that
       the evictions finish during the hold but cannot show that 0 acts as 1.
     - passes, node read 8 times during the hold
   * - ``top_ch_evict_parent_busy_one``
     - The same as ``top_ch_evict_parent_busy_no_credits`` in one-channel
       mode, with every read on port 0.
     - passes, node read 8 times during the hold

The results come from the ``make test`` of commit 254c621 (``TEST_FILTER``
of ``top_tc_*``, ``top_ch_*`` and ``top_random_2ch*``). An earlier run, on
commit de670b0, failed most two-channel tests on an assertion of the channel
stage that counted the tracker's two ports as one master, and
``top_tc_init_region`` on both seeds. The assertion was wrong and was fixed.
``top_tc_init_region`` found a fault of the MAC cache that release 1.1 has
too: a write is answered once the cache has taken its tag, so the region's
drop could pass a set before a tag taken earlier reached it, and the line
stayed dirty under its old tag. With seed 1 a region line then failed its tag
check after the command and locked the engine, and with seed 2 the flush
wrote the old tags of four region lines back. The MAC cache now holds its
drop and flush until the requests taken before them have left, and the test
passes with both seeds. The throughput figures were 0.997, 0.941 and 0.895
beats per cycle on that commit, before the tracker took a read beat from each
channel in one cycle, and one channel of the same memory gives 0.750. In
``top_tc_meta_traffic_read`` and ``top_tc_meta_traffic_write`` each channel
carried 50.0% of the lines, and the worst read latency was 10 cycles.

The three ``top_ch_evict_parent_busy`` tests turn the deadlocks that the
message model found with a reserve counted over both channels or with none
into tests. The engine holds at most the data reads of its 32 read entries,
16 write entries and one re-encryption, far fewer than the 63 read IDs that
data may take on a port with ``META_CREDITS`` at 0 or 1. Only with the
credits raised can held reads fill the data share of port 1. The first test
therefore writes 31, which leaves 33 IDs for data, and shows the rule by the
further read. It would get an ID at once with the reserve counted over both
ports or missing. The other two show only that the evictions finish. In the
run below the 128 reads of ID 0 took 3,500 to 3,900 cycles and finished about
45,000 cycles before the first held answer, and each run took 40 to 90 s. The
scenario of the first test was also run once with the credits at 30, and the
further read was then answered 64 cycles after its address, so port 1 took
exactly 33 data reads at 31 and a 34th at 30. These tests were run with
``make test`` and ``TEST_FILTER='top_ch_*'`` on two jobs, on commit dc80dd8
with these tests added.

The review of two-channel interleaving is covered as follows. The throughput
tests measure every granule against the channel memory of 3 beats in 4
cycles. The reset tests change the straps in the middle of a run and show that
only a cold reset takes them. The start tests leave reset from unknown state in
each mode and then switch to the other mode, and the idle-gating tests check
the channel 1 gate in both modes.

The cover points of the channels in ``dv/top/tb_cover.sv`` are aimed at by
these tests: ``cp_chan_granule`` by the throughput tests, one granule each,
``cp_chan_held_answer`` on both ports by ``top_tc_collide``,
``cp_chan_held_request`` on port 1 by ``top_tc_slow_channel`` and on both
ports by the tests that run with random ready gaps on both models, and
``cp_chan_dn_error`` on port 1 by ``top_tc_dn_error`` and on port 0 by the
error tests of one channel. The ``make coverage`` of the ``.ci/run`` of
commit 1568ae1 hit every bin of them.

Measured targets
~~~~~~~~~~~~~~~~

Each of these tests prints the figure it measured and fails when the target
is missed. The README gives the figures. The release 1.0 column gives the
figure of each test before compressed counters.

.. list-table::
   :header-rows: 1
   :widths: 26 44 16 14

   * - Test
     - Measurement
     - Release 1.0
     - Result
   * - ``top_throughput``
     - After a warm pass over 64 KiB, protected R beats per cycle with no
       metadata traffic.
     - 4096 beats in 4096 cycles
     - passes
   * - ``top_read_latency``
     - After the same warm-up, the cycles from the last downstream R beat of
       a line to its first upstream R beat over 256 single reads.
     - 10 cycles
     - passes
   * - ``top_meta_traffic_read``
     - Metadata bytes over data bytes for 1 MiB of sequential reads from cold
       caches, at most 16%.
     - 14.30%
     - passes
   * - ``top_meta_traffic_write``
     - The same for writes, with the final flush, at most 30%.
     - 16.10%
     - passes
   * - ``top_idle_gating``
     - The AES, GHASH, walker, initialization, re-encryption and tree-top
       clock-gate enables and every storage write enable after 16 idle
       cycles, with an initialization and a re-encryption started while
       their engines are gated, and all the enables high in reset.
     - all low
     - passes

Formal proofs
-------------

``make formal`` runs every proof listed in ``formal/proofs.txt`` with
SymbiYosys, ``FORMAL_JOBS`` at a time (four by default), each under its own
time limit. It prints one line per proof as it finishes and a closing count,
and it fails on any failed, undecided, timed-out or missing proof. A proof
whose counterexample shows a real fault stays in the list and is entered in
``dv/known_issues.txt`` as ``formal_<folder>_<task>``. It then counts as a
known issue, as a failing test does. A proof that times out or ends
undecided always fails.

Each proof reads its unit at a small size, with stand-ins for the units around
it. Inputs are left free except where a stand-in follows an interface rule,
and those rules are listed under the gaps below with the checker, if any,
that asserts each on the unit that must keep it. Each proved property is also
written as a concurrent assertion in the bind checkers below, which run in
every simulation. The channel proofs are the exception. Their properties are
written in ``ume_dn_channels_props``, which follows each request by the master
and tag that the channel testbench writes into its address, so it is
instantiated in that testbench and runs in ``dn_channels`` and
``dn_channels_full`` only. The wait of a refused write (``a_drop_busy``,
``a_drop_holds_reads``) and the quiet gated edge (``a_gate_quiet``) are
asserted in the proofs only.

Yosys' SystemVerilog reader takes immediate assertions and a clocked
``assert property`` of one expression only. The harnesses are written that
way. Where a unit carries multi-cycle assertions of its own, the proof reads
the unit through a wrapper at proof size with its assertions ignored, and then
reads the harness. The tracker's own assertions sit under ``ifndef
SYNTHESIS``, which the reader defines. The units' own assertions are
therefore not part of any proof, except those of the downstream channels and
arbiter, which the channel harness restates. They run in simulation.

Results
~~~~~~~

The time column gives the wall-clock time of each proof, model build included,
in the last ``make formal``, run by ``.ci/run`` from a clean clone of commit
d7c87e9 with that commit's RTL, on four jobs of the eight-core machine, beside
the test suite, the mutants and coverage. It passed all 22 proofs.

.. list-table::
   :header-rows: 1
   :widths: 18 14 50 10 8

   * - Proof
     - Engine, depth
     - Property
     - Time
     - Result
   * - ``tracker/order``
     - abc bmc3, 17
     - Entries are allocated only when free and complete only when open,
       completions of two IDs leave in allocation order per ID, and a read
       fetches only after every write allocated before it to its line has
       landed with its tag.
     - 17 s
     - passes
   * - ``tracker/data``
     - abc bmc3, 16
     - Reads return the data of the last write allocated before them, with
       two IDs and per-ID order asserted (three reads and two writes).
     - 25 s
     - passes
   * - ``tracker/live``
     - abc bmc3, 36
     - With stand-ins that always answer, a read and a write each leave
       within 32 cycles of allocation.
     - 27 s
     - passes
   * - ``tracker/reach``
     - cover, 16
     - A protected and a passthrough read return written data, and a read
       completes ahead of an older open read of the other ID (step 9).
     - 29 s
     - passes
   * - ``tracker/chain``
     - abc bmc3, 17
     - With counter answers that fail and stored MACs that differ freely, a
       protected read returns OKAY only after its counter came back verified
       and its hash equalled its MAC, and every pad request carries the line
       address and the counter answered for its entry.
     - 13 s
     - passes
   * - ``tracker/chain_reach``
     - cover, 17
     - A protected read returns OKAY, and one returns SLVERR behind a
       verified counter.
     - 14 s
     - passes
   * - ``ctr_cache/counter``
     - smtbmc bitwuzla, 28
     - For one watched line, every counter handed out by an increment is
       above the last one of the line, where an overflow on the page gives
       every line the new major with minor zero. An increment steps the
       minor by one from the last counter, an overflow bumps the major from
       the last one, an answer carries the major it started from, and a read
       returns the last counter. Re-encryption gets the next major, and the
       high-water mark covers an overflow's major before its answer leaves.
     - 708 s
     - passes
   * - ``ctr_cache/reach``
     - cover, 30
     - An increment and an overflow of the watched line, an overflow of
       another line of its page, and a read of the watched line are
       answered.
     - 103 s
     - passes
   * - ``hwm/rise``
     - k-induction, 2
     - The high-water mark never falls outside a cold reset, and it equals
       the highest of the mark it held and every major raised to it, with two
       sources that can raise it in the same cycle.
     - 4 s
     - passes
   * - ``rebase/prove``
     - k-induction, 1
     - At one counter line with four lines per page and two extension
       entries, every line reached from reset keeps the format's rules. An
       increment steps its line's minor by one or overflows by exactly the
       cause the rules give, a rebase raises the base and changes no minor,
       an overflow clears only its own page and leaves the other page and its
       entries alone, and a watched line is never given the same minor twice
       under one major.
     - 4 s
     - passes
   * - ``tracker/merge``
     - smtbmc yices, 20
     - With MAC answers that differ freely, a partial protected write is
       stored only after its old line passed its check, as the strobed new
       bytes over the old line, and a write whose old line failed answers
       SLVERR.
     - 60 s
     - passes
   * - ``tracker/merge_reach``
     - cover, 20
     - A partial write is stored over free old data (step 19), and one over
       a failed line answers SLVERR (step 16).
     - 17 s
     - passes
   * - ``reenc/check``
     - abc bmc3, 18
     - For a watched line, every request lies in the page and off the written
       line, pads use the old counter or the new major with minor 0, the line
       is read at most once, and it is written and its tag stored at most
       once, only after its old copy passed the check, as the old text under both pads
       with the tag of the new line. Every pad and hash uses the key slot of
       the page's key ID. Nothing is written once an error is reported, and
       only tag errors are reported.
     - 120 s
     - passes
   * - ``reenc/reach``
     - cover, 18
     - A failed check is reported (step 13), and the watched line is written
       (step 14) and its tag stored (step 17).
     - 21 s
     - passes
   * - ``init/check``
     - abc bmc3, 32
     - The mark rises once per command, to the mark at the command plus one.
       Every write follows the rise and lies in the region: data lines, MAC
       lines and counter lines of its pages, each page entry holding the new
       major and the command's key ID with base and written bits 0, and tree
       nodes wholly inside it. Data pads use the new major with minor 0.
     - 1,248 s
     - passes
   * - ``init/reach``
     - cover, 31
     - The mark is raised (step 9) and a counter line is written (step 30).
     - 26 s
     - passes
   * - ``tracker/two``
     - abc bmc3, 16
     - With two channels at a 512 B granule, the protected line on channel 0
       and the passthrough line on channel 1, each request port carries only
       lines of its own channel, and the checks of ``tracker/order`` and
       ``tracker/data`` hold (three reads and two writes) while either port
       waits on the other.
     - 31 s
     - passes
   * - ``dn/steer``
     - smtbmc bitwuzla, 20
     - With cold resets that come and go and the straps captured in each,
       every AR and AW leaves on the port of its address's channel, each
       arbiter receives unchanged the tracker's request of its port and every
       other master's request of its channel, and in one-channel mode port 1
       and its clock enable stay low. A request chosen freely goes down once,
       on its channel's port, and never when the lock refuses it, and only
       the tracker can be taken by both arbiters in one cycle.
     - 43 s
     - passes
   * - ``dn/merge``
     - smtbmc bitwuzla, 20
     - A master takes at most one answer per cycle, except the tracker's pair
       of read beats for read entries and different beats, whose channel 1
       beat arrives on the second read port, and exactly one answer is held
       on every other collision. RREADY is low exactly while a read beat of
       its port is held, a held beat goes in the next cycle, a read beat goes
       before a write answer, and the channels take turns per kind. Every
       answer of a request chosen freely reaches its master once, in beat
       order and unchanged, a read beat within 2 cycles and a write response
       within 12 cycles of its handshake on the port. A write refused under
       the lock waits only while its master takes other answers, and from its
       second cycle its channel grants that master no new read.
     - 449 s
     - passes
   * - ``dn/gate``
     - abc bmc3, 24
     - With cold resets that come and go, the clock enable of channel 1 is
       high in reset, low in one-channel mode, high while the channel is
       wanted or busy and in the cycle before it takes a request, and low
       after 16 idle cycles. While it is low the channel holds no request or
       answer, and an edge that the gate would block changes none of its
       control registers, queue counts or pointers.
     - 8 s
     - passes
   * - ``dn/arbiter``
     - abc bmc3, 20
     - The arbiter's own assertions hold in both channels: AR, AW and W hold
       until taken, R and B name only IDs in flight whose owner is already
       written, there is at most one grant per direction, the free counts
       match the free IDs, data reads leave the metadata credits, the B queue
       has room for every response, a held R beat and a waiting write answer
       stay, no write is granted that the lock must drop, and no master is
       granted without a request. Its four queues never overflow or
       underflow.
     - 28 s
     - passes
   * - ``dn/reach``
     - cover, 20
     - A tracker pair, also one for the followed read, collisions of the
       tracker's answers for the same beat and with a write entry, a read
       beat ahead of a write answer, turns of reads and of writes, a held R
       beat and a held write answer, both tracker ports granted together, and
       a gated channel 1 that wakes for a request. The followed write's
       response reaches its master more than three cycles after its
       handshake on the port, the refusal of a followed write reaches its
       master, also after more than two cycles, and the followed read's first
       beat arrives a cycle late and its last beat arrives.
     - 100 s
     - passes

Depths
~~~~~~

A bounded proof covers every input sequence from reset up to its depth. The
depths were chosen as follows.

* ``tracker/data`` runs to 16 cycles (steps 0 to 15). Step 15 is the first
  at which a read returns data written before it (both data covers of
  ``tracker/reach`` are first reached there). Write data follows its
  allocation by one cycle, which makes this trace one cycle longer than with
  data sent at allocation. The proof therefore covers every exchange of
  writes and reads that completes by step 15, and none that takes longer.
  ``tracker/order`` runs one cycle further.
* ``tracker/live`` keeps one read and one write with one ID, so that it can
  reach its depth in CI. A write sends its increment only once its data is
  in, and a read of its line sends its counter request only after the
  write's answer, so the read leaves later than when requests left in
  allocation order. A limit of 28 cycles fails at step 30, and the limit is
  32 (this proof). An entry allocated at step n that is still open at its
  limit is reported at step n + 33, so depth 36 (steps 0 to 35) lets an
  allocation at step 1 or 2 run into the limit.
* ``tracker/chain`` runs to 17 cycles (steps 0 to 16). Step 16 is the
  first at which a protected read completes with either answer
  (``tracker/chain_reach``).
* ``ctr_cache/counter`` runs to 28 cycles (steps 0 to 27). A request that
  misses is first answered after about 22 cycles (fetch, verify walk,
  install and replay), so the depth covers a fill, the answers that follow it
  and an overflow. With the update stage of counter lines, the first
  hand-off to re-encryption comes at step 27, so the proof's re-encryption
  checks (old major, key ID, the watched line's old minor, one request per
  overflow) hold for that first hand-off. With abc bmc3 the proof ran to 26
  cycles only, and depths 28 and 32 did not finish. With smtbmc and bitwuzla
  depth 28 takes about 11 minutes of processor time, so it is the longest
  proof of ``make formal`` after ``init/check``. Eviction, write-back and a
  second fetch of the watched counter line take longer and are checked only
  in simulation, by ``ume_ctr_cache_props``. A copy of the counter cache
  with its increment forward path removed, so that two close increments read
  the same stale block, failed this proof at step 25 when it ran to 26 cycles
  with abc bmc3. That copy has not been run against the proof at depth 28.
* ``hwm/rise`` is an unbounded proof by induction.
* ``rebase/prove`` is an unbounded proof by induction over the counter
  update alone. Its harness applies one increment of a free page and line per
  step to a counter line that starts at zero, so the rules of the format are
  part of the invariant.
* ``tracker/merge`` runs to 20 cycles (steps 0 to 19). The protected line
  starts with free data and its matching tag, so the old bytes differ from
  the new ones. A partial write is first stored at step 19 and a failed one
  first answers SLVERR at step 16 (``tracker/merge_reach``). The proof
  covers one merge and its failure, not a merge over a line that an earlier
  write in the same run changed.
* ``reenc/check`` runs to 18 cycles (steps 0 to 17). With the stand-ins the
  first line of a page is written at step 14 and its new tag stored at step
  17, and a failed check is first reported at step 13 (``reenc/reach``). The
  proof therefore covers the first two lines of a page, which run in the two
  line slots together, for any watched line, written line, page and
  counters. A whole page takes about 1,000 cycles in the unit test, so the
  end of a page and the claim that every other line is written are checked
  only in simulation (``a_done_all_lines``).
* ``init/check`` runs to 32 cycles (steps 0 to 31), as in release 1.0. A
  command first raises the mark at step 9, sends an edge request at step 11
  and writes its first counter line at step 21 (``init/reach``), after the
  drain, the drops, the edge pages and 9 cycles that clear the on-chip nodes.
  The proof covers the mark, the edge requests and failures and the counter
  lines written up to step 31 of any region of a window of 15 or 16 pages.
  With smtbmc and yices it reached only 23 cycles within its time limit, and
  depths 24 and 32 ran past it. With abc bmc3, depth 32 took 1,580 s of
  processor time in a run outside CI, so it is the longest proof of
  ``make formal`` and has a limit of 3,600 s. Data lines, MAC lines and nodes are first written
  after about 55 cycles and are checked in simulation only
  (``a_data_in_region``, ``a_mac_in_region``, ``a_node_in_region``).
* ``tracker/two`` runs to 16 cycles (steps 0 to 15), the depth of
  ``tracker/data``. It has no cover task of its own, so it has not been
  shown that a read returns written data by step 15 with two channels. The
  proof covers every exchange that completes by step 15, with either port
  waiting while the other moves, and none that takes longer.
* ``dn/steer``, ``dn/merge`` and ``dn/arbiter`` run to 20 cycles (steps 0 to
  19), the depth of ``dn/reach``, which reaches every one of its covers
  within it. The memory stand-ins stall freely, so no exchange has a longest
  time and the depth is not derived from one. It covers every run of 20
  cycles from reset. A write response of the followed request fails the
  bound of 12 cycles only after 12 cycles of waiting, so that bound is
  checked only for a response taken from its port by step 6. Longer runs
  are checked in simulation only, by ``ume_dn_channels_props`` in
  ``dn_channels`` and ``dn_channels_full``, where the write bound is 400
  cycles.
* ``dn/gate`` runs to 24 cycles (steps 0 to 23). Channel 1 closes its gate
  after 8 idle cycles, at the earliest at step 9, so a run can close the
  gate, stay gated and wake again within the depth. The proof's own idle
  check allows 16 idle cycles, twice the unit's 8, and can first apply at
  step 17, so it covers only runs in which channel 1 is last wanted or busy
  by step 6.

The re-encryption harness watches one free line of the page, and the
initialization harness one free page and line. The tracker harness follows
every entry by the index that the tracker gives at allocation and at
completion. Reads and writes carry one of two IDs
(except in ``tracker/live``), every read is the last line of its burst, and
each write's data is sent one cycle after its allocation under the index
that the allocation returned.

No (key, IV) pair used twice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No single unit sees every pad, so the rule is split into parts that each
unit owns.

#. Per line, the counters that the counter cache hands out are strictly
   increasing. An increment steps the minor by one from the last counter of
   its line, a rebase changes no minor, and an overflow gives every line of
   the page the next major with minor zero (``ctr_cache/counter``,
   ``rebase/prove``, ``a_inc_rises``, ``a_inc_from_last``).
#. An overflow raises the high-water mark to its new major, where that is
   higher, before its answer leaves (``ctr_cache/counter``,
   ``a_hwm_covers``), and the mark never falls outside a cold reset
   (``hwm/rise``, ``a_hwm_rises``).
#. Initialization gives every line of its region the mark taken at its
   command plus one, with minor zero, and raises the mark to it
   (``init/check``, and ``a_pad_counter`` and ``a_hwm_raised`` of the
   initialization checker).
   Because every major handed out so far is at most the mark, the new
   counters are above every earlier counter of those lines.
#. Every pad request of the tracker carries the line address and the counter
   that the counter cache answered for its entry (``tracker/chain``,
   ``a_iv_from_counter``). The pad that decrypts the old line of a merged
   partial write carries the old counter of that answer
   (``a_iv_from_counter`` only). Every pad request of re-encryption carries the
   line's old counter, to decrypt, or the new major with minor zero, to
   encrypt (``reenc/check``, and ``a_pad_counter`` of the re-encryption
   checker).

The parts rest on these assumptions. A key slot is reloaded only after its
traffic has drained, as the specification requires. A counter line read from
DRAM is the one last written back, which the integrity tree checks. A
write-back that fails downstream locks the engine, so no later pad is used. A warm reset
keeps the counter lines in DRAM only after a clean quiesce. The tree MACs
use the tree key, whose IV is covered by the deviation in the specification
and not by this decomposition.

Bind checkers
~~~~~~~~~~~~~

The checkers in ``dv/props`` are bound into their units with ``bind`` and are
listed in every file list that compiles the unit, so they run in every unit
and top-level test. They observe unit ports only.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Checker
     - Bound into
     - Assertions
   * - ``ume_tracker_props``
     - ``ume_tracker``
     - ``a_rd_alloc_free``, ``a_wr_alloc_free``, ``a_rd_rsp_has_entry``,
       ``a_wr_rsp_has_entry``, ``a_wr_data_once``, ``a_wr_rsp_after_data``,
       ``a_rd_id_order``, ``a_wr_id_order``, ``a_rd_burst_whole``,
       ``a_read_after_write`` (after a full-strobe write, until the first
       failed write), ``a_verified_before_return``, ``a_iv_from_counter``,
       ``a_ctr_tag_free``. Entries are followed by the index that the
       tracker gives at allocation and completion.
   * - ``ume_ctr_cache_props``
     - ``ume_ctr_cache``
     - ``a_rsp_tag_open``, ``a_inc_rises``, ``a_inc_step``,
       ``a_major_step``, ``a_inc_from_last``, ``a_read_last``,
       ``a_reenc_major``, ``a_reenc_known``, ``a_hwm_covers``,
       ``a_edge_done_open``, ``a_edge_one_open``, ``a_edge_fail_done``. The
       history of a region is dropped when the region is invalidated for
       initialization, and all history is dropped at reset.
   * - ``ume_tracker_merge_props``
     - ``ume_tracker``
     - ``a_merge_after_pass``, ``a_merge_bytes``, ``a_merge_fail_slverr``.
       The old line, its tag, hash and pads are followed by the write
       entry's tag.
   * - ``ume_reenc_props``
     - ``ume_reenc``
     - ``a_write_other_line``, ``a_store_once``, ``a_done_all_lines`` (unless
       the page was stopped by an error, a failed MAC fill or the lock),
       ``a_pad_counter``, ``a_page_key``, ``a_read_once``,
       ``a_write_after_check``, ``a_write_new_pads``,
       ``a_quiet_after_error``, ``a_fail_reported``.
       Every line of the page is followed, and the hash of an old line is
       matched by the text it carries.
   * - ``ume_init_props``
     - ``ume_init``
     - ``a_pad_counter``, ``a_hwm_raised``, ``a_write_after_raise``,
       ``a_data_in_region``, ``a_ctr_in_region``, ``a_mac_in_region``,
       ``a_node_in_region``, ``a_done_region`` (the first and last page of
       the region)
   * - ``ume_tree_top_props``
     - ``ume_tree_top``
     - ``a_hwm_rises``, ``a_hwm_taken``
   * - ``ume_walker_props``
     - ``ume_walker``
     - ``a_walk_rsp_open``
   * - ``ume_walker_bound_props``
     - ``ume_walker``
     - ``a_walk_within_bound``, at the ports only, against the bounds of the
       specification: 2V + (``DN_RETRIES`` + 1) x W for a verify walk and
       6 x (walk slots) x (P + 5 + H + V + (``DN_RETRIES`` + 1) x W) +
       (walk slots) - 1 for an update walk. H is the longest tree MAC of the
       run so far. R and W are the DRAM times that the testbench states
       through the checker's ``set_dram_times`` function, and otherwise the
       longest node read and write-back of the run so far, in flight ones
       included. ``a_read_within_stated`` and ``a_write_within_stated`` check
       the stated times. At the end of a run the checker prints its longest
       verify and update walks with their bounds, and its longest node read
       and write-back.

Gaps
~~~~

* No proof covers the walk bound. ``formal/walker_age`` holds the walker at
  a reduced configuration: two walk slots, two DRAM tree levels (``LEVELS``
  = 2), four node entries, one node cache set of two ways and two
  write-back places. Stand-ins for DRAM, GHASH and AES take one request at a
  time and answer in the next cycle, and update walks have a proof of their
  own. The harness counts the age of each walk slot from the cycle it leaves
  idle. Task ``verify`` asserts that the age stays within 440 cycles with
  verify walks, which is the specification's verify bound at this size with
  R = 4, W = 3 and H = 8. Task ``update`` asserts 3,073 cycles with update
  walks, the update bound at this size. Task ``answer`` asserts that every
  verify walk is answered once, under an open tag. None of them is in
  ``formal/proofs.txt``, because none finished in the two attempts made on
  a loaded machine:

  - ``verify`` by k-induction (smtbmc with Yices, induction length 24),
    bound 400: the base case passed all 24 steps in about 20 minutes. The
    induction step reached its last solver call (step 0) and was undecided
    at the 30-minute limit.
  - ``verify`` with ``abc pdr``, bound 400: stopped at its 25-minute limit in
    frame 17 with the verify slot's age undecided. Only the age of the
    update slot, which verify walks never take, was proved.
  - ``answer`` with ``abc pdr``: stopped at its 15-minute limit in frame 14.
  - ``update`` was not run.

  The age is not inductive on its own. A proof needs invariants that tie
  every waiting slot and node entry to the work that will wake it, and that
  bound the age by the work left. Those were not written.
  ``a_walk_within_bound`` checks the bound in every simulation.
* The re-encryption proof covers the start of a page and the
  initialization proof the start of a command, as their depths above
  describe. The end of a page and of a command are checked in simulation
  only.
* The re-encryption, initialization, walker and channel proofs read a clock
  gate from ``formal/common`` that passes every edge, because the solver
  cannot model the latch. They therefore assume that the clock enable covers
  every change of state, which the idle-gating test checks only for the AES
  pool, GHASH and walker. ``dn/gate`` proves it for channel 1 within its
  depth. An edge that the gate would block changes none of the channel's
  control registers, queue counts or pointers, and the channel holds no
  request or answer while the gate is closed. The data in its queues and
  capture registers is not compared, because it loads only with a request
  or an answer. The re-encryption, initialization and walker proofs also tie
  to zero the fill bits that the reader leaves undefined in indexed
  part-select writes, which are never stored.
* The re-encryption stand-ins answer one request at a time per channel with
  free stalls, downstream answers are always OKAY, and the new major is above
  the old one, as the counter cache gives it. AES results and read data
  carry one free bit in each byte, and the hash stand-in is a fold of the
  line, so results are free but consistent within a run. The tracker's
  ``merge`` task uses the same one bit per byte for written and old data.
* The initialization stand-ins answer with zero AES and hash results,
  because no property reads them, and only the command raises the mark. The
  window is 16 pages at fixed addresses, and commands, drains, drops and
  walk handshakes are free.
* The counter cache proof ties off the invalidate command and leaves the
  flush command free. The watched counter line starts in DRAM with a major
  below 2^54. Majors come from the high-water mark, which starts at 0 and rises by
  one per initialization or overflow, so a major of all ones, which would
  wrap to 0 on the next overflow, cannot occur in the product's life. Without
  this rule the proof fails on exactly that wrap. The downstream stand-in
  takes one request at a time, and its reads and writes take effect in
  acceptance order.
* The tracker proof uses one protected and one passthrough line, one key
  slot, single-line read bursts, two IDs, AES stand-ins whose pads and masks
  are zero, and no re-encryption or lock. Strobes are full except in the
  ``merge`` tasks. The rule that a burst's lines leave together is not proved
  (``a_rd_burst_whole`` checks it in simulation). The tracker checker knows
  the expected data of a read only after a full-strobe write, so a read
  after a merged partial write is checked by the tests' reference model
  alone. Stand-ins answer at once unless stated. The counter
  and MAC stand-ins answer each request once under its tag, and the MAC
  stand-in returns the MAC last written, except in the chain tasks, where
  counter answers and MACs are free, and in the merge tasks, where MACs
  are free. In the ``two`` task one DRAM stand-in serves both ports, one
  request at a time and from either port as it chooses. A port can therefore
  wait while the other moves, but the two channels never have transactions
  in flight together or answer out of their issue order. The tracker's
  second read port, which takes channel 1's beat of a pair, is tied off in
  every task, so the pair is proved only as far as the channels' second read
  port (``dn/merge``), not into the tracker's read line buffer.
* The counter cache proof sends a tag again only after its answer, and its
  walker stand-in answers each walk once under its tag. The tracker checker
  asserts the first (``a_ctr_tag_free``) and the walker checker the second
  (``a_walk_rsp_open``). The counter cache checker asserts that the cache
  answers only open tags (``a_rsp_tag_open``), which the tracker proof's
  counter stand-in assumes. The MAC cache's rule that it returns the MAC
  last written, which the tracker's ``data`` task assumes, is not asserted.
* The rebase proof holds one counter line of four lines per page and two
  extension entries, and it reads the counter update module alone, without
  the counter cache around it. The full size of 64 lines and 14 entries is
  checked in simulation only, by ``ctr_update_props`` under random steps and
  by ``ctr_update_cases`` against the Python model.
* The channel proofs hold two masters, the tracker with a port per channel
  and one steered master, with two read and two write IDs per port and W
  room for two lines. Each request port sends at most four requests in a
  run. The tracker's ports send only lines of their own channel, and port 1
  only in two-channel mode, which the tracker's own assertions and the
  tracker proofs assert. Requests hold until taken, as the own assertions of
  every downstream master require, and carry zero write data, so the W data
  is checked in simulation only. Line addresses are free in the bits that
  choose the channel at every granule and in the region bits, and the
  harness writes the master and a tag into the bits between them. The
  straps, the window and the metadata region are chosen freely in reset and
  then held, and the lock can rise at any time and then stays. The arbiter
  weights are held at 1, because they only choose which master goes first,
  which ``dn_arbiter`` covers, and the metadata credits are held at 1 too.
  With two read IDs a port therefore has at most one data read outstanding.
  The memory stand-ins take requests at will, answer only IDs in flight and
  in any order, send a read as two beats, answer a write once its address
  and last beat are in, and hold a beat or response until taken. These are
  the memory's own AXI rules. The arbiter's own assertions check in
  simulation that answers name IDs in flight (``a_r_id_known``,
  ``a_b_id_known``), and the other rules are not asserted. Read beats carry
  eight free data bits. One request of the run, chosen freely, is followed
  from its master to its port and back.

Protocol models
---------------

``make model`` runs the two Murphi models of ``dv/model`` outside CI.
``doc/protocol_model.rst`` gives the size of each configuration, what the
models leave out and the test that each counterexample became. In the last
run every configuration of the first group passed, and every configuration of
the second group failed with its expected message. The two long
configurations (``tree_long`` and ``line_errors_long``) passed in a separate
run of ``make -C dv/model long`` with the owed-retry rule.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Runs
   * - Must pass
     - ``tree``, ``tree_merge``, ``reenc``, ``reenc_long``, ``order``,
       ``overflow_chain``, ``line_errors``, ``pipeline``
   * - Long, must pass
     - ``tree_long``, ``line_errors_long``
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
shared among the units as ``dv/mutants/README.rst`` fixes. M12 and M14 changed
the fetch of the write-back buffer, which the MAC cache no longer makes, and
M04 and M05 changed register decode lines that now read the registered decode,
so these four rows left the table with their lines, together with the waiver
of M12. ``draw.py`` then added M31 and M32 in the register block and M33 and
M34 in meta. The line of M18 left with the AES round rewrite and that of M24
with the tracker's counter request queue, so both rows and the waiver of M24
left the table, and ``draw.py`` added M35 in crypto and M36 in front.

Compressed counters added 12 rows, M37 to M48, drawn by ``draw.py --since
d9f42c3`` over the lines changed since release 1.0: six in meta (counter-line
update, execute stage, fill and MAC cache), three in the initialization
engine, two in the walker's slot table and one in the re-encryption engine,
six of them in control logic. The tree top's changed lines hold no line that
an operator of the fixed list fits. A first run of the 12 new rows alone
(``MUTANT_IDS``) killed 11. M41 survived: it ties high the execute stage's
``i_rec_hit`` in the MAC cache, whose stage is built without the counter
branch that reads it. ``dv/mutants/equiv_m41.ys`` proves by induction that
the stage at the MAC cache's parameters is the same with the input tied low
or high, so M41 is equivalent. M32 is equivalent too (its cast keeps every bit
of a register that is already that narrow).

Two-channel interleaving added 12 rows, M49 to M60, drawn by ``draw.py --since
13fcceb`` over the lines changed since release 1.1: four in the downstream
channels and arbiter, four in the tracker's stage, two in the MAC cache and
two in the top-level glue, six of them in control logic. The last full
``make mutants`` (commit 0106b0a, on the RTL of commit d7c87e9) killed 11 of
them. M58 changes the reset value of the MAC cache's ``ex_epoch_r``, which is
read only through ``ex_go`` and loaded in exactly the cycles that set
``ex_valid``, so it cannot reach an output.

Rows listed in ``dv/mutants/equivalent.txt`` (M32, M41 and M58) are proved
equal to the RTL by their scripts in each ``make mutants`` instead of being
tested, and the run fails if a proof fails or ends undecided. No row is
waived. That run gave 51 killed and 3 equivalent of the 54 rows.

.. list-table::
   :header-rows: 1
   :widths: 12 18 50 20

   * - Unit
     - Rows
     - Killed by
     - Result
   * - crypto
     - M15 to M17, M19, M35
     - ``key_table_load``, ``aes_pool_order``, ``aes_lane_vectors``,
       ``ghash_vectors``
     - all killed
   * - meta
     - M10, M11, M13, M33, M34
     - ``ctr_evict``, ``ctr_basic``, ``ctr_errors``
     - all killed
   * - meta (counter lines)
     - M37 to M42
     - ``ctr_update_cases``, ``ctr_basic``, ``ctr_edge``
     - M41 equivalent, the others killed
   * - tree
     - M27 to M30
     - ``walker``
     - all killed
   * - tree (counter lines)
     - M46, M47
     - ``walker_small``, ``walker``
     - all killed
   * - front
     - M22, M23, M25, M26, M36
     - ``front_end``, ``tracker``
     - all killed
   * - reenc
     - M20, M21
     - ``reenc_clean``, ``reenc_mac_error_next``
     - all killed
   * - reenc (counter lines)
     - M48
     - ``reenc_clean``
     - killed
   * - dn
     - M01 to M03
     - ``dn_arbiter``
     - all killed
   * - regs
     - M06, M31, M32
     - ``regs``
     - M32 equivalent, the others killed
   * - init
     - M07 to M09
     - ``init``
     - all killed
   * - init (counter lines)
     - M43 to M45
     - ``init_edge``, ``init``
     - all killed
   * - dn (channels)
     - M49 to M52
     - ``dn_channels``
     - all killed
   * - front (channels)
     - M53 to M56
     - ``tracker_two``
     - all killed
   * - meta (channels)
     - M57, M58
     - ``mac_basic``
     - M58 equivalent, M57 killed
   * - top (channels)
     - M59, M60
     - ``top_tc_cold_reset``, ``top_two_channel_smoke``
     - all killed

Coverage and cover points
-------------------------

``make coverage`` builds every unit testbench and the top-level testbench under
Verilator with line and branch coverage, runs every test and seed of the
``tests.txt`` files as ``make test`` does, merges the coverage data with
``verilator_coverage`` and prints the figures per module, per unit and in
total. Each testbench is built once and its binary serves all its tests and
seeds. The top-level tests share one build and differ only in their
``+scenario=`` plusarg. Tests listed in ``dv/known_issues.txt`` or
``dv/cov/known_issues.txt`` are run, and their failure does not fail the
target. The second list holds runs that fail under Verilator only and cover
points that no test reaches yet, each with its reason. The target fails when
the total line or branch figure is under 90%, when a cover point below that is
not listed has a bin that was never hit, or when a build or run crashes, a test outside the known issues
fails, or a part of the report is missing. You set the number of parallel
builds and runs with ``JOBS``. You can limit the runs with ``TEST_FILTER`` for
a quick look, but the figures are then partial and the cover points fail.

A line counts as covered when any instance of its module executed it in any
test, so the figures do not depend on how many testbenches hold a unit. The
line figure comes from the line records of the merged info output, and the
branch figure from the branch points (``if``, ``else`` and the arms of
``?:``) of the merged database, counted once per source point. Note that
Verilator's line coverage counts procedural code only, so continuous
assignments are not part of either figure. You find the annotated sources in
``build/cov/annotate``, where a line marked ``%000000`` was never executed.

The coverage build adds the defines ``UME_TB_COVER``, which builds the
cover points of ``dv/top/tb_cover.sv``, and ``UME_TB_GATE_PATHS``, so the
top-level tests share the build of ``top_idle_gating``. Every top-level test
therefore also runs the testbench's check that the clock-gate enables are
high in reset. The C++ model is compiled at ``-O1``, its start-up code at
``-O0``.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cov/exclusions.txt`` with its reason. A line
names a file pattern and either a whole file or the exact text of the
excluded source lines. An entry that matches no line fails the target, so an
exclusion cannot outlive the code it names.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - ``dv/``
     - Testbench code. Only the RTL is measured, and the cover points come
       from covergroups, which stay in.
   * - ``rtl/models/``
     - Behavioural models of the PDK's RAM macros. They stand in for hard
       macros and are not delivered RTL.
   * - ``default`` arm of the key table's load state machine
     - Unreachable. The state register is reset and only ever takes a named
       state, and the arm only maps the unused encodings back to idle.

Cover points
~~~~~~~~~~~~

The cover points are the coverpoints of one covergroup in
``dv/top/tb_cover.sv``, sampled once a cycle in top-level runs and read back
from the merged database. A point is hit when every one of its bins is. The
points at the ports and the clock-gate enables follow the specification. The
others sample internal signals, which ``tb_cover.sv`` names through one macro
per unit, so a unit that renames a signal must update its probe there. The
downstream retry count is taken at the downstream port by address, so a
passthrough error followed by a later read of the same address also counts as
one retry.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - Cover point
     - Hit when
     - Result
   * - ``cp_same_cycle_ar_aw``
     - AR and AW to one line are accepted in one cycle.
     - hit
   * - ``cp_read_before_wdata``
     - A read waits for the W data of an older write to its line.
     - hit
   * - ``cp_overlap_hold``
     - The front end holds an AR or AW for an unallocated overlap.
     - hit
   * - ``cp_tracker_full``
     - All read entries, or all write entries, are in use.
     - hit
   * - ``cp_ctr_merge``
     - A counter request joins an outstanding fill.
     - hit
   * - ``cp_walk_merge``
     - Two walks wait on one node.
     - hit
   * - ``cp_walk_stop_level``
     - A walk stops at a cached ancestor, for each level 1 to 5, and at the
       on-chip level 6.
     - hit
   * - ``cp_dirty_ctr_evict``
     - A dirty counter line is evicted.
     - hit
   * - ``cp_dirty_node_evict``
     - A dirty node is evicted.
     - hit
   * - ``cp_expected_overwrite``
     - An update walk replaces a waiting slot's expected MAC.
     - missed, known issue
   * - ``cp_refetch_wait``
     - A fetch waits for a write-back and its parent update.
     - hit
   * - ``cp_busy_retry``
     - An entry gets busy and retries.
     - hit
   * - ``cp_owed_retry_order``
     - A request to a page that owes retries is answered busy behind the
       oldest owed retry.
     - hit
   * - ``cp_reenc_discard``
     - An entry without a counter copy discards its fetch when re-encryption
       ends.
     - hit
   * - ``cp_second_overflow_wait``
     - An overflow waits at the increment for the engine.
     - hit
   * - ``cp_key_hold``
     - A request is held for a slot reload.
     - hit
   * - ``cp_refuse_reason``
     - Each refusal reason occurs.
     - hit
   * - ``cp_error_cause``
     - Each logged cause occurs, and each tree level 1 to 6.
     - hit
   * - ``cp_retry_count``
     - A downstream transaction succeeds after 1, 2, 3 and 4 retries, and
       fails after the last.
     - hit
   * - ``cp_mac_partial_wb``
     - A MAC line is written back with partial strobes.
     - hit
   * - ``cp_dn_interleave``
     - Downstream R beats of two IDs arrive interleaved.
     - hit
   * - ``cp_aes_all_lanes``
     - All three AES lanes accept a block in one cycle.
     - hit
   * - ``cp_aes_low_class_slot``
     - A lower AES client is served by its guaranteed slot while the tracker
       requests.
     - hit
   * - ``cp_quiesce``
     - A quiesce is granted, denied, and granted while locked.
     - hit
   * - ``cp_warm_clean``
     - A warm reset finds the clean flag set, and clear.
     - hit
   * - ``cp_idle_gated``
     - All three clock-gate enables are low together.
     - hit
   * - ``cp_ctr_uneven``
     - A page in the flat format takes its first extension entry.
     - hit
   * - ``cp_ctr_flat_rebase``
     - A rebase frees the last extension entry of a page, so that it returns
       to the flat format.
     - hit
   * - ``cp_ctr_overflow_cause``
     - A page overflows by the minor-limit cause, and a page overflows by the
       entries-full cause.
     - hit
   * - ``cp_ctr_entries_full``
     - An increment is applied while all 14 extension entries of its counter
       line are used.
     - hit
   * - ``cp_init_edge``
     - Initialization sends an edge page to the counter cache, the rewrite is
       done, and an edge fetch fails.
     - hit
   * - ``cp_chan_held_answer``
     - A port's R beat waits with RREADY low while the other port's beat is
       taken, for each port.
     - hit
   * - ``cp_chan_pair``
     - The tracker takes one read beat from each channel in one cycle.
     - hit
   * - ``cp_chan_held_request``
     - An AR or AW waits on one port while the other port moves, for each
       port.
     - hit
   * - ``cp_chan_granule``
     - Two-channel mode is captured at 128 B, 256 B and 512 B.
     - hit
   * - ``cp_chan_dn_error``
     - A downstream error is answered on each port.
     - hit

The missed cover points are listed in ``dv/cov/known_issues.txt`` with their
reasons, so ``make coverage`` reports them without failing. An update that
meets a waiting expected MAC is reached only by the walker's unit test. No
test sees an owed retry answered behind an older one. In
``top_owed_retry_order`` the engine takes no further read of a page under
re-encryption from the twelfth until re-encryption has ended.
``top_tree_mismatch_levels`` tampers a counter line and nodes of levels 1
to 4, so it reaches the tree levels 1 to 5 of ``cp_error_cause``. Without
levels 2 and 5 in it, an earlier full run missed those two bins.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the last ``make coverage``, run by ``.ci/run`` from
a clean clone of commit fde491d (the logic of commit 967391d) on 8 cores
shared with the other CI targets. It ended 2,547 s into the CI run and passed
all 388 runs apart from ``top_tc_throughput_512`` (a known issue),
with 98.6% of the lines (5,909 of 5,992) and 99.1% of the branches (2,190 of
2,210), and every cover point
outside ``dv/cov/known_issues.txt`` was hit, the five of the channels
included. The table gives that run's figures by unit.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - crypto
     - 291 of 291, 100%
     - 142 of 142, 100%
   * - dn
     - 339 of 339, 100%
     - 144 of 144, 100%
   * - front
     - 1218 of 1226, 99.3%
     - 450 of 452, 99.6%
   * - init
     - 741 of 742, 99.9%
     - 330 of 332, 99.4%
   * - lib
     - 28 of 28, 100%
     - 16 of 16, 100%
   * - meta
     - 1345 of 1358, 99.0%
     - 479 of 484, 99.0%
   * - reenc
     - 339 of 340, 99.7%
     - 143 of 144, 99.3%
   * - regs
     - 270 of 271, 99.6%
     - 89 of 92, 96.7%
   * - top
     - 109 of 109, 100%
     - 46 of 46, 100%
   * - tree
     - 1229 of 1288, 95.4%
     - 351 of 358, 98.0%
   * - Total
     - 5909 of 5992, 98.6%
     - 2190 of 2210, 99.1%

Runs outside the tests
----------------------

Each unit is synthesized alone at the slow corner against the 2.60 ns clock
with ``make synth-unit UNIT=<module>``, and the README lists the worst slack
of each. The AES lanes run two rounds per stage (DR-14). One lane alone meets
the clock by 99.0 ps and the pool by 29.5 ps. ``make synth`` of the whole
design meets it by 57.9 ps on release 1.1's RTL, by 4.5 ps on the RTL of
commit d7c87e9 and by 38.1 ps on that of commit 967391d, with the AES pool as
its worst pair of units each time. Each unit is laid out alone by ``make pnr
PNR_TOP=<unit>``, and the whole design by ``make pnr``, with no negative slack
at either corner, and every routed netlist, the whole design's included, is
proved equal to its RTL. The synthesized netlist passes ``make gate-sim``. The
README gives the figures.
