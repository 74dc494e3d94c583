#!/usr/bin/env python3
"""usage: hier_size.py NETLIST TOP [BLOCK ...]"""
import re
import sys
from collections import defaultdict

netlist, top, blocks = sys.argv[1], sys.argv[2], set(sys.argv[3:])
name = r"(\\\S+|[A-Za-z_][\w$]*)"
module_line = re.compile(r"^module " + name)
instance_line = re.compile(r"^\s*" + name + r"\s+" + name + r"\s*\($")
keywords = {"module", "input", "output", "inout", "wire", "reg", "assign", "always"}

children = defaultdict(lambda: defaultdict(int))
leaves = defaultdict(int)
module = None
with open(netlist) as text:
    for line in text:
        match = module_line.match(line)
        if match:
            module = match.group(1).lstrip("\\")
            children[module]
            continue
        if line.startswith("endmodule"):
            module = None
            continue
        match = instance_line.match(line)
        if module and match and match.group(1) not in keywords:
            children[module][match.group(1).lstrip("\\")] += 1

for module, masters in children.items():
    for master in list(masters):
        if master not in children:
            leaves[module] += masters.pop(master)

if top not in children:
    sys.exit(f"hier_size: no module {top} in {netlist}")


def kind(module):
    return module.split("$")[0]


total = {}


def cells(module):
    if module not in total:
        total[module] = leaves[module] + sum(
            count * cells(child) for child, count in children[module].items())
    return total[module]


# the tree of module kinds under the top, with the cells of each subtree;
# copies of a kind that differ after elaboration are told apart as variants
instances = defaultdict(int)
kept = 0
rows = []


def walk(module, count, depth, hardened):
    global kept
    if not hardened:
        kept += count * leaves[module]
    kinds = defaultdict(dict)
    for child, number in children[module].items():
        kinds[kind(child)][child] = number
    order = sorted(kinds, key=lambda k: -sum(n * cells(c) for c, n in kinds[k].items()))
    for child_kind in order:
        variants = kinds[child_kind]
        number = sum(variants.values())
        all_cells = sum(n * cells(c) for c, n in variants.items())
        own = sum(n * leaves[c] for c, n in variants.items())
        instances[child_kind] += count * number
        rows.append((depth, child_kind, count * number, len(variants), all_cells // number,
                     own // number, count * all_cells))
        for child, n in variants.items():
            walk(child, count * n, depth + 1, hardened or child_kind in blocks)


walk(top, 1, 0, False)
print(f"{top}: {cells(top)} cells in the hierarchical netlist, {leaves[top]} of them in the top module")
print(f"{'module':<34} {'instances':>9} {'variants':>8} {'cells each':>10} {'own cells':>9} {'cells':>9}")
for depth, module, number, variants, each, own, total_cells in rows:
    print(f"{'  ' * depth + module:<34} {number:>9} {variants:>8} {each:>10} {own:>9} {total_cells:>9}")
if blocks:
    missing = blocks - set(instances)
    if missing:
        sys.exit(f"hier_size: no module {' '.join(sorted(missing))} under {top}")
    # a block is one layout, so every instance must be the same variant
    for block in sorted(blocks):
        variants = sorted({m for m in children if kind(m) == block and m in total})
        if len(variants) > 1:
            print(f"{block} has {len(variants)} variants in {top}, and one layout serves one of them")
    hard = sum(instances[b] for b in blocks)
    print(f"with {' '.join(sorted(blocks))} as blocks: {hard} block instances, "
          f"{kept} cells left in {top}")
