Utena-MEE interface specification
=================================

Design
------

Utena-MEE is an inline memory encryption and integrity engine. It is placed
between the system cache and the memory controller, in front of one memory
channel or of two channels that share every line between them (see
`Channels`_). You configure a
protected window of up to 16 GiB of physical memory. Every 64-byte line inside
the window is stored in DRAM as AES-128-GCM ciphertext, and its 64-bit tag is
stored in a MAC line. Every line has a major and a minor counter that seed the
cipher. Two neighbouring 4 KiB pages share one compressed counter line, and the
counter lines are covered by an 8-ary integrity tree. Levels 1 to 5 of the tree
are stored in DRAM, while level 6 and the root are held on chip. A protected
read returns data only after the line's tag and its counter line's chain up to
the on-chip level have been verified.

Lines outside the window pass through in plaintext. The metadata region, which
holds the counter lines, MAC lines and tree nodes, cannot be reached from
upstream.

One clock, ``i_clk``, drives the engine, every AXI port, APB, the key port and
the Q-channel at 384 MHz. Every input is sampled and every output changes on
its rising edge. There are two synchronous active-low resets on that clock.
The cold reset ``i_rst_n`` clears everything. The warm reset ``i_warm_rst_n``
clears everything except the retained state listed under `Retained state`_.

In this document an address is a 40-bit byte address, a line is 64 bytes
aligned to 64, and a page is 4 KiB aligned to 4 KiB. Constants such as
``DN_RETRIES``, ``META_SPAN`` or ``CAUSE_DATA_TAG`` come from
``rtl/ume_pkg.sv``, and register names are the ``REG_`` constants there
without their prefix. A channel is one of the two memory channels, each with
its own master port. The five AXI channels are called AR, AW, W, R and B, and
AR and AW are the address channels.

Ports
-----

Clock, resets and test
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock for the whole block, 384 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Cold reset, synchronous, active low. Clears all state including the
       retained state.
   * - ``i_warm_rst_n``
     - in
     - 1
     - Warm reset, synchronous, active low. Clears all state except the
       retained state.
   * - ``i_test_en``
     - in
     - 1
     - Scan test enable. Forces every internal clock gate open. Tie low in
       functional use.

Straps
~~~~~~

The straps select one or two channels and the interleaving granule. The SoC
ties them to fixed values, and the engine reads them only during a cold reset
(see `Channel setting`_).

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_strap_channels``
     - in
     - 1
     - 0 for one channel, 1 for two channels.
   * - ``i_strap_granule``
     - in
     - 2
     - Interleaving granule: 0 for 128 B, 1 for 256 B, 2 for 512 B. Code 3 is
       reserved and is taken as 1.

Upstream AXI4 slave
~~~~~~~~~~~~~~~~~~~

The slave port is AXI4 with 256-bit data, 40-bit addresses and 6-bit IDs.
AxUSER carries the key ID of the request. Signals that AXI4 defines but that
are not listed here (AxREGION, xUSER other than AxUSER, RUSER, BUSER) are not
present.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_s_awvalid``, ``o_s_awready``
     - in, out
     - 1
     - Write address handshake.
   * - ``i_s_awid``
     - in
     - 6
     - Write ID.
   * - ``i_s_awaddr``
     - in
     - 40
     - Start address of the burst.
   * - ``i_s_awlen``
     - in
     - 8
     - Beats minus one.
   * - ``i_s_awsize``
     - in
     - 3
     - Bytes per beat, 1 to 32.
   * - ``i_s_awburst``
     - in
     - 2
     - INCR and WRAP are served. FIXED is refused.
   * - ``i_s_awlock``
     - in
     - 1
     - Exclusive flag. Exclusive writes are performed as normal writes.
   * - ``i_s_awcache``, ``i_s_awprot``, ``i_s_awqos``
     - in
     - 4, 3, 4
     - Accepted and ignored.
   * - ``i_s_awuser``
     - in
     - 6
     - Key ID of the write. Ignored outside the window.
   * - ``i_s_wvalid``, ``o_s_wready``
     - in, out
     - 1
     - Write data handshake. ``o_s_wready`` is only asserted for bursts
       whose AW has been accepted.
   * - ``i_s_wdata``
     - in
     - 256
     - Write data. Byte k of the beat is on bits [8k+7:8k].
   * - ``i_s_wstrb``
     - in
     - 32
     - Byte strobes.
   * - ``i_s_wlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``o_s_bvalid``, ``i_s_bready``
     - out, in
     - 1
     - Write response handshake.
   * - ``o_s_bid``
     - out
     - 6
     - ID of the burst answered.
   * - ``o_s_bresp``
     - out
     - 2
     - OKAY or SLVERR. EXOKAY and DECERR are never returned on B.
   * - ``i_s_arvalid``, ``o_s_arready``
     - in, out
     - 1
     - Read address handshake.
   * - ``i_s_arid``, ``i_s_araddr``, ``i_s_arlen``, ``i_s_arsize``,
       ``i_s_arburst``, ``i_s_arlock``
     - in
     - 6, 40, 8, 3, 2, 1
     - As for the write address channel.
   * - ``i_s_arcache``, ``i_s_arprot``, ``i_s_arqos``
     - in
     - 4, 3, 4
     - Accepted and ignored.
   * - ``i_s_aruser``
     - in
     - 6
     - Key ID of the read. Ignored outside the window.
   * - ``o_s_rvalid``, ``i_s_rready``
     - out, in
     - 1
     - Read data handshake.
   * - ``o_s_rid``
     - out
     - 6
     - ID of the burst answered.
   * - ``o_s_rdata``
     - out
     - 256
     - Read data, byte k on bits [8k+7:8k]. Zero on every beat whose
       response is not OKAY.
   * - ``o_s_rresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR, per beat. EXOKAY is never returned.
   * - ``o_s_rlast``
     - out
     - 1
     - Last beat of the burst.

Downstream AXI4 masters
~~~~~~~~~~~~~~~~~~~~~~~

The engine has two master ports, port 0 for channel 0 and port 1 for
channel 1. Together they carry every DRAM access of the engine, for data and
metadata alike, and each transaction goes out on the port of its line's
channel (see `Channel of a line`_). The two ports have the same signals and
rules. In the table, C stands for the port number, so ``o_mC_awvalid`` is
``o_m0_awvalid`` on port 0 and ``o_m1_awvalid`` on port 1. Every transaction
moves exactly one line and carries its full 40-bit address.

In one-channel mode port 1 never raises ``o_m1_awvalid``, ``o_m1_wvalid`` or
``o_m1_arvalid``, and its ready outputs behave as on port 0.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_mC_awvalid``, ``i_mC_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``o_mC_awid``
     - out
     - 8
     - Write ID, distinct from every other write outstanding on the same
       port.
   * - ``o_mC_awaddr``
     - out
     - 40
     - Line address, bits [5:0] zero.
   * - ``o_mC_awlen``, ``o_mC_awsize``, ``o_mC_awburst``
     - out
     - 8, 3, 2
     - Always 1 (two beats), 5 (32 bytes) and INCR.
   * - ``o_mC_awcache``, ``o_mC_awprot``
     - out
     - 4, 3
     - Always 4'b0011 (normal, non-cacheable, bufferable) and 3'b000.
   * - ``o_mC_wvalid``, ``i_mC_wready``
     - out, in
     - 1
     - Write data handshake. W beats follow the order of the AWs of their
       port.
   * - ``o_mC_wdata``, ``o_mC_wstrb``, ``o_mC_wlast``
     - out
     - 256, 32, 1
     - Beat 0 carries bytes 0 to 31 of the line, beat 1 bytes 32 to 63 and
       ``o_mC_wlast``.
   * - ``i_mC_bvalid``, ``o_mC_bready``
     - in, out
     - 1
     - Write response. ``o_mC_bready`` is high outside reset.
   * - ``i_mC_bid``, ``i_mC_bresp``
     - in
     - 8, 2
     - ID and response. SLVERR and DECERR count as errors.
   * - ``o_mC_arvalid``, ``i_mC_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``o_mC_arid``
     - out
     - 8
     - Read ID, distinct from every other read outstanding on the same port.
   * - ``o_mC_araddr``
     - out
     - 40
     - Line address, bits [5:0] zero.
   * - ``o_mC_arlen``, ``o_mC_arsize``, ``o_mC_arburst``, ``o_mC_arcache``,
       ``o_mC_arprot``
     - out
     - 8, 3, 2, 4, 3
     - Same constants as on the write address channel.
   * - ``i_mC_rvalid``, ``o_mC_rready``
     - in, out
     - 1
     - Read data. ``o_mC_rready`` is high outside reset, except in a cycle in
       which the response merge holds a beat that this port delivered earlier
       (see `Response merge`_). It comes from registers only.
   * - ``i_mC_rid``, ``i_mC_rdata``, ``i_mC_rresp``, ``i_mC_rlast``
     - in
     - 8, 256, 2, 1
     - Read beats. Beats of different IDs can be interleaved.

APB4 registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB control.
   * - ``i_paddr``
     - in
     - 12
     - Byte offset of the register. Bits [1:0] are ignored.
   * - ``i_pwdata``, ``i_pstrb``
     - in
     - 32, 4
     - Write data and byte strobes.
   * - ``i_pprot``
     - in
     - 3
     - Ignored. Access control belongs to the APB interconnect.
   * - ``o_pready``
     - out
     - 1
     - High in every access phase outside reset and the first two cycles
       after it, so a transfer takes two cycles. See `Register access rules`_.
   * - ``o_prdata``, ``o_pslverr``
     - out
     - 32, 1
     - Read data and error. See `Register access rules`_.

Key load, Q-channel and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_key_valid``, ``o_key_ready``
     - in, out
     - 1
     - Key load handshake from the security processor.
   * - ``i_key_id``
     - in
     - 6
     - Key slot. Ignored when ``i_key_tree`` is high.
   * - ``i_key_tree``
     - in
     - 1
     - High to load the tree key instead of a data key.
   * - ``i_key_value``
     - in
     - 128
     - AES-128 key, first key byte on bits [127:120].
   * - ``i_qreq_n``
     - in
     - 1
     - Quiesce request, active low. Passed through a two-flop synchronizer.
   * - ``o_qaccept_n``
     - out
     - 1
     - Quiesce accepted, active low.
   * - ``o_qdeny``
     - out
     - 1
     - Quiesce denied.
   * - ``o_qactive``
     - out
     - 1
     - High while the block is not idle (see `Idle cycles and clock
       gating`_).
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high, level. Driven from a register.

Address map
-----------

Three settings place the protected window and the metadata region.
``WIN_BASE`` and ``META_BASE`` are page-aligned byte addresses, each held in a
pair of registers (``WIN_BASE_LO`` with ``WIN_BASE_HI``, and ``META_BASE_LO``
with ``META_BASE_HI``), and ``WIN_PAGES`` is the window size in pages. While
``WIN_PAGES`` is not zero, an address ``a`` is classified as follows:

* metadata region, when ``META_BASE <= a < META_BASE + META_SPAN``
  (``META_SPAN`` is 0x8E00_0000 bytes, 2,272 MiB),
* protected, when ``WIN_BASE <= a < WIN_BASE + WIN_PAGES * 4096``,
* passthrough otherwise.

When ``WIN_PAGES`` is zero, which is its reset value, every address is
passthrough. You must keep the window and the metadata region apart and below
2^40. The engine does not check this, and overlapping regions give undefined
results.

Both regions are page aligned and AXI bursts do not cross a 4 KiB boundary, so
every burst lies wholly in one class. Within the window, the page index and
the window line index of an address are:

* ``p = (a - WIN_BASE) >> 12`` (22 bits),
* ``w = (a - WIN_BASE) >> 6`` (28 bits),
* the line's place in its page, ``i = w mod 64``.

Channels
--------

The engine serves one memory channel or two. With two, every line lives in one
channel, chosen by its address, and consecutive runs of lines
alternate between the channels so that a stream uses both. The front end, the
tracker, the caches, the walker and the engines serve both channels, and only
the downstream arbiters and ports are doubled. In one-channel mode the engine
behaves as if port 1 did not exist.

Channel setting
~~~~~~~~~~~~~~~

The setting is taken from the straps ``i_strap_channels`` and
``i_strap_granule``. The engine loads them in every cycle in which ``i_rst_n``
is low, so it keeps the values of the last cycle of the cold reset, and holds
them until the next cold reset. Granule code 3 is loaded as 1 (256 B). A warm
reset keeps the setting, because DRAM keeps its contents through one. A strap
change without a cold reset changes nothing until the next cold reset.
``CHANNELS`` shows the setting (see `Channels (0x04C)`_).

The setting decides in which channel every line lives, so DRAM contents
written before a cold reset with other strap values are not found again.

Channel of a line
~~~~~~~~~~~~~~~~~

With a granule of 2^G bytes (G = 7, 8 and 9 for granule codes 0, 1 and 2), the
channel of the line at address ``a`` is

