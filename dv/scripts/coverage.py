#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge Verilator coverage and check the targets
# =============================================================================
"""Points are merged by source position: the hierarchy of each point is replaced
by its module name before the merge, so a line counts as covered when any
instance at any build size reached it. The counting and the figures are
verilator_coverage's own. The scheduler and the line-card manager are
separate blocks, each merged from its own tests and judged on its own RTL."""

import argparse
import csv
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET_PERCENT = 90.0
DESIGN_PREFIX = "rtl/"
CHECKER_PREFIX = "rtl/assert/"
LC_PREFIXES = ("rtl/rz_lc_", "rtl/assert/rz_lc_")
BLOCK_KINDS = {"scheduler": ("unit", "top"), "line-card": ("lc",)}
SUMMARY_LINE = re.compile(r"^\s+(line|branch|user)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            if not line.startswith("C '"):
                raise ValueError(f"{path}:{number}: unparsed line")
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            points.append((fields, int(count)))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def in_block(block, name):
    return name.startswith(LC_PREFIXES) == (block == "line-card")


def read_exclusions(path):
    with open(path, encoding="utf-8", newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        if not row["reason"].strip():
            raise ValueError(f"exclusion {row['file']} '{row['text']}' has no reason")
    return rows


def source_line(cache, name, number):
    if name not in cache:
        with open(os.path.join(ROOT, name), encoding="utf-8") as handle:
            cache[name] = handle.read().split("\n")
    lines = cache[name]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def excluded_lines(row, cache):
    # From each line holding the text to the next line holding the end text
    source_line(cache, row["file"], 1)
    lines = cache[row["file"]]
    numbers = set()
    for start, text in enumerate(lines, 1):
        if row["text"] not in text:
            continue
        end = start
        if row["until"]:
            end = next((k for k in range(start, len(lines) + 1)
                        if row["until"] in lines[k - 1]), None)
            if end is None:
                raise ValueError(f"exclusion {row['file']} '{row['text']}' has no end")
        numbers.update(range(start, end + 1))
    return numbers


def excluded(fields, rows, used, cache):
    for index, row in enumerate(rows):
        if "lines" not in row:
            row["lines"] = excluded_lines(row, cache)
        if (fields["f"] == row["file"] and int(fields["l"]) in row["lines"]
                and row["point"] in ("*", fields.get("o", ""))):
            used.add(index)
            return True
    return False


def normalize(fields):
    # Key every point by module and source position, not by instance
    module = fields["page"].split("/", 1)[1].split("__", 1)[0]
    fields = dict(fields)
    fields["page"] = f"v_{fields['t']}/{module}"
    fields["h"] = module
    return fields


def tool(args):
    result = subprocess.run(["verilator_coverage", *args], cwd=ROOT, capture_output=True,
                            text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"verilator_coverage {' '.join(args)} failed:\n{result.stderr}")
    return result.stdout


def summary_figures(text):
    figures = {}
    for line in text.splitlines():
        match = SUMMARY_LINE.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    return figures


def holes(points, cache):
    by_file = {}
    for fields, count in points:
        if fields["t"] in ("line", "branch") and count == 0:
            by_file.setdefault(fields["f"], set()).add(int(fields["l"]))
    report = []
    for name in sorted(by_file):
        lines = sorted(by_file[name])
        start = previous = lines[0]
        for number in lines[1:] + [None]:
            if number is not None and number <= previous + 2:
                previous = number
                continue
            span = f"{start}" if start == previous else f"{start}-{previous}"
            report.append(f"{name}:{span}  {source_line(cache, name, start)}")
            if number is not None:
                start = previous = number
    return report


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--block", choices=sorted(BLOCK_KINDS), default="scheduler")
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    out_dir = os.path.join(build_root, "coverage" if args.block == "scheduler"
                           else f"coverage_{args.block}")
    os.makedirs(out_dir, exist_ok=True)

    # Instrumented runs of the block
    tests = [t for t in run_tests.read_lists(args.list)
             if run_tests.instrumented(True, t.build_key) and t.kind in BLOCK_KINDS[args.block]]
    missing = []
    points = []
    runs = 0
    for test in tests:
        path = os.path.join(build_root, "runs", test.label.replace(":", "_"),
                            run_tests.COVERAGE_FILE)
        if os.path.exists(path):
            points.extend(read_points(path))
            runs += 1
        elif test.known_issue:
            # A known issue may stop its run before the data is written
            print(f"coverage: known issue {test.label} left no data and is not counted")
        else:
            missing.append(test.label)
    if missing or not points:
        print(f"coverage: no {args.block} coverage data for "
              + (", ".join(missing) or "any test"))
        return 1

    # Design points and cover properties, keyed by source position
    rows = [row for row in read_exclusions(os.path.join(ROOT, args.exclusions))
            if in_block(args.block, row["file"])]
    used = set()
    cache = {}
    kept = []
    dropped = set()
    for fields, count in points:
        name = fields["f"]
        if not in_block(args.block, name):
            continue
        is_cover = fields["t"] == "user" and name.startswith(CHECKER_PREFIX)
        is_design = (fields["t"] in ("line", "branch") and name.startswith(DESIGN_PREFIX)
                     and not name.startswith(CHECKER_PREFIX))
        if not (is_cover or is_design):
            continue
        fields = normalize(fields)
        if is_design and excluded(fields, rows, used, cache):
            dropped.add(tuple(fields.items()))
            continue
        kept.append((fields, count))
    unused = [f"{rows[i]['file']} '{rows[i]['text']}'" for i in range(len(rows)) if i not in used]
    if unused:
        print("coverage: exclusions that match no point: " + "; ".join(unused))
        return 1

    # Merge and report with verilator_coverage
    kept_path = os.path.join(out_dir, "kept.dat")
    merged_path = os.path.join(out_dir, "merged.dat")
    write_points(kept_path, kept)
    tool(["--write", merged_path, kept_path])
    summary = tool(["--report", "summary,hier", merged_path])
    tool(["--annotate", os.path.join(out_dir, "annotated"), "--annotate-min", "1", merged_path])
    with open(os.path.join(out_dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(summary)
    print(summary, end="")

    merged = read_points(merged_path)
    covers = sorted((fields["o"], count) for fields, count in merged if fields["t"] == "user")
    figures = summary_figures(summary.split("Hierarchy", 1)[0])
    print(f"{runs} runs merged, {len(dropped)} points dropped by {len(rows)} exclusions")
    for name, count in covers:
        print(f"  cover {name:32s} {count}")
    for hole in holes(merged, cache):
        print(f"  hole  {hole}")

    failures = []
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            failures.append(f"no {kind} figure in the verilator_coverage summary")
        elif figures[kind][0] < TARGET_PERCENT:
            failures.append(f"{kind} coverage {figures[kind][0]:.1f} % is below {TARGET_PERCENT} %")
    if not covers:
        failures.append("no cover property found")
    failures += [f"cover property {name} never hit" for name, count in covers if count == 0]
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
