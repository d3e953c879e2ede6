#!/usr/bin/env python3
# ============================================================================
# jac_rom.py : writes the constant tables of the solver
# ============================================================================
"""Writes kr_jac_step_rom.sv and kr_jac_gain_rom.sv into rtl/jac."""
import math
import os

HERE = os.path.dirname(os.path.abspath(__file__))
RTL = os.path.dirname(HERE)
ANGLE_FRAC = 22
GAIN_FRAC = 26
ENTRIES = 32


def banner(name, text):
    rule = "// " + "=" * 76
    return "%s\n// %s : %s\n%s\n\n" % (rule, name, text, rule)


def step_rom():
    lines = [banner("kr_jac_step_rom.sv", "arctangent and logarithm per CORDIC step")]
    lines.append("module kr_jac_step_rom\n  import kr_jac_pkg::*;\n(\n")
    lines.append("    input  logic [ STEP_W-1:0] i_step,\n")
    lines.append("    output logic [ANGLE_W-1:0] o_atan,\n")
    lines.append("    output logic [ANGLE_W-1:0] o_log\n);\n\n")
    lines.append("  always_comb begin\n    unique case (i_step)\n")
    for i in range(ENTRIES):
        atan = round(math.atan(2.0 ** -i) * 2 ** ANGLE_FRAC)
        log = round(math.log2(1 + 2.0 ** -i) * 2 ** ANGLE_FRAC)
        lines.append("      5'd%d: begin\n" % i)
        lines.append("        o_atan = 24'd%d;\n" % atan)
        lines.append("        o_log  = 24'd%d;\n" % log)
        lines.append("      end\n")
    lines.append("      default: begin\n        o_atan = '0;\n        o_log  = '0;\n      end\n")
    lines.append("    endcase\n  end\n\nendmodule\n")
    return "".join(lines)


def gain_rom():
    lines = [banner("kr_jac_gain_rom.sv", "log2 of the CORDIC gain per step count")]
    lines.append("module kr_jac_gain_rom\n  import kr_jac_pkg::*;\n(\n")
    lines.append("    input  logic [STEP_W-1:0] i_iter,\n")
    lines.append("    output logic [GAIN_W-1:0] o_one_sided,\n")
    lines.append("    output logic [GAIN_W-1:0] o_two_sided\n);\n\n")
    lines.append("  always_comb begin\n    unique case (i_iter)\n")
    for n in range(ENTRIES):
        gain = 1.0
        for i in range(n):
            gain *= math.sqrt(1 + 2.0 ** (-2 * i))
        one = round(math.log2(gain) * 2 ** GAIN_FRAC)
        two = round(2 * math.log2(gain) * 2 ** GAIN_FRAC)
        lines.append("      5'd%d: begin\n" % n)
        lines.append("        o_one_sided = 28'd%d;\n" % one)
        lines.append("        o_two_sided = 28'd%d;\n" % two)
        lines.append("      end\n")
    lines.append("      default: begin\n        o_one_sided = '0;\n")
    lines.append("        o_two_sided = '0;\n      end\n")
    lines.append("    endcase\n  end\n\nendmodule\n")
    return "".join(lines)


def main():
    with open(os.path.join(RTL, "kr_jac_step_rom.sv"), "w") as handle:
        handle.write(step_rom())
    with open(os.path.join(RTL, "kr_jac_gain_rom.sv"), "w") as handle:
        handle.write(gain_rom())


if __name__ == "__main__":
    main()
