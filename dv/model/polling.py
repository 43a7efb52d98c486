#!/usr/bin/env python3
# =============================================================================
# polling.py : EDRRM mean delay from the random polling model
# =============================================================================
"""Mean cell delay E(T) of an EDRRM switch under uniform Bernoulli traffic,
computed from the expressions of Frame-based Matching Algorithms for Optical
Switches, Section III.B.1, and printed beside the mean wait measured by a
top-level run in asynchronous mode.

E(T) is in slots. The measured figure is the mean, over granted cells, of the
grant slot minus the slot in which the arrival report was accepted (the wait
of the interface specification, section 14.1). The model omits the one slot
that a granted cell takes to cross, and it overestimates under light load, as
that section notes."""

import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rz_trace import TraceError, read_cells, read_results  # noqa: E402

SLOT_MOD = 1 << 17


def switch_over(n, rho, guard):
    """E(S) and E(S^2) of the switch-over time."""
    w = (1.0 - (1.0 - rho / n) ** n) / n
    inner = (1.0 - w * (1.0 - rho)) ** (n - 1)
    big_q = (1.0 - (1.0 - w) * inner) / (n * w)
    small_q = ((1.0 - (1.0 - w) * inner + (inner - 1.0) / (n * (1.0 - rho)))
               / (w * (1.0 - rho ** (n - 1)) * (n - 1)))
    tail = rho ** (2 * (n - 1)) / (1.0 - rho ** (n - 1))
    mean_b = (1.0 - small_q) / big_q + tail
    second_b = ((1.0 - small_q) / big_q * (2.0 * (1.0 - big_q) / big_q + 1.0)
                + tail * (2.0 * rho ** (n - 1) / (1.0 - rho ** (n - 1))
                          + 2.0 * (1.0 - small_q) / big_q + 1.0))
    mean_s = mean_b + guard
    second_s = second_b + 2.0 * guard * mean_b + guard * guard
    return mean_s, second_s


def mean_delay(n, rho, guard):
    """E(T) in slots for N ports, load rho (0 < rho < 1) and guard L."""
    if not 0.0 < rho < 1.0:
        raise ValueError("load must lie strictly between 0 and 1")
    r, second = switch_over(n, rho, guard)
    delta2 = second - r * r
    mu = rho / n
    sigma2 = rho / n
    return 0.5 * (delta2 / r + sigma2 / ((1.0 - n * mu) * mu)
                  + n * r * (1.0 - mu) / (1.0 - n * mu) + (n - 1) * r / (1.0 - n * mu))


def large_n_delay(n, rho, guard):
    """Section III.B.2 limit: E(S) for N to infinity and the E(T) it gives."""
    e = math.exp(-rho)
    mean_s = (1.0 - e) / (1.0 - math.exp(-(1.0 - rho) * (1.0 - e))) - 1.0 + guard
    return mean_s * (n - rho) / (1.0 - rho) + (2.0 - rho) / (2.0 * (1.0 - rho))


def measured_wait(cells, skip_slots):
    waits = []
    first = min((cell.arrival_slot for cell in cells), default=0)
    for cell in cells:
        if cell.grant_slot < 0:
            continue
        if (cell.arrival_slot - first) % SLOT_MOD < skip_slots:
            continue
        waits.append((cell.grant_slot - cell.arrival_slot) % SLOT_MOD)
    return (sum(waits) / len(waits), len(waits)) if waits else (None, 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--ports", type=int, required=True)
    parser.add_argument("--guard", type=int, required=True, help="reconfiguration time L in slots")
    parser.add_argument("--load", type=float, nargs="+", required=True,
                        help="offered load per input, per slot")
    parser.add_argument("--cells", help="cell file of an asynchronous run at the first load")
    parser.add_argument("--skip", type=int, default=0, help="warm-up slots left out")
    parser.add_argument("--result", help="result file with the measured mean wait")
    parser.add_argument("--key", default="async_mean_wait_slots", help="key in the result file")
    args = parser.parse_args()

    measured = None
    source = ""
    try:
        if args.cells:
            measured, count = measured_wait(read_cells(args.cells), args.skip)
            source = f"{count} granted cells of {args.cells}"
            if measured is None:
                print(f"polling: FAIL, no granted cell in {args.cells}")
                return 1
        elif args.result:
            results = read_results(args.result)
            if args.key not in results:
                print(f"polling: FAIL, no '{args.key}' in {args.result}")
                return 1
            measured = float(results[args.key])
            source = f"{args.key} of {args.result}"
    except (OSError, TraceError, ValueError) as error:
        print(f"polling: FAIL, {error}")
        return 1

    print(f"polling: N = {args.ports}, L = {args.guard} slots")
    print(f"  {'load':>6}  {'E(S)':>9}  {'E(T)':>10}  {'E(T), large N':>14}  {'measured':>10}")
    for index, rho in enumerate(args.load):
        try:
            mean_s, _ = switch_over(args.ports, rho, args.guard)
            delay = mean_delay(args.ports, rho, args.guard)
        except (ValueError, ZeroDivisionError) as error:
            print(f"polling: FAIL, load {rho}: {error}")
            return 1
        limit = large_n_delay(args.ports, rho, args.guard)
        shown = f"{measured:10.1f}" if measured is not None and index == 0 else f"{'':>10}"
        print(f"  {rho:6.3f}  {mean_s:9.2f}  {delay:10.1f}  {limit:14.1f}  {shown}")
    if measured is not None:
        print(f"  measured: {source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
