#!/usr/bin/env python3
# =============================================================================
# unit_stubs.py : empty copies of the units for top-level timing
# =============================================================================
"""Writes a copy of each named unit that keeps its header and port list and
drops its body, and a file list in which the copies replace the units and
their submodules. Yosys reads the top against these copies, so the top-level
netlist is built in seconds at any size, with each unit left as an instance
whose ports are named as in the unit's own synthesis."""

import argparse
import os
import re


def header_of(text, name):
    start = re.search(r"^module\s+" + name + r"\b", text, re.M)
    if not start:
        raise SystemExit(f"unit_stubs: no module {name}")
    end = re.search(r"^\);\s*$", text[start.start():], re.M)
    if not end:
        raise SystemExit(f"unit_stubs: no end of the port list of {name}")
    return text[start.start():start.start() + end.end()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--files", required=True, help="file list of the design")
    parser.add_argument("--top", required=True, help="file of the top module")
    parser.add_argument("--out", required=True, help="folder for the copies")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    with open(args.files, encoding="utf-8") as handle:
        files = handle.read().split()

    # Packages and interfaces stay, every other module but the top goes
    kept = []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        if path == args.top or not re.search(r"^module\s", text, re.M):
            kept.append(path)
    stubs = []
    for unit in args.units:
        path = next((p for p in files if os.path.basename(p) == unit + ".sv"), None)
        if path is None:
            raise SystemExit(f"unit_stubs: {unit} is not in {args.files}")
        with open(path, encoding="utf-8") as handle:
            stub = header_of(handle.read(), unit) + "\nendmodule\n"
        stub_path = os.path.join(args.out, unit + ".sv")
        with open(stub_path, "w", encoding="utf-8") as handle:
            handle.write(stub)
        stubs.append(stub_path)
    top = kept.pop(kept.index(args.top))
    with open(os.path.join(args.out, "stubs.f"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(kept + stubs + [top]) + "\n")


if __name__ == "__main__":
    main()
