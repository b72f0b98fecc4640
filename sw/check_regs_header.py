#!/usr/bin/env python3
"""Compare sw/sgn_regs.h with the register map package and the shared packages."""

import ast
import math
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "sgn_regs.h"
REGS_RTL = ROOT / "rtl" / "host" / "sgn_regs_pkg.sv"
PKG_RTL = ROOT / "rtl" / "pkg" / "sgn_pkg.sv"
ACQ_PKG_RTL = ROOT / "rtl" / "acq" / "sgn_acq_pkg.sv"
LOCK_PKG_RTL = ROOT / "rtl" / "lock" / "sgn_lock_pkg.sv"

# Registers whose fields the header gives one macro each. Two registers of
# the same layout (JOB_LFSR1_A and JOB_LFSR2_A) share one group.
FIELD_GROUPS = {
    "ACQ_CTRL": ["ACQ_CTRL"],
    "ACQ_STATUS": [],
    "ACQ_UNBROKEN": [],
    "JOB_CODE": ["JOB_CODE"],
    "JOB_LFSR_A": ["JOB_LFSR1_A", "JOB_LFSR2_A"],
    "JOB_LFSR_B": ["JOB_LFSR1_B", "JOB_LFSR2_B"],
    "JOB_SHAPE": ["JOB_SHAPE"],
    "JOB_SCALE": ["JOB_SCALE"],
    "JOB_WINDOW": ["JOB_WINDOW"],
    "JOB_THRESH": ["JOB_THRESH"],
    "JOB_ARM": ["JOB_ARM"],
    "JOB_PUSH": [],
    "REC_CTRL": ["REC_CTRL"],
    "LOCK_CFG": ["LOCK_CFG"],
    "LPROF_CN0": ["LPROF_CN0"],
    "LPROF_OUT": ["LPROF_OUT"],
    "LPROF_HOLD": ["LPROF_HOLD"],
    "LPROF_SLIP": ["LPROF_SLIP"],
    "LPROF_SP": ["LPROF_SP"],
    "LPROF_CMD": [],
    "XC_CTRL": ["XC_CTRL"],
    "XC_GAP": ["XC_GAP"],
    "XC_TABLE": [],
    "LOCK_STATE": [],
    "TMPL_SHAPE": ["TMPL_SHAPE"],
    "TMPL_WARM": ["TMPL_WARM"],
    "TMPL_SCALE": ["TMPL_SCALE"],
    "TMPL_THRESH": ["TMPL_THRESH"],
    "TMPL_CMD": [],
}

# Registers that hold one entry per byte, each laid out as the XC_TABLE group.
PER_BYTE_GROUPS = {
    "XC_TABLE": ["XC_TABLE_L1_A", "XC_TABLE_L1_B", "XC_TABLE_L5_A", "XC_TABLE_L5_B"],
}

passed = 0
failed = 0


def check(ok, what):
    global passed, failed
    if ok:
        passed += 1
    else:
        failed += 1
        print(f"FAIL: {what}")


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text, 0)


def c_number(text):
    text = text.strip()
    shift = re.fullmatch(r"\(1u << (\d+)\)", text)
    if shift:
        return 1 << int(shift.group(1))
    return int(text.rstrip("uUlL"), 0)


def evaluate(expression, values):
    """Value of a constant expression of integers, known names and $clog2."""
    tree = ast.parse(expression.strip().replace("$clog2", "clog2"), mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in values:
            return values[node.id]
        if isinstance(node, ast.BinOp):
            left, right = walk(node.left), walk(node.right)
            ops = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b,
                   ast.Mult: lambda a, b: a * b, ast.Div: lambda a, b: a // b,
                   ast.Pow: lambda a, b: a ** b}
            if type(node.op) in ops:
                return ops[type(node.op)](left, right)
        if (isinstance(node, ast.Call) and isinstance(node.func, ast.Name)
                and node.func.id == "clog2" and len(node.args) == 1):
            return max(0, math.ceil(math.log2(walk(node.args[0]))))
        raise ValueError(f"cannot evaluate {expression!r}")

    return walk(tree)


