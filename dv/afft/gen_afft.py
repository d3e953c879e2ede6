#!/usr/bin/env python3
# ============================================================================
# gen_afft.py : grid stimulus and expected records for the kr_afft testbench
# ============================================================================
"""Writes frames.txt, grid.txt, expected.txt and requests.txt into a folder.

Expected records come from kr_model.afft (dv/model), the reference model. A
marked detection that the frame's budget sends becomes a request whose beats
are the grid row of the model's peak. The fixed-point 2D spectrum of the model
is checked here against numpy.fft.
"""
import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from kr_model import afft  # noqa: E402

FULL = (7, 4)
ELEM_MAX = 32
# Frames of each case that set DOP_AVG_EN, by position in the case
DOP_AVG_FRAMES = {"refine": (0, 2), "limit": (0,), "refine_interval": (0,),
                  "refine_abort": (0,), "refine_narrow": (0, 1, 2)}


def make_grid(rng, la, le, targets, rows_used, fill, noise):
    """Complex grid (nel x naz) of plane waves on the used cells."""
    naz, nel = 1 << la, 1 << le
    az = np.arange(naz)
    el = np.arange(nel)
    grid = np.zeros((nel, naz), dtype=complex)
    for amp, u, v, phase in targets:
        grid += amp * np.exp(2j * np.pi * (u * az[None, :] + v * el[:, None]) + 1j * phase)
    grid += noise * (rng.standard_normal(grid.shape) + 1j * rng.standard_normal(grid.shape))
    mask = np.zeros((nel, naz), dtype=bool)
    for row in rows_used:
        mask[row, :max(1, int(naz * fill))] = True
    grid = np.where(mask, grid, 0)
    peak = max(np.abs(grid.real).max(), np.abs(grid.imag).max(), 1e-9)
    scale = rng.uniform(0.3, 1.0) * 65535 / peak
    return np.round(grid * scale).astype(complex), mask


def neighbour_rows(rng, grid, mask):
    """Bins n-1 and n+1: the centre grid at about half amplitude with its own
    phase and noise, on the used cells with az below 32."""
    nel, naz = grid.shape
    keep = mask & (np.arange(naz)[None, :] < ELEM_MAX)
    rows = []
    for _ in range(2):
        gain = rng.uniform(0.3, 0.6) * np.exp(1j * rng.uniform(0, 2 * np.pi))
        noise = 300 * (rng.standard_normal(grid.shape) + 1j * rng.standard_normal(grid.shape))
        value = np.round(grid * gain + noise)
        value = np.clip(value.real, -65536, 65535) + 1j * np.clip(value.imag, -65536, 65535)
        rows.append(np.where(keep, value, 0))
    return rows


def items_of(grid, mask, rows_used, lo=None, hi=None):
    nel, naz = grid.shape
    lo = np.zeros_like(grid) if lo is None else lo
    hi = np.zeros_like(grid) if hi is None else hi
    items = []
    for row in range(nel):
        if row in rows_used:
            for col in range(naz):
                value = grid[row, col] if mask[row, col] else 0
                items.append(dict(re=int(np.real(value)), im=int(np.imag(value)),
                                  lo_re=int(lo[row, col].real), lo_im=int(lo[row, col].imag),
                                  hi_re=int(hi[row, col].real), hi_im=int(hi[row, col].imag),
                                  az=col, el=row, zero_row=0, eor=int(col == naz - 1), eod=0,
                                  exp=7))
        else:
            items.append(dict(re=0, im=0, lo_re=0, lo_im=0, hi_re=0, hi_im=0, az=0, el=row,
                              zero_row=1, eor=1, eod=0, exp=7))
    items[-1]["eod"] = 1
    return items


