#!/usr/bin/env python3
# ============================================================================
# top_memory.py : memory error and frame sequencing tests of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_memory.py TEST

Writes the case folders of TEST under build/top/TEST, runs them on the shared
testbench build and prints PASS or FAIL.
"""
import argparse
import dataclasses
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import top_test as tt  # noqa: E402
from top_test import Case, bases, place, scene_of  # noqa: E402

import bench  # noqa: E402
from kr_model import frame, layout  # noqa: E402
from top_control import outstanding  # noqa: E402

BEAT_BYTES = 32
TILE_BYTES = 512
ENTRY_BYTES = 64
DEXP_ENTRY_BYTES = 256
STATUS_WORDS = 16
LONG_LATENCY = 600
ADDRESS_LIMIT = 400_000


# ============================================================================
# Helpers
# ============================================================================

def small(seed, index, num_tx=1, tuning=None, **fields):
    """Frame of Nr 128 and Nd 32 at the regions of ring position index."""
    return place(scene_of(seed, 7, 5, num_tx, tuning=tuning), index, **fields)


def window(case, low, high, resp, read, count=1, skip=0, by_beat=False):
    """Error window of the memory model. `skip` matching bursts pass first,
    and with `by_beat` only the read beats inside the window fail."""
    case.add("ERRORX %x %x %d %d %d %d %d %d" % (low, high, resp, int(read), int(not read),
                                                 count, skip, int(by_beat)))


def tile_address(scene, index):
    return bases(scene)["cube"] + TILE_BYTES * index


def tiles(scene):
    return scene.nr * scene.nd * scene.num_tx * 64 // TILE_BYTES


def failed(case, scene):
    """A frame that fails on an error response: nothing of it is compared
    but its status record, which is dumped and checked against the first
    error response that the memory model gave."""
    result = frame.run_scene(scene)
    case.expect(scene, dataclasses.replace(result, regions={}, refined=[]))
    return result


def dump_status(case, scene, stem):
    name = "%s_status.txt" % stem
    case.add("DUMP %x %d %s" % (bases(scene)["status"], STATUS_WORDS, name))
    return os.path.join(case.dir, name)


def error_responses(output):
    """(kind, address, resp, cycle, allowed error addresses) of every error
    beat or write response, in the order the memory model gave them. The
    failing address is that of the burst that carried the error."""
    out = []
    for line in output.splitlines():
        words = line.split()
        if len(words) < 2 or words[0] != "EVENT":
            continue
        if words[1] == "error_read":
            address, resp, beat, cycle = int(words[2], 16), int(words[3]), int(words[4]), \
                int(words[5])
            out.append(("read", address, resp, cycle, {address - BEAT_BYTES * beat}))
        elif words[1] == "error_write":
            address, resp, cycle = int(words[2], 16), int(words[3]), int(words[4])
            out.append(("write", address, resp, cycle, {address}))
    return out


def status_check(path, scene, low, high, kind):
    """Check of a failed frame's status record: frame ID, the code of the
    first error response and its address. The first response must lie in
    the intended window [low, high] of the intended kind."""
    def check(output):
        responses = error_responses(output)
        if not responses:
            return ["no error response was given, so the intended access never came"]
        first = responses[0]
        fails = []
        if first[0] != kind or not low <= first[1] <= high:
            fails.append("first error response was a %s at %x, not a %s in %x to %x" % (
                first[0], first[1], kind, low, high))
        words = bench.dumped_words(path)
        if len(words) != STATUS_WORDS:
            return fails + ["status record not dumped"]
        status = layout.unpack_status(words)
        address = status["err_addr_lo"] | (status["err_addr_hi"] << 32)
        code = (tt.CODE_RD if first[0] == "read" else tt.CODE_WR)[first[2]]
        burst = min(first[4])
        which = "burst" if address == burst else "beat" if address == first[1] else "other"
        print("frame %04x status: code %02x (expected %02x), error address %x (%s address, "
              "first error response %s %x at cycle %d), records %d, detections %d, "
              "list overflow %d, record overflow %d" % (
                  status["frame_id"], status["status"], code, address, which, first[0],
                  first[1], first[3], status["records"], status["detections"],
                  status["list_overflow"], status["record_overflow"]))
        if status["frame_id"] != scene.desc["frame_id"]:
            fails.append("status frame ID %04x, expected %04x" % (status["frame_id"],
                                                                  scene.desc["frame_id"]))
        if status["status"] != code:
            fails.append("status code %02x, expected %02x" % (status["status"], code))
        if address not in first[4]:
            fails.append("error address %x, expected %s" % (
                address, " or ".join("%x" % a for a in sorted(first[4]))))
        return fails
    return check


def finish(case, count, good, bad, acquiring=False, error=None):
    """Registers after every frame retired. A failed frame's overflow is not
    specified, so its interrupt bit is masked when the model overflows."""
    irq = tt.irq_of(good) | tt.IRQ_DONE | tt.IRQ_ERROR
    mask = 0x7
    if any(tt.irq_of([r]) & tt.IRQ_OVERFLOW for r in bad) and not irq & tt.IRQ_OVERFLOW:
        mask &= ~tt.IRQ_OVERFLOW
    case.add("FRAMES %d %d" % (count, 2 * tt.FRAME_LIMIT))
    case.add("DRAIN %d" % tt.FRAME_LIMIT)
    case.wait(200)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, 0xFF)
    case.read(tt.REG_FRAME_COUNT, count)
    case.read(tt.REG_RING_HEAD, count, 0x1FFF)
    case.read(tt.REG_IRQ_STATUS, irq, mask)
    case.add("IRQMASK %x %x" % (irq, mask))

    # Chirps left behind by a failed acquisition may be counted as discards
    if error is not None:
        case.read(tt.REG_ERR_STATUS, error, 0x800003FF)
    elif acquiring:
        case.read(tt.REG_ERR_STATUS, 0, 0x1FF)
    else:
        case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)


def fail_then_good(test, name, seeds, place_error, num_tx=1, acquiring=False, bad_fields=None,
                   latency=None, tuning=None):
    """A frame that fails on the error window that place_error(case, scene)
    adds, returning (low, high, kind), then a normal frame that compares.
    Both frames run with the same tuning bank."""
    case = Case(test, name)
    bad = small(seeds[0], 0, num_tx, tuning, **(bad_fields or {}))
    good = small(seeds[1], 1, num_tx, tuning)
    if latency:
        case.add("LATENCY %d %d" % latency)
    low, high, kind = place_error(case, bad)
    tt.setup(case, [bad, good], 2)
    bad_result = failed(case, bad)
    good_result = case.expect(good)
    case.watch_status()
    case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
    finish(case, 2, [good_result], [bad_result], acquiring)
    path = dump_status(case, bad, "f0")
    case.compare_all()
    case.finish()
    status = status_check(path, bad, low, high, kind)
    return case, lambda output: tt.status_order(case, output) + status(output)


def detected_cell(scene, result, skip_edges=True):
    """Range and natural Doppler bin of a listed detection away from range
    bin 0, whose snapshot the gather reads."""
    for record in result.records:
        if skip_edges and record["range"] == 0:
            continue
        return record["range"], record["doppler"] % scene.nd
    raise SystemExit("FAIL the scene has no detection to gather")


# ============================================================================
# Tests
# ============================================================================

def test_reads(test):
    """Read errors of the Doppler pass on one beat: a middle beat of a middle
    cube tile, the last beat of the last tile, and one beat of the range
    exponent column."""
    out = []

    def doppler_middle(case, scene):
        beat = tile_address(scene, tiles(scene) // 2) + 7 * BEAT_BYTES
        window(case, beat, beat + BEAT_BYTES - 1, tt.RESP_DECERR, True, by_beat=True)
        return beat, beat, "read"

    def doppler_last(case, scene):
        beat = tile_address(scene, tiles(scene) - 1) + 15 * BEAT_BYTES
        window(case, beat, beat + BEAT_BYTES - 1, tt.RESP_SLVERR, True, by_beat=True)
        return beat, beat, "read"

    def rexp_beat(case, scene):
        size = layout.region_sizes(scene.desc)["rexp"]
        beat = bases(scene)["rexp"] + size // 2 + 8 * BEAT_BYTES
        window(case, beat, beat + BEAT_BYTES - 1, tt.RESP_SLVERR, True, by_beat=True)
        return beat, beat, "read"

    out.append(fail_then_good(test, "doppler_middle_beat", (301, 302), doppler_middle))
    out.append(fail_then_good(test, "doppler_last_beat", (303, 304), doppler_last))
    out.append(fail_then_good(test, "rexp_beat", (305, 306), rexp_beat))
    return out


def test_writes(test):
    """Write errors beyond the first cube tile: a range exponent entry in
    the middle of the column, the Doppler write-back of a middle tile and a
    Doppler exponent entry."""
    out = []

    def rexp_write(case, scene):
        size = layout.region_sizes(scene.desc)["rexp"]
        entry = bases(scene)["rexp"] + size // 2 + 3 * ENTRY_BYTES
        window(case, entry, entry + ENTRY_BYTES - 1, tt.RESP_SLVERR, False)
        return entry - TILE_BYTES + ENTRY_BYTES, entry + ENTRY_BYTES - 1, "write"

    def writeback(case, scene):
        tile = tile_address(scene, tiles(scene) // 2 + 3)
        window(case, tile, tile + TILE_BYTES - 1, tt.RESP_DECERR, False, skip=1)
        return tile, tile, "write"

    def dexp_write(case, scene):
        size = layout.region_sizes(scene.desc)["dexp"]
        entry = bases(scene)["dexp"] + size // 2 + DEXP_ENTRY_BYTES
        window(case, entry, entry + DEXP_ENTRY_BYTES - 1, tt.RESP_SLVERR, False)
        return entry - TILE_BYTES + DEXP_ENTRY_BYTES, entry + DEXP_ENTRY_BYTES - 1, "write"

    out.append(fail_then_good(test, "rexp_write", (311, 312), rexp_write, acquiring=True))
    out.append(fail_then_good(test, "writeback", (313, 314), writeback))
    out.append(fail_then_good(test, "dexp_write", (315, 316), dexp_write))
    return out


def test_late(test):
    """Errors late in a frame: the last power-map burst, the gather of a
    neighbouring Doppler row for a refined detection with DOP_AVG_EN (its
    last beat, read after the write-back), and the gather of a detected
    cell's Doppler exponent entry."""
    out = []

    def pmap_last(case, scene):
        end = bases(scene)["pmap"] + layout.region_sizes(scene.desc)["pmap"]
        window(case, end - BEAT_BYTES, end - 1, tt.RESP_DECERR, False)
        return end - TILE_BYTES, end - 1, "write"

    out.append(fail_then_good(test, "pmap_last", (317, 318), pmap_last,
                              bad_fields=dict(pmap_en=1)))

    # REFINE_THRESH 0xFFFF marks every detection, so the first is refined
    averaged = dict(refine_en=1, refine_limit=1, dop_avg_en=1)
    tuning = {"REFINE_THRESH": 0xFFFF}
    result = frame.run_scene(small(321, 0, 1, tuning, **averaged))
    if len(result.refined) != 1:
        raise SystemExit("FAIL the averaged scene refines %d detections" % len(result.refined))
    row = result.refined[0].fields["range"]
    dbin = result.refined[0].fields["doppler"] % 32
    cells = {(r["range"], r["doppler"] % 32) for r in result.records}
    above = (dbin + 1) % 32
    if (row, above) in cells or (row, (dbin + 2) % 32) in cells:
        raise SystemExit("FAIL another detection gathers the row of Doppler bin %d" % above)
    print("refined detection at range %d, Doppler %d; error on the gather of Doppler bin %d"
          % (row, dbin, above))

    def neighbour(case, scene):
        cell = bases(scene)["cube"] + int(layout.cube_offset(row, above, 0, 0, scene.nd,
                                                             scene.num_tx))
        last = cell + BEAT_BYTES
        window(case, last, last + BEAT_BYTES - 1, tt.RESP_SLVERR, True, skip=1, by_beat=True)
        return last, last, "read"

    out.append(fail_then_good(test, "avg_neighbour_beat", (321, 322), neighbour,
                              bad_fields=averaged, tuning=tuning))

    bad = small(323, 0)
    row_dexp, dbin_dexp = detected_cell(bad, frame.run_scene(bad))
    print("Doppler exponent entry of the cell at range %d, Doppler %d" % (row_dexp, dbin_dexp))

    def dexp_read(case, scene):
        entry = bases(scene)["dexp"] + int(layout.dexp_offset(row_dexp, dbin_dexp // 8,
                                                              scene.nd))
        window(case, entry, entry + DEXP_ENTRY_BYTES - 1, tt.RESP_DECERR, True)
        return entry, entry + DEXP_ENTRY_BYTES - 1, "read"

    out.append(fail_then_good(test, "dexp_read", (323, 324), dexp_read))
    return out


