#!/usr/bin/env python3
# ============================================================================
# report.py : worst slack and cell count per unit
# ============================================================================
import re
import sys
from collections import defaultdict

work = sys.argv[1]
worst = {}
for line in open(f"{work}/timing.txt"):
    fields = line.split()
    if len(fields) >= 4 and re.match(r"^-?\d+(\.\d+)?$", fields[-1]) and "/" in fields[0]:
        unit = "/".join(fields[0].split("/")[:2])
        slack = float(fields[-1])
        worst[unit] = min(slack, worst.get(unit, slack))
if not worst:
    sys.exit("no endpoint lines found in timing report")

cells = defaultdict(int)
stat = open(f"{work}/reports/asap7/mdc_top/base/synth_stat.txt").read()
for module, count in re.findall(r"=== (\S+) ===.*?Number of cells:?\s+(\d+)", stat, re.S):
    cells[module] += int(count)

print(f"{'unit':40s} {'worst slack (ps)':>16s}")
for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
    print(f"{unit:40s} {slack:16.1f}")
print()
print(f"{'module':40s} {'cells':>10s}")
for module, count in sorted(cells.items(), key=lambda item: -item[1]):
    print(f"{module:40s} {count:10d}")
