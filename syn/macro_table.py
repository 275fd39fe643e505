#!/usr/bin/env python3
"""usage: macro_table.py NETLIST LIBERTY..

Banks of one RAM are counted together. Macro bits come from the macro names
(NAME_DEPTHxWIDTH) and areas from their Liberty cells.
"""

import collections
import gzip
import re
import sys

MACRO = re.compile(r"^\s*(fake\w+_(\d+)x(\d+))\s+\\?(\S+)\s*\(")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_AREA = re.compile(r"^\s*area\s*:\s*([0-9.]+)")


def read_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as handle:
            for line in handle:
                found = LIB_CELL.match(line)
                if found:
                    cell = found.group(1)
                    continue
                found = LIB_AREA.match(line)
                if found and cell and cell not in areas:
                    areas[cell] = float(found.group(1))
    return areas


def memory_of(instance):
    # the RAM wrapper's path, without the bank and macro tiling below it
    path = re.split(r"\.(?:gen_macro|u_array)\.", instance)[0]
    path = re.sub(r"\.?gen_bank\[\d+\]", "", path)
    path = re.sub(r"\.u_ram$", "", path)
    return path or "(top)"


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__.strip().splitlines()[0])
    areas = read_areas(sys.argv[2:])
    counts = collections.defaultdict(collections.Counter)
    shapes = {}
    with open(sys.argv[1]) as handle:
        for line in handle:
            found = MACRO.match(line)
            if not found:
                continue
            cell, depth, width, instance = found.groups()
            shapes[cell] = int(depth) * int(width)
            counts[memory_of(instance)][cell] += 1

    total = collections.Counter()
    rows = []
    for memory in sorted(counts):
        macros = counts[memory]
        bits = sum(shapes[cell] * n for cell, n in macros.items())
        area = sum(areas.get(cell, 0.0) * n for cell, n in macros.items())
        kinds = ", ".join(f"{n} x {cell}" for cell, n in sorted(macros.items()))
        rows.append((memory, kinds, bits, area))
        total.update(macros)

    width = max([len(r[0]) for r in rows] + [6])
    print(f"{'memory':<{width}}  {'macros':<28} {'macro bits':>11} {'area um2':>11}")
    for memory, kinds, bits, area in rows:
        print(f"{memory:<{width}}  {kinds:<28} {bits:>11,} {area:>11,.1f}")
    for cell, n in sorted(total.items()):
        missing = "" if cell in areas else " (no Liberty area)"
        print(f"total {cell}: {n}, {n * shapes[cell]:,} bits, {n * areas.get(cell, 0.0):,.1f} um2{missing}")
    print(f"total macros: {sum(total.values())}, {sum(r[2] for r in rows):,} bits, "
          f"{sum(r[3] for r in rows):,.1f} um2")


if __name__ == "__main__":
    main()
