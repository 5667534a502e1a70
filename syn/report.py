#!/usr/bin/env python3
# ============================================================================
# report.py : worst slack and cell count per unit
# ============================================================================
import re
import sys
from collections import defaultdict

lines = open(sys.argv[1]).read().splitlines()


# ----------------------------------------------------------------------------
# Unit of a pin or a leaf instance
# ----------------------------------------------------------------------------
# A unit is a hierarchical instance kept by synthesis. Generate indices are
# folded, so the sixteen per-bank instances of a channel, and both channels,
# share one row.
def unit_of(path):
    return re.sub(r"\\?\[\d+\\?\]", "[*]", path) if path else "(top)"


def parent(path, levels):
    parts = path.split("/")
    return "/".join(parts[:-levels]) if len(parts) > levels else ""


# ----------------------------------------------------------------------------
# Endpoints and cells
# ----------------------------------------------------------------------------
worst = {}
instances = defaultdict(set)
cells = defaultdict(int)
expected = None
for line in lines:
    fields = line.split()
    if not fields:
        continue
    if fields[0] == "ENDPOINT":
        if len(fields) != 4:
            sys.exit(f"unparsed endpoint line: {line}")
        start, end, slack = fields[1], fields[2], float(fields[3])
        # A pin's unit is the instance above its cell
        unit = unit_of(parent(end, 2)) if "/" in end else "(output ports)"
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start, end)
    elif fields[0] == "CELLS":
        if len(fields) != 3:
            sys.exit(f"unparsed cell line: {line}")
        unit = unit_of(fields[1] if fields[1] != "." else "")
        instances[unit].add(fields[1])
        cells[unit] += int(fields[2])
    elif fields[0] == "ENDPOINTS":
        expected = int(fields[1])

if expected is None or not worst or not cells:
    sys.exit("timing report is missing its endpoint or cell section")
if expected != sum(1 for line in lines if line.startswith("ENDPOINT ")):
    sys.exit("endpoint count does not match the timing report")

wns = re.search(r"^wns\s+(?:max\s+)?(-?[\d.]+)", "\n".join(lines), re.M)
tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", "\n".join(lines), re.M)
if not wns or not tns:
    sys.exit("timing report is missing its WNS or TNS line")

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
units = sorted(set(worst) | set(cells), key=lambda u: worst.get(u, (1e9,))[0])
print(f"{'unit':48s} {'inst':>4s} {'cells':>8s} {'slack (ps)':>10s}  worst path")
for unit in units:
    slack, start, end = worst.get(unit, (None, "", ""))
    figure = f"{slack:10.1f}" if slack is not None else f"{'-':>10s}"
    path = f"{start} -> {end}" if slack is not None else ""
    count = f"{len(instances[unit]):4d} {cells[unit]:8d}" if unit in cells else f"{'-':>4s} {'-':>8s}"
    print(f"{unit:48s} {count} {figure}  {path}")
print()
print(f"endpoints {expected}, cells {sum(cells.values())}, "
      f"WNS {float(wns.group(1)):.1f} ps, TNS {float(tns.group(1)):.1f} ps "
      f"(slow corner, 600 MHz)")
