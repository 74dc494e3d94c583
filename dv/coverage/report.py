#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
SUMMARY = re.compile(r"^\s+(\w+)\s+: [\d.]+% \(\s*(\d+)/\s*(\d+)\)$")


class ReportError(Exception):
    pass


def list_entries(list_file):
    for line in Path(list_file).read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            yield line, words


def expected_runs(args, skipped):
    # each run with the names under which the known-failure list can name it
    runs = []
    for list_file, folder in args.tests:
        variant = Path(list_file).stem
        for line, words in list_entries(list_file):
            if len(words) < 2:
                raise ReportError(f"{list_file}: no seed in '{line}'")
            if words[0] not in skipped:
                runs.append((Path(folder) / f"{words[0]}_{words[1]}.dat", {words[0], f"{variant}:{words[0]}"}))
    for list_file, folder in args.units:
        for _, words in list_entries(list_file):
            if words[0] not in skipped:
                runs.append((Path(folder) / f"{words[0]}_{args.seed}.dat", {words[0], f"infer:{words[0]}"}))
    return runs


# A known failure that stopped without writing its data is left out and named. Any other missing
# file fails the report.
def merge(runs, known, work):
    missing = [str(run) for run, names in runs if not run.is_file() and not names & known]
    if missing:
        raise ReportError("no coverage data for " + ", ".join(missing))
    for run, names in runs:
        if not run.is_file():
            print(f"coverage: no data from {run}, a known failure, left out")
    runs = [run for run, _ in runs if run.is_file()]
    merged = work / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(run) for run in runs], check=True,
                   stdout=subprocess.DEVNULL)
    summary = subprocess.run(["verilator_coverage", "--report", "summary", str(merged)], check=True,
                             capture_output=True, text=True).stdout
    return merged, summary


def read_points(merged):
    points = []
    lines = merged.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{merged}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{merged}:{number}: cannot parse '{line[:80]}'")
        fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
        for key in ("f", "l", "t", "h"):
            if key not in fields:
                raise ReportError(f"{merged}:{number}: no '{key}' field")
        points.append((fields, int(match.group(2))))
    return points


def tool_totals(summary):
    totals = {}
    for line in summary.splitlines():
        match = SUMMARY.match(line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in totals:
            raise ReportError(f"verilator_coverage summary has no {kind} figure")
    return totals


def read_exclusions(path):
    rules = []
    skipped = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            raise ReportError(f"{path}:{number}: expected 'files | pattern | reason' or 'test | name | reason'")
        if parts[0] == "test":
            skipped.add(parts[1])
        else:
            rules.append((parts[0], re.compile(parts[1]), parts[2], f"{path}:{number}"))
    return rules, skipped


def excluded_lines(source, rules, used):
    text = Path(source).read_text().splitlines()
    lines = set()
    for glob, pattern, _, where in rules:
        if not fnmatch.fnmatch(source, glob):
            continue
        for index, line in enumerate(text):
            if not pattern.search(line):
                continue
            used.add(where)
            first = index + 1
            last = first
            # a conditional directive excludes up to its own `else or `endif
            if re.match(r"\s*`if(n)?def\b", line):
                depth = 0
                for scan in range(index, len(text)):
                    if re.match(r"\s*`if(n)?def\b", text[scan]):
                        depth += 1
                    elif re.match(r"\s*`endif\b", text[scan]):
                        depth -= 1
                    elif depth == 1 and re.match(r"\s*`(else|elsif)\b", text[scan]):
                        depth = 0
                    if depth == 0:
                        last = scan + 1
                        break
                else:
                    raise ReportError(f"{source}:{first}: no `endif for excluded region")
            lines.update(range(first, last + 1))
    return lines


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"{fields['f']}:{fields['l']}: cannot parse line list '{fields.get('S')}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def rtl_coverage(points, rules):
    # a source line counts as hit when any point of any instance that contains it was hit
    lines = defaultdict(dict)
    branches = {}
    for fields, count in points:
        source = fields["f"]
        if not source.startswith("rtl/"):
            continue
        if fields["t"] == "line":
            for line in source_lines(fields):
                lines[source][line] = max(lines[source].get(line, 0), count)
        elif fields["t"] == "branch":
            key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    used = set()
    exclusions = {}
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})

    def tally(source, line, kind, count):
        if source not in exclusions:
            exclusions[source] = excluded_lines(source, rules, used)
        if line in exclusions[source]:
            files[source]["excluded"] += 1
            return
        files[source][kind][1] += 1
        if count > 0:
            files[source][kind][0] += 1

    for source in sorted(lines):
        for line, count in sorted(lines[source].items()):
            tally(source, line, "line", count)
    for (source, line, _, _), count in sorted(branches.items()):
        tally(source, line, "branch", count)
    unused = [where for _, _, _, where in rules if where not in used]
    if unused:
        raise ReportError("exclusions that match no RTL line: " + ", ".join(unused))
    return files


