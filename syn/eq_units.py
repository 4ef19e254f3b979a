#!/usr/bin/env python3
"""Checks of the equivalence by unit, for the synthesized and the routed netlist.

The router writes each further instance of a module as a copy named after the module and the
instance (shn_clk_gate_g_cg[3].u_cg), so a copy is counted as its module when the units are
grouped. This file is kept apart from units.py because the netlist stamps hash units.py.
"""
import argparse
import re
import sys
from collections import Counter

from units import below, leaf_cells, read_netlist, rtl_name


def copy_of(modules, cell, instance):
    """The netlist module that a cell is the router's copy of, else the cell itself."""
    match = re.fullmatch(r"(.+)_" + re.escape(instance) + r"(?:_\d+)?", cell.lstrip("\\"))
    if match and match.group(1) in modules:
        return match.group(1)
    return cell


def eq_groups(modules, top):
    """Each unit whose RTL module the top instantiates once is proved with the other such units
    as black boxes, and the top's own logic with those that share an RTL module is proved with
    all of them as boxes."""
    memo = {}
    top_units = [(instance, cell) for cell, instance in modules[top][2] if cell in modules]
    uses = Counter(rtl_name(copy_of(modules, cell, instance)) for instance, cell in top_units)
    # Sorted by path, because the router writes the top's instances in another order
    alone = sorted((instance, cell) for instance, cell in top_units
                   if uses[rtl_name(copy_of(modules, cell, instance))] == 1)
    groups = []
    for instance, cell in alone:
        others = [(path, other) for path, other in alone if path != instance]
        groups.append((instance, cell, leaf_cells(modules, cell, memo), others))
    rest = leaf_cells(modules, top, memo) - sum(leaf_cells(modules, cell, memo) for _, cell in alone)
    groups.append(("top", top, rest, alone))
    return groups


def write_candidate(modules, lines, top, boxed, out):
    """The netlist of a check without the modules of its boxes."""
    # A module under a box may also serve a unit that stays
    roots = {module for _, module in boxed}
    kept = set()
    stack = [top]
    while stack:
        module = stack.pop()
        if module in kept:
            continue
        kept.add(module)
        stack += [cell for cell, _ in modules[module][2] if cell in modules and cell not in roots]

    # Instances of boxes take the RTL module's name, as the reference's boxes have it
    instance = re.compile(r"^(\s+)(" + "|".join(map(re.escape, roots)) + r")(\s)") if roots else None
    with open(out, "w") as handle:
        for module in below(modules, top):
            if module not in kept:
                continue
            first, last, _ = modules[module]
            for line in lines[first:last + 1]:
                if instance:
                    line = instance.sub(lambda match: match.group(1) + rtl_name(match.group(2)) + match.group(3), line)
                handle.write(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("--top", default="shn_hnf_top")
    commands = parser.add_mutually_exclusive_group(required=True)
    commands.add_argument("--groups", action="store_true",
                          help="the checks: name, module, cells and the paths boxed")
    commands.add_argument("--boxes", metavar="CHECK", help="RTL modules boxed in a check")
    commands.add_argument("--candidate", metavar="CHECK",
                          help="write the netlist of a check, its boxes left out, to --out")
    parser.add_argument("--out", metavar="FILE")
    args = parser.parse_args()

    modules, lines = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"error: {args.netlist} has no module {args.top}")
    groups = eq_groups(modules, args.top)

    if args.groups:
        for name, module, cells, boxed in groups:
            print(name, module, cells, " ".join(path for path, _ in boxed) or "-")
        return
    boxed = {name: boxed for name, _, _, boxed in groups}
    name = args.boxes or args.candidate
    if name not in boxed:
        sys.exit(f"error: no check named {name}")
    if args.boxes:
        print(" ".join(rtl_name(cell) for _, cell in boxed[name]))
        return
    if not args.out:
        parser.error("--candidate needs --out")
    write_candidate(modules, lines, args.top, boxed[name], args.out)


if __name__ == "__main__":
    main()
