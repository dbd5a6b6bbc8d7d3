#!/usr/bin/env python3
"""Pick the per-corner worst slack out of the sta.tcl log and record it."""
import re
import sys

unit, log_path = sys.argv[1], sys.argv[2]
slack = {}
corner = check = None
with open(log_path) as handle:
    for line in handle:
        header = re.match(r"corner (\w+) (setup|hold)$", line.strip())
        if header:
            corner, check = header.groups()
            continue
        value = re.match(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", line.strip())
        if value and corner:
            slack[(corner, check)] = float(value.group(1))
            corner = check = None

wanted = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]
missing = [key for key in wanted if key not in slack]
if missing:
    print(f"{unit}: no slack found for {missing} in {log_path}")
    sys.exit(1)

line = f"{unit} " + " ".join(f"{c}_{k}={slack[(c, k)]:.1f}" for c, k in wanted)
print(line)
with open("build/fpu/syn/ops.txt", "a") as handle:
    handle.write(line + "\n")

# Hold is repaired after clock tree synthesis, so only setup fails here
if min(slack[("WC", "setup")], slack[("BC", "setup")]) < 0:
    print(f"{unit}: negative setup slack")
    sys.exit(1)
