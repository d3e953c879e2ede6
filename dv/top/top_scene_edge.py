#!/usr/bin/env python3
# ============================================================================
# top_scene_edge.py : edge-case scenes of the kr_rsp data path
# ============================================================================
"""Usage: python3 dv/top/top_scene_edge.py TEST

Writes the case folders of TEST under build/top/top_scene_TEST, runs them on
the shared build of tb_kr_rsp and prints PASS or FAIL.
"""
import argparse
import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import bench, frame, kr_scene, refine  # noqa: E402

LANE_LIMIT = 1 << 19


# ============================================================================
# Scenes
# ============================================================================

def edge_targets(nr, nd, seed, level=-20.0):
    """One target on each of the first and last range bins, on Doppler bins
    -Nd/2, Nd/2 - 1, 0 and -1, apart from each other in range."""
    rng = np.random.default_rng(seed)
    spots = ((0.0, 5.0), (nr - 1.0, -9.0), (nr * 5 / 16, -nd / 2), (nr * 9 / 16, nd / 2 - 1),
             (nr * 5 / 32, 0.0), (nr * 25 / 32, -1.0))
    return [kr_scene.Target(range=r, doppler=d, azimuth=rng.uniform(-0.3, 0.3),
                            elevation=rng.uniform(-0.2, 0.2), level=level,
                            phase=rng.uniform(0, 2 * math.pi)) for r, d in spots]


def weak_targets(seed, count=3, nr=128, nd=32, level=-30.0):
    rng = np.random.default_rng(seed)
    return [kr_scene.Target(range=rng.uniform(4, nr - 8),
                            doppler=rng.uniform(-nd / 2 + 2, nd / 2 - 2),
                            azimuth=rng.uniform(-0.3, 0.3), level=level,
                            phase=rng.uniform(0, 2 * math.pi)) for _ in range(count)]


def refine_noise(level, nr, nd):
    """Noise rms of the refine preset: 20 dB per-channel SNR in the cell."""
    return kr_scene.scene.level_to_amplitude(level) * math.sqrt(nr * nd / 2.25 / 200.0)


def require(condition, text):
    if not condition:
        raise SystemExit("FAIL %s" % text)


def summary(name, result):
    status = result.status
    records = result.records or []
    print("model %s: %d detections, %d listed, %d records, %d dropped, %d refined, "
          "%d saturated, %d blanked, list overflow %d, record overflow %d" % (
              name, status["detections"], status["listed"], status["records"],
              status["dropped"], status["refined"], status["saturated"], status["blanked"],
              status["list_overflow"], status["record_overflow"]))
    print("model %s: points %s" % (name, [(r["range"], r["doppler"], r["flags"])
                                          for r in records]))
    if result.refined:
        print("model %s: refined %s" % (name, [(e.fields["range"], e.fields["doppler"],
                                               sorted(e.allowed)) for e in result.refined]))


def unsure_counts(result):
    """The frame's result with RECORDS, DROPPED and RECORD_OVERFLOW masked in
    its status record, for a solver run outside its accuracy."""
    base, data, mask = result.regions["status"]
    mask = np.array(np.broadcast_to(np.asarray(mask, dtype=np.uint64), (16,)))
    mask[0] &= ~np.uint64(1 << 25)
    mask[1] = 0
    mask[5] = 0
    regions = dict(result.regions, status=(base, data, mask))
    return dataclasses.replace(result, regions=regions)


def frame_case(test, name, scene, solver_bound=True, zero_after=0):
    """One frame from ring index 0, compared region by region. A frame with
    refined detections also has its point cloud checked, and with
    `zero_after` that many words after its last record must stay zero."""
    case = tt.Case(test, name)
    scene = tt.place(scene, 0)
    result = frame.run_scene(scene)
    summary(name, result)
    if not solver_bound:
        result = unsure_counts(result)
    tt.setup(case, [scene], 1)
    case.expect(scene, result)
    case.watch_status()
    case.stream(scene.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    prefixes = tt.dump_refined(case)
    case.compare_all()
    if zero_after:
        past = tt.bases(scene)["pc"] + tt.RECORD_BYTES * result.status["records"]
        case.add("COMPARE %s" % case.zero_words(past, zero_after, "past_records"))
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        if solver_bound:
            return fails + tt.refined_cloud(case, prefixes)
        for prefix in prefixes:
            errors = refine.check_dump(case.dir, prefix, solver_bound=False)
            fails += ["%s%s" % (prefix, text) for text in errors]
        return fails
    return case, check, scene, result


# ============================================================================
# Tests
# ============================================================================

def test_zero(test):
    """All-zero input on the smallest frame: no detection, zero exponents,
    zero power map and an empty point cloud. Then a noise-free on-bin tone
    with rectangular windows, whose peak has a zero noise estimate."""
    scene = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=1, noise_rms=0.0, seed=3,
                                desc={"pmap_en": 1})
    case, check, scene, result = frame_case(test, "nr128_nd32_t1", scene, zero_after=256)
    status = result.status
    require(status["detections"] == 0 and not np.any(result.rexp)
            and not np.any(result.doppler.dexp) and not np.any(result.doppler.power),
            "the model finds a detection, an exponent or a power word in a zero frame")
    out = [(case, check)]

    tone = kr_scene.make_scene(
        log2_nr=7, log2_nd=5, num_tx=1, noise_rms=0.0, window="rect", dwindow="rect", seed=3,
        targets=[kr_scene.Target(range=40.0, doppler=5.0, azimuth=0.1, level=-20.0)],
        tuning={"DC_SHIFT": 0})
    case, check, _, result = frame_case(test, "tone_no_noise", tone)
    require(any(r["snr"] == 32767 for r in result.records),
            "tone_no_noise: no detection with a zero noise estimate")
    out.append((case, check))
    return out


