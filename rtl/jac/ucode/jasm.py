#!/usr/bin/env python3
# ============================================================================
# jasm.py : solver microcode assembler
# ============================================================================
"""Assembles a .jas program into a hex image, one 32-bit word per line."""
import argparse
import sys

OPS = {"wait": 0, "rot": 1, "vec": 2, "addsub": 3, "scale": 4, "ldt": 5,
       "half": 6, "ang": 7, "xrow": 8, "xcol": 9, "loop": 10, "endl": 11,
       "end": 12, "track": 13}
CORDIC_OPS = {"rot", "vec", "addsub", "scale"}
PE_OPS = CORDIC_OPS | {"ldt", "half", "ang", "xrow", "xcol"}
CLASSES = {"d": 1, "h": 2, "p": 4}
QUADS = {"a0": 0, "a1": 1, "a2": 2, "a3": 3, "v0": 4, "v1": 5, "v2": 6, "v3": 7,
         "t": 8}
PATTERNS = {"cols": 0, "rows": 1, "prep": 2, "solve": 3}
ANGLES = {"theta_lo": 0, "theta_hi": 1, "phi_lo": 2, "phi_hi": 3}
DECS = {"none": 0, "a": 1, "v": 2}
SYNC_LAT = 9
UCODE_DEPTH = 512


class AsmError(Exception):
    pass


def parse_line(text, number):
    text = text.split("#", 1)[0].strip()
    if not text:
        return None
    tokens = text.split()
    op = tokens[0].lower()
    if op not in OPS:
        raise AsmError("line %d: unknown operation %s" % (number, op))
    fields = {"op": op, "classes": 0, "sync": 0, "iter": 0, "repeat": 0, "quad": 0,
              "pattern": 0, "angle": 0, "dec": 0, "line": number}
    for token in tokens[1:]:
        key, _, value = token.lower().partition("=")
        if key == "sync" and not value:
            fields["sync"] = 1
        elif key == "n" and not value:
            fields["iter"] = 1
        elif key == "r":
            fields["repeat"] = int(value, 0)
            if not 0 <= fields["repeat"] < 32:
                raise AsmError("line %d: repeat out of range" % number)
        elif key == "on":
            if value == "all":
                fields["classes"] = 7
            else:
                for letter in value:
                    if letter not in CLASSES:
                        raise AsmError("line %d: unknown class %s" % (number, letter))
                    fields["classes"] |= CLASSES[letter]
        elif key == "q" and value in QUADS:
            fields["quad"] = QUADS[value]
        elif key == "pat" and value in PATTERNS:
            fields["pattern"] = PATTERNS[value]
        elif key == "ang" and value in ANGLES:
            fields["angle"] = ANGLES[value]
        elif key == "dec" and value in DECS:
            fields["dec"] = DECS[value]
        else:
            raise AsmError("line %d: bad operand %s" % (number, token))
    if op in PE_OPS and fields["classes"] == 0:
        raise AsmError("line %d: %s names no PE class" % (number, op))
    return fields


def encode(fields):
    return ((OPS[fields["op"]] << 28) | (fields["classes"] << 25) |
            (fields["sync"] << 24) | (fields["iter"] << 23) |
            (fields["repeat"] << 18) | (fields["quad"] << 14) |
            (fields["pattern"] << 12) | (fields["angle"] << 10) | (fields["dec"] << 8))


def reads_writes(fields):
    """Register groups an instruction reads and writes."""
    op = fields["op"]
    quad = "q%d" % fields["quad"]
    if op in ("rot", "addsub", "scale"):
        return {quad}, {quad}
    if op == "vec":
        return {quad}, {"z"}
    if op == "ldt":
        return {"q0", "q3"}, {"q8"}
    if op == "half":
        return {"z"}, set()
    if op in ("xrow", "xcol"):
        everything = {"q%d" % index for index in range(8)}
        return everything, everything
    return set(), set()


def check_hazards(program, iterations):
    """Walks one pass of the program and reports reads of unwritten results."""
    cycle = 0
    drain_until = 0
    ready = {}
    for fields in program:
        if fields["sync"]:
            cycle = max(cycle, drain_until)
        steps = iterations if fields["iter"] else fields["repeat"]
        bus = cycle + 1
        reads, writes = reads_writes(fields)
        for group in reads | (writes if fields["op"] in ("xrow", "xcol") else set()):
            if ready.get(group, 0) > bus:
                raise AsmError("line %d: reads %s before it is written at N = %d"
                               % (fields["line"], group, iterations))
        if fields["op"] in CORDIC_OPS:
            if fields["op"] == "addsub":
                steps = 1
            visible = bus + SYNC_LAT + 2 * steps
            for group in writes:
                ready[group] = visible
            drain_until = max(drain_until, visible - 1)
            cycle += 2 * steps
        elif fields["op"] == "wait":
            cycle += max(1, fields["repeat"])
        else:
            cycle += 1
    return cycle


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("output")
    parser.add_argument("--min-iter", type=int, default=4)
    args = parser.parse_args()

    program = []
    with open(args.source) as handle:
        for number, text in enumerate(handle, 1):
            fields = parse_line(text, number)
            if fields:
                program.append(fields)
    if len(program) > UCODE_DEPTH:
        raise AsmError("program longer than %d words" % UCODE_DEPTH)
    if not program or program[-1]["op"] != "end":
        raise AsmError("program must finish with end")
    for iterations in range(args.min_iter, 28):
        check_hazards(program, iterations)

    with open(args.output, "w") as handle:
        for fields in program:
            handle.write("%08x\n" % encode(fields))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except AsmError as error:
        print("jasm: %s" % error, file=sys.stderr)
        sys.exit(1)
