#!/usr/bin/env python3
# ============================================================================
# equiv.py : prove a surviving mutant equivalent with eqy
# ============================================================================
"""Builds gold and mutated copies of one module and runs eqy on them.

Usage: equiv.py ID MODULE [PARAM=VALUE ...]. Prints PASS when eqy proves the
two designs equivalent, FAIL otherwise.
"""
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

CONFIG = """[gold]
read_slang {pkg} gold.sv --top {top} {params}
prep -top {top}
memory_map

[gate]
read_slang {pkg} gate.sv --top {top} {params}
prep -top {top}
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def main():
    ident, top = sys.argv[1], sys.argv[2]
    params = " ".join("-G " + p for p in sys.argv[3:])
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
    open(os.path.join(work, "equiv.eqy"), "w").write(CONFIG.format(
        pkg=os.path.join(ROOT, "rtl", "pkg", "kr_pkg.sv"), top=top, params=params))
    proc = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, timeout=900)
    open(os.path.join(work, "eqy.log"), "w").write(proc.stdout)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
        print("PASS %s proved equivalent to %s by eqy" % (ident, rel))
        return 0
    print("FAIL %s: eqy did not prove equivalence, see %s" % (ident, work))
    return 1


if __name__ == "__main__":
    sys.exit(main())
