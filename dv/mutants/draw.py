#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv.

Usage: draw.py UNIT TESTS COUNT [SEED] [--since REV]

TESTS is one test name or a comma-separated list; a mutant is killed when
any of them fails. With --since, only the lines that changed since REV are
candidates, so that a later draw lands on the lines a feature changed.

Candidate lines of the unit's RTL (rtl/<unit>/*.sv, assertions and
declarations left out) are split into control and data lines, shuf picks
from each with a fixed random source, and each picked line gets the first
operator of the fixed list that applies to it. Rows are only ever added.
"""
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r" \+ 1'b1", " - 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|hold|pending|_en\b|count)|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic\b|"
                  r"genvar|function|endfunction|assert|assume|cover|property|endproperty|end\b|begin\b|"
                  r"else\s*begin\s*$|always|initial|for\s*\()|\$(error|fatal|display)|\|->|\|=>")


def changed_lines(unit, since):
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", os.path.join("rtl", unit)],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first, count = int(hunk.group(1)), int(hunk.group(2) or "1")
            lines.update((path, number) for number in range(first, first + count))
    return lines


def taken_lines():
    if not os.path.exists(TABLE):
        return set()
    with open(TABLE) as handle:
        rows = [line.split("\t") for line in handle.read().splitlines()[1:] if line]
    return {(row[2], int(row[3])) for row in rows}


def candidates(unit, since=None):
    folder = os.path.join(ROOT, "rtl", unit)
    changed = changed_lines(unit, since) if since else None
    taken = taken_lines()
    rows = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join("rtl", unit, name)
        in_assertions = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if re.search(r"\bassert\b|\bproperty\b", text):
                    in_assertions = True
                if in_assertions or SKIP.search(text) or not text.strip():
                    continue
                if (path, number) in taken or (changed is not None and (path, number) not in changed):
                    continue
                code = text.split("//")[0]
                for pattern, _ in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((path, number, kind, code.rstrip("\n")))
                        break
    return rows


def mutate(code):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            old = code.strip()
            new = (code[:match.start()] + replacement + code[match.end():]).strip()
            return old, new
    return None


def shuf(lines, count, seed):
    if count <= 0 or not lines:
        return []
    source = os.path.join(ROOT, "build", "mutants", f"seed.{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    args = sys.argv[1:]
    since = None
    if "--since" in args:
        at = args.index("--since")
        since = args[at + 1]
        del args[at:at + 2]
    unit, test, count = args[0], args[1], int(args[2])
    seed = args[3] if len(args) > 3 else unit
    rows = candidates(unit, since)
    keys = {f"{path}:{number}": (path, number, kind, code) for path, number, kind, code in rows}
    control = [k for k, v in keys.items() if v[2] == "control"]
    data = [k for k, v in keys.items() if v[2] == "data"]
    want_control = (count + 1) // 2
    picked = shuf(control, want_control, seed + ":control")
    picked += shuf(data, count - len(picked), seed + ":data")
    if not os.path.exists(TABLE):
        with open(TABLE, "w") as handle:
            handle.write(HEADER)
    with open(TABLE) as handle:
        existing = [line for line in handle.read().splitlines()[1:] if line]
    next_id = max((int(line.split("\t")[0][1:]) for line in existing), default=0) + 1
    with open(TABLE, "a") as handle:
        for key in picked:
            path, number, kind, code = keys[key]
            old, new = mutate(code)
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
            print(f"drew M{next_id:02d} {path}:{number} ({kind})")
            next_id += 1


if __name__ == "__main__":
    main()
