#!/usr/bin/env python3
# Applies each fault of mutants.tsv to its own copy of the tree, runs the test named for it
# and reports killed or survived; the cycle watchdog counts as a kill, a build error or time-out not.

import argparse
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COPIED = ["rtl", "dv", "doc", "include", "Makefile"]
TIME_LIMIT = 3600  # seconds of wall time per mutant run (a shared, loaded machine)
MAX_WAIVED = 2


def read_table(path):
    header, rows, comments = None, [], []
    with open(path) as f:
        for text in f:
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                comments.append(text)
                continue
            cols = text.split("\t")
            if header is None:
                header = cols
                continue
            cols += [""] * (len(header) - len(cols))
            rows.append(dict(zip(header, cols)))
    return header, rows, comments


def write_table(path, header, rows, comments):
    with open(path, "w") as f:
        for text in comments:
            f.write(text + "\n")
        f.write("\t".join(header) + "\n")
        for row in rows:
            f.write("\t".join(row[k] for k in header) + "\n")


def make_copy(dest):
    shutil.rmtree(dest, ignore_errors=True)
    os.makedirs(dest)
    for item in COPIED:
        src = os.path.join(ROOT, item)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(dest, item))
        elif os.path.exists(src):
            shutil.copy2(src, dest)


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as f:
        lines = f.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].count(row["old"]) != 1:
        return f"stale: line {row['line']} of {row['file']} no longer holds the old text once"
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return ""


def build_config(name):
    with open(os.path.join(ROOT, "Makefile")) as f:
        m = re.search(rf"^CONFIG_{name}\s*:=\s*(.+)$", f.read(), re.M)
    if not m:
        sys.exit(f"FAIL no build {name} in the Makefile")
    return m.group(1).strip()


def split_test(test):
    # top:<name>@<build> or unit:<folder>/<name>@<config> -> (kind, folder, name, config)
    kind, _, rest = test.partition(":")
    name, _, config = rest.partition("@")
    folder = ""
    if kind == "unit":
        folder, _, name = name.partition("/")
    return kind, folder, name, config


def run_tests(dest, kind, folder, config, names):
    # runs tests of one build or unit bench on a copy; returns {name: (verdict, detail)}
    if kind == "top":
        cmd = ["python3", "-u", "dv/run_tests.py", "--build-root", os.path.join(dest, "build", "t"), "--jobs", "2",
               "--units", "none", "--build", f"{config}:{build_config(config)}", "--only", ",".join(names), "--opt=-O0"]
    else:
        cmd = ["make", "-C", os.path.join("dv", "unit", folder), f"CONFIGS={config}"]
    try:
        proc = subprocess.run(cmd, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              errors="replace", timeout=TIME_LIMIT)
        out = proc.stdout
    except subprocess.TimeoutExpired:
        return {n: ("timeout", f"no verdict within {TIME_LIMIT} s") for n in names}
    with open(os.path.join(dest, f"run-{kind}-{folder or config}.log"), "w") as f:
        f.write(out)
    results = {}
    for name in names:
        results[name] = top_verdict(out, name, config) if kind == "top" else unit_verdict(out, name)
    return results


def top_verdict(out, name, config):
    if re.search(r"^FAIL build ", out, re.M):
        return "build error", "verilation failed"
    verdicts = re.findall(rf"^(PASS|FAIL|KNOWN) {config}/{name}\.s\d+ ?(.*)$", out, re.M)
    if not verdicts:
        return "error", "no verdict line"
    failed = [d for v, d in verdicts if v != "PASS"]
    for detail in failed:
        m = re.search(r"see (\S+\.log)", detail)  # no TEST line: an assertion stop, a crash or a time-out
        text = open(m.group(1), errors="replace").read() if m and os.path.exists(m.group(1)) else ""
        found = re.search(r"Assertion failed in (\S+)", text)
        if found:
            return "killed", f"assertion {found.group(1).split('.')[-1]}"
        if m:
            return ("timeout", "wall-clock time-out") if "wall-clock timeout" in text else ("error", "crash")
    return ("killed", failed[0][:120]) if failed else ("survived", f"{len(verdicts)} runs passed")


def unit_verdict(out, name):
    if not re.search(r"^== ", out, re.M):  # unit Makefiles head each run with '== <unit> <config>'
        return "build error", "unit bench did not build"
    m = re.search(rf"^(PASS|FAIL) {re.escape(name)}\b.*$", out, re.M)
    if m:
        return ("survived" if m.group(1) == "PASS" else "killed"), m.group(0)[:120]
    if re.search(r"Assertion failed|\$fatal|%Error", out):
        return "killed", "assertion or fatal error before the test's verdict"
    return "error", "no verdict line for the test"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", required=True, help="folder for the copies: <work>/<id>")
    ap.add_argument("--only", default="", help="comma-separated mutant ids")
    ap.add_argument("--baseline", action="store_true", help="run each named test on an unchanged copy first")
    ap.add_argument("--update", action="store_true", help="write the results into mutants.tsv")
    ap.add_argument("--parallel", type=int, default=1, help="mutants run at once")
    args = ap.parse_args()
    header, rows, comments = read_table(TABLE)
    order = args.only.split(",") if args.only else [r["id"] for r in rows]
    selected = sorted((r for r in rows if r["id"] in order), key=lambda r: order.index(r["id"]))
    failures = 0

    if args.baseline:
        base = os.path.join(os.path.abspath(args.work), "base")
        make_copy(base)
        groups = {}
        for test in sorted({r["test"] for r in selected}):
            kind, folder, name, config = split_test(test)
            groups.setdefault((kind, folder, config), []).append(name)
        for (kind, folder, config), names in sorted(groups.items()):
            for name, (verdict, detail) in run_tests(base, kind, folder, config, names).items():
                ok = verdict == "survived"
                failures += not ok
                print(f"baseline {'PASS' if ok else 'FAIL'} {kind}:{folder + '/' if folder else ''}{name}@{config}: "
                      f"{detail}", flush=True)
        if failures:
            print("FAIL mutants: a named test does not pass on the unchanged tree")
            return 1

    def run_mutant(row):
        dest = os.path.join(os.path.abspath(args.work), row["id"])
        make_copy(dest)
        problem = apply_fault(dest, row)
        if problem:
            verdict, detail = "error", problem
        else:
            kind, folder, name, config = split_test(row["test"])
            verdict, detail = run_tests(dest, kind, folder, config, [name])[name]
        if verdict == "killed":
            shutil.rmtree(dest, ignore_errors=True)
        return row, verdict, detail

    with cf.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        for row, verdict, detail in pool.map(run_mutant, selected):
            row["result"] = verdict if verdict in ("killed", "survived") else f"{verdict}: {detail}"
            print(f"{row['id']} {verdict} {row['test']} {row['file']}:{row['line']} {detail}", flush=True)
            if args.update:
                write_table(TABLE, header, rows, comments)

    killed = sum(r["result"] == "killed" for r in rows)
    waived = [r for r in rows if r["result"] == "survived" and r.get("note", "").startswith("waived:")]
    open_rows = [r for r in rows if r["result"] != "killed" and r not in waived]
    print(f"mutants: {killed} of {len(rows)} killed, {len(waived)} waived, {len(open_rows)} open")
    for r in open_rows:
        print(f"FAIL mutant {r['id']}: {r['result']}")
    if len(waived) > MAX_WAIVED:
        print(f"FAIL mutants: {len(waived)} waived, at most {MAX_WAIVED}")
    return 1 if open_rows or len(waived) > MAX_WAIVED else 0


if __name__ == "__main__":
    sys.exit(main())
