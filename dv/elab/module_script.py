#!/usr/bin/env python3
"""Writes the Yosys script that elaborates one build module by module, each module once."""
import os
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)")
PACKAGE = re.compile(r"^\s*package\s+\w+")
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^]]*\]\s*)*\()")
LATCHES = "t:$dlatch t:$adlatch t:$dlatchsr t:$sr"


def expand(list_file, defines, files):
    for line in open(list_file):
        line = line.split("//", 1)[0].strip()
        if line.startswith("+define+"):
            defines.append(line[len("+define+"):])
        elif line.startswith("-f "):
            expand(line[3:].strip(), defines, files)
        elif line:
            files.append(line)


def main():
    list_file, top, stub_folder = sys.argv[1:4]
    defines, files = [], []
    expand(list_file, defines, files)

    # One module or package a file
    packages, file_of, has_parameters, text_of = [], {}, {}, {}
    for path in files:
        text = open(path).read()
        if any(PACKAGE.match(line) for line in text.split("\n")):
            packages.append(path)
            continue
        names = [match.group(1) for match in map(MODULE.match, text.split("\n")) if match]
        if len(names) != 1:
            sys.exit("%s: expected one module, found %d" % (path, len(names)))
        file_of[names[0]] = path
        text_of[names[0]] = text
        header = text[:text.find(");")]
        has_parameters[names[0]] = "parameter" in header

    children = {}
    for name, text in text_of.items():
        found = (match.group(1) for match in map(INSTANCE.match, text.split("\n")) if match)
        children[name] = sorted(set(child for child in found if child in file_of and child != name))

    # A module without parameters elaborates the same in every instance, so it is checked once
    # as its own top and its parents see it as a blackbox. A module with parameters is
    # elaborated inside each parent that instantiates it, with that instance's values.
    order, seen = [], set()

    def visit(name):
        if name in seen:
            return
        seen.add(name)
        for child in children[name]:
            visit(child)
        if not has_parameters[name] or name == top:
            order.append(name)

    if top not in file_of:
        sys.exit("%s: no file defines %s" % (list_file, top))
    visit(top)

    def inlined(name):
        result = [file_of[name]]
        for child in children[name]:
            if has_parameters[child]:
                result += [path for path in inlined(child) if path not in result]
        return result

    # A checked module appears to its parents as its own header, marked as a blackbox
    os.makedirs(stub_folder, exist_ok=True)
    for name in order:
        text = text_of[name]
        start = re.search(r"^module\s+%s\b" % name, text, re.M)
        end = text.find("\n);", start.start())
        if end < 0:
            sys.exit("%s: cannot find the end of the header of %s" % (file_of[name], name))
        stub = "(* blackbox *)\n%s\nendmodule\n" % text[start.start():end + 3]
        open(os.path.join(stub_folder, name + ".sv"), "w").write(stub)

    def stub_of(name):
        result = []
        for child in children[name]:
            result += stub_of(child) if has_parameters[child] else [child]
        return result

    define_flags = " ".join("-D " + define for define in defines)
    for name in order:
        sources = packages + inlined(name)
        stubs = sorted(set(stub_of(name)))
        sources += [os.path.join(stub_folder, child + ".sv") for child in stubs]
        print("log checking %s" % name)
        print("read_slang %s --top %s %s" % (define_flags, name, " ".join(sources)))
        print("hierarchy -check -top %s" % name)
        print("proc")
        print("opt_clean")
        print("check -assert")
        print("select -assert-none %s" % LATCHES)
        print("design -reset")
    print("log elaborated %d modules once each" % len(order))


if __name__ == "__main__":
    main()
