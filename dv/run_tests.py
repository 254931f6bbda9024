#!/usr/bin/env python3
# Top-level test runner for `make test`: verilates tb_top once per build, runs the build's
# tests from dv/tests/cases/testlist.txt in parallel, runs each unit folder's Makefile,
# and ends with 'N passed, N failed'. Tests listed in doc/known_issues.rst do not fail the run.

import argparse
import collections
import concurrent.futures as cf
import os
import re
import signal
import subprocess
import sys
import threading
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB = os.path.join(ROOT, "dv", "tb")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
COVERAGE = os.path.join(ROOT, "dv", "coverage")
TB_FILES = ["tb_pkg.sv", "tb_test_pkg.sv", "tb_l1.sv", "tb_axi_mem.sv", "tb_dma.sv", "tb_apb.sv", "tb_dir_mon.sv", "tb_top.sv"]
KEYS = ["CLIENTS", "BANKS", "WAYS", "KIB", "MSHRS", "DATA_BITS", "ADDR_BITS", "SOURCE_BITS"]
TEST_CPU_LIMIT = 900  # seconds of CPU time per test run (prlimit), the same on an idle or a loaded machine
TEST_TIMEOUT = 10 * TEST_CPU_LIMIT  # seconds of wall time, for a run that hangs without using CPU
# Verilator unrolls loops of up to this many iterations; rolled, the default build's C++ is a third
# (171 to 56 MB) and its runs are faster, with the same verdicts and coverage (known issues, ci-time)
UNROLL_COUNT = 4


def run_timed(cmd, log_path, cwd, timeout=None, cpu_limit=None):
    # runs cmd with its output in log_path; returns (exit code, None on a time-out, CPU seconds
    # (user + sys) of the process and its descendants, from wait4)
    expired = threading.Event()
    if cpu_limit:  # SIGXCPU at the limit, SIGKILL 10 s later
        cmd = ["prlimit", f"--cpu={cpu_limit}:{cpu_limit + 10}", "--"] + cmd
    with open(log_path, "w") as log:
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=cwd)

        def expire():
            expired.set()
            proc.kill()
        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        if timer:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if cpu_limit and proc.returncode in (-signal.SIGXCPU, -signal.SIGKILL) and cpu >= cpu_limit:
        expired.set()
    return (None if expired.is_set() else proc.returncode), cpu


def named_builds():
    # the Makefile's named builds (CONFIG_<name> := values), so that a make-line build with the
    # same parameters runs as that build: its tests, run lengths and known failures
    named = {}
    with open(os.path.join(ROOT, "Makefile")) as f:
        for m in re.finditer(r"^CONFIG_(\w+)\s*:=\s*([\d ]+)$", f.read(), re.M):
            named.setdefault(tuple(int(v) for v in m.group(2).split()), m.group(1))
    if not named:
        sys.exit("FAIL no named builds (CONFIG_<name> := ...) in the Makefile")
    return named


def size_builds():
    # the Makefile's SIZE_BUILDS: builds that run only the testlist rows that name them, never
    # the 'all' or 'corners' rows
    with open(os.path.join(ROOT, "Makefile")) as f:
        m = re.search(r"^SIZE_BUILDS\s*:=\s*([\w ]+)$", f.read(), re.M)
    if not m:
        sys.exit("FAIL no SIZE_BUILDS := <names> in the Makefile")
    return set(m.group(1).split())


def parse_builds(specs):
    # -> (name, parameters, folder); the folder under --build-root keeps the name given
    named = named_builds()
    builds = []
    for spec in specs:
        given, _, values = spec.partition(":")
        vals = values.split()
        if len(vals) == len(KEYS) - 2:
            vals += ["40", "4"]  # ADDR_BITS and SOURCE_BITS of every make build
        if len(vals) != len(KEYS):
            sys.exit(f"bad --build '{spec}': need name:{' '.join(KEYS)}")
        cfg = dict(zip(KEYS, (int(v) for v in vals)))
        name = named.get(tuple(cfg[k] for k in KEYS), given)
        builds.append((name, cfg, given))
    return builds


def read_testlist():
    tests = []
    with open(os.path.join(CASES, "testlist.txt")) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            cols = [c.strip() for c in line.split("|")]
            cols += [""] * (8 - len(cols))
            tests.append(dict(name=cols[0], builds=cols[1].split(","), clients=int(cols[2]), seeds=int(cols[3]),
                              len_default=int(cols[4]), len_corner=int(cols[5]), budget=int(cols[6]),
                              args=cols[7].split()))
    return tests


