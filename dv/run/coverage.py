#!/usr/bin/env python3
"""Merge the coverage of every test run and report line and branch coverage of the RTL, counting
each source point once over every instance of its module, and the RTL's cover properties."""

import argparse
import collections
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "run" / "coverage_exclusions.txt"
FILELIST = ROOT / "rtl" / "shn_hnf.f"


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


def function_lines(pattern, name):
    """First and last line of function name in the one RTL file that pattern names, or None."""
    files = [path for path in ROOT.glob(pattern) if path.is_file()]
    if len(files) != 1:
        return None
    lines = files[0].read_text().splitlines()
    start = re.compile(rf"\bfunction\b.*\b{re.escape(name)}\s*\(")
    for first, text in enumerate(lines, 1):
        if start.search(text):
            for last in range(first, len(lines) + 1):
                if re.search(r"\bendfunction\b", lines[last - 1]):
                    return first, last
    return None


def read_exclusions(path):
    """Lines of 'file<TAB>span<TAB>reason', the span being first-last, 'function NAME' or *.

    Every entry needs its reason. A function is found by name, so that its entry survives edits
    above it in the file."""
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
        elif span.startswith("function "):
            lines = function_lines(pattern, span.split()[1])
            if lines is None:
                problems.append(f"{path.name}:{number}: no {span} in exactly one file {pattern}")
                continue
        else:
            first, _, last = span.partition("-")
            lines = (int(first), int(last or first))
        exclusions.append(Exclusion(number, pattern, lines, reason))
    return exclusions, problems


def span_lines(span, line):
    """Source lines of a point's span ("100", "101-102" or "678-681,684"), or its own line."""
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(data, exclusions):
    """Line and branch coverage of RTL sources from the runs' coverage data.

    A point is one source point (file, line and point number), merged over every instance of its
    module and every run, and hit when any of them hit it. A line counts once, hit when a point
    whose span holds it was hit. A branch is a point of the branch kind (an if, else or case arm)."""
    hits = {}
    spans = {}
    for path in data:
        for text in path.read_text(errors="replace").splitlines():
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") not in ("line", "branch"):
                continue
            source = Path(fields["f"]).resolve()
            if not source.is_relative_to(ROOT / "rtl"):
                continue
            point = (str(source.relative_to(ROOT)), int(fields["l"]), fields["n"], fields["t"])
            hits[point] = hits.get(point, 0) + int(count)
            spans[point] = span_lines(fields.get("S", ""), int(fields["l"]))
    points = collections.defaultdict(lambda: {"lines": collections.defaultdict(list),
                                              "branches": collections.defaultdict(list)})
    line_hits = collections.defaultdict(bool)
    for point, count in hits.items():
        file, line, _, kind = point
        for covered in spans[point]:
            line_hits[(file, covered)] |= count > 0
        if kind == "branch" and not any(exclusion.covers(file, line) for exclusion in exclusions):
            points[file]["branches"][line].append(count > 0)
    for (file, line), hit in line_hits.items():
        if not any(exclusion.covers(file, line) for exclusion in exclusions):
            points[file]["lines"][line].append(hit)
    for exclusion in exclusions:
        exclusion.used = sum(1 for (file, line) in line_hits if exclusion.covers(file, line))
    return points


def read_cover_points(data):
    """Hit counts of the RTL's cover properties by (file, line, name), summed over instances and runs."""
    covers = collections.Counter()
    for path in data:
        for text in path.read_text(errors="replace").splitlines():
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            source = Path(fields["f"]).resolve()
            if not source.is_relative_to(ROOT / "rtl"):
                continue
            name = fields.get("o") or fields.get("h", "?").rsplit(".", 1)[-1]
            covers[(str(source.relative_to(ROOT)), int(fields["l"]), name)] += int(count)
    return covers


