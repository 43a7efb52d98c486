#!/usr/bin/env python3
# =============================================================================
# reset_tree.py : reset buffer tree figures from the slow-corner Liberty
# =============================================================================
"""Prints the figures from which report.tcl estimates the buffered reset net
that layout builds: the buffer, its fanout per tree stage, the delay and
output slew of one stage, and the delay per micron of a repeated wire."""

import argparse
import fnmatch
import gzip
import math
import re


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def cell_blocks(text):
    starts = [match for match in re.finditer(r"^\s*cell \(([^)]+)\)", text, re.M)]
    for index, match in enumerate(starts):
        end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
        yield match.group(1), text[match.start():end]


def table(block, kind):
    match = re.search(kind + r" \(\w+\) \{\s*index_1 \(\"([^\"]+)\"\);\s*"
                      r"index_2 \(\"([^\"]+)\"\);\s*values \((.*?)\);", block, re.S)
    if not match:
        raise SystemExit(f"reset_tree: no {kind} table")
    slews = [float(value) for value in match.group(1).split(",")]
    loads = [float(value) for value in match.group(2).split(",")]
    rows = [[float(value) for value in row.split(",")]
            for row in re.findall(r"\"([^\"]+)\"", match.group(3))]
    return slews, loads, rows


# Bilinear, and linear beyond the table's edges as in OpenSTA
def lookup(values, slew, load):
    slews, loads, rows = values

    def place(axis, point):
        for index in range(len(axis) - 2):
            if point <= axis[index + 1]:
                break
        else:
            index = len(axis) - 2
        return index, (point - axis[index]) / (axis[index + 1] - axis[index])

    row, row_fraction = place(slews, slew)
    column, column_fraction = place(loads, load)
    low = rows[row][column] + column_fraction * (rows[row][column + 1] - rows[row][column])
    high = rows[row + 1][column] + column_fraction * (rows[row + 1][column + 1] - rows[row + 1][column])
    return low + row_fraction * (high - low)


class Buffer:
    def __init__(self, name, block):
        self.name = name
        pin = re.search(r"pin \(A\) \{.*?\bcapacitance : ([0-9.]+);", block, re.S)
        self.input_cap = float(pin.group(1))
        self.tables = {kind: table(block, kind) for kind in
                       ("cell_rise", "cell_fall", "rise_transition", "fall_transition")}

    # Worse edge of a stage that is driven by a stage like itself, so its input
    # slew is taken at the fixed point of the slew tables
    def stage(self, load):
        slew = self.tables["rise_transition"][0][0]
        for _ in range(100):
            slew = max(lookup(self.tables["rise_transition"], slew, load),
                       lookup(self.tables["fall_transition"], slew, load))
        delay = max(lookup(self.tables["cell_rise"], slew, load),
                    lookup(self.tables["cell_fall"], slew, load))
        return delay, slew

    # Least delay per micron of a wire with this buffer repeated along it, from
    # the stage delay at the segment's load and the Elmore delay of the segment
    def repeated_wire(self, resistance, capacitance):
        best = None
        for segment in range(5, 2001, 5):
            delay, _ = self.stage(capacitance * segment + self.input_cap)
            delay += resistance * segment * (capacitance * segment / 2 + self.input_cap)
            if best is None or delay / segment < best[0]:
                best = (delay / segment, segment)
        return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rc", required=True, help="platform script with set_wire_rc")
    parser.add_argument("--dont-use", default="", help="cell patterns the flow leaves out")
    parser.add_argument("liberty", nargs="+", help="Liberty files of the slow corner")
    arguments = parser.parse_args()

    # Signal wire RC in kilohm and femtofarad per micron, as the flow estimates it
    rc_text = read_text(arguments.rc)
    rc = re.search(r"^set_wire_rc -signal -resistance ([0-9.Ee+-]+) -capacitance ([0-9.Ee+-]+)",
                   rc_text, re.M)
    if not rc:
        raise SystemExit(f"reset_tree: no set_wire_rc -signal in {arguments.rc}")
    resistance, capacitance = float(rc.group(1)), float(rc.group(2))

    dont_use = arguments.dont_use.split()
    buffers = []
    for path in arguments.liberty:
        text = read_text(path)
        if not re.search(r'time_unit : "1ps"', text) or \
           not re.search(r"capacitive_load_unit \(1,\s*ff\)", text):
            continue
        for name, block in cell_blocks(text):
            if not re.match(r"BUFx", name) or any(fnmatch.fnmatch(name, pattern) for pattern in dont_use):
                continue
            buffers.append(Buffer(name, block))
    if not buffers:
        raise SystemExit("reset_tree: no buffer in the Liberty files")

    # Buffer: the one with the least delay per micron of repeated wire
    wires = [(buffer.repeated_wire(resistance, capacitance), buffer) for buffer in buffers]
    (wire_delay, segment), buffer = min(wires, key=lambda item: item[0][0])

    # Fanout per stage: least stage delay per e-fold of fanout
    fanouts = []
    for fanout in range(2, 65):
        delay, slew = buffer.stage(fanout * buffer.input_cap)
        fanouts.append((delay / math.log(fanout), fanout, delay, slew))
    _, fanout, stage_delay, stage_slew = min(fanouts)

    print(f"buffer {buffer.name}")
    print(f"input_cap {buffer.input_cap:.3f}")
    print(f"fanout {fanout}")
    print(f"stage_delay {stage_delay:.1f}")
    print(f"stage_slew {stage_slew:.1f}")
    print(f"wire_resistance {resistance:.6f}")
    print(f"wire_capacitance {capacitance:.6f}")
    print(f"segment {segment}")
    print(f"wire_delay {wire_delay:.4f}")


if __name__ == "__main__":
    main()
