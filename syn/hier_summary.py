#!/usr/bin/env python3
"""Close make synth-hier with the figure of the top level per corner and every block that missed."""
import re
import sys

results_path, top = sys.argv[1:3]
blocks = sys.argv[3:]

figures = {}
with open(results_path) as handle:
    for line in handle:
        fields = line.split()
        if not fields:
            continue
        values = dict(re.findall(r"(\w+)=(\S+)", line))
        figures[fields[0]] = values

status = 0
for block in blocks + ([] if top in blocks else [top]):
    if block == top and top not in figures:
        continue
    if block not in figures:
        print(f"{block}: no figure")
        status = 1
        continue
    values = figures[block]
    missed = [f"{key}={values[key]}" for key in ("WC_setup", "BC_setup")
              if float(values[key]) < 0]
    if missed:
        print(f"{block}: missed, {' '.join(missed)}")
        status = 1

if top in figures:
    values = figures[top]
    print(f"{top}: cells {values['cells']}, area {values['area']} um2, macros {values['macros']}")
    for corner in ("WC", "BC"):
        print(f"{top} {corner}: setup {values[corner + '_setup']} ps, "
              f"hold {values[corner + '_hold']} ps")
else:
    print(f"{top}: not timed")
    status = 1
sys.exit(status)
