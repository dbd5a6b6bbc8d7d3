#!/usr/bin/env python3
"""Drop the parameter lists of black-box instances, which the timing tools' Verilog reader refuses."""
import re
import sys

source, target = sys.argv[1:3]
blocks = set(sys.argv[3:])
with open(source) as handle:
    text = handle.read()


def strip(match):
    return f"  {match.group(1)} " if match.group(1) in blocks else match.group(0)


text = re.sub(r"^  (\w+) #\(\n(?:    [^\n]*\n)*?  \) ", strip, text, flags=re.M)
with open(target, "w") as handle:
    handle.write(text)
