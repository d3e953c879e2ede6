#!/usr/bin/env python3
# ============================================================================
# apply.py : run one mutant on a copy and report whether it was killed
# ============================================================================
"""Copies the tree, applies mutant ID and runs its test there.

Prints PASS when the test fails on the mutant (killed), FAIL when it passes
(survivor). A mutant whose line no longer holds its old text, or whose
testbench does not build, is reported as such and counts as neither.
"""
import glob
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
    for unit_list in glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt")):
        for line in open(unit_list):
            line = line.split("#", 1)[0].strip()
            if line and "|" in line:
                name, command = [p.strip() for p in line.split("|", 1)]
                tests[name] = command
    names = test.split("+")
    missing = [n for n in names if n not in tests]
    if missing:
        print("FAIL %s: test %s not found" % (ident, " ".join(missing)))
        return 1

    copy = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, rel)
    lines = open(path).read().split("\n")
    # The drawn line is found by its text, nearest to its drawn number, because
    # edits above it move it
    index = int(number) - 1
    places = [k for k, text in enumerate(lines) if text.split("//", 1)[0].strip() == old]
    if not places:
        print("LINE-GONE %s: %s no longer holds its old text" % (ident, rel))
        return 1
    index = min(places, key=lambda k: abs(k - index))
    lines[index] = lines[index].replace(old, new, 1)
    open(path, "w").write("\n".join(lines))

    # Mutant models carry no coverage points, and their runs must never add to
    # the coverage data of the run that started them. They take the Verilator
    # runtime objects from the tree that started them, and a test that honours
    # KR_STOP_AT_FAIL stops at its first failing case.
    env = dict(os.environ, KR_COVERAGE="0", KR_STOP_AT_FAIL="1",
               KR_RUNTIME_DIR=os.path.join(ROOT, "build", "sim"))
    env.pop("KR_COVERAGE_DIR", None)
    log = open(os.path.join(copy, "mutant.log"), "w")
    for name in names:
        proc = subprocess.run(tests[name], shell=True, cwd=copy, env=env, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=900)
        output = proc.stdout
        log.write(output)
        lines = output.splitlines()
        survived = (proc.returncode == 0 and any(l.startswith("PASS") for l in lines)
                    and not any("Assertion failed" in l for l in lines))
        if not survived:
            # A test that fails because its testbench did not build has not
            # caught the mutant
            failed = glob.glob(os.path.join(copy, "build", "sim", "*", "build.failed"))
            if failed:
                print("BUILD-ERROR %s: the mutant does not build, see %s" % (
                    ident, os.path.relpath(failed[0], ROOT)))
                return 1
            print("PASS %s killed by %s" % (ident, name))
            return 0
    print("FAIL %s survived %s" % (ident, test))
    return 1


if __name__ == "__main__":
    sys.exit(main())
