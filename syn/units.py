#!/usr/bin/env python3
"""Units of a hierarchical netlist, for layout and equivalence one unit at a time."""
import argparse
import os
import re
import sys
from collections import Counter

KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1", "tri"}
MODULE_START = re.compile(r"^module\s+(\S+?)\s*[(;]")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")


def read_netlist(path):
    """Return {module: (first line, last line, [(cell, instance)])} and the lines."""
    with open(path) as handle:
        lines = handle.readlines()
    modules = {}
    name = None
    for number, line in enumerate(lines):
        match = MODULE_START.match(line)
        if match:
            name, first, instances = match.group(1), number, []
            continue
        if name is None:
            continue
        if line.startswith("endmodule"):
            modules[name] = (first, number, instances)
            name = None
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            instances.append((match.group(1), match.group(2).lstrip("\\")))
    if name is not None:
        sys.exit(f"error: {path}: module {name} has no endmodule")
    return modules, lines


def leaf_cells(modules, module, memo):
    """Standard cells and macros below a module, counted through its submodules."""
    if module not in memo:
        count = 0
        for cell, _ in modules[module][2]:
            count += leaf_cells(modules, cell, memo) if cell in modules else 1
        memo[module] = count
    return memo[module]


def resolve(modules, top, path):
    """Module of a hierarchy path such as u_poc/g_trk[0].u_entry. The last step "glue" names
    the module's own cells apart from its submodules (glue alone for the top's)."""
    steps = path.split("/")
    if steps[-1] == "glue":
        return resolve(modules, top, "/".join(steps[:-1])) + "_glue" if len(steps) > 1 else f"{top}_glue"
    module = top
    for step in steps:
        found = [cell for cell, instance in modules[module][2] if instance == step and cell in modules]
        if not found:
            sys.exit(f"error: {module} has no instance {step} of a module in the netlist")
        module = found[0]
    return module


def own_cells(modules, module):
    """Leaf cells of a module itself, not in its submodules."""
    return sum(cell not in modules for cell, _ in modules[module][2])


def below(modules, module, seen=None):
    """The module and every module below it, deepest first."""
    seen = [] if seen is None else seen
    for cell, _ in modules[module][2]:
        if cell in modules and cell not in seen:
            below(modules, cell, seen)
    if module not in seen:
        seen.append(module)
    return seen


def units(modules, top, split, max_cells):
    """Units of the layout: each instance of a module below the top, one per module.

    A unit over max_cells is replaced by its own submodules, one per module as well, for
    units such as the tracker array whose entries are alike. The own cells of the top and of
    a unit so replaced are one more unit, its glue."""
    memo = {}
    result = []
    seen = set()

    def add(path, module):
        if module in seen:
            return
        seen.add(module)
        subunits = [(f"{path}/{instance}", cell) for cell, instance in modules[module][2] if cell in modules]
        if split and leaf_cells(modules, module, memo) > max_cells and subunits:
            for subpath, cell in subunits:
                add(subpath, cell)
            if own_cells(modules, module):
                result.append((f"{path}/glue", f"{module}_glue", own_cells(modules, module)))
        else:
            result.append((path, module, leaf_cells(modules, module, memo)))

    for cell, instance in modules[top][2]:
        if cell in modules:
            add(instance, cell)
    if own_cells(modules, top):
        result.append(("glue", f"{top}_glue", own_cells(modules, top)))
    return result


