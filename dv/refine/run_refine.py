#!/usr/bin/env python3
# ============================================================================
# run_refine.py : kr_refine with the solver against the double-precision path
# ============================================================================
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "refine"))
import refine_double as rd  # noqa: E402
import avg_scene  # noqa: E402

THRESH = 0x0680
AMP = 2.0 ** 14
SEP = 1.0 / 32
AZ_TOL = 64
LOG2_ND = 6


# ============================================================================
# Scenes
# ============================================================================

def pair_snapshot(rng, rows, phase=None, m=32, sep=SEP):
    """Two equal-power targets sep apart, 20 dB per-channel SNR."""
    centre = rng.uniform(-0.3, 0.3)
    freqs = np.array([centre - sep / 2, centre + sep / 2])
    n = np.arange(m)
    x = np.zeros((rows, m), dtype=complex)
    common = rng.uniform(0, 2 * np.pi)
    for d in range(rows):
        if phase is None:
            gains = np.exp(2j * np.pi * rng.uniform(size=2))
        else:
            gains = np.exp(1j * (common + 0.7 * d)) * np.array([1.0, np.exp(1j * phase)])
        x[d] = (AMP * gains[:, None] * np.exp(2j * np.pi * freqs[:, None] * n)).sum(0)
    sigma = AMP / 10 / np.sqrt(2)
    x += sigma * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))
    x = np.round(x.real) + 1j * np.round(x.imag)
    # FFT peak of the row on a 128-point grid, as the angle FFT would find it
    spectrum = np.abs(np.fft.fft(x[0], 128)) ** 2
    k0 = int(np.argmax(spectrum))
    az = ((k0 if k0 < 64 else k0 - 128) * 512) & 0xFFFF
    return x, az, freqs


def request(rng, x, az, index):
    return dict(az=az, el=int(rng.integers(-2000, 2000)), snr=int(rng.integers(500, 5000)),
                rbin=int(rng.integers(2048)), dbin=int(rng.integers(64)), index=index, x=x)


def fft_items(rng, count, base):
    items = []
    for k in range(count):
        items.append([int(rng.integers(2048)), int(rng.integers(-32, 32)),
                      int(rng.integers(-30000, 30000)), int(rng.integers(-3000, 3000)),
                      int(rng.integers(0, 5000)), 0, base + k, 0, 1])
    return items


def make_frames(case, rng, trials):
    """Returns frames of (config, requests, fft items, truths).

    A frame with DOP_AVG_EN set (second config field) sends requests of
    three Doppler rows, one row otherwise.
    """
    frames = []
    if case == "pair":
        reqs, truths = [], []
        for t in range(trials):
            x, az, freqs = pair_snapshot(rng, 1)
            reqs.append(request(rng, x, az, t))
            truths.append(freqs)
        frames.append(((5, 0, THRESH, 1), reqs, fft_items(rng, 4, 900), truths))
    elif case == "coh":
        reqs, truths = [], []
        for t, phase in enumerate([0.0, np.pi / 2, 0.0, np.pi / 2]):
            x, az, freqs = pair_snapshot(rng, 3, phase)
            reqs.append(request(rng, x, az, t))
            truths.append(freqs)
        frames.append(((5, 1, THRESH, 1), reqs, fft_items(rng, 2, 900), truths))
    elif case == "small":
        reqs, truths = [], []
        for t in range(6):
            x, az, freqs = pair_snapshot(rng, 3, m=16, sep=2 * SEP)
            reqs.append(request(rng, x, az, t))
            truths.append(freqs)
        frames.append(((4, 1, THRESH, 1), reqs, fft_items(rng, 2, 900), truths))
    elif case in ("eof", "abort"):
        for f in range(2):
            reqs, truths = [], []
            for t in range(3):
                x, az, freqs = pair_snapshot(rng, 3 if f == 0 else 1)
                reqs.append(request(rng, x, az, t))
                truths.append(freqs)
            frames.append(((5, 1 - f, THRESH, 1), reqs, fft_items(rng, 12, 900), truths))
    elif case == "avg":
        # The same trials without and with Doppler averaging
        plain, averaged, truths = [], [], []
        for t in range(trials):
            rows, freqs = avg_scene.pair_requests(rng, SEP)
            plain.append(request(rng, rows[0][0], rows[0][1], t))
            averaged.append(dict(plain[-1], x=rows[1][0], az=rows[1][1]))
            truths.append(freqs)
        for avg, reqs in ((0, plain), (1, averaged)):
            frames.append(((avg_scene.LOG2_NAZ, avg, THRESH, 1), reqs, fft_items(rng, 2, 900),
                           truths))
    return frames


