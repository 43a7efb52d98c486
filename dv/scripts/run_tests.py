#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the listed simulation tests
# =============================================================================
"""Test list lines (blank lines and '#' comments ignored):

  unit <name> <tb_top> <tb_filelist> <n_ports> <seed> [plusargs...] [known_issue]
  top  <name> <n_ports> <seed> [plusargs...] [known_issue]

A unit test passes when the simulator exits 0 and prints 'TEST PASSED'. A top
test must also pass the reference model's trace check. A test marked
known_issue is run and reported, and its failure does not fail the suite.

With --coverage, builds below the large size are instrumented for line,
branch and cover-property coverage, and each of their runs writes coverage.dat
into its run folder. Large builds stay uninstrumented for their compile time.
"""

import argparse
import concurrent.futures as futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2", "--unroll-count", "8",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-fno-var-tracking",
]
# The large build's C++ holds functions so big that optimizing them takes the
# compiler most of an hour, so it is compiled without optimization.
CXX_OPT_SMALL = "-O1"
CXX_OPT_LARGE = "-O0"
LARGE_PORTS = 64
TOP_TB = "tb_rz_top"
TOP_TB_F = "dv/tb/files.f"
SIM_TIMEOUT_S = 1800

# Testbench files are left uninstrumented by the configuration file
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
COVERAGE_FILE = "coverage.dat"


class Test:
    def __init__(self, fields, line_no, list_path):
        self.known_issue = "known_issue" in fields
        fields = [f for f in fields if f != "known_issue"]
        self.kind = fields[0]
        self.where = f"{list_path}:{line_no}"
        if self.kind == "unit":
            self.name, self.tb_top, self.tb_f, n, self.seed = fields[1:6]
            self.plusargs = fields[6:]
        elif self.kind == "top":
            self.name, n, self.seed = fields[1:4]
            self.tb_top, self.tb_f = TOP_TB, TOP_TB_F
            self.plusargs = fields[4:]
        else:
            raise ValueError(f"{self.where}: unknown kind {self.kind}")
        self.n_ports = int(n)

    @property
    def build_key(self):
        return (self.tb_top, self.tb_f, self.n_ports)

    @property
    def label(self):
        return f"{self.kind}:{self.name}:n{self.n_ports}:{self.seed}"


def read_lists(paths):
    tests = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for line_no, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if line:
                    tests.append(Test(line.split(), line_no, path))
    return tests


def instrumented(coverage, key):
    return coverage and key[2] < LARGE_PORTS


def build_dir(build, key, covered):
    tb_top, _, n_ports = key
    return os.path.join(build, "sim", f"{tb_top}_n{n_ports}{'_cov' if covered else ''}")


def build(build_root, key, jobs, covered):
    tb_top, tb_f, n_ports = key
    out = build_dir(build_root, key, covered)
    os.makedirs(out, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
           *(COVERAGE_FLAGS if covered else []),
           "-f", "rtl/rz_files.f", "-f", "rtl/rz_assert.f", "-f", tb_f,
           "--top-module", tb_top, f"-GN_PORTS={n_ports}",
           "--Mdir", out, "-o", tb_top,
           "-CFLAGS", CXX_OPT_LARGE if n_ports >= LARGE_PORTS else CXX_OPT_SMALL]
    start = time.time()
    with open(os.path.join(out, "build.log"), "w", encoding="utf-8") as log:
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    took = time.time() - start
    return result.returncode == 0, took, os.path.join(out, "build.log")


def run(test, build_root, coverage):
    covered = instrumented(coverage, test.build_key)
    binary = os.path.join(build_dir(build_root, test.build_key, covered), test.tb_top)
    run_dir = os.path.join(build_root, "runs", test.label.replace(":", "_"))
    os.makedirs(run_dir, exist_ok=True)
    coverage_path = os.path.join(run_dir, COVERAGE_FILE)
    if os.path.exists(coverage_path):
        os.remove(coverage_path)
    cmd = [binary, f"+SEED={test.seed}", *test.plusargs]
    if covered:
        cmd.append(f"+verilator+coverage+file+{coverage_path}")
    if not any(arg.startswith("+TEST=") for arg in test.plusargs):
        cmd.insert(1, f"+TEST={test.name}")
    start = time.time()
    log_path = os.path.join(run_dir, "sim.log")
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            result = subprocess.run(cmd, cwd=run_dir, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=SIM_TIMEOUT_S, check=False)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed = code == 0 and "TEST PASSED" in text
    detail = "" if passed else f"exit {code}, see {log_path}"
    if passed and test.kind == "top":
        trace = os.path.join(run_dir, "trace.log")
        check_log = os.path.join(run_dir, "model_check.log")
        with open(check_log, "w", encoding="utf-8") as log:
            check = subprocess.run([sys.executable, os.path.join(ROOT, "dv/model/check_trace.py"), trace],
                                   cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
        if check.returncode != 0:
            passed = False
            detail = f"model check failed, see {check_log}"
    figures = [line.strip() for line in text.splitlines() if line.startswith("FIGURE ")]
    return test, passed, time.time() - start, detail, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--only", default="", help="run only tests whose label contains this")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument builds below the large size for coverage")
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)

    tests = [t for t in read_lists(args.list) if args.only in t.label]
    if not tests:
        print("run_tests: no test selected")
        return 1

    # Largest builds first, so that the long compile overlaps the small ones
    keys = sorted({t.build_key for t in tests}, key=lambda k: (-k[2], k[0]))
    built = {}
    build_jobs = max(1, args.jobs // 2)
    with futures.ThreadPoolExecutor(max_workers=2) as pool:
        jobs = {pool.submit(build, build_root, k, build_jobs, instrumented(args.coverage, k)): k
                for k in keys}
        for job in futures.as_completed(jobs):
            key = jobs[job]
            ok, took, log = job.result()
            built[key] = ok
            print(f"build {key[0]} n{key[2]}: {'ok' if ok else 'FAILED, see ' + log} ({took:.0f} s)",
                  flush=True)

    results = []
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = []
        for test in tests:
            if not built[test.build_key]:
                results.append((test, False, 0.0, "build failed", []))
                continue
            pending.append(pool.submit(run, test, build_root, args.coverage))
        for job in futures.as_completed(pending):
            results.append(job.result())
            test, passed, took, detail, figures = results[-1]
            state = "pass" if passed else ("KNOWN ISSUE" if test.known_issue else "FAIL")
            print(f"{state:11s} {test.label} ({took:.0f} s) {detail}", flush=True)
            for figure in figures:
                print(f"            {figure}", flush=True)

    failed = [r for r in results if not r[1] and not r[0].known_issue]
    known = [r for r in results if not r[1] and r[0].known_issue]
    fixed = [r for r in results if r[1] and r[0].known_issue]
    for test, _, _, _, _ in fixed:
        print(f"note: known issue {test.label} passes now")
    passed = len(results) - len(failed) - len(known)
    print(f"known issues: {len(known)} failing as listed")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
