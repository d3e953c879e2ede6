#!/usr/bin/env python3
# ============================================================================
# fe_test.py : front-end chain from sample ports to cube memory
# ============================================================================
"""Runs kr_ingress, kr_rfft and kr_cube together on whole frames and compares
the cube and range exponent regions with the reference model chain."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "ingress"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

from kr_model import ingress, rfft  # noqa: E402
import simulate  # noqa: E402
from cube_test import compare_memory, expected_memory  # noqa: E402
from ingress_test import beat_tuple, cut, frame, window_banks  # noqa: E402

NR_TB = 128


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", default="5:2,5:2:short,9:1",
                        help="comma list of log2_nd:T[:short]")
    parser.add_argument("--aw-pct", type=int, default=60)
    parser.add_argument("--w-pct", type=int, default=70)
    parser.add_argument("--bdelay", type=int, default=300)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    rwin = [w[:NR_TB] for w in window_banks(rng)]
    build = os.path.join(ROOT, "build", "ecc", "fe_" + args.name)
    os.makedirs(build, exist_ok=True)

    lines = ["ARM 0"]
    cfg_lines = []
    expected = {}
    events = []
    specs = args.frames.split(",")
    for ctx, spec in enumerate(specs):
        fields = spec.split(":")
        log2_nd, num_tx = int(fields[0]), int(fields[1])
        cfg = {"log2_nr": 7, "log2_nd": log2_nd, "num_tx": num_tx, "rwin_bank": ctx % 2,
               "dc_shift": 6 + ctx, "frame_gap": 1100, "chirp_timeout": 20000,
               "cube_page": 0x100000 + 0x10000 * ctx, "rexp_page": 0x800000 + 0x1000 * ctx}
        cfg_lines.append("%d %d %d %d %d %d %d %d %x %x" % (
            ctx, cfg["log2_nr"], cfg["log2_nd"], cfg["num_tx"], cfg["rwin_bank"],
            cfg["dc_shift"], cfg["frame_gap"], cfg["chirp_timeout"], cfg["cube_page"],
            cfg["rexp_page"]))
        ports = frame(rng, 7, log2_nd, num_tx, first_gap=1200)
        if len(fields) > 2:
            cut(ports, 5, 40)
        beats = [[beat_tuple(b) for chirp in ports[port] for b in chirp] for port in range(2)]
        for port in range(2):
            lines += ["B %d %d %02x %032x" % ((port,) + b) for b in beats[port]]

        desc = {"log2_nr": 7, "log2_nd": log2_nd, "num_tx": num_tx}
        tuning = {"FRAME_GAP": cfg["frame_gap"], "CHIRP_TIMEOUT": cfg["chirp_timeout"],
                  "DC_SHIFT": cfg["dc_shift"]}
        taken = ingress.take_frame(beats, desc, tuning, first_gap_saturated=False)
        lane = ingress.lane_datapath(taken, desc, tuning, rwin[cfg["rwin_bank"]])
        cube, rexp = rfft.to_cube(rfft.range_fft(lane, 7), num_tx, 1 << log2_nd)
        image = {"log2_nr": 7, "log2_nd": log2_nd, "num_tx": num_tx, "iq": cube, "rexp": rexp,
                 "chirps": taken.chirps}
        expected.update(expected_memory(image, cfg["cube_page"], cfg["rexp_page"]))
        events += [["S", str(ctx)], ["E", str(ctx), str(taken.err), str(taken.chirp),
                                     str(taken.sat)], ["A", str(ctx)]]

    with open(os.path.join(build, "script.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(build, "cfg.txt"), "w") as handle:
        handle.write("\n".join(cfg_lines) + "\n")
    with open(os.path.join(build, "rwin.txt"), "w") as handle:
        for bank in range(2):
            for addr, value in enumerate(rwin[bank]):
                handle.write("%d %d %d\n" % (bank, addr, value))

    output, failure = simulate.run(
        build, "tb_kr_fe", "dv/cube/tb_kr_fe.f",
        ["+dir=" + build, "+seed=%d" % args.seed, "+frames=%d" % len(specs),
         "+aw_pct=%d" % args.aw_pct, "+w_pct=%d" % args.w_pct, "+bdelay=%d" % args.bdelay],
        done="SIM-OK")
    print("\n".join(output.splitlines()[-12:]))
    failures = [failure] if failure else []
    compare_memory(expected, simulate.read_memory(os.path.join(build, "memory.txt")), failures)

    got = []
    path = os.path.join(build, "events.txt")
    if os.path.exists(path):
        with open(path) as handle:
            got = [line.split() for line in handle if line.strip()]
    # acq_done of a frame may come after the next frame's start
    order = {"S": 0, "E": 1, "A": 2}
    for kind in order:
        if [e for e in got if e[0] == kind] != [e for e in events if e[0] == kind]:
            failures.append("%s events %s, expected %s" % (
                kind, [e for e in got if e[0] == kind], [e for e in events if e[0] == kind]))

    return simulate.verdict(failures, "fe_%s" % args.name)


if __name__ == "__main__":
    sys.exit(main())
