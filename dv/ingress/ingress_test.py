#!/usr/bin/env python3
# ============================================================================
# ingress_test.py : kr_ingress scenarios, simulation and comparison
# ============================================================================
"""Builds one scenario of AXI4-Stream chirps and control events, runs the
kr_ingress testbench on it and compares the lane streams and events with the
beat-level model of ingress_model.py."""
import argparse
import os
import sys

import numpy as np

from ingress_model import Beat, IngressModel

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
NR_TB = 512

sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

from kr_model import ingress as reference  # noqa: E402
import simulate  # noqa: E402


# ============================================================================
# Stimulus
# ============================================================================

class Scenario:
    """Script lines for the testbench and the same stimulus for the model."""

    def __init__(self, rng, cfg, rwin, settle, rearm):
        self.rng = rng
        self.cfg = cfg
        self.settle = settle
        self.lines = []
        self.model = IngressModel(cfg, rwin, rearm)
        self.after_event = True
        self.traffic_reset = False
        self.whole_frames = []

    def push(self, chirps, whole=False):
        """Queue per-port chirp lists (each chirp a list of Beat). A whole
        frame is also checked against the reference model."""
        tuples = [[beat_tuple(b) for chirp in chirps[port] for b in chirp] for port in range(2)]
        if whole:
            self.whole_frames.append(tuples)
        for port in range(2):
            first = True
            self.lines += ["B %d %d %02x %032x" % ((port,) + t) for t in tuples[port]]
            for chirp in chirps[port]:
                for beat in chirp:
                    model_beat = Beat(beat.soc, beat.tx, beat.group, beat.samples, beat.idle)
                    if first and self.after_event:
                        model_beat.idle += self.settle
                    first = False
                    self.model.queues[port].append(model_beat)
        self.after_event = False

    def event(self, kind, arg=None):
        self.lines.append(kind if arg is None else "%s %d" % (kind, arg))
        self.model.run(trailing=self.settle)
        if kind == "ARM":
            self.model.arm(arg)
        elif kind == "ABORT":
            self.model.do_abort(arg)
        elif kind == "RESET":
            self.model.do_reset()
        self.after_event = True

    def reset_in_traffic(self):
        self.lines.append("TRAFFIC_RESET")
        self.model.do_reset()
        self.traffic_reset = True
        self.after_event = True

    def finish(self):
        self.event("SETTLE")


def beat_tuple(beat):
    """(gap, tuser, tdata) of a beat."""
    user = int(beat.soc) | (beat.tx << 1) | (beat.group << 5)
    data = 0
    for j, (re, im) in enumerate(beat.samples):
        data |= ((re & 0xFFFF) | ((im & 0xFFFF) << 16)) << (32 * j)
    return beat.idle, user, data


def frame(rng, log2_nr, log2_nd, num_tx, first_gap, chirp_gap=(8, 30), beat_gap=(2, 5),
          saturate_pct=0.3):
    """Beats of one frame on both ports, as [port][chirp][beat]."""
    nr = 1 << log2_nr
    chirps = num_tx << log2_nd
    ports = []
    for port in range(2):
        dc = rng.integers(-3000, 3000, size=(8, 2))
        values = rng.normal(0, 1500, size=(chirps, nr, 8, 2)) + dc
        values = np.clip(np.rint(values), -32768, 32767).astype(np.int64)
        hits = rng.random(size=(chirps, nr, 8, 2)) < saturate_pct / 100
        values[hits] = rng.choice([-32768, 32767], size=int(hits.sum()))
        gaps = rng.integers(beat_gap[0], beat_gap[1] + 1, size=(chirps, nr, 2)).tolist()
        starts = rng.integers(chirp_gap[0], chirp_gap[1] + 1, size=chirps).tolist()
        values = values.tolist()
        port_chirps = []
        for k in range(chirps):
            beats = []
            for s in range(nr):
                for g in range(2):
                    samples = [tuple(pair) for pair in values[k][s][4 * g:4 * g + 4]]
                    gap = gaps[k][s][g]
                    if s == 0 and g == 0:
                        gap = first_gap if k == 0 else starts[k]
                    beats.append(Beat(s == 0 and g == 0, k % num_tx, g, samples, gap))
            port_chirps.append(beats)
        ports.append(port_chirps)
    return ports


