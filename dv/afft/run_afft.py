#!/usr/bin/env python3
# ============================================================================
# run_afft.py : generate vectors, build and run one kr_afft test
# ============================================================================
import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def angle_check(build):
    """Records against peak interpolation on numpy.fft power, within 0.1 bin."""
    with open(os.path.join(build, "double.json")) as handle:
        doubles = json.load(handle)
    # Records of a frame cut by abort or reset are written again later
    got = {}
    with open(os.path.join(build, "got.txt")) as handle:
        for line in handle:
            if line.strip():
                index, az, el, _ = [int(v) for v in line.split()]
                got[index] = (az, el)
    worst = 0.0
    for index, (az_ref, el_ref, la, le) in enumerate(doubles):
        az, el = got.get(index, (az_ref + 32768, el_ref))
        for ref, value, bits in ((az_ref, az, la), (el_ref, el, le)):
            if bits == 0:
                continue
            diff = (value - ref + 32768) % 65536 - 32768
            worst = max(worst, abs(diff) * (1 << bits) / 65536)
    print("angles within %.4f bin of numpy.fft interpolation" % worst)
    return worst <= 0.1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--case", default="scene")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "afftref", args.name)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "afft", "gen_afft.py"),
                    "--out", build, "--case", args.case, "--seed", str(args.seed)],
                   check=True)
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_afft",
                           "dv/afft/tb_kr_afft.f", "+verilator+seed+%d" % args.seed]
                          + ["+" + p for p in args.plus],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout)
    lines = proc.stdout.splitlines()
    ok = (proc.returncode == 0 and any(line.startswith("PASS") for line in lines)
          and not any("%Error" in line for line in lines))
    if ok and not angle_check(build):
        print("FAIL angles differ from numpy.fft interpolation")
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
