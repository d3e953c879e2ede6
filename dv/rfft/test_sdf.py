#!/usr/bin/env python3
# ============================================================================
# test_sdf.py : random and directed tests of the SDF FFT core
# ============================================================================
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "rfft"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))
import sdf_model  # noqa: E402
from kr_model import fft as kr_fft  # noqa: E402
from sdf_model import bit_reverse, scale_of  # noqa: E402
import simulate  # noqa: E402
FLUSH = 0x80
FFT_TOLERANCE_LSB = 32
FFT_TOLERANCE_REL = 2.0 ** -14

CONFIGS = {
    "range": dict(dfft=0, unscaled=3, in_bits=20, sizes=[(n, 3) for n in range(7, 12)] + [(2, 1), (3, 2), (6, 1)]),
    "doppler": dict(dfft=1, unscaled=1, in_bits=22,
                    sizes=[(n, 5) for n in range(5, 10)] + [(n, 6) for n in range(5, 9)]),
}


def make_blocks(rng, n, c, count, in_bits, tone):
    size = 1 << n
    top = (1 << (in_bits - 1)) - 1
    if tone:
        k = np.arange(size)
        bins = rng.integers(0, size, size=(count, 1 << c, 1))
        amp = top * 0.9
        re = np.round(amp * np.cos(2 * np.pi * bins * k / size)).astype(np.int64)
        im = np.round(amp * np.sin(2 * np.pi * bins * k / size)).astype(np.int64)
    else:
        re = rng.integers(-top - 1, top + 1, size=(count, 1 << c, size))
        im = rng.integers(-top - 1, top + 1, size=(count, 1 << c, size))
    return re, im


class Plan:
    """Stimulus lines and the real outputs expected after each reset."""

    def __init__(self, unscaled):
        self.unscaled = unscaled
        self.lines = []
        self.epochs = [[]]
        self.current = None
        self.block_count = 0
        self.worst_error = 0.0
        self.model_mismatch = False
        self.flush_outputs = 0

    def segment(self, n, c, re, im):
        size = 1 << n
        chans = 1 << c
        self.lines.append("S %d %d" % (n, c))
        # Flush outputs left in the delay memories come out only at the same size
        if self.current == (n, c):
            self.flush_outputs += (size - 1) * chans
        self.flush_outputs += chans
        self.current = (n, c)
        # Expected values come from the reference model, and the model of this
        # directory must agree with it
        out_re, out_im = kr_fft.sdf_fft(re.reshape(-1, size), im.reshape(-1, size), n,
                                        self.unscaled)
        own_re, own_im = sdf_model.sdf_fft(re.reshape(-1, size), im.reshape(-1, size), n,
                                           self.unscaled)
        if not (np.array_equal(out_re, own_re) and np.array_equal(out_im, own_im)):
            self.model_mismatch = True
        out_re = out_re.reshape(re.shape)
        out_im = out_im.reshape(im.shape)
        reference = np.fft.fft(re + 1j * im, axis=2) * scale_of(n, self.unscaled)
        natural = np.empty(reference.shape, dtype=complex)
        natural[:, :, bit_reverse(np.arange(size), n)] = out_re + 1j * out_im
        error = np.max(np.abs(natural - reference) - FFT_TOLERANCE_REL * np.abs(reference))
        self.worst_error = max(self.worst_error, float(error))
        bins = bit_reverse(np.arange(size), n)
        for block in range(re.shape[0]):
            tag = self.block_count * 11
            self.block_count += 1
            for k in range(size * chans):
                i, ch = divmod(k, chans)
                user = (k * 5 + tag) % 128
                self.lines.append("D %d %d %d" % (re[block, ch, i], im[block, ch, i], user))
            expect = self.epochs[-1]
            for k in range(size * chans):
                i, ch = divmod(k, chans)
                expect.append((int(out_re[block, ch, i]), int(out_im[block, ch, i]),
                               int(bins[i]), ch, (k * 5 + tag) % 128))
        for k in range(size * chans):
            self.lines.append("D 0 0 %d" % FLUSH)

    def reset(self):
        self.lines.append("R")
        self.epochs.append([])
        self.current = None