def add_burst(ports, port, chirp, start, length, level, channels=(1, 6)):
    """Overwrite sample times start to start+length-1 of one chirp on one port
    with a strong tone on the given channels."""
    for s in range(start, start + length):
        for g in range(2):
            beat = ports[port][chirp][2 * s + g]
            samples = list(beat.samples)
            for j in range(4):
                if 4 * g + j in channels:
                    phase = 0.7 * s + j
                    samples[j] = (int(round(level * np.cos(phase))),
                                  int(round(level * np.sin(phase))))
            beat.samples = samples


def window_banks(rng):
    n = np.arange(NR_TB)
    hann = np.rint((1 << 17) * (0.54 - 0.46 * np.cos(2 * np.pi * n / 128))).astype(np.int64)
    wild = rng.integers(0, 1 << 18, size=NR_TB)
    return [hann, wild]


def config(num_tx, shift, bank, frame_gap, timeout, log2_nr=7, log2_nd=5, thresh=0, taper=0):
    return {"log2_nr": log2_nr, "log2_nd": log2_nd, "num_tx": num_tx, "rwin_bank": bank,
            "dc_shift": shift, "frame_gap": frame_gap, "chirp_timeout": timeout,
            "intf_thresh": thresh, "intf_taper": taper}


# ============================================================================
# Scenarios
# ============================================================================

def scenario_normal(rng, rwin, args):
    cfg = [config(2, 4, 0, 200, 5000), config(12, 8, 1, 200, 5000)] * 2
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)
    for ctx, num_tx in enumerate((2, 12)):
        sc.push(frame(rng, 7, 5, num_tx, first_gap=300 + ctx), whole=True)
    sc.finish()
    return sc


def scenario_backpressure(rng, rwin, args):
    cfg = [config(3, 15, 0, 200, 20000), config(7, 0, 1, 200, 20000)] * 2
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)
    for num_tx in (3, 7):
        sc.push(frame(rng, 7, 5, num_tx, first_gap=400, chirp_gap=(0, 3), beat_gap=(0, 1)),
                whole=True)
    sc.finish()
    return sc


def cut(ports, chirp, keep, both=True):
    """Shorten chirp `chirp` to `keep` sample times on one or both ports."""
    for port in range(2 if both else 1):
        ports[port][chirp] = ports[port][chirp][:2 * keep]


def scenario_errors(rng, rwin, args):
    timeout = 3000
    cfg = [config(2, 5, 0, 200, timeout)] * 4
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)

    frames = []
    frames.append(frame(rng, 7, 5, 2, 300))
    # Missing chirp 10 on both ports
    f = frame(rng, 7, 5, 2, 300)
    for port in range(2):
        del f[port][10]
        f[port][10][0].idle = timeout + 500
    frames.append(f)
    # Wrong TX slot on port 1, chirp 5
    f = frame(rng, 7, 5, 2, 300)
    f[1][5][0].tx = 3
    frames.append(f)
    # Wrong channel group on port 0, chirp 7
    f = frame(rng, 7, 5, 2, 300)
    f[0][7][41].group ^= 1
    frames.append(f)
    # Short chirp 3, long chirp 4
    f = frame(rng, 7, 5, 2, 300)
    cut(f, 3, 50)
    frames.append(f)
    f = frame(rng, 7, 5, 2, 300)
    for port in range(2):
        f[port][4] += frame(rng, 7, 5, 1, 5)[port][0][2:8]
    frames.append(f)
    # Short last chirp closed by the timeout before the next frame
    f = frame(rng, 7, 5, 2, 300)
    cut(f, 63, 60)
    frames.append(f)
    frames.append(frame(rng, 7, 5, 2, timeout + 1000))
    # Short chirp on port 0 and a group error on port 1 at the same beat
    f = frame(rng, 7, 5, 2, 300)
    f[1][20][10].group ^= 1
    f[0][20] = f[0][20][:10]
    frames.append(f)

    for f in frames:
        sc.push(f, whole=True)
    sc.finish()
    return sc


