#!/usr/bin/env python3
# =============================================================================
# check_half_max.py : greedy matching weight against the maximum matching
# =============================================================================
"""Every greedy matching must weigh at least half of the maximum weight
matching of the same snapshot, because the greedy matcher takes the pairs in
key order and is maximal.

Weights follow the key order of the interface specification, section 5.2, so
that a greedy pass in key order is a greedy pass in weight order:

  length mode, nonurgent VOQ   OCC
  age mode, nonurgent VOQ      age of HS + 1, or 2^16 + 1 when HS_SAT is set
  urgent VOQ                   URGENT_BASE + age of SS + 1, or URGENT_BASE +
                               2^16 + 1 when SS_SAT is set

URGENT_BASE = N x 2^17 lies above the weight of any matching of nonurgent
VOQs. Busy ports and empty VOQs weigh 0. A snapshot in which a VOQ flag is
undecided (section 5.4) has no single weight and is counted apart.

With a trace, the snapshots and matchings are those of the reference model,
which equal the design's when check_trace.py passes on the same trace; the
trace's check result is printed and a failing trace fails this check too.
With --random, snapshots are drawn from a named seed."""

import argparse
import os
import random
import sys

import numpy as np
from scipy.optimize import linear_sum_assignment

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rz_model as rm  # noqa: E402
from rz_trace import TraceError, read_trace  # noqa: E402

SAT_WEIGHT = (1 << 16) + 1


def weights(n, occ, urgent, ss_sat, hs_sat, age_ss, age_hs, weight, busy_in, busy_out):
    """Weight matrix of one snapshot; flags are 0 or 1 here."""
    base = n * (1 << 17)
    result = np.zeros((n, n), dtype=np.float64)
    for i in range(n):
        for j in range(n):
            if busy_in[i] or busy_out[j] or occ[i][j] == 0:
                continue
            if urgent[i][j]:
                value = base + (SAT_WEIGHT if ss_sat[i][j] else age_ss[i][j] + 1)
            elif weight:
                value = SAT_WEIGHT if hs_sat[i][j] else age_hs[i][j] + 1
            else:
                value = occ[i][j]
            result[i, j] = value
    return result


def ratio(matrix, pairs):
    rows, cols = linear_sum_assignment(matrix, maximize=True)
    best = matrix[rows, cols].sum()
    greedy = sum(matrix[i, j] for i, j in pairs)
    return greedy, best


def check_trace(path):
    trace = read_trace(path)
    model = rm.Model(trace).run()
    n = trace.n_ports
    checked = undecided = 0
    failures = []
    lowest = None
    for snap in model.greedy_snapshots:
        flags = (snap["urgent"], snap["ss_sat"], snap["hs_sat"])
        open_pairs = [(i, j) for i, j in snap["candidates"]
                      if any(f[i][j] == rm.F_UNDECIDED for f in flags)]
        if open_pairs or len(snap["outcomes"]) != 1:
            undecided += 1
            continue
        decided = [(f == rm.F_SET).astype(int) for f in flags]
        matrix = weights(n, snap["occ"], *decided, snap["age_ss"], snap["age_hs"],
                         snap["weight"], snap["busy_in"], snap["busy_out"])
        greedy, best = ratio(matrix, snap["outcomes"][0])
        checked += 1
        if best > 0:
            lowest = greedy / best if lowest is None else min(lowest, greedy / best)
        if 2 * greedy < best:
            failures.append(f"snapshot in cycle {snap['cycle']}: greedy {greedy:.0f}, "
                            f"maximum {best:.0f}")
    return model, checked, undecided, failures, lowest


def check_random(count, seed, n):
    rng = random.Random(seed)
    failures = []
    lowest = None
    for index in range(count):
        weight = rng.randrange(2)
        occ = [[rng.choice((0, 0, 1, 2, 3, rng.randint(1, 500))) for _ in range(n)]
               for _ in range(n)]
        urgent = [[int(rng.random() < 0.1) for _ in range(n)] for _ in range(n)]
        ss_sat = [[int(rng.random() < 0.05) for _ in range(n)] for _ in range(n)]
        hs_sat = [[int(rng.random() < 0.05) for _ in range(n)] for _ in range(n)]
        age_ss = [[rng.randrange(60000) for _ in range(n)] for _ in range(n)]
        age_hs = [[rng.randrange(60000) for _ in range(n)] for _ in range(n)]
        busy_in = [rng.random() < 0.1 for _ in range(n)]
        busy_out = [rng.random() < 0.1 for _ in range(n)]
        keys = [rm.key_value(occ[i][j], urgent[i][j], ss_sat[i][j], hs_sat[i][j],
                             age_ss[i][j], age_hs[i][j], weight)
                for i in range(n) for j in range(n)]
        pairs = rm.greedy_matching(n, keys, busy_in, busy_out, rng.randrange(n))
        matrix = weights(n, occ, urgent, ss_sat, hs_sat, age_ss, age_hs, weight, busy_in,
                         busy_out)
        greedy, best = ratio(matrix, pairs)
        if best > 0:
            lowest = greedy / best if lowest is None else min(lowest, greedy / best)
        if 2 * greedy < best:
            failures.append(f"random snapshot {index}: greedy {greedy:.0f}, maximum {best:.0f}")
    return failures, lowest


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("traces", nargs="*")
    parser.add_argument("--random", type=int, default=0, help="random snapshots to check")
    parser.add_argument("--seed", default="half max random snapshots")
    parser.add_argument("--ports", type=int, default=16)
    args = parser.parse_args()
    if not args.traces and not args.random:
        parser.error("give a trace or --random")

    ok = True
    for path in args.traces:
        try:
            model, checked, undecided, failures, lowest = check_trace(path)
        except (OSError, TraceError) as error:
            print(f"check_half_max: {path}: FAIL, cannot read trace: {error}")
            ok = False
            continue
        trace_ok = model.passed()
        low = f"{lowest:.3f}" if lowest is not None else "n/a"
        print(f"check_half_max: {path}: {checked} snapshots checked, {undecided} with an "
              f"undecided flag not checked, lowest greedy/maximum {low}, trace check "
              f"{'PASS' if trace_ok else 'FAIL'}")
        for text in failures[:10]:
            print(f"  FAIL {text}")
        if not checked:
            print("  FAIL: no greedy snapshot to check in this trace")
        ok = ok and trace_ok and not failures and checked > 0
    if args.random:
        failures, lowest = check_random(args.random, args.seed, args.ports)
        print(f"check_half_max: {args.random} random snapshots at N = {args.ports}, seed "
              f"'{args.seed}', lowest greedy/maximum {lowest:.3f}")
        for text in failures[:10]:
            print(f"  FAIL {text}")
        ok = ok and not failures
    print(f"check_half_max: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
