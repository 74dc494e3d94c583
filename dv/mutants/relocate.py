#!/usr/bin/env python3
"""Moves the line numbers of mutant rows whose text has moved within its file.

A row keeps its fault and its test. Its line number is updated only when the
old text is found exactly once in the file; otherwise the row is printed as
gone and left as it is, to be removed by hand with its reason.
"""
import argparse
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--check", action="store_true", help="report only, change nothing")
    args = parser.parse_args()

    table = Path(args.table)
    lines = table.read_text().splitlines()
    header, rows = lines[0], lines[1:]
    status = 0
    out = [header]
    for row in rows:
        fields = row.split("\t")
        mutant, name, number, old = fields[0], fields[1], int(fields[2]), fields[4]
        text = Path(name).read_text().split("\n") if Path(name).exists() else []
        if 0 < number <= len(text) and text[number - 1].strip() == old:
            out.append(row)
            continue
        hits = [index + 1 for index, line in enumerate(text) if line.strip() == old]
        if len(hits) == 1:
            print(f"{mutant}: {name} line {number} moved to {hits[0]}")
            fields[2] = str(hits[0])
            status = 1 if args.check else status
        else:
            print(f"{mutant}: {name} line {number} gone ({len(hits)} matches)")
            status = 1
        out.append("\t".join(fields))
    if not args.check:
        table.write_text("\n".join(out) + "\n")
    return status


if __name__ == "__main__":
    raise SystemExit(main())
