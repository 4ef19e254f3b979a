#!/usr/bin/env python3
"""Units of a hierarchical netlist, for synthesis and for the equivalence check by unit."""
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


def below(modules, module, seen=None):
    """The module and every module below it, deepest first."""
    seen = [] if seen is None else seen
    for cell, _ in modules[module][2]:
        if cell in modules and cell not in seen:
            below(modules, cell, seen)
    if module not in seen:
        seen.append(module)
    return seen


def instantiated(rtl):
    """Modules that a module's RTL instantiates, with or without parameters."""
    with open(rtl) as handle:
        text = re.sub(r"//.*", "", handle.read())
    names = re.findall(r"^\s*(shn_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.MULTILINE)
    return sorted(set(names))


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("--top", default="shn_hnf_top")
    commands = parser.add_mutually_exclusive_group(required=True)
    commands.add_argument("--keep", metavar="RTL",
                          help="patterns of the modules that the top's RTL instantiates, for synthesis to keep")
    commands.add_argument("--eq-groups", action="store_true",
                          help="checks of the equivalence: name, module, cells and the paths boxed")
    commands.add_argument("--boxes", metavar="GROUP", help="RTL modules boxed in a check")
    commands.add_argument("--candidate", metavar="GROUP",
                          help="write the netlist of a check, its boxes left out, to --out")
    parser.add_argument("--out", metavar="FILE")
    args = parser.parse_args()

    if args.keep:
        print(" ".join(f"{name} {name}__*" for name in instantiated(args.keep)))
        return
    if not args.netlist:
        parser.error("a netlist is needed")
    modules, lines = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"error: {args.netlist} has no module {args.top}")
    groups = {name: boxed for name, _, _, boxed in eq_groups(modules, args.top)}

    if args.eq_groups:
        for name, module, cells, boxed in eq_groups(modules, args.top):
            print(name, module, cells, " ".join(path for path, _ in boxed) or "-")
        return
    name = args.boxes or args.candidate
    if name not in groups:
        sys.exit(f"error: no check named {name}")
    if args.boxes:
        print(" ".join(rtl_name(cell) for _, cell in groups[name]))
        return
    if not args.out:
        parser.error("--candidate needs --out")

    # Modules that the top reaches without passing a box; a module under a box may also serve a
    # unit that stays
    roots = {module for _, module in groups[name]}
    kept = set()
    stack = [args.top]
    while stack:
        module = stack.pop()
        if module in kept:
            continue
        kept.add(module)
        stack += [cell for cell, _ in modules[module][2] if cell in modules and cell not in roots]

    # Instances of boxes take the RTL module's name, as the reference's boxes have it
    instance = re.compile(r"^(\s+)(" + "|".join(map(re.escape, roots)) + r")(\s)") if roots else None
    with open(args.out, "w") as handle:
        for module in below(modules, args.top):
            if module not in kept:
                continue
            first, last, _ = modules[module]
            for line in lines[first:last + 1]:
                if instance:
                    line = instance.sub(lambda match: match.group(1) + rtl_name(match.group(2)) + match.group(3), line)
                handle.write(line)


if __name__ == "__main__":
    main()
