#!/usr/bin/env python3
# ============================================================================
# top_test.py : top-level test cases of kr_rsp
# ============================================================================
"""Usage: python3 dv/top/top_test.py TEST

Writes the case folders of TEST under build/top/TEST, runs tb_kr_rsp on each
and prints PASS or FAIL. The testbench is built once into build/top/tb and
shared by every test.
"""
import argparse
import dataclasses
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path[:0] = [os.path.join(ROOT, "dv", "model"), os.path.join(ROOT, "dv", "scene"),
                os.path.dirname(os.path.abspath(__file__))]

import kr_scene  # noqa: E402
from kr_model import afft, double, frame, layout, refine, vectors  # noqa: E402

import bench  # noqa: E402

# ============================================================================
# Registers and constants
# ============================================================================

REG_ID = 0x000
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_RING_BASE_LO = 0x010
REG_RING_BASE_HI = 0x014
REG_RING_SIZE = 0x018
REG_RING_TAIL = 0x01C
REG_RING_HEAD = 0x020
REG_IRQ_STATUS = 0x030
REG_ERR_STATUS = 0x080
REG_ERR_ADDR_LO = 0x084
REG_ERR_ADDR_HI = 0x088
REG_ERR_RING_INDEX = 0x08C
REG_ERR_FRAME_ID = 0x090
REG_DISCARD_COUNT = 0x094
REG_FRAME_COUNT = 0x098
REG_RAM_CTRL = 0x100
REG_RAM_DATA = 0x104

ID_VALUE = 0x4B525350
CTRL_ENABLE = 1
CTRL_STOP = 2
STATUS_AXI_IDLE = 1 << 0
STATUS_RING_HALTED = 1 << 1
STATUS_ACQUIRING = 1 << 2
STATUS_PROCESSING = 1 << 3
STATUS_CONTEXTS = 0xF << 4
IRQ_DONE, IRQ_OVERFLOW, IRQ_ERROR = 1, 2, 4
ERR_VALID = 1 << 31
ERR_KNOWN = 1 << 31
RESP_SLVERR, RESP_DECERR = 2, 3
CODE_RD = {RESP_SLVERR: 0x20, RESP_DECERR: 0x21}
CODE_WR = {RESP_SLVERR: 0x22, RESP_DECERR: 0x23}

RING_BASE = 0x1000
PAGE_STRIDE = 0x100000
REGION_PAGES = ("cube_page", "rexp_page", "dexp_page", "pmap_page", "pc_page",
                "status_page")
RAM_IDS = {"rwin": 0, "dwin": 1, "cal": 2, "steer": 3, "ucode": 4}
RAM_BANK_FIELD = {"rwin": "rwin_bank", "dwin": "dwin_bank", "cal": "cal_bank",
                  "steer": "steer_bank", "ucode": "ucode_bank"}
FRAME_LIMIT = 1_500_000
FRAME_ID_BASE = 0x5A00
LATENCY_1US = 533
STALL_5US = 2665

# Processing budget of the requirements
BUDGET_PER_SAMPLE = 1.05
BUDGET_PER_DETECTION = 2500

# Point-cloud writer bursts
RECORD_BYTES = 16
RECORDS_PER_BURST = 32
PAGE_BYTES = 4096


# ============================================================================
# Frames
# ============================================================================

def place(scene, index, frame_id=None, **fields):
    """Scene with its frame ID, its regions 4 GB x index above the default
    bases, and further descriptor fields."""
    desc = dict(scene.desc, frame_id=FRAME_ID_BASE + index if frame_id is None else frame_id)
    for name in REGION_PAGES:
        desc[name] = scene.desc[name] + PAGE_STRIDE * index
    desc.update(fields)
    return dataclasses.replace(scene, desc=desc)


def bases(scene):
    return layout.region_bases(scene.desc)


def flush_gap(*scenes):
    """Idle cycles between two frames: the range FFT flush of the larger
    frame and FRAME_GAP, with a margin."""
    nr = max(s.nr for s in scenes)
    return max(scenes[0].tuning["FRAME_GAP"], 8 * nr + 64) + 16


def joined(parts):
    """Beats of both ports from (scene or beats, gap) parts. The first beat
    of every part gets the given gap, or keeps its own when gap is None."""
    ports = []
    for port in range(2):
        gaps, users, words = [], [], []
        for source, gap in parts:
            beats = source.beats[port] if hasattr(source, "beats") else source[port]
            g = beats.gap.copy()
            if gap is not None:
                g[0] = gap
            gaps.append(g)
            users.append(beats.user)
            words.append(beats.words)
        ports.append(kr_scene.Beats(np.concatenate(gaps), np.concatenate(users),
                                    np.concatenate(words)))
    return ports


def with_fault(scene, kind, chirp):
    return dataclasses.replace(scene, beats=kr_scene.inject_fault(scene, kind, chirp))


def targets(seed, count, nr, nd, low=-40.0, high=-20.0):
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(count):
        out.append(kr_scene.Target(range=rng.uniform(4, nr - 4),
                                   doppler=rng.uniform(-nd / 2 + 2, nd / 2 - 2),
                                   azimuth=rng.uniform(-0.4, 0.4),
                                   elevation=rng.uniform(-0.2, 0.2),
                                   level=rng.uniform(low, high),
                                   phase=rng.uniform(0, 2 * np.pi)))
    return out


def scene_of(seed, log2_nr=7, log2_nd=5, num_tx=2, count=3, gains="unit", **args):
    nr, nd = 1 << log2_nr, 1 << log2_nd
    return kr_scene.make_scene(log2_nr=log2_nr, log2_nd=log2_nd, num_tx=num_tx,
                               targets=targets(seed, count, nr, nd), gains=gains,
                               seed=seed, **args)


# ============================================================================
# Case writer
# ============================================================================

