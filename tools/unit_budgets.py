#!/usr/bin/env python3
"""Port budgets of every unit from gatesyn's timing of the whole netlist with unit ports kept."""

import argparse
import collections
import gzip
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "syn"))
import units  # noqa: E402

TOP = "shn_hnf_top"
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
CONNECTION = re.compile(r"^\s*\.(\\\S+|\w+)\((.*)\),?\s*$")
BIT = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
SLACK = re.compile(r"^slack (\S+) (-?[\d.e+]+)$")
SUMMARY = re.compile(r"^(wns|tns) (-?[\d.]+)$")
BUS_BIT = re.compile(r"\[\d+\]$")


def output_pins(libraries):
    """Output pins of every library cell, from the Liberty files."""
    outputs = collections.defaultdict(set)
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        cell = pin = None
        with opener(library, "rt") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w$\[\]]+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = {}        # name: (direction, bits)
        self.instances = []    # (cell, instance, [(pin, [net bits])])
        self.cells = {}        # instance: cell


def name_bits(name, ranges):
    if name in ranges:
        high, low = ranges[name]
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]
    return [name]


def bits_of(expression, ranges):
    """Net bits of a connection: a name, a bit, a part or a concatenation of those."""
    expression = expression.strip()
    if not expression:
        return []
    parts = expression.strip("{} ").split(",") if expression.startswith("{") else [expression]
    result = []
    for part in parts:
        part = part.strip()
        if not part:
            continue
        if "'" in part:
            result.extend([None] * int(part.split("'")[0]))
            continue
        match = BIT.match(part)
        if not match:
            sys.exit(f"error: cannot read the connection {part!r}")
        name, high, low = match.group(1).lstrip("\\"), match.group(2), match.group(3)
        if high is None:
            result.extend(name_bits(name, ranges))
        elif low is None:
            result.append(f"{name}[{high}]")
        else:
            step = -1 if int(high) >= int(low) else 1
            result.extend(f"{name}[{index}]" for index in range(int(high), int(low) + step, step))
    return result


def read_modules(path):
    modules = {}
    module = ranges = instance = None
    with open(path) as handle:
        for line in handle:
            match = units.MODULE_START.match(line)
            if match:
                module = modules[match.group(1)] = Module(match.group(1))
                ranges = {}
                continue
            if module is None:
                continue
            if line.startswith("endmodule"):
                module = instance = None
                continue
            match = PORT.match(line)
            if match:
                direction, high, low = match.group(1), match.group(2), match.group(3)
                for name in match.group(4).split(","):
                    name = name.strip().lstrip("\\")
                    if high is not None:
                        ranges[name] = (int(high), int(low))
                    module.ports[name] = (direction, name_bits(name, ranges))
                continue
            match = re.match(r"^\s*wire\s+\[(\d+):(\d+)\]\s*([^;]+);", line)
            if match:
                for name in match.group(3).split(","):
                    ranges[name.strip().lstrip("\\")] = (int(match.group(1)), int(match.group(2)))
                continue
            match = units.INSTANCE.match(line)
            if match and match.group(1) not in units.KEYWORDS:
                instance = (match.group(1), match.group(2).lstrip("\\"), [])
                module.instances.append(instance)
                module.cells[instance[1]] = instance[0]
                continue
            match = CONNECTION.match(line)
            if match and instance is not None:
                instance[2].append((match.group(1).lstrip("\\"), bits_of(match.group(2), ranges)))
    return modules


