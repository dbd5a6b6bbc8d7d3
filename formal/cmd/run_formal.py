#!/usr/bin/env python3
"""Runs the msv_cmd SymbiYosys proofs and cover checks, failing on anything but PASS."""
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
BUILD = HERE.parents[1] / "build" / "cmd" / "formal"
HARNESSES = ["jobs", "fetch", "admit"]
TASKS = ["bmc", "cover"]
TIMEOUT = 1500


def run(job):
    harness, task = job
    workdir = BUILD / f"{harness}_{task}"
    cmd = ["sby", "-f", f"cmd_{harness}.sby", task, "-d", str(workdir)]
    try:
        out = subprocess.run(cmd, cwd=HERE, capture_output=True, text=True, timeout=TIMEOUT)
        text = out.stdout + out.stderr
    except subprocess.TimeoutExpired:
        return job, "TIMEOUT", ""
    done = [l for l in text.splitlines() if " DONE (" in l]
    status = done[-1].split("DONE (")[1].split(",")[0] if done else "NO RESULT"
    return job, status, text


def depth(harness, task):
    for line in (HERE / f"cmd_{harness}.sby").read_text().splitlines():
        if line.startswith(f"{task}: depth"):
            return line.split()[-1]
    return "?"


BUILD.mkdir(parents=True, exist_ok=True)
jobs = [(h, t) for h in HARNESSES for t in TASKS]
failed = 0
with ThreadPoolExecutor(max_workers=3) as pool:
    for (harness, task), status, text in pool.map(run, jobs):
        (BUILD / f"{harness}_{task}.log").write_text(text)
        print(f"cmd-formal: {harness} {task} depth {depth(harness, task)}: {status}")
        if status != "PASS":
            failed += 1
print(f"{len(jobs) - failed} passed, {failed} failed")
sys.exit(1 if failed else 0)