def read_known(kind="test"):
    # ``test:<name>@<build>`` for top-level tests, ``unit:<folder>/<test>@<config>`` for unit tests
    known = set()
    path = os.path.join(ROOT, "doc", "known_issues.rst")
    if os.path.exists(path):
        with open(path) as f:
            pattern = r"``test:([\w.-]+@[\w-]+)``" if kind == "test" else r"``unit:([\w-]+/[\w.-]+@[\w-]+)``"
            known.update(re.findall(pattern, f.read()))
    return known


def known_unit_failures(name, out, known_units):
    # unit Makefiles head each configuration with '== <unit> <config>' and name a failed test
    # with 'FAIL <test>:'; returns the failures listed in the known issues
    config = ""
    listed = []
    for line in out.splitlines():
        m = re.match(r"^== \S+ (\S+)\s*$", line)
        if m:
            config = m.group(1)
        m = re.match(r"^FAIL (\w+):", line)
        if m and f"{name}/{m.group(1)}@{config}" in known_units:
            listed.append(f"{m.group(1)}@{config}")
    return listed


def applies(test, build_name, cfg, sizes):
    if cfg["CLIENTS"] < test["clients"]:
        return False
    if build_name in sizes:
        return build_name in test["builds"]
    if "all" in test["builds"]:
        return True
    if "corners" in test["builds"] and build_name != "default":
        return True
    return build_name in test["builds"]


def verilate(build_root, folder, cfg, jobs, coverage=False, opt="-Og", toggle=False, unroll=UNROLL_COUNT):
    out = os.path.join(build_root, folder, "tb")
    os.makedirs(out, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps", "-j", str(min(jobs, 4)),
           "--x-assign", "unique", "--x-initial", "unique", "--top-module", "tb_top", "-Mdir", os.path.join(out, "obj"),
           "-o", "tb_top", "-MAKEFLAGS", f"OPT_FAST={opt}", "-Wno-lint", "-Wno-style",
           "--unroll-count", str(unroll),
           "-F", os.path.join(ROOT, "rtl", "pyl2.f"), "-F", os.path.join(ROOT, "rtl", "pyl2_sva.f"),
           "+incdir+" + TB, "+incdir+" + CASES]
    cmd += [f"+define+PYL2_{k}={cfg[k]}" for k in KEYS]
    cmd += [os.path.join(TB, f) for f in TB_FILES]
    if cfg["BANKS"] >= 4:  # the bank's code, emitted per bank, compiles faster file by file than in 30 MB groups
        cmd[1:1] = ["--output-groups", "0"]  # (known issues, ci-time)
    if coverage:  # RTL lines, branches and cover points; dv/coverage/coverage.vlt leaves the testbench out
        # counters on branches split always blocks that Verilator otherwise orders as one
        cmd[1:1] = ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT", os.path.join(COVERAGE, "coverage.vlt")]
        if toggle:  # toggle points triple a run's CPU time, so only the builds named get them
            cmd[1:1] = ["--coverage-toggle", "--coverage-max-width", "32"]
        cmd += ["-F", os.path.join(COVERAGE, "cover.f")]
    rc, cpu = run_timed(cmd, os.path.join(out, "build.log"), out)
    binary = os.path.join(out, "obj", "tb_top")
    return rc == 0 and os.path.exists(binary), binary, os.path.join(out, "build.log"), cpu


def run_one(binary, build_name, test, seed, length, logdir, coverage=False):
    tag = f"{test['name']}.s{seed}"
    cmd = [binary, f"+test={test['name']}", f"+seed={seed}", f"+len={length}", f"+max_cycles={test['budget']}",
           f"+verilator+seed+{seed}"] + test["args"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{os.path.join(logdir, tag + '.dat')}")
    log_path = os.path.join(logdir, tag + ".log")
    rc, cpu = run_timed(cmd, log_path, logdir, TEST_TIMEOUT, TEST_CPU_LIMIT)
    if rc is None:
        with open(log_path, "a") as f:
            f.write(f"\ntimeout: CPU time limit of {TEST_CPU_LIMIT} s or wall time of {TEST_TIMEOUT} s reached\n")
    with open(log_path, errors="replace") as f:
        output = f.read()
    with open(os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(logdir))), "cpu_runs.txt"), "a") as f:
        f.write(f"{build_name} {tag} {cpu:.1f}\n")  # as runs finish, for a look during a long run
    verdict, detail = None, "no result line (crash or timeout); see " + log_path
    figures = []
    for line in output.splitlines():
        m = re.match(r"TEST (\S+) (PASS|FAIL)\s*(.*)", line)
        if m and m.group(1) == test["name"]:
            verdict, detail = m.group(2), m.group(3)
        if line.startswith("FIGURE "):
            figures.append(line)
    return build_name, tag, verdict or "FAIL", detail, figures, cpu


