#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with the register RTL
# =============================================================================
"""Compare the C register header with the register include and unit.

The field masks and shifts are compared with the bits that a simulation of
the register unit shows a write storing, a read returning or a write acting
on, word by word. The access type of each register in the specification's
register map is compared with what the same simulation shows writes doing.
"""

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

# ----------------------------------------------------------------------------
# Register fields
# ----------------------------------------------------------------------------
# Each field is a mask macro, taking its _SHIFT macro where the header has
# one, a (mask, position) pair, or the bit number of a one-bit field.
CTRL_BITS = ["VL_CTRL_" + name for name in
             "ENABLE CFR_EN BYPASS LIM_EN ADAPT_EN ADAPT_CONT STEP_ONLY".split()]
STATUS_BITS = ["VL_ST_" + name for name in
               ("UNDERFLOW UNSERVED LIM_CLIP COMMIT_DONE THR_RAISED SILENT CAP_REJECT "
                "REJ_LIMIT SOLVE_FAIL ROLLBACK ACCEPT ITER_DONE CNT_OVF SWAP_DONE").split()]
STATE_BITS = ["VL_STATE_" + name for name in
              "COMMIT_PEND SYNTH_BUSY PULSE_BANK PULSE_VALID COEF_ACTIVE COEF_COMMIT TRIAL "
              "UPDATE_PEND".split()]
CARCFG = [("VL_CARCFG_ENABLE", None), "VL_CARCFG_CLASS_MASK"]

REGISTER_FIELDS = {
    "CTRL": CTRL_BITS,
    "CMD": ["VL_CMD_COMMIT", "VL_CMD_SWAP"],
    "FRAME": ["VL_FRAME_LOG2_MASK"],
    "CFR_CFG": ["VL_THRESH_MASK", "VL_WINDOW_MASK"],
    "CFR_EFF": ["VL_THRESH_MASK", "VL_WINDOW_MASK", "VL_EFF_ACTIVE", "VL_EFF_BANK",
                "VL_EFF_BANK_VALID"],
    "LIM_CFG": ["VL_LIMIT_MASK"],
    "STATUS": STATUS_BITS,
    "IRQ_EN": STATUS_BITS,
    "STATE": STATE_BITS + [("VL_HOST_LOADED_MASK", "VL_STATE_HOST_LOADED"),
                           ("VL_ENGINE_MASK", "VL_STATE_ENGINE")],
    "FSC_CFG": ["VL_WEIGHT_STEP_MASK", "VL_FSC_CFG_EN", "VL_SIGNAL_FLOOR_MASK"],
    "FSC_THR": ["VL_THR_STEP_MASK", "VL_THR_MAX_MASK"],
    "FSC_GUARD": ["VL_RAISE_MASK", "VL_LOWER_MASK"],
    "ADP_CFG": ["VL_MU_MASK", "VL_MARGIN_MASK"],
    "ADP_LAMBDA": ["VL_LAMBDA_MASK"],
    "ADP_SCHED": ["VL_CAPTURE_INTERVAL_MASK", "VL_FREEZE_FRAMES_MASK", "VL_REJECT_LIMIT_MASK"],
    "CAP_CFG": ["VL_PLANT_DELAY_MASK", "VL_CLIP_LIMIT_MASK"],
    "CAP_QUAL": ["VL_CORR_MIN_MASK", "VL_GAIN_MIN_MASK", "VL_GAIN_MAX_MASK"],
    "ADP_STAT": ["VL_REJECT_REASON_MASK", "VL_TRIAL_REASON_MASK", "VL_ITERATIONS_MASK",
                 "VL_HALVINGS_MASK"],
    "ADP_GINV": ["VL_GINV_RE_MASK", "VL_GINV_IM_MASK"],
    "ADP_DELAY": ["VL_DELAY_MASK"],
    "CNT": ["VL_COUNT_MASK", ("VL_COUNT_OVERFLOW", None)],
    "SH_CFG": CARCFG,
    "SH_BUDGET": ["VL_BUDGET_MASK"],
    "ACT_CFG": CARCFG,
    "ACT_BUDGET": ["VL_BUDGET_MASK"],
    "WEIGHT": ["VL_WEIGHT_MASK"],
    "SHARE": ["VL_SHARE_NOISE_MASK", "VL_SHARE_EVM_MASK"],
    "COEF": ["VL_COEF_I_MASK", "VL_COEF_Q_MASK"],
    "CAP_ADDR": ["VL_CAPADDR_INDEX_MASK", "VL_CAPADDR_MEM_MASK"],
}