def write_report(points, out):
    """Per file: line and branch points hit, and the lines that still have a point missed."""
    rows = []
    with out.open("w") as report:
        for path in sorted(points):
            counts = {}
            for kind in ("lines", "branches"):
                flags = [hit for hits in points[path][kind].values() for hit in hits]
                missed = sorted(line for line, hits in points[path][kind].items() if not all(hits))
                counts[kind] = (len(flags), flags.count(True), missed)
            lines, lines_hit, missed_lines = counts["lines"]
            branches, branches_hit, missed_branches = counts["branches"]
            rows.append((lines - lines_hit + branches - branches_hit, path, lines, lines_hit, branches, branches_hit))
            report.write(f"{path}: lines {lines_hit}/{lines}, branch points {branches_hit}/{branches}\n")
            report.write(f"  lines missed: {' '.join(map(str, missed_lines)) or '-'}\n")
            report.write(f"  lines with a branch point missed: {' '.join(map(str, missed_branches)) or '-'}\n")
    return sorted(rows, reverse=True)


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="coverage run folder")
    parser.add_argument("--target", type=float, required=True, help="percent required of each")
    parser.add_argument("tests", type=Path, nargs="*", help="test modules that were run")
    args = parser.parse_args()
    failed = False

    runs = [args.out / test.with_suffix("").resolve().relative_to(ROOT) for test in args.tests]
    data = []
    for run in runs:
        dat = run / "coverage.dat"
        build = run.parent / "build.rc"
        if not dat.is_file():
            print(f"error: {run} left no coverage.dat, so its test is missing from the figures")
            failed = True
        elif build.is_file() and dat.stat().st_mtime < build.stat().st_mtime:
            print(f"error: {dat} is older than its suite's build, so its test is missing from the figures")
            failed = True
        else:
            data.append(dat)
    if not data:
        print(f"error: no run below {args.out} left coverage data, so nothing was measured")
        return 1
    info = args.out / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data], check=True)

    exclusions, problems = read_exclusions(EXCLUSIONS)
    for problem in problems:
        print(f"error: {problem}")
        failed = True
    points = read_points(data, exclusions)
    covers = read_cover_points(data)
    for exclusion in exclusions:
        exclusion.used += sum(1 for (file, line, _) in covers if exclusion.covers(file, line))
    for exclusion in exclusions:
        if not exclusion.used:
            print(f"error: {EXCLUSIONS.name}:{exclusion.number} excludes no point of {exclusion.pattern}")
            failed = True

    # A design file that no run simulated has no points at all. A package of types and constants
    # alone has nothing to run, so it has no points either way, and neither has a file of instances
    # and continuous assignments, because line coverage counts only procedural code.
    design = [word for word in FILELIST.read_text().split() if word.endswith(".sv")]
    for path in design:
        runs_code = re.search(r"\b(function|task|always\w*|initial)\b",
                              (ROOT / path).read_text()) is not None
        if runs_code and path not in points and not any(exclusion.covers(path, 0) and exclusion.lines is None
                                                        for exclusion in exclusions):
            print(f"error: {path} has no coverage point in any run, so it is missing from the figures")
            failed = True

    report = args.out / "uncovered.txt"
    rows = write_report(points, report)
    print("most missed points (lines and branches), by file:")
    for missed, path, lines, lines_hit, branches, branches_hit in rows[:12]:
        print(f"  {missed:6d}  {path}: lines {lines_hit}/{lines}, branch points {branches_hit}/{branches}")

    totals = {"line": [0, 0], "branch": [0, 0]}
    for _, _, lines, lines_hit, branches, branches_hit in rows:
        totals["line"][0] += lines
        totals["line"][1] += lines_hit
        totals["branch"][0] += branches
        totals["branch"][1] += branches_hit
    incomplete = failed
    for name, (found, hit) in totals.items():
        if found == 0:
            print(f"{name} coverage: no {name} points in rtl/")
            failed = True
            continue
        percent = 100.0 * hit / found
        verdict = "met" if percent >= args.target else "MISSED"
        if incomplete:
            verdict = "not judged, because runs or design files are missing from the figures"
        print(f"{name} coverage: {percent:.1f}% ({hit} of {found}), target {args.target:g}% {verdict}")
        failed |= percent < args.target
    # Cover properties: every one must be hit at least once, unless excluded with its reason
    judged = {point: count for point, count in covers.items()
              if not any(exclusion.covers(point[0], point[1]) for exclusion in exclusions)}
    missed = sorted(point for point, count in judged.items() if count == 0)
    if not covers:
        print("cover points: none found in rtl/, so none were judged")
        failed = True
    else:
        hit = len(judged) - len(missed)
        print(f"cover points: {hit} of {len(judged)} hit, {len(covers) - len(judged)} excluded")
        for file, line, name in missed:
            print(f"  never hit: {name} ({file}:{line})")
        failed |= bool(missed)

    excluded = sum(exclusion.used for exclusion in exclusions)
    print(f"{len(exclusions)} exclusions ({EXCLUSIONS.name}) took {excluded} lines and cover points out")
    print(f"merged data: {info}, missed lines by file: {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
