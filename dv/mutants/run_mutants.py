#!/usr/bin/env python3
"""Applies each row of the mutant table to a copy of the tree and runs its catching test."""
import argparse
import concurrent.futures
import difflib
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from regress import read_list  # noqa: E402
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
# A failure is a build error only when a compiler failed and the simulation never ran
COMPILE_FAIL = re.compile(r"Exiting due to \d+ error|: error: ")
RAN = re.compile(r"S i m u l a t i o n|%Fatal|%Error: [^ ]+: Verilog|Verilog \$stop|Verilog \$finish|Assertion failed|passed, \d+ failed")
SUMMARY = re.compile(r"(\d+) passed, (\d+) failed")
# Rows running, their memory and the limits on both
GATE = threading.Condition()
# Peak memory of one row in GB by its catching test. A cmd row took 4.4 GB when msv_cmd was
# still inlined into the testbench's 42 MB C++ file, and keeps that budget.
ROW_MEMORY = [(r"^cmd", 4.5), (r"^dc-", 2.0), (r"", 1.5)]


# A catching test may be narrowed by make variables after its name, such as CMD_CASE='lead'
NARROW = re.compile(r"^(\s*\w+=('[^']*'|[^\s']+))*\s*$")


def read_table():
    rows = []
    for index, line in enumerate(open(TABLE), 1):
        if line.startswith("M"):
            ident, path, number, kind, old, new, column = line.rstrip("\n").split("\t")[:7]
            test, _, narrow = column.partition(" ")
            if not NARROW.match(narrow):
                raise SystemExit("%s:%d: expected <test> [VARIABLE=value ...]" % (TABLE, index))
            rows.append(dict(id=ident, path=path, line=int(number), kind=kind, old=old, new=new, test=test,
                             narrow=narrow.strip(), table_line=index))
    return rows


def git(*arguments):
    result = subprocess.run(("git",) + arguments, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                            text=True)
    return result.stdout if result.returncode == 0 else None


def follow_history(row, lines):
    """The row's line in lines, followed from the commit that last wrote the row, or None.

    The file at that commit must hold the old text at the recorded line. The line is then
    carried through the differences between that file and lines, so edits above it move it."""
    blame = git("blame", "--porcelain", "-L", "%d,%d" % (row["table_line"], row["table_line"]), "--",
                os.path.relpath(TABLE, ROOT))
    if not blame or blame.startswith("0" * 40):
        return None
    recorded = git("show", "%s:%s" % (blame.split()[0], row["path"]))
    if recorded is None:
        return None
    recorded = recorded.split("\n")
    index = row["line"] - 1
    if index >= len(recorded) or recorded[index].strip() != row["old"]:
        return None
    matcher = difflib.SequenceMatcher(None, recorded, lines, autojunk=False)
    for tag, start, end, new_start, _ in matcher.get_opcodes():
        if tag == "equal" and start <= index < end:
            return new_start + index - start + 1
    return None


def find_line(row, lines):
    """The line that the row plants, or None when its old text is gone from the file."""
    number = row["line"]
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) <= 1:
        return matches[0] if matches else None
    followed = follow_history(row, lines)
    if followed in matches:
        return followed
    # Without the history the nearest occurrence wins. A tie goes to the later line, because
    # lines added above a row are the more common edit.
    return min(matches, key=lambda match: (abs(match - number), -match))


def read_reasons(name):
    reasons = {}
    path = os.path.join(ROOT, "dv", "mutants", name)
    if os.path.exists(path):
        for line in open(path):
            if line.startswith("M"):
                ident, _, reason = line.strip().partition(" ")
                reasons[ident] = reason
    return reasons


def test_command(name):
    """The regression entry of that name, or else every entry named name-<group>, in order."""
    entries = [(entry, command) for entry, command, _ in read_list(os.path.join(ROOT, "dv", "regress.list"))]
    for entry, command in entries:
        if entry == name:
            return command
    group = [command for entry, command in entries if entry.startswith(name + "-")]
    if group:
        return " && ".join(group)
    raise SystemExit("catching test %s is not in dv/regress.list" % name)


# Build products that no RTL file feeds, shared by every copy when the regression has made them
SHARED_PRODUCTS = ("build/fpu/vectors", "build/dc/libdcref.so", "build/dc/libdctb.a", "build/dc/cobj",
                   "build/model/libmsv_model.so")


def regression_done():
    return os.path.exists(os.path.join(ROOT, "build", "regress", "done", "all"))


def wait_for_regression(row):
    """Waits until the regression running beside has run the row's catching test or ended.

    The unmutated test then has filled the compiler cache, so the copy compiles only what
    its planted line changes."""
    done = os.path.join(ROOT, "build", "regress", "done")
    names = [entry for entry, _, _ in read_list(os.path.join(ROOT, "dv", "regress.list"))
             if entry == row["test"] or entry.startswith(row["test"] + "-")]
    while not regression_done():
        if all(os.path.exists(os.path.join(done, name)) for name in names):
            return
        time.sleep(10)


def run_row(row, timeout, after_regression=False):
    if after_regression:
        wait_for_regression(row)
    memory = next(size for pattern, size in ROW_MEMORY if re.search(pattern, row["test"]))
    with GATE:
        while GATE.running and (GATE.running >= GATE.jobs or GATE.used + memory > GATE.memory):
            GATE.wait(10)
            if GATE.later and regression_done():
                GATE.jobs, GATE.memory = GATE.later
                GATE.later = None
        GATE.running += 1
        GATE.used += memory
    try:
        start = time.time()
        state, output = apply_and_run(row, timeout)
        return row, state, output, time.time() - start
    finally:
        with GATE:
            GATE.running -= 1
            GATE.used -= memory
            GATE.notify_all()