def scenario_abort(rng, rwin, args):
    cfg = [config(2, 7, 0, 200, 100000)] * 4
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=False)
    sc.event("ARM", 0)
    f = frame(rng, 7, 5, 2, 300)
    sc.push([p[:5] for p in f])
    sc.event("ABORT", 0)
    sc.push([p[5:] for p in f])
    sc.event("ARM", 1)
    f = frame(rng, 7, 5, 2, 300)
    head = [p[:3] + [p[3][:120]] for p in f]
    tail = [[p[3][120:]] + p[4:] for p in f]
    sc.push(head)
    sc.event("ABORT", 1)
    sc.push(tail)
    sc.event("ARM", 2)
    f = frame(rng, 7, 5, 2, 300)
    sc.push([p[:9] for p in f])
    sc.event("ABORT", 3)
    sc.push([p[9:] for p in f])
    sc.finish()
    return sc


def scenario_gap(rng, rwin, args):
    cfg = [config(2, 3, 1, 200, 5000)] * 4
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.push([p[:2] for p in frame(rng, 7, 5, 1, 300)])
    sc.event("ARM", 0)
    sc.push(frame(rng, 7, 5, 2, 300), whole=True)
    sc.push(frame(rng, 7, 5, 2, 100), whole=True)
    sc.push(frame(rng, 7, 5, 2, 300), whole=True)
    f = frame(rng, 7, 5, 2, 300)
    cut(f, 2, 20)
    sc.push(f, whole=True)
    for gap in (250, 200, 199, 400):
        sc.push(frame(rng, 7, 5, 2, gap), whole=True)
    sc.finish()
    return sc


def scenario_reset(rng, rwin, args):
    cfg = [config(2, 6, 0, 200, 5000)] * 4
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=False)
    sc.event("ARM", 0)
    f = frame(rng, 7, 5, 2, 300)
    sc.push([p[:10] for p in f])
    sc.event("RESET")
    sc.push([p[10:] for p in f])
    sc.event("ARM", 1)
    sc.push(frame(rng, 7, 5, 2, 300))
    sc.event("ARM", 2)
    f = frame(rng, 7, 5, 2, 300)
    sc.push([p[:6] + [p[6][:77]] for p in f])
    sc.reset_in_traffic()
    sc.push([[p[6][77:]] + p[7:] for p in f])
    sc.event("ARM", 3)
    sc.push(frame(rng, 7, 5, 2, 300))
    sc.finish()
    return sc


BURST_LEVEL = 23000
THRESH = 12000


def burst_frame(rng, num_tx, first_gap, bursts, **kwargs):
    """A frame with bursts given as (port, chirp, start, length)."""
    f = frame(rng, 7, 5, num_tx, first_gap, saturate_pct=0.01, **kwargs)
    for port, chirp, start, length in bursts:
        add_burst(f, port, chirp, start, length, BURST_LEVEL)
    return f


def straddle(port, chirp, before, after):
    """Bursts on the last `before` sample times of a chirp and the first
    `after` of the next one."""
    return [(port, chirp, 128 - before, before), (port, chirp + 1, 0, after)]


INSIDE = [(0, 2, 40, 6), (1, 5, 10, 1), (0, 9, 60, 30), (1, 9, 95, 2), (0, 20, 0, 3),
          (1, 33, 125, 3), (0, 63, 64, 10)]


