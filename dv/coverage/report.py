#!/usr/bin/env python3
# Merges the coverage data of every build with verilator_coverage and reports line and branch coverage per
# RTL unit, the cover points and control-state toggles; fails below target, on a missed cover point,
# on missing or unreadable data.

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET = 90.0  # percent of lines and of branches (requirements: verification and sign-off)
COVER_MODULE = "pyl2_cover_points"
# Control state (doc/coverage.rst): flops (names ending in _q) whose name says FSM state, valid or
# occupancy bit, or counter/pointer; toggle points of signals up to the coverage build's max width
CONTROL = re.compile(r"(^|_)(state|vstate|phase|valid|live|open|pend|pending|busy|inflight|in_flight|"
                     r"outstanding|count|counter|credits|ptr|head|tail|beat|left|age|budget)_q$")
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_known  # noqa: E402  the known-failing runs, as make test reads them


def read_listed_shortfalls():
    with open(os.path.join(ROOT, "doc", "known_issues.rst")) as f:
        return set(re.findall(r"``coverage:([\w]+)``", f.read()))


def read_exclusions(path):
    # rows anchored on source text, so that edits above a range move it along; a stale anchor fails
    rows, problems = [], []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{os.path.basename(path)}:{number}"
            cols = [c.strip() for c in text.split(" | ")]
            if len(cols) != 5 or not all(cols) or cols[1] not in ("line", "branch", "*"):
                problems.append(f"{where}: need file | kind | first text | last text or - | reason")
                continue
            rel, kind, first, last, reason = cols
            m = re.match(r"^(.*?)\s+#(\d+)$", first)
            first, nth = (m.group(1), int(m.group(2))) if m else (first, 0)
            source = os.path.join(ROOT, rel)
            if not os.path.exists(source):
                problems.append(f"{where}: no file {rel}")
                continue
            with open(source, errors="replace") as src:
                lines = [t.strip() for t in src]
            starts = [i for i, t in enumerate(lines) if t.startswith(first)]
            if not starts or (nth == 0 and len(starts) > 1) or nth > len(starts):
                problems.append(f"{where}: {len(starts)} lines of {rel} start with '{first}'"
                                f"{f', need a #{nth}th' if nth else ', need exactly one'}")
                continue
            start = starts[(nth or 1) - 1]
            end = start if last == "-" else next((i for i in range(start, len(lines))
                                                  if lines[i].startswith(last)), None)
            if end is None:
                problems.append(f"{where}: no line starting with '{last}' after line {start + 1} of {rel}")
                continue
            rows.append(dict(file=rel, first=start + 1, last=end + 1, kind=kind, reason=reason, where=where,
                             used=0))
    return rows, problems


def read_points(merged):
    # point key (file, line, column, kind, comment) -> count summed over instances and builds;
    # toggles: (file, register, bit) -> [0->1 count, 1->0 count] of control-state flops
    points = collections.Counter()
    covers = collections.Counter()
    toggles = collections.defaultdict(lambda: [0, 0])
    unparsed = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, errors="replace") as f:
        for number, text in enumerate(f, 1):
            text = text.rstrip("\n")
            m = pattern.match(text)
            if not m:
                if not text.startswith("# SystemC::Coverage"):
                    unparsed.append(f"{os.path.basename(merged)}:{number}: {text[:80]}")
                continue
            fields = dict(item.split("\x02", 1) for item in m.group(1).split("\x01") if "\x02" in item)
            count = int(m.group(2))
            path = fields.get("f", "")
            kind = fields.get("t")
            if kind == "user" and fields.get("page", "").endswith("/" + COVER_MODULE):
                covers[fields["o"]] += count
                continue
            if "/rtl/" not in path:
                continue
            rel = "rtl/" + path.split("/rtl/", 1)[1]
            if kind == "toggle":
                t = re.match(r"^([\w.$]+?)((?:\[\d+\])*)(?:\.[\w.\[\]]+)?:([01])->([01])$", fields.get("o", ""))
                if not t:
                    unparsed.append(f"toggle point '{fields.get('o', '')}' of {rel}")
                    continue
                if CONTROL.search(t.group(1)):
                    bit = fields["o"].rsplit(":", 1)[0][len(t.group(1)):]
                    toggles[(rel, t.group(1), bit)][t.group(3) == "1"] += count
                continue
            if kind not in ("line", "branch"):
                continue
            points[(rel, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))] += count
    return points, covers, toggles, unparsed