def header_defines(text):
    defines = {}
    for match in re.finditer(r"^#define\s+(SGN_\w+)\s+(0x[0-9A-Fa-f]+u|\d+u|\(1u << \d+\))\s*$",
                             text, re.M):
        defines[match.group(1)] = c_number(match.group(2))
    return defines


def package_values(text, known=None):
    values = dict(known or {})
    for match in re.finditer(r"localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);",
                             text):
        expression = match.group(2).strip()
        try:
            values[match.group(1)] = sv_number(expression)
        except ValueError:
            # Expressions of earlier integer parameters
            try:
                values[match.group(1)] = evaluate(expression, values)
            except (ValueError, SyntaxError, ZeroDivisionError):
                pass
    for match in re.finditer(r"^\s*(\w+)\s*=\s*(\d*'[hdb][0-9a-fA-F_]+|\d+)\s*,?\s*$", text,
                             re.M):
        values[match.group(1)] = sv_number(match.group(2))
    return values


# A field macro of the header as (mask, shift) of the register word: a bit
# (1u << n), an insert ((uint32_t)(x) & M) << S or an extract
# ((uint32_t)(v) >> S) & M, without the shift when it is zero.
FIELD_FORMS = [
    (re.compile(r"\(1u << (\d+)\)"), lambda m: (1, int(m.group(1)))),
    (re.compile(r"\(\(\(uint32_t\)\((\w+)\) & (0x[0-9A-Fa-f]+)u\) << (\d+)\)"),
     lambda m: (int(m.group(2), 16), int(m.group(3)))),
    (re.compile(r"\(\(uint32_t\)\((\w+)\) & (0x[0-9A-Fa-f]+)u\)"),
     lambda m: (int(m.group(2), 16), 0)),
    (re.compile(r"\(\(\(uint32_t\)\((\w+)\) >> (\d+)\) & (0x[0-9A-Fa-f]+)u\)"),
     lambda m: (int(m.group(3), 16), int(m.group(2)))),
]


def header_field(body):
    for pattern, value in FIELD_FORMS:
        match = pattern.fullmatch(body.strip())
        if match:
            return value(match)
    return None


def check_fields(header_text, regs_text, values, rw_masks):
    """Field macros of the registers in FIELD_GROUPS against the RTL positions."""
    prefixes = "|".join(sorted(FIELD_GROUPS, key=len, reverse=True))
    rtl_ints = {m.group(1): evaluate(m.group(2), values) for m in re.finditer(
        rf"localparam\s+int\s+((?:{prefixes})_\w+)\s*=\s*([^;]+);", regs_text)}
    macros = {}
    for match in re.finditer(r"^#define\s+SGN_(\w+?)(\(\w+\))?[ \t]+(.+?)\s*$", header_text, re.M):
        macros[match.group(1)] = (match.group(2) is not None, match.group(3))

    for group, registers in FIELD_GROUPS.items():
        rtl_fields = {}
        for name, value in rtl_ints.items():
            if not name.startswith(group + "_"):
                continue
            field = name[len(group) + 1:]
            if field.endswith("_LSB"):
                base = field[:-len("_LSB")]
                width = rtl_ints.get(f"{group}_{base}_W")
                check(width is not None, f"{name} has no {group}_{base}_W in sgn_regs_pkg.sv")
                if width is not None:
                    rtl_fields[base] = ((1 << width) - 1, value)
            elif field.endswith("_W"):
                check(f"{name[:-2]}_LSB" in rtl_ints, f"{name} has no {name[:-2]}_LSB")
            else:
                rtl_fields[field] = (1, value)
        hdr_fields = {}
        for name, (function_like, body) in macros.items():
            if not name.startswith(group + "_") or name.endswith("_RESET"):
                continue
            # Another group with a longer name owns it (ACQ_STATUS is not ACQ_CTRL).
            if any(other != group and other.startswith(group + "_") and name.startswith(other + "_")
                   for other in FIELD_GROUPS):
                continue
            parsed = header_field(body)
            check(parsed is not None or not function_like,
                  f"SGN_{name}: field macro not in a form this check reads: {body}")
            if parsed is not None:
                hdr_fields[name[len(group) + 1:]] = parsed
        check(len(rtl_fields) > 0, f"no field of {group} in sgn_regs_pkg.sv")
        check(len(hdr_fields) > 0, f"no field of {group} in the header")
        for field in sorted(set(rtl_fields) | set(hdr_fields)):
            check(field in rtl_fields, f"SGN_{group}_{field} has no field in sgn_regs_pkg.sv")
            check(field in hdr_fields, f"{group}_{field} has no SGN_{group}_{field} in the header")
            if field in rtl_fields and field in hdr_fields:
                mask, shift = rtl_fields[field]
                check(hdr_fields[field] == (mask, shift),
                      f"SGN_{group}_{field}: header mask {hdr_fields[field][0]:#x} shift "
                      f"{hdr_fields[field][1]}, RTL mask {mask:#x} shift {shift}")
        # The writable bits of a read-write register are exactly its fields.
        union = 0
        for mask, shift in hdr_fields.values():
            union |= mask << shift
        for register in registers:
            check(register in rw_masks, f"{register} is not a read-write register in the RTL")
            if register in rw_masks:
                check(rw_masks[register] == union,
                      f"{register}: RTL write mask {rw_masks[register]:#010x}, header fields "
                      f"{union:#010x}")
        for register in PER_BYTE_GROUPS.get(group, []):
            check(union < 0x100, f"{group} fields do not fit one byte: {union:#x}")
            check(register in rw_masks, f"{register} is not a read-write register in the RTL")
            if register in rw_masks:
                check(rw_masks[register] == union * 0x0101_0101,
                      f"{register}: RTL write mask {rw_masks[register]:#010x}, header fields "
                      f"{union:#04x} in every byte")


