#!/usr/bin/env python3
"""Merge the coverage of every test run and report line and branch coverage of the RTL."""

import argparse
import collections
import fnmatch
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "run" / "coverage_exclusions.txt"


class Exclusion:
    def __init__(self, number, pattern, lines, reason):
        self.number = number
        self.pattern = pattern
        self.lines = lines
        self.reason = reason
        self.used = 0

    def covers(self, path, line):
        if not fnmatch.fnmatch(path, self.pattern):
            return False
        return self.lines is None or self.lines[0] <= line <= self.lines[1]


def read_exclusions(path):
    """Lines of 'file<TAB>first-last or *<TAB>reason'; every entry needs its reason."""
    exclusions = []
    problems = []
    if not path.is_file():
        return exclusions, problems
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            problems.append(f"{path.name}:{number}: needs a file, a line range and a written reason")
            continue
        pattern, span, reason = (field.strip() for field in fields)
        if span == "*":
            lines = None
        else:
            first, _, last = span.partition("-")
            lines = (int(first), int(last or first))
        exclusions.append(Exclusion(number, pattern, lines, reason))
    return exclusions, problems


def parse_info(info, exclusions):
    """Line and branch points of RTL sources from an lcov file, as lcov counts them."""
    points = collections.defaultdict(lambda: {"lines": {}, "branches": collections.defaultdict(list)})
    path = None
    for text in info.read_text().splitlines():
        key, _, value = text.partition(":")
        if key == "SF":
            source = Path(value).resolve()
            path = str(source.relative_to(ROOT)) if source.is_relative_to(ROOT / "rtl") else None
        elif path is None:
            continue
        elif key == "DA":
            line, hits = (int(field) for field in value.split(",")[:2])
            if not any(exclusion.covers(path, line) for exclusion in exclusions):
                points[path]["lines"][line] = max(points[path]["lines"].get(line, 0), hits)
        elif key == "BRDA":
            line, _, _, taken = value.split(",")
            line = int(line)
            if not any(exclusion.covers(path, line) for exclusion in exclusions):
                points[path]["branches"][line].append(taken not in ("-", "0"))
    for exclusion in exclusions:
        exclusion.used = sum(1 for path in points for line in points[path]["lines"] if exclusion.covers(path, line))
    return points


def write_report(points, out):
    """Per file: lines and branches hit, and the line numbers still missed."""
    rows = []
    with out.open("w") as report:
        for path in sorted(points):
            lines = points[path]["lines"]
            branches = [hit for hits in points[path]["branches"].values() for hit in hits]
            missed_lines = sorted(line for line, hits in lines.items() if hits == 0)
            missed_branches = sorted(line for line, hits in points[path]["branches"].items() if not all(hits))
            rows.append((len(missed_lines) + branches.count(False), path, len(lines), len(lines) - len(missed_lines),
                         len(branches), branches.count(True)))
            report.write(f"{path}: lines {len(lines) - len(missed_lines)}/{len(lines)}, "
                         f"branches {branches.count(True)}/{len(branches)}\n")
            report.write(f"  lines missed: {' '.join(map(str, missed_lines)) or '-'}\n")
            report.write(f"  lines with a branch missed: {' '.join(map(str, missed_branches)) or '-'}\n")
    return sorted(rows, reverse=True)


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="coverage run folder")
    parser.add_argument("--target", type=float, required=True, help="percent required of each")
    parser.add_argument("tests", type=Path, nargs="*", help="test modules that were run")
    args = parser.parse_args()
    failed = False

    runs = [args.out / test.with_suffix("").resolve().relative_to(ROOT) for test in args.tests]
    data = [run / "coverage.dat" for run in runs if (run / "coverage.dat").is_file()]
    for run in runs:
        if not (run / "coverage.dat").is_file():
            print(f"error: {run} left no coverage.dat, so its test is missing from the figures")
            failed = True
    if not data:
        print(f"error: no run below {args.out} left coverage data, so nothing was measured")
        return 1
    info = args.out / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data], check=True)

    exclusions, problems = read_exclusions(EXCLUSIONS)
    for problem in problems:
        print(f"error: {problem}")
        failed = True
    points = parse_info(info, exclusions)
    for exclusion in exclusions:
        if not exclusion.used:
            print(f"error: {EXCLUSIONS.name}:{exclusion.number} excludes no line of {exclusion.pattern}")
            failed = True

    report = args.out / "uncovered.txt"
    rows = write_report(points, report)
    print("most missed points (lines and branches), by file:")
    for missed, path, lines, lines_hit, branches, branches_hit in rows[:12]:
        print(f"  {missed:6d}  {path}: lines {lines_hit}/{lines}, branches {branches_hit}/{branches}")

    totals = {"line": [0, 0], "branch": [0, 0]}
    for _, _, lines, lines_hit, branches, branches_hit in rows:
        totals["line"][0] += lines
        totals["line"][1] += lines_hit
        totals["branch"][0] += branches
        totals["branch"][1] += branches_hit
    for name, (found, hit) in totals.items():
        if found == 0:
            print(f"{name} coverage: no {name} points in rtl/")
            failed = True
            continue
        percent = 100.0 * hit / found
        verdict = "met" if percent >= args.target else "MISSED"
        print(f"{name} coverage: {percent:.1f}% ({hit} of {found}), target {args.target:g}% {verdict}")
        failed |= percent < args.target
    excluded = sum(exclusion.used for exclusion in exclusions)
    print(f"{len(exclusions)} exclusions ({EXCLUSIONS.name}) took {excluded} lines out")
    print(f"merged data: {info}, missed lines by file: {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