class Netlist:
    """Leaf drivers of the net bits at every port of every kept module's instance."""

    def __init__(self, modules, outputs):
        self.modules = modules
        self.outputs = outputs
        self.drivers = {}
        self.connections = {}

    def module_drivers(self, name):
        """Driver of each net bit inside a module: ('in', port bit), ('leaf', instance, pin)
        or ('sub', instance, port bit)."""
        if name not in self.drivers:
            module = self.modules[name]
            drivers = {}
            for direction, bits in module.ports.values():
                if direction == "input":
                    for bit in bits:
                        drivers[bit] = ("in", bit)
            for cell, instance, connections in module.instances:
                if cell in self.modules:
                    sub = self.modules[cell]
                    for pin, bits in connections:
                        direction, pin_bits = sub.ports[pin]
                        if direction != "output":
                            continue
                        for net, pin_bit in zip(bits, pin_bits):
                            if net is not None:
                                drivers[net] = ("sub", instance, pin_bit)
                elif cell not in self.outputs:
                    sys.exit(f"error: no library has the cell {cell} of {name}")
                else:
                    for pin, bits in connections:
                        if pin not in self.outputs[cell]:
                            continue
                        for index, net in enumerate(bits):
                            bit = pin if len(bits) == 1 else f"{pin}[{len(bits) - 1 - index}]"
                            if net is not None:
                                drivers[net] = ("leaf", instance, bit)
            self.drivers[name] = drivers
        return self.drivers[name]

    def connection(self, parent, instance, port_bit):
        """Net bit of a parent module that an instance's port bit is connected to."""
        key = (parent, instance)
        if key not in self.connections:
            table = {}
            module = self.modules[parent]
            for cell, other, connections in module.instances:
                if other == instance:
                    for pin, bits in connections:
                        table.update(zip(self.modules[cell].ports[pin][1], bits))
            self.connections[key] = table
        return self.connections[key].get(port_bit)

    def border_bits(self):
        """Every port bit of every instance of a kept module, with the flat leaf pin or top
        input that drives it, or None: (path, module, port, bit, direction, driver)."""
        result = []
        memo = {}

        def driver(path, name, net, parents):
            key = (path, net)
            if key in memo:
                return memo[key]
            found = self.module_drivers(name).get(net)
            if found is None:
                value = None
            elif found[0] == "leaf":
                value = ("pin", f"{path}.{found[1]}/{found[2]}" if path else f"{found[1]}/{found[2]}")
            elif found[0] == "sub":
                child = f"{path}.{found[1]}" if path else found[1]
                value = driver(child, self.modules[name].cells[found[1]], found[2], parents + [(path, name)])
            elif not parents:
                value = ("top", net)
            else:
                parent_path, parent = parents[-1]
                instance = path[len(parent_path) + 1:] if parent_path else path
                outer = self.connection(parent, instance, net)
                value = None if outer is None else driver(parent_path, parent, outer, parents[:-1])
            memo[key] = value
            return value

        def walk(path, name, parents):
            for cell, instance, _ in self.modules[name].instances:
                if cell not in self.modules:
                    continue
                child = f"{path}.{instance}" if path else instance
                inner = parents + [(path, name)]
                for port, (direction, bits) in self.modules[cell].ports.items():
                    for bit in bits:
                        result.append((child, cell, port, bit, direction, driver(child, cell, bit, inner)))
                walk(child, cell, inner)

        walk("", TOP, [])
        return result


def read_times(log, pins):
    """Worst slack through each pin and its latest arrival, from the script's log."""
    slacks, arrivals, summary = {}, {}, {}
    section = None
    for number, line in enumerate(open(log), 1):
        line = line.rstrip("\n")
        if line in ("BEGIN slacks", "BEGIN arrivals"):
            section = line.split()[1]
            continue
        if line in ("END slacks", "END arrivals"):
            section = None
            continue
        match = SUMMARY.match(line)
        if match and section is None:
            summary[match.group(1)] = float(match.group(2))
            continue
        if section is None or line.startswith("Note: [BASE-010]") or line == "no path is found":
            continue
        match = (SLACK if section == "slacks" else ENDPOINT).match(line)
        if not match:
            sys.exit(f"{log}:{number}: cannot read {line!r}")
        if section == "slacks":
            slacks[match.group(1)] = float(match.group(2))
        else:
            arrivals[match.group(1)] = -float(match.group(2))
    if set(summary) != {"wns", "tns"} or set(slacks) != set(pins):
        sys.exit(f"{log}: the report is incomplete ({len(slacks)} slacks for {len(pins)} pins)")
    # A macro's read data starts its paths, so no path ends there; it counts as arriving at the
    # clock edge. Any other timed pin must have an arrival.
    for pin in pins:
        if slacks[pin] < 1e29 and pin not in arrivals:
            if not re.search(r"/(rd_out|rdata_out|QN?)(\[\d+\])?$", pin):
                sys.exit(f"{log}: the timed pin {pin} has no arrival")
            arrivals[pin] = 0.0
    return slacks, arrivals, summary


