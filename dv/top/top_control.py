#!/usr/bin/env python3
# ============================================================================
# top_control.py : register and ring tests of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_control.py TEST

Writes the case folders of TEST under build/top/TEST, runs them on the shared
testbench build and prints PASS or FAIL.
"""
import argparse
import dataclasses
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import Case, bases, place, scene_of  # noqa: E402

import bench  # noqa: E402
import kr_scene  # noqa: E402
from kr_model import frame, layout, vectors  # noqa: E402

# ============================================================================
# Registers
# ============================================================================

REG_VERSION = 0x004
REG_IRQ_ENABLE = 0x034
REG_SHADOW_COMMIT = 0x040
VERSION_VALUE = 0x00010100
STATUS_COMMIT_PENDING = 1 << 8
STATUS_LOW = 0x1FF
INDEX_MASK = 0x1FFF
TUNING = kr_scene.scene.TUNING_REGS
BIT_DONE, BIT_ERROR = 0, 2

# Reset values of the register map, with the mask of defined bits
RESET_VALUES = (
    (tt.REG_ID, tt.ID_VALUE, 0xFFFFFFFF),
    (REG_VERSION, VERSION_VALUE, 0xFFFFFFFF),
    (tt.REG_CTRL, 0, 0x3),
    (tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW),
    (tt.REG_RING_BASE_LO, 0, 0xFFFFF000),
    (tt.REG_RING_BASE_HI, 0, 0xFF),
    (tt.REG_RING_SIZE, 1, 0xF),
    (tt.REG_RING_TAIL, 0, INDEX_MASK),
    (tt.REG_RING_HEAD, 0, INDEX_MASK),
    (tt.REG_IRQ_STATUS, 0, 0x7),
    (REG_IRQ_ENABLE, 0x7, 0x7),
    (REG_SHADOW_COMMIT, 0, 0x1),
    (tt.REG_ERR_STATUS, 0, 0x800003FF),
    (tt.REG_ERR_ADDR_LO, 0, 0xFFFFFFFF),
    (tt.REG_ERR_ADDR_HI, 0, 0xFF),
    (tt.REG_ERR_RING_INDEX, 0, INDEX_MASK),
    (tt.REG_ERR_FRAME_ID, 0, 0x8000FFFF),
    (tt.REG_DISCARD_COUNT, 0, 0xFFFFFFFF),
    (tt.REG_FRAME_COUNT, 0, 0xFFFFFFFF),
    (tt.REG_RAM_CTRL, 0, 0x3FFF000F),
) + tuple((offset, reset, 0xFFFFFFFF) for offset, reset in TUNING.values())

# Defined bits of the shadow registers
TUNING_WIDTH = {"DC_SHIFT": 0xF, "FRAME_GAP": 0xFFFF, "CHIRP_TIMEOUT": 0xFFFFFF,
                "INTF_THRESH": 0xFFFF, "INTF_TAPER": 0xFF, "CFAR_SCALE_D": 0xFFFF,
                "CFAR_SCALE_R": 0xFFFF, "REFINE_THRESH": 0xFFFF, "ORDER_THRESH": 0xFFFF,
                "MUSIC_STEP": 0xFFFF, "JAC_CTRL": 0xF1F}

# Addresses that the map leaves undefined, and aliases of defined ones in the
# upper address bits
UNDEFINED = (0x024, 0x028, 0x02C, 0x038, 0x03C, 0x070, 0x07C, 0x09C, 0x0FC, 0x108,
             0x200, 0x1008, 0x4030, 0x8094, 0xFFFC)


# ============================================================================
# Helpers
# ============================================================================

def tiny(seed, index, **fields):
    """Small frame (Nr 128, Nd 32, T 1) at the regions of ring position index."""
    return place(scene_of(seed, 7, 5, 1), index, **fields)


def read_error(case, offset, value=0, mask=0xFFFFFFFF):
    case.add("RX %03x %08x %08x" % (offset, value, mask))


def strobed(case, offset, data, strobes):
    case.add("XS %03x %08x %x" % (offset, data, strobes))


def timed_on_response(case, offset, data, burst, bit, shift=0, refused=False):
    """APB write that ends in the edge at which `bit` of IRQ_STATUS is set
    by the response of the write at `burst`, plus shift. With `refused` it
    must answer PSLVERR."""
    case.add("%s %03x %08x %x %d %d" % ("XB" if refused else "WB", offset, data, burst, bit,
                                        shift))


def timed_on_mark(case, offset, data, bit, shift=0):
    case.add("WM %03x %08x %d %d" % (offset, data, bit, shift))


def slot_file(case, scenes, log2_entries, first_index, base=tt.RING_BASE):
    """LOAD of descriptors placed at ring indices first_index onwards."""
    name = case.file_name("slots")
    with open(os.path.join(case.dir, name), "w"):
        pass
    for offset, scene in enumerate(scenes):
        slot = (first_index + offset) % (1 << log2_entries)
        part = os.path.join(case.dir, "part.tmp")
        vectors.write_mem(part, base + 64 * slot,
                          layout.words_to_bytes(layout.pack_descriptor(scene.desc)))
        with open(part) as src, open(os.path.join(case.dir, name), "a") as dst:
            dst.write(src.read())
        os.remove(part)
    case.add("LOAD %s" % name)


def event_cycles(output, kind, *match):
    """Cycles (last field) of "EVENT kind ..." lines whose leading fields
    equal match."""
    out = []
    for fields in bench.events(output, kind):
        if list(fields[:len(match)]) == [str(m) for m in match]:
            out.append(int(fields[-1]))
    return out


def timed_writes(output):
    """(register, target edge, completion edge) of every timed write."""
    return [(int(f[0], 16), int(f[1]), int(f[2])) for f in bench.events(output, "timed_write")]


def lone_chirp(gap):
    """One chirp-start beat on each port after gap idle cycles."""
    beat = kr_scene.Beats([gap], [kr_scene.axis.tuser(1, 0, 0)], [[1, 2, 3, 4]])
    return [beat, beat]


def failed_status(case, scene):
    """Expect files of a frame whose status write answers SLVERR, so the
    status record stays unwritten."""
    model = frame.run_scene(scene)
    regions = dict(model.regions)
    del regions["status"]
    case.expect(scene, dataclasses.replace(model, regions=regions))
    address = bases(scene)["status"]
    tt.error_window(case, address, address + 63, tt.RESP_SLVERR, False, True)
    return model


def failing(seed, index):
    """Small frame whose descriptor fails its checks, so it retires with
    CFG_ERROR and needs no input."""
    scene = tiny(seed, index, train_d=2, rank_d=10)
    if not layout.check_descriptor(layout.pack_descriptor(scene.desc)):
        raise SystemExit("FAIL descriptor %d passes the model's checks" % index)
    return scene


def cycle_marks(output):
    """Cycles of the "CYCLE label cycle" lines, by label."""
    marks = {}
    for line in output.splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "CYCLE":
            marks[words[1]] = int(words[2])
    return marks


# ============================================================================
# Tests
# ============================================================================

def test_reg_access(test):
    """Reset values, undefined addresses, RO writes, write strobes, reserved
    bits and the ring registers' write rules, with no frame."""
    case = Case(test, "map")
    for offset, value, mask in RESET_VALUES:
        case.read(offset, value, mask)

    # Undefined addresses answer PSLVERR, read zero and change nothing
    for offset in UNDEFINED:
        read_error(case, offset)
        case.refused(offset, 0xFFFFFFFF)
    case.read(tt.REG_CTRL, 0, 0x3)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)
    case.read(tt.REG_DISCARD_COUNT, 0)

    # Writes of RO registers have no effect
    read_only = (tt.REG_ID, REG_VERSION, tt.REG_STATUS, tt.REG_ERR_ADDR_LO, tt.REG_ERR_ADDR_HI,
                 tt.REG_ERR_RING_INDEX, tt.REG_ERR_FRAME_ID, tt.REG_FRAME_COUNT)
    for offset, value, mask in RESET_VALUES:
        if offset in read_only:
            case.write(offset, 0xFFFFFFFF ^ value)
            case.read(offset, value, mask)

    # Partial strobes answer PSLVERR with no effect
    for offset, data, strobes in ((tt.REG_CTRL, 1, 0x1), (REG_IRQ_ENABLE, 0, 0x0),
                                  (tt.REG_RING_BASE_LO, 0xABCDE000, 0xE),
                                  (TUNING["FRAME_GAP"][0], 0x1234, 0x3),
                                  (REG_SHADOW_COMMIT, 1, 0x1)):
        strobed(case, offset, data, strobes)
    case.read(tt.REG_CTRL, 0, 0x3)
    case.read(REG_IRQ_ENABLE, 0x7, 0x7)
    case.read(tt.REG_RING_BASE_LO, 0)
    case.read(TUNING["FRAME_GAP"][0], TUNING["FRAME_GAP"][1])
    case.read(tt.REG_STATUS, 0, STATUS_COMMIT_PENDING)

    # Reserved bits read zero; shadow reads return the shadow value
    case.write(REG_IRQ_ENABLE, 0xFFFFFFFF)
    case.read(REG_IRQ_ENABLE, 0x7)
    case.write(tt.REG_RING_BASE_LO, 0xFFFFFFFF)
    case.read(tt.REG_RING_BASE_LO, 0xFFFFF000)
    case.write(tt.REG_RING_BASE_HI, 0xFFFFFFFF)
    case.read(tt.REG_RING_BASE_HI, 0xFF)
    case.write(tt.REG_RAM_CTRL, 0xFFFFFFFF)
    case.read(tt.REG_RAM_CTRL, 0x3FFF000F)
    for name, width in TUNING_WIDTH.items():
        if name == "JAC_CTRL":
            continue
        case.write(TUNING[name][0], 0xFFFFFFFF)
        case.read(TUNING[name][0], width)

    # JAC_CTRL refuses an iteration count outside 4 to 27
    jac_ctrl = TUNING["JAC_CTRL"][0]
    case.write(jac_ctrl, 0xFFFFFFFB)
    case.read(jac_ctrl, 0xF1B)
    for iterations in (0, 3, 28, 31):
        case.refused(jac_ctrl, (6 << 8) | iterations)
        case.read(jac_ctrl, 0xF1B)
    case.write(jac_ctrl, 0x004)
    case.read(jac_ctrl, 0x004)
    case.read(tt.REG_STATUS, 0, STATUS_COMMIT_PENDING)

    # DISCARD_COUNT is cleared by any write
    case.write(tt.REG_DISCARD_COUNT, 0x12345678)
    case.read(tt.REG_DISCARD_COUNT, 0)

    # Ring registers refuse writes while ENABLE is set
    case.write(tt.REG_RING_BASE_LO, 0x00002000)
    case.write(tt.REG_RING_BASE_HI, 0)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.refused(tt.REG_RING_BASE_LO, 0x00005000)
    case.refused(tt.REG_RING_BASE_HI, 0x00000001)
    case.refused(tt.REG_RING_SIZE, 3)
    case.refused(tt.REG_RING_HEAD, 1)
    case.read(tt.REG_RING_BASE_LO, 0x00002000)
    case.read(tt.REG_RING_BASE_HI, 0, 0xFF)
    case.read(tt.REG_RING_SIZE, 1, 0xF)
    case.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    case.write(tt.REG_CTRL, 0)

    # RING_TAIL against the ring size, ENABLE clear so nothing is fetched
    case.refused(tt.REG_RING_TAIL, 3)
    case.read(tt.REG_RING_TAIL, 0, INDEX_MASK)
    case.write(tt.REG_RING_TAIL, 2)
    case.read(tt.REG_RING_TAIL, 2, INDEX_MASK)
    case.write(tt.REG_RING_TAIL, 0)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)

    # Indices at or above 2^(LOG2_ENTRIES+1), and RING_HEAD writes that
    # would leave more than 2^LOG2_ENTRIES entries against the tail
    case.refused(tt.REG_RING_TAIL, 4)
    case.refused(tt.REG_RING_TAIL, 6)
    case.read(tt.REG_RING_TAIL, 0, INDEX_MASK)
    case.write(tt.REG_RING_TAIL, 2)
    case.refused(tt.REG_RING_HEAD, 3)
    case.refused(tt.REG_RING_HEAD, 4)
    case.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    case.write(tt.REG_RING_HEAD, 2)
    case.read(tt.REG_RING_HEAD, 2, INDEX_MASK)

    # ERR_STATUS CODE and CLASS ignore writes; a SHADOW_COMMIT write of 0
    # leaves a pending commit
    case.write(tt.REG_ERR_STATUS, 0x7FFFFFFF)
    case.read(tt.REG_ERR_STATUS, 0, 0x800003FF)
    case.write(REG_SHADOW_COMMIT, 1)
    case.write(REG_SHADOW_COMMIT, 0)
    case.read(REG_SHADOW_COMMIT, 1, 0x1)
    case.read(tt.REG_STATUS, STATUS_COMMIT_PENDING, STATUS_COMMIT_PENDING)
    case.finish()
    return [(case, None)]


