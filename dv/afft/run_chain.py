#!/usr/bin/env python3
# ============================================================================
# run_chain.py : radar scene through kr_snap and kr_afft
# ============================================================================
import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def scene_check(build):
    """Azimuth within 0.05 bin of the double-precision chain, pairs marked."""
    with open(os.path.join(build, "truth.json")) as handle:
        truth = json.load(handle)
    bin_units = 65536 >> truth["log2_naz"]
    got = {}
    with open(os.path.join(build, "got.txt")) as handle:
        for line in handle:
            if line.strip():
                index, azimuth, flags = [int(v) for v in line.split()]
                got[index] = (azimuth, flags)
    ok = True
    worst = 0.0
    for entry in truth["truth"]:
        azimuth, flags = got.get(entry["index"], (None, None))
        if azimuth is None:
            print("FAIL no record for detection %d" % entry["index"])
            return False
        error = abs((azimuth - entry["azimuth"] + 32768) % 65536 - 32768) / bin_units
        worst = max(worst, error)
        if entry["pair"] != bool(flags & 4):
            print("FAIL detection %d refinement mark %d" % (entry["index"], flags))
            ok = False
    print("azimuth within %.4f bin of the double-precision chain" % worst)
    return ok and worst <= 0.05


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plus", action="append", default=[])
    parser.add_argument("--refine-limit", type=int)
    parser.add_argument("--dop-avg", type=int, default=0)
    args = parser.parse_args()
    options = ["--dop-avg", str(args.dop_avg)]
    if args.refine_limit is not None:
        options += ["--refine", "--refine-limit", str(args.refine_limit)]
    build = os.path.join(ROOT, "build", "afftref", args.name)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "afft", "gen_chain.py"),
                    "--out", build, "--seed", str(args.seed)] + options, check=True)
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_chain",
                           "dv/afft/tb_kr_chain.f", "+verilator+seed+%d" % args.seed]
                          + ["+" + p for p in args.plus],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout)
    lines = proc.stdout.splitlines()
    ok = (proc.returncode == 0 and any(line.startswith("PASS") for line in lines)
          and not any("%Error" in line for line in lines))
    if ok and not scene_check(build):
        print("FAIL scene check")
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
