#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge and report RTL coverage
# ============================================================================
"""Merge the coverage files of a test run and report RTL coverage.

Usage: coverage.py BUILD_DIR

Every coverage file under BUILD_DIR is merged with verilator_coverage. Line
and branch points of the files in rtl/mdc.f are counted per source file over
all instances, after removing the lines of dv/coverage/exclusions.txt. The
run fails under the target on either figure, on an unhit cover property, on
an exclusion without a reason and without top-level coverage data.
"""

import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
FILE_LIST = "rtl/mdc.f"
EXCLUSIONS = "dv/coverage/exclusions.txt"


def read_exclusions(path):
    excluded = collections.defaultdict(set)
    errors = []
    if not os.path.exists(path):
        return excluded, errors
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
                errors.append(f"{path}:{number}: expected FILE LINES REASON")
                continue
            first, _, last = fields[1].partition("-")
            excluded[fields[0]].update(range(int(first), int(last or first) + 1))
    return excluded, errors


def read_points(path):
    points = collections.defaultdict(int)
    with open(path) as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            # Instances of one source line are merged
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""), fields.get("S", ""))
            points[key] += int(match.group(2))
    return points


def span_lines(span, line):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = sys.argv[1]
    # Test runs only, not the models of the mutant copies
    inputs = sorted(glob.glob(os.path.join(build, "unit", "*", "cov_*.dat")) +
                    glob.glob(os.path.join(build, "top", "cov_*.dat")))
    if not inputs:
        print(f"FAIL no coverage data under {build}")
        return 1

    merged = os.path.join(build, "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    excluded, errors = read_exclusions(EXCLUSIONS)
    with open(FILE_LIST) as handle:
        rtl_files = [text.strip() for text in handle if text.strip().endswith(".v")]

    # Lines and branch arms per file
    line_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = []
    for (name, line, _col, kind, comment, span), count in read_points(merged).items():
        if kind == "user":
            covers.append((name, line, comment, count))
            continue
        if name not in rtl_files:
            continue
        if kind == "line":
            for covered in span_lines(span, line) - excluded[name]:
                previous = line_hit[name].get(covered, True)
                line_hit[name][covered] = previous and count > 0
        elif kind == "branch" and line not in excluded[name]:
            branches[name][1] += 1
            branches[name][0] += count > 0

    # Report
    print(f"{'file':28} {'lines':>14} {'branches':>14}")
    total = [0, 0, 0, 0]
    # The top-level model compiles every file of the list
    if not any(os.sep + "top" + os.sep in path for path in inputs):
        errors.append("no top-level coverage data")
    for name in rtl_files:
        lines = line_hit.get(name)
        if lines is None and not branches[name][1]:
            # A file with procedural code must have coverage points
            with open(name) as handle:
                procedural = re.search(r"\b(always|initial)\b", handle.read())
            if procedural:
                errors.append(f"no coverage data for {name}")
            print(f"{os.path.basename(name):28} no coverage points")
            continue
        lines = lines or {}
        hit = sum(lines.values())
        taken, arms = branches[name]
        total = [total[0] + hit, total[1] + len(lines), total[2] + taken, total[3] + arms]
        print(f"{os.path.basename(name):28} {hit:5}/{len(lines):<5} {percent(hit, len(lines)):5.1f}% "
              f"{taken:5}/{arms:<5} {percent(taken, arms):5.1f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':28} {total[0]:5}/{total[1]:<5} {line_pct:5.1f}% "
          f"{total[2]:5}/{total[3]:<5} {branch_pct:5.1f}%")
    print(f"excluded lines: {sum(len(lines) for lines in excluded.values())} "
          f"({EXCLUSIONS}), merged from {len(inputs)} runs")

    unhit = [cover for cover in sorted(covers) if cover[3] == 0]
    print(f"cover properties: {len(covers) - len(unhit)} of {len(covers)} hit")
    for name, line, comment, _count in unhit:
        print(f"    not hit: {name}:{line} {comment}")

    for error in errors:
        print(f"ERROR {error}")
    ok = not errors and not unhit and line_pct >= TARGET and branch_pct >= TARGET
    print(f"{'PASS' if ok else 'FAIL'} coverage, target {TARGET:.0f}% of lines and branches")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