``c = a[G] ^ a[G+8] ^ a[G+16]``

in two-channel mode and 0 for every line in one-channel mode. The rule applies
to every downstream transaction: data and metadata, protected and passthrough,
reads and writes, and every retry. Package function ``line_channel`` gives the
same value. Runs of 2^G bytes alternate between the channels, and the two upper
bits keep a power-of-two stride from staying on one channel. Address bits above
G+16 do not take part.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Line address
     - Channel at 128 B
     - Channel at 256 B
     - Channel at 512 B
   * - 0x00_0000_0000
     - 0
     - 0
     - 0
   * - 0x00_0000_0080
     - 1
     - 0
     - 0
   * - 0x00_0000_0100
     - 0
     - 1
     - 0
   * - 0x00_0000_0180
     - 1
     - 1
     - 0
   * - 0x00_0000_0200
     - 0
     - 0
     - 1
   * - 0x00_0000_8000
     - 1
     - 0
     - 0
   * - 0x00_0000_8080
     - 0
     - 0
     - 0
   * - 0x00_0001_0000
     - 0
     - 1
     - 0
   * - 0x00_0100_0080
     - 1
     - 1
     - 0
   * - 0x80_0000_0100
     - 0
     - 1
     - 0

Memory formats
--------------

Every item below is one line of 64 bytes. Byte k of a line is stored at the
line address plus k and travels on AXI byte lane k mod 32 of beat k / 32. When
this document treats a line as a number, byte 0 is the least significant byte
(the ``line_t`` view).

Data line
~~~~~~~~~

A protected data line holds the ciphertext of its 64 plaintext bytes. Bytes
16j to 16j+15 form GCM block j+1 (C1 to C4), with byte 16j as the first byte of
the block.

Counter line
~~~~~~~~~~~~

Counter line g holds the counters of pages 2g and 2g+1 of the window. Read as
a 512-bit number:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Content
   * - [131:0]
     - entry[0]
     - Page entry of page 2g.
   * - [263:132]
     - entry[1]
     - Page entry of page 2g+1.
   * - [264+13j+12:264+13j]
     - ext[j]
     - Extension entry j, j = 0 to 13.
   * - [511:446]
     - zero
     - Zero.

A page entry, with its bits counted from the entry's lowest bit:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Content
   * - [54:0]
     - major
     - Major counter of the page.
   * - [60:55]
     - key_id
     - Key ID that owns the page.
   * - [67:61]
     - base
     - Base minor of the page.
   * - [131:68]
     - written
     - Bit i is the low bit of the delta of line i of the page.

An extension entry, counted the same way:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Content
   * - [5:0]
     - high
     - The delta of the named line without its low bit, that is delta >> 1.
       The entry is free while this field is zero.
   * - [11:6]
     - line
     - Line i of the named page.
   * - [12]
     - page
     - 0 for page 2g, 1 for page 2g+1.

The minor of line i of a page is ``base + delta``, where ``delta`` is
``{high, written[i]}`` and ``high`` comes from the entry that names the page
and the line, or is zero when no entry does. The sum never passes 127. A used
entry names a line whose delta is at least 2, at most one entry names a line,
and a free entry is all zeros. A page that has no entry is in the flat format,
and a page with at least one entry is in the uneven format.

The counter line of a page outside the window is never used. In the line of
the last page of a window with an odd page count, ``entry[1]`` and every
extension entry naming page 1 stay zero.

Counter updates
~~~~~~~~~~~~~~~

A write to line i of page p that is not refused steps the line's minor by one.
The counter line is updated in this order:

#. The page overflows when ``base + delta`` is 127, or when ``delta`` is odd,
   the line has no entry and all 14 entries are used. The first is the
   minor-limit cause and the second the entries-full cause.
#. Otherwise the delta becomes ``delta + 1``. If ``written[i]`` was 0 it
   becomes 1. If it was 1 it becomes 0 and ``high`` goes up by one, in the
   line's entry or, when the line had none, in the free entry with the lowest
   j, which then names the page and the line.
#. Then, if every line of page p has a delta of at least 1, the page is
   rebased: ``base`` goes up by one and every delta of the page goes down by
   one. A line with ``written[i]`` = 1 clears it. A line whose delta is even
   and at least 2 sets it and lowers its entry's ``high`` by one, and an entry
   whose ``high`` reaches zero is cleared to all zeros. No minor changes, so
   nothing is re-encrypted.

An overflow sets the page's ``major`` to ``major + 1`` and its ``base`` and
``written`` to zero, clears every entry that names the page, and starts the
re-encryption of the page's other 63 lines (see `Counters and keys`_). The
written line is encrypted under the new major with minor 0. The other page of
the line is not changed.

Increments take effect in the order in which the counter cache takes them.
For increments of one line this is their acceptance order (see
`Same-line order`_). Between lines whose writes are in flight at the same time
the order is free. It decides which free entry a line takes, whether an entry
is taken and freed again by a rebase (and so the ``UNEVEN`` count), and, when
the page overflows, which of those writes fall before the overflow and which
after it, and for the entries-full cause which write overflows. While the page
does not overflow, every minor is the same in every order, because the minor
of a line equals the number of its writes since its page's major last changed.
A read returns the data that same-line order gives whatever the order. The
rewrite of an edge page by initialization and the increments of the other page
of its line are also taken in free order. The testbench must accept every such
order, or write the lines one at a time where it checks a counter line's bits,
a statistic or which write overflows.

Whole-page write passes keep a page flat: each pass rebases once, at its last
write. A page that is only written in whole passes overflows at the first write
of its 128th pass, as a minor of 7 bits would. That pass leaves every line but
the first one write ahead, and later passes in the same line order rebase at
the write of that line. A pass that takes the lagging line last instead makes
14 lines take entries and overflows by the entries-full cause at the 15th. A line written 127 times more
than its page's coldest line holds an entry with ``high`` 63 and overflows at
its next write, the same count. Only a counter line that needs a 15th entry
overflows earlier.

Example, for page 2g of a line with every field zero:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Write
     - Page 2g afterwards
   * - Line 3
     - ``written[3]`` = 1, minor of line 3 is 1, flat.
   * - Line 3
     - ``written[3]`` = 0, ext[0] = {page 0, line 3, high 1}, minor 2,
       uneven.
   * - Line 3
     - ``written[3]`` = 1, ext[0] unchanged, minor 3.
   * - Lines 0 to 63 except 3, once each
     - Each line's delta becomes 1. At the last of these writes the page
       rebases: ``base`` = 1, every ``written`` bit is 0, ext[0] keeps
       ``high`` 1, and line 3 has delta 2 and minor 3.
   * - Line 3
     - Delta 3, ``written[3]`` = 1.
   * - Lines 0 to 63 except 3, once each
     - The page rebases again: ``base`` = 2, ``written[3]`` = 0,
       ext[0] = {page 0, line 3, high 1}, line 3 at delta 2 and minor 4.

MAC line
~~~~~~~~

A MAC line holds the tags of eight consecutive window lines. The tag of window
line w is stored at bytes 8(w mod 8) to 8(w mod 8)+7, with its first GCM tag
byte at the lowest address.

Tree node
~~~~~~~~~

A node holds eight 64-bit tree MACs, one per child. The MAC of child c is
stored at bytes 8c to 8c+7, with its first byte (the top byte of the truncated
AES output) at the lowest address. A child whose first page lies at or beyond
``WIN_PAGES`` is outside the window. Its entry is zero and is never checked.

Tree levels
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 48

   * - Level
     - Index of the node holding counter line g
     - Nodes at 16 GiB
     - Stored in
   * - 1
     - g >> 3
     - 2^18
     - DRAM
   * - k = 2 to 5
     - g >> 3k
     - 2^(21-3k)
     - DRAM
   * - 6
     - g >> 18
     - 8
     - on chip
   * - root
     - g >> 18 (entry)
     - eight entries
     - on chip

Page p has counter line g = p >> 1. Counter line g is the child of entry g mod 8
of level-1 node g >> 3. A level-k node n is the child of entry n mod 8 of
level-(k+1) node n >> 3. Level-6 node n is checked against root entry n. A
walk never fetches above level 5, because level-5 nodes are checked against
the on-chip level-6 entries. Level 6 has addresses in the layout, because the
MACs of its nodes are bound to them, but nothing is ever stored there.

A counter line or node is inside the window when the first page below it is.
A cold read fetches at most seven metadata lines: the counter line, five nodes
and the MAC line.

Metadata addresses
~~~~~~~~~~~~~~~~~~

The metadata layout is fixed for a 16 GiB window, so every address is a shift
and an add. With ``B = META_BASE``:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Item
     - Address
     - Package function
   * - MAC line of window line w
     - ``B + 0x0000_0000 + (w >> 3) * 64``
     - ``mac_line_addr``
   * - Counter line g
     - ``B + 0x8000_0000 + g * 64``
     - ``ctr_line_addr``
   * - Node n of level k (1 to 6)
     - ``B + 0x8800_0000 + (k - 1) * 2^24 + n * 64``
     - ``node_addr``

The region ends at ``B + META_SPAN`` with ``META_SPAN`` = 0x8E00_0000. Counter
lines take 128 MiB, 1/128 of a 16 GiB window.

For example, with ``WIN_BASE`` = 0x00_8000_0000 and ``META_BASE`` =
0x10_0000_0000, the line at 0x00_8123_4580 has page index p = 0x1234, counter
line g = 0x91A, window line index w = 0x4_8D16 and place i = 22 in its page.
Its metadata is:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Address
     - Place of this line's entry
   * - MAC line
     - 0x10_0024_6880
     - bytes 48 to 55
   * - Counter line
     - 0x10_8002_4680
     - ``entry[0]``, ``written[22]`` at bit 90
   * - Level-1 node 0x123
     - 0x10_8800_48C0
     - entry 2
   * - Level-2 node 0x24
     - 0x10_8900_0900
     - entry 3
   * - Level-3 node 0x4
     - 0x10_8A00_0100
     - entry 4
   * - Level-4 node 0x0
     - 0x10_8B00_0000
     - entry 4
   * - Level-5 node 0x0
     - 0x10_8C00_0000
     - entry 0
   * - Level-6 node 0x0 (on chip)
     - 0x10_8D00_0000
     - entry 0, checked against root entry 0

Cipher rules
------------

Data lines
~~~~~~~~~~

Every protected line is exactly AES-128-GCM with a 96-bit IV, no additional
authenticated data and the tag truncated to its first 8 bytes. The key is the
data key in the slot named by the page's key ID. The IV is
``{a[39:6], major[54:0], minor[6:0]}``, big-endian, where ``a`` is the line
address and major and minor come from the page's counter line. For a line
address this equals the integer ``(a << 56) | (major << 7) | minor`` written
as 12 big-endian bytes.

In terms of the cipher, the AES input for GCM counter value n is ``IV || n``,
with n as a 32-bit big-endian number. The pads of blocks 0 to 3 are
E_K(IV || 2) to
E_K(IV || 5), the tag mask is E_K(IV || 1), H is E_K(0^128), and the tag is
the top 64 bits of ``GHASH_H(C1..C4, L) XOR mask`` with
``L = {64'd0, 64'd512}``. In Python this is:

.. code-block:: python

   sealed = AESGCM(key).encrypt(iv, plaintext, None)
   ciphertext, tag = sealed[:64], sealed[64:72]

Worked example (hex, bytes in address order):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Value
   * - Key
     - ``000102030405060708090a0b0c0d0e0f``
   * - Line address, major, minor
     - 0x12_3456_7880, 1, 5
   * - IV
     - ``12345678 80000000 00000085``
   * - Plaintext
     - bytes 0x00 to 0x3f in order
   * - E_K(IV || 1), the tag mask
     - ``64dedf6a236997f6cafc2d12d3b95dce``
   * - E_K(IV || 2), pad of block 0
     - ``6780d4868731dd12deaf592d8fb68183``
   * - Ciphertext bytes 0 to 31
     - ``6781d6858334db15d6a6532683bb8f8c``
       ``3310afb184fe9de4df025fedb2341e88``
   * - Ciphertext bytes 32 to 63
     - ``a81e6f20e1d039344137065fe39fe064``
       ``c9884b8fcfc7c1371c4154d23b7ec9d1``
   * - Tag, stored in its MAC line
     - ``635fb7b725d0cf4d``
   * - ``o_mC_wdata`` of beat 0, as a 256-bit number
     - ``881e34b2ed5f02dfe49dfe84b1af10338c8fbb832653a6d615db348385d68167``
   * - ``i_s_wdata`` of beat 0, as a 256-bit number
     - ``1f1e1d1c1b1a191817161514131211100f0e0d0c0b0a09080706050403020100``

Tree MACs
~~~~~~~~~

The tree MAC of a child, which is a counter line or a node, is:

``MAC = top 64 bits of E_T(GHASH_HT(B1..B4, L) XOR A)``

