#!/usr/bin/env python3
"""Write integrity-tree images and update sequences for the walker tests."""
import os
import random

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")
SEED = 20261221
META_BASE = 0x0800000  # page address of the metadata region
# The window is 16 GiB less one page, so page 1 of the last counter line lies
# outside it. The image holds the first DENSE_LINES counter lines and a few far
# ones that reach other level-6 nodes and root entries. Every other child's
# entry is zero, and no test walks to it.
WIN_PAGES = (1 << 22) - 1
DENSE_LINES = 512
FAR_LINES = [(3 << 18) + 76, (3 << 18) + 77, (6 << 18) + 0x1_2345, (6 << 18) + 0x1_2344] + list(range((1 << 21) - 16, 1 << 21))
LINES = list(range(DENSE_LINES)) + FAR_LINES
LEVELS = 6
ROOT_ENTRIES = 8
META_CTR_OFS = 0x8000_0000
META_NODE_OFS = 0x8800_0000
META_LEVEL_SHIFT = 24

# Counter line fields, from bit 0 of the line read as a number
MAJOR_W = 55
KEY_ID_W = 6
MINOR_W = 7
LINES_PER_PAGE = 64
PAGE_ENTRY_W = MAJOR_W + KEY_ID_W + MINOR_W + LINES_PER_PAGE
EXT_ENTRIES = 14
EXT_W = 13
EXT_LSB = 2 * PAGE_ENTRY_W
MINOR_MAX = (1 << MINOR_W) - 1
HIGH_MAX = 63


def aes(key, block):
    enc = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return enc.update(block) + enc.finalize()


def xor(a, b):
    return bytes(x ^ y for x, y in zip(a, b))


def tree_mac(key, data, addr):
    """Top 64 bits of E_T(GHASH_HT(child as 512 bits of AAD) xor address block).

    The GHASH value is AESGCM's tag over the child as additional data with
    no plaintext, with the tag mask E_T(nonce || 1) removed again.
    """
    nonce = bytes(12)
    ghash = xor(AESGCM(key).encrypt(nonce, b"", data)[:16], aes(key, nonce + b"\0\0\0\1"))
    return aes(key, xor(ghash, ((addr >> 6) << 94).to_bytes(16, "big")))[:8]


def pack_line(pages, ext):
    """Counter line bytes from two page entries and 14 extension entries.

    A page entry is a dict with major, key_id, base and written, or None for a
    page outside the window. An extension entry is (page, line, high) or None.
    """
    value = 0
    for sel, entry in enumerate(pages):
        if entry is None:
            continue
        field = (entry["major"] | (entry["key_id"] << MAJOR_W) |
                 (entry["base"] << (MAJOR_W + KEY_ID_W)) |
                 (entry["written"] << (MAJOR_W + KEY_ID_W + MINOR_W)))
        value |= field << (PAGE_ENTRY_W * sel)
    for j, item in enumerate(ext):
        if item is None:
            continue
        page, line, high = item
        value |= (high | (line << 6) | (page << 12)) << (EXT_LSB + EXT_W * j)
    return value.to_bytes(64, "little")


def minor(pages, ext, sel, line):
    high = 0
    for item in ext:
        if item is not None and item[0] == sel and item[1] == line:
            high = item[2]
    return pages[sel]["base"] + ((high << 1) | ((pages[sel]["written"] >> line) & 1))


def check_worked_example():
    """The specification's tree MAC example: counter line 0 of META_BASE 0x00_4000_0000."""
    key = bytes(range(0x10, 0x20))
    entry = {"major": 1, "key_id": 3, "base": 0, "written": 0}
    data = pack_line([entry, dict(entry)], [None] * EXT_ENTRIES)
    assert data[:32].hex() == "01000000000080010000000000000000" "10000000000000180000000000000000"
    assert aes(key, bytes(16)).hex() == "eda330f90eecd16c003e5fb09bcff358", "HT differs"
    addr = 0x00_4000_0000 + META_CTR_OFS
    assert addr == 0x00_C000_0000
    mac = tree_mac(key, data, addr)
    assert mac.hex() == "67d565e6dcac60c6", f"worked example gives {mac.hex()}"
    print("tree MAC worked example matches: 67d565e6dcac60c6")


def ctr_addr(index):
    return (META_BASE << 12) + META_CTR_OFS + (index << 6)


def node_addr(level, index):
    return (META_BASE << 12) + META_NODE_OFS + ((level - 1) << META_LEVEL_SHIFT) + (index << 6)


def pages_in_window(index):
    return [sel for sel in range(2) if 2 * index + sel < WIN_PAGES]


