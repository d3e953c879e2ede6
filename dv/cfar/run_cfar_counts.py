#!/usr/bin/env python3
# ============================================================================
# run_cfar_counts.py : CFAR training-cell count sweep
# ============================================================================
"""Runs run_cfar.py over a set of window sizes so that the averaging tests see
every training-cell count that a legal configuration can produce."""
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TRAIN_D_MAX = 16
TRAIN_R_MAX = 8
GUARD_D_MAX = 8
GUARD_R_MAX = 4
RANGE_TYPES = ("ca", "go", "so")
SIDE_TYPES = ("go", "so")


# ============================================================================
# Configurations
# ============================================================================

def ca_sweep():
    """CA in Doppler at every TD, range type and TR turning over."""
    configs = []
    for train_d in range(1, TRAIN_D_MAX + 1):
        configs.append(dict(type_d="ca", train_d=train_d, guard_d=train_d % (GUARD_D_MAX + 1),
                            type_r=RANGE_TYPES[(train_d - 1) % 3],
                            train_r=(train_d - 1) % TRAIN_R_MAX + 1,
                            guard_r=train_d % (GUARD_R_MAX + 1)))
    return configs


def side_sweep():
    """GO and SO in Doppler at every TD, CA in range at every TR."""
    configs = []
    for train_d in range(1, TRAIN_D_MAX + 1):
        configs.append(dict(type_d=SIDE_TYPES[train_d % 2], train_d=train_d,
                            guard_d=(train_d + 3) % (GUARD_D_MAX + 1), type_r="ca",
                            train_r=(train_d - 1) % TRAIN_R_MAX + 1,
                            guard_r=(train_d + 2) % (GUARD_R_MAX + 1)))
    return configs


def counts_used(configs):
    """Cell counts reaching the reciprocal table: CA totals and GO/SO sides.
    The Doppler window wraps, so it always has TD cells a side. The range
    window clips, so near an edge one side holds 0 to TR cells."""
    totals, sides = set(), set()
    for config in configs:
        train_d, train_r = config["train_d"], config["train_r"]
        if config["type_d"] == "ca":
            totals.add(2 * train_d)
        else:
            sides.add(train_d)
        if config["type_r"] == "ca":
            totals.update(range(train_r, 2 * train_r + 1))
        else:
            sides.update(range(1, train_r + 1))
    return totals, sides


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--sweep", required=True, choices=["ca", "side"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-dir", default=os.path.join(ROOT, "build", "cfar", "sim"))
    parser.add_argument("--out-root", default=os.path.join(ROOT, "build", "cfar"))
    args = parser.parse_args()

    configs = ca_sweep() if args.sweep == "ca" else side_sweep()
    totals, sides = counts_used(configs)
    print("CA totals: %s" % sorted(totals))
    print("GO/SO side counts: %s" % sorted(sides))

    # Odd totals above 16 need unequal sides of more than 8 cells, which only
    # the range window has and TR stops at 8, so they are not expected here.
    want_totals = set(range(1, 17)) | set(range(18, 33, 2))
    want_sides = set(range(1, 17))
    missing = []
    if args.sweep == "ca" and not want_totals <= totals:
        missing = sorted(want_totals - totals)
    if args.sweep == "side" and not want_sides <= sides:
        missing = sorted(want_sides - sides)
    if missing:
        print("FAIL sweep misses counts %s" % missing)
        return 1

    failed = []
    for position, config in enumerate(configs):
        name = "%s_%02d" % (args.name, position)
        command = [sys.executable, os.path.join(ROOT, "dv", "cfar", "run_cfar.py"),
                   "--name", name, "--scene", "edges",
                   "--seed", str(args.seed * 100 + position),
                   "--type-d", config["type_d"], "--type-r", config["type_r"],
                   "--train-d", str(config["train_d"]), "--guard-d", str(config["guard_d"]),
                   "--train-r", str(config["train_r"]), "--guard-r", str(config["guard_r"]),
                   "--sim-dir", args.sim_dir, "--out-root", args.out_root]
        proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        lines = proc.stdout.splitlines()
        verdict = lines[-1] if lines else "no output"
        print("%s: D %s TD %d GD %d, R %s TR %d GR %d: %s" % (
            name, config["type_d"], config["train_d"], config["guard_d"],
            config["type_r"], config["train_r"], config["guard_r"], verdict))
        if proc.returncode != 0 or not verdict.startswith("PASS"):
            failed.append(name)
            for line in lines[-12:]:
                print("  " + line)

    if failed:
        print("FAIL %s: %d of %d runs failed" % (args.name, len(failed), len(configs)))
        return 1
    print("PASS %s: %d runs" % (args.name, len(configs)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
