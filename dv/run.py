#!/usr/bin/env python3
# ============================================================================
# run.py : run the test list and count results
# ============================================================================
"""Runs every test of dv/*/tests.txt in parallel and prints one line a test.

A test passes when its command exits 0, prints a line starting with PASS and
reports no failed assertion or simulator error.
Tests listed as "test: NAME | reason" in dv/known_issues.txt are reported but
do not fail the run.
"""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


def run_one(name, command, timeout):
    log = os.path.join(ROOT, "build", "logs", name + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    start = time.time()
    try:
        proc = subprocess.run(command, shell=True, cwd=ROOT, timeout=timeout,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = (exc.stdout or b"").decode(errors="replace") if isinstance(
            exc.stdout, bytes) else (exc.stdout or "")
        output += "\nTIMEOUT after %d s\n" % timeout
        code = -1
    with open(log, "w") as handle:
        handle.write(output)
    lines = output.splitlines()
    passed = (code == 0 and any(l.startswith("PASS") for l in lines)
              and not any("Assertion failed" in l or l.startswith("%Error") for l in lines))
    return name, passed, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", nargs="*",
                        default=sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt"))))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("filter", nargs="*")
    args = parser.parse_args()

    tests = []
    entries = [e for path in args.list for e in read_list(path)]
    for entry in entries:
        name, command = [part.strip() for part in entry.split("|", 1)]
        if not args.filter or any(f in name for f in args.filter):
            tests.append((name, command))
    known = set()
    for entry in read_list(os.path.join(ROOT, "dv", "known_issues.txt")):
        kind, _, rest = entry.partition(":")
        if kind.strip() == "test":
            known.add(rest.split("|", 1)[0].strip())
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, n, c, args.timeout) for n, c in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, log = future.result()
            if ok:
                passed += 1
                state = "PASS"
            elif name in known:
                known_failed += 1
                state = "KNOWN-ISSUE"
            else:
                failed += 1
                state = "FAIL"
            print("%-12s %-40s %6.1f s  %s" % (state, name, seconds,
                                               os.path.relpath(log, ROOT)),
                  flush=True)
    print("known issues failing: %d" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
