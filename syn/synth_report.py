#!/usr/bin/env python3
"""Cells and area per module of a hierarchical synthesis, summed over instances, from synth_stat.txt."""
import re
import sys
from collections import defaultdict
from pathlib import Path

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s*(\d+)\s+(?:\S+\s+)?cells$")
AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.]+)$")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py WORK_DIR DESIGN_NICKNAME")
    work, nick = Path(sys.argv[1]), sys.argv[2]
    path = work / "reports" / "asap7" / nick / "base" / "synth_stat.txt"
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        sys.exit(f"{nick}: no synthesis statistics: {error}")

    # Modules are unique per instance, named unit$instance path
    cells = {}
    area = {}
    module = None
    for line in lines:
        if match := SECTION.match(line):
            module = None if " " in match.group(1) else match.group(1)
        elif module and module not in cells and (match := CELLS.match(line)):
            cells[module] = int(match.group(1))
        elif match := AREA.match(line):
            area[match.group(1)] = float(match.group(2))
    modules = list(cells)
    missing = [name for name in modules if name not in area]
    if not modules or missing:
        sys.exit(f"{nick}: synth_stat.txt has no cells or area for {missing or 'any module'}")

    units = defaultdict(lambda: [0, 0, 0.0])
    for name in modules:
        unit = units[name.split("$")[0].lstrip("\\")]
        unit[0] += 1
        unit[1] += cells[name]
        unit[2] += area[name]
    total_cells = sum(unit[1] for unit in units.values())
    total_area = sum(unit[2] for unit in units.values())

    print(f"{nick}: {total_cells} cells, {total_area:.0f} um2 after synthesis")
    print(f"{'module':24} {'instances':>9} {'cells':>10} {'area um2':>10} {'share':>6}")
    for name, (count, unit_cells, unit_area) in sorted(units.items(), key=lambda item: -item[1][2]):
        print(f"{name:24} {count:9} {unit_cells:10} {unit_area:10.0f} {100 * unit_area / total_area:5.1f}%")


if __name__ == "__main__":
    main()