def test_irq_w1c(test):
    """W1C of IRQ_STATUS.DONE in the edge where a frame's DONE is set, first
    with DONE clear before it and then with DONE still set from the frame
    before."""
    case = Case(test, "done_w1c")
    scenes = [tiny(200 + k, k) for k in range(3)]
    tt.setup(case, scenes, 3)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    status = [bases(s)["status"] for s in scenes]

    # Frame 0 measures the response-to-DONE latency
    case.stream(scenes[0].beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    case.write(tt.REG_IRQ_STATUS, tt.IRQ_DONE)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)

    # Frame 1: W1C meets the set with DONE clear
    case.stream(tt.joined([(scenes[1], tt.flush_gap(*scenes))]))
    timed_on_response(case, tt.REG_IRQ_STATUS, tt.IRQ_DONE, status[1], BIT_DONE)
    case.wait(16)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_DONE, 0x7)
    case.add("IRQ %x" % tt.IRQ_DONE)

    # Frame 2: W1C meets the set with DONE still set
    case.stream(tt.joined([(scenes[2], tt.flush_gap(*scenes))]))
    timed_on_response(case, tt.REG_IRQ_STATUS, tt.IRQ_DONE, status[2], BIT_DONE)
    case.wait(16)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_DONE, 0x7)
    tt.final_checks(case, 3, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        responses = [event_cycles(output, "bresp", "%010x" % a) for a in status]
        sets = event_cycles(output, "irq_set", BIT_DONE)
        clears = event_cycles(output, "irq_clear", BIT_DONE)
        writes = timed_writes(output)
        print("status responses %s, DONE set %s, DONE cleared %s, timed writes %s" % (
            responses, sets, clears, writes))
        if any(len(r) != 1 for r in responses) or len(writes) != 2 or not sets:
            return fails + ["missing response, DONE or timed-write events"]
        latency = sets[0] - responses[0][0]
        for frame_index, (_, target, done) in zip((1, 2), writes):
            if done != target or target != responses[frame_index][0] + latency:
                fails.append("frame %d: timed write ended at edge %d, the DONE set is due at "
                             "edge %d, so the collision was not made" % (
                                 frame_index, done, responses[frame_index][0] + latency))
        first, second = writes[0][1], writes[1][1]
        if first not in sets:
            fails.append("frame 1: W1C in the DONE set edge %d lost the new DONE (sets %s)" % (
                first, sets))
        late = [c for c in clears if c >= second - 2]
        if late:
            fails.append("frame 2: o_irq_done fell at edge %s around the W1C in the DONE "
                         "set edge %d" % (late, second))
        return fails
    return [(case, check)]


def test_err_clear(test):
    """ERR_STATUS.VALID cleared in the edge where a second status-write
    error is captured, a third error while VALID is set, then a descriptor
    fetch error and a status-write error captured in one edge."""
    case = Case(test, "valid_clear")
    scenes = [tiny(210 + k, k) for k in range(4)]
    tt.setup(case, scenes, 3)
    results = [failed_status(case, s) for s in scenes]
    case.watch_status()
    status = [bases(s)["status"] for s in scenes]
    ids = [s.desc["frame_id"] for s in scenes]

    def error_regs(index):
        case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (1 << 8) | tt.CODE_WR[tt.RESP_SLVERR],
                  0x800003FF)
        case.read(tt.REG_ERR_ADDR_LO, status[index] & 0xFFFFFFFF)
        case.read(tt.REG_ERR_ADDR_HI, status[index] >> 32, 0xFF)
        case.read(tt.REG_ERR_RING_INDEX, index, INDEX_MASK)
        case.read(tt.REG_ERR_FRAME_ID, tt.ERR_KNOWN | ids[index], tt.ERR_KNOWN | 0xFFFF)

    def fetch_regs(index):
        case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | tt.CODE_RD[tt.RESP_SLVERR], 0x800003FF)
        case.read(tt.REG_ERR_ADDR_LO, tt.RING_BASE + 64 * (index % 4))
        case.read(tt.REG_ERR_ADDR_HI, 0, 0xFF)
        case.read(tt.REG_ERR_RING_INDEX, index, INDEX_MASK)
        case.read(tt.REG_ERR_FRAME_ID, 0, tt.ERR_KNOWN)
        case.read(tt.REG_STATUS, tt.STATUS_RING_HALTED, tt.STATUS_RING_HALTED)

    # Frame 0 captures CLASS 1 and measures the response-to-ERROR latency
    case.stream(scenes[0].beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    error_regs(0)
    case.write(tt.REG_IRQ_STATUS, 0x7)

    # Frame 1: VALID clear meets the capture
    case.stream(tt.joined([(scenes[1], tt.flush_gap(*scenes))]))
    timed_on_response(case, tt.REG_ERR_STATUS, tt.ERR_VALID, status[1], BIT_ERROR)
    case.add("FRAMES 2 %d" % tt.FRAME_LIMIT)
    error_regs(1)

    # Frame 2: an error while VALID is set only raises the interrupt
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.stream(tt.joined([(scenes[2], tt.flush_gap(*scenes))]))
    case.add("FRAMES 3 %d" % tt.FRAME_LIMIT)
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_DONE | tt.IRQ_ERROR, 0x7)
    error_regs(1)

    # Fetch error of index 3 alone measures the tail-write-to-ERROR latency
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    tt.error_window(case, tt.RING_BASE + 192, tt.RING_BASE + 255, tt.RESP_SLVERR, True, False)
    case.add("MARK")
    case.write(tt.REG_RING_TAIL, 4)
    case.poll(tt.REG_STATUS, tt.STATUS_RING_HALTED, tt.STATUS_RING_HALTED, 20000)
    fetch_regs(3)

    # Restart at index 3; frame 3's status error meets the fetch error of index 4
    case.write(tt.REG_CTRL, 0)
    case.write(tt.REG_RING_HEAD, 3)
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.wait(500)
    case.add("LATENCY 64 400")
    case.stream(tt.joined([(scenes[3], tt.flush_gap(*scenes))]))
    tt.error_window(case, tt.RING_BASE, tt.RING_BASE + 63, tt.RESP_SLVERR, True, False)
    case.add("WBM %03x %08x %x %d 0" % (tt.REG_RING_TAIL, 5, status[3], BIT_ERROR))
    case.add("FRAMES 4 %d" % tt.FRAME_LIMIT)
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    fetch_regs(4)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE | tt.STATUS_RING_HALTED, 0xFF)
    case.read(tt.REG_FRAME_COUNT, 4)
    case.read(tt.REG_RING_HEAD, 4, INDEX_MASK)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_DONE | tt.IRQ_ERROR, 0x7)
    case.read(tt.REG_DISCARD_COUNT, 0)
    case.compare_all()
    for index in range(4):
        case.add("COMPARE %s" % case.zero_words(status[index], 16, "status_unwritten"))
    case.finish()
    print("model status of the frames: %s" % [r.status["status"] for r in results])

    def check(output):
        fails = tt.status_order(case, output)
        responses = [event_cycles(output, "bresp", "%010x" % a) for a in status]
        sets = event_cycles(output, "irq_set", BIT_ERROR)
        marks = event_cycles(output, "mark")
        writes = timed_writes(output)
        print("status responses %s, ERROR set %s, mark %s, timed writes %s" % (
            responses, sets, marks, writes))
        if any(len(r) != 1 for r in responses) or len(writes) != 2 or len(marks) != 1:
            return fails + ["missing response, mark or timed-write events"]
        _, target, done = writes[0]
        if done != target or target not in sets:
            fails.append("timed VALID clear ended at edge %d, ERROR sets at %s, so the "
                         "collision was not made" % (done, sets))
        latency = sets[0] - responses[0][0]
        fetch = [c for c in sets if c > marks[0]]
        if not fetch:
            return fails + ["no ERROR set after the mark"]
        both = responses[3][0] + latency
        _, target, done = writes[1]
        if done != target or target + fetch[0] - marks[0] - 3 != both or both not in sets:
            fails.append("tail write ended at edge %d, so its fetch error is due at edge %d, "
                         "and the status error at %d (ERROR sets %s)" % (
                             done, target + fetch[0] - marks[0] - 3, both, sets))
        return fails
    return [(case, check)]


