#!/usr/bin/env python3
# =============================================================================
# check_lc_trace.py : compare a line-card trace with the reference model
# =============================================================================
"""Reads a line-card trace, replays its stimulus through the reference model
and compares every observed output. Exits 0 only when every comparison
passed and the trace ended with an END line."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rz_lc_model import BUILDS, Model, Params, TraceError, read_trace  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--build", choices=sorted(BUILDS),
                        help="build parameters when the trace has no PARAM line")
    parser.add_argument("--params", type=int, nargs=4,
                        metavar=("N_OUTPUTS", "N_CLASSES", "N_SOURCES", "CELLS"))
    parser.add_argument("--show", type=int, default=10, help="mismatches to print")
    args = parser.parse_args()

    params = None
    try:
        if args.params:
            params = Params(*args.params)
        elif args.build:
            params = Params(*BUILDS[args.build])
        trace = read_trace(args.trace, params)
    except (OSError, TraceError) as error:
        print(f"check_lc_trace: FAIL, cannot read {args.trace}: {error}")
        return 2

    model = Model(trace, keep=max(args.show, 1))
    try:
        model.run()
    except (IndexError, KeyError, ValueError) as error:
        print(f"check_lc_trace: FAIL, model stopped on {args.trace}: {error!r}")
        return 3

    for mismatch in model.mismatches[:args.show]:
        print(f"  MISMATCH cycle {mismatch.cycle} {mismatch.kind}: {mismatch.text}")
    events = sum(count for kind, count in model.checked.items() if not kind.endswith("cycles"))
    detail = ", ".join(f"{kind} {count}" for kind, count in sorted(model.checked.items()))
    verdict = "PASS" if model.passed() else "FAIL"
    figures = model.figures
    print(f"check_lc_trace: {verdict} {args.trace}: {events} events checked ({detail}), "
          f"{model.mismatch_count} mismatches, end cycle {trace.end}")
    print(f"check_lc_trace: count report latency max {figures['count latency max']} of bound "
          f"{trace.params.report_bound}, head report latency max {figures['head latency max']} "
          f"of bound {trace.params.head_bound} over {figures['head reports']} owed reports sent")
    return 0 if model.passed() else 1


if __name__ == "__main__":
    sys.exit(main())
