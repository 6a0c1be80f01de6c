#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : RTL line, branch and cover-point report
# ============================================================================
"""Merge the coverage files of a Verilator test run and judge them."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import design_files, list_lines, read_list  # noqa: E402

COVERAGE_FILE = "coverage.dat"
TRACE_FILE = "trace.txt"
POINT_KINDS = ("line", "branch", "user")
EXCLUSION_KINDS = ("line", "branch", "if", "else", "all", "function")


class Failures:
    def __init__(self):
        self.failed = []
        self.passed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed.append(what)
        return ok


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_points(path):
    """Points of a merged coverage file as (fields, count), or an error."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(open(path, errors="replace"), 1):
        line = line.rstrip("\n")
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(line)
        if not match:
            return None, f"{path}:{number}: cannot read '{line[:80]}'"
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
            return None, f"{path}:{number}: point without file, line or type"
        points.append((fields, int(match.group(2))))
    if not points:
        return None, f"{path}: no coverage points"
    return points, None


def read_exclusions(path):
    exclusions = []
    entry = re.compile(r'^(\S+)\s+(\S+)\s+"((?:[^"\\]|\\.)*)"\s+(\S.*)$')
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = entry.match(line)
        if not match or match.group(2) not in EXCLUSION_KINDS:
            sys.exit(f"{path}:{number}: expected file, kind ({', '.join(EXCLUSION_KINDS)}), "
                     "pattern in double quotes and reason")
        try:
            pattern = re.compile(match.group(3))
        except re.error as error:
            sys.exit(f"{path}:{number}: {error}")
        exclusions.append({"file": match.group(1), "kind": match.group(2), "pattern": pattern,
                           "reason": match.group(4), "where": f"{path}:{number}", "used": 0})
    return exclusions


def read_cover_list(path):
    return [line for _, line in list_lines(path)]


def read_trace_covers(path, counts):
    pattern = re.compile(r"^C cover (.+) (\d+)$")
    for number, line in enumerate(open(path, errors="replace"), 1):
        if not line.startswith("C cover "):
            continue
        match = pattern.match(line.rstrip("\n"))
        if not match:
            return f"{path}:{number}: cannot read '{line.strip()[:80]}'"
        counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return None


# ----------------------------------------------------------------------------
# Line and branch points
# ----------------------------------------------------------------------------
def relative(path):
    absolute = os.path.normpath(os.path.join(ROOT, path))
    return os.path.relpath(absolute, ROOT)


