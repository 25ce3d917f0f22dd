#!/usr/bin/env python3
# =============================================================================
# btp_cells.py : cell and macro counts per unit of a netlist
# =============================================================================

import collections
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*(\\?\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def parse(path):
    modules = collections.OrderedDict()
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            found = MODULE.match(line)
            if found:
                current = found.group(1).lstrip("\\")
                modules[current] = []
                continue
            found = INSTANCE.match(line)
            if current and found and found.group(1) not in KEYWORDS:
                modules[current].append((found.group(1).lstrip("\\"), found.group(2).lstrip("\\")))
    return modules


def expand(modules, name, memo):
    if name in memo:
        return memo[name]
    counts = collections.Counter()
    for cell, _ in modules.get(name, []):
        if cell in modules:
            counts.update(expand(modules, cell, memo))
        else:
            counts["macros" if cell.startswith("fakeram") else "cells"] += 1
    memo[name] = counts
    return counts


def main():
    modules = parse(sys.argv[1])
    top = "btp_top"
    if top not in modules:
        print(f"module {top} not found in {sys.argv[1]}")
        return 1
    memo = {}
    units = collections.defaultdict(collections.Counter)
    for cell, instance in modules[top]:
        unit = re.split(r"[./]", instance)[0]
        unit = unit if unit.startswith("u_") else "top"
        if cell in modules:
            units[unit].update(expand(modules, cell, memo))
        else:
            units[unit]["macros" if cell.startswith("fakeram") else "cells"] += 1
    total = collections.Counter()
    print(f"{'unit':12} {'cells':>10} {'macros':>7}")
    for unit in sorted(units):
        total.update(units[unit])
        print(f"{unit:12} {units[unit]['cells']:>10} {units[unit]['macros']:>7}")
    print(f"{'total':12} {total['cells']:>10} {total['macros']:>7}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
