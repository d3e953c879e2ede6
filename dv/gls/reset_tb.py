#!/usr/bin/env python3
# ============================================================================
# reset_tb.py : reset-from-X testbench around a unit netlist
# ============================================================================
"""Writes a testbench that starts a netlist with every flop and RAM word
unknown, holds reset and checks that the named control outputs are known.

Inputs are known and idle from the start: every input is 0 except the clock,
the reset and inputs whose names end in "ready", which are held at 1.
"""
import argparse
import re
import sys

CLOCK = "i_clk"
RESET = "i_rst_n"
RESET_CYCLES = 16
CHECK_CYCLES = 64

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;")


def read_ports(netlist, top):
    """Direction and width of each port of the top module, in order."""
    ports = []
    inside = False
    with open(netlist, errors="replace") as handle:
        for line in handle:
            if not inside:
                if re.match(r"^\s*module\s+%s\s*[(;#]" % re.escape(top), line):
                    inside = True
                continue
            if line.strip().startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit("%s: no module %s" % (netlist, top))
    return ports


def declaration(name, width):
    if width == 1:
        return "  logic %s;" % name
    return "  logic [%d:0] %s;" % (width - 1, name)


def write_testbench(top, ports, control, out):
    names = {name: (direction, width) for direction, name, width in ports}
    for name in (CLOCK, RESET):
        if names.get(name, ("", 0))[0] != "input":
            sys.exit("%s has no input %s" % (top, name))
    for name in control:
        if names.get(name, ("", 0))[0] != "output":
            sys.exit("%s has no output %s" % (top, name))

    signals = [(direction, name, width) for direction, name, width in ports
               if name not in (CLOCK, RESET)]
    inputs = [(name, width) for direction, name, width in signals if direction == "input"]
    lines = []
    add = lines.append

    add("// tb_gls_reset.sv : reset from X of the %s netlist, written by" % top)
    add("// dv/gls/reset_tb.py")
    add("")
    add("`timescale 1ns / 10ps")
    add("")
    add("module tb_gls_reset;")
    add("")
    add("  localparam int RESET_CYCLES = %d;" % RESET_CYCLES)
    add("  localparam int CHECK_CYCLES = %d;" % CHECK_CYCLES)
    add("")
    add("  logic clk;")
    add("  logic rst_n;")
    for _, name, width in signals:
        add(declaration(name, width))
    add("")
    add("  %s u_dut (" % top)
    connections = ["    .%s(clk)" % CLOCK, "    .%s(rst_n)" % RESET]
    connections += ["    .%s(%s)" % (name, name) for _, name, _ in signals]
    add(",\n".join(connections))
    add("  );")
    add("")
    add("  initial clk = 1'b0;")
    add("  always #1 clk = !clk;")
    add("")
    add("  logic [%d:0] control;" % (len(control) - 1))
    add("  int errors;")
    add("")
    add("  assign control = {%s};" % ", ".join(control))
    add("")
    add("  task automatic show(input string phase, input int cycle);")
    add("    $display(\"%%s cycle %%0d: %s\", phase, cycle, %s);"
        % (" ".join("%s %%b" % name for name in control), ", ".join(control)))
    add("  endtask")
    add("")
    add("  task automatic check_known(input string phase, input int cycle);")
    add("    if ($isunknown(control)) begin")
    add("      show({\"ERROR \", phase}, cycle);")
    add("      errors++;")
    add("    end")
    add("  endtask")
    add("")
    add("  initial begin")
    add("    errors = 0;")
    add("    rst_n  = 1'b0;")
    for name, width in inputs:
        add("    %s = %s;" % (name, "'1" if name.endswith("ready") else "'0"))
    add("")
    add("    #0.5 show(\"start\", 0);")
    add("    repeat (RESET_CYCLES) @(posedge clk);")
    add("    #0.5 check_known(\"reset\", RESET_CYCLES);")
    add("")
    add("    @(negedge clk) rst_n = 1'b1;")
    add("    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin")
    add("      @(posedge clk);")
    add("      #0.5 check_known(\"run\", cycle);")
    add("    end")
    add("")
    add("    show(\"end\", CHECK_CYCLES);")
    add("    if (errors == 0) $display(\"SIM-OK\");")
    add("    else $display(\"FAIL %0d cycles with an unknown control output\", errors);")
    add("    $finish;")
    add("  end")
    add("")
    add("endmodule")

    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--control", required=True, help="space-separated output names")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    control = args.control.split()
    if not control:
        sys.exit("no control outputs given")
    ports = read_ports(args.netlist, args.top)
    write_testbench(args.top, ports, control, args.out)


if __name__ == "__main__":
    main()
