#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with vl_regmap.vh
# =============================================================================
"""Compare the C register header with the Verilog register include."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

VERILOG_PARAM = re.compile(
    r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
VERILOG_BASED = re.compile(r"^(\d*)'([hdbo])([0-9a-fA-F_xXzZ]+)$")
C_DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(?)\s*(.*)$")
C_LITERAL = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?$")

RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}

# C register reset word, C field mask, Verilog field reset value
RESET_FIELDS = [
    ("VL_RESET_FRAME", "VL_FRAME_LOG2_MASK", "VL_FRAME_RESET"),
    ("VL_RESET_CFR_CFG", "VL_THRESH_MASK", "VL_THRESH_RESET"),
    ("VL_RESET_CFR_CFG", "VL_WINDOW_MASK", "VL_WINDOW_RESET"),
    ("VL_RESET_LIM_CFG", "VL_LIMIT_MASK", "VL_LIMIT_RESET"),
    ("VL_RESET_FSC_GUARD", "VL_RAISE_MASK", "VL_RAISE_RESET"),
    ("VL_RESET_FSC_GUARD", "VL_LOWER_MASK", "VL_LOWER_RESET"),
]


def verilog_value(text):
    text = text.strip()
    if re.fullmatch(r"\d+", text):
        return int(text)
    match = VERILOG_BASED.match(text)
    if not match:
        return None
    digits = match.group(3).replace("_", "")
    try:
        return int(digits, RADIX[match.group(2).lower()])
    except ValueError:
        return None


def read_verilog(path):
    params = {}
    text = re.sub(r"//[^\n]*", "", path.read_text())
    for name, value in VERILOG_PARAM.findall(text):
        params[name] = verilog_value(value)
    return params


def read_c(path):
    defines = {}
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    text = text.replace("\\\n", " ")
    for line in text.splitlines():
        match = C_DEFINE.match(line)
        if not match or match.group(2):
            continue
        literal = C_LITERAL.match(match.group(3).strip())
        if literal:
            defines[match.group(1)] = int(literal.group(1), 0)
        elif match.group(3).strip():
            defines[match.group(1)] = None
    return defines


def field_value(word, mask):
    shift = (mask & -mask).bit_length() - 1
    return (word & mask) >> shift


def field_layout(c_header):
    """Every C field shift must name the lowest bit of its mask."""
    differences = []
    for name, shift in sorted(c_header.items()):
        if not name.endswith("_SHIFT") or shift is None:
            continue
        mask = c_header.get(name[: -len("_SHIFT")] + "_MASK")
        if not mask:
            continue
        lowest = (mask & -mask).bit_length() - 1
        if lowest != shift:
            differences.append(f"{name}: {shift}, but its mask starts at bit {lowest}")
    return differences


def compare(verilog, c_header):
    differences = []
    for name, value in sorted(verilog.items()):
        if value is None:
            differences.append(f"{name}: Verilog value not understood")
        elif name not in c_header:
            differences.append(f"{name}: missing from the C header")
        elif c_header[name] != value:
            seen = c_header[name]
            shown = "not a literal" if seen is None else hex(seen)
            differences.append(f"{name}: Verilog {value:#x}, C {shown}")

    for name in sorted(c_header):
        if name.startswith("VL_ADDR_") and name not in verilog:
            differences.append(f"{name}: address missing from the Verilog include")

    for word, mask, field in RESET_FIELDS:
        needed = (word, mask)
        if any(c_header.get(item) is None for item in needed) or verilog.get(field) is None:
            differences.append(f"{word}: cannot check field {field}")
            continue
        seen = field_value(c_header[word], c_header[mask])
        if seen != verilog[field]:
            differences.append(f"{word}: field {field} is {seen:#x}, Verilog {verilog[field]:#x}")
    return differences


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--verilog", type=Path, default=ROOT / "rtl/include/vl_regmap.vh")
    parser.add_argument("--header", type=Path, default=ROOT / "sw/vl_regs.h")
    args = parser.parse_args()

    verilog = read_verilog(args.verilog)
    c_header = read_c(args.header)
    if not verilog or not c_header:
        print("check_header: no definitions found")
        return 1

    differences = compare(verilog, c_header) + field_layout(c_header)
    for line in differences:
        print(line)
    print(f"check_header: {len(verilog)} values compared, {len(differences)} differences")
    return 1 if differences else 0


if __name__ == "__main__":
    sys.exit(main())
