#!/usr/bin/env python3
# ============================================================================
# top_random.py : random top-level cases of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_random.py SEED [--show]

Draws one case from SEED, writes it under build/top/top_random_SEED and runs
it on the shared build of tb_kr_rsp. --show prints the drawn case only.
"""
import argparse
import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import bench, frame, kr_scene, layout, refine  # noqa: E402

# Largest Nr x Nd x T of one frame, which keeps a case well under a minute
FRAME_COST = 49152
CASE_COST = 49152
WINDOWS = ("rect", "hann", "blackman")
ERROR_KINDS = ("cube_write", "doppler_read", "pc_write", "status_write")
BANKED = ("rwin", "dwin", "cal", "steer", "ucode")


# ============================================================================
# Drawing
# ============================================================================

def draw_sizes(rng, budget):
    while True:
        log2_nr = int(rng.integers(7, 10))
        log2_nd = int(rng.integers(5, 7))
        num_tx = int(rng.integers(1, 13))
        if (1 << (log2_nr + log2_nd)) * num_tx <= budget:
            return log2_nr, log2_nd, num_tx


def draw_cfar(rng, nd):
    fields = {}
    guard_d = int(rng.integers(0, 9))
    train_max = min(16, (nd - 1) // 2 - guard_d)
    if train_max < 1:
        guard_d = 0
        train_max = min(16, (nd - 1) // 2)
    train_d = int(rng.integers(1, train_max + 1))
    train_r = int(rng.integers(1, 9))
    fields.update(cfar_type_d=int(rng.integers(0, 4)), cfar_type_r=int(rng.integers(0, 4)),
                  train_d=train_d, guard_d=guard_d, rank_d=int(rng.integers(0, 2 * train_d)),
                  train_r=train_r, guard_r=int(rng.integers(0, 5)),
                  rank_r=int(rng.integers(0, 2 * train_r)))
    return fields


def pair_spacing(log2_naz, num_tx):
    """Two angle FFT bins of the populated part of grid row 0, which the
    refinement rule then sees as two peaks."""
    populated = min(1 << log2_naz, 16 * min(num_tx, 8))
    return 2.0 / populated


def draw_targets(rng, nr, nd, spacing):
    """Random point targets, and with a pair spacing one cell of two
    coherent targets that far apart, so a detection is marked."""
    out = []
    for _ in range(int(rng.integers(1, 7))):
        out.append(kr_scene.Target(range=rng.uniform(3, nr - 3),
                                   doppler=rng.uniform(-nd / 2 + 1, nd / 2 - 1),
                                   azimuth=rng.uniform(-0.45, 0.45),
                                   elevation=rng.uniform(-0.25, 0.25),
                                   level=rng.uniform(-42.0, -12.0),
                                   phase=rng.uniform(0, 2 * math.pi)))
    if spacing:
        rbin = float(rng.integers(4, nr - 4))
        dbin = float(rng.integers(-nd // 2 + 2, nd // 2 - 2))
        centre = rng.uniform(-0.2, 0.2)
        for offset in (-spacing / 2, spacing / 2):
            out.append(kr_scene.Target(range=rbin, doppler=dbin, azimuth=centre + offset,
                                       level=-30.0, phase=rng.uniform(0, 2 * math.pi)))
    return out


def draw_tuning(rng, spacing):
    """Tuning bank. The MUSIC grid of a refined frame spans the pair from
    either of its FFT peaks with a margin."""
    tuning = dict(DC_SHIFT=int(rng.choice([0, 4, 8, 12])),
                  CFAR_SCALE_D=int(rng.integers(0x2000, 0x6001)),
                  CFAR_SCALE_R=int(rng.integers(0x2000, 0x6001)),
                  REFINE_THRESH=0, ORDER_THRESH=0x0680, MUSIC_STEP=0)
    if spacing:
        step = int(math.ceil(spacing * 16 * 1.3))
        tuning.update(REFINE_THRESH=int(rng.integers(0x0180, 0x0301)),
                      MUSIC_STEP=step + int(rng.integers(0, 2)))
    return tuning


def draw_interference(rng, tuning, targets, noise, dc, nr, nd, num_tx):
    """Interference threshold above the frame's own envelope, and up to two
    bursts above it, in a quarter of the frames where that fits."""
    envelope = (sum(kr_scene.scene.level_to_amplitude(t.level) for t in targets)
                + abs(dc) + 5 * noise)
    if rng.random() >= 0.25 or envelope > 14000:
        return []
    tuning.update(INTF_THRESH=int(rng.uniform(1.3 * envelope, 18000)),
                  INTF_TAPER=int(rng.integers(0, 16)))
    total = nr * nd * num_tx
    return [kr_scene.Burst(start=int(rng.integers(0, total - nr)),
                           length=int(rng.integers(4, nr // 2)),
                           level=float(rng.uniform(-4.0, -1.0)))
            for _ in range(int(rng.integers(1, 3)))]


def draw_frame(rng, seed, budget):
    """One random frame as a scene."""
    log2_nr, log2_nd, num_tx = draw_sizes(rng, budget)
    nr, nd = 1 << log2_nr, 1 << log2_nd
    log2_naz, log2_nel = kr_scene.grid_size(num_tx)
    if rng.random() < 0.5:
        log2_naz = int(rng.integers(3, 8))
        log2_nel = int(rng.integers(0, 5))
    refine = rng.random() < 0.4
    spacing = pair_spacing(log2_naz, num_tx) if refine else 0.0
    desc = dict(draw_cfar(rng, nd), log2_naz=log2_naz, log2_nel=log2_nel,
                pmap_en=int(rng.random() < 0.5), dop_avg_en=int(rng.random() < 0.3),
                det_limit=int(rng.choice([1024, int(rng.integers(1, 9))])),
                record_limit=int(rng.choice([1024, int(rng.integers(1, 9))])),
                refine_en=int(refine), refine_limit=int(rng.integers(1, 3)) if refine else 0)
    desc["refine_limit"] = min(desc["refine_limit"], desc["det_limit"])
    for name in BANKED:
        desc[tt.RAM_BANK_FIELD[name]] = int(rng.integers(0, 2))
    tuning = draw_tuning(rng, spacing)
    level = -30.0
    noise = 4.0
    if refine:
        # The refine scenes keep the signal eigenvalues within reach of the
        # model-order bound of the double-precision path
        noise = kr_scene.scene.level_to_amplitude(level) * math.sqrt(nr * nd / 2.25 / 200.0)
    targets = draw_targets(rng, nr, nd, spacing)
    dc = complex(rng.integers(-600, 601), rng.integers(-600, 601))
    bursts = draw_interference(rng, tuning, targets, noise, dc, nr, nd, num_tx)
    scene = kr_scene.make_scene(
        log2_nr=log2_nr, log2_nd=log2_nd, num_tx=num_tx, targets=targets, noise_rms=noise,
        dc=dc, bursts=bursts,
        gains=str(rng.choice(["unit", "random"])), window=str(rng.choice(WINDOWS)),
        dwindow=str(rng.choice(WINDOWS)), pace=str(rng.choice(["burst", "paced"])),
        chirp_gap=int(rng.integers(0, 40)), seed=seed, desc=desc, tuning=tuning)
    return scene


def with_pauses(scene, rng):
    """Scene whose beats carry random TVALID pauses inside every chirp."""
    ports = []
    share = rng.uniform(0.0, 0.3)
    longest = int(rng.integers(1, 12))
    for beats in scene.beats:
        gap = beats.gap.copy()
        picked = rng.random(len(gap)) < share
        picked[0] = False
        gap[picked] += rng.integers(1, longest + 1, int(picked.sum()))
        ports.append(kr_scene.Beats(gap, beats.user, beats.words))
    return dataclasses.replace(scene, beats=ports)


def shared_banks(first, second):
    """Banks of the second frame. Every bank is loaded before the ring is
    enabled, so a bank whose words differ from the first frame's is
    switched."""
    desc = dict(second.desc)
    for name in BANKED:
        field = tt.RAM_BANK_FIELD[name]
        if name not in second.rams:
            continue
        same = name in first.rams and list(first.rams[name]) == list(second.rams[name])
        if desc[field] == first.desc[field] and not same:
            desc[field] = 1 - first.desc[field]
    return dataclasses.replace(second, desc=desc)


@dataclasses.dataclass
class Draw:
    seed: int
    scenes: list
    latency: tuple
    stall: int
    in_order: bool
    irq_enable: int
    error: tuple = None          # (kind, frame)
    reset: tuple = None          # (cycles after the first beat, with stop)
    after: object = None         # scene run after the reset


def with_mant(scene, code):
    return dataclasses.replace(scene, desc=dict(scene.desc, cube_mant=code))


def draw(seed):
    rng = np.random.default_rng(seed + 7000)
    # CUBE_MANT of each frame comes from a stream of its own, so the rest of
    # the draw is the same as before compression existed
    mant_rng = np.random.default_rng(seed + 11000)
    count = int(rng.choice([1, 2]))
    budget = FRAME_COST
    scenes = [draw_frame(rng, seed * 16, budget)]
    if count == 2:
        used = scenes[0].nr * scenes[0].nd * scenes[0].num_tx
        left = min(FRAME_COST, CASE_COST - used)
        if left >= 128 * 32:
            second = draw_frame(rng, seed * 16 + 1, left)
            scenes.append(shared_banks(scenes[0], second))
    scenes = [with_pauses(s, rng) if rng.random() < 0.6 else s for s in scenes]
    scenes = [tt.place(with_mant(s, int(mant_rng.integers(0, 3))), k)
              for k, s in enumerate(scenes)]
    result = Draw(seed=seed, scenes=scenes,
                  latency=(int(rng.integers(16, 700)), int(rng.integers(16, 700))),
                  stall=int(rng.choice([0, 5, 15, 30])), in_order=bool(rng.random() < 0.2),
                  irq_enable=int(rng.choice([7, 7, 1, 5, 6])))
    # Seeds take turns at an error, a reset and a clean run, so a short list
    # of seeds covers every kind
    if seed % 3 == 1:
        result.error = (ERROR_KINDS[(seed // 3) % len(ERROR_KINDS)],
                        int(rng.integers(0, len(scenes))))
    elif seed % 3 == 2:
        first = result.scenes[0]
        span = int(sum(first.beats[0].gap) + len(first.beats[0]))
        result.reset = (int(rng.integers(span // 8, span + span // 2)), (seed // 3) % 2 == 1)
        after = draw_frame(rng, seed * 16 + 2, 128 * 64 * 4)
        result.after = tt.place(with_mant(after, int(mant_rng.integers(0, 3))), len(scenes))
    return result


def describe(d):
    lines = ["seed %d: latency %d/%d, stall %d %%, %s return, IRQ_ENABLE %x" % (
        d.seed, d.latency[0], d.latency[1], d.stall,
        "in-order" if d.in_order else "out-of-order", d.irq_enable)]
    for k, s in enumerate(d.scenes + ([d.after] if d.after else [])):
        desc = s.desc
        lines.append(
            "  frame %d: Nr %d Nd %d T %d, CFAR %d/%d train %d/%d guard %d/%d rank %d/%d, "
            "M %d, grid %dx%d, pmap %d, dop_avg %d, det_limit %d, record_limit %d, "
            "refine %d/%d, banks %s" % (
                k, s.nr, s.nd, s.num_tx, desc["cfar_type_d"], desc["cfar_type_r"],
                desc["train_d"], desc["train_r"], desc["guard_d"], desc["guard_r"],
                desc["rank_d"], desc["rank_r"], layout.frame_mant(desc), 1 << desc["log2_naz"], 1 << desc["log2_nel"],
                desc["pmap_en"], desc["dop_avg_en"], desc["det_limit"], desc["record_limit"],
                desc["refine_en"], desc["refine_limit"],
                "".join(str(desc[tt.RAM_BANK_FIELD[n]]) for n in BANKED)))
        lines.append("    tuning %s" % ", ".join("%s %#x" % kv for kv in sorted(s.tuning.items())))
    if d.error:
        lines.append("  error: %s in frame %d" % d.error)
    if d.reset:
        lines.append("  reset %d cycles after the stream starts, %s" % (
            d.reset[0], "after STOP and AXI_IDLE" if d.reset[1] else "with the memory model"))
    return "\n".join(lines)


# ============================================================================
# Case
# ============================================================================

def error_window(kind, scene, rng):
    """First and last address of the injected error window of one frame.

    A cube write window is one cube row (R elements), which is the start of
    a write burst at every M. A Doppler read window is 512 bytes at a
    multiple of 512, one 16-beat read burst at every M, because job regions
    start 4 KB aligned."""
    base = tt.bases(scene)
    size = layout.region_sizes(scene.desc)["cube"]
    if kind == "cube_write":
        row = min(8, 2048 // scene.nd) * 4 * layout.frame_mant(scene.desc)
        address = base["cube"] + row * int(rng.integers(0, size // row))
        return address, address + row - 1
    if kind == "doppler_read":
        address = base["cube"] + 512 * int(rng.integers(0, size // 512))
        return address, address + 511
    if kind == "pc_write":
        return base["pc"], base["pc"] + 511
    return base["status"], base["status"] + 63


def failed_status(scene, code, address):
    """Status expectation of a failed frame: frame ID, code and error
    address, with every count masked."""
    fields = {name: 0 for name, *_ in layout.STATUS_FIELDS}
    fields.update(frame_id=scene.desc["frame_id"], status=code,
                  err_addr_lo=address & 0xFFFFFFFF, err_addr_hi=address >> 32)
    mask = np.zeros(16, dtype=np.uint64)
    mask[0] = 0x00FFFFFF
    mask[10] = 0xFFFFFFFF
    mask[11] = 0xFF
    return layout.words_to_bytes(layout.pack_status(fields)), mask


def build_case(d):
    name = "top_random_%d" % d.seed
    rng = np.random.default_rng(d.seed + 9000)
    case = tt.Case(name, "case")
    scenes = d.scenes
    results = [frame.run_scene(s) for s in scenes]
    for index, result in enumerate(results):
        summary(index, result)
    case.add("LATENCY %d %d" % d.latency)
    if d.stall:
        case.add("STALL %d" % d.stall)
    if d.in_order:
        case.add("INORDER")

    # Injected error
    failed = {}
    status_error = None
    if d.error:
        kind, index = d.error
        scene, result = scenes[index], results[index]
        if kind == "pc_write" and result.status["records"] == 0:
            kind = "status_write"
        if result.status["status"] != 0:
            kind = "status_write"
        address, high = error_window(kind, scene, rng)
        on_read = kind == "doppler_read"
        tt.error_window(case, address, high, tt.RESP_SLVERR, on_read, not on_read)
        if kind == "status_write":
            status_error = (index, address)
        else:
            code = tt.CODE_RD[tt.RESP_SLVERR] if on_read else tt.CODE_WR[tt.RESP_SLVERR]
            failed[index] = (code, address)
        print("error window %x to %x (%s) in frame %d" % (address, high, kind, index))

    setup_scenes(case, scenes, d.irq_enable)
    if d.reset:
        return reset_tail(case, d, scenes)

    for index, (scene, result) in enumerate(zip(scenes, results)):
        if index in failed:
            code, address = failed[index]
            data, mask = failed_status(scene, code, address)
            bases = tt.bases(scene)
            case.expect(scene, dataclasses.replace(result, regions={
                "status": (bases["status"], data, mask)}, refined=[]))
        elif status_error and status_error[0] == index:
            regions = dict(result.regions)
            del regions["status"]
            case.expect(scene, dataclasses.replace(result, regions=regions))
        else:
            case.expect(scene, result)
    case.watch_status()
    stream_all(case, scenes)

    # A failed frame may or may not have overflowed before its error
    irq = tt.irq_of([r for k, r in enumerate(results) if k not in failed])
    mask = 0x7
    if failed or status_error:
        irq |= tt.IRQ_ERROR
    if any(tt.irq_of([results[k]]) & tt.IRQ_OVERFLOW for k in failed):
        mask &= ~tt.IRQ_OVERFLOW
    # A frame that fails while it acquires leaves the rest of its chirps to
    # the start rules, which count them when no frame is armed behind it
    left_behind = bool(failed) and d.error[0] == "cube_write"
    finish(case, len(scenes), irq, d.irq_enable, mask, discards=not left_behind)
    if status_error:
        index, address = status_error
        case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (1 << 8) | tt.CODE_WR[tt.RESP_SLVERR])
        case.read(tt.REG_ERR_ADDR_LO, address & 0xFFFFFFFF)
        case.read(tt.REG_ERR_RING_INDEX, index, 0x1FFF)
        case.read(tt.REG_ERR_FRAME_ID, tt.ERR_KNOWN | scenes[index].desc["frame_id"],
                  tt.ERR_KNOWN | 0xFFFF)
    elif left_behind:
        case.read(tt.REG_ERR_STATUS, 0, 0x1FF)
    else:
        case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)
    prefixes = tt.dump_refined(case)
    case.compare_all()
    if status_error:
        case.add("COMPARE %s" % case.zero_words(status_error[1], 16, "status_unwritten"))
    case.finish()

    # A status record that answered SLVERR was never stored, so the point
    # cloud of its frame is checked without it
    unstored = "f%d_" % status_error[0] if status_error else None

    def check(output):
        fails = status_writes(output, scenes)
        fails += tt.refined_cloud(case, [p for p in prefixes if p != unstored])
        if unstored in prefixes:
            fails += cloud_without_status(case, unstored)
        return fails
    return case, check


def cloud_without_status(case, prefix):
    """Dumped point cloud of a frame whose status record is not in memory.
    The records are those with a non-zero NUM_SRC, and the counts of the
    status record go unchecked."""
    fft, expects, limit = refine.read_expectation(
        os.path.join(case.dir, prefix + "expect_refine.json"))
    words = layout.bytes_to_words(refine.read_dump(os.path.join(case.dir,
                                                                prefix + "pc_dump.txt")))
    records = [layout.unpack_record(words[4 * j:4 * j + 4]) for j in range(len(words) // 4)]
    records = [r for r in records if r["num_src"]]
    errors, _ = refine.check_point_cloud(records, fft, expects, limit)
    print("%spoint cloud without its status record: %d records" % (prefix, len(records)))
    return ["%s%s" % (prefix, text) for text in errors]


def summary(name, result):
    status = result.status
    print("model frame %s: %d detections, %d listed, %d refined, %d records, %d dropped, "
          "%d saturated, %d blanked" % (name, status["detections"], status["listed"],
                                        status["refined"], status["records"],
                                        status["dropped"], status["saturated"],
                                        status["blanked"]))


def setup_scenes(case, scenes, irq_enable):
    """Ring, tuning of the first frame and every RAM bank, before enable."""
    case.ring(scenes)
    case.tuning(scenes[0])
    for scene in scenes:
        case.rams(scene)
    case.write(0x034, irq_enable)
    case.start(len(scenes))
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 40000)


def stream_all(case, scenes):
    """Both frames' beats. The second frame's tuning is committed once the
    first frame is acquiring, so it is copied at the second frame start."""
    if len(scenes) == 1:
        case.stream(scenes[0].beats)
        return
    first, second = scenes
    gap = tt.flush_gap(first, second)
    case.stream(tt.joined([(first, None), (second, gap)]))
    if second.tuning != first.tuning:
        case.poll(tt.REG_STATUS, tt.STATUS_ACQUIRING, tt.STATUS_ACQUIRING)
        case.tuning(second)


def finish(case, count, irq, irq_enable, mask=0x7, discards=True):
    case.add("FRAMES %d %d" % (count, 4 * tt.FRAME_LIMIT))
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_FRAME_COUNT, count)
    case.read(tt.REG_RING_HEAD, count, 0x1FFF)
    case.read(tt.REG_IRQ_STATUS, irq, mask)
    case.add("IRQMASK %x %x" % (irq & irq_enable, mask))
    if discards:
        case.read(tt.REG_DISCARD_COUNT, 0)


def reset_tail(case, d, scenes):
    """Reset in mid-traffic, then a new frame from ring index 0."""
    cycles, stop = d.reset
    stream_all(case, scenes)
    case.wait(cycles)
    if stop:
        case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
        case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, 50000)
    case.add("FLUSH")
    case.add("RESETAPB 16 %d %03x %08x ffffffff" % (0 if stop else 1, tt.REG_ID, tt.ID_VALUE))
    case.read(tt.REG_FRAME_COUNT, 0)
    case.read(tt.REG_RING_HEAD, 0, 0x1FFF)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)
    after = d.after
    result = frame.run_scene(after)
    summary("after the reset", result)
    case.ring([after])
    case.tuning(after)
    case.rams(after)
    case.start(1)
    case.poll(tt.REG_STATUS, 1 << 4, tt.STATUS_CONTEXTS, 40000)
    case.expect(after, result)
    case.watch_status()
    case.stream(after.beats)
    irq = tt.irq_of([result])
    finish(case, 1, irq, 7)
    prefixes = tt.dump_refined(case)
    case.compare_all()
    case.finish()

    def check(output):
        return status_writes(output, [after]) + tt.refined_cloud(case, prefixes)
    return case, check


def status_writes(output, scenes):
    """Status records of the given frames written once each, in ring order."""
    seen = [int(e[0], 16) for e in bench.events(output, "write")]
    wanted = [tt.bases(s)["status"] for s in scenes]
    if seen != wanted:
        return ["status writes %s, expected %s" % ([hex(a) for a in seen],
                                                    [hex(a) for a in wanted])]
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("seed", type=int)
    parser.add_argument("--show", action="store_true", help="print the drawn case only")
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    args = parser.parse_args()
    d = draw(args.seed)
    print(describe(d))
    if args.show:
        return 0
    name = "top_random_%d" % args.seed
    case, check = build_case(d)
    fails = bench.run_cases(name, [(case, check)], trace=args.trace, seed=args.seed,
                            watchdog=4 * bench.WATCHDOG)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
