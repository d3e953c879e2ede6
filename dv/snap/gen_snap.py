#!/usr/bin/env python3
# ============================================================================
# gen_snap.py : stimulus and expected grid items for the kr_snap testbench
# ============================================================================
"""Writes cfg.txt, cal.txt, mem.txt, dets.txt and expected.txt into a folder.

Expected items come from kr_model.snap (dv/model), the reference model.
"""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from kr_model import snap  # noqa: E402
from kr_model.layout import cube_offset, dexp_offset  # noqa: E402

CASES = {
    # name: (T, log2_nd, dop_avg_en, log2_naz, log2_nel, detections)
    "basic": (12, 6, 0, 6, 3, 6),
    "avg": (3, 9, 1, 7, 4, 5),
    "abort": (8, 5, 1, 5, 2, 6),
    "small": (1, 7, 0, 3, 0, 4),
    "collide": (12, 6, 1, 6, 3, 6),
    "partial": (4, 6, 1, 6, 1, 4),
    "narrow": (2, 5, 1, 4, 2, 6),
}
# Cases whose map puts runs of three consecutive channels on one cell
RUN_CASES = {"collide"}
NR_USED = 24
CUBE_PAGE = 0x00100
DEXP_PAGE = 0x08000


def cal_bank(rng, num_tx, naz, nel, collide, runs=False):
    """384 CAL words: coefficients near unity, a few disabled or off-grid."""
    words = np.zeros(384, dtype=np.int64)
    for v in range(192):
        mag = rng.uniform(0.6, 1.4)
        ang = rng.uniform(-np.pi, np.pi)
        g_re = int(np.clip(round(mag * np.cos(ang) * 16384), -32768, 32767))
        g_im = int(np.clip(round(mag * np.sin(ang) * 16384), -32768, 32767))
        words[2 * v] = (g_re & 0xFFFF) | ((g_im & 0xFFFF) << 16)
        tx, rx = divmod(v - v % 3 if runs else v, 16)
        az = (tx * 4 + rx % 8) % naz
        el = (rx // 8 + tx // 4) % nel
        if collide and v % 7 == 3:
            az, el = 0, 0
        enable = 1
        if v % 11 == 5:
            enable = 0
        if v % 23 == 9:
            az = naz + 1 if naz < 128 else az
        words[2 * v + 1] = (az & 0x7F) | ((el & 0xF) << 8) | (enable << 15) | (0x3000 if v % 5 == 0 else 0)
    return words


def partial_bank(num_tx):
    """Unity coefficients, the 16 RX of TX slot t on cell (az t, el t mod 2)."""
    words = np.zeros(384, dtype=np.int64)
    for v in range(16 * num_tx):
        words[2 * v] = 16384
        words[2 * v + 1] = (1 << 15) | (((v // 16) % 2) << 8) | (v // 16)
    return words


def partial_cube(rng, cube, dexp, dets, nd):
    """A weak centre bin and neighbours whose RX 0 to 7 carry one full-scale
    value and RX 8 to 15 its negation, so every cell sums to about zero after
    a partial sum of about 8 channels."""
    for det in dets:
        r, n = det["rbin"], det["dbin"]
        dexp[r] = 4
        for b in ((n - 1) % nd, (n + 1) % nd):
            value = (rng.integers(20000, 32767, size=cube.shape[0])
                     * np.exp(1j * rng.uniform(0, 2 * np.pi, size=cube.shape[0])))
            value = np.round(value.real) + 1j * np.round(value.imag)
            cube[:, b, r, :8] = value[:, None]
            cube[:, b, r, 8:] = -value[:, None]
        cube[:, n, r, :] = (rng.integers(-50, 50, size=cube[:, n, r, :].shape)
                            + 1j * rng.integers(-50, 50, size=cube[:, n, r, :].shape))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", default="basic", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    num_tx, log2_nd, avg, la, le, ndet = CASES[args.case]
    nd = 1 << log2_nd
    desc = dict(num_tx=num_tx, log2_nd=log2_nd, dop_avg_en=avg, log2_naz=la, log2_nel=le)
    os.makedirs(args.out, exist_ok=True)

    # Doppler cube and exponents, only the range bins the test touches
    cube = (rng.integers(-32768, 32768, size=(num_tx, nd, NR_USED, 16))
            + 1j * rng.integers(-32768, 32768, size=(num_tx, nd, NR_USED, 16)))
    cube[:, :, 3, :] = (rng.integers(-40, 40, size=(num_tx, nd, 16))
                        + 1j * rng.integers(-40, 40, size=(num_tx, nd, 16)))
    dexp = rng.integers(0, 14, size=(NR_USED, nd // 8, num_tx, 16))
    banks = [cal_bank(rng, num_tx, 1 << la, 1 << le, False),
             cal_bank(rng, num_tx, 1 << la, 1 << le, True, args.case in RUN_CASES)]
    use_bank = 1
    if args.case == "partial":
        banks[use_bank] = partial_bank(num_tx)

    # Detections in range order, with the Doppler edges included
    rbins = np.sort(rng.choice(np.arange(NR_USED), size=ndet, replace=False))
    dets = []
    for index, r in enumerate(rbins):
        if index == 0:
            n = 0
        elif index == 1:
            n = nd - 1
        else:
            n = int(rng.integers(0, nd))
        dets.append(dict(rbin=int(r), dbin=n, index=index,
                         power=int(rng.integers(1, 1 << 32)), noise=int(rng.integers(1, 1 << 32))))

    # A weak centre bin between full-scale neighbours, so the neighbours set the shift
    if avg and ndet > 2:
        weak = dets[2]
        cube[:, weak["dbin"], weak["rbin"], :] = (
            rng.integers(-300, 300, size=(num_tx, 16)) + 1j * rng.integers(-300, 300, size=(num_tx, 16)))
        dexp[weak["rbin"], :, :, :] = 9

    # Neighbour partial sums that cancel, so only a partial sum sets the shift
    if args.case == "partial":
        partial_cube(rng, cube, dexp, dets, nd)

    # Memory image of every beat read
    mem = {}
    cube_base = CUBE_PAGE << 12
    dexp_base = DEXP_PAGE << 12
    for det in dets:
        r = det["rbin"]
        bins = [(det["dbin"] + d) % nd for d in ((-1, 0, 1) if avg else (0,))]
        for b in bins:
            entry = dexp_base + dexp_offset(r, b // 8, nd)
            data = bytearray(rng.integers(0, 256, size=256, dtype=np.uint8).tobytes())
            for t in range(num_tx):
                for x in range(16):
                    data[16 * t + x] = (int(dexp[r, b // 8, t, x]) & 0x1F) | (int(rng.integers(0, 8)) << 5)
            for beat in range(8):
                mem[(entry >> 5) + beat] = int.from_bytes(data[32 * beat:32 * beat + 32], "little")
            for t in range(num_tx):
                base = cube_base + int(cube_offset(r, b, t, 0, nd, num_tx))
                for beat in range(2):
                    value = 0
                    for k in range(8):
                        s = cube[t, b, r, 8 * beat + k]
                        word = (int(s.real) & 0xFFFF) | ((int(s.imag) & 0xFFFF) << 16)
                        value |= word << (32 * k)
                    mem[(base >> 5) + beat] = value

    # Expected items
    expected = []
    for det in dets:
        items, _ = snap.snap_detection(cube, dexp, banks[use_bank], desc, det["rbin"], det["dbin"])
        for item in items:
            item.update(det=det, eof=0)
        expected.extend(items)
    eof = snap.eof_item()
    eof.update(det=dict(rbin=0, dbin=0, index=ndet, power=0, noise=0), eof=1)
    expected.append(eof)

    with open(os.path.join(args.out, "cfg.txt"), "w") as handle:
        handle.write("%d %d %d %d %d %d %x %x %d\n" % (num_tx, log2_nd, avg, la, le, use_bank,
                                                       CUBE_PAGE, DEXP_PAGE, NR_USED))
    with open(os.path.join(args.out, "cal.txt"), "w") as handle:
        for bank in banks:
            for word in bank:
                handle.write("%08x\n" % (int(word) & 0xFFFFFFFF))
    with open(os.path.join(args.out, "mem.txt"), "w") as handle:
        for addr in sorted(mem):
            handle.write("%x %064x\n" % (addr, mem[addr]))
    with open(os.path.join(args.out, "dets.txt"), "w") as handle:
        for det in dets:
            handle.write("%d %d %d %08x %08x 0\n" % (det["rbin"], det["dbin"], det["index"],
                                                   det["power"], det["noise"]))
        handle.write("0 0 %d 00000000 00000000 1\n" % ndet)
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for item in expected:
            det = item["det"]
            handle.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                item["re"], item["im"], item["lo_re"], item["lo_im"], item["hi_re"],
                item["hi_im"], item["az"], item["el"], item["zero_row"], item["eor"],
                item["eod"], item["exp"], det["rbin"], det["dbin"], det["index"], item["eof"]))
    print("wrote %d detections, %d items, %d beats" % (ndet, len(expected), len(mem)))


if __name__ == "__main__":
    main()
