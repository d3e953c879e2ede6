#!/usr/bin/env python3
# ============================================================================
# top_mant_precision.py : power-map precision at each cube mantissa width
# ============================================================================
"""Usage: python3 dv/top/top_mant_precision.py {model,rtl} [--sizes 128,512] [--widths 16,12,8]

Noise-floor rise and strongest non-target bin of the precision scenes
(-1 dBFS tone on 4 LSB rms noise, DC plus a -0.5 dBFS tone at the range
exponent edge) at M = 16, 12 and 8, against double precision.

model  runs the reference model. The range cube is packed at M and
       expanded before the Doppler pass, as kr_rfft and kr_dfft do. The
       power word is formed before the Doppler write-back rounding, so the
       range packing is the only place where M reaches the map. Each map is
       also checked against the model's own frame at that CUBE_MANT. The
       share of range blocks stored exactly (at most M bits) is printed.
rtl    runs the frames on the top-level testbench build with CUBE_MANT set,
       compares every region with the model and takes the figures from the
       dumped power map.
"""
import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import Case, bases, place  # noqa: E402

import numpy as np  # noqa: E402

import bench  # noqa: E402
import kr_scene  # noqa: E402
from kr_model import dfft, double, fixed, frame, rfft  # noqa: E402

# CUBE_MANT code of each mantissa width
MANT_CODE = {16: 0, 12: 1, 8: 2}
SCENES = ("tone_noise", "dc_edge")

# Scene sizes as the M = 16 precision tests run them: (log2 Nr, log2 Nd, T)
SIZES = {128: (7, 5, 12), 512: (9, 5, 4)}
SEED = 5


# ============================================================================
# Scenes
# ============================================================================

def scene_at(name, nr, width):
    """Precision scene of the given size, CUBE_MANT of width `width`."""
    log2_nr, log2_nd, num_tx = SIZES[nr]
    desc = {"pmap_en": 1}
    if width != 16:
        desc["cube_mant"] = MANT_CODE[width]
    return kr_scene.preset(name, seed=SEED, log2_nr=log2_nr, log2_nd=log2_nd, num_tx=num_tx,
                           desc=desc, tuning={"DC_SHIFT": 0})


# ============================================================================
# Model
# ============================================================================

