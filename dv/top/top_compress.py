#!/usr/bin/env python3
# ============================================================================
# top_compress.py : cube compression tests of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_compress.py TEST

Writes the case folders of TEST under build/top/top_mant_TEST, runs them on
the shared testbench build (overlap_full on the full-size build) and prints
PASS or FAIL.
"""
import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import Case, bases, place, scene_of  # noqa: E402

import bench  # noqa: E402
import kr_scene  # noqa: E402
from kr_model import fixed, frame, layout  # noqa: E402
from top_memory import dump_status, failed, finish, status_check, window  # noqa: E402
from top_review import status_writes  # noqa: E402

# ============================================================================
# Constants
# ============================================================================

# CUBE_MANT code of each mantissa width
MANT_CODE = {16: 0, 12: 1, 8: 2}

BEAT_BYTES = 32
PAGE_BYTES = 4096
VERSION_1_1 = 0x00010100
REG_VERSION = 0x004

# Read latency that holds off the first Doppler write-back, so that the range
# cube can be dumped once processing starts
HOLD_LATENCY = 2000

# Paced frame behind a burst frame, as in the design-review overlap test
BACKLOG_GAP = 16_000
OVERLAP_LIMIT = 4 * tt.FRAME_LIMIT
OVERLAP_BLOCKS = 3

# Full-size overlap run
FULL_BACKLOG_GAP = 32_000
FULL_LIMIT = 40_000_000
FULL_PROGRESS = 1_000_000

# Reset cases
RESET_CYCLES = 16
DOPPLER_WAIT = 3000


# ============================================================================
# Doppler pass rate beside an acquiring frame
# ============================================================================

# Rate model of Karratha-RSP Interface, section 6.2. While a frame acquires,
# the Doppler write-back may hold the slots that the cube writer and its
# reserve leave, and each burst holds its slot for the write latency plus
# WRITE_HOLD_EXTRA cycles. The cube writer gets a chirp's rows at once and
# takes every slot that frees, so it holds all of them for a share of the time
# equal to its mean slots over WRITE_SLOTS, which the lanes cannot make up.
WRITE_SLOTS = 16
CUBE_RESERVED_SLOTS = 2
WRITE_HOLD_EXTRA = 21
LANE_RATE = 2.0

# Cube writer slots at 16 channels x 20 Msps and 1 us latency, by (R, M)
CUBE_WRITE_SLOTS = {
    (8, 16): 5.0,
    (8, 12): 5.2,
    (8, 8):  5.0,
    (4, 16): 7.5,
    (4, 12): 7.7,
    (4, 8):  7.5,
}


def doppler_rate_overlap(doppler, acquiring, latency):
    """Samples per cycle that the Doppler pass of scene doppler reaches
    beside the acquiring scene at a write latency of latency cycles, the
    lower of its slot and lane limits. Each job writes Nd x R x M / 128 data
    bursts, and each range block of T jobs writes Nd x R / 16 bursts of
    Doppler exponents and, with PMAP_EN, Nd x R / 128 of power map, so a
    burst carries 2048 / (M + (8 + PMAP_EN) / T) samples."""
    _, _, num_tx, _, _ = layout.frame_sizes(doppler.desc)
    r_acquiring = layout.frame_sizes(acquiring.desc)[3]
    cube_slots = CUBE_WRITE_SLOTS[(r_acquiring, mant_of(acquiring))]
    samples = 2048 / (mant_of(doppler) + (8 + doppler.desc["pmap_en"]) / num_tx)
    slot_rate = ((WRITE_SLOTS - CUBE_RESERVED_SLOTS - cube_slots) * samples /
                 (latency + WRITE_HOLD_EXTRA))
    lane_rate = LANE_RATE * (1 - cube_slots / WRITE_SLOTS)
    return min(slot_rate, lane_rate)


# ============================================================================
# Cube format
# ============================================================================

def mant_of(scene):
    return fixed.mant_bits(scene.desc["cube_mant"])


def with_mant(scene, index, mant, **fields):
    """Scene placed at ring position index with CUBE_MANT of width mant."""
    return place(scene, index, cube_mant=MANT_CODE[mant], **fields)


def check_model():
    """The model must know CUBE_MANT, or every frame would silently run at
    M = 16."""
    if "cube_mant" not in [f[0] for f in layout.DESCRIPTOR_FIELDS]:
        raise SystemExit("FAIL the reference model has no CUBE_MANT descriptor field")


def element_address(scene, r, n, t):
    """Byte address of the element of range bin r, chirp (or Doppler bin) n
    and TX slot t, from the formula of Karratha-RSP Interface, section 6.2."""
    mant = mant_of(scene)
    nr, nd, num_tx, r_tile, c_tile = layout.frame_sizes(scene.desc)
    tile = ((r // r_tile) * num_tx + t) * (nd // c_tile) + n // c_tile
    return bases(scene)["cube"] + tile * 32 * mant + ((n % c_tile) * r_tile + r % r_tile) * 4 * mant


def cube_bytes(scene):
    """Cube region size, Nr x Nd x T x 4M bytes."""
    return scene.nr * scene.nd * scene.num_tx * 4 * mant_of(scene)


def decode_cube(data, scene):
    """I and Q ``[t, n, r, x]`` of a cube region image at the scene's M,
    taken bit by bit from the format of Karratha-RSP Interface, section 6.2."""
    mant = mant_of(scene)
    nr, nd, num_tx, _, _ = layout.frame_sizes(scene.desc)
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    samples = bits.reshape(-1, 2 * mant).astype(np.int64)
    weights = np.int64(1) << np.arange(mant, dtype=np.int64)
    values = [fixed.to_signed(samples[:, part] @ weights, mant)
              for part in (slice(0, mant), slice(mant, 2 * mant))]
    t, n, r, x = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr), np.arange(16),
                             indexing="ij")
    base = bases(scene)["cube"]
    index = (element_address(scene, r, n, t) - base) // (4 * mant) * 16 + x
    return values[0][index], values[1][index]


def dumped_bytes(path):
    return layout.words_to_bytes(bench.dumped_words(path))


def range_packing(result, scene):
    """Range cube at the scene's M packed from the model's 24-bit range FFT
    output: mantissas I and Q ``[t, n, r, x]``, exponents ``[t, n, p, x]``,
    the bits b of each block, and the count of values that saturate."""
    mant = mant_of(scene)
    nr, nd, num_tx, _, _ = layout.frame_sizes(scene.desc)
    y = result.range_result.y
    block = np.stack([np.real(y), np.imag(y)], axis=-1).astype(np.int64)
    block = block.reshape(nd * num_tx, 16, nr // 2, 4)
    b = np.max(fixed.bits_needed(block), axis=-1)
    e = np.maximum(0, b - mant)
    rounded = fixed.round_conv(block, e[..., None])
    top = (1 << (mant - 1)) - 1
    saturated = int(np.count_nonzero((rounded > top) | (rounded < -top - 1)))
    packed, exponent = fixed.block_pack(block, mant, axis=-1)
    packed = packed.reshape(nd * num_tx, 16, nr, 2)
    return (by_slot(packed[..., 0], scene), by_slot(packed[..., 1], scene),
            by_slot(exponent, scene), by_slot(b, scene), saturated)


def by_slot(values, scene):
    """``[k, x, bins]`` in chirp order k = n T + t to ``[t, n, bins, x]``."""
    values = np.asarray(values).reshape(scene.nd, scene.num_tx, 16, -1)
    return values.transpose(1, 0, 3, 2)


# ============================================================================
# Bus trace
# ============================================================================

def bursts(output):
    """(kind, cycle, address, len) of every address handshake of the trace."""
    out = []
    for line in output.splitlines():
        words = line.split()
        if len(words) < 7 or words[0] != "TRACE":
            continue
        if words[2] == "AR":
            out.append(("read", int(words[1]), int(words[6], 16), int(words[8])))
        elif words[2] == "AW":
            out.append(("write", int(words[1]), int(words[4], 16), int(words[6])))
    return out


def page_crossings(trace):
    """Bursts that cross a 4 KB boundary."""
    return [b for b in trace
            if b[2] % PAGE_BYTES + (b[3] + 1) * BEAT_BYTES > PAGE_BYTES]


def cut_rows(scene):
    """(first, second) bursts, each (address, len), of every cube row that
    crosses a 4 KB boundary."""
    mant = mant_of(scene)
    nr, nd, num_tx, r_tile, _ = layout.frame_sizes(scene.desc)
    length = r_tile * 4 * mant
    out = []
    for block in range(nr // r_tile):
        for t in range(num_tx):
            for n in range(nd):
                start = element_address(scene, block * r_tile, n, t)
                end = start + length
                boundary = (end - 1) // PAGE_BYTES * PAGE_BYTES
                if boundary > start:
                    out.append(((start, (boundary - start) // BEAT_BYTES - 1),
                                (boundary, (end - boundary) // BEAT_BYTES - 1)))
    return out


def snapshot_reads(scene, cells):
    """Read bursts (address, len) that the gather of each cell (range bin,
    natural Doppler bin) must issue, one group per TX slot, and the count of
    elements that cross a 4 KB boundary."""
    mant = mant_of(scene)
    out = []
    crossing = 0
    for r, n in cells:
        for t in range(scene.num_tx):
            address = element_address(scene, r, n, t)
            first = address - address % BEAT_BYTES
            beats = (address % BEAT_BYTES + 4 * mant + BEAT_BYTES - 1) // BEAT_BYTES
            if beats == 2 and (first + BEAT_BYTES) % PAGE_BYTES == 0:
                out += [(first, 0), (first + BEAT_BYTES, 0)]
                crossing += 1
            else:
                out.append((first, beats - 1))
    return out, crossing


# ============================================================================
# Tests
# ============================================================================

def test_noise(test):
    """Design review C1: frames of 4 LSB rms noise at M = 8 and M = 12. The
    range cube is dumped when processing starts, before any write-back, and
    must hold every block of at most M bits exactly, which the power map
    then shows too. Every region of both frames is compared."""
    check_model()
    case = Case(test, "noise_m8_m12")
    scenes = [with_mant(scene_of(401 + k, 7, 5, 2, count=0), k, mant, pmap_en=1)
              for k, mant in enumerate((8, 12))]
    case.add("LATENCY %d %d" % (HOLD_LATENCY, 32))
    tt.setup(case, scenes, 2)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    case.stream(tt.joined([(scenes[0], None), (scenes[1], tt.flush_gap(*scenes))]))
    paths = []
    for index, scene in enumerate(scenes):
        if index:
            case.add("FRAMES %d %d" % (index, tt.FRAME_LIMIT))
        case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
        names = ("f%d_range_cube.txt" % index, "f%d_range_rexp.txt" % index)
        case.add("DUMP %x %d %s" % (bases(scene)["cube"], cube_bytes(scene) // 4, names[0]))
        case.add("DUMP %x %d %s" % (bases(scene)["rexp"], layout.region_sizes(scene.desc)["rexp"]
                                    // 4, names[1]))
        paths.append([os.path.join(case.dir, name) for name in names])
    tt.final_checks(case, 2, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()

    # Uncompressed power maps of the same frames
    plain = [frame.run_scene(dataclasses.replace(s, desc=dict(s.desc, cube_mant=0)))
             for s in scenes]
    packs = [range_packing(r, s) for r, s in zip(results, scenes)]
    for scene, pack in zip(scenes, packs):
        bits = pack[3]
        print("M %d: %d range blocks, %d of at most M bits, widest %d bits" % (
            mant_of(scene), bits.size, np.count_nonzero(bits <= mant_of(scene)), bits.max()))

    def check(output):
        fails = tt.status_order(case, output)
        for index, scene in enumerate(scenes):
            mant = mant_of(scene)
            want_re, want_im, want_e, bits, _ = packs[index]
            cube_data, rexp_data = (dumped_bytes(p) for p in paths[index])
            if len(cube_data) != cube_bytes(scene):
                fails.append("frame %d: range cube not dumped" % index)
                continue
            seen_re, seen_im = decode_cube(cube_data, scene)
            seen_e = layout.rexp_from_image(rexp_data, scene.nr, scene.nd, scene.num_tx)
            wrong = (seen_re != want_re) | (seen_im != want_im)
            print("frame %d M %d: %d of %d stored range samples differ from the packed model "
                  "output, %d of %d range exponents" % (
                      index, mant, np.count_nonzero(wrong), wrong.size,
                      np.count_nonzero(seen_e != want_e), want_e.size))
            if wrong.any() or (seen_e != want_e).any():
                t, n, r, x = np.argwhere(wrong)[0] if wrong.any() else (0, 0, 0, 0)
                fails.append("frame %d: stored range cube differs from the model, first at "
                             "range %d chirp %d TX %d RX %d (%x)" % (
                                 index, r, n, t, x, element_address(scene, r, n, t)))

            # Blocks of at most M bits hold the uncompressed value
            exact = np.repeat(bits <= mant, 2, axis=2)
            shift = np.repeat(seen_e, 2, axis=2)
            y = by_slot(results[index].range_result.y, scene)
            value = (seen_re << shift) + 1j * (seen_im << shift)
            lost = exact & (value != y)
            print("frame %d M %d: %d samples in blocks of at most M bits, %d not stored "
                  "exactly" % (index, mant, np.count_nonzero(exact), np.count_nonzero(lost)))
            if lost.any():
                fails.append("frame %d: %d samples of blocks within M bits lost value" % (
                    index, np.count_nonzero(lost)))

            # Power is formed before write-back rounding, so exact range
            # blocks give the uncompressed power map
            same = np.count_nonzero(results[index].doppler.power == plain[index].doppler.power)
            print("frame %d M %d: %d of %d power words equal to the uncompressed frame" % (
                index, mant, same, plain[index].doppler.power.size))
            if (bits <= mant).all() and same != plain[index].doppler.power.size:
                fails.append("frame %d: every range block is exact but the model's power "
                             "map differs from the uncompressed one" % index)
        return fails
    return [(case, check)]


def test_switch(test):
    """Design review C2: paced frames at M = 12, 8 and 12, each starting
    exactly 8 x Nr + 64 idle cycles after the last beat of the one before,
    so the last chirp of a frame is packed and written while the next
    frame's chirps enter. TREADY stays high and every region compares."""
    check_model()
    case = Case(test, "m12_m8_m12")
    gap = 8 * 128 + 64
    scenes = [with_mant(scene_of(411 + k, 7, 5, 1, pace="paced"), k, mant)
              for k, mant in enumerate((12, 8, 12))]
    if scenes[0].tuning["FRAME_GAP"] > gap:
        raise SystemExit("FAIL FRAME_GAP is above the minimum frame gap")
    tt.setup(case, scenes, 3)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    case.stream(tt.joined([(scenes[0], None), (scenes[1], gap), (scenes[2], gap)]))
    sent = 0
    starts = []
    for scene in scenes[:2]:
        sent += len(scene.beats[0])
        case.add("SENT %d %d" % (sent + 1, tt.FRAME_LIMIT))
        starts.append(sent + 1)
    tt.final_checks(case, 3, tt.irq_of(results), discards=0)
    case.add("NOSTALL")
    case.compare_all()
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        marks = dict(line.split()[1:3] for line in output.splitlines()
                     if line.startswith("CYCLE "))
        writes = [int(e[1]) for e in bench.events(output, "write")]
        for index, count in enumerate(starts):
            start = marks.get("sent_%d" % count)
            if start is None or len(writes) <= index:
                fails.append("missing frame start or status write events")
                continue
            print("frame %d (M %d) retired at cycle %s, frame %d (M %d) input from cycle %s" % (
                index, mant_of(scenes[index]), writes[index], index + 1,
                mant_of(scenes[index + 1]), start))
            if int(start) >= writes[index]:
                fails.append("frame %d retired before frame %d started, so they did not "
                             "overlap" % (index, index + 1))
        return fails
    return [(case, check)]