def scenario_blank_burst(rng, rwin, args):
    """Bursts inside chirps with taper lengths 8, 1, 0 and the maximum."""
    cfg = [config(2, 4, 0, 200, 5000, thresh=THRESH, taper=8),
           config(2, 6, 1, 200, 5000, thresh=THRESH, taper=1),
           config(2, 8, 0, 200, 5000, thresh=THRESH, taper=0),
           config(2, 5, 1, 200, 5000, thresh=THRESH, taper=255)]
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)
    for ctx in range(4):
        sc.push(burst_frame(rng, 2, 300 + ctx, INSIDE), whole=True)
    sc.finish()
    return sc


def scenario_blank_straddle(rng, rwin, args):
    """Bursts across chirp boundaries, a taper longer than the chirp, and a
    frame with detection off."""
    cfg = [config(2, 4, 0, 200, 5000, thresh=THRESH, taper=20),
           config(1, 6, 1, 200, 5000, thresh=THRESH, taper=255),
           config(2, 5, 0, 200, 5000, thresh=0, taper=16),
           config(2, 0, 1, 200, 5000, thresh=THRESH, taper=3)]
    bursts = (straddle(0, 3, 5, 7) + straddle(1, 10, 1, 1) + straddle(0, 30, 12, 2)
              + straddle(1, 40, 25, 25) + [(0, 0, 0, 4), (1, 63, 120, 8)])
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)
    for ctx in range(4):
        num_tx = cfg[ctx]["num_tx"]
        sc.push(burst_frame(rng, num_tx, 300 + ctx, [b for b in bursts if b[1] < 32 * num_tx]),
                whole=True)
    sc.finish()
    return sc


def scenario_blank_pressure(rng, rwin, args):
    """Blanking under back-pressure and dense input after a reset in
    mid-traffic, and a short chirp in a blanking frame."""
    cfg = [config(2, 4, 0, 200, 20000, thresh=THRESH, taper=255),
           config(3, 7, 1, 200, 20000, thresh=THRESH, taper=40),
           config(2, 4, 0, 200, 20000, thresh=THRESH, taper=12),
           config(2, 4, 1, 200, 20000, thresh=THRESH, taper=200)]
    dense = {"chirp_gap": (0, 3), "beat_gap": (0, 1)}
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 3)
    f = burst_frame(rng, 2, 400, INSIDE, **dense)
    sc.push([p[:6] + [p[6][:77]] for p in f])
    sc.reset_in_traffic()
    sc.push([[p[6][77:]] + p[7:] for p in f])
    sc.event("ARM", 0)
    sc.push(burst_frame(rng, 2, 400, INSIDE + straddle(1, 11, 9, 30), **dense), whole=True)
    f = burst_frame(rng, 3, 400, [(0, 4, 100, 20)] + straddle(0, 6, 3, 3), **dense)
    cut(f, 7, 90)
    sc.push(f, whole=True)
    sc.push(burst_frame(rng, 2, 400, INSIDE + straddle(0, 50, 2, 2), **dense), whole=True)
    sc.finish()
    return sc


def scenario_blank_random(rng, rwin, args):
    """Random bursts, tapers, thresholds and TX counts on four frames."""
    cfg = []
    for ctx in range(4):
        cfg.append(config(int(rng.integers(1, 4)), int(rng.integers(0, 12)), ctx % 2, 200, 5000,
                          thresh=int(rng.integers(9000, 15000)), taper=int(rng.integers(0, 256))))
    sc = Scenario(rng, cfg, rwin, args.settle, rearm=True)
    sc.event("ARM", 0)
    for ctx in range(4):
        num_tx = cfg[ctx]["num_tx"]
        bursts = []
        for _ in range(int(rng.integers(3, 12))):
            chirp = int(rng.integers(0, 32 * num_tx))
            length = int(rng.integers(1, 40))
            start = int(rng.integers(0, 128))
            if start + length > 128 and chirp + 1 < 32 * num_tx:
                bursts += straddle(int(rng.integers(0, 2)), chirp, 128 - start, start + length - 128)
            else:
                bursts.append((int(rng.integers(0, 2)), chirp, start, min(length, 128 - start)))
        sc.push(burst_frame(rng, num_tx, 300 + ctx, bursts), whole=True)
    sc.finish()
    return sc


