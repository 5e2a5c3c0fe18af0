#!/usr/bin/env python3
"""Write pages before and after a minor-overflow re-encryption."""
import os
import random

from cryptography.hazmat.primitives.ciphers.aead import AESGCM

OUT_DIR = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")

LINE = 64
LINES = 64
MAJOR_MAX = (1 << 55) - 1
MINOR_MAX = 127
EXT_ENTRIES = 14

# Counter line fields as the specification's "Counter line" gives them
ENTRY_BITS = 132
EXT_BASE = 264
EXT_BITS = 13

# name, window base page, page index, key ID, old major, overflowing line,
# overflow cause, base of the page, lines of the page with an entry, seed
CASES = [
    ("reenc_a", 0x40000, 3, 5, None, None, "limit", None, 9, 11),
    ("reenc_b", 0x7FF00, 0x3FFFF, 63, MAJOR_MAX - 2, 63, "limit", 0, 14, 12),
    ("reenc_c", 0x00000, 0, 0, 1, 0, "limit", 20, 4, 13),
    ("reenc_d", 0x00100, 0x2A, 17, None, None, "full", None, 6, 14),
]


def iv(addr, major, minor):
    return ((addr >> 6) << 62 | major << 7 | minor).to_bytes(12, "big")


def seal(gcm, addr, major, minor, plain):
    sealed = gcm.encrypt(iv(addr, major, minor), plain, None)
    return sealed[:LINE], sealed[LINE:LINE + 8]


def lanes(data):
    """A line as line_t: byte k in bits 8k+7:8k."""
    return f"{int.from_bytes(data, 'little'):0128x}"


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def pack_line(entries, ext):
    """Pack two page entries and the extension into a 512-bit counter line."""
    value = 0
    for sel, (major, key_id, base, written) in enumerate(entries):
        entry = major | key_id << 55 | base << 61 | written << 68
        value |= entry << (ENTRY_BITS * sel)
    for j, (page, line, high) in enumerate(ext):
        value |= (high | line << 6 | page << 12) << (EXT_BASE + EXT_BITS * j)
    return value


def decode_minors(value, sel):
    """Minors of one page of a counter line: base + {high, written bit}."""
    entry = field(value, ENTRY_BITS * sel, ENTRY_BITS)
    base = field(entry, 61, 7)
    written = field(entry, 68, 64)
    high = [0] * LINES
    for j in range(EXT_ENTRIES):
        ext = field(value, EXT_BASE + EXT_BITS * j, EXT_BITS)
        if field(ext, 0, 6) != 0 and field(ext, 12, 1) == sel:
            high[field(ext, 6, 6)] = field(ext, 0, 6)
    return [base + (high[i] << 1 | field(written, i, 1)) for i in range(LINES)]


def page_state(rng, skip, cause, base, uneven):
    """Deltas of the overflowing page, and the lines that hold entries."""
    others = [i for i in range(LINES) if i != skip]
    # One line stays at delta 0, or the page would have rebased
    cold = rng.choice(others)
    deltas = [rng.randrange(2) for _ in range(LINES)]
    deltas[cold] = 0
    spread = [i for i in others if i != cold]
    rng.shuffle(spread)
    if cause == "limit":
        # The overflowing line is at 127, the others anywhere up to it
        deltas[skip] = MINOR_MAX - base
        hot = [skip] + spread[:uneven - 1]
        for i in hot[1:]:
            deltas[i] = rng.choice([2, 3, MINOR_MAX - base, rng.randrange(2, MINOR_MAX - base + 1)])
    else:
        # The overflowing line needs its first entry and none is free
        deltas[skip] = 1
        hot = spread[:uneven]
        for i in hot:
            deltas[i] = rng.randrange(2, MINOR_MAX - base + 1)
    return deltas, hot


def build(case):
    name, win_page, page, key_id, major, skip, cause, base, uneven, seed = case
    rng = random.Random(seed)
    key = rng.randbytes(16)
    if major is None:
        major = rng.randrange(1, 1 << 40)
    if skip is None:
        skip = rng.randrange(1, LINES - 1)
    if base is None:
        base = rng.randrange(MINOR_MAX - 40)
    new_major = major + 1
    gcm = AESGCM(key)
    addr_base = (win_page + page) * 4096
    sel = page & 1

    # Build the page's entry and the extension, the rest taken by the other page
    deltas, hot = page_state(rng, skip, cause, base, uneven)
    written = sum((deltas[i] & 1) << i for i in range(LINES))
    ext = [(sel, i, deltas[i] >> 1) for i in hot]
    if cause == "full":
        free_lines = rng.sample(range(LINES), EXT_ENTRIES - len(ext))
        ext += [(1 - sel, i, rng.randrange(1, 64)) for i in free_lines]
    else:
        free_lines = rng.sample(range(LINES), rng.randrange(EXT_ENTRIES - len(ext) + 1))
        ext += [(1 - sel, i, rng.randrange(1, 64)) for i in free_lines]
    rng.shuffle(ext)
    ext += [(0, 0, 0)] * (EXT_ENTRIES - len(ext))
    entries = [None, None]
    entries[sel] = (major, key_id, base, written)
    entries[1 - sel] = (rng.randrange(1, 1 << 40), rng.randrange(64), rng.randrange(100),
                        rng.getrandbits(64))
    ctr = pack_line(entries, ext)
    minors = decode_minors(ctr, sel)

    # Check the state against the overflow rules before using it
    used = sum(1 for e in ext if e[2] != 0)
    assert max(minors) <= MINOR_MAX and min(deltas) == 0
    if cause == "limit":
        assert minors[skip] == MINOR_MAX
    else:
        assert used == EXT_ENTRIES and deltas[skip] == 1 and minors[skip] < MINOR_MAX

    rows = []
    for line in range(LINES):
        addr = addr_base + line * LINE
        plain = rng.randbytes(LINE)
        if line == skip:
            # The overflowing write has already gone out under the new counter
            old_text, old_tag = seal(gcm, addr, new_major, 0, plain)
            new_text, new_tag = old_text, old_tag
        else:
            old_text, old_tag = seal(gcm, addr, major, minors[line], plain)
            new_text, new_tag = seal(gcm, addr, new_major, 0, plain)
        rows.append(f"{line:02x} {minors[line]:02x} {lanes(old_text)} {old_tag.hex()} "
                    f"{lanes(new_text)} {new_tag.hex()}")

    path = os.path.join(OUT_DIR, name + ".hex")
    with open(path, "w", encoding="ascii") as out:
        out.write("# generated by dv/gen/gen_reenc_cases.py from Python cryptography's AESGCM, "
                  f"{'minor-limit' if cause == 'limit' else 'entries-full'} overflow\n")
        out.write(f"{win_page:07x} {page:06x} {key_id:02x} {key.hex()} {major:014x} "
                  f"{new_major:014x} {skip:02x}\n")
        out.write("\n".join(rows) + "\n")
    print(f"gen_reenc_cases: {name}, page {page:#x}, overflowing line {skip} by the {cause} "
          f"cause, base {base}, {used} entries used, minors {min(minors)} to {max(minors)}")


def main():
    os.makedirs(OUT_DIR, exist_ok=True)
    for case in CASES:
        build(case)


if __name__ == "__main__":
    main()
