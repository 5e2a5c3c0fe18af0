#!/usr/bin/env python3
"""Write the expected DRAM image, tree top, update walks and edge pages of an initialization."""
import os
import random

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

OUT_DIR = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")

LINE = 64
PAGE = 4096
META_CTR_OFS = 0x8000_0000
META_NODE_OFS = 0x8800_0000
META_LEVEL_SHIFT = 24
DRAM_LEVELS = 5
TOP_LEVEL = 6
L6_NODES = 8
ROOT_ENTRIES = 8

# name, window base page, pages, metadata base page, key ID, high-water mark, seed,
# first page and page count of the region (None for the whole window)
CASES = [
    ("init_w16", 0x40000, 16, 0x100000, 5, 0x1234, 1, 0, None),
    ("init_w9", 0x00100, 9, 0x0C0000, 63, (1 << 55) - 3, 2, 0, None),
    ("init_w65", 0x7FF00, 65, 0x200000, 17, 0, 3, 0, None),
    ("init_p1", 0x40000, 16, 0x100000, 9, 0x77, 4, 5, 1),
    ("init_p60", 0x01000, 80, 0x180000, 33, 0x5000, 5, 60, 16),
    ("init_p56", 0x7FF00, 65, 0x200000, 2, 0x31, 6, 56, 9),
    ("init_e3", 0x20000, 40, 0x0A0000, 11, 0x900, 7, 3, 18),
    ("init_e16", 0x01000, 80, 0x180000, 40, 0x12, 8, 16, 17),
    ("init_e6", 0x40000, 16, 0x100000, 1, 0x3FF, 9, 6, 1),
    ("init_e7", 0x00400, 24, 0x0C0000, 20, 0x55, 10, 7, 17),
    ("init_e1", 0x10000, 300, 0x140000, 7, 0xABCDE, 11, 1, 258),
]


def aes(key, block):
    enc = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return enc.update(block) + enc.finalize()


def xor(a, b):
    return bytes(x ^ y for x, y in zip(a, b))


def tree_mac(tree_key, child, addr):
    """Top 64 bits of E_T(GHASH_HT(child, len(A) = 512) XOR {addr[39:6], 94'b0})."""
    iv = bytes(12)
    tag = AESGCM(tree_key).encrypt(iv, b"", child)
    hash_value = xor(tag, aes(tree_key, iv + (1).to_bytes(4, "big")))
    addr_block = ((addr >> 6) << 94).to_bytes(16, "big")
    return aes(tree_key, xor(hash_value, addr_block))[:8]


def page_entry(major, key_id):
    """Page entry {major, key ID, base 0, written 0} as a 132-bit number."""
    return major | key_id << 55


def counter_line(entries):
    """Counter line bytes from its two page entries, every extension entry free."""
    return (entries[0] | entries[1] << 132).to_bytes(LINE, "little")


def ctr_line_addr(meta, index):
    return meta + META_CTR_OFS + index * LINE


def node_addr(meta, level, index):
    return meta + META_NODE_OFS + ((level - 1) << META_LEVEL_SHIFT) + index * LINE


def ceil_div(value, step):
    return (value + step - 1) // step


def inside(level, index, pages, first, end):
    """An item is inside when every page below it that lies in the window is in the region."""
    span = 2 * 8 ** level
    low = index * span
    high = min(low + span, pages)
    return low < pages and first <= low and high <= end


def check_worked_example():
    """The tree MAC example of the specification, counter line 0 under META_BASE 0x00_4000_0000."""
    tree_key = bytes(range(0x10, 0x20))
    meta = 0x00_4000_0000
    child = counter_line([page_entry(1, 3), page_entry(1, 3)])
    assert child[:32].hex() == "01000000000080010000000000000000" "10000000000000180000000000000000"
    assert ctr_line_addr(meta, 0) == 0x00_C000_0000
    mac = tree_mac(tree_key, child, ctr_line_addr(meta, 0))
    assert mac.hex() == "67d565e6dcac60c6", mac.hex()
    print("worked example: counter line 0 MAC 67d565e6dcac60c6 matches")