def numpy_check(items, desc):
    """Fixed-point spectrum of the model against numpy.fft, scaled by 1/N."""
    la, le = desc["log2_naz"], desc["log2_nel"]
    naz, nel = 1 << la, 1 << le
    grid = np.zeros((nel, naz), dtype=complex)
    for item in items:
        if not item["zero_row"]:
            grid[item["el"], item["az"]] = item["re"] + 1j * item["im"]
    ref = np.fft.fft2(grid) / (naz * nel)  # [e, k]
    a_re, a_im = afft.grid_spectrum(items, desc)  # [k, e]
    fixed = (a_re + 1j * a_im).T
    error = np.abs(fixed - ref).max()
    limit = 2.0 * (la + le + 1)
    if error > limit:
        raise SystemExit("FAIL model spectrum differs from numpy.fft by %.2f LSB" % error)
    return error


def double_angles(items, desc):
    """Peak and parabolic interpolation on the numpy.fft power, in 2^-16 cycles."""
    la, le = desc["log2_naz"], desc["log2_nel"]
    naz, nel = 1 << la, 1 << le
    grid = np.zeros((nel, naz), dtype=complex)
    for item in items:
        if not item["zero_row"]:
            grid[item["el"], item["az"]] = item["re"] + 1j * item["im"]
    power = np.abs(np.fft.fft2(grid) / (naz * nel)).T ** 2  # [k, e]
    k0, e0 = np.unravel_index(np.argmax(power), power.shape)

    def offset(pm, p0, pp):
        den = 2 * (2 * p0 - pm - pp)
        return 0.0 if den <= 0 else (pp - pm) / den

    d_az = offset(power[(k0 - 1) % naz, e0], power[k0, e0], power[(k0 + 1) % naz, e0])
    d_el = offset(power[k0, (e0 - 1) % nel], power[k0, e0], power[k0, (e0 + 1) % nel])
    k_s = k0 if k0 < naz // 2 else k0 - naz
    e_s = e0 if e0 < nel // 2 else e0 - nel
    az = (k_s + d_az) / naz * 65536
    el = (e_s + d_el) / nel * 65536 if le else 0.0
    return az, el


def scene_dets(second=1.0):
    dets = []
    # Two coherent targets in one cell, equal power in the scene case
    dets.append(([(1.0, 0.11, 0.05, 0.0), (second, 0.11 + 2.5 / 128, 0.05, 0.0)], range(16), 0.7,
                 0.01))
    dets.append(([(1.0, -0.2, 0.2, 0.3), (second, -0.2 + 3.2 / 128, 0.2, 1.9)], range(16), 0.7,
                 0.01))
    dets.append(([(1.0, 0.31, -0.12, 0.0)], range(0, 16, 2), 0.5, 0.02))
    dets.append(([(1.0, -0.42, 0.0, 0.0)], [3], 0.67, 0.05))
    dets.append(([(1.0, 0.0, 0.0, 0.0)], [], 1.0, 0.0))
    dets.append(([(0.5, 0.2, 0.3, 0.0)], range(16), 1.0, 0.3))
    return dets


def pair_dets(rng, count, rows, la=7):
    """Two targets 2.5 to 3 bins apart, marked at REFINE_THRESH 0x180.

    The second target is 2 dB weaker. With equal powers the fixed-point and
    the double-precision peaks can fall on different targets, and the angle
    check against numpy.fft would then compare different cells.
    """
    dets = []
    for _ in range(count):
        u = float(rng.uniform(-0.4, 0.4))
        v = float(rng.uniform(-0.4, 0.4))
        gap = float(rng.uniform(2.5, 3.0)) / (1 << la)
        targets = [(1.0, u, v, 0.0), (0.8, u + gap, v, float(rng.uniform(0, 6.3)))]
        dets.append((targets, rows, 1.0, 0.01))
    return dets


