#!/usr/bin/env python3
# ============================================================================
# run_music.py : kr_music against the double-precision MUSIC
# ============================================================================
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "refine"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))
import refine_double as rd  # noqa: E402
import simulate  # noqa: E402

AZ_TOL = 16


def scene(rng, log2_naz):
    m = rd.sizes(log2_naz)[0]
    sources = int(rng.integers(1, 4))
    centre = rng.uniform(-0.4, 0.4)
    freqs = centre + (np.arange(sources) - (sources - 1) / 2) * rng.uniform(0.02, 0.05)
    rows = int(rng.choice([1, 3]))
    n = np.arange(m)
    x = np.zeros((rows, m), dtype=complex)
    for f in freqs:
        amp = 20000 * np.exp(2j * np.pi * rng.uniform(size=(rows, 1)))
        x += amp * np.exp(2j * np.pi * f * n)[None, :]
    x += 2000 * (rng.standard_normal((rows, m)) + 1j * rng.standard_normal((rows, m)))
    x = np.round(x.real) + 1j * np.round(x.imag)
    az = int(round(centre * 65536 + rng.uniform(-300, 300))) & 0xFFFF
    return x, az


def make_cases(rng, count):
    cases = []
    for index in range(count):
        log2_naz = 5 if index % 3 and index % 4 != 1 else 4
        length = rd.sizes(log2_naz)[1]
        x, az = scene(rng, log2_naz)
        if index % 4 == 1:
            # Grid away from every target, so the spectrum may have no minimum
            az = (az + int(rng.integers(0x1000, 0x6000))) & 0xFFFF
        c = rd.covariance(x, log2_naz)
        values, vectors = np.linalg.eigh(rd.matrix16(c.astype(float)))
        perm = rng.permutation(16)
        values = values[perm]
        vectors = vectors[:, perm]
        value_words = [rd.to_jfloat(v) for v in values]
        vector_words = [[rd.to_jfloat(vectors[r, k]) for k in range(16)] for r in range(16)]
        step = int(rng.integers(0, 4))
        thresh = int(rng.choice([0x0680, 0x0500, 0x0900]))
        cfg = dict(log2_naz=log2_naz, step=step, thresh=thresh, bank=0 if length == 16 else 1,
                   az=az, el=int(rng.integers(-3000, 3000)), snr=int(rng.integers(0, 8000)),
                   rbin=int(rng.integers(2048)), dbin=int(rng.integers(64)),
                   index=int(rng.integers(1024)), log2_nd=6)
        cases.append((cfg, value_words, vector_words))
    return cases


def write_stimulus(path, cases, tables):
    with open(path, "w") as handle:
        handle.write("T %d\n" % (2 * 8192))
        for bank, table in enumerate(tables):
            for addr, value in enumerate(table.reshape(-1)):
                handle.write("%d %d %d\n" % (bank, addr, int(value) & 0x3FFFF))
        for cfg, value_words, vector_words in cases:
            handle.write("C %d %d %d %d %d %d %d %d %d %d %d\n" % (
                cfg["log2_naz"], cfg["step"], cfg["thresh"], cfg["bank"], cfg["az"],
                cfg["el"], cfg["snr"], cfg["rbin"], cfg["dbin"], cfg["index"], cfg["log2_nd"]))
            for j, word in enumerate(value_words):
                handle.write("%d 0 %d %d 0\n" % (word, j, j))
            for r in range(16):
                for k in range(16):
                    last = int(r == 15 and k == 15)
                    handle.write("%d 1 %d %d %d\n" % (vector_words[r][k], r, k, last))


def check(cases, tables, got_path):
    records = {}
    cycles = []
    for line in open(got_path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "X":
            records.pop(int(parts[1]), None)
        elif parts[0] == "R":
            records.setdefault(int(parts[1]), []).append([int(v) for v in parts[2:]])
        elif parts[0] == "D":
            cycles.append(int(parts[2]))
    errors = 0
    worst = 0
    fallbacks = 0
    for index, (cfg, value_words, vector_words) in enumerate(cases):
        length = rd.sizes(cfg["log2_naz"])[1]
        vectors = np.array([[rd.from_jfloat(w) for w in row] for row in vector_words])
        table = tables[cfg["bank"]]
        kmax, azimuths, _ = rd.music(value_words, vectors, table, cfg["az"], cfg["step"],
                                     cfg["thresh"], length)
        got = records.get(index, [])
        expect_count = max(1, len(azimuths))
        if len(got) != expect_count:
            errors += 1
            print("case %d: %d records, expected %d (kmax %d)" % (index, len(got),
                                                                 expect_count, kmax))
            continue
        dop = cfg["dbin"] if cfg["dbin"] < 32 else cfg["dbin"] - 64
        for src, rec in enumerate(got):
            rng_, dop_, az, el, snr, flags, det, srci, nsrc, ctx = rec
            dop_, az, el, snr = [((v & 0xFFFF) ^ 0x8000) - 0x8000 if i != 1 else v & 0xFFFF
                                 for i, v in enumerate((dop_, az, el, snr))]
            refined = bool(azimuths)
            fallbacks += not refined
            want = [cfg["rbin"], dop, cfg["el"], cfg["snr"], 5 if refined else 4,
                    cfg["index"] & 0x3FF, src, expect_count, 1]
            have = [rng_, dop_, el, snr, flags, det, srci, nsrc, ctx]
            if want != have:
                errors += 1
                print("case %d source %d: fields %s, expected %s" % (index, src, have, want))
            ref = azimuths[src] if refined else cfg["az"]
            diff = abs((az - ref + 32768) % 65536 - 32768)
            worst = max(worst, diff)
            if diff > AZ_TOL:
                errors += 1
                print("case %d source %d: azimuth %d, expected %.1f" % (index, src, az, ref))
    print("cases %d, fallback records %d, worst azimuth error %.1f LSB, cycles per result "
          "up to %d" % (len(cases), fallbacks, worst, max(cycles) if cycles else 0))
    return errors == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "refine", "music", args.name)
    os.makedirs(build, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    tables = [rd.steer_table(16), rd.steer_table(8)]
    cases = make_cases(rng, args.count)
    write_stimulus(os.path.join(build, "stimulus.txt"), cases, tables)
    output, failure = simulate.run(build, "tb_kr_music", "dv/music/tb_kr_music.f",
                                   ["+verilator+seed+%d" % args.seed]
                                   + ["+" + p for p in args.plus], done="DONE")
    sys.stdout.write(output)
    ok = failure is None and "FAIL" not in output
    if ok:
        ok = check(cases, tables, os.path.join(build, "got.txt"))
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
