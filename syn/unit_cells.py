#!/usr/bin/env python3
"""Cells and registers per unit of a hierarchical gate-level netlist."""

import argparse
import re
import sys
from collections import Counter, defaultdict

KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1", "tri"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")


def parse(path):
    """Return {module: Counter(type -> count)} and {module: [(instance, type)]}."""
    cells = defaultdict(Counter)
    children = defaultdict(list)
    module = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                module = match.group(1).lstrip("\\")
                cells[module]
                continue
            if module is None:
                continue
            if line.strip().startswith("endmodule"):
                module = None
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                children[module].append((match.group(2).lstrip("\\"), match.group(1)))
    return cells, children


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("--depth", type=int, default=2, help="levels of instances listed")
    parser.add_argument("--register", default=r"^(DFF|SDF|ASYNC_DFF)", help="pattern of register cells")
    parser.add_argument("--macro", default=r"^fakeram", help="pattern of macro cells")
    args = parser.parse_args()

    defined, children = parse(args.netlist)
    modules = set(defined)
    register = re.compile(args.register)
    macro = re.compile(args.macro)
    if args.top not in modules:
        sys.exit(f"unit_cells: top {args.top} not found in {args.netlist}")

    # Sum the cells below each module once
    totals = {}

    def total(module):
        if module in totals:
            return totals[module]
        count = Counter()
        for _, kind in children.get(module, []):
            if kind in modules:
                count.update(total(kind))
            elif macro.search(kind):
                count["macros"] += 1
            else:
                count["cells"] += 1
                if register.search(kind):
                    count["registers"] += 1
        totals[module] = count
        return count

    rows = []

    def walk(module, name, level):
        count = total(module)
        rows.append((level, name, module, count["cells"], count["registers"], count["macros"]))
        if level >= args.depth:
            return
        subunits = [(inst, kind) for inst, kind in children.get(module, []) if kind in modules]
        subunits.sort(key=lambda item: -total(item[1])["cells"])
        for inst, kind in subunits:
            walk(kind, inst, level + 1)

    walk(args.top, args.top, 0)

    print(f"{'Instance':44} {'Module':28} {'Cells':>9} {'Registers':>10} {'Macros':>7}")
    for level, name, module, cell_count, register_count, macro_count in rows:
        label = "  " * level + name
        print(f"{label:44} {module[:28]:28} {cell_count:9d} {register_count:10d} {macro_count:7d}")


if __name__ == "__main__":
    main()
