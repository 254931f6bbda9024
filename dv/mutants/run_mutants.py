#!/usr/bin/env python3
# Applies each fault of mutants.tsv to its own copy of the tree and runs what the row names: a test
# (killed or survived; the cycle watchdog is a kill, a build error or time-out not) or an eqy proof.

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
            shutil.copytree(src, os.path.join(dest, item), ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(src):
            shutil.copy2(src, dest)


def find_line(lines, row):
    # the drawn line, or after edits above it the nearest line holding the old text once
    drawn = int(row["line"]) - 1
    holders = [i for i, text in enumerate(lines) if text.count(row["old"]) == 1]
    if not holders:
        return None
    nearest = min(holders, key=lambda i: abs(i - drawn))
    if sum(abs(i - drawn) == abs(nearest - drawn) for i in holders) > 1:
        return None
    return nearest


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as f:
        lines = f.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return f"stale: no single line near {row['line']} of {row['file']} holds the old text"
    if index + 1 != int(row["line"]):
        print(f"{row['id']}: old text of line {row['line']} now at line {index + 1}", flush=True)
        row["line"] = str(index + 1)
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
    # top:<name>@<build>, unit:<folder>/<name>@<config> or eqy:<file> -> (kind, folder, name, config)
    kind, _, rest = test.partition(":")
    if kind == "eqy":
        return kind, "", rest, ""
    name, _, config = rest.partition("@")
    folder = ""
    if kind == "unit":
        folder, _, name = name.partition("/")
    if kind not in ("top", "unit") or not name or not config:
        sys.exit(f"FAIL unreadable test '{test}' in mutants.tsv")
    return kind, folder, name, config


def run_command(cmd, dest, log_name, time_limit):
    try:
        proc = subprocess.run(cmd, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              errors="replace", timeout=time_limit)
        out = proc.stdout
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        out += f"\nwall-clock limit of {time_limit} s reached\n"
        proc = None
    with open(os.path.join(dest, log_name), "w") as f:
        f.write(out)
    return proc, out


def run_tests(dest, kind, folder, config, names, time_limit, unit_tree=None):
    # runs tests of one build or unit bench on a copy; returns {name: (verdict, detail)}. With
    # unit_tree a unit bench runs in that tree's own build folder (the binaries of make units)
    if kind == "top":
        cmd = ["python3", "-u", "dv/run_tests.py", "--build-root", os.path.join(dest, "build", "t"), "--jobs", "2",
               "--units", "none", "--build", f"{config}:{build_config(config)}", "--only", ",".join(names), "--opt=-O0"]
    else:
        # -O0 C++ (passed through to Verilator's makefile): the benches' runs are short, so compiling
        # dominates; about half the CPU time of the default -Os for the pipe bench
        cmd = ["make", "-C", os.path.join(unit_tree or dest, "dv", "unit", folder), f"CONFIGS={config}",
               "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
        if not unit_tree:
            cmd.append(f"BUILD={os.path.join(dest, 'build', 'unit', folder)}")
    proc, out = run_command(cmd, dest, f"run-{kind}-{folder or config}.log", time_limit)
    if proc is None:
        return {n: ("timeout", f"no verdict within {time_limit} s") for n in names}
    return {n: top_verdict(out, n, config) if kind == "top" else unit_verdict(out, n) for n in names}


def run_proof(dest, template, time_limit):
    # an eqy file with @GOLD@ (unchanged tree) and @GATE@ (the copy with the fault) in its scripts
    with open(os.path.join(ROOT, template)) as f:
        text = f.read().replace("@GOLD@", ROOT).replace("@GATE@", dest)
    config = os.path.join(dest, "proof.eqy")
    with open(config, "w") as f:
        f.write(text)
    proc, out = run_command(["eqy", "-f", "-d", os.path.join(dest, "eqy"), config], dest, "run-eqy.log",
                            time_limit)
    if proc is None:
        return "timeout", f"no verdict within {time_limit} s"
    if proc.returncode == 0 and re.search(r"\bPASS\b", out):
        return "proved", "eqy: equivalent"
    if re.search(r"\bFAIL\b", out):
        return "survived", "eqy: not equivalent"
    return "error", "eqy gave no verdict"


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
            timed_out = re.search(r"^(wall-clock timeout|timeout: CPU time limit)", text, re.M)
            return ("timeout", "time-out in the test runner") if timed_out else ("error", "crash")
    return ("killed", failed[0][:120]) if failed else ("survived", f"{len(verdicts)} runs passed")


def unit_verdict(out, name):
    if not re.search(r"^== ", out, re.M):  # unit Makefiles head each run with '== <unit> <config>'
        return "build error", "unit bench did not build"
    m = re.search(rf"^(PASS|FAIL):? {re.escape(name)}\b.*$", out, re.M)
    if m:
        return ("survived" if m.group(1) == "PASS" else "killed"), m.group(0)[:120]
    if re.search(r"Assertion failed|\$fatal|%Error|watchdog", out):
        return "killed", "assertion, watchdog or fatal error before the test's verdict"
    return "error", "no verdict line for the test"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", required=True, help="folder for the copies: <work>/<id>")
    ap.add_argument("--only", default="", help="comma-separated mutant ids")
    ap.add_argument("--units", default="", help="units whose share runs (default: all); the rest are to come")
    ap.add_argument("--baseline", action="store_true", help="run each named test on an unchanged copy first")
    ap.add_argument("--baseline-units", choices=["copy", "tree"], default="copy",
                    help="tree: the unit benches' baseline runs the binaries make units built in this tree "
                         "(rebuilt by their Makefiles if out of date), not a copy's")
    ap.add_argument("--update", action="store_true", help="write the results into mutants.tsv")
    ap.add_argument("--parallel", type=int, default=1, help="runs at once")
    ap.add_argument("--time-limit", type=int, default=1200, help="wall-clock seconds per run")
    # an eqy proof takes about two CPU minutes but waits on a loaded machine: wall time is no measure
    ap.add_argument("--proof-time-limit", type=int, default=3600, help="wall-clock seconds per eqy proof")
    args = ap.parse_args()
    header, rows, comments = read_table(TABLE)
    units = args.units.split() if args.units else sorted({r["unit"] for r in rows})
    order = args.only.split(",") if args.only else [r["id"] for r in rows]
    selected = sorted((r for r in rows if r["id"] in order and r["unit"] in units),
                      key=lambda r: order.index(r["id"]))
    for r in selected:
        if not r["test"]:
            print(f"FAIL mutant {r['id']}: no test named")
            return 1
    work = os.path.abspath(args.work)

    if args.baseline:
        base = os.path.join(work, "base")
        make_copy(base)
        groups = {}
        for test in sorted({r["test"] for r in selected if not r["test"].startswith("eqy:")}):
            kind, folder, name, config = split_test(test)
            groups.setdefault((kind, folder, config), []).append(name)
        failures = 0
        with cf.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
            unit_tree = ROOT if args.baseline_units == "tree" else None
            futs = {pool.submit(run_tests, base, kind, folder, config, names, args.time_limit, unit_tree):
                    (kind, folder, config)
                    for (kind, folder, config), names in sorted(groups.items())}
            for fut in cf.as_completed(futs):
                kind, folder, config = futs[fut]
                for name, (verdict, detail) in fut.result().items():
                    ok = verdict == "survived"
                    failures += not ok
                    print(f"baseline {'PASS' if ok else 'FAIL'} {kind}:{folder + '/' if folder else ''}{name}"
                          f"@{config}: {detail}", flush=True)
        if failures:
            print("FAIL mutants: a named test does not pass on the unchanged tree")
            return 1

    def run_mutant(row):
        dest = os.path.join(work, row["id"])
        make_copy(dest)
        problem = apply_fault(dest, row)
        if problem:
            verdict, detail = "error", problem
        elif row["test"].startswith("eqy:"):
            verdict, detail = run_proof(dest, row["test"][4:], args.proof_time_limit)
        else:
            kind, folder, name, config = split_test(row["test"])
            verdict, detail = run_tests(dest, kind, folder, config, [name], args.time_limit)[name]
        if verdict in ("killed", "proved"):
            shutil.rmtree(dest, ignore_errors=True)
        return row, verdict, detail

    with cf.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        for row, verdict, detail in pool.map(run_mutant, selected):
            row["result"] = verdict if verdict in ("killed", "survived", "proved") else f"{verdict}: {detail}"
            print(f"{row['id']} {row['unit']} {verdict} {row['test']} {row['file']}:{row['line']} {detail}",
                  flush=True)
            if args.update:
                write_table(TABLE, header, rows, comments)

    # counts over the rows that ran now; a waiver is a survivor whose note starts with 'waived:'
    ran = [r for r in selected]
    waived = [r for r in ran if r["result"] == "survived" and r.get("note", "").startswith("waived:")]
    open_rows = [r for r in ran if r["result"] not in ("killed", "proved") and r not in waived]
    for unit in units:
        share = [r for r in ran if r["unit"] == unit]
        if share:
            print(f"mutants {unit}: {len(share)} run, {sum(r['result'] == 'killed' for r in share)} killed, "
                  f"{sum(r['result'] == 'proved' for r in share)} proved, {sum(r in waived for r in share)} waived, "
                  f"{sum(r in open_rows for r in share)} open")
    to_come = sorted({r["unit"] for r in rows if r["unit"] not in units})
    for unit in to_come:
        print(f"mutants {unit}: share of {sum(r['unit'] == unit for r in rows)} still to come, not run")
    print(f"mutants: {len(ran)} of {len(rows)} run: {sum(r['result'] == 'killed' for r in ran)} killed, "
          f"{sum(r['result'] == 'proved' for r in ran)} proved, {len(waived)} waived, {len(open_rows)} open")
    for r in open_rows:
        print(f"FAIL mutant {r['id']}: {r['result']}")
    all_waived = [r for r in rows if r.get("note", "").startswith("waived:")]
    if len(all_waived) > MAX_WAIVED:
        print(f"FAIL mutants: {len(all_waived)} waived, at most {MAX_WAIVED}")
    return 1 if open_rows or len(all_waived) > MAX_WAIVED else 0


if __name__ == "__main__":
    sys.exit(main())