SCENARIOS = {
    "normal": scenario_normal,
    "backpressure": scenario_backpressure,
    "errors": scenario_errors,
    "abort": scenario_abort,
    "gap": scenario_gap,
    "reset": scenario_reset,
    "blank_burst": scenario_blank_burst,
    "blank_straddle": scenario_blank_straddle,
    "blank_pressure": scenario_blank_pressure,
    "blank_random": scenario_blank_random,
}


# ============================================================================
# Run and compare
# ============================================================================

def read_lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def after_last_reset(items):
    marks = [i for i, item in enumerate(items) if item[0] == "R"]
    return items[marks[-1] + 1:] if marks else items


def compare(label, got, want, failures):
    if got == want:
        return
    for i, (g, w) in enumerate(zip(got, want)):
        if g != w:
            failures.append("%s item %d: got %s, expected %s" % (label, i, g, w))
            return
    failures.append("%s: %d items, expected %d" % (label, len(got), len(want)))


def reference_check(sc, got_events, got_lanes, rwin, failures):
    """Compare every DUT frame with the reference model's ingress function,
    frame by frame, in the order the whole frames were pushed."""
    starts = [int(e[1]) for e in got_events if e[0] == "S"]
    ends = [e for e in got_events if e[0] == "E"]
    lanes = []
    for lane in range(2):
        # Frames end at their EOF flag, and items after the last one belong to none
        rows = np.array([item for item in got_lanes[lane] if item[0] != "R"], dtype=np.int64)
        last = np.flatnonzero(rows[:, 7] == 1) if len(rows) else np.zeros(0, dtype=np.int64)
        first = np.concatenate(([0], last[:-1] + 1))
        lanes.append([rows[a:b + 1] for a, b in zip(first, last)])
    index = 0
    blanked_total = []
    for beats in sc.whole_frames:
        ctx = starts[index] if index < len(starts) else 0
        c = sc.cfg[ctx]
        desc = {"log2_nr": c["log2_nr"], "log2_nd": c["log2_nd"], "num_tx": c["num_tx"]}
        tuning = {"FRAME_GAP": c["frame_gap"], "CHIRP_TIMEOUT": c["chirp_timeout"],
                  "DC_SHIFT": c["dc_shift"], "INTF_THRESH": c["intf_thresh"],
                  "INTF_TAPER": c["intf_taper"]}
        taken = reference.take_frame(beats, desc, tuning, first_gap_saturated=False)
        if taken is None:
            continue
        out = reference.lane_datapath(taken, desc, tuning, rwin[c["rwin_bank"]])
        if index >= len(starts) or index >= len(ends) or index >= len(lanes[0]):
            failures.append("reference frame %d has no DUT frame" % index)
            return
        end = [int(v) for v in ends[index][1:]]
        if end[1:] != [taken.err, taken.chirp, taken.sat, taken.blanked]:
            failures.append("reference frame %d: acq_end %s, reference %s" % (
                index, end[1:], [taken.err, taken.chirp, taken.sat, taken.blanked]))
        blanked_total.append(taken.blanked)
        nr = 1 << c["log2_nr"]
        for lane in range(2):
            got = lanes[lane][index]
            want = out[:, 8 * lane:8 * lane + 8, :].transpose(0, 2, 1).reshape(-1)
            if len(got) != len(want):
                failures.append("reference frame %d lane %d: %d samples, reference %d" % (
                    index, lane, len(got), len(want)))
                continue
            bad = np.nonzero((got[:, 0] != np.real(want)) | (got[:, 1] != np.imag(want)))[0]
            if len(bad):
                failures.append("reference frame %d lane %d: %d samples differ, first %d" % (
                    index, lane, len(bad), bad[0]))
            if len(got) != taken.chirps * nr * 8:
                failures.append("reference frame %d: chirp count" % index)
        index += 1
    if index != len(starts):
        failures.append("%d DUT frames, %d reference frames" % (len(starts), index))
    print("%d frames checked against the reference model, blanked counts %s" % (
        index, blanked_total))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ready", type=int, default=80)
    parser.add_argument("--settle", type=int, default=4000)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    rwin = window_banks(rng)
    sc = SCENARIOS[args.scenario](rng, rwin, args)
    build = os.path.join(ROOT, "build", "intf", "ingress_" + args.scenario)
    os.makedirs(build, exist_ok=True)

    with open(os.path.join(build, "script.txt"), "w") as handle:
        handle.write("\n".join(sc.lines) + "\n")
    with open(os.path.join(build, "cfg.txt"), "w") as handle:
        for ctx, c in enumerate(sc.cfg):
            handle.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                ctx, c["log2_nr"], c["log2_nd"], c["num_tx"], c["rwin_bank"], c["dc_shift"],
                c["frame_gap"], c["chirp_timeout"], c["intf_thresh"], c["intf_taper"]))
    with open(os.path.join(build, "rwin.txt"), "w") as handle:
        for bank in range(2):
            for addr, value in enumerate(rwin[bank]):
                handle.write("%d %d %d\n" % (bank, addr, value))

    output, failure = simulate.run(
        build, "tb_kr_ingress", "dv/ingress/tb_kr_ingress.f",
        ["+dir=" + build, "+seed=%d" % args.seed, "+ready_pct=%d" % args.ready,
         "+settle=%d" % args.settle, "+rearm=%d" % int(sc.model.rearm)], done="SIM-OK")
    print("\n".join(output.splitlines()[-12:]))
    failures = [failure] if failure else []

    model = sc.model
    want_events = [[str(v) for v in e] for e in model.events]
    # The beat-level model does not blank. Values and counts of blanking frames
    # are compared with the reference model instead.
    blanking = any(c["intf_thresh"] != 0 for c in sc.cfg)
    want_events = [e + ["0"] if e[0] == "E" and sc.cfg[int(e[1])]["intf_thresh"] == 0 else e
                   for e in want_events]
    events = read_lines(os.path.join(build, "events.txt")) if os.path.exists(
        os.path.join(build, "events.txt")) else []
    got_events = events
    if sc.traffic_reset:
        want_events = [e for e in after_last_reset(want_events) if e[0] != "D"]
        got_events = [e for e in after_last_reset(got_events) if e[0] != "D"]
    compare("events", [e[:5] if e[0] == "E" and sc.cfg[int(e[1])]["intf_thresh"] != 0 else e
                       for e in got_events], want_events, failures)

    outputs = []
    for lane in range(2):
        path = os.path.join(build, "out%d.txt" % lane)
        outputs.append(read_lines(path) if os.path.exists(path) else [])
    for lane in range(2):
        want = [list(map(str, item)) for item in model.out[lane]]
        got = outputs[lane]
        if sc.traffic_reset:
            want, got = after_last_reset(want), after_last_reset(got)
        if blanking:
            want = [item[2:] for item in want]
            got = [item[2:] for item in got]
        compare("lane %d" % lane, got, want, failures)

    if sc.whole_frames:
        # Whole frames of a scenario with a reset in traffic all follow the reset
        lanes = outputs
        ref_events = got_events
        if sc.traffic_reset:
            ref_events = after_last_reset(events)
            lanes = [after_last_reset(items) for items in lanes]
        reference_check(sc, ref_events, lanes, rwin, failures)

    ends = [e for e in model.events if e[0] == "E"]
    print("%d frames ended (codes %s), %d discards, %d samples per lane" % (
        len(ends), sorted({e[2] for e in ends}), sum(e[0] == "D" for e in model.events),
        len(model.out[0])))
    return simulate.verdict(failures, "ingress_%s" % args.scenario)


if __name__ == "__main__":
    sys.exit(main())
