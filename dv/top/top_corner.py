#!/usr/bin/env python3
# ============================================================================
# top_corner.py : corners of kr_rsp that the random cases miss
# ============================================================================
"""Usage: python3 dv/top/top_corner.py TEST

Writes the case folders of TEST under build/top/top_TEST, runs them on the
shared build of tb_kr_rsp and prints PASS or FAIL.
"""
import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import Case, bases, bench, frame, layout, place, scene_of, vectors  # noqa: E402
from top_random import failed_status  # noqa: E402
from top_scene_edge import PAIR_CELLS, frame_case, pair_scene, require, summary  # noqa: E402
import top_memory  # noqa: E402

# Ring of the descriptor checks, 32 entries
CHECK_RING_LOG2 = 5

# Status words that a failed frame leaves undefined: the overflow flags, the
# counts and PROC_CYCLES
FAILED_MASK = np.array([0x00FFFFFF] + [0] * 9 + [0xFFFFFFFF] * 3 + [0] + [0xFFFFFFFF] * 2,
                       dtype=np.uint64)

# Pages just below 2^40, so the cube ends exactly at the top of the address
# space
TOP_PAGES = dict(cube_page=0xFFFFF80, dexp_page=0xFFFFF60, rexp_page=0xFFFFF50,
                 pmap_page=0xFFFFF4C, pc_page=0xFFFFF48, status_page=0xFFFFF47)
LAST_PAGE = 0xFFFFFFF
LOW_CUBE_PAGE = 0xFFFFE00

# Pages whose regions run across a carry into address bits 32, 34, 36 and 39
CARRY_PAGES = dict(cube_page=0x00FFFC0, pmap_page=0x03FFFFE, rexp_page=0x0FFFFF8,
                   dexp_page=0x7FFFFF0, pc_page=0x0500000, status_page=0x0600000)

# Ring placed with RING_BASE_HI at its largest value
HIGH_RING_BASE = 0xFF00001000


# ============================================================================
# Helpers
# ============================================================================

def with_pages(scene, pages, **fields):
    return dataclasses.replace(scene, desc=dict(scene.desc, **pages, **fields))


def region_ends(scene):
    """Last byte + 1 of every region of a frame."""
    sizes = layout.region_sizes(scene.desc)
    return {name: base + sizes[name] for name, base in bases(scene).items()}


def failed_result(scene, words, status_code=1):
    """Expected status record of a frame that fails, with the fields that a
    failed frame leaves undefined masked."""
    fields = {name: 0 for name, *_ in layout.STATUS_FIELDS}
    fields.update(frame_id=int(words[0]) & 0xFFFF, status=status_code)
    data = layout.words_to_bytes(layout.pack_status(fields))
    return frame.FrameResult(desc=dict(scene.desc), status=fields,
                             regions={"status": (bases(scene)["status"], data, FAILED_MASK)})


def write_ring(case, words_list, log2_entries, base=tt.RING_BASE):
    """Raw descriptor words into the ring, and the ring registers."""
    ring = b"".join(layout.words_to_bytes(words) for words in words_list)
    name = case.file_name("ring")
    vectors.write_mem(os.path.join(case.dir, name), base, ring)
    case.add("LOAD %s" % name)
    case.write(tt.REG_RING_BASE_LO, base & 0xFFFFF000)
    case.write(tt.REG_RING_BASE_HI, base >> 32)
    case.write(tt.REG_RING_SIZE, log2_entries)


# ============================================================================
# Tests
# ============================================================================