def write_borders(netlist_path, rows_file, pins_file):
    """Each port bit of each kept module's instance with its driver, and the driving pins."""
    modules = read_modules(netlist_path)
    netlist = Netlist(modules, output_pins(os.environ["WC_LIB_FILES"].split()))
    top_outputs = {bit for direction, bits in modules[TOP].ports.values() if direction == "output" for bit in bits}
    pins = set()
    with open(rows_file, "w") as handle:
        for path, module, port, bit, direction, driver in netlist.border_bits():
            if port == "clk_i" or direction == "inout":
                continue
            if driver is None:
                name = "-"
            elif driver[0] == "top":
                name = "top"
            else:
                name = driver[1]
                pins.add(name)
            top_output = direction == "output" and "." not in path and netlist.connection(TOP, path, bit) in top_outputs
            handle.write(f"{module} {bit} {direction} {name} {int(top_output)}\n")
        # The top's own pins, for the layout of its glue
        for port, (direction, bits) in modules[TOP].ports.items():
            if port != "clk_i" and direction != "inout":
                handle.writelines(f"{TOP} {bit} {direction} edge 0\n" for bit in bits)
    pins_file.write_text("".join(pin + "\n" for pin in sorted(pins)))


def tightest(direction, times, period, untimed):
    """The time of a group of bits that leaves each bit no more room than its own: the latest
    input and the earliest output. An untimed bit counts as the untimed share."""
    if all(time is None for time in times):
        return None
    default = untimed if direction == "input" else period - untimed
    times = [default if time is None else time for time in times]
    return max(times) if direction == "input" else min(times)


def bit_ranges(direction, bits, spread, period, untimed):
    """Contiguous runs of a port's bits in their declared order, [(index, time)], whose times lie
    within spread of each other, as (first index, last index, time). Untimed bits form runs of
    their own."""
    runs = []
    for index, time in bits:
        if runs:
            times = runs[-1][2] + [time]
            if all(other is None for other in times) or (
                    None not in times and max(times) - min(times) <= spread):
                runs[-1] = (runs[-1][0], index, times)
                continue
        runs.append((index, index, [time]))
    return [(first, last, tightest(direction, times, period, untimed)) for first, last, times in runs]


