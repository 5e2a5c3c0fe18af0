#!/usr/bin/env python3
"""Write counter-line steps with their expected outcome for the counter update testbench."""
import os
import random

OUT_PATH = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "ctr_update.hex")

LINES = 64
ENTRIES = 14
MINOR_MAX = 127
HIGH_MAX = 63


class CounterLine:
    """Both pages of a counter line without major and key ID, kept as the specification's fields."""

    def __init__(self):
        self.base = [0, 0]
        self.written = [[0] * LINES for _ in range(2)]
        # Extension entry j as [page, line, high], free while high is zero
        self.ext = [[0, 0, 0] for _ in range(ENTRIES)]

    def copy(self):
        other = CounterLine()
        other.base = list(self.base)
        other.written = [list(w) for w in self.written]
        other.ext = [list(e) for e in self.ext]
        return other

    def entry_of(self, page, line):
        for j, (p, i, high) in enumerate(self.ext):
            if high != 0 and p == page and i == line:
                return j
        return None

    def delta(self, page, line):
        j = self.entry_of(page, line)
        high = self.ext[j][2] if j is not None else 0
        return high * 2 + self.written[page][line]

    def minor(self, page, line):
        return self.base[page] + self.delta(page, line)

    def uneven(self, page):
        return any(high != 0 and p == page for p, _, high in self.ext)

    def used(self):
        return sum(1 for e in self.ext if e[2] != 0)

    def check(self):
        """The rules of the specification's counter line section."""
        named = set()
        for p, i, high in self.ext:
            if high == 0:
                assert p == 0 and i == 0, "free entry not all zeros"
                continue
            assert (p, i) not in named, "two entries name one line"
            named.add((p, i))
            assert high * 2 + self.written[p][i] >= 2
        for page in range(2):
            for line in range(LINES):
                assert self.minor(page, line) <= MINOR_MAX

    # Pack like ume_ctr_update's ports: written as 64-bit masks, extension entry j at bits 13j
    def written_hex(self, page):
        return f"{sum(b << i for i, b in enumerate(self.written[page])):016x}"

    def ext_hex(self):
        value = 0
        for j, (p, i, high) in enumerate(self.ext):
            value |= (high | i << 6 | p << 12) << (13 * j)
        return f"{value:046x}"

    def state_hex(self):
        return (f"{self.written_hex(0)} {self.written_hex(1)} {self.base[0]:02x} "
                f"{self.base[1]:02x} {self.ext_hex()}")


def step(ctr, page, line):
    """One increment of line of page, in the order of the specification's counter updates."""
    out = ctr.copy()
    result = {"limit": 0, "full": 0, "rebase": 0, "uneven": 0, "flat": 0}
    minor = ctr.minor(page, line)
    delta = ctr.delta(page, line)
    result["minor"] = minor

    # Overflow, limit cause first
    limit = minor == MINOR_MAX
    full = delta % 2 == 1 and ctr.entry_of(page, line) is None and ctr.used() == ENTRIES
    if limit or full:
        result["limit"] = int(limit)
        result["full"] = int(full and not limit)
        result["minor_new"] = 0
        out.base[page] = 0
        out.written[page] = [0] * LINES
        for j, (p, _, high) in enumerate(out.ext):
            if high != 0 and p == page:
                out.ext[j] = [0, 0, 0]
        return out, result

    # Step the delta
    was_uneven = ctr.uneven(page)
    if out.written[page][line] == 0:
        out.written[page][line] = 1
    else:
        out.written[page][line] = 0
        j = out.entry_of(page, line)
        if j is None:
            j = next(k for k in range(ENTRIES) if out.ext[k][2] == 0)
            out.ext[j] = [page, line, 0]
        out.ext[j][2] += 1
        assert out.ext[j][2] <= HIGH_MAX
    stepped_uneven = out.uneven(page)

    # Rebase when no delta of the page is zero
    if all(out.delta(page, i) >= 1 for i in range(LINES)):
        result["rebase"] = 1
        out.base[page] += 1
        for i in range(LINES):
            d = out.delta(page, i)
            if out.written[page][i] == 1:
                out.written[page][i] = 0
            elif d >= 2:
                out.written[page][i] = 1
                j = out.entry_of(page, i)
                out.ext[j][2] -= 1
                if out.ext[j][2] == 0:
                    out.ext[j] = [0, 0, 0]
        if stepped_uneven and not out.uneven(page) and was_uneven:
            result["flat"] = 1

    if not was_uneven and out.uneven(page):
        result["uneven"] = 1
    result["minor_new"] = minor + 1
    for i in range(LINES):
        for p in range(2):
            if (p, i) != (page, line):
                assert out.minor(p, i) == ctr.minor(p, i), "a minor moved"
    assert out.minor(page, line) == minor + 1
    return out, result


