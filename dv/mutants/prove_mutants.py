#!/usr/bin/env python3
# =============================================================================
# prove_mutants.py : equivalence proofs of waived mutant rows
# =============================================================================
"""A row with a file mutant_<id>.eqy or mutant_<id>.sby in this folder is
applied to a copy of the repository, never to the product, and compared with
the unmodified RTL. The eqy run compares the two designs cut at matched
registers. The sby run instantiates both from reset in one design, with the
copy's modules renamed by the suffix _mutant, and proves equal outputs by
k-induction. A row is decided equivalent when one of its runs passes. A run
that ends without a verdict of its own, or crashes, fails the target."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import ROOT, apply_row, read_table  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
# Guard against a hung tool only, far above the longest run
RUN_TIMEOUT_S = 5400
MODULE_RE = re.compile(r"^module\s+(\w+)", re.M)


def copy_rtl(source, dest):
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(source, dest)


def rename_modules(rtl):
    """Give every module of the copy the suffix _mutant."""
    files = glob.glob(os.path.join(rtl, "*.sv"))
    names = set()
    for path in files:
        names.update(MODULE_RE.findall(open(path, encoding="utf-8").read()))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    for path in files:
        text = open(path, encoding="utf-8").read()
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(pattern.sub(r"\1_mutant", text))


def run(cmd, cwd, log):
    try:
        result = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True,
                                timeout=RUN_TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    with open(os.path.join(cwd, log), "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    return None


def read_status(path):
    try:
        return open(path, encoding="utf-8").read().split()[0]
    except (OSError, IndexError):
        return "ERROR"


def prove_eqy(config, work, jobs):
    shutil.copy(config, work)
    shutil.copy(os.path.join(HERE, "rz_weight_sorter_equiv.sv"), work)
    name = os.path.basename(config)
    failed = run(["eqy", "-f", "-j", str(jobs), "-d", "eqy", name], work, "eqy.log")
    if failed:
        return failed, ""
    # eqy leaves its verdict as the name of an empty file
    verdicts = [v for v in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(work, "eqy", v))]
    status = verdicts[0] if verdicts else "ERROR"
    log = open(os.path.join(work, "eqy.log"), encoding="utf-8").read()
    listed = os.path.join(work, "eqy", "partition.list")
    partitions = len(open(listed, encoding="utf-8").readlines()) if os.path.exists(listed) else 0
    proved = len(re.findall(r"Proved equivalence of partition", log))
    unknown = len(re.findall(r"': equivalence unknown", log))
    different = len(re.findall(r"': partitions not equivalent", log))
    return status, (f"{proved} of {partitions} partitions proved, {unknown} unknown, "
                    f"{different} not equivalent")


def prove_sby(config, work):
    shutil.copy(config, work)
    shutil.copy(os.path.join(HERE, "rz_sorter_mutant_miter.sv"), work)
    name = os.path.basename(config)
    failed = run(["sby", "-f", name], work, "sby.log")
    if failed:
        return failed, ""
    status = read_status(os.path.join(work, os.path.splitext(name)[0], "status"))
    depth = re.search(r"^depth\s+(\d+)", open(config, encoding="utf-8").read(), re.M)
    return status, f"k-induction depth {depth.group(1)}" if depth else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", default="build/mutant_proofs")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    os.environ.setdefault("TMPDIR", "/tmp")

    rows = {row["id"]: row for row in read_table(args.table)}
    configs = sorted(glob.glob(os.path.join(HERE, "mutant_*.eqy"))
                     + glob.glob(os.path.join(HERE, "mutant_*.sby")))
    ids = sorted({re.match(r"mutant_(\d+)\.", os.path.basename(c)).group(1) for c in configs},
                 key=int)
    if not ids:
        print("prove_mutants: no proof configuration found")
        return 1

    bad = 0
    for row_id in ids:
        row = rows.get(row_id)
        if row is None:
            print(f"mutant {row_id:>3}: not in the table")
            bad += 1
            continue
        work = os.path.join(build_root, f"m{int(row_id):03d}")
        copy_work = os.path.join(work, "copy")
        if not apply_row(row, copy_work):
            print(f"mutant {row_id:>3}: line gone")
            bad += 1
            continue
        copy_rtl(os.path.join(ROOT, "rtl"), os.path.join(work, "gold", "rtl"))
        copy_rtl(os.path.join(copy_work, "rtl"), os.path.join(work, "gate", "rtl"))
        copy_rtl(os.path.join(copy_work, "rtl"), os.path.join(work, "mutant", "rtl"))
        rename_modules(os.path.join(work, "mutant", "rtl"))

        verdicts = []
        eqy_config = os.path.join(HERE, f"mutant_{row_id}.eqy")
        if os.path.exists(eqy_config):
            verdicts.append(("eqy", *prove_eqy(eqy_config, work, args.jobs)))
        sby_config = os.path.join(HERE, f"mutant_{row_id}.sby")
        if os.path.exists(sby_config):
            verdicts.append(("sby", *prove_sby(sby_config, work)))

        for tool, status, detail in verdicts:
            print(f"mutant {row_id:>3} {tool}: {status}" + (f", {detail}" if detail else ""))
        if any(status not in ("PASS", "FAIL", "UNKNOWN") for _, status, _ in verdicts):
            print(f"mutant {row_id:>3}: a run did not finish (logs in {work})")
            bad += 1
        elif any(status == "PASS" for _, status, _ in verdicts):
            print(f"mutant {row_id:>3}: equivalent")
        else:
            print(f"mutant {row_id:>3}: not decided (logs in {work})")
            bad += 1

    print(f"prove_mutants: {len(ids) - bad} of {len(ids)} rows decided equivalent")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