def frame_plan(case, rng):
    """List of (log2_naz, log2_nel, log2_nd, refine_thresh, refine_en,
    refine_limit, detections)."""
    frames = []
    if case == "scene":
        la, le = FULL
        frames.append((la, le, 6, 0x0180, 0, 0, scene_dets()))
    elif case == "refine":
        # Every marked detection is sent, on several grid sizes
        la, le = FULL
        frames.append((la, le, 6, 0x0180, 1, 1024, scene_dets(0.8)))
        for la, le in ((3, 0), (5, 2), (6, 4)):
            dets = pair_dets(rng, 2, range(1 << le), la)
            dets.insert(1, ([(1.0, 0.3, 0.1, 0.0)], range(1 << le), 1.0, 0.02))
            # A single used row leaves the peak row unused for Nel > 1
            dets.append(([(1.0, 0.1, 0.0, 0.0), (1.0, 0.1 + 2.5 / (1 << la), 0.0, 0.0)],
                         [1 << le >> 1], 1.0, 0.0))
            frames.append((la, le, 7, 0x0180, 1, 1024, dets))
    elif case == "refine_narrow":
        # Three-row requests of fewer than 32 elements
        for la, le in ((3, 0), (4, 1), (4, 3)):
            dets = pair_dets(rng, 3, range(1 << le), la)
            dets.append(([(1.0, 0.1, 0.0, 0.0), (1.0, 0.1 + 2.5 / (1 << la), 0.0, 0.0)],
                         [1 << le >> 1], 1.0, 0.0))
            frames.append((la, le, 7, 0x0180, 1, 1024, dets))
    elif case == "limit":
        # Budget of one, REFINE_EN clear, budget of zero, then a budget of two
        la, le = FULL
        frames.append((la, le, 6, 0x0180, 1, 1, scene_dets(0.8)))
        frames.append((6, 2, 6, 0x0180, 0, 1024, pair_dets(rng, 3, range(4), 6)))
        frames.append((5, 1, 6, 0x0180, 1, 0, pair_dets(rng, 3, range(2), 5)))
        frames.append((4, 3, 6, 0x0180, 1, 2, pair_dets(rng, 4, range(8), 4)))
    elif case == "refine_interval":
        la, le = FULL
        frames.append((la, le, 9, 0x0180, 1, 1024, pair_dets(rng, 6, range(16))))
    elif case == "refine_abort":
        la, le = FULL
        dets = pair_dets(rng, 4, range(16))
        frames.append((la, le, 9, 0x0180, 1, 3, dets))
        frames.append((6, 2, 7, 0x0180, 1, 1024, pair_dets(rng, 3, range(4), 6)))
    elif case == "sizes":
        for la, le in ((3, 0), (4, 1), (5, 2), (6, 3), (7, 0), (3, 4)):
            dets = []
            for _ in range(3):
                nt = int(rng.integers(1, 3))
                targets = [(float(rng.uniform(0.5, 1.0)), float(rng.uniform(-0.5, 0.5)),
                            float(rng.uniform(-0.5, 0.5)), float(rng.uniform(0, 6.3)))
                           for _ in range(nt)]
                rows = [r for r in range(1 << le) if rng.uniform() < 0.7] or [0]
                dets.append((targets, rows, float(rng.uniform(0.4, 1.0)), 0.05))
            frames.append((la, le, int(rng.integers(5, 10)), int(rng.integers(0, 0x400)), 0, 0,
                           dets))
    elif case in ("interval", "abort"):
        la, le = FULL
        dets = []
        for _ in range(6 if case == "interval" else 4):
            targets = [(1.0, float(rng.uniform(-0.5, 0.5)), float(rng.uniform(-0.5, 0.5)), 0.0)]
            dets.append((targets, range(16), 1.0, 0.05))
        frames.append((la, le, 9, 0x100, 0, 0, dets))
        if case == "abort":
            frames.append((6, 2, 7, 0x100, 0, 0,
                           [(t, range(4), 0.8, 0.05) for t, _, _, _ in dets[:3]]))
    return frames


