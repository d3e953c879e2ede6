#!/usr/bin/env python3
# ============================================================================
# top_review.py : plan-review cases of kr_rsp at the top level
# ============================================================================
"""Usage: python3 dv/top/top_review.py TEST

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

import numpy as np  # noqa: E402

import bench  # noqa: E402
import kr_scene  # noqa: E402
from kr_model import double, layout  # noqa: E402
from top_memory import (dump_status, failed, finish, status_check, tile_address,  # noqa: E402
                        tiles, window)

# Tuning and status codes of the input-error cases
GAP_CYCLES = 4000
TIMEOUT_CYCLES = 2000
RESUME_IDLE = 4500
STATUS_MISSING = 0x10
STATUS_TIMEOUT_LAST = 0x15

# Paced frame behind a burst frame
BACKLOG_GAP = 16_000
OVERLAP_LIMIT = 4 * tt.FRAME_LIMIT

# Every configuration RAM of the second frame in bank 1, because its T differs
OTHER_BANKS = dict(rwin_bank=1, dwin_bank=1, cal_bank=1, steer_bank=1, ucode_bank=1)

# Data of a read beat answered with an error
ERROR_DATA = 0xDEADBEEF

# Hold checks of a failed frame behind a processing one
HOLD_MARGIN = 300


# ============================================================================
# Helpers
# ============================================================================

def cut_beats(scene, keep):
    """Beats of both ports up to `keep` beats per port."""
    return [beats.edited(delete=range(keep, len(beats))) for beats in scene.beats]


def status_writes(case, output):
    """Status records written once each and in ring order, among write events
    that also watch other addresses."""
    wanted = [bases(s)["status"] for s, _, _ in case.frames]
    seen = [int(e[0], 16) for e in bench.events(output, "write") if int(e[0], 16) in wanted]
    if seen != wanted:
        return ["status writes %s, expected %s in ring order" % (
            [hex(a) for a in seen], [hex(a) for a in wanted])]
    return []


def held(case, bad):
    """Registers and memory while a failed frame waits for an older frame
    that still processes. The two STATUS reads bracket the other checks, so
    they are known to fall inside the hold."""
    case.read(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    case.read(tt.REG_RING_HEAD, 0, 0x1FFF)
    case.read(tt.REG_FRAME_COUNT, 0)
    case.read(tt.REG_IRQ_STATUS, 0, 0x7)
    case.add("IRQMASK 0 7")
    case.read(tt.REG_DISCARD_COUNT, 0)
    case.add("COMPARE %s" % case.zero_words(bases(bad)["status"], 16, "held_status"))
    case.read(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)


# ============================================================================
# Tests
# ============================================================================

def test_resume_gap(test):
    """Design review R12 and R5: a frame that ends on an input error, then a
    frame whose input comes RESUME_IDLE cycles after the last beat. That is
    after CHIRP_TIMEOUT and FRAME_GAP counted from the last beat, but before
    FRAME_GAP counted from the timeout, so the frame starts only if the idle
    time before the timeout counts towards its gap."""
    out = []
    tuning = {"CHIRP_TIMEOUT": TIMEOUT_CYCLES, "FRAME_GAP": GAP_CYCLES}
    for name, seeds, code in (("timeout_last", (201, 202), STATUS_TIMEOUT_LAST),
                              ("missing", (203, 204), STATUS_MISSING)):
        case = Case(test, name)
        bad = place(scene_of(seeds[0], 7, 5, 2, tuning=tuning, pace="paced"), 0)
        per_chirp = 2 * bad.nr
        if name == "timeout_last":
            # One sample time of the last chirp is never sent
            keep = len(bad.beats[0]) - 2
        else:
            # Chirps from 40 on are never sent
            keep = 40 * per_chirp
        bad = dataclasses.replace(bad, beats=cut_beats(bad, keep))
        good = place(scene_of(seeds[1], 7, 5, 2, tuning=tuning), 1)
        tt.setup(case, [bad, good], 2)
        results = [case.expect(bad), case.expect(good)]
        status = results[0].status
        print("model %s: status 0x%02x at chirp %d" % (name, status["status"],
                                                       status["err_chirp"]))
        if status["status"] != code:
            raise SystemExit("FAIL the model gives status 0x%02x for the %s case" % (
                status["status"], name))
        case.watch_status()
        case.stream(tt.joined([(bad, None), (good, RESUME_IDLE)]))
        tt.final_checks(case, 2, tt.irq_of(results), discards=0)
        case.compare_all()
        case.finish()
        out.append((case, lambda output, case=case: status_writes(case, output)))
    return out


def test_ingress_overlap(test):
    """Design review R8 at Nd 64: a frame paced at 16 channels x 20 Msps
    acquired while the Doppler pass of a burst frame before it runs, at 1 us
    latency with a 5 us write stall every 15,000 cycles. TREADY never falls
    during the paced frame, both frames compare, and the Doppler write-back
    of the first frame must fall inside the paced input."""
    case = Case(test, "overlap_nd64")
    first = place(scene_of(211, 7, 6, 4), 0)
    second = place(scene_of(212, 7, 6, 2, pace="paced"), 1, **OTHER_BANKS)
    case.add("LATENCY %d %d" % (tt.LATENCY_1US, tt.LATENCY_1US))
    tt.setup(case, [first, second], 2, load=[first, second])
    results = [case.expect(first), case.expect(second)]
    case.watch_status()
    first_tile = bases(first)["cube"]
    last_tile = tile_address(first, tiles(first) - 1)
    for address in (first_tile, last_tile):
        case.add("WATCH %x" % address)
    gap = tt.flush_gap(first, second) + BACKLOG_GAP
    case.stream(tt.joined([(first, None), (second, gap)]))
    case.add("SENT %d %d" % (len(first.beats[0]), OVERLAP_LIMIT))
    case.add("STALLCLEAR")
    span = gap + int(sum(second.beats[0].gap[1:]) + len(second.beats[0]))
    elapsed = 0
    stalls = 0
    while elapsed + 20000 < span:
        case.wait(15000)
        case.add("WSTALL %d" % tt.STALL_5US)
        elapsed += 15000
        stalls += 1
    tt.final_checks(case, 2, tt.irq_of(results), discards=0, limit=OVERLAP_LIMIT)
    case.add("NOSTALL")
    case.compare_all()
    case.finish()
    print("paced frame: %d cycles from the first frame's last beat, %d write stalls" % (
        span, stalls))

    def check(output):
        fails = status_writes(case, output)
        times = {}
        for address, cycle in bench.events(output, "write"):
            times.setdefault(int(address, 16), []).append(int(cycle))
        last = bench.events(output, "last_beat")
        marks = dict(line.split()[1:3] for line in output.splitlines()
                     if line.startswith("CYCLE "))
        sent = marks.get("sent_%d" % len(first.beats[0]))
        if any(len(times.get(a, [])) < 2 for a in (first_tile, last_tile)) or \
                not last or sent is None:
            return fails + ["missing write events of the watched tiles"]
        pass_start, pass_end = times[first_tile][1], times[last_tile][1]
        paced_start, paced_end = int(sent) + gap, int(last[0][0])
        inside = min(pass_end, paced_end) - max(pass_start, paced_start)
        share = max(inside, 0) / (pass_end - pass_start)
        print("first frame Doppler write-back from cycle %d to %d, paced input from about "
              "%d to %d, %.1f %% of the pass inside it" % (pass_start, pass_end, paced_start,
                                                          paced_end, 100 * share))
        if share < 0.95:
            fails.append("only %.1f %% of the Doppler pass lies inside the paced input" % (
                100 * share))
        return fails
    return [(case, check)]


def test_retire_hold(test):
    """Design review R4: a frame that fails before processing while the frame
    before it processes. Its status write, interrupt and head advance are
    held: RING_HEAD, FRAME_COUNT, IRQ_STATUS, the interrupt outputs and its
    status record are checked during the hold, and the records are written
    in ring order. One case fails the descriptor check, the other takes a
    DECERR on the last cube tile, so no input of the failed frame is left to
    discard."""
    out = []

    # Descriptor check
    case = Case(test, "descriptor")
    first = place(scene_of(221, 7, 5, 2), 0)
    bad = place(scene_of(222, 7, 5, 2), 1, train_d=2, rank_d=10)
    third = place(scene_of(223, 7, 5, 2), 2)
    if not layout.check_descriptor(layout.pack_descriptor(bad.desc)):
        raise SystemExit("FAIL the bad descriptor passes the model's checks")
    tt.setup(case, [first, bad, third], 1)
    results = [case.expect(s) for s in (first, bad, third)]
    case.watch_status()
    case.stream(first.beats)
    case.poll(tt.REG_STATUS, tt.STATUS_PROCESSING, tt.STATUS_PROCESSING)
    case.write(tt.REG_RING_TAIL, 3)
    case.wait(2000)
    held(case, bad)
    case.stream(tt.joined([(third, third.tuning["FRAME_GAP"] + 8)]))
    tt.final_checks(case, 3, tt.irq_of(results))
    case.compare_all()
    case.finish()
    out.append((case, lambda output, case=case: status_writes(case, output)))

    # Cube write error
    case = Case(test, "cube_write")
    first = place(scene_of(224, 7, 5, 4), 0)
    bad = place(scene_of(225, 7, 5, 1), 1)
    third = place(scene_of(226, 7, 5, 1), 2)
    tile = tile_address(bad, tiles(bad) - 1)
    window(case, tile, tile + 511, tt.RESP_DECERR, False)
    tt.setup(case, [first, bad, third], 3)
    results = [case.expect(first), failed(case, bad), case.expect(third)]
    case.watch_status()
    case.stream(tt.joined([(first, None), (bad, tt.flush_gap(first, bad)),
                           (third, tt.flush_gap(bad, third))]))
    case.add("AWAIT 0 %x %d" % (tile, tt.FRAME_LIMIT))
    case.wait(HOLD_MARGIN)
    held(case, bad)
    finish(case, 3, [results[0], results[2]], [results[1]], acquiring=True)
    path = dump_status(case, bad, "f1")
    case.compare_all()
    case.finish()
    status = status_check(path, bad, tile, tile, "write")
    out.append((case, lambda output, case=case, status=status: (
        status_writes(case, output) + status(output))))
    return out


def error_data_pages(scene, beat):
    """Status and point-cloud bases of the scene's descriptor with the words
    of one beat replaced by the data that the memory model returns with an
    error response."""
    words = list(layout.pack_descriptor(scene.desc))
    for index in range(8 * beat, 8 * beat + 8):
        words[index] = ERROR_DATA
    desc = layout.unpack_descriptor(words)
    return [desc["status_page"] << 12, desc["pc_page"] << 12]


def test_descriptor_data(test):
    """Design review R6: one beat of the descriptor fetch answers with an
    error and the other carries the good descriptor. The ring halts, and
    until software restarts it no write address and no read other than the
    fetch is issued, so no address came from the failed descriptor. The
    status and point-cloud pages named by either beat's data stay zero."""
    out = []
    for beat, resp in ((0, tt.RESP_DECERR), (1, tt.RESP_SLVERR)):
        case = Case(test, "beat%d" % beat)
        scene = place(scene_of(231 + beat, 7, 5, 2), 0)
        low = tt.RING_BASE + 32 * beat
        window(case, low, low + 31, resp, True, by_beat=True)
        tt.setup(case, [scene], 1, armed=False)
        case.poll(tt.REG_STATUS, tt.STATUS_RING_HALTED, tt.STATUS_RING_HALTED, 20000)
        case.wait(2000)
        case.read(tt.REG_STATUS, tt.STATUS_RING_HALTED | tt.STATUS_AXI_IDLE,
                  tt.STATUS_RING_HALTED | tt.STATUS_AXI_IDLE | tt.STATUS_CONTEXTS)
        case.read(tt.REG_ERR_STATUS, tt.ERR_VALID | tt.CODE_RD[resp])
        case.read(tt.REG_ERR_ADDR_LO, tt.RING_BASE)
        case.read(tt.REG_ERR_FRAME_ID, 0)
        case.read(tt.REG_FRAME_COUNT, 0)
        pages = error_data_pages(scene, beat) + [bases(scene)["status"], bases(scene)["pc"]]
        for number, address in enumerate(pages):
            case.add("COMPARE %s" % case.zero_words(address, 16, "page%d" % number))
        case.add("CYCLE restart")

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
        case.compare_all()
        case.finish()

        def check(output):
            marks = dict(line.split()[1:3] for line in output.splitlines()
                         if line.startswith("CYCLE "))
            if "restart" not in marks:
                return ["no restart mark"]
            restart = int(marks["restart"])
            reads, writes = [], []
            for line in output.splitlines():
                words = line.split()
                if len(words) < 4 or words[0] != "TRACE" or int(words[1]) >= restart:
                    continue
                if words[2] == "AR":
                    reads.append(int(words[6], 16))
                elif words[2] == "AW":
                    writes.append(int(words[4], 16))
            print("before the restart: reads at %s, writes at %s" % (
                [hex(a) for a in reads], [hex(a) for a in writes]))
            fails = []
            if reads != [tt.RING_BASE]:
                fails.append("reads %s before the restart, expected the one fetch" % (
                    [hex(a) for a in reads]))
            if writes:
                fails.append("writes %s before the restart" % [hex(a) for a in writes])
            return fails
        out.append((case, check))
    return out