# BUILD reads the build parameters, so a read shows the bits of the simulated
# build and not the field widths. Its fields are decoded from the read of each
# build.
BUILD_FIELDS = [
    ("VL_BUILD_CARRIERS_MASK", "NUM_CARRIERS"),
    ("VL_BUILD_ORDER_MASK", "DPD_ORDER"),
    ("VL_BUILD_MEMORY_MASK", "DPD_MEMORY"),
    ("VL_BUILD_CAP_LOG2_MASK", "CAP_DEPTH"),
]

# One value fills the word of these, so the header gives them no field
WHOLE_WORDS = {"ID", "SH_FREQ", "ACT_FREQ", "ADP_EREF", "ADP_ETRIAL", "ADP_PREF", "ADP_PTRIAL",
               "CAP_DATA", "STEP"}

# Bits that the register unit returns but no field names. ADP_STAT passes the
# sequencer's word whole, and the sequencer drives bits 31:20 to zero.
UNNAMED = {"ADP_STAT": 0xFFF00000}

# Header macros that are addresses, offsets, indices, values or reset words
NOT_FIELDS = re.compile(r"VL_(ADDR_\w+|CAR_\w+|CNT_\w+|NUM_\w+|RESET_\w+|\w+_RESET|ID_VALUE|"
                        r"CAPMEM_\w+|ENGINE_\w+|REASON_\w+|\w+_MIN|\w+_MAX|LAMBDA_FLOOR)")

BITS_WORD = re.compile(
    r"^word ([0-9a-fA-F]+) mapped ([01]) read ([0-9a-fA-F]{8}) act ([0-9a-fA-F]{8})$")
BITS_ACCESS = re.compile(
    r"^access ([0-9a-fA-F]+) accepted ([01]) varied ([0-9a-fA-F]{8}) "
    r"cleared ([0-9a-fA-F]{8}) stray ([0-9a-fA-F]{8}) counter ([0-9a-fA-F]{4}) missed ([01])$")
BITS_PARAMETER = re.compile(r"^parameter (\w+) (\d+)$")
BITS_DONE = re.compile(r"^sweep done, (\d+) words$")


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


# ----------------------------------------------------------------------------
# Field masks against the register unit
# ----------------------------------------------------------------------------
def read_bits(path):
    """Bits read or acting and write effects per word address, and the build parameters."""
    words, reads, accesses, parameters, problems, done, count = {}, {}, {}, {}, [], None, 0
    if not path.is_file():
        return words, accesses, parameters, [f"{path.name}: register bit log missing"]
    for line in path.read_text().splitlines():
        line = line.strip()
        word, access, parameter, end = (pattern.match(line) for pattern in
                                        (BITS_WORD, BITS_ACCESS, BITS_PARAMETER, BITS_DONE))
        if word:
            count += 1
            reads[int(word.group(1), 16)] = int(word.group(3), 16)
            if word.group(2) == "1":
                words[int(word.group(1), 16)] = int(word.group(3), 16) | int(word.group(4), 16)
        elif access:
            values = [int(group, 16) for group in access.groups()]
            accesses[values[0]] = dict(zip(ACCESS_FLAGS, values[1:]), read=reads.get(values[0], 0))
        elif parameter:
            parameters[parameter.group(1)] = int(parameter.group(2))
        elif end:
            done = int(end.group(1))
        elif line.startswith(("word", "access", "parameter", "sweep")):
            problems.append(f"{path.name}: line not understood: {line}")
    if done is None or done != count or len(accesses) != count:
        problems.append(f"{path.name}: sweep incomplete, {count} words, "
                        f"{len(accesses)} access lines")
    return words, accesses, parameters, problems


def lowest_bit(mask):
    return (mask & -mask).bit_length() - 1