def test_full_scale(test):
    """Input clipped at both rails, with RWIN and DWIN words at their
    largest value, so the window output saturates and both exponents reach
    their top."""
    out = []
    clipped = kr_scene.make_scene(
        log2_nr=7, log2_nd=5, num_tx=3, noise_rms=4.0, window="max", dwindow="max", seed=5,
        targets=[kr_scene.Target(range=8.0, doppler=0.0, azimuth=0.1, level=6.0)],
        tuning={"DC_SHIFT": 0}, desc={"pmap_en": 1})
    rail = kr_scene.make_scene(
        log2_nr=7, log2_nd=5, num_tx=2, noise_rms=0.0, window="max", dwindow="max", seed=6,
        dc=complex(32767, -32768),
        targets=[kr_scene.Target(range=21.0, doppler=-7.0, azimuth=-0.2, level=-6.0)],
        tuning={"DC_SHIFT": 1}, desc={"pmap_en": 1})
    for name, scene in (("clipped_tone", clipped), ("rail_dc", rail)):
        case, check, scene, result = frame_case(test, name, scene)
        lane = result.lane
        clips = int(np.count_nonzero((np.abs(np.real(lane)) >= LANE_LIMIT - 1)
                                     | (np.abs(np.imag(lane)) >= LANE_LIMIT - 1)))
        print("model %s: %d lane samples at the 20-bit rail, range exponent up to %d, "
              "Doppler exponent up to %d" % (name, clips, int(np.max(result.rexp)),
                                             int(np.max(result.doppler.dexp))))
        require(result.status["saturated"] > 0 and clips > 0,
                "the %s scene does not saturate its input and window" % name)
        out.append((case, check))
    return out


CFAR_EDGES = (
    # name, log2_nd, T, descriptor fields
    ("os_widest_nd64", 6, 1, dict(cfar_type_d=3, cfar_type_r=3, train_d=16, guard_d=8,
                                  rank_d=31, train_r=8, guard_r=4, rank_r=15)),
    ("go_so_narrowest", 5, 1, dict(cfar_type_d=1, cfar_type_r=2, train_d=1, guard_d=0,
                                   rank_d=0, train_r=1, guard_r=0, rank_r=0)),
    ("ca_go_widest_nd32", 5, 2, dict(cfar_type_d=0, cfar_type_r=1, train_d=7, guard_d=8,
                                     rank_d=0, train_r=8, guard_r=4, rank_r=0)),
)


def test_edges(test):
    """Targets on the first and last range bins and on Doppler bins -Nd/2,
    Nd/2 - 1, 0 and -1, with the smallest and largest guard and training
    sizes and OS ranks, on the smallest frame (T 1) and at Nd 64."""
    out = []
    for name, log2_nd, num_tx, fields in CFAR_EDGES:
        nr, nd = 128, 1 << log2_nd
        scene = kr_scene.make_scene(log2_nr=7, log2_nd=log2_nd, num_tx=num_tx,
                                    targets=edge_targets(nr, nd, 4), noise_rms=4.0, seed=9,
                                    desc=dict(fields, pmap_en=1), tuning={"DC_SHIFT": 0})
        case, check, scene, result = frame_case(test, name, scene)
        cells = {(r["range"], r["doppler"]) for r in result.records}
        wanted = {(int(t.range), int(t.doppler)) for t in scene.targets}
        require(wanted <= cells, "%s: the model misses edge targets %s" % (
            name, sorted(wanted - cells)))
        out.append((case, check))
    return out


