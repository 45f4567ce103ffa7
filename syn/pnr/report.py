#!/usr/bin/env python3
"""Sign-off figures of each laid-out unit from the flow's reports and logs."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CELL_TYPES = (
    "Fill cell",
    "Tap cell",
    "Tie cell",
    "Antenna cell",
    "Macro",
    "Buffer",
    "Clock buffer",
    "Timing Repair Buffer",
    "Inverter",
    "Clock inverter",
    "Timing Repair inverter",
    "Sequential cell",
    "Multi-Input combinational cell",
    "Total",
)
CELL_LINE = re.compile(r"  (.+?)\s+(\d+)\s+([\d.]+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.")
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
SUMMARY_LINE = re.compile(r"^(?:slack (setup|hold) (\w+) (-?\d+\.\d+)|unrouted nets (\d+))$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def cell_usage(log):
    """Last cell type table of the final report as type -> (count, area)."""
    lines = read(log).split("\n")
    starts = [i for i, line in enumerate(lines) if line.startswith("Cell type report:")]
    if not starts:
        raise ReportError(f"no cell type report in {log}")
    cells = {}
    for line in lines[starts[-1] + 1:]:
        if not line.startswith("  "):
            break
        match = CELL_LINE.match(line)
        if not match or match.group(1) not in CELL_TYPES:
            raise ReportError(f"unparsed cell type line in {log}: {line}")
        cells[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    if "Total" not in cells:
        raise ReportError(f"no total in the cell type report of {log}")
    return cells


def summary(path):
    slack = {}
    unrouted = None
    for line in read(path).split("\n"):
        if not line:
            continue
        match = SUMMARY_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line}")
        if match.group(4) is not None:
            unrouted = int(match.group(4))
        else:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise ReportError(f"no {check} slack at the {corner} corner in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return slack, unrouted


def drc_violations(logs, reports):
    """Violations after the last router iteration, checked against the router's report."""
    counts = VIOLATIONS.findall(read(logs / "5_2_route.log"))
    if not counts:
        raise ReportError(f"no violation count in {logs / '5_2_route.log'}")
    count = int(counts[-1])
    listed = read(reports / "5_route_drc.rpt").count("violation type:")
    if listed != count:
        raise ReportError(f"router log gives {count} violations and its report lists {listed}")
    return count


def run_time(logs):
    seconds = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in read(log).split("\n"):
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds


def unit_figures(work, unit):
    logs = work / "logs" / PLATFORM / unit / "base"
    reports = work / "reports" / PLATFORM / unit / "base"
    metrics = json.loads(read(logs / "6_report.json"))
    for key in ("finish__design__instance__area", "finish__design__instance__utilization",
                "finish__design__core__area"):
        if key not in metrics:
            raise ReportError(f"no {key} in {logs / '6_report.json'}")
    cells = cell_usage(logs / "6_report.log")
    slack, unrouted = summary(reports / "6_dvr_summary.rpt")
    params = read(work / f"{unit}.params").strip()
    physical = sum(cells.get(kind, (0, 0))[0] for kind in ("Fill cell", "Tap cell"))
    return {
        "unit": unit,
        "params": params or "defaults",
        "cells": cells["Total"][0] - physical - cells.get("Macro", (0, 0))[0],
        "macros": cells.get("Macro", (0, 0))[0],
        "area": metrics["finish__design__instance__area"] / 1e6,
        "core": metrics["finish__design__core__area"] / 1e6,
        "utilization": metrics["finish__design__instance__utilization"] * 100,
        "unrouted": unrouted,
        "drc": drc_violations(logs, reports),
        "slack": slack,
        "hours": run_time(logs) / 3600,
    }


def misses(row):
    found = []
    if row["unrouted"]:
        found.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        found.append(f"{row['drc']} DRC violations")
    for (check, corner), value in sorted(row["slack"].items()):
        if value < 0:
            found.append(f"{check} slack {value:.3f} ns at the {corner} corner")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    rows = []
    failed = False
    for unit in args.units:
        try:
            rows.append(unit_figures(args.work, unit))
        except (ReportError, ValueError) as error:
            print(f"pnr report: {unit}: {error}", file=sys.stderr)
            failed = True

    print("| unit | parameters | cells | SRAM macros | area (mm²) | core (mm²) | utilization | "
          "unrouted nets | DRC violations | setup slack, slow / fast (ns) | "
          "hold slack, slow / fast (ns) | run time (h) |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        slack = row["slack"]
        print(f"| `{row['unit']}` | {row['params']} | {row['cells']:,} | {row['macros']} | "
              f"{row['area']:.2f} | {row['core']:.2f} | {row['utilization']:.0f} % | "
              f"{row['unrouted']} | {row['drc']} | "
              f"{slack[('setup', 'slow')]:.2f} / {slack[('setup', 'fast')]:.2f} | "
              f"{slack[('hold', 'slow')]:.2f} / {slack[('hold', 'fast')]:.2f} | "
              f"{row['hours']:.1f} |")

    for row in rows:
        for miss in misses(row):
            print(f"pnr: {row['unit']} {miss}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
