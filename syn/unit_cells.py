#!/usr/bin/env python3
"""Cells, registers and area of each unit of a hierarchical cell report."""

import re
import sys
from collections import defaultdict

SEQUENTIAL = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF|ICG)")


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def read_report(path):
    modules = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            header = re.match(r"^=== (.+) ===$", line)
            if header and header.group(1) == "design hierarchy":
                current = None
                continue
            if header:
                current = {"cells": 0, "registers": 0, "area": 0.0, "children": []}
                modules[header.group(1)] = current
                continue
            row = re.match(r"^\s+(\d+)\s+(\S+)\s+(\S+)\s*$", line)
            if current is None or not row:
                continue
            count, area, name = int(row.group(1)), row.group(2), row.group(3)
            if area == "-":
                if name in ("ports", "submodules") or name.startswith("port"):
                    continue
                current["children"].extend([name] * count)
            elif name != "cells":
                current["cells"] += count
                current["area"] += float(area)
                if SEQUENTIAL.match(name):
                    current["registers"] += count
    return modules


def totals(modules, name):
    module = modules[name]
    result = [module["cells"], module["registers"], module["area"]]
    for child in module["children"]:
        if child not in modules:
            raise SystemExit(f"unit_cells: module {child} has no section in the report")
        sub = totals(modules, child)
        result = [a + b for a, b in zip(result, sub)]
    return result


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: unit_cells.py REPORT TOP")
    modules = read_report(sys.argv[1])
    top = sys.argv[2]
    if top not in modules:
        raise SystemExit(f"unit_cells: no section for {top}")
    units = defaultdict(lambda: [0, 0, 0.0, 0])
    own = modules[top]
    for child in own["children"]:
        sub = totals(modules, child)
        entry = units[base_name(child)]
        for index in range(3):
            entry[index] += sub[index]
        entry[3] += 1
    whole = totals(modules, top)
    print(f"{'unit':24s} {'copies':>6s} {'cells':>9s} {'registers':>9s} {'area um2':>10s}")
    for name, (cells, registers, area, copies) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{name:24s} {copies:6d} {cells:9d} {registers:9d} {area:10.1f}")
    print(f"{'top level glue':24s} {1:6d} {own['cells']:9d} {own['registers']:9d} {own['area']:10.1f}")
    print(f"{'total':24s} {'':6s} {whole[0]:9d} {whole[1]:9d} {whole[2]:10.1f}")


if __name__ == "__main__":
    main()
