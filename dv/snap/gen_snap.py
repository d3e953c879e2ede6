#!/usr/bin/env python3
# ============================================================================
# gen_snap.py : stimulus and expected grid items for the kr_snap testbench
# ============================================================================
"""Writes cfg.txt, cal.txt, mem.txt, dets.txt, reqs.txt, errs.txt and
expected.txt into a folder.

Expected items come from kr_model.snap (dv/model), the reference model, and
element addresses from kr_model.layout. The read bursts of an element follow
the 4 KB rule of the interface specification.
"""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from kr_model import snap  # noqa: E402
from kr_model.layout import dexp_offset, element_offset  # noqa: E402

CASES = {
    # name: (T, log2_nd, dop_avg_en, log2_naz, log2_nel, detections)
    "basic": (12, 6, 0, 6, 3, 6),
    "avg": (3, 9, 1, 7, 4, 5),
    "abort": (8, 5, 1, 5, 2, 6),
    "small": (1, 7, 0, 3, 0, 4),
    "collide": (12, 6, 1, 6, 3, 6),
    "partial": (4, 6, 1, 6, 1, 4),
    "narrow": (2, 5, 1, 4, 2, 6),
    "cross": (4, 6, 1, 5, 2, 4),
}
# Cases whose map puts runs of three consecutive channels on one cell
RUN_CASES = {"collide"}
NR_USED = 24
CUBE_PAGE = 0x00100
DEXP_PAGE = 0x08000
# Cube base of the page-crossing case, so the second piece carries into bit 16
CROSS_PAGE = 0x0FFFF
MANT_CODE = {16: 0, 12: 1, 8: 2}
PAGE = 4096
BEAT = 32


def element_bursts(addr, mant):
    """Read bursts (address, len) that carry the element at addr."""
    first = addr - addr % BEAT
    beats = (addr % BEAT + 4 * mant + BEAT - 1) // BEAT
    if beats == 2 and first % PAGE == PAGE - BEAT:
        return [(first, 0), (first + BEAT, 0)]
    return [(first, beats - 1)]


def element_bytes(samples, mant):
    """Packed element: RX x at bit 2Mx, I in the low M bits, Q above."""
    mask = (1 << mant) - 1
    value = 0
    for x, s in enumerate(samples):
        value |= ((int(s.real) & mask) | ((int(s.imag) & mask) << mant)) << (2 * mant * x)
    return value.to_bytes(4 * mant, "little")


def shrink(values, mant):
    """Values that need more than M bits, shifted down to M bits."""
    if mant == 16:
        return values
    re = np.real(values).astype(np.int64)
    im = np.imag(values).astype(np.int64)
    limit = 1 << (mant - 1)
    re = np.where((re < -limit) | (re >= limit), re >> (16 - mant), re)
    im = np.where((im < -limit) | (im >= limit), im >> (16 - mant), im)
    return re + 1j * im


