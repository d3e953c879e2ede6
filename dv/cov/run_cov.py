#!/usr/bin/env python3
# ============================================================================
# run_cov.py : kr_cov against the double-precision covariance
# ============================================================================
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "refine"))
import refine_double as rd  # noqa: E402


def make_requests(rng, count):
    """Random scenes of one to three tones plus noise, random sizes."""
    requests = []
    for index in range(count):
        log2_naz = [5, 5, 4, 3, 6][index % 5]
        dop = int(rng.integers(2))
        m = rd.sizes(log2_naz)[0]
        rows = 3 if dop else 1
        n = np.arange(m)
        x = np.zeros((rows, m), dtype=complex)
        scale = 2.0 ** rng.uniform(8, 16.5)
        for _ in range(int(rng.integers(1, 4))):
            f = rng.uniform(-0.5, 0.5)
            amp = scale * rng.uniform(0.2, 1.0) * np.exp(2j * np.pi * rng.uniform(size=(rows, 1)))
            x += amp * np.exp(2j * np.pi * f * n)[None, :] / 3
        x += scale * 0.05 * (rng.standard_normal((rows, m)) + 1j * rng.standard_normal((rows, m)))
        xi = np.clip(np.round(x.real), -(1 << 17), (1 << 17) - 1) + \
            1j * np.clip(np.round(x.imag), -(1 << 17), (1 << 17) - 1)
        if index == 3:
            xi[:] = -(1 << 17) - 1j * (1 << 17)
            xi[:, 1::2] = (1 << 17) - 1 + 1j * ((1 << 17) - 1)
        requests.append((log2_naz, dop, xi))
    return requests


def check(requests, got_path):
    events = [line.split() for line in open(got_path) if line.strip()]
    pending = []
    beats = []
    checked = 0
    errors = 0
    worst = 0.0
    worst_eig = 0.0
    tag = 0
    for event in events:
        if event[0] == "S":
            pending.append(int(event[1]))
        elif event[0] == "F":
            pending = []
            beats = []
            tag = 0
        else:
            beats.append([int(v) for v in event[1:]])
            if len(beats) < 256:
                continue
            index = pending.pop(0)
            log2_naz, _, x = requests[index]
            c = rd.covariance(x, log2_naz)
            full = rd.matrix16(c.astype(float))
            got = np.zeros((16, 16))
            for k, (row, col, last, btag, value) in enumerate(beats):
                if (row, col, last, btag) != (k // 16, k % 16, int(k == 255), tag):
                    errors += 1
                got[row, col] = rd.from_jfloat(value)
            diff = np.abs(got - full)
            limit = np.abs(full) * 2.0 ** -22
            if np.any(diff > limit):
                errors += 1
                print("request %d: element error %g" % (index, np.max(diff - limit)))
            worst = max(worst, float(np.max(diff / np.maximum(np.abs(full), 1.0))))
            length = c.shape[0]
            eig_c = np.linalg.eigvalsh(got[:length, :length])
            eig_fb = 0.5 * np.linalg.eigvalsh(rd.fb_covariance(x, log2_naz))
            # The one-bit rounding of z moves each eigenvalue by at most this much
            snaps = x.shape[0] * rd.sizes(log2_naz)[2]
            top = max(np.max(np.abs(eig_fb)), 1.0)
            bound = 2.0 ** -14 * top + np.sqrt(2 * length * snaps * top) + length * snaps / 2
            eig_err = np.max(np.abs(eig_c - eig_fb)) / bound
            worst_eig = max(worst_eig, eig_err)
            if eig_err > 1.0:
                errors += 1
                print("request %d: eigenvalue error %g" % (index, eig_err))
            beats = []
            tag += 1
            checked += 1
    print("matrices checked %d, worst element error %.3g, worst eigenvalue error %.3g of its bound"
          % (checked, worst, worst_eig))
    return errors == 0 and checked > 0 and not beats and not pending


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--plus", action="append", default=[])
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "refine", "cov", args.name)
    os.makedirs(build, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    requests = make_requests(rng, args.count)
    with open(os.path.join(build, "requests.txt"), "w") as handle:
        for log2_naz, dop, x in requests:
            handle.write("R %d %d %d\n" % (log2_naz, dop, x.size))
            for v in x.reshape(-1):
                handle.write("%d %d\n" % (int(v.real), int(v.imag)))
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), build, "tb_kr_cov",
                           "dv/cov/tb_kr_cov.f", "+verilator+seed+%d" % args.seed]
                          + ["+" + p for p in args.plus],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout)
    ok = (proc.returncode == 0 and "DONE" in proc.stdout and "%Error" not in proc.stdout
          and "FAIL" not in proc.stdout)
    if ok:
        ok = check(requests, os.path.join(build, "got.txt"))
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