def test_contexts_full(test):
    """All four contexts busy and a fifth descriptor in the ring. The block
    fetches while a context is free, so the four contexts fill before the
    first chirp. A long frame processes while three short frames are
    acquired behind it, and the fifth descriptor is fetched into the context
    that the first frame frees."""
    case = Case(test, "five_frames")
    first = place(scene_of(201, 8, 6, 1, count=3), 0)
    short = [place(scene_of(202 + k, 7, 5, 1, count=3), k, rwin_bank=1, dwin_bank=1)
             for k in range(1, 5)]
    require(all(list(s.rams[n]) == list(short[0].rams[n]) for s in short for n in s.rams),
            "the short frames differ in their RAM words")
    require(list(first.rams["cal"]) == list(short[0].rams["cal"]),
            "the long and short frames differ in their CAL words")
    scenes = [first] + short
    tt.setup(case, scenes, 5, load=[first, short[0]], log2_entries=3)
    results = [case.expect(s) for s in scenes]
    for index, result in enumerate(results):
        summary("frame %d" % index, result)
    case.watch_status()
    gap = tt.flush_gap(first, short[0])
    case.stream(tt.joined([(first, None)] + [(s, gap) for s in short[:3]]))

    # Four contexts while the second frame is acquired behind the first
    busy = tt.STATUS_ACQUIRING | tt.STATUS_PROCESSING | tt.STATUS_CONTEXTS
    case.poll(tt.REG_STATUS, busy, busy)
    case.add("CYCLE contexts_full")
    case.read(tt.REG_FRAME_COUNT, 0)

    # The fifth descriptor takes the context that the first frame frees
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    case.poll(tt.REG_STATUS, tt.STATUS_CONTEXTS, tt.STATUS_CONTEXTS, 20000)
    case.stream(tt.joined([(short[3], gap)]))
    tt.final_checks(case, 5, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()
    return [(case, lambda output: tt.status_order(case, output))]


def test_address_edges(test):
    """Regions that run across carries into the upper address bits, regions
    that end exactly at 2^40 with the ring at RING_BASE_HI 0xFF, and error
    addresses in the last pages below 2^40."""
    out = []

    # Carries and the top of the address space
    case = Case(test, "carry_top")
    low = with_pages(scene_of(211, 7, 5, 2, count=4), CARRY_PAGES, frame_id=0x0000,
                     pmap_en=1)
    high = with_pages(scene_of(212, 7, 5, 2, count=4), TOP_PAGES, frame_id=0xFFFF, pmap_en=1)
    starts, ends = bases(low), region_ends(low)
    for bit, name in ((32, "cube"), (34, "pmap"), (36, "rexp"), (39, "dexp")):
        require(starts[name] < (1 << bit) < ends[name], "%s does not cross bit %d" % (name, bit))
    require(region_ends(high)["cube"] == 1 << 40, "the cube does not end at 2^40")
    require(max(region_ends(high).values()) <= 1 << 40, "a region passes 2^40")
    case.ring([low, high], base=HIGH_RING_BASE)
    case.tuning(low)
    case.rams(low)
    case.start(2)
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    results = [case.expect(low), case.expect(high)]
    case.watch_status()
    case.stream(tt.joined([(low, None), (high, tt.flush_gap(low, high))]))
    tt.final_checks(case, 2, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()
    out.append((case, lambda output, case=case: tt.status_order(case, output)))

    # A cube write error on the last tile of a cube in the top 4 GB, then a
    # status write error in the last page below 2^40
    case = Case(test, "top_errors")
    cube_fail = with_pages(scene_of(213, 7, 5, 2), dict(TOP_PAGES, cube_page=LOW_CUBE_PAGE),
                           frame_id=0xA001)
    status_fail = place(scene_of(214, 7, 5, 2), 1, frame_id=0xA002, status_page=LAST_PAGE)
    after = place(scene_of(215, 7, 5, 2), 2, frame_id=0xA003)
    last_tile = region_ends(cube_fail)["cube"] - 512
    top_status = LAST_PAGE << 12
    tt.error_window(case, last_tile, last_tile + 511, tt.RESP_DECERR, False, True)
    tt.error_window(case, top_status, top_status + 63, tt.RESP_SLVERR, False, True)
    scenes = [cube_fail, status_fail, after]
    case.add("STALL 10")
    tt.setup(case, scenes, 3)
    data, mask = failed_status(cube_fail, tt.CODE_WR[tt.RESP_DECERR], last_tile)
    case.expect(cube_fail, frame.FrameResult(
        desc=cube_fail.desc, status={}, regions={"status": (bases(cube_fail)["status"], data,
                                                            mask)}))
    model = frame.run_scene(status_fail)
    regions = dict(model.regions)
    del regions["status"]
    case.expect(status_fail, dataclasses.replace(model, regions=regions))
    result = case.expect(after)
    case.watch_status()
    gap = tt.flush_gap(cube_fail, status_fail)
    case.stream(tt.joined([(cube_fail, None), (status_fail, gap), (after, gap)]))
    case.add("FRAMES 3 %d" % (2 * tt.FRAME_LIMIT))
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_FRAME_COUNT, 3)
    case.read(tt.REG_RING_HEAD, 3, 0x1FFF)
    irq = tt.irq_of([model, result]) | tt.IRQ_ERROR
    case.read(tt.REG_IRQ_STATUS, irq, tt.IRQ_DONE | tt.IRQ_ERROR)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (1 << 8) | tt.CODE_WR[tt.RESP_SLVERR])
    case.read(tt.REG_ERR_ADDR_LO, top_status & 0xFFFFFFFF)
    case.read(tt.REG_ERR_ADDR_HI, top_status >> 32, 0xFF)
    case.read(tt.REG_ERR_RING_INDEX, 1, 0x1FFF)
    case.read(tt.REG_ERR_FRAME_ID, tt.ERR_KNOWN | 0xA002, tt.ERR_KNOWN | 0xFFFF)
    case.compare_all()
    case.add("COMPARE %s" % case.zero_words(top_status, 16, "status_unwritten"))
    case.finish()

    def check(output, case=case):
        wanted = [bases(s)["status"] for s in (cube_fail, status_fail, after)]
        seen = [int(e[0], 16) for e in bench.events(output, "write")]
        if seen != wanted:
            return ["status writes %s, expected %s" % ([hex(a) for a in seen],
                                                        [hex(a) for a in wanted])]
        return []
    out.append((case, check))
    return out