def random_line(rng, index):
    """A counter line that keeps every rule of the format."""
    pages = [None, None]
    for sel in pages_in_window(index):
        pages[sel] = {
            "major": rng.getrandbits(40) | 1,
            "key_id": (2 * index + sel) % 64,
            "base": rng.randrange(100),
            "written": rng.getrandbits(LINES_PER_PAGE),
        }
    ext = [None] * EXT_ENTRIES
    named = set()
    for j in rng.sample(range(EXT_ENTRIES), rng.randrange(EXT_ENTRIES + 1)):
        sel = rng.choice(pages_in_window(index))
        line = rng.randrange(LINES_PER_PAGE)
        if (sel, line) in named:
            continue
        entry = pages[sel]
        room = (MINOR_MAX - entry["base"] - ((entry["written"] >> line) & 1)) // 2
        if room < 1:
            continue
        named.add((sel, line))
        ext[j] = (sel, line, rng.randrange(1, min(HIGH_MAX, room) + 1))
    return pages, ext


def step_line(rng, pages, ext):
    """Toggle one written bit of a page in the window, keeping its minor within 127."""
    while True:
        sel = rng.choice([s for s in range(2) if pages[s] is not None])
        line = rng.randrange(LINES_PER_PAGE)
        bit = 1 << line
        if pages[sel]["written"] & bit:
            pages[sel]["written"] &= ~bit
            return
        if minor(pages, ext, sel, line) < MINOR_MAX:
            pages[sel]["written"] |= bit
            return


def build_tree(key, lines):
    """Return {(level, index): 64 bytes} for levels 1 to 6 and the eight root MACs."""
    nodes = {}
    children = {index: (lines[index], ctr_addr(index)) for index in LINES}
    for level in range(1, LEVELS + 1):
        parents = {}
        for index in sorted({child >> 3 for child in children}):
            content = bytearray(64)
            for c in range(8):
                child = index * 8 + c
                if child in children:
                    data, addr = children[child]
                    content[8 * c:8 * c + 8] = tree_mac(key, data, addr)
            nodes[(level, index)] = bytes(content)
            parents[index] = (bytes(content), node_addr(level, index))
        children = parents
    root = [tree_mac(key, *children[i]) if i in children else bytes(8) for i in range(ROOT_ENTRIES)]
    return nodes, root


def lane_hex(data):
    return f"{int.from_bytes(data, 'little'):0128x}"


def write_image(name, key, lines, nodes, root):
    path = os.path.join(CASES, name)
    text = ["// generated by dv/gen/gen_tree_cases.py: tree image, C counter-line addr line, "
            "N level index addr line, R index mac",
            f"K {key.hex()} {META_BASE:07x} {WIN_PAGES:06x} {DENSE_LINES:06x}"]
    for index in LINES:
        text.append(f"C {index:06x} {ctr_addr(index):010x} {lane_hex(lines[index])}")
    for (level, index), data in sorted(nodes.items()):
        text.append(f"N {level} {index:05x} {node_addr(level, index):010x} {lane_hex(data)}")
    for index, mac in enumerate(root):
        text.append(f"R {index} {mac.hex()}")
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    print(f"wrote {os.path.relpath(path)}: {len(LINES)} counter lines, {len(nodes)} nodes")


def main():
    check_worked_example()
    rng = random.Random(SEED)
    key = rng.randbytes(16)
    state = {index: random_line(rng, index) for index in LINES}
    lines = {index: pack_line(*state[index]) for index in LINES}
    nodes, root = build_tree(key, lines)
    write_image("tree_base.hex", key, lines, nodes, root)

    # Updates: lines 13 and 14 share a level-1 node for the replay case,
    # the rest spread over the image, some lines twice, far lines and the
    # half-used last line among them
    indexes = [13, 14, 5, 200, 511, 64, 65, 130, 300, 301, 13, 448, 7, 200, 14, 350, 40, 41, 42, 5]
    indexes += [FAR_LINES[0], FAR_LINES[2], (1 << 21) - 1, (1 << 21) - 5]
    indexes += [rng.randrange(DENSE_LINES) for _ in range(20)]
    updates = []
    final = dict(lines)
    for index in indexes:
        pages, ext = state[index]
        step_line(rng, pages, ext)
        final[index] = pack_line(pages, ext)
        updates.append((index, final[index]))
    path = os.path.join(CASES, "tree_updates.hex")
    with open(path, "w") as handle:
        handle.write("// generated by dv/gen/gen_tree_cases.py: U counter-line line, in issue order\n")
        for index, data in updates:
            handle.write(f"U {index:06x} {lane_hex(data)}\n")
    print(f"wrote {os.path.relpath(path)}: {len(updates)} updates")
    nodes, root = build_tree(key, final)
    write_image("tree_final.hex", key, final, nodes, root)


if __name__ == "__main__":
    main()