class Writer:
    """Collect the records of every sequence and count the outcomes."""

    def __init__(self):
        self.rows = []
        self.seq = 0
        self.names = []
        self.totals = {"limit": 0, "full": 0, "rebase": 0, "uneven": 0, "flat": 0}

    def start(self, name):
        self.seq += 1
        self.names.append(name)
        self.first = True

    def write(self, ctr, page, line):
        """Step ctr, record the step and return the new state and outcome."""
        ctr.check()
        out, res = step(ctr, page, line)
        out.check()
        chain = 0 if self.first else 1
        self.first = False
        flags = (res["limit"] | res["full"] << 1 | res["rebase"] << 2 | res["uneven"] << 3
                 | res["flat"] << 4)
        # A chained step starts from the state of the step before, so its input is left out
        given = "" if chain else f" {ctr.state_hex()}"
        self.rows.append(f"{self.seq:02x} {chain:x} {page:x} {line:02x}{given} "
                         f"{res['minor']:02x} {res['minor_new']:02x} {flags:02x} "
                         f"{out.state_hex()}")
        for key in self.totals:
            self.totals[key] += res[key]
        return out, res


def example(wr):
    """The example of the specification's counter updates section, page 0."""
    wr.start("specification example")
    ctr = CounterLine()
    ctr, _ = wr.write(ctr, 0, 3)
    assert ctr.written[0][3] == 1 and ctr.minor(0, 3) == 1 and not ctr.uneven(0)
    ctr, res = wr.write(ctr, 0, 3)
    assert ctr.written[0][3] == 0 and ctr.ext[0] == [0, 3, 1] and ctr.minor(0, 3) == 2
    assert res["uneven"] == 1
    ctr, _ = wr.write(ctr, 0, 3)
    assert ctr.written[0][3] == 1 and ctr.ext[0] == [0, 3, 1] and ctr.minor(0, 3) == 3
    for rnd in range(2):
        if rnd == 1:
            ctr, _ = wr.write(ctr, 0, 3)
            assert ctr.delta(0, 3) == 3 and ctr.written[0][3] == 1
        for i in range(LINES):
            if i != 3:
                ctr, res = wr.write(ctr, 0, i)
                assert res["rebase"] == (1 if i == LINES - 1 else 0)
        # Line 3 had its written bit set before the rebase, so the rebase clears it too
        assert ctr.base[0] == rnd + 1 and ctr.delta(0, 3) == 2 and ctr.written[0] == [0] * LINES
        assert ctr.minor(0, 3) == 3 + rnd and ctr.ext[0] == [0, 3, 1]


def flat_passes(wr, page, other):
    """Whole-page passes over page until its overflow, the other page in a given state."""
    wr.start(f"flat passes on page {page}")
    ctr = other
    kept = ctr.copy()
    for rnd in range(1, 131):
        for i in range(LINES):
            ctr, res = wr.write(ctr, page, i)
            overflow = res["limit"] or res["full"]
            if rnd == 128 and i == 0:
                assert res["limit"] == 1 and res["minor"] == MINOR_MAX
            else:
                assert not overflow
            if rnd < 128:
                assert res["rebase"] == (1 if i == LINES - 1 else 0)
            assert not ctr.uneven(page)
    for i in range(LINES):
        assert ctr.minor(1 - page, i) == kept.minor(1 - page, i)
    assert [e for e in ctr.ext if e[2] and e[0] != page] == [e for e in kept.ext if e[2]]
    return ctr


def hot_line(wr, page, line, writes):
    """One line written repeatedly while the page's other lines stay cold."""
    wr.start(f"hot line {line} of page {page}")
    ctr = CounterLine()
    for n in range(1, writes + 1):
        ctr, res = wr.write(ctr, page, line)
        if n % 128 == 127:
            assert ctr.minor(page, line) == MINOR_MAX and ctr.ext[0][2] == HIGH_MAX
        if n % 128 == 0:
            assert res["limit"] == 1
        else:
            assert not res["limit"] and not res["full"]


