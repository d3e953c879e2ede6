#!/usr/bin/env python3
# ============================================================================
# run_jac_iters.py : eigen-solver at every legal iteration count
# ============================================================================
"""Solves a few matrices at each iteration count N from 4 to 27 back to back
and checks each result against numpy.linalg.eigh with bounds that follow
from N."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import jfloat  # noqa: E402
import run_jac  # noqa: E402

SIZE = run_jac.SIZE
ITER_MIN = 4
ITER_MAX = 27
ROUNDING = 2.0 ** -14


# ============================================================================
# Bounds
# ============================================================================

def bounds(iterations):
    """Relative bounds on the eigenvalues, the reconstruction and the
    orthogonality of the eigenvectors after N iterations.

    VEC leaves an angle residual below atan(2^-(N-1)), so theta is off by at
    most 2^-(N-1) and a rotation leaves an off-diagonal pair of at most
    |A| sin(2 delta) <= |A| 2^-(N-2). Once the sweeps settle, every one of the
    240 off-diagonal elements is below that, so the off-diagonal part has a
    Frobenius norm below 16 |A| 2^-(N-2) = |A| 2^(6-N). That bounds both the
    eigenvalue error (Weyl) and the reconstruction error. Rotations are
    orthogonal whatever their angle, so the eigenvectors lose orthogonality
    only through the SCALE correction (relative error below 2^-N per column)
    and rounding, giving 2^(2-N). The eigenvalues also keep the 2^-16 target
    of the default count, and the other two bounds a rounding allowance of
    2^-14 for 90 steps on a 22-bit mantissa."""
    eigenvalue = 2.0 ** (6 - iterations) + 2.0 ** -16
    reconstruction = 2.0 ** (6 - iterations) + ROUNDING
    orthogonality = 2.0 ** (2 - iterations) + ROUNDING
    return eigenvalue, reconstruction, orthogonality


# ============================================================================
# Results
# ============================================================================

def read_results(path):
    results = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] == "RESET":
                continue
            _, tag, is_vec, row, col, value, _ = [int(f, 16) if i == 5 else int(f)
                                                  for i, f in enumerate(fields)]
            entry = results.setdefault(tag, {"values": np.zeros(SIZE),
                                             "vectors": np.zeros((SIZE, SIZE)),
                                             "beats": 0})
            if is_vec:
                entry["vectors"][row, col] = jfloat.decode(value)
            else:
                entry["values"][row] = jfloat.decode(value)
            entry["beats"] += 1
    return results


def check(results, matrices, iters):
    failures = 0
    worst = {}
    for tag, ((matrix, _), iterations) in enumerate(zip(matrices, iters)):
        entry = results.get(tag)
        if entry is None or entry["beats"] != SIZE + SIZE * SIZE:
            print("matrix %d (N %d): result missing or incomplete" % (tag, iterations))
            failures += 1
            continue
        order = np.argsort(entry["values"])
        values = entry["values"][order]
        vectors = entry["vectors"][:, order]
        ref_values = np.linalg.eigh(matrix)[0]
        largest = np.max(np.abs(ref_values))
        norm = np.linalg.norm(matrix, 2)

        eig_error = float(np.max(np.abs(values - ref_values)) / largest)
        rebuilt = (vectors * values) @ vectors.T
        rebuild_error = float(np.linalg.norm(rebuilt - matrix, 2) / norm)
        orth_error = float(np.linalg.norm(vectors.T @ vectors - np.eye(SIZE), 2))
        errors = (eig_error, rebuild_error, orth_error)
        limits = bounds(iterations)

        previous = worst.get(iterations, (0.0, 0.0, 0.0))
        worst[iterations] = tuple(max(a, b) for a, b in zip(previous, errors))
        finite = np.all(np.isfinite(values)) and np.all(np.isfinite(vectors))
        if not finite or any(e > limit for e, limit in zip(errors, limits)):
            print("matrix %d (N %d): eigenvalue %.3g (limit %.3g), reconstruction %.3g "
                  "(limit %.3g), orthogonality %.3g (limit %.3g)"
                  % (tag, iterations, errors[0], limits[0], errors[1], limits[1],
                     errors[2], limits[2]))
            failures += 1

    print(" N  eigenvalue     reconstruction  orthogonality")
    for iterations in sorted(worst):
        print("%2d  %-13s  %-14s  %s" % (iterations,
                                         *("2^%.1f" % np.log2(max(e, 1e-30))
                                           for e in worst[iterations])))
    return failures


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--per-count", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweeps", type=int, default=6)
    parser.add_argument("--name", default="iters")
    parser.add_argument("--out-root", default=os.path.join(ROOT, "build", "jac"))
    args = parser.parse_args()

    build = os.path.join(os.path.abspath(args.out_root), args.name)
    os.makedirs(build, exist_ok=True)
    ucode = os.path.join(build, "jacobi.hex")
    subprocess.run([sys.executable, os.path.join(ROOT, "rtl/jac/ucode/jasm.py"),
                    os.path.join(ROOT, "rtl/jac/ucode/jacobi.jas"), ucode], check=True)

    # Matrices in order of N, so consecutive matrices change the count
    rng = np.random.default_rng(args.seed)
    matrices, iters = [], []
    with open(os.path.join(build, "mats.hex"), "w") as mats, \
            open(os.path.join(build, "iters.hex"), "w") as counts:
        for iterations in range(ITER_MIN, ITER_MAX + 1):
            for _ in range(args.per_count):
                matrix, sources = run_jac.random_matrix(rng)
                words = [jfloat.encode(value) for value in matrix.flatten()]
                quantized = np.array([jfloat.decode(w) for w in words]).reshape(SIZE, SIZE)
                matrices.append((quantized, sources))
                iters.append(iterations)
                for word in words:
                    mats.write("%08x\n" % word)
                counts.write("%02x\n" % iterations)

    out = os.path.join(build, "out.txt")
    command = [os.path.join(ROOT, "dv/sim.sh"), build, "tb_jac", "dv/jac/tb_jac.f",
               "+ucode=" + ucode, "+mats=" + os.path.join(build, "mats.hex"),
               "+iters=" + os.path.join(build, "iters.hex"), "+out=" + out,
               "+count=%d" % len(matrices), "+sweeps=%d" % args.sweeps]
    proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    print(proc.stdout.strip()[-2000:])
    if proc.returncode != 0 or "TB DONE" not in proc.stdout:
        print("FAIL simulation did not complete")
        return 1

    failures = check(read_results(out), matrices, iters)
    if failures:
        print("FAIL %d of %d matrices" % (failures, len(matrices)))
        return 1
    print("PASS jac iteration counts %d to %d, %d matrices"
          % (ITER_MIN, ITER_MAX, len(matrices)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
