#!/usr/bin/env python3
# ============================================================================
# equiv.py : prove a surviving mutant equivalent with eqy
# ============================================================================
"""Builds gold and mutated copies of one module and runs eqy on them.

Usage: equiv.py ID MODULE [PARAM=VALUE ...] [--files LIST] [--blackbox MODULE ...]
[--group]. Prints PASS when eqy proves the two designs equivalent, FAIL
otherwise.
"""
import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

CONFIG = """[gold]
read_slang {pkg} {files} gold.sv --top {top} {params}
prep -top {top}
memory_map

[gate]
read_slang {pkg} {files} gate.sv --top {top} {params}
prep -top {top}
memory_map
"""

STRATEGY_SBY = """
[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""

# Every partition costs an sby run of about a second, and a large module splits
# into thousands of them. Grouping them gives one induction over the whole module.
STRATEGY_GROUP = """
[collect *]
group *

[strategy sat]
use sat
depth 3
"""


def read_list(rel, skip):
    files = []
    for line in open(os.path.join(ROOT, rel)):
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            files += read_list(line[3:].strip(), skip)
        elif line and line not in skip:
            files.append(os.path.join(ROOT, line))
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("top")
    parser.add_argument("params", nargs="*")
    parser.add_argument("--files", help="file list of the hierarchy below MODULE")
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--group", action="store_true")
    args = parser.parse_args()
    ident, top = args.ident, args.top
    params = " ".join("-G " + p for p in args.params)
    params += "".join(" --blackboxed-module " + m for m in args.blackbox)
    rows = [l.rstrip("\n").split("\t") for l in open(TABLE)
            if l.strip() and not l.startswith("#")]
    _, rel, _, _, _, old, new, _ = next(r for r in rows if r[0] == ident)
    work = os.path.join(ROOT, "build", "mutants", ident + "_eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    source = open(os.path.join(ROOT, rel)).read()
    lines = source.split("\n")
    places = [k for k, text in enumerate(lines) if text.split("//", 1)[0].strip() == old]
    if len(places) != 1:
        print("FAIL %s: old text found %d times" % (ident, len(places)))
        return 1
    lines[places[0]] = lines[places[0]].replace(old, new, 1)
    open(os.path.join(work, "gold.sv"), "w").write(source)
    open(os.path.join(work, "gate.sv"), "w").write("\n".join(lines))
    files = ""
    if args.files:
        files = " ".join(read_list(args.files, {"rtl/pkg/kr_pkg.sv", rel}))
    config = CONFIG.format(pkg=os.path.join(ROOT, "rtl", "pkg", "kr_pkg.sv"), files=files,
                           top=top, params=params)
    config += STRATEGY_GROUP if args.group else STRATEGY_SBY
    open(os.path.join(work, "equiv.eqy"), "w").write(config)
    proc = subprocess.run(["eqy", "-j", "2", "-f", "equiv.eqy"], cwd=work, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, timeout=900)
    open(os.path.join(work, "eqy.log"), "w").write(proc.stdout)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
        print("PASS %s proved equivalent to %s by eqy" % (ident, rel))
        return 0
    print("FAIL %s: eqy did not prove equivalence, see %s" % (ident, work))
    return 1


if __name__ == "__main__":
    sys.exit(main())
