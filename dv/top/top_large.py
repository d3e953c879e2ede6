#!/usr/bin/env python3
# ============================================================================
# top_large.py : default-frame and full-size runs of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_large.py {perf,full_frame,full_ingress,full_ingress_short}
       [--estimate | --written]

perf runs the default frame on the shared build. full_frame and
full_ingress run on the full-size build in build/top/full. --estimate
writes the case and prints its size without running it, and --written runs
the full-size case that an earlier --estimate wrote.
"""
import argparse
import math
import os
import sys
import time
import types

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import bench, frame, kr_scene, layout  # noqa: E402
from kr_model import fixed  # noqa: E402

# Processing budget of the requirements
BUDGET_FRAME = 13_300_000
BUDGET_PER_REFINED = 60_000

# Default frame: 1,024 listed cells, the first 64 of them three-source cells
PERF_REFINED = 64
PERF_CELLS = 1024
PERF_STALL = 10
PERF_LIMIT = 60_000_000
FULL_FRAME_LIMIT = 600_000_000
FULL_INGRESS_LIMIT = 40_000_000
FULL_PROGRESS = 1_000_000

# At its last beat a burst frame leaves its lane FIFOs, the range FFTs and the
# staging FIFO full, which drain at the cube write rate: 11,600 cycles
# measured at Nr 128, about twice that estimated at Nr 512.
BACKLOG_GAP = 32_000

# Three-source cells: the MUSIC grid of step 4 spans every source from any
# of the three FFT peaks, so each cell gives three sure sources
TRIPLE_SPACING = 0.045
MUSIC_STEP = 4


# ============================================================================
# Scenes
# ============================================================================

def lattice_cells(nr, nd, count):
    """On-bin cells on odd range bins, four to a row, the Doppler offset
    stepping by 3 from row to row and repeating every fourth row, so no two
    cells share a CFAR window line or a 3x3 neighbourhood."""
    per_row = 4
    spacing = nd // per_row
    cells = []
    for row in range(count // per_row):
        for column in range(per_row):
            dbin = (spacing * column + 3 * (row % 4)) % nd
            cells.append((1 + 2 * row, dbin if dbin < nd // 2 else dbin - nd))
    return cells


def perf_scene(seed=4):
    """Default frame (Nr 512, Nd 64, T 12) with 1,024 detections. The first
    64 cells in range order hold three coherent targets 0.045 cycle per
    element apart, so each refinement finds three sources and the frame
    yields 1,152 records against a RECORD_LIMIT of 1,024."""
    nr, nd, num_tx = 512, 64, 12
    rng = np.random.default_rng(seed)
    level = -30.0
    targets = []
    for index, (rbin, dbin) in enumerate(lattice_cells(nr, nd, PERF_CELLS)):
        if index < PERF_REFINED:
            centre = rng.uniform(-0.15, 0.15)
            for offset in (-TRIPLE_SPACING, 0.0, TRIPLE_SPACING):
                targets.append(kr_scene.Target(range=float(rbin), doppler=float(dbin),
                                               azimuth=centre + offset, level=level,
                                               phase=rng.uniform(0, 2 * math.pi)))
        else:
            targets.append(kr_scene.Target(range=float(rbin), doppler=float(dbin),
                                           azimuth=rng.uniform(-0.4, 0.4),
                                           elevation=rng.uniform(-0.2, 0.2), level=level,
                                           phase=rng.uniform(0, 2 * math.pi)))
    scene = kr_scene.preset("refine", seed=seed, log2_nr=9, log2_nd=6, num_tx=num_tx,
                            targets=targets, product=True,
                            desc={"refine_limit": PERF_REFINED, "record_limit": 1024,
                                  "det_limit": 1024, "pmap_en": 1},
                            tuning={"MUSIC_STEP": MUSIC_STEP})
    return tt.place(scene, 0)


def written_case(test, name):
    """Case folder left by an earlier --estimate. Its command file is written
    last, so a folder without one holds no whole case."""
    folder = os.path.join(tt.ROOT, "build", "top", test, name)
    if not os.path.exists(os.path.join(folder, "commands.txt")):
        raise SystemExit("FAIL no case written in %s, run with --estimate first" % folder)
    print("case of %s/%s as written earlier" % (test, name), flush=True)
    return types.SimpleNamespace(dir=folder, name=name)


def timed(label, function, *args):
    start = time.time()
    value = function(*args)
    print("%s: %.0f s" % (label, time.time() - start), flush=True)
    return value


# ============================================================================
# make perf
# ============================================================================

def test_perf(estimate=False):
    """Default frame at 1 us latency with random stalls: every region
    against the model, refined records within the model's tolerances, the
    record limit of design review R3, and the processing budget."""
    test = "top_perf"
    case = tt.Case(test, "default_frame")
    scene = timed("scene", perf_scene)
    result = timed("model", frame.run_scene, scene)
    status = result.status
    counts = [sorted(e.allowed) for e in result.refined]
    print("model: %d detections, %d listed, %d sent for refinement (%d with three sure "
          "sources), RECORDS %d, DROPPED %d, RECORD_OVERFLOW %d, LIST_OVERFLOW %d" % (
              status["detections"], status["listed"], len(result.refined),
              counts.count([3]), status["records"], status["dropped"],
              status["record_overflow"], status["list_overflow"]))
    wanted = dict(detections=PERF_CELLS, listed=PERF_CELLS, refined=PERF_REFINED,
                  records=1024, dropped=128, record_overflow=1, list_overflow=0)
    wrong = {k: status[k] for k, v in wanted.items() if status[k] != v}
    if wrong or counts.count([3]) != PERF_REFINED:
        raise SystemExit("FAIL the scene does not give the frame of design review R3: %s"
                         % wrong)

    case.add("LATENCY %d %d" % (tt.LATENCY_1US, tt.LATENCY_1US))
    case.add("STALL %d" % PERF_STALL)
    tt.setup(case, [scene], 1)
    timed("expect files", case.expect, scene, result)
    case.stream(scene.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0, limit=PERF_LIMIT)
    case.add("DUMP %x 16 status_design.txt" % tt.bases(scene)["status"])
    prefixes = tt.dump_refined(case)
    case.compare_all()

    # Nothing written in the page after the point-cloud region
    past = tt.bases(scene)["pc"] + layout.region_sizes(scene.desc)["pc"]
    case.add("COMPARE %s" % case.zero_words(past, tt.PAGE_BYTES // 4, "past_region"))
    case.finish()

    samples = scene.nr * scene.nd * scene.num_tx * 16
    limit = min(BUDGET_FRAME, tt.BUDGET_PER_SAMPLE * samples
                + tt.BUDGET_PER_DETECTION * status["listed"]
                + BUDGET_PER_REFINED * len(result.refined))

    def check(output):
        fails = tt.refined_cloud(case, prefixes)
        last = bench.events(output, "last_beat")
        done = bench.events(output, "irq_done")
        if not last or not done:
            return fails + ["no frame-done event to time"]
        cycles = int(done[0][0]) - int(last[0][0])
        words = bench.dumped_words(os.path.join(case.dir, "status_design.txt"))
        print("default frame: %d cube samples, %d detections, %d refined" % (
            samples, status["listed"], len(result.refined)))
        print("cycles from the last beat to frame done: %d (%.3f per cube sample)" % (
            cycles, cycles / samples))
        print("limits: %d (frame) and %d (per sample, detection and refined detection)" % (
            BUDGET_FRAME, tt.BUDGET_PER_SAMPLE * samples
            + tt.BUDGET_PER_DETECTION * status["listed"]
            + BUDGET_PER_REFINED * len(result.refined)))
        if len(words) == 16:
            print("PROC_CYCLES %d, RECORDS %d, DROPPED %d" % (words[13], words[1], words[5]))
        if cycles > limit:
            fails.append("processing took %d cycles, limit %d" % (cycles, limit))
        return fails

    print("case written, %d beats per port" % len(scene.beats[0]), flush=True)
    if estimate:
        return []
    return bench.run_cases(test, [(case, check)], watchdog=PERF_LIMIT)


# ============================================================================
# make full
# ============================================================================

def test_full_frame(estimate=False, written=False, mant=0):
    """Nr 2048, Nd 512, T 12 with targets on noise, checked as top_e2e, with
    the cube stored at CUBE_MANT code mant."""
    test = "top_full_frame"
    name = "frame" if mant == 0 else "frame_m%d" % fixed.mant_bits(mant)
    if written:
        return bench.run_cases(test, [(written_case(test, name), None)],
                               variant=bench.FULL, watchdog=FULL_FRAME_LIMIT,
                               progress=FULL_PROGRESS)
    case = tt.Case(test, name)
    scene = timed("scene", lambda: tt.place(kr_scene.preset(
        "targets", seed=1, log2_nr=11, log2_nd=9, num_tx=12, product=True,
        desc={"pmap_en": 1, "cube_mant": mant}), 0))
    result = timed("model", frame.run_scene, scene)
    print("model: %d detections, %d listed" % (result.status["detections"],
                                               result.status["listed"]), flush=True)
    case.add("LATENCY %d %d" % (tt.LATENCY_1US, tt.LATENCY_1US))
    tt.setup(case, [scene], 1)
    timed("expect files", case.expect, scene, result)
    timed("stream files", case.stream, scene.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0, limit=FULL_FRAME_LIMIT)
    case.compare_all()
    case.finish()
    if estimate:
        return []
    return bench.run_cases(test, [(case, None)], variant=bench.FULL,
                           watchdog=FULL_FRAME_LIMIT, progress=FULL_PROGRESS)


def test_full_ingress(estimate=False, log2_nr_first=9):
    """Design review R8 at Nd 512: a frame paced at 16 channels x 20 Msps
    acquired while the Doppler pass of the frame before it runs, with a
    5 us write stall every 15,000 cycles. TREADY never falls during the paced
    frame and both frames compare.

    The first frame comes in bursts to build its cube quickly. Its input is
    far above the cube write rate, so TREADY is low through most of it. The
    stall count is therefore cleared, and the write stalls begin, when its
    last beat has been sent, and the paced frame starts after the first
    frame's data queued in the front end has been written.
    """
    test = "top_full_ingress"
    name = "overlap_nd512" if log2_nr_first == 9 else "overlap_nd512_nr%d" % (1 << log2_nr_first)
    case = tt.Case(test, name)
    first = tt.place(tt.scene_of(121, log2_nr_first, 9, 2), 0)
    second = tt.place(tt.scene_of(122, 7, 9, 2, pace="paced"), 1, rwin_bank=1)
    case.add("LATENCY %d %d" % (tt.LATENCY_1US, tt.LATENCY_1US))
    tt.setup(case, [first, second], 2, load=[first, second])
    results = [case.expect(first), case.expect(second)]
    case.watch_status()
    gap = tt.flush_gap(first, second) + BACKLOG_GAP
    case.stream(tt.joined([(first, None), (second, gap)]))
    case.add("SENT %d %d" % (len(first.beats[0]), FULL_INGRESS_LIMIT))
    case.add("STALLCLEAR")
    span = gap + int(sum(second.beats[0].gap[1:]) + len(second.beats[0]))
    elapsed = 0
    while elapsed + 20000 < span:
        case.wait(15000)
        case.add("WSTALL %d" % tt.STALL_5US)
        elapsed += 15000
    tt.final_checks(case, 2, tt.irq_of(results), discards=0, limit=FULL_INGRESS_LIMIT)
    case.add("NOSTALL")
    case.compare_all()
    case.finish()
    print("input of the paced frame: %d cycles" % span)
    if estimate:
        return []
    return bench.run_cases(test, [(case, lambda output: tt.status_order(case, output))],
                           variant=bench.FULL, watchdog=FULL_INGRESS_LIMIT,
                           progress=FULL_PROGRESS)


def test_full_ingress_short(estimate=False):
    """top_full_ingress with a first frame of Nr 128, a quarter of the run."""
    return test_full_ingress(estimate, log2_nr_first=7)


TESTS = {"perf": test_perf, "full_frame": test_full_frame, "full_ingress": test_full_ingress,
         "full_ingress_short": test_full_ingress_short,
         "full_frame_m8": lambda estimate: test_full_frame(estimate, mant=2)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    modes = parser.add_mutually_exclusive_group()
    modes.add_argument("--estimate", action="store_true",
                       help="write the case without running it")
    modes.add_argument("--written", action="store_true",
                       help="run the case written by an earlier --estimate (full_frame)")
    args = parser.parse_args()
    start = time.time()
    if args.written:
        if args.test not in ("full_frame", "full_frame_m8"):
            parser.error("--written runs full_frame only, whose check needs no model result")
        fails = test_full_frame(written=True, mant=2 if args.test == "full_frame_m8" else 0)
    else:
        fails = TESTS[args.test](args.estimate)
    if args.estimate:
        print("case written in %.0f s, not run" % (time.time() - start))
        return 0
    for text in fails:
        print("FAIL", text)
    name = "top_" + args.test
    print("wall time %.0f s" % (time.time() - start))
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