T is the tree key and HT is E_T(0^128). B1 to B4 are the child's four 16-byte
blocks in the same byte order as data blocks, ``L = {64'd512, 64'd0}`` (the
child is hashed as 512 bits of additional data with no ciphertext), and A is
``{child address[39:6], 94'b0}``, which is the child's 40-bit line address in
the first five bytes followed by eleven zero bytes. The child address is its
metadata address from the table above, including for on-chip level 6.

The GHASH value can be computed with Python's AESGCM, whose tag for empty
plaintext is that value XOR E_T(nonce || 1) for any 12-byte nonce. Below,
``aes`` encrypts one block with AES-128 and ``xor`` combines two byte strings:

.. code-block:: python

   x = xor(AESGCM(t).encrypt(nonce, b"", child)[:16], aes(t, nonce + b"\0\0\0\1"))
   mac = aes(t, xor(x, (addr >> 6 << 94).to_bytes(16, "big")))[:8]

Worked example, with tree key ``101112131415161718191a1b1c1d1e1f`` and
``META_BASE`` = 0x00_4000_0000. The child is counter line 0, whose two page
entries hold major 1, key ID 3, base 0 and no written bit, with every extension
entry free:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Value
   * - Child bytes 0 to 31, then 32 zero bytes
     - ``01000000000080010000000000000000``
       ``10000000000000180000000000000000``
   * - Child address
     - 0x00_C000_0000
   * - HT
     - ``eda330f90eecd16c003e5fb09bcff358``
   * - GHASH value
     - ``ad8c29ed8ef2bee64c569cae52330aaa``
   * - A
     - ``00c00000000000000000000000000000``
   * - MAC, stored at bytes 0 to 7 of level-1 node 0 (0x00_C800_0000)
     - ``67d565e6dcac60c6``

Deviation from the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements ask for each tree entry to be a GMAC under the tree key with
the child's address as IV. That IV is the same for every version of a node,
and so is the mask E_T(IV || 1). The XOR of the tags of two versions then
depends only on HT, and two such pairs are enough to solve for it. Knowing HT
and one stored entry, an attacker can compute a valid entry for any content at
that address, and a replayed counter line can be made to pass its parent's
check. The tree MAC above hashes the child under HT and then encrypts the hash,
with the address folded in, under T. The hash never appears outside the AES,
so HT is not exposed. The construction uses the same AES and GHASH units and
costs one more AES block per node.

The requirements also place the root and the top two node levels, 18 nodes, on
chip. Their tree has 2^22 counter blocks of one page each. With two pages per
counter line the tree has 2^21 leaves and one level fewer above them, so two
on-chip node levels would hold 72 nodes. The engine keeps five levels in DRAM
as before and holds level 6 (8 nodes) and the root on chip, which keeps the
cold read at seven metadata lines and the retained state at nine nodes.

Both the data tag and the tree MAC use one GHASH pass,
``X = B1*H^5 ^ B2*H^4 ^ B3*H^3 ^ B4*H^2 ^ L*H``, which equals the GCM GHASH of
the four blocks and the length block.

Counters and keys
~~~~~~~~~~~~~~~~~

Minor value 0 is a valid counter. After initialization every line of the page
has minor 0. Every protected line write that is not refused adds one to the
line's minor and is encrypted under the new value, following
`Counter updates`_. A write that finds minor 127, or whose line needs an
extension entry when all 14 are used, overflows. The page's major then goes up
by one and all 64 minors become 0. The written line is encrypted under the new
major with minor 0, and the other 63 lines are re-encrypted under the new major
with minor 0.

The engine keeps a major high-water mark. Initialization gives every page of
its region the major ``mark + 1`` and raises the mark to that value when the
command starts, and every overflow raises the mark to the new major if it is
higher. After a cold reset the mark is 0, so the first initialization uses
major 1. A page's major therefore never repeats under one set of keys.

Because a cold reset clears the mark, the security processor must load fresh
data keys and a fresh tree key after every cold reset. Reloading the same keys
after a cold reset would repeat IVs.

Upstream transactions
---------------------

Bursts and lines
~~~~~~~~~~~~~~~~

The front end splits each burst into the lines it touches, in the order of the
burst's beats, following the AXI address rules for INCR and WRAP bursts and
for narrow and unaligned transfers. Every line is then handled on its own, and
its result decides the responses of the beats that fall in it.

* Reads. The engine fetches the whole line. Each R beat carries the whole
  aligned 32-byte half of the line that holds the beat's address, so lanes
  outside a narrow transfer carry the line's current data. Every beat of a line
  carries that line's response. The beats of one burst are returned without
  beats of another burst between them. A WRAP read that starts inside a line
  and comes back to it reads that line again for its last beats, as a line of
  its own with its own response, and both visits count in the statistics.
* Writes. The bytes that the burst writes into one line, with their strobes,
  form one line write. The burst's B is SLVERR if any of its lines failed, and
  OKAY otherwise. Lines of the same burst that did not fail are written.

A protected line write is a full write when all 64 strobes of the line are
set, and a partial write otherwise, including a line written with all strobes
low.

The engine does not check the AXI burst rules. A burst that crosses a 4 KiB
boundary, a WRAP burst of a length other than 2, 4, 8 or 16, a size above 32
bytes or a WLAST in the wrong place gives undefined results.

Protected reads
~~~~~~~~~~~~~~~

A protected line read returns the line's plaintext with OKAY once the tag has
matched and the counter line is verified. The request's key ID (AxUSER) must
name a loaded slot and must equal the key ID in the page's entry of its counter
line.

Protected writes
~~~~~~~~~~~~~~~~

A full write increments the line's minor, encrypts the line, writes the
ciphertext downstream and its tag into the MAC cache, and answers once the
downstream write has been acknowledged.

Each line of an accepted AW takes its tracker entry as the AW is split into
lines, before its W beats arrive. A protected line sends its increment once
its last W beat has arrived and every older entry on its line has been
answered (see `Waits for write data`_), so its pads are computed after the
data is in. A line's response never comes before its last W beat.

A partial write is a read-modify-write of the whole line. It takes a tracker
entry like a full write, and its increment returns both the old and the new
counter. The engine then:

#. reads the old ciphertext and the old tag, once every older write to the
   line has been acknowledged,
#. checks the old tag under the old counter (pads and mask under the old IV),
   with the counter line verified to the root as for a read,
#. decrypts the old line and replaces the bytes whose strobes are set,
#. encrypts and tags the merged line under the new counter, and writes the
   whole line downstream with all 64 strobes set and its tag into the MAC
   cache.

Partial writes to different lines are processed in parallel, and the
same-line order below holds for them as for full writes. A partial write whose
increment overflows the minor starts re-encryption of the other 63 lines like
a full write. Its own line is merged from the old data under the old major and
minor and written under the new major with minor 0.

A partial write ends in one of these ways:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Old tag matches
     - The merged line is written, B is OKAY.
   * - Old tag does not match, or the counter line's chain fails
     - B is SLVERR, the line is not written, the error is logged (``DATA_TAG``
       with level 0, or ``TREE_MAC``) and the engine locks.
   * - Downstream error on the old line's read or on its MAC fill
     - Retried as in the `Error table`_. When the retries are spent, B is
       SLVERR and ``DN_FATAL`` is logged with the data line's address, also
       for a failed MAC fill, and the engine locks, because the counter has
       already moved.
   * - Refused (lock, no tree, unloaded slot, key mismatch, region under
       initialization)
     - B is SLVERR as for a full write. The counter is not changed.

Passthrough
~~~~~~~~~~~

A passthrough line is sent downstream unchanged as a one-line transaction. A
read fetches the whole line. A write carries the upstream strobes of that line,
and bytes the burst does not touch have their strobes low. AxUSER is ignored.
The downstream response is returned upstream as given for reads, and as SLVERR
for a failed write.

Unsupported requests
~~~~~~~~~~~~~~~~~~~~

FIXED bursts are refused wherever they point. Exclusive accesses
(AxLOCK = 1) are performed as normal accesses and answered OKAY, never EXOKAY,
which tells the master that the engine does not support exclusive access.

Downstream transactions
-----------------------

Every downstream transaction is one line, an INCR burst of two 32-byte beats at
a line address. Reads are answered beat 0 then beat 1, and writes once. Each
port has IDs of its own. On each port the engine has at most 64 reads and 32
writes outstanding and never reuses the ID of an outstanding read, or of an
outstanding write, on that port, so the memory of each channel may answer in
any order. One ID can be outstanding on both ports at once.

Protected data writes, counter lines, tree nodes and every write of
initialization are written with all 64 strobes set. A MAC line written back
from the MAC cache carries the strobes of the tags the cache holds, in groups
of eight bytes, because a full write allocates its tag without fetching the
MAC line. Passthrough writes carry their upstream strobes.

The order of downstream transactions is free apart from the following rules.
They hold on each port, because every transaction on a line uses the port of
that line. The engine assumes that a read issued after a write's B returns that
write's data, whatever the IDs. It never has two writes to one line outstanding. A read
and a write to one line are outstanding together only on a page being
re-encrypted, and the read's data is then discarded.

A transaction inside the metadata region is metadata traffic, and every other
transaction is data traffic.

Arbiters
~~~~~~~~

Each port has an arbiter of its own. It serves four classes (data reads, data
writes, metadata reads and metadata writes), shares its port between data and
metadata by the weights of ``ARB_SHARE``, keeps ``META_CREDITS`` of its port's
read IDs for metadata, allocates its port's IDs and sends the W beats of its
port in the order of its AWs. Both arbiters follow the one ``ARB_SHARE``
register, each applying it to the traffic of its own channel. The credits are
kept per channel because an eviction's node fetch needs a read ID on the
channel of that node.

The units that go downstream are the tracker, the counter cache, the MAC
cache, the walker, the re-encryption engine and the initialization engine.
The tracker has one request register per channel, and it picks data reads, the
old-line reads of partial writes and data writes oldest first among the lines
of each channel, so a slow channel never holds back lines bound for the other.
Every other unit offers one request at a time, which goes to the arbiter of its
line's channel. While that arbiter does not take it, the unit's later requests
wait behind it, whatever their channel. The choice of arbiter is made in the
cycle of the grant and adds no cycle.

Response merge
~~~~~~~~~~~~~~

Each unit takes at most one answer per cycle, a read beat or a write response.
The tracker also takes a second read beat in the same cycle when the two beats
are for read entries and for different beats of their lines, because its read
line buffer keeps each beat in its own bank. Otherwise, when both channels
have an answer for the same unit in the same cycle, one channel holds its
answer for that cycle, and on every such collision for that unit the channels
take turns. Which channel goes first after reset is free.

* A held R beat stays in its arbiter's R input register, and ``o_mC_rready``
  of its port is low in that cycle, so the next beat of that port waits on
  the port. The held beat goes out in the next cycle, because the turn is
  then its channel's.
* A write response (or the answer to a write dropped under the lock) waits in
  its arbiter while the other channel's R beat goes to the same unit, and two
  write responses take turns. ``o_mC_bready`` stays high.
* Within one channel, a read beat for a unit goes before a write response for
  the same unit.

No answer is lost or duplicated. In one-channel mode no collision can occur,
and the merge adds no cycle.

A unit held behind a busy channel, and an answer held by the merge, cannot
deadlock the engine. Every answer has its storage reserved in the engine when
its request is issued, so no answer waits for another request. Because DRAM
answers every transaction, a busy channel always drains, and the waiting
request then goes.

Registers
---------

Register map
~~~~~~~~~~~~

All registers are 32 bits wide. The access types are RW (read and write), RO
(read only), W1 (write 1 to act, reads 0) and W1C (write 1 to clear). The
reset column gives the value after a cold reset. Registers marked retained keep
their value through a warm reset, and the others take their reset value then.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 14 10 36

   * - Offset
     - Name
     - Access
     - Reset
     - Retained
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x554D_4501
     - n/a
     - Block identifier and version.
   * - 0x004
     - ``STATUS``
     - RO
     - 0x0000_0000
     - see fields
     - State flags.
   * - 0x008
     - ``WIN_BASE_LO``
     - RW
     - 0x0000_0000
     - yes
     - Window base address, bits [31:12].
   * - 0x00C
     - ``WIN_BASE_HI``
     - RW
     - 0x0000_0000
     - yes
     - Window base address, bits [39:32].
   * - 0x010
     - ``WIN_PAGES``
     - RW
     - 0x0000_0000
     - yes
     - Window size in pages.
   * - 0x014
     - ``META_BASE_LO``
     - RW
     - 0x0000_0000
     - yes
     - Metadata base address, bits [31:12].
   * - 0x018
     - ``META_BASE_HI``
     - RW
     - 0x0000_0000
     - yes
     - Metadata base address, bits [39:32].
   * - 0x020
     - ``INIT_PAGE``
     - RW
     - 0x0000_0000
     - no
     - First page of the initialization region.
   * - 0x024
     - ``INIT_PAGES``
     - RW
     - 0x0000_0000
     - no
     - Pages in the initialization region.
   * - 0x028
     - ``INIT_CMD``
     - W1, RO
     - 0x0000_0000
     - no
     - Start, key ID and result of initialization.
   * - 0x030
     - ``ERR_INFO``
     - RO
     - 0x0000_0000
     - yes
     - Cause and level of the logged error.
   * - 0x034
     - ``ERR_ADDR_LO``
     - RO
     - 0x0000_0000
     - yes
     - Logged address, bits [31:0].
   * - 0x038
     - ``ERR_ADDR_HI``
     - RO
     - 0x0000_0000
     - yes
     - Logged address, bits [39:32].
   * - 0x03C
     - ``ERR_CLEAR``
     - W1
     - 0x0000_0000
     - n/a
     - Clears the error log.
   * - 0x040
     - ``INT_STATUS``
     - W1C
     - 0x0000_0000
     - no
     - Interrupt causes.
   * - 0x044
     - ``INT_ENABLE``
     - RW
     - 0x0000_0000
     - yes
     - Interrupt enables.
   * - 0x048
     - ``ARB_SHARE``
     - RW
     - 0x0000_0824
     - yes
     - Downstream arbiter weights and credits.
   * - 0x04C
     - ``CHANNELS``
     - RO
     - straps
     - yes
     - Channel setting captured from the straps.
   * - 0x080 to 0x0D0
     - ``STAT_*``
     - RO, write clears
     - 0x0000_0000
     - no
     - Statistics counters, one per ``stat_e`` value.

Register access rules
~~~~~~~~~~~~~~~~~~~~~

* An access completes in its first access-phase cycle, with no wait state,
  except next to a reset. ``o_pready`` is low while either reset is asserted
  and in the first two cycles after it. An access whose setup phase falls in
  the first cycle after a reset gets one wait state, and one whose setup phase
  falls in the last cycle of a reset gets two.
* Read data is sampled in the setup phase, or, for an access set up in reset
  or in the first cycle after it, in the second cycle after the reset.
* A write honours ``i_pstrb`` byte by byte. A byte whose strobe is low keeps
  its value and has no W1 or W1C effect.
* Reserved bits read 0 and ignore writes. Writes to read-only registers are
  ignored.
* Only an access to an offset that is not in the map answers with
  ``o_pslverr`` high. It reads 0 and changes nothing.
* A write to ``WIN_BASE_LO``, ``WIN_BASE_HI``, ``WIN_PAGES``,
  ``META_BASE_LO`` or ``META_BASE_HI`` while ``STATUS.TREE_VALID`` or
  ``STATUS.INIT_BUSY`` is set is ignored, because the tree is bound to the
  layout. A request that still waits in the front end when such a write takes
  effect may be classified by the old layout or by the new one.
* A write to ``WIN_PAGES`` of a value above 0x40_0000, reserved bits
  included, is ignored.

STATUS (0x004)
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 58

   * - Bit
     - Field
     - Retained
     - Meaning when set
   * - 0
     - ``TREE_VALID``
     - yes, see `Warm reset`_
     - A tree has been built over the whole window. Protected requests are
       refused while it is clear.
   * - 1
     - ``LOCKED``
     - yes
     - An integrity or downstream-fatal error has locked the engine. Cleared
       only by a cold reset.
   * - 2
     - ``INIT_BUSY``
     - no
     - An initialization command is running.
   * - 3
     - ``CLEAN``
     - yes
     - All metadata in DRAM is consistent with the on-chip tree, because a
       quiesce was granted and nothing changed since.
   * - 4
     - ``TREE_KEY_VALID``
     - yes
     - A tree key has been loaded.
   * - 5
     - ``KEY_LOAD_BUSY``
     - no
     - A key load has been accepted and is not finished.
   * - 6
     - ``REENC_BUSY``
     - no
     - A page is being re-encrypted.
   * - 7
     - ``QUIESCED``
     - no
     - A quiesce has been granted and ``i_qreq_n`` is still low. Also set
       during and after a reset taken with ``i_qreq_n`` low.

Window and metadata base (0x008 to 0x018)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - ``WIN_BASE_LO``
     - [31:12]
     - Window base address bits [31:12]. Bits [11:0] read 0.
   * - ``WIN_BASE_HI``
     - [7:0]
     - Window base address bits [39:32].
   * - ``WIN_PAGES``
     - [22:0]
     - Window size in pages, 0 to 0x40_0000 (16 GiB). Zero disables the
       window and the metadata region.
   * - ``META_BASE_LO``
     - [31:12]
     - Metadata base address bits [31:12]. Bits [11:0] read 0.
   * - ``META_BASE_HI``
     - [7:0]
     - Metadata base address bits [39:32].

Initialization (0x020 to 0x028)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 56

   * - Register
     - Bits
     - Access
     - Field
   * - ``INIT_PAGE``
     - [21:0]
     - RW
     - Page index p of the first page of the region.
   * - ``INIT_PAGES``
     - [22:0]
     - RW
     - Number of pages in the region.
   * - ``INIT_CMD``
     - [0]
     - W1, RO
     - ``START`` when written, ``BUSY`` when read. Writing 1 starts a
       command. Reads as ``STATUS.INIT_BUSY``.
   * - ``INIT_CMD``
     - [1]
     - RO
     - ``DONE``. The last command ran to its end.
   * - ``INIT_CMD``
     - [2]
     - RO
     - ``REFUSED``. The last start was refused.
   * - ``INIT_CMD``
     - [3]
     - RO
     - ``FAILED``. The last command was aborted.
   * - ``INIT_CMD``
     - [13:8]
     - W, RO
     - ``KEY_ID``. Written together with ``START``, and taken only when the
       start is taken. Reads the key ID of the last command.

Error log (0x030 to 0x03C)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The log holds the first error event until you clear it. Later events while it
is full are not logged, but they still set the lock. When several events
arrive in one cycle with the log empty, one of them is logged and which one is
free. An event that arrives while a write to ``ERR_CLEAR`` takes effect is
logged. No event is dropped on its way to the log, so an event is left out
of the log only because the log is full or because another event arrived in
the same cycle. Two events that occur one cycle apart may arrive in the same
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - ``ERR_INFO``
     - [0]
     - ``VALID``. The log holds an error. The other fields and ``ERR_ADDR``
       are meaningful only while it is set.
   * - ``ERR_INFO``
     - [7:4]
     - ``CAUSE``, a ``cause_e`` value (1 for ``DATA_TAG``, 2 for
       ``TREE_MAC``, 3 for ``REENC_TAG``, 4 for ``DN_FATAL``).
   * - ``ERR_INFO``
     - [10:8]
     - ``LEVEL``. 0 for a data line or a downstream error, otherwise the level
       (1 to 6) of the parent whose entry did not match.
   * - ``ERR_ADDR_LO``
     - [31:0]
     - Logged address bits [31:0]. Always a line address.
   * - ``ERR_ADDR_HI``
     - [7:0]
     - Logged address bits [39:32].
   * - ``ERR_CLEAR``
     - [0]
     - Writing 1 clears ``ERR_INFO.VALID``, so the next error is logged. The
       lock stays. ``ERR_INFO`` shows the clear from the second cycle after
       the access phase of the write.

Interrupts (0x040, 0x044)
~~~~~~~~~~~~~~~~~~~~~~~~~

``o_irq`` is driven from a register. It is high while ``INT_STATUS`` and
``INT_ENABLE`` share a set bit, and may lag a write to ``INT_ENABLE`` by one
cycle. A status bit is set by its event whether or not it is enabled, and an
event in the same cycle as a clear of its bit wins.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Set when
   * - 0
     - ``INTEGRITY``
     - An error with cause ``DATA_TAG``, ``TREE_MAC`` or ``REENC_TAG`` is
       logged.
   * - 1
     - ``DN_FATAL``
     - An error with cause ``DN_FATAL`` is logged.
   * - 2
     - ``INIT_DONE``
     - An initialization command ends, is aborted or is refused.
   * - 3
     - ``KEY_REFUSED``
     - A tree key load is refused.
   * - 4
     - ``REFUSED``
     - An upstream line is refused for any reason in `Refusals`_.

Arbiter share (0x048)
~~~~~~~~~~~~~~~~~~~~~

The arbiters' settings change only performance, never results, so you can
write this register at any time. Each arbiter applies it to its own port (see
`Arbiters`_).

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [3:0]
     - ``DATA_WEIGHT``
     - 4
     - Grants to data transactions per round when both kinds wait. 0 acts
       as 1.
   * - [7:4]
     - ``META_WEIGHT``
     - 2
     - Grants to metadata transactions per round. 0 acts as 1.
   * - [12:8]
     - ``META_CREDITS``
     - 8
     - Read IDs of each port that data reads may not take. 0 acts as 1,
       because at least one is needed for an eviction to finish.

Channels (0x04C)
~~~~~~~~~~~~~~~~

A cold reset loads this register from the straps (see `Channel setting`_),
and a warm reset keeps it.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``TWO``
     - 1 for two channels, 0 for one.
   * - [2:1]
     - ``GRANULE``
     - Interleaving granule: 0 for 128 B, 1 for 256 B, 2 for 512 B. It never
       reads 3, and it reads the captured code in one-channel mode too.

Statistics (0x080 to 0x0D0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Register ``0x080 + 4 * s`` holds the 32-bit counter for ``stat_e`` value s.
Each counter saturates at 0xFFFF_FFFF. A write clears the bytes whose strobes
are set, whatever their value, and an event in the same cycle as the write is
lost. A counter takes an event two cycles
after it, so a read whose setup phase falls in the cycle of the event or the
next one does not count it yet.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Offset
     - Counter
     - Counts
   * - 0x080
     - ``RD_LINES``
     - Protected line reads that passed the front end, including those later
       refused for a key mismatch.
   * - 0x084
     - ``WR_LINES``
     - Protected line writes that passed the front end, on the same terms.
   * - 0x088
     - ``PASS_LINES``
     - Passthrough lines, read or written.
   * - 0x08C, 0x090
     - ``CTR_HITS``, ``CTR_MISSES``
     - Counter cache lookups of tracker requests that hit or missed. A lookup
       that joins an outstanding fill is a miss. Edge-page requests of
       initialization are not counted.
   * - 0x094, 0x098
     - ``MAC_HITS``, ``MAC_MISSES``
     - The same for tag lookups in the MAC cache.
   * - 0x09C, 0x0A0
     - ``NODE_HITS``, ``NODE_MISSES``
     - The same for node lookups of tree walks.
   * - 0x0A4, 0x0A8
     - ``META_RD_LINES``, ``META_WR_LINES``
     - Downstream reads and writes in the metadata region, retries included.
   * - 0x0AC
     - ``REFUSED``
     - Refused lines.
   * - 0x0B0
     - ``DN_ERRORS``
     - Downstream responses with SLVERR or DECERR, one per transaction
       attempt.
   * - 0x0B4
     - ``OVF_LIMIT``
     - Overflows of the minor-limit cause (see `Counter updates`_).
   * - 0x0B8
     - ``OVF_FULL``
     - Overflows of the entries-full cause.
   * - 0x0BC
     - ``REBASES``
     - Page rebases.
   * - 0x0C0
     - ``UNEVEN``
     - Increments that gave a page in the flat format its first extension
       entry.
   * - 0x0C4, 0x0C8
     - ``CH0_RD_LINES``, ``CH0_WR_LINES``
     - Downstream reads and writes on port 0, data and metadata, retries
       included, counted at the AR or AW handshake.
   * - 0x0CC, 0x0D0
     - ``CH1_RD_LINES``, ``CH1_WR_LINES``
     - The same on port 1.

``META_RD_LINES``, ``META_WR_LINES`` and ``DN_ERRORS`` count on both ports
together.

Bring-up
--------

After a cold reset you bring the engine up in this order:

#. Load the tree key through the key port with ``i_key_tree`` high.
#. Load the data keys that the window will use.
#. Write ``WIN_BASE``, ``META_BASE`` and then ``WIN_PAGES``.
#. Start an initialization of the whole window (``INIT_PAGE`` = 0,
   ``INIT_PAGES`` = ``WIN_PAGES``) and wait for ``INT_STATUS.INIT_DONE``,
   or for ``STATUS.INIT_BUSY`` to clear. ``INIT_CMD.DONE`` must then be set.

``STATUS.TREE_VALID`` is then set, and protected requests are served. Until
then they are refused. Passthrough requests are served from the first cycle
after reset.

Key load
~~~~~~~~

A key load is one handshake on the key port. ``o_key_ready`` is high when
neither reset is asserted, no earlier load is still running and no quiesce has
been requested or granted. The engine takes one load at a time and sets
``STATUS.KEY_LOAD_BUSY`` from the cycle after the handshake until the key and
its powers H to H^5 are written, when the slot becomes valid. The time a load
takes is not specified, so a testbench waits for ``STATUS.KEY_LOAD_BUSY`` to
clear or for ``o_key_ready`` to rise. Keys can never be read back.

A data key load is always accepted. A tree key load is accepted only while
``STATUS.TREE_VALID`` and ``STATUS.INIT_BUSY`` are both clear. Otherwise the
handshake still completes, nothing changes, and ``INT_STATUS.KEY_REFUSED`` is
set. ``STATUS.TREE_KEY_VALID`` is set when an accepted tree key load
finishes.

Key reload and drain
~~~~~~~~~~~~~~~~~~~~

Loading a slot that is already valid replaces its key after the slot's traffic
has drained:

* Protected requests with that key ID accepted before the key handshake are
  handled with the slot's old state. They are served with the old key, or
  refused when the slot was not loaded. This includes requests still waiting
  inside the front end.
* Protected requests with that key ID accepted in the cycle of the handshake or
  later are held, not refused, until the new key is written. They are then
  served with the new key. Because AXI address channels are in order, a held
  request also holds every later request on its address channel.
* The new key is written once no tracker entry, re-encryption or
  initialization uses the slot and no request accepted before the handshake
  still waits to use it.

Data written under the old key cannot be read under the new one. When you
give a slot to a new owner, initialize the pages that the new owner will use
before it accesses them. A read or partial write of a line written under the
old key, or an overflow of its page, fails a tag check and locks the engine.

Initialization
~~~~~~~~~~~~~~

An initialization command writes a page-aligned region of the window
(``INIT_PAGE`` to ``INIT_PAGE + INIT_PAGES - 1``) so that every line holds
encrypted zeros owned by ``INIT_CMD.KEY_ID``. A write of 1 to
``INIT_CMD.START`` is accepted when all of these hold, and is refused
otherwise:

* ``STATUS.LOCKED`` is clear,
* no quiesce is requested or granted,
* ``STATUS.TREE_KEY_VALID`` is set and the slot ``KEY_ID`` is loaded,
* ``INIT_PAGES`` is not zero and ``INIT_PAGE + INIT_PAGES <= WIN_PAGES``,
* while ``STATUS.TREE_VALID`` is clear, the region is the whole window.

A start written while ``STATUS.INIT_BUSY`` is set is ignored, and the running
command continues. It sets no ``INIT_CMD`` bit and no interrupt. Otherwise the
start is taken, which clears ``INIT_CMD.DONE``, ``REFUSED`` and ``FAILED``. A
refused start then sets ``INIT_CMD.REFUSED`` and ``INT_STATUS.INIT_DONE`` and
changes nothing else. An accepted start sets ``STATUS.INIT_BUSY`` from the
next cycle and clears ``STATUS.CLEAN``. The command then:

#. refuses the write lines named under `Initialization with traffic`_, and
   waits for every other request to the region accepted before ``INIT_BUSY``
   rose, and for re-encryption, running or waiting to start, to end,
#. takes the major M of the region as the high-water mark plus one, and raises
   the mark to M,
#. drops the cached metadata of the region without writing it back,
#. rewrites the page entry of each edge page (below) in the counter cache,
#. writes every data line of the region as the encryption of 64 zero bytes
   under major M and minor 0, every MAC line of the region whole, and every
   counter line inside the region with each of its pages in the window given
   the entry ``{major M, key ID, base 0, written 0}``, with every extension
   entry free and the entry of a page outside the window zero,
#. builds and writes the tree nodes that lie wholly inside the region, bottom
   up, and updates the nodes that straddle the region's edge through the tree
   walker, as an eviction would.

An edge page is a page of the region whose counter line holds another page
that is inside the window and outside the region. Only the first page of a
region that starts on an odd page, and the last page of a region that ends on
an even page below ``WIN_PAGES - 1``, can be edge pages. The other page keeps
its counters, so the line cannot be written whole. The counter cache fetches
and verifies the line as for a miss, if it is not cached, sets the edge page's
entry to ``{major M, key ID, base 0, written 0}``, clears every extension entry
that names the edge page and marks the line dirty. The command waits for this
before it writes any data line of the edge page. A downstream error on the
fetch is retried as for an update walk (see the `Error table`_). A fetch whose
retries are all spent logs ``DN_FATAL`` and locks the engine, a fetch that
fails its check locks it as any other, and either ends the command with
``INIT_CMD.FAILED``. A fetch that succeeds on a retry does not. A tracker
request for the other page that joins such a fetch waits through its retries
and is answered SLVERR if they are spent. The other page of an edge line is served throughout, also
while it is re-encrypted. A counter line whose other page lies outside the
window is inside the region and is written whole, so a command over the whole
window, which is the only one allowed while ``STATUS.TREE_VALID`` is clear,
never has an edge page.

M is taken after the wait because an overflow of a page in the region raises
that page's major by one. Taken earlier, M could equal the major that a late
overflow gave the page, and the same (key, IV) pair would encrypt two
different lines. The order of the writes on the master ports is free.

When the last write has been acknowledged, ``STATUS.INIT_BUSY`` clears, and
``INIT_CMD.DONE`` and ``INT_STATUS.INIT_DONE`` are set in the same cycle. A
command over the whole window builds a new tree, so it clears
``STATUS.TREE_VALID`` when it is accepted and sets it when it ends. At that
point every level-1 to level-5 node of the window is in DRAM, with zero
entries for children outside the window.

A lock or a downstream-fatal error during the command aborts it. The command
then ends with ``INIT_CMD.FAILED`` and ``INT_STATUS.INIT_DONE`` set, and a
command over the whole window leaves ``STATUS.TREE_VALID`` clear.

A reload of the slot ``KEY_ID`` that arrives while the command runs waits for
the command to end, so the region is written under the old key. A start for a
slot whose reload is waiting for its drain is accepted, because the slot is
still loaded, and the reload then waits for the command in the same way.

The engine checks the conditions again two cycles after the write. A lock
that arrives in those two cycles, or a reload of slot ``KEY_ID`` whose drain
ended in the cycle of the write or the cycle before, makes the engine refuse
the start at that check. ``STATUS.INIT_BUSY`` is then set for three cycles,
in which a tree key load is refused and a quiesce request is denied as for a
running command, and clears as ``INIT_CMD.REFUSED`` and
``INT_STATUS.INIT_DONE`` are set. Requests accepted while it was set are
served as if no start had been written, and nothing else changes.

Regions and the tree
~~~~~~~~~~~~~~~~~~~~

Call a counter line an item of level 0 and a node of level k an item of level
k. An item of level k covers ``N = 2 * 8^k`` pages. It lies inside the region
when every page below it that is inside the window is inside the region. With
``E = INIT_PAGE + INIT_PAGES``, the items of level k inside the region are
those with index i where

* ``i >= ceil(INIT_PAGE / N)``, and
* ``i < floor(E / N)``, or ``i < ceil(E / N)`` when ``E = WIN_PAGES``.

A node that is not inside the region but has a child inside it straddles the
region's edge. The command writes each inside item of levels 0 to 5 to DRAM
and each inside node of level 6 to the tree top. A counter line that holds an
edge page is not inside the region and is updated as given above. For each inside item
whose parent straddles, it starts an update walk in the tree walker with the
item's MAC. The walk writes the MAC into the parent, with a verified fetch of
the parent if it is not cached, and carries the parent's new MAC up to the
root as an eviction's update walk does. The other entries of a straddling node
are never changed. Only a command over the whole window writes the root whole.

The drop removes from the node cache exactly the nodes inside the region,
clean or dirty, and writes none of them back. A straddling node stays in the
cache, dirty or clean, because it holds the MACs of children outside the
region. The counter and MAC caches drop the region's inside counter lines and
MAC lines first and wait for their own write-backs, including the update walk
of every evicted counter line. Edge lines stay in the counter cache. The walker then waits until no walk and no node fetch is working
on an item inside the region, drops the inside nodes, and waits until no
write-back of an inside node is still on its way to DRAM.

Traffic outside the region is served at full rate throughout. A verify walk
for a page outside the region checks only the entries of its own ancestors, so
it passes while the command's update walks rewrite other entries of a shared
straddling node.

Ordering
--------

This section gives the outcome wherever requests meet on one address or one
resource. Where it says the order is free, the testbench must accept every
order.

Responses
~~~~~~~~~

* R bursts of one ID are returned in the order their ARs were accepted, and B
  responses of one ID in the order their AWs were accepted. This holds across
  protected, passthrough and refused lines.
* Responses of different IDs, and R against B, are in free order.
* The beats of one R burst are not interleaved with beats of another burst.

Same-line order
~~~~~~~~~~~~~~~

The engine behaves as one memory in which every line write and line read takes
effect in acceptance order. Acceptance order is the order of the AR and AW
handshakes. An AR and an AW accepted in the same cycle count as the AW first.
Within a burst, lines follow the burst's beat order. As a result:

* A read accepted after a write's AW returns the new data, even when the W
  beats arrive later.
* A read accepted before a write's AW returns the old data, and never waits for
  that write. A master may hold a write burst's data until its earlier reads to
  the same lines have returned.
* A master must not hold a write burst's data until a later read to the same
  line returns, because that read waits for the data.
* A refused or failed line write changes nothing.
* Reads to one line may complete in any order among themselves.

This rule applies to passthrough lines too.

Order across channels
~~~~~~~~~~~~~~~~~~~~~

Transactions on different ports are in no order with each other, and the
memory of each channel may answer in its own time. With two channels:

* A line always maps to one channel, so every rule that orders accesses to one
  line holds on that line's port as with one channel. This covers same-line
  order, a fetch that waits for its own write-back, retries and the rules of
  `Downstream transactions`_.
* A data line, its counter line, its MAC line and its tree nodes can lie on
  different channels. Their fetches overlap, and their order across the ports
  is free.
* The lines of one burst can come back from the two channels in any order.
  R and B still keep the per-ID order of `Responses`_.
* Every step that waits for DRAM waits for both ports: the quiesce's drain and
  write-backs, the wait of initialization and its end, the end of
  re-encryption and the drain after a lock.

Minor overflow with traffic on the page
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An overflow is invisible at the ports apart from latency and the DRAM contents.
Every request to the page, accepted before or after the overflowing write,
completes with the data that same-line order gives, and no error is reported.
When re-encryption ends, every line of the page is stored under the new major
and minor 0, except lines written since, which carry the minors of those
writes. An overflow on a second page waits until the first page is done.
Busy is kept per page: the other page of the counter line is served at its
usual latency throughout, and its writes go on updating the shared line. The
exception is the spare busy record of `Metadata caches`_: while it is in use,
a request to a page without a record of its own, which can be the other page,
is answered busy and asks again, which costs latency only.

Key reload with traffic
~~~~~~~~~~~~~~~~~~~~~~~

See `Key reload and drain`_. Traffic with other key IDs is not affected except
where it queues behind a held request on the same address channel.

Initialization with traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Whether a request to the region is served or refused depends only on the
cycle in which it is accepted, which is the cycle of its AR or AW handshake,
and on ``STATUS.INIT_BUSY`` in that cycle. The value in a cycle is what a read
whose setup phase falls in that cycle returns. For a start that passes its
check, the lines of a request that lie in the region are treated as follows:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Request accepted in
     - Its lines in the region
   * - a cycle before ``STATUS.INIT_BUSY`` first reads 1
     - served ahead of the command
   * - the first cycle in which ``STATUS.INIT_BUSY`` reads 1, which is the
       cycle after the access phase of the write to ``INIT_CMD.START``
     - refused (``REFUSE_INIT``)
   * - every later cycle in which it reads 1, up to and including the last
     - refused (``REFUSE_INIT``)
   * - the first cycle in which it reads 0 again, which is the first cycle in
       which ``INIT_CMD.DONE`` or ``INIT_CMD.FAILED`` reads 1, and any later
       cycle
     - served

A line is refused however long its request waits inside the engine, even
when it reaches the tracker after the command has ended. The requests served
ahead of the command include those that still wait inside the front end when
the command starts, for example because every tracker entry is taken, with
the exceptions given below.
Requests accepted while a start that fails its check holds
``STATUS.INIT_BUSY`` are served (see `Initialization`_).

Requests outside the region are served as usual while the command runs. The
command waits only for requests to the region accepted before
``STATUS.INIT_BUSY`` rose, and never for later traffic or for traffic
elsewhere.

Write lines to the region that still wait for W beats are the exception. In
the second cycle of ``STATUS.INIT_BUSY`` the engine refuses (``REFUSE_INIT``)
every write line to the region whose W beats were not all in by the first
cycle and that has not sent its increment, and the command does not wait for
them. This includes the lines of an AW that still waits in the front end for
its write entries, whose refusal is decided in that cycle and kept until the
lines reach the tracker, however late. As seen at the ports:

* A write line to the region whose last W beat arrives after
  ``STATUS.INIT_BUSY`` rises is refused, even when the beat arrives after the
  command has ended.
* A write line to the region whose W beats were all in before is served ahead
  of the command, and the command waits for it. A write line whose last beat
  arrives in the cycle in which ``STATUS.INIT_BUSY`` rises, or just before,
  may be served or refused, and the testbench must accept both.
* A read to the region accepted before ``STATUS.INIT_BUSY`` rose is served
  ahead of the command, except in the two cases below. A read accepted after
  a refused write of its line returns the data that the line held before
  that write, and it does not wait for that write's W beats.

A refused write line's beats are accepted and dropped, and its counter is not
changed. The refusal is needed because an increment made after the command's
wait would fetch the region's old counter line after the command has dropped
it, and its write-back would later overwrite the new line.

The command does not wait for two kinds of request accepted before
``STATUS.INIT_BUSY`` rose, because each may itself wait for W beats or for the
command:

* A request held for a key reload (see `Key reload and drain`_), and the
  requests queued behind it on its address channel. The reload may wait for
  the command.
* The ARs that wait in the front end while every read entry is taken by a read
  that waits for W beats the master has not sent (see `Waits for write data`_).

A line of these requests that reaches the region after the command has
finished its wait, and before ``STATUS.INIT_BUSY`` falls, is refused
(``REFUSE_INIT``), even though it was accepted before the command. A line that
reaches the region later is served, with the data and key that the line holds
after the command. The wait is not visible at the ports, so while the command
runs a testbench must accept both outcomes for such a read. A write line of
these requests is refused however late it reaches the region, as the rule for
write lines that wait for W beats gives, because none of its W beats can have
arrived when the command starts.

Waits for write data
~~~~~~~~~~~~~~~~~~~~

AXI lets a master hold the W beats of an accepted AW while it waits for other
responses. The engine lets only a few parties wait for those beats, and
everything else passes the write.

A write line takes its tracker entry when its AW is split into lines, but it
sends its increment, and so takes its counter copy and its pads, only once all
of its W beats have arrived. Until then it holds no counter copy. The entries
of one line form a chain in allocation order. A write sends its counter
request only after every older entry on its line has been answered, and a
read only after every older write on its line has been answered, so reads
after reads still run in parallel. An answer is a counter copy, a refusal or
an error, and a busy answer is none. Until its turn an entry waits in its own
entry. An entry that is answered busy also waits in its own entry and asks
again once the page's re-encryption has ended. Counter requests to other lines
and pages pass a waiting entry, and no request ever waits at the head of a
queue for another line's data.

The table below lists every party that can wait, directly or through others,
for the W beats of a write line E.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Party
     - Waits
     - Reason
   * - A request to the line of E accepted after E, and every later request on
       that line
     - yes
     - It sends its counter request only after E has been answered, and a read
       fetches only after E's data write has been acknowledged (see
       `Same-line order`_).
   * - A response that AXI orders on its ID behind the B of E or behind the
       response of such a request
     - yes
     - R and B order per ID (see `Responses`_).
   * - A later AW
     - yes
     - Its W beats follow those of E. It also waits for a write entry while
       every write entry is taken.
   * - A later AR, while every read entry is taken by reads that wait for W
       beats, or while an earlier AR that overlaps an unallocated line of a
       held write waits in the front end
     - yes
     - The read entries are full, or the AR channel is in order behind an AR
       that the front end holds (see `Internal ordering rules`_, rule 1).
   * - A reload of the slot of E's key ID, the requests with that key ID held
       for it and every later request on their address channel
     - yes
     - The reload waits until no tracker entry uses the slot (see
       `Key reload and drain`_).
   * - A quiesce, and every AR and AW not yet accepted when it was requested
     - yes
     - A quiesce waits until every accepted transaction has been answered (see
       `Q-channel`_).
   * - A request to another line of E's page, or to another page
     - no
     - Its counter request passes E.
   * - The re-encryption of E's page, the overflow that waits for the
       re-encryption engine, and requests that are answered busy
     - no
     - Re-encryption waits only for entries whose counter copies carry the
       page's old major, and E holds no copy.
   * - An initialization command
     - no
     - The command refuses E if its region covers E, even while E's AW still
       waits in the front end, and it lets a read of the region that an AW
       refused this way held back go ahead. It does not wait for ARs held
       behind read entries that all wait for W beats (see
       `Initialization with traffic`_).
   * - The counter cache and the path of counter requests to it
     - no
     - E waits in its own entry.

