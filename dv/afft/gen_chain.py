#!/usr/bin/env python3
# ============================================================================
# gen_chain.py : radar scene through kr_snap and kr_afft
# ============================================================================
"""Writes the kr_snap stimulus files for a scene of point targets, the
expected records from kr_model.snap followed by kr_model.afft, and the true
target directions in truth.json. With --refine, marked detections within the
budget are expected as requests whose beats are the model's snapshot row,
followed with Doppler averaging by its n-1 and n+1 rows.

The cube holds, for each target, the TDM-MIMO Doppler phase 2 pi n t / (Nd T)
of TX slot t, so the records are correct only if kr_snap removes it.
"""
import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from kr_model import afft, snap  # noqa: E402
from kr_model.layout import cube_offset, dexp_offset  # noqa: E402

NUM_TX = 8
LOG2_ND = 5
LOG2_NAZ = 7
LOG2_NEL = 0
NR_USED = 16
CUBE_PAGE = 0x00200
DEXP_PAGE = 0x09000
EXPONENT = 6
REFINE_THRESH = 0x0100
ELEM_MAX = 32


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--refine", action="store_true")
    parser.add_argument("--refine-limit", type=int, default=1024)
    parser.add_argument("--dop-avg", type=int, default=0)
    args = parser.parse_args()
    refine_en = int(args.refine)
    rng = np.random.default_rng(args.seed)
    nd = 1 << LOG2_ND
    os.makedirs(args.out, exist_ok=True)

    # Detections: (range bin, Doppler bin, targets as (amplitude, u, phase))
    scene = [
        (2, 15, [(1.0, 0.137, 0.0)]),
        (4, 17, [(1.0, -0.291, 0.0)]),
        (6, 14, [(1.0, 0.05, 0.0), (1.0, 0.05 + 2.5 / 128, 0.0)]),
        (9, 3, [(1.0, 0.402, 0.0)]),
        (11, 30, [(1.0, -0.2, 0.4), (1.0, -0.2 + 3.0 / 128, 0.4)]),
        (13, 0, [(1.0, 0.3, 0.0)]),
    ]
    cube = np.zeros((NUM_TX, nd, NR_USED, 16), dtype=complex)
    position = 16 * np.arange(NUM_TX)[:, None] + np.arange(16)[None, :]
    for rbin, dbin, targets in scene:
        n_s = dbin if dbin < nd // 2 else dbin - nd
        tdm = np.exp(2j * np.pi * n_s * np.arange(NUM_TX) / (nd * NUM_TX))[:, None]
        value = np.zeros((NUM_TX, 16), dtype=complex)
        for amp, u, phase in targets:
            value += amp * np.exp(2j * np.pi * u * position + 1j * phase) * tdm
        value += 0.01 * (rng.standard_normal(value.shape) + 1j * rng.standard_normal(value.shape))
        for b in range(nd):
            weight = 1.0 if b == dbin else 0.05
            cube[:, b, rbin, :] = np.round(weight * 12000 * value)
    dexp = np.full((NR_USED, nd // 8, NUM_TX, 16), EXPONENT)

    # Unity calibration, virtual ULA of 128 elements
    cal = np.zeros(384, dtype=np.int64)
    for v in range(NUM_TX * 16):
        cal[2 * v] = 16384
        cal[2 * v + 1] = (v & 0x7F) | (1 << 15)

    desc = dict(num_tx=NUM_TX, log2_nd=LOG2_ND, dop_avg_en=args.dop_avg, log2_naz=LOG2_NAZ,
                log2_nel=LOG2_NEL)
    tuning = dict(REFINE_THRESH=REFINE_THRESH)
    mem = {}
    dets = []
    records = []
    beats = []
    sent = 0
    truth = []
    for index, (rbin, dbin, targets) in enumerate(scene):
        det = dict(rbin=rbin, dbin=dbin, index=index, power=(40 << 26) | (1 << 25),
                   noise=(30 << 26) | (3 << 24))
        dets.append(det)
        bins = [(dbin - 1) % nd, dbin, (dbin + 1) % nd] if args.dop_avg else [dbin]
        for gathered in bins:
            entry = (DEXP_PAGE << 12) + dexp_offset(rbin, gathered // 8, nd)
            data = bytearray(256)
            for t in range(NUM_TX):
                for x in range(16):
                    data[16 * t + x] = EXPONENT
            for beat in range(8):
                mem[(entry >> 5) + beat] = int.from_bytes(data[32 * beat:32 * beat + 32], "little")
            for t in range(NUM_TX):
                base = (CUBE_PAGE << 12) + int(cube_offset(rbin, gathered, t, 0, nd, NUM_TX))
                for beat in range(2):
                    value = 0
                    for k in range(8):
                        s = cube[t, gathered, rbin, 8 * beat + k]
                        value |= ((int(s.real) & 0xFFFF) | ((int(s.imag) & 0xFFFF) << 16)) << (32 * k)
                    mem[(base >> 5) + beat] = value
        items, _ = snap.snap_detection(cube, dexp, cal, desc, rbin, dbin)
        record, info = afft.afft_detection(items, det, desc, tuning)
        if info["marked"] and refine_en and sent < args.refine_limit:
            # Request beats: the snapshot rows of the peak, elements 0 to M-1
            sent += 1
            count = min(ELEM_MAX, 1 << LOG2_NAZ)
            row = {item["az"]: item for item in items
                   if not item["zero_row"] and item["el"] == info["e0"]}
            fields = [("re", "im"), ("lo_re", "lo_im"), ("hi_re", "hi_im")]
            fields = fields if args.dop_avg else fields[:1]
            for dop, (key_re, key_im) in enumerate(fields):
                for elem in range(count):
                    item = row.get(elem, {key_re: 0, key_im: 0})
                    last = int(elem == count - 1 and dop == len(fields) - 1)
                    beats.append((item[key_re], item[key_im], elem, dop, items[0]["exp"], last,
                                  record["azimuth"], record["elevation"], record["snr"], index,
                                  rbin, dbin))
        else:
            records.append(record)
        # Double precision: exact TDM removal, FFT and the same interpolation
        n_s = dbin if dbin < nd // 2 else dbin - nd
        undo = np.exp(-2j * np.pi * n_s * np.arange(NUM_TX) / (nd * NUM_TX))[:, None]
        row = (cube[:, dbin, rbin, :] * undo).reshape(-1)
        power = np.abs(np.fft.fft(row, 1 << LOG2_NAZ)) ** 2
        k0 = int(np.argmax(power))
        naz = 1 << LOG2_NAZ
        pm, p0, pp = power[(k0 - 1) % naz], power[k0], power[(k0 + 1) % naz]
        delta = (pp - pm) / (2 * (2 * p0 - pm - pp))
        k_s = k0 if k0 < naz // 2 else k0 - naz
        truth.append(dict(index=index, azimuth=(k_s + delta) / naz * 65536,
                          pair=len(targets) == 2))

    with open(os.path.join(args.out, "cfg.txt"), "w") as handle:
        handle.write("%d %d %d %d %d %d %x %x %d %d %d\n" % (
            NUM_TX, LOG2_ND, args.dop_avg, LOG2_NAZ, LOG2_NEL, 0, CUBE_PAGE, DEXP_PAGE, NR_USED,
            refine_en, args.refine_limit))
    with open(os.path.join(args.out, "cal.txt"), "w") as handle:
        for bank in range(2):
            for word in cal:
                handle.write("%08x\n" % (int(word) if bank == 0 else 0x0000DEAD))
    with open(os.path.join(args.out, "mem.txt"), "w") as handle:
        for addr in sorted(mem):
            handle.write("%x %064x\n" % (addr, mem[addr]))
    with open(os.path.join(args.out, "dets.txt"), "w") as handle:
        for det in dets:
            handle.write("%d %d %d %08x %08x 0\n" % (det["rbin"], det["dbin"], det["index"],
                                                   det["power"], det["noise"]))
        handle.write("0 0 %d 00000000 00000000 1\n" % len(dets))
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for record in records:
            handle.write("%d %d %d %d %d %d %d %d %d 0\n" % (
                record["range"], record["doppler"], record["azimuth"], record["elevation"],
                record["snr"], record["flags"], record["det_index"], record["src_index"],
                record["num_src"]))
        handle.write("0 0 0 0 0 0 0 0 0 1\n")
    with open(os.path.join(args.out, "requests.txt"), "w") as handle:
        for beat in beats:
            handle.write(" ".join("%d" % value for value in beat) + "\n")
    with open(os.path.join(args.out, "truth.json"), "w") as handle:
        json.dump(dict(truth=truth, log2_naz=LOG2_NAZ, thresh=REFINE_THRESH), handle)
    print("wrote %d detections, %d sent for refinement" % (len(dets), sent))


if __name__ == "__main__":
    main()
