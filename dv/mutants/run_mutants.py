#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each tabled fault to a copy and run its test
# =============================================================================
"""Every row of the table is a deliberate test bug. It is applied to a copy of
the repository, never to the product, and the row's test is run on the copy.
A mutant is killed when its test builds and then fails (the testbench's cycle
watchdog counts). A build error or a wall-clock time-out is no kill. A
surviving mutant fails the run unless it is waived with a reason.

Under make, --makefile writes one rule per row, --one runs a row and keeps its
outcome beside the row's folder, and --report reads the outcomes back.

Only rows of the units named in the units file are written as rules, run and
reported. A unit is named there once every row of its own is killed or waived.
Rows of other units stay in the table, and the report counts them by unit."""

import argparse
import concurrent.futures as futures
import csv
import os
import resource
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COPY_DIRS = ["rtl", "dv", "sw", "syn"]
RUN_TIMEOUT_S = 1800
LIST_FILES = {"unit": "unit_tests.txt", "top": "top_tests.txt", "lc": "lc_tests.txt"}
OUTCOME_FILE = "outcome"
UNITS_FILE = os.path.join(ROOT, "dv/mutants/ci_units.txt")


def read_table(path):
    with open(path, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def read_units(path):
    with open(path, encoding="utf-8") as handle:
        units = [line.split("#", 1)[0].strip() for line in handle]
    return {unit for unit in units if unit}


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        for row in read_table(path):
            if not row["reason"].strip():
                raise ValueError(f"waiver of mutant {row['id']} has no reason")
            waivers[row["id"]] = row["reason"]
    return waivers


def work_dir(build_root, row):
    return os.path.join(build_root, f"m{int(row['id']):03d}")


def apply_row(row, work):
    """Copy the repository to work and apply the row there. False when the
    row's line is gone."""
    shutil.rmtree(work, ignore_errors=True)
    for name in COPY_DIRS:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(work, name),
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(work, row["file"])
    lines = open(target, encoding="utf-8").read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; follow the text when it is unique
        matches = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, build_root):
    work = work_dir(build_root, row)
    if not apply_row(row, work):
        return row, "line gone"

    list_file = LIST_FILES[row["test"].split(":", 1)[0]]
    cmd = [sys.executable, os.path.join(work, "dv/scripts/run_tests.py"),
           "--build", os.path.join(work, "build"), "--jobs", "2", "--mutant",
           "--list", os.path.join(work, "dv/tests/cases", list_file), "--only", row["test"]]
    try:
        result = subprocess.run(cmd, cwd=work, capture_output=True, text=True,
                                timeout=RUN_TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return row, "time-out"
    with open(os.path.join(work, "run.log"), "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    if "FAILED, see" in result.stdout:
        return row, "no build"
    if "no test selected" in result.stdout:
        return row, "no test"
    # A run stopped from outside, with no failed test in its report, is no kill
    if result.returncode < 0 or (result.returncode != 0 and "\nFAIL " not in "\n" + result.stdout):
        return row, "stopped"
    if "exit timeout" in result.stdout:
        return row, "time-out"
    if result.returncode != 0:
        shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
        return row, "killed"
    return row, "survived"


def outcome_line(row, outcome):
    return f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} {outcome}"


def processor_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def summarize(outcomes, waivers):
    killed = sum(1 for _, o in outcomes if o == "killed")
    bad = []
    for row, outcome in sorted(outcomes, key=lambda x: int(x[0]["id"])):
        if outcome == "killed":
            continue
        if outcome == "survived" and row["id"] in waivers:
            print(f"waived: mutant {row['id']}: {waivers[row['id']]}")
            continue
        bad.append((row, outcome))
        print(f"not killed: mutant {row['id']} ({outcome}): {row['old']}  ->  {row['new']}")
    if len(waivers) > 2:
        print("run_mutants: more than two waivers")
        bad.append(({"id": "waivers"}, "too many"))
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


def write_if_changed(path, text):
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)


def write_makefile(path, rows):
    # Rows of one test run one after the other, so that every row after the
    # first finds the objects of its unchanged files in the compiler cache
    names = [f"mutant-{int(row['id']):03d}" for row in rows]
    lines = ["# Generated by dv/mutants/run_mutants.py --makefile from the mutant table", "",
             "MUTANT_RUNS := " + " ".join(names), "", ".PHONY: $(MUTANT_RUNS)", ""]
    previous = {}
    for row, name in zip(rows, names):
        after = f" | {previous[row['test']]}" if row["test"] in previous else ""
        lines += [f"{name}:{after}", f"\t+-@$(RUN_MUTANTS) --one {row['id']}", ""]
        previous[row["test"]] = name
    write_if_changed(path, "\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.tsv"))
    parser.add_argument("--units", default=UNITS_FILE, help="units whose rows are run")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    step = parser.add_mutually_exclusive_group()
    step.add_argument("--makefile", help="write one make rule per row")
    step.add_argument("--one", help="run the row of this id and keep its outcome")
    step.add_argument("--report", action="store_true", help="report the outcomes of make")
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    os.makedirs(build_root, exist_ok=True)

    rows = read_table(args.table)
    waivers = read_waivers(args.waivers)
    if not rows:
        print("run_mutants: the table is empty")
        return 1

    # A single row runs whatever its unit, so that rows can be tried before joining
    if not args.one:
        units = read_units(args.units)
        left_out = {}
        for row in rows:
            if row["unit"] not in units:
                left_out[row["unit"]] = left_out.get(row["unit"], 0) + 1
        rows = [row for row in rows if row["unit"] in units]
        if not args.makefile:
            for unit, count in sorted(left_out.items()):
                print(f"not in CI: {count} rows of unit {unit}")
        if not rows:
            print("run_mutants: no row of a listed unit")
            return 1
    if args.makefile:
        write_makefile(args.makefile, rows)
        return 0

    if args.one:
        chosen = [r for r in rows if r["id"] == args.one]
        if len(chosen) != 1:
            print(f"run_mutants: {len(chosen)} rows with id {args.one}")
            return 1
        outcome_path = os.path.join(work_dir(build_root, chosen[0]) + "." + OUTCOME_FILE)
        if os.path.exists(outcome_path):
            os.remove(outcome_path)
        start, processor = time.time(), processor_seconds()
        row, outcome = run_one(chosen[0], build_root)
        with open(outcome_path, "w", encoding="utf-8") as handle:
            handle.write(outcome + "\n")
        print(outcome_line(row, outcome) + f" ({time.time() - start:.0f} s, "
              f"processor {processor_seconds() - processor:.0f} s)", flush=True)
        return 0

    # A row that left no outcome has failed, whatever stopped it
    if args.report:
        outcomes = []
        for row in rows:
            path = work_dir(build_root, row) + "." + OUTCOME_FILE
            if os.path.exists(path):
                with open(path, encoding="utf-8") as handle:
                    outcomes.append((row, handle.read().strip()))
            else:
                outcomes.append((row, "no outcome"))
            print(outcome_line(*outcomes[-1]))
        return summarize(outcomes, waivers)

    outcomes = []
    with futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for job in futures.as_completed([pool.submit(run_one, r, build_root) for r in rows]):
            row, outcome = job.result()
            outcomes.append((row, outcome))
            print(outcome_line(row, outcome), flush=True)
    return summarize(outcomes, waivers)


if __name__ == "__main__":
    sys.exit(main())
