#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with the register RTL
# =============================================================================
"""Compare the C register header with the register include and unit."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

VERILOG_PARAM = re.compile(
    r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
VERILOG_RANGE = re.compile(r"localparam\s+\[(\d+):0\]\s*(\w+)\s*=")
VERILOG_BASED = re.compile(r"^(\d*)'([hdbo])([0-9a-fA-F_xXzZ]+)$")
C_DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(?)\s*(.*)$")
C_LITERAL = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?$")

RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}

# C register reset word and the register unit's reset word of the same register
RESET_WORDS = [
    ("VL_RESET_FRAME", "REG_FRAME_RESET"),
    ("VL_RESET_CFR_CFG", "REG_CFR_CFG_RESET"),
    ("VL_RESET_LIM_CFG", "REG_LIM_CFG_RESET"),
    ("VL_RESET_FSC_CFG", "REG_FSC_CFG_RESET"),
    ("VL_RESET_FSC_THR", "REG_FSC_THR_RESET"),
    ("VL_RESET_FSC_GUARD", "REG_FSC_GUARD_RESET"),
    ("VL_RESET_ADP_CFG", "REG_ADP_CFG_RESET"),
    ("VL_RESET_ADP_LAMBDA", "REG_LAMBDA_RESET"),
    ("VL_RESET_ADP_SCHED", "REG_SCHED_RESET"),
    ("VL_RESET_CAP_CFG", "REG_CAP_CFG_RESET"),
    ("VL_RESET_CAP_QUAL", "REG_CAP_QUAL_RESET"),
]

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


def verilog_text(path):
    return re.sub(r"//[^\n]*", "", path.read_text())


def read_verilog_text(path):
    return VERILOG_PARAM.findall(verilog_text(path))


def read_verilog(path):
    return {name: verilog_value(value) for name, value in read_verilog_text(path)}


def read_widths(path):
    return {name: int(msb) + 1 for msb, name in VERILOG_RANGE.findall(verilog_text(path))}


def concat_value(text, values, widths):
    """Value of a concatenation of sized literals and named localparams."""
    match = re.fullmatch(r"\{(.*)\}", text.strip(), flags=re.S)
    if not match:
        return None
    value = 0
    for part in match.group(1).split(","):
        part = part.strip()
        sized = VERILOG_BASED.match(part)
        if sized and sized.group(1):
            width, seen = int(sized.group(1)), verilog_value(part)
        elif part in values and part in widths:
            width, seen = widths[part], values[part]
        else:
            return None
        if seen is None:
            return None
        value = (value << width) | (seen & ((1 << width) - 1))
    return value


def read_reset_words(path, include):
    """Reset words of the register unit, whose parts may name the include."""
    values = read_verilog(include)
    widths = read_widths(include)
    words = {}
    for name, text in read_verilog_text(path):
        if name.endswith("_RESET"):
            seen = verilog_value(text)
            words[name] = seen if seen is not None else concat_value(text, values, widths)
    return words


def compare_reset_words(words, c_header):
    differences = []
    for c_name, v_name in RESET_WORDS:
        if words.get(v_name) is None or c_header.get(c_name) is None:
            differences.append(f"{c_name}: cannot compare with {v_name}")
        elif words[v_name] != c_header[c_name]:
            differences.append(f"{c_name}: {c_header[c_name]:#010x}, register unit {words[v_name]:#010x}")
    return differences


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
    parser.add_argument("--unit", type=Path, default=ROOT / "rtl/units/vl_reg.v")
    args = parser.parse_args()

    verilog = read_verilog(args.verilog)
    c_header = read_c(args.header)
    if not verilog or not c_header:
        print("check_header: no definitions found")
        return 1

    words = read_reset_words(args.unit, args.verilog)
    differences = (compare(verilog, c_header) + field_layout(c_header) +
                   compare_reset_words(words, c_header))
    for line in differences:
        print(line)
    compared = len(verilog) + len(RESET_WORDS)
    print(f"check_header: {compared} values compared, {len(differences)} differences")
    return 1 if differences else 0


if __name__ == "__main__":
    sys.exit(main())
