#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the listed simulation tests
# =============================================================================
"""Test list lines (blank lines and '#' comments ignored):

  unit <name> <tb_top> <tb_filelist> <n_ports> <seed> [plusargs...] [known_issue]
  top  <name> <n_ports> <seed> [plusargs...] [known_issue]
  lc   <name> <tb_top> <tb_filelist> <build> <seed> [plusargs...] [known_issue]

Unit and top tests are scheduler tests, built from its file lists with
-GN_PORTS. An lc test is a line-card manager test, built from
rtl/rz_lc_<build>.f (small, large, formal or layout), whose -G lines set the
testbench's parameters. Every test starts from random values in every
variable, drawn from its seed name. A test passes when the simulator exits 0
and prints 'TEST PASSED'. A top test must also pass the reference model's
trace check, and an lc test of tb_rz_lc_top the manager's trace check. A test
marked known_issue is run and reported, and its failure does not fail the
suite.

With --coverage, every build except the scheduler's N = 64 builds is
instrumented for line, branch and cover-property coverage, and each of its
runs writes coverage.dat into its run folder. The N = 64 builds stay
uninstrumented for their compile time.

Without a step option the script builds and runs the selected tests itself.
Under make, --makefile writes one rule per build and per test, so that make's
jobserver shares the cores among builds, runs and the other targets, and
--build-one, --run-one and --report are the steps of those rules. Under a
jobserver the C++ compile of a build takes its slots from make.
"""

import argparse
import concurrent.futures as futures
import glob
import os
import re
import shlex
import subprocess
import sys
import threading
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-O2", "--unroll-count", "8",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-fno-var-tracking",
]
# The large build's functions are split at 1,000 statements, because the
# compiler's time at -O1 grows faster than their size. Unsplit, -O1 took the
# compiler most of an hour, and -O0 code runs about four times slower. Its
# files hold 100,000 statements, about a third as many files as Verilator's
# default gives, because every file loads the large precompiled header.
# Code that runs once (constructors, the reset of every variable, the settle
# at time 0 and the coverage set-up) sits in the __Slow files, which compile
# at -O0.
CXX_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
# A testbench that calls all of its tests from one initial block becomes one
# coroutine of tens of thousands of lines, which the compiler takes minutes to
# optimize. Its file compiles at -O0 and without the precompiled header, which
# holds -O1 code. That file builds about eight times faster, and the tests of
# such a testbench run up to half as long again.
LONG_INITIAL_LINES = 20000
INITIAL_RE = re.compile(r"VlCoroutine \w+___eval_initial__\w+\(")
LARGE_FLAGS = ["--output-split-cfuncs", "1000", "--output-split", "100000"]
LARGE_PORTS = 64
# A large build compiles with at most this many jobs of its own, outside any
# jobserver, because its peak memory per job has not been measured
LARGE_BUILD_JOBS = 4
# Mutant builds skip Verilator's dataflow-graph pass. Its temporaries are class
# members, so with it a one-line mutation changes the model's headers and every
# generated file with them, and the compiler cache misses them all.
MUTANT_FLAGS = ["-fno-dfg"]
# The other builds let Verilator join their C++ files into a few translation
# units, so that the precompiled header is loaded once per unit and not once
# per file. This takes about a third less compile time, and the code is the
# same. Mutant copies keep one unit per file, so that a mutation recompiles
# only the files that it changes.
GROUP_FLAGS = ["--output-groups", "4"]
GROUP_RE = re.compile(r'#include "(\w+\.cpp)"')
# A mutant's test fails within seconds or runs one short test to its end, so
# its model compiles at -O0, in about half the time, while the run-time library
# stays at -O1.
MUTANT_CXX_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
TOP_TB = "tb_rz_top"
TOP_TB_F = "dv/tb/files.f"
LC_BUILDS = ("small", "large", "formal", "layout")
LC_TRACE_TB = "tb_rz_lc_top"
LC_TRACE_CHECK = "dv/model/check_lc_trace.py"
# Every run starts with every variable, the design's registers included, at a
# random value, so that state left out of a reset shows in every test.
# Verilator draws these values at start-up from its own seed, which is taken
# from the test's seed name to keep each run repeatable.
def random_start_args(seed_name):
    seed = zlib.crc32(seed_name.encode()) % 0x7FFFFFFF + 1
    return ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]