A master must not hold the W beats of an accepted AW until any of the
following:

* a response to a later request to a line that the AW writes, or that a
  later AW writes whose beats therefore wait too, or a response that AXI
  orders on its ID behind such a response or behind the B of one of those
  AWs,
* the acceptance of a later AW, or of an AR while 32 reads of lines whose W
  beats the master holds are outstanding, or while an AR to a line of a write
  that is not yet allocated waits to be accepted,
* while a reload of the slot of the AW's key ID is pending, the acceptance of
  or a response to a request with that key ID, or a request behind it on its
  address channel,
* the grant of a quiesce.

A master may hold W beats until any other response, including responses to
other lines of the same page and to pages under re-encryption or
initialization. With this rule no cycle of waits can form, however many pages
overflow while the beats are held.

The engine keeps the table true in these ways:

* Entries are allocated in acceptance order, and each line's entries take
  their counter copies in that order.
* ``o_s_wready`` is high whenever the oldest write line that waits for W beats
  has its entry. No other condition holds W beats back.
* Re-encryption and line writes wait only for entries that hold counter
  copies, initialization also for entries whose counter requests are in
  flight, and none of them for an upstream response (see
  `Internal ordering rules`_).

Internal ordering rules
~~~~~~~~~~~~~~~~~~~~~~~

