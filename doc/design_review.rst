Design review
=============

The architecture was reviewed before design work began. Each finding below is
a concrete case that broke it, worked step by step. The architecture was then
fixed, and each fix is now a rule of the interface specification. Rows DR-01
to DR-14 come from the first review, which looked at ordinary operation,
limits, errors with mode changes, and the budgets. Rows DR-15 to DR-20 come
from a second reading of the fixed architecture.

The tests and runs in the last column are planned, and the test plan describes
them. A row stays open until its test passes.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 30 18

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
     - ``top_evict_walk_race``, ``walker_update_overwrite`` (planned)
   * - DR-02
     - The requested tree GMAC uses the child's address as IV, which repeats
       whenever a node changes. A few versions of one node reveal HT, after
       which a replayed counter block can be made to pass.
     - critical
     - The tree MAC encrypts the GHASH value XOR the address under the tree
       key. The specification states this deviation and its reason.
     - ``top_tree_mac_vectors``, ``top_replay_line_tree`` (planned)
   * - DR-03
     - A read of a page passes a busy check at allocation while an older
       write to the page is about to overflow. It then receives the new
       major while its line is still stored under the old one, and the tag
       check fails.
     - critical
     - Counter requests reach the counter cache in allocation order, the
       cache marks the page busy and answers busy, and a busy entry drops
       what it fetched and retries after re-encryption.
     - ``top_overflow_reads_in_flight``, ``ctr_cache_overflow`` (planned)
   * - DR-04
     - A write burst to the same lines allocates before a half-allocated read
       burst. A DMA master that holds W data until its reads return
       deadlocks, and in the mirror case a read returns stale data.
     - major
     - The front end holds an AR or AW that overlaps the unallocated part of
       an accepted burst on the other channel until that part has entries.
     - ``top_dma_read_then_write``, ``front_alloc_order`` (planned)
   * - DR-05
     - A write with the wrong key ID increments the page owner's minor before
       it is refused. DRAM keeps the old line, and the owner's next read locks
       the engine, so any guest can lock it.
     - critical
     - The counter cache compares the key ID before it increments. Every
       other refusal is decided in the front end before any counter request.
     - ``top_key_mismatch_write``, ``ctr_cache_key_mismatch`` (planned)
   * - DR-06
     - A read waiting behind a write to its line looks up its counter late,
       after a younger write has incremented it, and decrypts with a counter
       DRAM does not hold yet.
     - critical
     - Each entry receives its counter copy at allocation and keeps it.
       Younger writes wait for older reads of the line, and an overflow waits
       for entries holding old copies.
     - ``top_read_behind_write``, ``tracker_same_line`` (planned)
   * - DR-07
     - A data write, counter write-back or update walk's parent fetch fails
       downstream after the counters and the tree have moved on. The next
       read reports tampering.
     - major
     - These transactions are retried up to four times. After that the
       engine logs a downstream-fatal error with the address and locks.
     - ``top_dn_error_retry``, ``arbiter_retry`` (planned)
   * - DR-08
     - Two initializations of one region both assign the same major, so one
       (key, IV) pair encrypts two different lines. A cold reset followed by
       reloading the same key does the same.
     - major
     - The command raises the major high-water mark to the major it assigns.
       A cold reset clears every key, and the specification requires fresh
       keys after it.
     - ``top_init_twice``, ``formal_no_pad_reuse`` (planned)
   * - DR-09
     - After a power-down only the tree top survives. The tree key is lost
       and can be reloaded only without a valid tree, so the first counter
       miss after wake fails at level 1 and locks.
     - major
     - A warm reset keeps the tree key, the high-water mark, the flags, the
       error log and the configuration. Without a granted quiesce it clears
       tree-valid instead of reporting false tampering.
     - ``top_warm_reset_clean``, ``top_warm_reset_dirty`` (planned)
   * - DR-10
     - The read line buffer and the pad buffer, built as single register
       files, need up to two reads per cycle, and two AES lanes can write one
       macro in the same cycle. One line every two cycles is out of reach.
     - major
     - The buffers are banked by beat and by pad block so that no port
       exceeds one access per cycle. The specification counts the accesses
       per port.
     - ``top_throughput`` (planned)
   * - DR-11
     - With every write entry busy, an AW waits in the skid buffer and a
       later AR to the same line finds nothing in the tracker and returns
       old data.
     - major
     - The DR-04 rule counts bursts still in a skid buffer as accepted and
       unallocated.
     - ``top_read_after_aw_full`` (planned)
   * - DR-12
     - A quiesce requested after a lock never completes, because the lock
       stops the metadata writes that the flush and re-encryption need.
     - major
     - When locked, re-encryption is aborted and the quiesce drains the
       tracker, drops dirty metadata and grants.
     - ``top_lock_quiesce``, ``qchannel_sequence`` (planned)
   * - DR-13
     - One key table port serves both the AES key read and the GHASH powers
       read of every line, about one read per cycle at the target, with
       collisions on the latency path.
     - minor
     - The keys and the powers sit in separate macros, read by the AES pool
       and the GHASH unit on their own ports.
     - ``top_throughput``, ``top_read_latency`` (planned)
   * - DR-14
     - Two AES rounds per stage come to about 3 ns, the read latency path
       holds more registers than counted, and an idle count taken from the
       last B response fails while update walks still run.
     - minor
     - Rounds per stage is a lane parameter, synthesized early, with one
       round per stage if two miss. The specification lists the latency path
       registers and defines an idle cycle to include background work.
     - ``synth_aes_lane`` run, ``top_read_latency``, ``top_idle_gating``
       (planned)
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
     - ``top_evict_refetch``, ``model_tree_walk`` (planned)
   * - DR-16
     - A replayed level-1 node and its replayed parent arrive while level 3
       is delayed. The level-1 node matches the replayed parent and is
       installed, and a read of a second replayed page stops at it and
       returns replayed data with OKAY before the parent fails.
     - critical
     - Nodes are committed top down. A node is installed, or used to approve
       a child, only after its own parent has been verified. Fetches and
       hashes stay parallel.
     - ``top_replay_subtree_delayed``, ``walker_top_down_commit``,
       ``formal_verified_before_return`` (planned)
   * - DR-17
     - An older read gets busy during re-encryption. A younger write to the
       same line reaches the counter cache first after the page is done and
       takes minor 1, so the read's retry receives minor 1 while DRAM holds
       the line under minor 0. With two writes, DRAM ends behind the counter
       and the line is lost.
     - critical
     - Retries to a page are sent before any younger counter request to that
       page, in allocation order.
     - ``top_overflow_retry_order``, ``model_counter_order`` (planned)
   * - DR-18
     - Three pages overflow in turn. A read that got busy on the first page
       is stuck behind increments waiting for the engine, while the engine
       waits for a read of the second page that cannot return before the
       first read on the same ID. Nothing moves again.
     - major
     - Re-encryption and same-line writes wait only until older entries have
       fetched and verified, or written, their data and tag, never for
       upstream responses.
     - ``top_overflow_three_pages``, ``model_counter_order`` (planned)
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
     - ``top_overflow_stalled_counter``, ``model_counter_order`` (planned)
   * - DR-20
     - A transient read error during re-encryption makes the engine skip a
       line whose old counter is then gone. The next read of that line fails
       its tag check as if attacked. A failed MAC fill for a partial write,
       whose counter is already incremented, does the same.
     - major
     - Re-encryption reads and writes, and the data read and MAC fill of a
       partial write, are retried and then lock the engine with the
       downstream-fatal cause.
     - ``top_reenc_dn_error``, ``top_partial_write_dn_error`` (planned)
