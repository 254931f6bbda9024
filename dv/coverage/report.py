#!/usr/bin/env python3
# Merges the coverage data of every build with verilator_coverage and reports line and branch
# coverage per RTL unit and the cover points; fails below target, on a missed cover point or missing data.

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET = 90.0  # percent of lines and of branches (requirements: verification and sign-off)
COVER_MODULE = "pyl2_cover_points"


def read_exclusions(path):
    # <file glob> <first line>[-<last line>] <line|branch|*> <reason ...>
    rows = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            cols = text.split(None, 3)
            if len(cols) < 4:
                sys.exit(f"FAIL {path}:{number}: an exclusion needs file, lines, kind and a reason")
            first, _, last = cols[1].partition("-")
            rows.append(dict(file=cols[0], first=int(first), last=int(last or first), kind=cols[2],
                             reason=cols[3], where=f"{os.path.basename(path)}:{number}", used=0))
    return rows


def read_points(merged):
    # point key (file, line, column, kind, comment) -> count summed over instances and builds
    points = collections.Counter()
    covers = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, errors="replace") as f:
        for text in f:
            m = pattern.match(text.rstrip("\n"))
            if not m:
                continue
            fields = dict(item.split("\x02", 1) for item in m.group(1).split("\x01") if "\x02" in item)
            count = int(m.group(2))
            path = fields.get("f", "")
            if fields.get("t") == "user" and fields.get("page", "").endswith("/" + COVER_MODULE):
                covers[fields["o"]] += count
                continue
            if "/rtl/" not in path or fields.get("t") not in ("line", "branch"):
                continue
            rel = "rtl/" + path.split("/rtl/", 1)[1]
            points[(rel, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))] += count
    return points, covers


def excluded(key, exclusions):
    rel, line, _, kind, _ = key
    for row in exclusions:
        if fnmatch.fnmatch(rel, row["file"]) and row["first"] <= line <= row["last"] and row["kind"] in ("*", kind):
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

    files = []
    for build in args.builds.split():
        found = sorted(glob.glob(os.path.join(args.data, build, "tb", "logs", "*.dat")))
        if not found:
            failures.append(f"no coverage data for build {build}")
        files += found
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

    exclusions = read_exclusions(args.exclusions)
    points, covers = read_points(merged)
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
            failures.append(f"{kind} coverage {percent('all', kind):.1f} % is below {TARGET:.0f} %")

    print(f"cover points ({COVER_MODULE}):")
    if not covers:
        failures.append("no cover points in the data")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {name} {count}")
        if count == 0:
            failures.append(f"cover point {name} not hit")

    for row in exclusions:
        if row["used"] == 0:
            failures.append(f"exclusion {row['where']} ({row['file']} {row['first']}) matches no point")

    print(f"missed points: {len(missed)} (list in {os.path.join(args.data, 'missed.txt')}, "
          f"annotated sources in {annotate})")
    for item in failures:
        print(f"FAIL coverage: {item}")
    print("coverage PASS" if not failures else "coverage FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
