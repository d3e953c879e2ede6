#!/usr/bin/env python3
# ============================================================================
# secded_test.py : SECDED encoder and decoder unit test
# ============================================================================
"""Writes data words with their check bits, computed here from the column
table of the kr_cube datasheet, and runs the encoder and decoder testbench."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

import simulate  # noqa: E402

# Columns of H for data bits 0 to 66, bit 0 being check bit 0
COLUMNS = [
    0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19,
    0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C,
    0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49,
    0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62,
    0x64, 0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8A,
    0x8C, 0x91, 0x92, 0x94, 0x98, 0xA1, 0xA2, 0xA4,
    0xA8, 0xB0, 0xC1, 0xC2, 0xC4, 0xC8, 0xD0, 0xE0,
    0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57,
    0x5B, 0x5D, 0x5E,
]


def check_bits(word, width):
    check = 0
    for index in range(width):
        if (word >> index) & 1:
            check ^= COLUMNS[index]
    return check


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=64)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    build = os.path.join(ROOT, "build", "ecc", "secded_" + args.name)
    os.makedirs(build, exist_ok=True)

    for width in (64, 67):
        words = [0, (1 << width) - 1, 1, 1 << (width - 1)]
        while len(words) < args.words:
            words.append(int.from_bytes(rng.bytes(9), "little") & ((1 << width) - 1))
        digits = (width + 3) // 4
        with open(os.path.join(build, "vectors_%d.txt" % width), "w") as handle:
            for word in words:
                handle.write("%0*x %02x\n" % (digits, word, check_bits(word, width)))

    output, failure = simulate.run(build, "tb_kr_secded", "dv/cube/tb_kr_secded.f",
                                   ["+dir=" + build, "+seed=%d" % args.seed], done="SIM-OK")
    print(output)
    return simulate.verdict([failure] if failure else [], "secded_%s" % args.name)


if __name__ == "__main__":
    sys.exit(main())
