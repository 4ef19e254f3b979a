#!/usr/bin/env python3
"""Routed nets, DRC count, port clock latency and worst slack by corner of each unit's layout."""
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "shn_hnf"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
LATENCY = re.compile(
    r"^Port clock latency (-?\d+(?:\.\d+)?) ps \((?:no register clock pins, ideal clock|.* at (\S+))\)$",
    re.MULTILINE)
PORT_DELAY = re.compile(r"^set_(?:input|output)_delay .*$", re.MULTILINE)


class Unreadable(Exception):
    pass


def metric(path, key):
    try:
        value = json.loads(path.read_text())[key]
    except (OSError, ValueError) as error:
        raise Unreadable(f"{path}: {error}")
    except KeyError:
        raise Unreadable(f"{path}: no {key}")
    if not isinstance(value, int):
        raise Unreadable(f"{path}: {key} is {value!r}")
    return value


def figures(path):
    """Nets, routed nets and the worst slack of each corner and check."""
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        raise Unreadable(str(error))
    nets = routed = None
    slacks = {}
    section = None
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words or set(line.strip()) == {"-"} or words == ["Group", "Slack"]:
            continue
        if len(words) == 4 and words[0] == "nets" and words[2] == "routed":
            nets, routed = int(words[1]), int(words[3])
        elif len(words) == 3 and words[0] == "corner" and words[2] in CHECKS:
            section = (words[1], words[2])
            slacks[section] = None
        elif section and len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            value = float(words[1])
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


def port_latency(log, sdc):
    """The port clock latency that the clock tree step measured. Every port delay of the final
    constraints must count from the clock at the register that it names, or, where the unit has
    no registers, from the ideal clock."""
    try:
        values = LATENCY.findall(log.read_text())
        delays = PORT_DELAY.findall(sdc.read_text())
    except OSError as error:
        raise Unreadable(str(error))
    if len(values) != 1:
        raise Unreadable(f"{log}: {len(values)} port clock latency lines")
    latency, reference = values[0]
    if not delays:
        raise Unreadable(f"{sdc}: no port delays")
    expected = f"-reference_pin [get_pins {{{reference}}}]" if reference else None
    for line in delays:
        if expected and expected not in line:
            raise Unreadable(f"{sdc}: a port delay without the reference {reference}: {line!r}")
        if not expected and "-reference_pin" in line:
            raise Unreadable(f"{sdc}: a port delay with a reference pin: {line!r}")
    return float(latency)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the layout runs")
    parser.add_argument("variants", nargs="+", help="FLOW_VARIANT of each unit")
    args = parser.parse_args()

    header = f"{'unit':28} {'cells':>8} {'nets':>8} {'routed':>8} {'DRC':>5} {'latency':>8}"
    header += "".join(f" {corner + ' ' + check:>10}" for corner in CORNERS for check in CHECKS)
    print(header + "  result")
    status = 0
    for variant in args.variants:
        logs = args.work / "logs" / PLATFORM / DESIGN / variant
        reports = args.work / "reports" / PLATFORM / DESIGN / variant
        results = args.work / "results" / PLATFORM / DESIGN / variant
        try:
            cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
            drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
            nets, routed, slacks = figures(reports / "unit_figures.rpt")
            latency = port_latency(logs / "4_1_cts.log", results / "6_final.sdc")
        except Unreadable as error:
            print(f"{variant:28} not read: {error}")
            status = 2
            continue
        met = routed == nets and drc == 0 and min(slacks.values()) >= 0
        row = f"{variant:28} {cells:8} {nets:8} {routed:8} {drc:5} {latency:8.1f}"
        row += "".join(f" {slacks[corner, check]:10.1f}" for corner in CORNERS for check in CHECKS)
        print(row + ("  met" if met else "  not met"))
        if not met:
            status = max(status, 1)
    return status


if __name__ == "__main__":
    sys.exit(main())
