#!/usr/bin/env python3
"""Checks sw/msv_regs.h against the register table of msv_regs.sv and doc/interface.rst."""
import re
import sys

rtl_text, header_text, doc_text = (open(p).read() for p in sys.argv[1:4])
errors = []


def number(text):
    text = text.replace("_", "")
    m = re.fullmatch(r"\d*'([hd])([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(2), 16 if m.group(1) == "h" else 10)
    return int(text, 0)


def parse_rtl():
    globals_, rings, resets = {}, {}, {}
    for kind, name, value in re.findall(
            r"localparam logic \[[^\]]+\] (ADDR|RING|RESET)_(\w+) = ([0-9a-fA-F'_hd]+);", rtl_text):
        table = {"ADDR": globals_, "RING": rings, "RESET": resets}[kind]
        table[name] = number(value)
    return globals_, rings, resets


def parse_header():
    globals_, rings, resets = {}, {}, {}
    for name, value in re.findall(r"#define MSV_REG_(\w+)\s+(0x[0-9a-fA-F]+)u", header_text):
        globals_[name] = int(value, 16)
    for name, value in re.findall(r"#define MSV_RING_(\w+)\s+(0x[0-9a-fA-F]+)u", header_text):
        rings[name] = int(value, 16)
    for name, value in re.findall(r"#define MSV_(\w+)_RESET\s+(\w+?)u", header_text):
        resets[name] = int(value, 0)
    return globals_, rings, resets


def parse_doc():
    entries = {}
    for offsets, name in re.findall(
            r"\* - (0x[0-9A-F]{2,3}(?:, 0x[0-9A-F]{2,3})?)\n\s+- (\w+(?:_LO, HI)?)", doc_text):
        offs = [int(o, 16) for o in offsets.split(", ")]
        prefix = "RING_" if len(offsets.split(", ")[0]) == 4 else ""
        if name.endswith("_LO, HI"):
            base = prefix + name[:-len("_LO, HI")]
            entries[base + "_LO"], entries[base + "_HI"] = offs
        else:
            entries[prefix + name] = offs[0]
    return entries


rtl_g, rtl_r, rtl_reset = parse_rtl()
hdr_g, hdr_r, hdr_reset = parse_header()
doc = parse_doc()

ring_base = rtl_g.pop("RING_BASE", None)
ring_step = rtl_g.pop("RING_STEP", None)
if ring_base != hdr_r.pop("BLOCK", None) or ring_step != hdr_r.pop("STEP", None):
    errors.append("ring block base or step differs")

for name in sorted(set(rtl_g) | set(hdr_g)):
    if rtl_g.get(name) != hdr_g.get(name):
        errors.append(f"global {name}: rtl {rtl_g.get(name)} header {hdr_g.get(name)}")
for name in sorted(set(rtl_r) | set(hdr_r)):
    if rtl_r.get(name) != hdr_r.get(name):
        errors.append(f"ring {name}: rtl {rtl_r.get(name)} header {hdr_r.get(name)}")
for name in sorted(set(rtl_reset) | set(hdr_reset)):
    if rtl_reset.get(name) != hdr_reset.get(name):
        errors.append(f"reset {name}: rtl {rtl_reset.get(name)} header {hdr_reset.get(name)}")

# Every register offset of the specification tables is in the RTL
for name, offset in doc.items():
    if name in rtl_g:
        if rtl_g[name] != offset:
            errors.append(f"doc {name}: offset {offset:#x}, rtl {rtl_g[name]:#x}")
    elif name.startswith("RING_") and name[len("RING_"):] in rtl_r:
        if rtl_r[name[len("RING_"):]] != offset:
            errors.append(f"doc ring {name}: offset {offset:#x}, rtl {rtl_r[name[5:]]:#x}")
    else:
        errors.append(f"doc {name}: missing in the rtl")
if len(doc) < 30:
    errors.append(f"only {len(doc)} registers parsed from the specification")

for e in errors:
    print("check_header:", e)
checked = len(rtl_g) + len(rtl_r) + len(rtl_reset)
print(f"check_header: {checked} rtl entries, {len(doc)} specification entries, {len(errors)} differences")
sys.exit(1 if errors or checked < 40 else 0)
