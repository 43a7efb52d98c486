#!/usr/bin/env python3
# =============================================================================
# check_trace.py : compare a top-level trace with the reference model
# =============================================================================
"""Reads a trace, replays its stimulus through the reference model, compares
every observed output and checks the datasheet invariants. Exits 0 only when
a candidate explains every output, no invariant failed and the trace ended
with an END line. A failure after the candidate limit was reached is reported
as undecided and still fails."""

import argparse
from bisect import bisect_right
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rz_model import Model  # noqa: E402
from rz_trace import TraceError, read_trace  # noqa: E402


def busy_grant_violations(trace, guard_at):
    """Grants to ports named in an accepted command before they may leave busy.

    Works from the trace lines alone: the port is busy from the command's
    presentation until a boundary after its acknowledgment at which at least
    max(1, L - 1) boundaries have passed since its acceptance (section 10.1).
    L is the value active in that boundary cycle, so a GUARD_LEN applied at a
    frame boundary also governs guards in progress, from the cycle after that
    boundary."""
    n = trace.n_ports
    boundaries = []
    presented = {}
    outstanding = []
    latest = {}
    commands = {}
    violations = []
    serial = 0
    for event in trace.events:
        c = event.cycle
        if event.kind == "RESET":
            boundaries, presented, outstanding, latest, commands = [], {}, [], {}, {}
        elif event.kind == "SLOT":
            boundaries.append(c)
        elif event.kind == "CMDV":
            presented[event.args[0]] = c
        elif event.kind == "CMD":
            tag, in_mask, out_mask, _ = event.args
            start = presented.pop(tag, boundaries[-1] if boundaries else c)
            serial += 1
            record = {"tag": tag, "start": start, "accept": c, "slot": len(boundaries) - 1,
                      "ack": None}
            commands[serial] = record
            outstanding.append(serial)
            for i in range(n):
                if in_mask >> i & 1:
                    latest[i] = serial
                if out_mask >> i & 1:
                    latest[n + i] = serial
        elif event.kind == "ACK":
            valid = [s for s in outstanding if commands[s]["accept"] < c]
            match = [k for k, s in enumerate(valid) if commands[s]["tag"] == event.args[0]]
            if match:
                commands[valid[match[0]]]["ack"] = c
                outstanding = [s for s in outstanding if s not in valid[:match[0] + 1]]
        elif event.kind == "GRANT":
            serve = c - 1
            for port in (event.args[0], n + event.args[1]):
                record = commands.get(latest.get(port))
                if record is None or serve < record["start"]:
                    continue
                busy = True
                if record["ack"] is not None:
                    first = max(record["slot"] + 1, bisect_right(boundaries, record["ack"]))
                    for index in range(first, len(boundaries)):
                        if boundaries[index] > serve:
                            break
                        need = max(1, guard_at(boundaries[index]) - 1)
                        if index - record["slot"] >= need:
                            busy = False
                            break
                if busy:
                    name = f"input {port}" if port < n else f"output {port - n}"
                    violations.append(f"cycle {c}: grant {event.args[0]}:{event.args[1]} while "
                                      f"{name} is busy with command tag {record['tag']}")
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--show", type=int, default=10, help="mismatches to print")
    parser.add_argument("--candidates", type=int, default=256, help="candidate state limit")
    parser.add_argument("--dump", help="write the predicted output lines to this file")
    args = parser.parse_args()

    started = time.time()
    try:
        trace = read_trace(args.trace)
    except (OSError, TraceError) as error:
        print(f"check_trace: FAIL, cannot read trace: {error}")
        return 2
    model = Model(trace, observe=True, max_branches=args.candidates,
                  max_outcomes=args.candidates, keep_mismatches=max(args.show, 1))
    model.run()

    starts = [entry[0] for entry in model.active_line]

    def guard_at(cycle):
        return model.active_line[bisect_right(starts, cycle) - 1][1].guard_len

    busy = busy_grant_violations(trace, guard_at)
    violations = [v for v in model.violations if v is not None] + busy
    violation_count = len(model.violations) + len(busy)
    elapsed = time.time() - started

    if args.dump:
        with open(args.dump, "w", encoding="utf-8") as handle:
            for item in model.predicted:
                cycle, kind = item[0], item[1]
                if kind == "CMD":
                    tag, in_mask, out_mask, conn = item[2:]
                    text = ",".join(f"{i}:{j}" for i, j in sorted(conn.items())) or "-"
                    handle.write(f"CMD {cycle} {tag} {in_mask:#x} {out_mask:#x} {text}\n")
                else:
                    handle.write(" ".join([kind, str(cycle)] + [str(x) for x in item[2:]]) + "\n")

    stats = model.stats
    print(f"check_trace: {args.trace}")
    print(f"  ports {trace.n_ports}, {len(trace.events)} lines, end cycle {trace.end}, "
          f"{elapsed:.1f} s")
    compared = ", ".join(f"{kind} {count}" for kind, count in sorted(model.compared.items()))
    print(f"  compared: {compared or 'nothing'}")
    print(f"  decisions {stats['decisions']}, sampled an undecided flag "
          f"{stats['flag_samples_undecided']}, with several outcomes "
          f"{stats['undecided_decisions']}, candidates dropped by later outputs "
          f"{stats['candidates_dropped']}, most candidates at once {stats['max_candidates']}, "
          f"candidates left at end {len(model.branches)}, searches guided by the next command "
          f"{stats['guided']}")
    print(f"  greedy maximality: {stats['maximality_checked']} applied matchings checked, "
          f"{stats['maximality_unobserved']} not observable (no command in the frame)")
    ok = model.passed() and not busy
    if stats["overflows"]:
        limit = (f"candidate limit {args.candidates} reached {stats['overflows']} time(s), "
                 f"first at cycle {model.first_overflow}")
        if ok:
            print(f"  {limit}; a kept candidate explains every output")
        else:
            print(f"  UNDECIDED: {limit}; a dropped candidate may explain the failure")
    for mismatch in model.mismatches[:args.show]:
        print("  MISMATCH " + str(mismatch).replace("\n", "\n  "))
    for text in violations[:args.show]:
        print(f"  INVARIANT {text}")
    if trace.end is None:
        print("  FAIL: trace has no END line")
    print(f"  result: {'PASS' if ok else 'FAIL'} ({model.mismatch_count} mismatches, "
          f"{violation_count} invariant violations)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