# Guard against a hung simulator only, far above the longest run on a loaded
# machine. The cycle watchdog of the testbench is the limit of a test.
SIM_TIMEOUT_S = 5400

# Testbench files are left uninstrumented by the configuration file
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
COVERAGE_FILE = "coverage.dat"
VERDICT_FILE = "verdict"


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
        elif self.kind == "lc":
            self.name, self.tb_top, self.tb_f, self.lc_build, self.seed = fields[1:6]
            self.plusargs = fields[6:]
            if self.lc_build not in LC_BUILDS:
                raise ValueError(f"{self.where}: unknown line-card build {self.lc_build}")
        else:
            raise ValueError(f"{self.where}: unknown kind {self.kind}")
        # A line-card build is named by its file list and not by a port count
        self.n_ports = int(n) if self.kind != "lc" else 0

    @property
    def build_key(self):
        size = self.lc_build if self.kind == "lc" else self.n_ports
        return (self.tb_top, self.tb_f, size)

    @property
    def label(self):
        size = self.lc_build if self.kind == "lc" else f"n{self.n_ports}"
        return f"{self.kind}:{self.name}:{size}:{self.seed}"


def read_lists(paths):
    # A list may hold no test yet, but the selection as a whole must hold one
    tests = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for line_no, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if line:
                    tests.append(Test(line.split(), line_no, path))
    return tests


def line_card(key):
    return isinstance(key[2], str)


def large(key):
    return not line_card(key) and key[2] >= LARGE_PORTS


def ports_of(key):
    return 0 if line_card(key) else key[2]


def instrumented(coverage, key):
    return coverage and not large(key)


def build_dir(build, key, covered):
    tb_top, tb_f, size = key
    if line_card(key):
        # Two file lists for one top and build get folders of their own
        stem = os.path.splitext(os.path.basename(tb_f))[0]
        name = f"{tb_top}_{size}" if stem == tb_top else f"{tb_top}_{stem}_{size}"
    else:
        name = f"{tb_top}_n{size}"
    return os.path.join(build, "sim", name + ("_cov" if covered else ""))


def sources(key):
    tb_top, tb_f, size = key
    if line_card(key):
        return ["-f", f"rtl/rz_lc_{size}.f", "-f", "rtl/rz_lc_assert.f", "-f", tb_f,
                "--top-module", tb_top]
    return ["-f", "rtl/rz_files.f", "-f", "rtl/rz_assert.f", "-f", tb_f,
            "--top-module", tb_top, f"-GN_PORTS={size}"]


def build_order(keys):
    # Largest first, and the top testbench first within its size
    return sorted(keys, key=lambda k: (-ports_of(k), k[0] != TOP_TB, k[0], str(k[2]), k[1]))


def under_jobserver():
    return "--jobserver-auth" in os.environ.get("MAKEFLAGS", "")


def run_measured(cmd, cwd, log):
    # wait4 gives the peak resident size of the largest process of the tree
    # and the processor time of the tree
    process = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               close_fds=False)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_maxrss, usage.ru_utime + usage.ru_stime


def has_long_initial(path):
    start = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle):
            if start is not None and line.startswith("}"):
                if number - start > LONG_INITIAL_LINES:
                    return True
                start = None
            elif INITIAL_RE.match(line):
                start = number
    return False


def grouped_long_initial(out, tb_top):
    for group in glob.glob(os.path.join(out, f"V{tb_top}_vm_classes_*.cpp")):
        with open(group, encoding="utf-8") as handle:
            names = GROUP_RE.findall(handle.read())
        if any(name.startswith(f"V{tb_top}___024root__") and not name.endswith("__Slow.cpp")
               and has_long_initial(os.path.join(out, name)) for name in names):
            return True
    return False


