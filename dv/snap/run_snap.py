#!/usr/bin/env python3
# ============================================================================
# run_snap.py : generate vectors, build and run one kr_snap test
# ============================================================================
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

import simulate  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--case", default="basic")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mant", type=int, default=16)
    parser.add_argument("--err-cut", action="store_true")
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "angle", args.name)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "snap", "gen_snap.py"),
                    "--out", build, "--case", args.case, "--seed", str(args.seed),
                    "--mant", str(args.mant)] + (["--err-cut"] if args.err_cut else []),
                   check=True)
    output, failure = simulate.run(build, "tb_kr_snap", "dv/snap/tb_kr_snap.f",
                                   ["+verilator+seed+%d" % args.seed]
                                   + ["+" + p for p in args.plus], done="PASS")
    sys.stdout.write(output)
    if failure:
        print("FAIL " + failure)
    return 1 if failure else 0


if __name__ == "__main__":
    sys.exit(main())
