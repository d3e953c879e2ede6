#!/usr/bin/env python3
# ============================================================================
# run.py : run the test list and count results
# ============================================================================
"""Runs every test of dv/*/tests.txt in parallel and prints one line a test.

A test passes when its command exits 0, prints a line starting with PASS and
reports no failed assertion or simulator error.
Tests listed as "test: NAME | reason" in dv/known_issues.txt are reported but
do not fail the run.
The first entry of each list runs before the rest of that list, so the
testbench that it builds is shared by the others instead of holding a job slot
per test while they wait for the build. Entries below an "[after]" line of a
list start only once every other test of the run has ended.
Among the entries free to start, the longest goes first, judged by the CPU
times of dv/costs.tsv and of the last local run.
"""
import argparse
import concurrent.futures
import glob
import os
import resource
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LOGS = os.path.join(ROOT, "build", "logs")
COVERAGE_DATA = os.path.join(ROOT, "build", "coverage", "dat")
SUMMARY = os.path.join(LOGS, "summary.tsv")
COSTS = os.path.join(ROOT, "dv", "costs.tsv")

# Worker libraries of NumPy would otherwise start a thread per core in
# every test, which costs CPU time and slows the tests beside them.
THREAD_LIMITS = {"OMP_NUM_THREADS": "1", "OPENBLAS_NUM_THREADS": "1",
                 "MKL_NUM_THREADS": "1"}


def read_list(path):
    """Entries of one list as (name, command, after)."""
    entries = []
    after = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if line == "[after]":
                after = True
                continue
            name, bar, command = (part.strip() for part in line.partition("|"))
            if not bar or not name or not command:
                sys.exit("%s:%d: not a 'name | command' entry" % (path, number))
            entries.append((name, command, after))
    return entries


def read_known(path):
    known = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            kind, _, rest = line.partition(":")
            if kind.strip() == "test":
                known.add(rest.split("|", 1)[0].strip())
    return known


def cpu_seconds(usage):
    return usage.ru_utime + usage.ru_stime


def run_one(name, command, timeout, env):
    """Runs one test in a session of its own. CPU time is the rusage of the
    test's process tree as returned by wait4."""
    log = os.path.join(LOGS, name + ".log")
    start = time.time()
    env = dict(env, KR_TEST=name)
    with open(log, "w") as handle:
        proc = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout and not timed_out:
                timed_out = True
                os.killpg(proc.pid, signal.SIGKILL)
            time.sleep(0.2)
        # Children left behind in the session are stopped with it
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timed_out:
            handle.write("\nTIMEOUT after %d s\n" % timeout)
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = (not timed_out and proc.returncode == 0
              and any(l.startswith("PASS") for l in lines)
              and not any("Assertion failed" in l or l.startswith("%Error") for l in lines))
    return name, passed, time.time() - start, cpu_seconds(usage), log


def read_summary():
    """State, wall and CPU seconds of each test at its last run."""
    table = {}
    if os.path.exists(SUMMARY):
        with open(SUMMARY) as handle:
            for line in handle:
                words = line.rstrip("\n").split("\t")
                if len(words) == 4 and words[0] != "test":
                    table[words[0]] = tuple(words[1:])
    return table


def read_cost_table():
    costs = {}
    if os.path.exists(COSTS):
        with open(COSTS) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    costs[words[0]] = float(words[1])
    return costs


def read_costs():
    """CPU seconds of each test from the committed table. A test missing from
    it takes its time from the last local run, where it has one. Local times
    are not preferred, because a run that finds its testbench built records
    no build time."""
    costs = {name: float(row[2]) for name, row in read_summary().items()}
    costs.update(read_cost_table())
    return costs


def save_costs(rows):
    """Adds the CPU times of the tests that passed in this run to the
    committed table. A failed test may have stopped early or timed out, so it
    keeps its old time."""
    costs = {name: "%.0f" % cpu for name, cpu in read_cost_table().items()}
    for name, state, _, cpu in rows:
        if state == "PASS" or name not in costs:
            costs[name] = "%.0f" % cpu
    width = max(len(name) for name in costs)
    with open(COSTS, "w") as handle:
        handle.write("# CPU seconds of each test in its last full run, written by\n"
                     "# python3 dv/run.py --save-costs. dv/run.py starts the longest tests\n"
                     "# first, and a test missing here counts as the median.\n")
        for name in sorted(costs):
            handle.write("%-*s %s\n" % (width, name, costs[name]))


