#!/usr/bin/env python3
# ============================================================================
# run_refine_mant.py : two-target resolution through a compressed cube
# ============================================================================
"""Usage: python3 dv/refine/run_refine_mant.py [--trials 500] [--widths 16,12,8]

Two equal-power targets half a 16-element beamwidth apart at 20 dB
per-channel SNR, as make refine_full runs them, but with the snapshot taken
through the cube stored at M = 16, 12 and 8. Each trial is one cell of a
32-element row (T 2, 16 RX, Nr 512, Nd 64, Hann windows, 4 LSB rms input
noise). The snapshot of a trial is formed as follows:

1. Range transform output of the cell's range-bin pair for every chirp and
   virtual channel, in double precision from the window and the power-word
   scale, with the noise of both bins drawn with the window's covariance,
   rounded to integers.
2. Range packing at M per chirp, RX and range-bin pair, and expansion.
3. The Doppler pass of the bit-exact model on that cube.
4. Doppler packing at M per virtual channel, range bin and group of eight
   Doppler bins, with the table exponent, and expansion against it.
5. The bit-exact kr_snap model: TX-slot Doppler phase, unit calibration,
   virtual channel v on azimuth element v.

Steps 3 to 5 are also run as the model's own Doppler pass and kr_snap at
that CUBE_MANT on the stored cube, and must give the same cube and grid.

All widths run as frames of one kr_refine simulation. The double-precision
model runs on the same snapshot (as make refine_full compares) and on the
double-precision snapshot of the same trial (no rounding or packing, scaled
as the M = 16 snapshot and rounded to integers).
"""
import argparse
import os
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path[:0] = [os.path.join(ROOT, "dv", "refine"), os.path.join(ROOT, "dv", "model"),
                os.path.join(ROOT, "dv", "scene")]
import refine_double as rd  # noqa: E402
import run_refine as rr  # noqa: E402
import kr_scene  # noqa: E402
from kr_model import dfft, fixed, snap  # noqa: E402

# Scene
LOG2_NR = 9
LOG2_ND = 6
NUM_TX = 2
NUM_RX = 16
ELEMENTS = NUM_TX * NUM_RX
LOG2_NAZ = 5
NOISE_RMS = 4.0
SNR_DB = 20.0
WIN_ONE = float(1 << 17)
CAL_ONE = 0x7FFF
MAP_PLACED = 1 << 15
CAL_WORDS = 384

# CUBE_MANT code of each mantissa width
MANT_CODE = {16: 0, 12: 1, 8: 2}

# Refinement frame: subarray of the 32-element row, threshold and step
FRAME_CFG = (LOG2_NAZ, 0, rr.THRESH, 1)


# ============================================================================
# Windows and scales
# ============================================================================

NR = 1 << LOG2_NR
ND = 1 << LOG2_ND
RWIN_WORDS = kr_scene.scene.window_words("hann", NR)
DWIN_WORDS = kr_scene.scene.window_words("hann", ND)
RWIN = np.array(RWIN_WORDS, dtype=float) / WIN_ONE
DWIN = np.array(DWIN_WORDS, dtype=float) / WIN_ONE

# Input samples to range transform output (4 fraction bits, core scale
# 2^-(log2 Nr - 3)), and range output to the value m x 2^e of a Doppler cell
RANGE_SCALE = 2.0 ** (4 - (LOG2_NR - 3))
DOPPLER_SCALE = 2.0 ** (6 - (LOG2_ND - 1))

# Range response of a target on bin r0 at bins r0 + d, and the noise
# covariance of two neighbouring bins
_n = np.arange(NR)
RESPONSE = {d: np.sum(RWIN * np.exp(-2j * np.pi * d * _n / NR)) for d in (-1, 0, 1)}
NOISE_S0 = np.sum(RWIN ** 2)
NOISE_S1 = np.sum(RWIN ** 2 * np.exp(2j * np.pi * _n / NR))

CORDIC_GAIN = float(np.prod([np.sqrt(1 + 2.0 ** (-2 * k)) for k in range(16)]))


def cal_words():
    """Unit calibration, virtual channel v on azimuth element v of row 0."""
    words = [0] * CAL_WORDS
    for v in range(ELEMENTS):
        words[2 * v] = CAL_ONE
        words[2 * v + 1] = MAP_PLACED | v
    return words


CAL = cal_words()
DESC = dict(num_tx=NUM_TX, log2_nd=LOG2_ND, log2_naz=LOG2_NAZ, log2_nel=0, dop_avg_en=0)


# ============================================================================
# Trial scene
# ============================================================================