class Case:
    """Command script, stimulus and expect files of one testbench run."""

    def __init__(self, test, name):
        self.dir = os.path.join(ROOT, "build", "top", test, name)
        self.name = name
        os.makedirs(self.dir, exist_ok=True)
        for old in os.listdir(self.dir):
            if old.endswith(".txt"):
                os.remove(os.path.join(self.dir, old))
        self.lines = []
        self.files = 0
        self.frames = []

    def add(self, text):
        self.lines.append(text)

    def write(self, offset, data):
        self.add("W %03x %08x" % (offset, data))

    def refused(self, offset, data):
        self.add("X %03x %08x" % (offset, data))

    def read(self, offset, value, mask=0xFFFFFFFF):
        self.add("R %03x %08x %08x" % (offset, value, mask))

    def poll(self, offset, value, mask, limit=FRAME_LIMIT):
        self.add("POLL %03x %08x %08x %d" % (offset, value, mask, limit))

    def wait(self, cycles):
        self.add("WAIT %d" % cycles)

    def file_name(self, stem):
        self.files += 1
        return "%02d_%s.txt" % (self.files, stem)

    def ring(self, scenes, log2_entries=2, base=RING_BASE):
        """Descriptors in the ring from its base, and the ring registers."""
        ring = b"".join(layout.words_to_bytes(layout.pack_descriptor(s.desc))
                        for s in scenes)
        name = self.file_name("ring")
        vectors.write_mem(os.path.join(self.dir, name), base, ring)
        self.add("LOAD %s" % name)
        self.write(REG_RING_BASE_LO, base & 0xFFFFF000)
        self.write(REG_RING_BASE_HI, base >> 32)
        self.write(REG_RING_SIZE, log2_entries)

    def tuning(self, scene):
        for name, value in scene.tuning.items():
            self.write(kr_scene.scene.TUNING_REGS[name][0], value)
        self.write(kr_scene.scene.REG_SHADOW_COMMIT, 1)

    def rams(self, scene):
        """RAM banks that the scene's descriptor names, loaded over APB."""
        for name, words in scene.rams.items():
            bank = scene.desc[RAM_BANK_FIELD[name]]
            self.write(REG_RAM_CTRL, RAM_IDS[name] | (bank << 3))
            for word in words:
                self.write(REG_RAM_DATA, int(word))

    def start(self, tail):
        self.write(REG_CTRL, CTRL_ENABLE)
        self.write(REG_RING_TAIL, tail)

    def stream(self, ports, stem="stream"):
        for port in range(2):
            name = self.file_name("%s%d" % (stem, port))
            vectors.write_beats(os.path.join(self.dir, name), ports[port])
            self.add("STREAM %d %s" % (port, name))

    def expect(self, scene, result=None, status_override=None):
        """Expect files of one frame from the model. The status record may be
        replaced by given fields, for a frame that fails in memory."""
        result = result or frame.run_scene(scene)
        prefix = "f%d_" % len(self.frames)
        if status_override is not None:
            fields = {name: 0 for name, *_ in layout.STATUS_FIELDS}
            fields.update(frame_id=scene.desc["frame_id"], saturated=result.status["saturated"])
            fields.update(status_override)
            mask = np.full(16, 0xFFFFFFFF, dtype=np.uint64)
            mask[13] = 0
            status = (bases(scene)["status"], layout.words_to_bytes(layout.pack_status(fields)),
                      mask)
            result = dataclasses.replace(result, regions={"status": status})
        names = frame.write_expected(scene, self.dir, result, prefix=prefix)
        self.frames.append((scene, result, names))
        return result

    def zero_words(self, address, words, stem):
        """Expect file of words that must still be zero."""
        name = self.file_name(stem)
        vectors.write_expect(os.path.join(self.dir, name),
                             [(address, bytes(4 * words), 0xFFFFFFFF)])
        return name

    def compare_all(self):
        for _, _, names in self.frames:
            for name in names:
                self.add("COMPARE %s" % name)

    def watch_status(self):
        for scene, _, _ in self.frames:
            self.add("WATCH %x" % bases(scene)["status"])

    def finish(self):
        self.add("END")
        with open(os.path.join(self.dir, "commands.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def setup(case, scenes, tail, load=None, log2_entries=2, armed=True):
    """Ring, tuning and RAM banks of the first scene (or of `load`), enable
    and tail. With `armed`, waits until the first descriptor is fetched, so
    the first chirp finds its frame armed at any memory latency."""
    case.ring(scenes, log2_entries)
    case.tuning(scenes[0])
    for scene in (load or scenes[:1]):
        case.rams(scene)
    case.start(tail)
    if armed:
        case.poll(REG_STATUS, 1 << 4, 1 << 4, 20000)


def final_checks(case, count, irq, discards=None, limit=FRAME_LIMIT):
    """Registers after every frame retired and the streams drained."""
    case.add("FRAMES %d %d" % (count, limit))
    case.add("DRAIN %d" % limit)
    case.wait(200)
    case.read(REG_STATUS, STATUS_AXI_IDLE, 0xFF)
    case.read(REG_FRAME_COUNT, count)
    case.read(REG_RING_HEAD, count, 0x1FFF)
    case.read(REG_IRQ_STATUS, irq, 0x7)
    case.add("IRQ %x" % irq)
    if discards is not None:
        case.read(REG_DISCARD_COUNT, discards)


def irq_of(results):
    irq = IRQ_DONE
    for result in results:
        if result.status["status"] != 0:
            irq |= IRQ_ERROR
        if result.status["list_overflow"] or result.status["record_overflow"]:
            irq |= IRQ_OVERFLOW
    return irq


def status_order(case, output):
    """Status records written once each and in ring order."""
    events = bench.events(output, "write")
    wanted = [bases(s)["status"] for s, _, _ in case.frames]
    seen = [int(e[0], 16) for e in events]
    if seen != wanted:
        return ["status writes %s, expected %s in ring order" % (
            [hex(a) for a in seen], [hex(a) for a in wanted])]
    return []


# ============================================================================
# Tests
# ============================================================================

def test_e2e(test):
    """One reduced frame with CA-CFAR, targets on noise, at 1 us latency."""
    case = Case(test, "frame")
    scene = place(kr_scene.preset("targets", seed=1, num_tx=12, desc={"pmap_en": 1}), 0)
    case.add("LATENCY %d %d" % (LATENCY_1US, LATENCY_1US))
    setup(case, [scene], 1)
    result = case.expect(scene)
    case.stream(scene.beats)
    final_checks(case, 1, irq_of([result]), discards=0)
    case.add("DUMP %x 16 status_design.txt" % bases(scene)["status"])
    case.compare_all()
    case.finish()

    def budget(output):
        last = bench.events(output, "last_beat")
        done = bench.events(output, "irq_done")
        if not last or not done:
            return ["no frame-done event to time"]
        cycles = int(done[0][0]) - int(last[0][0])
        samples = scene.nr * scene.nd * scene.num_tx * 16
        detections = result.status["listed"]
        limit = BUDGET_PER_SAMPLE * samples + BUDGET_PER_DETECTION * detections
        proc = bench.dumped_words(os.path.join(case.dir, "status_design.txt"))
        print("frame Nr %d Nd %d T %d: %d cube samples, %d detections" % (
            scene.nr, scene.nd, scene.num_tx, samples, detections))
        print("cycles from the last beat to frame done: %d (%.3f per cube sample), "
              "budget %d" % (cycles, cycles / samples, limit))
        if len(proc) == 16:
            print("PROC_CYCLES in the status record: %d" % proc[13])
        return [] if cycles <= limit else ["processing took %d cycles, budget %d" % (
            cycles, limit)]
    return [(case, budget)]


def test_frames(test):
    """Back-to-back frames of different sizes, CFAR types and RAM banks, with
    the idle bank loaded while frames run."""
    case = Case(test, "frames")
    gains = np.exp(1j * np.deg2rad(np.random.default_rng(7).uniform(-10, 10, 192)))
    first = place(scene_of(21, 7, 5, 2, gains=gains), 0, cfar_type_d=0, cfar_type_r=0)
    second = place(scene_of(22, 8, 6, 3, gains=gains, dwindow="blackman"), 1,
                   cfar_type_d=3, cfar_type_r=3, rank_d=9, rank_r=4, pmap_en=1,
                   rwin_bank=1, dwin_bank=1, cal_bank=1)
    third = place(scene_of(23, 7, 5, 2, gains=gains, window="blackman", dwindow="rect"), 2,
                  cfar_type_d=1, cfar_type_r=2)
    scenes = [first, second, third]
    case.add("STALL 20")
    setup(case, scenes, 1)
    results = [case.expect(s) for s in scenes]
    case.watch_status()
    case.stream(first.beats)

    # Bank 0 latched by the first frame
    case.poll(REG_STATUS, STATUS_ACQUIRING, STATUS_ACQUIRING)
    for ram in ("rwin", "dwin", "cal"):
        ctrl = RAM_IDS[ram] | (5 << 16)
        case.write(REG_RAM_CTRL, ctrl)
        case.refused(REG_RAM_DATA, 0x00012345)
        case.read(REG_RAM_CTRL, ctrl)

    # Second frame loads bank 1 while the first runs
    case.rams(second)
    case.write(REG_RING_TAIL, 2)
    case.stream(joined([(second, flush_gap(first, second))]))

    # Third frame reloads bank 0 once the first has retired
    case.add("FRAMES 1 %d" % FRAME_LIMIT)
    case.read(REG_STATUS, STATUS_ACQUIRING, STATUS_ACQUIRING)
    ctrl = RAM_IDS["rwin"] | (1 << 3) | (7 << 16)
    case.write(REG_RAM_CTRL, ctrl)
    case.refused(REG_RAM_DATA, 0x00012345)
    case.read(REG_RAM_CTRL, ctrl)
    case.rams(third)
    case.write(REG_RING_TAIL, 3)
    case.stream(joined([(third, flush_gap(second, third))]))
    final_checks(case, 3, irq_of(results))
    case.compare_all()
    case.finish()
    return [(case, lambda output: status_order(case, output))]


def test_overlap(test):
    """A frame acquired while the one before it processes, which then waits
    for the back end."""
    case = Case(test, "waiting")
    first = place(scene_of(26, 7, 6, 2), 0)
    second = place(scene_of(27, 7, 5, 1), 1, rwin_bank=1, dwin_bank=1, cal_bank=1)
    setup(case, [first, second], 2, load=[first, second])
    results = [case.expect(first), case.expect(second)]
    case.watch_status()
    case.stream(joined([(first, None), (second, flush_gap(first, second))]))
    case.poll(REG_STATUS, STATUS_PROCESSING | (0x3 << 4),
              STATUS_ACQUIRING | STATUS_PROCESSING | STATUS_CONTEXTS)
    final_checks(case, 2, irq_of(results), discards=0)
    case.compare_all()
    case.finish()
    return [(case, lambda output: status_order(case, output))]


def test_overflow(test):
    """Detection list and record region limits below the frame's targets."""
    out = []
    for name, seed, fields in (("list", 111, dict(det_limit=3, refine_limit=0)),
                               ("records", 112, dict(record_limit=2))):
        case = Case(test, name)
        scene = place(scene_of(seed, 7, 5, 2, count=5, noise_rms=2.0), 0, **fields)
        setup(case, [scene], 1)
        result = case.expect(scene)
        case.stream(scene.beats)
        final_checks(case, 1, irq_of([result]), discards=0)
        case.compare_all()
        case.finish()
        status = result.status
        print("model %s: %d detections, %d listed, %d records, %d dropped, list overflow %d, "
              "record overflow %d" % (name, status["detections"], status["listed"],
                                      status["records"], status["dropped"],
                                      status["list_overflow"], status["record_overflow"]))
        if not (status["list_overflow"] or status["record_overflow"]):
            raise SystemExit("FAIL the %s scene does not overflow its limit" % name)
        out.append((case, None))
    return out


def test_flush(test):
    """A frame with nothing behind it, and Nr 512 then 128 at the minimum gap."""
    single = Case(test, "single")
    scene = place(scene_of(31, 8, 5, 1), 0, pmap_en=1)
    setup(single, [scene], 1)
    result = single.expect(scene)
    single.stream(scene.beats)
    final_checks(single, 1, irq_of([result]), discards=0)
    single.compare_all()
    single.finish()

    change = Case(test, "size_change")
    large = place(scene_of(32, 9, 5, 1, pace="paced"), 0)
    small = place(scene_of(33, 7, 5, 2, pace="paced"), 1)
    small = place(small, 1, rwin_bank=1, dwin_bank=1, cal_bank=1)
    setup(change, [large, small], 2, load=[large, small])
    results = [change.expect(large), change.expect(small)]
    change.watch_status()
    change.stream(joined([(large, None), (small, 8 * large.nr + 64)]))
    final_checks(change, 2, irq_of(results), discards=0)
    change.add("NOSTALL")
    change.compare_all()
    change.finish()
    return [(single, None), (change, lambda output: status_order(change, output))]


def test_input_fault(test, kind):
    """One input fault in a frame, then a normal frame."""
    case = Case(test, kind)
    tuning = {"CHIRP_TIMEOUT": 2000}
    bad = place(scene_of(41, 7, 5, 3, tuning=tuning), 0)
    bad = with_fault(bad, kind, 3)
    good = place(scene_of(42, 7, 5, 3, tuning=tuning), 1)
    case.add("STALL 10")
    setup(case, [bad, good], 2)
    results = [case.expect(bad), case.expect(good)]
    case.watch_status()
    gap = tuning["CHIRP_TIMEOUT"] + flush_gap(bad, good)
    case.stream(joined([(bad, None), (good, gap)]))
    final_checks(case, 2, irq_of(results))
    case.compare_all()
    case.finish()
    print("model: %s fault gives status 0x%02x at chirp %d" % (
        kind, results[0].status["status"], results[0].status["err_chirp"]))
    return [(case, lambda output: status_order(case, output))]


def error_window(case, low, high, resp, on_read, on_write, count=1):
    case.add("ERROR %x %x %d %d %d %d" % (low, high, resp, int(on_read), int(on_write), count))


def test_axi_descriptor(test):
    """Error response to a descriptor fetch: the ring halts, then restarts."""
    out = []
    for resp in (RESP_SLVERR, RESP_DECERR):
        case = Case(test, "resp%d" % resp)
        scene = place(scene_of(51, 7, 5, 2), 0)
        error_window(case, RING_BASE, RING_BASE + 63, resp, True, False)
        setup(case, [scene], 1, armed=False)
        case.poll(REG_STATUS, STATUS_RING_HALTED, STATUS_RING_HALTED, 20000)
        case.wait(100)
        case.read(REG_STATUS, STATUS_RING_HALTED, STATUS_RING_HALTED | STATUS_CONTEXTS)
        case.read(REG_ERR_STATUS, ERR_VALID | CODE_RD[resp])
        case.read(REG_ERR_ADDR_LO, RING_BASE)
        case.read(REG_ERR_ADDR_HI, 0, 0xFF)
        case.read(REG_ERR_RING_INDEX, 0, 0x1FFF)
        case.read(REG_ERR_FRAME_ID, 0, ERR_KNOWN)
        case.read(REG_IRQ_STATUS, IRQ_ERROR, 0x7)
        case.add("IRQ %x" % IRQ_ERROR)
        case.read(REG_FRAME_COUNT, 0)
        case.read(REG_RING_HEAD, 0, 0x1FFF)

        # Restart
        case.write(REG_CTRL, 0)
        case.write(REG_RING_HEAD, 0)
        case.write(REG_ERR_STATUS, ERR_VALID)
        case.write(REG_IRQ_STATUS, 0x7)
        case.read(REG_STATUS, 0, STATUS_RING_HALTED)
        case.read(REG_ERR_STATUS, 0, ERR_VALID)
        case.write(REG_CTRL, CTRL_ENABLE)
        case.poll(REG_STATUS, 1 << 4, STATUS_CONTEXTS, 20000)
        result = case.expect(scene)
        case.stream(scene.beats)
        final_checks(case, 1, irq_of([result]), discards=0)
        case.compare_all()
        case.finish()
        out.append((case, None))
    return out


def failed_frame_case(test, resp, code, on_read, on_write):
    """A frame whose first cube tile answers with an error, then a normal
    frame."""
    case = Case(test, "resp%d" % resp)
    bad = place(scene_of(61, 7, 5, 2), 0)
    good = place(scene_of(62, 7, 5, 2), 1)
    tile = bases(bad)["cube"]
    error_window(case, tile, tile + 511, resp, on_read, on_write)
    setup(case, [bad, good], 2)
    case.expect(bad, status_override=dict(status=code, err_addr_lo=tile & 0xFFFFFFFF,
                                          err_addr_hi=tile >> 32))
    case.expect(good)
    case.watch_status()
    case.stream(joined([(bad, None), (good, flush_gap(bad, good))]))
    final_checks(case, 2, IRQ_DONE | IRQ_ERROR)
    case.read(REG_ERR_STATUS, 0, ERR_VALID)
    case.compare_all()
    case.finish()
    return case, lambda output: status_order(case, output)


def test_axi_cube(test):
    """Error response to a cube write while the frame acquires."""
    return [failed_frame_case(test, resp, CODE_WR[resp], False, True)
            for resp in (RESP_SLVERR, RESP_DECERR)]


def test_axi_doppler(test):
    """Error response to a Doppler read while the frame processes."""
    return [failed_frame_case(test, resp, CODE_RD[resp], True, False)
            for resp in (RESP_SLVERR, RESP_DECERR)]


def test_axi_status(test):
    """Error response to a status write: not retried, the head advances."""
    out = []
    for resp in (RESP_SLVERR, RESP_DECERR):
        case = Case(test, "resp%d" % resp)
        first = place(scene_of(71, 7, 5, 2), 0)
        second = place(scene_of(72, 7, 5, 2), 1)
        address = bases(first)["status"]
        error_window(case, address, address + 63, resp, False, True)
        setup(case, [first, second], 2)
        model = frame.run_scene(first)
        regions = dict(model.regions)
        del regions["status"]
        case.expect(first, dataclasses.replace(model, regions=regions))
        results = [model, case.expect(second)]
        case.watch_status()
        case.stream(joined([(first, None), (second, flush_gap(first, second))]))
        final_checks(case, 2, irq_of(results) | IRQ_ERROR)
        case.read(REG_ERR_STATUS, ERR_VALID | (1 << 8) | CODE_WR[resp])
        case.read(REG_ERR_ADDR_LO, address & 0xFFFFFFFF)
        case.read(REG_ERR_ADDR_HI, address >> 32, 0xFF)
        case.read(REG_ERR_RING_INDEX, 0, 0x1FFF)
        case.read(REG_ERR_FRAME_ID, ERR_KNOWN | first.desc["frame_id"], ERR_KNOWN | 0xFFFF)
        case.compare_all()
        case.add("COMPARE %s" % case.zero_words(address, 16, "status_unwritten"))
        case.finish()
        out.append((case, lambda output, case=case: status_order(case, output)))
    return out


def test_retire(test):
    """A bad descriptor behind a processing frame retires after it."""
    case = Case(test, "order")
    first = place(scene_of(81, 7, 5, 2), 0)
    bad = place(scene_of(82, 7, 5, 2), 1, train_d=2, rank_d=10)
    third = place(scene_of(83, 7, 5, 2), 2)
    if not layout.check_descriptor(layout.pack_descriptor(bad.desc)):
        raise SystemExit("FAIL the bad descriptor passes the model's checks")
    setup(case, [first, bad, third], 1)
    results = [case.expect(s) for s in (first, bad, third)]
    case.watch_status()
    case.stream(first.beats)
    case.poll(REG_STATUS, STATUS_PROCESSING, STATUS_PROCESSING)
    case.write(REG_RING_TAIL, 3)
    case.wait(2000)

    # Second frame done but held behind the first
    case.read(REG_STATUS, STATUS_PROCESSING | (0x7 << 4), 0x1FE)
    case.read(REG_RING_HEAD, 0, 0x1FFF)
    case.read(REG_FRAME_COUNT, 0)
    case.add("COMPARE %s" % case.zero_words(bases(bad)["status"], 1, "held_status"))
    case.stream(joined([(third, third.tuning["FRAME_GAP"] + 8)]))
    final_checks(case, 3, irq_of(results))
    case.compare_all()
    case.finish()
    return [(case, lambda output: status_order(case, output))]


def reset_case(test, name, stop):
    """Reset in mid-traffic, then an APB access, a stream beat and a new
    frame right after it."""
    case = Case(test, name)
    old = place(scene_of(91, 7, 5, 2), 0)
    new = place(scene_of(92, 7, 5, 2), 1)
    setup(case, [old], 1)
    case.stream(old.beats)
    case.poll(REG_STATUS, STATUS_PROCESSING, STATUS_PROCESSING)
    case.wait(3000)
    if stop:
        case.write(REG_CTRL, CTRL_ENABLE | CTRL_STOP)
        case.poll(REG_STATUS, STATUS_AXI_IDLE, STATUS_AXI_IDLE, 50000)
    case.add("FLUSH")
    case.add("RESETAPB 16 %d %03x %08x ffffffff" % (0 if stop else 1, REG_ID, ID_VALUE))

    # A lone chirp start with no frame armed
    beat = kr_scene.Beats([0], [kr_scene.axis.tuser(1, 0, 0)], [[1, 2, 3, 4]])
    case.stream([beat, beat], "lone")
    case.wait(64)
    case.read(REG_FRAME_COUNT, 0)
    case.read(REG_RING_HEAD, 0, 0x1FFF)
    case.read(REG_DISCARD_COUNT, 1)
    case.read(REG_IRQ_STATUS, IRQ_ERROR, 0x7)
    case.read(REG_ERR_STATUS, ERR_VALID | (2 << 8), ERR_VALID | 0x3FF)
    case.write(REG_DISCARD_COUNT, 0)
    case.write(REG_IRQ_STATUS, 0x7)
    case.write(REG_ERR_STATUS, ERR_VALID)

    # New frame from ring index 0
    setup(case, [new], 1)
    case.poll(REG_STATUS, 1 << 4, STATUS_CONTEXTS, 20000)
    result = case.expect(new)
    case.stream(new.beats)
    final_checks(case, 1, irq_of([result]), discards=0)
    case.compare_all()
    case.finish()
    return case


def test_reset(test):
    return [(reset_case(test, "stop", True), None),
            (reset_case(test, "memory", False), None)]


def test_ingress_rate(test):
    """16 channels at 20 Msps with 5 us write stalls: TREADY stays high.

    Runs at Nd 32 and Nd 64; the testbench is built with ND_MAX 64.
    """
    out = []
    for log2_nd in (5, 6):
        case = Case(test, "paced_nd%d" % (1 << log2_nd))
        scene = place(scene_of(101, 7, log2_nd, 2, pace="paced"), 0)
        case.add("LATENCY %d %d" % (LATENCY_1US, LATENCY_1US))
        setup(case, [scene], 1)
        result = case.expect(scene)
        case.stream(scene.beats)
        acquisition = int(sum(scene.beats[0].gap) + len(scene.beats[0]))
        stalls = 0
        elapsed = 0
        while elapsed + 20000 < acquisition:
            case.wait(15000)
            case.add("WSTALL %d" % STALL_5US)
            elapsed += 15000
            stalls += 1
        final_checks(case, 1, irq_of([result]), discards=0)
        case.add("NOSTALL")
        case.compare_all()
        case.finish()
        print("Nd %d: %d write stalls of %d cycles over %d cycles of input" %
              (1 << log2_nd, stalls, STALL_5US, acquisition))
        out.append((case, None))
    return out


def test_precision(test):
    """Design power map against the double-precision map."""
    out = []
    for name in ("tone_noise", "dc_edge"):
        case = Case(test, name)
        scene = place(kr_scene.preset(name, seed=5, num_tx=12, desc={"pmap_en": 1},
                                      tuning={"DC_SHIFT": 0}), 0)
        setup(case, [scene], 1)
        result = case.expect(scene)
        case.stream(scene.beats)
        final_checks(case, 1, irq_of([result]), discards=0)
        pmap = bases(scene)["pmap"]
        case.add("DUMP %x %d pmap_design.txt" % (pmap, scene.nr * scene.nd))
        case.compare_all()
        case.finish()

        def figures(output, case=case, scene=scene, name=name):
            path = os.path.join(case.dir, "pmap_design.txt")
            if not os.path.exists(path):
                return ["no power map dumped"]
            with open(path) as handle:
                words = [int(line.split()[1], 16) for line in handle if line.strip()]
            power = np.array(words, dtype=np.int64).reshape(scene.nr, scene.nd)
            rise, strongest, peak, cells = double.precision_figures(scene, power)
            print("%s: noise floor %+.4f dB (limit 0.1), strongest non-target bin %+.4f dB "
                  "(limit 1), strongest floor bin %+.4f dB (limit 1), %d noise cells" % (
                      name, rise, strongest, peak, cells))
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


# ============================================================================
# Design-review cases
# ============================================================================

def dump_refined(case):
    """DUMP commands for the point cloud and status record of every frame
    with a detection sent for refinement. Returns their file prefixes."""
    prefixes = []
    for index, (scene, result, _) in enumerate(case.frames):
        if not result.refined:
            continue
        prefix = "f%d_" % index
        base = bases(scene)
        case.add("DUMP %x %d %spc_dump.txt" % (base["pc"], 4 * scene.desc["record_limit"],
                                               prefix))
        case.add("DUMP %x 16 %sstatus_dump.txt" % (base["status"], prefix))
        prefixes.append(prefix)
    return prefixes


def refined_cloud(case, prefixes):
    """Dumped point clouds against the refinement tolerances of the model."""
    fails = []
    for prefix in prefixes:
        errors = refine.check_dump(case.dir, prefix)
        status = layout.unpack_status(layout.bytes_to_words(refine.read_dump(
            os.path.join(case.dir, prefix + "status_dump.txt"))))
        print("%sstatus: RECORDS %d, DROPPED %d, REFINED %d, RECORD_OVERFLOW %d" % (
            prefix, status["records"], status["dropped"], status["refined"],
            status["record_overflow"]))
        fails += ["%s%s" % (prefix, text) for text in errors]
    return fails


def triple_targets(seed, nr, nd, level=-30.0):
    """Three coherent targets 1/32 cycle per element apart in each of three
    cells, and two single targets."""
    rng = np.random.default_rng(seed)
    out = []
    for rbin, dbin in ((nr / 4, nd / 8), (nr / 2 + 3, -nd / 4), (3 * nr / 4, 3.0)):
        centre = rng.uniform(-0.15, 0.15)
        for offset in (-1 / 32, 0.0, 1 / 32):
            out.append(kr_scene.Target(range=rbin, doppler=dbin, azimuth=centre + offset,
                                       level=level, phase=rng.uniform(0, 2 * np.pi)))
    out.append(kr_scene.Target(range=nr / 8 + 1, doppler=-5.0, azimuth=0.1, level=level))
    out.append(kr_scene.Target(range=5 * nr / 8, doppler=10.0, azimuth=-0.2, level=level))
    return out


def test_record_limit(test):
    """Reduced form of the 1,024-detection case of the record limit: three
    refined detections of three sources each and two FFT points against a
    RECORD_LIMIT of 7."""
    case = Case(test, "triples")
    limit = 7
    seed = 2
    scene = place(kr_scene.preset("refine", seed=seed, num_tx=4,
                                  targets=triple_targets(seed, 128, 32),
                                  desc={"refine_limit": 3, "record_limit": limit},
                                  tuning={"MUSIC_STEP": 2}), 0)
    setup(case, [scene], 1)
    result = case.expect(scene)
    counts = [sorted(e.allowed) for e in result.refined]
    print("model: %d FFT points, %d refined detections with allowed source counts %s, "
          "RECORDS %d, DROPPED %d" % (len(result.records), len(result.refined), counts,
                                      result.status["records"], result.status["dropped"]))
    if len(result.refined) != 3 or any(c != [3] for c in counts):
        raise SystemExit("FAIL the scene does not give three sure three-source detections")
    case.stream(scene.beats)
    final_checks(case, 1, irq_of([result]), discards=0)
    prefixes = dump_refined(case)
    past = bases(scene)["pc"] + RECORD_BYTES * limit
    words = (PAGE_BYTES - RECORD_BYTES * limit) // 4
    case.compare_all()
    case.add("COMPARE %s" % case.zero_words(past, words, "past_limit"))
    case.finish()
    return [(case, lambda output: refined_cloud(case, prefixes))]


def interpolation_tolerance(log2_naz):
    """Largest azimuth error, in 2^-16 cycle per element, of the model's
    angle FFT and peak interpolation for a noise-free tone on a full row,
    swept across one bin in steps of 1/64 bin."""
    naz = 1 << log2_naz
    desc = dict(log2_naz=log2_naz, log2_nel=0, log2_nd=5)
    det = dict(rbin=0, dbin=0, power=1 << 25, noise=1 << 25, index=0)
    worst = 0.0
    for step in range(65):
        freq = (naz // 4 + step / 64.0) / naz
        row = (1 << 15) * np.exp(2j * np.pi * freq * np.arange(naz))
        items = [dict(el=0, az=k, re=int(round(v.real)), im=int(round(v.imag)),
                      zero_row=0, exp=0) for k, v in enumerate(row)]
        record, _ = afft.afft_detection(items, det, desc, {"REFINE_THRESH": 0})
        worst = max(worst, abs(record["azimuth"] - freq * 65536))
    return int(np.ceil(worst))


def test_strong_weak(test):
    """A -1 dBFS static reflector and a moving target at 20 dB per-channel
    SNR in one range bin: the weak target survives the Doppler write-back."""
    case = Case(test, "static_moving")
    rbin, dbin, azimuth = 40, 12, 0.2
    weak = 20 * np.log10(4.0 * np.sqrt(2) * 10 / 32768)
    tones = [kr_scene.Target(range=float(rbin), doppler=0.0, azimuth=-0.1, level=-1.0,
                             phase=0.3),
             kr_scene.Target(range=float(rbin), doppler=float(dbin), azimuth=azimuth,
                             level=weak, phase=1.1)]
    scene = place(kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=8, targets=tones,
                                      noise_rms=4.0, seed=13), 0)
    setup(case, [scene], 1)
    result = case.expect(scene)
    if not any(r["range"] == rbin and r["doppler"] == dbin for r in result.records):
        raise SystemExit("FAIL the model does not detect the moving target")
    case.stream(scene.beats)
    final_checks(case, 1, irq_of([result]), discards=0)
    base = bases(scene)
    for slot in range(scene.num_tx):
        address = base["cube"] + int(layout.cube_offset(rbin, dbin, slot, 0, scene.nd,
                                                        scene.num_tx))
        case.add("DUMP %x 16 cell_tx%02d.txt" % (address, slot))
    case.add("DUMP %x %d pc_design.txt" % (base["pc"], 4 * len(result.records)))
    case.compare_all()
    case.finish()
    tolerance = interpolation_tolerance(scene.desc["log2_naz"]) + 4
    truth = int(round(azimuth * 65536))
    print("weak target %.1f dBFS on 4 LSB rms noise, azimuth %d, tolerance %d LSB" % (
        weak, truth, tolerance))

    def check(output):
        fails = []
        samples = []
        for slot in range(scene.num_tx):
            samples += bench.dumped_words(os.path.join(case.dir, "cell_tx%02d.txt" % slot))
        zero = sum(1 for word in samples if word == 0)
        print("stored Doppler samples of the moving target: %d, %d zero" % (len(samples), zero))
        if len(samples) != 16 * scene.num_tx or zero:
            fails.append("%d of %d stored Doppler samples of the moving target are zero" % (
                zero, len(samples)))
        words = bench.dumped_words(os.path.join(case.dir, "pc_design.txt"))
        records = [layout.unpack_record(words[4 * j:4 * j + 4]) for j in range(len(words) // 4)]
        moving = [r for r in records if r["range"] == rbin and r["doppler"] == dbin]
        if not moving:
            return fails + ["no point record for the moving target"]
        error = abs((moving[0]["azimuth"] - truth + 32768) % 65536 - 32768)
        print("moving target record azimuth %d, scene %d, error %d LSB (tolerance %d)" % (
            moving[0]["azimuth"], truth, error, tolerance))
        if error > tolerance:
            fails.append("moving target azimuth %d, scene %d, tolerance %d" % (
                moving[0]["azimuth"], truth, tolerance))
        return fails
    return [(case, check)]


def lattice_targets(seed, rows, per_row, nd, level=-45.0):
    """On-bin targets on odd range bins from 1, per_row to a row with the
    Doppler offset stepping by 3 from row to row, so that no two targets
    share a range or Doppler window cell."""
    rng = np.random.default_rng(seed)
    spacing = nd // per_row
    out = []
    for row in range(rows):
        for column in range(per_row):
            dbin = (spacing * column + 3 * (row % 3)) % nd
            out.append(kr_scene.Target(range=float(1 + 2 * row),
                                       doppler=float(dbin if dbin < nd // 2 else dbin - nd),
                                       azimuth=rng.uniform(-0.4, 0.4),
                                       elevation=rng.uniform(-0.2, 0.2), level=level,
                                       phase=rng.uniform(0, 2 * np.pi)))
    return out


def test_interval_avg(test):
    """Detection interval with DOP_AVG_EN during the Doppler pass, from the
    write times of full point-cloud bursts."""
    case = Case(test, "dop_avg")
    scene = place(kr_scene.make_scene(log2_nr=7, log2_nd=6, num_tx=12,
                                      targets=lattice_targets(17, 16, 8, 64),
                                      noise_rms=4.0, seed=17,
                                      desc={"dop_avg_en": 1, "log2_nel": 4}), 0)
    setup(case, [scene], 1)
    result = case.expect(scene)
    base = bases(scene)
    tile_rows = min(8, 2048 // scene.nd)
    tiles_per_block = scene.num_tx * scene.nd * 64 * tile_rows // 512
    blocks = scene.nr // tile_rows
    last_tiles = [base["cube"] + ((b + 1) * tiles_per_block - 1) * 512 for b in range(blocks)]
    bursts = len(result.records) // RECORDS_PER_BURST
    burst_addresses = [base["pc"] + k * RECORDS_PER_BURST * RECORD_BYTES
                       for k in range(bursts)]
    for address in burst_addresses + last_tiles:
        case.add("WATCH %x" % address)
    case.stream(scene.beats)
    final_checks(case, 1, irq_of([result]), discards=0, limit=4 * FRAME_LIMIT)
    case.compare_all()
    case.finish()
    print("model: %d detections, %d full point-cloud bursts" % (len(result.records), bursts))

    def check(output):
        times = {}
        for address, cycle in bench.events(output, "write"):
            times.setdefault(int(address, 16), []).append(int(cycle))
        if any(a not in times for a in burst_addresses + last_tiles):
            return ["missing write events of the watched addresses"]
        # The last write of a block's final tile is its Doppler write-back
        committed = [times[a][-1] for a in last_tiles]
        pass_end = committed[-1]
        starts = [times[a][0] for a in burst_addresses]
        intervals = []
        for k in range(1, bursts):
            first = result.records[k * RECORDS_PER_BURST]
            newest = result.records[(k + 1) * RECORDS_PER_BURST - 1]
            queued = committed[newest["range"] // tile_rows] < starts[k - 1]
            during = starts[k] < pass_end
            interval = (starts[k] - starts[k - 1]) / RECORDS_PER_BURST
            print("detections %d to %d (range bins %d to %d): %.0f cycles per detection "
                  "against %d, %s, %s" % (
                      k * RECORDS_PER_BURST, (k + 1) * RECORDS_PER_BURST - 1, first["range"],
                      newest["range"], interval, BUDGET_PER_DETECTION,
                      "queued" if queued else "waiting for commits",
                      "during the Doppler pass" if during else "after the Doppler pass"))
            if queued and during:
                intervals.append(interval)
        print("Doppler pass write-back ends at cycle %d" % pass_end)
        if not intervals:
            return ["no burst interval with queued detections during the Doppler pass"]
        worst = max(intervals)
        if worst > BUDGET_PER_DETECTION:
            return ["interval %.0f cycles per detection, budget %d" % (
                worst, BUDGET_PER_DETECTION)]
        return []
    return [(case, check)]


def test_refine_multi(test):
    """Two refine frames, REFINE_LIMIT 1 and 2, back to back so that the
    second is acquired while the first processes, and again with the second
    started only after the first has retired."""
    out = []
    for name, overlap in (("back_to_back", True), ("after_retire", False)):
        case = Case(test, name)
        first = place(kr_scene.preset("refine", seed=2, num_tx=4), 0)
        second = place(kr_scene.preset("refine", seed=3, num_tx=4), 1, refine_limit=2)
        setup(case, [first, second], 2)
        results = [case.expect(first), case.expect(second)]
        for index, result in enumerate(results):
            print("model %s frame %d: %d FFT points, %d sent for refinement, allowed source "
                  "counts %s" % (name, index, len(result.records), len(result.refined),
                                 [sorted(e.allowed) for e in result.refined]))
        if not all(r.refined for r in results):
            raise SystemExit("FAIL a frame sends no detection for refinement")
        case.watch_status()
        if overlap:
            case.stream(joined([(first, None), (second, flush_gap(first, second))]))
        else:
            case.stream(first.beats)
            case.add("FRAMES 1 %d" % FRAME_LIMIT)
            case.stream(joined([(second, flush_gap(first, second))]))
        final_checks(case, 2, irq_of(results), discards=0)
        prefixes = dump_refined(case)
        case.compare_all()
        case.finish()
        out.append((case, lambda output, case=case, prefixes=prefixes: (
            status_order(case, output) + refined_cloud(case, prefixes))))
    return out


def test_refine_avg(test):
    """A refine frame with DOP_AVG_EN set and REFINE_LIMIT 2, followed back to
    back by one without averaging, so three-row and one-row requests meet in
    the refinement path of overlapping frames."""
    case = Case(test, "dop_avg")
    first = place(kr_scene.preset("refine", seed=2, num_tx=4,
                                  desc={"dop_avg_en": 1, "refine_limit": 2}), 0)
    second = place(kr_scene.preset("refine", seed=3, num_tx=4, desc={"refine_limit": 2}), 1)
    setup(case, [first, second], 2)
    results = [case.expect(first), case.expect(second)]
    for index, result in enumerate(results):
        rows = {len(beats) // refine.elements(result.desc["log2_naz"])
                for beats in result.requests}
        print("model frame %d: DOP_AVG_EN %d, %d FFT points, %d sent for refinement with %s "
              "Doppler rows, allowed source counts %s" % (
                  index, result.desc["dop_avg_en"], len(result.records), len(result.refined),
                  sorted(rows), [sorted(e.allowed) for e in result.refined]))
    if not all(len(r.refined) == 2 for r in results):
        raise SystemExit("FAIL a frame does not send two detections for refinement")
    case.watch_status()
    case.stream(joined([(first, None), (second, flush_gap(first, second))]))
    final_checks(case, 2, irq_of(results), discards=0)
    prefixes = dump_refined(case)
    case.compare_all()
    case.finish()
    return [(case, lambda output: status_order(case, output) + refined_cloud(case, prefixes))]


def crossing_cells(nd, num_tx, mant, nr=128):
    """Cells (range bin, Doppler bin) whose element straddles a 4 KB
    boundary in some TX slot, away from the range edges and the Doppler
    centre."""
    cells = []
    for t in range(num_tx):
        for rbin in range(16, nr - 16):
            bins = np.arange(nd)
            start = layout.element_offset(rbin, bins, t, nd, num_tx, mant) % PAGE_BYTES
            for dbin in bins[start > PAGE_BYTES - 4 * mant]:
                signed = int(dbin) if dbin < nd // 2 else int(dbin) - nd
                if 4 <= abs(signed) <= nd // 2 - 4:
                    cells.append((rbin, signed))
    return cells


def mant_case(test, code, log2_nd, num_tx, seed):
    """One frame at CUBE_MANT code, Nr 128, targets on 4 LSB rms noise, with
    a further target on a cell whose element straddles a 4 KB boundary
    where the layout has one."""
    nd = 1 << log2_nd
    mant = layout.mant_bits(code)
    case = Case(test, "nd%d" % nd)
    tones = targets(seed, 4, 128, nd, low=-40.0, high=-15.0)
    cells = crossing_cells(nd, num_tx, mant)
    if cells:
        rbin, dbin = cells[len(cells) // 2]
        tones.append(kr_scene.Target(range=float(rbin), doppler=float(dbin), azimuth=0.15,
                                     level=-24.0, phase=0.7))
    scene = place(kr_scene.make_scene(log2_nr=7, log2_nd=log2_nd, num_tx=num_tx, targets=tones,
                                      noise_rms=4.0, gains="random", seed=seed,
                                      desc={"pmap_en": 1, "cube_mant": code,
                                            "dop_avg_en": int(nd == 512)}), 0)
    case.add("LATENCY %d %d" % (LATENCY_1US, LATENCY_1US))
    setup(case, [scene], 1)
    result = case.expect(scene)
    nr = scene.nr
    row = min(8, 2048 // nd) * 4 * mant
    cut = sum(1 for start in range(0, nr * nd * num_tx * 4 * mant, row)
              if start // PAGE_BYTES != (start + row - 1) // PAGE_BYTES)
    print("model frame M %d, Nr %d, Nd %d, T %d: %d records, %d cube rows cut at 4 KB" % (
        mant, nr, nd, num_tx, len(result.records), cut))
    if cells:
        found = any(r["range"] == rbin and r["doppler"] == dbin for r in result.records)
        print("element of cell (%d, %d) straddles 4 KB, detected by the model: %s" % (
            rbin, dbin, found))
        if not found:
            raise SystemExit("FAIL the model does not detect the straddling cell")
    case.stream(scene.beats)
    final_checks(case, 1, irq_of([result]), discards=0)
    case.compare_all()
    case.finish()
    return case, None


def test_mant(test, code, log2_nd):
    """End-to-end frame at CUBE_MANT code, at Nd 64 (R 8) or Nd 512 (R 4):
    every cube word, both exponent tables, the power map, the point cloud
    and the status record against the model."""
    num_tx = 3 if log2_nd == 6 else 1
    return [mant_case(test, code, log2_nd, num_tx, 10 * log2_nd + code)]


# Tests whose frames need the ND_MAX 512 build
ND512_TESTS = ("mant12_nd512", "mant8_nd512")


TESTS = {
    "e2e": test_e2e,
    "mant12_nd64": lambda test: test_mant(test, 1, 6),
    "mant12_nd512": lambda test: test_mant(test, 1, 9),
    "mant8_nd64": lambda test: test_mant(test, 2, 6),
    "mant8_nd512": lambda test: test_mant(test, 2, 9),
    "frames": test_frames,
    "overlap": test_overlap,
    "overflow": test_overflow,
    "flush": test_flush,
    "axi_descriptor": test_axi_descriptor,
    "axi_cube": test_axi_cube,
    "axi_doppler": test_axi_doppler,
    "axi_status": test_axi_status,
    "retire": test_retire,
    "reset": test_reset,
    "ingress_rate": test_ingress_rate,
    "precision": test_precision,
    "record_limit": test_record_limit,
    "strong_weak": test_strong_weak,
    "interval_avg": test_interval_avg,
    "refine_multi": test_refine_multi,
    "refine_avg": test_refine_avg,
}
for _fault in kr_scene.FAULTS:
    TESTS["input_" + _fault] = (lambda test, kind=_fault: test_input_fault(test, kind))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--trace", action="store_true", help="print every AXI handshake")
    args = parser.parse_args()
    name = "top_" + args.test
    cases = TESTS[args.test](name)
    variant = bench.ND512 if args.test in ND512_TESTS else bench.SHARED
    fails = bench.run_cases(name, cases, trace=args.trace, variant=variant)
    for text in fails:
        print("FAIL", text)
    print(("FAIL %s" % name) if fails else ("PASS %s" % name))
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