def point_lines(fields):
    """Source lines of a line point, from its statement span when given."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields["l"])}


def function_lines(exclusion, source):
    """Lines from each function header the pattern matches to its endfunction."""
    lines, inside = set(), False
    for number, text in enumerate(source, 1):
        if not inside and re.match(r"\s*function\b", text) and exclusion["pattern"].search(text):
            inside = True
        if inside:
            lines.add(number)
            inside = not re.match(r"\s*endfunction\b", text)
    return lines


def excluded_by(exclusion, file, kind, side, number, source):
    if not fnmatch.fnmatch(file, exclusion["file"]):
        return False
    if exclusion["kind"] == "function":
        return number in function_lines(exclusion, source)
    if exclusion["kind"] not in ("all", kind, side):
        return False
    text = source[number - 1] if number <= len(source) else ""
    return exclusion["pattern"].search(text) is not None


def collect_rtl(points, exclusions):
    """Per file: {line: hit} and {branch key: hit}, instances merged."""
    sources = {}
    files = {}
    for fields, count in points:
        kind = fields["t"]
        if kind not in ("line", "branch"):
            continue
        file = relative(fields["f"])
        if not file.startswith("rtl" + os.sep):
            continue
        if file not in sources:
            sources[file] = open(os.path.join(ROOT, file), errors="replace").read().splitlines()
        side = fields.get("o", "")
        matched = [exclusion for exclusion in exclusions
                   if excluded_by(exclusion, file, kind, side, int(fields["l"]), sources[file])]
        for exclusion in matched:
            exclusion["used"] += 1
        lines, branches = files.setdefault(file, ({}, {}))
        if matched:
            continue
        if kind == "line":
            for number in point_lines(fields):
                lines[number] = lines.get(number, False) or count > 0
        else:
            key = (int(fields["l"]), fields.get("n", ""), side)
            branches[key] = branches.get(key, False) or count > 0
    return files, sources


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default=os.path.join("dv", "cases", "tests.txt"))
    parser.add_argument("--runs", default=os.path.join("build", "verilator"))
    parser.add_argument("--out", default=os.path.join("build", "coverage"))
    parser.add_argument("--exclusions", default=os.path.join("dv", "coverage_exclusions.txt"))
    parser.add_argument("--cover-points", default=os.path.join("dv", "cover_points.txt"))
    parser.add_argument("--line", type=float, default=90.0, help="least line coverage in %%")
    parser.add_argument("--branch", type=float, default=90.0, help="least branch coverage in %%")
    parser.add_argument("--uncovered", action="store_true", help="list every uncovered line")
    arguments = parser.parse_args()

    os.chdir(ROOT)
    results = Failures()
    tests = read_list(arguments.list)
    exclusions = read_exclusions(arguments.exclusions)
    plan = read_cover_list(arguments.cover_points)
    rtl_files = design_files()
    newest_rtl = max(os.path.getmtime(file) for file in rtl_files)

    # every test left a coverage file and a trace
    dat_files, trace_counts = [], {}
    for test in tests:
        folder = os.path.join(arguments.runs, test.name)
        dat = os.path.join(folder, COVERAGE_FILE)
        trace = os.path.join(folder, TRACE_FILE)
        if not results.check(os.path.exists(dat), f"{test.name}: no {dat}"):
            continue
        results.check(os.path.getmtime(dat) >= newest_rtl,
                      f"{test.name}: {dat} is older than the RTL")
        dat_files.append(dat)
        if results.check(os.path.exists(trace), f"{test.name}: no {trace}"):
            error = read_trace_covers(trace, trace_counts)
            results.check(error is None, error)

    # merge
    os.makedirs(arguments.out, exist_ok=True)
    merged = os.path.join(arguments.out, COVERAGE_FILE)
    if os.path.exists(merged):
        os.remove(merged)
    if not dat_files:
        return finish(results)
    command = ["verilator_coverage", "--write", merged,
               "--write-info", os.path.join(arguments.out, "coverage.info")] + dat_files
    try:
        status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True).returncode
    except OSError as error:
        status = f"cannot start ({error})"
    if not results.check(status == 0 and os.path.exists(merged), f"verilator_coverage: {status}"):
        return finish(results)
    points, error = read_points(merged)
    if not results.check(error is None, error):
        return finish(results)
    kinds = {fields["t"] for fields, _ in points}
    results.check(kinds <= set(POINT_KINDS) | {"toggle", "expr"},
                  f"unknown point types {sorted(kinds - set(POINT_KINDS))}")

    # line and branch figures
    files, sources = collect_rtl(points, exclusions)
    print(f"{'Unit':34s} {'Lines':>15s} {'%':>6s}   {'Branches':>13s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    for file in sorted(files, key=lambda name: os.path.basename(name)):
        lines, branches = files[file]
        if not lines and not branches:
            print(f"{os.path.basename(file):34s} {'every point excluded':>15s}")
            continue
        figures = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{os.path.basename(file):34s} {figures[0]:7d}/{figures[1]:<7d} "
              f"{percent(figures[0], figures[1]):6.1f}   {figures[2]:6d}/{figures[3]:<6d} "
              f"{percent(figures[2], figures[3]):6.1f}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':34s} {totals[0]:7d}/{totals[1]:<7d} {line_percent:6.1f}   "
          f"{totals[2]:6d}/{totals[3]:<6d} {branch_percent:6.1f}")
    without = sorted(set(rtl_files) - set(files))
    if without:
        print(f"RTL files without line or branch points: {', '.join(without)}")
    results.check(totals[1] > 0, "no RTL line points, instrumentation missing")
    results.check(line_percent >= arguments.line,
                  f"line coverage {line_percent:.1f} % below {arguments.line:g} %")
    results.check(branch_percent >= arguments.branch,
                  f"branch coverage {branch_percent:.1f} % below {arguments.branch:g} %")

    # exclusions
    print(f"\nExclusions ({arguments.exclusions})")
    for exclusion in exclusions:
        print(f"  {exclusion['used']:4d} points  {exclusion['file']} "
              f"'{exclusion['pattern'].pattern}': {exclusion['reason']}")
        results.check(exclusion["used"] > 0,
                      f"{exclusion['where']}: exclusion matches no point")

    if arguments.uncovered:
        print("\nUncovered RTL lines and branches")
        for file in sorted(files):
            lines, branches = files[file]
            for number in sorted(number for number, hit in lines.items() if not hit):
                print(f"  {file}:{number}: line  {sources[file][number - 1].strip()[:90]}")
            for (number, _, side) in sorted(key for key, hit in branches.items() if not hit):
                print(f"  {file}:{number}: {side:5s} {sources[file][number - 1].strip()[:90]}")

    # cover properties of the checkers
    properties = {}
    for fields, count in points:
        if fields["t"] == "user":
            name = f"{fields.get('h', '?')} ({relative(fields['f'])}:{fields['l']})"
            properties[name] = properties.get(name, 0) + count
    print(f"\nCover properties: {sum(1 for count in properties.values() if count)} "
          f"of {len(properties)} hit")
    results.check(len(properties) > 0, "no cover properties counted")
    for name, count in sorted(properties.items()):
        results.check(count > 0, f"cover property missed: {name}")

    # cover points of the plan, from the traces
    print(f"Plan cover points: {sum(1 for name in plan if trace_counts.get(name))} "
          f"of {len(plan)} counted")
    for name in plan:
        results.check(trace_counts.get(name, 0) > 0, f"cover point missed: {name}")
    extra = sorted(set(trace_counts) - set(plan))
    if extra:
        print(f"Counted, not in {arguments.cover_points}: {'; '.join(extra)}")

    return finish(results)


def finish(results):
    for what in results.failed:
        print(f"FAIL {what}")
    print(f"{results.passed} passed, {len(results.failed)} failed")
    print("coverage PASS" if not results.failed else "coverage FAIL")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
