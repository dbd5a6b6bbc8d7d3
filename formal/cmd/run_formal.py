#!/usr/bin/env python3
"""Runs the msv_cmd SymbiYosys proofs and cover checks, failing on anything but PASS."""
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
# Under the build folder of make cmd-formal, or build/cmd when run alone
BUILD = HERE.parents[1] / os.environ.get("CMD_BUILD", "build/cmd") / "formal"

# Longest first, so two workers finish together
JOBS = [
    ("jobs", "order"),
    ("jobs", "jobs"),
    ("fetch", "bmc"),
    ("admit", "sched"),
    ("admit", "admit"),
    ("admit", "cover"),
    ("jobs", "cover"),
    ("fetch", "cover"),
]

# Eight tasks on two workers: even if every one timed out, the run would end in 16 minutes.
# The longest task took 173 s at a load of 40 on eight cores.
WORKERS = int(os.environ.get("FORMAL_JOBS", "2"))
TIMEOUT = int(os.environ.get("FORMAL_TIMEOUT", "240"))


def task_option(harness, task, section, key):
    """A task's value of key in one section of its .sby file, or its first line if key is None."""
    lines = (HERE / f"cmd_{harness}.sby").read_text().splitlines()
    sections = {}
    current = None
    for line in lines:
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            current = line[1:-1]
            sections[current] = []
        elif current and line and not line.startswith("#"):
            sections[current].append(line)
    tasks = {word for line in sections.get("tasks", []) for word in line.split()}
    for line in sections.get(section, []):
        prefix, sep, rest = line.partition(":")
        if sep and prefix.split() and set(prefix.split()) <= tasks:
            if task not in prefix.split():
                continue
            line = rest.strip()
        if key is None:
            return line
        if line.split()[0] == key:
            return line.split(None, 1)[1]
    return ""


def run(job):
    harness, task = job
    workdir = BUILD / f"{harness}_{task}"
    cmd = ["sby", "-f", f"cmd_{harness}.sby", task, "-d", str(workdir)]
    start = time.monotonic()
    # A group of its own, so a time-out also stops the solver processes under sby
    try:
        proc = subprocess.Popen(cmd, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, start_new_session=True)
    except OSError as error:
        return job, "ERROR", 0.0, str(error)
    try:
        text, _ = proc.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            text, _ = proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            text, _ = proc.communicate()
        return job, "TIMEOUT", time.monotonic() - start, text
    done = [line for line in text.splitlines() if " DONE (" in line]
    status = done[-1].split("DONE (")[1].split(",")[0] if done else "NO RESULT"
    if status == "PASS" and proc.returncode != 0:
        status = f"PASS with exit code {proc.returncode}"
    return job, status, time.monotonic() - start, text


if __name__ == "__main__":
    BUILD.mkdir(parents=True, exist_ok=True)
    failed = 0
    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        for (harness, task), status, seconds, text in pool.map(run, JOBS):
            (BUILD / f"{harness}_{task}.log").write_text(text)
            depth = task_option(harness, task, "options", "depth") or "?"
            mode = task_option(harness, task, "options", "mode") or "?"
            engine = task_option(harness, task, "engines", None) or "?"
            print(f"cmd-formal: {harness:5} {task:5} {mode:5} depth {depth:>2}  {engine:18} "
                  f"{status:8} {seconds:6.0f} s", flush=True)
            if status != "PASS":
                failed += 1
    print(f"{len(JOBS) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)