def apply_and_run(row, timeout):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "doc", "Makefile", "syn", "sw", "formal"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(source):
            shutil.copy2(source, copy)
    # Copies keep their times, so make sees the shared products as up to date
    for item in SHARED_PRODUCTS:
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        elif os.path.exists(source):
            shutil.copy2(source, target)
    target = os.path.join(copy, row["path"])
    lines = open(target).read().split("\n")
    number = find_line(row, lines)
    if number is None:
        return "line gone", ""
    row["planted"] = number
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    open(target, "w").write("\n".join(lines))
    # Every copy compiles through the cache of the tree it was taken from, with paths hashed
    # relative to that tree, so only the C++ that the planted line changes is compiled again
    environment = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", os.path.join(ROOT, "build", "ccache")),
                       CCACHE_BASEDIR=ROOT)
    # The row's CPU time is that of every process of its test, waited for by wait4
    log_name = os.path.join(WORK, row["id"] + ".log")
    with open(log_name, "w") as log:
        command = test_command(row["test"])
        if row["narrow"]:
            command = " && ".join("%s %s" % (part, row["narrow"]) for part in command.split(" && "))
        process = subprocess.Popen(command, shell=True, cwd=copy, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        timer = threading.Timer(timeout, lambda: os.killpg(process.pid, 9))
        timer.start()
        start = time.time()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    row["cpu"] = usage.ru_utime + usage.ru_stime
    code = os.waitstatus_to_exitcode(status)
    output = open(log_name).read()
    if time.time() - start >= timeout:
        return "survived (wall-clock time-out after %d s is no kill)" % timeout, output
    summary = SUMMARY.findall(output)
    # Only a test that ran can kill. A compiler killed by the kernel or a crash before the
    # simulation started prints no error line, and is a failed build, not a kill.
    if code != 0 and not RAN.search(output):
        return "build error" if COMPILE_FAIL.search(output) else "no test ran (exit %d)" % code, output
    if code != 0 or (summary and int(summary[-1][1]) > 0):
        return "killed", output
    return "survived", output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--memory", type=float, default=18.0,
                        help="GB that the running rows may hold, one row always allowed")
    parser.add_argument("--after-regression-limits", default="",
                        help="JOBS,GB that apply once the regression beside has ended")
    parser.add_argument("--tests", default="", help="comma-separated catching tests to run, all by default")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run, all by default")
    parser.add_argument("--where", action="store_true", help="print the line each row plants and run nothing")
    parser.add_argument("--after-regression", action="store_true",
                        help="start each row once dv/regress.py, running beside, has run its catching test")
    args = parser.parse_args()
    os.makedirs(WORK, exist_ok=True)
    rows = [row for row in read_table() if row["test"] != "-"]
    if args.tests:
        rows = [row for row in rows if row["test"] in args.tests.split(",")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    # One row of each catching test starts first, so the rows after it find most of that
    # test's objects in the compiler cache
    first_tests = set()
    first_rows = []
    for row in rows:
        if row["test"] not in first_tests:
            first_tests.add(row["test"])
            first_rows.append(row)
    rows = first_rows + [row for row in rows if row not in first_rows]
    if args.where:
        for row in rows:
            number = find_line(row, open(os.path.join(ROOT, row["path"])).read().split("\n"))
            print("%s %s:%d %s" % (row["id"], row["path"], row["line"],
                                   "line gone" if number is None else "plants line %d" % number))
        return 0
    waived = read_reasons("waivers.txt")
    known = read_reasons("known_survivors.txt")
    failing = []
    print("%d rows, %d at a time, logs in %s" % (len(rows), args.jobs, os.path.relpath(WORK, ROOT)), flush=True)
    # Rows that wait for the regression or for memory hold no slot while they wait
    GATE.running, GATE.used, GATE.jobs, GATE.memory = 0, 0.0, args.jobs, args.memory
    GATE.later = None
    if args.after_regression and args.after_regression_limits:
        jobs, memory = args.after_regression_limits.split(",")
        GATE.later = (int(jobs), float(memory))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows) or 1) as pool:
        futures = [pool.submit(run_row, row, args.timeout, args.after_regression) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, state, _, seconds = future.result()
            verdict = "KILLED"
            if state.startswith("survived") and row["id"] in waived:
                state = "survived, waived: " + waived[row["id"]]
                verdict = "WAIVED"
            elif state.startswith("survived") and row["id"] in known:
                state = "survived, known issue: " + known[row["id"]]
                verdict = "KNOWN"
            elif state != "killed":
                verdict = "FAIL"
                failing.append(row["id"])
            elif row["id"] in known or row["id"] in waived:
                state = "killed, remove it from known_survivors.txt or waivers.txt"
            print("%-6s %s %-32s %-18s %6.0f s %6.0f s CPU  %s" % (verdict, row["id"], "%s:%d" % (
                row["path"], row.get("planted", row["line"])), " ".join((row["test"], row["narrow"])).strip(),
                seconds, row.get("cpu", 0.0), state),
                  flush=True)

    # The closing lines name every failing row, so a log cut short at the end still shows them
    failing.sort()
    for ident in failing:
        row = next(row for row in rows if row["id"] == ident)
        print("failed: %s %s:%d %s" % (ident, row["path"], row["line"], row["test"]))
    print("rows took %.0f s of CPU" % sum(row.get("cpu", 0.0) for row in rows))
    print("%d passed, %d failed%s" % (len(rows) - len(failing), len(failing),
                                      (": " + " ".join(failing)) if failing else ""))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