def uneven_both(wr, rng):
    """Both pages uneven at once, then rebases that free entries of each page."""
    wr.start("both pages uneven, rebases free entries")
    ctr = CounterLine()
    hot = {0: [5, 17, 40], 1: [2, 33, 63, 9]}
    for rnd in range(6):
        for page in (0, 1):
            for line in hot[page]:
                ctr, _ = wr.write(ctr, page, line)
    assert ctr.uneven(0) and ctr.uneven(1)
    # Pass over each page except its hot lines until the hot lines are back at delta 0
    for page in (0, 1):
        flats = 0
        for rnd in range(6):
            for i in range(LINES):
                if i not in hot[page]:
                    ctr, res = wr.write(ctr, page, i)
                    flats += res["flat"]
                    last = max(set(range(LINES)) - set(hot[page]))
                    assert res["rebase"] == (1 if i == last else 0)
            assert ctr.uneven(page) == (rnd < 4)
        assert flats == 1 and all(ctr.delta(page, i) == 0 for i in hot[page])
        assert ctr.uneven(1 - page) == (page == 0)
    # Random mixing of both pages with some hot lines
    for _ in range(800):
        page = rng.randrange(2)
        line = rng.choice(hot[page]) if rng.random() < 0.3 else rng.randrange(LINES)
        ctr, _ = wr.write(ctr, page, line)


def rebase_frees(wr, rng):
    """Rebases that free one entry of several, then the page's last entry."""
    for page in (0, 1):
        wr.start(f"rebase frees entries of page {page}")
        for _ in range(3):
            ctr = CounterLine()
            wr.first = True
            # Entries of the other page first, so that this page's entries sit higher up
            for line in rng.sample(range(LINES), rng.randrange(6)):
                ctr, _ = wr.write(ctr, 1 - page, line)
                ctr, _ = wr.write(ctr, 1 - page, line)
            lines = rng.sample(range(LINES), 2)
            for _ in range(2):
                ctr, _ = wr.write(ctr, page, lines[0])
            for _ in range(3):
                ctr, _ = wr.write(ctr, page, lines[1])
            kept = ctr.copy()
            others = [i for i in range(LINES) if i not in lines]
            rng.shuffle(others)
            for i in others:
                ctr, res = wr.write(ctr, page, i)
            assert res["rebase"] == 1 and res["flat"] == 0 and ctr.uneven(page)
            for i in others:
                ctr, res = wr.write(ctr, page, i)
            assert res["rebase"] == 1 and res["flat"] == 1 and not ctr.uneven(page)
            for i in range(LINES):
                assert ctr.minor(1 - page, i) == kept.minor(1 - page, i)


def fill_entries(wr, ctr, lines):
    """Bring every (page, line) of lines to delta 2."""
    for page, line in lines:
        ctr, _ = wr.write(ctr, page, line)
        ctr, _ = wr.write(ctr, page, line)
    return ctr


