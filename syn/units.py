#!/usr/bin/env python3
"""Units of a hierarchical netlist, for layout and equivalence one unit at a time."""
import argparse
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
    """Module of a hierarchy path such as u_poc/g_trk[0].u_entry."""
    module = top
    for step in path.split("/"):
        found = [cell for cell, instance in modules[module][2] if instance == step and cell in modules]
        if not found:
            sys.exit(f"error: {module} has no instance {step} of a module in the netlist")
        module = found[0]
    return module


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
    units such as the tracker array whose entries are alike."""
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
        else:
            result.append((path, module, leaf_cells(modules, module, memo)))

    for cell, instance in modules[top][2]:
        if cell in modules:
            add(instance, cell)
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


def floorplan(modules, lines, module, area_per_cell, utilization, least_side, pins_per_um):
    """Utilization and core margin of a unit's floorplan. The core follows the utilization,
    but never under least_side, and the margin grows where the pins need a longer edge."""
    cells = leaf_cells(modules, module, {})
    first, last, _ = modules[module]
    pins = port_bits(lines, first, last)
    area = cells * area_per_cell
    side = max((area / (utilization / 100)) ** 0.5, least_side)
    utilization = min(utilization, 100 * area / side ** 2)
    margin = max(2.0, (pins / pins_per_um / 4 - side) / 2)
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
        # ASAP7 cells average about 0.15 um2 in these units; pins take every second track of
        # M4 and M5 at the die's edges, about 8 a micron with some room
        print(*floorplan(modules, lines, module, 0.15, float(utilization), 10.0, 8.0))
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
        with open(out, "w") as handle:
            for name in below(modules, module):
                first, last, _ = modules[name]
                handle.writelines(lines[first:last + 1])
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
                if name not in modules:
                    sys.exit(f"error: {netlist}: module {name} is not in {args.netlist}")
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