def digest(path):
    sha = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            sha.update(block)
    return sha.hexdigest()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized netlist with every unit's ports kept")
    parser.add_argument("work", type=Path, help="folder for the pin list and the timing log")
    parser.add_argument("out", type=Path, help="budget table to write")
    parser.add_argument("--period", type=float, default=2500.0)
    parser.add_argument("--top-input", type=float, default=500.0)
    parser.add_argument("--top-output", type=float, default=500.0)
    parser.add_argument("--spread", type=float, default=100.0,
                        help="widest spread of bit times in one row (ps)")
    parser.add_argument("--untimed-share", type=float, default=0.2,
                        help="part of the period on each side of a port that no timed path reaches")
    parser.add_argument("--borders-only", action="store_true", help=argparse.SUPPRESS)
    parser.add_argument("--reuse-log", action="store_true", help="read the last timing log again")
    parser.add_argument("--check", action="store_true",
                        help="only check that the table was made from this netlist")
    args = parser.parse_args()

    if args.check:
        wanted = f"# netlist sha256 {digest(args.netlist)}"
        if not args.out.is_file() or wanted not in args.out.read_text().splitlines()[:5]:
            sys.exit(f"error: {args.out.name} was not made from this netlist; "
                     "lay out with PNR_BUDGETS=1 to make it again")
        return

    # The netlist's borders in a process of their own, whose memory is given back before the
    # timing starts
    args.work.mkdir(parents=True, exist_ok=True)
    rows_file = args.work / "border_bits.txt"
    pins_file = args.work / "border_pins.txt"
    if args.borders_only:
        write_borders(args.netlist, rows_file, pins_file)
        return
    status = subprocess.call([sys.executable, __file__, args.netlist, str(args.work), str(args.out), "--borders-only"])
    if status != 0:
        sys.exit(f"error: the netlist's borders could not be read (exit {status})")
    pins = pins_file.read_text().split()

    # Whole netlist, then each border pin as the end of a path
    log = args.work / "border_times.log"
    if not args.reuse_log:
        with open(log, "w") as handle:
            status = subprocess.call(["gatesyn", str(ROOT / "tools" / "unit_budgets.tcl"), args.netlist,
                                      str(pins_file)], stdout=handle, stderr=subprocess.STDOUT)
        if status != 0:
            sys.exit(f"error: gatesyn stopped with exit {status}, see {log}")
    slacks, arrivals, summary = read_times(log, pins)

    # A border's time is its arrival plus half the slack of the worst path through it, so the
    # driving and the receiving unit share that slack or that miss. Nets that no timed path
    # reaches (resets, ties) get none.
    times = {pin: arrivals[pin] + slacks[pin] / 2 for pin in pins if pin in arrivals and slacks[pin] < 1e29}

    # An untimed port takes a fixed share on each side rather than half the period, so that a
    # path from one untimed port straight to another keeps the rest of the period
    untimed = args.untimed_share * args.period

    # Each port bit over every instance of its module takes the latest input and the earliest
    # output, so that each border adds up to one period at most. Outputs to the top's own pins
    # leave the top's output budget.
    bits = {}
    for line in open(rows_file):
        module, bit, direction, driver, top_output = line.split()
        if driver == "-":
            time = None
        elif driver == "edge":
            time = args.top_input if direction == "input" else args.period - args.top_output
        elif driver == "top":
            time = args.top_input
        else:
            time = times.get(driver)
        if top_output == "1" and time is not None:
            time = min(time, args.period - args.top_output)
        port = BUS_BIT.sub("", bit)
        index = int(bit[len(port) + 1:-1]) if port != bit else None
        ports = bits.setdefault((module, port, direction), {})
        if index not in ports:
            ports[index] = time
        elif time is not None or ports[index] is not None:
            ports[index] = tightest(direction, [ports[index], time], args.period, untimed)

    # Rows: one per port where its bits lie within the spread of each other, else one per
    # contiguous range within it, at the range's tightest bit
    table = []
    split = 0
    for (module, port, direction), ports in sorted(bits.items()):
        ranges = bit_ranges(direction, list(ports.items()), args.spread, args.period, untimed)
        split += len(ranges) > 1
        for first, last, time in ranges:
            if len(ranges) == 1:
                name = port
            elif first == last:
                name = f"{port}[{first}]"
            else:
                name = f"{port}[{first}:{last}]"
            table.append((module, name, direction, time))

    with open(args.out, "w") as handle:
        handle.write("# Generated by tools/unit_budgets.py from the reduced netlist with every unit's ports kept.\n")
        handle.write(f"# Whole netlist at {args.period:.0f} ps, slow corner: worst setup slack {summary['wns']:.1f} ps, "
                     f"total negative slack {summary['tns']:.1f} ps.\n")
        handle.write(f"# netlist sha256 {digest(args.netlist)}\n")
        handle.write(f"# One row per port, or per contiguous bit range name[hi:lo] where its bits lie more than "
                     f"{args.spread:.0f} ps apart, at the tightest bit of the row.\n")
        handle.write(f"# Untimed ports (-) take {untimed:.0f} ps on each side.\n")
        handle.write("# module port direction time in ps\n")
        for module, port, direction, time in table:
            handle.write(f"{module} {port} {direction} {'-' if time is None else f'{time:.0f}'}\n")
    timed = sum(time is not None for *_, time in table)
    print(f"{len(bits)} ports in {len(table)} rows, {timed} timed, {split} split by bits; whole netlist: worst setup slack {summary['wns']:.1f} ps, "
          f"total negative slack {summary['tns']:.1f} ps")


if __name__ == "__main__":
    main()