def makefile_of(out, tb_top):
    # The generated makefile, or one that includes it and names the objects
    # of long initial processes
    generated = f"V{tb_top}.mk"
    slow = [os.path.basename(path)[:-4] + ".o"
            for path in sorted(glob.glob(os.path.join(out, f"V{tb_top}___024root__*.cpp")))
            if not path.endswith("__Slow.cpp") and has_long_initial(path)]
    if not slow:
        return generated
    name = f"V{tb_top}__initial.mk"
    lines = [f"include {generated}"]
    for obj in slow:
        lines += [f"{obj}: override OPT_FAST := -O0", f"{obj}: override VK_PCH_I_FAST :="]
    with open(os.path.join(out, name), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return name


def build(build_root, key, jobs, covered, mutant=False):
    tb_top = key[0]
    out = build_dir(build_root, key, covered)
    os.makedirs(out, exist_ok=True)
    status_path = os.path.join(out, VERDICT_FILE)
    if os.path.exists(status_path):
        os.remove(status_path)
    if large(key):
        jobs = min(jobs, LARGE_BUILD_JOBS)
    shared = under_jobserver() and not large(key)
    grouped = not large(key) and not mutant

    def verilate_cmd(groups):
        return ["verilator", *VERILATOR_FLAGS, "--verilate-jobs", "1" if shared else str(jobs),
                *(COVERAGE_FLAGS if covered else []),
                *(LARGE_FLAGS if large(key) else []),
                *(MUTANT_FLAGS if mutant else []),
                *(GROUP_FLAGS if groups else []),
                *sources(key),
                "--Mdir", out, "-o", tb_top]

    verilate = verilate_cmd(grouped)
    # Without -j the compile joins the jobserver of the calling make
    jobs_option = [] if shared else ["-j", str(jobs)]
    start = time.time()
    peak_kb = 0
    cpu = 0.0
    log_path = os.path.join(out, "build.log")
    with open(log_path, "w", encoding="utf-8") as log:
        code = 1
        for step in ("verilate", "compile"):
            cmd = verilate if step == "verilate" else [
                "make", "-C", out, "-f", makefile_of(out, tb_top),
                *(MUTANT_CXX_OPT if mutant else CXX_OPT), *jobs_option]
            log.write("$ " + shlex.join(cmd) + "\n")
            log.flush()
            code, peak, seconds = run_measured(cmd, ROOT, log)
            peak_kb = max(peak_kb, peak)
            cpu += seconds
            if code == 0 and step == "verilate" and grouped and grouped_long_initial(out, tb_top):
                # A long initial process compiles at -O0 in a file of its own,
                # so such a build is verilated again without groups
                cmd = verilate_cmd(False)
                log.write("$ " + shlex.join(cmd) + "\n")
                log.flush()
                code, peak, seconds = run_measured(cmd, ROOT, log)
                peak_kb = max(peak_kb, peak)
                cpu += seconds
            if code != 0:
                break
        log.write(f"largest process {peak_kb / 1048576:.1f} GB, processor time {cpu:.0f} s\n")
    took = time.time() - start
    with open(status_path, "w", encoding="utf-8") as handle:
        handle.write("ok\n" if code == 0 else "failed\n")
    return code == 0, took, log_path, peak_kb, cpu


def build_line(key, ok, took, log, peak_kb, cpu):
    state = "ok" if ok else "FAILED, see " + log
    size = key[2] if line_card(key) else f"n{key[2]}"
    return (f"build {key[0]} {size}: {state} ({took:.0f} s, processor {cpu:.0f} s, "
            f"largest process {peak_kb / 1048576:.1f} GB)")


def trace_check(test):
    if test.kind == "top":
        return "dv/model/check_trace.py"
    if test.kind == "lc" and test.tb_top == LC_TRACE_TB:
        return LC_TRACE_CHECK
    return None


def run_dir_of(build_root, test):
    return os.path.join(build_root, "runs", test.label.replace(":", "_"))


def run(test, build_root, coverage):
    covered = instrumented(coverage, test.build_key)
    binary = os.path.join(build_dir(build_root, test.build_key, covered), test.tb_top)
    run_dir = run_dir_of(build_root, test)
    os.makedirs(run_dir, exist_ok=True)
    coverage_path = os.path.join(run_dir, COVERAGE_FILE)
    check_log = os.path.join(run_dir, "model_check.log")
    for stale in (coverage_path, check_log):
        if os.path.exists(stale):
            os.remove(stale)
    cmd = [binary, f"+SEED={test.seed}", *test.plusargs]
    cmd += random_start_args(test.seed)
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
    checker = trace_check(test)
    if passed and checker:
        trace = os.path.join(run_dir, "trace.log")
        with open(check_log, "w", encoding="utf-8") as log:
            if os.path.exists(os.path.join(ROOT, checker)):
                check = subprocess.run([sys.executable, os.path.join(ROOT, checker), trace],
                                       cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       check=False)
                code = check.returncode
            else:
                log.write(f"run_tests: trace checker {checker} not found\n")
                code = "missing"
        if code != 0:
            passed = False
            detail = f"model check failed, see {check_log}"
    figures = [line.strip() for line in text.splitlines() if line.startswith("FIGURE ")]
    return test, passed, time.time() - start, detail, figures


def result_line(test, passed, took, detail):
    state = "pass" if passed else ("KNOWN ISSUE" if test.known_issue else "FAIL")
    return f"{state:11s} {test.label} ({took:.0f} s) {detail}"


def summarize(results):
    failed = [r for r in results if not r[1] and not r[0].known_issue]
    known = [r for r in results if not r[1] and r[0].known_issue]
    fixed = [r for r in results if r[1] and r[0].known_issue]
    for test, _, _, _, _ in fixed:
        print(f"note: known issue {test.label} passes now")
    passed = len(results) - len(failed) - len(known)
    print(f"known issues: {len(known)} failing as listed")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


def build_name(key, covered):
    return os.path.basename(build_dir("", key, covered))


def write_if_changed(path, text):
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)