def run_unit(folder, logdir):
    name = os.path.basename(folder.rstrip("/"))
    os.makedirs(logdir, exist_ok=True)
    log_path = os.path.join(logdir, f"unit_{name}.log")
    rc, cpu = run_timed(["make", "-C", folder], log_path, folder)
    with open(log_path, errors="replace") as f:
        out = f.read()
    counts = None
    for line in out.splitlines():
        m = re.match(r"^\s*(\d+) passed, (\d+) failed\s*$", line)
        if m:
            counts = (int(m.group(1)), int(m.group(2)))
    return name, counts, rc, out, cpu


def write_cpu_table(path, cpu):
    # CPU seconds (user + sys) per test and build, builds and unit folders included, largest first
    builds = sorted({b for _, b in cpu})
    rows = collections.defaultdict(dict)
    for (item, build), seconds in cpu.items():
        rows[item][build] = seconds
    order = sorted(rows, key=lambda item: -sum(rows[item].values()))
    total = sum(cpu.values())
    with open(path, "w") as f:
        f.write(f"# CPU seconds (user + sys) per item and build; total {total:.0f} s\n")
        f.write(f"{'item':<34}{'all':>8}" + "".join(f"{b:>9}" for b in builds) + "\n")
        for item in order:
            f.write(f"{item:<34}{sum(rows[item].values()):>8.0f}"
                    + "".join(f"{rows[item].get(b, 0):>9.0f}" for b in builds) + "\n")
    return total


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build-root", required=True)
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--build", action="append", default=[])
    ap.add_argument("--only", default="", help="comma-separated test names")
    ap.add_argument("--units", default="all", help="comma-separated dv/unit folders, 'all' or 'none'")
    ap.add_argument("--coverage", action="store_true", help="line, branch and cover-point counts per test run")
    ap.add_argument("--toggle-builds", default="", help="comma-separated builds whose coverage build counts toggles")
    # -Og: the model's hot files compile in about 0.6 of -O1's CPU time, min's runs as fast and their
    # coverage data the same (Coverage and mutants, CI time)
    ap.add_argument("--opt", default="-Og", help="C++ optimisation of the testbench build (mutant runs use -O0)")
    ap.add_argument("--unroll-count", type=int, default=UNROLL_COUNT, help="Verilator's --unroll-count")
    ap.add_argument("--list", action="store_true", help="print each build's name and test runs, build nothing")
    args = ap.parse_args()
    args.build_root = os.path.abspath(args.build_root)
    builds = parse_builds(args.build)
    sizes = size_builds()
    tests = read_testlist()
    if args.only:
        tests = [t for t in tests if t["name"] in args.only.split(",")]
    for name, cfg, folder in builds:
        given = f" (given as {folder})" if folder != name else ""
        print(f"build {name}{given}: {' '.join(f'{k}={cfg[k]}' for k in KEYS)}", flush=True)
        if args.list:  # test names, with ':<seeds>' where a test runs more than one seed
            chosen = [t for t in tests if applies(t, name, cfg, sizes)]
            print(f"  {len(chosen)} tests, {sum(t['seeds'] for t in chosen)} runs: "
                  + " ".join(t["name"] + (f":{t['seeds']}" if t["seeds"] > 1 else "") for t in chosen), flush=True)
    if args.list:
        return 0
    known = read_known()
    known_units = read_known("unit")
    os.makedirs(args.build_root, exist_ok=True)
    open(os.path.join(args.build_root, "cpu_runs.txt"), "w").close()
    jobs = max(1, args.jobs)
    passed = failed = known_failed = 0

    # compile builds a few at a time; a build's tests start as soon as it is ready
    def tests_of(name, cfg, folder, binary):
        logdir = os.path.join(args.build_root, folder, "tb", "logs")
        os.makedirs(logdir, exist_ok=True)
        runs = []
        for t in tests:
            if not applies(t, name, cfg, sizes):
                continue
            length = t["len_default"] if name == "default" else t["len_corner"]
            for k in range(t["seeds"]):
                seed = 1 + (zlib.crc32(t["name"].encode()) + 7919 * k) % 100000
                runs.append((binary, name, t, seed, length, logdir, args.coverage))
        return runs

    # unit folders run beside the top-level builds
    unit_dir = os.path.join(ROOT, "dv", "unit")
    folders = sorted(f for f in os.listdir(unit_dir) if os.path.exists(os.path.join(unit_dir, f, "Makefile"))) \
        if os.path.isdir(unit_dir) else []
    if args.units != "all":
        wanted = [] if args.units == "none" else args.units.split(",")
        missing = [f for f in wanted if f not in folders]
        if missing:
            print(f"FAIL no unit folder {', '.join(missing)}", flush=True)
            return 1
        folders = wanted
    unit_pool = cf.ThreadPoolExecutor(max_workers=max(1, jobs // 4))
    unit_futs = [unit_pool.submit(run_unit, os.path.join(unit_dir, f), os.path.join(args.build_root, "unit_logs"))
                 for f in folders]
    cpu = {}  # (test, build name) -> CPU seconds summed over seeds

    test_pool = cf.ThreadPoolExecutor(max_workers=jobs)
    test_futs = []
    with cf.ThreadPoolExecutor(max_workers=max(1, jobs // 4)) as build_pool:
        # largest builds first: their builds and runs are the longest, so they set the wall time
        order = sorted(builds, key=lambda b: -b[1]["CLIENTS"] * b[1]["BANKS"] * b[1]["WAYS"] * b[1]["KIB"])
        toggles = args.toggle_builds.split(",")
        # the size builds run a short subset, so their C++ goes at -O0 (compiling is most of their CPU)
        futs = {build_pool.submit(verilate, args.build_root, folder, cfg, jobs, args.coverage,
                                  "-O0" if name in sizes else args.opt, name in toggles, args.unroll_count):
                (name, cfg, folder)
                for name, cfg, folder in order}
        for fut in cf.as_completed(futs):
            name, cfg, folder = futs[fut]
            ok, binary, log, build_cpu = fut.result()
            cpu[("(verilate)", name)] = build_cpu
            if not ok:
                print(f"FAIL build {name}: verilation failed, see {log}", flush=True)
                failed += 1
                continue
            print(f"built {name}", flush=True)
            test_futs += [test_pool.submit(run_one, *r) for r in tests_of(name, cfg, folder, binary)]

    for fut in cf.as_completed(test_futs):
        build_name, tag, verdict, detail, figures, run_cpu = fut.result()
        test_name = tag.split(".s")[0]
        cpu[(test_name, build_name)] = cpu.get((test_name, build_name), 0.0) + run_cpu
        for fig in figures:
            print(f"{fig} ({build_name})", flush=True)
        listed = f"{test_name}@{build_name}" in known or f"{test_name}@all" in known
        if verdict == "PASS":
            passed += 1
            note = " (listed as known failing)" if listed else ""
            print(f"PASS {build_name}/{tag} {detail}{note}", flush=True)
        elif listed:
            known_failed += 1
            print(f"KNOWN {build_name}/{tag} {detail}", flush=True)
        else:
            failed += 1
            print(f"FAIL {build_name}/{tag} {detail}", flush=True)
    test_pool.shutdown()

    for fut in unit_futs:
        name, counts, rc, out, unit_cpu = fut.result()
        cpu[(f"unit/{name}", "units")] = unit_cpu
        if counts is None:
            failed += 1
            tail = out.strip().splitlines()[-1:] or ["no output"]
            print(f"FAIL unit/{name}: no 'N passed, N failed' line (make exit {rc}): {tail[0]}", flush=True)
        else:
            listed = known_unit_failures(name, out, known_units)
            passed += counts[0]
            failed += counts[1] - len(listed)
            known_failed += len(listed)
            for item in listed:
                print(f"KNOWN unit/{name}/{item}", flush=True)
            verdict = "PASS" if counts[1] == len(listed) else "FAIL"
            print(f"{verdict} unit/{name}: {counts[0]} passed, {counts[1]} failed"
                  f"{f' ({len(listed)} listed as known failing)' if listed else ''}", flush=True)
    unit_pool.shutdown()

    table = os.path.join(args.build_root, "cpu_times.txt")
    total = write_cpu_table(table, cpu)
    print(f"CPU time of builds and runs: {total / 60:.1f} min (per test and build in {table})")
    print(f"known failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
