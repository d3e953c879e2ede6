#!/usr/bin/env python3
# ============================================================================
# gen_steer.py : ideal STEER RAM table for one subarray length
# ============================================================================
"""Writes the 8,192 words of one STEER bank, one hex word per line, for a
subarray of L = 16 or 8 elements."""
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "refine"))
import refine_double as rd  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--length", type=int, choices=(8, 16), default=16)
    parser.add_argument("--out", default="-")
    args = parser.parse_args()
    table = rd.steer_table(args.length)
    lines = ["%05x" % (int(v) & 0x3FFFF) for v in table.reshape(-1)]
    text = "\n".join(lines) + "\n"
    if args.out == "-":
        sys.stdout.write(text)
    else:
        with open(args.out, "w") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