def write_makefile(path, tests, coverage):
    """Rules for make: build-<folder> builds, run-<test> runs, largest first."""
    # The top testbench has the longest runs, so it leads its size
    keys = build_order({t.build_key for t in tests})
    builds = {k: "build-" + build_name(k, instrumented(coverage, k)) for k in keys}
    ordered = sorted(tests, key=lambda t: -t.n_ports)
    runs = {t.label: "run-" + t.label.replace(":", "_") for t in tests}
    lines = [
        "# Generated by dv/scripts/run_tests.py --makefile from the test lists",
        "",
        "TEST_BUILDS := " + " ".join(builds[k] for k in keys),
        "TEST_BUILDS_LARGE := " + " ".join(builds[k] for k in keys if large(k)),
        "TEST_BUILDS_SMALL := " + " ".join(builds[k] for k in keys if not large(k)),
        "TEST_RUNS := " + " ".join(runs[t.label] for t in ordered),
        "TEST_RUNS_LARGE := " + " ".join(runs[t.label] for t in ordered if large(t.build_key)),
        "TEST_RUNS_SMALL := " + " ".join(runs[t.label] for t in ordered
                                         if not large(t.build_key)),
        "TEST_RUNS_COVERED := " + " ".join(runs[t.label] for t in ordered
                                           if instrumented(coverage, t.build_key)),
        "TEST_RUNS_LC := " + " ".join(runs[t.label] for t in ordered if t.kind == "lc"),
        "",
        ".PHONY: $(TEST_BUILDS) $(TEST_RUNS)",
        "",
    ]
    # N = 64 builds go one at a time, because two together have not been shown
    # to fit in memory
    previous_large = None
    for key in keys:
        after = f" | {previous_large}" if large(key) and previous_large else ""
        lines += [f"{builds[key]}:{after}",
                  f"\t+-@$(RUN_TESTS) --build-one {build_name(key, instrumented(coverage, key))}",
                  ""]
        if large(key):
            previous_large = builds[key]
    for test in tests:
        lines += [f"{runs[test.label]}: {builds[test.build_key]}",
                  f"\t-@$(RUN_TESTS) --run-one {test.label}", ""]
    write_if_changed(path, "\n".join(lines))


def read_verdict(path):
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        return handle.read().strip()


def build_one(args, tests):
    keys = {build_name(t.build_key, instrumented(args.coverage, t.build_key)): t.build_key
            for t in tests}
    if args.build_one not in keys:
        print(f"run_tests: no build named {args.build_one}")
        return 1
    key = keys[args.build_one]
    result = build(os.path.abspath(args.build), key, args.jobs, instrumented(args.coverage, key))
    print(build_line(key, *result), flush=True)
    return 0


