#!/usr/bin/env python3
# =============================================================================
# cell_units.py : cells and macros by unit from the Yosys report
# =============================================================================

import argparse
import re
import sys

HEADER = "=== design hierarchy ==="
ROW = re.compile(r"^\s*(\d+)\s+\S+(\s+)(\S+)$")
MODULE = re.compile(r"^=== (\S+) ===$")
MACRO = re.compile(r"^\s+(\d+)\s+\S+\s+(fake\S+)$")


def instance_path(module):
    # Modules are named type$top.instance.path by the reader
    if "$" not in module:
        return module
    path = module.split("$", 1)[1]
    return path.split(".", 1)[1] if "." in path else path


def read_report(lines):
    start = None
    for number, line in enumerate(lines):
        if line.strip() == HEADER:
            start = number
    if start is None:
        sys.exit("cell_units.py: no design hierarchy section")

    rows = []
    for line in lines[start + 1:]:
        if line.strip().startswith("+") and rows:
            break
        match = ROW.match(line)
        if match:
            rows.append((match.start(3), int(match.group(1)), match.group(3)))
    if not rows:
        sys.exit("cell_units.py: design hierarchy section has no rows")

    macros = {}
    module = None
    for line in lines[:start]:
        match = MODULE.match(line.strip())
        if match:
            module = match.group(1)
            continue
        match = MACRO.match(line)
        if match and module:
            macros.setdefault(module, {})
            macros[module][match.group(2)] = int(match.group(1))
    return rows, macros


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--depth", type=int, default=1,
                        help="hierarchy level that names a unit, 0 below the top")
    args = parser.parse_args()

    with open(args.report) as handle:
        lines = handle.read().splitlines()
    rows, macros = read_report(lines)

    # The top row holds the total and every other row its local count, at
    # level 0 for the top's children. A unit sums its subtree, and the top
    # keeps what is left.
    total = rows[0][1]
    top = rows[0][2]
    body = rows[1:]
    base = min(indent for indent, _, _ in body) if body else 0
    step = min((indent - base for indent, _, _ in body if indent > base), default=2)
    units = {top: {"cells": total - sum(count for _, count, _ in body), "macros": {}}}
    order = [top]
    stack = []
    for indent, count, module in body:
        level = (indent - base) // step
        del stack[level:]
        stack.append(module)
        unit = stack[min(level, args.depth)]
        if unit not in units:
            units[unit] = {"cells": 0, "macros": {}}
            order.append(unit)
        units[unit]["cells"] += count
        for kind, number in macros.get(module, {}).items():
            units[unit]["macros"][kind] = units[unit]["macros"].get(kind, 0) + number

    print(f"{'unit':40s} {'cells':>8s} {'share':>6s}  macros")
    for unit in order:
        entry = units[unit]
        kinds = ", ".join(f"{n} {k}" for k, n in sorted(entry["macros"].items()))
        share = 100.0 * entry["cells"] / total
        print(f"{instance_path(unit):40s} {entry['cells']:8d} {share:5.1f}%  {kinds}")
    summed = sum(entry["cells"] for entry in units.values())
    if summed != total:
        sys.exit(f"cell_units.py: units sum to {summed}, report total is {total}")
    print(f"{'total':40s} {total:8d}")


if __name__ == "__main__":
    main()
