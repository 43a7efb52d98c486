#!/usr/bin/env python3
# =============================================================================
# check_lc_header.py : compare the line-card C header with rz_lc_pkg
# =============================================================================
"""Every constant of the line-card package (localparams and enum members)
must appear in the C header as RZ_LC_<name>, with a leading LC_ of the
package name dropped, and with the same value. The header must define nothing
else. CLASS_CTRL_RESET is compared as the CLASS_CTRL register word, with each
field at its CLASS_<FIELD>_BIT or CLASS_<FIELD>_LSB position. A package line
or header line that the script cannot read is an error.

Usage: check_lc_header.py <package.sv> <header.h>
"""

import re
import sys


class ParseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Package
# -----------------------------------------------------------------------------
SIZED = re.compile(r"(\d+)'([bdh])([0-9A-Fa-f_]+)$")
CAST = re.compile(r"(\d+)'\((.+)\)$")
IDENT = re.compile(r"[A-Za-z_]\w*$")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expr, values, widths):
    """Value and width (None when unsized) of a constant expression."""
    expr = expr.strip()
    while expr.startswith("(") and expr.endswith(")") and balanced(expr[1:-1]):
        expr = expr[1:-1].strip()
    if re.fullmatch(r"\d+", expr):
        return int(expr), None
    match = SIZED.match(expr)
    if match:
        width, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base]
        return int(digits.replace("_", ""), radix), int(width)
    match = CAST.match(expr)
    if match:
        width = int(match.group(1))
        value, _ = evaluate(match.group(2), values, widths)
        return value & ((1 << width) - 1), width
    if expr.startswith("{") and expr.endswith("}"):
        value, total = 0, 0
        for part in split_top(expr[1:-1], ","):
            part_value, part_width = evaluate(part, values, widths)
            if part_width is None:
                raise ParseError(f"unsized part {part!r} in a concatenation")
            value = (value << part_width) | part_value
            total += part_width
        return value, total
    if IDENT.match(expr):
        if expr not in values:
            raise ParseError(f"unknown name {expr}")
        return values[expr], widths.get(expr)
    raise ParseError(f"cannot evaluate {expr!r}")


def balanced(text):
    depth = 0
    for char in text:
        depth += char in "({"
        depth -= char in ")}"
        if depth < 0:
            return False
    return depth == 0


def split_top(text, separator):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += char in "({["
        depth -= char in ")}]"
        if char == separator and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def declared_width(type_text):
    type_text = type_text.strip()
    if type_text == "int":
        return None
    if type_text == "logic":
        return 1
    match = re.fullmatch(r"logic\s*\[\s*(\d+)\s*:\s*0\s*\]", type_text)
    if match:
        return int(match.group(1)) + 1
    match = re.fullmatch(r"logic\s*\[\s*(\w+)\s*-\s*1\s*:\s*0\s*\]", type_text)
    if match:
        return match.group(1)
    return "struct:" + type_text


def struct_word(name, body, values):
    """A struct literal as its register word, fields at CLASS_<FIELD>_BIT/_LSB."""
    word = 0
    for item in split_top(body, ","):
        field, _, expr = item.partition(":")
        field = field.strip().upper()
        value, _ = evaluate(expr, values, {})
        positions = [f"CLASS_{field}_BIT", f"CLASS_{field}_LSB"]
        found = [p for p in positions if p in values]
        if len(found) != 1:
            raise ParseError(f"{name}: no register position for field {field}")
        word |= value << values[found[0]]
    return word


def package_values(text):
    text = strip_comments(text)
    values, widths = {}, {}
    # Blocks that hold no constant of their own
    text = re.sub(r"\bfunction\b.*?\bendfunction\b", "", text, flags=re.DOTALL)
    text = re.sub(r"typedef\s+struct\s+packed\s*\{[^}]*\}\s*\w+\s*;", "", text)
    for body, _ in re.findall(r"typedef\s+enum\s+[^{]*\{([^}]*)\}\s*(\w+)\s*;", text):
        for item in split_top(body, ","):
            match = re.fullmatch(r"(\w+)\s*=\s*(.+)", item)
            if not match:
                raise ParseError(f"enum member {item!r}")
            values[match.group(1)], _ = evaluate(match.group(2), values, widths)
    text = re.sub(r"typedef\s+enum\s+[^{]*\{[^}]*\}\s*\w+\s*;", "", text)
    structs = []
    for statement in text.split(";"):
        statement = " ".join(statement.split())
        if not statement or statement in ("endpackage",):
            continue
        if re.fullmatch(r"package \w+", statement):
            continue
        if statement.startswith("endpackage"):
            continue
        match = re.fullmatch(r"localparam\s+(.+?)\s+(\w+)\s*=\s*(.+)", statement)
        if not match:
            raise ParseError(f"package statement {statement[:60]!r}")
        type_text, name, expr = match.groups()
        width = declared_width(type_text)
        if isinstance(width, str) and width.startswith("struct:"):
            literal = re.fullmatch(r"'\{(.*)\}", expr.strip())
            if not literal:
                raise ParseError(f"{name}: struct constant not a literal")
            # Field positions may be declared later in the package
            structs.append((name, literal.group(1)))
            continue
        if isinstance(width, str):
            if width not in values:
                raise ParseError(f"{name}: unknown width {width}")
            width = values[width]
        values[name], _ = evaluate(expr, values, widths)
        if width is not None:
            widths[name] = width
            if values[name] >> width:
                raise ParseError(f"{name}: value wider than {width} bits")
    for name, body in structs:
        values[name] = struct_word(name, body, values)
    return values


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
def header_values(text, path):
    values = {}
    guard = None
    lines = strip_c_comments(text).splitlines()
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line:
            continue
        match = re.fullmatch(r"#ifndef\s+(\w+)", line)
        if match and guard is None:
            guard = match.group(1)
            continue
        if line == f"#define {guard}" or line == "#endif":
            continue
        match = re.fullmatch(r"#define\s+RZ_LC_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", line)
        if not match:
            raise ParseError(f"{path}:{number}: cannot read {line!r}")
        name, number_text = match.groups()
        if name in values:
            raise ParseError(f"{path}:{number}: RZ_LC_{name} defined twice")
        values[name] = int(number_text, 0)
    return values


def strip_c_comments(text):
    # Keep line numbers by replacing each comment with its newlines
    return re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text,
                  flags=re.DOTALL)


def header_name(package_name):
    return package_name[3:] if package_name.startswith("LC_") else package_name


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip().splitlines()[-1])
        return 2
    pkg_path, header_path = sys.argv[1], sys.argv[2]
    try:
        pkg = package_values(open(pkg_path, encoding="utf-8").read())
        header = header_values(open(header_path, encoding="utf-8").read(), header_path)
    except (OSError, ParseError) as error:
        print(f"check_lc_header: {error}")
        return 1

    expected = {}
    errors = []
    for name, value in pkg.items():
        key = header_name(name)
        if key in expected:
            errors.append(f"two package names map to RZ_LC_{key}")
        expected[key] = value
    if len(expected) < 60:
        errors.append(f"only {len(expected)} package constants read")
    for key, value in sorted(expected.items()):
        if key not in header:
            errors.append(f"missing in header: RZ_LC_{key}")
        elif header[key] != value:
            errors.append(f"RZ_LC_{key}: package {value:#x}, header {header[key]:#x}")
    for key in sorted(set(header) - set(expected)):
        errors.append(f"not in package: RZ_LC_{key}")
    for line in errors:
        print("check_lc_header:", line)
    print(f"check_lc_header: {len(expected)} constants compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