def build_plan(args, config):
    rng = np.random.default_rng(args.seed)
    plan = Plan(config["unscaled"])
    sizes = config["sizes"]
    if args.kind == "sizes":
        for n, c in sizes:
            blocks = 2 if n + c <= 12 else 1
            plan.segment(n, c, *make_blocks(rng, n, c, blocks, config["in_bits"], False))
        n, c = sizes[0]
        plan.segment(n, c, *make_blocks(rng, n, c, 1, config["in_bits"], True))
        plan.segment(n, c, *make_blocks(rng, n, c, 1, config["in_bits"], False))
    elif args.kind == "reset":
        n, c = sizes[1]
        plan.segment(n, c, *make_blocks(rng, n, c, 2, config["in_bits"], False))
        plan.segment(n, c, *make_blocks(rng, n, c, 1, config["in_bits"], True))
        cut = len(plan.lines) - (1 << (n + c)) - (1 << (n + c)) // 3
        tail = plan.lines[cut:]
        plan.lines = plan.lines[:cut]
        plan.reset()
        del tail
        n, c = sizes[0]
        plan.segment(n, c, *make_blocks(rng, n, c, 2, config["in_bits"], False))
        plan.segment(n, c, *make_blocks(rng, n, c, 1, config["in_bits"], True))
    return plan


def compare(plan, response_path):
    epochs = [[]]
    flushed = 0
    with open(response_path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                epochs.append([])
            elif fields[0] == "O":
                value = tuple(int(v) for v in fields[1:])
                if value[4] & FLUSH:
                    flushed += 1
                else:
                    epochs[-1].append(value)
    # The first marker is the power-on reset
    epochs = epochs[1:]
    errors = simulate.compare_epochs(epochs, plan.epochs, "output")
    print("compared %d outputs, %d flush outputs dropped" %
          (sum(len(e) for e in epochs), flushed))
    if len(plan.epochs) == 1 and flushed != plan.flush_outputs:
        print("FAIL %d flush outputs, expected %d" % (flushed, plan.flush_outputs))
        errors += 1
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", choices=sorted(CONFIGS), default="range")
    parser.add_argument("--kind", choices=["sizes", "reset"], default="sizes")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--stall", type=int, default=0)
    parser.add_argument("--name", default=None)
    args = parser.parse_args()
    config = CONFIGS[args.config]
    name = args.name or "sdf_%s_%s" % (args.config, args.kind)
    work = os.path.join(ROOT, "build", "rfft", name)
    os.makedirs(work, exist_ok=True)

    plan = build_plan(args, config)
    stimulus = os.path.join(work, "stimulus.txt")
    with open(stimulus, "w") as handle:
        handle.write("\n".join(plan.lines) + "\n")
    if plan.model_mismatch:
        print("FAIL kr_model.fft and dv/rfft/sdf_model.py disagree")
        return 1
    if plan.worst_error > FFT_TOLERANCE_LSB:
        print("FAIL model differs from numpy.fft by %.1f LSB over the bound" % plan.worst_error)
        return 1

    output, failure = simulate.run(
        work, "tb_kr_fft_sdf", os.path.join(ROOT, "dv", "rfft", "sdf_tb.f"),
        ["+in=stimulus.txt", "+out=response.txt", "+gap=%d" % args.gap,
         "+stall=%d" % args.stall, "+dfft=%d" % config["dfft"], "+seed=%d" % args.seed],
        done="DONE")
    print(output[-3000:])
    if failure:
        print("FAIL " + failure)
        return 1
    errors = compare(plan, os.path.join(work, "response.txt"))
    if errors:
        print("FAIL %d mismatches" % errors)
        return 1
    print("PASS %s (model error over the relative bound %.1f LSB)" % (name, plan.worst_error))
    return 0


if __name__ == "__main__":
    sys.exit(main())
