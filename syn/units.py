#!/usr/bin/env python3
"""Per-unit cells, flops, macros, area and worst slack of one synthesis run."""
import re
import sys
from collections import defaultdict

stat_path, timing_path = sys.argv[1], sys.argv[2]


def unit_of(path):
    """Name the top-level unit an instance path or module path belongs to."""
    match = re.search(r"clm_lmac\.(u_\w+)", path) or re.match(r"(u_\w+)", path)
    return match.group(1) if match else "top"


# Sum local counts per unit from the hierarchical statistics
cells = defaultdict(int)
flops = defaultdict(int)
macros = defaultdict(int)
area = defaultdict(float)
unit = None
for line in open(stat_path):
    header = re.match(r"=== (.+) ===", line)
    if header:
        unit = None if " " in header.group(1) else unit_of(header.group(1))
        continue
    if unit is None:
        continue
    row = re.match(r"\s+(\d+)\s+(\d[\d.E+-]*)\s+(\S+)$", line)
    if row:
        count, cell_area, cell = int(row.group(1)), float(row.group(2)), row.group(3)
        if cell == "cells":
            continue
        cells[unit] += count
        area[unit] += cell_area
        if cell.startswith("DFF"):
            flops[unit] += count
        if cell.startswith("fake"):
            macros[unit] += count

# Take the worst slack per unit from the endpoint list
slack = {}
last = None
in_list = False
for line in open(timing_path):
    if line.startswith("Endpoint"):
        in_list = True
        continue
    if in_list and not line.strip():
        break
    if in_list and line.strip() and not line.startswith("-"):
        fields = line.split()
        name = unit_of(fields[0])
        value = float(fields[-2] if fields[-1] in ("(VIOLATED)", "(MET)") else fields[-1])
        slack[name] = min(slack.get(name, value), value)
        last = value

print("| unit | cells | flops | macros | area (um2) | worst slack (ps) |")
print("|---|---|---|---|---|---|")
for name in sorted(cells, key=lambda n: -area[n]):
    worst = f"{slack[name]:.0f}" if name in slack else f"above {last:.0f}"
    print(f"| {name} | {cells[name]:,} | {flops[name]:,} | {macros[name]} | {area[name]:,.0f} | {worst} |")
print(f"| total | {sum(cells.values()):,} | {sum(flops.values()):,} | {sum(macros.values())} "
      f"| {sum(area.values()):,.0f} | {min(slack.values()):.0f} |")
