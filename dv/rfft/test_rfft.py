#!/usr/bin/env python3
# ============================================================================
# test_rfft.py : frame tests of the range FFT unit
# ============================================================================
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "rfft"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))
from kr_model import fixed  # noqa: E402
from kr_model import rfft as kr_rfft  # noqa: E402
from sdf_model import bit_reverse, round_conv, saturate, sdf_fft  # noqa: E402
import simulate  # noqa: E402
LANE_CH = 8
IN_BITS = 20
UNSCALED = 3
PACK_W = 16

# CUBE_MANT code of each mantissa width
MANT_CODE = {16: 0, 12: 1, 8: 2}


def bits_needed(value):
    value = np.asarray(value, dtype=np.int64)
    magnitude = np.where(value < 0, -value - 1, value)
    bits = np.zeros(value.shape, dtype=np.int64)
    while np.any(magnitude > 0):
        bits += magnitude > 0
        magnitude = magnitude >> 1
    return bits + 1


def chirp_words(samples, log2_nr, width=PACK_W):
    """Expected (rexp, I, Q) of every bin for samples[port, ch, i], packed to
    width bits."""
    size = 1 << log2_nr
    re = samples.real.astype(np.int64).reshape(-1, size)
    im = samples.imag.astype(np.int64).reshape(-1, size)
    out_re, out_im = sdf_fft(re, im, log2_nr, UNSCALED)
    natural_re = np.empty_like(out_re)
    natural_im = np.empty_like(out_im)
    order = bit_reverse(np.arange(size), log2_nr)
    natural_re[:, order] = out_re
    natural_im[:, order] = out_im
    # rows are RX 0 to 15, columns bins
    pair_re = natural_re.reshape(16, size // 2, 2)
    pair_im = natural_im.reshape(16, size // 2, 2)
    block = np.concatenate([pair_re, pair_im], axis=2)
    needed = bits_needed(block).max(axis=2)
    exponent = np.maximum(0, needed - width)
    shift = np.repeat(exponent, 2, axis=1)
    packed_re = np.empty_like(natural_re)
    packed_im = np.empty_like(natural_im)
    for value in np.unique(shift):
        mask = shift == value
        packed_re[mask] = saturate(round_conv(natural_re[mask], int(value)), width)
        packed_im[mask] = saturate(round_conv(natural_im[mask], int(value)), width)
    return shift, packed_re, packed_im


class Plan:

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.epochs = [[]]
        self.contexts = {}
        self.widths = {}
        self.model_mismatch = False
        # Blocks per width that saturate on rounding, and blocks of exactly
        # width bits stored with exponent 0
        self.saturated = {}
        self.full_exact = {}

    def context(self, ctx, log2_nr, width=PACK_W):
        self.contexts[ctx] = log2_nr
        self.widths[ctx] = width
        self.lines.append("C %d %d %d" % (ctx, log2_nr, MANT_CODE[width]))

    def impulse(self, log2_nr, target):
        """Input impulse whose transform is target in every bin, or None."""
        size = 1 << log2_nr
        top = (1 << (IN_BITS - 1)) - 1
        gain = 1 << max(0, log2_nr - UNSCALED)
        centre = target * gain
        candidates = np.arange(centre - 2 * gain, centre + 2 * gain + 1)
        candidates = candidates[(candidates >= -top - 1) & (candidates <= top)]
        if candidates.size == 0:
            return None
        re = np.zeros((candidates.size, size), dtype=np.int64)
        re[:, 0] = candidates
        out_re, _ = sdf_fft(re, np.zeros_like(re), log2_nr, UNSCALED)
        hits = candidates[np.all(out_re == target, axis=1)]
        if hits.size == 0:
            return None
        return int(self.rng.choice(hits))

    def edge_pair(self, log2_nr, width):
        """I and Q impulse amplitudes of one RX at a rounding or width edge."""
        exact = [(1 << (width - 1)) - 1, -(1 << (width - 1))]
        while True:
            case = self.rng.integers(0, 4)
            shift = int(self.rng.integers(1, 7))
            # Rounds up past the largest mantissa and saturates
            low = (1 << (width - 1 + shift)) - (1 << (shift - 1))
            saturating = int(self.rng.integers(low, (1 << (width - 1 + shift))))
            if case == 0:
                targets = [saturating, int(self.rng.choice(exact))]
            elif case == 1:
                targets = [int(self.rng.choice(exact)), int(self.rng.choice(exact))]
            elif case == 2:
                targets = [1 << (width - 1), int(self.rng.choice(exact))]
            else:
                targets = [-(1 << (width - 1 + shift)), saturating]
            if self.rng.integers(0, 2):
                targets.reverse()
            amplitudes = [self.impulse(log2_nr, target) for target in targets]
            if None not in amplitudes:
                return amplitudes[0] + 1j * amplitudes[1]

    def chirp_samples(self, log2_nr, kind, width=PACK_W):
        size = 1 << log2_nr
        top = (1 << (IN_BITS - 1)) - 1
        shape = (2, LANE_CH, size)
        if kind == "noise":
            values = (self.rng.normal(0, 4, size=shape) + 1j * self.rng.normal(0, 4, size=shape))
            return np.round(values.real) + 1j * np.round(values.imag)
        if kind == "edge":
            samples = np.zeros(shape, dtype=complex)
            for port in range(2):
                for ch in range(LANE_CH):
                    samples[port, ch, 0] = self.edge_pair(log2_nr, width)
            return samples
        if kind == "tone":
            k = np.arange(size)
            tone_bin = self.rng.integers(0, size)
            amp = self.rng.choice([0.9, 0.05, 0.001]) * top
            phase = self.rng.uniform(0, 2 * np.pi, size=(2, LANE_CH, 1))
            wave = amp * np.exp(1j * (2 * np.pi * tone_bin * k / size + phase))
            noise = self.rng.normal(0, 4, size=shape) + 1j * self.rng.normal(0, 4, size=shape)
            values = wave + noise
            return np.clip(np.round(values.real), -top - 1, top) + 1j * np.clip(
                np.round(values.imag), -top - 1, top)
        return (self.rng.integers(-top - 1, top + 1, size=shape) +
                1j * self.rng.integers(-top - 1, top + 1, size=shape))

    def frame(self, ctx, chirps, kind, cut=None, idle=0):
        """Adds a frame. cut stops the input after that many samples, for a
        reset. kind is one chirp kind alternating with random chirps, or a
        list of kinds taken in turn."""
        log2_nr = self.contexts[ctx]
        width = self.widths[ctx]
        size = 1 << log2_nr
        sent = 0
        for index in range(chirps):
            if isinstance(kind, list):
                chirp_kind = kind[index % len(kind)]
            else:
                chirp_kind = kind if index % 2 == 0 else "random"
            samples = self.chirp_samples(log2_nr, chirp_kind, width)
            tx = index % 3
            last_chirp = index == chirps - 1
            for i in range(size):
                for ch in range(LANE_CH):
                    if cut is not None and sent == cut:
                        return
                    sop = int(i == 0 and ch == 0)
                    eop = int(i == size - 1 and ch == LANE_CH - 1)
                    self.lines.append("D %d %d %d %d %d %d %d %d %d %d %d" % (
                        samples[0, ch, i].real, samples[0, ch, i].imag,
                        samples[1, ch, i].real, samples[1, ch, i].imag,
                        ch, tx, index, sop, eop, int(eop and last_chirp), ctx))
                    sent += 1
            # Expected words from the reference model, checked against this
            # directory's own model of the unit document. The model's
            # transform is packed at the frame's width by fixed.block_pack.
            lane = samples.reshape(1, 2 * LANE_CH, size)
            result = kr_rfft.range_fft(lane, log2_nr)
            y_re = np.real(result.y[0]).astype(np.int64)
            y_im = np.imag(result.y[0]).astype(np.int64)
            block = np.stack([y_re, y_im], axis=-1).reshape(16, size // 2, 4)
            packed, exponent = fixed.block_pack(block, width=width, axis=-1)
            packed = packed.reshape(16, size, 2)
            packed_re = packed[..., 0]
            packed_im = packed[..., 1]
            shift = np.repeat(exponent, 2, axis=1)
            own_shift, own_re, own_im = chirp_words(samples, log2_nr, width)
            if not (np.array_equal(shift, own_shift) and np.array_equal(packed_re, own_re)
                    and np.array_equal(packed_im, own_im)):
                self.model_mismatch = True
            if width == PACK_W and not (
                    np.array_equal(packed_re, np.real(result.mantissa[0]).astype(np.int64))
                    and np.array_equal(shift, np.repeat(result.exponent[0], 2, axis=1))):
                self.model_mismatch = True
            self.count_edges(block, exponent, width)
            for k in range(size):
                eop = int(k == size - 1)
                word = [k, tx, index, eop, int(eop and last_chirp), ctx]
                for rx in range(16):
                    word += [int(shift[rx, k]), int(packed_re[rx, k]), int(packed_im[rx, k])]
                self.epochs[-1].append(tuple(word))
        if idle:
            self.lines.append("G %d" % idle)

    def count_edges(self, block, exponent, width):
        """Counts the pair blocks at the saturation and width edges."""
        rounded = fixed.round_conv(block, exponent[..., None])
        top = (1 << (width - 1)) - 1
        saturated = np.any(rounded > top, axis=-1)
        needed = fixed.bits_needed(block).max(axis=-1)
        self.saturated[width] = self.saturated.get(width, 0) + int(saturated.sum())
        self.full_exact[width] = self.full_exact.get(width, 0) + int((needed == width).sum())

    def reset(self):
        self.lines.append("R")
        self.epochs.append([])


def build_plan(kind, rng):
    plan = Plan(rng)
    plan.context(0, 7)
    plan.context(1, 9)
    plan.context(2, 11)
    plan.context(3, 7)
    if kind == "frames":
        plan.frame(0, 3, "random", idle=3000)
        plan.frame(1, 3, "tone", idle=6000)
        plan.frame(0, 2, "tone")
        plan.frame(0, 2, "random", idle=3000)
        plan.frame(1, 2, "random")
    elif kind == "change":
        plan.frame(2, 2, "tone")
        plan.frame(3, 3, "random", idle=2000)
        plan.frame(2, 1, "random")
    elif kind == "gap":
        plan.frame(2, 1, "random")
        plan.frame(3, 2, "random")
    elif kind == "mant":
        # Every chirp kind at 12 and 8 bits, frames apart
        plan.context(0, 7, 12)
        plan.context(1, 9, 8)
        plan.context(2, 7, 8)
        plan.context(3, 8, 12)
        plan.frame(0, 4, ["edge", "tone", "noise", "random"], idle=3000)
        plan.frame(2, 4, ["edge", "noise", "tone", "random"], idle=3000)
        plan.frame(1, 2, ["tone", "edge"], idle=6000)
        plan.frame(3, 3, ["noise", "edge", "tone"])
    elif kind == "mant_change":
        # Each frame follows the last at the minimum gap, so the reorder buffer
        # drains an Nr 2048 chirp of one width while a frame of the other enters
        plan.context(0, 11, 12)
        plan.context(1, 7, 8)
        plan.context(2, 11, 8)
        plan.context(3, 7, 12)
        plan.frame(0, 1, ["tone"])
        plan.frame(1, 2, ["edge", "random"])
        plan.frame(2, 1, ["random"])
        plan.frame(3, 2, ["edge", "tone"])
    elif kind == "reset":
        plan.frame(1, 2, "random")
        plan.frame(1, 2, "tone", cut=3 * 512 * LANE_CH // 2)
        plan.reset()
        plan.frame(0, 3, "random", idle=2000)
        plan.frame(1, 1, "tone")
    return plan


def compare(plan, path):
    epochs = [[]]
    busy = []
    # Words of each frame that leave after the next frame's first sample
    late = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "B":
                busy.append(int(fields[1]))
            elif fields[0] == "S":
                late.append([int(fields[1]), None, 0])
            elif fields[0] == "R":
                epochs.append([])
            elif fields[0] == "W":
                epochs[-1].append(tuple(int(v) for v in fields[1:]))
                if late and int(fields[6]) != late[-1][0]:
                    late[-1][1] = int(fields[6])
                    late[-1][2] += 1
    epochs = epochs[1:]
    errors = simulate.compare_epochs(epochs, plan.epochs, "word")
    print("compared %d words" % sum(len(e) for e in epochs))
    plan.busy = busy
    plan.late = [(old, new, count) for new, old, count in late if old is not None]
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kind", default="frames",
                        choices=["frames", "change", "gap", "reset", "mant", "mant_change"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--stall", type=int, default=0)
    parser.add_argument("--name", default=None)
    args = parser.parse_args()
    name = args.name or "rfft_%s" % args.kind
    work = os.path.join(ROOT, "build", "rfft", name)
    os.makedirs(work, exist_ok=True)

    plan = build_plan(args.kind, np.random.default_rng(args.seed))
    if plan.model_mismatch:
        print("FAIL kr_model.rfft and dv/rfft/test_rfft.py disagree")
        return 1
    widths = sorted(set(plan.widths.values()) - {PACK_W})
    for width in widths:
        print("M = %d: %d pair blocks saturate on rounding, %d hold exactly %d bits" % (
            width, plan.saturated.get(width, 0), plan.full_exact.get(width, 0), width))
        if not plan.saturated.get(width) or not plan.full_exact.get(width):
            print("FAIL stimulus misses the edges at M = %d" % width)
            return 1
    with open(os.path.join(work, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(plan.lines) + "\n")
    output, failure = simulate.run(
        work, "tb_kr_rfft", os.path.join(ROOT, "dv", "rfft", "rfft_tb.f"),
        ["+in=stimulus.txt", "+out=response.txt", "+gap=%d" % args.gap,
         "+stall=%d" % args.stall, "+seed=%d" % args.seed], done="DONE")
    print(output[-3000:])
    if failure:
        print("FAIL " + failure)
        return 1
    errors = compare(plan, os.path.join(work, "response.txt"))
    if errors:
        print("FAIL %d mismatches" % errors)
        return 1
    if args.kind == "gap":
        # Frame 0 ends with Nr 2048 and the next frame starts at once with Nr 128
        limit = 8 * 2048 + 64
        print("lane busy after eof: %s cycles, limit %d" % (plan.busy, limit))
        if not plan.busy or plan.busy[0] > limit:
            print("FAIL flush exceeds the minimum frame gap")
            return 1
    if args.kind == "mant_change":
        # Both width changes must meet a reorder buffer still draining
        switches = [(plan.widths[old], plan.widths[new], count)
                    for old, new, count in plan.late if plan.widths[old] != plan.widths[new]]
        print("words packed after the next frame started (M before, M after, words): %s" %
              switches)
        for before, after in [(12, 8), (8, 12)]:
            if not any(b == before and a == after and n > 0 for b, a, n in switches):
                print("FAIL no M = %d word packed after an M = %d frame started" % (before,
                                                                                    after))
                return 1
    print("PASS %s" % name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
