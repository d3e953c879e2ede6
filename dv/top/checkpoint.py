#!/usr/bin/env python3
# ============================================================================
# checkpoint.py : CRIU checkpoints of a long top-level run
# ============================================================================
"""Usage: python3 dv/top/checkpoint.py watch PID LOG FOLDER INTERVAL [--keep N]
       python3 dv/top/checkpoint.py restore FOLDER CYCLE

watch follows LOG, the output of a top_large.py run, and at every cycle
count that is a multiple of INTERVAL dumps the process tree rooted at PID
into FOLDER/<cycle> with criu, leaving it running. The run must be started
in a PID namespace of its own, as its own session, so that a restore never
meets a process ID in use:

    nohup unshare --pid --fork setsid python3 -u dv/top/top_large.py \\
        full_frame --written > build/top/full_frame.log 2>&1 < /dev/null &

PID is that of the python3 process, as seen from outside the namespace.
restore starts the tree again from FOLDER/<CYCLE> and prints its new PID,
for a new watch. criu restores a file only at the size it had at the dump,
so restore first copies every log file the run writes to <name>.<CYCLE>
and cuts it back to that size; the restored run then goes on writing from
there. It needs the case folder and the testbench binary of the dump, so
the full-size build must not be remade while a checkpoint may still be used.

Verilator's --savable does not apply here, because the testbench runs with
--timing, whose coroutines cannot be saved.
"""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

PROGRESS = re.compile(r"^cycle (\d+) after ")


def dump(pid, folder, cycle):
    target = os.path.join(folder, str(cycle))
    partial = target + ".partial"
    shutil.rmtree(partial, ignore_errors=True)
    os.makedirs(partial)
    start = time.time()
    proc = subprocess.run(["criu", "dump", "-t", str(pid), "-D", partial, "--leave-running",
                           "-o", "dump.log"], stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    if proc.returncode:
        print("checkpoint at cycle %d FAILED (criu exit %d), see %s/dump.log" % (
            cycle, proc.returncode, partial), flush=True)
        return False
    shutil.rmtree(target, ignore_errors=True)
    os.rename(partial, target)
    size = sum(os.path.getsize(os.path.join(target, name)) for name in os.listdir(target))
    print("checkpoint at cycle %d in %s: %.1f GB, %.0f s" % (
        cycle, target, size / 1e9, time.time() - start), flush=True)
    return True


def prune(folder, keep):
    done = sorted(int(name) for name in os.listdir(folder) if name.isdigit())
    for cycle in done[:-keep]:
        shutil.rmtree(os.path.join(folder, str(cycle)))


def watch(args):
    os.makedirs(args.folder, exist_ok=True)
    done = [int(name) for name in os.listdir(args.folder) if name.isdigit()]
    latest = max(done, default=0)
    with open(args.log) as log:
        while True:
            line = log.readline()
            if not line:
                if not os.path.exists("/proc/%d" % args.pid):
                    print("process %d has ended" % args.pid, flush=True)
                    return 0
                time.sleep(5)
                continue
            # The log of a restored run already holds the cycles before its
            # checkpoint, so only later cycles are dumped
            match = PROGRESS.match(line)
            if match and int(match.group(1)) % args.interval == 0:
                cycle = int(match.group(1))
                if cycle <= latest:
                    continue
                if dump(args.pid, args.folder, cycle):
                    prune(args.folder, args.keep)


def written_files(target):
    """Regular files the dumped tree had open for writing, with their sizes."""
    proc = subprocess.run(["crit", "show", os.path.join(target, "files.img")],
                          stdout=subprocess.PIPE, check=True, text=True)
    for entry in json.loads(proc.stdout)["entries"]:
        regular = entry.get("reg", {})
        if "O_WRONLY" in regular.get("flags", "") or "O_RDWR" in regular.get("flags", ""):
            if regular.get("size") is not None:
                yield regular["name"], regular["size"]


def restore(args):
    target = os.path.join(args.folder, str(args.cycle))
    for name, size in written_files(target):
        if os.path.getsize(name) != size:
            shutil.copyfile(name, "%s.%d" % (name, args.cycle))
            os.truncate(name, size)
    pidfile = os.path.abspath(os.path.join(target, "restored.pid"))
    if os.path.exists(pidfile):
        os.remove(pidfile)
    proc = subprocess.run(["criu", "restore", "-D", target, "-d", "-o", "restore.log",
                           "--pidfile", pidfile])
    if proc.returncode:
        print("FAIL restore from %s, see %s/restore.log" % (target, target))
        return 1
    with open(pidfile) as handle:
        print("restored from %s as process %s" % (target, handle.read().strip()))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    watching = commands.add_parser("watch")
    watching.add_argument("pid", type=int)
    watching.add_argument("log")
    watching.add_argument("folder")
    watching.add_argument("interval", type=int)
    watching.add_argument("--keep", type=int, default=2)
    restoring = commands.add_parser("restore")
    restoring.add_argument("folder")
    restoring.add_argument("cycle", type=int)
    args = parser.parse_args()
    return watch(args) if args.command == "watch" else restore(args)


if __name__ == "__main__":
    sys.exit(main())
