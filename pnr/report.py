#!/usr/bin/env python3
"""Layout figures"""

import re
import sys
from pathlib import Path

SIGNOFF_LINES = [
    ("die", r"die area (\S+) um2"),
    ("core", r"core area (\S+) um2"),
    ("cells", r"standard cells (\d+) area (\S+) um2"),
    ("macros", r"macros (\d+) area (\S+) um2"),
    ("utilization", r"utilization (\S+) %"),
    ("slack", r"corner (\S+) (setup|hold) worst slack (\S+) ps"),
    ("arrival", r"corner (\S+) (setup|hold) port reference arrival (\S+) ps"),
    ("reset_outputs", r"reset outputs (\d+)"),
    ("reset_timed", r"corner (\S+) reset-to-output (setup|hold) outputs timed (\d+)"),
    ("reset_slack", r"corner (\S+) reset-to-output (setup|hold) worst slack (\S+) ps"),
    ("unrouted", r"unrouted nets (\d+)"),
]


def fail(text):
    print(f"pnr report: FAILED: {text}")
    sys.exit(1)


def read_report(path):
    if not path.is_file():
        fail(f"report {path} is missing")
    return path.read_text().splitlines()


def number(text, what):
    try:
        return float(text)
    except ValueError:
        fail(f"cannot read {what} from '{text}'")


PER_CHECK = ("slack", "arrival", "reset_timed", "reset_slack")


def read_signoff(path):
    figures = {key: {} for key in PER_CHECK}
    for line in read_report(path):
        if not line.strip():
            continue
        for key, pattern in SIGNOFF_LINES:
            match = re.fullmatch(pattern, line.strip())
            if match:
                break
        else:
            fail(f"unreadable line in {path.name}: {line}")
        values = match.groups()
        if key in PER_CHECK:
            figures[key][(values[0], values[1])] = number(values[2], key)
        else:
            figures[key] = [number(value, key) for value in values]
    for key, _ in SIGNOFF_LINES:
        if key not in figures and key not in PER_CHECK:
            fail(f"no {key} line in {path.name}")
    return figures


# Count the router's violations, one 'violation type' line each
def read_drc(path):
    count = 0
    for line in read_report(path):
        if line.startswith("violation type"):
            count += 1
        elif line and not line[0].isspace() and not line.startswith("  "):
            fail(f"unreadable line in {path.name}: {line}")
    return count


def main():
    if len(sys.argv) not in (3, 4):
        fail("give the reports folder, the top module and optionally the corners")
    reports = Path(sys.argv[1])
    top = sys.argv[2]
    expected = sys.argv[3].split() if len(sys.argv) == 4 else ["WC", "BC"]
    figures = read_signoff(reports / "6_signoff.rpt")
    drc = read_drc(reports / "5_route_drc.rpt")

    corners = list(dict.fromkeys(corner for corner, _ in figures["slack"]))
    for corner in expected:
        if corner not in corners:
            fail(f"no slack at corner {corner}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                fail(f"no {check} slack at corner {corner}")
            if (corner, check) not in figures["arrival"]:
                fail(f"no port reference arrival for {check} at corner {corner}")

    # Require every output that a reset reaches to be timed from it
    reset_outputs = int(figures["reset_outputs"][0])
    if reset_outputs:
        for corner in corners:
            for check in ("setup", "hold"):
                timed = figures["reset_timed"].get((corner, check))
                if timed is None or (corner, check) not in figures["reset_slack"]:
                    fail(f"no reset-to-output {check} slack at corner {corner}")
                if int(timed) != reset_outputs:
                    fail(f"{int(timed)} of the {reset_outputs} outputs reached by a reset "
                         f"are timed for {check} at corner {corner}")

    # Print the figures
    cells, cell_area = figures["cells"]
    macros, macro_area = figures["macros"]
    print(f"pnr report: {top}")
    print(f"  die area          {figures['die'][0]:12.1f} um2")
    print(f"  core area         {figures['core'][0]:12.1f} um2")
    print(f"  standard cells    {cell_area:12.1f} um2 in {int(cells)} cells")
    print(f"  macros            {macro_area:12.1f} um2 in {int(macros)} macros")
    print(f"  utilization       {figures['utilization'][0]:12.1f} %")
    for corner in corners:
        setup = figures["slack"][(corner, "setup")]
        hold = figures["slack"][(corner, "hold")]
        print(f"  {corner} setup / hold  {setup:9.1f} / {hold:.1f} ps")
    for corner in corners:
        setup = figures["arrival"][(corner, "setup")]
        hold = figures["arrival"][(corner, "hold")]
        print(f"  {corner} port reference arrival, setup / hold  {setup:.1f} / {hold:.1f} ps")
    if reset_outputs:
        for corner in corners:
            setup = figures["reset_slack"][(corner, "setup")]
            hold = figures["reset_slack"][(corner, "hold")]
            print(f"  {corner} reset to outputs  {setup:.1f} / {hold:.1f} ps "
                  f"({reset_outputs} outputs)")
    else:
        print("  reset to outputs  no path")
    print(f"  DRC violations    {drc:12d}")
    print(f"  unrouted nets     {int(figures['unrouted'][0]):12d}")

    # Judge against the pass criteria
    faults = []
    faults += [f"negative {check} slack at {corner}"
               for (corner, check), slack in sorted(figures["slack"].items()) if slack < 0]
    faults += [f"negative reset-to-output {check} slack at {corner}"
               for (corner, check), slack in sorted(figures["reset_slack"].items()) if slack < 0]
    if drc:
        faults.append(f"{drc} DRC violations")
    if figures["unrouted"][0]:
        faults.append(f"{int(figures['unrouted'][0])} unrouted nets")
    if faults:
        fail(", ".join(faults))
    print("pnr report: passed")


if __name__ == "__main__":
    main()
