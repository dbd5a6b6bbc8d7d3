#!/usr/bin/env python3
"""One line per laid-out block from the flow's reports, failing on anything missing."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def block_line(unit, build):
    base = Path("build/pnr") / build / unit
    reports = base / "reports/asap7" / unit / "base"
    logs = base / "logs/asap7" / unit / "base"
    problems = []
    fields = {}

    signoff = reports / "msv_pnr.rpt"
    text = signoff.read_text() if signoff.is_file() else ""
    if not text:
        problems.append("no sign-off report")
    match = re.search(r"^cells (\d+) macros (\d+) area ([\d.]+) core ([\d.]+) utilization ([\d.]+)",
                      text, re.M)
    if match:
        fields["cells"] = int(match[1])
        fields["macros"] = int(match[2])
        fields["area"] = float(match[3])
        fields["util"] = float(match[5])
    elif text:
        problems.append("no cell count")
    match = re.search(r"^unrouted (\d+)", text, re.M)
    if match:
        fields["unrouted"] = int(match[1])
    elif text:
        problems.append("no unrouted count")
    for corner in CORNERS:
        match = re.search(rf"^corner {corner} setup (\S+) hold (\S+)", text, re.M)
        if match:
            fields[corner] = (float(match[1]), float(match[2]))
        elif text:
            problems.append(f"no {corner} slack")

    # Router violations after the last detailed routing iteration
    route_log = logs / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text()) \
        if route_log.is_file() else []
    if counts:
        fields["drc"] = int(counts[-1])
    else:
        problems.append("no detailed routing result")

    def slack(value):
        return f"{value:+.1f}"

    parts = [f"{unit:<18} {build:<8}"]
    if "cells" in fields:
        parts.append(f"cells {fields['cells']:>6} macros {fields['macros']:>3} "
                     f"area {fields['area']:>9.1f} util {fields['util']:4.1f}%")
    for corner in CORNERS:
        if corner in fields:
            setup, hold = fields[corner]
            parts.append(f"{corner} setup {slack(setup)} hold {slack(hold)}")
            if setup < 0 or hold < 0:
                problems.append(f"negative slack at {corner}")
    if "drc" in fields:
        parts.append(f"drc {fields['drc']}")
        if fields["drc"]:
            problems.append("router violations")
    if "unrouted" in fields:
        parts.append(f"unrouted {fields['unrouted']}")
        if fields["unrouted"]:
            problems.append("unrouted nets")
    parts.append("pass" if not problems else "FAIL: " + ", ".join(problems))
    return "  ".join(parts), not problems


def main():
    blocks = sys.argv[1:]
    if not blocks:
        sys.exit("usage: pnr_report.py unit@build ...")
    status = 0
    for block in blocks:
        unit, _, build = block.partition("@")
        line, passed = block_line(unit, build or "default")
        print(line)
        status |= not passed
    sys.exit(status)


if __name__ == "__main__":
    main()
