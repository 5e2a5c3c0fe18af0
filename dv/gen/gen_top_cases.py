#!/usr/bin/env python3
"""Write the top-level test scenarios and their expected results."""
import copy
import os
import random

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")

# Package constants
LINE = 64
PAGE = 4096
META_SPAN = 0x8E00_0000
META_CTR_OFS = 0x8000_0000
META_NODE_OFS = 0x8800_0000
META_LEVEL_SHIFT = 24
DRAM_LEVELS = 5
EXT_ENTRIES = 14
MINOR_MAX = 127
ID_VALUE = 0x554D_4501

REG_ID = 0x000
REG_STATUS = 0x004
REG_WIN_BASE_LO = 0x008
REG_WIN_BASE_HI = 0x00C
REG_WIN_PAGES = 0x010
REG_META_BASE_LO = 0x014
REG_META_BASE_HI = 0x018
REG_INIT_PAGE = 0x020
REG_INIT_PAGES = 0x024
REG_INIT_CMD = 0x028
REG_ERR_INFO = 0x030
REG_ERR_ADDR_LO = 0x034
REG_ERR_ADDR_HI = 0x038
REG_ERR_CLEAR = 0x03C
REG_INT_STATUS = 0x040
REG_INT_ENABLE = 0x044
REG_ARB_SHARE = 0x048
REG_CHANNELS = 0x04C
REG_STAT_BASE = 0x080
REG_STAT_REFUSED = 0x0AC

# Statistics counters, in stat_e order from OVF_LIMIT on
STAT_COUNT = 17
STAT_COUNTERS = ("OVF_LIMIT", "OVF_FULL", "REBASES", "UNEVEN")
STAT_FIRST_COUNTER = STAT_COUNT - len(STAT_COUNTERS)

ST_TREE_VALID = 1 << 0
ST_LOCKED = 1 << 1
ST_INIT_BUSY = 1 << 2
ST_CLEAN = 1 << 3
ST_TREE_KEY_VALID = 1 << 4
ST_KEY_LOAD_BUSY = 1 << 5
ST_REENC_BUSY = 1 << 6
ST_QUIESCED = 1 << 7

INT_INTEGRITY = 1 << 0
INT_DN_FATAL = 1 << 1
INT_INIT_DONE = 1 << 2
INT_KEY_REFUSED = 1 << 3
INT_REFUSED = 1 << 4

INIT_BUSY = 1 << 0
INIT_DONE = 1 << 1
INIT_REFUSED = 1 << 2
INIT_FAILED = 1 << 3
INIT_FIELDS = 0x3F0F

ERR_VALID = 1 << 0
ERR_CAUSE_SHIFT = 4
ERR_LEVEL_SHIFT = 8
ERR_FIELDS = 0x7F1

ARB_SHARE_RESET = 0x0824
ARB_SHARE_FIELDS = 0x1FFF

# Channel setting from the straps, and the granule shift of each granule code
CHANNELS_TWO = 1 << 0
CHANNELS_GRANULE_SHIFT = 1
GRANULE_SHIFTS = (7, 8, 9)
GRANULE_RESERVED = 3

CAUSE_DATA_TAG = 1
CAUSE_TREE_MAC = 2
CAUSE_REENC_TAG = 3
CAUSE_DN_FATAL = 4

OKAY, SLVERR, DECERR = 0, 2, 3
INCR, FIXED, WRAP = 1, 0, 2
DN_RETRIES = 4

# Layout used by every scenario
WIN_BASE = 0x08_0000_0000
META_BASE = 0x0C_0000_0000
PASS_BASE = 0x01_0000_0000

# Figures of the requirements
THROUGHPUT_PERMILLE = 950
LATENCY_LIMIT = 10
META_READ_PCT = 16
META_WRITE_PCT = 30


def aes(key, block):
    enc = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return enc.update(block) + enc.finalize()


def xor(a, b):
    return bytes(x ^ y for x, y in zip(a, b))


def data_iv(addr, major, minor):
    return ((addr >> 6 << 62) | (major << 7) | minor).to_bytes(12, "big")


def seal(key, addr, major, minor, plain):
    sealed = AESGCM(key).encrypt(data_iv(addr, major, minor), plain, None)
    return sealed[:64], sealed[64:72]


def tree_mac(tree_key, addr, child):
    nonce = bytes(12)
    ghash = xor(AESGCM(tree_key).encrypt(nonce, b"", child)[:16], aes(tree_key, nonce + b"\0\0\0\1"))
    return aes(tree_key, xor(ghash, (addr >> 6 << 94).to_bytes(16, "big")))[:8]


def line_channel(addr, two, granule):
    """Channel of the line at addr under a captured setting (two channels or one, granule code)."""
    if not two:
        return 0
    shift = GRANULE_SHIFTS[granule]
    return (addr >> shift ^ addr >> (shift + 8) ^ addr >> (shift + 16)) & 1


def pattern(addr, length, seed):
    """Bytes from addr (4-aligned) of the testbench's pattern_word."""
    out = bytearray()
    for word_addr in range(addr, addr + length, 4):
        word = ((((word_addr >> 2) & 0xFFFF_FFFF) * 0x9E37_79B1) + seed) & 0xFFFF_FFFF
        out += word.to_bytes(4, "little")
    return bytes(out)


def line_hex(data):
    return "%0128x" % int.from_bytes(data, "little")


def beat_addrs(addr, length, size, burst):
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    total = nbytes * (length + 1)
    lower = addr & ~(total - 1)
    addrs = []
    for n in range(length + 1):
        if burst == FIXED or n == 0:
            addrs.append(addr)
        elif burst == WRAP:
            addrs.append(lower + ((aligned - lower + n * nbytes) & (total - 1)))
        else:
            addrs.append(aligned + n * nbytes)
    return addrs


def beat_lanes(addr, size):
    """Byte lanes of a beat at addr, as a 32-bit mask."""
    nbytes = 1 << size
    first = addr & 31
    last = (addr & ~(nbytes - 1)) % 32 + nbytes
    return sum(1 << lane for lane in range(first, last))


class CounterLine:
    """Page entries [major, key_id, base, written] of pages 2g and 2g+1 and the shared
    extension entries [page bit, line, high]."""

    def __init__(self):
        self.entry = [[0, 0, 0, 0], [0, 0, 0, 0]]
        self.ext = [[0, 0, 0] for _ in range(EXT_ENTRIES)]

    def slot(self, side, line):
        for j, (page, number, high) in enumerate(self.ext):
            if high and page == side and number == line:
                return j
        return None

    def highs(self, side):
        return {number: high for page, number, high in self.ext if high and page == side}

    def delta(self, side, line):
        return self.highs(side).get(line, 0) << 1 | (self.entry[side][3] >> line & 1)

    def image(self):
        value = 0
        for side, (major, key_id, base, written) in enumerate(self.entry):
            value |= (major | key_id << 55 | base << 61 | written << 68) << (132 * side)
        for j, (page, number, high) in enumerate(self.ext):
            value |= (high | number << 6 | page << 12) << (264 + 13 * j)
        return value.to_bytes(64, "little")


class Group:
    """What happened to one counter line since the last barrier, for the order check."""

    def __init__(self, line):
        self.start = copy.deepcopy(line)
        self.writes = {}
        self.rebases = [0, 0]
        self.overflowed = set()
        self.edge = set()


