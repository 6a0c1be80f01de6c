#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures and verdict per unit
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PHYSICAL_ONLY = ("Fill cell", "Tap cell")

AREA_LINE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
USAGE_HEAD = re.compile(r"^Cell type report:\s+Count\s+Area$")
USAGE_ROW = re.compile(r"^  (\S.*?)\s+(\d+)\s+([\d.]+)$")
CHECKS = ("setup", "hold", "recovery", "removal")
SLACK_LINE = re.compile(r"^corner (\w+) (setup|hold|recovery|removal) (-?[\d.]+|none)$")
PATHS_LINE = re.compile(r"^paths (\w+) (max|min)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
END_LINE = "end of corner report"

# Lines of a timing path as report_checks prints them
PATH_LINES = [
    re.compile(r"^(Startpoint|Endpoint|Path Group|Path Type|Corner): .*$"),
    re.compile(r"^\s+\((rising|falling) edge-triggered .*\)$"),
    re.compile(r"^\s+\((recovery|removal) check against (rising|falling)-edge clock \S+\)$"),
    re.compile(r"^\s+\(.*clocked by .*\)$"),
    re.compile(r"^Fanout\s+Cap\s+Slew\s+Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s*(-?[\d.]+\s+)+[v^]?\s*\S.*$"),
    re.compile(r"^\s+-?[\d.]+\s+slack \((MET|VIOLATED)\)$"),
    re.compile(r"^No paths found\.$"),
]

RUN_KEYS = ("unit", "size", "layout_seconds", "total_seconds", "equivalence_exit")


class ReportError(Exception):
    pass


def read_corner_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {"slack": {}, "paths": set()}
    section = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.rstrip()
        where = f"{path}:{number}"
        if not line.strip():
            continue
        match = AREA_LINE.match(line)
        if match:
            figures["area"] = float(match.group(1))
            figures["utilization"] = float(match.group(2))
            section = "area"
            continue
        if USAGE_HEAD.match(line):
            figures["usage"] = {}
            section = "usage"
            continue
        match = SLACK_LINE.match(line)
        if match:
            corner, kind, value = match.groups()
            figures["slack"][(corner, kind)] = None if value == "none" else float(value)
            section = "slack"
            continue
        match = PATHS_LINE.match(line)
        if match:
            figures["paths"].add(match.groups())
            section = "paths"
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            figures["unrouted"] = int(match.group(1))
            section = "unrouted"
            continue
        if line == END_LINE:
            figures["complete"] = True
            section = "end"
            continue
        if section == "usage":
            match = USAGE_ROW.match(line)
            if match:
                figures["usage"][match.group(1)] = (int(match.group(2)), float(match.group(3)))
                continue
        if section == "paths" and any(pattern.match(line) for pattern in PATH_LINES):
            continue
        raise ReportError(f"unparsed line {where}: {line}")

    for key in ("area", "usage", "unrouted", "complete"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} section")
    if "Total" not in figures["usage"]:
        raise ReportError(f"{path}: cell usage has no total")
    for corner in CORNERS:
        for kind in CHECKS:
            if (corner, kind) not in figures["slack"]:
                raise ReportError(f"{path}: no {kind} slack at {corner}")
        for delay in ("max", "min"):
            if (corner, delay) not in figures["paths"]:
                raise ReportError(f"{path}: no {delay} paths at {corner}")
    return figures


def count_drc(path):
    # The router writes one entry per violation, each opened by its type
    # and followed by indented detail lines.
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"unparsed line {path}:{number}: {line}")
    return count


def read_run(path):
    if not path.is_file():
        raise ReportError(f"missing run summary {path}")
    run = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        key, _, value = line.partition(" ")
        if key not in RUN_KEYS:
            raise ReportError(f"unparsed line {path}:{number}: {line}")
        run[key] = value.strip()
    for key in RUN_KEYS:
        if key not in run:
            raise ReportError(f"{path}: no {key}")
    return run


def slack_cell(value):
    return "none" if value is None else f"{value:.1f}"


def check_unit(folder):
    run = read_run(folder / "run.txt")
    variant = f"{run['unit']}_{run['size'].split()[0]}"
    reports = folder / "work" / "reports" / "asap7" / "villarrica" / variant
    figures = read_corner_report(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")

    usage = figures["usage"]
    cells = usage["Total"][0] - sum(usage.get(kind, (0, 0.0))[0] for kind in PHYSICAL_ONLY)
    slack = figures["slack"]
    faults = []
    for (corner, kind), value in sorted(slack.items()):
        if value is None:
            faults.append(f"no timed {kind} path at {corner}")
        elif value < 0:
            faults.append(f"{kind} slack {value} ps at {corner}")
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if run["equivalence_exit"] != "0":
        faults.append(f"equivalence check exit {run['equivalence_exit']}")

    row = [
        run["unit"],
        run["size"],
        str(cells),
        f"{figures['area']:.0f}",
        *(slack_cell(slack[(corner, kind)]) for corner in CORNERS for kind in CHECKS),
        str(figures["unrouted"]),
        str(drc),
        "pass" if run["equivalence_exit"] == "0" else "FAIL",
        f"{int(run['total_seconds']) / 60:.1f}",
    ]
    return row, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=Path)
    folders = parser.parse_args().folders

    header = ["unit", "size", "cells", "area um2",
              *(f"{corner} {kind}" for corner in CORNERS for kind in CHECKS),
              "unrouted", "DRC", "equivalence", "minutes"]
    rows = [header]
    failed = []
    passed = 0
    for folder in folders:
        try:
            row, faults = check_unit(folder)
        except ReportError as error:
            failed.append(f"{folder.name}: {error}")
            continue
        rows.append(row)
        failed.extend(f"{folder.name}: {fault}" for fault in faults)
        passed += not faults

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print("slack in ps at 480 MHz")
    for line in failed:
        print(f"FAIL {line}")
    print(f"{passed} passed, {len(folders) - passed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