def test_discard(test):
    """DISCARD_COUNT and the CLASS 2 error with no frame armed, its clear in
    the edge of a discard, then an armed frame that counts nothing."""
    case = Case(test, "no_frame")
    scene = tiny(220, 0)
    case.ring([scene], 2)
    case.tuning(scene)
    case.rams(scene)

    # ENABLE clear: each chirp start is discarded
    case.add("MARK")
    case.stream(lone_chirp(300), "lone")
    case.wait(400)
    case.read(tt.REG_DISCARD_COUNT, 1)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_ERROR, 0x7)
    case.add("IRQ %x" % tt.IRQ_ERROR)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (2 << 8), 0x800003FF)
    case.read(tt.REG_ERR_ADDR_LO, 0)
    case.read(tt.REG_ERR_ADDR_HI, 0, 0xFF)
    case.read(tt.REG_ERR_RING_INDEX, 0, INDEX_MASK)
    case.read(tt.REG_ERR_FRAME_ID, 0, tt.ERR_KNOWN)
    for _ in range(3):
        case.stream(lone_chirp(300), "lone")
        case.wait(400)
    case.read(tt.REG_DISCARD_COUNT, 4)
    case.write(tt.REG_DISCARD_COUNT, 0xFFFFFFFF)
    case.read(tt.REG_DISCARD_COUNT, 0)

    # ENABLE set, ring empty; VALID still set, so only the interrupt rises
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.write(tt.REG_IRQ_STATUS, tt.IRQ_ERROR)
    case.add("MARK")
    case.stream(lone_chirp(300), "lone")
    case.wait(400)
    case.read(tt.REG_DISCARD_COUNT, 1)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_ERROR, 0x7)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | (2 << 8), 0x800003FF)
    case.read(tt.REG_FRAME_COUNT, 0)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE | STATUS_COMMIT_PENDING, STATUS_LOW)

    # Clear in the edge of the next discard: the count reads 1
    case.write(tt.REG_IRQ_STATUS, tt.IRQ_ERROR)
    case.add("MARK")
    case.stream(lone_chirp(300), "lone")
    timed_on_mark(case, tt.REG_DISCARD_COUNT, 0, BIT_ERROR)
    case.wait(100)
    case.read(tt.REG_DISCARD_COUNT, 1)

    # An armed frame after a gap: nothing more is counted
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.write(tt.REG_RING_TAIL, 1)
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    result = case.expect(scene)
    case.stream(scene.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=1)
    case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)
    case.compare_all()
    case.finish()

    def check(output):
        marks = event_cycles(output, "mark")
        sets = event_cycles(output, "irq_set", BIT_ERROR)
        writes = timed_writes(output)
        print("marks %s, ERROR set %s, timed writes %s" % (marks, sets, writes))
        if len(marks) != 3 or len(writes) != 1:
            return ["missing mark or timed-write events"]
        _, target, done = writes[0]
        if done != target or target not in sets:
            return ["timed DISCARD_COUNT clear ended at edge %d, ERROR sets at %s, so the "
                    "collision was not made" % (done, sets)]
        if target - marks[2] != sets[1] - marks[1]:
            return ["discard latency changed between marks: %d and %d" % (
                sets[1] - marks[1], target - marks[2])]
        return []
    return [(case, check)]


def test_shadow_commit(test):
    """A commit while a frame acquires takes effect at the next frame start,
    copies shadow writes made after it, and the next frame starts under the
    old FRAME_GAP."""
    case = Case(test, "in_flight")
    first = tiny(230, 0)
    tuned = dict(CFAR_SCALE_D=0x1800, CFAR_SCALE_R=0x1400, DC_SHIFT=4, FRAME_GAP=40000)
    second = place(scene_of(231, 7, 5, 1, tuning=tuned, lead_gap=300), 1)
    tt.setup(case, [first, second], 2)
    results = [case.expect(first), case.expect(second)]

    # The late CFAR_SCALE_R write and the bank itself must change the output
    at_commit = dict(tuned, CFAR_SCALE_R=first.tuning["CFAR_SCALE_R"])
    stale = frame.run_scene(place(scene_of(231, 7, 5, 1, tuning=at_commit, lead_gap=300), 1))
    old_bank = frame.run_scene(place(scene_of(231, 7, 5, 1, lead_gap=300), 1))
    print("second frame detections: %d with the copied bank, %d without the late write, "
          "%d with the first bank" % (results[1].status["detections"],
                                      stale.status["detections"],
                                      old_bank.status["detections"]))
    if stale.status["detections"] == results[1].status["detections"] or \
            old_bank.regions["cube"][1] == results[1].regions["cube"][1]:
        raise SystemExit("FAIL the committed bank does not change the second frame")
    case.watch_status()

    # Commit of the first frame's bank clears at its start
    case.stream(first.beats)
    case.poll(tt.REG_STATUS, tt.STATUS_ACQUIRING, tt.STATUS_ACQUIRING)
    case.read(tt.REG_STATUS, 0, STATUS_COMMIT_PENDING)
    case.read(REG_SHADOW_COMMIT, 0, 0x1)

    # New bank committed in flight, CFAR_SCALE_R written after the commit
    for name, value in tuned.items():
        if name != "CFAR_SCALE_R":
            case.write(TUNING[name][0], value)
    case.write(REG_SHADOW_COMMIT, 1)
    case.write(REG_SHADOW_COMMIT, 1)
    case.write(TUNING["CFAR_SCALE_R"][0], tuned["CFAR_SCALE_R"])
    case.read(tt.REG_STATUS, STATUS_COMMIT_PENDING, STATUS_COMMIT_PENDING)
    case.read(REG_SHADOW_COMMIT, 1, 0x1)
    case.read(TUNING["FRAME_GAP"][0], tuned["FRAME_GAP"])
    case.poll(tt.REG_STATUS, 0, tt.STATUS_ACQUIRING)
    case.read(tt.REG_STATUS, STATUS_COMMIT_PENDING, STATUS_COMMIT_PENDING)

    # Second frame after a gap far below the committed FRAME_GAP
    case.stream(tt.joined([(second, tt.flush_gap(first, second))]))
    case.poll(tt.REG_STATUS, tt.STATUS_ACQUIRING, tt.STATUS_ACQUIRING, 50000)
    case.read(tt.REG_STATUS, 0, STATUS_COMMIT_PENDING)
    tt.final_checks(case, 2, tt.irq_of(results), discards=0)
    case.compare_all()
    case.finish()
    return [(case, lambda output: tt.status_order(case, output))]