def test_dc_shift(test):
    """Large per-RX DC offsets removed with DC_SHIFT 1 and 15."""
    dc = [complex(a, b) for a, b in np.random.default_rng(8).integers(-24000, 24001, (16, 2))]
    out = []
    for shift in (1, 15):
        scene = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=2, targets=weak_targets(6),
                                    noise_rms=4.0, dc=dc, seed=8, tuning={"DC_SHIFT": shift},
                                    desc={"pmap_en": 1})
        case, check, _, _ = frame_case(test, "shift%d" % shift, scene)
        out.append((case, check))
    return out


def test_blanking(test):
    """Interference bursts on the first and last sample times of chirps and
    of the frame, with the longest and shortest tapers, and a clipped burst
    against INTF_THRESH 0xFFFF."""
    out = []
    nr, nd = 128, 32
    for name, num_tx, taper, runs in (("taper255", 2, 255, ((0, 3), (5, -4), (9, 2), (-1, -3))),
                                      ("taper1_t3", 3, 1, ((0, 1), (7, -1), (12, 1),
                                                             (-1, -1)))):
        chirps = num_tx * nd
        bursts = []
        for chirp, length in runs:
            chirp %= chirps
            start = chirp * nr if length > 0 else (chirp + 1) * nr + length
            bursts.append(kr_scene.Burst(start=start, length=abs(length), level=-3.0))
        scene = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=num_tx,
                                    targets=weak_targets(6), noise_rms=4.0, bursts=bursts,
                                    seed=6, tuning={"INTF_THRESH": 8000, "INTF_TAPER": taper})
        case, check, _, result = frame_case(test, name, scene)
        require(result.status["blanked"] > 0, "%s: nothing blanked" % name)
        out.append((case, check))

    # Clipped burst on a large negative DC offset, so that the envelope of
    # the DC removal output passes 16 bits and the largest threshold
    rail = kr_scene.make_scene(
        log2_nr=7, log2_nd=5, num_tx=1, noise_rms=4.0, seed=6, dc=complex(-20000, -20000),
        targets=[kr_scene.Target(range=40.0, doppler=5.0, azimuth=0.1, level=-30.0)],
        bursts=[kr_scene.Burst(start=3 * nr + 20, length=40, level=6.0, sweep=0.01)],
        tuning={"INTF_THRESH": 0xFFFF, "INTF_TAPER": 4, "DC_SHIFT": 4})
    case, check, _, result = frame_case(test, "thresh_max", rail)
    require(result.status["blanked"] > 0 and result.status["saturated"] > 0,
            "thresh_max: nothing blanked or saturated")
    out.append((case, check))
    return out


def test_limits(test):
    """Detection list and record limits at exactly the frame's detections,
    one below, and at 1, and CFAR_SCALE_D and CFAR_SCALE_R at 0 and 0xFFFF."""
    base = kr_scene.preset("targets", seed=4, num_tx=1)
    count = frame.run_scene(base).status["detections"]
    require(count >= 3, "the limit scene has only %d detections" % count)
    out = []
    for name, det_limit, record_limit in (("exact", count, count),
                                          ("list_over_one", count - 1, count - 1),
                                          ("record_over_one", count, count - 1),
                                          ("one", 1, 1)):
        scene = kr_scene.preset("targets", seed=4, num_tx=1,
                                desc={"det_limit": det_limit, "record_limit": record_limit,
                                      "refine_limit": 0})
        case, check, scene, result = frame_case(test, name, scene, zero_after=64)
        status = result.status
        require(status["list_overflow"] == int(count > det_limit)
                and status["record_overflow"] == int(min(count, det_limit) > record_limit),
                "%s: the model's overflow flags do not follow the limits" % name)
        out.append((case, check))

    # Threshold factors at 0, so every local maximum above zero is detected,
    # and at their largest
    for name, scale, det_limit in (("scale_zero", 0, 16), ("scale_max", 0xFFFF, 1024)):
        scene = kr_scene.preset("targets", seed=4, num_tx=1,
                                desc={"det_limit": det_limit, "record_limit": det_limit,
                                      "refine_limit": 0},
                                tuning={"CFAR_SCALE_D": scale, "CFAR_SCALE_R": scale})
        case, check, scene, result = frame_case(test, name, scene, zero_after=64)
        require(0 < result.status["detections"] != count,
                "%s: the threshold factor does not change the detections" % name)
        out.append((case, check))
    return out


