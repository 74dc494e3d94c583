#!/usr/bin/env python3
import argparse
import os
import re
import sys

from reset_bench import netlist_ports


def rtl_header(path, unit):
    text = open(path).read()
    header = re.search(r"^module\s+%s\b.*?^\);" % re.escape(unit), text, re.M | re.S)
    if not header:
        sys.exit(f"netlist_top: module {unit} not found in {path}")
    ports = re.findall(r"^\s*(input|output|inout)\b[^,;]*?\b(\w+)\s*,?\s*$", header.group(0), re.M)
    if not ports:
        sys.exit(f"netlist_top: no ports parsed for {unit} in {path}")
    return header.group(0), ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("rtl")
    parser.add_argument("unit")
    parser.add_argument("out")
    args = parser.parse_args()
    unit = args.unit
    inner = f"{unit}_netlist"

    # the netlist's own module takes another name, so the wrapper can keep the
    # RTL module's name and parameters for the instance, the binds and the
    # hierarchical names of the testbench
    text = open(args.netlist).read()
    text, renamed = re.subn(r"^module\s+%s\s*\(" % re.escape(unit), f"module {inner}(", text, flags=re.M)
    if renamed != 1:
        sys.exit(f"netlist_top: {renamed} definitions of module {unit} in {args.netlist}")
    if re.search(r"^\s*%s\s+\S+\s*\(" % re.escape(unit), text, re.M):
        sys.exit(f"netlist_top: the netlist instantiates {unit} itself")
    with open(os.path.join(args.out, f"{inner}.v"), "w") as netlist:
        netlist.write(text)

    gates = netlist_ports(args.netlist, unit)
    header, ports = rtl_header(args.rtl, unit)
    widths = {name: (direction, width) for direction, name, width in gates}
    for direction, name in ports:
        if name not in widths:
            sys.exit(f"netlist_top: port {name} of {unit} is not in the netlist")
        if widths[name][0] != direction:
            sys.exit(f"netlist_top: port {name} is an {widths[name][0]} of the netlist")
    extra = set(widths) - {name for _, name in ports}
    if extra:
        sys.exit(f"netlist_top: netlist ports {sorted(extra)} are not in the RTL of {unit}")

    lines = [header, ""]
    lines.append(f"  {inner} u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name in ports))
    lines.append("  );")
    lines.append("")

    # a netlist synthesized at other parameters than the instance stops the
    # test at time zero, since the build only warns on a width mismatch
    lines.append("  initial begin")
    for _, name in ports:
        width = widths[name][1]
        lines.append(f"    if ($bits({name}) != {width})")
        lines.append(f'      $fatal(1, "{unit} netlist: {name} has {width} bits, the instance %0d", $bits({name}));')
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(os.path.join(args.out, f"{unit}_wrapper.sv"), "w") as wrapper:
        wrapper.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