class Engine:
    """Transaction-level model of the engine as seen at its ports.

    Counters are kept as counter lines. Scenarios use:

    - minor(page, line): the minor of one line.
    - page_entry(page): (major, key_id, base, written mask) of a page.
    - ext_entries(g): the 14 (page bit, line, high) entries of counter line g.
    - ctr_line(g): the 64-byte image of counter line g, and ctr_known(g), which is False
      while its entry positions depend on an order the specification leaves free.
    - ctr_addr(g), node_addr(level, n) and node_index(level, page).
    - stats: the counts of OVF_LIMIT, OVF_FULL, REBASES and UNEVEN, and stats_unknown,
      the names whose count depends on a free order.
    - barrier(): the bursts issued since the last barrier have all been answered.
    """

    def __init__(self):
        self.dram = {}
        self.unknown = set()
        self.dram_errors = {}
        self.straps = (1, 1)
        self.cold_reset()

    def cold_reset(self):
        # Capture the straps, the reserved granule code as 256 B
        channels, granule = self.straps
        self.two = channels == 2
        self.granule = 1 if granule == GRANULE_RESERVED else granule
        self.init_done = False
        self.init_refused = False
        self.init_page = 0
        self.init_pages = 0
        self.init_key = 0
        self.arb_share = ARB_SHARE_RESET
        self.win_base = 0
        self.win_pages = 0
        self.meta_base = 0
        self.int_enable = 0
        self.keys = {}
        self.tree_key = None
        self.hwm = 0
        self.tree_valid = False
        self.locked = False
        self.clean = False
        self.err = None
        self.err_reset = True
        self.int_status = 0
        self.stats = {}
        self.stats_unknown = set()
        self.ctr = {}
        self.shadow = {}
        self.scrambled = set()
        self.vague = set()
        self.group = {}
        self.touched = set()
        self.macs = {}
        self.written = set()
        self.stale_pages = {}
        self.clear_stats()

    def warm_reset(self):
        self.barrier()
        self.init_done = False
        self.init_refused = False
        self.init_page = 0
        self.init_pages = 0
        self.init_key = 0
        self.keys = {}
        self.int_status = 0
        self.clear_stats()
        if not self.clean:
            self.tree_valid = False
            self.clean = False

    def clear_stats(self, name=None):
        for counter in STAT_COUNTERS if name is None else (name,):
            self.stats[counter] = 0
            self.stats_unknown.discard(counter)

    def channel(self, addr):
        return line_channel(addr, self.two, self.granule)

    # Address classes
    def in_meta(self, addr):
        return self.win_pages and self.meta_base <= addr < self.meta_base + META_SPAN

    def protected(self, addr):
        return self.win_pages and self.win_base <= addr < self.win_base + self.win_pages * PAGE

    def page(self, addr):
        return (addr - self.win_base) >> 12

    def window_line(self, addr):
        return (addr - self.win_base) >> 6

    def mac_line_addr(self, wline):
        return self.meta_base + (wline >> 3) * LINE

    def ctr_addr(self, g):
        return self.meta_base + META_CTR_OFS + g * LINE

    def node_addr(self, level, index):
        return self.meta_base + META_NODE_OFS + ((level - 1) << META_LEVEL_SHIFT) + index * LINE

    def node_index(self, level, page):
        return page >> 1 >> 3 * level

    def ctr_lines(self):
        return (self.win_pages + 1) // 2

    # DRAM image as the model knows it
    def dram_line(self, addr):
        line = addr & ~63
        if line in self.unknown:
            raise ValueError("line %x is not known" % line)
        return self.dram.get(line, pattern(line, LINE, 0))

    def dram_put(self, addr, data):
        self.dram[addr & ~63] = bytes(data)
        self.unknown.discard(addr & ~63)

    def forget(self, addr):
        self.unknown.add(addr & ~63)

    def log(self, cause, level, addr):
        if self.err is None:
            self.err = (cause, level, addr)
            self.err_reset = False
            self.int_status |= INT_DN_FATAL if cause == CAUSE_DN_FATAL else INT_INTEGRITY
        self.locked = True

    # Granted quiesce: a flush leaves DRAM holding every metadata line, a lock drops them
    def quiesce(self):
        if self.locked:
            return
        images, unknown = self.metadata_images()
        for addr, image in images.items():
            if addr in unknown:
                self.forget(addr)
            else:
                self.dram_put(addr, image)
        self.clean = True

    def take_dram_error(self, write, addr):
        key = (write, addr & ~63)
        count, resp = self.dram_errors.get(key, (0, OKAY))
        if count == 0:
            return OKAY
        self.dram_errors[key] = (count - 1, resp)
        return resp

    # Counters
    def line_state(self, g):
        if g not in self.ctr:
            self.ctr[g] = CounterLine()
        return self.ctr[g]

    def minor(self, page, line):
        counters = self.line_state(page >> 1)
        return counters.entry[page & 1][2] + counters.delta(page & 1, line)

    def page_entry(self, page):
        return tuple(self.line_state(page >> 1).entry[page & 1])

    def ext_entries(self, g):
        return [tuple(entry) for entry in self.line_state(g).ext]

    def ctr_known(self, g):
        return g not in self.scrambled and not self.order_free(g)

    def ctr_line(self, g, exact=True):
        """The image of counter line g. With exact, a line whose entry positions the model
        cannot know is an error."""
        if exact and not self.ctr_known(g):
            raise ValueError("counter line %x depends on a free order" % g)
        return self.line_state(g).image()

    def open_group(self, g):
        if g not in self.group:
            self.group[g] = Group(self.line_state(g))
        self.touched.add(g)
        return self.group[g]

    def set_entry(self, page, major, key_id):
        """A fresh page entry, with the page's extension entries freed."""
        counters = self.line_state(page >> 1)
        counters.entry[page & 1] = [major, key_id, 0, 0]
        for entry in counters.ext:
            if entry[2] and entry[0] == page & 1:
                entry[:] = [0, 0, 0]
        self.shadow[page] = [major, [0] * 64]
        self.hwm = max(self.hwm, major)

    def step(self, page, line):
        """One increment of a line, or the overflow cause that stops it."""
        g, side = page >> 1, page & 1
        counters = self.line_state(g)
        group = self.open_group(g)
        group.writes[(side, line)] = group.writes.get((side, line), 0) + 1
        entry = counters.entry[side]
        slot = counters.slot(side, line)
        delta = counters.delta(side, line)
        if entry[2] + delta == MINOR_MAX:
            return "OVF_LIMIT"
        if delta & 1 and slot is None and all(high for _, _, high in counters.ext):
            return "OVF_FULL"
        self.shadow[page][1][line] += 1

        # Step the delta, taking the lowest free entry when the line needs one
        if not entry[3] >> line & 1:
            entry[3] |= 1 << line
        else:
            entry[3] &= ~(1 << line)
            if slot is None:
                if not counters.highs(side):
                    self.stats["UNEVEN"] += 1
                slot = [high for _, _, high in counters.ext].index(0)
                counters.ext[slot] = [side, line, 0]
            counters.ext[slot][2] += 1

        # Rebase once every delta is at least 1
        highs = counters.highs(side)
        if entry[3] | sum(1 << number for number in highs) == (1 << 64) - 1:
            entry[2] += 1
            entry[3] ^= (1 << 64) - 1
            for slot_entry in counters.ext:
                if slot_entry[2] and slot_entry[0] == side and entry[3] >> slot_entry[1] & 1:
                    slot_entry[2] -= 1
                    if slot_entry[2] == 0:
                        slot_entry[:] = [0, 0, 0]
            self.stats["REBASES"] += 1
            group.rebases[side] += 1
        return None

    def bump(self, page):
        """The counter side of an overflow: next major, base and written mask zero."""
        major, key_id = self.page_entry(page)[:2]
        self.open_group(page >> 1).overflowed.add(page & 1)
        self.set_entry(page, major + 1, key_id)

    # Order of increments between lines in flight together
    def order_free(self, g):
        """True when the entry positions of counter line g since the last barrier depend on
        the order of increments of different lines, which the specification leaves free."""
        group = self.group.get(g)
        if group is None:
            return False
        return self.order_check(g, group)[0]

    def order_check(self, g, group):
        """Bound every line's delta over all orders of the group's increments. Gives whether the
        positions may differ, the pages whose UNEVEN count may differ, and the pages whose
        overflow met writes to their other lines."""
        writers = len(group.writes) + len(group.edge)
        if writers <= 1:
            return False, set(), set()
        start = group.start
        takers, changers, candidates = [], [], 0
        for side in (0, 1):
            reset = side in group.overflowed or side in group.edge
            rebases = group.rebases[side]
            for line in range(64):
                delta = start.delta(side, line)
                writes = group.writes.get((side, line), 0)
                high = delta + writes
                low = 0 if reset else delta - rebases
                if high >= 2:
                    candidates += 1
                if high >= 2 and low <= 1 and (writes or reset or rebases):
                    changers.append((side, line))
                    if writes and (delta < 2 or low <= 1):
                        takers.append((side, line))
        if candidates > EXT_ENTRIES:
            raise ValueError("counter line %x may overflow by the entries-full cause in a free order; "
                             "write its lines one at a time" % g)
        free = [j for j, (_, _, high) in enumerate(start.ext) if not high]
        scrambled = bool(takers)
        if len(takers) == 1 and changers == takers:
            slot = start.slot(*takers[0])
            scrambled = slot is not None and bool(free) and slot > min(free)
        uneven, vague = set(), set()
        for side in (0, 1):
            lines = [line for page, line in group.writes if page == side]
            if len(lines) + (side in group.edge) < 2:
                continue
            reset = side in group.overflowed or side in group.edge
            if any(page == side for page, _ in takers) and (reset or group.rebases[side]):
                uneven.add(2 * g + side)
            if side in group.overflowed and len(lines) >= 2:
                vague.add(2 * g + side)
        return scrambled, uneven, vague

    def barrier(self):
        """Every burst issued so far has been answered."""
        for g, group in self.group.items():
            scrambled, uneven, vague = self.order_check(g, group)
            if scrambled or vague:
                self.scrambled.add(g)
            self.vague -= {2 * g + side for side in group.overflowed}
            self.vague |= vague
            if uneven or vague:
                self.stats_unknown.add("UNEVEN")
            if vague:
                self.stats_unknown.update(STAT_COUNTERS)
        self.group = {}
        for g in list(self.scrambled):
            pages = {2 * g, 2 * g + 1}
            if not any(high for _, _, high in self.line_state(g).ext) and not pages & self.vague:
                self.scrambled.discard(g)
        self.check_counters()

    def check_counters(self):
        """Invariants of every counter line changed since the last check, and every minor
        against a plain count of writes per line."""
        for g in sorted(self.touched):
            counters = self.line_state(g)
            named = set()
            for page, number, high in counters.ext:
                if not high:
                    assert (page, number, high) == (0, 0, 0), "free entry of line %x not zero" % g
                    continue
                assert (page, number) not in named, "two entries name one line in line %x" % g
                named.add((page, number))
                assert 2 * g + page < self.win_pages, "entry of line %x names a page outside" % g
            for side in (0, 1):
                page = 2 * g + side
                major, key_id, base, written = counters.entry[side]
                if page >= self.win_pages:
                    assert counters.entry[side] == [0, 0, 0, 0], "page %x outside has an entry" % page
                    continue
                deltas = [counters.delta(side, line) for line in range(64)]
                assert min(deltas) == 0, "page %x missed a rebase" % page
                plain_major, minors = self.shadow[page]
                assert major == plain_major, "page %x major %x, expected %x" % (page, major, plain_major)
                for line, delta in enumerate(deltas):
                    assert base + delta <= MINOR_MAX, "page %x line %d passes 127" % (page, line)
                    assert base + delta == minors[line], "page %x line %d minor %d, expected %d" % (
                        page, line, base + delta, minors[line])
                    assert (delta >= 2) == ((side, line) in named), "page %x line %d entry" % (page, line)
        self.touched = set()

    # Metadata images
    def mac_line(self, index):
        out = b""
        for j in range(8):
            out += self.macs.get(index * 8 + j, bytes(8))
        return out

    def tree_images(self):
        """Every counter line and level-1 to level-5 node of the window, and the addresses
        among them whose content depends on a free order."""
        images, unknown = {}, set()
        children, open_children = {}, set()
        for g in range(self.ctr_lines()):
            addr = self.ctr_addr(g)
            images[addr] = self.ctr_line(g, exact=False)
            children[g] = tree_mac(self.tree_key, addr, images[addr])
            if not self.ctr_known(g):
                unknown.add(addr)
                open_children.add(g)
        span = self.ctr_lines()
        for level in range(1, DRAM_LEVELS + 1):
            span = (span + 7) // 8
            parents, open_parents = {}, set()
            for index in range(span):
                node = b"".join(children.get(index * 8 + c, bytes(8)) for c in range(8))
                addr = self.node_addr(level, index)
                images[addr] = node
                parents[index] = tree_mac(self.tree_key, addr, node)
                if any(index * 8 + c in open_children for c in range(8)):
                    unknown.add(addr)
                    open_parents.add(index)
            children, open_children = parents, open_parents
        return images, unknown

    def metadata_images(self):
        images, unknown = self.tree_images()
        for index in range((self.win_pages * 64 + 7) // 8):
            images[self.meta_base + index * LINE] = self.mac_line(index)
        return images, unknown

    def forget_metadata(self, page, wline):
        self.forget(self.ctr_addr(page >> 1))
        self.forget(self.mac_line_addr(wline))
        for level in range(1, DRAM_LEVELS + 1):
            self.forget(self.node_addr(level, self.node_index(level, page)))
        self.clean = False

    # Initialization of a page-aligned region, the whole window by default
    def initialize(self, key_id, first=0, count=None):
        count = self.win_pages - first if count is None else count
        key = self.keys[key_id]
        self.hwm += 1
        major = self.hwm
        self.clean = False
        end = first + count

        # Stream counter lines inside the region whole, and rewrite the entry of an edge page
        for g in range(first >> 1, (end + 1) >> 1):
            pages = [page for page in (2 * g, 2 * g + 1) if page < self.win_pages]
            if all(first <= page < end for page in pages):
                self.ctr[g] = CounterLine()
                self.group.pop(g, None)
                self.scrambled.discard(g)
                self.touched.add(g)
                for page in pages:
                    self.set_entry(page, major, key_id)
                    self.vague.discard(page)
            else:
                page = [page for page in pages if first <= page < end][0]
                self.open_group(g).edge.add(page & 1)
                self.set_entry(page, major, key_id)
                self.vague.discard(page)
        for page in range(first, end):
            self.stale_pages.pop(page, None)
            for i in range(64):
                addr = self.win_base + page * PAGE + i * LINE
                cipher, tag = seal(key, addr, major, 0, bytes(64))
                self.dram_put(addr, cipher)
                self.written.discard(addr)
                self.macs[page * 64 + i] = tag
        images, unknown = self.metadata_images()
        for addr, image in images.items():
            low, high = self.covered_pages(addr)
            if first <= low and min(high, self.win_pages) <= end:
                assert addr not in unknown
                self.dram_put(addr, image)
            elif low < end and high > first:
                self.forget(addr)
        if first == 0 and count == self.win_pages:
            self.tree_valid = True
        self.int_status |= INT_INIT_DONE

    def covered_pages(self, addr):
        """Window pages below a metadata line, as a half-open range."""
        offset = addr - self.meta_base
        if offset < META_CTR_OFS:
            page = (offset >> 6) * 8 // 64
            return page, page + 1
        if offset < META_NODE_OFS:
            g = (offset - META_CTR_OFS) >> 6
            return 2 * g, 2 * g + 2
        level = ((offset - META_NODE_OFS) >> META_LEVEL_SHIFT) + 1
        index = ((offset - META_NODE_OFS) & ((1 << META_LEVEL_SHIFT) - 1)) >> 6
        return index << (3 * level + 1), (index + 1) << (3 * level + 1)

    def attempts(self, write, addr):
        """True when one of the 1 + DN_RETRIES attempts succeeds."""
        for attempt in range(1 + DN_RETRIES):
            if self.take_dram_error(write, addr) == OKAY:
                return True
        self.log(CAUSE_DN_FATAL, 0, addr & ~63)
        self.forget(addr)
        return False

    # Minor overflow, which re-encrypts the other 63 lines under the next major
    def overflow(self, page, written):
        major, key_id = self.page_entry(page)[:2]
        key = self.keys[key_id]
        plains = {}
        for i in range(64):
            if i != written:
                plains[i] = self.plaintext(self.win_base + page * PAGE + i * LINE)
        self.bump(page)
        major += 1
        for i, plain in plains.items():
            addr = self.win_base + page * PAGE + i * LINE
            if not (self.attempts(False, addr) and self.attempts(True, addr)):
                for other in plains:
                    self.forget(self.win_base + page * PAGE + other * LINE)
                return
            cipher, tag = seal(key, addr, major, 0, plain)
            self.dram_put(addr, cipher)
            self.written.add(addr)
            self.macs[page * 64 + i] = tag

    def plaintext(self, addr):
        page, i = self.page(addr), self.window_line(addr) % 64
        major, key_id = self.page_entry(page)[:2]
        minor = self.minor(page, i)
        key, iv = self.keys[key_id], data_iv(addr, major, minor)
        cipher = self.dram_line(addr)
        # Decrypt by encrypting again in counter mode, then check the tag by sealing the result
        plain = AESGCM(key).encrypt(iv, cipher, None)[:64]
        if seal(key, addr, major, minor, plain)[1] != self.macs[self.window_line(addr)]:
            return None
        return plain

    def refused(self, addr, user):
        if self.locked or not self.tree_valid or user not in self.keys:
            return True
        return self.page_entry(self.page(addr))[1] != user

    # One line read, giving the response and the 64 bytes returned
    def read_line(self, addr, user, burst):
        addr &= ~63
        if burst == FIXED or self.in_meta(addr):
            self.int_status |= INT_REFUSED
            return SLVERR, bytes(64)
        if not self.protected(addr):
            resp = self.take_dram_error(False, addr)
            return resp, (self.dram_line(addr) if resp == OKAY else bytes(64))
        if self.refused(addr, user):
            self.int_status |= INT_REFUSED
            return SLVERR, bytes(64)
        page = self.page(addr)
        if page in self.stale_pages:
            self.log(CAUSE_TREE_MAC, *self.stale_pages[page])
            return SLVERR, bytes(64)

        # Scenarios inject fill errors only on metadata that is not cached
        fill = self.take_dram_error(False, self.ctr_addr(page >> 1))
        fill |= self.take_dram_error(False, self.mac_line_addr(self.window_line(addr)))
        resp = self.take_dram_error(False, addr)
        if resp != OKAY:
            return resp, bytes(64)
        if fill != OKAY:
            return SLVERR, bytes(64)
        plain = self.plaintext(addr)
        if plain is None:
            self.log(CAUSE_DATA_TAG, 0, addr)
            return SLVERR, bytes(64)
        return OKAY, plain

    # One line write with its 64 strobes
    def write_line(self, addr, user, burst, data, strobes):
        addr &= ~63
        if burst == FIXED or self.in_meta(addr):
            self.int_status |= INT_REFUSED
            return SLVERR
        if not self.protected(addr):
            if self.take_dram_error(True, addr) != OKAY:
                return SLVERR
            old = bytearray(self.dram_line(addr))
            for k in range(64):
                if strobes >> k & 1:
                    old[k] = data[k]
            self.dram_put(addr, old)
            return OKAY
        if self.refused(addr, user):
            self.int_status |= INT_REFUSED
            return SLVERR
        page, wline = self.page(addr), self.window_line(addr)
        if page in self.stale_pages:
            self.log(CAUSE_TREE_MAC, *self.stale_pages[page])
            return SLVERR
        major, key_id = self.page_entry(page)[:2]
        merged = bytearray(64)

        # A failed counter fill of a full write is answered without retry, like a read's
        if strobes == (1 << 64) - 1 and self.take_dram_error(False, self.ctr_addr(page >> 1)) != OKAY:
            return SLVERR
        if strobes != (1 << 64) - 1:
            # Scenarios inject MAC fill errors only where the MAC line is not cached
            if not (self.attempts(False, addr) and self.attempts(False, self.mac_line_addr(wline))):
                return SLVERR
            old = self.plaintext(addr)
            if old is None:
                self.log(CAUSE_DATA_TAG, 0, addr)
                return SLVERR
            merged[:] = old
        for k in range(64):
            if strobes >> k & 1:
                merged[k] = data[k]
        i = wline % 64
        if not self.attempts(True, addr):
            return SLVERR
        cause = self.step(page, i)
        if cause:
            self.stats[cause] += 1
            major += 1
        cipher, tag = seal(self.keys[key_id], addr, major, 0 if cause else self.minor(page, i), bytes(merged))
        self.dram_put(addr, cipher)
        self.written.add(addr)
        self.macs[wline] = tag
        self.forget_metadata(page, wline)
        if cause:
            self.overflow(page, i)
        return OKAY


class Scenario:
    """Stimulus and expected results of one test, played through the model."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.model = Engine()
        self.lines = ["// generated by dv/gen/gen_top_cases.py: scenario %s" % name]
        self.read_set = set()
        self.write_set = set()
        self.keys_loaded = {}

    def op(self, *fields):
        self.lines.append(" ".join(f if isinstance(f, str) else "%x" % f for f in fields))

    def note(self, text):
        self.lines.append("note " + text)

    def sync(self):
        self.op("sync")
        self.read_set.clear()
        self.write_set.clear()
        self.model.barrier()

    def save(self):
        self.op("end")
        self.model.barrier()
        path = os.path.join(CASES, "top_%s.txt" % self.name)
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        print("wrote %s (%d lines)" % (os.path.relpath(path), len(self.lines)))

    # Registers
    def apb_write(self, addr, data, error=0, strobes=0xF):
        self.op("apb_wr", addr, data, strobes, error)
        index = (addr - REG_STAT_BASE) // 4
        if not error and addr % 4 == 0 and STAT_FIRST_COUNTER <= index < STAT_COUNT:
            self.model.clear_stats(STAT_COUNTERS[index - STAT_FIRST_COUNTER])

    def apb_read(self, addr, expected, mask=0xFFFF_FFFF, error=0):
        self.op("apb_rd", addr, mask, expected & mask, error)

    def poll(self, addr, mask, expected, limit):
        self.op("apb_poll", addr, mask, expected, limit)

    def status(self):
        m = self.model
        value = (ST_TREE_VALID if m.tree_valid else 0) | (ST_LOCKED if m.locked else 0)
        value |= ST_TREE_KEY_VALID if m.tree_key else 0
        value |= ST_CLEAN if m.clean else 0
        return value

    def check_status(self):
        """Every bit but REENC_BUSY, which may still be set after the last response."""
        self.apb_read(REG_STATUS, self.status(), 0xFFFF_FFFF & ~ST_REENC_BUSY)

    def expected_stat(self, index, values):
        """The value of statistics counter index: the model's for the counter-line counts, else
        the given value or 0."""
        if index < STAT_FIRST_COUNTER:
            return values.get(index, 0)
        name = STAT_COUNTERS[index - STAT_FIRST_COUNTER]
        if name in self.model.stats_unknown:
            raise ValueError("statistic %s depends on a free order" % name)
        return values.get(index, self.model.stats[name])

    def check_statistics(self, values=None):
        """Every statistics counter, the traffic counts zero unless given."""
        for index in range(STAT_COUNT):
            self.apb_read(REG_STAT_BASE + 4 * index, self.expected_stat(index, values or {}))

    def check_registers(self, statistics=False):
        """Every register against the model, the statistics where their traffic counts must read 0."""
        m = self.model
        self.apb_read(REG_ID, ID_VALUE)
        self.check_status()
        self.apb_read(REG_WIN_BASE_LO, m.win_base & 0xFFFF_F000)
        self.apb_read(REG_WIN_BASE_HI, m.win_base >> 32)
        self.apb_read(REG_WIN_PAGES, m.win_pages)
        self.apb_read(REG_META_BASE_LO, m.meta_base & 0xFFFF_F000)
        self.apb_read(REG_META_BASE_HI, m.meta_base >> 32)
        self.apb_read(REG_INIT_PAGE, m.init_page)
        self.apb_read(REG_INIT_PAGES, m.init_pages)
        command = m.init_key << 8 | (INIT_DONE if m.init_done else 0)
        command |= INIT_REFUSED if m.init_refused else 0
        self.apb_read(REG_INIT_CMD, command)
        self.check_error_log()
        self.apb_read(REG_ERR_CLEAR, 0)
        self.apb_read(REG_INT_STATUS, m.int_status)
        self.apb_read(REG_INT_ENABLE, m.int_enable)
        self.apb_read(REG_ARB_SHARE, m.arb_share)
        if statistics:
            self.check_statistics()

    def check_error_log(self):
        """The logged error, or after a clear only VALID and the reserved bits."""
        m = self.model
        if m.err is None and not m.err_reset:
            self.apb_read(REG_ERR_INFO, 0, 0xFFFF_FFFF & ~(ERR_FIELDS & ~ERR_VALID))
            return
        cause, level, addr = m.err or (0, 0, 0)
        valid = ERR_VALID if m.err else 0
        self.apb_read(REG_ERR_INFO, valid | cause << ERR_CAUSE_SHIFT | level << ERR_LEVEL_SHIFT)
        self.apb_read(REG_ERR_ADDR_LO, addr & 0xFFFF_FFFF)
        self.apb_read(REG_ERR_ADDR_HI, addr >> 32)

    def clear_error_log(self):
        self.apb_write(REG_ERR_CLEAR, 1)
        self.model.err = None

    def check_interrupts(self, mask):
        self.apb_read(REG_INT_STATUS, self.model.int_status, mask)
        self.op("irq", 1 if self.model.int_status & self.model.int_enable else 0)

    def clear_interrupts(self):
        self.apb_write(REG_INT_STATUS, 0x1F)
        self.model.int_status = 0

    # Keys and bring-up
    def load_key(self, slot, key):
        self.op("key", slot, 0, key.hex())
        self.model.keys[slot] = key
        self.keys_loaded[slot] = key

    def load_tree_key(self, key):
        self.op("key", 0, 1, key.hex())
        m = self.model
        if m.tree_valid:
            m.int_status |= INT_KEY_REFUSED
        else:
            m.tree_key = key

    def configure(self, pages, win_base=WIN_BASE, meta_base=META_BASE):
        m = self.model
        self.apb_write(REG_WIN_BASE_LO, win_base & 0xFFFF_F000)
        self.apb_write(REG_WIN_BASE_HI, win_base >> 32)
        self.apb_write(REG_META_BASE_LO, meta_base & 0xFFFF_F000)
        self.apb_write(REG_META_BASE_HI, meta_base >> 32)
        self.apb_write(REG_WIN_PAGES, pages)
        m.win_base, m.meta_base, m.win_pages = win_base, meta_base, pages
        self.op("meta", meta_base, meta_base + META_SPAN)

    def initialize(self, key_id, first=0, count=None):
        m = self.model
        count = m.win_pages - first if count is None else count
        m.init_page, m.init_pages, m.init_key, m.init_done = first, count, key_id, True
        m.init_refused = False
        self.apb_write(REG_INIT_PAGE, first)
        self.apb_write(REG_INIT_PAGES, count)
        self.apb_write(REG_INIT_CMD, key_id << 8 | 1)
        self.poll(REG_STATUS, ST_INIT_BUSY | ST_TREE_VALID, ST_TREE_VALID, 20_000 + count * 400)
        self.apb_read(REG_INIT_CMD, key_id << 8 | INIT_DONE, INIT_FIELDS)
        m.initialize(key_id, first, count)

    def bring_up(self, pages, slots, key_id, tree_key=None):
        """Tree key, data keys, window and a whole-window initialization."""
        self.note("bring-up: %d pages, key ID %d" % (pages, key_id))
        self.apb_read(REG_ID, ID_VALUE)
        self.load_tree_key(tree_key or self.rng.randbytes(16))
        for slot in slots:
            self.load_key(slot, self.rng.randbytes(16))
        self.poll(REG_STATUS, ST_KEY_LOAD_BUSY | ST_TREE_KEY_VALID, ST_TREE_KEY_VALID, 2_000)
        self.configure(pages)
        self.initialize(key_id)
        self.check_status()
        self.check_interrupts(INT_INIT_DONE)
        self.clear_interrupts()

    # Expected DRAM contents
    def expect_line(self, addr):
        self.op("dram_expect", addr, line_hex(self.model.dram_line(addr)))

    def expect_metadata(self, sample=None):
        m = self.model
        images, unknown = m.metadata_images()
        for addr in sorted(images):
            if addr in m.unknown or addr in unknown:
                continue
            if sample and addr < m.meta_base + META_CTR_OFS and self.rng.random() > sample:
                continue
            self.op("dram_expect", addr, line_hex(images[addr]))

    def expect_window(self, sample=0.1, written=True):
        """Lines written since initialization and a sample of the others, or every line."""
        m = self.model
        for line in range(m.win_pages * 64):
            addr = m.win_base + line * LINE
            if addr in m.unknown:
                continue
            if (written and addr in m.written) or sample is None or self.rng.random() < sample:
                self.expect_line(addr)

    # Upstream bursts
    def conflict(self, lines, write):
        if write:
            return bool(lines & (self.read_set | self.write_set))
        return bool(lines & self.write_set)

    def touch(self, lines, write, ordered=False, race=False):
        """Serialize against earlier bursts of the group that touch the same lines."""
        if ordered:
            self.op("ordered")
        elif self.conflict(lines, write) and not race:
            self.sync()
        (self.write_set if write else self.read_set).update(lines)

    def read(self, addr, length=1, size=5, burst=INCR, user=0, ident=None, lock=0, ordered=False,
             before=None):
        """Read burst. With before, a copy of the model taken ahead of the last write, the read
        races that write and either outcome is accepted by acceptance order."""
        m = self.model
        addrs = beat_addrs(addr, length, size, burst)
        lines = [a & ~63 for a in addrs]
        self.touch(set(lines), False, ordered, race=before is not None)
        results, old = {}, {}
        for line in lines:
            if line not in results:
                results[line] = m.read_line(line, user, burst)
                if before is not None:
                    old[line] = before.read_line(line, user, burst)
        ident = self.rng.randrange(64) if ident is None else ident
        fields = ["rd" if before is None else "rd_race", ident, addr, length, size, burst, user, lock]
        for beat in addrs:
            resp, data = results[beat & ~63]
            half = beat & 32
            fields += ["%064x" % int.from_bytes(data[half:half + 32], "little"), "ffffffff", resp]
        for beat in addrs if before is not None else []:
            resp, data = old[beat & ~63]
            half = beat & 32
            fields += ["%064x" % int.from_bytes(data[half:half + 32], "little"), resp]
        self.op(*fields)
        return [results[line][0] for line in lines]

    def write(self, addr, beats, strobes, length=None, size=5, burst=INCR, user=0, ident=None, lock=0,
              ordered=False):
        """Write burst from 32-byte lane images and 32-bit lane masks, one per beat."""
        m = self.model
        length = len(beats) - 1 if length is None else length
        addrs = beat_addrs(addr, length, size, burst)
        data, strb, order = {}, {}, []
        for beat_addr, beat, lanes in zip(addrs, beats, strobes):
            line = beat_addr & ~63
            if line not in data:
                data[line], strb[line] = bytearray(64), 0
                order.append(line)
            half = beat_addr & 32
            for lane in range(32):
                if lanes >> lane & 1:
                    data[line][half + lane] = beat[lane]
                    strb[line] |= 1 << (half + lane)
        self.touch(set(order), True, ordered)
        resp = OKAY
        for line in order:
            if m.write_line(line, user, burst, data[line], strb[line]) != OKAY:
                resp = SLVERR
        ident = self.rng.randrange(64) if ident is None else ident
        fields = ["wr", ident, addr, length, size, burst, user, lock, resp]
        for beat, lanes in zip(beats, strobes):
            fields += ["%064x" % int.from_bytes(beat, "little"), "%08x" % lanes]
        self.op(*fields)
        return resp

    def write_lines(self, addr, count, user=0, ident=None, seed=None, ordered=False):
        """Full-line INCR write of count lines with random or pattern data."""
        beats = []
        for n in range(count * 2):
            if seed is None:
                beats.append(self.rng.randbytes(32))
            else:
                beats.append(pattern(addr + 32 * n, 32, seed))
        return self.write(addr, beats, [0xFFFF_FFFF] * len(beats), user=user, ident=ident, ordered=ordered)

    def read_lines(self, addr, count, user=0, ident=None, ordered=False, before=None):
        return self.read(addr, count * 2 - 1, user=user, ident=ident, ordered=ordered, before=before)

    def stream(self, write, addr, lines, beats, ids, user, zero, seed, stride=None):
        """Full-size INCR bursts of beats each, stride bytes apart, which the testbench expands."""
        m = self.model
        stride = beats * 32 if stride is None else stride
        line_addrs = [addr + (n * 2 // beats) * stride + (n * 2 % beats) * 32 for n in range(lines)]
        self.touch(set(line_addrs), write)
        for line in line_addrs:
            if write:
                resp = m.write_line(line, user, INCR, pattern(line, LINE, seed), (1 << 64) - 1)
            else:
                resp, data = m.read_line(line, user, INCR)
                expected = bytes(64) if zero else pattern(line, LINE, seed)
                if data != expected:
                    raise ValueError("stream read of %x does not match its pattern" % line)
            if resp != OKAY:
                raise ValueError("stream line %x fails" % line)
        self.op("stream", 1 if write else 0, ids, addr, lines, beats, user, 1 if zero else 0, seed, OKAY,
                stride)

    # Timing of the drivers and the memory
    def pacing(self, master_valid_gap, master_ready_gap, dram_ready_gap, dram_valid_gap):
        self.op("bp", master_valid_gap, master_ready_gap, dram_ready_gap, dram_valid_gap)

    def dram_timing(self, read_latency, write_latency=20, jitter=0, reorder=0, interleave=0):
        self.op("dram_timing", read_latency, write_latency, jitter, reorder, interleave)

    def stress(self):
        self.pacing(15, 30, 20, 15)
        self.dram_timing(12, 8, 24, 50, 30)

    def quiet_timing(self):
        self.pacing(0, 0, 0, 0)
        self.dram_timing(40, 20, 0, 0, 0)

    def dram_error(self, write, addr, resp, count):
        self.op("dram_error", 1 if write else 0, addr, resp, count)
        self.model.dram_errors[(write, addr & ~63)] = (count, resp)

    def dram_error_beats(self, addr, first, later, count):
        """Read errors with one code on beat 0 and another on the later beats. The line takes
        the worse of the two, DECERR over SLVERR, which the codes' values order."""
        self.op("dram_error_beats", addr, first, later, count)
        self.model.dram_errors[(False, addr & ~63)] = (count, max(first, later))


def random_passthrough(s, count, base, span):
    """Passthrough bursts of every size and kind inside [base, base + span)."""
    for _ in range(count):
        size = s.rng.choice([0, 1, 2, 3, 4, 5, 5, 5])
        nbytes = 1 << size
        kind = s.rng.choice([INCR, INCR, WRAP])
        if kind == WRAP:
            length = s.rng.choice([1, 3, 7, 15])
        else:
            length = s.rng.randrange(1 + min(15, 4096 // nbytes - 1))
        total = nbytes * (length + 1)
        while True:
            addr = base + s.rng.randrange(span // nbytes) * nbytes
            if kind == INCR and s.rng.random() < 0.3:
                addr += s.rng.randrange(nbytes)
            if (addr & ~4095) == ((addr & ~(nbytes - 1)) + total - 1) & ~4095:
                break
        if s.rng.random() < 0.5:
            beats = [s.rng.randbytes(32) for _ in range(length + 1)]
            lanes = [beat_lanes(a, size) & s.rng.choice([0xFFFF_FFFF, s.rng.getrandbits(32)])
                     for a in beat_addrs(addr, length, size, kind)]
            s.write(addr, beats, lanes, size=size, burst=kind, user=s.rng.randrange(64),
                    lock=int(s.rng.random() < 0.1))
        else:
            s.read(addr, length, size, kind, user=s.rng.randrange(64), lock=int(s.rng.random() < 0.1))


def scenario_passthrough():
    s = Scenario("passthrough", 1001)
    s.stress()
    s.note("passthrough before any setup")
    s.apb_read(REG_ID, ID_VALUE)
    s.apb_read(REG_STATUS, 0)
    random_passthrough(s, 40, PASS_BASE, 0x4000)
    s.sync()
    s.note("window configured, traffic around it")
    s.configure(16)
    random_passthrough(s, 60, PASS_BASE, 0x4000)
    random_passthrough(s, 20, WIN_BASE + 16 * PAGE, 0x2000)
    random_passthrough(s, 20, META_BASE - 0x2000, 0x2000)
    s.sync()
    s.note("metadata region and FIXED bursts are refused")
    s.op("dram_watch", 0, META_BASE, META_BASE + META_SPAN)
    s.read(META_BASE + 0x40, 1)
    s.read(META_BASE + META_CTR_OFS, 3)
    s.write_lines(META_BASE + META_NODE_OFS, 1)
    s.read(PASS_BASE + 0x100, 3, burst=FIXED)
    s.write(PASS_BASE + 0x200, [bytes(range(32))] * 2, [0xFFFF_FFFF] * 2, burst=FIXED)
    s.sync()
    s.op("dram_watch_check", 0, 0, 0)
    s.apb_read(REG_STATUS, 0)
    s.check_interrupts(INT_REFUSED)
    s.note("final memory image")
    for line in sorted(s.model.dram):
        s.expect_line(line)
    s.save()


def scenario_protected():
    s = Scenario("bringup", 1002)
    s.stress()
    s.note("protected traffic is refused before the tree is built")
    s.configure(16)
    s.read_lines(WIN_BASE, 1, user=5)
    s.write_lines(WIN_BASE + LINE, 1, user=5)
    s.sync()
    s.note("an initialization without a tree key is refused")
    s.apb_write(REG_INIT_PAGE, 0)
    s.apb_write(REG_INIT_PAGES, 16)
    s.apb_write(REG_INIT_CMD, 5 << 8 | 1)
    s.op("idle", 4)
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_REFUSED)
    s.model.int_status |= INT_INIT_DONE
    s.model.init_pages, s.model.init_key, s.model.init_refused = 16, 5, True
    s.check_interrupts(INT_INIT_DONE | INT_REFUSED)
    s.check_status()
    s.bring_up(16, [5, 12], 5)
    s.note("initial memory image")
    s.expect_metadata()
    s.expect_window(sample=None)
    s.note("layout registers are frozen under a live tree")
    s.apb_write(REG_WIN_PAGES, 32)
    s.apb_write(REG_WIN_BASE_LO, 0x1000)
    s.apb_write(REG_META_BASE_HI, 0x3)
    s.apb_read(REG_WIN_PAGES, 16)
    s.apb_read(REG_WIN_BASE_LO, WIN_BASE & 0xFFFF_F000)
    s.apb_read(REG_META_BASE_HI, META_BASE >> 32)
    s.note("reads of initialized lines return zeros")
    for n in range(8):
        s.read_lines(WIN_BASE + s.rng.randrange(1024) * LINE, 1, user=5)
    s.read_lines(WIN_BASE + 15 * PAGE + 63 * LINE, 1, user=5)
    s.sync()
    s.note("full-line writes and read-back")
    written = []
    for n in range(24):
        addr = WIN_BASE + s.rng.randrange(1024) * LINE
        s.write_lines(addr, 1, user=5)
        written.append(addr)
    s.write_lines(WIN_BASE + 3 * PAGE, 4, user=5)
    s.write(WIN_BASE + 5 * PAGE + 0x80, [s.rng.randbytes(32) for _ in range(4)],
            [0xFFFF << (16 * (n % 2)) for n in range(4)], size=4, user=5)
    s.write(WIN_BASE + 6 * PAGE + 0x20, [s.rng.randbytes(32) for _ in range(2)], [0xFFFF_FFFF] * 2,
            burst=WRAP, user=5)
    s.sync()
    for addr in written:
        s.read_lines(addr, 1, user=5)
    s.read_lines(WIN_BASE + 3 * PAGE, 4, user=5)
    s.read(WIN_BASE + 5 * PAGE + 0x80, 3, size=4, user=5)
    s.read_lines(WIN_BASE + 6 * PAGE, 1, user=5)
    s.sync()
    s.note("refusals: unloaded slot, key mismatch, metadata region")
    s.read_lines(WIN_BASE + 2 * PAGE, 1, user=9)
    s.write_lines(WIN_BASE + 2 * PAGE + LINE, 1, user=9)
    s.read_lines(WIN_BASE + 2 * PAGE, 1, user=12)
    s.write_lines(written[0], 1, user=12)
    s.read_lines(META_BASE, 1, user=5)
    s.sync()
    s.read_lines(written[0], 1, user=5)
    s.sync()
    s.check_status()
    s.check_interrupts(INT_REFUSED | INT_INTEGRITY)
    s.check_error_log()
    s.note("final memory image")
    s.expect_window()
    s.save()


def scenario_multiline_narrow():
    s = Scenario("bursts", 1003)
    s.stress()
    s.bring_up(16, [5], 5)
    s.note("pattern data over four pages")
    for page in range(4):
        s.write_lines(WIN_BASE + page * PAGE, 32, user=5, seed=0x100 + page)
        s.write_lines(WIN_BASE + page * PAGE + 0x800, 32, user=5, seed=0x200 + page)
    s.sync()
    s.note("multi-line INCR reads")
    for count in (2, 3, 4, 8, 16, 64):
        addr = WIN_BASE + s.rng.randrange(4 * 64 - count + 1) * LINE
        if (addr + count * LINE - 1) & ~4095 != addr & ~4095:
            addr &= ~4095
        s.read_lines(addr, count, user=5)
    s.sync()
    s.note("narrow and unaligned reads")
    for size in range(5):
        for _ in range(6):
            nbytes = 1 << size
            length = s.rng.randrange(16)
            offset = s.rng.randrange((4096 - nbytes * (length + 1)) // nbytes) * nbytes
            addr = WIN_BASE + s.rng.randrange(4) * PAGE + offset + s.rng.randrange(nbytes)
            s.read(addr, length, size, user=5)
    s.sync()
    s.note("WRAP reads")
    for size in (3, 4, 5):
        for length in (1, 3, 7, 15):
            nbytes = 1 << size
            addr = WIN_BASE + s.rng.randrange(4) * PAGE + s.rng.randrange(4096 // nbytes) * nbytes
            s.read(addr, length, size, WRAP, user=5)
    s.sync()
    s.note("passthrough mixed in")
    random_passthrough(s, 30, PASS_BASE, 0x2000)
    s.sync()
    s.expect_window()
    s.save()


def scenario_order():
    s = Scenario("per_id_order", 1004)
    s.bring_up(16, [5], 5)
    s.stress()
    s.dram_timing(8, 8, 60, 70, 50)
    s.note("one ID over protected and passthrough lines, memory reordering")
    for page in range(8):
        s.write_lines(WIN_BASE + page * PAGE, 8, user=5, ident=3)
    s.sync()
    for n in range(64):
        if n % 3 == 0:
            s.read_lines(PASS_BASE + s.rng.randrange(256) * LINE, 1, ident=3)
        else:
            s.read_lines(WIN_BASE + s.rng.randrange(8) * PAGE + s.rng.randrange(8) * LINE, 1, user=5,
                         ident=3)
    s.sync()
    for n in range(32):
        addr = (WIN_BASE + n * PAGE // 2) if n % 2 else (PASS_BASE + n * LINE)
        s.write_lines(addr, 1, user=5, ident=7)
    s.sync()
    s.note("same-line read after write, accepted after the AW")
    for n in range(16):
        addr = WIN_BASE + (8 + n % 8) * PAGE + n * LINE
        s.write_lines(addr, 1, user=5, ident=n)
        s.read_lines(addr, 1, user=5, ident=(n + 1) % 64, ordered=True)
    s.sync()
    s.note("write after write to one line, then read")
    for n in range(8):
        addr = WIN_BASE + 12 * PAGE + n * LINE
        s.write_lines(addr, 1, user=5, ident=20 + n)
        s.write_lines(addr, 1, user=5, ident=30 + n, ordered=True)
        s.read_lines(addr, 1, user=5, ident=40 + n, ordered=True)
    s.sync()
    s.note("passthrough read after write")
    for n in range(8):
        addr = PASS_BASE + 0x10000 + n * LINE
        s.write_lines(addr, 1, ident=50)
        s.read_lines(addr, 1, ident=51, ordered=True)
    s.sync()
    s.expect_window()
    s.save()


def attack_setup(name, seed, pages=16):
    s = Scenario(name, seed)
    s.stress()
    s.bring_up(pages, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    s.model.int_enable = INT_INTEGRITY | INT_DN_FATAL
    return s


def scenario_tamper():
    s = attack_setup("tamper_line", 1005)
    target = WIN_BASE + 2 * PAGE + 9 * LINE
    s.write_lines(target, 1, user=5)
    s.sync()
    s.read_lines(target, 1, user=5)
    s.sync()
    s.check_interrupts(0x1F)
    s.note("one ciphertext bit flipped in DRAM")
    s.op("dram_flip", target, 301)
    cipher = bytearray(s.model.dram_line(target))
    cipher[301 // 8] ^= 1 << (301 % 8)
    s.model.dram_put(target, cipher)
    s.read_lines(target, 1, user=5)
    s.sync()
    s.op("idle", 4)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY)
    s.save()


def scenario_splice():
    s = attack_setup("splice_lines", 1006)
    first = WIN_BASE + 4 * PAGE + 2 * LINE
    second = WIN_BASE + 4 * PAGE + 5 * LINE
    s.write_lines(first, 1, user=5)
    s.write_lines(second, 1, user=5)
    s.sync()
    s.read_lines(first, 1, user=5)
    s.read_lines(second, 1, user=5)
    s.sync()
    s.note("two lines swapped in DRAM, with their tags")
    s.op("dram_snap", "first", first)
    s.op("dram_snap", "second", second)
    s.op("dram_restore", "second", first)
    s.op("dram_restore", "first", second)
    m = s.model
    a, b = m.dram_line(first), m.dram_line(second)
    m.dram_put(first, b)
    m.dram_put(second, a)
    s.read_lines(first, 1, user=5)
    s.sync()
    s.read_lines(second, 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY)
    s.save()


def scenario_replay(name, seed, pages, node_levels):
    """Replay a line with its MAC line, counter line and the lowest node levels."""
    s = attack_setup(name, seed, pages)
    m = s.model
    s.op("watchdog", 100000)
    page = 37
    target = WIN_BASE + page * PAGE + 11 * LINE
    replayed = [target, m.mac_line_addr(m.window_line(target)), m.ctr_addr(page >> 1)]
    replayed += [m.node_addr(level, m.node_index(level, page)) for level in range(1, node_levels + 1)]
    s.note("snapshot of the line, its MAC line, its counter line and %d node levels" % node_levels)
    old = {}
    for index, addr in enumerate(replayed):
        s.op("dram_snap", "old%d" % index, addr)
        old[addr] = m.dram_line(addr)
    s.write_lines(target, 1, user=5)
    s.sync()
    s.read_lines(target, 1, user=5)
    s.sync()
    # Dirty the metadata of every other counter line, because a cache may keep dirty lines ahead
    # of clean ones
    s.note("one write in every page of the other counter lines pushes the replayed metadata out of the caches")
    s.quiet_timing()
    s.op("dram_watch", 0, replayed[-1], replayed[-1] + LINE)
    pair = page & ~1
    s.stream(True, WIN_BASE, pair, 2, 16, 5, False, 0x7E57, stride=PAGE)
    s.stream(True, WIN_BASE + (pair + 2) * PAGE, pages - pair - 2, 2, 16, 5, False, 0x7E57, stride=PAGE)
    s.sync()
    s.op("dram_quiet", 400)
    s.note("the highest replayed line must have been written back, or the replay cannot reach the tree")
    s.op("dram_watch_least", 0, 0, 1)
    s.note("old versions put back")
    for index, addr in enumerate(replayed):
        s.op("dram_restore", "old%d" % index, addr)
        m.dram_put(addr, old[addr])
    m.stale_pages[page] = (node_levels + 1, replayed[-1])
    s.read_lines(target, 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY)
    s.save()


def scenario_lock():
    s = attack_setup("lock_behaviour", 1008)
    m = s.model
    target = WIN_BASE + 7 * PAGE
    kept = WIN_BASE + 8 * PAGE + 3 * LINE
    s.write_lines(kept, 1, user=5)
    s.sync()
    s.op("dram_flip", target, 64)
    cipher = bytearray(m.dram_line(target))
    cipher[8] ^= 1
    m.dram_put(target, cipher)
    s.read_lines(target, 1, user=5)
    s.sync()
    s.op("idle", 16)
    s.check_status()
    s.check_error_log()
    s.note("locked: protected lines refused with no DRAM access, passthrough served")
    s.op("dram_watch", 0, WIN_BASE, WIN_BASE + 16 * PAGE)
    s.op("dram_watch", 1, META_BASE, META_BASE + META_SPAN)
    s.stress()
    for n in range(16):
        s.read_lines(kept, 1, user=5)
        s.write_lines(WIN_BASE + n * PAGE, 2, user=5)
        s.read_lines(PASS_BASE + n * LINE * 3, 2)
        s.write_lines(PASS_BASE + 0x8000 + n * LINE * 3, 2)
    s.sync()
    s.op("dram_watch_check", 0, 0, 0)
    s.op("dram_watch_check", 1, 1_000_000, 0)
    s.check_status()
    s.note("the log clears, the lock stays")
    s.clear_error_log()
    s.check_error_log()
    s.check_status()
    s.read_lines(kept, 1, user=5)
    s.sync()
    s.note("a tree key load is refused under a live tree")
    s.clear_interrupts()
    s.load_tree_key(bytes(16))
    s.op("idle", 8)
    s.check_interrupts(INT_KEY_REFUSED)
    s.expect_line(kept)
    for n in range(16):
        s.expect_line(PASS_BASE + 0x8000 + n * LINE * 3)
    s.save()


def scenario_reset(cold):
    name = "cold_reset_traffic" if cold else "warm_reset_traffic"
    s = Scenario(name, 1009 if cold else 1010)
    m = s.model
    s.stress()
    s.bring_up(16, [5], 5)
    s.note("traffic in flight when the reset comes")
    for n in range(24):
        s.write_lines(WIN_BASE + n * PAGE // 4, 2, user=5)
        s.read_lines(WIN_BASE + 8 * PAGE + n * LINE, 2, user=5)
        s.write_lines(PASS_BASE + n * 0x100, 1)
        s.read_lines(PASS_BASE + 0x4000 + n * LINE, 1)
    s.op("idle", 150)
    s.op("reset_assert", 1 if cold else 2)
    for n in range(24):
        m.forget(PASS_BASE + n * 0x100)
        m.forget(WIN_BASE + n * PAGE // 4)
        m.forget(WIN_BASE + n * PAGE // 4 + LINE)
    m.forget_metadata(0, 0)
    if cold:
        m.cold_reset()
    else:
        m.warm_reset()
    s.read_set.clear()
    s.write_set.clear()
    s.note("a passthrough read and a protected read wait for the first cycle after the reset")
    s.read_lines(PASS_BASE + 0x8000, 2, ident=1)
    s.read_lines(WIN_BASE + 3 * LINE, 1, user=5, ident=2)
    s.write_lines(PASS_BASE + 0x9000, 1, ident=3)
    s.op("idle", 6)
    s.op("reset_release", 0, 0, 0)
    s.sync()
    s.check_status()
    s.apb_read(REG_WIN_PAGES, m.win_pages)
    s.check_error_log()
    if cold:
        s.bring_up(16, [5], 5)
    else:
        s.note("data keys reloaded, tree key kept, window initialized again")
        s.load_key(5, s.rng.randbytes(16))
        s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
        s.initialize(5)
        s.check_status()
    s.expect_metadata()
    s.expect_window(sample=0.1)
    s.note("protected traffic after the reset")
    for n in range(16):
        s.write_lines(WIN_BASE + n * PAGE + n * LINE, 1, user=5)
    s.sync()
    for n in range(16):
        s.read_lines(WIN_BASE + n * PAGE + n * LINE, 1, user=5)
    s.read_lines(PASS_BASE + 0x9000, 1)
    s.sync()
    s.save()


def random_traffic(name, seed, count, partial=False, latency=None, hold=0):
    s = Scenario(name, seed)
    m = s.model
    s.stress()
    if latency:
        s.op("dram_random", *latency)
    s.bring_up(32, [5, 6], 5)
    hot = [WIN_BASE + number * PAGE for number in (0, 9, 17, 26)] if hold else []
    if hot:
        s.note("line 0 of pages 0, 9, 17 and 26 to minor 124, so that random writes overflow them")
        preload_minor(s, hot, 124)
    s.note("%d random bursts" % count)
    for _ in range(count):
        kind = s.rng.random()
        ident = s.rng.randrange(8)
        if kind < 0.25:
            random_passthrough(s, 1, PASS_BASE, 0x8000)
        elif kind < 0.55 and partial and s.rng.random() < 0.5:
            random_partial_write(s, ident)
        elif kind < 0.55:
            if hold and s.rng.random() < 0.3:
                s.op("w_hold", s.rng.randrange(1, hold + 1))
            count_lines = s.rng.choice([1, 1, 1, 2, 4])
            addr = WIN_BASE + s.rng.randrange(32 * 64 - count_lines + 1) * LINE
            if (addr + count_lines * LINE - 1) & ~4095 != addr & ~4095:
                addr &= ~4095
            if hot and s.rng.random() < 0.25:
                addr, count_lines = s.rng.choice(hot), 1
            s.write_lines(addr, count_lines, user=s.rng.choice([5, 5, 5, 6, 7]), ident=ident)
        elif kind < 0.9:
            size = s.rng.choice([2, 4, 5, 5, 5])
            nbytes = 1 << size
            burst = s.rng.choice([INCR, INCR, WRAP])
            length = s.rng.choice([1, 3, 7, 15]) if burst == WRAP else s.rng.randrange(16)
            total = nbytes * (length + 1)
            addr = WIN_BASE + s.rng.randrange(32 * PAGE // nbytes) * nbytes
            if burst == INCR and (addr + total - 1) & ~4095 != addr & ~4095:
                addr = (addr & ~4095) + 4096 - total
            s.read(addr, length, size, burst, user=s.rng.choice([5, 5, 5, 6]), ident=ident,
                   lock=int(s.rng.random() < 0.05))
        elif kind < 0.95:
            addr = WIN_BASE + s.rng.randrange(32 * 64) * LINE
            s.write_lines(addr, 1, user=5, ident=ident)
            s.read_lines(addr, 1, user=5, ident=(ident + 1) % 8, ordered=True)
        else:
            s.read_lines(META_BASE + s.rng.randrange(64) * LINE, 1, ident=ident)
    s.sync()
    if latency:
        s.op("dram_random", 0, 0, 0, 0, 0)
    if hot:
        finish_overflows(s)
    s.check_status()
    s.expect_window()
    s.save()


def finish_overflows(s):
    """Read back every page that overflowed. The order of increments on other lines of such a
    page against its overflow is free, so their DRAM images are not predicted."""
    m = s.model
    wait_reencryption(s)
    overflowed = [number for number in range(m.win_pages) if m.page_entry(number)[0] > 1]
    s.note("pages %s overflowed and read back" % ", ".join(str(number) for number in overflowed))
    for number in overflowed:
        for line in range(64):
            s.read_lines(page_line(number, line), 1, user=5, ident=line % 8)
    s.sync()
    for number in overflowed:
        for line in range(64):
            m.forget(page_line(number, line))


def scenario_throughput():
    s = Scenario("throughput", 1021)
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.note("warm pass over 64 KiB so that every counter, MAC and node is cached")
    s.stream(False, WIN_BASE, 1024, 16, 8, 5, True, 0)
    s.sync()
    s.op("dram_quiet", 100)
    s.note("measured passes, with no metadata traffic allowed")
    s.op("count_clear")
    s.op("thr_begin")
    s.stream(False, WIN_BASE, 1024, 4, 16, 5, True, 0)
    s.stream(False, WIN_BASE, 1024, 4, 16, 5, True, 0)
    s.op("thr_end", THROUGHPUT_PERMILLE)
    s.op("count_check", 0, 0)
    s.save()


def scenario_latency():
    s = Scenario("read_latency", 1022)
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.note("warm pass so that every counter line and MAC line is cached")
    s.stream(False, WIN_BASE, 1024, 16, 8, 5, True, 0)
    s.sync()
    s.op("dram_quiet", 100)
    s.op("count_clear")
    s.op("lat_begin")
    for line in s.rng.sample(range(1024), 256):
        s.read_lines(WIN_BASE + line * LINE, 1, user=5, ident=line % 64)
        s.sync()
    s.op("lat_end", LATENCY_LIMIT)
    s.op("count_check", 0, 0)
    s.save()


def scenario_meta_traffic(write):
    name = "meta_traffic_write" if write else "meta_traffic_read"
    s = Scenario(name, 1023 if write else 1024)
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(256, [5], 5)
    s.op("dram_quiet", 100)
    s.op("count_clear")
    s.note("1 MiB sequential %s from cold caches" % ("write" if write else "read"))
    s.stream(write, WIN_BASE, 16384, 16, 8, 5, not write, 0x5EED)
    s.sync()
    s.op("dram_quiet", 400)
    if write:
        s.note("figure before the flush")
        s.op("count_check", 1, META_WRITE_PCT)
        s.note("quiesce flushes every dirty counter line, node and MAC line")
        s.op("quiesce", 1)
        s.model.quiesce()
        s.op("dram_quiet", 100)
        s.op("count_check", 1, META_WRITE_PCT)
        s.expect_metadata(sample=0.05)
    else:
        s.op("count_check", 0, META_READ_PCT)
    s.expect_window(sample=0.002, written=False)
    s.save()


def scenario_idle_gating():
    s = Scenario("idle_gating", 1025)
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.op("gate_check", 100)
    for _ in range(3):
        s.note("traffic, then idle")
        for n in range(8):
            s.write_lines(WIN_BASE + s.rng.randrange(1024) * LINE, 1, user=5)
            s.read_lines(WIN_BASE + s.rng.randrange(1024) * LINE, 1, user=5)
        s.sync()
        s.op("gate_check", 200)
    s.note("an initialization started while its engine is gated, then idle")
    s.initialize(5, 4, 4)
    s.check_status()
    s.op("gate_check", 200)
    page = WIN_BASE + 9 * PAGE
    s.note("a minor overflow wakes the gated re-encryption engine, then idle")
    preload_minor(s, [page + 3 * LINE], 127)
    s.op("gate_check", 200)
    s.write_lines(page + 3 * LINE, 1, user=5, ordered=True)
    s.sync()
    wait_reencryption(s)
    s.check_status()
    s.op("gate_check", 200)
    s.note("the page reads back under its new major")
    for line in range(0, 64, 7):
        s.read_lines(page + line * LINE, 1, user=5)
    s.sync()
    s.op("gate_check", 200)
    s.save()


def scenario_dn_read_error():
    s = attack_setup("dn_read_error", 1026)
    m = s.model
    s.note("downstream read errors on passthrough and protected lines pass through")
    s.dram_error(False, PASS_BASE + 0x40, SLVERR, 1)
    s.read_lines(PASS_BASE + 0x40, 1)
    s.dram_error(False, PASS_BASE + 0x80, DECERR, 1)
    s.read_lines(PASS_BASE + 0x80, 2)
    s.sync()
    s.dram_error(False, WIN_BASE + 0x1C0, DECERR, 1)
    s.read_lines(WIN_BASE + 0x1C0, 1, user=5)
    s.dram_error(False, WIN_BASE + 0x200, SLVERR, 1)
    s.read_lines(WIN_BASE + 0x200, 1, user=5)
    s.sync()
    s.read_lines(WIN_BASE + 0x1C0, 2, user=5)
    s.note("a failed passthrough write answers SLVERR and is not retried")
    s.dram_error(True, PASS_BASE + 0x100, SLVERR, 1)
    s.write_lines(PASS_BASE + 0x100, 1)
    s.sync()
    s.note("failed counter line and MAC line fills answer SLVERR, and the next read fetches again")
    s.dram_error(False, m.ctr_addr(3 >> 1), SLVERR, 1)
    s.read_lines(WIN_BASE + 3 * PAGE + 5 * LINE, 1, user=5)
    s.sync()
    s.read_lines(WIN_BASE + 3 * PAGE + 5 * LINE, 1, user=5)
    s.dram_error(False, m.mac_line_addr(4 * 64 + 16), SLVERR, 1)
    s.read_lines(WIN_BASE + 4 * PAGE + 17 * LINE, 1, user=5)
    s.sync()
    s.read_lines(WIN_BASE + 4 * PAGE + 17 * LINE, 1, user=5)
    s.sync()
    s.note("a failed counter line fill of a full write answers SLVERR and changes nothing")
    s.dram_error(False, m.ctr_addr(6 >> 1), SLVERR, 1)
    s.write_lines(WIN_BASE + 6 * PAGE + 2 * LINE, 1, user=5)
    s.sync()
    s.read_lines(WIN_BASE + 6 * PAGE + 2 * LINE, 1, user=5)
    s.sync()
    s.write_lines(WIN_BASE + 6 * PAGE + 2 * LINE, 1, user=5)
    s.sync()
    s.read_lines(WIN_BASE + 6 * PAGE + 2 * LINE, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    s.expect_line(PASS_BASE + 0x100)
    s.save()


def scenario_dn_error_retry():
    s = attack_setup("dn_error_retry", 1027)
    s.note("protected writes that fail up to four times are retried")
    for failures in range(1, 1 + DN_RETRIES):
        addr = WIN_BASE + failures * PAGE + failures * LINE
        s.dram_error(True, addr, s.rng.choice([SLVERR, DECERR]), failures)
        s.write_lines(addr, 1, user=5)
    s.sync()
    for failures in range(1, 1 + DN_RETRIES):
        s.read_lines(WIN_BASE + failures * PAGE + failures * LINE, 1, user=5)
    s.sync()
    s.check_status()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    for failures in range(1, 1 + DN_RETRIES):
        s.expect_line(WIN_BASE + failures * PAGE + failures * LINE)
    s.note("a protected write that fails every attempt locks the engine")
    s.dram_error(True, WIN_BASE + 9 * PAGE, SLVERR, 1 + DN_RETRIES)
    s.write_lines(WIN_BASE + 9 * PAGE, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    s.read_lines(WIN_BASE + PAGE + LINE, 1, user=5)
    s.sync()
    s.save()


def preload_minor(s, addrs, minor, user=5):
    """Write each line until its minor reaches the value, the lines in rotation."""
    m = s.model
    current = m.minor(m.page(addrs[0]), m.window_line(addrs[0]) % 64)
    for _ in range(minor - current):
        for addr in addrs:
            s.write_lines(addr, 1, user=user, ordered=True)
    s.sync()


def wait_reencryption(s):
    s.poll(REG_STATUS, ST_REENC_BUSY, 0, 50_000)
    s.op("dram_quiet", 200)


def scenario_overflow_reads_in_flight():
    s = Scenario("overflow_reads_in_flight", 1031)
    s.stress()
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 2 * PAGE
    s.note("pattern data in the page, then line 0 to minor 127")
    for line in range(1, 64, 3):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.note("reads of every line around the overflowing write")
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5, ident=line % 8)
    s.write_lines(page, 1, user=5, ident=9, ordered=True)
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5, ident=line % 8, ordered=line == 0)
    s.sync()
    wait_reencryption(s)
    s.check_status()
    s.note("the page is stored under the new major")
    for line in range(64):
        s.expect_line(page + line * LINE)
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5)
    s.sync()
    s.save()


def scenario_overflow_retry_order():
    s = Scenario("overflow_retry_order", 1032)
    s.stress()
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 5 * PAGE
    s.write_lines(page + 5 * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.note("a read busy behind the overflow, then two younger writes to its line")
    slowed = [page + line * LINE for line in range(1, 64) if line != 5]
    for addr in slowed:
        s.op("dram_delay", addr, 100)
    s.write_lines(page, 1, user=5, ident=1)
    s.read_lines(page + 5 * LINE, 1, user=5, ident=2, ordered=True)
    s.write_lines(page + 5 * LINE, 1, user=5, ident=3, ordered=True)
    s.write_lines(page + 5 * LINE, 1, user=5, ident=4, ordered=True)
    s.read_lines(page + 5 * LINE, 1, user=5, ident=5, ordered=True)
    s.sync()
    wait_reencryption(s)
    for addr in slowed:
        s.op("dram_delay", addr, 0)
    s.check_status()
    s.expect_line(page + 5 * LINE)
    s.expect_line(page)
    s.save()


def scenario_overflow_three_pages():
    s = Scenario("overflow_three_pages", 1033)
    s.stress()
    s.bring_up(16, [5], 5)
    pages = [WIN_BASE + n * PAGE for n in (3, 4, 5)]
    for page in pages:
        s.write_lines(page + 9 * LINE, 1, user=5)
    s.note("line 0 of three pages to minor 127 in rotation")
    preload_minor(s, pages, 127)
    s.note("three overflows with reads of one ID spread over the pages, the first page slow")
    for line in range(64):
        s.op("dram_delay", pages[0] + line * LINE, 100)
    s.write_lines(pages[0], 1, user=5, ident=10)
    s.read_lines(pages[0] + 9 * LINE, 1, user=5, ident=3)
    s.read_lines(pages[1] + 9 * LINE, 1, user=5, ident=3)
    s.write_lines(pages[1], 1, user=5, ident=11)
    s.write_lines(pages[2], 1, user=5, ident=12)
    s.read_lines(pages[2] + 9 * LINE, 1, user=5, ident=3)
    s.sync()
    wait_reencryption(s)
    for line in range(64):
        s.op("dram_delay", pages[0] + line * LINE, 0)
    s.check_status()
    for page in pages:
        for line in range(64):
            s.expect_line(page + line * LINE)
    s.save()


def scenario_overflow_stalled_counter():
    s = Scenario("overflow_stalled_counter", 1034)
    s.stress()
    s.bring_up(16, [5], 5)
    first, second = WIN_BASE + 6 * PAGE, WIN_BASE + 7 * PAGE
    s.write_lines(first + 40 * LINE, 1, user=5)
    preload_minor(s, [first, second], 127)
    s.note("a second overflow waits while a read of the first page is allocated")
    s.write_lines(first, 1, user=5, ident=1)
    s.write_lines(second, 1, user=5, ident=2)
    s.read_lines(first + 40 * LINE, 1, user=5, ident=3)
    s.read_lines(second + 40 * LINE, 1, user=5, ident=4)
    s.sync()
    wait_reencryption(s)
    s.check_status()
    s.read_lines(first + 40 * LINE, 1, user=5)
    s.sync()
    for line in range(64):
        s.expect_line(first + line * LINE)
        s.expect_line(second + line * LINE)
    s.save()


def scenario_reenc_dn_error():
    s = attack_setup("reenc_dn_error", 1035)
    page = WIN_BASE + 8 * PAGE
    for line in (17, 20, 33):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.note("transient read and write errors during re-encryption are retried")
    s.dram_error(False, page + 17 * LINE, SLVERR, 2)
    s.dram_error(True, page + 20 * LINE, DECERR, 1)
    s.write_lines(page, 1, user=5)
    s.sync()
    wait_reencryption(s)
    s.check_status()
    for line in range(64):
        s.expect_line(page + line * LINE)
    s.read_lines(page + 17 * LINE, 1, user=5)
    s.read_lines(page + 20 * LINE, 1, user=5)
    s.sync()
    s.note("a read that fails every attempt locks the engine")
    other = WIN_BASE + 9 * PAGE
    preload_minor(s, [other], 127)
    s.dram_error(False, other + 30 * LINE, SLVERR, 1 + DN_RETRIES)
    s.write_lines(other, 1, user=5)
    s.sync()
    s.poll(REG_STATUS, ST_LOCKED, ST_LOCKED, 50_000)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    s.save()


def scenario_evict_refetch():
    pages = 2048
    s = Scenario("evict_refetch", 1036)
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(pages, [5], 5)
    m = s.model
    s.note("dirty counter lines below one level-1 node, whose node fetches are slow")
    targets = [WIN_BASE + page * PAGE + page * LINE for page in range(96, 104)]
    for addr in targets:
        s.write_lines(addr, 1, user=5)
    s.sync()
    for level in range(1, 4):
        s.op("dram_delay", m.node_addr(level, m.node_index(level, 96)), 1500)
    s.note("one write in every other page pushes them out, then they are read at once")
    s.op("dram_watch", 0, m.ctr_addr(96 >> 1), m.ctr_addr(104 >> 1))
    s.stream(True, WIN_BASE, 96, 2, 16, 5, False, 0x7E57, stride=PAGE)
    s.stream(True, WIN_BASE + 104 * PAGE, pages - 104, 2, 16, 5, False, 0x7E57, stride=PAGE)

    # Wait for the stream, or the targets may still be read back from the cache's write-back path
    s.sync()
    for addr in targets:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.note("the counter lines must have been written back and fetched again")
    s.op("dram_watch_least", 0, 1, 1)
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_key_reload_drain():
    s = Scenario("key_reload_drain", 1037)
    s.stress()
    s.bring_up(16, [5, 6], 5)
    m = s.model
    s.note("pages 8 to 15 given to key ID 6")
    s.initialize(6, 8, 8)
    s.check_status()
    s.expect_metadata()
    old = [WIN_BASE + (8 + n) * PAGE + n * LINE for n in range(8)]
    new = [addr + 32 * LINE for addr in old]
    for addr in old:
        s.write_lines(addr, 1, user=6)
    s.sync()
    s.note("traffic of both key IDs in flight when slot 6 is reloaded")
    for addr in old:
        s.read_lines(addr, 1, user=6)
        s.write_lines(addr + LINE, 1, user=6)
        s.read_lines(WIN_BASE + s.rng.randrange(512) * LINE, 1, user=5)
    s.op("accepted")
    s.load_key(6, s.rng.randbytes(16))
    s.note("requests after the handshake are held, then use the new key")
    for addr in new:
        s.write_lines(addr, 1, user=6)
    for addr in new:
        s.read_lines(addr, 1, user=6, ordered=True)
    s.read_lines(WIN_BASE + 3 * PAGE, 2, user=5)
    s.sync()
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 5_000)
    s.check_status()
    for addr in old + new:
        s.expect_line(addr)
        s.expect_line(addr + LINE)
    s.save()


def scenario_partial_write():
    s = attack_setup("partial_write", 1038)
    s.note("partial and narrow writes of protected lines")
    base = WIN_BASE + 10 * PAGE

    # Write one line at a time, because the fifteenth line to take an extension entry overflows
    # its page, and which write that is would otherwise depend on a free order
    for n in range(16):
        addr = base + n * LINE
        s.write_lines(addr, 1, user=5)
        beats = [s.rng.randbytes(32), s.rng.randbytes(32)]
        lanes = [s.rng.getrandbits(32), s.rng.getrandbits(32)]
        s.write(addr, beats, lanes, user=5, ordered=True)
        s.read_lines(addr, 1, user=5, ordered=True)
        s.sync()
    for n in range(8):
        addr = base + (20 + n) * LINE + 4 * s.rng.randrange(16)
        s.write(addr, [s.rng.randbytes(32)], [beat_lanes(addr, 2)], size=2, user=5)
    s.write(base + 40 * LINE, [bytes(32), bytes(32)], [0, 0], user=5)
    s.sync()
    for n in range(48):
        s.read_lines(base + n * LINE, 1, user=5)
    s.sync()
    for n in range(48):
        s.expect_line(base + n * LINE)
    s.note("a partial write over a tampered line fails and locks")
    s.op("dram_flip", base + 50 * LINE, 77)
    cipher = bytearray(s.model.dram_line(base + 50 * LINE))
    cipher[9] ^= 1 << 5
    s.model.dram_put(base + 50 * LINE, cipher)
    s.write(base + 50 * LINE, [bytes(32), bytes(32)], [0xFF, 0], user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.expect_line(base + 50 * LINE)
    s.save()


def scenario_init_twice():
    s = Scenario("init_twice", 1039)
    s.stress()
    s.bring_up(16, [5], 5)
    for n in range(32):
        s.write_lines(WIN_BASE + s.rng.randrange(1024) * LINE, 1, user=5)
    s.sync()
    s.note("a second whole-window initialization uses the next major")
    s.initialize(5)
    s.check_status()
    s.expect_metadata()
    s.expect_window()
    for n in range(32):
        s.read_lines(WIN_BASE + s.rng.randrange(1024) * LINE, 1, user=5)
    s.sync()
    s.save()


def scenario_reset_first_cycle():
    s = Scenario("reset_first_cycle", 1040)
    m = s.model
    s.stress()
    s.note("register values after the first reset")
    s.check_registers(statistics=True)
    s.note("unmapped offsets answer PSLVERR, read 0 and change nothing")
    for offset in (0x01C, 0x02C, 0x050, 0x07C, REG_STAT_BASE + 4 * (STAT_COUNT + 4), 0xFFC):
        s.apb_read(offset, 0, error=1)
        s.apb_write(offset, 0xFFFF_FFFF, error=1)
    s.apb_read(REG_ID | 3, ID_VALUE)
    s.note("writes to read-only registers are ignored without an error")
    s.apb_write(REG_ID, 0)
    s.apb_write(REG_STATUS, 0xFF)
    s.apb_write(REG_ERR_INFO, 0x7F1)
    s.apb_write(REG_ERR_ADDR_LO, 0xFFFF_FFC0)
    s.apb_write(REG_INIT_CMD, 0x3F0E)
    s.apb_write(REG_ERR_CLEAR, 1)
    s.check_registers(statistics=True)
    s.note("reserved bits read 0")
    s.apb_write(REG_WIN_PAGES, 0xFF80_0000)
    s.apb_write(REG_WIN_BASE_LO, 0x0000_0FFF)
    s.apb_write(REG_ARB_SHARE, 0xFFFF_FFFF)
    m.arb_share = ARB_SHARE_FIELDS
    s.apb_write(REG_INT_ENABLE, 0xFFFF_FFE0)
    s.check_registers()
    s.apb_write(REG_INT_ENABLE, INT_REFUSED)
    m.int_enable = INT_REFUSED
    s.apb_write(REG_ARB_SHARE, 0x0F21)
    m.arb_share = 0x0F21
    s.note("byte strobes")
    s.apb_write(REG_ARB_SHARE, 0x0000_0335, strobes=0x1)
    m.arb_share = 0x0F35
    s.apb_write(REG_INT_ENABLE, 0x1F, strobes=0x0)
    s.apb_read(REG_ARB_SHARE, m.arb_share)
    s.apb_read(REG_INT_ENABLE, m.int_enable)
    s.bring_up(16, [5], 5)
    for which, name in ((2, "warm"), (1, "cold"), (3, "both")):
        s.note("%s reset while idle, with AXI, APB and key requests waiting for its end" % name)
        s.write_lines(WIN_BASE + 2 * PAGE, 1, user=5)
        s.sync()
        s.op("reset_assert", which)
        if which & 1:
            m.cold_reset()
        else:
            m.warm_reset()
        s.read_lines(PASS_BASE + 0x40, 1, ident=4)
        s.write_lines(PASS_BASE + 0x1000, 1, ident=5)
        s.read_lines(WIN_BASE + 2 * PAGE, 1, user=5, ident=6)
        s.op("idle", 5)
        key = s.rng.randbytes(16)
        s.op("reset_release", 1, 5, key.hex())
        m.keys[5] = key
        s.sync()
        s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
        s.check_registers()
        s.read_lines(PASS_BASE + 0x1000, 1)
        s.sync()
        if which & 1:
            s.bring_up(16, [5], 5)
        else:
            s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
            s.initialize(5)
            s.check_status()
            s.clear_interrupts()
        s.read_lines(WIN_BASE + 2 * PAGE, 1, user=5)
        s.sync()
    s.save()


def scenario_apb_reset_waits():
    """APB reads whose setup phase falls in the last cycle of a reset or in one of the three cycles
    after it, for each reset taken while the engine runs. PREADY is low in reset and in the first
    two cycles after it, so a read set up in cycle `at` (0 the last reset cycle) waits
    max(0, 2 - at) cycles."""
    s = Scenario("apb_reset_waits", 1124)
    m = s.model
    s.bring_up(16, [5], 5)
    s.apb_write(REG_ARB_SHARE, 0x0F21)
    m.arb_share = 0x0F21
    s.apb_write(REG_INT_ENABLE, INT_REFUSED)
    m.int_enable = INT_REFUSED
    for which, name in ((2, "warm"), (1, "cold"), (3, "both")):
        for at in range(4):
            s.note("%s reset with an APB read set up in cycle %d from its last cycle" % (name, at))
            s.write_lines(PASS_BASE + 0x2000 + 0x40 * at, 1, ident=at)
            s.read_lines(PASS_BASE + 0x40 * at, 1, ident=4 + at)
            s.sync()
            if which & 1:
                m.cold_reset()
            else:
                m.warm_reset()
            addr, value = (REG_ID, ID_VALUE) if at % 2 == 0 else (REG_ARB_SHARE, m.arb_share)
            s.op("apb_reset_timed", which, at, addr, value, max(0, 2 - at))
        s.check_registers()
        s.read_lines(PASS_BASE + 0x2000, 4)
        s.sync()
    s.save()


def scenario_same_cycle_ar_aw():
    s = Scenario("same_cycle_ar_aw", 1041)
    s.bring_up(16, [5], 5)
    s.pacing(0, 0, 10, 10)
    s.dram_timing(16, 8, 16, 30, 30)
    s.note("AW and AR to one line presented in the same cycle")
    for n in range(24):
        addr = (WIN_BASE + s.rng.randrange(1024) * LINE) if n % 3 else (PASS_BASE + n * LINE)
        before = copy.deepcopy(s.model)
        s.write_lines(addr, 1, user=5, ident=2 * n % 64)
        s.read_lines(addr, 1, user=5, ident=(2 * n + 1) % 64, before=before)
        s.sync()
        s.read_lines(addr, 1, user=5)
        s.sync()
    s.expect_window()
    s.save()


def scenario_dma_read_then_write():
    s = Scenario("dma_read_then_write", 1042)
    s.stress()
    s.bring_up(16, [5], 5)
    s.note("write data held until the earlier reads of its lines return")
    for n in range(8):
        addr = WIN_BASE + n * PAGE + 8 * n * LINE
        s.write_lines(addr, 4, user=5)
        s.sync()
        s.op("w_hold", 100000)
        s.read_lines(addr, 4, user=5, ident=1)
        s.write_lines(addr, 4, user=5, ident=2, ordered=True)
        s.op("wait_reads")
        s.op("w_release")
        s.sync()
        s.read_lines(addr, 4, user=5, ident=3)
        s.sync()
    s.expect_window()
    s.save()


def scenario_read_after_aw_full():
    s = Scenario("read_after_aw_full", 1043)
    s.stress()
    s.bring_up(16, [5], 5)
    for round_index in range(4):
        s.note("write data held while more writes than write entries wait")
        s.op("w_hold", 100000)
        for n in range(24):
            s.write_lines(WIN_BASE + (4 * round_index + n % 4) * PAGE + (n // 4) * 2 * LINE, 1,
                          user=5, ident=n % 4)
        target = WIN_BASE + (4 * round_index + 1) * PAGE + 40 * LINE
        before = copy.deepcopy(s.model)
        s.write_lines(target, 1, user=5, ident=9)
        s.read_lines(target, 1, user=5, ident=10, before=before)
        s.op("idle", 300)
        s.op("w_release")
        s.sync()
        s.read_lines(target, 1, user=5)
        s.sync()
    s.expect_window()
    s.save()


def scenario_partial_write_dn_error():
    s = attack_setup("partial_write_dn_error", 1044)
    base = WIN_BASE + 12 * PAGE
    s.note("transient errors on the old line and on the MAC fill of partial writes are retried")
    s.dram_error(False, base + 3 * LINE, SLVERR, 2)
    s.write(base + 3 * LINE, [s.rng.randbytes(32)], [0x0000_FFFF], size=5, user=5)
    s.dram_error(False, s.model.mac_line_addr(s.model.window_line(base + 17 * LINE)), DECERR, 1)
    s.write(base + 17 * LINE, [s.rng.randbytes(32)], [0xFF00_0000], size=5, user=5)
    s.sync()
    s.read_lines(base + 3 * LINE, 1, user=5)
    s.read_lines(base + 17 * LINE, 1, user=5)
    s.sync()
    s.check_status()
    s.expect_line(base + 3 * LINE)
    s.expect_line(base + 17 * LINE)
    s.note("an old-line read that fails every attempt locks the engine")
    s.dram_error(False, base + 30 * LINE, SLVERR, 1 + DN_RETRIES)
    s.write(base + 30 * LINE, [s.rng.randbytes(32)], [0xF], size=5, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    s.save()


# Statistics read by the tests below
STAT_PASS_LINES = 2
STAT_DN_ERRORS = 12
REG_CH0_RD_LINES = 0x0C4
REG_CH0_WR_LINES = 0x0C8


def scenario_mac_fill_error_write():
    s = Scenario("mac_fill_error_write", 1120)
    m = s.model
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    rounds = []
    for n, offset in enumerate((-40, -16, 0, 16, 40, 80)):
        group = WIN_BASE + (2 + n) * PAGE + 8 * n * LINE
        read_addr, write_addr = group + LINE, group + 6 * LINE
        mac = m.mac_line_addr(m.window_line(read_addr))
        rounds.append((read_addr, write_addr))
        place = "with"
        if offset:
            place = "%d cycles %s" % (abs(offset), "before" if offset < 0 else "after")
        s.note("empty caches, a full write of %x issued %s a read of %x, MAC line %x fails on "
               "beat 1" % (write_addr, place, read_addr, mac))
        s.op("quiesce", 1)
        m.quiesce()
        s.dram_error_beats(mac, OKAY, DECERR, 1)

        # Place the write before or after the read
        if offset < 0:
            s.write_lines(write_addr, 1, user=5)
            s.op("idle", -offset)
        s.read_lines(read_addr, 1, user=5)
        if offset >= 0:
            s.op("idle", offset)
            s.write_lines(write_addr, 1, user=5)
        s.sync()
        s.check_status()
        s.check_error_log()

    s.note("a flush writes every tag, and both lines of each round read back from cold caches")
    s.op("quiesce", 1)
    m.quiesce()
    s.check_status()
    s.expect_metadata()
    for read_addr, write_addr in rounds:
        s.expect_line(write_addr)
    for read_addr, write_addr in rounds:
        s.read_lines(write_addr, 1, user=5)
        s.read_lines(read_addr, 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY | INT_REFUSED)
    s.save()


def scenario_mac_fill_error_partial_retry():
    s = Scenario("mac_fill_error_partial_retry", 1121)
    m = s.model
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    written = []
    for n, failures in enumerate((1, DN_RETRIES)):
        group = WIN_BASE + (4 + n) * PAGE + 8 * (3 + n) * LINE
        mac = m.mac_line_addr(m.window_line(group))
        s.note("empty caches, four 8-byte writes to lines of MAC line %x, whose first %d reads fail"
               % (mac, failures))
        s.op("quiesce", 1)
        m.quiesce()
        s.apb_write(REG_STAT_BASE + 4 * STAT_DN_ERRORS, 0)
        s.op("dram_watch", 0, mac, mac + LINE)
        s.dram_error(False, mac, SLVERR, failures)
        lines = []
        for k, line in enumerate((0, 2, 5, 7)):
            addr = group + line * LINE + 8 * (k + 1)
            s.write(addr, [s.rng.randbytes(32)], [beat_lanes(addr, 3)], size=3, user=5)
            lines.append(addr & ~63)
        s.sync()

        s.note("every write answered OKAY with no lock, after the MAC line was read again")
        s.check_status()
        s.check_error_log()
        s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
        s.apb_read(REG_STAT_BASE + 4 * STAT_DN_ERRORS, failures)
        s.op("dram_watch_least", 0, failures + 1, 0)
        for line in lines:
            s.read_lines(line, 1, user=5)
        s.sync()
        written += lines

    s.note("after a flush the lines and their tags are in DRAM and read back from cold caches")
    s.op("quiesce", 1)
    m.quiesce()
    s.expect_metadata()
    for line in written:
        s.expect_line(line)
        s.read_lines(line, 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_unconfigured_passthrough():
    s = Scenario("unconfigured_passthrough", 1122)
    m = s.model
    s.quiet_timing()
    addrs = (0x00_0000_0000, 0x00_0000_0FC0, 0x00_4000_0000, 0x00_8000_0000, 0x00_8800_0000,
             0x00_8DFF_FFC0, 0x00_8E00_0000)
    inside = sum(addr < META_SPAN for addr in addrs)
    s.note("nothing configured after the cold reset, lines where META_BASE 0 would place "
           "metadata are written and read")
    s.apb_read(REG_WIN_PAGES, 0)
    s.apb_read(REG_META_BASE_LO, 0)
    s.apb_read(REG_META_BASE_HI, 0)
    s.apb_write(REG_INT_ENABLE, INT_REFUSED)
    m.int_enable = INT_REFUSED
    s.op("dram_watch", 0, 0, META_SPAN)
    for addr in addrs:
        s.write_lines(addr, 1)
        s.read_lines(addr, 1)
    s.sync()

    s.note("every line went to port 0, with no refusal counted or signalled")
    s.op("dram_watch_least", 0, inside, inside)
    s.op("dram_watch_check", 0, inside, inside)
    s.check_statistics({STAT_PASS_LINES: 2 * len(addrs)})
    s.apb_read(REG_CH0_RD_LINES, len(addrs))
    s.apb_read(REG_CH0_WR_LINES, len(addrs))
    s.check_interrupts(0x1F)
    s.check_error_log()
    for addr in addrs:
        s.expect_line(addr)

    s.note("with a window set, the same span is the metadata region and is refused")
    s.configure(16, meta_base=0)
    s.op("dram_watch", 1, 0, META_SPAN)
    s.read_lines(0x00_0000_0000, 1)
    s.write_lines(0x00_8DFF_FFC0, 1)
    s.sync()
    s.op("dram_watch_check", 1, 0, 0)
    s.apb_read(REG_STAT_REFUSED, 2)
    s.check_interrupts(0x1F)
    s.clear_interrupts()

    s.note("WIN_PAGES back to zero, and the span passes through again")
    s.apb_write(REG_WIN_PAGES, 0)
    m.win_pages = 0
    s.apb_read(REG_WIN_PAGES, 0)
    s.read_lines(0x00_0000_0000, 1)
    s.write_lines(0x00_8DFF_FFC0, 1)
    s.sync()
    s.read_lines(0x00_8DFF_FFC0, 1)
    s.sync()
    s.apb_read(REG_STAT_REFUSED, 2)
    s.check_interrupts(0x1F)
    s.expect_line(0x00_8DFF_FFC0)
    s.save()


def scenario_dn_read_error_beats():
    s = attack_setup("dn_read_error_beats", 1123)
    codes = ((DECERR, SLVERR), (SLVERR, DECERR), (OKAY, DECERR), (DECERR, OKAY), (OKAY, SLVERR),
             (SLVERR, OKAY))
    count = len(codes) + 2
    protected = WIN_BASE + 5 * PAGE + 8 * LINE
    s.write_lines(protected, count, user=5)
    s.sync()
    s.apb_write(REG_STAT_BASE + 4 * STAT_DN_ERRORS, 0)
    for kind, base in (("passthrough", PASS_BASE + 0x2000), ("protected", protected)):
        s.note("%s reads whose DRAM beats carry different codes, the worse on both beats" % kind)
        s.op("dram_watch", 0, base, base + count * LINE)
        for n, (first, later) in enumerate(codes):
            s.dram_error_beats(base + n * LINE, first, later, 1)
            s.read_lines(base + n * LINE, 1, user=5)

        # Fail the second line of a two-line read only
        s.dram_error_beats(base + (count - 1) * LINE, DECERR, SLVERR, 1)
        s.read_lines(base + (count - 2) * LINE, 2, user=5)
        s.sync()

        s.note("%s lines read once each, no retry, no lock, and read again without errors" % kind)
        s.op("dram_watch_check", 0, count, 0)
        s.op("dram_watch_least", 0, count, 0)
        s.check_status()
        s.check_error_log()
        s.read_lines(base, count, user=5)
        s.sync()
    s.apb_read(REG_STAT_BASE + 4 * STAT_DN_ERRORS, 2 * (len(codes) + 1))
    s.check_interrupts(INT_DN_FATAL | INT_INTEGRITY)
    s.save()


def partial_beats(s, addr, length, size, burst, sparse=0.0):
    """Random data and active lanes for each beat, some lanes dropped at random."""
    beats, lanes = [], []
    for beat_addr in beat_addrs(addr, length, size, burst):
        beats.append(s.rng.randbytes(32))
        mask = beat_lanes(beat_addr, size)
        if s.rng.random() < sparse:
            mask &= s.rng.getrandbits(32)
        lanes.append(mask)
    return beats, lanes


def random_partial_write(s, ident):
    """A protected write burst of any size and kind, with random strobes on some beats."""
    size = s.rng.choice([0, 1, 2, 3, 4, 5, 5, 5])
    nbytes = 1 << size
    burst = s.rng.choice([INCR, INCR, WRAP])
    if burst == WRAP:
        length = s.rng.choice([1, 3, 7, 15])
    else:
        length = s.rng.randrange(1 + min(15, 4096 // nbytes - 1))
    total = nbytes * (length + 1)
    addr = WIN_BASE + s.rng.randrange(32 * PAGE // nbytes) * nbytes
    if burst == INCR:
        if (addr + total - 1) & ~4095 != addr & ~4095:
            addr = (addr & ~4095) + 4096 - total
        if s.rng.random() < 0.3:
            addr += s.rng.randrange(nbytes)

    # Start a WRAP burst over several lines at a line start, so that it never comes back to its
    # first line, which top_wrap_first_line_twice covers on its own
    if burst == WRAP and total > LINE:
        addr &= ~(LINE - 1)
    beats, lanes = partial_beats(s, addr, length, size, burst, sparse=0.3)
    s.write(addr, beats, lanes, size=size, burst=burst, user=s.rng.choice([5, 5, 5, 6, 7]), ident=ident)


def write_then_read(s, addr, beats, lanes, size=5, burst=INCR, ident=None):
    """A write burst, then reads of its lines accepted after its AW."""
    length = len(beats) - 1
    resp = s.write(addr, beats, lanes, size=size, burst=burst, user=5, ident=ident)
    lines = []
    for beat_addr in beat_addrs(addr, length, size, burst):
        if beat_addr & ~63 not in lines:
            lines.append(beat_addr & ~63)
    for line in lines:
        s.read_lines(line, 1, user=5, ordered=True)
    return resp, lines


def expect_mac_lines(s, lines):
    """Push the MAC lines of lines out of the MAC cache, then compare them in DRAM.

    Eight reads of other MAC lines in the same set replace every way of the set.
    """
    m = s.model
    indexes = sorted({m.window_line(line) >> 3 for line in lines})
    s.sync()
    for index in indexes:
        s.op("dram_watch", 0, m.meta_base + index * LINE, m.meta_base + (index + 1) * LINE)
        for k in range(1, 9):
            s.read_lines(m.win_base + (index + 32 * k) * 8 * LINE, 1, user=5)
        s.sync()
        s.op("dram_quiet", 100)
        s.note("MAC line %d written back with the tags of the merged lines" % index)
        s.op("dram_watch_least", 0, 0, 1)
        s.op("dram_expect", m.meta_base + index * LINE, line_hex(m.mac_line(index)))


def scenario_partial_merge():
    s = attack_setup("partial_merge", 1071, pages=48)
    m = s.model
    base = WIN_BASE + 2 * PAGE

    # Fill the whole page, so that the merges, which write lines a second time, take no entries
    s.note("old data in every line of the page")
    s.write_lines(base, 32, user=5)
    s.write_lines(base + 32 * LINE, 32, user=5)
    s.sync()
    targets = []

    s.note("narrow INCR writes from an unaligned start, one size each, with same-line reads")
    for size in range(5):
        nbytes = 1 << size
        addr = base + size * LINE + s.rng.randrange(64 // nbytes) * nbytes + s.rng.randrange(nbytes)
        length = s.rng.randrange((64 - (addr & 63 & ~(nbytes - 1))) // nbytes)
        beats, lanes = partial_beats(s, addr, length, size, INCR, sparse=0.3)
        targets += write_then_read(s, addr, beats, lanes, size=size)[1]

    s.note("first and last lines of INCR bursts partial, the middle line full")
    beats, lanes = partial_beats(s, base + 5 * LINE + 0x24, 3, 5, INCR)
    targets += write_then_read(s, base + 5 * LINE + 0x24, beats, lanes)[1]
    beats, lanes = partial_beats(s, base + 8 * LINE + 0x30, 7, 4, INCR)
    targets += write_then_read(s, base + 8 * LINE + 0x30, beats, lanes, size=4)[1]

    s.note("WRAP bursts from a line start whose first and last lines are partial, and one inside a line")
    beats, lanes = partial_beats(s, base + 13 * LINE, 3, 5, WRAP)
    lanes[0] &= 0xFFFF_FF0F
    lanes[3] &= 0x00FF_FF00
    targets += write_then_read(s, base + 13 * LINE, beats, lanes, burst=WRAP)[1]
    beats, lanes = partial_beats(s, base + 18 * LINE, 15, 4, WRAP)
    lanes[0] &= 0x0000_FFF0
    lanes[15] &= 0x7FFF_0000
    targets += write_then_read(s, base + 18 * LINE, beats, lanes, size=4, burst=WRAP)[1]
    beats, lanes = partial_beats(s, base + 14 * LINE + 0x10, 3, 4, WRAP)
    lanes[0] &= 0x0F0F_0F0F
    targets += write_then_read(s, base + 14 * LINE + 0x10, beats, lanes, size=4, burst=WRAP)[1]

    s.note("sparse strobes: random, alternate bytes, none, the last byte, the first byte")
    sparse = [s.rng.getrandbits(32) for _ in range(4)] + [0x5555_5555, 0xAAAA_AAAA, 0, 0]
    sparse += [0, 1 << 31, 1, 0]
    for n in range(6):
        addr = base + (20 + n) * LINE
        beats = [s.rng.randbytes(32), s.rng.randbytes(32)]
        targets += write_then_read(s, addr, beats, sparse[2 * n:2 * n + 2])[1]
    s.sync()
    for line in targets:
        s.expect_line(line)

    s.note("reads of every line, narrow and WRAP reads of the merged lines")
    s.read_lines(base, 32, user=5)
    s.read(base + 5 * LINE + 0x24, 7, 3, user=5)
    s.read(base + 14 * LINE + 0x38, 15, 3, WRAP, user=5)
    s.sync()

    s.note("the merged tags, once their MAC lines leave the cache")
    expect_mac_lines(s, targets)

    s.note("a one-byte write over a tampered line fails, logs the line and locks")
    tampered = base + 40 * LINE
    s.op("dram_watch", 1, tampered, tampered + LINE)
    s.op("dram_flip", tampered, 130)
    cipher = bytearray(m.dram_line(tampered))
    cipher[16] ^= 1 << 2
    m.dram_put(tampered, cipher)
    s.write(tampered + 0x29, [s.rng.randbytes(32)], [1 << 9], size=0, user=5)
    s.sync()
    s.op("idle", 8)
    s.op("dram_watch_check", 1, 1_000_000, 0)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.expect_line(tampered)
    s.note("protected lines are refused after the lock")
    s.read_lines(base, 1, user=5)
    s.write(base, [bytes(32)], [0xFF], user=5)
    s.sync()
    s.save()


def scenario_wrap_first_line_twice():
    s = attack_setup("wrap_first_line_twice", 1077)
    base = WIN_BASE + 4 * PAGE
    s.note("WRAP bursts that come back to their first line, with every strobe set")
    s.write_lines(base, 16, user=5)
    s.sync()
    lines = []
    for n, (size, length, offset) in enumerate([(3, 15, 0x38), (4, 7, 0x70), (5, 3, 0x60), (3, 15, 0x08)]):
        addr = base + 2 * n * LINE + offset
        beats, lanes = partial_beats(s, addr, length, size, WRAP)
        lines += write_then_read(s, addr, beats, lanes, size=size, burst=WRAP)[1]
    s.note("the same with one strobe low in each part of the first line, a partial write")
    addr = base + 8 * LINE + 0x60
    beats, lanes = partial_beats(s, addr, 3, 5, WRAP)
    lanes[0] &= ~(1 << 3)
    lanes[3] &= ~(1 << 30)
    lines += write_then_read(s, addr, beats, lanes, burst=WRAP)[1]
    s.sync()
    s.note("each line was written once, so it carries minor 2")
    for line in lines:
        s.expect_line(line)
    s.apb_read(REG_STAT_BASE + 4, 16 + len(lines))
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_partial_after_write():
    s = attack_setup("partial_after_write", 1072)
    base = WIN_BASE + 5 * PAGE
    for n in range(8):
        addr = base + 3 * n * LINE
        slow = n % 2 == 0
        s.note("partial writes behind a full write of line %d%s" % (3 * n, ", its B held" if slow else ""))
        if slow:
            s.op("dram_write_delay", addr, 150)
        if n >= 4:
            s.op("w_hold", 100)
        s.write_lines(addr, 1, user=5, ident=1)
        beats, lanes = partial_beats(s, addr, 1, 5, INCR, sparse=1.0)
        s.write(addr, beats, lanes, user=5, ident=2 if n % 3 else 1, ordered=True)
        narrow = addr + 4 * s.rng.randrange(16)
        s.write(narrow, [s.rng.randbytes(32)], [beat_lanes(narrow, 2)], size=2, user=5, ident=3,
                ordered=True)
        s.read_lines(addr, 1, user=5, ident=4, ordered=True)
        s.sync()
        if slow:
            s.op("dram_write_delay", addr, 0)
        s.expect_line(addr)

    s.note("a partial write behind a refused write keeps the older data")
    addr = base + 40 * LINE
    s.write_lines(addr, 1, user=7, ident=1)
    beats, lanes = partial_beats(s, addr, 1, 5, INCR, sparse=1.0)
    s.write(addr, beats, lanes, user=5, ident=2, ordered=True)
    s.read_lines(addr, 1, user=5, ident=3, ordered=True)
    s.sync()

    s.note("a full write behind a partial write, and partial writes of one ID in a row")
    addr = base + 41 * LINE
    beats, lanes = partial_beats(s, addr, 1, 5, INCR, sparse=1.0)
    s.write(addr, beats, lanes, user=5, ident=1)
    s.write_lines(addr, 1, user=5, ident=1, ordered=True)
    for k in range(4):
        beats, lanes = partial_beats(s, addr + 16 * k, 0, 4, INCR)
        s.write(addr + 16 * k, beats, lanes, size=4, user=5, ident=5, ordered=True)
    s.read_lines(addr, 1, user=5, ident=5, ordered=True)
    s.sync()
    s.expect_line(base + 40 * LINE)
    s.expect_line(addr)
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_partial_overflow():
    s = Scenario("partial_overflow", 1073)
    s.stress()
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 3 * PAGE
    written = 9 * LINE
    s.note("pattern data in the page, then line 9 to minor 127")
    for line in range(0, 64, 5):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page + written], 127)
    s.note("reads of every line around a partial write that overflows")
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5, ident=line % 8)
    beats, lanes = partial_beats(s, page + written + 0x14, 2, 4, INCR, sparse=0.5)
    s.write(page + written + 0x14, beats, lanes, size=4, user=5, ident=9, ordered=True)
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5, ident=line % 8, ordered=line in (0, 9))
    s.sync()
    wait_reencryption(s)
    s.check_status()
    s.check_error_log()
    s.note("the page is stored under the new major, the written line merged")
    for line in range(64):
        s.expect_line(page + line * LINE)
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5)
    s.sync()
    s.save()


def scenario_partial_tree_fail():
    s = attack_setup("partial_tree_fail", 1078, pages=1040)
    m = s.model
    s.op("watchdog", 100000)
    page = 8
    target = page_line(page, 21)
    wline = m.window_line(target)
    replayed = [target, m.mac_line_addr(wline), m.ctr_addr(page >> 1)]
    s.note("snapshot of a line, its MAC line and its counter line, then a write of the line")
    old = {}
    for index, addr in enumerate(replayed):
        s.op("dram_snap", "old%d" % index, addr)
        old[addr] = m.dram_line(addr)
    s.write_lines(target, 1, user=5)
    s.sync()

    s.note("reads in the same counter and MAC cache sets push the new versions out")
    watch(s, 0, replayed[2])
    watch(s, 1, replayed[1])
    for k in range(1, 9):
        s.read_lines(page_line(page + CTR_SET_PAGES * k), 1, user=5)
        s.read_lines(m.win_base + (wline + 256 * k) * LINE, 1, user=5)
    s.sync()
    s.op("dram_quiet", 400)
    s.op("dram_watch_least", 0, 0, 1)
    s.op("dram_watch_least", 1, 0, 1)

    s.note("old versions put back, then a partial write of the line fails at level 1 and writes nothing")
    for index, addr in enumerate(replayed):
        s.op("dram_restore", "old%d" % index, addr)
        m.dram_put(addr, old[addr])
    m.stale_pages[page] = (1, m.ctr_addr(page >> 1))
    watch(s, 0, target)
    s.write(target + 0x20, [s.rng.randbytes(32)], [0x00FF_F000], user=5)
    s.sync()
    s.op("idle", 8)
    s.op("dram_watch_check", 0, 1_000_000, 0)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.expect_line(target)
    s.save()


def scenario_overtake_cold_walk():
    s = Scenario("overtake_cold_walk", 1074)
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(512, [5], 5)
    m = s.model
    slow, fast = 1, 2
    s.note("data in page 0 and its metadata cached")
    s.write_lines(WIN_BASE, 32, user=5)
    s.write_lines(WIN_BASE + 32 * LINE, 32, user=5)
    s.sync()
    s.read_lines(WIN_BASE, 32, user=5)
    s.sync()
    s.op("dram_quiet", 100)
    cold = (300, 400)
    for page in cold:
        s.op("dram_delay", m.ctr_addr(page >> 1), 1500)
        for level in (1, 2):
            s.op("dram_delay", m.node_addr(level, m.node_index(level, page)), 1500)
    watch(s, 0, m.node_addr(2, m.node_index(2, cold[0])))
    watch(s, 1, m.node_addr(2, m.node_index(2, cold[1])))

    s.note("ID %d reads a page whose counter line and level-1 and level-2 nodes are cold, "
           "ID %d reads cached lines" % (slow, fast))
    s.op("overtake_begin")
    s.read_lines(page_line(cold[0], 7), 1, user=5, ident=slow)
    s.read_lines(page_line(0, 3), 1, user=5, ident=slow)
    s.op("accepted")
    for line in range(16):
        s.read_lines(page_line(0, line), 1, user=5, ident=fast)
    s.sync()
    s.op("overtake_end", slow, fast)
    s.op("dram_watch_least", 0, 1, 0)

    s.note("ID %d writes a page with a cold counter line and tree, ID %d writes cached lines" % (slow, fast))
    s.op("overtake_begin")
    s.write_lines(page_line(cold[1], 2), 1, user=5, ident=slow)
    s.write_lines(page_line(0, 4), 1, user=5, ident=slow)
    s.op("accepted")
    for line in range(16, 32):
        s.write_lines(page_line(0, line), 1, user=5, ident=fast)
    s.sync()
    s.op("overtake_end", slow, fast)
    s.op("dram_watch_least", 1, 1, 0)
    for page in cold:
        s.op("dram_delay", m.ctr_addr(page >> 1), 0)
        for level in (1, 2):
            s.op("dram_delay", m.node_addr(level, m.node_index(level, page)), 0)
    s.read_lines(page_line(cold[1], 2), 1, user=5)
    s.read_lines(WIN_BASE, 32, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_write_latency():
    s = Scenario("write_latency", 1075)
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.note("one write to every line of four pages, so their counter lines and MAC lines are cached")
    s.stream(True, WIN_BASE, 256, 16, 8, 5, False, 0x3A7E)
    s.sync()
    s.op("dram_quiet", 100)
    s.op("count_clear")
    s.note("single-line writes one at a time, with no metadata traffic allowed")
    s.op("wlat_begin")
    for line in s.rng.sample(range(256), 64):
        s.write_lines(WIN_BASE + line * LINE, 1, user=5, ident=line % 64)
        s.sync()
    s.op("wlat_end")
    s.op("count_check", 1, 0)
    s.expect_window()
    s.save()


def scenario_cipher_vectors():
    s = Scenario("cipher_vectors", 1045)
    m = s.model
    s.stress()
    win_base, meta_base = 0x12_3456_7000, 0x00_4000_0000
    line = 0x12_3456_7880
    s.note("bring-up with the keys and layout of the published worked examples")
    s.load_tree_key(bytes(range(16, 32)))
    s.load_key(3, bytes(range(16)))
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY | ST_TREE_KEY_VALID, ST_TREE_KEY_VALID, 2_000)
    s.configure(16, win_base, meta_base)
    s.initialize(3)
    node = m.dram_line(m.node_addr(1, 0))
    assert node[:8].hex() == "67d565e6dcac60c6"
    s.expect_metadata()
    s.expect_window(sample=None)
    s.note("line written until its minor is 5, last with bytes 0 to 63")
    for _ in range(4):
        s.write_lines(line, 1, user=3, ordered=True)
    s.write(line, [bytes(range(32)), bytes(range(32, 64))], [0xFFFF_FFFF] * 2, user=3, ordered=True)
    s.sync()
    assert m.dram_line(line)[:16].hex() == "6781d6858334db15d6a6532683bb8f8c"
    assert m.macs[m.window_line(line)].hex() == "635fb7b725d0cf4d"
    s.expect_line(line)
    s.read_lines(line, 1, user=3)
    s.sync()
    s.save()


def scenario_warm_reset_clean():
    s = Scenario("warm_reset_clean", 1047)
    m = s.model
    s.stress()
    s.bring_up(16, [5, 6], 5)
    written = [WIN_BASE + s.rng.randrange(1024) * LINE for _ in range(24)]
    for addr in written:
        s.write_lines(addr, 1, user=5)
    s.sync()
    s.note("quiesce flushes the metadata, then a warm reset keeps the tree")
    s.op("quiesce", 1)
    m.quiesce()
    s.check_status()
    s.expect_metadata()
    s.op("reset_assert", 2)
    m.warm_reset()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)
    s.check_registers(statistics=True)
    s.note("data keys reloaded with the same values, data written before the reset reads back")
    s.read_lines(written[0], 1, user=5)
    s.sync()
    for slot in (5, 6):
        s.op("key", slot, 0, s.keys_loaded[slot].hex())
        m.keys[slot] = s.keys_loaded[slot]
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
    for addr in written:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.write_lines(written[1], 1, user=5)
    s.sync()
    s.check_status()
    s.save()


def scenario_lock_quiesce():
    s = attack_setup("lock_quiesce", 1048)
    m = s.model
    for n in range(8):
        s.write_lines(WIN_BASE + n * PAGE, 1, user=5)
    s.sync()
    s.op("dram_flip", WIN_BASE + 9 * PAGE, 200)
    cipher = bytearray(m.dram_line(WIN_BASE + 9 * PAGE))
    cipher[25] ^= 1
    m.dram_put(WIN_BASE + 9 * PAGE, cipher)
    s.read_lines(WIN_BASE + 9 * PAGE, 1, user=5)
    s.sync()
    s.note("a quiesce after the lock is granted without a flush")
    s.op("dram_watch", 1, META_BASE, META_BASE + META_SPAN)
    s.op("quiesce", 1)
    m.quiesce()
    s.op("dram_watch_check", 1, 1_000_000, 0)
    s.check_status()
    s.check_error_log()
    s.read_lines(PASS_BASE, 1)
    s.sync()
    s.save()


def scenario_init_partial():
    s = Scenario("init_partial", 1049)
    m = s.model
    s.stress()
    s.bring_up(24, [5, 6], 5)
    for page in range(24):
        s.write_lines(WIN_BASE + page * PAGE + page * LINE, 1, user=5)
    s.sync()
    s.note("pages 8 to 15 initialized again for key ID 6, traffic outside the region")
    s.apb_write(REG_INIT_PAGE, 8)
    s.apb_write(REG_INIT_PAGES, 8)
    s.apb_write(REG_INIT_CMD, 6 << 8 | 1)
    for page in list(range(8)) + list(range(16, 24)):
        s.read_lines(WIN_BASE + page * PAGE + page * LINE, 1, user=5)
        s.write_lines(WIN_BASE + page * PAGE + 40 * LINE, 1, user=5)
    s.sync()
    s.poll(REG_STATUS, ST_INIT_BUSY, 0, 20_000 + 8 * 400)
    s.apb_read(REG_INIT_CMD, 6 << 8 | INIT_DONE, INIT_FIELDS)
    m.initialize(6, 8, 8)
    s.check_status()
    s.note("the region reads zeros under key ID 6 and refuses key ID 5")
    for page in range(8, 16):
        s.read_lines(WIN_BASE + page * PAGE + page * LINE, 1, user=6)
        s.read_lines(WIN_BASE + page * PAGE, 1, user=5)
    s.sync()
    s.expect_metadata()
    s.expect_window()
    s.save()


class RegionEngine(Engine):
    """The model with a running initialization command, whose region refuses every line."""

    def __init__(self):
        super().__init__()
        self.init_running = None

    def refused(self, addr, user):
        if self.init_running and self.init_running[0] <= self.page(addr) < self.init_running[1]:
            return True
        return super().refused(addr, user)


def quiesce_grant(s):
    """Hold QREQn low until the grant, after which DRAM holds every metadata line."""
    s.op("q_request", 1)
    s.model.quiesce()
    s.sync()


def check_statistics(s, values):
    """Every statistics counter, the traffic counts zero unless given."""
    s.check_statistics(values)


def start_region(s, first, count, key_id):
    m = s.model
    m.init_page, m.init_pages, m.init_key = first, count, key_id
    m.init_done, m.init_refused = True, False
    s.apb_write(REG_INIT_PAGE, first)
    s.apb_write(REG_INIT_PAGES, count)
    s.apb_write(REG_INIT_CMD, key_id << 8 | 1)
    m.init_running = (first, first + count)


def finish_region(s, first, count, key_id):
    m = s.model
    s.poll(REG_STATUS, ST_INIT_BUSY, 0, 20_000 + count * 400)
    s.apb_read(REG_INIT_CMD, key_id << 8 | INIT_DONE, INIT_FIELDS)
    m.init_running = None
    m.initialize(key_id, first, count)

    # A node that reaches past the region may be built or updated, so its DRAM copy is not predicted
    end = first + count
    for level in range(1, DRAM_LEVELS + 1):
        span = 2 * 8 ** level
        for index in range(first // span, (end - 1) // span + 1):
            if not (first <= index * span and min((index + 1) * span, m.win_pages) <= end):
                m.forget(m.node_addr(level, index))


def scenario_quiesce_traffic():
    s = Scenario("quiesce_traffic", 1070)
    m = s.model
    s.stress()
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 6 * PAGE
    s.note("data in pages 0 to 3, line 0 of page 6 to minor 127")
    for n in range(16):
        s.write_lines(WIN_BASE + (n % 4) * PAGE + 4 * n * LINE, 1, user=5)
    s.write_lines(page + 9 * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.op("dram_quiet", 100)
    s.op("count_clear")
    s.apb_write(REG_STAT_BASE + 4 * 9, 0)
    s.apb_write(REG_STAT_BASE + 4 * 10, 0)

    s.note("reads, writes and a re-encryption in flight when the quiesce is requested")
    for line in range(1, 64):
        s.op("dram_delay", page + line * LINE, 40)
    s.write_lines(page, 1, user=5, ident=1)
    s.read_lines(page + 9 * LINE, 1, user=5, ident=2)
    for n in range(16):
        s.read_lines(WIN_BASE + (n % 4) * PAGE + 4 * n * LINE, 1, user=5, ident=n % 8)
        s.write_lines(WIN_BASE + (8 + n % 4) * PAGE + 2 * n * LINE, 2, user=5, ident=8 + n % 4)
    s.op("accepted")
    s.note("every accepted burst completes before the grant")
    quiesce_grant(s)
    for line in range(1, 64):
        s.op("dram_delay", page + line * LINE, 0)

    s.note("quiesced: clean and quiesced status, key port closed, flush counted")
    s.apb_read(REG_STATUS, s.status() | ST_QUIESCED)
    s.op("q_pins", 0, 0)
    s.op("key_ready", 0)
    s.op("stat_meta_check", 1, 1)
    s.expect_metadata()
    s.expect_window()

    s.note("requests presented while quiesced wait for the exit")
    s.read_lines(WIN_BASE + 8 * PAGE, 2, user=5, ident=20)
    s.write_lines(PASS_BASE + 0x40, 1, ident=21)
    s.op("idle", 100)
    s.op("unaccepted", 2)
    s.op("qactive", 1)
    s.op("key_ready", 0)
    s.op("q_release")
    s.sync()
    s.note("CLEAN stays set until the first counter change")
    s.check_status()
    s.write_lines(WIN_BASE + 9 * PAGE + 7 * LINE, 1, user=5)
    s.sync()
    s.check_status()

    s.note("data written before the quiesce reads back after it")
    for n in range(16):
        s.read_lines(WIN_BASE + (8 + n % 4) * PAGE + 2 * n * LINE, 2, user=5, ident=n % 4)
    for line in range(0, 64, 7):
        s.read_lines(page + line * LINE, 1, user=5, ident=5)
    s.sync()
    s.check_error_log()
    s.expect_window()
    s.save()


def scenario_quiesce_init_deny():
    s = Scenario("quiesce_init_deny", 1071)
    m = s.model
    s.stress()
    s.bring_up(64, [5], 5)
    lines = [WIN_BASE + n * 8 * PAGE + n * LINE for n in range(8)]
    for addr in lines:
        s.write_lines(addr, 1, user=5)
    s.sync()

    s.note("a quiesce requested while a whole-window initialization runs is denied")
    m.init_page, m.init_pages, m.init_key, m.init_done, m.init_refused = 0, 64, 5, True, False
    s.apb_write(REG_INIT_PAGE, 0)
    s.apb_write(REG_INIT_PAGES, 64)
    s.apb_write(REG_INIT_CMD, 5 << 8 | 1)
    s.op("q_request", 0)
    s.apb_read(REG_STATUS, ST_INIT_BUSY | ST_TREE_KEY_VALID, 0xFFFF_FFFF & ~ST_REENC_BUSY)
    s.note("QDENY stays high and passthrough traffic is served while the command runs")
    random_passthrough(s, 24, PASS_BASE, 0x4000)
    s.sync()
    s.op("q_pins", 1, 1)
    s.poll(REG_STATUS, ST_INIT_BUSY | ST_TREE_VALID, ST_TREE_VALID, 20_000 + 64 * 400)
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_DONE, INIT_FIELDS)
    m.initialize(5)

    s.note("after the command QDENY holds until QREQn rises, and protected traffic is served")
    s.op("q_pins", 1, 1)
    for addr in lines:
        s.write_lines(addr + 2 * LINE, 1, user=5)
        s.read_lines(addr + 2 * LINE, 1, user=5, ordered=True)
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.note("an initialization start while QREQn is low is refused")
    s.apb_write(REG_INIT_CMD, 5 << 8 | 1)
    s.op("idle", 4)
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_REFUSED, INIT_FIELDS)
    m.init_done, m.init_refused = False, True
    m.int_status |= INT_INIT_DONE
    s.op("q_pins", 1, 1)
    s.op("q_release")
    s.op("q_pins", 1, 0)
    s.check_status()
    s.check_interrupts(0x1F)
    for addr in lines:
        s.read_lines(addr + 2 * LINE, 1, user=5)
    s.sync()
    s.expect_window()
    s.save()


def scenario_quiesce_replay_warm():
    s = attack_setup("quiesce_replay_warm", 1072, 64)
    m = s.model
    page = 37
    target = WIN_BASE + page * PAGE + 11 * LINE
    s.note("first version of line 11 of page 37 flushed by a quiesce")
    s.write_lines(target, 1, user=5)
    for n in range(6):
        s.write_lines(WIN_BASE + 9 * n * PAGE + n * LINE, 1, user=5)
    s.sync()
    quiesce_grant(s)
    s.op("q_release")
    replayed = [target, m.mac_line_addr(m.window_line(target)), m.ctr_addr(page >> 1)]
    replayed += [m.node_addr(level, m.node_index(level, page)) for level in range(1, DRAM_LEVELS + 1)]
    s.note("snapshot of the line, its MAC line, its counter line and nodes of levels 1 to 5")
    for index, addr in enumerate(replayed):
        s.op("dram_snap", "old%d" % index, addr)

    s.note("second version flushed, then the first put back while the engine is quiesced")
    s.write_lines(target, 1, user=5)
    s.write_lines(WIN_BASE + 50 * PAGE + 3 * LINE, 1, user=5)
    s.sync()
    s.read_lines(target, 1, user=5)
    s.sync()
    quiesce_grant(s)
    s.apb_read(REG_STATUS, s.status() | ST_QUIESCED)
    s.op("key_ready", 0)
    s.expect_metadata()
    for index, addr in enumerate(replayed):
        s.op("dram_restore", "old%d" % index, addr)
        m.forget(addr)
    m.stale_pages[page] = (DRAM_LEVELS + 1, replayed[-1])

    s.note("warm reset while quiesced, left in the stopped state")
    s.op("reset_assert", 2)
    m.warm_reset()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)
    s.op("q_pins", 0, 0)
    s.op("q_release")
    s.check_registers(statistics=True)

    s.note("data key reloaded, the replay is caught against the on-chip level 6")
    s.op("key", 5, 0, s.keys_loaded[5].hex())
    m.keys[5] = s.keys_loaded[5]
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
    s.read_lines(target, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.save()


def scenario_reset_first_access(cold):
    name = "cold_reset_first_access" if cold else "warm_reset_first_access"
    s = Scenario(name, 1074 if cold else 1073)
    m = s.model
    s.stress()
    s.bring_up(16, [5, 6], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    m.int_enable = INT_INTEGRITY | INT_DN_FATAL
    s.apb_write(REG_ARB_SHARE, 0x0A53)
    m.arb_share = 0x0A53
    kept = WIN_BASE + 12 * PAGE + 5 * LINE

    s.note("traffic in flight when the %s reset comes" % ("cold" if cold else "warm"))
    for n in range(24):
        s.write_lines(WIN_BASE + n * PAGE // 4, 2, user=5)
        s.read_lines(WIN_BASE + 8 * PAGE + n * LINE, 2, user=5)
        s.write_lines(PASS_BASE + n * 0x100, 1)
        s.read_lines(PASS_BASE + 0x4000 + n * LINE, 1)
    s.op("idle", 150)
    s.op("reset_assert", 1 if cold else 2)
    for n in range(24):
        m.forget(PASS_BASE + n * 0x100)
        m.forget(WIN_BASE + n * PAGE // 4)
        m.forget(WIN_BASE + n * PAGE // 4 + LINE)
    if cold:
        m.cold_reset()
    else:
        m.warm_reset()
    s.read_set.clear()
    s.write_set.clear()

    s.note("AXI, APB and key requests presented in the first cycle after the reset")
    s.read_lines(PASS_BASE + 0x8000, 2, ident=1)
    s.write_lines(PASS_BASE + 0x9000, 1, ident=3)
    s.read_lines(kept, 1, user=6, ident=2)
    s.write_lines(WIN_BASE + 13 * PAGE, 1, user=6, ident=4)
    s.op("idle", 6)
    key = s.rng.randbytes(16)
    s.op("reset_release", 1, 5, key.hex())
    m.keys[5] = key
    s.sync()
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
    s.op("q_pins", 1, 0)
    s.check_registers()
    s.check_interrupts(0x1F)
    if cold:
        check_statistics(s, {2: 5})
    else:
        check_statistics(s, {2: 3, 11: 2})

    if cold:
        s.note("bring-up again with fresh keys")
        s.bring_up(16, [5, 6], 5)
    else:
        s.note("tree dropped by the warm reset, window initialized again under the kept tree key")
        s.load_key(6, s.rng.randbytes(16))
        s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
        s.initialize(5)
        s.check_status()
    s.expect_metadata()
    s.expect_window(sample=0.1)
    s.note("protected traffic after the reset")
    for n in range(16):
        s.write_lines(WIN_BASE + n * PAGE + n * LINE, 1, user=5)
    s.sync()
    for n in range(16):
        s.read_lines(WIN_BASE + n * PAGE + n * LINE, 1, user=5)
    s.read_lines(PASS_BASE + 0x9000, 1)
    s.sync()
    s.check_error_log()
    s.save()


def scenario_warm_reset_dirty():
    s = Scenario("warm_reset_dirty", 1075)
    m = s.model
    s.stress()
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    m.int_enable = INT_INTEGRITY | INT_DN_FATAL
    written = [WIN_BASE + s.rng.randrange(1024) * LINE for _ in range(16)]
    for addr in written:
        s.write_lines(addr, 1, user=5)
    s.sync()
    s.note("a granted quiesce sets CLEAN, and the first write after it clears it")
    quiesce_grant(s)
    s.op("q_release")
    s.check_status()
    s.write_lines(WIN_BASE + 3 * PAGE, 1, user=5)
    s.sync()
    s.check_status()

    s.note("warm reset in the middle of write traffic")
    for n in range(24):
        s.write_lines(WIN_BASE + n * PAGE // 2 + 8 * LINE, 1, user=5)
        s.read_lines(WIN_BASE + n * PAGE // 2 + 16 * LINE, 1, user=5)
    s.op("idle", 100)
    s.op("reset_assert", 2)
    for n in range(24):
        m.forget(WIN_BASE + n * PAGE // 2 + 8 * LINE)
    m.warm_reset()
    s.read_set.clear()
    s.write_set.clear()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)

    s.note("the tree is dropped without a report of tampering")
    s.check_registers()
    s.op("key", 5, 0, s.keys_loaded[5].hex())
    m.keys[5] = s.keys_loaded[5]
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 2_000)
    for addr in written[:8]:
        s.read_lines(addr, 1, user=5)
    s.write_lines(WIN_BASE + 5 * PAGE, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.clear_interrupts()

    s.note("a whole-window initialization builds a new tree under the next major")
    s.initialize(5)
    s.check_status()
    s.expect_metadata()
    for addr in written:
        s.write_lines(addr, 1, user=5)
    s.sync()
    for addr in written:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.check_error_log()
    s.expect_window()
    s.save()


def scenario_init_one_page():
    s = Scenario("init_one_page", 1076)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.bring_up(32, [5, 6], 5)
    region = 13
    s.note("data in pages 11 to 15, line 0 of page 13 to minor 127")
    for page in range(11, 16):
        for line in range(0, 64, 9):
            s.write_lines(page_line(page, line + 1), 1, user=5)
    preload_minor(s, [page_line(region)], 127)

    s.note("requests to page 13 accepted before the start, one of them overflows")
    for line in range(1, 64):
        s.op("dram_delay", page_line(region, line), 60)
    s.write_lines(page_line(region, 20), 1, user=5, ident=1)
    s.read_lines(page_line(region, 10), 1, user=5, ident=2)
    s.write_lines(page_line(region), 1, user=5, ident=3)
    s.op("accepted")
    s.poll(REG_STATUS, ST_REENC_BUSY, ST_REENC_BUSY, 2_000)

    s.note("page 13 initialized for key ID 6 while it is re-encrypted")
    start_region(s, region, 1, 6)
    for line in (5, 10, 63):
        s.read_lines(page_line(region, line), 1, user=5)
    s.write_lines(page_line(region, 30), 1, user=6)
    s.read_lines(page_line(region, 31), 1, user=6)
    s.op("accepted")
    s.note("the refused requests were accepted while the command ran")
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("traffic to the pages around it is served throughout")
    for line in range(0, 64, 9):
        s.read_lines(page_line(12, line + 1), 1, user=5)
        s.write_lines(page_line(14, line + 2), 1, user=5)
        s.read_lines(page_line(11, line + 1), 1, user=5)
        s.write_lines(page_line(15, line + 3), 1, user=5)
    s.sync()
    for line in range(1, 64):
        s.op("dram_delay", page_line(region, line), 0)
    finish_region(s, region, 1, 6)
    s.check_status()

    s.note("old lines of page 13 read as zeros under key ID 6, and key ID 5 is refused")
    for line in (0, 1, 10, 19, 20, 63):
        s.read_lines(page_line(region, line), 1, user=6)
    s.read_lines(page_line(region, 2), 1, user=5)
    for line in range(0, 64, 9):
        s.read_lines(page_line(12, line + 1), 1, user=5)
        s.read_lines(page_line(14, line + 2), 1, user=5)
    s.sync()
    s.check_error_log()
    s.expect_window()
    s.expect_metadata()
    s.save()


def scenario_init_straddle():
    s = Scenario("init_straddle", 1077)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(512, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    m.int_enable = INT_INTEGRITY | INT_DN_FATAL
    s.note("data in pages 96 to 175, and the first version of line 7 of page 132")
    for page in range(96, 176):
        s.write_lines(page_line(page, page % 64), 1, user=5)
    target = page_line(132, 7)
    s.write_lines(target, 1, user=5)
    s.sync()
    replayed = [target, m.mac_line_addr(m.window_line(target)), m.ctr_addr(132 >> 1)]
    for index, addr in enumerate(replayed):
        s.op("dram_snap", "old%d" % index, addr)

    s.note("pages 120 to 151 initialized again, across level-1 and level-2 node edges")
    for page in list(range(112, 120)) + list(range(152, 160)):
        s.write_lines(page_line(page, 30), 1, user=5)
    start_region(s, 120, 32, 5)
    for page in (120, 126, 127, 128, 132, 142, 144, 150, 151):
        s.read_lines(page_line(page, 1), 1, user=5)
        s.write_lines(page_line(page, 2), 1, user=5)
    s.op("accepted")
    s.note("the refused requests were accepted while the command ran")
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("traffic to the pages around the region is served throughout")
    for page in list(range(96, 120)) + list(range(152, 176)) + [255, 256, 383, 384]:
        s.read_lines(page_line(page, page % 64), 1, user=5)
        s.write_lines(page_line(page, 40), 1, user=5)
    s.sync()
    finish_region(s, 120, 32, 5)
    s.check_status()

    s.note("old lines of the region read as zeros")
    for page in (120, 128, 142, 151):
        s.read_lines(page_line(page, page % 64), 1, user=5)
        s.read_lines(page_line(page, 1), 1, user=5)
    for page in (112, 119, 152, 159):
        s.read_lines(page_line(page, 30), 1, user=5)
        s.read_lines(page_line(page, 40), 1, user=5)
    s.sync()
    s.expect_window()
    s.expect_metadata()

    s.note("quiesce, then the pre-initialization line 7 of page 132 put back with its metadata")
    quiesce_grant(s)
    s.expect_metadata()
    for index, addr in enumerate(replayed):
        s.op("dram_restore", "old%d" % index, addr)
        m.forget(addr)
    m.stale_pages[132] = (1, m.ctr_addr(132 >> 1))
    s.op("q_release")
    s.read_lines(target, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.save()


def scenario_init_window_end():
    s = Scenario("init_window_end", 1078)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(203, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    m.int_enable = INT_INTEGRITY | INT_DN_FATAL
    s.note("data in pages 180 to 202, and the first version of line 30 of page 195")
    for page in range(180, 203):
        s.write_lines(page_line(page, page % 64), 1, user=5)
    target = page_line(195, 30)
    s.write_lines(target, 1, user=5)
    s.sync()
    s.op("dram_snap", "old", target)
    old = m.dram_line(target)

    s.note("the last 13 pages of the window initialized again")
    start_region(s, 190, 13, 5)
    for page in (190, 196, 202):
        s.read_lines(page_line(page, 63), 1, user=5)
        s.write_lines(page_line(page, 62), 1, user=5)
    s.op("accepted")
    s.note("the refused requests were accepted while the command ran")
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("traffic before the region and past the window end is served throughout")
    for page in list(range(180, 190)) + [0, 1, 2, 3]:
        s.read_lines(page_line(page, page % 64), 1, user=5)
        s.write_lines(page_line(page, 50), 1, user=5)
    s.write_lines(page_line(203), 1)
    s.read_lines(page_line(204, 5), 1)
    s.sync()
    finish_region(s, 190, 13, 5)
    s.check_status()

    s.note("old lines of the region read as zeros, the last line of the window included")
    for page in (190, 194, 199, 202):
        s.read_lines(page_line(page, page % 64), 1, user=5)
    s.read_lines(page_line(202, 63), 1, user=5)
    for page in range(180, 190):
        s.read_lines(page_line(page, 50), 1, user=5)
    s.read_lines(page_line(203), 1)
    s.sync()
    s.expect_window()
    s.expect_metadata()

    s.note("the pre-initialization ciphertext of line 30 of page 195 put back")
    s.op("dram_restore", "old", target)
    m.dram_put(target, old)
    s.read_lines(target, 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.save()


def scenario_key_reload_owner():
    s = Scenario("key_reload_owner", 1079)
    m = s.model
    s.stress()
    s.bring_up(16, [5, 6], 5)
    before = [WIN_BASE + n * PAGE + 3 * n * LINE for n in range(8)]
    for addr in before:
        s.write_lines(addr, 1, user=5)
    s.sync()

    s.note("key IDs 5 and 6 and passthrough in flight when slot 5, the window's owner, is reloaded")
    for n, addr in enumerate(before):
        s.read_lines(addr, 1, user=5, ident=n)
        s.write_lines(addr + LINE, 1, user=5, ident=8 + n % 2)
        s.read_lines(WIN_BASE + (8 + n) * PAGE, 1, user=6, ident=10)
        s.write_lines(WIN_BASE + (8 + n) * PAGE + LINE, 1, user=6, ident=11)
        s.read_lines(PASS_BASE + n * 3 * LINE, 1, user=5, ident=12)
        s.write_lines(PASS_BASE + 0x1000 + n * 3 * LINE, 1, user=6, ident=13)
    s.op("accepted")
    s.load_key(5, s.rng.randbytes(16))

    s.note("requests after the handshake are held, then served with the new key")
    after = [WIN_BASE + (8 + n) * PAGE + 20 * LINE for n in range(8)]
    for n in range(8):
        s.read_lines(WIN_BASE + (8 + n) * PAGE + 2 * LINE, 1, user=6, ident=22)
        s.read_lines(PASS_BASE + 0x2000 + n * LINE, 1, user=6, ident=23)
    for n, addr in enumerate(after):
        s.write_lines(addr, 1, user=5, ident=20 + n % 2)
    for n, addr in enumerate(after):
        s.read_lines(addr, 1, user=5, ident=24 + n % 2, ordered=True)
    s.sync()
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 5_000)
    s.check_status()
    s.check_error_log()
    for addr in before + after:
        s.expect_line(addr)
        s.expect_line(addr + LINE)

    s.note("a line written under the old key fails its tag under the new one and locks")
    s.read_lines(before[0], 1, user=5)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_key_reload_held_twice():
    s = Scenario("key_reload_held_twice", 1080)
    m = s.model
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    for round_index, delay in enumerate((400, 150, 0)):
        s.note("round %d: traffic of key ID 5 in flight, DRAM %d cycles late" % (round_index, delay))
        drained = [WIN_BASE + (2 + round_index) * PAGE + 4 * n * LINE for n in range(6)]
        written = [WIN_BASE + (5 + round_index) * PAGE + 4 * n * LINE for n in range(4)]
        for addr in drained:
            s.write_lines(addr, 1, user=5)
        s.sync()
        for addr in drained:
            s.op("dram_delay", addr, delay)
        for addr in written:
            s.op("dram_write_delay", addr, delay)
        for addr in drained:
            s.read_lines(addr, 1, user=5, ident=10)
        for addr in written:
            s.write_lines(addr, 1, user=5, ident=11)
        s.op("accepted")
        s.load_key(5, s.rng.randbytes(16))

        s.note("three writes after the first handshake, held for the first reload")
        held = [WIN_BASE + (9 + round_index) * PAGE + (3 + n) * LINE for n in range(3)]
        stored = {}
        for n, addr in enumerate(held):
            s.write_lines(addr, 1, user=5, ident=1 + n)
            s.op("key_mark")
            major = m.page_entry(m.page(addr))[0]
            minor = m.minor(m.page(addr), m.window_line(addr) % 64)
            stored[addr] = (m.dram_line(addr), m.plaintext(addr), major, minor)
        s.note("a second reload of slot 5, taken as soon as the port is ready")
        second = s.rng.randbytes(16)
        s.load_key(5, second)
        after = WIN_BASE + (12 + round_index) * PAGE + 5 * LINE
        s.write_lines(after, 1, user=5, ident=3)
        s.read_lines(after, 1, user=5, ident=4, ordered=True)
        s.sync()
        s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 5_000)
        for addr in drained:
            s.op("dram_delay", addr, 0)
        for addr in written:
            s.op("dram_write_delay", addr, 0)
        s.note("a write accepted before the second handshake is stored under the first new key")
        for addr in held:
            first, plain, major, minor = stored[addr]
            later = seal(second, addr, major, minor, plain)[0]
            s.op("dram_expect_key", addr, line_hex(first), line_hex(later))
            m.forget(addr)
        s.expect_line(after)
        for addr in written:
            s.expect_line(addr)
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_fill_evicts_draining_block():
    s = model_setup("fill_evicts_draining_block", 1081, 1168)
    m = s.model
    s.op("dram_watch", 0, m.ctr_addr(0), m.ctr_addr(584))
    for offset in range(8):
        page = 16 * (offset + 1)
        far = page + 8 * CTR_SET_PAGES
        s.note("fills of pages %d and %d meet as four waiters drain, offset %d" % (page, far, offset))
        s.read_lines(page_line(page + 2), 1, user=1, ident=0)
        s.read_lines(page_line(far + 2), 1, user=1, ident=0)
        for k in range(1, 8):
            s.read_lines(page_line(page + CTR_SET_PAGES * k), 1, user=1, ident=0)
        s.sync()
        s.op("dram_delay", m.ctr_addr(page >> 1), 200)
        s.op("dram_delay", m.ctr_addr(far >> 1), 200 - offset)
        for line in range(4):
            s.read_lines(page_line(page, line), 1, user=1, ident=line)
        s.read_lines(page_line(far), 1, user=1, ident=4)
        s.sync()
        s.op("dram_delay", m.ctr_addr(page >> 1), 0)
        s.op("dram_delay", m.ctr_addr(far >> 1), 0)
    s.note("every counter line was fetched")
    s.op("dram_watch_least", 0, 8 * 11, 0)
    model_end(s)


def scenario_read_behind_write():
    s = Scenario("read_behind_write", 1050)
    s.stress()
    s.bring_up(16, [5], 5)
    for n in range(8):
        addr = WIN_BASE + 2 * n * PAGE + 5 * n * LINE
        s.note("reads behind a write whose data is held, younger writes behind them")
        s.op("w_hold", 300)
        s.write_lines(addr, 1, user=5, ident=1)
        s.read_lines(addr, 1, user=5, ident=2, ordered=True)
        s.write_lines(addr, 1, user=5, ident=3, ordered=True)
        s.write_lines(addr, 1, user=5, ident=4, ordered=True)
        s.read_lines(addr, 1, user=5, ident=5, ordered=True)
        s.sync()
    s.expect_window()
    s.save()


def scenario_init_held_request():
    s = Scenario("init_held_request", 1092)
    s.model = RegionEngine()
    s.stress()
    s.bring_up(32, [5, 6], 5)
    region = 13
    s.note("data in page 13")
    for line in range(0, 64, 7):
        s.write_lines(page_line(region, line), 1, user=5)
    s.sync()

    s.note("every write entry waits for held data, so two writes and a read of page 13 wait in the front end")
    s.op("w_hold", 100000)
    for n in range(16):
        s.write_lines(page_line(20 + n % 4, n), 1, user=5, ident=n % 4)

    # Refuse the page 13 writes, which have not sent their increments when the command starts
    s.model.init_running = (region, region + 1)
    s.write_lines(page_line(region, 7), 1, user=5, ident=8)
    s.model.init_running = None
    s.read_lines(page_line(region, 7), 1, user=5, ident=9, ordered=True)
    s.model.init_running = (region, region + 1)
    s.write_lines(page_line(region, 14), 1, user=5, ident=8)
    s.model.init_running = None
    s.op("accepted")

    s.note("page 13 initialized for key ID 6 while they wait, its two writes and later requests to it refused")
    start_region(s, region, 1, 6)

    # Use the old key, so that the write is refused whether it is accepted before or after the end
    s.write_lines(page_line(region, 9), 1, user=5, ident=10)
    s.read_lines(page_line(region, 10), 1, user=5, ident=11)
    s.note("the read is served ahead of the command, which ends while the data is still held")
    s.op("wait_ids", id_mask(9), 0)
    finish_region(s, region, 1, 6)
    s.op("w_unsent", 16)
    s.op("w_release")
    s.sync()
    s.check_status()

    s.note("page 13 reads as zeros under key ID 6")
    for line in (0, 7, 9, 14, 63):
        s.read_lines(page_line(region, line), 1, user=6)
    s.sync()
    s.check_error_log()
    s.expect_window()
    s.save()


def scenario_overflow_w_held():
    s = Scenario("overflow_w_held", 1094)
    s.stress()
    s.op("watchdog", 40000)
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 3 * PAGE
    s.note("pattern data in page 3, then line 0 to minor 127")
    for line in range(1, 64, 4):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)

    s.note("ID 1 sends an AW to line 9 and holds its data for 6000 cycles")
    s.op("w_hold", 6000)
    s.write_lines(page + 9 * LINE, 1, user=5, ident=1)
    s.note("ID 2 overflows the page while reads of it continue")
    for line in range(16, 24):
        s.read_lines(page + line * LINE, 1, user=5, ident=3 + line % 4)
    s.write_lines(page, 1, user=5, ident=2)
    s.write_lines(page + 40 * LINE, 1, user=5, ident=2)
    for line in range(24, 40):
        s.read_lines(page + line * LINE, 1, user=5, ident=3 + line % 4)
    s.read_lines(WIN_BASE + 5 * PAGE, 1, user=5, ident=7)
    s.op("idle", 4500)
    s.note("the overflowing write's data follows the held data, so no re-encryption has started")
    s.apb_read(REG_STATUS, 0, ST_REENC_BUSY)
    s.sync()
    wait_reencryption(s)
    s.check_status()
    s.check_error_log()

    s.note("the page is stored under the new major")
    for line in range(64):
        s.expect_line(page + line * LINE)
    for line in range(0, 64, 3):
        s.read_lines(page + line * LINE, 1, user=5)
    s.sync()
    s.save()


def model_setup(name, seed, pages):
    """Quiet timing, key ID 1 in slot 1, and the integrity interrupts enabled."""
    s = Scenario(name, seed)
    s.quiet_timing()
    s.op("watchdog", 200000)
    s.bring_up(pages, [1, 2], 1)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    s.model.int_enable = INT_INTEGRITY | INT_DN_FATAL
    return s


def model_end(s):
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.save()


def page_line(page, line=0):
    return WIN_BASE + page * PAGE + line * LINE


def watch(s, slot, addr):
    s.op("dram_watch", slot, addr, addr + LINE)


def reached(s, slot, reads, writes, what):
    """The cache index is not specified, so check that the evictions took place.

    A round whose delay is shorter than the fills may hit before the eviction, so
    a sweep only needs one round that evicts.
    """
    s.note("%s written back and fetched again" % what)
    s.op("dram_watch_least", slot, reads, writes)


# Pages this far apart have counter lines in one counter cache set, and level-1 nodes in one
# node cache set
CTR_SET_PAGES = 128
LEVEL1_SET_PAGES = 512


def evict_counter(s, page, group=0):
    """Line 0 of eight pages whose counter lines share the counter cache set of page's.

    Alternate rounds use two groups of pages, because pages of the last round
    would still be cached and hit instead of filling the set.
    """
    for k in range(1 + 8 * (group % 2), 9 + 8 * (group % 2)):
        s.read_lines(page_line(page + CTR_SET_PAGES * k), 1, user=1, ident=0)


def evict_level1(s, page, group=0):
    """Line 0 of eight pages whose level-1 nodes share the node cache set of page's."""
    for k in range(1 + 8 * (group % 2), 9 + 8 * (group % 2)):
        s.read_lines(page_line(page + LEVEL1_SET_PAGES * k), 1, user=1, ident=0)


def scenario_ctr_refetch_races_update_walk():
    s = model_setup("ctr_refetch_races_update_walk", 1061, 8224)
    m = s.model
    s.op("dram_delay", m.node_addr(1, 1), 300)
    watch(s, 0, m.ctr_addr(16 >> 1))
    watch(s, 1, m.node_addr(1, 1))
    for delay in range(0, 101, 10):
        s.note("counter line of page 16 refetched %d cycles after its eviction" % delay)
        s.write_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
        evict_level1(s, 18, delay // 10)
        s.sync()
        evict_counter(s, 16, delay // 10)
        s.op("accepted")
        s.op("idle", delay)
        s.read_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
    reached(s, 0, 2, 1, "counter line of page 16")
    reached(s, 1, 2, 0, "level-1 node 1")
    model_end(s)


def evict_level2_node0(s):
    """Line 0 of 16 pages whose level-1 nodes fall in the node cache set of level-2 node 0.

    Level-1 node 3 + 32k (pages 48 + 512k to 63 + 512k) sits in set (3 XOR 1) = 2, the set
    of level-2 node 0 (0 XOR 2). Sixteen fills evict every way of a round-robin set however
    many ways were free, and the same pages miss again in the next round.
    """
    for k in range(1, 17):
        s.read_lines(page_line(48 + LEVEL1_SET_PAGES * k), 1, user=1, ident=0)


def scenario_node_refetch_races_update_walk():
    s = model_setup("node_refetch_races_update_walk", 1062, 8256)
    m = s.model
    watch(s, 0, m.node_addr(1, 1))
    watch(s, 1, m.node_addr(2, 0))
    for delay in range(200, 801, 100):
        s.note("level-1 node 1 refetched while level-2 node 0 is held %d cycles" % delay)
        s.op("dram_delay", m.node_addr(2, 0), 0)
        s.write_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
        evict_level2_node0(s)
        s.sync()
        s.op("dram_delay", m.node_addr(2, 0), delay)
        evict_counter(s, 16, delay // 100)
        evict_level1(s, 18, delay // 100)
        s.read_lines(page_line(18), 1, user=1, ident=0)
        s.read_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
    reached(s, 0, 2, 1, "level-1 node 1")
    reached(s, 1, 2, 0, "level-2 node 0")
    model_end(s)


def scenario_update_overwrites_sampled_expected_mac():
    s = model_setup("update_overwrites_sampled_expected_mac", 1063, 2080)
    watch(s, 0, s.model.ctr_addr(16 >> 1))
    for delay in range(0, 61, 4):
        s.note("stream on page 14, page 16 read %d cycles after its counter eviction" % delay)
        s.write_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
        s.read_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
        for line in range(32):
            s.read_lines(page_line(14, line), 1, user=1, ident=5)
        group = 8 * (delay // 4 % 2)
        for k in range(1 + group, 9 + group):
            s.read_lines(page_line(16 + CTR_SET_PAGES * k), 1, user=1, ident=0)
            s.read_lines(page_line(14, 32 + 2 * (k - group)), 1, user=1, ident=5)
            s.read_lines(page_line(14, 33 + 2 * (k - group)), 1, user=1, ident=5)
        s.op("accepted")
        s.op("idle", delay)
        s.read_lines(page_line(16), 1, user=1, ident=0)
        for line in range(64):
            s.read_lines(page_line(14, line), 1, user=1, ident=5)
        s.sync()
        s.read_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
    reached(s, 0, 2, 1, "counter line of page 16")
    model_end(s)


def scenario_replay_subtree_delayed():
    s = model_setup("replay_subtree_delayed", 1064, 128)
    m = s.model
    lines = [page_line(16), page_line(18)]
    s.note("first versions of pages 16 and 18 flushed by a quiesce")
    for addr in lines:
        s.write_lines(addr, 1, user=1, ident=0)
    s.sync()
    s.op("quiesce", 1)
    m.quiesce()
    replayed = [m.ctr_addr(16 >> 1), m.ctr_addr(18 >> 1), m.node_addr(1, 1), m.node_addr(2, 0)]
    replayed += [m.mac_line_addr(m.window_line(addr)) for addr in lines] + lines
    old = {}
    for index, addr in enumerate(replayed):
        s.op("dram_snap", "old%d" % index, addr)
        old[addr] = m.dram_line(addr)
    s.note("second versions flushed, then the first put back")
    for addr in lines:
        s.write_lines(addr, 1, user=1, ident=0)
    s.sync()
    s.op("quiesce", 1)
    m.quiesce()
    for index, addr in enumerate(replayed):
        s.op("dram_restore", "old%d" % index, addr)
        m.dram_put(addr, old[addr])
    for page in (16, 17, 18, 19):
        m.stale_pages[page] = (3, m.node_addr(2, 0))
    s.note("reads of both pages while level-3 node 0 is late")
    s.op("dram_delay", m.node_addr(3, 0), 500)
    s.read_lines(lines[0], 1, user=1, ident=0)
    s.op("idle", 50)
    s.read_lines(lines[1], 1, user=1, ident=1)
    s.sync()
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.save()


def scenario_evict_walk_race():
    s = model_setup("evict_walk_race", 1065, 4224)
    m = s.model
    s.note("dirty counter line of page 16 in a full set, level-1 node 1 evicted")
    watch(s, 0, m.ctr_addr(16 >> 1))
    watch(s, 1, m.node_addr(1, 1))
    s.write_lines(page_line(16), 1, user=1, ident=0)
    s.sync()
    for k in range(1, 8):
        s.read_lines(page_line(16 + CTR_SET_PAGES * k), 1, user=1, ident=0)
    evict_level1(s, 18)
    s.sync()
    s.note("a fill that evicts page 16 races a walk of page 18 to their parent")
    s.op("dram_delay", m.node_addr(1, 1), 100)
    s.read_lines(page_line(16 + CTR_SET_PAGES * 8), 1, user=1, ident=0)
    s.read_lines(page_line(18), 1, user=1, ident=0)
    s.sync()
    s.read_lines(page_line(16), 1, user=1, ident=0)
    s.sync()
    reached(s, 0, 2, 1, "counter line of page 16")
    reached(s, 1, 2, 0, "level-1 node 1")
    model_end(s)


def scenario_key_mismatch_write():
    s = model_setup("key_mismatch_write", 1066, 16)
    target = page_line(8)
    s.write_lines(target, 1, user=1, ident=0)
    s.sync()
    s.apb_write(REG_STAT_BASE + 4 * 11, 0)
    s.note("a write with key ID 2 to a page of key ID 1 is refused and leaves the counter")
    s.write_lines(target, 1, user=2, ident=0)
    s.sync()
    s.apb_read(REG_STAT_BASE + 4 * 11, 1)
    s.read_lines(target, 1, user=1, ident=0)
    s.sync()
    s.expect_line(target)
    s.note("the owner's next write takes the next minor")
    s.write_lines(target, 1, user=1, ident=0)
    s.sync()
    s.expect_line(target)
    s.read_lines(target, 1, user=1, ident=0)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.save()


def scenario_read_copy_behind_writes():
    s = model_setup("read_copy_behind_writes", 1067, 16)
    for page in (8, 9, 10):
        target = page_line(page)
        s.note("read between two writes of line 0 of page %d, first B held" % page)
        s.op("dram_write_delay", target, 200)
        s.write_lines(target, 1, user=1, ident=1)
        s.read_lines(target, 1, user=1, ident=2, ordered=True)
        s.write_lines(target, 1, user=1, ident=3, ordered=True)
        s.sync()
        s.op("dram_write_delay", target, 0)
        s.read_lines(target, 1, user=1, ident=0)
        s.sync()
        s.expect_line(target)
    model_end(s)


def scenario_ctr_waiters_drain_back_to_back():
    s = model_setup("ctr_waiters_drain_back_to_back", 1068, 1056)
    for page in (16, 18, 20, 22):
        s.note("waiters on the evicted counter line of page %d" % page)
        evict_counter(s, page)
        s.sync()
        s.write_lines(page_line(page, 0), 1, user=1, ident=1)
        s.read_lines(page_line(page, 0), 1, user=1, ident=2, ordered=True)
        s.write_lines(page_line(page, 1), 1, user=1, ident=3)
        s.write_lines(page_line(page, 2), 1, user=1, ident=4)
        s.sync()
        for line in range(3):
            s.read_lines(page_line(page, line), 1, user=1, ident=0)
        s.sync()
        for line in range(3):
            s.expect_line(page_line(page, line))
    model_end(s)


def scenario_ctr_update_meets_expected_in_flight():
    s = model_setup("ctr_update_meets_expected_in_flight", 1069, 2080)
    watch(s, 0, s.model.ctr_addr(16 >> 1))
    for delay in range(41):
        s.note("page 16 read %d cycles after its counter eviction" % delay)
        s.write_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
        evict_counter(s, 16, delay)
        s.op("accepted")
        s.op("idle", delay)
        s.read_lines(page_line(16), 1, user=1, ident=0)
        s.sync()
    reached(s, 0, 2, 1, "counter line of page 16")
    model_end(s)


def scenario_init_reload_held():
    s = Scenario("init_reload_held", 1095)
    s.model = RegionEngine()
    s.stress()
    s.op("watchdog", 60000)
    s.bring_up(32, [5], 5)
    slow = page_line(20, 3)
    held = page_line(21, 4)
    s.write_lines(held, 1, user=5)
    s.sync()

    s.note("a slow read keeps slot 5 in use while the slot is reloaded")
    s.op("dram_delay", slow, 3000)
    s.read_lines(slow, 1, user=5, ident=1)
    s.op("accepted")
    s.load_key(5, s.rng.randbytes(16))
    s.note("a write outside the region is held for the reload")
    s.write_lines(held, 1, user=5, ident=2)
    s.op("idle", 50)

    # The reload waits for the command, so the command must not wait for the held write
    s.note("page 13 initialized with slot 5 while the write is held")
    start_region(s, 13, 1, 5)
    s.op("dram_delay", slow, 0)
    s.poll(REG_STATUS, ST_INIT_BUSY, 0, 30_000)
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_DONE, INIT_FIELDS)
    s.model.init_running = None
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 5_000)
    s.sync()
    s.check_status()
    s.check_error_log()

    s.note("the held write was stored under the new key")
    s.read_lines(held, 1, user=5)
    s.sync()
    s.expect_line(held)
    s.save()


def scenario_init_held_in_front():
    s = Scenario("init_held_in_front", 1081)
    s.model = RegionEngine()
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    region = 13
    s.note("data in page 13")
    for line in (10, 20, 21):
        s.write_lines(page_line(region, line), 1, user=5)
    s.sync()

    s.note("every read and write entry taken by slow lines of pages 20 and 22")
    slow_reads = [page_line(20, line) for line in range(32)]
    slow_writes = [page_line(22, line) for line in range(16)]
    for addr in slow_reads:
        s.op("dram_delay", addr, 3000)
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 3000)
    for n, addr in enumerate(slow_reads):
        s.read_lines(addr, 1, user=5, ident=n % 8)
    for n, addr in enumerate(slow_writes):
        s.write_lines(addr, 1, user=5, ident=8 + n % 4)

    s.note("a read and a write of page 13 accepted at the port while no entry is free")
    s.read_lines(page_line(region, 10), 1, user=5, ident=20)

    # Refuse the write, whose W beats cannot be taken before it has an entry after the start
    m.init_running = (region, region + 1)
    s.write_lines(page_line(region, 20), 1, user=5, ident=21)
    m.init_running = None
    s.op("idle", 500)
    s.op("unaccepted", 0)

    s.note("page 13 initialized for key ID 6 while both still wait in the front end, the write is refused")
    start_region(s, region, 1, 6)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.read_lines(page_line(region, 21), 1, user=5, ident=22)
    s.write_lines(page_line(region, 30), 1, user=6, ident=23)
    s.sync()
    for addr in slow_reads:
        s.op("dram_delay", addr, 0)
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 0)
    finish_region(s, region, 1, 6)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(INT_REFUSED | INT_INTEGRITY | INT_DN_FATAL)

    s.note("page 13 reads as zeros under key ID 6")
    for line in (10, 20, 21, 30):
        s.read_lines(page_line(region, line), 1, user=6)
    s.sync()
    s.expect_window()
    s.expect_metadata()
    s.save()


class BurstLockEngine(Engine):
    """The model with the lock as it stood when a burst was accepted, for lines already in flight."""

    def __init__(self):
        super().__init__()
        self.accepted_lock = None

    def refused(self, addr, user):
        if self.accepted_lock is None:
            return super().refused(addr, user)
        locked, self.locked = self.locked, self.accepted_lock
        try:
            return super().refused(addr, user)
        finally:
            self.locked = locked


def scenario_dn_fatal_three():
    s = Scenario("dn_fatal_three", 1082)
    s.model = BurstLockEngine()
    m = s.model
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_DN_FATAL)
    m.int_enable = INT_DN_FATAL
    base = page_line(4, 8)
    s.note("counter line and MAC line of the three lines cached")
    s.write_lines(base, 3, user=5)
    s.sync()
    s.read_lines(base, 3, user=5)
    s.sync()
    s.apb_write(REG_STAT_BASE + 4 * 12, 0)

    # Delay the B of the earlier lines so that the last failures of the three come one cycle apart
    s.note("three lines of one burst fail every attempt, their last failures a cycle apart")
    for n, resp in enumerate((SLVERR, DECERR, SLVERR)):
        s.op("dram_write_delay", base + n * LINE, 2 - n)
        s.dram_error(True, base + n * LINE, resp, 1 + DN_RETRIES)
    m.accepted_lock = False
    s.write_lines(base, 3, user=5, ident=7)
    m.accepted_lock = None
    s.sync()
    s.op("idle", 8)

    s.note("the first failure is logged, every attempt counts, one interrupt")
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.apb_read(REG_STAT_BASE + 4 * 12, 3 * (1 + DN_RETRIES))

    s.note("the cleared log stays empty, the lock stays and the interrupt can be cleared")
    s.clear_error_log()
    s.op("idle", 8)
    s.check_error_log()
    s.clear_interrupts()
    s.op("idle", 2)
    s.check_interrupts(0x1F)
    s.read_lines(base, 1, user=5)
    s.sync()
    s.check_status()

    s.note("cold reset and bring-up, then a full write and two partial writes fail together")
    s.op("reset_assert", 1)
    m.cold_reset()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_DN_FATAL)
    m.int_enable = INT_DN_FATAL
    s.write_lines(base, 3, user=5)
    s.sync()
    s.read_lines(base, 3, user=5)
    s.sync()

    # Pace the write retries to the read retries of the old lines, so the last failures meet
    s.op("dram_write_delay", base, 14)
    s.op("dram_write_delay", base + LINE, 0)
    s.op("dram_delay", base + LINE, 2)
    m.accepted_lock = False
    s.dram_error(False, base + LINE, SLVERR, 1 + DN_RETRIES)
    s.write(base + LINE, [s.rng.randbytes(32)], [0x0000_FFFF], user=5, ident=8)
    s.dram_error(True, base, SLVERR, 1 + DN_RETRIES)
    s.write_lines(base, 1, user=5, ident=7)
    s.dram_error(False, base + 2 * LINE, DECERR, 1 + DN_RETRIES)
    s.write(base + 2 * LINE + 32, [s.rng.randbytes(32)], [0xFF00_00FF], user=5, ident=9)
    m.accepted_lock = None
    s.sync()
    s.op("idle", 8)

    # Accept any of the three in the log, because their last failures fall within the two cycles
    # that the error path may take
    s.note("one of the three is logged, every attempt counts")
    s.check_status()
    s.apb_read(REG_ERR_INFO, ERR_VALID | CAUSE_DN_FATAL << ERR_CAUSE_SHIFT)
    s.apb_read(REG_ERR_ADDR_LO, base & 0xFFFF_FFFF, 0xFFFF_FF3F)
    s.apb_read(REG_ERR_ADDR_HI, base >> 32)
    s.check_interrupts(0x1F)
    s.apb_read(REG_STAT_BASE + 4 * 12, 3 * (1 + DN_RETRIES))

    s.note("cold reset and bring-up, then three counter line write-backs of a flush fail together")
    s.op("reset_assert", 1)
    m.cold_reset()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_DN_FATAL)
    m.int_enable = INT_DN_FATAL
    for page in (8, 10, 12):
        s.write_lines(page_line(page, 8), 1, user=5)
    s.sync()

    # Slow the earlier write-backs so that the last failures of the three come close together
    for page, extra in ((8, 3), (10, 1), (12, 0)):
        s.op("dram_write_delay", m.ctr_addr(page >> 1), extra)
        s.dram_error(True, m.ctr_addr(page >> 1), SLVERR, 1 + DN_RETRIES)
    s.op("q_request", 1)
    m.log(CAUSE_DN_FATAL, 0, m.ctr_addr(4))
    s.apb_read(REG_STATUS, s.status() | ST_QUIESCED)
    s.apb_read(REG_ERR_INFO, ERR_VALID | CAUSE_DN_FATAL << ERR_CAUSE_SHIFT)
    s.apb_read(REG_ERR_ADDR_LO, m.ctr_addr(4) & 0xFFFF_FFFF, 0xFFFF_FF3F)
    s.apb_read(REG_ERR_ADDR_HI, m.ctr_addr(4) >> 32)
    s.check_interrupts(0x1F)
    s.apb_read(REG_STAT_BASE + 4 * 12, 3 * (1 + DN_RETRIES))
    s.op("q_release")

    s.note("cold reset and bring-up, then a data write, a MAC fill and an old-line read fail together")
    s.op("reset_assert", 1)
    m.cold_reset()
    s.op("idle", 4)
    s.op("reset_release", 0, 0, 0)
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_DN_FATAL)
    m.int_enable = INT_DN_FATAL
    cold = page_line(4, 16)
    s.write_lines(base, 3, user=5)
    s.sync()
    s.read_lines(base, 3, user=5)
    s.sync()

    # Pace the write and the old-line read to the slower MAC fill, so that the last failures meet
    s.op("dram_write_delay", base, 20)
    s.op("dram_delay", base + 2 * LINE, 8)
    m.accepted_lock = False
    s.dram_error(False, m.mac_line_addr(m.window_line(cold)), SLVERR, 1 + DN_RETRIES)
    s.write(cold, [s.rng.randbytes(32)], [0x0000_FFFF], user=5, ident=8)
    s.dram_error(True, base, SLVERR, 1 + DN_RETRIES)
    s.write_lines(base, 1, user=5, ident=7)
    s.dram_error(False, base + 2 * LINE, DECERR, 1 + DN_RETRIES)
    s.write(base + 2 * LINE + 32, [s.rng.randbytes(32)], [0xFF00_00FF], user=5, ident=9)
    m.accepted_lock = None
    s.sync()
    s.op("idle", 8)
    s.check_status()

    # Expect a data line address in the log, also for the failed MAC fill
    s.apb_read(REG_ERR_INFO, ERR_VALID | CAUSE_DN_FATAL << ERR_CAUSE_SHIFT)
    s.apb_read(REG_ERR_ADDR_LO, base & 0xFFFF_FFFF, 0xFFFF_F83F)
    s.apb_read(REG_ERR_ADDR_HI, base >> 32)
    s.check_interrupts(0x1F)
    s.apb_read(REG_STAT_BASE + 4 * 12, 3 * (1 + DN_RETRIES))
    s.save()


def scenario_wdata_held_overflow():
    s = Scenario("wdata_held_overflow", 1083)
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 6 * PAGE
    other = WIN_BASE + 2 * PAGE
    s.note("data in page 6, then line 0 to minor 127")
    for line in (5, 9, 20, 33, 47):
        s.write_lines(page + line * LINE, 1, user=5)
    for line in range(0, 64, 4):
        s.write_lines(other + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)

    s.note("ID 1 writes line 5 and holds its data for 6000 cycles")
    s.op("w_hold", 6000)
    s.write_lines(page + 5 * LINE, 1, user=5, ident=1)
    s.op("accepted")

    s.note("ID 2 overflows line 0 and writes line 9, reads of the page and of page 2 go on")
    s.write_lines(page, 1, user=5, ident=2, ordered=True)
    s.read_lines(page + 20 * LINE, 1, user=5, ident=3, ordered=True)
    s.write_lines(page + 9 * LINE, 1, user=5, ident=2, ordered=True)
    for round_index in range(10):
        s.op("idle", 500)
        s.read_lines(page + (33 + round_index) * LINE, 1, user=5, ident=3)
        s.read_lines(other + (round_index * 4) * LINE, 2, user=5, ident=4)
    s.read_lines(page + 5 * LINE, 1, user=5, ident=3, ordered=True)
    s.read_lines(page, 1, user=5, ident=5, ordered=True)
    s.read_lines(page + 9 * LINE, 1, user=5, ident=6, ordered=True)
    s.sync()
    wait_reencryption(s)
    s.check_status()

    s.note("line 5 was re-encrypted with the held data under the new major")
    for line in range(64):
        s.expect_line(page + line * LINE)
    for line in range(64):
        s.read_lines(page + line * LINE, 1, user=5)
    s.sync()
    s.check_error_log()
    s.save()


def scenario_wdata_held_other_page():
    s = Scenario("wdata_held_other_page", 1089)
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 6 * PAGE
    other = WIN_BASE + 2 * PAGE
    s.note("data in pages 2 and 6, then line 0 of page 6 to minor 127")
    for line in (5, 9, 20, 33):
        s.write_lines(page + line * LINE, 1, user=5)
    for line in range(0, 16, 4):
        s.write_lines(other + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.read_lines(other, 1, user=5)
    s.sync()

    s.note("ID 1 writes line 5 and holds its data, ID 2 overflows line 0")
    s.op("overtake_begin")
    s.op("w_hold", 6000)
    s.write_lines(page + 5 * LINE, 1, user=5, ident=1)
    s.op("accepted")
    s.write_lines(page, 1, user=5, ident=2, ordered=True)
    s.op("idle", 500)

    # Require the reads of page 2 to finish before the held write's B, because a master may hold
    # write data until its reads of other lines return
    s.note("a read of page 6, then reads of page 2 that must not wait for the held data")
    s.read_lines(page + 33 * LINE, 1, user=5, ident=3)
    for line in range(0, 16, 4):
        s.read_lines(other + line * LINE, 1, user=5, ident=4)
    s.sync()
    s.op("overtake_end", 1, 4)
    wait_reencryption(s)
    s.check_status()
    for line in range(64):
        s.expect_line(page + line * LINE)
    s.save()


def scenario_mac_partial_wb():
    s = Scenario("mac_partial_wb", 1084)
    s.stress()
    s.op("watchdog", 100000)
    m = s.model
    s.bring_up(64, [5], 5)
    s.note("single full writes whose MAC lines are not cached, ten of them in MAC cache set 5")
    lines = [WIN_BASE + 8 * (5 + 32 * k) * LINE for k in range(10)]
    lines.append(lines[0] + LINE)
    watch(s, 0, m.mac_line_addr(m.window_line(lines[0])))
    watch(s, 1, m.mac_line_addr(m.window_line(lines[9])))
    for addr in lines:
        s.write_lines(addr, 1, user=5, ident=3)
    s.sync()
    s.note("the flush writes back the rest, then every line reads back")
    quiesce_grant(s)
    s.expect_metadata()

    # Expect no MAC line read, because a full write allocates its tag without a fetch and the
    # write-back carries only the strobes of the tags held
    s.note("both MAC lines written back and never read")
    for slot in (0, 1):
        s.op("dram_watch_least", slot, 0, 1)
        s.op("dram_watch_check", slot, 0, 2)
    s.op("q_release")
    for addr in lines:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.expect_window()
    s.save()


class ReencTamperEngine(Engine):
    """The model with re-encryption that stops at the first line whose tag fails."""

    def overflow(self, page, written):
        for i in range(64):
            addr = self.win_base + page * PAGE + i * LINE
            if i != written and self.plaintext(addr) is None:
                self.log(CAUSE_REENC_TAG, 0, addr)
                for other in range(64):
                    if other != written:
                        self.forget(self.win_base + page * PAGE + other * LINE)
                return
        super().overflow(page, written)


def scenario_reenc_tag():
    s = Scenario("reenc_tag", 1085)
    s.model = ReencTamperEngine()
    m = s.model
    s.quiet_timing()
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
    m.int_enable = INT_INTEGRITY | INT_DN_FATAL
    page = WIN_BASE + 7 * PAGE
    for line in (12, 40, 63):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)

    # Read the tampered line late, so that the overflowing write has its B before the lock
    s.note("line 63 of page 7 tampered, then line 0 overflows")
    s.op("dram_flip", page + 63 * LINE, 77)
    tampered = bytearray(m.dram_line(page + 63 * LINE))
    tampered[77 // 8] ^= 1 << (77 % 8)
    m.dram_put(page + 63 * LINE, tampered)
    s.op("dram_delay", page + 63 * LINE, 300)
    s.write_lines(page, 1, user=5, ident=1)
    s.sync()
    s.poll(REG_STATUS, ST_LOCKED, ST_LOCKED, 20_000)
    s.op("idle", 8)
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.read_lines(page + 12 * LINE, 1, user=5)
    s.sync()
    s.save()


def scenario_tree_mismatch_levels():
    s = Scenario("tree_mismatch_levels", 1086)
    m = s.model
    s.quiet_timing()
    for level, bit in ((1, 264 + 13 * 13 + 5), (2, 500), (3, 500), (4, 500), (5, 500)):
        s.bring_up(16, [5], 5)
        child = m.ctr_addr(0) if level == 1 else m.node_addr(level - 1, 0)
        s.apb_write(REG_INT_ENABLE, INT_INTEGRITY | INT_DN_FATAL)
        m.int_enable = INT_INTEGRITY | INT_DN_FATAL
        for page in (0, 3, 9):
            s.write_lines(page_line(page, 6), 1, user=5)
        s.sync()
        quiesce_grant(s)
        s.op("q_release")

        # Flip a bit that the walk of page 0 compares against nothing below, a free extension
        # entry or node entry 7, so that the walk fails at the flipped line's parent
        s.note("a bit of %x flipped, a cold read of page 0 fails against level %d" % (child, level))
        s.op("dram_flip", child, bit)
        m.forget(child)
        m.stale_pages[0] = (level, child)
        s.read_lines(page_line(0, 6), 1, user=5)
        s.sync()
        s.op("idle", 8)
        s.check_status()
        s.check_error_log()
        s.check_interrupts(0x1F)

        s.note("cold reset")
        s.op("reset_assert", 1)
        m.cold_reset()
        s.op("idle", 4)
        s.op("reset_release", 0, 0, 0)
        s.read_set.clear()
        s.write_set.clear()
    s.save()


def scenario_owed_retry_order():
    s = Scenario("owed_retry_order", 1087)
    s.stress()
    s.bring_up(16, [5], 5)
    page = WIN_BASE + 5 * PAGE
    for line in range(1, 64, 5):
        s.write_lines(page + line * LINE, 1, user=5)
    preload_minor(s, [page], 127)
    s.note("reads and writes of many IDs meet the re-encryption of page 5")
    slowed = [page + line * LINE for line in range(32, 64)]
    for addr in slowed:
        s.op("dram_delay", addr, 150)
    s.write_lines(page, 1, user=5, ident=1)
    for n in range(12):
        s.read_lines(page + (1 + 5 * n) * LINE, 1, user=5, ident=2 + n, ordered=n == 0)
        s.write_lines(page + (2 + 5 * n) * LINE, 1, user=5, ident=20 + n % 6)
    for n in range(12):
        s.read_lines(page + (2 + 5 * n) * LINE, 1, user=5, ident=2 + n, ordered=True)
    s.sync()
    wait_reencryption(s)
    for addr in slowed:
        s.op("dram_delay", addr, 0)
    s.check_status()
    for line in range(64):
        s.expect_line(page + line * LINE)

    # Time each train of reads to reach the front end as re-encryption ends, so that a read may
    # pass the tracker's hold while the older retries are still owed
    s.quiet_timing()
    for round_index, delay in enumerate((2330, 2390, 2450)):
        s.note("a train of reads of page %d around the end of its re-encryption" % (8 + round_index))
        page = WIN_BASE + (8 + round_index) * PAGE
        preload_minor(s, [page], 127)
        s.op("dram_delay", page + 63 * LINE, 1500)
        s.write_lines(page, 1, user=5, ident=1)
        s.read_lines(page + 10 * LINE, 1, user=5, ident=2, ordered=True)
        s.read_lines(page + 11 * LINE, 1, user=5, ident=3, ordered=True)
        s.op("accepted")
        s.op("idle", delay)
        for n in range(24):
            s.read_lines(page + (20 + n) * LINE, 1, user=5, ident=4 + n)
        s.sync()
        wait_reencryption(s)
        s.op("dram_delay", page + 63 * LINE, 0)
    s.check_status()
    s.check_error_log()
    s.save()


def scenario_node_refetch_wait():
    s = model_setup("node_refetch_wait", 1088, 4224)
    m = s.model
    watch(s, 0, m.node_addr(1, 1))

    # Slow the node's reads as well, because the walk bound counts a write-back wait in node reads
    s.op("dram_delay", m.node_addr(1, 1), 300)
    s.note("level-1 node 1 made dirty by the eviction of the counter line of page 16")
    s.write_lines(page_line(16), 1, user=1, ident=0)
    s.sync()
    evict_counter(s, 16)
    s.sync()
    s.note("level-1 node 1 evicted with a slow write-back, then page 20 walks to it")
    s.op("dram_write_delay", m.node_addr(1, 1), 800)
    evict_level1(s, 18)
    s.op("accepted")
    s.op("idle", 300)
    s.read_lines(page_line(20, 4), 1, user=1, ident=1)
    s.sync()
    s.op("dram_write_delay", m.node_addr(1, 1), 0)
    s.op("dram_delay", m.node_addr(1, 1), 0)
    reached(s, 0, 2, 1, "level-1 node 1")
    model_end(s)


def refused_start(s, first, count, key_id, reason):
    """A start that must be refused, after which only INIT_CMD and INT_STATUS.INIT_DONE change."""
    m = s.model
    s.note("start over pages %d to %d refused: %s" % (first, first + count - 1, reason))
    s.apb_write(REG_INIT_PAGE, first)
    s.apb_write(REG_INIT_PAGES, count)
    s.apb_write(REG_INIT_CMD, key_id << 8 | 1)
    s.poll(REG_INIT_CMD, INIT_BUSY | INIT_REFUSED, INIT_REFUSED, 200)
    m.init_page, m.init_pages, m.init_key = first, count, key_id
    m.init_done, m.init_refused = False, True
    m.int_status |= INT_INIT_DONE
    s.check_registers()
    s.clear_interrupts()


def level_lines(s, page, count):
    """The first count lines of the page that are not ahead of its base, so that writing each once
    takes no extension entry."""
    m = s.model
    base = m.page_entry(page)[2]
    lines = [line for line in range(64) if m.minor(page, line) == base][:count]
    assert len(lines) == count
    return lines


def take_entries(s, writes, delay=3000):
    """Every read entry, and every write entry when asked, taken by slow lines of pages 20 and 22.

    The writes go to lines of page 22 that are level with its base, because rounds that wrote the
    same 16 lines again would fill the extension and overflow the page.
    """
    slow_reads = [page_line(20, line) for line in range(32)]
    slow_writes = [page_line(22, line) for line in level_lines(s, 22, 16)] if writes else []
    s.note("every read%s entry taken by slow lines" % (" and write" if writes else ""))
    for addr in slow_reads:
        s.op("dram_delay", addr, delay)
    for addr in slow_writes:
        s.op("dram_write_delay", addr, delay)
    for n, addr in enumerate(slow_reads):
        s.read_lines(addr, 1, user=5, ident=n % 8)
    for n, addr in enumerate(slow_writes):
        s.write_lines(addr, 1, user=5, ident=8 + n % 4)
    return slow_reads, slow_writes


def release_entries(s, slow_reads, slow_writes):
    for addr in slow_reads:
        s.op("dram_delay", addr, 0)
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 0)


def held_bursts(s, page, refused=False):
    """A read and a write burst of the page accepted at the port while no entry is free. The
    write's W beats wait for its entries, so a later start over the page refuses it."""
    m = s.model
    s.note("a read and a write burst of page %d accepted while no entry is free" % page)
    s.read_lines(page_line(page, 20), 4, user=5, ident=20)
    status = m.int_status
    m.init_running = (page, page + 1) if refused else None
    s.write_lines(page_line(page, 30), 3, user=5, ident=21)
    m.init_running = None
    m.int_status = status
    s.op("idle", 500)
    s.op("unaccepted", 0)


def region_traffic(s, region, other):
    """Requests accepted while INIT_BUSY is set, refused in the region and served outside it."""
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("requests to page %d accepted while INIT_BUSY is set are refused, page %d is served"
           % (region, other))
    s.read_lines(page_line(region, 11), 1, user=5, ident=22)
    s.write_lines(page_line(region, 40), 1, user=6, ident=23)
    s.read_lines(page_line(other, 20), 1, user=5, ident=24)
    s.write_lines(page_line(other, 5), 1, user=5, ident=25)


def accepted_start(s, region, other, held):
    """A one-page start for key ID 6 accepted while the held bursts wait, then its end."""
    start_region(s, region, 1, 6)
    region_traffic(s, region, other)
    s.sync()
    release_entries(s, *held)
    finish_region(s, region, 1, 6)
    s.check_registers()
    s.check_interrupts(0x1F)
    s.clear_interrupts()


def scenario_init_refused_held():
    s = Scenario("init_refused_held", 1096)
    s.model = RegionEngine()
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    s.note("data in pages 13 to 19, 21 and 23")
    for page in (13, 14, 15, 16, 17, 18, 19, 21, 23):
        for line in (10, 11, 20, 21, 30):
            s.write_lines(page_line(page, line), 1, user=5)
    s.sync()
    s.note("a granted quiesce sets CLEAN, which a refused start must leave set")
    quiesce_grant(s)
    s.op("q_release")
    s.check_status()

    held = take_entries(s, False)
    s.note("a read burst of page 13 accepted while no read entry is free")
    s.read_lines(page_line(13, 10), 2, user=5, ident=20)
    s.op("idle", 500)
    s.op("unaccepted", 0)
    refused_start(s, 13, 0, 6, "no pages")
    refused_start(s, 12, 21, 6, "region past the window")
    s.note("the held burst is served as if no start had been written")
    s.sync()
    release_entries(s, *held)
    s.check_registers()

    s.note("a refused start, then at once a start over page 13 that is accepted")
    held = take_entries(s, True)
    held_bursts(s, 13, refused=True)
    s.apb_write(REG_INIT_PAGE, 13)
    s.apb_write(REG_INIT_PAGES, 0)
    s.apb_write(REG_INIT_CMD, 6 << 8 | 1)
    s.poll(REG_INIT_CMD, INIT_BUSY | INIT_REFUSED, INIT_REFUSED, 200)
    s.model.int_status |= INT_INIT_DONE
    accepted_start(s, 13, 15, held)

    s.note("a refused start over page 14 and more, then a start over page 14 that is accepted")
    held = take_entries(s, True)
    held_bursts(s, 14, refused=True)
    refused_start(s, 14, 19, 6, "region past the window")
    accepted_start(s, 14, 15, held)

    s.note("refused starts with nothing held, then a burst held at the next start, which is accepted")
    refused_start(s, 16, 0, 6, "no pages")
    refused_start(s, 16, 1, 9, "slot 9 not loaded")
    held = take_entries(s, True)
    held_bursts(s, 16, refused=True)
    accepted_start(s, 16, 15, held)

    s.note("a start over page 17, refused for its slot while a burst of page 17 waits")
    held = take_entries(s, True)
    held_bursts(s, 17)
    refused_start(s, 17, 1, 9, "slot 9 not loaded")
    s.note("the next start, over page 18, is accepted while the burst still waits")
    accepted_start(s, 18, 17, held)

    s.note("a start over page 19, refused for its slot while a burst of page 19 waits")
    held = take_entries(s, True)
    held_bursts(s, 19)
    refused_start(s, 19, 1, 9, "slot 9 not loaded")
    s.sync()
    release_entries(s, *held)
    s.check_registers()

    s.note("starts whose end page wraps a narrow adder, then a start over page 15 that is accepted")
    held = take_entries(s, True)
    held_bursts(s, 15, refused=True)
    refused_start(s, 0x3F_FFF0, 0x40_0011, 6, "the end page passes 2^23")
    refused_start(s, 0x20, 0x7F_FFF0, 6, "the end page passes 2^23")
    refused_start(s, 0x3F_FFF0, 0x11, 6, "the end page passes 2^22")
    accepted_start(s, 15, 17, held)

    s.note("a quiesce request denied while page 19 is initialized")
    start_region(s, 19, 1, 6)
    s.op("q_request", 0)
    held = take_entries(s, True, delay=8000)
    held_bursts(s, 17, refused=True)
    finish_region(s, 19, 1, 6)
    refused_start(s, 17, 1, 6, "the denied quiesce request is still pending")
    s.op("q_release")
    s.note("the next start, over page 17, is accepted while the burst still waits")
    accepted_start(s, 17, 21, held)

    # Hold the entries with held W data instead of slow lines
    s.note("every write entry waits for held data, so two writes and a read of page 23 wait in the front end")
    s.op("w_hold", 100000)
    for n in range(16):
        s.write_lines(page_line(24 + n % 4, n), 1, user=5, ident=n % 4)
    # Refuse the page 23 writes, which have not sent their increments when the command starts
    status = s.model.int_status
    s.model.init_running = (23, 24)
    s.write_lines(page_line(23, 7), 1, user=5, ident=8)
    s.model.init_running = None
    s.read_lines(page_line(23, 7), 1, user=5, ident=9, ordered=True)
    s.model.init_running = (23, 24)
    s.write_lines(page_line(23, 14), 1, user=5, ident=8)
    s.model.init_running = None
    s.model.int_status = status
    s.op("accepted")
    refused_start(s, 23, 0, 6, "no pages")
    start_region(s, 23, 1, 6)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("requests to page 23 accepted while INIT_BUSY is set are refused, page 21 is served")
    s.read_lines(page_line(23, 11), 1, user=5, ident=22)

    # Use the old key, so that the write is refused whether it is accepted before or after the end
    s.write_lines(page_line(23, 40), 1, user=5, ident=23)
    s.read_lines(page_line(21, 20), 1, user=5, ident=24)
    s.write_lines(page_line(21, 5), 1, user=5, ident=25)
    s.note("the read between the refused writes is served first, and the command ends while the data is held")
    s.op("wait_ids", id_mask(9), 0)
    finish_region(s, 23, 1, 6)
    s.op("w_unsent", 16)
    s.op("w_release")
    s.sync()
    s.check_registers()
    s.check_interrupts(0x1F)

    s.note("pages 13 to 19 and 23 read as zeros under key ID 6, page 21 keeps its data")
    for page in (13, 14, 15, 16, 17, 18, 19, 23):
        for line in (7, 10, 11, 14, 20, 21, 30, 40):
            s.read_lines(page_line(page, line), 1, user=6)
    for line in (5, 10, 20, 21, 30):
        s.read_lines(page_line(21, line), 1, user=5)
    s.sync()
    s.check_error_log()
    s.expect_window()
    s.expect_metadata()
    s.save()


def same_id_train(s, fast_page, ident, write_ident, other):
    """Same-ID reads and writes of a ready page, a refused line and a passthrough line, which
    must come back after the waiting request of their ID, then reads of another ID."""
    for line in range(4):
        s.read_lines(page_line(fast_page, line), 1, user=5, ident=ident)
    s.read_lines(page_line(fast_page, 4), 1, user=9, ident=ident)
    s.read_lines(PASS_BASE + other * PAGE, 1, ident=ident)
    s.read_lines(page_line(fast_page, 5), 1, user=5, ident=ident)
    if write_ident is not None:
        s.write_lines(page_line(fast_page, 40 + other), 1, user=5, ident=write_ident)
        s.write_lines(page_line(fast_page, 50), 1, user=9, ident=write_ident)
        s.write_lines(PASS_BASE + other * PAGE + LINE, 1, ident=write_ident)
        s.write_lines(page_line(fast_page, 51), 1, user=9, ident=write_ident)
    for line in range(8, 16):
        s.read_lines(page_line(fast_page, line), 1, user=5, ident=ident + 1)


def scenario_id_order_across_pages():
    s = Scenario("id_order_across_pages", 1097)
    m = s.model
    s.stress()
    s.op("watchdog", 60000)
    s.bring_up(16, [5], 5)
    slow_page, fast_page, cold_page = 6, 2, 9
    s.note("distinct data in pages 2 and 6, then line 0 of page 6 to minor 127")
    for line in range(16):
        s.write_lines(page_line(fast_page, line), 1, user=5)
    for line in range(1, 64, 3):
        s.write_lines(page_line(slow_page, line), 1, user=5)
    preload_minor(s, [page_line(slow_page)], 127)
    for line in range(16):
        s.read_lines(page_line(fast_page, line), 1, user=5)
    s.sync()

    s.note("a read and a write of page 6 wait for its re-encryption, same-ID work on page 2 follows")
    for line in range(32, 64):
        s.op("dram_delay", page_line(slow_page, line), 150)
    s.op("overtake_begin")
    s.write_lines(page_line(slow_page), 1, user=5, ident=1)
    s.read_lines(page_line(slow_page, 4), 1, user=5, ident=3, ordered=True)
    s.write_lines(page_line(slow_page, 7), 1, user=5, ident=7)
    same_id_train(s, fast_page, 3, 7, 1)
    s.sync()
    s.op("overtake_show", 3, 4)
    wait_reencryption(s)
    for line in range(32, 64):
        s.op("dram_delay", page_line(slow_page, line), 0)

    s.note("a read of page 6 waits for the held data of a write to its line")
    s.op("overtake_begin")
    s.op("w_hold", 2500)
    s.write_lines(page_line(slow_page, 13), 1, user=5, ident=1)
    s.read_lines(page_line(slow_page, 13), 1, user=5, ident=3, ordered=True)
    same_id_train(s, fast_page, 3, None, 2)
    s.sync()
    s.op("overtake_show", 3, 4)

    s.note("a read and a write of page 9 wait for a slow counter fetch")
    s.op("dram_delay", m.ctr_addr(cold_page >> 1), 1500)
    s.op("overtake_begin")
    s.read_lines(page_line(cold_page, 3), 1, user=5, ident=3)
    s.write_lines(page_line(cold_page, 4), 1, user=5, ident=7)
    same_id_train(s, fast_page, 3, 7, 3)
    s.sync()
    s.op("overtake_show", 3, 4)
    s.op("dram_delay", m.ctr_addr(cold_page >> 1), 0)

    s.note("a write of page 6 waits for a slow DRAM write, same-ID writes of page 2 follow")
    s.op("dram_write_delay", page_line(slow_page, 30), 1500)
    s.op("overtake_begin")
    s.write_lines(page_line(slow_page, 30), 1, user=5, ident=7)
    s.write_lines(page_line(fast_page, 60), 1, user=5, ident=7)
    s.write_lines(page_line(fast_page, 61), 1, user=9, ident=7)
    s.write_lines(PASS_BASE + 4 * PAGE, 1, ident=7)
    s.write_lines(page_line(fast_page, 62), 1, user=9, ident=7)
    for line in range(16, 24):
        s.write_lines(page_line(fast_page, line), 1, user=5, ident=8)
    s.sync()
    s.op("overtake_show", 7, 8)
    s.op("dram_write_delay", page_line(slow_page, 30), 0)

    s.note("every line reads back")
    for page in (slow_page, fast_page, cold_page):
        for line in range(64):
            s.read_lines(page_line(page, line), 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    s.expect_window()
    s.save()


def id_mask(*idents):
    mask = 0
    for ident in idents:
        mask |= 1 << ident
    return mask


def other_page_reads(s, pages, lines, first_ident):
    """Single-line reads of other pages, a passthrough read and a refused read."""
    idents = []
    for n, page in enumerate(pages):
        for line in lines:
            s.read_lines(page_line(page, line), 1, user=5, ident=first_ident + n)
        idents.append(first_ident + n)
    s.read_lines(PASS_BASE + (first_ident % 8) * PAGE, 2, ident=first_ident + len(pages))
    s.read_lines(page_line(pages[0], 1), 1, user=9, ident=first_ident + len(pages) + 1)
    return idents + [first_ident + len(pages), first_ident + len(pages) + 1]


def scenario_other_page_overtakes():
    s = Scenario("other_page_overtakes", 1098)
    s.stress()
    s.op("watchdog", 40000)
    s.bring_up(32, [5], 5)
    held, held_two = 6, 7
    other, slow_write, partial = 2, 3, 4
    third, fourth = 13, 14
    s.note("data in pages 2 to 7 and 10 to 14, then line 0 of pages 2, 6, 7, 13 and 14 to minor 127")
    for page in (other, slow_write, partial, held, held_two, 10, 11, 12, third, fourth):
        for line in range(1, 64, 5):
            s.write_lines(page_line(page, line), 1, user=5)
    preload_minor(s, [page_line(page) for page in (other, held, held_two, third, fourth)], 127)

    s.note("older writes of other pages: an overflow of page 2, a write behind it, a slow partial "
           "write and a slow write, all with their data sent")
    for line in range(1, 64):
        s.op("dram_delay", page_line(other, line), 100)
    s.op("dram_delay", page_line(partial, 7), 1200)
    s.op("dram_write_delay", page_line(slow_write, 3), 1500)
    s.write_lines(page_line(other), 1, user=5, ident=10)
    s.write_lines(page_line(other, 5), 1, user=5, ident=11, ordered=True)
    s.write(page_line(partial, 7), [s.rng.randbytes(32), s.rng.randbytes(32)],
            [0x0F0F_F00F, 0xFFFF_0000], user=5, ident=12)
    s.write_lines(page_line(slow_write, 3), 1, user=5, ident=13)
    s.op("accepted")
    s.op("w_sent")

    s.note("writes to pages 6 and 7 accepted with their data held")
    s.op("w_hold", 300000)
    s.write_lines(page_line(held, 9), 1, user=5, ident=1)
    s.write_lines(page_line(held_two, 4), 1, user=5, ident=2)
    s.op("accepted")
    s.note("later reads of pages 2, 3, 4, 10 and 11 complete while the data is held")
    readers = [20, 21, 22]
    s.read_lines(page_line(other, 5), 1, user=5, ident=20, ordered=True)
    s.read_lines(page_line(slow_write, 3), 1, user=5, ident=21, ordered=True)
    s.read_lines(page_line(partial, 7), 1, user=5, ident=22, ordered=True)
    for line in range(16, 24):
        s.read_lines(page_line(other, line), 1, user=5, ident=20)
    readers += other_page_reads(s, [10, 11, slow_write], [1, 6, 11], 24)
    s.read_lines(page_line(12, 6), 1, user=5, ident=1)
    s.op("wait_ids", id_mask(1, *readers), id_mask(10, 11, 12, 13))
    s.op("w_release")
    s.sync()
    wait_reencryption(s)
    for line in range(1, 64):
        s.op("dram_delay", page_line(other, line), 0)
    s.op("dram_delay", page_line(partial, 7), 0)
    s.op("dram_write_delay", page_line(slow_write, 3), 0)
    s.check_status()

    s.note("page 6 overflows behind a held write to it, a slow write to page 3 was sent before")
    s.op("dram_write_delay", page_line(slow_write, 11), 2000)
    s.write_lines(page_line(slow_write, 11), 1, user=5, ident=12)
    s.write_lines(page_line(10, 21), 1, user=5, ident=13)
    s.op("accepted")
    s.op("w_sent")
    s.op("w_hold", 300000)
    s.write_lines(page_line(held, 9), 1, user=5, ident=1)
    s.write_lines(page_line(held_two, 14), 1, user=5, ident=2)
    s.op("accepted")
    s.write_lines(page_line(held), 1, user=5, ident=3, ordered=True)
    s.read_lines(page_line(held, 21), 1, user=5, ident=4, ordered=True)
    s.op("idle", 500)
    s.read_lines(page_line(held, 26), 1, user=5, ident=4)
    s.note("later reads of other pages complete while page 6 waits for the held data")
    readers = [20, 21]
    s.read_lines(page_line(slow_write, 11), 1, user=5, ident=20, ordered=True)
    s.read_lines(page_line(10, 21), 1, user=5, ident=21, ordered=True)
    readers += other_page_reads(s, [other, partial, 11, 12], [1, 7, 16], 22)
    s.read_lines(page_line(12, 11), 1, user=5, ident=1)
    s.op("wait_ids", id_mask(1, *readers), id_mask(12, 13))
    s.op("w_release")
    s.sync()
    wait_reencryption(s)
    s.op("dram_write_delay", page_line(slow_write, 11), 0)
    s.check_status()

    s.note("page 7 overflows behind a held write to it, then pages 13 and 14 overflow too")
    s.op("w_hold", 300000)
    s.write_lines(page_line(held_two, 20), 1, user=5, ident=1)
    s.op("accepted")
    s.write_lines(page_line(held_two), 1, user=5, ident=3, ordered=True)
    s.write_lines(page_line(third), 1, user=5, ident=5, ordered=True)
    s.write_lines(page_line(fourth), 1, user=5, ident=6, ordered=True)
    s.note("later reads of other pages complete while three re-encryptions wait")
    readers = other_page_reads(s, [other, slow_write, partial, 10, 11, 12], [2, 9, 31], 20)
    s.op("wait_ids", id_mask(*readers), 0)
    s.op("w_release")
    s.sync()
    wait_reencryption(s)
    s.check_status()

    s.note("every line of the pages reads back")
    for page in (other, slow_write, partial, held, held_two, 10, 11, 12, third, fourth):
        for line in range(64):
            s.read_lines(page_line(page, line), 1, user=5)
    s.sync()
    s.check_error_log()
    s.check_interrupts(0x1F)
    for page in (other, held, held_two, third, fourth):
        for line in range(64):
            s.expect_line(page_line(page, line))
    s.expect_window()
    s.save()


# Background work and the lock at the ports
def entries_full(s, side_page, lines):
    """Write each line of the page twice, one line at a time, so that every line holds an
    extension entry of its counter line."""
    for line in lines:
        s.write_lines(page_line(side_page, line), 1, user=5)
        s.write_lines(page_line(side_page, line), 1, user=5)
        s.sync()


def scenario_init_drop_overflow():
    s = Scenario("init_drop_overflow", 1120)
    s.model = RegionEngine()
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(4, [5], 5)
    region, first, count = 1, 2, 2
    overflow_line, reread = 5, 40

    s.note("data in lines 40 to 47 of page 1, and every extension entry of its counter line taken by page 0")
    s.write_lines(page_line(region, reread), 8, user=5)
    s.sync()
    entries_full(s, 0, range(EXT_ENTRIES))

    # Sweep the overflow of page 1 across the drop of pages 2 and 3, which visits one counter
    # cache set a cycle after the start
    for offset in (12, 16, 20, 24, 28, 30, 32, 34, 36, 40, 44, 52, 60):
        s.note("page 2 overflows and its re-encryption ends, which frees its busy record")
        entries_full(s, 3, range(EXT_ENTRIES))
        s.write_lines(page_line(first, 20), 1, user=5)
        s.sync()
        s.write_lines(page_line(first, 20), 1, user=5)
        s.sync()
        wait_reencryption(s)
        s.write_lines(page_line(region, overflow_line), 1, user=5)
        s.sync()
        s.clear_interrupts()

        s.note("pages 2 and 3 initialized, the write that overflows page 1 accepted %d cycles after "
               "INIT_BUSY rises" % offset)
        m.init_page, m.init_pages, m.init_key = first, count, 5
        m.init_done, m.init_refused = True, False
        s.apb_write(REG_INIT_PAGE, first)
        s.apb_write(REG_INIT_PAGES, count)
        plan = [(2, False, 1), (17, False, 2), (offset, True, 3), (offset + 3, False, 4),
                (offset + 15, False, 5), (offset + 31, False, 6)]
        for at, write, ident in sorted(plan):
            s.op("race", at + RACE_BIAS)
            if write:
                s.write_lines(page_line(region, overflow_line), 1, user=5, ident=ident)
            else:
                s.read_lines(page_line(region, reread), 8, user=5, ident=ident)
        m.init_running = (first, first + count)
        s.op("init_start_timed", 5 << 8 | 1)
        s.sync()
        finish_region(s, first, count, 5)
        wait_reencryption(s)
        s.check_status()
        s.check_error_log()
        s.check_interrupts(0x1F)
        s.clear_interrupts()

        s.note("page 1 reads back under its new major")
        for line in (0, overflow_line, 33, reread, reread + 7, 63):
            s.read_lines(page_line(region, line), 1, user=5)
        s.sync()
    s.note("every overflow of the test had the entries-full cause")
    for index in (STAT_FIRST_COUNTER, STAT_FIRST_COUNTER + 1):
        s.apb_read(REG_STAT_BASE + 4 * index, s.expected_stat(index, {}))
    s.expect_window(sample=None)
    s.save()


def scenario_init_start_front_read():
    s = Scenario("init_start_front_read", 1121)
    s.model = RegionEngine()
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    pages = 16
    s.bring_up(pages, [5], 5)
    read_pages, front_read, write_page, front_write = (1, 3, 5, 7), page_line(9, 10), 11, page_line(13, 3)

    s.note("data in the lines read later, then a quiesce empties the caches")
    for page in read_pages:
        s.write_lines(page_line(page), 8, user=5)
    s.write_lines(front_read, 1, user=5)
    s.write_lines(front_write, 1, user=5)
    s.sync()
    quiesce_grant(s)
    s.op("q_release")

    s.note("metadata reads slow, and the DRAM answers of page 11 writes slower still")
    slow = {m.ctr_addr(page >> 1) for page in read_pages + (9, write_page, 13)}
    slow |= {m.node_addr(level, 0) for level in range(1, DRAM_LEVELS + 1)}
    for page in read_pages:
        slow.add(m.mac_line_addr(m.window_line(page_line(page))))
    slow.add(m.mac_line_addr(m.window_line(front_read)))
    slow.add(m.mac_line_addr(m.window_line(front_write)))
    for addr in sorted(slow):
        s.op("dram_delay", addr, 200)
    slow_writes = [page_line(write_page, line) for line in range(16)]
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 400)
    s.apb_write(REG_INIT_PAGE, 0)
    s.apb_write(REG_INIT_PAGES, pages)

    # Let the front end give every line of these bursts its entry and take the write data
    s.note("16 writes take every write entry and four 8-line reads every read entry on cold walks")
    for n, addr in enumerate(slow_writes):
        s.write_lines(addr, 1, user=5, ident=8 + n % 4)
    for n, page in enumerate(read_pages):
        s.read_lines(page_line(page), 8, user=5, ident=n)
    s.op("accepted")
    s.op("w_sent")
    s.op("idle", 20)
    s.note("one more read and one more write accepted at the port, which wait in the front end")
    s.read_lines(front_read, 1, user=5, ident=20)
    m.init_running = (0, pages)
    s.write_lines(front_write, 1, user=5, ident=21)
    m.init_running = None
    s.op("accepted")
    s.op("idle", 20)

    s.note("whole-window initialization: the waiting read is served ahead of it, the waiting write refused")
    start_region(s, 0, pages, 5)
    for addr in sorted(slow):
        s.op("dram_delay", addr, 0)
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 0)
    s.sync()
    finish_region(s, 0, pages, 5)
    s.apb_read(REG_STAT_REFUSED, 1)
    s.check_registers()
    s.check_interrupts(0x1F)
    s.clear_interrupts()

    s.note("every line reads zeros after the command")
    for addr in (page_line(1), page_line(7, 7), front_read, front_write, slow_writes[0]):
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.expect_window(sample=None)
    s.expect_metadata()
    s.save()


def scenario_lock_ctr_in_flight():
    s = Scenario("lock_ctr_in_flight", 1122)
    s.model = BurstLockEngine()
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(16, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INTEGRITY)
    m.int_enable = INT_INTEGRITY
    target = page_line(6, 12)
    counter = m.ctr_addr(6 >> 1)
    others = [page for page in range(16) if page >> 1 != 6 >> 1]

    s.note("data in every page, then a quiesce leaves counter line 3 in DRAM")
    for page in range(16):
        s.write_lines(page_line(page, 12), 2, user=5)
    s.sync()
    quiesce_grant(s)
    s.op("q_release")
    s.op("dram_snap", "old", counter)
    old = m.dram_line(counter)

    s.note("a write moves counter line 3 on, and the older copy is put back while the engine is quiesced")
    s.write_lines(target, 1, user=5)
    s.sync()
    s.op("q_request", 1)
    m.quiesce()
    s.op("dram_restore", "old", counter)
    m.dram_put(counter, old)
    m.stale_pages[6] = m.stale_pages[7] = (1, counter)
    s.op("q_release")

    s.note("counter lines of the other pages slow, so that their fetches are in flight at the lock")
    for page in others:
        s.op("dram_delay", m.ctr_addr(page >> 1), 400)
    s.note("a read of page 6 with full and partial writes and reads of the other pages")
    s.op("lock_write_watch", WIN_BASE, WIN_BASE + 16 * PAGE)
    s.read_lines(target, 1, user=5, ident=1)
    s.op("lock_race", 1)
    m.accepted_lock = False
    for n in range(20):
        page = others[n % len(others)]
        if n % 3 == 2:
            s.write(page_line(page, 12) + 32, [s.rng.randbytes(32)], [0xF0F0_0FF0], user=5, ident=8 + n % 4)
        else:
            s.write_lines(page_line(page, 20 + n), 1, user=5, ident=8 + n % 4)
        if n % 4 == 0:
            s.read_lines(page_line(page, 13), 1, user=5, ident=2 + n % 3)
    m.accepted_lock = None
    s.op("lock_race", 0)

    s.note("passthrough writes and reads take the entries that the lock frees")
    for n in range(48):
        s.write_lines(PASS_BASE + n * LINE, 1, ident=16 + n % 8)
        if n % 2:
            s.read_lines(PASS_BASE + 0x8000 + n * LINE, 1, ident=24 + n % 8)
    s.op("lock_race_report")
    s.sync()
    s.op("lock_write_check")
    for page in others:
        s.op("dram_delay", m.ctr_addr(page >> 1), 0)
    s.op("dram_quiet", 200)

    s.note("locked with TREE_MAC at level 1 on counter line 3, passthrough served")
    s.apb_read(REG_STATUS, s.status(), 0xFFFF_FFFF & ~(ST_CLEAN | ST_REENC_BUSY))
    s.check_error_log()
    s.check_interrupts(INT_INTEGRITY | INT_DN_FATAL)
    s.read_lines(PASS_BASE, 4)
    s.read_lines(target, 1, user=5)
    s.sync()
    for n in range(48):
        s.expect_line(PASS_BASE + n * LINE)
    s.save()


def scenario_qactive_owed_work():
    s = Scenario("qactive_owed_work", 1123)
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(160, [5], 5)
    first, second = page_line(2, 7), page_line(4, 9)

    s.note("data in pages 2 and 4, then line 7 of page 2 and line 9 of page 4 to minor 127")
    for page in (2, 4):
        s.write_lines(page_line(page, 32), 8, user=5)
    preload_minor(s, [first, second], 127)
    s.note("both lines written once more, so both pages overflow, then no input")
    s.write_lines(first, 1, user=5, ident=1)
    s.write_lines(second, 1, user=5, ident=2)
    s.sync()
    s.op("idle", 6000)
    s.note("both re-encryptions must have ended with no input")
    s.op("qactive", 0)
    s.apb_read(REG_STATUS, s.status(), 0xFFFF_FFFF)
    s.check_error_log()
    for page in (2, 4):
        for line in range(64):
            s.expect_line(page_line(page, line))

    # Window lines 64p + 32 of pages p = 3 mod 4 share MAC cache set 28
    s.note("caches emptied, then line 32 of eight pages fills MAC cache set 28 with dirty lines")
    quiesce_grant(s)
    s.op("q_release")
    set_pages = [3 + 4 * k for k in range(36)]
    for page in set_pages[:8]:
        s.write_lines(page_line(page, 32), 1, user=5)
        s.sync()
    for n, page in enumerate(set_pages[8:]):
        victim = m.mac_line_addr(m.window_line(page_line(set_pages[n], 32)))
        s.note("a write of page %d evicts the MAC line of page %d, whose write-back fails once, then no input"
               % (page, set_pages[n]))
        s.dram_timing(40, 4 + 5 * n % 37)
        s.op("dram_error", 1, victim, SLVERR, 1)
        s.write_lines(page_line(page, 32), 1, user=5)
        s.sync()
        s.op("idle", 400)
    s.quiet_timing()
    s.apb_read(REG_STAT_BASE + 4 * 12, len(set_pages) - 8)

    s.note("a quiesce writes every MAC line back, the retried ones with their tags")
    quiesce_grant(s)
    s.op("q_release")
    s.check_status()
    s.check_error_log()
    for page in set_pages:
        s.expect_line(m.mac_line_addr(m.window_line(page_line(page, 32))))
    s.save()


# Write data held by the master
def held_w_setup(name, seed, pages=32, watchdog=60000):
    s = Scenario(name, seed)
    s.stress()
    s.op("watchdog", watchdog)
    s.bring_up(pages, [5, 6], 5)
    return s


def hold_w(s, ident, addr, note):
    """Stop the W channel, then queue a write whose data stays held until w_release."""
    s.note(note)
    s.op("w_sent")
    s.op("w_hold", 20000)
    s.write_lines(addr, 1, user=5, ident=ident)
    s.op("accepted")

    # Every earlier burst is accepted now, so later ones need no sync to follow it
    s.read_set.clear()
    s.write_set.clear()
    s.write_set.add(addr)


def release_w(s, held, read_idents, write_idents=()):
    """Wait for the given IDs with the data still held, then release it."""
    s.op("wait_ids", id_mask(*read_idents), id_mask(*write_idents))
    s.op("w_unsent", held)
    s.note("the held data is sent now")
    s.op("w_release")
    s.sync()


def write_pages(s, pages, stride, clear_refused=True):
    """Write every stride-th line of each page under key ID 5, and clear the
    count of refused requests unless told not to."""
    numbers = sorted(pages)
    s.note("data in pages %s and %d" % (", ".join(str(n) for n in numbers[:-1]), numbers[-1]))
    for number in pages:
        for line in range(0, 64, stride):
            s.write_lines(page_line(number, line), 1, user=5)
    s.sync()
    if clear_refused:
        s.apb_write(REG_STAT_REFUSED, 0)


def read_back(s, pages):
    s.note("every line of pages %s reads back" % ", ".join(str(page) for page in pages))
    for page in pages:
        for line in range(64):
            s.read_lines(page_line(page, line), 1, user=5, ident=line % 8)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.check_interrupts(0x1F)
    for page in pages:
        for line in range(64):
            s.expect_line(page_line(page, line))


def read_back_lines(s, pages, expect=()):
    """Read every line of each (page, key ID) pair, with eight IDs to a page,
    then check the status, the error log, the window, every line of the pages
    in expect and the metadata, and save the scenario."""
    for line in range(64):
        for index, (page, user) in enumerate(pages):
            s.read_lines(page_line(page, line), 1, user=user, ident=8 * index + line % 8)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.expect_window()
    for page in expect:
        for line in range(64):
            s.expect_line(page_line(page, line))
    s.expect_metadata()
    s.save()


def overflow_sequence(name, seed, read_first):
    """AW A to line 0 at minor 10 with its data held, AW B overflowing line 5 of the page, and a
    read of line 0 behind A, before or after B."""
    s = held_w_setup(name, seed)
    page, other = 6, 2
    s.note("data in pages 2 and 6, line 0 of page 6 to minor 10 and line 5 to minor 127")
    for line in range(1, 64, 4):
        s.write_lines(page_line(page, line), 1, user=5)
        s.write_lines(page_line(other, line), 1, user=5)
    preload_minor(s, [page_line(page, 0), page_line(page, 5)], 10)
    preload_minor(s, [page_line(page, 5)], 127)

    hold_w(s, 1, page_line(page), "ID 1 writes line 0 of page 6 and holds its data")
    if read_first:
        s.read_lines(page_line(page), 1, user=5, ident=3, ordered=True)
    s.write_lines(page_line(page, 5), 1, user=5, ident=2, ordered=True)
    if not read_first:
        s.read_lines(page_line(page), 1, user=5, ident=3, ordered=True)
    s.note("reads of other lines of page 6 and of page 2 must not wait for the held data")
    for line in range(8, 64, 8):
        s.read_lines(page_line(page, line), 1, user=5, ident=4)
        s.read_lines(page_line(other, line + 1), 1, user=5, ident=5)
    s.op("idle", 2000)
    release_w(s, 2, [4, 5])
    wait_reencryption(s)
    read_back(s, [page, other])
    s.save()


def scenario_held_w_line_chain():
    s = held_w_setup("held_w_line_chain", 1101)
    page = 6
    others = (2, 3, 4, 9, 10, 11)
    s.note("data in pages 2, 3, 4, 6, 9, 10 and 11, line 20 of page 6 to minor 126")
    for number in (page,) + others:
        for line in range(1, 64, 6):
            s.write_lines(page_line(number, line), 1, user=5)
    preload_minor(s, [page_line(page, 20)], 126)

    s.note("a read behind a write whose data is held, then reads of six other pages")
    hold_w(s, 0, page_line(page, 8), "ID 0 writes line 8 of page 6 and holds its data")
    s.read_lines(page_line(page, 8), 1, user=5, ident=1, ordered=True)
    for n, number in enumerate(others):
        for line in (1, 7, 13, 19):
            s.read_lines(page_line(number, line), 1, user=5, ident=2 + n)
    for line in (2, 14, 26):
        s.read_lines(page_line(page, line), 1, user=5, ident=8)
    s.op("idle", 1000)
    release_w(s, 1, [8] + list(range(2, 8)))

    # Run the chain at a low minor on line 12, then at minor 126 on line 20 so that the second
    # write overflows the page
    for line, other_line, note in (
            (12, 25, "write, read, write on one line, all with the data held, then a read behind them"),
            (20, 31, "the same on line 20 at minor 126, so that the second write overflows the page")):
        s.note(note)
        hold_w(s, 0, page_line(page, line), f"ID 0 writes line {line} of page 6 and holds its data")
        s.read_lines(page_line(page, line), 1, user=5, ident=1, ordered=True)
        s.write_lines(page_line(page, line), 1, user=5, ident=9, ordered=True)
        s.read_lines(page_line(page, line), 1, user=5, ident=10, ordered=True)
        for n, number in enumerate(others):
            s.read_lines(page_line(number, other_line), 1, user=5, ident=2 + n)
        s.op("idle", 1000)
        release_w(s, 2, range(2, 8))
    wait_reencryption(s)
    read_back(s, (page,) + others)
    s.save()


def scenario_held_w_young_read_copy():
    s = held_w_setup("held_w_young_read_copy", 1102)
    page, other = 6, 2
    s.note("data in pages 2 and 6, then line 5 of page 6 to minor 127")
    for line in range(1, 64, 2):
        s.write_lines(page_line(page, line), 1, user=5)
    for line in range(0, 64, 8):
        s.write_lines(page_line(other, line), 1, user=5)
    preload_minor(s, [page_line(page, 5)], 127)

    s.note("slow DRAM reads of lines 3 and 10 to 20 of page 6")
    s.op("dram_delay", page_line(page, 3), 2500)
    for line in range(10, 21):
        s.op("dram_delay", page_line(page, line), 800 + 100 * (line - 10))
    hold_w(s, 1, page_line(page, 5), "ID 1 overflows line 5 of page 6 and holds its data")
    s.note("later reads of page 6 pass the held write and take their counters")
    s.read_lines(page_line(page, 3), 1, user=5, ident=2)
    for line in range(10, 21):
        s.read_lines(page_line(page, line), 1, user=5, ident=3 + line % 4)
    for line in range(0, 64, 8):
        s.read_lines(page_line(other, line), 1, user=5, ident=7)
    s.op("idle", 400)
    s.op("w_unsent", 1)
    s.note("the data is sent while the reads still wait for DRAM, and the page overflows")
    s.op("w_release")
    s.sync()
    wait_reencryption(s)
    s.op("dram_delay", page_line(page, 3), 0)
    for line in range(10, 21):
        s.op("dram_delay", page_line(page, line), 0)
    read_back(s, [page, other])
    s.save()


def scenario_held_w_init_refuse():
    s = Scenario("held_w_init_refuse", 1103)
    s.model = RegionEngine()
    s.stress()
    s.op("watchdog", 60000)
    s.bring_up(32, [5, 6], 5)
    m = s.model
    region, other = 13, 12
    write_pages(s, (region, other), 3, clear_refused=False)

    s.note("slow DRAM writes in page 13, so that the command runs long")
    for line in range(64):
        s.op("dram_write_delay", page_line(region, line), 400)
    s.op("w_sent")
    s.op("w_hold", 20000)
    s.note("ID 1 writes line 39 of page 13 and holds its data, and a read of the line follows")
    addr = page_line(region, 39)
    beats = [s.rng.randbytes(32), s.rng.randbytes(32)]
    s.op("wr", 1, addr, 1, 5, INCR, 5, 0, SLVERR,
         "%064x" % int.from_bytes(beats[0], "little"), "ffffffff",
         "%064x" % int.from_bytes(beats[1], "little"), "ffffffff")
    m.int_status |= INT_REFUSED
    s.op("accepted")
    s.read_lines(addr, 1, user=5, ident=3, ordered=True)
    s.op("accepted")
    s.op("dram_watch", 0, page_line(region), page_line(region + 1))
    start_region(s, region, 1, 6)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.note("the command must not wait for the held data, and page 12 is served meanwhile")
    for line in range(0, 64, 3):
        s.read_lines(page_line(other, line), 1, user=5, ident=2)
    s.note("the read behind the refused write returns the old data ahead of the command")
    s.op("wait_ids", id_mask(2, 3), 0)
    s.op("idle", 500)
    s.note("the command writes lines of the region while the data is held")
    s.op("dram_watch_least", 0, 0, 1)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.op("w_unsent", 1)
    s.note("the data arrives while the command runs, and the write is refused")
    s.op("w_release")
    s.op("wait_ids", 0, id_mask(1))
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    finish_region(s, region, 1, 6)
    for line in range(64):
        s.op("dram_write_delay", page_line(region, line), 0)
    s.check_registers()
    s.check_interrupts(0x1F)

    s.note("every line of page 13 reads as zeros under key ID 6, page 12 keeps its data")
    read_back_lines(s, [(region, 6), (other, 5)])


def scenario_held_w_long_hold():
    s = held_w_setup("held_w_long_hold", 1104, watchdog=80000)
    first, page = 5, 6
    overflowing = (page, 7, 8, 9)
    more = (10, 11, 12, 13, 14, 15)
    every = (first,) + overflowing + more
    s.note("data in pages 5 to 15, then line 0 of pages 5 to 9 to minor 127")
    for number in every:
        for line in range(1, 64, 5):
            s.write_lines(page_line(number, line), 1, user=5)
    preload_minor(s, [page_line(number) for number in (first,) + overflowing], 127)

    s.note("page 5 overflows first with slow lines, so that the overflows of pages 6 to 9 wait")
    for line in range(1, 64):
        s.op("dram_delay", page_line(first, line), 150)
    for line in range(1, 64):
        s.op("dram_delay", page_line(page, line), 40)
    s.write_lines(page_line(first), 1, user=5, ident=10, ordered=True)
    s.write_lines(page_line(page, 20), 1, user=5, ident=15, ordered=True)
    for n, number in enumerate(overflowing):
        s.write_lines(page_line(number), 1, user=5, ident=11 + n, ordered=True)
    s.write_lines(page_line(page, 21), 1, user=5, ident=15, ordered=True)
    for number in overflowing[1:]:
        s.write_lines(page_line(number, 30), 1, user=5, ident=15, ordered=True)
    for n, number in enumerate(more):
        s.write_lines(page_line(number, 2), 1, user=5, ident=16 + n % 3, ordered=True)
    s.op("accepted")

    hold_w(s, 1, page_line(page, 9), "ID 1 writes line 9 of page 6 and holds its data for 20000 cycles")
    s.read_lines(page_line(page, 9), 1, user=5, ident=2, ordered=True)
    s.note("reads of pages 6 to 15 while the pages overflow one after the other")
    readers = []
    for n, number in enumerate(overflowing + more):
        for line in (2, 11, 20, 21, 30, 33, 47):
            s.read_lines(page_line(number, line), 1, user=5, ident=20 + n)
        readers.append(20 + n)
    s.op("wait_ids", id_mask(*readers), id_mask(10, 11, 12, 13, 14, 15, 16, 17, 18))
    s.poll(REG_STATUS, ST_REENC_BUSY, 0, 4000)
    s.op("w_unsent", 1)
    s.note("every read and every older write is answered, and the held data goes when the hold ends")
    s.sync()
    for line in range(1, 64):
        s.op("dram_delay", page_line(first, line), 0)
        s.op("dram_delay", page_line(page, line), 0)
    wait_reencryption(s)
    read_back(s, every)
    s.expect_window()
    s.save()


def scenario_overflow_chain_write():
    s = held_w_setup("overflow_chain_write", 1108)
    pages = (5, 6, 7, 8, 9)
    s.note("data in pages 5 to 9, then line 0 of each to minor 127")
    for number in pages:
        for line in range(1, 64, 5):
            s.write_lines(page_line(number, line), 1, user=5)
    preload_minor(s, [page_line(number) for number in pages], 127)

    s.note("five overflows in a row, then writes to pages that wait for their re-encryption")
    for n, number in enumerate(pages):
        s.write_lines(page_line(number), 1, user=5, ident=10 + n, ordered=True)
    s.write_lines(page_line(6, 21), 1, user=5, ident=15, ordered=True)
    for number in pages[2:]:
        s.write_lines(page_line(number, 30), 1, user=5, ident=16, ordered=True)
    s.sync()
    wait_reencryption(s)
    read_back(s, pages)
    s.save()


# Initialization refusal race
RACE_BIAS = 16
RACE_HELD_LINE = 63
RACE_QUIET = 200


def race_finish(s, region, key_id):
    """The model's side of the end of a one-page command, as finish_region without the poll."""
    m = s.model
    m.init_running = None
    m.initialize(key_id, region, 1)
    for level in range(1, DRAM_LEVELS + 1):
        m.forget(m.node_addr(level, m.node_index(level, region)))


def race_round(s, region, offsets, read_lines=1, partial=False, idents=(None, None), parity=0):
    """A command over one page, with a write and a read planned at each offset from the fall of
    INIT_BUSY, refused before it and served from it on. The front end takes a two-line read in two
    cycles, so those go at every other offset, of the given parity."""
    m = s.model
    held = page_line(region, RACE_HELD_LINE)
    s.sync()
    s.op("dram_hold_b", held)
    start_region(s, region, 1, 5)
    done = False
    touched = []
    for n, offset in enumerate(sorted(offsets)):
        if offset >= 0 and not done:
            race_finish(s, region, 5)
            done = True
        read_addr = page_line(region, n * read_lines)
        write_addr = page_line(region, 32 + n)
        if read_lines == 1 or offset % 2 == parity:
            s.op("race", offset + RACE_BIAS)
            s.read_lines(read_addr, read_lines, user=5, ident=idents[0])
            touched += [read_addr + k * LINE for k in range(read_lines)]
        s.op("race", offset + RACE_BIAS)
        if partial:
            s.write(write_addr, [s.rng.randbytes(32), bytes(32)], [0xFFFF_FFFF, 0], user=5,
                    ident=idents[1])
        else:
            s.write_lines(write_addr, 1, user=5, ident=idents[1])
        touched.append(write_addr)
    if not done:
        race_finish(s, region, 5)
    s.op("init_race", held, RACE_QUIET)
    s.sync()
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_DONE, INIT_FIELDS)
    s.note("lines of the round read back")
    for addr in touched:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.check_interrupts(0x1F)
    s.clear_interrupts()


def race_start_round(s, region, offsets, read_parity=None):
    """A start timed so that a read of the region is accepted at each offset from the first cycle
    of INIT_BUSY, and a write at each offset from that cycle on, served ahead of the command before
    it and refused from it on. With a parity, reads take the offsets of that parity and writes the
    others, so that a channel whose ready drops after a request in the first cycle still has its
    next offset to take."""
    m = s.model
    s.sync()
    m.init_page, m.init_pages, m.init_key = region, 1, 5
    m.init_done, m.init_refused = True, False
    s.apb_write(REG_INIT_PAGE, region)
    s.apb_write(REG_INIT_PAGES, 1)
    touched = []
    for n, offset in enumerate(sorted(offsets)):
        if offset >= 0:
            m.init_running = (region, region + 1)
        if read_parity is None or offset % 2 == read_parity:
            s.op("race", offset + RACE_BIAS)
            s.read_lines(page_line(region, n), 1, user=5)
            touched.append(page_line(region, n))
        # Send writes from the rise on only, because a write accepted just before it is served
        # or refused by when its last W beat arrives, and either answer is correct
        if (read_parity is None or offset % 2 != read_parity) and offset >= 0:
            s.op("race", offset + RACE_BIAS)
            s.write_lines(page_line(region, 32 + n), 1, user=5)
            touched.append(page_line(region, 32 + n))
    m.init_running = (region, region + 1)
    s.op("init_start_race", 5 << 8 | 1)
    s.sync()
    s.poll(REG_STATUS, ST_INIT_BUSY, 0, 20_000 + 400)
    s.apb_read(REG_INIT_CMD, 5 << 8 | INIT_DONE, INIT_FIELDS)
    race_finish(s, region, 5)
    s.note("lines of the round read back")
    for addr in touched:
        s.read_lines(addr, 1, user=5)
    s.sync()
    s.check_interrupts(0x1F)
    s.clear_interrupts()


def scenario_init_busy_edge():
    s = Scenario("init_busy_edge", 1101)
    s.model = RegionEngine()
    m = s.model
    s.quiet_timing()

    # Keep the valids and the DRAM exact for the planned cycles, and vary RREADY and BREADY by seed
    s.pacing(0, 30, 0, 0)
    s.op("watchdog", 100000)
    s.bring_up(32, [5], 5)
    s.apb_write(REG_INT_ENABLE, INT_INIT_DONE)
    m.int_enable = INT_INIT_DONE
    region = 13
    s.note("data in pages 12 to 14")
    for page in (12, 13, 14):
        for line in range(0, 64, 8):
            s.write_lines(page_line(page, line), 1, user=5)
    s.sync()

    s.note("page 13 initialized again with its last write response held, to time the fall of INIT_BUSY")
    race_round(s, region, [])
    s.note("a read and a write in each of the last eight cycles of INIT_BUSY and the first after")
    race_round(s, region, range(-8, 1))
    s.note("two-line reads at even offsets and partial writes from ten cycles before the fall to two after")
    race_round(s, region, range(-10, 3), read_lines=2, partial=True)
    s.note("two-line reads at odd offsets and full writes from nine cycles before the fall to one after")
    race_round(s, region, range(-9, 2), read_lines=2, parity=1)
    s.note("the same cycles with every read on one ID and every write on another")
    race_round(s, region, range(-8, 1), idents=(7, 8))
    s.op("race_report")
    s.note("a read and a write in each of the four cycles before INIT_BUSY rises and the first four of it")
    race_start_round(s, region, range(-4, 4))
    s.note("the same with reads and writes on alternate cycles, both ways round")
    race_start_round(s, region, range(-4, 4), read_parity=0)
    race_start_round(s, region, range(-4, 4), read_parity=1)

    s.note("pages around the region are served")
    for page in (12, 14):
        for line in range(0, 64, 8):
            s.read_lines(page_line(page, line), 1, user=5)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.expect_window()
    s.save()


# Walk bound with slow DRAM writes
WRITE_SLOWDOWN = 3


def slow_write_round(s, round_index, pages, retries=0):
    """Dirty counter lines of pages, then their evictions, dirty node evictions and verify walks
    under those nodes, all in one group. With retries, the write-backs of level-1 node 1 and
    level-2 node 0 fail that many times first."""
    m = s.model
    group = round_index % 2
    s.note("round %d: pages %d to %d written, then their counter lines and nodes evicted under walks"
           % (round_index, pages[0], pages[-1]))
    for page in pages:
        s.write_lines(page_line(page, 1 + round_index), 1, user=1, ident=1)
    s.sync()
    if retries:
        s.note("the next %d write-backs of both nodes fail and are retried" % retries)
        s.op("dram_error", 1, m.node_addr(1, 1), SLVERR, retries)
        s.op("dram_error", 1, m.node_addr(2, 0), SLVERR, retries)
    for page in pages:
        evict_counter(s, page, group)
        s.read_lines(page_line(page, 1 + round_index), 1, user=1, ident=2)
    evict_level1(s, 18, group)
    evict_level2_node0(s)
    for page in pages:
        s.read_lines(page_line(page, 40 + round_index), 1, user=1, ident=3)
    s.sync()


def slow_write_burst(s, retries):
    """Six dirty level-1 nodes of one node cache set, each of whose write-backs fails retries
    times, evicted together by eight fills of the set, so that walks wait for write-back places.
    The set holds nodes 5 + 32k, which the rounds before never fetch, so every fill misses. It also
    holds level-4 node 0 and level-2 node 6 of these walks, so six dirty nodes fill it."""
    m = s.model
    dirty = [80 + LEVEL1_SET_PAGES * k for k in range(6)]
    s.note("level-1 nodes 5 + 32k (k = 0 to 5) made dirty through evictions of counter lines")
    for page in dirty:
        s.write_lines(page_line(page, 2), 1, user=1, ident=1)
    s.sync()

    # Skip the pages whose level-1 nodes fall in the same set, which would evict too early
    for page in dirty:
        for j in (1, 2, 3, 5, 6, 7, 9, 10):
            s.read_lines(page_line(page + CTR_SET_PAGES * j), 1, user=1, ident=0)
    s.sync()
    watch(s, 0, m.node_addr(1, 37))
    watch(s, 1, m.node_addr(1, 69))
    s.note("their write-backs fail %d times each, and eight fills of the set evict them" % retries)
    for page in dirty:
        s.op("dram_error", 1, m.node_addr(1, m.node_index(1, page)), SLVERR, retries)
    for k in range(8, 16):
        s.read_lines(page_line(80 + LEVEL1_SET_PAGES * k), 1, user=1, ident=k % 4)
    for page in dirty:
        s.read_lines(page_line(page + 2, 3), 1, user=1, ident=4 + page // 2 % 4)
    s.sync()
    s.op("dram_quiet", 200)
    reached(s, 0, 0, retries + 1, "level-1 node 37")
    reached(s, 1, 0, retries + 1, "level-1 node 69")
    s.op("dram_watch_refetch", 0, 0)
    s.op("dram_watch_refetch", 1, 0)


def scenario_walk_slow_writes():
    s = model_setup("walk_slow_writes", 1102, 8256)
    m = s.model
    watch(s, 0, m.node_addr(1, 1))
    watch(s, 1, m.node_addr(2, 0))
    s.note("write responses three times slower than read data")
    s.op("dram_write_slow", WRITE_SLOWDOWN)
    for round_index in range(4):
        slow_write_round(s, round_index, list(range(16, 32, 2)), retries=2 * (round_index % 2))
    s.note("random read latency from 20 to 120 cycles, writes three times that")
    s.op("dram_random", 0x5EED_0002, 20, 120, 0, 0)
    for round_index in range(4, 6):
        slow_write_round(s, round_index, list(range(16, 32, 2)), retries=2 * (round_index % 2))
    reached(s, 0, 2, 1, "level-1 node 1")
    reached(s, 1, 2, 1, "level-2 node 0")
    s.note("walks that fetched a node right after its write-back")
    s.op("dram_watch_refetch", 0, 1)
    s.op("dram_watch_refetch", 1, 1)
    slow_write_burst(s, DN_RETRIES)
    s.op("dram_random", 0, 0, 0, 0, 0)
    s.op("dram_write_slow", 0)
    s.expect_window(sample=0.0)
    model_end(s)


# Initialization beside held write data
def scenario_init_skips_held_w():
    s = Scenario("init_skips_held_w", 1111)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    region, held_page, other = 13, 22, 12
    write_pages(s, (region, held_page, other), 5, clear_refused=False)

    # Release the data after the end in the first round and while the command runs in the second
    rounds = ((40, 5, 6, False), (41, 6, 5, True))
    for line, page_key, command_key, release_early in rounds:
        target = page_line(region, line)
        s.write_lines(target, 1, user=page_key)
        s.sync()
        s.note("every write entry taken by writes of page 22 whose data is held")
        s.apb_write(REG_STAT_REFUSED, 0)
        s.op("w_sent")
        s.op("w_hold", 200000)
        for n, number in enumerate(level_lines(s, held_page, 16)):
            s.write_lines(page_line(held_page, number), 1, user=5, ident=8 + n % 4)
        s.op("idle", 500)

        # Refuse the region write, which still waits for a write entry when the command starts
        s.note("a write of line %d of page 13 that gets no entry, then a read of the line behind it" % line)
        m.init_running = (region, region + 1)
        s.write_lines(target, 1, user=page_key, ident=21)
        m.init_running = None
        s.read_lines(target, 1, user=page_key, ident=20, ordered=True)
        s.op("accepted")
        s.op("idle", 200)
        s.op("unaccepted", 0)

        if release_early:
            s.note("slow DRAM writes in page 13, so that the command still runs when the data goes")
            for number in range(64):
                s.op("dram_write_delay", page_line(region, number), 400)
        s.note("page 13 initialized for key ID %d, the read is served ahead of it with the old data"
               % command_key)
        start_region(s, region, 1, command_key)
        s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
        s.op("wait_ids", id_mask(20), 0)
        if release_early:
            s.op("w_unsent", 17)
            s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
            s.note("the held data is sent while the command runs, and the write is refused")
            s.op("w_release")
            s.op("wait_ids", 0, id_mask(21))
            finish_region(s, region, 1, command_key)
            for number in range(64):
                s.op("dram_write_delay", page_line(region, number), 0)
        else:
            s.note("the command must end while the data is still held")
            finish_region(s, region, 1, command_key)
            s.op("w_unsent", 17)
            s.note("the held data is sent after the command, and the write is refused")
            s.op("w_release")
        s.sync()
        s.apb_read(REG_STAT_REFUSED, 1)
        s.check_registers()
        s.check_interrupts(0x1F)
        s.clear_interrupts()

        s.note("line %d of page 13 holds zeros under key ID %d" % (line, command_key))
        s.expect_line(target)
        s.read_lines(target, 1, user=command_key, ident=20)
        s.sync()

    s.note("page 13 reads as zeros, pages 12 and 22 keep their data")
    read_back_lines(s, [(region, 5), (held_page, 5), (other, 5)])


def scenario_init_rd_full_held():
    s = Scenario("init_rd_full_held", 1112)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    region, held_page = 13, 22
    write_pages(s, (region, held_page), 3)

    s.note("16 writes of page 22 hold their data, and 32 reads of their lines take every read entry")
    s.op("w_sent")
    s.op("w_hold", 200000)
    for n in range(16):
        s.write_lines(page_line(held_page, n), 1, user=5, ident=8 + n % 4)
    s.op("accepted")
    s.read_set.clear()
    s.write_set.clear()
    for n in range(32):
        s.read_lines(page_line(held_page, n % 16), 1, user=5, ident=n % 8)
    s.op("accepted")
    s.op("idle", 300)

    # Expect the page 13 read with the region as the command leaves it, because it can take a
    # read entry only once the data is released, which is after the command has ended
    s.note("a read of lines 3 to 6 of page 13 accepted while no read entry is free")
    after = copy.deepcopy(m)
    after.initialize(5, region, 1)
    s.model = after
    s.read_lines(page_line(region, 3), 4, user=5, ident=20)
    s.model = m
    s.op("idle", 300)
    s.op("unaccepted", 0)

    s.note("page 13 initialized for key ID 5, which must end while the data is still held")
    start_region(s, region, 1, 5)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    finish_region(s, region, 1, 5)
    s.op("w_unsent", 16)

    s.note("the held data is sent now, and the reads of page 13 return zeros")
    s.op("w_release")
    s.sync()
    s.apb_read(REG_STAT_REFUSED, 0)
    s.check_registers()
    s.check_interrupts(0x1F)

    s.note("page 13 reads as zeros, page 22 keeps its data")
    read_back_lines(s, [(region, 5), (held_page, 5)])


def scenario_init_aw_front_after_end():
    s = Scenario("init_aw_front_after_end", 1113)
    s.model = RegionEngine()
    m = s.model
    s.quiet_timing()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    region, slow_page = 13, 22
    target = page_line(region, 20)
    write_pages(s, (region, slow_page), 4)

    s.note("every write entry taken by writes of page 22 whose DRAM responses are slow")
    slow_writes = [page_line(slow_page, line) for line in range(16)]
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 12000)
    for n, addr in enumerate(slow_writes):
        s.write_lines(addr, 1, user=5, ident=8 + n % 4)
    s.op("accepted")
    s.op("idle", 500)

    # Refuse the region write, whose data can go only once it has an entry, long after the end
    s.note("a write of line 20 of page 13 that gets no entry, then a read of the line behind it")
    m.init_running = (region, region + 1)
    s.write_lines(target, 1, user=5, ident=21)
    m.init_running = None
    s.read_lines(target, 1, user=5, ident=20, ordered=True)
    s.op("accepted")
    s.op("idle", 200)
    s.op("unaccepted", 0)

    s.note("page 13 initialized for key ID 6, the read is served ahead of it with the old data")
    start_region(s, region, 1, 6)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.op("wait_ids", id_mask(20), 0)
    finish_region(s, region, 1, 6)
    s.op("w_unsent", 1)

    s.note("the write gets its entry and sends its data after the command, and is refused")
    s.sync()
    for addr in slow_writes:
        s.op("dram_write_delay", addr, 0)
    s.apb_read(REG_STAT_REFUSED, 1)
    s.check_registers()
    s.check_interrupts(0x1F)
    s.expect_line(target)

    s.note("page 13 reads as zeros under key ID 6, page 22 keeps its data")
    read_back_lines(s, [(region, 6), (slow_page, 5)])


def scenario_init_front_queue():
    s = Scenario("init_front_queue", 1114)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    region, held_page = 13, 22
    write_pages(s, (region, held_page), 2)

    s.note("14 writes of page 22 hold their data, so a four-line write of page 13 gets only two entries")
    s.op("w_sent")
    s.op("w_hold", 200000)
    for n in range(14):
        s.write_lines(page_line(held_page, 2 * n + 1), 1, user=5, ident=8 + n % 4)

    # Refuse both region writes, the second queued behind a write of page 22 that keeps its data
    s.note("then a write of page 22 and a write of page 13 that wait in the front end")
    m.init_running = (region, region + 1)
    s.write_lines(page_line(region, 8), 4, user=5, ident=21)
    m.init_running = None
    s.write_lines(page_line(held_page, 41), 1, user=5, ident=22)
    m.init_running = (region, region + 1)
    s.write_lines(page_line(region, 20), 1, user=5, ident=23)
    m.init_running = None
    s.op("accepted")
    s.read_set.clear()
    s.write_set.clear()

    # Use one read for both region writes, because the AR channel may stop behind a held AR
    s.note("a read of lines 8 to 20 of page 13 behind both region writes")
    s.read_lines(page_line(region, 8), 13, user=5, ident=24)
    s.op("accepted")
    s.op("idle", 300)
    s.op("unaccepted", 0)

    s.note("page 13 initialized for key ID 6, the read is served ahead of it with the old data")
    start_region(s, region, 1, 6)
    s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
    s.op("wait_ids", id_mask(24), 0)
    s.note("a read of the page 22 line whose write waits in the front end")
    s.read_lines(page_line(held_page, 41), 1, user=5, ident=26)
    s.note("the command must end while the data is still held")
    finish_region(s, region, 1, 6)
    s.op("w_unsent", 17)

    s.note("the held data is sent now, the writes of page 13 are refused and the write of page 22 is served")
    s.op("w_release")
    s.sync()
    s.apb_read(REG_STAT_REFUSED, 5)
    s.check_registers()
    s.check_interrupts(0x1F)

    s.note("page 13 reads as zeros under key ID 6, page 22 keeps its data")
    read_back_lines(s, [(region, 6), (held_page, 5)], expect=(region,))


def scenario_init_front_two_commands(name, seed, read_second):
    s = Scenario(name, seed)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    first, second, other, held_page = 13, 14, 15, 22
    write_pages(s, (first, second, other, held_page), 4)

    s.note("every write entry taken by writes of page 22 whose data is held")
    s.op("w_sent")
    s.op("w_hold", 200000)
    for n in range(16):
        s.write_lines(page_line(held_page, 2 * n), 1, user=5, ident=8 + n % 4)
    s.op("idle", 300)

    # Refuse the page 13 write at the first command and the page 14 write at the second
    s.note("writes of pages 13, 14 and 15 that wait in the front end")
    m.init_running = (first, first + 1)
    s.write_lines(page_line(first, 4), 1, user=5, ident=21)
    m.init_running = (second, second + 1)
    s.write_lines(page_line(second, 4), 1, user=5, ident=22)
    m.init_running = None
    s.write_lines(page_line(other, 4), 1, user=5, ident=23)
    if read_second:
        s.note("a read of page 14 behind its write, which the first command must not wait for")
        s.read_lines(page_line(second, 4), 1, user=5, ident=24, ordered=True)
    s.op("accepted")
    s.op("idle", 300)
    s.op("unaccepted", 0)

    s.note("page 13 initialized for key ID 6 while the data is held")
    start_region(s, first, 1, 6)
    finish_region(s, first, 1, 6)
    s.check_interrupts(INT_INIT_DONE)

    s.note("page 14 initialized for key ID 6 while its write still waits in the front end")
    start_region(s, second, 1, 6)
    if read_second:
        s.note("the read of page 14 is served ahead of the command with the old data")
        s.op("wait_ids", id_mask(24), 0)
    finish_region(s, second, 1, 6)
    s.op("w_unsent", 19)

    s.note("the held data is sent now, the writes of pages 13 and 14 are refused, page 15 is served")
    s.op("w_release")
    s.sync()
    s.apb_read(REG_STAT_REFUSED, 2)
    s.check_registers()
    s.check_interrupts(0x1F)

    s.note("pages 13 and 14 read as zeros under key ID 6, pages 15 and 22 keep their data")
    read_back_lines(s, [(first, 6), (second, 6), (other, 5), (held_page, 5)],
                    expect=(first, second))


def scenario_init_reload_region_write():
    s = Scenario("init_reload_region_write", 1118)
    s.model = RegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 60000)
    s.bring_up(32, [5], 5)
    region = 13
    slow = page_line(20, 3)
    target = page_line(region, 4)
    write_pages(s, (region, 20, 21), 4)

    s.note("a slow read keeps slot 5 in use while the slot is reloaded")
    s.op("dram_delay", slow, 4000)
    s.read_lines(slow, 1, user=5, ident=1)
    s.op("accepted")
    old_key, new_key = m.keys[5], s.rng.randbytes(16)
    s.load_key(5, new_key)

    # Keep the old key in the model until the reload ends, because the command writes under it
    m.keys[5] = old_key
    s.note("a write of page 13 is held for the reload, and its data cannot go before the command")
    m.init_running = (region, region + 1)
    s.write_lines(target, 1, user=5, ident=2)
    m.init_running = None
    s.op("idle", 50)

    s.note("page 13 initialized with slot 5, which ends before the reload")
    start_region(s, region, 1, 5)
    finish_region(s, region, 1, 5)
    s.apb_read(REG_STATUS, ST_KEY_LOAD_BUSY, ST_KEY_LOAD_BUSY)

    s.note("the reload ends after the slow read, and the held write reaches the region and is refused")
    s.op("dram_delay", slow, 0)
    s.poll(REG_STATUS, ST_KEY_LOAD_BUSY, 0, 10_000)
    m.keys[5] = new_key
    s.sync()
    s.apb_read(REG_STAT_REFUSED, 1)
    s.check_registers()
    s.check_interrupts(0x1F)

    # Read nothing of page 13, whose lines are stored under the old key and would fail their tags
    s.note("page 13 holds zeros under the old key, and page 21 takes writes under the new key")
    s.expect_line(target)
    for line in range(2, 64, 4):
        s.write_lines(page_line(21, line), 1, user=5)
        s.read_lines(page_line(21, line), 1, user=5, ordered=True)
    s.sync()
    s.check_status()
    s.check_error_log()
    s.expect_window()
    s.expect_metadata()
    s.save()


class HeldRegionEngine(Engine):
    """The model with the page ranges whose lines it refuses, which differ for reads and writes."""

    def __init__(self):
        super().__init__()
        self.init_running = None
        self.refusing = []

    def refused(self, addr, user):
        if any(low <= self.page(addr) < high for low, high in self.refusing):
            return True
        return super().refused(addr, user)


HELD_WRITES = 10


def page_key(s, page):
    return s.model.page_entry(page)[1]


def random_user(s, page):
    """Mostly the page's key ID, sometimes the other one, which the key check refuses."""
    key = page_key(s, page)
    return key if s.rng.random() < 0.9 else 11 - key


def free_traffic(s, pages, count):
    """Single-line and two-line bursts, some behind short holds of the W channel."""
    for _ in range(count):
        page = s.rng.choice(pages)
        line = s.rng.randrange(63)
        addr = page_line(page, line)
        lines = s.rng.choice([1, 1, 2])
        ident = s.rng.randrange(8)
        kind = s.rng.random()
        if kind < 0.45:
            if s.rng.random() < 0.3:
                s.op("w_hold", s.rng.randrange(1, 3000))
            s.write_lines(addr, lines, user=random_user(s, page), ident=ident)
        elif kind < 0.8:
            s.read_lines(addr, lines, user=random_user(s, page), ident=ident)
        else:
            s.write_lines(addr, 1, user=page_key(s, page), ident=ident)
            s.read_lines(addr, 1, user=page_key(s, page), ident=(ident + 1) % 8, ordered=True)


def held_traffic(s, pages, count, running, later, written):
    """Bursts while the W channel is held. A write is refused when its page lies in the running
    region or in the region of a later command of the round, because its data comes after every
    start. A read is refused only in the running region. Reads may follow a held write of their
    line, and each takes the data that same-line order gives."""
    m = s.model
    for _ in range(count):
        page = s.rng.choice(pages)
        ident = s.rng.randrange(8)

        # Keep write entries free, so that no AW waits in the front end and no AR behind it
        if (s.rng.random() < 0.5 or not written) and len(written) < HELD_WRITES:
            addr = page_line(page, s.rng.randrange(64))
            m.refusing = ([running] if running else []) + later
            s.write_lines(addr, 1, user=random_user(s, page), ident=ident, ordered=True)
            written.append(addr)
        else:
            addr = s.rng.choice(written) if s.rng.random() < 0.6 else page_line(page, s.rng.randrange(64))
            m.refusing = [running] if running else []
            s.read_lines(addr, 1, user=random_user(s, m.page(addr)), ident=ident, ordered=True)
        m.refusing = []


def random_region(s, pages):
    count = s.rng.choice([1, 1, 2, 3])
    first = s.rng.randrange(pages[0], pages[-1] + 2 - count)
    return first, count, s.rng.choice([5, 6])


def slow_region(s, first, count, delay):
    for page in range(first, first + count):
        for line in range(64):
            s.op("dram_write_delay", page_line(page, line), delay)


def random_init_held_w(name, seed, rounds):
    s = Scenario(name, seed)
    s.model = HeldRegionEngine()
    m = s.model
    s.stress()
    s.op("watchdog", 100000)
    s.bring_up(32, [5, 6], 5)
    pages = list(range(8, 16))
    s.note("data in pages 8 to 15")
    for page in pages:
        for line in range(0, 64, 6):
            s.write_lines(page_line(page, line), 1, user=5)
    s.sync()

    for number in range(rounds):
        s.note("round %d: random traffic with short holds of the write data" % number)
        free_traffic(s, pages, s.rng.randrange(10, 25))
        s.sync()

        # Plan the commands of the round, because a held write is refused by any of them
        regions = [random_region(s, pages) for _ in range(s.rng.choice([1, 1, 2, 3]))]
        spans = [(first, first + count) for first, count, _ in regions]
        s.note("round %d: the write data held across %s" % (number, ["one command", "two commands",
                                                                    "three commands"][len(regions) - 1]))
        s.op("w_sent")
        s.op("w_hold", 200000)
        written = []
        held_traffic(s, pages, s.rng.randrange(4, 9), None, spans, written)
        s.op("accepted")
        s.op("idle", 50)
        release_early = s.rng.random() < 0.3

        for index, (first, count, key_id) in enumerate(regions):
            last = index == len(regions) - 1
            span = "page %d" % first if count == 1 else "pages %d to %d" % (first, first + count - 1)
            s.note("%s initialized for key ID %d" % (span, key_id))
            slow_region(s, first, count, 300)
            start_region(s, first, count, key_id)
            s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
            held_traffic(s, pages, s.rng.randrange(0, 4), spans[index], spans[index + 1:], written)
            if last and release_early:
                s.op("w_unsent", 1)
                s.apb_read(REG_STATUS, ST_INIT_BUSY, ST_INIT_BUSY)
                s.note("the held data is sent while the last command runs")
                s.op("w_release")
            finish_region(s, first, count, key_id)
            slow_region(s, first, count, 0)
            if not (last and release_early):
                s.op("w_unsent", 1)
            if not last and s.rng.random() < 0.5:
                s.note("traffic between two commands")
                held_traffic(s, pages, s.rng.randrange(1, 4), None, spans[index + 1:], written)
                s.op("accepted")
                s.op("idle", 50)
        if not release_early:
            s.note("the held data is sent after the last command")
            s.op("w_release")
        s.sync()
        s.check_registers()
        s.check_interrupts(0x1F)
        s.clear_interrupts()

    s.note("every line of pages 8 to 15 reads back")
    for page in pages:
        for line in range(64):
            s.read_lines(page_line(page, line), 1, user=page_key(s, page), ident=line % 8)
    s.sync()
    s.check_status()
    s.check_error_log()
    for page in pages:
        for line in range(64):
            s.expect_line(page_line(page, line))
    s.expect_metadata()
    s.save()


def check_examples():
    """Check the cipher, the metadata layout, the tree MAC and the counter updates against the
    published worked examples."""
    key = bytes(range(16))
    cipher, tag = seal(key, 0x12_3456_7880, 1, 5, bytes(range(64)))
    assert data_iv(0x12_3456_7880, 1, 5).hex() == "123456788000000000000085"
    assert cipher[:16].hex() == "6781d6858334db15d6a6532683bb8f8c"
    assert tag.hex() == "635fb7b725d0cf4d"

    # Metadata addresses of the line at 0x00_8123_4580
    model = Engine()
    model.win_base, model.meta_base, model.win_pages = 0x00_8000_0000, 0x10_0000_0000, 1 << 22
    addr = 0x00_8123_4580
    page = model.page(addr)
    assert (page, page >> 1, model.window_line(addr)) == (0x1234, 0x91A, 0x4_8D16)
    assert model.mac_line_addr(model.window_line(addr)) == 0x10_0024_6880
    assert model.ctr_addr(page >> 1) == 0x10_8002_4680
    nodes = [0x10_8800_48C0, 0x10_8900_0900, 0x10_8A00_0100, 0x10_8B00_0000, 0x10_8C00_0000, 0x10_8D00_0000]
    for level, expected in enumerate(nodes, 1):
        assert model.node_addr(level, model.node_index(level, page)) == expected
    assert META_NODE_OFS + ((DRAM_LEVELS + 1) << META_LEVEL_SHIFT) == META_SPAN

    # Tree MAC of counter line 0 with both pages at major 1 and key ID 3
    model = Engine()
    model.meta_base, model.win_pages = 0x4000_0000, 2
    model.tree_key = bytes(range(16, 32))
    model.keys[3] = key
    model.initialize(3)
    image = model.ctr_line(0)
    assert image[:32].hex() == "01000000000080010000000000000000" "10000000000000180000000000000000"
    assert image[32:] == bytes(32)
    assert model.ctr_addr(0) == 0xC000_0000 and model.node_addr(1, 0) == 0xC800_0000
    assert model.tree_images()[0][0xC800_0000][:8].hex() == "67d565e6dcac60c6"

    # Counter updates of page 0, with the delta of line 3 as {high, written bit}
    model.cold_reset()
    model.win_pages, model.keys[3], model.tree_key = 2, key, bytes(range(16, 32))
    model.initialize(3)

    def state(minor, base, written, ext0):
        assert model.minor(0, 3) == minor and model.page_entry(0)[2] == base
        assert model.page_entry(0)[3] >> 3 & 1 == written and model.ext_entries(0)[0] == ext0
        assert model.ext_entries(0)[1:] == [(0, 0, 0)] * (EXT_ENTRIES - 1)
    assert model.step(0, 3) is None
    state(1, 0, 1, (0, 0, 0))
    assert model.step(0, 3) is None and model.stats["UNEVEN"] == 1
    state(2, 0, 0, (0, 3, 1))
    assert model.step(0, 3) is None
    state(3, 0, 1, (0, 3, 1))
    for line in range(64):
        if line != 3:
            assert model.step(0, line) is None
    state(3, 1, 0, (0, 3, 1))
    assert model.page_entry(0)[3] == 0 and model.stats["REBASES"] == 1
    assert model.step(0, 3) is None
    state(4, 1, 1, (0, 3, 1))
    for line in range(64):
        if line != 3:
            assert model.step(0, line) is None
    state(4, 2, 0, (0, 3, 1))
    assert model.page_entry(0)[3] == 0 and model.stats["REBASES"] == 2
    model.group = {}
    model.check_counters()

    # A 15th line that needs an entry overflows its page by the entries-full cause
    model.cold_reset()
    model.win_pages, model.keys[3], model.tree_key = 2, key, bytes(range(16, 32))
    model.initialize(3)
    for line in range(14):
        for _ in range(2):
            assert model.step(line & 1, line) is None
    assert model.step(1, 20) is None
    assert model.step(1, 20) == "OVF_FULL"
    model.bump(1)
    assert model.page_entry(1)[:4] == (2, 3, 0, 0) and model.page_entry(0)[0] == 1
    assert [entry[0] for entry in model.ext_entries(0) if entry[2]] == [0] * 7
    model.group = {}
    model.check_counters()

    # Channels of the worked examples at 128 B, 256 B and 512 B, and one channel for all
    examples = {
        0x0: (0, 0, 0), 0x80: (1, 0, 0), 0x100: (0, 1, 0), 0x180: (1, 1, 0), 0x200: (0, 0, 1),
        0x8000: (1, 0, 0), 0x8080: (0, 0, 0), 0x10000: (0, 1, 0), 0x100_0080: (1, 1, 0),
        0x80_0000_0100: (0, 1, 0),
    }
    for addr, channels in examples.items():
        for granule, channel in enumerate(channels):
            model.straps = (2, granule)
            model.cold_reset()
            assert model.channel(addr) == channel, "channel of %x at code %d" % (addr, granule)
            model.straps = (1, granule)
            model.cold_reset()
            assert model.channel(addr) == 0
    model.straps = (2, GRANULE_RESERVED)
    model.cold_reset()
    assert (model.two, model.granule) == (True, 1) and model.channel(0x100) == 1
    model.warm_reset()
    assert (model.two, model.granule) == (True, 1)


def main():
    check_examples()
    os.makedirs(CASES, exist_ok=True)
    scenario_passthrough()
    scenario_protected()
    scenario_multiline_narrow()
    scenario_order()
    scenario_tamper()
    scenario_splice()
    scenario_replay("replay_line_tree", 1007, 2048, 0)
    scenario_lock()
    scenario_reset(True)
    scenario_reset(False)
    random_traffic("random", 1011, 400)
    scenario_dn_read_error()
    scenario_dn_error_retry()
    scenario_overflow_reads_in_flight()
    scenario_overflow_retry_order()
    scenario_overflow_three_pages()
    scenario_overflow_stalled_counter()
    scenario_reenc_dn_error()
    scenario_evict_refetch()
    scenario_key_reload_drain()
    scenario_partial_write()
    scenario_init_twice()
    scenario_partial_write_dn_error()
    scenario_mac_fill_error_write()
    scenario_mac_fill_error_partial_retry()
    scenario_unconfigured_passthrough()
    scenario_dn_read_error_beats()
    scenario_partial_merge()
    scenario_wrap_first_line_twice()
    scenario_partial_after_write()
    scenario_partial_overflow()
    scenario_partial_tree_fail()
    random_traffic("random_partial", 1076, 400, partial=True)
    random_traffic("random_latency", 1011, 400, latency=(0x5EED_0001, 4, 300, 2, 150))
    scenario_overtake_cold_walk()
    scenario_write_latency()
    scenario_cipher_vectors()
    scenario_warm_reset_clean()
    scenario_lock_quiesce()
    scenario_init_partial()
    scenario_quiesce_traffic()
    scenario_quiesce_init_deny()
    scenario_quiesce_replay_warm()
    scenario_reset_first_access(False)
    scenario_reset_first_access(True)
    scenario_warm_reset_dirty()
    scenario_init_one_page()
    scenario_init_straddle()
    scenario_init_window_end()
    scenario_key_reload_owner()
    scenario_key_reload_held_twice()
    scenario_fill_evicts_draining_block()
    scenario_read_behind_write()
    scenario_reset_first_cycle()
    scenario_apb_reset_waits()
    scenario_same_cycle_ar_aw()
    scenario_dma_read_then_write()
    scenario_read_after_aw_full()
    scenario_throughput()
    scenario_latency()
    scenario_meta_traffic(False)
    scenario_meta_traffic(True)
    scenario_idle_gating()
    scenario_ctr_refetch_races_update_walk()
    scenario_node_refetch_races_update_walk()
    scenario_update_overwrites_sampled_expected_mac()
    scenario_replay_subtree_delayed()
    scenario_evict_walk_race()
    scenario_key_mismatch_write()
    scenario_read_copy_behind_writes()
    scenario_ctr_waiters_drain_back_to_back()
    scenario_ctr_update_meets_expected_in_flight()
    scenario_init_held_request()
    scenario_overflow_w_held()
    scenario_init_held_in_front()
    scenario_dn_fatal_three()
    scenario_wdata_held_overflow()
    scenario_init_reload_held()
    scenario_wdata_held_other_page()
    scenario_mac_partial_wb()
    scenario_reenc_tag()
    scenario_tree_mismatch_levels()
    scenario_owed_retry_order()
    scenario_node_refetch_wait()
    scenario_init_refused_held()
    scenario_id_order_across_pages()
    scenario_other_page_overtakes()

    # Background work and the lock
    scenario_init_drop_overflow()
    scenario_init_start_front_read()
    scenario_lock_ctr_in_flight()
    scenario_qactive_owed_work()

    # Write data held by the master
    overflow_sequence("held_w_reenc_minor10", 1105, False)
    overflow_sequence("held_w_read_then_reenc", 1106, True)
    scenario_held_w_line_chain()
    scenario_held_w_young_read_copy()
    scenario_held_w_init_refuse()
    scenario_held_w_long_hold()
    random_traffic("random_held_w", 1107, 400, hold=5000)
    scenario_overflow_chain_write()
    scenario_init_busy_edge()
    scenario_walk_slow_writes()

    # Initialization beside held write data
    scenario_init_skips_held_w()
    scenario_init_rd_full_held()
    scenario_init_aw_front_after_end()
    scenario_init_front_queue()
    scenario_init_front_two_commands("init_front_two_commands", 1115, True)
    scenario_init_front_two_commands("init_front_marks_kept", 1116, False)
    random_init_held_w("random_init_held_w", 1117, 8)
    scenario_init_reload_region_write()


if __name__ == "__main__":
    main()