class Queue:
    """Order in which the entries start. The first entry of each list goes
    before the rest of its list, the others follow once it has ended, and
    "[after]" entries wait for every other one. Among the entries that may
    start, the one with the longest chain of CPU time goes first. The chain of
    a first entry is its own time plus the longest of the rest of its list,
    and a test without a recorded time counts as the median."""

    def __init__(self, lists, costs):
        known = sorted(costs.values())
        default = known[len(known) // 2] if known else 0.0
        self.waiting = []
        self.chain = {}
        for index, entries in enumerate(lists):
            position = 0
            for name, command, after in entries:
                self.waiting.append([index, name, command, after, -1 if after else position])
                position += 0 if after else 1
                self.chain[name] = costs.get(name, default)
            rest = [costs.get(name, default) for name, _, after in entries[1:] if not after]
            if entries and not entries[0][2] and rest:
                self.chain[entries[0][0]] += max(rest)
        self.open = set()
        self.active = 0

    def next(self):
        candidates = []
        for entry in self.waiting:
            index, name, _, after, position = entry
            if after:
                if any(not e[3] for e in self.waiting) or self.active:
                    continue
            elif position > 0 and index not in self.open:
                continue
            candidates.append(entry)
        if not candidates:
            return None
        entry = min(candidates, key=lambda e: (-self.chain[e[1]], e[4], e[0]))
        self.waiting.remove(entry)
        self.active += 1
        return entry

    def finished(self, entry):
        self.active -= 1
        if entry[4] == 0:
            self.open.add(entry[0])


def minutes(seconds):
    return "%.0f s (%.1f min)" % (seconds, seconds / 60.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", nargs="*",
                        default=sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt"))))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--save-costs", action="store_true",
                        help="write the CPU time of every test run into dv/costs.tsv")
    parser.add_argument("filter", nargs="*")
    args = parser.parse_args()

    lists = []
    for path in args.list:
        entries = [e for e in read_list(path)
                   if not args.filter or any(f in e[0] for f in args.filter)]
        if entries:
            lists.append(entries)
    known = read_known(os.path.join(ROOT, "dv", "known_issues.txt"))
    if not lists:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # Fresh coverage data for this run
    shutil.rmtree(COVERAGE_DATA, ignore_errors=True)
    os.makedirs(COVERAGE_DATA)
    os.makedirs(LOGS, exist_ok=True)
    env = dict(os.environ, KR_COVERAGE_DIR=COVERAGE_DATA, **THREAD_LIMITS)
    queue = Queue(lists, read_costs())

    passed = failed = known_failed = 0
    rows = []
    start = time.time()
    cpu_start = cpu_seconds(resource.getrusage(resource.RUSAGE_CHILDREN))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}
        while True:
            while len(running) < args.jobs:
                entry = queue.next()
                if entry is None:
                    break
                future = pool.submit(run_one, entry[1], entry[2], args.timeout, env)
                running[future] = entry
            if not running:
                for entry in queue.waiting:
                    failed += 1
                    print("%-12s %-40s never started" % ("FAIL", entry[1]), flush=True)
                break
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                queue.finished(running.pop(future))
                name, ok, seconds, cpu, log = future.result()
                if ok:
                    passed += 1
                    state = "PASS"
                elif name in known:
                    known_failed += 1
                    state = "KNOWN-ISSUE"
                else:
                    failed += 1
                    state = "FAIL"
                rows.append((name, state, seconds, cpu))
                print("%-12s %-40s %7.1f s wall %7.1f s cpu  %s" % (
                    state, name, seconds, cpu, os.path.relpath(log, ROOT)), flush=True)
    wall = time.time() - start
    cpu_total = cpu_seconds(resource.getrusage(resource.RUSAGE_CHILDREN)) - cpu_start

    # Summary of the latest result of every test, kept across runs
    table = read_summary()
    for name, state, seconds, cpu in rows:
        table[name] = (state, "%.1f" % seconds, "%.1f" % cpu)
    with open(SUMMARY, "w") as handle:
        handle.write("test\tstate\twall_s\tcpu_s\n")
        for name in sorted(table):
            handle.write("\t".join((name,) + table[name]) + "\n")
    if args.save_costs:
        save_costs(rows)
    print("wall time %s with %d jobs" % (minutes(wall), args.jobs))
    print("CPU time of all tests %s" % minutes(cpu_total))
    print("known issues failing: %d" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