# Descriptor faults that the kr_ctl testbench leaves out, one per descriptor:
# (name, field changes, reserved word and bit or None)
FAULTS = (
    ("log2_nr_12", dict(log2_nr=12), None),
    ("log2_nd_4", dict(log2_nd=4, train_d=1, guard_d=0, rank_d=0), None),
    ("log2_nd_10", dict(log2_nd=10), None),
    ("num_tx_0", dict(num_tx=0), None),
    ("train_d_0", dict(train_d=0, rank_d=0), None),
    ("train_d_17", dict(log2_nd=6, train_d=17, guard_d=0, rank_d=0), None),
    ("guard_d_9", dict(train_d=1, guard_d=9, rank_d=0), None),
    ("train_r_0", dict(train_r=0, rank_r=0), None),
    ("train_r_9", dict(train_r=9, rank_r=0), None),
    ("guard_r_5", dict(guard_r=5), None),
    ("rank_r_2x", dict(train_r=3, rank_r=6), None),
    ("det_limit_0", dict(det_limit=0, refine_limit=0), None),
    ("det_limit_1025", dict(det_limit=1025), None),
    ("record_limit_0", dict(record_limit=0), None),
    ("record_limit_1025", dict(record_limit=1025), None),
    ("log2_naz_2", dict(log2_naz=2), None),
    ("log2_nel_5", dict(log2_nel=5), None),
    ("cube_mant_3", dict(cube_mant=3), None),
    ("reserved_w0", {}, (0, 31)),
    ("reserved_w1", {}, (1, 31)),
    ("reserved_w2", {}, (2, 22)),
    ("reserved_w3", {}, (3, 31)),
    ("reserved_w3_24", {}, (3, 24)),
    ("reserved_w5", {}, (5, 28)),
    ("reserved_w15", {}, (15, 0)),
)

# Legal values at the ends of their ranges, for the frame behind the faults
EDGE_FIELDS = dict(frame_id=0xFFFF, train_d=11, guard_d=4, rank_d=21, train_r=8, guard_r=4,
                   rank_r=15, det_limit=1024, refine_en=1, refine_limit=1024,
                   record_limit=1024, log2_naz=7, log2_nel=4, cube_mant=2)