# Shifts of timed shadow and SHADOW_COMMIT writes from the frame-start edge,
# which the interface specification puts START_LATENCY edges after the edge
# that accepts the first chirp-start beat on both ports
START_LATENCY = 5
START_SHIFTS = (-2, -1, 0, 1, 2)
PENDING_SHIFTS = (-1, 0, 1)

# DC_SHIFT values of the banks, each giving its own cube rows
DC_VALUES = (0, 2, 6)
DUMP_WORDS = 64

# Stream timing of the testbench, checked by the beat_timing case. The first
# beat of a stream loaded at edge c with a lead gap of g is accepted at edge
# c + g + STREAM_DELAY, and SENT prints SENT_DELAY edges after the accept.
STREAM_LEAD = 40
STREAM_DELAY = 1
SENT_DELAY = 1
SENT_BEAT = 16
APB_EDGES = 3


def short_frame(base, index, dc_shift):
    """Frame of one chirp, which then ends MISSING at the chirp timeout."""
    beats = []
    for port in base.beats:
        cut = port.edited(delete=range(2 * base.nr, len(port)), gap={0: STREAM_LEAD})
        beats.append(cut)
    scene = dataclasses.replace(base, beats=beats,
                                tuning=dict(base.tuning, DC_SHIFT=dc_shift))
    return place(scene, index)


def test_shadow_sweep(test):
    """Shadow register and SHADOW_COMMIT writes swept over the frame-start
    edge, with the bank that each frame took found from its cube rows."""
    timing = Case(test, "beat_timing")
    timing.write(REG_IRQ_ENABLE, 0x7)
    timing.add("CYCLE stream_0")
    timing.stream(lone_chirp(STREAM_LEAD), "lone")
    timing.add("SENT 1 1000")
    timing.wait(50)
    timing.read(tt.REG_DISCARD_COUNT, 1)
    timing.finish()

    def timing_check(output):
        marks = cycle_marks(output)
        last = bench.events(output, "last_beat")
        if "stream_0" not in marks or "sent_1" not in marks or not last:
            return ["missing CYCLE or last_beat events"]
        accept = int(last[0][0])
        delays = (accept - marks["stream_0"] - STREAM_LEAD, marks["sent_1"] - accept)
        print("beat accepted %d edges after the lead gap, SENT prints %d edges after the "
              "accept" % delays)
        if delays != (STREAM_DELAY, SENT_DELAY):
            return ["stream timing of the testbench is %d and %d edges, the test aims with "
                    "%d and %d" % (delays + (STREAM_DELAY, SENT_DELAY))]
        return []

    # Every frame is one chirp of the same scene on a DC offset and ends
    # MISSING, and the DC_SHIFT it captured shows in its cube rows
    tuned = dict(CHIRP_TIMEOUT=600, DC_SHIFT=DC_VALUES[0])
    base = scene_of(290, 7, 5, 1, tuning=tuned, dc=complex(1500, -800))
    rows = {}
    for value in DC_VALUES:
        result = frame.run_scene(short_frame(base, 0, value))
        if result.status["status"] != layout.STATUS_CODES["MISSING"]:
            raise SystemExit("FAIL the model gives status %#x for a one-chirp frame" %
                             result.status["status"])
        rows[value] = tuple(np.frombuffer(result.regions["cube"][1], dtype=np.uint32)
                            [:DUMP_WORDS].tolist())
    if len(set(rows.values())) != len(DC_VALUES):
        raise SystemExit("FAIL the DC_SHIFT values do not give distinct cube rows")

    # Points: (kind, shift, pending before). A commit point starts from a
    # frame that copies a known bank, and is followed by a frame that shows
    # whether the commit is still pending after the start.
    points = [("shadow", shift, True) for shift in START_SHIFTS]
    points += [("commit", shift, False) for shift in START_SHIFTS]
    points += [("commit", shift, True) for shift in PENDING_SHIFTS]
    frames = 1 + len(points) + 2 * sum(kind == "commit" for kind, _, _ in points)
    log2_entries = max(1, (frames - 1).bit_length())
    known, first, second = DC_VALUES

    case = Case(test, "start_edge")
    scenes = []
    sent = [0]
    dc_reg = TUNING["DC_SHIFT"][0]

    def run_frame(value, timed=None):
        """One frame expected with DC_SHIFT value, and a timed write
        (register, data, shift) aimed at its start edge."""
        index = len(scenes)
        scene = short_frame(base, index, value)
        scenes.append(scene)
        case.add("CYCLE stream_%d" % index)
        case.stream(scene.beats)
        if timed is not None:
            register, data, shift = timed
            case.wait(STREAM_LEAD + STREAM_DELAY + START_LATENCY + shift - APB_EDGES)
            case.add("CYCLE write_%d" % index)
            case.write(register, data)
        sent[0] += len(scene.beats[0])
        case.add("SENT %d 5000" % (sent[0] - len(scene.beats[0]) + SENT_BEAT))
        return index

    def pending(state):
        case.add("SHOW %03x" % tt.REG_STATUS)
        case.read(tt.REG_STATUS, STATUS_COMMIT_PENDING if state else 0, STATUS_COMMIT_PENDING)
        case.read(REG_SHADOW_COMMIT, int(state), 0x1)

    def retired():
        case.add("FRAMES %d %d" % (len(scenes), tt.FRAME_LIMIT))

    # Ring of every frame, first bank committed before the first start
    ring_scenes = [short_frame(base, k, known) for k in range(frames)]
    case.ring(ring_scenes, log2_entries)
    case.tuning(ring_scenes[0])
    case.rams(ring_scenes[0])
    for scene in ring_scenes:
        case.add("WATCH %x" % bases(scene)["status"])
    case.start(frames)
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    run_frame(known)
    pending(False)
    retired()

    aimed = []
    for kind, shift, before in points:

        # Shadow write of the second value over a pending commit of the first
        if kind == "shadow":
            case.write(dc_reg, first)
            case.write(REG_SHADOW_COMMIT, 1)
            index = run_frame(second if shift < 0 else first, (dc_reg, second, shift))
            aimed.append((index, kind, shift, before, False, None))
            pending(False)
            case.read(dc_reg, second, 0xF)
            retired()
            continue

        # Known bank copied by a frame of its own
        case.write(dc_reg, known)
        case.write(REG_SHADOW_COMMIT, 1)
        run_frame(known)
        pending(False)
        retired()

        # Commit with the first value in the shadow bank, then the second
        # value written, which only a commit still pending copies
        case.write(dc_reg, first)
        if before:
            case.write(REG_SHADOW_COMMIT, 1)
        still = shift >= 0
        taken = first if before or shift < 0 else known
        index = run_frame(taken, (REG_SHADOW_COMMIT, 1, shift))
        pending(still)
        case.write(dc_reg, second)
        retired()
        aimed.append((index, kind, shift, before, still, run_frame(second if still else taken)))
        pending(False)
        retired()

    results = [case.expect(s) for s in scenes]
    tt.final_checks(case, frames, tt.irq_of(results), discards=0)
    case.compare_all()
    for index, *_, follow in aimed:
        for number in (index, follow):
            if number is not None:
                case.add("DUMP %x %d cube_%d.txt" % (bases(scenes[number])["cube"], DUMP_WORDS,
                                                     number))
    case.finish()

    def taken_value(number):
        words = tuple(bench.dumped_words(os.path.join(case.dir, "cube_%d.txt" % number)))
        found = [value for value, row in rows.items() if row == words]
        return str(found[0]) if found else "?"

    def check(output):
        fails = tt.status_order(case, output)
        marks = cycle_marks(output)
        shown = [int(fields[1], 16) & STATUS_COMMIT_PENDING != 0
                 for fields in bench.events(output, "register")]
        if len(shown) != len(scenes):
            return fails + ["%d STATUS reads shown for %d frames" % (len(shown), len(scenes))]
        print("DC_SHIFT of each frame and COMMIT_PENDING after its start, expected/seen")
        print("point   shift pending  start   write end  frame  pending  next frame")
        for index, kind, shift, before, still, follow in aimed:
            base_beats = sum(len(s.beats[0]) for s in scenes[:index])
            names = ("stream_%d" % index, "write_%d" % index,
                     "sent_%d" % (base_beats + SENT_BEAT))
            if any(n not in marks for n in names):
                fails.append("frame %d: missing CYCLE marks" % index)
                continue
            aimed_start = marks[names[0]] + STREAM_LEAD + STREAM_DELAY + START_LATENCY
            start = marks[names[2]] - (SENT_BEAT - 1) - SENT_DELAY + START_LATENCY
            end = marks[names[1]] + APB_EDGES
            expected = scenes[index].tuning["DC_SHIFT"]
            seen = taken_value(index)
            after = "%d/%d" % (still, shown[index])
            nxt = "-" if follow is None else "%d/%s" % (scenes[follow].tuning["DC_SHIFT"],
                                                       taken_value(follow))
            print("%-7s %+5d %-7s  %6d  %9d  %d/%s    %s      %s" % (
                kind, shift, "set" if before else "clear", start, end, expected, seen, after,
                nxt))
            if start != aimed_start:
                fails.append("frame %d: frame start at edge %d, aimed at %d" % (
                    index, start, aimed_start))
            if end - start != shift:
                fails.append("frame %d: %s write ended %d edges from the start, aimed at %d" % (
                    index, kind, end - start, shift))
        return fails

    if frames != len(scenes):
        raise SystemExit("FAIL %d frames run, %d in the ring" % (len(scenes), frames))
    return [(timing, timing_check), (case, check)]

