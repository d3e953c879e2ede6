#!/usr/bin/env python3
# ============================================================================
# apply.py : run one mutant on a copy and report whether it was killed
# ============================================================================
"""Copies the tree, applies mutant ID and runs its test there.

Prints PASS when the test fails on the mutant (killed), FAIL when it passes
(survivor). A mutant whose line no longer holds its old text, or that does not
build, is reported as such and counts as neither.
"""
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")


def main():
    ident = sys.argv[1]
    rows = [l.rstrip("\n").split("\t") for l in open(TABLE)
            if l.strip() and not l.startswith("#")]
    row = next(r for r in rows if r[0] == ident)
    _, rel, number, _, _, old, new, test = row
    tests = {}
    unit_list = os.path.join(ROOT, "dv", rel.split("/")[1], "tests.txt")
    for line in open(unit_list):
        line = line.split("#", 1)[0].strip()
        if line:
            name, command = [p.strip() for p in line.split("|", 1)]
            tests[name] = command
    if test not in tests:
        print("FAIL %s: test %s not found" % (ident, test))
        return 1

    copy = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, rel)
    lines = open(path).read().split("\n")
    index = int(number) - 1
    if old not in lines[index]:
        print("LINE-GONE %s: %s:%s no longer holds its old text" % (ident, rel, number))
        return 1
    lines[index] = lines[index].replace(old, new, 1)
    open(path, "w").write("\n".join(lines))

    proc = subprocess.run(tests[test], shell=True, cwd=copy, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, timeout=900)
    output = proc.stdout
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(output)
    if proc.returncode == 2 and "%Error" in output and "PASS" not in output:
        print("BUILD-ERROR %s: the mutant does not build" % ident)
        return 1
    survived = proc.returncode == 0 and any(l.startswith("PASS") for l in output.splitlines())
    if survived:
        print("FAIL %s survived %s" % (ident, test))
        return 1
    print("PASS %s killed by %s" % (ident, test))
    return 0


if __name__ == "__main__":
    sys.exit(main())
