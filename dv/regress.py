#!/usr/bin/env python3
"""Runs the regression lists and prints one closing line of passes and failures."""
import argparse
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LOGS = os.path.join(ROOT, "build", "regress")
DONE = os.path.join(LOGS, "done")
SUMMARY = re.compile(r"(\d+) passed, (\d+) failed")
TIERS = ["ci", "full"]
ENTRY = re.compile(r"^([\w.-]+)((?:\s+full)?)((?:\s+after\s+[\w.-]+)?)\s*$")

# Peak memory of one entry in GB, first match wins. The figures are the largest measured
# resident sets with two compile jobs a build, rounded up.
MEMORY = [
    (r"^dc-build-default$", 5.0),
    (r"^cmd$", 4.5),
    (r"^tb-build-default$", 2.5),
    (r"^tb-build-", 2.0),
    (r"^dc-build-", 1.5),
    (r"^tb/", 0.3),
    (r"^(hh|back|dma)-", 1.5),
    (r"", 1.0),
]

# Seconds of one core when no earlier run left its time, for running the longest first
GUESS = [
    (r"^dc-build-default$", 2000),
    (r"^cmd$|^chan-ubuild$", 600),
    (r"^tb-build-default$", 900),
    (r"^tb-build-", 600),
    (r"^dc-build-", 600),
    (r"^dc-default-", 300),
    (r"^(hh|back|dma)-.*32$|^dma-default$|^accuracy$|^fpu$", 400),
    (r"^(hh|back|dma)-", 250),
    (r"", 60),
]

MUTANT_ROW = 300


def read_list(path, tier="full"):
    """Entries of a list as (name, command, build it waits for), up to the given tier.

    A line is "<name> [full] [after <build>]: <command>". Lines marked full are left out of
    the ci tier."""
    entries = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        head, _, command = line.partition(":")
        match = ENTRY.match(head)
        if not match or not command.strip():
            raise SystemExit("%s:%d: expected <name> [full] [after <build>]: <command>" % (path, number))
        if match.group(2) and tier == "ci":
            continue
        after = match.group(3).split()[-1] if match.group(3) else None
        entries.append((match.group(1), command.strip(), after))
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
        entries.append((name, command, "tb-build-" + line_build))
    return entries


def log_path(name):
    return os.path.join(LOGS, name.replace("/", "_") + ".log")


def lookup(table, name):
    return next(value for pattern, value in table if re.search(pattern, name))


class Job:
    def __init__(self, name, command, after, build, timeout):
        self.name, self.command, self.after, self.build = name, command, after, build
        self.timeout = None if build else timeout
        self.memory = lookup(MEMORY, name)
        self.cost = lookup(GUESS, name)
        self.waiting = set()
        self.state = None


