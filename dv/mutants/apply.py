#!/usr/bin/env python3
"""Writes a copy of one RTL file with a mutant row's old line replaced by its new line.

Usage: apply.py SOURCE TARGET LINE OLD NEW. Exits 1 when the line no longer
holds the old text.
"""
import sys

source, target, number, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(target, "w").write("\n".join(lines))