def write_frames(path, frames):
    with open(path, "w") as handle:
        for cfg, reqs, items, _ in frames:
            handle.write("F %d %d %d %d %d %d\n" % (cfg + (len(reqs), len(items))))
            for r in reqs:
                x = r["x"]
                handle.write("Q %d %d %d %d %d %d %d\n" % (
                    r["az"] - 65536 if r["az"] >= 32768 else r["az"], r["el"], r["snr"],
                    r["rbin"], r["dbin"], r["index"], x.size))
                for v in x.reshape(-1):
                    handle.write("%d %d\n" % (int(v.real), int(v.imag)))
            for item in items:
                handle.write("P %s\n" % " ".join(str(v) for v in item))


# ============================================================================
# Checks
# ============================================================================

def signed16(value):
    return ((value & 0xFFFF) ^ 0x8000) - 0x8000


def parse(path):
    """Output items of the last attempt of each frame, and record cycles."""
    frames = {}
    current = None
    for line in open(path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "S":
            current = int(parts[1])
            frames[current] = []
        elif parts[0] == "A":
            frames[current] = []
        elif parts[0] == "O":
            values = [int(v) for v in parts[1:]]
            # Record fields are logged raw, so they are masked to their widths here
            values[2:7] = [v & 0xFFFF for v in values[2:7]]
            values[7:] = [values[7] & 0xFF, values[8] & 0x3FF, values[9] & 3, values[10] & 0xF,
                          values[11] & 3]
            frames[current].append(values)
    return frames


def resolved(azimuths, freqs):
    if len(azimuths) != 2:
        return None
    est = sorted(signed16(int(round(a))) / 65536.0 for a in azimuths)
    sep = freqs[1] - freqs[0]
    if all(abs(e - f) < sep / 2 for e, f in zip(est, freqs)):
        return [e - f for e, f in zip(est, freqs)]
    return None


def check(frames, got, case):
    ok = True
    stats = dict(trials=0, hw=0, dp=0, err_hw=[], err_dp=[], intervals=[], compared=0,
                 count_diff=0, worst_lsb=0.0, by_avg={})
    table = {16: rd.steer_table(16), 8: rd.steer_table(8)}
    for f, (cfg, reqs, items, truths) in enumerate(frames):
        out = got.get(f, [])
        if not out or out[-1][1] != 1 or sum(o[1] for o in out) != 1:
            print("frame %d: eof missing or not last" % f)
            ok = False
            continue
        records = [o for o in out if o[1] == 0]
        fft = [o[2:] for o in records if not (o[7] & 4)]
        want_fft = [[it[0], it[1] & 0xFFFF, it[2] & 0xFFFF, it[3] & 0xFFFF, it[4] & 0xFFFF,
                     it[5], it[6], it[7], it[8], 1] for it in items]
        if fft != want_fft:
            print("frame %d: FFT records differ" % f)
            ok = False
        refined = {}
        last_cycle = {}
        for o in records:
            if o[7] & 4:
                refined.setdefault(o[8], []).append(o)
                last_cycle[o[8]] = o[0]
        for q, r in enumerate(reqs):
            recs = refined.get(r["index"], [])
            c = rd.covariance(r["x"], cfg[0])
            length = c.shape[0]
            kmax, az_dp, _ = rd.music_float(c, table[length], r["az"], cfg[3], cfg[2], length)
            nsrc = len(recs)
            dop = r["dbin"] if r["dbin"] < 32 else r["dbin"] - 64
            for s, o in enumerate(recs):
                fields = [o[2], signed16(o[3]), signed16(o[5]), signed16(o[6]), o[9], o[10], o[11]]
                if fields != [r["rbin"], dop, r["el"], r["snr"], s, nsrc, 1]:
                    print("frame %d request %d: record fields %s" % (f, q, fields))
                    ok = False
            az_hw = [o[4] for o in recs if o[7] & 1]
            stats["compared"] += 1
            if len(az_hw) != len(az_dp):
                stats["count_diff"] += 1
            else:
                for a, b in zip(sorted(signed16(v) for v in az_hw), sorted(az_dp)):
                    stats["worst_lsb"] = max(stats["worst_lsb"], abs(a - b))
            e_hw = resolved(az_hw, truths[q])
            e_dp = resolved(az_dp, truths[q])
            part = stats["by_avg"].setdefault(cfg[1], dict(trials=0, hw=0, dp=0, err_hw=[],
                                                           err_dp=[]))
            for group in (stats, part):
                group["trials"] += 1
                group["hw"] += e_hw is not None
                group["dp"] += e_dp is not None
                if e_hw is not None and e_dp is not None:
                    group["err_hw"] += e_hw
                    group["err_dp"] += e_dp
        cycles = [last_cycle[k] for k in sorted(last_cycle)]
        stats["intervals"] += list(np.diff(cycles))
    return ok, stats


def rmse(errors):
    return float(np.sqrt(np.mean(np.square(errors)))) if errors else float("nan")


def report_avg(stats):
    """Resolution and RMSE with and without DOP_AVG_EN. Each rate must meet
    the 90 % target and each RMSE must be within 10 % of double precision."""
    ok = True
    for avg in (0, 1):
        part = stats["by_avg"].get(avg)
        if not part:
            print("DOP_AVG_EN %d: no trials" % avg)
            ok = False
            continue
        ratio = rmse(part["err_hw"]) / rmse(part["err_dp"])
        print("DOP_AVG_EN %d: resolved %d of %d (%.1f %%), double precision %d, azimuth RMSE "
              "%.3e cycle/element, double precision %.3e, ratio %.3f"
              % (avg, part["hw"], part["trials"], 100.0 * part["hw"] / part["trials"], part["dp"],
                 rmse(part["err_hw"]), rmse(part["err_dp"]), ratio))
        if part["hw"] < 0.9 * part["trials"] or not ratio <= 1.1:
            ok = False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="pair",
                        choices=("pair", "coh", "small", "eof", "abort", "avg"))
    parser.add_argument("--name", default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=20)
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    name = args.name or args.case
    build = os.path.join(ROOT, "build", "refine", "refine", name)
    os.makedirs(build, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    frames = make_frames(args.case, rng, args.trials)
    write_frames(os.path.join(build, "frames.txt"), frames)
    for length in (16, 8):
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "music", "gen_steer.py"),
                        "--length", str(length), "--out",
                        os.path.join(build, "steer%d.hex" % length)], check=True)
    ucode = os.path.join(build, "jacobi.hex")
    subprocess.run([sys.executable, os.path.join(ROOT, "rtl", "jac", "ucode", "jasm.py"),
                    os.path.join(ROOT, "rtl", "jac", "ucode", "jacobi.jas"), ucode], check=True)
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_refine",
                           "dv/refine/tb_kr_refine.f", "+verilator+seed+%d" % args.seed,
                           "+ucode=" + ucode,
                           "+max_cycles=%d" % (200000 + 120000 * sum(len(f[1]) for f in frames))]
                          + ["+" + p for p in args.plus],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout[-3000:])
    ok = (proc.returncode == 0 and "DONE" in proc.stdout and "%Error" not in proc.stdout
          and "FAIL" not in proc.stdout)
    if not ok:
        print("FAIL simulation")
        return 1
    ok, stats = check(frames, parse(os.path.join(build, "got.txt")), args.case)
    trials = stats["trials"]
    print("resolved %d of %d (double precision %d of %d)" % (stats["hw"], trials,
                                                           stats["dp"], trials))
    if stats["err_hw"]:
        rmse_hw = float(np.sqrt(np.mean(np.square(stats["err_hw"]))))
        rmse_dp = float(np.sqrt(np.mean(np.square(stats["err_dp"]))))
        print("azimuth RMSE %.3e cycle/element, double precision %.3e, ratio %.3f"
              % (rmse_hw, rmse_dp, rmse_hw / rmse_dp))
        if rmse_hw > 1.1 * rmse_dp:
            ok = False
    print("source counts differing from double precision: %d of %d, worst azimuth "
          "difference %.1f LSB" % (stats["count_diff"], stats["compared"], stats["worst_lsb"]))
    if stats["worst_lsb"] > AZ_TOL:
        ok = False
    if stats["intervals"]:
        print("interval per refined detection: median %d, max %d cycles"
              % (int(np.median(stats["intervals"])), int(np.max(stats["intervals"]))))
    # The L = 8 case checks agreement with double precision, not resolution
    if args.case == "avg":
        ok = report_avg(stats) and ok
    elif args.case == "small":
        if stats["count_diff"] != 0:
            ok = False
    elif stats["hw"] < (0.9 if args.case == "pair" else 1.0) * trials:
        ok = False
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
