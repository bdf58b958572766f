#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL coverage figures and cover point checks
# =============================================================================

import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90

UNITS = [
    ("axi_port", r"pdc_axi_port"),
    ("map_arb", r"pdc_map_arb"),
    ("sched", r"pdc_sched"),
    ("timing", r"pdc_timing"),
    ("maint", r"pdc_maint"),
    ("datapath", r"pdc_datapath"),
    ("dfi", r"pdc_dfi"),
    ("csr", r"pdc_csr"),
    ("lib", r"lib/"),
    ("top", r"pdc_top|pdc_pkg"),
]


# -----------------------------------------------------------------------------
# Data file
# -----------------------------------------------------------------------------

def read_points(path):
    """Sums the points of one data file over instances, keyed by position."""
    points = collections.defaultdict(int)
    lines = {}
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            where = fields.get("f", "")
            if "/rtl/" not in where:
                continue
            source = "rtl/" + where.split("/rtl/", 1)[1]
            kind = fields["t"]
            if kind == "line" and fields.get("o") == "case":
                kind = "branch"
            key = (source, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
            lines[key] = expand(fields.get("S", fields["l"]))
    return points, lines


def expand(span):
    numbers = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


# -----------------------------------------------------------------------------
# Exclusions and cover point list
# -----------------------------------------------------------------------------

def read_table(path, columns):
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split(None, columns - 1)
            if len(fields) < columns:
                sys.exit(f"{path}:{number}: expected {columns} columns")
            rows.append([field.strip() for field in fields])
    return rows


def stale(exclusion):
    """An exclusion whose first line no longer holds its token has moved."""
    where, span, token, _ = exclusion
    first = min(expand(span))
    try:
        with open(where) as source:
            text = source.read().splitlines()
    except OSError:
        return True
    return first > len(text) or token not in text[first - 1]


def excluded(exclusions, source, line):
    for where, span, _, _ in exclusions:
        if where == source and line in expand(span):
            return True
    return False


def unit_of(source):
    for unit, pattern in UNITS:
        if re.search(pattern, source):
            return unit
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Compared in integers, so a figure just below the target never rounds up
def meets_target(hit, total):
    return total > 0 and hit * 100 >= total * TARGET


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--detail", action="store_true")
    parser.add_argument("--missed", action="store_true")
    args = parser.parse_args()

    points, spans = read_points(args.data)
    exclusions = read_table(args.exclude, 4)
    scenarios = read_table(args.points, 3)
    checks = []

    for exclusion in exclusions:
        if stale(exclusion):
            checks.append((False, f"exclusion {exclusion[0]} {exclusion[1]} no longer holds {exclusion[2]}"))

    # Runs and builds. A known failure is left out without failing the
    # report, and every passing run must have left its data file.
    data_dir = os.path.join(os.path.dirname(args.data), "data")
    runs = collections.Counter()
    for result in sorted(glob.glob(os.path.join(args.runs, "*"))):
        with open(result) as text:
            status = text.read().split()
        if result.endswith(".fail"):
            checks.append((False, f"build {status[2]}"))
            continue
        if not status or status[0] not in ("PASS", "FAIL", "KNOWN"):
            checks.append((False, f"run record {result} unparsed"))
            continue
        runs[status[0]] += 1
        if status[0] != "PASS":
            print("  ".join(status))
            continue
        name = os.path.basename(result)
        if name.endswith(".unit"):
            data = "unit__" + name[:-5] + ".dat"
        else:
            data = "top__" + name[:-4] + ".dat"
        if not os.path.exists(os.path.join(data_dir, data)):
            checks.append((False, f"data file {data} of a passing run"))
    print(f"runs merged: {runs['PASS']}, failed: {runs['FAIL']}, known failing: {runs['KNOWN']}")
    checks.append((runs["FAIL"] == 0 and runs["PASS"] > 0, "every run passed and merged"))

    # Lines and branches per unit
    line_hits = collections.defaultdict(int)
    branches = collections.defaultdict(lambda: [0, 0])
    lines = collections.defaultdict(lambda: [0, 0])
    covers = {}
    for key, count in points.items():
        source, line, _, kind, name = key
        if kind == "user":
            covers[name] = (source, line, covers.get(name, (0, 0, 0))[2] + count)
            continue
        if excluded(exclusions, source, line):
            continue
        for spanned in spans[key]:
            if not excluded(exclusions, source, spanned):
                line_hits[(source, spanned)] = max(line_hits[(source, spanned)], count)
        if kind == "branch":
            branches[unit_of(source)][0] += count > 0
            branches[unit_of(source)][1] += 1
        if args.missed and count == 0:
            print(f"missed {kind:<6} {name:<6} {source}:{line}")
    for (source, _), count in line_hits.items():
        lines[unit_of(source)][0] += count > 0
        lines[unit_of(source)][1] += 1

    print(f"\n{'unit':<10} {'lines':>16} {'branches':>16}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit in [name for name, _ in UNITS] + ["other"]:
        if unit not in lines:
            continue
        line_pair, branch_pair = lines[unit], branches[unit]
        for index in range(2):
            total_lines[index] += line_pair[index]
            total_branches[index] += branch_pair[index]
        print(f"{unit:<10} {line_pair[0]:>5}/{line_pair[1]:<5} {percent(*line_pair):5.1f}%"
              f" {branch_pair[0]:>5}/{branch_pair[1]:<5} {percent(*branch_pair):5.1f}%")
    print(f"{'total':<10} {total_lines[0]:>5}/{total_lines[1]:<5} {percent(*total_lines):5.1f}%"
          f" {total_branches[0]:>5}/{total_branches[1]:<5} {percent(*total_branches):5.1f}%")
    checks.append((meets_target(*total_lines), f"line coverage {percent(*total_lines):.1f}% of {TARGET}%"))
    checks.append((meets_target(*total_branches),
                   f"branch coverage {percent(*total_branches):.1f}% of {TARGET}%"))

    # RTL cover properties
    per_run = {}
    if args.detail:
        for data in sorted(glob.glob(os.path.join(data_dir, "*.dat"))):
            per_run[os.path.basename(data)[:-4]] = read_points(data)[0]
    print("\nRTL cover properties")
    for name, (source, line, count) in sorted(covers.items(), key=lambda item: item[1][:2]):
        checks.append((count > 0, f"cover {name}"))
        print(f"  {count:>9}  {name:<28} {source}:{line}")
        if args.detail:
            hits = [run for run, run_points in per_run.items()
                    if any(key[4] == name and value for key, value in run_points.items())]
            print(f"             {len(hits)} runs: {' '.join(hits[:4])}")

    # Scenario cover points, each in the run named for it
    print("\nScenario cover points")
    for scenario, name, run in scenarios:
        prefix = "unit__" if run.startswith("unit-") else "top__"
        data = os.path.join(data_dir, prefix + run.replace("/", "__") + ".dat")
        if name not in covers:
            result, seen = False, "no such cover property"
        elif not os.path.exists(data):
            result, seen = False, "run has no data"
        else:
            run_points, _ = read_points(data)
            count = sum(value for key, value in run_points.items() if key[4] == name)
            result, seen = count > 0, f"{count} in {run}"
        checks.append((result, f"scenario {scenario}"))
        print(f"  {'PASS' if result else 'FAIL'}  {scenario:<24} {name:<28} {seen}")

    print()
    for result, text in checks:
        if not result:
            print(f"FAIL  {text}")
    passed = sum(result for result, _ in checks)
    print(f"coverage: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