def entries_full(wr, rng):
    """Fourteen lines two ahead over both pages, then a fifteenth overflows its page."""
    for split in (7, 0, 14):
        wr.start(f"entries full, {split} on page 0 and {14 - split} on page 1")
        ctr = CounterLine()
        lines0 = rng.sample(range(1, LINES), split)
        lines1 = rng.sample(range(LINES), 14 - split)
        ctr = fill_entries(wr, ctr, [(0, i) for i in lines0] + [(1, i) for i in lines1])
        assert ctr.used() == ENTRIES
        # Traffic on page 1 short of a rebase, so that it keeps its entries
        for i in range(LINES // 2):
            if i not in lines1:
                ctr, _ = wr.write(ctr, 1, i)
        kept = ctr.copy()
        free_line = next(i for i in range(LINES) if i not in lines0)
        ctr, res = wr.write(ctr, 0, free_line)
        assert not res["full"]
        ctr, res = wr.write(ctr, 0, free_line)
        assert res["full"] == 1 and res["limit"] == 0
        assert ctr.used() == 14 - split and not ctr.uneven(0) and ctr.base[0] == 0
        for i in range(LINES):
            assert ctr.minor(1, i) == kept.minor(1, i)
        # Both pages continue after the overflow
        for _ in range(200):
            page = rng.randrange(2)
            ctr, _ = wr.write(ctr, page, rng.randrange(LINES))


def limit_beats_full(wr, rng):
    """A line at minor 127 that also needs an entry while every entry is taken."""
    wr.start("limit wins over entries full")
    for _ in range(4):
        ctr = CounterLine()
        ctr.base[0] = MINOR_MAX - 1
        ctr.written[0] = [rng.randrange(2) for _ in range(LINES)]
        ctr.written[0][rng.randrange(1, LINES)] = 0
        ctr.written[0][0] = 1
        lines1 = rng.sample(range(LINES), ENTRIES)
        for j, line in enumerate(lines1):
            ctr.ext[j] = [1, line, rng.randrange(1, 20)]
        ctr.base[1] = rng.randrange(60)
        wr.first = True
        ctr, res = wr.write(ctr, 0, 0)
        assert res["limit"] == 1 and res["full"] == 0


def random_state(rng):
    """A counter line that meets the specification's rules, not always reached from reset."""
    ctr = CounterLine()
    count = rng.choice([0, rng.randrange(ENTRIES + 1), ENTRIES, ENTRIES])
    chosen = rng.sample([(p, i) for p in range(2) for i in range(LINES)], count)
    slots = rng.sample(range(ENTRIES), count)
    for page in range(2):
        ctr.base[page] = rng.choice([0, rng.randrange(MINOR_MAX + 1), MINOR_MAX - 2, MINOR_MAX])
        ctr.written[page] = [rng.randrange(2) for _ in range(LINES)]
        if rng.random() < 0.7:
            ctr.written[page][rng.randrange(LINES)] = 0
    for (page, line), j in zip(chosen, slots):
        room = MINOR_MAX - ctr.base[page] - ctr.written[page][line]
        if room < 2:
            continue
        ctr.ext[j] = [page, line, rng.randrange(1, room // 2 + 1)]
    for page in range(2):
        for line in range(LINES):
            if ctr.minor(page, line) > MINOR_MAX:
                ctr.written[page][line] = 0
    return ctr


def raised_state(rng):
    """A valid counter line whose stepped page has no delta at zero, which no sequence from reset
    reaches but the rules still cover."""
    ctr = random_state(rng)
    page = rng.randrange(2)
    ctr.base[page] = min(ctr.base[page], MINOR_MAX - 4)
    for line in range(LINES):
        if ctr.entry_of(page, line) is None:
            ctr.written[page][line] = 1
    return ctr, page


def random_steps(wr, seed):
    """Random single steps from random valid states."""
    rng = random.Random(seed)
    wr.start(f"random states, seed {seed}")
    for _ in range(1000):
        ctr = random_state(rng)
        page = rng.randrange(2)
        named = [(p, i) for p, i, h in ctr.ext if h and p == page]
        if named and rng.random() < 0.4:
            line = rng.choice(named)[1]
        else:
            line = rng.randrange(LINES)
        wr.first = True
        wr.write(ctr, page, line)
    for _ in range(200):
        ctr, page = raised_state(rng)
        wr.first = True
        wr.write(ctr, page, rng.randrange(LINES))


def random_sequence(wr, seed, steps):
    """A random sequence from reset with a few hot lines per page and bursts of passes."""
    rng = random.Random(seed)
    wr.start(f"random sequence, seed {seed}")
    ctr = CounterLine()
    hot = {p: rng.sample(range(LINES), rng.randrange(2, 12)) for p in range(2)}
    left = steps
    while left > 0:
        page = rng.randrange(2)
        mode = rng.random()
        if mode < 0.15:
            todo = [(page, i) for i in range(LINES)]
        elif mode < 0.6:
            todo = [(page, rng.choice(hot[page])) for _ in range(rng.randrange(1, 40))]
        else:
            todo = [(page, rng.randrange(LINES)) for _ in range(rng.randrange(1, 40))]
        for p, i in todo[:left]:
            ctr, _ = wr.write(ctr, p, i)
        left -= len(todo)
        if rng.random() < 0.05:
            hot[page] = rng.sample(range(LINES), rng.randrange(2, 16))


def main():
    wr = Writer()
    example(wr)
    flat_passes(wr, 0, CounterLine())
    other = CounterLine()
    rng = random.Random(7)
    for line in rng.sample(range(LINES), 9):
        for _ in range(rng.randrange(2, 30)):
            other, _ = step(other, 0, line)
    flat_passes(wr, 1, other)
    hot_line(wr, 0, 22, 200)
    hot_line(wr, 1, 63, 300)
    uneven_both(wr, random.Random(11))
    rebase_frees(wr, random.Random(14))
    entries_full(wr, random.Random(12))
    limit_beats_full(wr, random.Random(13))
    for seed in (21, 22):
        random_steps(wr, seed)
    for seed in (31, 32):
        random_sequence(wr, seed, 2500)

    with open(OUT_PATH, "w", encoding="ascii") as out:
        out.write("# generated by dv/gen/gen_ctr_update_cases.py from its own model of the "
                  "counter line\n")
        out.write(f"{len(wr.rows):x} {wr.seq:x}\n")
        out.write("\n".join(wr.rows) + "\n")
    for number, name in enumerate(wr.names, 1):
        print(f"gen_ctr_update_cases: sequence {number}: {name}")
    print(f"gen_ctr_update_cases: {len(wr.rows)} steps, " +
          ", ".join(f"{key} {count}" for key, count in wr.totals.items()))


if __name__ == "__main__":
    main()
