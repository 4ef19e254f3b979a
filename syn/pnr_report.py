#!/usr/bin/env python3
"""Figures of a finished layout of the block, from the stock flow's logs and reports."""
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "shn_hnf"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STAGES = ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
          "2_3_floorplan_tapcell", "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
          "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
          "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*"
                     r"Peak memory: (\d+)KB\.$", re.MULTILINE)
LISTED = 1000
NUMBER = re.compile(r"-?\d+(?:\.\d+)?")


class Unreadable(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise Unreadable(str(error))


def stage_time(path):
    """Wall seconds and peak MB of one stage, from the time line that the flow writes."""
    found = ELAPSED.findall(read(path))
    if len(found) != 1:
        raise Unreadable(f"{path}: {len(found)} time lines, where one is expected")
    hours, minutes, seconds, peak = found[0]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak) / 1000


def metric(path, key):
    try:
        value = json.loads(read(path))[key]
    except ValueError as error:
        raise Unreadable(f"{path}: {error}")
    except KeyError:
        raise Unreadable(f"{path}: no {key}")
    if not isinstance(value, int):
        raise Unreadable(f"{path}: {key} is {value!r}")
    return value


def figures(path):
    """Nets, routed nets and the worst slack of each corner and check."""
    nets = routed = None
    slacks = {}
    section = None
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if not words or set(line.strip()) == {"-"} or words == ["Group", "Slack"]:
            continue
        if len(words) == 4 and words[0] == "nets" and words[2] == "routed":
            nets, routed = int(words[1]), int(words[3])
        elif len(words) == 3 and words[0] == "corner" and words[2] in CHECKS:
            section = (words[1], words[2])
            slacks[section] = None
        elif section and len(words) >= 2 and NUMBER.fullmatch(words[-1]):
            # A path group's name may have spaces ("gated clock")
            value = float(words[-1])
            slacks[section] = value if slacks[section] is None else min(slacks[section], value)
        else:
            raise Unreadable(f"{path}:{number}: cannot read {line.strip()!r}")
    if nets is None:
        raise Unreadable(f"{path}: no net count")
    for corner in CORNERS:
        for check in CHECKS:
            if slacks.get((corner, check)) is None:
                raise Unreadable(f"{path}: no {check} slack at {corner}")
    return nets, routed, slacks


def failing(path):
    """{(start, end): slack in ps} of the worst failing path to each endpoint."""
    try:
        checks = json.loads(read(path))["checks"]
        return {(check["startpoint"], check["endpoint"]): float(check["slack"]) * 1e12 for check in checks}
    except (ValueError, KeyError, TypeError) as error:
        raise Unreadable(f"{path}: {error!r}")


def unit(pin):
    """The instance below the top that holds a pin, or top for a port or a cell of the top."""
    instance = pin.rpartition("/")[0]
    return instance.split("/")[0] if "/" in instance else "top"


def path_table(paths, limit=None):
    """One line a path, worst first, with its slack at each corner where it fails there."""
    rows = sorted(paths.items(), key=lambda item: min(item[1].values()))
    lines = [f"{'WC ps':>9} {'BC ps':>9}  {'units':24} start -> end"]
    for (start, end), slacks in rows[:limit]:
        units = unit(start) if unit(start) == unit(end) else f"{unit(start)} -> {unit(end)}"
        cells = [f"{slacks[corner]:9.1f}" if corner in slacks else f"{'-':>9}" for corner in CORNERS]
        lines.append(f"{cells[0]} {cells[1]}  {units:24} {start} -> {end}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the layout run")
    parser.add_argument("--paths", type=Path, help="write every failing path here")
    parser.add_argument("--show", type=int, default=20, help="failing paths of each check to print")
    args = parser.parse_args()
    logs = args.work / "logs" / PLATFORM / DESIGN / "base"
    reports = args.work / "reports" / PLATFORM / DESIGN / "base"

    try:
        times = {stage: stage_time(logs / f"{stage}.log") for stage in STAGES}
        drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
        nets, routed, slacks = figures(reports / "final_figures.rpt")
        paths = {check: {} for check in CHECKS}
        for check in CHECKS:
            for corner in CORNERS:
                for key, slack in failing(reports / f"failing_{corner}_{check}.json").items():
                    paths[check].setdefault(key, {})[corner] = slack
    except Unreadable as error:
        print(f"layout report FAILED, not read: {error}")
        return 2

    # A path listed at one corner only has positive slack at the other or is past the list's end
    for check in CHECKS:
        for corner in CORNERS:
            count = sum(corner in slacks_of for slacks_of in paths[check].values())
            if count == 0 and slacks[corner, check] < 0:
                print(f"layout report FAILED: {check} misses at {corner} but no failing path is listed")
                return 2

    print(f"{'stage':24} {'seconds':>9} {'peak MB':>9}")
    for stage, (seconds, peak) in times.items():
        print(f"{stage:24} {seconds:9.1f} {peak:9.0f}")
    total = sum(seconds for seconds, _ in times.values())
    print(f"{'all stages':24} {total:9.1f} {max(peak for _, peak in times.values()):9.0f}")
    print()
    print(f"cells {cells}, signal nets {nets}, routed {routed}, router DRC violations {drc}")
    for corner in CORNERS:
        print(f"{corner}: worst setup slack {slacks[corner, 'setup']:.1f} ps, worst hold slack {slacks[corner, 'hold']:.1f} ps")
    for check in CHECKS:
        # The hook lists at most LISTED paths a path group at each corner
        listed = max(sum(corner in slacks_of for slacks_of in paths[check].values()) for corner in CORNERS)
        count = f"{len(paths[check])}" + (" or more" if listed >= LISTED else "")
        print(f"\n{count} endpoints fail {check}" + (", the worst:" if paths[check] else ""))
        if paths[check]:
            print("\n".join(path_table(paths[check], args.show)))
    if args.paths:
        with open(args.paths, "w") as handle:
            for check in CHECKS:
                handle.write(f"{check}\n" + "\n".join(path_table(paths[check])) + "\n\n")

    met = routed == nets and drc == 0 and min(slacks.values()) >= 0
    print("\nlayout " + ("met" if met else "NOT met"))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
