#!/usr/bin/env python3
# make lint-illegal: elaborates each illegal build of the list with slang and passes only if it
# stops with exactly its listed $fatal messages, and if every $fatal of the RTL was reached.

import argparse
import os
import re
import resource
import subprocess
import sys

BUILD_KEYS = ["CLIENTS", "BANKS", "WAYS", "KIB", "MSHRS", "DATA_BITS", "ADDR_BITS", "SOURCE_BITS"]
FATAL = re.compile(r"^(\S+?):(\d+):\d+: error: \$fatal encountered: (.*)$")


def read_cases(path):
    cases, problems = [], []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [x.strip() for x in line.split("|")]
            settings = [s.split("=", 1) for s in fields[2].split()] if len(fields) > 2 else []
            if len(fields) < 4 or any(len(s) != 2 or not s[1] for s in settings) or not all(fields[3:]):
                problems.append(f"{path}:{number}: unparsed line")
                continue
            cases.append(dict(name=fields[0], top=fields[1], settings=settings, messages=sorted(fields[3:])))
    return cases, problems


def rtl_files(file_list):
    # the .sv files of a -F list, paths relative to the list's folder
    files = []
    folder = os.path.dirname(os.path.abspath(file_list))
    with open(file_list) as f:
        for line in f:
            line = line.split("//", 1)[0].strip()
            if line.startswith("-F "):
                files += rtl_files(os.path.join(folder, line[3:].strip()))
            elif line:
                files.append(os.path.realpath(os.path.join(folder, line)))
    return files


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--list", required=True, help="illegal builds, one a line")
    ap.add_argument("--rtl", required=True, help="the RTL's -F file list")
    args = ap.parse_args()
    cases, failures = read_cases(args.list)
    if not cases:
        failures.append(f"no cases in {args.list}")

    # every $fatal in the RTL, by file and line, must be reached by some case
    fatal_sites = set()
    for path in rtl_files(args.rtl):
        with open(path) as f:
            fatal_sites.update((path, n) for n, text in enumerate(f, 1) if "$fatal(" in text)
    if not fatal_sites:
        failures.append(f"no $fatal found in the files of {args.rtl}")
    reached = set()

    passed = 0
    for case in cases:
        cmd = ["slang", "--quiet", "--error-limit=0", "--allow-toplevel-iface-ports", "--top", case["top"]]
        for key, value in case["settings"]:
            cmd += [f"-DPYL2_{key}={value}"] if key in BUILD_KEYS else ["-G", f"{key}={value}"]
        cmd += ["-F", args.rtl]
        try:
            run = subprocess.run(cmd, capture_output=True, text=True, timeout=60)
        except (OSError, subprocess.TimeoutExpired) as err:
            failures.append(f"{case['name']}: slang did not run: {err}")
            continue
        seen = []
        for line in (run.stdout + run.stderr).splitlines():
            m = FATAL.match(line)
            if m:
                seen.append(m.group(3))
                reached.add((os.path.realpath(m.group(1)), int(m.group(2))))
        if run.returncode == 0:
            failures.append(f"{case['name']}: elaborated without error")
        elif sorted(seen) != case["messages"]:
            failures.append(f"{case['name']}: expected {case['messages']}, saw {sorted(seen)} (slang exit {run.returncode})")
        else:
            passed += 1
            print(f"PASS {case['name']}: {' / '.join(seen)}")

    for path, line in sorted(fatal_sites - reached):
        failures.append(f"$fatal at {os.path.relpath(path)}:{line} reached by no case")
    for text in failures:
        print(f"FAIL {text}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"illegal builds: {passed} passed, {len(cases) - passed} failed, "
          f"{len(reached & fatal_sites)} of {len(fatal_sites)} $fatal reached, "
          f"{usage.ru_utime + usage.ru_stime:.1f} s CPU")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
