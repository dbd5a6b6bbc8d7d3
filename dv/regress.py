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
TIERS = ["ci", "full"]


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


def read_tb_list(path, tier, build):
    """Top-level runs, one a line: tier, build, test, seed and optional plusargs."""
    entries = []
    for number, line in enumerate(open(path), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) < 4 or fields[0] not in TIERS or not fields[3].isdigit():
            raise SystemExit("%s:%d: expected <tier> <build> <test> <seed> [+plusargs]" % (path, number))
        line_tier, line_build, test, seed = fields[:4]
        plusargs = fields[4:]
        if TIERS.index(line_tier) > TIERS.index(tier) or (build and line_build != build):
            continue
        name = "tb/%s/%s/%s" % (line_build, test, seed)
        if plusargs:
            name += "/" + "_".join(arg.lstrip("+") for arg in plusargs)
        command = "make -s tb-run BUILD=%s TEST=%s SEED=%s PLUSARGS='%s'" % (line_build, test, seed, " ".join(plusargs))
        entries.append((name, command, line_build))
    return entries


def run_build(entry):
    name, command = entry
    start = time.time()
    result = subprocess.run(command, shell=True, cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(LOGS, name.replace("/", "_") + ".log"), "w") as handle:
        handle.write(result.stdout)
    return name, result.returncode == 0, time.time() - start, result.stdout


def report_build(name, ok, seconds, output, failed):
    print("%-5s %-40s %6.1f s" % ("BUILT" if ok else "FAIL", name, seconds), flush=True)
    if not ok:
        print(output[-3000:])
        failed.append(name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="unit tests only")
    parser.add_argument("--tb-only", action="store_true", help="top-level runs only")
    parser.add_argument("--tier", choices=TIERS, default="ci",
                        help="top-level tier: ci, or full for every line")
    parser.add_argument("--build", default="", help="top-level runs of this build only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="testbench builds at once, each with TB_CXX_JOBS compile jobs")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    os.makedirs(LOGS, exist_ok=True)
    builds = [] if args.tb_only else read_list(os.path.join(ROOT, "dv", "regress_builds.list"))
    tests = [] if args.tb_only else read_list(os.path.join(ROOT, "dv", "regress.list"))
    tb_list = os.path.join(ROOT, "dv", "tb", "regression.list")
    if not args.quick:
        tb_runs = read_tb_list(tb_list, args.tier, args.build)
        if args.only:
            tb_runs = [entry for entry in tb_runs if re.search(args.only, entry[0])]
        tb_builds = sorted(set(entry[2] for entry in tb_runs), key=lambda name: name != "default")
        # The default build is the longest, so it starts first
        builds += [("tb-build-%s" % name, "make -s tb-build BUILD=%s" % name) for name in tb_builds]
        tests += [(name, command) for name, command, _ in tb_runs]
    if args.only:
        tests = [entry for entry in tests if re.search(args.only, entry[0])]
    known = read_known(os.path.join(ROOT, "dv", "known_failures.txt"))

    # The model library first, because other builds link it. Then the long D&C unit-test build
    # (about 4 GB) beside the testbenches, which build two at a time (about 1 GB each). Tests
    # start only when every build is done, to bound memory beside a Yosys elaboration.
    failed = []
    first = [entry for entry in builds if entry[0] == "model-lib"]
    rest = [entry for entry in builds if entry[0] != "model-lib"]
    for name, ok, seconds, output in map(run_build, first):
        report_build(name, ok, seconds, output, failed)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.build_jobs) + 1) as builder:
        for name, ok, seconds, output in builder.map(run_build, rest):
            report_build(name, ok, seconds, output, failed)

    # A run of a testbench that did not build fails without starting, so make does not
    # try the build again for every run
    unbuilt = [name[len("tb-build-"):] for name in failed if name.startswith("tb-build-")]
    for name, _ in tests:
        if name.startswith("tb/") and name.split("/")[1] in unbuilt:
            print("FAIL  %-40s testbench did not build" % name, flush=True)
            failed.append(name)
    tests = [entry for entry in tests if entry[0] not in failed]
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
    holes = os.path.join(ROOT, "build", "tb", "default", "logs")
    if any(result[0].startswith("tb/default/") for result in results):
        subprocess.run(["sh", "dv/tb/cover_holes.sh", "dv/tb/cover_points.list", holes], cwd=ROOT)
    for name in failed:
        print("failed: %s" % name)
    print("%d passed, %d failed" % (passed, len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