The rules below are not visible as such at the ports. They are stated because
a design that breaks one of them reports tampering that never happened,
accepts a replayed line, or hangs, and the tests look for exactly those
outcomes.

#. A write's increment reaches the counter cache only after every older
   entry on its line has been answered, and a read's request only after every
   older write on its line has been answered. Allocation order equals
   acceptance order. An entry waits in its own entry until its turn, and a
   write line sends its increment only once all of its W beats have arrived.
   Requests to other lines and pages pass a waiting entry (see
   `Waits for write data`_). The front end holds an AR or AW that overlaps
   the not yet allocated lines of an accepted burst on the other address
   channel, including a burst still in a skid buffer, until those lines have
   entries.
   An AR does not wait for an AW whose lines are already refused by an
   initialization command, because those lines change nothing.
#. Each tracker entry keeps the counter copy it receives for its whole life,
   even while an older write to its line is still in flight. A read asks for
   its copy at allocation unless an older write on its line is still
   unanswered. The counter cache compares the key ID before it increments, so
   a refused write never changes a counter.
#. A line write waits until every older entry on the same line has fetched and
   verified its data (a read) or had its data write acknowledged (a write).
   Re-encryption of a page waits in the same way for every entry on the page
   whose counter copy carries the page's old major, whatever its age, because
   a read accepted after the overflowing write can take its copy before that
   write's W beats arrive. Neither waits for any upstream response, because R
   and B order per ID could otherwise close a cycle of waits across pages.