def test_precision_512(test):
    """Design review R2 and R15 at Nr 512: the power map of the -1 dBFS tone
    and of the DC plus -0.5 dBFS block-exponent edge scene, T 4, read back
    from memory and compared with the double-precision map."""
    out = []
    for name in ("tone_noise", "dc_edge"):
        case = Case(test, name)
        scene = place(kr_scene.preset(name, seed=5, log2_nr=9, log2_nd=5, num_tx=4,
                                      desc={"pmap_en": 1}, tuning={"DC_SHIFT": 0}), 0)
        tt.setup(case, [scene], 1)
        result = case.expect(scene)
        case.stream(scene.beats)
        tt.final_checks(case, 1, tt.irq_of([result]), discards=0)
        case.add("DUMP %x %d pmap_design.txt" % (bases(scene)["pmap"], scene.nr * scene.nd))
        case.compare_all()
        case.finish()

        def figures(output, case=case, scene=scene, name=name):
            words = bench.dumped_words(os.path.join(case.dir, "pmap_design.txt"))
            if len(words) != scene.nr * scene.nd:
                return ["no power map dumped"]
            power = np.array(words, dtype=np.int64).reshape(scene.nr, scene.nd)
            rise, strongest, peak, cells = double.precision_figures(scene, power)
            print("%s Nr %d: noise floor %+.4f dB (limit 0.1), strongest non-target bin "
                  "%+.4f dB (limit 1), strongest floor bin %+.4f dB (limit 1), %d noise "
                  "cells" % (name, scene.nr, rise, strongest, peak, cells))
            fails = []
            if abs(rise) > 0.1:
                fails.append("noise floor moved %.4f dB" % rise)
            if abs(strongest) > 1.0:
                fails.append("strongest non-target bin off by %.4f dB" % strongest)
            if abs(peak) > 1.0:
                fails.append("strongest floor bin off by %.4f dB" % peak)
            return fails
        out.append((case, figures))
    return out


TESTS = {
    "resume_gap": test_resume_gap,
    "ingress_overlap": test_ingress_overlap,
    "retire_hold": test_retire_hold,
    "descriptor_data": test_descriptor_data,
    "precision_512": test_precision_512,
}

# Tests whose checks read the bus trace
TRACED = ("descriptor_data",)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    args = parser.parse_args()
    name = "top_" + args.test
    cases = TESTS[args.test](name)
    trace = args.trace or args.test in TRACED
    fails = bench.run_cases(name, cases, trace=trace)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
