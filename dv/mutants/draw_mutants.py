#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and appends them to the mutant table."""
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
CONTROL_DIRS = ("rtl/ctrl/",)
SEED_FILE = os.path.join(ROOT, "dv", "mutants", "shuf_seed.txt")

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r" \+ 1\b", " + 2"),
    (r" - 1\b", " - 2"),
    (r"(?<![+\-])\+(?![+:=])", "-"),
    (r"~", ""),
    (r"\|(?![|=])", "&"),
    (r"&(?![&=])", "|"),
]


def candidate_lines(path):
    lines = open(os.path.join(ROOT, path)).read().splitlines()
    found = []
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(("import", "localparam", "parameter", "`", "module", "input",
                                                 "output", "logic", "typedef", "assert", "cover")):
            continue
        mutant = mutate(code)
        if mutant is not None:
            found.append((number, text, mutant + text[len(code):]))
    return found


def mutate(code):
    # Leave the nonblocking assignment operator alone
    head, sep, tail = code.partition("<=") if re.match(r"^\s*[\w\[\]\.:\s]+<=", code) else ("", "", code)
    for pattern, replacement in OPERATORS:
        if re.search(pattern, tail):
            return head + sep + re.sub(pattern, replacement, tail, count=1)
    return None


def shuffled(items, count, seed):
    text = "\n".join("%s\t%d" % (path, number) for path, number, _, _ in items)
    source = "/tmp/msv_shuf_source_%s" % seed
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source], input=text,
                         capture_output=True, text=True, check=True).stdout
    keys = [tuple(line.split("\t")) for line in out.splitlines()]
    index = {(path, str(number)): (path, number, old, new) for path, number, old, new in items}
    return [index[key] for key in keys]


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    seed = open(SEED_FILE).read().strip()
    units = [p for p in sorted(glob.glob("rtl/*/msv_*.sv", root_dir=ROOT))
             if not p.endswith("_chk.sv") and not p.endswith("_pkg.sv") and "rtl/common/" not in p]
    existing = set()
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("M"):
                fields = line.rstrip("\n").split("\t")
                existing.add((fields[1], fields[2]))
    pools = {"control": [], "datapath": []}
    for path in units:
        kind = "control" if path.startswith(CONTROL_DIRS) else "datapath"
        for number, old, new in candidate_lines(path):
            if (path, str(number)) not in existing:
                pools[kind].append((path, number, old, new))
    rows = []
    for kind in ("control", "datapath"):
        for path, number, old, new in shuffled(pools[kind], count // 2, seed + kind):
            rows.append((kind, path, number, old.strip(), new.strip()))
    new_table = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_table:
            handle.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL only.\n")
            handle.write("# id\tfile\tline\tclass\told text\tnew text\tcatching test\n")
        start = max([int(line.split("\t")[0][1:]) for line in open(TABLE) if line.startswith("M")] or [0])
        for offset, (kind, path, number, old, new) in enumerate(rows):
            handle.write("M%02d\t%s\t%d\t%s\t%s\t%s\t-\n" % (start + offset + 1, path, number, kind, old, new))
    print("drew %d rows into %s" % (len(rows), TABLE))


if __name__ == "__main__":
    main()