#. While a page is being re-encrypted, the counter cache answers busy to every
   request for it and records the tags it answered busy, in order. An entry
   that gets busy drops what it fetched, waits in its own entry and asks again
   once re-encryption has ended. The counter cache then serves only the oldest
   owed retry of the page and answers every other request to the page busy,
   so retries are served in the order of their first busy answer and before
   any younger request to the page.
#. The re-encryption engine works on one page at a time, and the counter
   cache holds one further overflowed page for it. An overflow that finds both
   taken waits at the increment. The wait is bounded, because re-encryption
   waits only for entries that hold counter copies, and such entries never
   wait for W beats.
#. When a page's re-encryption ends, every entry on the page that holds no
   counter copy yet discards the data and tag it fetched or has in flight and
   fetches them again. The tracker applies this before it accepts the next
   counter response for that page.
#. A request whose counter line has an open MSHR joins that MSHR, even when
   the line is already installed, so the waiters of a line are answered in
   arrival order. The MSHR stays open until its last waiter has been answered,
   and until then the line is never chosen as a victim.
#. The compare stage of the counter cache decides hit, data and MSHR join on
   the line as the operations ahead of it leave it, including an operation
   that wrote the line in the previous cycle.
#. A fetch of a counter line or node that has been evicted waits until its
   write-back has been acknowledged and no update walk, queued or running,
   still carries its MAC to its parent.
#. Tree nodes are committed top down. A fetched node is installed in the node
   cache, or used to approve a child, and a fetched counter line is accepted,
   only after its own parent has been verified. Fetches and hashes may run in
   parallel.
#. An update walk that writes entry c of node N, or an on-chip entry, also
   replaces the expected MAC of every walk and node fetch waiting to check a
   child against that entry. This includes an expected MAC whose read from
   the node cache is still in flight. Two update walks that reach one node
   write it in the order they started.
#. The walker keeps one walk slot for update walks, and each downstream
   arbiter keeps ``META_CREDITS`` read IDs of its port for metadata, so an
   eviction can always finish.
#. A write is answered once the MAC cache has taken its tag, and the cache
   applies the tag later. A drop or a flush of the MAC cache therefore first
   waits until every request that the cache took before it has been applied,
   so that no tag taken earlier lands behind the sweep, where a drop would
   leave it dirty and a flush would leave it unwritten.

Metadata caches
~~~~~~~~~~~~~~~

The caches are invisible at the ports apart from latency and the order of
metadata traffic. Their index and replacement are given here because the
eviction races of the tests depend on them. In each set an invalid way is
filled first, the lowest-numbered one.

.. list-table::
   :header-rows: 1
   :widths: 16 16 26 42

   * - Cache
     - Sets x ways
     - Set of an item
     - Victim when the set is full
   * - Counter
     - 64 x 8
     - ``g mod 64`` for counter line g
     - The least recently used way whose line has no waiters left to answer
       and neither of whose pages is under re-encryption.
   * - MAC
     - 32 x 8
     - ``(w >> 3) mod 32`` for window line w
     - The least recently used way whose line has no waiters left to answer.
   * - Node
     - 32 x 8
     - ``(n mod 32) XOR k`` for node n of level k
     - Round robin per set. The set's pointer advances on every fill that
       evicts, and recent use does not count.

The node cache folds the level into the set, so the nodes of one set differ
from level to level. Level-2 node 0, for example, is in set 2 together with
level-1 nodes 3, 35, 67 and so on (pages 48 to 63 plus multiples of 512) and
level-3 node 1. Once set 2 is full, any eight fills of it evict every node it
held, so reading line 0 of eight pages 48 + 512m whose level-1 nodes are not
cached evicts level-2 node 0. Fills of other sets never do.

Every answer and every install counts as a use for LRU. The counter cache keeps
a record for each of up to two pages that are under re-encryption or owe
retries. Further pages share one spare record, and while it is in use every
request to a page without its own record is answered busy and queued behind
it, which costs latency only.

Walk bound
~~~~~~~~~~

Every walk finishes within a bound once the memory and the cipher units answer
within theirs. Let R bound the time from the walker offering a node read to
the arbiter of its channel to its last beat, and W the time from the walker
offering a node write-back to its write response. The two are kept apart because a DRAM
can answer writes much later than reads. Let H bound the time from a tree
MAC's GHASH request to its AES result, and P = 2 x (walk slots + node entries)
+ 4 the longest wait of one requester for the node cache, which the walk slots
and node entries share round robin at up to two cycles each. P is 52 at the
built sizes (8 slots, 16 entries).

A verify walk that meets no hazard answers within
V = 5 x (P + 5) + (``DN_RETRIES`` + 1) x R + H + 8 x (node entries) +
5 x (walk slots - 1) + 12 + F x (``DN_RETRIES`` + 1) x W cycles, where
F = ceil(node entries / write-back places). The walker has four write-back
places, so F is 4 and V is 5R + 20W + H + 460 at the built sizes. The terms
are five node-cache lookups of five cycles each after their wait, the slowest
node fetch with all its retries (the missing levels are fetched and hashed in
parallel), one tree MAC, the commit engine passing once over all 16 entries at
up to eight cycles each (read, install and its wait for the port), the waits
of the five node checks, 12 cycles of request, response and error registers,
and the commit engine's waits for a write-back place.

A fill that evicts a dirty node needs a free place in the write-back buffer.
While every place is taken, the fill waits until one write-back has been
answered, with all its retries. The places drain in parallel, so one pass of
the commit engine waits for at most F write-backs. A flush also takes places,
and the bound holds for walks that do not overlap a flush.

A node check waits in the cycle in which an update walk writes a node in the
node cache, and while an update walk waits to write level 6. The second
wait lasts one cycle plus one for each root write that goes first. The
waiting write and those root writes each take a slot other than the verify
walk's, so one check waits at most (walk slots - 1) cycles.
A walk that first waits for the write-back of its node adds
(``DN_RETRIES`` + 1) x W, and one that waits for node entries or for an
update walk on its node adds at most one more V. A verify walk therefore
answers within 2V + (``DN_RETRIES`` + 1) x W, which is
10R + 45W + 2H + 920 at the built sizes.

