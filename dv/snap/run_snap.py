#!/usr/bin/env python3
# ============================================================================
# run_snap.py : generate vectors, build and run one kr_snap test
# ============================================================================
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--case", default="basic")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "angle", args.name)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "snap", "gen_snap.py"),
                    "--out", build, "--case", args.case, "--seed", str(args.seed)],
                   check=True)
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_snap",
                           "dv/snap/tb_kr_snap.f", "+verilator+seed+%d" % args.seed]
                          + ["+" + p for p in args.plus],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout)
    lines = proc.stdout.splitlines()
    ok = (proc.returncode == 0 and any(line.startswith("PASS") for line in lines)
          and not any("%Error" in line for line in lines))
    if not ok and any(line.startswith("PASS") for line in lines):
        print("FAIL assertion or simulator error")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