def range_at(y, width):
    """Range cube of transform outputs ``y[k, x, r]`` stored at M = width
    and expanded: 16-bit mantissas ``[k, x, r]`` and exponents ``[k, x, p]``."""
    nchirp, nrx, nr = y.shape
    block = np.stack([np.real(y).astype(np.int64), np.imag(y).astype(np.int64)],
                     axis=-1).reshape(nchirp, nrx, nr // 2, 4)
    packed, exponent = fixed.block_pack(block, width, axis=-1)
    value, exponent16 = fixed.expand(packed, exponent[..., None], width)
    value = value.reshape(nchirp, nrx, nr, 2)
    return value[..., 0] + 1j * value[..., 1], exponent16[..., 0]


def exact_share(y, width):
    """Share of range blocks of at most `width` bits, which are stored exactly."""
    nchirp, nrx, nr = y.shape
    block = np.stack([np.real(y).astype(np.int64), np.imag(y).astype(np.int64)],
                     axis=-1).reshape(nchirp, nrx, nr // 2, 4)
    return float(np.mean(fixed.bits_needed(block).max(axis=-1) <= width))


def model_power(scene, base, width):
    """Power words of a scene whose range cube is stored at M = width.
    `base` is the scene's M = 16 frame result, whose transform output is
    reused."""
    desc = scene.desc
    nd = 1 << desc["log2_nd"]
    y = base.range_result.y
    mantissa, exponent = range_at(y, width)
    stored = rfft.RangeResult(mantissa=mantissa, exponent=exponent, y=y)
    cube, rexp = rfft.to_cube(stored, desc["num_tx"], nd)
    return dfft.doppler(cube, rexp, scene.rams["dwin"], desc).power


def run_model(sizes, widths):
    rows = []
    for nr in sizes:
        for name in SCENES:
            scene = scene_at(name, nr, 16)
            base = frame.run_scene(scene)

            # Construction check: at M = 16 the re-packed cube is the model's own
            mantissa, exponent = range_at(base.range_result.y, 16)
            if (not np.array_equal(mantissa, base.range_result.mantissa)
                    or not np.array_equal(exponent, base.range_result.exponent)):
                sys.exit("FAIL range packing at M = 16 differs from the model")
            for width in widths:
                start = time.process_time()
                power = model_power(scene, base, width)

                # The model's own frame at this CUBE_MANT gives the same map
                own = base if width == 16 else frame.run_scene(scene_at(name, nr, width))
                if not np.array_equal(power, own.doppler.power):
                    sys.exit("FAIL power at M = %d differs from the model's frame" % width)
                rise, strongest, peak, cells = double.precision_figures(scene, power)
                rows.append((name, nr, width, rise, strongest, peak, cells,
                             exact_share(base.range_result.y, width),
                             time.process_time() - start))
    return rows


# ============================================================================
# RTL
# ============================================================================

def rtl_cases(test, sizes, widths):
    """Top-level cases of every scene, size and width, each checking every
    region against the model and dumping the power map."""
    out = []
    for nr in sizes:
        for name in SCENES:
            for width in widths:
                case = Case(test, "%s_%d_m%d" % (name, nr, width))
                scene = place(scene_at(name, nr, width), 0)
                tt.setup(case, [scene], 1)
                result = case.expect(scene)
                case.stream(scene.beats)
                tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
                case.add("DUMP %x %d pmap_design.txt" % (bases(scene)["pmap"],
                                                         scene.nr * scene.nd))
                case.compare_all()
                case.finish()

                def figures(output, case=case, scene=scene, name=name, nr=nr, width=width):
                    words = bench.dumped_words(os.path.join(case.dir, "pmap_design.txt"))
                    if len(words) != scene.nr * scene.nd:
                        return ["no power map dumped"]
                    power = np.array(words, dtype=np.int64).reshape(scene.nr, scene.nd)
                    rise, strongest, peak, cells = double.precision_figures(scene, power)
                    print("RESULT %s Nr %d M %d: noise floor %+.4f dB, strongest non-target "
                          "bin %+.4f dB, strongest floor bin %+.4f dB, %d noise cells"
                          % (name, nr, width, rise, strongest, peak, cells))
                    return []
                out.append((case, figures))
    return out


# ============================================================================
# Report
# ============================================================================

def print_rows(rows):
    print("%-11s %-5s %-3s %-11s %-14s %-14s %-7s %-9s %s" % (
        "scene", "Nr", "M", "floor dB", "strongest dB", "floor peak dB", "cells",
        "exact %", "CPU s"))
    for name, nr, width, rise, strongest, peak, cells, share, cpu in rows:
        print("%-11s %-5d %-3d %+-11.4f %+-14.4f %+-14.4f %-7d %-9.1f %.1f" % (
            name, nr, width, rise, strongest, peak, cells, 100 * share, cpu))


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("source", choices=("model", "rtl"))
    parser.add_argument("--sizes", default="128,512", help="range sizes, from 128 and 512")
    parser.add_argument("--widths", default="16,12,8", help="mantissa widths, from 16, 12 and 8")
    args = parser.parse_args()
    sizes = [int(text) for text in args.sizes.split(",")]
    widths = [int(text) for text in args.widths.split(",")]
    start = time.process_time()
    if args.source == "model":
        print_rows(run_model(sizes, widths))
        print("model CPU time %.1f s" % (time.process_time() - start))
        print("PASS top_mant_precision model")
        return 0
    name = "top_mant_precision"
    fails = bench.run_cases(name, rtl_cases(name, sizes, widths))
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