An update walk moves up one level per step. Each step takes one node-cache
write, one tree MAC and, when the parent is not cached, one verified fetch
bounded by V, after a wait of at most (``DN_RETRIES`` + 1) x W for the
parent's own write-back. The walker hashes one updated node at a time, so with
U update walks in the walker the last one finishes within
6 x U x (P + 5 + H + V + (``DN_RETRIES`` + 1) x W) + U - 1 cycles, which is
240R + 1200W + 96H + 24823 at the built sizes with all eight slots taken. The
six steps are levels 1 to 5 and level 6. The last term is one cycle for the
root write of each other walk, because a write of level 6 that waits while a
root write goes first also holds back
the node-cache writes of the update walks. A flush issues one node-cache
command per line (256) and then waits for the write-back of at most 256 dirty
nodes, each within (``DN_RETRIES`` + 1) x W of reaching its arbiter.

These bounds are derived from the structure above. The proof and the tests
that check them are listed in the test plan.

Errors and lock
---------------

Refusals
~~~~~~~~

A refused line answers SLVERR, counts in ``STAT_REFUSED`` and sets
``INT_STATUS.REFUSED``. It is neither logged nor a cause of the lock. The W
beats of a refused write line are accepted and dropped.
Refusals are decided in the front end before any counter request and make no
downstream access. There are two exceptions. The counter cache finds a key
mismatch, and the tracker refuses a write line to a region under
initialization that was accepted before the command started (see
`Initialization with traffic`_).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Reason
     - Lines refused
   * - Locked (``REFUSE_LOCKED``)
     - Every protected line while ``STATUS.LOCKED`` is set.
   * - No tree (``REFUSE_NO_TREE``)
     - Every protected line of a request accepted while
       ``STATUS.TREE_VALID`` is clear.
   * - No key (``REFUSE_NO_KEY``)
     - A protected line whose key ID names a slot that is not loaded. A slot
       waiting for a reload is held instead.
   * - Key mismatch (``REFUSE_KEY_MISMATCH``)
     - A protected line whose key ID differs from the page's. The counter is
       not changed, but a read may already have fetched the data line.
   * - Initialization (``REFUSE_INIT``)
     - A protected line in the region of a running initialization command,
       accepted while ``STATUS.INIT_BUSY`` is set, and a write line to the
       region accepted before whose W beats were not all in when the command
       started (see `Initialization with traffic`_).
   * - Metadata region (``REFUSE_META``)
     - Every line in the metadata region.
   * - Unsupported (``REFUSE_UNSUPPORTED``)
     - Every line of a FIXED burst.

Error table
~~~~~~~~~~~

A retried transaction is sent again with the same address, data and strobes
until it succeeds or has been sent ``1 + DN_RETRIES`` times (five). Every
failed attempt counts in ``STAT_DN_ERRORS``.

.. list-table::
   :header-rows: 1
   :widths: 32 24 26 8 10

   * - Case
     - Upstream response
     - Log (cause, level, address)
     - Lock
     - Retry
   * - Data tag mismatch on a protected read
     - SLVERR on the line's beats
     - ``DATA_TAG``, 0, data line
     - yes
     - no
   * - Data tag mismatch on the old line of a partial write
     - SLVERR on B, line unchanged
     - ``DATA_TAG``, 0, data line
     - yes
     - no
   * - Counter line or node does not match its parent's entry
     - SLVERR to every request waiting on the walk
     - ``TREE_MAC``, parent level 1 to 6, child's metadata address
     - yes
     - no
   * - Tag mismatch of a line being re-encrypted
     - none, re-encryption aborted
     - ``REENC_TAG``, 0, data line
     - yes
     - no
   * - Refused line (see `Refusals`_)
     - SLVERR
     - none
     - no
     - no
   * - Downstream error on a passthrough read or write
     - the downstream code on R, SLVERR on B
     - none
     - no
     - no
   * - Downstream error on a protected data read
     - the downstream code (SLVERR or DECERR) on the line's beats
     - none
     - no
     - no
   * - Downstream error on a counter line, MAC line or node fetched for a
       read, a full write or the counter line of a partial write, with no
       update walk waiting on it
     - SLVERR to every waiting request that needs the fetched line, fill
       dropped. A full write's tag that waits on a failed MAC line fill is
       kept.
     - none
     - no
     - no
   * - Downstream error on a protected data write, on the data read or MAC
       fill of a partial write, on a read or write of re-encryption, on any
       write-back, on a node fetch that an update walk waits on, on the fetch
       of an edge page's counter line, or on a write of initialization
     - SLVERR to the request that waits on it, if any, once the retries are
       spent
     - ``DN_FATAL``, 0, line address of the failed transaction, once the
       retries are spent
     - yes
     - yes

A tracker request that reaches the counter cache while a failed fill still
answers its waiters joins it and is answered SLVERR too, and so does a
protected read that reaches the MAC cache. Every other MAC cache request waits
until the failed fill has answered its last waiter and then fetches the line
again, or allocates it without a fetch for a tag write, so each retry of a
partial write's MAC fill reads the MAC line again.

A downstream error is handled the same way on either port, and the channel of
a logged address follows from `Channel of a line`_. A downstream read error is
taken from the worse of the line's two beats, with DECERR worse than SLVERR.
Writes and everything that an update depends on are retried because a lost one would leave DRAM behind the counters and the tree,
and a later read would report tampering that never happened. Sending the same
ciphertext again under the same IV reveals nothing.

Other failures
~~~~~~~~~~~~~~

Refused key loads and initialization starts are described under `Key load`_
and `Initialization`_, and APB errors under `Register access rules`_.

Lock
~~~~

The lock is set in the cycle after a check fails with cause ``DATA_TAG``,
``TREE_MAC`` or ``REENC_TAG``, and at most two cycles after a retried
transaction fails for the last time. When the log was empty, the error's interrupt status bit and
``o_irq`` (if enabled) rise one cycle after the lock. ``STATUS.LOCKED`` stays
set until a cold reset. While locked:

* every new protected line is refused,
* every protected line in flight ends with OKAY and correct data or with
  SLVERR, never OKAY with wrong data,
* re-encryption and initialization are aborted,
* neither downstream arbiter grants a new write to the window or the metadata
  region from the cycle after the lock is set, so with ``i_mC_awready`` high no
  such write is presented on port C more than eight cycles after it,
* passthrough traffic is served as usual.

Resets
------

Both resets are synchronous and active low, and both may be asserted at any
time, including in the middle of traffic. While either is asserted, the engine
drives every valid output low (``o_s_bvalid``, ``o_s_rvalid``, and
``o_mC_awvalid``, ``o_mC_wvalid`` and ``o_mC_arvalid`` of both ports) and every
ready output low (``o_s_awready``, ``o_s_wready``, ``o_s_arready``,
``o_mC_bready`` and ``o_mC_rready`` of both ports, ``o_pready``,
``o_key_ready``), so no port accepts a transfer.
``o_irq`` and ``o_qdeny`` are low. ``o_qaccept_n`` follows the synchronized
``i_qreq_n`` during reset, so the engine leaves reset in the stopped state when
``i_qreq_n`` is low and in the run state when it is high. Hold ``i_qreq_n``
stable for three cycles before a reset ends.

A reset does not wait for transactions in flight. Requests accepted before it
are lost without a response, and downstream transactions are forgotten. You
must reset the upstream master and the downstream memory-controller ports with
the engine, or reset only while neither has a transaction outstanding, because
a response that arrives for a transaction issued before the reset is not
expected. The testbench's master and memory model drop their outstanding
transactions at each reset. DRAM keeps whatever writes had completed.

The first cycle after a reset behaves as follows. A request presented in that
cycle is served correctly, and its handshake may complete in that cycle or
later.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Port
     - After a cold reset
     - After a warm reset
   * - Upstream AXI
     - Every address is passthrough and is served.
     - Passthrough is served. Protected lines are refused until the data keys
       are reloaded, and also until the window is initialized when the tree
       was not kept.
   * - Downstream AXI
     - ``o_mC_rready`` and ``o_mC_bready`` of both ports are high. No
       transaction is outstanding. The channel setting is the one captured
       in the reset.
     - The same, with the channel setting kept.
   * - APB
     - Served, with the wait states of `Register access rules`_. Every
       register reads its reset value, apart from what an input taken in that
       cycle has changed by the next one (``STATUS.KEY_LOAD_BUSY`` after a
       key load, for example).
     - Served, with the wait states of `Register access rules`_. Retained
       registers read their kept values and the others their reset values,
       apart from what an input taken in that cycle has changed by the next
       one (``STATUS.KEY_LOAD_BUSY`` after a key load, for example).
   * - Key port
     - Loads are accepted.
     - Loads are accepted.
   * - Q-channel
     - Stopped or run state, following ``i_qreq_n``.
     - The same.
   * - ``o_irq``
     - Low.
     - Low, because ``INT_STATUS`` is cleared.

Cold reset
~~~~~~~~~~

A cold reset clears every register and flag, including the retained state. All
key slots and the tree key become invalid, the tree is lost, the high-water
mark returns to 0 and ``WIN_PAGES`` returns to 0, so every address is
passthrough. The straps are captured again (see `Channel setting`_). You must
then follow `Bring-up`_ with fresh keys.

Warm reset
~~~~~~~~~~

A warm reset alone clears everything except the retained state, and keeps
the channel setting. All data key slots become invalid, the caches are emptied without write-back, and the
tracker, statistics and interrupt status are cleared. Protected requests are
refused until the security processor reloads the data keys.

The clean flag decides whether the tree survives. If ``STATUS.CLEAN`` was set
when the warm reset was asserted, DRAM holds all the metadata, so
``STATUS.TREE_VALID`` is kept and traffic resumes once the data keys are
reloaded. If it was clear, dirty metadata has been lost, so the warm reset
clears ``STATUS.TREE_VALID`` and ``STATUS.CLEAN``, and you must initialize the
whole window again before protected traffic. This avoids reporting tampering
that never happened. A warm reset in the middle of write traffic always finds
``STATUS.CLEAN`` clear, because the first counter increment after a quiesce
clears it.

When both resets are asserted together, the cold reset decides.

Power
-----

Q-channel
~~~~~~~~~

The engine is a Q-channel device. It sees ``i_qreq_n`` through a two-flop
synchronizer, so it reacts two cycles after an edge. You must hold
``i_qreq_n`` low until ``o_qaccept_n`` falls or ``o_qdeny`` rises, as the
Q-channel protocol requires. When the synchronized ``i_qreq_n`` falls in the
run state, the engine either quiesces or denies.

A quiesce runs in these steps:

#. The engine stops accepting AR and AW. W beats of accepted AWs are still
   taken.
#. It waits until every accepted transaction has been answered, and until
   any key load and re-encryption in progress has finished.
#. It writes back every dirty counter line and waits for the write-backs
   already under way. Each write-back updates the tree up to the on-chip
   levels, which can dirty nodes, fetch others and evict some.
#. It writes back every dirty node.
#. It writes back every dirty MAC line.
#. It empties the counter, node and MAC caches.
#. It lowers ``o_qaccept_n`` and sets ``STATUS.QUIESCED`` in the same cycle,
   and sets ``STATUS.CLEAN`` from the next cycle.

Each step starts when the one before has ended. Every counter line write
is acknowledged before step 4 begins, and every node write before step 5
begins. The order within a step is free. The write-backs count in the
statistics like any other metadata traffic. DRAM then holds every counter
line, node and MAC line, and they agree with the on-chip tree.

When the engine is locked at the end of step 2, steps 3 to 5 are skipped. A
lock that arrives during step 3 or 4 ends the write-backs after that step,
and the writes the step still issues are taken and dropped like every write
of a locked engine. In both cases dirty metadata is dropped when the caches
are emptied, and ``o_qaccept_n`` falls without ``STATUS.CLEAN`` being set. A
write-back that fails its retries locks the engine, so it also leaves
``STATUS.CLEAN`` clear.

In the stopped state the engine accepts nothing on AR, AW or the key port,
and ``o_qactive`` rises in the cycle after a request is presented, and so only
while ``i_clk`` runs. A controller that stops ``i_clk`` in the stopped state
must restore it on activity that it sees elsewhere, for example on the
upstream interconnect. APB stays usable in
every state while the clock runs, but initialization starts are refused.
When the synchronized ``i_qreq_n`` rises, ``o_qaccept_n`` rises and
``STATUS.QUIESCED`` clears in the next cycle, and the engine runs again with
empty caches, so the first accesses to every page fetch their metadata and
verify it against the on-chip levels. ``STATUS.CLEAN`` stays set until the
first metadata change, which is a counter increment (including one that
overflows) or an accepted initialization start.

Denials
~~~~~~~

The engine denies a request in one case only: an initialization command is
running or waiting to begin (``STATUS.INIT_BUSY`` is set) in the cycle in
which the synchronized ``i_qreq_n`` falls. It then raises ``o_qdeny`` in the
next cycle and keeps running. ``o_qdeny`` falls in the cycle after the
synchronized ``i_qreq_n`` rises again, and from then on you may request
again. Wait until ``STATUS.INIT_BUSY`` has cleared, or for
``INT_STATUS.INIT_DONE``, before you do, or the new request is denied too.
Because starts are refused while a request is pending, no command can begin
between a request and its grant.

