#!/usr/bin/env python3
# Line, branch and cover-point coverage

import concurrent.futures
import fnmatch
import hashlib
import heapq
import itertools
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BUILD", "build/cov")).resolve()
JOBS = max(1, int(os.environ.get("JOBS", os.cpu_count() or 2)))
TIMEOUT = int(os.environ.get("TEST_TIMEOUT", "900"))
FILTER = os.environ.get("TEST_FILTER", "")
LIMIT = 90.0
EXCLUSIONS = ROOT / "dv/cov/exclusions.txt"
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
BUILD_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--MAKEFLAGS", "OPT_FAST=-O1", "--MAKEFLAGS", "OPT_SLOW=-O0", "--MAKEFLAGS", "OPT_GLOBAL=-O1",
]

# Every coverage build samples the cover points and the clock-gate paths, so
# that all top-level tests share one build
COVER_DEFINES = ["UME_TB_COVER", "UME_TB_GATE_PATHS"]

start = time.monotonic()
print_lock = threading.Lock()
failures = []
verdicts = {"passed": 0, "known": 0, "failed": 0}


def say(text):
    with print_lock:
        print(f"coverage [{int(time.monotonic() - start):5d} s] {text}", flush=True)


def fail(text):
    failures.append(text)
    say("FAIL " + text)


# Print the last lines of a failing build or run, so that CI's output names the cause
def show_tail(log, lines=15):
    try:
        tail = log.read_text(errors="replace").splitlines()[-lines:]
    except OSError as error:
        tail = [f"cannot read {log}: {error}"]
    with print_lock:
        for line in tail:
            print(f"    | {line}", flush=True)


# Turn the exclusion list into a Verilator control file
def write_exclusions():
    control = ["`verilator_config"]
    for line in EXCLUSIONS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        pattern, text, reason = (field.strip() for field in line.split("|", 2))
        if not reason:
            fail(f"exclusion {pattern} has no reason")
        if text == "*":
            control.append(f'coverage_off -file "*{pattern}"')
            continue
        found = 0
        for path in sorted(ROOT.glob(pattern)):
            for number, source in enumerate(path.read_text().splitlines(), 1):
                if source.strip() == text:
                    control.append(f'coverage_off -file "*{path.relative_to(ROOT)}" -lines {number}')
                    found += 1
        if not found:
            fail(f"exclusion {pattern} | {text} matches no line")
    vlt = BUILD / "exclusions.vlt"
    vlt.write_text("\n".join(control) + "\n")
    say(f"{len(control) - 1} exclusions from {EXCLUSIONS.relative_to(ROOT)}")
    return vlt


# Expand a file list into sources, defines and run-time plusargs
def expand(flist, sources, defines, plusargs):
    for line in (ROOT / flist).read_text().splitlines():
        words = line.split("//")[0].split()
        while words:
            word = words.pop(0)
            if word == "-f":
                expand(words.pop(0), sources, defines, plusargs)
            elif word.startswith("+define+"):
                defines.extend(d for d in word[len("+define+"):].split("+") if d)
            elif word.startswith("+incdir+"):
                defines.append(word)
            elif word.startswith("+"):
                plusargs.append(word)
            elif word not in sources:
                sources.append(word)


# Read the known issues of the test target and of coverage alone
def known_issues():
    known = set()
    for known_path in (ROOT / "dv/known_issues.txt", ROOT / "dv/cov/known_issues.txt"):
        if known_path.exists():
            for line in known_path.read_text().splitlines():
                if line.strip() and not line.startswith("#"):
                    known.add(line.split()[0])
    return known


# Rank the top-level tests first, and the refetch races and random scenarios
# ahead of them, as the test target does
def rank(tests, name):
    if tests.parent.name != "top":
        return 3
    if "refetch_race" in name:
        return 0
    return 1 if "random" in name else 2


# Read every run of dv/**/tests.txt, as the test target does
def collect_runs():
    known = known_issues()
    runs = []
    for tests in sorted(ROOT.glob("dv/**/tests.txt")):
        for line in tests.read_text().splitlines():
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            name, top, flist, seeds = words[0], words[1], words[2], words[3:]
            if FILTER and not fnmatch.fnmatchcase(name, FILTER):
                continue
            sources, defines, plusargs = [], list(COVER_DEFINES), []
            expand(flist, sources, defines, plusargs)
            key = top + "_" + hashlib.sha1(
                " ".join(sorted(set(defines)) + sources).encode()).hexdigest()[:8]
            for seed in seeds:
                runs.append(dict(name=name, top=top, seed=seed, key=key, sources=sources,
                                 defines=sorted(set(defines)), plusargs=plusargs,
                                 known=name in known, rank=rank(tests, name)))
    return runs