def boundary_scenes():
    """Two M = 12 frames with rectangular windows and DC removal off: DC at
    the positive rail, whose range bin 0 sits at the rounding saturation in
    every chirp and RX, and an on-bin target at range bin 37 and Doppler bin
    10, whose elements start 16 bytes before a 4 KB boundary in every TX
    slot at Nd 32."""
    tuning = {"DC_SHIFT": 0}
    rail = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=2, noise_rms=1.0,
                               dc=complex(32767, 32767), window="rect", seed=421,
                               tuning=tuning)
    target = kr_scene.Target(range=37.0, doppler=10.0, azimuth=0.1, level=-20.0, phase=0.7)
    cell = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=2, targets=[target],
                               noise_rms=4.0, window="rect", seed=422, tuning=tuning)
    return [with_mant(rail, 0, 12), with_mant(cell, 1, 12)], (37, 10)


def test_boundary(test):
    """Cube rows and snapshot elements across 4 KB boundaries at M = 12,
    and full-scale values at the rounding saturation. Every region compares,
    no burst crosses 4 KB, every crossing row is written as two bursts split
    at the boundary, and every crossing element is read as two single-beat
    bursts."""
    check_model()
    case = Case(test, "m12_cuts")
    scenes, target = boundary_scenes()
    tt.setup(case, scenes, 2)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    case.stream(tt.joined([(scenes[0], None), (scenes[1], tt.flush_gap(*scenes))]))
    tt.final_checks(case, 2, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()

    saturated = range_packing(results[0], scenes[0])[4]
    print("model: %d range values of the rail frame saturate at M 12" % saturated)
    if not saturated:
        raise SystemExit("FAIL the rail frame has no value at the rounding saturation")
    cells = [[(rec["range"], rec["doppler"] % s.nd) for rec in r.records]
             for s, r in zip(scenes, results)]
    if target not in cells[1]:
        raise SystemExit("FAIL the model does not detect the cell at %s" % (target,))
    rows = [cut_rows(s) for s in scenes]
    reads = [snapshot_reads(s, c) for s, c in zip(scenes, cells)]
    print("model: %d cut rows, detections %s, %d crossing elements" % (
        sum(len(r) for r in rows), cells, sum(r[1] for r in reads)))
    if not reads[1][1]:
        raise SystemExit("FAIL no snapshot element crosses a 4 KB boundary")

    def check(output):
        fails = tt.status_order(case, output)
        trace = bursts(output)
        if not trace:
            return fails + ["no bus trace"]
        crossing = page_crossings(trace)
        if crossing:
            kind, cycle, address, length = crossing[0]
            fails.append("%d bursts cross 4 KB, first a %s at %x len %d, cycle %d" % (
                len(crossing), kind, address, length, cycle))
        writes = {(b[2], b[3]) for b in trace if b[0] == "write"}
        reads_seen = {(b[2], b[3]) for b in trace if b[0] == "read"}
        missing = [p for r in rows for pair in r for p in pair if p not in writes]
        print("%d write bursts and %d read bursts, %d cut-row bursts missing" % (
            len(writes), len(reads_seen), len(missing)))
        if missing:
            fails.append("%d cut-row bursts not seen, first at %x len %d" % (
                len(missing), missing[0][0], missing[0][1]))
        for index, (wanted, _) in enumerate(reads):
            absent = [p for p in wanted if p not in reads_seen]
            if absent:
                fails.append("frame %d: %d snapshot bursts not seen, first at %x len %d" % (
                    index, len(absent), absent[0][0], absent[0][1]))
        return fails
    return [(case, check)]


def test_slverr(test):
    """SLVERR on the second burst of a cut cube row at M = 12. The frame
    reports WR_SLVERR with the start address of that burst, retires in ring
    order, and the next M = 12 frame compares."""
    check_model()
    case = Case(test, "m12_cut_row")
    bad = with_mant(scene_of(431, 7, 5, 1), 0, 12)
    good = with_mant(scene_of(432, 7, 5, 1), 1, 12)
    first, second = cut_rows(bad)[0]
    low = second[0]
    high = low + (second[1] + 1) * BEAT_BYTES - 1
    print("first cut row: bursts at %x (%d beats) and %x (%d beats)" % (
        first[0], first[1] + 1, second[0], second[1] + 1))
    window(case, low, high, tt.RESP_SLVERR, False)
    tt.setup(case, [bad, good], 2)
    results = [failed(case, bad), case.expect(good)]
    case.watch_status()
    case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
    finish(case, 2, results[1:], results[:1], acquiring=True)
    path = dump_status(case, bad, "f0")
    case.compare_all()
    case.finish()
    status = status_check(path, bad, low, low, "write")
    return [(case, lambda output: tt.status_order(case, output) + status(output))]


def reset_case(test, name, in_doppler):
    """Reset of an M = 8 frame after CTRL.STOP and STATUS.AXI_IDLE, during
    its input or its Doppler pass. VERSION is read in the first cycle after
    reset, and a new M = 8 frame is set up at once and compared."""
    case = Case(test, name)
    old = with_mant(scene_of(441, 7, 5, 2), 0, 8)
    new = with_mant(scene_of(442, 7, 5, 2), 1, 8)
    tt.setup(case, [old], 1)
    case.stream(old.beats)
    if in_doppler:
        case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
        case.wait(DOPPLER_WAIT)
    else:
        case.add("SENT %d %d" % (len(old.beats[0]) // 2, tt.FRAME_LIMIT))
        case.read(tt.REG_STATUS, tt.STATUS_ACQUIRING, tt.STATUS_ACQUIRING)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
    case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, 50000)
    case.add("FLUSH")
    case.add("RESETAPB %d 0 %03x %08x ffffffff" % (RESET_CYCLES, REG_VERSION, VERSION_1_1))

    # New frame from ring index 0
    tt.setup(case, [new], 1)
    result = case.expect(new)
    case.stream(new.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    case.compare_all()
    case.finish()
    return case


def test_reset(test):
    check_model()
    return [(reset_case(test, "m8_input", False), None),
            (reset_case(test, "m8_doppler", True), None)]


def overlap_case(test, name, doppler_shape, acquiring_shape, backlog, limit):
    """Design review C5: a paced M = 12 frame acquired while an M = 16 frame
    with PMAP_EN runs its Doppler pass, at 1 us latency. Each shape is
    (log2 Nd, T). Returns the case and its check: no TREADY stall in the
    paced frame, both frames compare, and the pass rate over the whole range
    blocks whose write-back lies between the first cube write and the last
    input beat of the paced frame, the first block left out, reaches
    doppler_rate_overlap."""
    case = Case(test, name)
    first = with_mant(scene_of(451, 7, doppler_shape[0], doppler_shape[1]), 0, 16, pmap_en=1)
    second = with_mant(scene_of(452, 7, acquiring_shape[0], acquiring_shape[1], pace="paced"),
                       1, 12, rwin_bank=1, dwin_bank=1, cal_bank=1, steer_bank=1, ucode_bank=1)
    bound = doppler_rate_overlap(first, second, tt.LATENCY_1US)
    case.add("LATENCY %d %d" % (tt.LATENCY_1US, tt.LATENCY_1US))
    tt.setup(case, [first, second], 2, load=[first, second])
    results = [case.expect(first), case.expect(second)]
    case.watch_status()
    _, nd, num_tx, r_tile, _ = layout.frame_sizes(first.desc)
    block_bytes = num_tx * nd * r_tile * 4 * mant_of(first)
    blocks = first.nr // r_tile
    block_bases = [bases(first)["cube"] + b * block_bytes for b in range(blocks)]
    for address in block_bases + [bases(second)["cube"]]:
        case.add("WATCH %x" % address)
    gap = tt.flush_gap(first, second) + backlog
    case.stream(tt.joined([(first, None), (second, gap)]))
    case.add("SENT %d %d" % (len(first.beats[0]), limit))
    case.add("STALLCLEAR")
    tt.final_checks(case, 2, tt.irq_of(results), discards=0, limit=limit)
    case.add("NOSTALL")
    case.compare_all()
    case.finish()
    block_samples = num_tx * nd * r_tile * 16

    def check(output):
        fails = status_writes(case, output)
        times = {}
        for address, cycle in bench.events(output, "write"):
            times.setdefault(int(address, 16), []).append(int(cycle))
        last = bench.events(output, "last_beat")
        rows = times.get(bases(second)["cube"])
        if any(len(times.get(a, [])) < 2 for a in block_bases) or not last or not rows:
            return fails + ["missing write events of the watched range blocks"]

        # The second write at a block base is the write-back of its first job
        starts = [times[a][1] for a in block_bases] + [None]
        paced_start, paced_end = rows[0], int(last[0][0])
        inside = [b for b in range(1, blocks)
                  if starts[b] >= paced_start and starts[b + 1] is not None
                  and starts[b + 1] <= paced_end]
        steps = np.diff(starts[:-1])
        print("cycles from one range block's write-back to the next: %d to %d, %d samples a "
              "block" % (steps.min(), steps.max(), block_samples))
        if len(inside) < OVERLAP_BLOCKS:
            return fails + ["only %d whole range blocks of the pass lie inside the paced frame "
                            "(cycles %d to %d)" % (len(inside), paced_start, paced_end)]
        start, end = starts[inside[0]], starts[inside[-1] + 1]
        rate = len(inside) * block_samples / (end - start)
        print("Doppler pass (M 16, Nd %d, T %d, PMAP_EN) write-back of range blocks %d to %d "
              "from cycle %d to %d: %.3f samples per cycle against %.3f; paced M 12 cube writes "
              "from %d, input to %d" % (nd, num_tx, inside[0], inside[-1], start, end, rate, bound,
                                  paced_start, paced_end))
        if rate < bound:
            fails.append("Doppler pass at %.3f samples per cycle beside the acquiring frame, "
                         "below %.3f" % (rate, bound))
        return fails
    return case, check


def test_overlap(test):
    """C5 on the shared build: a Doppler pass at Nd 32 and T 4 beside an
    acquiring frame at Nd 32."""
    check_model()
    return [overlap_case(test, "nd32_t4_nd32", (5, 4), (5, 1), BACKLOG_GAP, OVERLAP_LIMIT)]


def test_overlap_full(test):
    """C5 at Nd 512 (R = 4), the worst pairing, on the full-size build."""
    check_model()
    return [overlap_case(test, "nd512", (9, 1), (9, 1), FULL_BACKLOG_GAP, FULL_LIMIT)]


TESTS = {
    "noise": test_noise,
    "switch": test_switch,
    "boundary": test_boundary,
    "slverr": test_slverr,
    "reset": test_reset,
    "overlap": test_overlap,
    "overlap_full": test_overlap_full,
}

# Tests whose checks read the bus trace
TRACED = ("boundary",)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    args = parser.parse_args()
    name = "top_mant_" + args.test
    cases = TESTS[args.test](name)
    trace = args.trace or args.test in TRACED
    if args.test == "overlap_full":
        fails = bench.run_cases(name, cases, trace=trace, variant=bench.FULL,
                                watchdog=FULL_LIMIT, progress=FULL_PROGRESS)
    else:
        fails = bench.run_cases(name, cases, trace=trace)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
