#!/usr/bin/env python3
"""Check the C register header against the RTL's register map defines."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
VH = ROOT / "rtl/include/mt_defs.vh"
HEADER = ROOT / "sw/include/mt_conc_regs.h"

# RTL define prefix -> header prefix, for each group that software sees
GROUPS = [
    ("MT_REG_", "MT_CONC_REG_", None),
    ("MT_FIELD_", "MT_CONC_FIELD_", None),
    ("MT_MODE_", "MT_CONC_MODE_", None),
    ("MT_FRAME_CLEAR_", "MT_CONC_FRAME_CLEAR_", "bit"),
    ("MT_FRAME_", "MT_CONC_FRAME_", None),
    ("MT_FCMD_", "MT_CONC_FCMD_", None),
    ("MT_COMMIT_", "MT_CONC_COMMIT_", "bit"),
    ("MT_STATUS_", "MT_CONC_STATUS_", "bit"),
    ("MT_CHECK_", "MT_CONC_CHECK_", "bit"),
    ("MT_CLEAR_", "MT_CONC_CLEAR_", "bit"),
    ("MT_REPORT_", "MT_CONC_REPORT_", "bit"),
    ("MT_PATTERN_STATUS_", "MT_CONC_PATTERN_STATUS_", "bit"),
    ("MT_SNAPSHOT_STATUS_", "MT_CONC_SNAPSHOT_STATUS_", "bit"),
    ("MT_PATTERN_WINDOW_", "MT_CONC_PATTERN_WINDOW_", None),
    ("MT_SNAPSHOT_WINDOW_", "MT_CONC_SNAPSHOT_WINDOW_", None),
]
RTL_ONLY = {"MT_MODE_W", "MT_FCMD_W", "MT_FIELDS", "MT_COMMIT_STATUS_W", "MT_CHECK_STATUS_W",
            "MT_FRAME_EVENT_DELAY", "MT_REPORT_W", "MT_REPORT_DELAY", "MT_SNAPSHOT_STATUS_W"}


def verilog_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"b": 2, "d": 10, "h": 16}[match.group(2)])
    return int(text)


def c_number(text):
    text = text.strip()
    shift = re.fullmatch(r"\(1u << (\d+)\)", text)
    if shift:
        return 1 << int(shift.group(1))
    return int(text.rstrip("uU"), 0)


def main():
    rtl = {}
    for name, value in re.findall(r"^`define\s+(MT_\w+)\s+(\S+)\s*$", VH.read_text(), re.M):
        try:
            rtl[name] = verilog_number(value)
        except ValueError:
            pass
    header = {}
    for name, value in re.findall(r"^#define\s+(MT_CONC_\w+)\s+(\S.*?)\s*$", HEADER.read_text(), re.M):
        try:
            header[name] = c_number(value)
        except ValueError:
            pass

    errors = []
    checked = 0
    for rtl_prefix, c_prefix, kind in GROUPS:
        for name, value in rtl.items():
            if not name.startswith(rtl_prefix) or name in RTL_ONLY:
                continue
            # A name of a longer prefix belongs to that prefix's group
            if any(len(other) > len(rtl_prefix) and name.startswith(other) for other, _, _ in GROUPS):
                continue
            c_name = c_prefix + name[len(rtl_prefix):]
            if name.startswith("MT_FIELD_") and c_name.endswith("_W"):
                continue
            expected = (1 << value) if kind == "bit" else value
            if c_name not in header:
                errors.append(f"{c_name} missing from the header (RTL {name} = {value})")
            elif header[c_name] != expected:
                errors.append(f"{c_name} = {header[c_name]:#x}, RTL {name} gives {expected:#x}")
            checked += 1
    if rtl.get("MT_I2C_BASE", -1) << 3 != header.get("MT_CONC_I2C_BASE"):
        errors.append("MT_CONC_I2C_BASE does not match MT_I2C_BASE")
    checked += 1
    for value in ("ID", "REVISION"):
        if rtl.get(f"MT_{value}_VALUE") != header.get(f"MT_CONC_{value}_VALUE"):
            errors.append(f"MT_CONC_{value}_VALUE does not match MT_{value}_VALUE")
        checked += 1

    for error in errors:
        print("FAIL", error)
    if checked < 60:
        print(f"FAIL only {checked} names compared, the parser missed the map")
        return 1
    print(f"{'PASS' if not errors else 'FAIL'} register header: {checked} names compared")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
