#!/usr/bin/env python3
# ============================================================================
# run_cfar.py : kr_cfar scene test against the reference model
# ============================================================================
"""Builds a power map, runs tb_kr_cfar on it and compares the detection list
with kr_model.cfar entry by entry, including the eof entry and both counts."""
import argparse
import fcntl
import os
import re
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

from kr_model import cfar as model  # noqa: E402
from kr_model import power as pwr  # noqa: E402
import simulate  # noqa: E402

TYPES = {"ca": 0, "go": 1, "so": 2, "os": 3}
DISRUPT = {"none": 0, "reset": 1, "abort": 2}


# ============================================================================
# Scenes
# ============================================================================

def make_scene(rng, nr, nd, kind, targets):
    """Integer power map with exponential noise, a clutter ridge and targets."""
    level = 2.0 ** rng.uniform(18, 40)
    power = rng.exponential(level, size=(nr, nd))
    # Clutter ridge at zero Doppler, so row exponents differ from the noise
    power[:, 0] *= 10.0 ** (rng.uniform(2, 6, size=nr))
    cells = []
    for _ in range(targets):
        cells.append((int(rng.integers(nr)), int(rng.integers(nd))))
    if kind in ("edges", "random"):
        for r in (0, 1, nr - 2, nr - 1):
            for d in (0, 1, nd // 2, nd - 2, nd - 1):
                if rng.random() < 0.5:
                    cells.append((r, d))
    for r, d in cells:
        power[r, d] = level * 10.0 ** (rng.uniform(1.5, 4.0))
    if kind in ("edges", "random"):
        # Equal neighbours, once inside a row and once across the wrap
        r = int(rng.integers(2, nr - 2))
        power[r, 5] = power[r, 6] = level * 1e3
        power[r + 1, nd - 1] = power[r + 1, 0] = level * 1e3
        power[r - 2, 9] = power[r - 1, 9] = level * 1e3
    if kind == "dense":
        hot = rng.random((nr, nd)) < 0.05
        power[hot] *= 1e3
    values = np.minimum(power, 2.0 ** 61).astype(np.int64)
    words = pwr.word_from_int(values)
    if kind == "exponents":
        words = exponent_scene(rng, nr, nd)
    return words


def exponent_scene(rng, nr, nd):
    """Words built field by field, in blocks of 16 rows: tiny unnormalised
    words (noise words with exponent 0), full-scale words (saturated noise
    words), rows near exponent 0 or 63, and rows with exponents spread so far
    that alignment drops whole cells."""
    words = np.zeros((nr, nd), dtype=np.int64)
    bands = ["tiny", "top", "low", "high", "wide"]
    for r in range(nr):
        band = bands[(r // 16 + int(rng.integers(2))) % len(bands)]
        mantissa = rng.integers(1 << 25, 1 << 26, size=nd)
        if band == "tiny":
            exponent = np.zeros(nd, dtype=np.int64)
            mantissa = rng.integers(0, 1 << 18, size=nd)
        elif band == "top":
            exponent = np.full(nd, 63, dtype=np.int64)
            mantissa = np.full(nd, (1 << 26) - 1, dtype=np.int64)
            mantissa[rng.random(nd) < 0.2] -= rng.integers(0, 1 << 10)
        elif band == "low":
            exponent = rng.integers(0, 3, size=nd)
        elif band == "high":
            exponent = rng.integers(55, 64, size=nd)
        else:
            exponent = rng.integers(0, 64, size=nd)
        small = (exponent == 0) & (band != "tiny")
        mantissa[small] = rng.integers(0, 1 << 26, size=int(small.sum()))
        words[r] = (exponent << 26) | mantissa
    return words


# ============================================================================
# Simulation
# ============================================================================

def run_testbench(args, build, in_path, out_path):
    sim_dir = os.path.abspath(args.sim_dir)
    os.makedirs(sim_dir, exist_ok=True)
    plusargs = [
        "+in=%s" % in_path, "+out=%s" % out_path,
        "+log2_nr=%d" % args.log2_nr, "+log2_nd=%d" % args.log2_nd,
        "+type_d=%d" % TYPES[args.type_d], "+type_r=%d" % TYPES[args.type_r],
        "+train_d=%d" % args.train_d, "+guard_d=%d" % args.guard_d,
        "+train_r=%d" % args.train_r, "+guard_r=%d" % args.guard_r,
        "+rank_d=%d" % args.rank_d, "+rank_r=%d" % args.rank_r,
        "+scale_d=%d" % args.scale_d, "+scale_r=%d" % args.scale_r,
        "+limit=%d" % args.limit, "+ctx=%d" % args.ctx,
        "+gap=%d" % args.gap, "+stall=%d" % args.stall,
        "+disrupt=%d" % DISRUPT[args.disrupt], "+disrupt_at=%d" % args.disrupt_at,
        "+seed=%d" % args.seed,
    ]
    # One shared build; the lock keeps parallel tests from rebuilding it at once
    with open(sim_dir + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        output, failure = simulate.run(sim_dir, "tb_kr_cfar", os.path.abspath(args.filelist),
                                       plusargs, done="TB OK")
    with open(os.path.join(build, "sim.log"), "w") as handle:
        handle.write(output)
    return output, failure


def read_list(path):
    entries, closing = [], None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "det":
                index, rbin, dbin, power, noise = (int(v) for v in fields[1:6])
                entries.append(dict(index=index, rbin=rbin, dbin=dbin, power=power,
                                    noise=noise))
            elif fields and fields[0] == "eof":
                closing = tuple(int(v) for v in fields[1:4])
    return entries, closing


# ============================================================================
# Main
# ============================================================================

def random_config(args, rng):
    args.log2_nd = int(rng.integers(5, 8))
    args.log2_nr = int(rng.integers(7, 9))
    nd = 1 << args.log2_nd
    args.type_d = str(rng.choice(list(TYPES)))
    args.type_r = str(rng.choice(list(TYPES)))
    args.train_d = int(rng.integers(1, 17))
    args.guard_d = int(rng.integers(0, 9))
    while 2 * (args.train_d + args.guard_d) + 1 > nd:
        args.train_d = max(1, args.train_d - 1)
        args.guard_d = max(0, args.guard_d - 1)
    args.train_r = int(rng.integers(1, 9))
    args.guard_r = int(rng.integers(0, 5))
    args.rank_d = int(rng.integers(0, 2 * args.train_d))
    args.rank_r = int(rng.integers(0, 2 * args.train_r))
    args.scale_d = int(rng.integers(0x1000, 0x6000))
    args.scale_r = int(rng.integers(0x1000, 0x6000))
    args.limit = int(rng.choice([1024, int(rng.integers(1, 40))]))
    args.gap = int(rng.integers(0, 60))
    args.stall = int(rng.integers(0, 80))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scene", default="targets",
                        choices=["targets", "edges", "dense", "random", "exponents"])
    parser.add_argument("--targets", type=int, default=12)
    parser.add_argument("--random-config", action="store_true")
    parser.add_argument("--log2-nr", type=int, default=7)
    parser.add_argument("--log2-nd", type=int, default=6)
    parser.add_argument("--type-d", default="ca", choices=list(TYPES))
    parser.add_argument("--type-r", default="ca", choices=list(TYPES))
    parser.add_argument("--train-d", type=int, default=8)
    parser.add_argument("--guard-d", type=int, default=2)
    parser.add_argument("--train-r", type=int, default=4)
    parser.add_argument("--guard-r", type=int, default=2)
    parser.add_argument("--rank-d", type=int, default=11)
    parser.add_argument("--rank-r", type=int, default=5)
    parser.add_argument("--scale-d", type=lambda v: int(v, 0), default=0x3000)
    parser.add_argument("--scale-r", type=lambda v: int(v, 0), default=0x3000)
    parser.add_argument("--limit", type=int, default=1024)
    parser.add_argument("--ctx", type=int, default=2)
    parser.add_argument("--gap", type=int, default=10)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--disrupt", default="none", choices=list(DISRUPT))
    parser.add_argument("--disrupt-at", type=int, default=3000)
    parser.add_argument("--min-detections", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=0,
                        help="fail when the frame takes more cycles")
    parser.add_argument("--required-per-cell", type=float, default=0,
                        help="fail when the frame takes more cycles a cell")
    parser.add_argument("--max-idle", type=int, default=-1,
                        help="fail when the sweep engine waits longer for rows")
    parser.add_argument("--filelist", default=os.path.join(ROOT, "dv", "cfar", "tb_kr_cfar.f"))
    parser.add_argument("--sim-dir", default=os.path.join(ROOT, "build", "cfar", "sim"))
    parser.add_argument("--out-root", default=os.path.join(ROOT, "build", "cfar"),
                        help="folder that receives the folder of each test")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.random_config:
        random_config(args, rng)
    nr, nd = 1 << args.log2_nr, 1 << args.log2_nd
    build = os.path.join(os.path.abspath(args.out_root), args.name)
    os.makedirs(build, exist_ok=True)

    words = make_scene(rng, nr, nd, args.scene, args.targets)
    in_path = os.path.join(build, "power.hex")
    out_path = os.path.join(build, "list.txt")
    with open(in_path, "w") as handle:
        for word in words.flatten():
            handle.write("%08x\n" % int(word))
    if os.path.exists(out_path):
        os.remove(out_path)

    desc = dict(cfar_type_d=TYPES[args.type_d], cfar_type_r=TYPES[args.type_r],
                train_d=args.train_d, guard_d=args.guard_d, train_r=args.train_r,
                guard_r=args.guard_r, rank_d=args.rank_d, rank_r=args.rank_r,
                det_limit=args.limit)
    tuning = dict(CFAR_SCALE_D=args.scale_d, CFAR_SCALE_R=args.scale_r)
    expected = model.cfar(words, desc, tuning, ctx=args.ctx)

    print("config: Nr %d Nd %d D %s T%d G%d K%d S%#x, R %s T%d G%d K%d S%#x, limit %d, "
          "gap %d%%, stall %d%%, disrupt %s" %
          (nr, nd, args.type_d, args.train_d, args.guard_d, args.rank_d, args.scale_d,
           args.type_r, args.train_r, args.guard_r, args.rank_r, args.scale_r, args.limit,
           args.gap, args.stall, args.disrupt))
    print("model: %d detections, %d listed, overflow %d" %
          (expected.total, len(expected.entries), expected.overflow))

    log, failure = run_testbench(args, build, in_path, out_path)
    errors = [line for line in log.splitlines()
              if "ERROR" in line or "Assertion failed" in line or "%Error" in line]
    if failure:
        errors.append(failure)
    got, closing = read_list(out_path) if os.path.exists(out_path) else ([], None)

    fields = ("index", "rbin", "dbin", "power", "noise")
    for position in range(max(len(got), len(expected.entries))):
        if position >= len(got):
            errors.append("missing entry %d: %s" % (position, expected.entries[position]))
        elif position >= len(expected.entries):
            errors.append("extra entry %d: %s" % (position, got[position]))
        else:
            want = expected.entries[position]
            if any(got[position][f] != want[f] for f in fields):
                errors.append("entry %d: got %s, expected %s" % (
                    position, {f: got[position][f] for f in fields},
                    {f: want[f] for f in fields}))
    want_closing = (len(expected.entries), expected.total, expected.overflow)
    if closing != want_closing:
        errors.append("eof entry (index, total, overflow): got %s, expected %s" %
                      (closing, want_closing))
    frame = re.findall(r"frame done in (\d+) cycles", log)
    sweeps = re.findall(r"sweeps: (\d+) started, (\d+) idle cycles", log)
    cycles = int(frame[-1]) if frame else 0
    started = int(sweeps[-1][0]) if sweeps else 0
    idle = int(sweeps[-1][1]) if sweeps else -1
    print("frame: %d cycles for %d cells (%.2f a cell), %d sweeps, %d idle cycles" %
          (cycles, nr * nd, cycles / (nr * nd), started, idle))
    if args.max_cycles and cycles > args.max_cycles:
        errors.append("frame took %d cycles, limit %d" % (cycles, args.max_cycles))
    if args.required_per_cell and cycles > args.required_per_cell * nr * nd:
        errors.append("frame took %.2f cycles a cell, required rate %.2f" %
                      (cycles / (nr * nd), args.required_per_cell))
    # A gate-level run cannot see the sweeps, so only the checks that need
    # them are dropped, and a test that asks for the idle count fails
    observed = "sweeps: not observed" not in log
    if args.max_idle >= 0 and not (observed and 0 <= idle <= args.max_idle):
        errors.append("sweep engine idle for %d cycles, limit %d" % (idle, args.max_idle))
    if not frame or (observed and started != nr):
        errors.append("%d sweeps started for %d rows" % (started, nr))
    if expected.total < args.min_detections:
        errors.append("scene too quiet: %d detections" % expected.total)

    for line in errors[:20]:
        print("FAIL:", line)
    if errors:
        print("%s: %d errors" % (args.name, len(errors)))
        return 1
    print("PASS %s: %d entries, total %d, overflow %d" %
          (args.name, len(got), closing[1], closing[2]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