def cover_points(points):
    properties = defaultdict(dict)
    bins = defaultdict(dict)
    for fields, count in points:
        if fields["t"] == "user" and fields["h"].startswith("tb_mrb_"):
            top, _, name = fields["h"].partition(".")
            properties[name][top] = properties[name].get(top, 0) + count
        elif fields["t"] == "covergroup" and fields["f"].startswith("dv/tb/"):
            point, _, name = fields["h"].rpartition(".")
            bins[point][name] = bins[point].get(name, 0) + count
    return properties, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_known(path):
    return {line.strip() for line in Path(path).read_text().splitlines() if line.strip() and not line.startswith("#")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs=2, action="append", default=[], metavar=("LIST", "DIR"))
    parser.add_argument("--units", nargs=2, action="append", default=[], metavar=("LIST", "DIR"))
    parser.add_argument("--seed", default="1")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    try:
        rules, skipped = read_exclusions(args.exclusions)
        known = read_known(args.known)
        merged, summary = merge(expected_runs(args, skipped), known, work)
        points = read_points(merged)
        totals = tool_totals(summary)
        for kind in ("line", "branch", "user"):
            found = [count > 0 for fields, count in points if fields["t"] == kind]
            if (sum(found), len(found)) != totals.get(kind, (0, 0)):
                raise ReportError(f"{kind} points read as {sum(found)}/{len(found)}, "
                                  f"verilator_coverage counts {totals[kind][0]}/{totals[kind][1]}")
        files = rtl_coverage(points, rules)
        covers = cover_points(points)
    except (ReportError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}")
        return 1

    # per file
    print(f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(files):
        row = files[source]
        cells = []
        for kind in ("line", "branch"):
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:>5}/{count:<5} {percent(hit, count):5.1f}%")
        print(f"{source:34} {cells[0]:>15} {cells[1]:>15} {row['excluded']:>9}")
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    print(f"{'total':34} {total['line'][0]:>5}/{total['line'][1]:<5} {line_figure:5.1f}% "
          f"{total['branch'][0]:>5}/{total['branch'][1]:<5} {branch_figure:5.1f}%")

    # cover points
    properties, bins = covers
    tops = sorted({top for counts in properties.values() for top in counts})
    print()
    print(f"{'cover property':40} " + " ".join(f"{top:>14}" for top in tops))
    missed = []
    for name in sorted(properties):
        counts = properties[name]
        cells = [f"{counts[top]:>14}" if top in counts else f"{'-':>14}" for top in tops]
        print(f"{name:40} " + " ".join(cells))
        if sum(counts.values()) == 0:
            missed.append(name)
    print()
    print(f"{'coverpoint':40} {'bins hit':>14}  missed")
    for point in sorted(bins):
        empty = sorted(name for name, count in bins[point].items() if count == 0)
        hit = len(bins[point]) - len(empty)
        print(f"{point:40} {hit:>6} of {len(bins[point]):<5}  {' '.join(empty)}")
        missed += [f"{point}.{name}" for name in empty]
    total_points = len(properties) + sum(len(names) for names in bins.values())
    print(f"cover points hit: {total_points - len(missed)} of {total_points}")

    checks = [
        ("coverage_lines", line_figure >= TARGET, f"{line_figure:.1f}% of RTL lines against {TARGET:.0f}%"),
        ("coverage_branches", branch_figure >= TARGET,
         f"{branch_figure:.1f}% of RTL branches against {TARGET:.0f}%"),
        ("coverage_points", not missed and bool(properties) and bool(bins),
         f"{len(missed)} cover points missed" + (": " + ", ".join(missed) if missed else "")
         if properties and bins else "no cover points in the data"),
    ]
    failed = 0
    print()
    for name, passed, figure in checks:
        if passed:
            print(f"PASS {name}: {figure}")
        elif name in known:
            print(f"KNOWN FAIL {name}: {figure}")
        else:
            print(f"FAIL {name}: {figure}")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