def trial_scene(rng):
    """Range transform output ``y[t, c, r, x]`` of the cell's range-bin pair,
    in double precision, with the cell position and true frequencies."""
    centre = rng.uniform(-0.3, 0.3)
    freqs = np.array([centre - rr.SEP / 2, centre + rr.SEP / 2])
    phases = rng.uniform(0, 2 * np.pi, size=2)
    dbin = int(rng.integers(ND))
    upper = int(rng.integers(2))
    doppler = dbin if dbin < ND // 2 else dbin - ND

    # Per-target amplitude of 20 dB SNR per channel in the range-Doppler cell
    sigma = NOISE_RMS * np.sqrt(2)
    amp = (10 ** (SNR_DB / 20) * sigma * np.sqrt(NOISE_S0 * np.sum(DWIN ** 2))
           / (abs(RESPONSE[0]) * np.sum(DWIN)))

    # Slow time of chirp c of TX slot t at time c T + t, and element v = 16 t + x
    t = np.arange(NUM_TX)[:, None, None]
    c = np.arange(ND)[None, :, None]
    x = np.arange(NUM_RX)[None, None, :]
    v = NUM_RX * t + x
    signal = np.zeros((NUM_TX, ND, NUM_RX), dtype=complex)
    for freq, phase in zip(freqs, phases):
        signal += amp * np.exp(1j * (phase + 2 * np.pi * freq * v))
    signal *= np.exp(2j * np.pi * doppler * (c * NUM_TX + t) / (NUM_TX * ND))

    # Target bin and its pair partner; noise of the pair with the window's covariance
    shape = signal.shape
    g1 = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    g2 = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    low = sigma * np.sqrt(NOISE_S0) * g1
    alpha = np.conj(NOISE_S1) / NOISE_S0
    high = alpha * low + sigma * np.sqrt(NOISE_S0 * (1 - abs(alpha) ** 2)) * g2
    offset = 1 if upper == 0 else -1
    own = signal * RESPONSE[0]
    other = signal * RESPONSE[offset]
    pair = [own, other] if upper == 0 else [other, own]
    y = np.stack([pair[0] + low, pair[1] + high], axis=2) * RANGE_SCALE
    noise = np.stack([low, high], axis=2) * RANGE_SCALE
    return y, noise, freqs, upper, dbin, doppler


def pack_range(y, width):
    """Range cube stored at M = width: the expanded complex mantissas
    ``[t, c, r, x]`` and exponents ``[t, c, 1, x]``, then the stored ones."""
    re = np.round(y.real).astype(np.int64)
    im = np.round(y.imag).astype(np.int64)
    block = np.stack([re, im], axis=-1).transpose(0, 1, 3, 2, 4).reshape(
        NUM_TX, ND, NUM_RX, 4)
    packed, exponent = fixed.block_pack(block, width, axis=-1)
    value, exponent16 = fixed.expand(packed, exponent[..., None], width)

    def cube(words):
        words = words.reshape(NUM_TX, ND, NUM_RX, 2, 2).transpose(0, 1, 3, 2, 4)
        return words[..., 0] + 1j * words[..., 1]
    return (cube(value), exponent16[..., 0][:, :, None, :], cube(packed),
            exponent[:, :, None, :])


def pack_doppler(result, width):
    """Doppler cube ``[t, n, r, x]`` and table exponents ``[r, h, t, x]`` stored
    at M = width, as the bit-exact model groups them."""
    y_re = np.real(result.y).astype(np.int64)
    y_im = np.imag(result.y).astype(np.int64)
    groups = ND // 8
    nr = y_re.shape[2]
    block = np.stack([y_re, y_im], axis=-1).reshape(NUM_TX, groups, 8, nr, NUM_RX, 2)
    block = block.transpose(0, 1, 3, 4, 2, 5).reshape(NUM_TX, groups, nr, NUM_RX, 16)
    packed, e_d = fixed.block_pack(block, width, axis=-1)
    packed = packed.reshape(NUM_TX, groups, nr, NUM_RX, 8, 2).transpose(0, 1, 4, 2, 3, 5)
    packed = packed.reshape(NUM_TX, ND, nr, NUM_RX, 2)
    dexp = np.minimum(dfft.DEXP_MAX, result.range_max[:, None, :, :] + e_d)
    return packed[..., 0] + 1j * packed[..., 1], dexp.transpose(2, 1, 0, 3)


