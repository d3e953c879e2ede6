#!/usr/bin/env python3
# ============================================================================
# gls_filelist.py : testbench file list with the RTL swapped for a netlist
# ============================================================================
"""Prints a Verilator file list that builds a testbench around a netlist.

usage: gls_filelist.py TESTBENCH_LIST NETLIST_LIST

The testbench list is expanded through its nested -f lists. Its RTL files
(under rtl/) are dropped except packages, which the testbench needs for its
types, and the netlist list (defines, macro models and the cell netlist)
takes their place. A netlist list that defines KR_GLS_PART holds one part
of the unit, which runs beside the RTL, so the RTL files are kept. Paths are
taken from the working folder, as Verilator takes them.
"""
import os
import sys


def tokens(path):
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0]
            yield from line.split()


def expand(path, out):
    words = list(tokens(path))
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            expand(words[index + 1], out)
            index += 2
            continue
        if word.startswith(("+", "-")):
            out.append(word)
        else:
            out.append(os.path.abspath(word))
        index += 1


def is_rtl(word, root):
    if word.startswith(("+", "-")):
        return False
    rtl = os.path.join(root, "rtl") + os.sep
    return word.startswith(rtl) and not word.endswith("_pkg.sv")


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip().splitlines()[2])
    testbench, netlist = sys.argv[1:]
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

    words = []
    expand(testbench, words)
    kept = [word for word in words if not is_rtl(word, root)]
    if len(kept) == len(words):
        sys.exit("%s: no RTL file to replace" % testbench)
    if "+define+KR_GLS_PART" in tokens(netlist):
        kept = words

    # Defines of the netlist list go first, so they reach every testbench file
    print("-f " + os.path.abspath(netlist))
    seen = set()
    for word in kept:
        if word not in seen:
            print(word)
            seen.add(word)


if __name__ == "__main__":
    main()