def request_beats(items, info, record, det, la, dop_avg):
    """Grid row e0 as received, elements 0 to M-1 of each Doppler row (bin n,
    then n-1 and n+1 with averaging), with the record fields."""
    count = min(ELEM_MAX, 1 << la)
    fields = [("re", "im"), ("lo_re", "lo_im"), ("hi_re", "hi_im")][:3 if dop_avg else 1]
    beats = []
    for dop, (key_re, key_im) in enumerate(fields):
        row = {}
        for item in items:
            if not item["zero_row"] and item["el"] == info["e0"]:
                row[item["az"]] = (item[key_re], item[key_im])
        for elem in range(count):
            re, im = row.get(elem, (0, 0))
            last = int(elem == count - 1 and dop == len(fields) - 1)
            beats.append((re, im, elem, dop, items[0]["exp"], last, record["azimuth"],
                          record["elevation"], record["snr"], det["index"], det["rbin"],
                          det["dbin"]))
    return beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", default="scene")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    frames_file = open(os.path.join(args.out, "frames.txt"), "w")
    grid_file = open(os.path.join(args.out, "grid.txt"), "w")
    expected_file = open(os.path.join(args.out, "expected.txt"), "w")
    requests_file = open(os.path.join(args.out, "requests.txt"), "w")
    doubles = []
    worst = 0.0
    index = 0
    sent_total = 0
    for position, (la, le, log2_nd, thresh, refine_en, limit, plan) in enumerate(
            frame_plan(args.case, rng)):
        dop_avg = int(position in DOP_AVG_FRAMES.get(args.case, ()))
        desc = dict(log2_naz=la, log2_nel=le, log2_nd=log2_nd, dop_avg_en=dop_avg)
        tuning = dict(REFINE_THRESH=thresh)
        sent = 0
        frame_beats = []
        frame_records = []
        for targets, rows, fill, noise in plan:
            rows = list(rows)
            grid, mask = make_grid(rng, la, le, targets, rows, fill, noise)
            lo, hi = neighbour_rows(rng, grid, mask) if dop_avg else (None, None)
            items = items_of(grid, mask, rows, lo, hi)
            nd = 1 << log2_nd
            det = dict(rbin=int(rng.integers(0, 2048)), dbin=int(rng.integers(0, nd)), index=index,
                       power=int(rng.integers(0, 1 << 32)), noise=int(rng.integers(0, 1 << 32)))
            if index % 5 == 4:
                det["noise"] &= ~((1 << 26) - 1)
            index += 1
            worst = max(worst, numpy_check(items, desc))
            record, info = afft.afft_detection(items, det, desc, tuning)
            # Elevation has no defined peak when a single row is used
            doubles.append(double_angles(items, desc) + (la, le if len(rows) > 1 else 0))
            if info["marked"] and refine_en and sent < limit:
                sent += 1
                frame_beats += request_beats(items, info, record, det, la, dop_avg)
            else:
                frame_records.append(record)
            for item in items:
                grid_file.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %08x %08x 0\n" % (
                    item["re"], item["im"], item["lo_re"], item["lo_im"], item["hi_re"],
                    item["hi_im"], item["az"], item["el"], item["zero_row"], item["eor"],
                    item["eod"], item["exp"], det["rbin"], det["dbin"], det["index"],
                    det["power"], det["noise"]))
        for record in frame_records:
            expected_file.write("%d %d %d %d %d %d %d %d %d 0\n" % (
                record["range"], record["doppler"], record["azimuth"], record["elevation"],
                record["snr"], record["flags"], record["det_index"], record["src_index"],
                record["num_src"]))
        for beat in frame_beats:
            requests_file.write(" ".join("%d" % value for value in beat) + "\n")
        grid_file.write("0 0 0 0 0 0 0 0 1 1 1 0 0 0 %d 00000000 00000000 1\n" % index)
        expected_file.write("0 0 0 0 0 0 0 0 0 1\n")
        frames_file.write("%d %d %d %d %d %d %d %d %d %d\n" % (
            la, le, log2_nd, thresh, len(plan), refine_en, limit, len(frame_records) + 1,
            len(frame_beats), dop_avg))
        sent_total += sent
    for handle in (frames_file, grid_file, expected_file, requests_file):
        handle.close()
    with open(os.path.join(args.out, "double.json"), "w") as handle:
        json.dump(doubles, handle)
    print("model spectrum within %.2f LSB of numpy.fft" % worst)
    print("%d detections sent for refinement" % sent_total)


if __name__ == "__main__":
    main()
