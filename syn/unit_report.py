#!/usr/bin/env python3
"""Cells, area, macros and registers by unit, and the largest register arrays."""
import collections
import os
import re
import sys

CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)$")
INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_]\S*)\s+\($")
MACRO = re.compile(r"^fake")
ARRAYS_SHOWN = 15


def unit_of(path):
    for part in re.split(r"[./]", path):
        name = re.sub(r"\[.*$", "", part)
        if name.startswith("u_"):
            return "gg_" + name[2:]
    return "gg_top"


def read_cell_areas(path):
    areas = {}
    with open(path) as handle:
        for line in handle:
            match = CELL_LINE.match(line)
            if match and match.group(3) != "cells":
                areas[match.group(3)] = float(match.group(2)) / int(match.group(1))
    if not areas:
        sys.exit(f"unit_report: no cells in {path}")
    return areas


def read_netlist(path, areas):
    units = collections.defaultdict(lambda: {"cells": 0, "area": 0.0, "macros": 0})
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if not match or match.group(1) == "module":
                continue
            cell = match.group(1)
            if cell not in areas:
                sys.exit(f"unit_report: cell {cell} of the netlist is not in cells.txt")
            entry = units[unit_of(match.group(2).lstrip("\\"))]
            entry["cells"] += 1
            entry["area"] += areas[cell]
            entry["macros"] += 1 if MACRO.match(cell) else 0
    return units


def read_registers(path):
    """Kept register bits by unit, and by array with the port index of a unit folded."""
    by_unit = collections.Counter()
    by_array = collections.Counter()
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 2:
                sys.exit(f"unit_report: unparsed line in {path}: {line.strip()}")
            if fields[1] != "kept":
                continue
            by_unit[unit_of(fields[0])] += 1
            array = re.sub(r"(\[[^\]]*\])+$", "", fields[0])
            by_array[re.sub(r"^(g_\w+)\[\d+\]", r"\1[*]", array)] += 1
    return by_unit, by_array


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_report.py SYNTH_DIR")
    folder = sys.argv[1]
    for name in ("registers.txt", "cells.txt", "gg_top.v"):
        if not os.path.isfile(os.path.join(folder, name)):
            sys.exit(f"unit_report: {folder}/{name} is missing")

    areas = read_cell_areas(os.path.join(folder, "cells.txt"))
    units = read_netlist(os.path.join(folder, "gg_top.v"), areas)
    registers, arrays = read_registers(os.path.join(folder, "registers.txt"))

    lines = [f"{'unit':10} {'cells':>9} {'area um2':>10} {'macros':>7} {'registers':>10}"]
    for unit in sorted(units, key=lambda name: -units[name]["area"]):
        entry = units[unit]
        lines.append(f"{unit:10} {entry['cells']:9d} {entry['area']:10.0f} {entry['macros']:7d} "
                     f"{registers.get(unit, 0):10d}")
    lines.append(f"{'total':10} {sum(e['cells'] for e in units.values()):9d} "
                 f"{sum(e['area'] for e in units.values()):10.0f} "
                 f"{sum(e['macros'] for e in units.values()):7d} {sum(registers.values()):10d}")
    lines.append("")
    lines.append("largest register arrays (bits, [*] summed over ports)")
    for array, bits in arrays.most_common(ARRAYS_SHOWN):
        lines.append(f"{bits:9d}  {array}")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "units.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
