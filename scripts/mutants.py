#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# ============================================================================
"""Draw one-line faults into the mutant table, or run the table.

draw: picks lines of the named units with shuf (fixed random source), half in
control logic and half in datapath logic, the odd row going to control, and one
fault per line from a fixed list of operators. --kind draws every row from one
kind, to even out the table. Rows are only ever appended.

run: applies each row to a copy of the tree and runs the row's test there. A
row is killed when that test fails, including by the testbench's cycle
watchdog. A build error is reported as such and never counts as a kill. Rows
listed in the disposition file as equivalent or waived are not run.

prove: proves each row marked equivalent against its original unit with eqy.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import design_files  # noqa: E402

TABLE = "dv/mutants.tsv"
DISPOSITIONS = "dv/mutants_disposition.tsv"
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy "
          "of the tree, never to the product.\n"
          "# id\tfile\tline\tkind\ttest\told\tnew\n")

# ----------------------------------------------------------------------------
# Fault operators, tried in this order on a drawn line
# ----------------------------------------------------------------------------
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), (" & ", " | "),
    (" | ", " & "), (" + ", " - "), (" - ", " + "), (">>>", ">>"),
    ("<<", ">>"), ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|start|busy|state|pending|enable|en|req|done|ok|tag|"
    r"bank|count|counter|cnt|ready|clr|apply|sel|hold|flag|run|active)\b|"
    r"_(valid|start|busy|state|pending|en|req|done|ok|tag|bank|cnt|ready|"
    r"clr|apply|sel|hold|run|active)\b")

SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|"
                  r"module|endmodule|`|end\b|begin\b|else\s*$|\)|\(|.*:\s*$)")

# Reset branches and clears to zero: a fault there mostly shows only in the
# cycles after reset, so these lines are not drawn.
RESET = re.compile(r"^\s*(if \(!rst_n\)|[\w\[\]:+ ]+<=\s*(\{[^;]*\{1'b0\}\}|"
                   r"\d*'[bdh]0+|0)\s*;)")


def candidate_lines(path):
    lines = open(path).read().split("\n")
    out = []
    for number, text in enumerate(lines, 1):
        if not text.strip() or SKIP.match(text) or RESET.match(text):
            continue
        if mutate(text) is None:
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "data"
        out.append((number, kind, text))
    return out


def depth_at(code, position):
    depth = 0
    for character in code[:position]:
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
    return depth


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        position = code.find(old)
        # a nonblocking assignment is no comparison
        while old == "<=" and position >= 0 and depth_at(code, position) == 0:
            position = code.find(old, position + 2)
        while old == "!" and position >= 0 and code[position:position + 2] == "!=":
            position = code.find(old, position + 1)
        if position < 0:
            continue
        return text[:position] + new + text[position + len(old):]
    return None


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    numbered = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"/tmp/vl_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=numbered, capture_output=True, text=True, check=True)
    os.remove(source)
    return [items[int(line)] for line in result.stdout.split()]


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    for line in open(TABLE):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        rows.append(dict(zip(["id", "file", "line", "kind", "test", "old", "new"], fields)))
    return rows


def read_dispositions():
    result = {}
    if not os.path.exists(DISPOSITIONS):
        return result
    for line in open(DISPOSITIONS):
        if line.startswith("#") or not line.strip():
            continue
        identifier, kind, reason = line.rstrip("\n").split("\t")
        result[identifier] = (kind, reason)
    return result


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    added = []
    for spec in arguments.unit:
        path, count, test = spec.split(":")
        count = int(count)
        lines = [line for line in candidate_lines(path) if (path, str(line[0])) not in taken]
        control = [line for line in lines if line[1] == "control"]
        data = [line for line in lines if line[1] == "data"]
        if arguments.kind == "control":
            control_count, data_count = count, 0
        elif arguments.kind == "data":
            control_count, data_count = 0, count
        else:
            control_count, data_count = (count + 1) // 2, count // 2
        picked = shuf_pick(control, control_count, arguments.seed)
        picked += shuf_pick(data, data_count, arguments.seed + 1)
        for number, kind, text in picked:
            added.append((f"M{next_id:02d}", path, str(number), kind, test,
                          text.strip(), mutate(text).strip()))
            next_id += 1
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {TABLE}")


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # edits above the line move it: follow it when its text is unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def run_row(row, arguments):
    """Apply one row to its own copy of the tree, run its test, return the verdict."""
    root = os.path.join(arguments.out, row["id"])
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for item in ("rtl", "dv", "scripts", "tools", "syn"):
        shutil.copytree(item, os.path.join(root, item))
    shutil.copy("Makefile", root)
    if not apply_row(row, root):
        return "broken", f"{row['id']} GONE the old text is no longer one line of the file"
    if row["test"].startswith("unit:"):
        # a unit testbench runs through its own make target
        command = ["make", "--no-print-directory", "test-unit",
                   "UNIT_TESTS=" + row["test"][len("unit:"):],
                   "BUILD=run"]
    else:
        command = arguments.runner + ["--only", row["test"], "--out", "run"]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    log = result.stdout + result.stderr
    open(os.path.join(root, "run.log"), "w").write(log)
    if "BUILD-ERROR" in log:
        return "broken", f"{row['id']} BUILD-ERROR {row['file']}:{row['line']}"
    if "timed out" in log:
        # a wall-clock time-out is no kill, only the testbench's watchdog is
        return "broken", f"{row['id']} TIMEOUT {row['file']}:{row['line']}"
    if result.returncode != 0:
        return "killed", f"{row['id']} killed by {row['test']}"
    return "survived", f"{row['id']} SURVIVED {row['file']}:{row['line']} {row['new']}"


def run(arguments):
    rows = read_table()
    if arguments.only:
        rows = [row for row in rows if row["id"] in arguments.only]
    if not rows:
        print("no mutant rows to run")
        return 2
    dispositions = read_dispositions()
    counts = {"killed": 0, "survived": 0, "broken": 0, "skipped": 0}
    pending = []
    for row in rows:
        if row["id"] in dispositions:
            kind, reason = dispositions[row["id"]]
            print(f"{row['id']} {kind.upper()} not run: {reason}")
            counts["skipped"] += 1
        else:
            pending.append(row)

    # Each row runs one test on one CPU, so rows run side by side, and the
    # results are printed in the order of the table
    with concurrent.futures.ThreadPoolExecutor(max(1, arguments.jobs)) as pool:
        for verdict, line in pool.map(lambda row: run_row(row, arguments), pending):
            print(line, flush=True)
            counts[verdict] += 1
    failed = counts["survived"] + counts["broken"]
    print(f"mutants: {counts['killed']} passed, {failed} failed, {counts['skipped']} skipped")
    return 0 if failed == 0 else 1


def prove(arguments):
    """Prove each row marked equivalent with eqy, the original unit as gold."""
    rows = {row["id"]: row for row in read_table()}
    dispositions = read_dispositions()
    proved = failed = 0
    for identifier, (kind, _) in sorted(dispositions.items()):
        if kind != "equivalent":
            continue
        row = rows[identifier]
        root = os.path.abspath(os.path.join(arguments.out, identifier))
        shutil.rmtree(root, ignore_errors=True)
        os.makedirs(root)
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        shutil.copy(row["file"], os.path.join(root, "gold.v"))
        os.makedirs(os.path.dirname(os.path.join(root, row["file"])), exist_ok=True)
        shutil.copy(row["file"], os.path.join(root, row["file"]))
        if not apply_row(row, root):
            print(f"{identifier} GONE line no longer holds the old text")
            failed += 1
            continue
        shutil.move(os.path.join(root, row["file"]), os.path.join(root, "gate.v"))
        include = os.path.abspath("rtl/include")
        # the unit's submodules are read unchanged on both sides, as black boxes
        others = [path for path in design_files() if path != row["file"]]
        boxes = sorted({name for path in others
                        for name in re.findall(r"^module\s+(\w+)", open(path).read(), re.M)})
        others = " ".join(os.path.abspath(path) for path in others)
        others += "".join(f" --blackboxed-module {name}" for name in boxes)
        # An out-of-range select is a fault to compare, not a reason to stop.
        # Nets without loads, such as a loop index after its loop, are purged,
        # because they drive nothing and would only clash by name.
        sections = []
        for side in ("gold", "gate"):
            sections.append(f"[{side}]\nread_slang -Wno-error=range-oob -Wno-error=index-oob -I {include} {side}.v {others} --top {module}\n"
                            f"prep -top {module}\nopt_clean -purge\n")
        sections.append("[strategy simple]\nuse sat\ndepth 5\n")
        open(os.path.join(root, "job.eqy"), "w").write("\n".join(sections))
        result = subprocess.run(["eqy", "-j", str(arguments.jobs), "-f", "job.eqy"],
                                cwd=root, capture_output=True, text=True)
        open(os.path.join(root, "eqy.log"), "w").write(result.stdout + result.stderr)
        if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
            print(f"{identifier} proved equivalent")
            proved += 1
        else:
            print(f"{identifier} NOT PROVED, see {root}/eqy.log")
            failed += 1
    print(f"mutant proofs: {proved} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="FILE:COUNT:TEST")
    draw_parser.add_argument("--kind", choices=("control", "data"),
                             help="draw every row of this kind, to even out the table")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=1, help="rows run side by side")
    run_parser.add_argument("runner", nargs=argparse.REMAINDER)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--out", required=True)
    prove_parser.add_argument("--jobs", type=int, default=4)
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    if arguments.command == "prove":
        return prove(arguments)
    arguments.runner = [item for item in arguments.runner if item != "--"]
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