def test_ring_wrap(test):
    """RING_TAIL and RING_HEAD across the wrap at LOG2_ENTRIES 1 and 12, with
    the overfill refusal at each."""
    small = Case(test, "entries_2")

    # Indices 1 and 2 hold failing descriptors, which retire without input
    scenes = [tiny(240 + k, k, **({"train_d": 2, "rank_d": 10} if k in (1, 2) else {}))
              for k in range(4)]
    for k in (1, 2):
        if not layout.check_descriptor(layout.pack_descriptor(scenes[k].desc)):
            raise SystemExit("FAIL descriptor %d passes the model's checks" % k)
    small.ring([], 1)
    small.tuning(scenes[0])
    small.rams(scenes[0])
    slot_file(small, scenes[:2], 1, 0)
    results = [small.expect(s) for s in scenes]
    small.watch_status()
    small.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    small.refused(tt.REG_RING_TAIL, 3)
    small.write(tt.REG_RING_TAIL, 2)
    small.read(tt.REG_RING_TAIL, 2, INDEX_MASK)
    small.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    small.stream(scenes[0].beats)
    small.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    small.refused(tt.REG_RING_TAIL, 3)

    # ENABLE clear with contexts busy still refuses the ring registers
    small.write(tt.REG_CTRL, 0)
    small.refused(tt.REG_RING_HEAD, 1)
    small.refused(tt.REG_RING_SIZE, 2)
    small.read(tt.REG_RING_SIZE, 1, 0xF)
    small.write(tt.REG_CTRL, tt.CTRL_ENABLE)

    # Head at 2 after the failing descriptor retires, tail wraps from 2 to 0
    small.add("FRAMES 2 %d" % tt.FRAME_LIMIT)
    small.read(tt.REG_RING_HEAD, 2, INDEX_MASK)
    small.refused(tt.REG_RING_TAIL, 1)
    slot_file(small, scenes[2:], 1, 2)
    small.write(tt.REG_RING_TAIL, 0)
    small.read(tt.REG_RING_TAIL, 0, INDEX_MASK)
    small.add("FRAMES 3 %d" % tt.FRAME_LIMIT)
    small.wait(500)
    small.stream(tt.joined([(scenes[3], tt.flush_gap(*scenes))]))
    small.add("FRAMES 4 %d" % tt.FRAME_LIMIT)
    small.add("DRAIN %d" % tt.FRAME_LIMIT)
    small.wait(200)
    small.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    small.read(tt.REG_RING_TAIL, 0, INDEX_MASK)
    small.read(tt.REG_FRAME_COUNT, 4)
    small.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)
    small.read(tt.REG_IRQ_STATUS, tt.irq_of(results), 0x7)
    small.compare_all()
    small.finish()

    large = Case(test, "entries_4096")
    pair = [tiny(250 + k, k) for k in range(2)]
    large.ring([], 12)
    large.tuning(pair[0])
    large.rams(pair[0])
    slot_file(large, pair, 12, 4095)
    results = [large.expect(s) for s in pair]
    large.watch_status()
    large.refused(tt.REG_RING_HEAD, 4095)
    large.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    large.write(tt.REG_RING_TAIL, 4095)
    large.write(tt.REG_RING_HEAD, 4095)
    large.refused(tt.REG_RING_TAIL, 0)
    large.read(tt.REG_RING_TAIL, 4095, INDEX_MASK)
    large.write(tt.REG_RING_TAIL, 8191)
    large.read(tt.REG_RING_TAIL, 8191, INDEX_MASK)
    large.write(tt.REG_RING_TAIL, 4095)
    large.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    large.write(tt.REG_RING_TAIL, 4097)
    large.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    large.stream(tt.joined([(pair[0], None), (pair[1], tt.flush_gap(*pair))]))
    large.add("FRAMES 2 %d" % tt.FRAME_LIMIT)
    large.add("DRAIN %d" % tt.FRAME_LIMIT)
    large.wait(200)
    large.read(tt.REG_RING_HEAD, 4097, INDEX_MASK)
    large.read(tt.REG_FRAME_COUNT, 2)
    large.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)
    large.read(tt.REG_IRQ_STATUS, tt.irq_of(results), 0x7)
    large.compare_all()
    large.finish()
    return [(small, lambda output: tt.status_order(small, output)),
            (large, lambda output: tt.status_order(large, output))]


def test_ring_race(test):
    """RING_TAIL writes that are legal only against the advanced RING_HEAD,
    ending in the retire edge and two edges after it."""
    case = Case(test, "tail_at_retire")
    scenes = [tiny(270 + k, k) for k in range(3)]
    case.ring([], 1)
    case.tuning(scenes[0])
    case.rams(scenes[0])
    slot_file(case, scenes[:2], 1, 0)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    status = [bases(s)["status"] for s in scenes]
    case.start(2)
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)
    gap = tt.flush_gap(*scenes)

    # Frame 0 measures the response-to-retire latency
    case.stream(scenes[0].beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    slot_file(case, scenes[2:], 1, 2)
    case.write(tt.REG_RING_TAIL, 3)

    # Frame 1 retires: tail 0 meets the head step from 1 to 2
    case.stream(tt.joined([(scenes[1], gap)]))
    timed_on_response(case, tt.REG_RING_TAIL, 0, status[1], BIT_DONE, 0, refused=True)
    case.add("FRAMES 2 %d" % tt.FRAME_LIMIT)
    case.read(tt.REG_RING_TAIL, 3, INDEX_MASK)
    case.read(tt.REG_RING_HEAD, 2, INDEX_MASK)

    # Frame 2 retires with fetching off: tail 1 two edges after the step
    case.write(tt.REG_CTRL, 0)
    case.stream(tt.joined([(scenes[2], gap)]))
    timed_on_response(case, tt.REG_RING_TAIL, 1, status[2], BIT_DONE, 2)
    case.add("FRAMES 3 %d" % tt.FRAME_LIMIT)
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_RING_TAIL, 1, INDEX_MASK)
    case.read(tt.REG_RING_HEAD, 3, INDEX_MASK)
    case.read(tt.REG_FRAME_COUNT, 3)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)
    case.read(tt.REG_IRQ_STATUS, tt.irq_of(results), 0x7)
    case.compare_all()
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        responses = [event_cycles(output, "bresp", "%010x" % a) for a in status]
        sets = event_cycles(output, "irq_set", BIT_DONE)
        writes = timed_writes(output)
        print("status responses %s, DONE set %s, timed writes %s" % (responses, sets, writes))
        if any(len(r) != 1 for r in responses) or len(writes) != 2 or not sets:
            return fails + ["missing response, DONE or timed-write events"]
        latency = sets[0] - responses[0][0]
        for (_, target, done), index, shift in zip(writes, (1, 2), (0, 2)):
            retire = responses[index][0] + latency
            if done != target or target != retire + shift:
                fails.append("frame %d: tail write ended at edge %d, the retire is at edge %d, "
                             "so the write is not %d edges after it" % (index, done, retire,
                                                                        shift))
        return fails
    return [(case, check)]


# Shifts of a timed RING_TAIL write from the retire edge. The RING_HEAD step
# meets the edge that ends the write's access phase at 0 and the edge that
# ends its setup phase at 1.
TAIL_SHIFTS = (-2, -1, 0, 1, 2, 3)