def run(job):
    """Runs one job with its output in its log, and returns its outcome and CPU seconds."""
    start = time.time()
    with open(log_path(job.name), "w") as log:
        process = subprocess.Popen(job.command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        timer = None
        if job.timeout:
            timer = threading.Timer(job.timeout, lambda: os.killpg(process.pid, 9))
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.time() - start
    output = open(log_path(job.name)).read()
    if job.timeout and seconds >= job.timeout:
        output += "\nwall-clock time-out after %d s\n" % job.timeout
        open(log_path(job.name), "a").write("\nwall-clock time-out after %d s\n" % job.timeout)
    checks = None
    for line in output.splitlines():
        match = SUMMARY.search(line)
        if match:
            checks = (int(match.group(1)), int(match.group(2)))
    code = process.returncode
    if job.build:
        ok = code == 0
    else:
        # A test passes only with exit 0, a closing summary, at least one check and no failed check
        ok = code == 0 and checks is not None and checks[0] > 0 and checks[1] == 0
    # The CPU time covers every process of the job that was waited for
    cpu = usage.ru_utime + usage.ru_stime
    return ok, checks, code, seconds, cpu, output


def read_times():
    times = {}
    path = os.path.join(LOGS, "times.txt")
    if os.path.exists(path):
        for line in open(path):
            name, _, seconds = line.strip().rpartition(" ")
            times[name] = float(seconds)
    return times


def schedule(jobs, slots, memory, report):
    """Starts every job whose build is done, the longest first, within the slots and memory."""
    by_name = {job.name: job for job in jobs}
    for job in jobs:
        if job.after:
            if job.after not in by_name:
                raise SystemExit("%s waits for %s, which is not selected" % (job.name, job.after))
            job.waiting.add(job.after)
    # A build is as long as itself and its longest test
    for job in jobs:
        if job.build:
            job.cost += max([other.cost for other in jobs if other.after == job.name] or [0])

    lock = threading.Condition()
    running = {}

    def finish(job, result):
        report(job, result)
        with lock:
            job.state = result
            del running[job.name]
            for other in jobs:
                if job.name in other.waiting:
                    other.waiting.discard(job.name)
                    if not result[0]:
                        other.state = "unbuilt"
            lock.notify_all()

    def worker(job):
        try:
            result = run(job)
        except Exception as error:  # a job that cannot start fails
            result = (False, None, -1, 0.0, 0.0, "could not run: %s" % error)
        finish(job, result)

    with lock:
        while True:
            for job in jobs:
                if job.state == "unbuilt":
                    job.state = (False, None, -1, 0.0, 0.0, "its build %s failed" % job.after)
                    report(job, job.state)
            ready = [job for job in jobs if job.state is None and not job.waiting and job.name not in running]
            if not ready and not running:
                break
            ready.sort(key=lambda job: -job.cost)
            used = sum(job.memory for job in running.values())
            for job in ready:
                # One job always runs, however large, so nothing waits for ever
                if len(running) < slots and (not running or used + job.memory <= memory):
                    running[job.name] = job
                    used += job.memory
                    threading.Thread(target=worker, args=(job,), daemon=True).start()
            lock.wait(5)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="unit tests only")
    parser.add_argument("--tb-only", action="store_true", help="top-level runs only")
    parser.add_argument("--tier", choices=TIERS, default="ci",
                        help="ci, or full for every line of the unit and top-level lists")
    parser.add_argument("--build", default="", help="top-level runs of this build only")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--memory", type=float, default=10.0, help="GB that the running entries may hold")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    os.makedirs(DONE, exist_ok=True)
    for name in os.listdir(DONE):
        os.remove(os.path.join(DONE, name))
    entries = []
    if not args.tb_only:
        entries += [(name, command, after, True)
                    for name, command, after in read_list(os.path.join(ROOT, "dv", "regress_builds.list"))]
        entries += [(name, command, after, False)
                    for name, command, after in read_list(os.path.join(ROOT, "dv", "regress.list"), args.tier)]
    if not args.quick:
        tb_runs = read_tb_list(os.path.join(ROOT, "dv", "tb", "regression.list"), args.tier, args.build)
        builds = sorted(set(after for _, _, after in tb_runs))
        for build in builds:
            # A macro build shares most of its objects with its base build through the
            # compiler cache, so it starts once that build is done
            base = build[:-len("macro")] if build.endswith("macro") else None
            entries.append((build, "make -s tb-build BUILD=%s" % build[len("tb-build-"):],
                            base if base in builds else None, True))
        entries += [(name, command, after, False) for name, command, after in tb_runs]
    if args.only:
        entries = [entry for entry in entries if entry[3] or re.search(args.only, entry[0])]
    # Builds that no selected test waits for are left out, but the model library stays,
    # because other builds link it
    wanted = set(entry[2] for entry in entries if not entry[3])
    for name, _, after, build in reversed(entries):
        if build and name in wanted:
            wanted.add(after)
    entries = [entry for entry in entries if not entry[3] or entry[0] in wanted or entry[0] == "model-lib"]
    jobs = [Job(name, command, after, build, args.timeout) for name, command, after, build in entries]

    # Every entry waits for the model library
    for job in jobs:
        if job.name != "model-lib" and not job.after and any(other.name == "model-lib" for other in jobs):
            job.after = "model-lib"
    times = read_times()
    for job in jobs:
        job.cost = times.get(job.name, job.cost)
    # Mutant rows wait for their catching test when make mutants runs beside, so such a test
    # counts the rows' time as well and starts early
    table = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
    for line in open(table):
        if line.startswith("M"):
            test = line.rstrip("\n").split("\t")[6].split()[0]
            for job in jobs:
                if job.name == test or job.name.startswith(test + "-"):
                    job.cost += MUTANT_ROW
    known = read_known(os.path.join(ROOT, "dv", "known_failures.txt"))
    results = {}
    printing = threading.Lock()

    def report(job, result):
        ok, checks, code, seconds, cpu, output = result
        with printing:
            results[job.name] = result
            if job.build:
                print("%-5s %-40s %6.0f s  %6.0f s CPU" % ("BUILT" if ok else "FAIL", job.name, seconds, cpu),
                      flush=True)
                if not ok:
                    print(output[-3000:], flush=True)
            else:
                state = "PASS" if ok else ("XFAIL" if job.name in known else "FAIL")
                if checks:
                    detail = "%d passed, %d failed" % checks
                elif not seconds:
                    detail = output
                else:
                    detail = "no summary line, exit %d" % code
                print("%-5s %-40s %6.0f s  %6.0f s CPU  %s" % (state, job.name, seconds, cpu, detail), flush=True)
            # Mutant rows that wait for this entry may start now
            open(os.path.join(DONE, job.name.replace("/", "_")), "w").close()

    start = time.time()
    schedule(jobs, max(1, args.jobs), args.memory, report)
    # Entries that did not run keep their time from an earlier run
    times.update((name, result[4]) for name, result in results.items() if result[3])
    with open(os.path.join(LOGS, "times.txt"), "w") as handle:
        for name, seconds in sorted(times.items()):
            handle.write("%s %.0f\n" % (name, seconds))
    open(os.path.join(DONE, "all"), "w").close()

    tests = [job for job in jobs if not job.build]
    failed = [job.name for job in jobs if job.build and not results[job.name][0]]
    passed = [job.name for job in tests if results[job.name][0]]
    xfail = [job.name for job in tests if not results[job.name][0] and job.name in known]
    failed += [job.name for job in tests if not results[job.name][0] and job.name not in known]
    for name in xfail:
        print("known issue, still failing: %s (%s)" % (name, known[name]))
    for name in known:
        if name in results and results[name][0]:
            print("known issue now passing, remove it from dv/known_failures.txt: %s" % name)
    holes = os.path.join(ROOT, "build", "tb", "default", "logs")
    if any(name.startswith("tb/default/") for name in passed):
        subprocess.run(["sh", "dv/tb/cover_holes.sh", "dv/tb/cover_points.list", holes], cwd=ROOT)
    for name in failed:
        print("failed: %s" % name)
    build_cpu = sum(results[job.name][4] for job in jobs if job.build)
    test_cpu = sum(results[job.name][4] for job in tests)
    print("regression took %.0f s, %.0f s of CPU (%.0f s in builds, %.0f s in tests)"
          % (time.time() - start, build_cpu + test_cpu, build_cpu, test_cpu))
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