def snapshot(y, width, rbin, dbin):
    """Grid row of the cell (32 complex integers) and its exponent."""
    cube, rexp, stored, stored_exp = pack_range(y, width)
    result = dfft.doppler(cube, rexp, DWIN_WORDS, DESC)
    mant, dexp = pack_doppler(result, width)

    # The model's own Doppler pass on the stored cube stores the same
    own = dfft.doppler(stored, stored_exp, DWIN_WORDS, dict(DESC, cube_mant=MANT_CODE[width]))
    if not np.array_equal(mant, own.cube) or not np.array_equal(dexp, own.dexp):
        sys.exit("FAIL Doppler cube at M = %d differs from the model" % width)

    # kr_snap expands each element against its table exponent
    value, exponent = fixed.expand(np.real(mant).astype(np.int64), dexp.transpose(2, 1, 0, 3)
                                   .repeat(8, axis=1), width)
    value_im, _ = fixed.expand(np.imag(mant).astype(np.int64),
                               dexp.transpose(2, 1, 0, 3).repeat(8, axis=1), width)
    table = exponent[:, ::8].transpose(2, 1, 0, 3)
    items, _ = snap.snap_detection(value + 1j * value_im, table, CAL, DESC, rbin, dbin)
    row = np.array([item["re"] + 1j * item["im"] for item in items[:ELEMENTS]])
    own, _ = snap.snap_detection(mant, dexp, CAL, dict(DESC, cube_mant=MANT_CODE[width]),
                                 rbin, dbin)
    if own[:ELEMENTS] != items[:ELEMENTS]:
        sys.exit("FAIL snapshot at M = %d differs from the model" % width)
    return row, items[0]["exp"]


def double_snapshot(y, rbin, dbin, doppler, exponent):
    """Snapshot of the unrounded range output in double precision, at the
    grid scale of a snapshot with the given exponent, not rounded."""
    cell = y[:, :, rbin, :]
    spectrum = np.sum(cell * DWIN[None, :, None]
                      * np.exp(-2j * np.pi * dbin * np.arange(ND) / ND)[None, :, None], axis=1)
    phase = np.exp(-2j * np.pi * doppler * np.arange(NUM_TX) / (NUM_TX * ND))
    values = (spectrum * phase[:, None]).reshape(-1) * DOPPLER_SCALE
    return values * CORDIC_GAIN * (CAL_ONE / 32768.0) / 2.0 ** exponent


def fft_az(row):
    """FFT peak of the row on a 128-point grid, as the angle FFT finds it."""
    spectrum = np.abs(np.fft.fft(row, 128)) ** 2
    k0 = int(np.argmax(spectrum))
    return ((k0 if k0 < 64 else k0 - 128) * 512) & 0xFFFF


# ============================================================================
# Double-precision reference
# ============================================================================

def double_stats(rows, truths):
    """Resolved count and errors of the double-precision model on rows."""
    table = rd.steer_table(16)
    count, errors = 0, []
    for row, freqs in zip(rows, truths):
        c = rd.covariance(row[None, :], LOG2_NAZ)
        _, az_dp, _ = rd.music_float(c, table, fft_az(row), FRAME_CFG[3], FRAME_CFG[2], 16)
        found = rr.resolved(az_dp, freqs)
        if found is not None:
            count += 1
            errors += found
    return count, errors


# ============================================================================
# Run
# ============================================================================

