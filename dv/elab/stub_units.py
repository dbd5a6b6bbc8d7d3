#!/usr/bin/env python3
"""Writes the file list of one elaboration part, with the units checked in other parts as stubs."""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PORT = re.compile(r"^\s*(input|output)\b(.*?)(\w+)\s*((?:\[[^]]*\]\s*)*)(=[^,]*)?,?\s*(//.*)?$")


def expand(list_file, defines, files):
    for line in open(os.path.join(ROOT, list_file)):
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("+define+"):
            defines.append(line)
        elif line.startswith("-f "):
            expand(line[3:].strip(), defines, files)
        else:
            files.append(line)


def module_of(path):
    for line in open(os.path.join(ROOT, path)):
        match = re.match(r"^module\s+(\w+)", line)
        if match:
            return match.group(1)
    return None


def header(path, name):
    """The lines of the unit's header, its inputs, its outputs and its unpacked array ports."""
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    start = next(index for index, text in enumerate(lines) if text.startswith("module " + name))
    end = next(index for index in range(start, len(lines)) if lines[index].startswith(");"))
    # A unit with parameters could be instantiated with values other than those its own part uses
    if any(re.match(r"^\s*(parameter|#\()", text) for text in lines[start:end]):
        sys.exit("%s: %s has parameters, so it cannot be elaborated once for all its instances" % (path, name))
    inputs, outputs, arrays = [], [], set()
    for text in lines[start:end]:
        if not re.match(r"^\s*(input|output|inout)\b", text):
            continue
        match = PORT.match(text)
        if not match:
            sys.exit("%s: cannot read the port line: %s" % (path, text.strip()))
        if match.group(4).count("[") > 1:
            sys.exit("%s: port %s has more than one unpacked dimension" % (path, match.group(3)))
        if match.group(4):
            arrays.add(match.group(3))
        (inputs if match.group(1) == "input" else outputs).append(match.group(3))
    return lines[start:end + 1], inputs, outputs, arrays


def read_arcs(path):
    """The inputs that reach each output through logic alone, as the unit's own part found them."""
    arcs, output = {}, None
    for line in open(path):
        line = line.strip()
        if line.startswith("ARC "):
            output = line[4:]
            arcs[output] = []
        elif line:
            arcs[output].append(line.rsplit("/", 1)[-1])
    return arcs


def stub(path, name, arcs):
    """The unit's own header, with every output a flop of the parity of all inputs.

    Every input is then read and every output has exactly one driver, so the part that
    holds the stub still sees an undriven or multiply driven net between units. An output
    that some inputs reach through logic alone in the unit also takes the parity of those
    inputs without a flop, so a loop through the unit is still found, at the width of whole
    ports."""
    head, inputs, outputs, arrays = header(path, name)
    if sorted(arcs) != sorted(outputs):
        sys.exit("%s: the arcs of %s do not name its outputs" % (path, name))
    if "clk" not in inputs:
        sys.exit("%s: a stub needs a clk input" % path)
    data = [port for port in inputs if port != "clk"]
    body = ["", "  logic stub_parity;"]
    # Unpacked inputs are streamed into vectors first
    body += ["  logic [$bits(%s)-1:0] stub_%s;" % (port, port) for port in data if port in arrays]
    body += [""]
    body += ["  assign stub_%s = {>>{%s}};" % (port, port) for port in data if port in arrays]
    body += ["  assign stub_parity = ^{%s};" % ", ".join(
        ("stub_" + port) if port in arrays else port for port in data), ""]

    # Outputs reached through logic
    for port in outputs:
        if not arcs[port]:
            continue
        if port in arrays:
            sys.exit("%s: output %s is an unpacked array reached through logic" % (path, port))
        sources = ", ".join(("stub_" + source) if source in arrays else source for source in arcs[port])
        body += ["  logic [$bits(%s)-1:0] stub_%s_q;" % (port, port),
                 "  assign %s = type(%s)'(stub_%s_q ^ {$bits(%s) {^{%s}}});" % (port, port, port, port, sources)]
    body += ["", "  always_ff @(posedge clk) begin"]
    for port in outputs:
        if arcs[port]:
            body.append("    stub_%s_q <= {$bits(%s) {stub_parity}};" % (port, port))
        elif port in arrays:
            body.append("    for (int index = 0; index < $size(%s); index++) begin" % port)
            body.append("      %s[index] <= type(%s[index])'({$bits(%s[index]) {stub_parity}});" % (port, port, port))
            body.append("    end")
        else:
            body.append("    %s <= type(%s)'({$bits(%s) {stub_parity}});" % (port, port, port))
    body += ["  end", "", "endmodule", ""]
    return "\n".join(head + body)


# Flops are entered only through their asynchronous ports, as check models them
FLOP_CUT = "-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre[D,CLK,EN,SRST]"


def arcs_script(path, name, arcs_file):
    """Yosys commands that write, for each output, the inputs that reach it through logic alone."""
    _, _, outputs, _ = header(path, name)
    # A clocked memory read would need its own cut, and the units have none
    commands = ["select -assert-none t:$memrd_v2 r:CLK_ENABLE=1 %i"]
    for port in outputs:
        commands.append("tee -q -a %s log ARC %s" % (arcs_file, port))
        commands.append("tee -q -a %s select -list w:%s %%ci*:%s i:* %%i" % (arcs_file, port, FLOP_CUT))
    return "\n".join(commands) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="file list of the build, rtl/builds/msv_<build>.f")
    parser.add_argument("--stub", default="", help="comma-separated units to replace by stubs")
    parser.add_argument("--out", required=True, help="file list to write; the stubs go beside it")
    parser.add_argument("--top", required=True, help="top of the part")
    parser.add_argument("--arcs", default="", help="folder of the <unit>.arcs files of the stubbed units")
    args = parser.parse_args()
    defines, files = [], []
    expand(args.list, defines, files)
    stubbed = [name for name in args.stub.split(",") if name]
    kept, stubs = [], []
    base = os.path.splitext(args.out)[0]
    for path in files:
        name = module_of(path)
        if name in stubbed:
            arcs_file = os.path.join(args.arcs, name + ".arcs")
            if not os.path.exists(arcs_file):
                sys.exit("%s: no arcs of %s, its own part must run first" % (args.out, name))
            stubs.append(stub(path, name, read_arcs(arcs_file)))
            stubbed.remove(name)
        else:
            kept.append(path)
        if name == args.top:
            if os.path.exists(base + ".arcs"):
                os.remove(base + ".arcs")
            open(base + "_arcs.ys", "w").write(arcs_script(path, name, base + ".arcs"))
    if stubbed:
        sys.exit("no file defines %s" % ", ".join(stubbed))
    stub_file = base + "_stubs.sv"
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    open(stub_file, "w").write("// Generated by dv/elab/stub_units.py\n" + "\n".join(stubs))
    open(args.out, "w").write("\n".join(defines + kept + [stub_file]) + "\n")


if __name__ == "__main__":
    main()