def test_ring_sweep(test):
    """RING_TAIL writes swept over the RING_HEAD step of a retire, one that
    is legal only against the stepped head and one that is legal against
    both."""
    case = Case(test, "tail_sweep")
    log2_entries = 4
    entries = 1 << log2_entries
    points = [(shift, kind) for shift in TAIL_SHIFTS for kind in ("overfill", "advance")]
    scenes = [failing(280 + k, k) for k in range(len(points) + 1)]
    case.add("LATENCY 64 400")
    case.ring([], log2_entries)
    slot_file(case, scenes, log2_entries, 0)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    status = [bases(s)["status"] for s in scenes]

    # The descriptor fetch is started and fetching turned off again, so the
    # timed tail write fetches nothing and the ring counts as stopped once
    # the frame retires
    def fetch(index):
        case.write(tt.REG_RING_TAIL, index + 1)
        case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
        case.wait(100)
        case.write(tt.REG_CTRL, 0)

    def retired(index):
        case.add("FRAMES %d %d" % (index + 1, tt.FRAME_LIMIT))
        case.read(tt.REG_RING_HEAD, index + 1, INDEX_MASK)
        case.read(tt.REG_FRAME_COUNT, index + 1)
        case.write(tt.REG_IRQ_STATUS, 0x7)

    # Frame 0 measures the response-to-retire latency
    fetch(0)
    retired(0)

    for index, (shift, kind) in enumerate(points, 1):
        fetch(index)

        # Overfill: N + 1 entries against the old head and N against the new
        # one, so it is refused unless the step came before the setup phase
        if kind == "overfill":
            value = (index + entries + 1) % (2 * entries)
            refused = shift <= 1
        else:
            value = index + 2
            refused = False
        timed_on_response(case, tt.REG_RING_TAIL, value, status[index], BIT_DONE, shift,
                          refused)
        retired(index)
        case.read(tt.REG_RING_TAIL, index + 1 if refused else value, INDEX_MASK)
        case.write(tt.REG_RING_TAIL, index + 1)

    count = len(scenes)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_FRAME_COUNT, count)
    case.read(tt.REG_RING_HEAD, count, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, count, INDEX_MASK)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)
    case.add("IRQ 0")
    case.read(tt.REG_DISCARD_COUNT, 0)
    case.compare_all()
    case.finish()
    if any(r.status["status"] != layout.STATUS_CODES["CFG_ERROR"] for r in results):
        raise SystemExit("FAIL the model does not give CFG_ERROR for every frame")

    def check(output):
        fails = tt.status_order(case, output)
        responses = [event_cycles(output, "bresp", "%010x" % a) for a in status]
        sets = event_cycles(output, "irq_set", BIT_DONE)
        writes = timed_writes(output)
        if any(len(r) != 1 for r in responses) or len(writes) != len(points) or not sets:
            return fails + ["missing response, DONE or timed-write events"]
        latency = sets[0] - responses[0][0]
        print("response to DONE latency %d edges" % latency)
        print("write     shift  retire   setup end  access end  outcome")
        for (shift, kind), (_, target, done), response in zip(points, writes, responses[1:]):
            retire = response[0] + latency
            refused = kind == "overfill" and shift <= 1
            print("%-9s %+5d  %7d  %9d  %10d  %s" % (kind, shift, retire, done - 1, done,
                                                   "PSLVERR" if refused else "accepted"))
            if retire not in sets:
                fails.append("%s %+d: DONE not set at edge %d (sets %s)" % (kind, shift,
                                                                          retire, sets))
            if done != target or target != retire + shift:
                fails.append("%s %+d: tail write ended at edge %d, the retire is at edge %d, "
                             "so the write is not %d edges after it" % (kind, shift, done,
                                                                        retire, shift))
        return fails
    return [(case, check)]


# Shifts of a timed RAM_DATA write, taken at the end of its first access
# cycle, from the frame-start edge of the frame ahead of the one that names
# the written bank. The frame behind is armed only once that start has
# passed, so the sweep reaches past the start.
ARM_SHIFTS = (-2, -1, 0, 1, 2, 3, 4, 5, 6)
ARM_WORD = 5
ARM_DUMP_WORDS = 128


def test_ram_arm(test):
    """RAM_DATA writes to an RWIN bank swept over the edge in which the frame
    that names the bank is armed. Each write is either stored, and then seen
    by that frame, or refused with ADDRESS unchanged."""
    base = scene_of(292, 7, 5, 1, tuning=dict(CHIRP_TIMEOUT=600), dc=complex(1500, -800))
    old_word = base.rams["rwin"][ARM_WORD]
    new_word = old_word ^ 0x20000
    rwin_new = list(base.rams["rwin"])
    rwin_new[ARM_WORD] = new_word

    def pair(index):
        """Frame on bank 0 of every RAM, then one frame on RWIN bank 1."""
        dc_shift = base.tuning["DC_SHIFT"]
        banked = dataclasses.replace(base, desc=dict(base.desc, rwin_bank=1))
        return short_frame(base, index, dc_shift), short_frame(banked, index + 1, dc_shift)

    # The RWIN word must show in the cube rows of the second frame, and the
    # status record must not depend on it
    _, probe = pair(0)
    results = {}
    for name, words in (("old", base.rams["rwin"]), ("new", rwin_new)):
        scene = dataclasses.replace(probe, rams=dict(probe.rams, rwin=words))
        results[name] = frame.run_scene(scene)
    rows = {name: tuple(np.frombuffer(r.regions["cube"][1], dtype=np.uint32)
                        [:ARM_DUMP_WORDS].tolist()) for name, r in results.items()}
    if rows["old"] == rows["new"]:
        raise SystemExit("FAIL RWIN word %d does not change the cube rows" % ARM_WORD)
    if results["old"].regions["status"][1] != results["new"].regions["status"][1]:
        raise SystemExit("FAIL RWIN word %d changes the status record" % ARM_WORD)
    if results["old"].status["status"] != layout.STATUS_CODES["MISSING"]:
        raise SystemExit("FAIL the model gives status %#x for a one-chirp frame" %
                         results["old"].status["status"])

    case = Case(test, "arm_edge")
    scenes = []
    for point in range(len(ARM_SHIFTS)):
        scenes += pair(2 * point)
    log2_entries = (len(scenes) - 1).bit_length()
    case.ring(scenes, log2_entries)
    case.tuning(scenes[0])
    case.rams(scenes[0])
    control = tt.RAM_IDS["rwin"] | (1 << 3)
    case.write(tt.REG_RAM_CTRL, control)
    for word in base.rams["rwin"]:
        case.write(tt.REG_RAM_DATA, int(word))
    for first, second in zip(scenes[0::2], scenes[1::2]):
        case.expect(first)
        result = frame.run_scene(second)
        case.expect(second, dataclasses.replace(result, regions={
            "status": result.regions["status"]}))
    case.watch_status()
    case.start(len(scenes))
    case.poll(tt.REG_STATUS, 1 << 4, 1 << 4, 20000)

    sent = 0
    for point, shift in enumerate(ARM_SHIFTS):
        first, second = scenes[2 * point], scenes[2 * point + 1]

        # Old word back in bank 1, which no frame holds now
        case.write(tt.REG_RAM_CTRL, control | (ARM_WORD << 16))
        case.write(tt.REG_RAM_DATA, old_word)
        case.write(tt.REG_RAM_CTRL, control | (ARM_WORD << 16))

        # New word written around the first frame's start
        case.add("CYCLE stream_%d" % point)
        case.stream(first.beats)
        case.wait(STREAM_LEAD + STREAM_DELAY + START_LATENCY + shift - APB_EDGES)
        case.add("CYCLE write_%d" % point)
        case.add("WA %03x %08x" % (tt.REG_RAM_DATA, new_word))
        case.add("SENT %d 5000" % (sent + SENT_BEAT))
        sent += len(first.beats[0])
        case.add("SHOW %03x" % tt.REG_RAM_CTRL)
        case.add("FRAMES %d %d" % (2 * point + 1, tt.FRAME_LIMIT))

        # Second frame shows the word it read
        case.stream(second.beats)
        sent += len(second.beats[0])
        case.add("FRAMES %d %d" % (2 * point + 2, tt.FRAME_LIMIT))
    final_results = [r for _, r, _ in case.frames]
    tt.final_checks(case, len(scenes), tt.irq_of(final_results), discards=0)
    case.compare_all()
    for point in range(len(ARM_SHIFTS)):
        case.add("DUMP %x %d cube_%d.txt" % (bases(scenes[2 * point + 1])["cube"],
                                             ARM_DUMP_WORDS, point))
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        marks = cycle_marks(output)
        written = bench.events(output, "write_result")
        shown = [int(fields[1], 16) for fields in bench.events(output, "register")]
        if len(written) != len(ARM_SHIFTS) or len(shown) != len(ARM_SHIFTS):
            return fails + ["%d RAM_DATA writes and %d RAM_CTRL reads shown for %d points" % (
                len(written), len(shown), len(ARM_SHIFTS))]
        print("RAM_DATA write of RWIN bank 1 word %d around the frame-start edge" % ARM_WORD)
        print("shift  start   access end  PSLVERR  ADDRESS  word read by the frame")
        stored = []
        beats = 0
        for point, shift in enumerate(ARM_SHIFTS):
            names = ("stream_%d" % point, "sent_%d" % (beats + SENT_BEAT))
            beats += len(scenes[2 * point].beats[0]) + len(scenes[2 * point + 1].beats[0])
            if any(n not in marks for n in names):
                fails.append("point %+d: missing CYCLE marks" % shift)
                continue
            aimed = marks[names[0]] + STREAM_LEAD + STREAM_DELAY + START_LATENCY
            start = marks[names[1]] - (SENT_BEAT - 1) - SENT_DELAY + START_LATENCY
            slverr, issued = int(written[point][1]), int(written[point][2])
            end = issued + APB_EDGES
            address = (shown[point] >> 16) & 0x3FFF
            words = tuple(bench.dumped_words(os.path.join(case.dir, "cube_%d.txt" % point)))
            read = [name for name, row in rows.items() if row == words]
            read = read[0] if read else "neither"
            print("%+5d  %6d  %10d  %7d  %7d  %s" % (shift, start, end, slverr, address, read))
            if start != aimed:
                fails.append("point %+d: frame start at edge %d, aimed at %d" % (
                    shift, start, aimed))
            if end - start != shift:
                fails.append("point %+d: write ended its first access cycle %d edges from "
                             "the start" % (shift, end - start))
            wanted = (ARM_WORD, "old") if slverr else (ARM_WORD + 1, "new")
            if (address, read) != wanted:
                fails.append("point %+d: PSLVERR %d with ADDRESS %d and the %s word read, "
                             "expected ADDRESS %d and the %s word" % (
                                 shift, slverr, address, read, wanted[0], wanted[1]))
            stored.append(not slverr)
        if stored and stored != sorted(stored, reverse=True):
            fails.append("stored and refused writes interleave over the sweep: %s" % stored)
        if stored and (all(stored) or not any(stored)):
            fails.append("every write of the sweep was %s, so the arm edge was not reached" %
                         ("stored" if all(stored) else "refused"))
        return fails
    return [(case, check)]