def instantiated(rtl):
    """Modules that a module's RTL instantiates, with or without parameters."""
    with open(rtl) as handle:
        text = re.sub(r"//.*", "", handle.read())
    names = re.findall(r"^\s*(shn_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.MULTILINE)
    return sorted(set(names))


def port_bits(lines, first, last):
    """Bits of the ports that a module declares."""
    bits = 0
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
    for line in lines[first:last + 1]:
        match = declaration.match(line)
        if match:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
            bits += width * len(match.group(4).split(","))
    return bits


def floorplan(modules, lines, module, area_per_cell, least_area_per_cell, utilization, least_side, pins_per_um):
    """Utilization and core margin of a unit's floorplan. The core follows the utilization,
    but never under least_side, and the margin grows where the pins need a longer edge. The
    margin counts from the core that cells of least_area_per_cell alone would give, because the
    flow sizes the core from the real area."""
    cells = leaf_cells(modules, module, {})
    first, last, _ = modules[module]
    pins = port_bits(lines, first, last)
    area = cells * area_per_cell
    side = max((area / (utilization / 100)) ** 0.5, least_side)
    utilization = min(utilization, 100 * area / side ** 2)
    least = (cells * least_area_per_cell / (utilization / 100)) ** 0.5
    margin = max(2.0, (pins / pins_per_um / 4 - least) / 2)

    # A block whose pins need a die more than eight times as wide as its core is bound by its
    # wires, so the core takes the die instead. The set array's read-data multiplexer (19,047
    # pins around a 57 um core) overflowed global routing by 556,000 tracks with a margin.
    if least + 2 * margin > 8 * least:
        core = pins / pins_per_um / 4 - 4.0
        utilization = 100 * cells * least_area_per_cell / core ** 2
        margin = 2.0
    return round(utilization, 3), round(margin, 1), pins


def rtl_name(module):
    """The RTL module of a netlist module, which synthesis names m__hash by parameters."""
    return re.sub(r"__[0-9a-f]{8}$", "", module)


def eq_groups(modules, top):
    """Checks of the equivalence along the units: each unit whose RTL module the top
    instantiates once is proved with the other such units as black boxes, and the top's own
    logic with those that share an RTL module is proved with all of them as boxes."""
    memo = {}
    top_units = [(instance, cell) for cell, instance in modules[top][2] if cell in modules]
    uses = Counter(rtl_name(cell) for _, cell in top_units)
    alone = [(instance, cell) for instance, cell in top_units if uses[rtl_name(cell)] == 1]
    groups = []
    for instance, cell in alone:
        others = [(path, other) for path, other in alone if path != instance]
        groups.append((instance, cell, leaf_cells(modules, cell, memo), others))
    groups.append(("top", top, leaf_cells(modules, top, memo) - sum(leaf_cells(modules, cell, memo) for _, cell in alone), alone))
    return groups



# Glue: a module's own cells apart from its submodules, as a block of its own
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
CONNECTION = re.compile(r"^\s*\.(\\\S+|\w+)\s*\((.*)\)\s*,?\s*$")
BIT = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$")
CONSTANT = re.compile(r"^(\d+)'[bh]([0-9a-fA-F]+)$")


def split_concatenation(expression):
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        return [part.strip() for part in expression[1:-1].split(",") if part.strip()]
    return [expression] if expression else []


def expand(expression, ranges):
    """Net bits of a connection, most significant first; constants as 1'b0 or 1'b1."""
    bits = []
    for part in split_concatenation(expression):
        match = CONSTANT.match(part)
        if match:
            width = int(match.group(1))
            value = int(match.group(2), 2 if "'b" in part else 16)
            bits += [f"1'b{(value >> index) & 1}" for index in range(width - 1, -1, -1)]
            continue
        match = BIT.match(part)
        if not match:
            sys.exit(f"error: cannot read the connection {part!r}")
        name, high, low = match.group(1), match.group(2), match.group(3)
        if high is None and name in ranges:
            high, low = ranges[name]
        elif high is not None and low is None:
            low = high
        # An escaped name ends at a space
        name = name + " " if name.startswith("\\") else name
        if high is None:
            bits.append(name)
        else:
            high, low = int(high), int(low)
            step = -1 if high >= low else 1
            bits += [f"{name}[{index}]" for index in range(high, low + step, step)]
    return bits


def declarations(lines, first, last):
    """Ports and wires of a module: {name: (kind, high, low)}, ranges None for scalars."""
    found = {}
    for line in lines[first:last + 1]:
        match = DECLARATION.match(line)
        if match:
            kind, high, low = match.group(1), match.group(2), match.group(3)
            for name in match.group(4).split(","):
                found[name.strip()] = (kind, None if high is None else int(high), None if low is None else int(low))
    return found


def port_list(lines, module, modules):
    """Port bits of a module in order, with their direction."""
    first, last, _ = modules[module]
    result = {}
    for name, (kind, high, low) in declarations(lines, first, last).items():
        if kind in ("input", "output", "inout"):
            result[name] = (kind, expand(name, {} if high is None else {name: (high, low)}))
    return result


def instances_of(lines, first, last):
    """Instances of a module with their connections: [(cell, name, [(pin, expression)])]."""
    result = []
    current = None
    for line in lines[first + 1:last]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            current = (match.group(1), match.group(2), [])
            result.append(current)
            continue
        match = CONNECTION.match(line)
        if match and current is not None:
            current[2].append((match.group(1), match.group(2)))
            continue
        if line.strip().startswith("assign"):
            sys.exit(f"error: the glue cannot take an assign yet: {line.strip()}")
    return result


def port_name(text):
    """A plain identifier from a hierarchy or bit name."""
    return re.sub(r"[^A-Za-z0-9]+", "_", text.lstrip("\\")).strip("_")


class Glue:
    """The leaf cells of a module, with a port for each net they share with a submodule or
    with the module's own ports. A net driven by a submodule becomes an input named after the
    driving pin, and one from the module's own input keeps that input's name. A net driven by a
    leaf cell becomes an output, named after the module's own output where it leaves the module,
    else after the first submodule pin that it feeds."""

    def __init__(self, modules, lines, module):
        self.module = module
        self.name = f"{module}_glue"
        first, last, _ = modules[module]
        found = declarations(lines, first, last)
        ranges = {name: (high, low) for name, (_, high, low) in found.items() if high is not None}
        own_ports = {bit: kind for name, (kind, _, _) in found.items() if kind != "wire"
                     for bit in expand(name, ranges)}
        self.leaves = []
        self.subs = []
        for cell, instance, connections in instances_of(lines, first, last):
            if cell in modules:
                pins = port_list(lines, cell, modules)
                self.subs.append((cell, instance, [(pin, pins[pin][0], pins[pin][1], expand(expression, ranges))
                                                   for pin, expression in connections]))
            else:
                self.leaves.append((cell, instance, [(pin, expand(expression, ranges)) for pin, expression in connections]))

        # Nets of the leaf cells, and who else is on them
        leaf_nets = {bit for _, _, connections in self.leaves for _, bits in connections for bit in bits
                     if not bit.startswith("1'b")}
        driven_by_sub = {}
        loads = {}
        for cell, instance, connections in self.subs:
            for pin, direction, pin_bits, bits in connections:
                for pin_bit, bit in zip(pin_bits, bits):
                    if bit not in leaf_nets:
                        continue
                    if direction == "output":
                        driven_by_sub[bit] = (instance, cell, pin, pin_bit)
                    else:
                        loads.setdefault(bit, []).append((instance, cell, pin, pin_bit))

        # Ports of the glue: (name, direction, net, [(cell, pin)] or the module's own port bit)
        self.ports = []
        for bit in sorted(leaf_nets):
            if bit in driven_by_sub:
                instance, cell, pin, pin_bit = driven_by_sub[bit]
                self.ports.append((port_name(f"{instance}_{pin_bit}"), "input", bit, [(cell, pin_bit)]))
            elif own_ports.get(bit) == "input":
                self.ports.append((port_name(bit), "input", bit, [("", bit)]))
            else:
                targets = [("", bit)] if bit in own_ports else []
                targets += [(load_cell, load_bit) for _, load_cell, _, load_bit in loads.get(bit, [])]
                if targets:
                    name = bit if bit in own_ports else f"{loads[bit][0][0]}_{loads[bit][0][3]}"
                    self.ports.append((port_name(name), "output", bit, targets))
        if "clk_i" not in {name for name, _, _, _ in self.ports} and "clk_i" in own_ports:
            self.ports.append(("clk_i", "input", "clk_i", [("", "clk_i")]))
        names = [name for name, _, _, _ in self.ports]
        if len(set(names)) != len(names):
            sys.exit(f"error: two ports of the glue of {module} have the same name")
        self.net_of = {net: name for name, _, net, _ in self.ports}

    def net(self, bit, internal):
        if bit.startswith("1'b"):
            return bit
        if bit in self.net_of:
            return self.net_of[bit]
        return internal.setdefault(bit, f"n{len(internal)}")

    def text(self):
        internal = {}
        body = []
        for cell, instance, connections in self.leaves:
            pins = ",\n".join(f"    .{pin}({self.net(bits[0], internal) if len(bits) == 1 else '{' + ', '.join(self.net(bit, internal) for bit in bits) + '}'})"
                               for pin, bits in connections)
            body.append(f"  {cell} {instance} (\n{pins}\n  );\n")
        head = [f"module {self.name}({', '.join(name for name, _, _, _ in self.ports)});\n"]
        head += [f"  {direction} {name};\n" for name, direction, _, _ in self.ports]
        head += [f"  wire {name};\n" for name in internal.values()]
        return "".join(head + body) + "endmodule\n"

    def parent(self, modules, lines):
        """The module's text again, its leaf cells replaced by one instance of the glue."""
        first, last, _ = modules[self.module]
        result = []
        skipping = False
        for line in lines[first:last]:
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS and match.group(1) not in modules:
                skipping = True
            if not skipping:
                result.append(line)
            elif line.strip() == ");":
                skipping = False
        pins = ",\n".join(f"    .{name}({net})" for name, _, net, _ in self.ports)
        return result + [f"  {self.name} u_glue (\n{pins}\n  );\n", lines[last]]

    def budgets(self, table):
        """Budget rows of the glue's ports, from the table's rows of the port bits on the other
        side: the latest time for an input and the earliest for an output, an untimed bit
        counting as the untimed share."""
        rows = []
        for name, direction, _, sources in self.ports:
            if name == "clk_i":
                continue
            times = []
            for cell, bit in sources:
                if cell == "":
                    times.append(table.time(self.module, bit.strip(), direction))
                else:
                    times.append(table.time(cell, bit.strip(), "output" if direction == "input" else "input"))
            rows.append((name, direction, table.tightest(direction, times)))
        return rows


ROW = re.compile(r"^(\\?\S+?)(?:\[(\d+)(?::(\d+))?\])?$")


class BudgetTable:
    """The budget table: rows of ports or of bit ranges (name[hi:lo]), the clock period and the
    share of the period that an untimed port takes on each side."""

    def __init__(self, path):
        self.rows = []
        self.ranges = {}
        self.period = self.untimed = None
        with open(path) as handle:
            for line in handle:
                match = re.match(r"^# Whole netlist at ([\d.]+) ps", line)
                if match:
                    self.period = float(match.group(1))
                match = re.match(r"^# Untimed ports \(-\) take ([\d.]+) ps on each side", line)
                if match:
                    self.untimed = float(match.group(1))
                if line.startswith("#") or not line.strip():
                    continue
                module, port, direction, time = line.split()
                time = None if time == "-" else float(time)
                self.rows.append((module, port, direction, time))
                base, high, low = ROW.match(port).groups()
                high = None if high is None else int(high)
                low = high if low is None else int(low)
                self.ranges.setdefault((module, base, direction), []).append((high, low, time))
        if self.period is None or self.untimed is None:
            sys.exit(f"error: {path} names no clock period or no untimed share")

    def time(self, module, bit, direction):
        """Time of one port bit, from its port's row or the row of the range that holds it."""
        base, index, _ = ROW.match(bit).groups()
        for high, low, time in self.ranges.get((module, base, direction), []):
            if high is None or (index is not None and min(high, low) <= int(index) <= max(high, low)):
                return time
        sys.exit(f"error: the budget table has no row for {module} {bit} {direction}")

    def tightest(self, direction, times):
        if all(time is None for time in times):
            return None
        default = self.untimed if direction == "input" else self.period - self.untimed
        times = [default if time is None else time for time in times]
        return max(times) if direction == "input" else min(times)

    def header(self, module, source):
        return (f"# Whole netlist at {self.period:.0f} ps, rows of {module} from {source}\n"
                f"# Untimed ports (-) take {self.untimed:.0f} ps on each side.\n")


def variant(path):
    return re.sub(r"[^A-Za-z0-9]+", "_", path).strip("_")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("--top", default="shn_hnf_top")
    commands = parser.add_mutually_exclusive_group(required=True)
    commands.add_argument("--keep", metavar="RTL",
                          help="patterns of the modules that the top's RTL instantiates, for synthesis to keep")
    commands.add_argument("--list", action="store_true", help="units of the layout, one a line")
    commands.add_argument("--floorplan", nargs=2, metavar=("MODULE", "UTILIZATION"),
                          help="utilization and core margin of a unit netlist's floorplan")
    commands.add_argument("--table", action="store_true", help="every unit below the top, with cells")
    commands.add_argument("--module", metavar="PATH", help="module of a hierarchy path")
    commands.add_argument("--extract", nargs=2, metavar=("PATH", "OUT"),
                          help="write the module of PATH and those below it to OUT")
    commands.add_argument("--eq-groups", action="store_true",
                          help="checks of the equivalence: name, module, cells and the paths boxed")
    commands.add_argument("--boxes", metavar="GROUP", help="RTL modules boxed in a check")
    commands.add_argument("--candidate", metavar="GROUP",
                          help="write the netlist of a check, its boxes left out, to --out")
    parser.add_argument("--out", metavar="FILE")
    parser.add_argument("--budgets", nargs=2, metavar=("TABLE", "OUT"),
                        help="with --extract, write the unit's rows of the budget table to OUT")
    parser.add_argument("--replace", nargs="+", default=[], metavar="NETLIST",
                        help="with --candidate, modules of these netlists in place of those of the same name")
    parser.add_argument("--max-cells", type=int, default=250000)
    args = parser.parse_args()

    if args.keep:
        print(" ".join(f"{name} {name}__*" for name in instantiated(args.keep)))
        return
    if not args.netlist:
        parser.error("a netlist is needed")
    modules, lines = read_netlist(args.netlist)
    if args.floorplan:
        module, utilization = args.floorplan
        if module not in modules:
            sys.exit(f"error: {args.netlist} has no module {module}")
        # ASAP7 cells average about 0.15 um2 in these units, and none is smaller than BUFx2 at
        # 0.087 um2, of which the glue is mostly made. Pins take every second track of M4 and M5
        # at the die's edges, about 8 a micron with some room.
        print(*floorplan(modules, lines, module, 0.15, 0.087, float(utilization), 10.0, 8.0))
        return
    if args.top not in modules:
        sys.exit(f"error: {args.netlist} has no module {args.top}")

    if args.list:
        # Smallest first, so that a fault of the flow shows early
        for path, module, cells in sorted(units(modules, args.top, True, args.max_cells), key=lambda unit: unit[2]):
            print(path, module, cells, variant(path))
    elif args.table:
        memo = {}
        counts = Counter(cell for cell, _ in modules[args.top][2] if cell in modules)
        for cell, instance in modules[args.top][2]:
            if cell in modules:
                print(f"{instance:24} {cell:32} {leaf_cells(modules, cell, memo):8} {counts[cell]}")
        print(f"{'total':24} {args.top:32} {leaf_cells(modules, args.top, memo):8}")
    elif args.eq_groups:
        for name, module, cells, boxed in eq_groups(modules, args.top):
            print(name, module, cells, " ".join(path for path, _ in boxed) or "-")
    elif args.boxes:
        for name, _, _, boxed in eq_groups(modules, args.top):
            if name == args.boxes:
                print(" ".join(rtl_name(cell) for _, cell in boxed))
                return
        sys.exit(f"error: no check named {args.boxes}")
    elif args.module:
        print(resolve(modules, args.top, args.module))
    elif args.extract:
        path, out = args.extract
        module = resolve(modules, args.top, path)
        glue = None
        if module.endswith("_glue") and module not in modules:
            glue = Glue(modules, lines, module[:-len("_glue")])
            with open(out, "w") as handle:
                handle.write(glue.text())
        else:
            with open(out, "w") as handle:
                for name in below(modules, module):
                    first, last, _ = modules[name]
                    handle.writelines(lines[first:last + 1])

        # The unit's own rows of the budget table; those of a glue come from its neighbours
        if args.budgets:
            table = BudgetTable(args.budgets[0])
            if glue:
                rows = glue.budgets(table)
            else:
                rows = [(port, direction, time) for name, port, direction, time in table.rows if name == module]
            if not rows:
                sys.exit(f"error: {args.budgets[0]} has no rows of {module}")
            with open(args.budgets[1], "w") as handle:
                handle.write(table.header(module, os.path.basename(args.budgets[0])))
                for port, direction, time in rows:
                    handle.write(f"{module} {port} {direction} {'-' if time is None else f'{time:.0f}'}\n")
        print(module)
    else:
        groups = {name: boxed for name, _, _, boxed in eq_groups(modules, args.top)}
        if args.candidate not in groups or not args.out:
            sys.exit(f"error: no check named {args.candidate}, or no --out")
        # Modules that the top reaches without passing a box; a module under a box may also
        # serve a unit that stays
        roots = {module for _, module in groups[args.candidate]}
        kept = set()
        stack = [args.top]
        while stack:
            name = stack.pop()
            if name in kept:
                continue
            kept.add(name)
            stack += [cell for cell, _ in modules[name][2] if cell in modules and cell not in roots]
        replaced = {}
        for netlist in args.replace:
            others, other_lines = read_netlist(netlist)
            for name, (first, last, _) in others.items():
                # A routed glue goes back into its module in place of the leaf cells there
                parent = name[:-len("_glue")] if name.endswith("_glue") else None
                if parent in modules and name not in modules:
                    replaced[parent] = Glue(modules, lines, parent).parent(modules, lines) + other_lines[first:last + 1]
                elif name not in modules:
                    sys.exit(f"error: {netlist}: module {name} is not in {args.netlist}")
                else:
                    replaced[name] = other_lines[first:last + 1]

        # Instances of boxes take the RTL module's name, as the reference's boxes have it
        instance = re.compile(r"^(\s+)(" + "|".join(map(re.escape, roots)) + r")(\s)") if roots else None
        with open(args.out, "w") as handle:
            for name in below(modules, args.top):
                if name not in kept:
                    continue
                first, last, _ = modules[name]
                for line in replaced.get(name, lines[first:last + 1]):
                    if instance:
                        line = instance.sub(lambda match: match.group(1) + rtl_name(match.group(2)) + match.group(3), line)
                    handle.write(line)

if __name__ == "__main__":
    main()