def pair_scene(seed, cells, num_tx=2, level=-30.0, single=True, desc=None, tuning=None):
    """Coherent equal-power pairs two angle FFT bins apart in the given
    cells, and a single target, at 20 dB per-channel SNR in the cell, with
    refinement enabled."""
    nr, nd = 128, 32
    rng = np.random.default_rng(seed)
    populated = min(1 << kr_scene.grid_size(num_tx)[0], 16 * num_tx)
    spacing = 2.0 / populated
    targets = []
    for rbin, dbin in cells:
        centre = rng.uniform(-0.2, 0.2)
        for offset in (-spacing / 2, spacing / 2):
            targets.append(kr_scene.Target(range=rbin, doppler=dbin, azimuth=centre + offset,
                                           level=level, phase=rng.uniform(0, 2 * math.pi)))
    if single:
        targets.append(kr_scene.Target(range=96.0, doppler=3.0, azimuth=0.15, level=level))
    fields = dict({"refine_en": 1, "refine_limit": 2}, **(desc or {}))
    tune = dict({"REFINE_THRESH": 0x0200, "ORDER_THRESH": 0x0680, "MUSIC_STEP": 2,
                 "DC_SHIFT": 0}, **(tuning or {}))
    return kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=num_tx, targets=targets,
                               noise_rms=refine_noise(level, nr, nd), seed=seed, desc=fields,
                               tuning=tune)


PAIR_CELLS = ((32.0, 4.0), (67.0, -8.0))
EDGE_CELLS = ((24.0, -16.0), (112.0, -1.0))


def test_refine_rule(test):
    """REFINE_THRESH at 0 and at 0xFFFF, with refinement off and on, and
    MUSIC_STEP at 0 and 0xFFFF."""
    out = []
    off = kr_scene.preset("targets", seed=4, num_tx=1, tuning={"REFINE_THRESH": 0xFFFF})
    case, check, _, result = frame_case(test, "thresh_max_off", off)
    require(any(r["flags"] for r in result.records), "thresh_max_off: nothing marked")
    out.append((case, check))

    marked = frame.run_scene(pair_scene(3, PAIR_CELLS, num_tx=1))
    require(marked.refined, "thresh_zero: the scene sends nothing at REFINE_THRESH 0x0200")
    zero = pair_scene(3, PAIR_CELLS, num_tx=1, tuning={"REFINE_THRESH": 0})
    case, check, _, result = frame_case(test, "thresh_zero", zero)
    require(not result.refined, "thresh_zero: a detection is sent")
    out.append((case, check))

    every = pair_scene(2, PAIR_CELLS, num_tx=1, desc={"refine_limit": 1},
                       tuning={"REFINE_THRESH": 0xFFFF, "MUSIC_STEP": 0xFFFF})
    case, check, _, result = frame_case(test, "thresh_max_step_max", every)
    require(len(result.refined) == 1 and all(r["flags"] for r in result.records),
            "thresh_max_step_max: not one detection sent and the others skipped")
    out.append((case, check))

    step = pair_scene(3, PAIR_CELLS, desc={"refine_limit": 1}, tuning={"MUSIC_STEP": 0})
    case, check, _, result = frame_case(test, "step_zero", step)
    require(len(result.refined) == 1, "step_zero: not one detection sent")
    out.append((case, check))
    return out


def test_refine_edges(test):
    """JAC_CTRL at its largest and smallest settings, and Doppler-averaged
    requests on bins -Nd/2, whose lower neighbour is Nd/2 - 1, and -1, whose
    upper neighbour wraps to 0."""
    out = []
    for name, jac, bound in (("jac_max", 27 | (15 << 8), True), ("jac_min", 4, False)):
        scene = pair_scene(2, PAIR_CELLS, num_tx=1, desc={"refine_limit": 1},
                           tuning={"JAC_CTRL": jac, "REFINE_THRESH": 0xFFFF})
        case, check, _, result = frame_case(test, name, scene, solver_bound=bound)
        require(result.refined, "%s: nothing sent for refinement" % name)
        out.append((case, check))

    edges = pair_scene(4, EDGE_CELLS, num_tx=1, single=False, desc={"dop_avg_en": 1})
    case, check, _, result = frame_case(test, "dop_avg_edges", edges)
    require(len(result.refined) == 2, "dop_avg_edges: not two detections sent")
    out.append((case, check))
    return out


TESTS = {
    "zero": test_zero,
    "full_scale": test_full_scale,
    "edges": test_edges,
    "dc_shift": test_dc_shift,
    "blanking": test_blanking,
    "limits": test_limits,
    "refine_rule": test_refine_rule,
    "refine_edges": test_refine_edges,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    args = parser.parse_args()
    name = "top_scene_" + args.test
    cases = TESTS[args.test](name)
    fails = bench.run_cases(name, cases, trace=args.trace)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
