#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults and append them to the table
# =============================================================================
"""Draws lines of one unit's RTL with shuf and gives each the first operator of
a fixed list that applies to it. Control lines (conditions, state updates,
handshakes) and data lines are drawn in equal numbers. Rows are appended to the
table and never rewritten; a later draw only adds rows.

These mutants are deliberate test bugs, applied to a copy of the RTL only.
"""

import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("'(1)", "'(0)"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|state|valid|ready|busy|lock|hold|drained|frozen|release|"
    r"done|start|snap|req|grant|enable|pending|ack|tag|dirty|matched|mask|accept|"
    r"leave|phase|owner|search")

ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w\[\]\.:+\-* ]+?\s*(<=|=)(?!=)")

FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]


def operator_position(expression, operator):
    """First use of operator as an operator; a nonblocking '<=' is skipped."""
    start = 0
    while True:
        at = expression.find(operator, start)
        if at < 0:
            return -1
        depth = expression[:at].count("(") - expression[:at].count(")")
        if operator == "<=" and depth == 0:
            start = at + 2
            continue
        return at


def candidate_lines(path):
    """Lines inside the module that an operator applies to, with their class."""
    lines = open(os.path.join(ROOT, path), encoding="utf-8").read().splitlines()
    found = []
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(("import", "localparam", "parameter", "`")):
            continue
        # Reset conditions, loop headers and elaboration checks are left alone
        if "rst_ni" in code or stripped.startswith("for ") or ": g_" in code:
            continue
        if "<=" not in code and "=" not in code and not stripped.startswith(("if", "end else if")):
            continue
        # Mutate the expression only, never an assignment operator
        assign = ASSIGNMENT.match(code)
        head = assign.group(0) if assign else ""
        expression = code[len(head):]
        for old, new in OPERATORS:
            at = operator_position(expression, old)
            if at >= 0:
                mutated = (head + expression[:at] + new + expression[at + len(old):]
                           + text[len(code):])
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((number, kind, text, mutated))
                break
    return found


def shuffled(items, seed_name):
    """Order items with shuf, seeded by a readable name."""
    numbers = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), f"shuf_seed_{os.getpid()}")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write((seed_name + "\n") * 4096)
    try:
        out = subprocess.run(["shuf", f"--random-source={source}"], input=numbers,
                             capture_output=True, text=True, check=True).stdout
    finally:
        os.remove(source)
    return [items[int(i)] for i in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="label of the catching test")
    parser.add_argument("--seed", required=True, help="readable seed name")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8", newline="") as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}

    pool = {"control": [], "data": []}
    for path in args.files:
        for number, kind, old, new in candidate_lines(path):
            if (path, str(number)) not in taken:
                pool[kind].append((path, number, kind, old, new))

    want_control = (args.count + 1) // 2
    want = {"control": want_control, "data": args.count - want_control}
    drawn = []
    for kind in ("control", "data"):
        order = shuffled(pool[kind], f"{args.seed}_{kind}")
        drawn += order[:want[kind]]
    if len(drawn) < args.count:
        print(f"draw_mutants: only {len(drawn)} candidate lines for {args.unit}")
        return 1

    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    for path, number, kind, old, new in drawn:
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": str(number),
                     "class": kind, "old": old.strip(), "new": new.strip(), "test": args.test})
        next_id += 1

    with open(args.table, "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw_mutants: {len(drawn)} rows added for {args.unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
