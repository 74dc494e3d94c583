#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import tempfile

IDLE_CYCLES = 2
RESET_CYCLES = 8
CHECK_CYCLES = 16

# handshake fields of the bus structs, which the interface specification
# holds low through reset (Clocking and reset)
HANDSHAKE_FIELDS = {
    "apb_rsp_t": ["pready"],
    "axi_rd_req_t": ["ar_valid", "r_ready"],
    "axi_req_t": ["aw_valid", "w_valid", "b_ready", "ar_valid", "r_ready"],
    "stream_req_t": ["tvalid"],
}


def netlist_ports(path, unit):
    text = open(path).read()
    body = re.search(r"^module\s+%s\s*\(.*?\);(.*?)^endmodule" % re.escape(unit), text, re.M | re.S)
    if not body:
        sys.exit(f"reset_bench: module {unit} not found in {path}")
    ports = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([\w$]+)\s*;", body.group(1), re.M
    ):
        if msb and int(lsb) != 0:
            sys.exit(f"reset_bench: port {name} of {unit} does not start at bit 0")
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"reset_bench: no ports parsed for {unit}")
    return ports


def unit_header(path, unit):
    text = open(path).read()
    header = re.search(r"^module\s+%s\b.*?^\);" % re.escape(unit), text, re.M | re.S)
    if not header:
        sys.exit(f"reset_bench: module {unit} not found in {path}")
    return header.group(0)


# outputs declared as plain logic are the handshakes, events and status bits,
# since every payload port has a named type
def control_outputs(header):
    return set(re.findall(r"^\s*output\s+logic\s+(?:\[[^\]]*\]\s*)*(\w+)\s*,?\s*$", header, re.M))


# outputs of a bus struct type, with a type parameter taken at its default
def bus_outputs(header):
    defaults = dict(re.findall(r"parameter\s+type\s+(\w+)\s*=\s*([\w:]+)", header))
    buses = {}
    for type_name, name in re.findall(
        r"^\s*output\s+([\w:]+)\s+(?:\[[^\]]*\]\s*)*(\w+)\s*,?\s*$", header, re.M
    ):
        resolved = defaults.get(type_name, type_name).split("::")[-1]
        if resolved in HANDSHAKE_FIELDS:
            buses[name] = resolved
    return buses


# slang evaluates each field's position: a struct with only that field set is
# a power of two
def field_offsets(packages, types):
    lines = ["module reset_bench_offsets;"]
    for type_name in sorted(types):
        for field in HANDSHAKE_FIELDS[type_name]:
            function = f"{type_name}_{field}"
            lines.append(f"  function automatic int {function}();")
            lines.append(f"    mrb_pkg::{type_name} value;")
            lines.append("    value = '0;")
            lines.append(f"    value.{field} = 1'b1;")
            lines.append("    return $clog2(value);")
            lines.append("  endfunction")
            lines.append(
                f'  $info("offset {type_name} {field} %0d %0d", {function}(), $bits(mrb_pkg::{type_name}));'
            )
    lines.append("endmodule")
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "offsets.sv")
        with open(source, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        result = subprocess.run(
            [os.environ.get("SLANG", "slang"), "-q", *packages, source, "--top", "reset_bench_offsets"],
            capture_output=True,
            text=True,
        )
    if result.returncode != 0:
        sys.exit(f"reset_bench: slang failed on the field offsets:\n{result.stdout}{result.stderr}")
    offsets = {}
    for type_name, field, offset, width in re.findall(
        r"offset (\w+) (\w+) (\d+) (\d+)", result.stdout + result.stderr
    ):
        offsets[(type_name, field)] = (int(offset), int(width))
    expected = {(type_name, field) for type_name in types for field in HANDSHAKE_FIELDS[type_name]}
    if set(offsets) != expected:
        sys.exit(f"reset_bench: field offsets missing for {sorted(expected - set(offsets))}")
    return offsets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("rtl")
    parser.add_argument("unit")
    parser.add_argument("--package", action="append", default=[])
    args = parser.parse_args()

    ports = netlist_ports(args.netlist, args.unit)
    names = {name for _, name, _ in ports}
    widths = {name: width for _, name, width in ports}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            sys.exit(f"reset_bench: {args.unit} has no {needed} port")
    header = unit_header(args.rtl, args.unit)
    outputs = control_outputs(header)
    buses = bus_outputs(header)
    missing = (outputs | set(buses)) - names
    if missing:
        sys.exit(f"reset_bench: control outputs {sorted(missing)} are not in the netlist")

    # one signal per plain output, one bit per handshake field of a bus output
    controls = {name: name for name in outputs}
    if buses:
        offsets = field_offsets(args.package, set(buses.values()))
        for name, type_name in sorted(buses.items()):
            bits = offsets[(type_name, HANDSHAKE_FIELDS[type_name][0])][1]
            if widths[name] % bits != 0:
                sys.exit(f"reset_bench: {name} has {widths[name]} bits, not a multiple of {type_name} ({bits})")
            count = widths[name] // bits
            for element in range(count):
                for field in HANDSHAKE_FIELDS[type_name]:
                    position = element * bits + offsets[(type_name, field)][0]
                    label = f"{name}[{element}].{field}" if count > 1 else f"{name}.{field}"
                    controls[label] = f"{name}[{position}]"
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
    for label, signal in sorted(controls.items()):
        lines.append(f"      if (^{signal} === 1'bx) begin")
        lines.append(
            f'        if (cycle >= 0) $display("reset: {label} = %b in cycle %0d after reset", {signal}, cycle);'
        )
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
