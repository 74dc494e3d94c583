#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from control lines
and half from data lines, and each gets one operator from a fixed list. New
rows are appended to the table; rows already drawn are never redrawn.
"""
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|else)\b|valid|ready|state|count|_q\s*<=|free|busy|pending")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic|module|endmodule|end|begin|for\b)")
# reset branches only clear state, so faults there say little about the tests
RESET = re.compile(r"if \(!rst_n\)|<=\s*'0;|<=\s*1'b0;\s*$")


def candidates(path):
    lines = path.read_text().splitlines()
    in_asserts = False
    for number, text in enumerate(lines, 1):
        if "`ifndef SYNTHESIS" in text:
            in_asserts = True
        if in_asserts:
            if "`endif" in text:
                in_asserts = False
            continue
        if SKIP.match(text) or RESET.search(text) or not text.strip():
            continue
        code = text.split("//")[0]
        applicable = [op for op in OPERATORS if re.search(op[0], code)]
        if applicable:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            yield number, text, applicable, kind


def shuf(items, count, source):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--source", default="build/mutants/random_source")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = dict(line.split("\t") for line in Path(args.tests).read_text().splitlines()
                 if line and not line.startswith("#"))
    table = Path(args.table)
    drawn = set()
    rows = 0
    last_id = 0
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            fields = line.split("\t")
            drawn.add((fields[1], fields[2]))
            last_id = max(last_id, int(fields[0][1:]))
            rows += 1

    pools = {"control": [], "data": []}
    details = {}
    for name in args.files:
        path = Path(name)
        for number, text, applicable, kind in candidates(path):
            key = f"{name}:{number}"
            if (name, str(number)) in drawn:
                continue
            pools[kind].append(key)
            details[key] = (text, applicable, kind)

    picked = shuf(pools["control"], args.count // 2, args.source)
    picked += shuf(pools["data"], args.count - len(picked), args.source)
    chooser = random.Random(len(drawn))

    with table.open("a") as out:
        if rows == 0 and table.stat().st_size == 0:
            out.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for key in picked:
            name, number = key.rsplit(":", 1)
            text, applicable, kind = details[key]
            old, new = chooser.choice(applicable)
            unit = Path(name).stem
            test = next((tests[prefix] for prefix in sorted(tests, key=len, reverse=True)
                         if unit.startswith(prefix)), "")
            if not test:
                sys.exit(f"no test named for {unit} in {args.tests}")
            rows += 1
            last_id += 1
            mutated = re.sub(old, new, text, count=1)
            out.write(f"m{last_id:02d}\t{name}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t{test}\n")


if __name__ == "__main__":
    main()
