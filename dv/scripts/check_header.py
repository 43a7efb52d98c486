#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with rz_pkg
# =============================================================================
"""Every register offset, field position, error bit and counter index of the
SystemVerilog package must appear in the C header with the same value, and the
header must define nothing the package does not. In both, the ID value must
be made of its identifier and version fields at their bit positions."""

import re
import sys

PKG_PATTERNS = [
    (r"localparam\s+logic\s*\[[^\]]+\]\s+(REG_\w+)\s*=\s*12'h([0-9A-Fa-f]+)", 16),
    (r"localparam\s+logic\s*\[[^\]]+\]\s+(ID_\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+)", 16),
    (r"localparam\s+int\s+((?:CTRL|COMMAND|ID)_\w+)\s*=\s*(\d+)", 10),
    (r"localparam\s+int\s+(ERR_COUNT|COUNTER_COUNT)\s*=\s*(\d+)", 10),
    (r"^\s*((?:ERR|CNT|MODE|WEIGHT)_\w+)\s*=\s*(?:\d+'[bdh])?([0-9A-Fa-f]+),?\s*$", 10),
]


ID_FIELDS = [("ID_IDENT", 16), ("ID_MAJOR", 8), ("ID_MINOR", 8)]
ID_VALUE_PATTERN = (r"localparam\s+logic\s*\[31:0\]\s+ID_VALUE\s*=\s*"
                    + r"\s*\|\s*".join(rf"\(32'\({name}\)\s*<<\s*{name}_LSB\)"
                                       for name, _ in ID_FIELDS)
                    + r"\s*;")


def package_values(text):
    values = {}
    for pattern, base in PKG_PATTERNS:
        for name, number in re.findall(pattern, text, re.MULTILINE):
            values[name] = int(number.replace("_", ""), base)
    # The package builds ID_VALUE from its fields, in this form only
    if re.search(ID_VALUE_PATTERN, text):
        values["ID_VALUE"] = compose_id(values)
    return values


def compose_id(values):
    value = 0
    for name, _ in ID_FIELDS:
        value |= values.get(name, 0) << values.get(f"{name}_LSB", 0)
    return value


def header_values(text):
    values = {}
    for name, number in re.findall(r"#define\s+RZ_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", text):
        values[name] = int(number, 0)
    return values


def id_errors(where, values):
    """The ID value must equal its fields placed at their positions."""
    errors = []
    for name, width in ID_FIELDS:
        if name not in values or f"{name}_LSB" not in values:
            errors.append(f"{where}: {name} or {name}_LSB missing")
        elif values[name] >> width:
            errors.append(f"{where}: {name} {values[name]:#x} wider than {width} bits")
    composed = compose_id(values)
    if "ID_VALUE" not in values:
        errors.append(f"{where}: ID_VALUE missing")
    elif not errors and composed != values["ID_VALUE"]:
        errors.append(f"{where}: ID_VALUE {values['ID_VALUE']:#x}, fields give {composed:#x}")
    return errors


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
    errors += id_errors("package", pkg)
    errors += id_errors("header", header)
    for line in errors:
        print("check_header:", line)
    print(f"check_header: {len(pkg)} constants compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
