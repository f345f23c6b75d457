#!/usr/bin/env python3
# ==============================================================================
# unit_area.py : cells and registers per unit from gatesyn's cell usage
# ==============================================================================
"""Rolls the per-module sections of gatesyn's report_cell_usage up the kept
hierarchy and prints one row per module kind, with its instance count and the
cells, registers and macros of all its instances, submodules included. Fails
on a report without module sections or with a submodule it cannot find."""

import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
CELL = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3,}(\S+)$")
REGISTER = re.compile(r"^(DFF|SDF|DHL|DLL)")
MACRO = re.compile(r"^fake(ram|regfile)")
VARIANT = re.compile(r"(__[0-9a-f]+)?(\$\d+)?$")


def parse(path):
    modules = {}
    current = None
    for line in open(path, encoding="utf-8"):
        line = line.rstrip("\n")
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            current = None if name == "design hierarchy" else name.lstrip("\\")
            if current is not None:
                modules[current] = {"cells": None, "registers": 0, "macros": 0, "subs": {}}
            continue
        if current is None:
            continue
        module = modules[current]
        match = CELLS.match(line)
        if match:
            module["cells"] = int(match.group(1))
            continue
        match = SUBMODULE.match(line)
        if match:
            module["subs"][match.group(2).lstrip("\\")] = int(match.group(1))
            continue
        match = CELL.match(line)
        if match:
            count, cell = int(match.group(1)), match.group(2)
            if REGISTER.match(cell):
                module["registers"] += count
            elif MACRO.match(cell):
                module["macros"] += count
    return modules


def rolled(modules, name, memo):
    if name in memo:
        return memo[name]
    if name not in modules:
        raise KeyError(name)
    module = modules[name]
    total = [module["cells"], module["registers"], module["macros"]]
    for sub, count in module["subs"].items():
        sub_total = rolled(modules, sub, memo)
        for i in range(3):
            total[i] += count * sub_total[i]
    memo[name] = total
    return total


def instances(modules, top):
    counts = {top: 1}
    order = [top]
    for name in order:
        for sub, count in modules[name]["subs"].items():
            if sub not in counts:
                order.append(sub)
                counts[sub] = 0
    # Modules are visited parents first, so each count is final when it is used
    for name in order:
        for sub, count in modules[name]["subs"].items():
            counts[sub] += counts[name] * count
    return counts


def main(path, top):
    modules = parse(path)
    if not modules or top not in modules:
        print(f"FAIL unit area: no section for {top} in {path}")
        return 1
    if any(module["cells"] is None for module in modules.values()):
        print(f"FAIL unit area: a module section without a cell count in {path}")
        return 1
    memo = {}
    try:
        rolled(modules, top, memo)
    except KeyError as error:
        print(f"FAIL unit area: submodule {error} has no section")
        return 1
    counts = instances(modules, top)

    # Variants by parameters (m__hash) and by place (m$1) count as one kind
    kinds = {}
    for name, count in counts.items():
        kind = VARIANT.sub("", name)
        total = kinds.setdefault(kind, [0, 0, 0, 0])
        total[0] += count
        for i in range(3):
            total[i + 1] += count * memo[name][i]
    print(f"{'module':28} {'instances':>9} {'cells':>10} {'registers':>10} {'macros':>7}")
    for kind in sorted(kinds, key=lambda k: -kinds[k][1]):
        count, cells, registers, macros = kinds[kind]
        print(f"{kind:28} {count:9d} {cells:10d} {registers:10d} {macros:7d}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: unit_area.py AREA_REPORT TOP")
    sys.exit(main(sys.argv[1], sys.argv[2]))