RESIZE_REFUSED = (0, 13, 15)


def test_ring_resize(test):
    """RING_SIZE written on a halted ring: refused while ENABLE is set and for
    sizes outside 1 to 12, and otherwise taken with RING_HEAD, RING_TAIL and
    the fetch index set to zero and RING_HALTED cleared. The next frame is
    fetched from index 0."""
    case = Case(test, "halted")
    scenes = [tiny(300 + k, k) for k in range(3)]
    failing_slot = tt.RING_BASE + 64
    tt.error_window(case, failing_slot, failing_slot + 63, tt.RESP_SLVERR, True, False)
    tt.setup(case, scenes[:2], 2)
    case.poll(tt.REG_STATUS, tt.STATUS_RING_HALTED, tt.STATUS_RING_HALTED, 20000)
    results = [case.expect(scenes[0])]
    case.add("WATCH %x" % bases(scenes[0])["status"])
    case.stream(scenes[0].beats)
    case.add("FRAMES 1 %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE | tt.STATUS_RING_HALTED, STATUS_LOW)
    case.read(tt.REG_RING_HEAD, 1, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, 2, INDEX_MASK)
    case.read(tt.REG_ERR_RING_INDEX, 1, INDEX_MASK)

    # Refused with ENABLE set, and for sizes outside 1 to 12 once stopped
    case.refused(tt.REG_RING_SIZE, 3)
    case.write(tt.REG_CTRL, 0)
    for size in RESIZE_REFUSED:
        case.refused(tt.REG_RING_SIZE, size)
    case.read(tt.REG_RING_SIZE, 2, 0xF)
    case.read(tt.REG_RING_HEAD, 1, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, 2, INDEX_MASK)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE | tt.STATUS_RING_HALTED, STATUS_LOW)

    # Largest size, then the size of the next frame's ring
    case.add("CYCLE resize")
    case.write(tt.REG_RING_SIZE, 12)
    case.read(tt.REG_RING_SIZE, 12, 0xF)
    case.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, 0, INDEX_MASK)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)
    case.write(tt.REG_RING_TAIL, 2)
    case.write(tt.REG_RING_SIZE, 3)
    case.read(tt.REG_RING_SIZE, 3, 0xF)
    case.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, 0, INDEX_MASK)

    # Index 1 still holds the descriptor whose fetch failed, which now reads
    # without error, so a fetch from the old index takes the wrong frame
    slot_file(case, scenes[2:], 3, 0)
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.write(tt.REG_RING_TAIL, 1)
    case.wait(3000)
    results.append(case.expect(scenes[2]))
    case.add("WATCH %x" % bases(scenes[2])["status"])
    case.stream(tt.joined([(scenes[2], tt.flush_gap(*scenes))]))
    case.add("FRAMES 2 %d" % tt.FRAME_LIMIT)
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, STATUS_LOW)
    case.read(tt.REG_FRAME_COUNT, 2)
    case.read(tt.REG_RING_HEAD, 1, INDEX_MASK)
    case.read(tt.REG_RING_TAIL, 1, INDEX_MASK)
    case.read(tt.REG_IRQ_STATUS, tt.irq_of(results[1:]), 0x7)
    case.add("IRQ %x" % tt.irq_of(results[1:]))
    case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)
    case.read(tt.REG_DISCARD_COUNT, 0)
    case.compare_all()
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        resize = cycle_marks(output).get("resize")
        fetches = []
        for line in output.splitlines():
            words = line.split()
            if len(words) > 6 and words[0] == "TRACE" and words[2] == "AR":
                address = int(words[6], 16)
                if tt.RING_BASE <= address < tt.RING_BASE + 8 * 64:
                    fetches.append((int(words[1]), (address - tt.RING_BASE) // 64))
        print("descriptor reads (cycle, index): %s, resize at %s" % (fetches, resize))
        if resize is None:
            return fails + ["missing CYCLE mark"]
        before = [index for cycle, index in fetches if cycle < resize]
        after = [index for cycle, index in fetches if cycle > resize]
        if before != [0, 1]:
            fails.append("descriptor reads before the resize at indices %s, expected [0, 1]"
                         % before)
        if after != [0]:
            fails.append("descriptor reads after the resize at indices %s, expected [0]"
                         % after)
        return fails
    return [(case, check)]


TRACE_LINE = re.compile(r"TRACE (\d+) (AR|R|AW|W|B)\b(.*)")


def outstanding(output):
    """Per handshake cycle, the reads and writes outstanding after it."""
    reads = writes = 0
    out = []
    for line in output.splitlines():
        found = TRACE_LINE.match(line)
        if not found:
            continue
        cycle, kind, rest = int(found.group(1)), found.group(2), found.group(3)
        if kind == "AR":
            reads += 1
        elif kind == "R" and "last 1" in rest:
            reads -= 1
        elif kind == "AW":
            writes += 1
        elif kind == "B":
            writes -= 1
        out.append((cycle, kind, reads, writes))
    return out


def test_stop(test):
    """CTRL.STOP with cube writes and then Doppler reads outstanding:
    AXI_IDLE only when nothing is outstanding, no address while stopped,
    TREADY held low by full lane FIFOs, and the frame completes after STOP
    clears."""
    case = Case(test, "outstanding")
    scene = tiny(260, 0)
    case.add("LATENCY 600 600")
    tt.setup(case, [scene], 1)
    result = case.expect(scene)
    case.stream(scene.beats)
    for phase, state in (("acquire", tt.STATUS_ACQUIRING), ("process", tt.STATUS_PROCESSING)):
        case.poll(tt.REG_STATUS, state, state)
        case.wait(3000)
        case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
        case.add("CYCLE stop_%s" % phase)
        case.read(tt.REG_STATUS, 0, tt.STATUS_AXI_IDLE)
        case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, 20000)
        case.add("CYCLE idle_%s" % phase)
        case.wait(4000)
        if phase == "acquire":
            case.add("TREADY 0")
        case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE)
        case.add("CYCLE resume_%s" % phase)
        case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    case.compare_all()
    case.finish()

    def check(output):
        marks = {}
        for line in output.splitlines():
            words = line.split()
            if len(words) == 3 and words[0] == "CYCLE":
                marks[words[1]] = int(words[2])
        trace = outstanding(output)
        fails = []
        for phase in ("acquire", "process"):
            names = ["%s_%s" % (n, phase) for n in ("stop", "idle", "resume")]
            if any(n not in marks for n in names):
                return ["missing CYCLE marks"]
            stop, idle, resume = (marks[n] for n in names)
            before = [t for t in trace if t[0] <= stop]
            open_reads, open_writes = (before[-1][2], before[-1][3]) if before else (0, 0)
            print("%s: STOP at %d with %d reads and %d writes outstanding, AXI_IDLE read at "
                  "%d, STOP cleared at %d" % (phase, stop, open_reads, open_writes, idle,
                                              resume))
            if open_reads + open_writes == 0:
                fails.append("%s: nothing outstanding when STOP was set" % phase)
            addresses = [t for t in trace if stop + 2 < t[0] <= resume and t[1] in ("AR", "AW")]
            if addresses:
                fails.append("%s: %d addresses accepted while stopped, first at %d" % (
                    phase, len(addresses), addresses[0][0]))
            ended = [t for t in trace if t[0] <= idle]
            if ended and (ended[-1][2] or ended[-1][3]):
                fails.append("%s: AXI_IDLE read at %d with %d reads and %d writes outstanding"
                             % (phase, idle, ended[-1][2], ended[-1][3]))
        return fails
    return [(case, check)]


# ============================================================================
# Stop points
# ============================================================================

# Memory of random seed 41, with in-order read return
STOP_LATENCY = (417, 650)
STOP_STALL = 30
STOP_HOLD = 3000
BURST_BEATS = 16
READS_MAX, WRITES_MAX = 32, 16
TILE_BYTES = 512
IDLE_SLACK = 16
AWAIT_LIMIT = 400_000
REFINE_BUDGET = 60_000

# A beat takes 1.43 cycles on average at 30 % stalls, so two cycles a beat
# leave a wide margin. The memory model moves one burst at a time on each
# data channel, so the beats outstanding add up.
CYCLES_PER_BEAT = 2


def idle_bound(beats):
    """Cycles from STOP to AXI_IDLE with `beats` still to move on the data
    channels. Every burst outstanding at STOP was issued before it, so its
    response is due within the latency. The beats left, and the write burst
    that may still be sent, follow at the memory model's beat rate, and one
    poll read ends it."""
    return max(STOP_LATENCY) + CYCLES_PER_BEAT * (beats + BURST_BEATS) + IDLE_SLACK


# Poll limit at the most the interface lets be outstanding
IDLE_LIMIT = idle_bound((READS_MAX + WRITES_MAX) * BURST_BEATS)


