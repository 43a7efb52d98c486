#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with rz_pkg
# =============================================================================
"""Every register offset, field position, error bit and counter index of the
SystemVerilog package must appear in the C header with the same value, and the
header must define nothing the package does not."""

import re
import sys

PKG_PATTERNS = [
    (r"localparam\s+logic\s*\[[^\]]+\]\s+(REG_\w+)\s*=\s*12'h([0-9A-Fa-f]+)", 16),
    (r"localparam\s+logic\s*\[31:0\]\s+(ID_VALUE)\s*=\s*32'h([0-9A-Fa-f_]+)", 16),
    (r"localparam\s+int\s+((?:CTRL|COMMAND)_\w+)\s*=\s*(\d+)", 10),
    (r"localparam\s+int\s+(ERR_COUNT|COUNTER_COUNT)\s*=\s*(\d+)", 10),
    (r"^\s*((?:ERR|CNT|MODE|WEIGHT)_\w+)\s*=\s*(?:\d+'[bdh])?([0-9A-Fa-f]+),?\s*$", 10),
]


def package_values(text):
    values = {}
    for pattern, base in PKG_PATTERNS:
        for name, number in re.findall(pattern, text, re.MULTILINE):
            values[name] = int(number.replace("_", ""), base)
    return values


def header_values(text):
    values = {}
    for name, number in re.findall(r"#define\s+RZ_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", text):
        values[name] = int(number, 0)
    return values


def main():
    pkg_path, header_path = sys.argv[1], sys.argv[2]
    pkg = package_values(open(pkg_path, encoding="utf-8").read())
    header = header_values(open(header_path, encoding="utf-8").read())
    header.pop("CTRL_MODE_MASK", None)
    if len(pkg) < 40:
        print(f"check_header: only {len(pkg)} package constants parsed")
        return 1
    errors = []
    for name, value in sorted(pkg.items()):
        if name not in header:
            errors.append(f"missing in header: {name}")
        elif header[name] != value:
            errors.append(f"{name}: package {value:#x}, header {header[name]:#x}")
    for name in sorted(set(header) - set(pkg)):
        errors.append(f"not in package: {name}")
    for line in errors:
        print("check_header:", line)
    print(f"check_header: {len(pkg)} constants compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
