#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : per-run table of the layout runs
# ============================================================================
import glob
import os
import sys

work, runs = sys.argv[1], sys.argv[2:]
params = {}
for line in open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "pnr_runs.txt")):
    fields = line.split()
    if fields and not fields[0].startswith("#"):
        params[fields[0]] = " ".join(fields[1:])


# ----------------------------------------------------------------------------
# Figures of one run, or the last stage it reached
# ----------------------------------------------------------------------------
def figures(run):
    path = os.path.join(work, "reports", "asap7", run, "base", "mdc_signoff.txt")
    if not os.path.exists(path):
        logs = sorted(glob.glob(os.path.join(work, "logs", "asap7", run, "base", "[1-6]_*.log")))
        return None, os.path.basename(logs[-1])[:-4] if logs else "not started"
    values = {}
    for line in open(path):
        fields = line.split()
        values[" ".join(fields[:-1])] = float(fields[-1])
    return values, None


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
slacks = ["SETUP WC", "HOLD WC", "SETUP BC", "HOLD BC"]
print(f"{'run':24s} {'module and parameters':36s} {'cells':>7s} {'area um2':>9s} "
      + " ".join(f"{s.lower():>9s}" for s in slacks) + f" {'DRC':>5s} {'routed':>7s}  result")
failed = 0
for run in runs:
    values, stage = figures(run)
    if values is None:
        print(f"{run:24s} {params.get(run, ''):36s} no sign-off report, last stage {stage}")
        failed += 1
        continue
    ok = (all(values[s] >= 0 for s in slacks) and values["DRC"] == 0
          and values["UNROUTED"] == 0)
    failed += not ok
    routed = "yes" if values["UNROUTED"] == 0 else f"{int(values['UNROUTED'])} open"
    print(f"{run:24s} {params.get(run, ''):36s} {int(values['CELLS']):7d} {values['AREA']:9.1f} "
          + " ".join(f"{values[s]:9.1f}" for s in slacks)
          + f" {int(values['DRC']):5d} {routed:>7s}  {'pass' if ok else 'FAIL'}")
print()
print("slack in ps at 600 MHz, WC = slow corner, BC = fast corner")
sys.exit(1 if failed else 0)
