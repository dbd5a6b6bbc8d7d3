#!/usr/bin/env python3
"""Runs the regression list and prints one closing line of passes and failures."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LOGS = os.path.join(ROOT, "build", "regress")
SUMMARY = re.compile(r"(\d+) passed, (\d+) failed")


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, command = line.split(":", 1)
                entries.append((name.strip(), command.strip()))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run(entry, timeout):
    name, command = entry
    log = os.path.join(LOGS, name.replace("/", "_") + ".log")
    start = time.time()
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, timeout=timeout,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode() if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += "\nwall-clock time-out after %d s\n" % timeout
        code = -1
    with open(log, "w") as handle:
        handle.write(output)
    checks = None
    for line in output.splitlines():
        match = SUMMARY.search(line)
        if match:
            checks = (int(match.group(1)), int(match.group(2)))
    # A test passes only with exit 0, a closing summary, at least one check and no failed check
    ok = code == 0 and checks is not None and checks[0] > 0 and checks[1] == 0
    return name, ok, checks, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="unit tests only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    os.makedirs(LOGS, exist_ok=True)
    builds = read_list(os.path.join(ROOT, "dv", "regress_builds.list"))
    tests = read_list(os.path.join(ROOT, "dv", "regress.list"))
    tb_list = os.path.join(ROOT, "dv", "tb", "regression.list")
    if not args.quick and os.path.exists(tb_list):
        for line in open(tb_list):
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 2:
                extra = " ".join(fields[2:])
                tests.append(("tb/%s/%s" % (fields[0], fields[1]),
                              "make -s tb-run TEST=%s SEED=%s PLUSARGS='%s'" % (fields[0], fields[1], extra)))
    if args.only:
        tests = [entry for entry in tests if re.search(args.only, entry[0])]
    known = read_known(os.path.join(ROOT, "dv", "known_failures.txt"))

    failed = []
    for name, command in builds:
        print("build %s" % name, flush=True)
        if subprocess.run(command, shell=True, cwd=ROOT).returncode != 0:
            failed.append(name)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda entry: run(entry, args.timeout), tests):
            results.append(result)
            name, ok, checks, code, seconds, log = result
            state = "PASS" if ok else ("XFAIL" if name in known else "FAIL")
            detail = "%d passed, %d failed" % checks if checks else "no summary line, exit %d" % code
            print("%-5s %-40s %6.1f s  %s" % (state, name, seconds, detail), flush=True)

    passed = sum(1 for result in results if result[1])
    xfail = [result[0] for result in results if not result[1] and result[0] in known]
    failed += [result[0] for result in results if not result[1] and result[0] not in known]
    stale = [name for name in known if any(r[0] == name and r[1] for r in results)]
    for name in xfail:
        print("known issue, still failing: %s (%s)" % (name, known[name]))
    for name in stale:
        print("known issue now passing, remove it from dv/known_failures.txt: %s" % name)
    for name in failed:
        print("failed: %s" % name)
    print("%d passed, %d failed" % (passed, len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
