#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
ARMS = ("if", "elsif", "else", "cond_then", "cond_else", "case")
EXCLUSION = re.compile(r'^(\S+):(\d+)(?:-(\d+))?\s+(line|' + "|".join(ARMS) + r')\s+"([^"]+)"\s+(\S.*)$')


class CoverageError(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of the <test>.dat files")
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--unit", nargs="+", action="append", required=True, metavar=("NAME", "FILE"))
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--merged", required=True, help="merged data, written with an lcov file beside it")
    return parser.parse_args()


# MERGE
def merge(data, tests, merged):
    missing = [name for name in tests if not (Path(data) / f"{name}.dat").is_file()]
    if missing:
        raise CoverageError("no coverage data for " + " ".join(missing))
    merged.parent.mkdir(parents=True, exist_ok=True)
    inputs = [str(Path(data) / f"{name}.dat") for name in tests]
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(merged.with_suffix(".info")), str(merged)], check=True)
    return merged


# POINTS
def read_points(merged):
    """Line and branch points of every source file, summed over instances and tests."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    record = re.compile(r"^C '(.*)' (\d+)$")
    text = merged.read_text(errors="strict").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{merged}: not a coverage data file")
    for number, row in enumerate(text[1:], 2):
        match = record.match(row)
        if not match:
            raise CoverageError(f"{merged}:{number}: cannot read: {row[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        kind, comment = fields.get("t"), fields.get("o")
        if kind not in ("line", "branch"):
            continue
        file, line, column = fields["f"], int(fields["l"]), fields["n"]
        if kind == "line":
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                for covered in range(int(first), int(last or first) + 1):
                    lines[(file, covered)] += count
        if kind == "branch" or comment in ("case", "elsif"):
            branches[(file, line, column, comment)] += count
    return lines, branches


# EXCLUSIONS
def apply_exclusions(path, lines, branches):
    excluded = {"line": 0, "branch": 0}
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        row = row.strip()
        if not row or row.startswith("#"):
            continue
        match = EXCLUSION.match(row)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot read: {row}")
        file, first, last, arm, fragment, _ = match.groups()
        first, last = int(first), int(last or first)
        source = Path(file).read_text().splitlines()
        if last > len(source) or fragment not in source[first - 1]:
            raise CoverageError(f'{path}:{number}: "{fragment}" is not on line {first} of {file}')
        if arm == "line":
            points = [key for key in lines if key[0] == file and first <= key[1] <= last]
            table = lines
        else:
            points = [key for key in branches if key[0] == file and first <= key[1] <= last and key[3] == arm]
            table = branches
        if not points:
            raise CoverageError(f"{path}:{number}: no {arm} point at {file}:{first}")
        hit = [key for key in points if table[key]]
        if hit:
            raise CoverageError(f"{path}:{number}: excluded point at {file}:{hit[0][1]} was hit, so it is reachable")
        for key in points:
            del table[key]
        excluded["line" if arm == "line" else "branch"] += len(points)
    return excluded


# REPORT
def figure(table, files):
    keys = [key for key in table if key[0] in files]
    return sum(1 for key in keys if table[key]), len(keys)


def percent(hit, total):
    return 100.0 * hit / total


def report(units, lines, branches, excluded):
    grouped = {file for _, files in units for file in files}
    strays = sorted({key[0] for key in list(lines) + list(branches)
                     if key[0].startswith("rtl/") and not key[0].startswith("rtl/sva/") and key[0] not in grouped})
    if strays:
        raise CoverageError("RTL files in no unit: " + " ".join(strays))
    print(f"{'unit':14} {'lines':>17} {'branches':>17}")
    misses = []
    for name, files in units + [("design", grouped)]:
        line_hit, line_total = figure(lines, set(files))
        branch_hit, branch_total = figure(branches, set(files))
        if not line_total or not branch_total:
            raise CoverageError(f"unit {name} has no line or branch data")
        line_percent, branch_percent = percent(line_hit, line_total), percent(branch_hit, branch_total)
        note = ""
        if min(line_percent, branch_percent) < TARGET:
            misses.append(name)
            note = f"  below {TARGET:.0f}%"
        print(f"{name:14} {line_hit:5}/{line_total:5} {line_percent:5.1f}% "
              f"{branch_hit:5}/{branch_total:5} {branch_percent:5.1f}%{note}")
    print(f"exclusions applied: {excluded['line']} lines, {excluded['branch']} branches")
    return misses


def main():
    args = parse_args()
    units = [(entry[0], entry[1:]) for entry in args.unit]
    try:
        merged = merge(args.data, args.tests, Path(args.merged))
        lines, branches = read_points(merged)
        excluded = apply_exclusions(args.exclusions, lines, branches)
        misses = report(units, lines, branches, excluded)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    if misses:
        print(f"below {TARGET:.0f}% of lines or branches: {' '.join(misses)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