def cross_detections(nd, rng):
    """Detections whose elements start 32 bytes before a 4 KB boundary at
    M = 12 and R = 8: element index 170 (offset 0, range bin 2 mod 8) and 85
    (offset 16, range bin 5 mod 8) modulo 256, so every TX slot of the bin is
    cut. The centre bin is cut in the first two and a neighbour bin in the
    last two."""
    cells = [(2, 21), (13, 10), (10, 20), (21, 11)]
    return [dict(rbin=r, dbin=n % nd, index=index, power=int(rng.integers(1, 1 << 32)),
                 noise=int(rng.integers(1, 1 << 32)))
            for index, (r, n) in enumerate(cells)]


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
    parser.add_argument("--mant", type=int, default=16, choices=sorted(MANT_CODE))
    parser.add_argument("--err-cut", action="store_true",
                        help="error response on the second burst of the first cut element")
    args = parser.parse_args()
    mant = args.mant
    rng = np.random.default_rng(args.seed)
    num_tx, log2_nd, avg, la, le, ndet = CASES[args.case]
    nd = 1 << log2_nd
    desc = dict(num_tx=num_tx, log2_nd=log2_nd, dop_avg_en=avg, log2_naz=la, log2_nel=le,
                cube_mant=MANT_CODE[mant])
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

    # Page-crossing detections, placed where every TX slot of a bin is cut
    cube_page = CUBE_PAGE
    if args.case == "cross":
        dets = cross_detections(nd, rng)
        cube_page = CROSS_PAGE

    # Stored mantissas and exponents of M bits, 24 - M at most
    if mant != 16:
        cube = shrink(cube, mant)
        dexp = np.minimum(dexp, 24 - mant)

    # Memory image of every beat read, and the read bursts in request order
    mem = {}
    reqs = []
    cube_base = cube_page << 12
    dexp_base = DEXP_PAGE << 12

    # Bytes of a beat outside the elements read come from a generator of their
    # own, which keeps the stimulus of the 16-bit cases as it was
    fill = np.random.default_rng(args.seed + 1000)

    def beat_of(addr):
        beat = addr >> 5
        if beat not in mem:
            mem[beat] = bytearray(fill.integers(0, 256, size=BEAT, dtype=np.uint8).tobytes())
        return mem[beat]

    for det in dets:
        r = det["rbin"]
        bins = [(det["dbin"] + d) % nd for d in ((-1, 0, 1) if avg else (0,))]
        for b in bins:
            entry = dexp_base + dexp_offset(r, b // 8, nd)
            reqs.append((entry, (num_tx + 1) // 2 - 1, det["index"]))
            data = bytearray(rng.integers(0, 256, size=256, dtype=np.uint8).tobytes())
            for t in range(num_tx):
                for x in range(16):
                    data[16 * t + x] = (int(dexp[r, b // 8, t, x]) & 0x1F) | (int(rng.integers(0, 8)) << 5)
            for beat in range(8):
                mem[(entry >> 5) + beat] = data[32 * beat:32 * beat + 32]
        for b in bins:
            for t in range(num_tx):
                addr = cube_base + int(element_offset(r, b, t, nd, num_tx, mant))
                for burst in element_bursts(addr, mant):
                    reqs.append(burst + (det["index"],))
                for k, value in enumerate(element_bytes(cube[t, b, r, :], mant)):
                    beat_of(addr + k)[(addr + k) % BEAT] = value

    # An error response on the second burst of the first cut element
    errs = []
    if args.err_cut:
        for first, second in zip(reqs, reqs[1:]):
            if first[1] == 0 and second[0] == first[0] + BEAT and second[0] % PAGE == 0:
                errs.append(second[0])
                break
        assert errs, "no cut element to carry the error"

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
        handle.write("%d %d %d %d %d %d %x %x %d %d\n" % (num_tx, log2_nd, avg, la, le, use_bank,
                                                          cube_page, DEXP_PAGE, NR_USED,
                                                          MANT_CODE[mant]))
    with open(os.path.join(args.out, "cal.txt"), "w") as handle:
        for bank in banks:
            for word in bank:
                handle.write("%08x\n" % (int(word) & 0xFFFFFFFF))
    with open(os.path.join(args.out, "mem.txt"), "w") as handle:
        for addr in sorted(mem):
            handle.write("%x %064x\n" % (addr, int.from_bytes(mem[addr], "little")))
    with open(os.path.join(args.out, "reqs.txt"), "w") as handle:
        for addr, length, index in reqs:
            handle.write("%x %d %d\n" % (addr, length, index))
    with open(os.path.join(args.out, "errs.txt"), "w") as handle:
        for addr in errs:
            handle.write("%x\n" % addr)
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
    cuts = sum(1 for first, second in zip(reqs, reqs[1:])
               if second[0] == first[0] + BEAT and second[0] % PAGE == 0 and first[1] == 0)
    print("wrote %d detections, %d items, %d beats, %d requests, %d cut elements, M %d"
          % (ndet, len(expected), len(mem), len(reqs), cuts, mant))


if __name__ == "__main__":
    main()