def run_one(args, tests):
    chosen = [t for t in tests if t.label == args.run_one]
    if len(chosen) != 1:
        print(f"run_tests: {len(chosen)} tests labelled {args.run_one}")
        return 1
    test = chosen[0]
    build_root = os.path.abspath(args.build)
    covered = instrumented(args.coverage, test.build_key)
    run_dir = run_dir_of(build_root, test)
    os.makedirs(run_dir, exist_ok=True)
    verdict_path = os.path.join(run_dir, VERDICT_FILE)
    if os.path.exists(verdict_path):
        os.remove(verdict_path)
    build_state = read_verdict(os.path.join(build_dir(build_root, test.build_key, covered),
                                            VERDICT_FILE))
    if build_state == "ok":
        _, passed, took, detail, figures = run(test, build_root, args.coverage)
    else:
        passed, took, detail, figures = False, 0.0, "build failed", []
    with open(verdict_path, "w", encoding="utf-8") as handle:
        handle.write(("pass" if passed else "fail") + f" {took:.0f} {detail}\n")
        handle.writelines(figure + "\n" for figure in figures)
    print(result_line(test, passed, took, detail), flush=True)
    for figure in figures:
        print(f"            {figure}", flush=True)
    return 0


def report(args, tests):
    # A run that left no verdict has failed, whatever stopped it
    build_root = os.path.abspath(args.build)
    results = []
    for test in tests:
        run_dir = run_dir_of(build_root, test)
        verdict = read_verdict(os.path.join(run_dir, VERDICT_FILE))
        if verdict is None:
            results.append((test, False, 0.0, "no verdict, the run did not finish", []))
            continue
        lines = verdict.splitlines()
        fields = lines[0].split(" ", 2)
        passed = fields[0] == "pass"
        detail = fields[2] if len(fields) > 2 else ""
        results.append((test, passed, float(fields[1]), detail, lines[1:]))
    for test, passed, took, detail, figures in results:
        print(result_line(test, passed, took, detail))
        for figure in figures:
            print(f"            {figure}")
    for test, passed, _, detail, _ in results:
        if passed or test.known_issue:
            continue
        covered = instrumented(args.coverage, test.build_key)
        logs = [os.path.join(build_dir(build_root, test.build_key, covered), "build.log")]
        if detail != "build failed":
            run_dir = run_dir_of(build_root, test)
            logs = [os.path.join(run_dir, "sim.log"), os.path.join(run_dir, "model_check.log")]
        for path in logs:
            if os.path.exists(path):
                print(f"----- {test.label}: {path}")
                with open(path, encoding="utf-8", errors="replace") as handle:
                    print(handle.read(), end="")
    return summarize(results)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--only", default="", help="run only tests whose label contains this")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument builds below the large size for coverage")
    parser.add_argument("--mutant", action="store_true",
                        help="build a mutant copy, with the mutant build flags")
    step = parser.add_mutually_exclusive_group()
    step.add_argument("--makefile", help="write the make rules of the selected tests")
    step.add_argument("--build-one", help="build the named build folder")
    step.add_argument("--run-one", help="run the test of this label after its build")
    step.add_argument("--report", action="store_true", help="report the runs of make")
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)

    tests = [t for t in read_lists(args.list) if args.only in t.label]
    if not tests:
        print("run_tests: no test selected")
        return 1
    if args.makefile:
        write_makefile(args.makefile, tests, args.coverage)
        return 0
    if args.build_one:
        return build_one(args, tests)
    if args.run_one:
        return run_one(args, tests)
    if args.report:
        return report(args, tests)

    # Largest builds first, so that the long compile overlaps the small ones,
    # and one N = 64 build at a time as under make
    keys = build_order({t.build_key for t in tests})
    built = {}
    build_jobs = max(1, args.jobs // 2)
    large_lock = threading.Lock()

    def build_key(key):
        covered = instrumented(args.coverage, key)
        if not large(key):
            return build(build_root, key, build_jobs, covered, args.mutant)
        with large_lock:
            return build(build_root, key, build_jobs, covered, args.mutant)

    with futures.ThreadPoolExecutor(max_workers=2) as pool:
        jobs = {pool.submit(build_key, k): k for k in keys}
        for job in futures.as_completed(jobs):
            key = jobs[job]
            result = job.result()
            built[key] = result[0]
            print(build_line(key, *result), flush=True)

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
            print(result_line(test, passed, took, detail), flush=True)
            for figure in figures:
                print(f"            {figure}", flush=True)
    return summarize(results)


if __name__ == "__main__":
    sys.exit(main())
