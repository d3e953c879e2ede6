#!/usr/bin/env python3
# ============================================================================
# run_jac.py : eigen-solver accuracy and throughput test
# ============================================================================
"""Eigen-solver accuracy against numpy.linalg.eigh, and cycles per matrix."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import jfloat  # noqa: E402

SIZE = 16
EIG_TOL = 2.0 ** -16
ANGLE_TOL = 1e-3
BUDGET = 60000
SPREAD_DB = 40.0
UCODE_DEPTH = 512
WAIT_ONE = 1 << 18


# ============================================================================
# Test matrices
# ============================================================================

def random_matrix(rng):
    """Symmetric matrix with K sources over a nearly flat noise floor."""
    sources = int(rng.integers(1, 4))
    noise = 1.0 + 0.01 * rng.random(SIZE - sources)
    levels = rng.uniform(10.0, SPREAD_DB, sources)
    if sources > 1 and rng.random() < 0.3:
        levels[1] = levels[0]
    signal = 10.0 ** (levels / 10.0)
    if sources > 1:
        signal[1] *= 1.0 + 1e-4 * rng.random()
    values = np.concatenate([signal, noise])
    basis, _ = np.linalg.qr(rng.standard_normal((SIZE, SIZE)))
    scale = 2.0 ** rng.uniform(-20, 20)
    matrix = scale * (basis * values) @ basis.T
    return (matrix + matrix.T) / 2, sources


def principal_angle(basis_a, basis_b):
    qa, _ = np.linalg.qr(basis_a)
    qb, _ = np.linalg.qr(basis_b)
    residual = qa - qb @ (qb.T @ qa)
    return float(np.arcsin(min(1.0, np.linalg.norm(residual, 2))))


# ============================================================================
# Simulation
# ============================================================================

def run(args):
    build = os.path.join(os.path.abspath(args.out_root), args.name)
    os.makedirs(build, exist_ok=True)
    ucode = os.path.join(build, "jacobi.hex")
    if args.no_end:
        # A whole bank of one-cycle WAIT words and no END
        with open(ucode, "w") as handle:
            handle.write("%08x\n" % WAIT_ONE * UCODE_DEPTH)
    else:
        subprocess.run([sys.executable, os.path.join(ROOT, "rtl/jac/ucode/jasm.py"),
                        os.path.join(ROOT, "rtl/jac/ucode/jacobi.jas"), ucode], check=True)

    rng = np.random.default_rng(args.seed)
    matrices = []
    with open(os.path.join(build, "mats.hex"), "w") as handle:
        for _ in range(args.count):
            matrix, sources = random_matrix(rng)
            words = [jfloat.encode(value) for value in matrix.flatten()]
            matrices.append((np.array([jfloat.decode(w) for w in words]).reshape(SIZE, SIZE),
                             sources))
            for word in words:
                handle.write("%08x\n" % word)

    out = os.path.join(build, "out.txt")
    command = [os.path.join(ROOT, "dv/sim.sh"), build, "tb_jac", "dv/jac/tb_jac.f",
               "+ucode=" + ucode, "+mats=" + os.path.join(build, "mats.hex"),
               "+out=" + out, "+count=%d" % args.count, "+iter=%d" % args.iter,
               "+sweeps=%d" % args.sweeps, "+reset_at=%d" % args.reset_at]
    proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    print(proc.stdout.strip()[-3000:])
    if proc.returncode != 0 or "TB DONE" not in proc.stdout:
        print("FAIL simulation did not complete")
        return 1
    return check(out, matrices, args)


def check(out, matrices, args):
    results = {}
    last_cycle = {}
    reset_cycle = -1
    with open(out) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "RESET":
                results.clear()
                last_cycle.clear()
                reset_cycle = int(fields[1])
                continue
            cycle, tag, is_vec, row, col, value, last = [int(f, 16) if i == 5 else int(f)
                                                       for i, f in enumerate(fields)]
            # A beat taken in the cycle that asserts reset may be logged after the marker
            if cycle <= reset_cycle:
                continue
            entry = results.setdefault(tag, {"values": np.zeros(SIZE),
                                             "vectors": np.zeros((SIZE, SIZE)),
                                             "beats": 0})
            if is_vec:
                entry["vectors"][row, col] = jfloat.decode(value)
            else:
                entry["values"][row] = jfloat.decode(value)
            entry["beats"] += 1
            if last:
                last_cycle[tag] = cycle

    if args.no_end:
        return check_bounded(results, last_cycle, len(matrices))

    failures = 0
    worst_eig = 0.0
    worst_angle = 0.0
    for tag, (matrix, sources) in enumerate(matrices):
        entry = results.get(tag)
        if entry is None or entry["beats"] != SIZE + SIZE * SIZE:
            print("matrix %d: result missing or incomplete" % tag)
            failures += 1
            continue
        ref_values, ref_vectors = np.linalg.eigh(matrix)
        order = np.argsort(entry["values"])
        values = entry["values"][order]
        vectors = entry["vectors"][:, order]
        largest = np.max(np.abs(ref_values))
        eig_error = float(np.max(np.abs(values - ref_values)) / largest)
        angle = principal_angle(vectors[:, :SIZE - sources], ref_vectors[:, :SIZE - sources])
        worst_eig = max(worst_eig, eig_error)
        worst_angle = max(worst_angle, angle)
        if eig_error > EIG_TOL or angle > ANGLE_TOL or not np.all(np.isfinite(values)):
            print("matrix %d: K %d eigenvalue error %.3g (2^%.1f), angle %.3g rad"
                  % (tag, sources, eig_error, np.log2(max(eig_error, 1e-30)), angle))
            failures += 1

    print("matrices %d, worst eigenvalue error %.3g (2^%.1f of the largest), "
          "worst noise-subspace angle %.3g rad"
          % (len(matrices), worst_eig, np.log2(max(worst_eig, 1e-30)), worst_angle))

    intervals = [last_cycle[tag + 1] - last_cycle[tag] for tag in range(len(matrices) - 1)
                 if tag in last_cycle and tag + 1 in last_cycle]
    if intervals:
        interval = max(intervals)
        print("cycles per matrix %d (budget %d), N = %d, %d sweeps"
              % (interval, BUDGET, args.iter, args.sweeps))
        if interval >= BUDGET:
            print("interval over budget")
            failures += 1
    if failures:
        print("FAIL %d of %d matrices" % (failures, len(matrices)))
        return 1
    print("PASS jac accuracy %d matrices" % len(matrices))
    return 0


def check_bounded(results, last_cycle, count):
    """Every matrix returns its whole result within the interval budget."""
    complete = [tag for tag in range(count)
                if tag in results and results[tag]["beats"] == SIZE + SIZE * SIZE]
    intervals = [last_cycle[tag + 1] - last_cycle[tag] for tag in range(count - 1)
                 if tag in last_cycle and tag + 1 in last_cycle]
    print("program without END: %d of %d results complete, cycles per matrix %s"
          % (len(complete), count, max(intervals) if intervals else "-"))
    if len(complete) != count or not intervals or max(intervals) >= BUDGET:
        print("FAIL a solve did not end in bounded time")
        return 1
    print("PASS jac program without END, %d matrices" % count)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iter", type=int, default=22)
    parser.add_argument("--sweeps", type=int, default=6)
    parser.add_argument("--reset-at", type=int, default=0)
    parser.add_argument("--name", default="accuracy")
    parser.add_argument("--no-end", action="store_true",
                        help="load a program without END and check only that every solve ends")
    parser.add_argument("--out-root", default=os.path.join(ROOT, "build", "jac"),
                        help="folder that receives the folder of each test")
    return run(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
