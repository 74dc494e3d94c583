#!/usr/bin/env python3
import argparse
import re
import sys

IDLE_CYCLES = 2
RESET_CYCLES = 8
CHECK_CYCLES = 16


def netlist_ports(path, unit):
    text = open(path).read()
    body = re.search(r"^module\s+%s\s*\(.*?\);(.*?)^endmodule" % re.escape(unit), text, re.M | re.S)
    if not body:
        sys.exit(f"reset_bench: module {unit} not found in {path}")
    ports = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([\w$]+)\s*;", body.group(1), re.M
    ):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"reset_bench: no ports parsed for {unit}")
    return ports


# outputs declared as plain logic are the handshakes, events and status bits,
# since every payload port has a named type
def control_outputs(path, unit):
    text = open(path).read()
    header = re.search(r"^module\s+%s\b.*?^\);" % re.escape(unit), text, re.M | re.S)
    if not header:
        sys.exit(f"reset_bench: module {unit} not found in {path}")
    return set(re.findall(r"^\s*output\s+logic\s+(?:\[[^\]]*\]\s*)*(\w+)\s*,?\s*$", header.group(0), re.M))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("rtl")
    parser.add_argument("unit")
    args = parser.parse_args()

    ports = netlist_ports(args.netlist, args.unit)
    names = {name for _, name, _ in ports}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            sys.exit(f"reset_bench: {args.unit} has no {needed} port")
    controls = control_outputs(args.rtl, args.unit)
    missing = controls - names
    if missing:
        sys.exit(f"reset_bench: control outputs {sorted(missing)} are not in the netlist")
    if not controls:
        sys.exit(f"reset_bench: {args.unit} has no control outputs")

    lines = ["`timescale 1ns / 1ps", "module tb_reset;"]
    lines.append("  reg clk = 1'b0;")
    lines.append("  reg rst_n = 1'b1;")
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        if direction == "input":
            lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
        else:
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer cycle;")
    lines.append("  integer unknown = 0;")
    lines.append("  integer unknown_before = 0;")
    lines.append("")
    lines.append(f"  {args.unit} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  always #1.25 clk = ~clk;")
    lines.append("")
    lines.append("  task check;")
    lines.append("    begin")
    for name in sorted(controls):
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        if (cycle >= 0) $display("reset: {name} = %b in cycle %0d after reset", {name}, cycle);')
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    # the clock runs before reset, so the count shows the state starts unknown
    lines.append("  initial begin")
    lines.append("    cycle = -1;")
    lines.append(f"    repeat ({IDLE_CYCLES}) @(negedge clk);")
    lines.append("    check;")
    lines.append("    unknown_before = unknown;")
    lines.append("    unknown = 0;")
    lines.append(f'    $display("reset: %0d of {len(controls)} control outputs unknown before reset", unknown_before);')
    lines.append("    rst_n = 1'b0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    #0.5 rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    lines.append("      check;")
    lines.append("    end")
    lines.append("    if (unknown != 0) begin")
    lines.append(f'      $display("reset: {args.unit} FAILED, %0d unknown samples", unknown);')
    lines.append("      $finish(1);")
    lines.append("    end")
    lines.append(
        f'    $display("reset: {args.unit} passed, {len(controls)} control outputs known '
        f'for {CHECK_CYCLES} cycles after reset");'
    )
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