def status_after_error(test):
    """SLVERR on a Doppler read, and then DECERR on the status write of the
    failed frame: the record stays unwritten, the error registers take the
    status write (CLASS 1), the head advances and the next frame compares."""
    case = Case(test, "status_after_error")
    bad = small(327, 0)
    good = small(328, 1)
    tile = tile_address(bad, tiles(bad) // 2)
    status = bases(bad)["status"]
    window(case, tile, tile + TILE_BYTES - 1, tt.RESP_SLVERR, True)
    window(case, status, status + 63, tt.RESP_DECERR, False)
    tt.setup(case, [bad, good], 2)
    results = [failed(case, bad), case.expect(good)]
    case.watch_status()
    case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
    finish(case, 2, results[1:], results[:1],
           error=tt.ERR_VALID | (1 << 8) | tt.CODE_WR[tt.RESP_DECERR])
    case.read(tt.REG_ERR_ADDR_LO, status & 0xFFFFFFFF)
    case.read(tt.REG_ERR_ADDR_HI, status >> 32, 0xFF)
    case.read(tt.REG_ERR_RING_INDEX, 0, 0x1FFF)
    case.read(tt.REG_ERR_FRAME_ID, tt.ERR_KNOWN | bad.desc["frame_id"], tt.ERR_KNOWN | 0xFFFF)
    case.compare_all()
    case.add("COMPARE %s" % case.zero_words(status, STATUS_WORDS, "status_unwritten"))
    case.finish()

    def check(output):
        fails = tt.status_order(case, output)
        seen = [(r[0], min(r[4])) for r in error_responses(output)]
        wanted = [("read", tile), ("write", status)]
        if sorted(set(seen)) != sorted(wanted) or seen[0] != wanted[0]:
            fails.append("error responses %s, expected the read at %x and then the status "
                         "write at %x" % ([(k, hex(a)) for k, a in sorted(set(seen))], tile,
                                          status))
        return fails
    return case, check


def limit_case(test):
    """DET_LIMIT 3 and RECORD_LIMIT 2 below the frame's detections, with
    SLVERR on the first point-cloud burst: nothing is written past the
    record region and the next frame completes."""
    case = Case(test, "record_limit")
    limit = 2
    bad = place(scene_of(112, 7, 5, 1, count=5, noise_rms=2.0), 0, det_limit=3,
                record_limit=limit, refine_limit=0)
    good = small(326, 1)
    pc = bases(bad)["pc"]
    window(case, pc, pc + tt.RECORD_BYTES * limit - 1, tt.RESP_SLVERR, False)
    tt.setup(case, [bad, good], 2)
    bad_result = failed(case, bad)
    status = bad_result.status
    print("model: %d detections, %d listed, %d records, %d dropped" % (
        status["detections"], status["listed"], status["records"], status["dropped"]))
    if not (status["list_overflow"] and status["record_overflow"]):
        raise SystemExit("FAIL the scene does not overflow both limits")
    good_result = case.expect(good)
    case.watch_status()
    case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
    finish(case, 2, [good_result], [bad_result])
    path = dump_status(case, bad, "f0")
    past = pc + tt.RECORD_BYTES * limit
    case.compare_all()
    case.add("COMPARE %s" % case.zero_words(past, (tt.PAGE_BYTES - tt.RECORD_BYTES * limit) // 4,
                                            "past_limit"))
    case.finish()
    check = status_check(path, bad, pc, past - 1, "write")
    return case, lambda output: tt.status_order(case, output) + check(output)


def test_overlap(test):
    """A processing frame that fails while the next one acquires, an
    acquiring frame that fails while the one before it processes (its
    status then waits for that frame to retire), and a failed frame whose
    status write fails too, each followed by frames that compare."""
    out = [status_after_error(test)]

    # Frame 0 fails in its Doppler pass while frame 1 arrives
    case = Case(test, "process_fails")
    bad = small(331, 0, 2)
    good = small(332, 1)
    tile = tile_address(bad, tiles(bad) // 4)
    window(case, tile, tile + TILE_BYTES - 1, tt.RESP_SLVERR, True)
    tt.setup(case, [bad, good], 2)
    results = [failed(case, bad), case.expect(good)]
    case.watch_status()
    case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
    case.add("SENT %d %d" % (len(bad.beats[0]) + 1, tt.FRAME_LIMIT))
    finish(case, 2, results[1:], results[:1])
    path = dump_status(case, bad, "f0")
    case.compare_all()
    case.finish()
    status = status_check(path, bad, tile, tile, "read")

    def check_first(output, case=case, status=status):
        fails = tt.status_order(case, output) + status(output)
        marks = dict(line.split()[1:3] for line in output.splitlines()
                     if line.startswith("CYCLE "))
        responses = error_responses(output)
        last = bench.events(output, "last_beat")
        start = int(marks.get("sent_%d" % (len(bad.beats[0]) + 1), -1))
        if responses and last and not start < responses[0][3] < int(last[0][0]):
            fails.append("the error at cycle %d did not meet frame 1's input (%d to %s)" % (
                responses[0][3], start, last[0][0]))
        return fails
    out.append((case, check_first))

    # Frame 1 fails on a cube write while frame 0 processes
    case = Case(test, "acquire_fails")
    first = small(333, 0, 2)
    bad = small(334, 1)
    third = small(335, 2, 1)
    tile = tile_address(bad, tiles(bad) // 2)
    window(case, tile, tile + TILE_BYTES - 1, tt.RESP_DECERR, False)
    tt.setup(case, [first, bad, third], 3)
    results = [case.expect(first), failed(case, bad), case.expect(third)]
    case.watch_status()
    case.stream(tt.joined([(first, None), (bad, tt.flush_gap(first, bad)),
                           (third, tt.flush_gap(bad, third))]))
    case.add("SENT %d %d" % (len(first.beats[0]), tt.FRAME_LIMIT))
    finish(case, 3, [results[0], results[2]], [results[1]], acquiring=True)
    path = dump_status(case, bad, "f1")
    case.compare_all()
    case.finish()
    status_second = status_check(path, bad, tile, tile, "write")

    def check_second(output, case=case, status=status_second, first=first):
        fails = tt.status_order(case, output) + status(output)
        marks = dict(line.split()[1:3] for line in output.splitlines()
                     if line.startswith("CYCLE "))
        writes = [int(e[1]) for e in bench.events(output, "write")
                  if int(e[0], 16) == bases(first)["status"]]
        responses = error_responses(output)
        start = int(marks.get("sent_%d" % len(first.beats[0]), -1))
        if responses and writes and not start < responses[0][3] < writes[0]:
            fails.append("the error at cycle %d did not meet frame 0's processing (%d to %d)"
                         % (responses[0][3], start, writes[0]))
        return fails
    out.append((case, check_second))
    return out


def test_combined(test):
    """Two error responses in one frame, a DECERR and then a SLVERR, on two
    Doppler reads and on two cube writes, so the status keeps the first, and
    an error on the point-cloud write of a frame past its detection and
    record limits."""
    out = []
    for name, seeds, read in (("two_reads", (341, 342), True), ("two_writes", (343, 344), False)):
        def place_error(case, scene, read=read):
            first = tile_address(scene, tiles(scene) // 2)
            second = first + TILE_BYTES
            case.add("INORDER")
            window(case, first, first + TILE_BYTES - 1, tt.RESP_DECERR, read)
            window(case, second, second + TILE_BYTES - 1, tt.RESP_SLVERR, read)
            return first, second, "read" if read else "write"
        case, status = fail_then_good(test, name, seeds, place_error, acquiring=not read,
                                      latency=(LONG_LATENCY, LONG_LATENCY))

        def check(output, status=status):
            fails = status(output)
            hit = {(r[0], r[1] - r[1] % TILE_BYTES, r[2]) for r in error_responses(output)}
            print("error responses given: %s" % sorted((k, hex(a), s) for k, a, s in hit))
            if len(hit) < 2:
                fails.append("only %d erroneous burst was given, so the case has one error"
                             % len(hit))
            return fails
        out.append((case, check))
    out.append(limit_case(test))
    return out


def stopped(output, window_check=True):
    """Checks of a STOP set while an erroneous burst is outstanding: an
    error response arrives while stopped, no address is accepted until STOP
    clears, and AXI_IDLE is read only once nothing is outstanding."""
    marks = {}
    for line in output.splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "CYCLE":
            marks[words[1]] = int(words[2])
    if any(n not in marks for n in ("stop", "idle", "resume")):
        return ["missing CYCLE marks"]
    stop, idle, resume = marks["stop"], marks["idle"], marks["resume"]
    trace = outstanding(output)
    before = [t for t in trace if t[0] <= stop]
    reads, writes = (before[-1][2], before[-1][3]) if before else (0, 0)
    responses = [r for r in error_responses(output) if stop < r[3] <= idle]
    print("STOP at %d with %d reads and %d writes outstanding, %d error responses while "
          "stopped, AXI_IDLE read at %d, STOP cleared at %d" % (
              stop, reads, writes, len(responses), idle, resume))
    fails = []
    if window_check and not responses:
        fails.append("no error response arrived while STOP was set")
    issued = [t for t in trace if stop + 2 < t[0] <= resume and t[1] in ("AR", "AW")]
    if issued:
        fails.append("%d addresses accepted while stopped, first at %d" % (
            len(issued), issued[0][0]))
    ended = [t for t in trace if t[0] <= idle]
    if ended and (ended[-1][2] or ended[-1][3]):
        fails.append("AXI_IDLE read at %d with %d reads and %d writes outstanding" % (
            idle, ended[-1][2], ended[-1][3]))
    return fails


def stop_on(case, read, address):
    """CTRL.STOP right after the address handshake at `address`, then
    AXI_IDLE, and STOP held for 3,000 cycles."""
    case.add("AWAIT %d %x %d" % (int(read), address, ADDRESS_LIMIT))
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE | tt.CTRL_STOP)
    case.add("CYCLE stop")
    case.read(tt.REG_STATUS, 0, tt.STATUS_AXI_IDLE)
    case.poll(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE, 20000)
    case.add("CYCLE idle")
    case.wait(3000)
    case.read(tt.REG_STATUS, tt.STATUS_AXI_IDLE, tt.STATUS_AXI_IDLE)


def test_stop(test):
    """CTRL.STOP set while an erroneous Doppler read, an erroneous cube write
    or a descriptor fetch with an erroneous second beat is outstanding, at
    600 cycles of latency. AXI_IDLE comes, no address is issued and no status
    written while stopped, and after STOP clears the failure is reported and
    the next frame completes."""
    out = []
    for name, seeds, read in (("read", (351, 352), True), ("write", (353, 354), False)):
        case = Case(test, name)
        bad = small(seeds[0], 0)
        good = small(seeds[1], 1)
        tile = tile_address(bad, tiles(bad) // 2)
        case.add("LATENCY %d %d" % (LONG_LATENCY, LONG_LATENCY))
        window(case, tile, tile + TILE_BYTES - 1, tt.RESP_SLVERR, read)
        tt.setup(case, [bad, good], 2)
        results = [failed(case, bad), case.expect(good)]
        case.watch_status()
        case.stream(tt.joined([(bad, None), (good, tt.flush_gap(bad, good))]))
        stop_on(case, read, tile)
        case.read(tt.REG_FRAME_COUNT, 0)
        case.add("COMPARE %s" % case.zero_words(bases(bad)["status"], STATUS_WORDS,
                                                "held_status"))
        case.add("CYCLE resume")
        case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
        finish(case, 2, results[1:], results[:1], acquiring=not read)
        path = dump_status(case, bad, "f0")
        case.compare_all()
        case.finish()
        status = status_check(path, bad, tile, tile + TILE_BYTES - 1,
                              "read" if read else "write")
        out.append((case, lambda output, case=case, status=status: (
            tt.status_order(case, output) + status(output) + stopped(output))))
    out.append(stop_descriptor(test))
    return out


def stop_descriptor(test):
    """STOP while the fetch of descriptor 0 is outstanding, whose second
    beat alone answers SLVERR: the ring halts with the error registers set,
    stays halted after STOP clears, and restarts for a normal frame."""
    case = Case(test, "descriptor")
    scene = small(355, 0)
    second = tt.RING_BASE + BEAT_BYTES
    case.add("LATENCY %d %d" % (LONG_LATENCY, LONG_LATENCY))
    window(case, second, second + BEAT_BYTES - 1, tt.RESP_SLVERR, True, by_beat=True)
    tt.setup(case, [scene], 1, armed=False)
    stop_on(case, True, tt.RING_BASE)
    halted = tt.STATUS_AXI_IDLE | tt.STATUS_RING_HALTED
    case.read(tt.REG_STATUS, halted, halted | tt.STATUS_CONTEXTS)
    case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | tt.CODE_RD[tt.RESP_SLVERR], 0x800003FF)
    case.add("SHOW %03x" % tt.REG_ERR_ADDR_LO)
    case.read(tt.REG_ERR_ADDR_HI, 0, 0xFF)
    case.read(tt.REG_ERR_RING_INDEX, 0, 0x1FFF)
    case.add("SHOW %03x" % tt.REG_ERR_FRAME_ID)
    case.read(tt.REG_IRQ_STATUS, tt.IRQ_ERROR, 0x7)
    case.add("IRQ %x" % tt.IRQ_ERROR)
    case.add("CYCLE resume")
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.wait(2000)
    case.read(tt.REG_STATUS, halted, halted | tt.STATUS_CONTEXTS)
    case.read(tt.REG_FRAME_COUNT, 0)
    case.read(tt.REG_RING_HEAD, 0, 0x1FFF)

    # Restart
    case.write(tt.REG_CTRL, 0)
    case.write(tt.REG_RING_HEAD, 0)
    case.write(tt.REG_ERR_STATUS, tt.ERR_VALID)
    case.write(tt.REG_IRQ_STATUS, 0x7)
    case.write(tt.REG_CTRL, tt.CTRL_ENABLE)
    case.poll(tt.REG_STATUS, 1 << 4, tt.STATUS_CONTEXTS, 20000)
    result = case.expect(scene)
    case.stream(scene.beats)
    tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
    case.read(tt.REG_ERR_STATUS, 0, tt.ERR_VALID)
    case.compare_all()
    case.finish()

    # A fetch error gives the descriptor address and no known frame ID, even
    # when the beat holding the frame ID arrived without error
    def check(output):
        fails = stopped(output)
        shown = {int(e[0], 16): int(e[1], 16) for e in bench.events(output, "register")}
        if tt.REG_ERR_ADDR_LO not in shown or tt.REG_ERR_FRAME_ID not in shown:
            return fails + ["error registers not read"]
        address, frame_id = shown[tt.REG_ERR_ADDR_LO], shown[tt.REG_ERR_FRAME_ID]
        print("ERR_ADDR %x, ERR_FRAME_ID %08x" % (address, frame_id))
        if address != tt.RING_BASE:
            fails.append("ERR_ADDR %x, expected %x" % (address, tt.RING_BASE))
        if frame_id != 0:
            fails.append("ERR_FRAME_ID %08x, expected 0" % frame_id)
        return fails
    return case, check


TESTS = {
    "reads": test_reads,
    "writes": test_writes,
    "late": test_late,
    "overlap": test_overlap,
    "combined": test_combined,
    "stop": test_stop,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    args = parser.parse_args()
    name = "top_mem_" + args.test
    cases = TESTS[args.test](name)
    fails = bench.run_cases(name, cases, trace=args.test == "stop")
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