def test_descriptor_edges(test):
    """CFG_ERROR for each range check and reserved-bit group that the kr_ctl
    testbench does not try, followed by a frame with fields at the legal
    ends of their ranges. Then REFINE_EN with REFINE_LIMIT 0 on marked
    detections."""
    out = []
    case = Case(test, "checks")
    base = scene_of(221, 7, 5, 2, count=4)
    good = place(base, len(FAULTS), **EDGE_FIELDS)
    require(not layout.check_descriptor(layout.pack_descriptor(good.desc)),
            "the edge frame fails the model's checks")
    require(2 * (good.desc["train_d"] + good.desc["guard_d"]) + 1 == good.nd - 1,
            "the edge frame's Doppler window is not the widest legal one")
    words_list = []
    for index, (name, fields, reserved) in enumerate(FAULTS):
        bad = place(base, index, **dict(EDGE_FIELDS, frame_id=0xC000 + index, **fields))
        words = layout.pack_descriptor(bad.desc)
        if reserved:
            words[reserved[0]] |= 1 << reserved[1]
        fails = layout.check_descriptor(words)
        require(len(fails) >= 1, "%s passes the model's checks" % name)
        print("%s: %s" % (name, "; ".join(fails)))
        words_list.append(words)
        case.expect(bad, failed_result(bad, words))
    words_list.append(layout.pack_descriptor(good.desc))
    result = case.expect(good)
    summary("edge frame", result)
    write_ring(case, words_list, CHECK_RING_LOG2)
    case.tuning(good)
    case.rams(good)
    case.watch_status()
    case.start(len(words_list))
    case.add("AWAIT 1 %x 200000" % (tt.RING_BASE + 64 * len(FAULTS)))
    case.wait(1000)
    case.stream(good.beats)
    count = len(words_list)
    tt.final_checks(case, count, tt.irq_of([result]) | tt.IRQ_ERROR, discards=0)
    case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)
    case.compare_all()
    case.finish()
    out.append((case, lambda output, case=case: tt.status_order(case, output)))

    # Marked detections with no refinement allowed
    scene = pair_scene(3, PAIR_CELLS, num_tx=1, desc={"refine_limit": 0})
    case, check, _, result = frame_case(test, "refine_limit_zero", scene)
    skipped = [r for r in result.records if r["flags"] & 0x2]
    require(not result.refined and skipped,
            "refine_limit_zero: the model sends a detection or skips none")
    out.append((case, check))
    return out