def register_at(address, c_header):
    """Name and field table key of the register at a byte address."""
    names = {value: name[len("VL_ADDR_"):] for name, value in c_header.items()
             if name.startswith("VL_ADDR_") and value is not None}
    cnt_base, car_base = c_header["VL_ADDR_CNT_BASE"], c_header["VL_ADDR_CAR_BASE"]
    bank0, bank1 = c_header["VL_ADDR_COEF_BANK0"], c_header["VL_ADDR_COEF_BANK1"]
    if cnt_base <= address < cnt_base + 4 * c_header["VL_NUM_CNT"]:
        counters = {value: name for name, value in c_header.items() if name.startswith("VL_CNT_")}
        return counters.get((address - cnt_base) // 4, "CNT"), "CNT"
    if car_base <= address < bank0:
        carrier, offset = divmod(address - car_base, c_header["VL_CAR_STRIDE"])
        offsets = {value: name[len("VL_CAR_"):] for name, value in c_header.items()
                   if name.startswith("VL_CAR_") and name != "VL_CAR_STRIDE"}
        return (f"carrier {carrier} {offsets[offset]}", offsets[offset]) if offset in offsets else None
    if bank0 <= address < 2 * bank1 - bank0:
        return f"coefficient {address:#05x}", "COEF"
    if address >= c_header["VL_ADDR_STEP_BASE"]:
        return f"step {address:#05x}", "STEP"
    return (names[address], names[address]) if address in names else None


def header_fields(entries, c_header):
    """Readable fields as (name, mask, shift), shift None where the header gives none.

    The header gives no shift macro for a field that starts at bit 0, so any
    other mask without its _SHIFT macro is a problem and not a shift of 0.
    """
    fields, problems = [], []
    for entry in entries:
        shift_needed = None
        if isinstance(entry, tuple):
            mask_name, shift_name = entry
        elif entry.endswith("_MASK"):
            mask_name, shift_name = entry, entry[: -len("_MASK")] + "_SHIFT"
            if shift_name not in c_header:
                shift_name, shift_needed = None, shift_name
        else:
            mask_name, shift_name = None, entry
        mask = c_header.get(mask_name) if mask_name else None
        shift = c_header.get(shift_name) if shift_name else None
        if mask_name is None and shift is not None:
            mask = 1 << shift
        if mask is None or (shift_name and shift is None):
            problems.append(f"cannot read field {mask_name or shift_name}")
        elif shift_needed and lowest_bit(mask):
            problems.append(f"field {mask_name} starts at bit {lowest_bit(mask)}, "
                            f"no {shift_needed}")
        else:
            fields.append((mask_name or shift_name, mask, shift if mask_name else None))
    return fields, problems


def compare_register(name, key, seen, c_header):
    """Each field against the RTL bits between its neighbours in the header."""
    seen &= ~UNNAMED.get(key, 0)
    fields, problems = header_fields(REGISTER_FIELDS[key], c_header)
    differences = [f"{name}: {line}" for line in problems]
    fields = sorted((field for field in fields if field[1]), key=lambda field: lowest_bit(field[1]))

    named = 0
    for index, (field, mask, shift) in enumerate(fields):
        low = fields[index - 1][1].bit_length() if index else 0
        high = lowest_bit(fields[index + 1][1]) if index + 1 < len(fields) else 32
        rtl = seen & ((1 << max(high, low)) - (1 << low))
        if rtl != mask:
            differences.append(f"{name} field {field}: header mask {mask:#010x}, RTL {rtl:#010x}")
        if shift is not None and rtl and shift != lowest_bit(rtl):
            differences.append(f"{name} field {field}: header shift {shift}, RTL {lowest_bit(rtl)}")
        if mask & named:
            differences.append(f"{name} field {field}: overlaps another field")
        named |= mask

    if seen & ~named:
        differences.append(f"{name}: RTL bits {seen & ~named:#010x} named by no header field")
    return differences, len(fields)


def compare_build(seen, parameters, c_header):
    fields, problems = header_fields([mask_name for mask_name, _ in BUILD_FIELDS], c_header)
    layout = {field: (mask, shift or 0) for field, mask, shift in fields}
    differences = [f"BUILD: {line}" for line in problems]
    named = 0
    for mask_name, parameter in BUILD_FIELDS:
        expected = parameters.get(parameter)
        if parameter == "CAP_DEPTH" and expected:
            expected = expected.bit_length() - 1
        if expected is None:
            differences.append(f"BUILD: no {parameter} in the sweep log")
        if mask_name not in layout or expected is None:
            continue
        mask, shift = layout[mask_name]
        named |= mask
        if (seen & mask) >> shift != expected:
            differences.append(f"BUILD field {mask_name}: header mask {mask:#010x} shift {shift} "
                               f"reads {(seen & mask) >> shift}, {parameter} is {expected}")
    if seen & ~named:
        differences.append(f"BUILD: RTL bits {seen & ~named:#010x} named by no header field")
    return differences


def unplaced_fields(c_header):
    """Header macros that no register places and that are not plain values."""
    placed = {mask_name for mask_name, _ in BUILD_FIELDS}
    for entries in REGISTER_FIELDS.values():
        for entry in entries:
            placed.update(name for name in (entry if isinstance(entry, tuple) else (entry,)) if name)
    placed |= {name[: -len("_MASK")] + "_SHIFT" for name in placed if name.endswith("_MASK")}
    return [f"{name}: field macro placed in no register" for name in sorted(c_header)
            if name not in placed and
            (name.endswith(("_MASK", "_SHIFT")) or not NOT_FIELDS.fullmatch(name))]


def compare_fields(words, parameters, c_header):
    differences, compared, keys = [], 0, set()
    for address, seen in sorted(words.items()):
        placed = register_at(address, c_header)
        if placed is None:
            differences.append(f"{address:#05x}: mapped in the RTL, no header register")
            continue
        name, key = placed
        keys.add(key)
        if key == "BUILD":
            differences += compare_build(seen, parameters, c_header)
            compared += len(BUILD_FIELDS)
        elif key in REGISTER_FIELDS:
            found, count = compare_register(name, key, seen, c_header)
            differences += found
            compared += count
        elif key not in WHOLE_WORDS and seen:
            differences.append(f"{name}: RTL bits {seen:#010x}, no header fields")
    for key in sorted((set(REGISTER_FIELDS) | {"BUILD"}) - keys):
        differences.append(f"{key}: register not found in the sweep")
    return differences, compared


# ----------------------------------------------------------------------------
# Access types against the register unit
# ----------------------------------------------------------------------------
ACCESS_FLAGS = ("accepted", "varied", "cleared", "stray", "counter", "missed")
ACCESS_TYPES = "RW|RO|WO|W1C|WC"
SPEC_HEADING = re.compile(r"^(\d+(?:\.\d+)*)\.? +(\S[^\n]*)\n[=\-~^]{3,}\n", re.M)
SPEC_ROW = re.compile(rf"^0x[0-9A-Fa-f]+\s+(\w+)\s+({ACCESS_TYPES})\s", re.M)
SPEC_INLINE = re.compile(rf"``(\w+)``\s+\(0x[0-9A-Fa-f]+,\s+({ACCESS_TYPES})[,)]")
SPEC_CODE = re.compile(rf"\(({ACCESS_TYPES})\)")

WINDOW_SECTIONS = {"COEF": "Coefficient window", "STEP": "Step window"}


def read_access(path):
    """Access type per register name from the register map of the specification."""
    if not path.is_file():
        return {}
    parts = SPEC_HEADING.split(path.read_text())
    sections = {title.strip(): (number, body)
                for number, title, body in zip(parts[1::3], parts[2::3], parts[3::3])}
    if "Register map" not in sections:
        return {}
    chapter = sections["Register map"][0]
    text = "".join(body for number, body in sections.values() if number.split(".")[0] == chapter)
    access = dict(SPEC_ROW.findall(text) + SPEC_INLINE.findall(text))
    if not access:
        return {}
    counters = SPEC_CODE.findall(sections.get("Event counters", ("", ""))[1])
    if len(set(counters)) == 1:
        access["CNT"] = counters[0]
    for key, title in WINDOW_SECTIONS.items():
        codes = SPEC_CODE.findall(sections.get(title, ("", ""))[1])
        if len(set(codes)) == 1:
            access[key] = codes[0]
    return access


def access_fields(key, c_header):
    """Fields as (name, mask) whose bits must all behave as their register's access."""
    if key in WHOLE_WORDS:
        return [(key, 0xFFFFFFFF)]
    entries = REGISTER_FIELDS.get(key, [])
    if key == "BUILD":
        entries = [mask_name for mask_name, _ in BUILD_FIELDS]
    return [(field, mask) for field, mask, _ in header_fields(entries, c_header)[0]]


def compare_access(words, accesses, c_header, spec_access):
    """Each register's swept write effects against its access in the specification."""
    differences, compared, keys = [], 0, set()
    for address, swept in sorted(accesses.items()):
        if address not in words and (swept["stray"] or swept["counter"]):
            differences.append(f"{address:#05x}: unmapped, but a write clears status or counters")
        placed = register_at(address, c_header) if address in words else None
        if placed is None:
            continue
        name, key = placed
        keys.add(key)
        access = spec_access.get(key)
        if access is None:
            differences.append(f"{name}: no access type in the specification")
            continue

        # whole register
        found = []
        counter = 1 << ((address - c_header["VL_ADDR_CNT_BASE"]) // 4) if access == "WC" else 0
        if access == "RO" and swept["accepted"]:
            found.append("a write completes without pslverr")
        if access != "RO" and not swept["accepted"]:
            found.append("no write completes")
        if access == "WO" and swept["read"]:
            found.append(f"reads {swept['read']:#010x}")
        if access != "W1C" and swept["cleared"]:
            found.append(f"a write clears status bits {swept['cleared']:#06x}")
        if swept["stray"]:
            found.append(f"a write clears status bits {swept['stray']:#06x} not written one")
        if swept["counter"] != counter:
            found.append(f"a write clears counters {swept['counter']:#06x}, not {counter:#06x}")
        if access == "WC" and swept["missed"]:
            found.append("a completed write does not clear the counter")

        # each field
        for field, mask in access_fields(key, c_header):
            compared += 1
            varied = swept["varied"] & mask
            if access == "RW" and varied != mask:
                found.append(f"a write of field {field} leaves bits {mask & ~varied:#010x}")
            if access != "RW" and varied:
                found.append(f"a write of field {field} changes bits {varied:#010x}")
            if access == "W1C" and swept["cleared"] & mask != mask:
                found.append(f"a one in field {field} does not clear bits "
                             f"{mask & ~swept['cleared']:#010x}")
        differences += [f"{name}: {access} in the specification, but {line}" for line in found]

    for key in sorted(set(spec_access) - keys):
        differences.append(f"{key}: in the specification, not found in the sweep")
    return differences, compared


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
    parser.add_argument("--spec", type=Path, default=ROOT / "doc/interface.rst")
    parser.add_argument("--bits", type=Path, action="append", required=True,
                        help="log of dv/unit/vl_reg_bits_tb.sv, once per build")
    args = parser.parse_args()

    verilog = read_verilog(args.verilog)
    c_header = read_c(args.header)
    if not verilog or not c_header:
        print("check_header: no definitions found")
        return 1

    words = read_reset_words(args.unit, args.verilog)
    differences = (compare(verilog, c_header) + field_layout(c_header) +
                   compare_reset_words(words, c_header) + unplaced_fields(c_header))
    spec_access = read_access(args.spec)
    if not spec_access:
        differences.append(f"{args.spec.name}: no register access types found")

    field_count = access_count = 0
    for path in args.bits:
        bits, accesses, parameters, problems = read_bits(path)
        fields, count = compare_fields(bits, parameters, c_header)
        access, checked = [], 0
        if spec_access:
            access, checked = compare_access(bits, accesses, c_header, spec_access)
        differences += problems + [f"{path.stem}: {line}" for line in fields + access]
        field_count += count
        access_count += checked
    for line in differences:
        print(line)
    compared = len(verilog) + len(RESET_WORDS)
    print(f"check_header: {compared} values, {field_count} register fields and "
          f"{access_count} field access types compared, {len(differences)} differences")
    return 1 if differences else 0


if __name__ == "__main__":
    sys.exit(main())
