#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each tabled fault to a copy and run its test
# =============================================================================
"""Every row of the table is a deliberate test bug. It is applied to a copy of
the repository, never to the product, and the row's test is run on the copy.
A mutant is killed when its test builds and then fails (the testbench's cycle
watchdog counts). A build error or a wall-clock time-out is no kill. A
surviving mutant fails the run unless it is waived with a reason."""

import argparse
import concurrent.futures as futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COPY_DIRS = ["rtl", "dv", "sw", "syn"]
RUN_TIMEOUT_S = 1800


def read_table(path):
    with open(path, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        for row in read_table(path):
            if not row["reason"].strip():
                raise ValueError(f"waiver of mutant {row['id']} has no reason")
            waivers[row["id"]] = row["reason"]
    return waivers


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
    work = os.path.join(build_root, f"m{int(row['id']):03d}")
    if not apply_row(row, work):
        return row, "line gone"

    list_file = "unit_tests.txt" if row["test"].startswith("unit:") else "top_tests.txt"
    cmd = [sys.executable, os.path.join(work, "dv/scripts/run_tests.py"),
           "--build", os.path.join(work, "build"), "--jobs", "2",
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
    if result.returncode != 0:
        shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
        return row, "killed"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.tsv"))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    os.makedirs(build_root, exist_ok=True)

    rows = read_table(args.table)
    waivers = read_waivers(args.waivers)
    if not rows:
        print("run_mutants: the table is empty")
        return 1

    outcomes = []
    with futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for job in futures.as_completed([pool.submit(run_one, r, build_root) for r in rows]):
            row, outcome = job.result()
            outcomes.append((row, outcome))
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} "
                  f"{outcome}", flush=True)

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


if __name__ == "__main__":
    sys.exit(main())