def build(case):
    name, win_page, pages, meta_page, key_id, hwm, seed, first, count = case
    count = pages - first if count is None else count
    end = first + count
    whole = first == 0 and count == pages
    rng = random.Random(seed)
    key = rng.randbytes(16)
    tree_key = rng.randbytes(16)
    win = win_page * PAGE
    meta = meta_page * PAGE
    major = hwm + 1
    dram = {}

    # Data lines are encrypted zeros, tags gathered into MAC lines
    gcm = AESGCM(key)
    tags = []
    for line in range(first * 64, end * 64):
        addr = win + line * LINE
        iv = ((addr >> 6) << 62 | major << 7).to_bytes(12, "big")
        sealed = gcm.encrypt(iv, bytes(LINE), None)
        dram[addr] = sealed[:LINE]
        tags.append(sealed[LINE:LINE + 8])
    for mac_line in range(count * 8):
        dram[meta + (first * 8 + mac_line) * LINE] = b"".join(tags[8 * mac_line:8 * mac_line + 8])

    # Counter lines inside the region are written whole, a page outside the
    # window keeps a zero entry. A region page whose line holds another page
    # of the window outside the region is an edge page for the counter cache.
    edges = []
    child_macs = {}
    for index in range(ceil_div(pages, 2)):
        line_pages = [2 * index, 2 * index + 1]
        in_region = [first <= p < end for p in line_pages]
        in_window = [p < pages for p in line_pages]
        if inside(0, index, pages, first, end):
            entries = [page_entry(major, key_id) if in_window[j] else 0 for j in range(2)]
            block = counter_line(entries)
            addr = ctr_line_addr(meta, index)
            dram[addr] = block
            child_macs[index] = tree_mac(tree_key, block, addr)
        else:
            for j in range(2):
                if in_region[j] and in_window[1 - j] and not in_region[1 - j]:
                    edges.append(line_pages[j])

    # Levels 1 to 6: a node is built when it lies inside the region, and
    # children outside the window stay zero. A child whose parent is not
    # built goes to the walker with its MAC.
    top = []
    walks = []
    level_count = ceil_div(pages, 2)
    for level in range(1, TOP_LEVEL + 1):
        level_count = ceil_div(level_count, 8)
        nodes = {}
        for index in range(level_count):
            if inside(level, index, pages, first, end):
                children = [child_macs.get(8 * index + c, bytes(8)) for c in range(8)]
                nodes[index] = b"".join(children)
        for index in sorted(child_macs):
            if index // 8 not in nodes:
                walks.append((level - 1, index, child_macs[index]))
        child_macs = {index: tree_mac(tree_key, node, node_addr(meta, level, index))
                      for index, node in nodes.items()}
        if level <= DRAM_LEVELS:
            for index, node in nodes.items():
                dram[node_addr(meta, level, index)] = node
        elif whole:
            for index in range(L6_NODES):
                top.append((level, index, nodes.get(index, bytes(LINE))))
        else:
            for index, node in nodes.items():
                top.append((level, index, node))
    if whole:
        root = b"".join(child_macs.get(index, bytes(8)) for index in range(ROOT_ENTRIES))
        top.append((0, 0, root))
    else:
        for index in sorted(child_macs):
            walks.append((TOP_LEVEL, index, child_macs[index]))

    out = [f"// generated by dv/gen/gen_init_cases.py: case {name}",
           f"0 {win_page:x} {pages:x} {meta_page:x} {key_id:x} {hwm:x} {key.hex()} {tree_key.hex()}",
           f"4 {first:x} {count:x}"]
    for addr in sorted(dram):
        out.append(f"1 {addr:x} {int.from_bytes(dram[addr], 'little'):0128x}")
    for level, index, node in top:
        out.append(f"2 {level:x} {index:x} {int.from_bytes(node, 'little'):0128x}")
    for level, index, mac in walks:
        out.append(f"3 {level:x} {index:x} {mac.hex()}")
    for page in edges:
        out.append(f"5 {page:x}")
    path = os.path.join(OUT_DIR, f"{name}.hex")
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"wrote {os.path.relpath(path)}: {len(dram)} lines, {len(top)} on-chip nodes, "
          f"{len(walks)} walks, edge pages {edges}")


def main():
    check_worked_example()
    for case in CASES:
        build(case)


if __name__ == "__main__":
    main()