def rw_mask_table(regs_text, table="RW"):
    addr_list = re.search(rf"\b{table}_ADDR\[NUM_{table}\]\s*=\s*'\{{([^}}]*)\}}", regs_text)
    mask_list = re.search(rf"\b{table}_MASK\[NUM_{table}\]\s*=\s*'\{{([^}}]*)\}}", regs_text)
    check(addr_list is not None and mask_list is not None,
          f"{table}_ADDR or {table}_MASK not found")
    if addr_list is None or mask_list is None:
        return {}
    names = [n.strip()[len("ADDR_"):] for n in addr_list.group(1).split(",")]
    masks = [sv_number(m) for m in mask_list.group(1).split(",")]
    check(len(names) == len(masks),
          f"{len(names)} {table}_ADDR entries, {len(masks)} {table}_MASK entries")
    return dict(zip(names, masks))


def main():
    header_text = HEADER.read_text()
    regs_text = REGS_RTL.read_text()
    pkg_text = PKG_RTL.read_text()
    header = header_defines(header_text)
    pkg = package_values(pkg_text)
    acq = package_values(ACQ_PKG_RTL.read_text(), pkg)
    lock = package_values(LOCK_PKG_RTL.read_text(), acq)
    regs = package_values(regs_text, lock)

    # REGISTER ADDRESSES
    rtl_addr = {
        m.group(1): sv_number(m.group(2))
        for m in re.finditer(r"localparam\s+logic\s*\[AXIL_AW-1:0\]\s+ADDR_(\w+)\s*=\s*([^;]+);",
                             regs_text)
    }
    hdr_addr = {name[len("SGN_REG_"):]: value for name, value in header.items()
                if name.startswith("SGN_REG_")}
    check(len(rtl_addr) > 0, "no ADDR_ localparam found in sgn_regs_pkg.sv")
    check(len(hdr_addr) > 0, "no SGN_REG_ define found in sgn_regs.h")
    for name in sorted(set(rtl_addr) | set(hdr_addr)):
        check(name in rtl_addr, f"SGN_REG_{name} has no ADDR_{name} in the RTL")
        check(name in hdr_addr, f"ADDR_{name} has no SGN_REG_{name} in the header")
        if name in rtl_addr and name in hdr_addr:
            check(rtl_addr[name] == hdr_addr[name],
                  f"{name}: header 0x{hdr_addr[name]:04X}, RTL 0x{rtl_addr[name]:04X}")

    # IDENTIFICATION VALUES
    for name in ("ID_VALUE", "VERSION_VALUE"):
        match = re.search(rf"localparam\s+logic\s*\[[^\]]*\]\s+{name}\s*=\s*([^;]+);", regs_text)
        check(match is not None, f"{name} not found in sgn_regs_pkg.sv")
        check(f"SGN_{name}" in header, f"SGN_{name} not found in the header")
        if match and f"SGN_{name}" in header:
            check(sv_number(match.group(1)) == header[f"SGN_{name}"], f"{name} differs")

    # STATUS AND COMMAND BITS
    for prefix in ("STATUS_", "MEAS_CMD_"):
        rtl_bits = {m.group(1): int(m.group(2)) for m in re.finditer(
            rf"localparam\s+int\s+{prefix}(\w+)\s*=\s*(\d+);", regs_text)}
        hdr_bits = {name[len("SGN_" + prefix):]: value for name, value in header.items()
                    if name.startswith("SGN_" + prefix)}
        check(len(rtl_bits) > 0, f"no {prefix} localparam found in sgn_regs_pkg.sv")
        for name in sorted(set(rtl_bits) | set(hdr_bits)):
            check(name in rtl_bits, f"SGN_{prefix}{name} has no {prefix}{name} in the RTL")
            check(name in hdr_bits, f"{prefix}{name} has no SGN_{prefix}{name} in the header")
            if name in rtl_bits and name in hdr_bits:
                check(hdr_bits[name] == 1 << rtl_bits[name],
                      f"SGN_{prefix}{name} is {hdr_bits[name]:#x}, RTL bit {rtl_bits[name]}")

    # PACKAGE CONSTANTS
    pairs = [("NUM_CHANNELS", "SGN_NUM_CHANNELS"), ("REC_UNIT_BYTES", "SGN_REC_UNIT_BYTES"),
             ("REC_CORR", "SGN_REC_CORR"), ("REC_EVENT", "SGN_REC_EVENT"),
             ("REC_NO_CHANNEL", "SGN_REC_NO_CHANNEL"), ("CORR_REC_UNITS", "SGN_CORR_REC_UNITS"),
             ("EVENT_REC_UNITS", "SGN_EVENT_REC_UNITS"), ("NUM_TAPS", "SGN_NUM_TAPS"),
             ("REC_MEAS_HDR", "SGN_REC_MEAS_HDR"), ("REC_MEAS_CH", "SGN_REC_MEAS_CH"),
             ("MEAS_HDR_REC_UNITS", "SGN_MEAS_HDR_REC_UNITS"),
             ("MEAS_CH_REC_UNITS", "SGN_MEAS_CH_REC_UNITS"),
             ("NUM_PROFILES", "SGN_NUM_PROFILES"), ("MEAS_PERIOD_MIN", "SGN_MEAS_PERIOD_MIN"),
             ("AID_L1_RESET", "SGN_TLP_AID_L1_RESET"), ("AID_L5_RESET", "SGN_TLP_AID_L5_RESET")]
    for prefix in ("EV_", "TL_", "TAP_", "CMD_"):
        for name in pkg:
            if name.startswith(prefix) and name not in ("TL_NONE",):
                pairs.append((name, f"SGN_{name}"))
    for name in pkg:
        if name.startswith("IRQ_") and name != "IRQ_W":
            pairs.append((name, f"SGN_{name}"))
    pairs += [("REC_ACQ", "SGN_REC_ACQ"), ("ACQ_REC_UNITS", "SGN_ACQ_REC_UNITS"),
              ("RS_RATE_RESET", "SGN_ACQ_RS_RATE_RESET"),
              ("RS_PERIOD_RESET", "SGN_ACQ_RS_PERIOD_RESET"),
              ("ACQ_CTRL_RESET", "SGN_ACQ_CTRL_RESET"),
              ("ACQ_RESULT_REGS", "SGN_ACQ_RESULT_REGS")]
    pairs += [("XC_CTRL_RESET", "SGN_XC_CTRL_RESET"), ("XC_BIT_RESET", "SGN_XC_BIT_RESET"),
              ("REC_L5_CODE_RATE0_RESET", "SGN_REC_L5_CODE_RATE0_RESET"),
              ("REC_L5_PERIOD0_LO_RESET", "SGN_REC_L5_PERIOD0_LO_RESET"),
              ("NUM_LOCK_PROFILES", "SGN_NUM_LOCK_PROFILES"),
              ("NUM_TEMPLATES", "SGN_NUM_TEMPLATES"), ("XC_ENTRIES", "SGN_XC_ENTRIES")]
    for prefix in ("LOSS_", "FALSE_", "DIR_", "DROP_"):
        names = [name for name in lock if name.startswith(prefix) and name not in acq]
        check(len(names) > 0, f"no {prefix} localparam found in sgn_lock_pkg.sv")
        pairs += [(name, f"SGN_{name}") for name in names]
    acq_flags = [name for name in acq if name.startswith("ACQ_FLAG_")]
    check(len(acq_flags) > 0, "no ACQ_FLAG_ localparam found in sgn_acq_pkg.sv")
    pairs += [(name, f"SGN_{name}") for name in acq_flags]
    for name in header:
        if name.startswith("SGN_ACQ_FLAG_"):
            check(name[len("SGN_"):] in acq, f"{name} has no {name[len('SGN_'):]} in sgn_acq_pkg.sv")
    for pkg_name, hdr_name in pairs:
        check(pkg_name in regs, f"{pkg_name} not found in the packages")
        check(hdr_name in header, f"{hdr_name} not found in the header")
        if pkg_name in regs and hdr_name in header:
            expect = regs[pkg_name]
            if pkg_name.startswith("IRQ_") or pkg_name.startswith("ACQ_FLAG_"):
                expect = 1 << expect
            check(expect == header[hdr_name],
                  f"{hdr_name} is {header[hdr_name]:#x}, package gives {expect:#x}")

    # LOCK FLAGS
    # One-bit flags are bits of the flags byte, the two-bit ones extract macros.
    lock_flags = {name: value for name, value in pkg.items() if name.startswith("LF_")}
    check(len(lock_flags) > 0, "no LF_ localparam found in sgn_pkg.sv")
    wide_flags = {"LF_MODE": 2, "LF_SLIP": 2}
    flag_macros = {m.group(1): m.group(2) for m in re.finditer(
        r"^#define\s+SGN_(LF_\w+?)(?:\(\w+\))?[ \t]+(.+?)\s*$", header_text, re.M)}
    for name in sorted(set(lock_flags) | set(flag_macros)):
        check(name in lock_flags, f"SGN_{name} has no {name} in sgn_pkg.sv")
        check(name in flag_macros, f"{name} has no SGN_{name} in the header")
        if name in lock_flags and name in flag_macros:
            width = wide_flags.get(name, 1)
            check(header_field(flag_macros[name]) == ((1 << width) - 1, lock_flags[name]),
                  f"SGN_{name} is {flag_macros[name]}, sgn_pkg.sv gives bit {lock_flags[name]} "
                  f"width {width}")

    # REGISTER FIELDS
    rw_masks = rw_mask_table(regs_text)
    lock_rw_masks = rw_mask_table(regs_text, "LOCK_RW")
    for name in sorted(set(rw_masks) & set(lock_rw_masks)):
        check(False, f"{name} is in both RW_ADDR and LOCK_RW_ADDR")
    check_fields(header_text, regs_text, regs, {**rw_masks, **lock_rw_masks})

    # DUMP FLAG POSITIONS
    match = re.search(r"typedef struct packed \{([^{}]*)\}\s*dump_flags_t;", pkg_text)
    check(match is not None, "dump_flags_t not found in sgn_pkg.sv")
    if match:
        fields = re.findall(r"logic\s+(\w+);", match.group(1))
        for position, field in enumerate(reversed(fields)):
            name = f"SGN_FLAG_{field.upper()}"
            check(name in header, f"{name} not found in the header")
            if name in header:
                check(header[name] == 1 << position, f"{name} is not bit {position}")

    # C COMPILE
    compiler = shutil.which("cc") or shutil.which("gcc")
    check(compiler is not None, "no C compiler found to check the header")
    if compiler:
        result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror",
                                 "-fsyntax-only", "-x", "c", str(HEADER)],
                                capture_output=True, text=True, check=False)
        check(result.returncode == 0, f"header does not compile: {result.stderr.strip()}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