From the cycle in which the synchronized ``i_qreq_n`` falls until the engine
runs again, whether the request is pending, granted or denied,
``o_key_ready`` is low and initialization starts are refused with
``INIT_CMD.REFUSED``. A load that is waiting for ``o_key_ready`` behind an
earlier load when the request arrives is taken only after the engine runs
again.

Retained state
~~~~~~~~~~~~~~

The following state keeps its value through a warm reset and is cleared by a
cold reset:

* the tree top (level 6 and the root entries),
* the tree key and its powers H to H^5,
* the major high-water mark,
* ``STATUS.TREE_VALID`` (subject to the clean rule), ``CLEAN``, ``LOCKED``
  and ``TREE_KEY_VALID``,
* the error log (``ERR_INFO``, ``ERR_ADDR_LO``, ``ERR_ADDR_HI``),
* ``WIN_BASE_LO``, ``WIN_BASE_HI``, ``WIN_PAGES``, ``META_BASE_LO``,
  ``META_BASE_HI``, ``INT_ENABLE`` and ``ARB_SHARE``,
* the channel setting (``CHANNELS``), which a cold reset loads from the straps
  instead of clearing.

The retained flops are marked so that synthesis and the layout can find
them, for example to keep them on an always-on supply:

* Every flop of ``ume_tree_top`` is retained, and that module holds nothing
  else. It contains the tree top, the high-water mark, the tree-valid, clean
  and lock flags and the error log.
* Elsewhere, a retained flop has a name that ends in ``_ret_r``. These are
  the tree key, its valid flag and its powers in ``ume_key_table``, the
  configuration registers in ``ume_regs`` and the channel setting in
  ``ume_top_glue``.

Retained flops are reset by ``i_rst_n`` alone, or not reset at all where they
hold data that a retained flag qualifies (the tree top and the tree key and
its powers). Every other flop is reset by either reset. Because the powers of
the tree key are retained, a warm reset does not recompute them.

Idle cycles and clock gating
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cycle is idle when all of the following hold:

* no AR, AW, W or key load is presented (``i_s_arvalid``, ``i_s_awvalid``,
  ``i_s_wvalid`` and ``i_key_valid`` are low),
* every accepted AR has returned its last R beat and every accepted AW its B,
* no key load is in progress,
* no background work is in progress. Background work is any update walk,
  write-back (including one that waits to be retried), flush, re-encryption
  (including an overflow that waits for the re-encryption engine) or
  initialization, any tag that the MAC cache has taken and not yet written
  into its line, and any downstream transaction outstanding on either port.

``o_qactive`` is low in the cycle after an idle cycle and high in the cycle
after any other cycle.

The AES lanes, the GHASH unit and the walker each have a clock gate whose
enable is high while any of its stages holds a valid item or a request waits
for it. Inside an AES lane, every stage register has a gate of its own that
opens only in a cycle in which a block moves into that stage or either reset
is asserted, and only while the lane's gate is open. The initialization engine
and the re-encryption engine each have one clock gate over the whole engine. Its enable is high while the engine is busy
or a command or request waits for it, and for one more cycle after the
initialization engine goes idle, so that its result pulses end. The tree top
has a clock gate whose enable is high in every cycle that writes a node or
changes its flags, high-water mark or error log, and while either reset is
asserted.

The arbiter and port logic of channel 1 sit behind a clock gate of their own.
In one-channel mode its enable is low outside reset. In two-channel mode it is
high while a request waits for channel 1 or channel 1 holds anything (a
queued address or write data, an outstanding ID, a captured beat or a waiting
B), and it falls within 16 cycles of the last such cycle. Channel 0 is not
gated.

Every clock gate that the RTL places is open while either reset is asserted,
including the stage gates of the AES lanes and the gate of channel 1. The
resets are synchronous, so a flop behind a closed gate would otherwise keep
its power-up value. The idle-gating target below counts consecutive idle
cycles. A RAM's enable is high only in cycles in which it makes an access.

Storage banks held in flops (the tracker's line and pad buffers, the cache
tags and fill buffers, the write-back buffers and the other arrays written by
an enable) are clocked through gates that synthesis inserts, each enabled by
the write enable of its bank. After 16 idle cycles no write enable of a RAM,
a cache tag array, the tree top or the re-encryption line table is asserted.

Clock-gate enables
~~~~~~~~~~~~~~~~~~

You can read the clock-gate enables in simulation at the paths below, relative
to ``ume_top``. An enable is high in every cycle in which its clock runs, and
also while either reset is asserted. ``i_test_en`` opens the gates but does not
raise these signals.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Unit
     - Path
     - Width
   * - AES lanes
     - ``u_aes_pool.o_lane_clk_en``
     - ``AES_LANES``, bit l for lane l
   * - GHASH unit
     - ``u_ghash.o_clk_en``
     - 1
   * - Walker and node cache
     - ``u_walker.o_clk_en``
     - 1
   * - Initialization engine
     - ``init_clk_en``
     - 1
   * - Re-encryption engine
     - ``u_reenc.o_clk_en``
     - 1
   * - Tree top
     - ``tree_top_clk_en``
     - 1
   * - Channel 1 arbiter and port
     - ``u_dn.o_ch1_clk_en``
     - 1

Performance
-----------

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Requirement
   * - Throughput, one channel
     - With all metadata cached, protected read data leaves on R at no less
       than 0.95 beats per cycle (95% of 12.3 GB/s, one line every two cycles).
   * - Throughput, two channels
     - The same at each granule (128 B, 256 B and 512 B), with each channel's
       memory returning the first beat 40 cycles after the AR handshake and at
       most 3 beats in any 4 cycles.
   * - Read latency
     - With counter and MAC cache hits, the first R beat of a line is valid at
       most 10 cycles after the cycle in which the line's last downstream R
       beat is accepted, on either port.
   * - Metadata traffic
     - From cold caches, a 1 MiB sequential stream moves metadata bytes of at
       most 16% of its data bytes for reads and 30% for writes, counting every
       counter, MAC and node read and write, including the flush at the end.
       This holds in both modes and at each granule, and in two-channel mode
       the test reports each channel's share of the data and metadata lines.
   * - Idle gating
     - After 16 idle cycles the clock enables of the AES pool, GHASH, walker
       and channel 1 are low.

The channel memory of the two-channel target carries 0.75 beats per cycle, less
than the 0.95 that the stream needs, so the target is met only when both
channels carry lines at the same time.

Read-latency path
~~~~~~~~~~~~~~~~~

With counter and MAC hits, the pads and tag mask are ready and the tag is
known before the data arrives. The registers between the last downstream beat
and the first R beat are:

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - Unit
     - Register
   * - 0
     - port
     - last beat of the line on ``i_mC_r*``
   * - 1
     - downstream arbiter of the channel
     - R input register
   * - 2
     - tracker
     - beat written into the read line buffer, line staged for GHASH
   * - 3
     - GHASH
     - stage 1, five carry-less products
   * - 4
     - GHASH
     - stage 2, fold and reduction
   * - 5
     - tracker
     - tag compare result, entry ready to answer
   * - 6
     - tracker
     - response select, read line buffer and pad buffer read
   * - 7
     - front end
     - R output register, ``o_s_rvalid`` high

The path holds seven registers against a limit of ten. Every skid buffer on it
(arbiter response routing, GHASH request and response, R output) passes data
straight through when empty. The response merge adds no register. A beat
that the merge holds for one cycle, which happens only when both channels
answer the same unit and the tracker cannot take both beats, takes one cycle
more on this path.

Two-channel read budget
~~~~~~~~~~~~~~~~~~~~~~~

At 256 B a sequential read stream puts 16 of the 32 read entries on each
channel. Any 32 consecutive lines hold exactly 16 lines of each channel, except
near a multiple of 2^(G+8) bytes, where the pattern of runs flips and one
channel holds up to 18, 20 or 24 of them at 128 B, 256 B or 512 B. Each channel
must carry 0.2375 lines per cycle, half of 95% of one line every two cycles, so
an entry may live at most 67 cycles (16 / 0.2375) from its allocation to its
last R beat.

The table counts one protected read line with counter and MAC hits, the
channel memory of the throughput target and no wait for other lines. Cycle 0 is
the cycle in which the tracker allocates the entry.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Cycle
     - Unit
     - Register or step
   * - 0
     - tracker
     - entry allocated
   * - 1
     - tracker
     - entry valid, counter request waiting in the entry
   * - 2
     - tracker
     - ready bit, counter request picked
   * - 3
     - tracker
     - counter request register, taken by the counter cache
   * - 4
     - counter cache
     - input queue, tag lookup
   * - 5
     - counter cache
     - read stage, data RAM output
   * - 6
     - counter cache
     - update stage
   * - 7
     - counter cache
     - answer queue, answer taken by the entry
   * - 8
     - tracker
     - counter copy in the entry, downstream pick of its channel
   * - 9
     - tracker
     - request register of the channel, arbiter chosen and grant
   * - 10
     - downstream arbiter
     - AR queue, ``o_mC_arvalid`` high, AR handshake
   * - 50
     - port
     - first R beat, 40 cycles after the AR handshake
   * - 51
     - port
     - last R beat, or cycle 52 when the rate limit delays it
   * - 52 to 58
     - as in `Read-latency path`_
     - R input register to R output register
   * - 59
     - front end
     - last R beat of the line

Neither the choice of arbiter nor the merge adds a register, and the tracker's
pick and request register per channel take the cycles of its single pick, so
the line's last R beat leaves in cycle 59 as with one channel. The rate limit
and one beat held by the merge add a cycle each, which gives 61 cycles against the budget
of 67. The remaining six cycles cover waits for ``i_mC_arready``, for older
lines of the same ID and for the upstream R port. The entry itself is free
again from cycle 58, once the front end has taken the line. At 128 B and 512 B the channels take turns in runs of two and eight
lines, and the per-ID return order couples them, so the throughput test
measures all three granules.

RAM ports per line
~~~~~~~~~~~~~~~~~~

At the throughput target one protected read line completes every two cycles.
The table counts the accesses per read line on every RAM port on that path
with all metadata cached. No port may exceed one access per cycle, which is
two per line.

.. list-table::
   :header-rows: 1
   :widths: 26 24 18 16 16

   * - RAM
     - Organization
     - Port
     - Per line
     - Per cycle
   * - Read line buffer, beat 0 bank
     - 32 x 256, 1R1W
     - write / read
     - 1 / 2
     - 0.5 / 1.0
   * - Read line buffer, beat 1 bank
     - 32 x 256, 1R1W
     - write / read
     - 1 / 1
     - 0.5 / 0.5
   * - Pad buffer, one bank per block (4)
     - 32 x 128 each, 1R1W
     - write / read
     - 1 / 1
     - 0.5 / 0.5
   * - Key table, data keys
     - 64 x 256, 1 port
     - read
     - 1
     - 0.5
   * - Key table, H to H^5 (3 macros)
     - 64 x 256 each, 1 port
     - read
     - 1
     - 0.5
   * - Counter cache data (4 macros)
     - 256 x 256 each, 1 port
     - read
     - 1 on one macro pair
     - 0.5
   * - MAC cache data (2 macros)
     - 256 x 256 each, 1 port
     - read
     - 1 on one macro
     - 0.5
   * - Node cache data (2 macros)
     - 256 x 256 each, 1 port
     - any
     - 0
     - 0
   * - Write line buffer (2 banks)
     - 16 x 256 each, 1R1W
     - any
     - 0
     - 0

The GHASH pass of a line reads beat 0 from its bank and takes beat 1 straight
from the capture register, which keeps the beat 1 bank at one read per line.
Cache tag arrays see one read per lookup, which is one per line.

For writes, the counter cache data macro holding the line sees one read and
one write per line, and the write line buffer banks one write and two reads
(GHASH and downstream). A partial write line also writes its old line into two
16 x 256 banks and its old pads into four 16 x 128 banks. The old line banks
are read once for the hash of the old line and once for the merge, and the
old pad banks once for the merge.

Known limitations
-----------------

Every part of the block is built. The following limitations remain:

* FIXED bursts and exclusive accesses are not supported.
* Seeds use the physical address. A page moved to another address must be
  decrypted by software and written again.
* The engine does not check that the window and the metadata region are apart.
* A major counter that reaches 2^55 - 1 is not handled. At one overflow per
  microsecond this takes more than a thousand years.
* Data written under one key cannot be used after the slot is reloaded with
  another key. A read or partial write of such a line, or an overflow of its
  page, locks the engine.
* A master that holds the W beats of an accepted AW until a response to a
  later request to the same line, or until anything else that the rule under
  `Waits for write data`_ names, deadlocks the engine.
* Interleaving covers two channels and granules of 128 B to 512 B only, and
  the setting changes only at a cold reset.
* A unit other than the tracker whose request waits for a busy channel also
  holds its later requests for the other channel.
