#!/usr/bin/env python3
"""Worst-path table from the path lists that syn/report_timing.tcl writes."""

import csv
import sys
from pathlib import Path

ROWS = 10
DATA = "core_clock"
ASYNC = "asynchronous"


def read_paths(path):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows or "group" not in rows[0]:
        sys.exit(f"{path}: no timing paths or no path group column, the report is broken")
    for row in rows:
        for key in ("arrival", "required", "slack"):
            row[key] = float(row[key])
    groups = {}
    for row in sorted(rows, key=lambda row: row["slack"]):
        groups.setdefault(row["group"], []).append(row)
    if DATA not in groups:
        sys.exit(f"{path}: no path on data pins, the report is broken")
    return groups


def summary(rows):
    violations = [row for row in rows if row["slack"] < 0]
    total = sum(row["slack"] for row in violations)
    return (f"worst slack {rows[0]['slack']:.1f} ps, "
            f"{len(violations)} failing endpoints, total {total:.1f} ps")


def table(title, groups):
    rows = groups[DATA]
    print(f"{title}, data pins: {summary(rows)}")
    start_width = max(len("startpoint"), *(len(row["startpoint"]) for row in rows[:ROWS]))
    end_width = max(len("endpoint"), *(len(row["endpoint"]) for row in rows[:ROWS]))
    print(f"  {'startpoint':{start_width}}  {'endpoint':{end_width}}  "
          f"{'arrival':>8}  {'required':>8}  {'slack':>8}")
    for row in rows[:ROWS]:
        print(f"  {row['startpoint']:{start_width}}  {row['endpoint']:{end_width}}  "
              f"{row['arrival']:8.1f}  {row['required']:8.1f}  {row['slack']:8.1f}")
    if ASYNC in groups:
        print(f"{title}, asynchronous set and reset pins: {summary(groups[ASYNC])}")
    else:
        print(f"{title}, asynchronous set and reset pins: none")


report_dir = Path(sys.argv[1])
table("setup at WC", read_paths(report_dir / "setup_wc.tsv"))
print()
table("hold at BC, before hold repair", read_paths(report_dir / "hold_bc.tsv"))
