#!/usr/bin/env python3
"""Check that sw/dln_regs.h agrees with rtl/include/dln_regs.vh.

Every localparam of the Verilog include must appear in the C header with the
same value. The header may also give the byte address of each acquisition and
symbol-path word as DLN_REG_<name>, which must equal base + 4 * index. A line
of either file that is not understood is an error, and so is a header name
that cannot be checked. The script then feeds altered copies of both files to
the same check and fails unless every one of them is rejected.
"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
VH_PATH = ROOT / "rtl" / "include" / "dln_regs.vh"
H_PATH = ROOT / "sw" / "dln_regs.h"

VH_PARAM = re.compile(
    r"^localparam\s+(?:integer|\[\s*\d+\s*:\s*0\s*\])\s+([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);\s*(//.*)?$"
)
VH_BLOCK_COMMENT = re.compile(r"^/\*.*\*/$")
VH_SIZED = re.compile(r"^(\d+)'([hdb])([0-9A-Fa-f_]+)$")
H_DEFINE = re.compile(r"^#define\s+([A-Z][A-Z0-9_]*)\s+(0x[0-9A-Fa-f]+u?|\d+u?)$")
H_COMMENT = re.compile(r"^/\*.*\*/$")
H_GUARD = {"#ifndef DLN_REGS_H", "#define DLN_REGS_H", "#endif"}

# word groups whose indices give derived register addresses
WORD_GROUPS = (("DLN_A_", "DLN_ACQ_BASE", "DLN_ACQ_WORDS"), ("DLN_S_", "DLN_SYM_BASE", "DLN_SYM_WORDS"))


class CheckError(Exception):
    pass


def verilog_value(text, known, where):
    text = text.strip()
    sized = VH_SIZED.match(text)
    if sized:
        width, base, digits = sized.groups()
        value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])
        if value >= 1 << int(width):
            raise CheckError(f"{where}: value {text} does not fit its width")
        return value
    if re.fullmatch(r"\d+", text):
        return int(text)
    product = re.fullmatch(r"(\w+)\s*\*\s*(\w+)", text)
    if product:
        factors = []
        for item in product.groups():
            if item.isdigit():
                factors.append(int(item))
            elif item in known:
                factors.append(known[item])
            else:
                raise CheckError(f"{where}: unknown name {item}")
        return factors[0] * factors[1]
    raise CheckError(f"{where}: cannot evaluate '{text}'")


def parse_vh(lines):
    values = {}
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        where = f"dln_regs.vh:{number}"
        if not line or line.startswith("//") or VH_BLOCK_COMMENT.match(line):
            continue
        match = VH_PARAM.match(line)
        if not match:
            raise CheckError(f"{where}: unparsed line: {line}")
        name, text = match.group(1), match.group(2)
        if name in values:
            raise CheckError(f"{where}: {name} defined twice")
        values[name] = verilog_value(text, values, where)
    return values


def parse_h(lines):
    values = {}
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        where = f"dln_regs.h:{number}"
        if not line or line in H_GUARD or H_COMMENT.match(line):
            continue
        match = H_DEFINE.match(line)
        if not match:
            raise CheckError(f"{where}: unparsed line: {line}")
        name, text = match.groups()
        if name in values and name != "DLN_REGS_H":
            raise CheckError(f"{where}: {name} defined twice")
        values[name] = int(text.rstrip("u"), 0)
    return values


def derived_addresses(vh):
    derived = {}
    for prefix, base_name, count_name in WORD_GROUPS:
        for name, index in vh.items():
            if not name.startswith(prefix) or name.endswith("_LSB") or name.endswith("_SPARE"):
                continue
            if not 0 <= index < vh[count_name]:
                raise CheckError(f"{name}: word index {index} outside its group")
            derived["DLN_REG_" + name[len(prefix):]] = vh[base_name] + 4 * index
    return derived


def compare(vh_lines, h_lines):
    vh = parse_vh(vh_lines)
    header = parse_h(h_lines)
    derived = derived_addresses(vh)
    clash = sorted(set(derived) & set(vh))
    if clash:
        raise CheckError(f"derived names clash with the include: {clash}")
    problems = []
    for name, value in vh.items():
        if name not in header:
            problems.append(f"{name} missing from the header")
        elif header[name] != value:
            problems.append(f"{name}: header {header[name]:#x}, include {value:#x}")
    for name, value in derived.items():
        if name not in header:
            problems.append(f"{name} (derived address) missing from the header")
        elif header[name] != value:
            problems.append(f"{name}: header {header[name]:#x}, expected {value:#x}")
    for name in header:
        if name not in vh and name not in derived:
            problems.append(f"{name}: header name with no counterpart in the include")
    if problems:
        raise CheckError("; ".join(problems))
    return len(vh), len(derived)


def altered_copies(vh_lines, h_lines):
    """Yield (label, vh, h) variants that a working check must reject."""
    define_rows = [i for i, line in enumerate(h_lines) if line.startswith("#define DLN_REG_")]
    param_rows = [i for i, line in enumerate(vh_lines) if line.startswith("localparam")]

    changed = list(h_lines)
    row = define_rows[len(define_rows) // 2]
    name, value = changed[row].split()[1:3]
    changed[row] = f"#define {name} {int(value.rstrip('u'), 0) + 4:#06x}u"
    yield "header address off by one word", vh_lines, changed

    changed = list(h_lines)
    changed.insert(len(changed) - 1, "int dln_unexpected;")
    yield "unparsed header line", vh_lines, changed

    changed = list(h_lines)
    del changed[define_rows[0]]
    yield "header define removed", vh_lines, changed

    changed = list(h_lines)
    changed.insert(len(changed) - 1, "#define DLN_REG_UNKNOWN 0x0300u")
    yield "header name without counterpart", vh_lines, changed

    changed = list(vh_lines)
    changed[param_rows[-1]] = changed[param_rows[-1]].replace(";", " + 1;", 1)
    yield "unparsed include line", changed, h_lines

    changed = list(vh_lines)
    changed.append("localparam integer DLN_A_EXTRA = 15;")
    yield "include word without header address", changed, h_lines


def main():
    vh_lines = VH_PATH.read_text().splitlines()
    h_lines = H_PATH.read_text().splitlines()
    try:
        params, addresses = compare(vh_lines, h_lines)
    except CheckError as error:
        print(f"FAIL: {error}")
        return 1
    print(f"header agrees: {params} constants, {addresses} derived addresses")

    for label, vh_copy, h_copy in altered_copies(vh_lines, h_lines):
        try:
            compare(vh_copy, h_copy)
        except CheckError as error:
            print(f"rejected as expected ({label}): {error}")
            continue
        print(f"FAIL: altered copy accepted ({label})")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