def bus_state(output):
    """Per handshake of the trace: (cycle, kind, reads and writes awaiting
    their last response, beats still to move) after it."""
    reads = writes = read_beats = write_beats = 0
    out = []
    for line in output.splitlines():
        found = TRACE_LINE.match(line)
        if not found:
            continue
        cycle, kind, rest = int(found.group(1)), found.group(2), found.group(3)
        if kind in ("AR", "AW"):
            beats = int(re.search(r"len (\d+)", rest).group(1)) + 1
        if kind == "AR":
            reads += 1
            read_beats += beats
        elif kind == "R":
            read_beats -= 1
            reads -= "last 1" in rest
        elif kind == "AW":
            writes += 1
            write_beats += beats
        elif kind == "W":
            write_beats -= 1
        elif kind == "B":
            writes -= 1
        out.append((cycle, kind, reads, writes, read_beats + max(write_beats, 0)))
    return out


def stop_at(case, label, read, address, resume=True):
    """CTRL.STOP right after the read or write address handshake at
    `address`. AXI_IDLE must be low at once and rise within the poll limit.
    STOP is held, then cleared."""
    case.add("AWAIT %d %x %d" % (int(read), address, AWAIT_LIMIT))
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
    case.add("CYCLE stop_%s" % label)
    case.read(tt.REG_STATUS, 0, tt.STATUS_AXI_IDLE)
    case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, IDLE_LIMIT)
    case.add("CYCLE idle_%s" % label)
    if not resume:
        return
    case.wait(STOP_HOLD)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE)
    case.add("CYCLE resume_%s" % label)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)


def stop_checks(output, points, end_label="resume"):
    """Trace checks of each (label, kinds that must be outstanding) point:
    the aimed traffic is outstanding at STOP, no address is accepted until
    STOP clears, AXI_IDLE comes within the bound of what was outstanding and
    at most IDLE_SLACK cycles after the last response."""
    marks = cycle_marks(output)
    trace = bus_state(output)
    fails = []
    for label, needed in points:
        names = ["stop_" + label, "idle_" + label, "%s_%s" % (end_label, label)]
        if any(n not in marks for n in names):
            fails.append("%s: missing CYCLE marks" % label)
            continue
        stop, idle, end = (marks[n] for n in names)
        before = [t for t in trace if t[0] <= stop]
        reads, writes, beats = before[-1][2:] if before else (0, 0, 0)
        responses = [t for t in trace if stop < t[0] <= idle and t[1] in ("R", "B")]
        last = max([stop] + [t[0] for t in responses])
        bound = idle_bound(beats)
        print("%s: STOP at %d with %d reads, %d writes and %d beats outstanding, last "
              "response at %d, AXI_IDLE read at %d (%d cycles, bound %d), %s at %d"
              % (label, stop, reads, writes, beats, last, idle, idle - stop, bound, end_label,
                 end))
        if "read" in needed and not reads:
            fails.append("%s: no read outstanding at STOP" % label)
        if "write" in needed and not writes:
            fails.append("%s: no write outstanding at STOP" % label)
        issued = [t for t in trace if stop + 2 < t[0] <= end and t[1] in ("AR", "AW")]
        if issued:
            fails.append("%s: %d addresses accepted while stopped, first at %d" % (
                label, len(issued), issued[0][0]))
        ended = [t for t in trace if t[0] <= idle]
        if ended and (ended[-1][2] or ended[-1][3]):
            fails.append("%s: AXI_IDLE read at %d with %d reads and %d writes outstanding"
                         % (label, idle, ended[-1][2], ended[-1][3]))
        if idle - stop > bound:
            fails.append("%s: AXI_IDLE %d cycles after STOP, bound %d" % (
                label, idle - stop, bound))
        if idle - last > IDLE_SLACK:
            fails.append("%s: AXI_IDLE %d cycles after the last response, more than %d" % (
                label, idle - last, IDLE_SLACK))
    return fails


def stopped_memory(case):
    case.add("LATENCY %d %d" % STOP_LATENCY)
    case.add("STALL %d" % STOP_STALL)
    case.add("INORDER")


def tiles_of(scene):
    return scene.nr * scene.nd * scene.num_tx * 64 // TILE_BYTES


def writeback_tile(scene):
    """Middle tile of the first range block, whose Doppler write-back comes
    before any block is committed."""
    per_block = scene.num_tx * scene.nd * min(8, 2048 // scene.nd) // 8
    return bases(scene)["cube"] + TILE_BYTES * (per_block // 2)


def test_stop_points(test):
    """CTRL.STOP in acquisition, in the Doppler pass with write-backs
    pending, on a snapshot gather, on the point-cloud write and on the
    status write of one frame, and STOP before a reset in the Doppler pass,
    then a new frame."""
    out = []

    # One frame stopped at five points
    case = Case(test, "points")
    scene = tiny(366, 0)
    result = frame.run_scene(scene)
    first = result.records[0]
    region = bases(scene)
    entry = region["dexp"] + int(layout.dexp_offset(first["range"],
                                                    (first["doppler"] % scene.nd) // 8,
                                                    scene.nd))
    stopped_memory(case)
    tt.setup(case, [scene], 1)
    case.expect(scene, result)
    case.stream(scene.beats)
    case.poll(tt.REG_STATUS, tt.STATUS_ACQUIRING, tt.STATUS_ACQUIRING)
    stop_at(case, "acquire", False, region["cube"] + TILE_BYTES * (tiles_of(scene) // 2))
    case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    stop_at(case, "doppler", False, writeback_tile(scene))
    stop_at(case, "gather", True, entry)
    stop_at(case, "records", False, region["pc"])
    stop_at(case, "status", False, region["status"])
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    case.compare_all()
    case.finish()
    points = (("acquire", ("write",)), ("doppler", ("write",)), ("gather", ("read",)),
              ("records", ("write",)), ("status", ("write",)))
    out.append((case, lambda output: stop_checks(output, points)))

    # Stop, AXI_IDLE and reset in the Doppler pass, then a new frame
    case = Case(test, "reset")
    old = tiny(362, 0)
    new = tiny(363, 1)
    stopped_memory(case)
    tt.setup(case, [old], 1)
    case.stream(old.beats)
    case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    stop_at(case, "doppler", False, writeback_tile(old), resume=False)
    case.add("CYCLE reset_doppler")
    case.add("FLUSH")
    case.add("RESETAPB 16 0 %03x %08x ffffffff" % (tt.REG_ID, tt.ID_VALUE))
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_FRAME_COUNT, 0)
    case.read(tt.REG_RING_HEAD, 0, INDEX_MASK)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)
    tt.setup(case, [new], 1)
    result = case.expect(new)
    case.stream(new.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    case.compare_all()
    case.finish()
    out.append((case, lambda output: stop_checks(output, (("doppler", ("read", "write")),),
                                                 "reset")))
    return out


def test_stop_refine(test):
    """CTRL.STOP 10,000 cycles after the gather of a frame's one refined
    detection, while it is solved, at the memory of top_stop_points. The
    frame must retire within the processing budget and compare."""
    case = Case(test, "refine")
    scene = tiny(366, 0, refine_en=1, refine_limit=1)
    # The descriptor turns refinement on after the scene is made, so its
    # STEER and UCODE banks are added here
    scene = dataclasses.replace(scene, tuning=dict(scene.tuning, REFINE_THRESH=0xFFFF),
                                rams=dict(scene.rams, **kr_scene.scene.refine_rams(scene.desc)))
    result = frame.run_scene(scene)
    if len(result.refined) != 1:
        raise SystemExit("FAIL the scene refines %d detections" % len(result.refined))
    refined = result.refined[0].fields
    entry = bases(scene)["dexp"] + int(layout.dexp_offset(
        refined["range"], (refined["doppler"] % scene.nd) // 8, scene.nd))
    budget = int(tt.BUDGET_PER_SAMPLE * scene.nr * scene.nd * scene.num_tx
                 + tt.BUDGET_PER_DETECTION * (len(result.records) + 1) + REFINE_BUDGET)
    stopped_memory(case)
    tt.setup(case, [scene], 1)
    case.expect(scene, result)
    case.stream(scene.beats)
    case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    case.add("AWAIT 1 %x %d" % (entry, AWAIT_LIMIT))
    case.wait(10000)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
    case.add("CYCLE stop_refine")
    case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, IDLE_LIMIT)
    case.add("CYCLE idle_refine")
    case.wait(STOP_HOLD)
    case.add("CYCLE resume_refine")
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)

    # The budget counts from the last beat, which came before the gather
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0,
                    limit=budget + 2 * STOP_HOLD)
    prefixes = tt.dump_refined(case)
    case.compare_all()
    case.finish()
    return [(case, lambda output: (stop_checks(output, (("refine", ()),))
                                   + tt.refined_cloud(case, prefixes)))]


TESTS = {
    "reg_access": test_reg_access,
    "irq_w1c": test_irq_w1c,
    "err_clear": test_err_clear,
    "discard": test_discard,
    "shadow_commit": test_shadow_commit,
    "shadow_sweep": test_shadow_sweep,
    "ring_wrap": test_ring_wrap,
    "ring_race": test_ring_race,
    "ring_sweep": test_ring_sweep,
    "stop": test_stop,
    "ram_arm": test_ram_arm,
    "ring_resize": test_ring_resize,
    "stop_points": test_stop_points,
    "stop_refine": test_stop_refine,
}

# Tests whose checks read the bus trace
TRACED = ("stop", "ring_resize", "stop_points", "stop_refine")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    args = parser.parse_args()
    name = "top_" + args.test
    cases = TESTS[args.test](name)
    fails = bench.run_cases(name, cases, trace=args.test in TRACED)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
