#!/usr/bin/env python3
"""Input-to-output paths of every unit, against the room that the port budgets leave them."""

import argparse
import collections
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
THROUGH = re.compile(r"^(worst|low) (\S+) (\S+) (\S+) (-?[\d.e+]+) (-?[\d.e+]+) (-?[\d.e+]+)$")
DONE = re.compile(r"^done (\S+) (\d+)$")
BUS = re.compile(r"^(.*?)(\[\d+\])?$")


def read_budgets(path):
    """Port times by module, as written by unit_budgets.py; None where no timed path reaches."""
    budgets = collections.defaultdict(dict)
    for line in Path(path).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        module, port, direction, time = line.split()
        budgets[module][port] = (direction, None if time == "-" else float(time))
    return budgets


def units_of(netlist):
    listing = subprocess.run([sys.executable, str(ROOT / "syn" / "units.py"), netlist, "--list"],
                             check=True, capture_output=True, text=True).stdout
    return [line.split()[:2] for line in listing.splitlines() if line.strip()]


def write_delays(module, ports, period, path):
    """Budgets as SDC: an input's delay is its time, an output's is the period less its time."""
    inputs = []
    lines = [f"create_clock -name clk -period {period} [get_ports -quiet clk_i]"]
    for port, (direction, time) in sorted(ports.items()):
        if time is None or port in ("clk_i", "rst_ni"):
            continue
        name = "{" + port + "}"
        if direction == "input":
            lines.append(f"set_input_delay {time} -clock clk [get_ports {name}]")
            inputs.append(name)
        else:
            lines.append(f"set_output_delay {period - time} -clock clk [get_ports {name}]")
    lines.append("set timed_inputs [list " + " ".join(inputs) + "]")
    path.write_text("\n".join(lines) + "\n")


def bus(port):
    return BUS.match(port).group(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("budgets")
    parser.add_argument("out_dir")
    parser.add_argument("units", nargs="*", help="instance paths (default: every unit)")
    parser.add_argument("--period", type=float, default=2500.0)
    parser.add_argument("--margin", type=float, default=100.0,
                        help="room minus logic delay below which a path is flagged")
    args = parser.parse_args()

    out = Path(args.out_dir)
    out.mkdir(parents=True, exist_ok=True)
    budgets = read_budgets(args.budgets)
    units = units_of(args.netlist)
    if args.units:
        units = [unit for unit in units if unit[0] in args.units]
        missing = set(args.units) - {path for path, _ in units}
        if missing:
            sys.exit(f"error: no such unit: {' '.join(sorted(missing))}")

    jobs = []
    modules = {}
    for path, module in units:
        if module not in budgets:
            sys.exit(f"error: {module} ({path}) has no row in {args.budgets}")
        if module in modules:
            continue
        modules[module] = path
        delays = out / f"{module}.delays.tcl"
        write_delays(module, budgets[module], args.period, delays)
        jobs.append(f"{module} {delays}")
    (out / "jobs.txt").write_text("\n".join(jobs) + "\n")

    env = dict(os.environ, THROUGH_NETLIST=str(Path(args.netlist).resolve()),
               THROUGH_JOBS=str(out / "jobs.txt"), THROUGH_MARGIN=str(args.margin))
    log = out / "sta.log"
    with open(log, "w") as handle:
        result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit",
                                 str(ROOT / "tools" / "through_paths.tcl")],
                                env=env, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit(f"error: sta exited {result.returncode}, see {log}")

    # Bit pairs by module, each with its least margin
    paths = collections.defaultdict(dict)
    done = set()
    for line in log.read_text().splitlines():
        match = THROUGH.match(line.strip())
        if match:
            _, module, source, sink, start, end, slack = match.groups()
            logic, slack = float(end) - float(start), float(slack)
            known = paths[module].get((source, sink))
            if known is None or slack < known[0]:
                paths[module][(source, sink)] = (slack, logic)
            continue
        match = DONE.match(line.strip())
        if match:
            if int(match.group(2)) >= 200000:
                sys.exit(f"error: {match.group(1)} has more low paths than the search keeps")
            done.add(match.group(1))
    if set(modules) - done:
        sys.exit(f"error: no result for {' '.join(sorted(set(modules) - done))}, see {log}")

    # One row per pair of buses: its bit pair with the least margin, and how many bit pairs are
    # under the margin asked
    rows = []
    for module, path in modules.items():
        pairs = collections.defaultdict(list)
        for (source, sink), (slack, logic) in paths[module].items():
            pairs[(bus(source), bus(sink))].append((slack, logic, source, sink))
        if not pairs:
            rows.append((path, module, None))
        for items in pairs.values():
            slack, logic, source, sink = min(items)
            low = sum(item[0] < args.margin for item in items)
            rows.append((path, module, (slack, source, sink, low, logic, slack + logic)))
    rows.sort(key=lambda row: (row[0], row[2][0] if row[2] else float("inf")))

    report = out / "through_paths.txt"
    flagged = 0
    with open(report, "w") as handle:
        handle.write(f"# Input-to-output paths at the slow corner, period {args.period:.0f} ps, under "
                     f"{Path(args.budgets).name}\n")
        handle.write("# Every bus pair with a bit pair under the margin, and for every other output bit "
                     "its worst input path\n")
        handle.write("# unit module input output bit_pairs_under_margin logic_ps room_ps margin_ps flag\n")
        for path, module, worst in rows:
            if worst is None:
                handle.write(f"{path} {module} - - 0 - - - none\n")
                continue
            margin, source, sink, low, logic, room = worst
            flag = "LOW" if margin < args.margin else "ok"
            flagged += flag == "LOW"
            handle.write(f"{path} {module} {source} {sink} {low} {logic:.1f} {room:.1f} "
                         f"{margin:.1f} {flag}\n")
    print(f"{len(rows)} rows in {report}, {flagged} with under {args.margin:.0f} ps of margin")


if __name__ == "__main__":
    main()
