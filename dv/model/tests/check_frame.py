# ============================================================================
# check_frame.py : frame model against scene truth and input faults
# ============================================================================
import dataclasses
import sys

import numpy as np

import kr_scene
from kr_model import double, frame, layout

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


def nearest(records, target, nr, nd):
    best = None
    for rec in records:
        dr = abs(rec["range"] - target.range)
        dd = abs(((rec["doppler"] - target.doppler) + nd / 2) % nd - nd / 2)
        if dr <= 1 and dd <= 1 and (best is None or dr + dd < best[0]):
            best = (dr + dd, rec)
    return None if best is None else best[1]


# Targets are found where the scene put them
for seed in (1, 2, 3):
    scene = kr_scene.preset("targets", seed=seed, tuning={"DC_SHIFT": 0})
    result = frame.run_scene(scene)
    naz = 1 << scene.desc["log2_naz"]
    d = scene.desc
    span_r = d["guard_r"] + d["train_r"] + 2
    span_d = d["guard_d"] + d["train_d"] + 2
    for target in scene.targets:
        # A stronger target inside the CFAR windows can mask this one
        masked = any(
            other.level > target.level and abs(other.range - target.range) <= span_r
            and abs(((other.doppler - target.doppler) + scene.nd / 2) % scene.nd
                    - scene.nd / 2) <= span_d
            for other in scene.targets if other is not target)
        if masked:
            continue
        rec = nearest(result.records, target, scene.nr, scene.nd)
        expect(rec is not None, "seed %d target at %.1f, %.1f not found"
               % (seed, target.range, target.doppler))
        if rec is None:
            continue
        error = abs(((rec["azimuth"] / 65536 - target.azimuth) + 0.5) % 1 - 0.5)
        expect(error <= 0.3 / naz, "seed %d azimuth %.4f for %.4f"
               % (seed, rec["azimuth"] / 65536, target.azimuth))
    status = result.status
    expect(status["status"] == 0 and status["detections"] == len(result.records),
           "seed %d status" % seed)

# Corner-case scenes run and find their targets
for name in ("tone_noise", "dc_edge", "coherent_pair"):
    scene = kr_scene.preset(name, tuning={"DC_SHIFT": 0})
    result = frame.run_scene(scene)
    expect(nearest(result.records, scene.targets[0], scene.nr, scene.nd) is not None,
           "%s target not found" % name)
    expect(result.status["saturated"] == scene.saturated, "%s saturation count" % name)

# The cube region holds the Doppler cube, every word written once
scene = kr_scene.preset("targets", seed=4)
result = frame.run_scene(scene)
base, image, _ = result.regions["cube"]
back = layout.cube_from_image(image, scene.nr, scene.nd, scene.num_tx)
expect(np.array_equal(back, result.doppler.cube), "cube image")

# Fixed point against double precision, cell by cell, where power is high
double_map = double.power_map_double(scene.samples, scene.rams, scene.desc)
from kr_model.power import value  # noqa: E402
fixed_map = value(result.doppler.power)
strong = double_map > 1e-3 * double_map.max()
ratio = 10 * np.log10(fixed_map[strong] / double_map[strong])
print("fixed vs double on %d strong cells: %.3f to %.3f dB" % (strong.sum(), ratio.min(),
                                                               ratio.max()))
expect(np.abs(ratio).max() < 0.5, "fixed map departs from double precision")

# Input faults
print("%-13s %-8s %-6s %-6s" % ("fault", "status", "chirp", "chirps"))
cases = {"short": (0x13, 3, 4), "long": (0x14, 4, 5), "missing": (0x10, 4, 5),
         "tx": (0x11, 3, 4), "group": (0x12, 3, 4), "timeout_last": (0x15, 63, 64)}
for kind, (code, chirp, chirps) in cases.items():
    faulty = dataclasses.replace(scene, beats=kr_scene.inject_fault(scene, kind, 3))
    res = frame.run_scene(faulty)
    got = (res.status["status"], res.status["err_chirp"], res.frame_input.chirps)
    print("%-13s %-8s %-6d %-6d" % (kind, hex(got[0]), got[1], got[2]))
    expect(got == (code, chirp, chirps), "%s gives %s" % (kind, got))
    expect("dexp" not in res.regions and "pc" not in res.regions,
           "%s frame processed" % kind)
    # Delivered chirps before the fault match the fault-free frame
    good = result.range_result.mantissa[:min(chirp, 3)]
    expect(np.array_equal(res.range_result.mantissa[:len(good)], good),
           "%s changed earlier chirps" % kind)

# Descriptor that fails its checks
bad = dict(scene.desc, log2_nr=6)
res = frame.run_frame(scene.beats, bad, scene.tuning, scene.rams)
expect(res.status["status"] == 0x01 and list(res.regions) == ["status"], "CFG_ERROR frame")
res = frame.run_scene(scene, nr_max=scene.nr // 2)
expect(res.status["status"] == 0x01 and list(res.regions) == ["status"],
       "CFG_ERROR frame above the build's NR_MAX")

# First memory error of a frame, read before write in one edge
read, write = ("read", 2, 0x1000, 50), ("write", 3, 0x2000, 50)
expect(frame.memory_error([write, read]) == (0x20, 0x1000), "read and write in one edge")
expect(frame.memory_error([write, ("read", 3, 0x1000, 51)]) == (0x23, 0x2000),
       "write one edge first")
expect(frame.memory_error([("write", 2, 0x2000, 51), read]) == (0x20, 0x1000),
       "read one edge first")
expect(frame.memory_error([("read", 0, 0x1000, 10)]) is None, "OKAY only")

# ECC counts are zero unless a test injects errors
expect(result.status["ecc_corrected"] == 0 and result.status["ecc_uncorrected"] == 0,
       "ECC counts of a clean frame")
res = frame.run_scene(scene, ecc=(3, 0))
expect(res.status["ecc_corrected"] == 3 and res.status["status"] == 0 and "pc" in res.regions,
       "corrected errors change the frame")
res = frame.run_scene(scene, ecc=(1, 2))
expect(res.status["status"] == 0x30 and res.status["ecc_uncorrected"] == 2
       and list(res.regions) == ["status"], "ECC_UNCORR frame")

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_frame: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_frame")