def simulate(build, seed, requests):
    """Build and run tb_kr_refine on build/frames.txt. Returns its CPU
    seconds, or None when the run fails."""
    for length in (16, 8):
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "music", "gen_steer.py"),
                        "--length", str(length), "--out",
                        os.path.join(build, "steer%d.hex" % length)], check=True)
    ucode = os.path.join(build, "jacobi.hex")
    subprocess.run([sys.executable, os.path.join(ROOT, "rtl", "jac", "ucode", "jasm.py"),
                    os.path.join(ROOT, "rtl", "jac", "ucode", "jacobi.jas"), ucode], check=True)
    before = os.times()
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_refine",
                           "dv/refine/tb_kr_refine.f", "+verilator+seed+%d" % seed,
                           "+ucode=" + ucode, "+max_cycles=%d" % (200000 + 120000 * requests)],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          env=dict(os.environ, KR_COVERAGE="0", KR_SIM_OPT="-O2"))
    after = os.times()
    sys.stdout.write(proc.stdout[-2000:])
    cpu = (after.children_user + after.children_system - before.children_user
           - before.children_system)
    print("build and simulation: %.1f s CPU" % cpu)
    if not (proc.returncode == 0 and "DONE" in proc.stdout and "%Error" not in proc.stdout
            and "FAIL" not in proc.stdout):
        return None
    return cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--trials", type=int, default=500)
    parser.add_argument("--seed", type=int, default=700)
    parser.add_argument("--widths", default="16,12,8")
    parser.add_argument("--name", default="mant")
    parser.add_argument("--report-only", action="store_true",
                        help="figures of the frames complete in an earlier run's got.txt")
    args = parser.parse_args()
    widths = [int(text) for text in args.widths.split(",")]
    build = os.path.join(ROOT, "build", "refine", "refine", args.name)
    os.makedirs(build, exist_ok=True)

    # Snapshots of every trial at every width
    start = time.process_time()
    rng = np.random.default_rng(args.seed)
    fields = np.random.default_rng(args.seed + 1)
    rows = {width: [] for width in widths}
    doubles, truths, exact = [], [], {width: 0 for width in widths}
    error = {width: 0.0 for width in widths}
    noise_power = 0.0
    for _ in range(args.trials):
        y, noise, freqs, rbin, dbin, doppler = trial_scene(rng)
        truths.append(freqs)
        # The double-precision snapshot takes the scale of the M = 16 one
        exponents = {}
        plain, scale = snapshot(y, 16, rbin, dbin)
        for width in widths:
            row, exponents[width] = snapshot(y, width, rbin, dbin)
            rows[width].append(row)
        ideal = double_snapshot(y, rbin, dbin, doppler, scale)
        doubles.append(np.round(ideal.real) + 1j * np.round(ideal.imag))
        noise_power += np.sum(np.abs(double_snapshot(noise, rbin, dbin, doppler, scale)) ** 2)
        for width in widths:
            exact[width] += np.array_equal(rows[width][-1], plain)
            gain = 2.0 ** (exponents[width] - scale)
            error[width] += np.sum(np.abs(rows[width][-1] * gain - ideal) ** 2)
    frames = []
    for width in widths:
        reqs = [rr.request(fields, row[None, :], fft_az(row), index)
                for index, row in enumerate(rows[width])]
        frames.append((FRAME_CFG, reqs, rr.fft_items(fields, 4, 900), truths))
    if not args.report_only:
        rr.write_frames(os.path.join(build, "frames.txt"), frames)
    print("snapshots of %d trials at M = %s: %.1f s CPU" % (
        args.trials, ", ".join(str(w) for w in widths), time.process_time() - start))
    for width in widths:
        print("M = %d: %d of %d snapshots equal to those of M = 16" % (
            width, exact[width], args.trials))
    for width in widths:
        print("M = %d: snapshot error against the double-precision snapshot %.1f dB "
              "below the thermal noise" % (width, 10 * np.log10(noise_power / error[width])))

    # kr_refine simulation as run_refine.py runs it, built at -O2 without
    # coverage points because the run is long and outside the coverage merge
    sim_cpu = 0.0
    if not args.report_only:
        sim_cpu = simulate(build, args.seed, args.trials * len(widths))
        if sim_cpu is None:
            print("FAIL simulation")
            return 1

    # Figures per width
    got = rr.parse(os.path.join(build, "got.txt"))
    ok = True
    dp_count, dp_errors = double_stats(doubles, truths)
    print("double precision on the double-precision snapshot: resolved %d of %d, azimuth "
          "RMSE %.3e cycle/element" % (dp_count, args.trials, rr.rmse(dp_errors)))
    for index, width in enumerate(widths):
        same_count, same_errors = double_stats(rows[width], truths)
        if args.report_only and not any(o[1] for o in got.get(index, [])):
            print("M %d: no complete kr_refine frame; double precision on the snapshot resolved "
                  "%d of %d, RMSE %.3e cycle/element" % (width, same_count, args.trials,
                                                         rr.rmse(same_errors)))
            ok = False
            continue
        frame_ok, stats = rr.check([frames[index]], {0: got.get(index, [])}, "pair")
        ok = ok and frame_ok
        print("RESULT M %d: kr_refine resolved %d of %d, azimuth RMSE %.3e cycle/element "
              "(%.3f x double precision on the same snapshot, %.3f x on the double-precision "
              "snapshot); double precision on the same snapshot resolved %d, RMSE %.3e; "
              "source counts differing from it %d, worst azimuth difference %.1f LSB" % (
                  width, stats["hw"], stats["trials"], rr.rmse(stats["err_hw"]),
                  rr.rmse(stats["err_hw"]) / rr.rmse(stats["err_dp"]),
                  rr.rmse(stats["err_hw"]) / rr.rmse(dp_errors), same_count,
                  rr.rmse(same_errors), stats["count_diff"], stats["worst_lsb"]))
    print("total CPU %.1f s" % (time.process_time() + sim_cpu))
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