# Compile Verilator's run-time library once for every testbench
def build_runtime(vlt):
    folder = BUILD / "obj" / "runtime"
    stub = BUILD / "runtime_stub.sv"
    stub.write_text("module runtime_stub;\n  initial #1 $finish;\nendmodule\n")
    log = BUILD / "logs" / "build_runtime.log"
    command = [VERILATOR, *BUILD_FLAGS, "--Mdir", str(folder), "-j", str(JOBS), str(vlt), str(stub)]
    with open(log, "w") as out:
        subprocess.call(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    objects = [o for o in folder.glob("verilated*.o")]
    say(f"built {len(objects)} run-time objects")
    return objects


# Build one testbench with coverage, once for all its runs
def build(key, run, jobs, vlt, runtime=()):
    folder = BUILD / "obj" / key
    folder.mkdir(parents=True, exist_ok=True)
    for obj in runtime:
        shutil.copy2(obj, folder / obj.name)
    log = BUILD / "logs" / f"build_{key}.log"
    command = [VERILATOR, *BUILD_FLAGS, "--top-module", run["top"], "--Mdir", str(folder),
               "-j", str(jobs), str(vlt)]
    command += ["+define+" + d if not d.startswith("+") else d for d in run["defines"]]
    command += run["sources"]
    began = time.monotonic()
    with open(log, "w") as out:
        rc = subprocess.call(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    binary = folder / ("V" + run["top"])
    if rc != 0 or not binary.exists():
        fail(f"build {key} rc {rc}, see {log}")
        show_tail(log)
        return None
    say(f"built {key} in {int(time.monotonic() - began)} s")
    # Keep only the binary: the precompiled headers and objects of 50
    # testbenches fill about 9 GB
    for item in folder.iterdir():
        if item != binary and item.is_file():
            item.unlink()
    return binary


# Run one test and seed with its own coverage file
def run_one(run, binary):
    tag = f"{run['name']}.{run['seed']}"
    log = BUILD / "logs" / f"{tag}.log"
    data = BUILD / "data" / f"{tag}.dat"
    data.unlink(missing_ok=True)
    command = [str(binary), f"+verilator+seed+{run['seed']}", "+verilator+error+limit+100",
               f"+verilator+coverage+file+{data}", *run["plusargs"]]
    began = time.monotonic()
    try:
        with open(log, "w") as out:
            rc = subprocess.call(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                 timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        rc = "timeout"
    seconds = int(time.monotonic() - began)
    passed = rc == 0 and re.search(r"^TEST PASSED", log.read_text(errors="replace"), re.M)
    # Verilator aborts on a stop after an error. Any other signal is a crash.
    crashed = rc == "timeout" or (isinstance(rc, int) and rc < 0 and rc != -signal.SIGABRT)
    verdicts["passed" if passed and data.exists() else "known" if run["known"] and not crashed
             else "failed"] += 1
    if passed and data.exists():
        say(f"PASS {run['name']} seed {run['seed']} ({seconds} s)")
    elif crashed:
        fail(f"{run['name']} seed {run['seed']} crashed (rc {rc}), see {log}")
        show_tail(log)
    elif passed:
        fail(f"{run['name']} seed {run['seed']} passed but wrote no coverage data")
    elif run["known"]:
        say(f"known issue: {run['name']} seed {run['seed']} fails as listed ({seconds} s)")
    else:
        fail(f"{run['name']} seed {run['seed']} failed (rc {rc}), see {log}")
        show_tail(log)
    return data if data.exists() else None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Read the merged database's records as (fields, count)
def records(merged):
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            yield (dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item),
                   int(match.group(2)))


def rtl_file(path):
    path = os.path.relpath(path, ROOT) if path.startswith("/") else path
    return path if path.startswith("rtl/") and not path.startswith("rtl/models/") else None


# Lines from the info output, branches from the database, each counted once
# however many instances and testbenches hold it
def report_rtl(info, merged):
    files = {}
    source = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = rtl_file(line[3:])
            source = files.setdefault(path, ({}, {})) if path else None
        elif source is not None and line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            source[0][number] = max(source[0].get(number, 0), int(count))
    for fields, count in records(merged):
        path = rtl_file(fields.get("f", ""))
        if fields.get("t") == "branch" and path:
            branches = files.setdefault(path, ({}, {}))[1]
            key = (fields["l"], fields.get("n"), fields.get("o"))
            branches[key] = max(branches.get(key, 0), count)
    if not files:
        fail("no RTL records in the coverage data")
        return

    # Report per module, per unit and in total
    units = {}
    say("per module: lines hit/total %, branches hit/total %")
    for path in sorted(files):
        lines, branches = files[path]
        figures = [sum(1 for c in lines.values() if c), len(lines),
                   sum(1 for c in branches.values() if c), len(branches)]
        unit = path.split("/")[1] if path.count("/") > 1 else "top"
        total = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate(figures):
            total[index] += value
        say(f"  {Path(path).stem:24s} {unit:7s} " + row(figures))
    grand = [sum(u[i] for u in units.values()) for i in range(4)]
    say("per unit: lines hit/total %, branches hit/total %")
    for unit in sorted(units):
        say(f"  {unit:32s} " + row(units[unit]))
    say(f"  {'total':32s} " + row(grand))
    for name, hit, count in (("line", grand[0], grand[1]), ("branch", grand[2], grand[3])):
        if percent(hit, count) < LIMIT:
            fail(f"total {name} coverage {percent(hit, count):.1f}% is under {LIMIT:.0f}%")


# Check every cover point of the test plan in the merged database
def report_cover(merged):
    plan = (ROOT / "doc/test_plan.rst").read_text()
    section = plan.split("Coverage and cover points")[-1]
    points = re.findall(r"^   \* - ``(cp_[a-z0-9_]+)``", section, re.M)
    if not points:
        fail("no cover points found in the test plan")
        return
    bins = {}
    for fields, count in records(merged):
        parts = fields.get("h", "").split(".")
        if fields.get("t") == "covergroup" and len(parts) >= 3:
            point = bins.setdefault(parts[1], {})
            key = ".".join(parts[2:])
            point[key] = point.get(key, 0) + count
    known = known_issues()
    say("cover points: bins hit/total")
    for point in points:
        if point not in bins:
            fail(f"cover point {point} is not in the coverage data")
            continue
        missed = [name for name, count in bins[point].items() if not count]
        hit = len(bins[point]) - len(missed)
        say(f"  {point:28s} {hit:3d}/{len(bins[point]):<3d}" +
            (" missed: " + " ".join(sorted(missed)) if missed else ""))
        if missed and point in known:
            say(f"known issue: cover point {point} has bins never hit, as listed")
        elif missed:
            fail(f"cover point {point} has bins never hit")


def report_end():
    say(f"finished in {int(time.monotonic() - start)} s with {len(failures)} failures")
    print(f"coverage: {verdicts['known']} known-issue runs failed")
    for text in failures:
        print("coverage: FAIL " + text)
    print(f"coverage: {verdicts['passed']} passed, {verdicts['failed']} failed")
    return 1 if failures else 0


def row(figures):
    return (f"{figures[0]:6d}/{figures[1]:<6d} {percent(figures[0], figures[1]):5.1f}%   "
            f"{figures[2]:6d}/{figures[3]:<6d} {percent(figures[2], figures[3]):5.1f}%")


def main():
    for sub in ("obj", "logs", "data"):
        (BUILD / sub).mkdir(parents=True, exist_ok=True)
    vlt = write_exclusions()
    runs = collect_runs()
    if not runs:
        print("coverage: no tests found")
        return 1
    groups = {}
    for run in runs:
        groups.setdefault(run["key"], []).append(run)
    say(f"{len(runs)} runs of {len(groups)} testbenches on {JOBS} jobs")

    # Build the largest testbench first, then the rest, and run each as it is built
    order = sorted(groups, key=lambda k: -len(groups[k][0]["sources"]))
    run_pool = concurrent.futures.ThreadPoolExecutor(JOBS)
    run_futures = []

    # Each free job takes the best-ranked waiting run, so that the top-level
    # runs overtake unit runs that were queued while the top level was built
    waiting = []
    sequence = itertools.count()
    queue_lock = threading.Lock()

    def run_next():
        with queue_lock:
            _, _, run, binary = heapq.heappop(waiting)
        return run_one(run, binary)

    def build_and_queue(key, jobs, runtime=()):
        binary = build(key, groups[key][0], jobs, vlt, runtime)
        if binary:
            for run in groups[key]:
                with queue_lock:
                    heapq.heappush(waiting, (run["rank"], next(sequence), run, binary))
                run_futures.append(run_pool.submit(run_next))

    with concurrent.futures.ThreadPoolExecutor(JOBS) as build_pool:
        build_pool.submit(build_and_queue, order[0], JOBS)
        runtime = build_runtime(vlt)
        for key in order[1:]:
            build_pool.submit(build_and_queue, key, 2, runtime)
    datas = [f.result() for f in run_futures]
    run_pool.shutdown()
    datas = [str(d) for d in datas if d]
    if not datas:
        fail("no coverage data")
        return report_end()

    # Merge with the coverage tool and read its results back
    say(f"merging {len(datas)} coverage files")
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    subprocess.run([VERILATOR_COVERAGE, "--write", str(merged), *datas], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([VERILATOR_COVERAGE, "--write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([VERILATOR_COVERAGE, "--annotate", str(BUILD / "annotate"),
                    "--annotate-points", str(merged)], cwd=ROOT, stdout=subprocess.DEVNULL)
    report_rtl(info, merged)
    report_cover(merged)
    return report_end()


if __name__ == "__main__":
    sys.exit(main())