def test_fetch_halt(test):
    """SLVERR on the second of four descriptors, fetched at 400 cycles of
    read latency so the fetches behind it can be under way. Only the first
    frame takes a context, it runs to its end, and the ring halts at index 1
    until software restarts it from there."""
    case = Case(test, "second")
    scenes = [place(scene_of(241 + k, 7, 5, 1), k) for k in range(4)]
    failing = tt.RING_BASE + 64
    tt.error_window(case, failing, failing + 63, tt.RESP_SLVERR, True, False)
    case.add("LATENCY 400 64")
    tt.setup(case, scenes, 4, armed=False)
    case.poll(tt.REG_STATUS, tt.STATUS_RING_HALTED, tt.STATUS_RING_HALTED, 20000)
    case.wait(2000)
    halted = tt.STATUS_RING_HALTED | tt.STATUS_CONTEXTS
    case.read(tt.REG_STATUS, tt.STATUS_RING_HALTED | (1 << 4), halted)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | tt.CODE_RD[tt.RESP_SLVERR])
    case.read(tt.REG_ERR_ADDR_LO, failing)
    case.read(tt.REG_ERR_RING_INDEX, 1, 0x1FFF)
    case.read(tt.REG_ERR_FRAME_ID, 0)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    case.stream(scenes[0].beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_RING_HALTED, halted)
    case.read(tt.REG_RING_HEAD, 1, 0x1FFF)
    case.read(tt.REG_FRAME_COUNT, 1)
    case.add("CYCLE restart")

    # Restart from the failed index
    case.write(tt.REG_CTRL, 0)
    case.write(tt.REG_RING_HEAD, 1)
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.wait(3000)
    gap = tt.flush_gap(*scenes)
    case.stream(tt.joined([(s, gap) for s in scenes[1:]]))
    tt.final_checks(case, 4, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()

    def check(output):
        marks = dict(line.split()[1:3] for line in output.splitlines()
                     if line.startswith("CYCLE "))
        restart = int(marks.get("restart", 0))
        fetches = []
        for line in output.splitlines():
            words = line.split()
            if len(words) > 6 and words[0] == "TRACE" and words[2] == "AR":
                address = int(words[6], 16)
                if tt.RING_BASE <= address < tt.RING_BASE + 4 * 64:
                    fetches.append((int(words[1]), (address - tt.RING_BASE) // 64))
        print("descriptor reads (cycle, index): %s, restart at %d" % (fetches, restart))
        return tt.status_order(case, output)
    return [(case, check)]


def test_gap_grow(test):
    """Paced Nr 128 then paced Nr 512 at a gap of exactly 8 x 128 + 64
    cycles, the flush of the frame before the gap, with TREADY held high."""
    case = Case(test, "grow")
    small = place(scene_of(231, 7, 5, 1, pace="paced"), 0)
    large = place(scene_of(232, 9, 5, 1, pace="paced"), 1, rwin_bank=1)
    tt.setup(case, [small, large], 2, load=[small, large])
    results = [case.expect(small), case.expect(large)]
    case.watch_status()
    case.stream(tt.joined([(small, None), (large, 8 * small.nr + 64)]))
    tt.final_checks(case, 2, tt.irq_of(results), discards=0)
    case.add("NOSTALL")
    case.compare_all()
    case.finish()
    return [(case, lambda output: tt.status_order(case, output))]


# ============================================================================
# Read and write error in one edge
# ============================================================================

# Cases of the error pair: response, edges from the write response to the
# read beat, and the seeds of the failing and the following frame
PAIR_CASES = (
    ("slverr_same_edge", tt.RESP_SLVERR, 0, (261, 262)),
    ("decerr_same_edge", tt.RESP_DECERR, 0, (263, 264)),
    ("read_first", tt.RESP_DECERR, -1, (265, 266)),
    ("write_first", tt.RESP_SLVERR, 1, (267, 268)),
)

# Doppler write-backs that pass before the paired one, so that the pass is
# under way and later cube reads are still to come
WRITEBACKS_BEFORE = 2


def pair_case(test, name, resp, offset, seeds):
    """A frame alone in the block (Nr 128, Nd 32, T 1, PMAP_EN) whose Doppler
    pass gets one cube read beat and one Doppler write-back response with
    the same error, `offset` edges apart, and then a frame that compares."""
    case = Case(test, name)
    bad = place(scene_of(seeds[0], 7, 5, 1), 0, pmap_en=1, cube_mant=0)
    good = place(scene_of(seeds[1], 7, 5, 1), 1)
    nr, nd, num_tx, r_tile, _ = layout.frame_sizes(bad.desc)
    rows = nr // r_tile * nd * num_tx
    cube = bases(bad)["cube"]
    last = cube + layout.region_sizes(bad.desc)["cube"] - 1
    case.add("ERRORPAIR %x %x %x %x %d %d %d" % (cube, last, cube, last, resp,
                                                 rows + WRITEBACKS_BEFORE, offset))
    tt.setup(case, [bad, good], 1)
    top_memory.failed(case, bad)
    good_result = case.expect(good)
    case.watch_status()
    case.stream(bad.beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    case.write(tt.REG_RING_TAIL, 2)
    case.stream(tt.joined([(good, tt.flush_gap(bad, good))]))
    top_memory.finish(case, 2, [good_result], [])
    path = top_memory.dump_status(case, bad, "f0")
    case.compare_all()
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        reads = bench.events(output, "pair_read")
        writes = bench.events(output, "pair_write")
        if len(reads) != 1 or len(writes) != 1:
            return fails + ["error pair given %d read and %d write responses, not one each" % (
                len(reads), len(writes))]
        read = ("read", int(reads[0][1]), int(reads[0][0], 16), int(reads[0][2]))
        write = ("write", int(writes[0][1]), int(writes[0][0], 16), int(writes[0][2]))
        given = top_memory.error_responses(output)
        print("error pair: read burst %x %s at edge %d, write burst %x %s at edge %d, %d error "
              "responses in all" % (read[2], read[1], read[3], write[2], write[1], write[3],
                                    len(given)))
        if read[3] - write[3] != offset:
            fails.append("read beat %d edges after the write response, not %d" % (
                read[3] - write[3], offset))
        if read[1] != resp or write[1] != resp or len(given) != 2:
            fails.append("%d error responses given, expected the pair alone, answered %d" % (
                len(given), resp))
        if not (cube <= read[2] <= last and cube <= write[2] <= last):
            fails.append("the pair lies outside the cube region %x to %x" % (cube, last))
        code, address = frame.memory_error([read, write])
        words = bench.dumped_words(path)
        if len(words) != top_memory.STATUS_WORDS:
            return fails + ["status record not dumped"]
        status = layout.unpack_status(words)
        seen = status["err_addr_lo"] | (status["err_addr_hi"] << 32)
        print("frame %04x status: code %02x (expected %02x), error address %x (expected %x)" % (
            status["frame_id"], status["status"], code, seen, address))
        if status["frame_id"] != bad.desc["frame_id"]:
            fails.append("status frame ID %04x, expected %04x" % (status["frame_id"],
                                                                  bad.desc["frame_id"]))
        if status["status"] != code or seen != address:
            fails.append("status code %02x and error address %x, expected %02x and %x" % (
                status["status"], seen, code, address))
        return fails
    return case, check


def test_err_same_cycle(test):
    """A cube read error and a Doppler write-back error of one frame received
    in one edge, with SLVERR and DECERR, and one edge apart either way."""
    return [pair_case(test, *fields) for fields in PAIR_CASES]


# ============================================================================
# Descriptors above a reduced build
# ============================================================================

# Sizes above the shared build, every other field legal
OVERSIZED = (dict(log2_nr=10), dict(log2_nr=11), dict(log2_nd=7), dict(log2_nd=9))


def bursts_outside(output, allowed):
    """Address handshakes of the bus trace that touch no byte range of
    `allowed`, as (cycle, kind, address, last byte)."""
    out = []
    for line in output.splitlines():
        words = line.split()
        if len(words) < 2 or words[0] != "TRACE" or words[2] not in ("AR", "AW"):
            continue
        address = int(words[words.index("addr") + 1], 16)
        end = address + 32 * (int(words[words.index("len") + 1]) + 1) - 1
        if not any(low <= address and end <= high for low, high in allowed):
            out.append((int(words[1]), words[2], address, end))
    return out


def test_size_reduced(test):
    """On the shared build, descriptors with LOG2_NR 10 and 11 and LOG2_ND 7
    and 9 between two legal frames in one ring pass. Each fails its checks,
    retires as CFG_ERROR in ring order and writes its status record alone.
    Its chirps arrive with no frame armed and are discarded, and the frame
    behind it is posted once they have gone."""
    variant = bench.SHARED
    sizes = dict(nr_max=variant.nr_max, nd_max=variant.nd_max)
    case = Case(test, "oversized")
    first = place(scene_of(271, 7, 5, 1), 0)
    oversized = []
    for index, fields in enumerate(OVERSIZED, 1):
        log2_nr, log2_nd = fields.get("log2_nr", 7), fields.get("log2_nd", 5)
        scene = place(scene_of(271 + index, log2_nr, log2_nd, 1, count=1), index)
        words = layout.pack_descriptor(scene.desc)
        require(not layout.check_descriptor(words),
                "%s fails the checks of the full-size build" % fields)
        fails = layout.check_descriptor(words, **sizes)
        require(fails, "%s passes the checks of the shared build" % fields)
        print("frame %d: %s" % (index, "; ".join(fails)))
        oversized.append(scene)
    last = place(scene_of(276, 9, 6, 1), len(OVERSIZED) + 1, rwin_bank=1, dwin_bank=1,
                 cal_bank=1)
    scenes = [first] + oversized + [last]
    results = [frame.run_scene(s, **sizes) for s in scenes]
    case.expect(first, results[0])
    for scene, result in zip(oversized, results[1:-1]):
        require(result.status["status"] == layout.STATUS_CODES["CFG_ERROR"],
                "the model does not fail frame %04x" % scene.desc["frame_id"])
        case.expect(scene, failed_result(scene, layout.pack_descriptor(scene.desc)))
    case.expect(last, results[-1])
    summary("first frame", results[0])
    summary("last frame", results[-1])
    chirps = sum(s.nd * s.num_tx for s in oversized)

    # The tail leaves out the last descriptor until the oversized frames'
    # chirps have been discarded, because an armed frame would take them
    case.ring(scenes, 3)
    case.tuning(first)
    case.rams(first)
    case.rams(last)
    case.watch_status()
    case.start(len(scenes) - 1)
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    gap = tt.flush_gap(first)
    case.stream(tt.joined([(first, None)] + [(s, gap) for s in oversized]))
    case.add("FRAMES %d %d" % (len(scenes) - 1, tt.FRAME_LIMIT))
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_DISCARD_COUNT, chirps)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (2 << 8), 0x800003FF)
    case.write(tt.REG_RING_TAIL, len(scenes))
    case.wait(2000)
    case.stream(tt.joined([(last, gap)]))
    tt.final_checks(case, len(scenes), tt.irq_of(results), discards=chirps)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (2 << 8), 0x800003FF)
    case.compare_all()
    case.finish()
    print("%d chirps of the oversized frames, all to be discarded" % chirps)

    # Addresses that the frames may touch: the ring, the regions of the two
    # legal frames, and the status record alone of each oversized one
    allowed = [(tt.RING_BASE, tt.RING_BASE + 64 * len(scenes) - 1)]
    for scene in (first, last):
        sizes_of = layout.region_sizes(scene.desc)
        allowed += [(base, base + sizes_of[name] - 1) for name, base in bases(scene).items()]
    writes_allowed = allowed[1:] + [(bases(s)["status"], bases(s)["status"] + 63)
                                    for s in oversized]

    def check(output):
        fails = tt.status_order(case, output)
        stray = [b for b in bursts_outside(output, writes_allowed) if b[1] == "AW"]
        stray += [b for b in bursts_outside(output, allowed) if b[1] == "AR"]
        traced = sum(1 for line in output.splitlines() if line.startswith("TRACE"))
        print("bus trace: %d handshakes, %d addresses outside the allowed regions" % (
            traced, len(stray)))
        if not traced:
            fails.append("no bus trace")
        for cycle, kind, address, end in stray[:10]:
            fails.append("%s at cycle %d to %x..%x, outside the legal frames' regions and the "
                         "oversized frames' status records" % (kind, cycle, address, end))
        return fails
    return [(case, check)]


TESTS = {
    "fetch_halt": test_fetch_halt,
    "gap_grow": test_gap_grow,
    "contexts_full": test_contexts_full,
    "address_edges": test_address_edges,
    "descriptor_edges": test_descriptor_edges,
    "err_same_cycle": test_err_same_cycle,
    "size_reduced": test_size_reduced,
}

# Tests whose checks read the bus trace
TRACED = ("fetch_halt", "size_reduced")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    parser.add_argument("--write-only", action="store_true",
                        help="write the case folders without running them")
    args = parser.parse_args()
    name = "top_" + args.test
    cases = TESTS[args.test](name)
    if args.write_only:
        return 0
    fails = bench.run_cases(name, cases, trace=args.trace or args.test in TRACED)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
