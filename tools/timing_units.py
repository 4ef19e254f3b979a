#!/usr/bin/env python3
"""Failing endpoints of gatesyn's end-format timing report, grouped by unit."""

import argparse
import collections
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
SUMMARY = re.compile(r"^(wns|tns|worst slack) (-?[\d.]+)$")
# gatesyn's progress note on a long run (BASE-010) can land inside the endpoint list
PROGRESS = re.compile(r"^Note: \[BASE-010\] ")
# What report_checks prints in place of the list when no endpoint fails
NO_PATH = "no path is found"


def unit(pin):
    """The instance below the top that holds a pin; tracker entries of the POC queue as one."""
    parts = re.split(r"[./]", pin)
    if parts[0] == "u_poc" and len(parts) > 2 and parts[1].startswith("g_trk["):
        return "u_poc.g_trk[*].u_entry"
    if len(parts) < 2 or not parts[0].startswith(("u_", "g_")):
        return "(top level)"
    return re.sub(r"\[\d+\]", "[*]", parts[0])


def table(title, rows):
    lines = [f"{title:58} {'endpoints':>9} {'worst ps':>10} {'TNS ps':>14}"]
    for key, (count, worst, total) in sorted(rows.items(), key=lambda item: item[1][2]):
        lines.append(f"{key:58} {count:9d} {worst:10.1f} {total:14.1f}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="output of timing_units.tcl")
    parser.add_argument("--pairs", type=int, default=30, help="start and end unit pairs to list")
    args = parser.parse_args()

    inside = False
    seen_end = False
    seen_no_path = False
    summary = {}
    by_end = collections.defaultdict(lambda: [0, 0.0, 0.0])
    by_pair = collections.defaultdict(lambda: [0, 0.0, 0.0])
    for number, line in enumerate(open(args.log), 1):
        line = line.rstrip("\n")
        if line == "BEGIN failing endpoints":
            inside = True
            continue
        if line == "END failing endpoints":
            inside, seen_end = False, True
            continue
        match = SUMMARY.match(line)
        if match and not inside:
            summary[match.group(1)] = float(match.group(2))
            continue
        if not inside or PROGRESS.match(line):
            continue
        if line == NO_PATH:
            seen_no_path = True
            continue
        match = ENDPOINT.match(line)
        if not match:
            sys.exit(f"{args.log}:{number}: not an endpoint line: {line}")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        if slack > 0:
            sys.exit(f"{args.log}:{number}: positive slack in the failing list")
        for rows, key in ((by_end, unit(end)), (by_pair, f"{unit(start)} -> {unit(end)}")):
            row = rows[key]
            row[0] += 1
            row[1] = min(row[1], slack)
            row[2] += slack
    if not seen_end or set(summary) != {"wns", "tns", "worst slack"}:
        sys.exit(f"{args.log}: the report is incomplete (markers, wns, tns or worst slack missing)")

    count = sum(row[0] for row in by_end.values())
    if seen_no_path and count:
        sys.exit(f"{args.log}: the report says no path fails and also lists failing endpoints")
    if not seen_no_path and not count:
        sys.exit(f"{args.log}: the failing-endpoint list is empty without saying so")
    print(f"worst setup slack {summary['worst slack']:+.1f} ps, total negative slack {summary['tns']:.1f} ps, "
          f"{count} failing endpoints")
    print()
    print("\n".join(table("endpoint unit", by_end)))
    print()
    pairs = dict(sorted(by_pair.items(), key=lambda item: item[1][2])[:args.pairs])
    print("\n".join(table("start unit -> endpoint unit (worst path to each endpoint)", pairs)))


if __name__ == "__main__":
    main()
