#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : per-run table of the layout runs
# ============================================================================
import glob
import os
import re
import sys

work, runs = sys.argv[1], sys.argv[2:]
params = {}
for line in open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "pnr_runs.txt")):
    fields = line.split()
    if fields and not fields[0].startswith("#"):
        params[fields[0]] = " ".join(fields[1:])


# ----------------------------------------------------------------------------
# Wall time and peak memory over the finished steps of one run
# ----------------------------------------------------------------------------
# A step that was run again after a stop counts once, with its last log.
def effort(run):
    seconds, peak = 0.0, 0
    for log in glob.glob(os.path.join(work, "logs", "asap7", run, "base", "[1-6]_*.log")):
        if log.endswith(".tmp.log"):
            continue
        for line in open(log, errors="replace"):
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\S* .*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(memory))
    return seconds, peak


# ----------------------------------------------------------------------------
# Figures of one run, or the last step it reached
# ----------------------------------------------------------------------------
def figures(run):
    path = os.path.join(work, "reports", "asap7", run, "base", "mdc_signoff.txt")
    if not os.path.exists(path):
        logs = sorted(glob.glob(os.path.join(work, "logs", "asap7", run, "base", "[1-6]_*.log")))
        return None, re.sub(r"(\.tmp)?\.log$", "", os.path.basename(logs[-1])) if logs else "none"
    values = {}
    for line in open(path):
        fields = line.split()
        values[" ".join(fields[:-1])] = float(fields[-1])
    return values, None


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
slacks = ["SETUP WC", "HOLD WC", "SETUP BC", "HOLD BC"]
print(f"{'run':18s} {'module and parameters':32s} {'cells':>6s} {'area um2':>9s} "
      + " ".join(f"{s.lower():>9s}" for s in slacks)
      + f" {'setup tns':>10s} {'hold tns':>9s} {'DRC':>5s} {'routed':>7s} {'wall':>6s} {'peak GB':>7s}  result")
failed = 0
for run in runs:
    values, stage = figures(run)
    seconds, peak = effort(run)
    wall = f"{int(seconds // 3600)}:{int(seconds % 3600 // 60):02d}"
    if values is None:
        print(f"{run:18s} {params.get(run, ''):32s} no sign-off report, last step {stage}"
              f" after {wall} of finished steps")
        failed += 1
        continue
    ok = (all(values[s] >= 0 for s in slacks) and values["DRC"] == 0
          and values["UNROUTED"] == 0)
    failed += not ok
    setup_tns = min(values[f"TNS SETUP {c}"] for c in ("WC", "BC"))
    hold_tns = min(values[f"TNS HOLD {c}"] for c in ("WC", "BC"))
    routed = "yes" if values["UNROUTED"] == 0 else f"{int(values['UNROUTED'])} open"
    print(f"{run:18s} {params.get(run, ''):32s} {int(values['CELLS']):6d} {values['AREA']:9.1f} "
          + " ".join(f"{values[s]:9.1f}" for s in slacks)
          + f" {setup_tns:10.1f} {hold_tns:9.1f} {int(values['DRC']):5d} {routed:>7s} {wall:>6s}"
          + f" {peak / 1048576:7.1f}  {'pass' if ok else 'FAIL'}")
print()
print("slack in ps at 600 MHz, WC = slow corner, BC = fast corner, TNS the worse corner's,")
print("wall time (h:mm) and peak memory over the flow steps")
sys.exit(1 if failed else 0)
