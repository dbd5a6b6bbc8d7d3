#!/usr/bin/env python3
"""Record one unit's cells, area, macros and worst slack per corner from its flow run."""
import glob
import re
import sys

unit, build, stage, unit_dir, results_path = sys.argv[1:6]


def fail(message):
    print(f"{unit}: {message}")
    sys.exit(1)


# Worst slack per corner and check from the sta.tcl log
slack = {}
corner = check = None
with open(f"{unit_dir}/sta.log") as handle:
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
    fail(f"no slack found for {missing} in {unit_dir}/sta.log")

# Cells, area and macros from the Yosys statistics of the flattened netlist
stat_files = glob.glob(f"{unit_dir}/reports/**/synth_stat.txt", recursive=True)
if len(stat_files) != 1:
    fail(f"expected one synth_stat.txt under {unit_dir}/reports, found {len(stat_files)}")
with open(stat_files[0]) as handle:
    stat = handle.read()
cells = re.search(r"^\s*(\d+)\s+[\d.E+-]+\s+cells$", stat, re.M) or \
    re.search(r"Number of cells:\s+(\d+)", stat)
area = re.search(r"Chip area for (?:top )?module '[^']*':\s+([\d.]+)", stat) or \
    re.search(r"^\s*\d+\s+([\d.E+-]+)\s+cells$", stat, re.M)
if not cells or not area:
    fail(f"no cell count or area in {stat_files[0]}")
macros = sum(int(count) for count in
             re.findall(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?fake\w+$", stat, re.M))

line = (f"{unit} build={build} stage={stage} cells={cells.group(1)} "
        f"area={float(area.group(1)):.0f} macros={macros} "
        + " ".join(f"{c}_{k}={slack[(c, k)]:.1f}" for c, k in wanted))
print(line)
with open(results_path, "a") as handle:
    handle.write(line + "\n")

# Hold is repaired after clock tree synthesis, so only setup fails here
if min(slack[("WC", "setup")], slack[("BC", "setup")]) < 0:
    fail("negative setup slack")