def excluded(key, exclusions):
    rel, line, _, kind, _ = key
    for row in exclusions:
        if rel == row["file"] and row["first"] <= line <= row["last"] and row["kind"] in ("*", kind):
            row["used"] += 1
            return True
    return False


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", required=True, help="coverage build root: <build>/tb/logs/*.dat")
    ap.add_argument("--builds", required=True, help="space-separated build names that must have data")
    ap.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    args = ap.parse_args()
    failures = []

    # each test run writes <test>.s<seed>.log and .dat; a run with a log and no data is missing
    # data (a crash or a wall-clock time-out) and fails, unless make test lists it as known failing
    known = read_known()
    files = []
    for build in args.builds.split():
        logs = os.path.join(args.data, build, "tb", "logs")
        found = sorted(glob.glob(os.path.join(logs, "*.dat")))
        if not found:
            failures.append(f"no coverage data for build {build}")
        files += found
        for log in sorted(glob.glob(os.path.join(logs, "*.log"))):
            if os.path.exists(log[:-4] + ".dat"):
                continue
            test = os.path.basename(log).rsplit(".s", 1)[0]
            if f"{test}@{build}" in known or f"{test}@all" in known:
                print(f"no coverage data from {build}/{os.path.basename(log)[:-4]} (listed as known failing)")
            else:
                failures.append(f"no coverage data from {build}/{os.path.basename(log)[:-4]}")
    if not files:
        print("FAIL coverage: no coverage data at all")
        return 1

    merged = os.path.join(args.data, "merged.dat")
    annotate = os.path.join(args.data, "annotated")
    for cmd in (["verilator_coverage", "--write", merged] + files,
                ["verilator_coverage", "--write-info", os.path.join(args.data, "merged.info"), merged],
                ["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged]):
        if subprocess.call(cmd, stdout=subprocess.DEVNULL) != 0:
            print(f"FAIL coverage: {cmd[0]} {cmd[1]} failed")
            return 1

    shortfalls = []  # (name, text): below target or a cover point not hit
    exclusions, problems = read_exclusions(args.exclusions)
    failures += [f"exclusion {item}" for item in problems]
    points, covers, toggles, unparsed = read_points(merged)
    failures += [f"unparsed line {item}" for item in unparsed[:20]]
    if len(unparsed) > 20:
        failures.append(f"{len(unparsed) - 20} more unparsed lines")
    totals = collections.defaultdict(lambda: [0, 0])  # (unit, kind) -> [hit, all]
    missed = []
    for key, count in sorted(points.items()):
        if excluded(key, exclusions):
            continue
        rel, line, _, kind, comment = key
        unit = rel.split("/")[1]
        for group in (unit, "all"):
            totals[(group, kind)][1] += 1
            totals[(group, kind)][0] += count > 0
        if count == 0:
            missed.append(f"{rel}:{line} {kind} {comment}")

    with open(os.path.join(args.data, "missed.txt"), "w") as f:
        f.write("\n".join(missed) + "\n")

    def percent(group, kind):
        hit, total = totals[(group, kind)]
        return 100.0 * hit / total if total else 0.0

    units = sorted({g for g, _ in totals if g != "all"}) + ["all"]
    print(f"coverage of builds {args.builds} ({len(files)} test runs), target {TARGET:.0f} %")
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    for unit in units:
        cells = []
        for kind in ("line", "branch"):
            hit, total = totals[(unit, kind)]
            cells.append(f"{hit}/{total} {percent(unit, kind):5.1f}%")
        print(f"{unit:<10} {cells[0]:>16} {cells[1]:>16}")
    for kind in ("line", "branch"):
        if totals[("all", kind)][1] == 0:
            failures.append(f"no {kind} points in the data")
        elif percent("all", kind) < TARGET:
            shortfalls.append((f"{kind}", f"{kind} coverage {percent('all', kind):.1f} % is below {TARGET:.0f} %"))

    print(f"cover points ({COVER_MODULE}):")
    if not covers:
        failures.append("no cover points in the data")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {name} {count}")
        if count == 0:
            shortfalls.append((name, f"cover point {name} not hit"))

    # control-state toggles, no target: a bit counts when it went both 0->1 and 1->0
    per_reg = collections.defaultdict(lambda: [0, 0])  # (file, register) -> [bits toggled, bits]
    for (rel, reg, _), (rise, fall) in toggles.items():
        per_reg[(rel, reg)][1] += 1
        per_reg[(rel, reg)][0] += rise > 0 and fall > 0
    tog_units = collections.defaultdict(lambda: [0, 0, 0, 0])  # unit -> bits toggled, bits, regs, regs stuck
    stuck = []
    for (rel, reg), (hit, total) in sorted(per_reg.items()):
        for group in (rel.split("/")[1], "all"):
            cell = tog_units[group]
            cell[0] += hit
            cell[1] += total
            cell[2] += 1
            cell[3] += hit == 0
        if hit == 0:
            stuck.append(f"{rel} {reg} ({total} bits)")
    with open(os.path.join(args.data, "toggle_control.txt"), "w") as f:
        f.write("# control-state flops: file, register, bits toggled both ways / bits\n")
        for (rel, reg), (hit, total) in sorted(per_reg.items()):
            f.write(f"{rel} {reg} {hit}/{total}\n")
    print("control-state toggles (no target; bits toggled both ways, registers with no bit toggled):")
    print(f"{'unit':<10} {'bits':>16} {'registers':>10} {'stuck':>6}")
    for unit in sorted(u for u in tog_units if u != "all") + ["all"]:
        hit, total, regs, none = tog_units[unit]
        share = f"{100.0 * hit / total:5.1f}%" if total else "  -  "
        print(f"{unit:<10} {f'{hit}/{total} {share}':>16} {regs:>10} {none:>6}")
    if not toggles:
        failures.append("no control-state toggle points in the data")
    for item in stuck:
        print(f"  never toggled: {item}")

    for row in exclusions:
        if row["used"] == 0:
            failures.append(f"exclusion {row['where']} ({row['file']} {row['first']}-{row['last']}) matches no point")

    print(f"missed points: {len(missed)} (list in {os.path.join(args.data, 'missed.txt')}, "
          f"annotated sources in {annotate})")
    # a shortfall listed in doc/known_issues.rst as ``coverage:<line|branch|cover point>`` is
    # reported as known, like a listed failing test; missing or unreadable data always fails
    listed = read_listed_shortfalls()
    for name, item in shortfalls:
        if name in listed:
            print(f"KNOWN coverage: {item} (listed in doc/known_issues.rst)")
        else:
            failures.append(item)
    for item in failures:
        print(f"FAIL coverage: {item}")
    print("coverage PASS" if not failures else "coverage FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
