#!/usr/bin/env python3
"""Record one unit's cells, area, macros and worst slack per corner from its flow run."""
import glob
import re
import sys

unit, build, stage, unit_dir, results_path = sys.argv[1:6]
kept = sys.argv[6:]
log_name = "hier.log" if stage == "hier" else "sta.log"


def fail(message):
    print(f"{unit}: {message}")
    sys.exit(1)


# Worst slack per corner and check from the sta.tcl log, then that of each named path
slack = {}
paths = {}
unmatched = []
corner = check = path = None
total = None
with open(f"{unit_dir}/{log_name}") as handle:
    for line in handle:
        line = line.strip()
        # hier.tcl counts the whole block, each child abstract with its own totals
        counted = re.match(r"total cells (\d+) area (\d+) macros (\d+)$", line)
        if counted:
            total = counted.groups()
            continue
        header = re.match(r"corner (\w+) (setup|hold)$", line)
        named = re.match(r"path (\S+) (\w+) setup$", line)
        if header:
            corner, check = header.groups()
            path = None
            continue
        if named:
            path, corner = named.groups()
            paths[(path, corner)] = None
            continue
        if re.match(r"path (\S+) unmatched$", line):
            unmatched.append(line.split()[1])
            continue
        # A report holds one path per path group (clk, and asynchronous where a reset
        # synchronizer drives the recovery checks), so we keep the worst
        value = re.match(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", line)
        if value and corner:
            key = (path, corner) if path else (corner, check)
            table = paths if path else slack
            found = float(value.group(1))
            table[key] = found if table.get(key) is None else min(table[key], found)

wanted = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]
missing = [key for key in wanted if key not in slack]
if missing:
    fail(f"no slack found for {missing} in {unit_dir}/{log_name}")

if stage == "hier":
    if total is None:
        fail(f"no total line in {unit_dir}/{log_name}")
    cells, area, macros = total
    line = (f"{unit} build={build} stage={stage} cells={cells} area={area} macros={macros} "
            + " ".join(f"{c}_{k}={slack[(c, k)]:.1f}" for c, k in
                       [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]))
    for (path, corner), value in paths.items():
        line += f" {path}_{corner}_setup=" + ("none" if value is None else f"{value:.1f}")
    print(line)
    with open(results_path, "a") as handle:
        handle.write(line + "\n")
    if any(value is None for value in paths.values()):
        fail("no slack found for a path through a child")
    if min(slack[("WC", "setup")], slack[("BC", "setup")]) < 0:
        fail("negative setup slack")
    sys.exit(0)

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

# Instances of each kept block, which the cell count includes and the area does not
kept_count = {}
for block in kept:
    found = re.findall(rf"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?\S*{block}\S*$", stat, re.M)
    kept_count[block] = sum(int(count) for count in found)

line = (f"{unit} build={build} stage={stage} cells={cells.group(1)} "
        f"area={float(area.group(1)):.0f} macros={macros} "
        + " ".join(f"{c}_{k}={slack[(c, k)]:.1f}" for c, k in wanted))
if kept:
    line += " kept=" + ",".join(f"{block}:{count}" for block, count in kept_count.items()
                                if count)
for (path, corner), value in paths.items():
    line += f" {path}_{corner}_setup=" + ("none" if value is None else f"{value:.1f}")
print(line)
with open(results_path, "a") as handle:
    handle.write(line + "\n")

if unmatched:
    fail(f"named paths matched no port or pin: {unmatched}")
missing = [path for (path, _), value in paths.items() if value is None and
           not path.startswith("kept_")]
if missing:
    fail(f"no slack found for the named paths {missing}")

# Hold is repaired after clock tree synthesis, so only setup fails here
if min(slack[("WC", "setup")], slack[("BC", "setup")]) < 0:
    fail("negative setup slack")
