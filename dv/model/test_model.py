# =============================================================================
# test_model.py : unit tests of the reference model
# =============================================================================
"""Small cases worked by hand from the interface specification. Expected
values are written out here, never taken from the model or the design."""

import glob
import os
import random
import sys
from itertools import product

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import check_trace  # noqa: E402
import rz_model as rm  # noqa: E402
from rz_trace import TraceError, parse_lines, read_trace  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

RUN = 4
SLOT = 16


def boundary(slot):
    # slot 0 starts in the second cycle with rst_ni high (section 3.1)
    return RUN + 1 + SLOT * slot


def rep(cycle, port_in, kind, port_out=0, value=0):
    data = (kind << 29) | (port_out << 17) | value
    return f"REP {cycle} {port_in} {data:#x} {cycle}"


def preamble(n, guard=2, frame=8, lookahead=5, age_limit=None, ctrl=None, enable_at=60):
    """Reset, fast start command, resynchronization and a short greedy frame.

    Slot 0 starts in cycle 5. Writes while disabled are active two cycles
    after they complete (section 11.2), so ACK_TIMEOUT = 1 is active from
    cycle 7 and slot 1 (cycle 21) marks every port. The start command (tag 0)
    goes out at the boundary of slot 2 (cycle 37) and its acknowledgment in
    cycle 40 releases every port at slot 3 (cycle 53). ACK_TIMEOUT goes back
    to 32 once slot 1 has passed. An enable written in cycle 60 is active
    from cycle 62, so slot 4 (cycle 69) is the first frame boundary."""
    lines = [f"N {n}", "RESET 0", f"RUN {RUN}", f"READY {RUN} 1",
             "W 5 0x02c 0x1 0xf",
             f"W 6 0x018 {guard:#x} 0xf",
             f"W 7 0x01c {lookahead:#x} 0xf",
             f"W 8 0x014 {frame:#x} 0xf"]
    if age_limit is not None:
        lines.append(f"W 9 0x028 {age_limit:#x} 0xf")
    lines += [rep(10 + i, i, rm.KIND_RESYNC) for i in range(n)]
    lines += ["W 22 0x02c 0x20 0xf", "ACK 40 0"]
    if ctrl is not None:
        lines.append(f"W {enable_at} 0x008 {ctrl:#x} 0xf")
    return lines


def run_free(lines):
    trace = parse_lines(sorted_lines(lines))
    return rm.Model(trace, observe=False).run()


def sorted_lines(lines):
    head, body = lines[0], lines[1:]
    return [head] + sorted(body, key=lambda text: int(text.split()[1]))


def predicted(model, kind):
    return [item for item in model.predicted if item[1] == kind]


# -----------------------------------------------------------------------------
# Kernels
# -----------------------------------------------------------------------------


def test_lfsr_sequence():
    # next(s) = (s >> 1) ^ (s[0] ? 0x80200003 : 0), worked from seed 1
    expected = [0x80200003, 0xC0300002, 0x60180001, 0xB02C0003, 0xD8360002]
    state = 1
    for value in expected:
        state = rm.lfsr_next(state)
        assert state == value


def test_first_rr():
    assert rm.first_rr(0b0110, 0, 4) == 1
    assert rm.first_rr(0b0110, 2, 4) == 2
    assert rm.first_rr(0b0110, 3, 4) == 1
    assert rm.first_rr(0b0001, 1, 4) == 0


def test_stamp_order():
    assert rm.stamp_older(5, 9)
    assert not rm.stamp_older(9, 5)
    # stamps wrap at 2^17
    assert rm.stamp_older(rm.STAMP_MOD - 2, 3)
    # a difference of exactly 2^16 makes neither older
    assert not rm.stamp_older(0, 1 << 16) and not rm.stamp_older(1 << 16, 0)


def test_key_order():
    key = rm.key_value
    # urgent beats a longer nonurgent queue
    assert key(1, 1, 0, 0, 10, 10, 0) > key(900, 0, 0, 0, 0, 0, 0)
    # length mode compares occupancy
    assert key(7, 0, 0, 0, 0, 0, 0) > key(6, 0, 0, 0, 99, 99, 0)
    # age mode compares head age, saturated first, saturated keys equal
    assert key(1, 0, 0, 0, 0, 50, 1) > key(9, 0, 0, 0, 0, 40, 1)
    assert key(1, 0, 0, 1, 0, 3, 1) > key(1, 0, 0, 0, 0, 60000, 1)
    assert key(1, 0, 0, 1, 0, 3, 1) == key(5, 0, 0, 1, 0, 9, 1)
    # urgent keys compare the service stamp
    assert key(1, 1, 0, 0, 30, 0, 0) > key(1, 1, 0, 0, 20, 999, 0)
    assert key(0, 1, 1, 1, 0, 0, 1) == 0


def test_equal_weights_follow_rotation():
    idle = [False] * 4
    assert rm.greedy_matching(4, [1] * 16, idle, idle, 0) == ((0, 0), (1, 1), (2, 2), (3, 3))
    # pointer 1: input 1 first, then 2, 3, 0, each taking the lowest free output
    assert rm.greedy_matching(4, [1] * 16, idle, idle, 1) == ((0, 3), (1, 0), (2, 1), (3, 2))


def test_greedy_largest_first_and_maximal():
    occ = [5, 1, 0, 0,
           4, 0, 0, 0,
           0, 0, 0, 0,
           0, 0, 0, 2]
    keys = [rm.key_value(o, 0, 0, 0, 0, 0, 0) for o in occ]
    idle = [False] * 4
    assert rm.greedy_matching(4, keys, idle, idle, 0) == ((0, 0), (3, 3))


def test_busy_exclusion():
    occ = [5, 1, 0, 0,
           4, 0, 0, 0,
           0, 0, 0, 0,
           0, 0, 0, 2]
    keys = [rm.key_value(o, 0, 0, 0, 0, 0, 0) for o in occ]
    idle = [False] * 4
    # busy input 0 takes no part, so input 1 gets output 0
    assert rm.greedy_matching(4, keys, [True, False, False, False], idle, 0) == ((1, 0), (3, 3))
    # busy output 0: input 0 falls back to output 1
    assert rm.greedy_matching(4, keys, idle, [True, False, False, False], 0) == ((0, 1), (3, 3))


def test_greedy_undecided_matches_enumeration():
    rng = random.Random("undecided greedy keys")
    n = 4
    for _ in range(200):
        keys = [rng.choice([0, 0, 1, 2, 3]) for _ in range(n * n)]
        options = {}
        for v in rng.sample(range(n * n), 3):
            if keys[v]:
                options[v] = [rm.Option(keys[v], frozenset()),
                              rm.Option(keys[v] + 2, frozenset({(v, 0, 0)}))]
        busy_in = [rng.random() < 0.2 for _ in range(n)]
        busy_out = [rng.random() < 0.2 for _ in range(n)]
        rotation = rng.randrange(n)
        outcomes, overflow = rm.greedy_solve(n, keys, options, busy_in, busy_out, rotation)
        assert not overflow
        brute = set()
        loose = sorted(options)
        for combo in product(range(2), repeat=len(loose)):
            trial = list(keys)
            for v, index in zip(loose, combo):
                trial[v] = options[v][index].key
            brute.add(rm.greedy_matching(n, trial, busy_in, busy_out, rotation))
        assert {pairs for pairs, _ in outcomes} == brute


def test_iterative_lazy_matches_vectorized():
    rng = random.Random("lazy iterative matcher")
    n = 8
    for _ in range(100):
        keys = [rng.choice([0, 0, 1, 2, 3]) << 3 for _ in range(n * n)]
        busy_in = [rng.random() < 0.2 for _ in range(n)]
        busy_out = [rng.random() < 0.2 for _ in range(n)]
        seed = rng.randrange(1, 1 << 32)
        options = {}
        for v in rng.sample(range(n * n), 3):
            if keys[v]:
                options[v] = [rm.Option(keys[v], frozenset()),
                              rm.Option(keys[v] + 5, frozenset({(v, 0, 0)}))]
        outcomes, after, overflow = rm.iterative_solve(n, 3, keys, options, busy_in, busy_out,
                                                       seed, limit=1000)
        assert not overflow
        brute = set()
        loose = sorted(options)
        for combo in product(range(2), repeat=len(loose)):
            trial = list(keys)
            for v, index in zip(loose, combo):
                trial[v] = options[v][index].key
            pairs, state = rm.iterative_matching(n, 3, trial, busy_in, busy_out, seed)
            brute.add(pairs)
            assert state == after
        assert {pairs for pairs, _ in outcomes} == brute


def test_guided_greedy_matches_enumeration():
    rng = random.Random("guided greedy keys")
    n = 4
    for _ in range(300):
        keys = [rng.choice([0, 0, 1, 2, 3]) for _ in range(n * n)]
        options = {}
        for v in rng.sample(range(n * n), 4):
            if keys[v]:
                options[v] = [rm.Option(keys[v], frozenset()),
                              rm.Option(keys[v] + 3, frozenset())]
        busy_in = [rng.random() < 0.15 for _ in range(n)]
        busy_out = [rng.random() < 0.15 for _ in range(n)]
        rotation = rng.randrange(n)
        conn = [-1] * n
        for i in rng.sample(range(n), 2):
            j = rng.randrange(n)
            if j not in conn:
                conn[i] = j
        loose = sorted(options)
        reachable = {}
        for combo in product(range(2), repeat=len(loose)):
            trial = list(keys)
            for v, index in zip(loose, combo):
                trial[v] = options[v][index].key
            pairs = rm.greedy_matching(n, trial, busy_in, busy_out, rotation)
            reachable.setdefault(tuple(rm.applied_map(conn, pairs)), set()).add(pairs)
        targets = list(reachable) + [tuple(rng.choice([-1, 0, 1, 2, 3]) for _ in range(n))]
        for target in targets:
            outcome = rm.greedy_guided(n, keys, options, busy_in, busy_out, rotation,
                                       (conn, list(target)))
            assert {pairs for pairs, _ in outcome} == reachable.get(target, set())


def test_iterative_random_field_breaks_tie():
    n = 4
    keys = [0] * 16
    keys[0 * 4 + 0] = keys[1 * 4 + 0] = rm.key_value(3, 0, 0, 0, 0, 0, 0)
    idle = [False] * 4
    # seed 1: slice q = 0 holds 1, q = 1 holds 0, so output 0 grants input 0
    pairs, _ = rm.iterative_matching(n, 2, keys, idle, idle, 0x1)
    assert pairs == ((0, 0),)
    # seed 0x10: slice q = 1 holds 1, so output 0 grants input 1
    pairs, _ = rm.iterative_matching(n, 2, keys, idle, idle, 0x10)
    assert pairs == ((1, 0),)


def test_iterative_lfsr_advances_two_steps_per_iteration():
    idle = [False] * 4
    _, state = rm.iterative_matching(4, 2, [0] * 16, idle, idle, 1)
    # two iterations, each a grant and an accept state: four steps from 1
    assert state == 0xB02C0003


def test_iterative_accepts_greatest_grant():
    n = 4
    keys = [0] * 16
    keys[0 * 4 + 1] = rm.key_value(2, 0, 0, 0, 0, 0, 0)
    keys[0 * 4 + 2] = rm.key_value(5, 0, 0, 0, 0, 0, 0)
    keys[3 * 4 + 2] = rm.key_value(1, 0, 0, 0, 0, 0, 0)
    idle = [False] * 4
    pairs, _ = rm.iterative_matching(n, 2, keys, idle, idle, 1)
    # output 2 grants input 0 (key 5), input 0 accepts output 2 over output 1;
    # in the second iteration input 3 has no free output left
    assert pairs == ((0, 2),)


# -----------------------------------------------------------------------------
# Asynchronous engine
# -----------------------------------------------------------------------------


def engine(n, occ_pairs):
    occ = [0] * (n * n)
    rows = [0] * n
    for (i, j), count in occ_pairs.items():
        occ[i * n + j] = count
        rows[i] |= 1 << j
    return occ, rows


def test_edrrm_first_round_pointers():
    n = 4
    state = rm.AsyncState(n)
    occ, rows = engine(n, {(0, 1): 3, (0, 2): 1, (1, 1): 2})
    requests, releases, expiries = rm.async_slot(
        n, state, [-1] * n, [False] * 8, occ, rows, {}, [0] * n, [0] * n, {}, 64, 0)
    # inputs 0 and 1 both ask output 1; its pointer 0 picks input 0
    assert requests == [(0, 1)]
    assert (releases, expiries) == (0, 0)
    assert state.in_state[0] == rm.LOCKED and state.lock[0] == 1
    assert state.in_ptr[0] == 1 and state.out_ptr[1] == 0
    # refused nonurgent request moves the pointer one past the output
    assert state.in_ptr[1] == 2 and state.in_state[1] == rm.IDLE


def test_edrrm_release_and_same_slot_round():
    n = 4
    state = rm.AsyncState(n)
    state.in_state[0], state.lock[0] = rm.LOCKED, 1
    state.out_state[1] = rm.HELD
    state.in_ptr[0], state.in_ptr[1] = 1, 2
    # the serve of this slot emptied VOQ (0, 1)
    occ, rows = engine(n, {(0, 2): 1, (1, 1): 2})
    conn = [1, -1, -1, -1]
    requests, releases, _ = rm.async_slot(
        n, state, conn, [False] * 8, occ, rows, {0: 1}, [0] * n, [0] * n, {}, 64, 0)
    assert releases == 1
    # the released output 1 is granted in the same slot's round
    assert sorted(requests) == [(0, 2), (1, 1)]
    assert state.lock[0] == 2 and state.in_ptr[0] == 2 and state.out_ptr[2] == 0
    assert state.lock[1] == 1 and state.in_ptr[1] == 1 and state.out_ptr[1] == 1


def test_edrrm_urgent_request_repeats():
    n = 4
    state = rm.AsyncState(n)
    state.in_state[3], state.lock[3] = rm.LOCKED, 1
    state.out_state[1] = rm.HELD
    occ, rows = engine(n, {(0, 0): 4, (0, 1): 1, (3, 1): 9})
    urgent = [0b0010, 0, 0, 0]
    busy = [False] * 8
    for _ in range(3):
        requests, _, _ = rm.async_slot(n, state, [-1, -1, -1, 1], busy, occ, rows, {3: 1},
                                       urgent, [0] * n, {}, 64, 0)
        # the urgent VOQ (0, 1) is asked ahead of the longer (0, 0); output 1
        # is held, and the input pointer stays at 1
        assert requests == []
        assert state.in_ptr[0] == 1 and state.in_state[0] == rm.IDLE


def test_edrrm_output_prefers_urgent_requester():
    n = 4
    state = rm.AsyncState(n)
    occ, rows = engine(n, {(0, 2): 1, (3, 2): 1})
    urgent = [0, 0, 0, 0b0100]
    requests, _, _ = rm.async_slot(n, state, [-1] * n, [False] * 8, occ, rows, {}, urgent,
                                   [0] * n, {}, 64, 0)
    assert requests == [(3, 2)]
    assert state.out_ptr[2] == 3 and state.in_ptr[0] == 3


def test_edrrm_cap_expiry():
    n = 4
    state = rm.AsyncState(n)
    state.in_state[0], state.lock[0], state.count[0] = rm.LOCKED, 1, 2
    state.out_state[1] = rm.HELD
    occ, rows = engine(n, {(0, 1): 5})
    requests, releases, expiries = rm.async_slot(
        n, state, [1, -1, -1, -1], [False] * 8, occ, rows, {0: 1}, [0] * n, [0] * n, {}, 3, 0)
    assert (releases, expiries) == (1, 1)
    # released with pointer past output 1, then asks its only VOQ again and
    # gets it back, which keeps the connection and sends nothing
    assert requests == []
    assert state.lock[0] == 1 and state.count[0] == 0 and state.out_ptr[1] == 0


def test_edrrm_count_above_lowered_cap():
    # counted 5 grants under a larger cap, the lock meets a cap of 2 at its
    # next check and is released with a cap expiry (sections 9.2 and 14.4)
    n = 4
    state = rm.AsyncState(n)
    state.in_state[0], state.lock[0], state.count[0] = rm.LOCKED, 1, 5
    state.out_state[1] = rm.HELD
    occ, rows = engine(n, {(0, 1): 5, (0, 2): 3})
    requests, releases, expiries = rm.async_slot(
        n, state, [1, -1, -1, -1], [False] * 8, occ, rows, {0: 1}, [0] * n, [0] * n, {}, 2, 0)
    assert (releases, expiries) == (1, 1)
    # pointer past output 1, so VOQ (0, 2) is asked for and granted
    assert requests == [(0, 2)]
    assert state.lock[0] == 2 and state.count[0] == 0
    assert state.out_ptr[1] == 1 and state.out_ptr[2] == 0 and state.in_ptr[0] == 2


def test_edrrm_early_search_and_switch():
    n = 4
    state = rm.AsyncState(n)
    state.in_state[0], state.lock[0] = rm.LOCKED, 1
    state.out_state[1] = rm.HELD
    conn = [1, -1, -1, -1]
    busy = [False] * 8
    occ, rows = engine(n, {(0, 1): 2, (0, 2): 4})
    requests, _, _ = rm.async_slot(n, state, conn, busy, occ, rows, {}, [0] * n, [0] * n, {}, 64, 3)
    # fewer than THRESHOLD cells left: early search reserves output 2
    assert requests == [] and state.reserve[0] == 2 and state.countdown[0] == 2
    assert state.out_state[2] == rm.RESERVED and state.in_ptr[0] == 0
    occ, rows = engine(n, {(0, 1): 1, (0, 2): 4})
    rm.async_slot(n, state, conn, busy, occ, rows, {0: 1}, [0] * n, [0] * n, {}, 64, 3)
    assert state.countdown[0] == 1 and state.lock[0] == 1
    occ, rows = engine(n, {(0, 2): 4})
    requests, releases, _ = rm.async_slot(n, state, conn, busy, occ, rows, {0: 1}, [0] * n,
                                          [0] * n, {}, 64, 3)
    # the VOQ empties: the release turns into the switch to output 2
    assert releases == 1 and requests == [(0, 2)]
    assert state.lock[0] == 2 and state.reserve[0] == -1 and state.in_ptr[0] == 2
    assert state.out_ptr[2] == 0 and state.out_ptr[1] == 1 and state.out_state[1] == rm.FREE


def test_edrrm_undecided_flags_match_enumeration():
    rng = random.Random("undecided urgent flags")
    n = 4
    for _ in range(150):
        pairs = {(i, j): rng.randint(1, 3) for i in range(n) for j in range(n)
                 if rng.random() < 0.4}
        occ, rows = engine(n, pairs)
        nonempty = [i * n + j for i, j in pairs]
        known = [0] * n
        open_mask = [0] * n
        open_voqs = rng.sample(nonempty, min(3, len(nonempty)))
        for v in open_voqs:
            open_mask[v // n] |= 1 << (v % n)
        for v in nonempty:
            if v not in open_voqs and rng.random() < 0.2:
                known[v // n] |= 1 << (v % n)
        base = rm.AsyncState(n)
        for j in range(n):
            if rng.random() < 0.3:
                base.out_state[j] = rm.HELD
        base.in_ptr = [rng.randrange(n) for _ in range(n)]
        base.out_ptr = [rng.randrange(n) for _ in range(n)]

        def run(assign):
            state = base.copy()
            requests, _, _ = rm.async_slot(n, state, [-1] * n, [False] * 8, occ, rows, {},
                                           known, open_mask, assign, 64, 0)
            return state.key(), tuple(requests)

        lazy = set()
        stack = [{}]
        while stack:
            assign = stack.pop()
            try:
                lazy.add(run(assign))
            except rm.NeedFlag as need:
                stack += [{**assign, need.voq: 0}, {**assign, need.voq: 1}]
        brute = {run(dict(zip(open_voqs, bits)))
                 for bits in product((0, 1), repeat=len(open_voqs))}
        assert lazy == brute


def test_edrrm_pointer_alternatives_match_enumeration():
    # Every pointer alternative and flag assignment run one at a time through
    # async_slot must give exactly the states that async_round lists
    rng = random.Random("pointer alternatives")
    n = 4
    epochs = [0] * (n * n)
    for _ in range(300):
        pairs = {(i, j): rng.randint(1, 4) for i in range(n) for j in range(n)
                 if rng.random() < 0.5}
        occ, rows = engine(n, pairs)
        nonempty = [i * n + j for i, j in pairs]
        known = [0] * n
        open_mask = [0] * n
        open_voqs = rng.sample(nonempty, min(4, len(nonempty)))
        for v in open_voqs:
            open_mask[v // n] |= 1 << (v % n)
        for v in nonempty:
            if v not in open_voqs and rng.random() < 0.2:
                known[v // n] |= 1 << (v % n)
        base = rm.AsyncState(n)
        base.in_ptr = [rng.randrange(n) for _ in range(n)]
        base.out_ptr = [rng.randrange(n) for _ in range(n)]
        for i in range(n):
            j = rng.randrange(n)
            if rng.random() < 0.3 and base.out_state[j] == rm.FREE and occ[i * n + j]:
                base.in_state[i] = rm.LOCKED
                base.lock[i] = j
                base.out_state[j] = rm.HELD
                base.count[i] = rng.randrange(3)
            elif rng.random() < 0.5:
                row_open = [v for v in open_voqs if v // n == i]
                alternatives = {(p, frozenset()) for p in rng.sample(range(n), 2)}
                if row_open:
                    alternatives.add((rng.randrange(n),
                                      frozenset({(row_open[0], rm.FLAG_URGENT, 0)})))
                base.alts[i] = rm._canonical(alternatives)
        busy = [False] * n + [rng.random() < 0.15 for _ in range(n)]
        served = {i: base.lock[i] for i in range(n) if base.lock[i] >= 0 and rng.random() < 0.5}
        conn = [-1] * n

        def plain(state):
            choices = [state.alts.get(i, ((state.in_ptr[i], frozenset()),)) for i in range(n)]
            for combo in product(*choices):
                flat = state.copy()
                flat.alts = {}
                flat.in_ptr = [pointer for pointer, _ in combo]
                yield flat, [ones for _, ones in combo]

        brute = {}
        for start, forced in plain(base):
            loose = list(open_voqs)
            for combo in product((0, 1), repeat=len(loose)):
                assign = dict(zip(loose, combo))
                if any(assign[v] == 0 for ones in forced for v, _, _ in ones):
                    continue
                state = start.copy()
                requests, releases, _ = rm.async_slot(n, state, conn, busy, occ, rows, served,
                                                      known, open_mask, assign, 2, 3)
                flags = {v for v, value in assign.items() if value}
                brute.setdefault((state.key(), tuple(requests), releases), []).append(flags)
        listed = set()
        outcomes, overflow = rm.async_round(n, base, conn, busy, occ, rows, served, known,
                                            open_mask, epochs, 2, 3, 10 ** 6)
        assert not overflow
        for (state, requests, releases, _), assumed in outcomes:
            for flat, alternative in plain(state):
                item = (flat.key(), tuple(requests), releases)
                listed.add(item)
                # the flags a listed state assumes set are set on a path to it
                needed = {v for ones in [assumed] + alternative for v, _, _ in ones}
                assert any(needed <= flags for flags in brute.get(item, []))
        assert listed == set(brute)

        # a guide keeps exactly the outcomes that lead to its map
        for guide in {tuple(rm.applied_map(conn, list(requests))) for _, requests, _ in brute}:
            outcomes, _ = rm.async_round(n, base, conn, busy, occ, rows, served, known,
                                         open_mask, epochs, 2, 3, 10 ** 6, list(guide))
            guided = {(flat.key(), tuple(requests), releases)
                      for (state, requests, releases, _), _ in outcomes
                      for flat, _ in plain(state)}
            assert guided == {item for item in brute
                              if tuple(rm.applied_map(conn, list(item[1]))) == guide}


# -----------------------------------------------------------------------------
# Model over traces
# -----------------------------------------------------------------------------


def test_start_command_and_busy_release():
    model = run_free(preamble(4) + ["END 60"])
    # slot 1 marks every port, slot 2 presents tag 0 disconnecting every port
    assert predicted(model, "CMD") == [(boundary(2), "CMD", 0, 0xF, 0xF, {})]
    assert predicted(model, "CMDV") == [(boundary(2), "CMDV", 0)]
    # acknowledged in cycle 40 with L = 2: released at the boundary of slot 3
    assert not any(model.branches[0].busy)
    assert [c for c, *_ in predicted(model, "SLOT")] == [boundary(s) for s in range(4)]
    assert [(c, i) for c, _, i, _ in predicted(model, "RESYNC")] == [(11 + i, i) for i in range(4)]


def test_start_waits_for_guard_release():
    # max(1, L - 1) = 3 boundaries after the acceptance at slot 2: slot 5
    model = run_free(preamble(4, guard=4) + [f"END {boundary(5) - 1}"])
    assert all(model.branches[0].busy)
    model = run_free(preamble(4, guard=4) + [f"END {boundary(5)}"])
    assert not any(model.branches[0].busy)


def greedy_lines():
    lines = preamble(4, ctrl=0x1)
    lines += [rep(70, 0, rm.KIND_ARRIVAL, 1, 2),
              rep(71, 1, rm.KIND_ARRIVAL, 1, 3),
              rep(72, 2, rm.KIND_ARRIVAL, 2, 1)]
    return lines


def test_greedy_frame_and_grants():
    model = run_free(greedy_lines() + ["ACK 220 1", "END 300"])
    # the enable write makes slot 4 a frame boundary; K = 8
    frames = [c for c, _, _, frame in predicted(model, "SLOT") if frame]
    assert frames == [boundary(4), boundary(12)]
    # snapshot at f = K - m = 3 (slot 7): (1,1) holds 3 and wins output 1,
    # then (2,2); applied at slot 12, sent at slot 13
    assert predicted(model, "CMD")[1] == (boundary(13), "CMD", 1, 0x6, 0x6, {1: 1, 2: 2})
    # released at slot 14, served in B + 1, granted in B + 2
    grants = predicted(model, "GRANT")
    assert grants[:2] == [(boundary(14) + 2, "GRANT", 1, 1), (boundary(14) + 2, "GRANT", 2, 2)]
    assert model.rotation == 2


def snapshot_cycles(model):
    return [item["cycle"] for item in model.greedy_snapshots]


def matchings(model, cycle):
    return model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_MATCHINGS)


def test_weight_change_skips_next_greedy_snapshot():
    # WEIGHT = age written in cycle 100 is applied at the boundary of slot 12.
    # The snapshot slot 15 of that frame is skipped, the boundary of slot 20
    # applies nothing and raises no error, and slot 23 takes the second
    # snapshot with rotation pointer 1 (section 7.4)
    lines = greedy_lines() + ["W 100 0x008 0x9 0xf", "ACK 220 1", "END 460"]
    model = run_free(lines)
    assert snapshot_cycles(model) == [boundary(7) + 1, boundary(23) + 1]
    assert model.rotation == 2
    assert matchings(model, boundary(20) + 20) == {1}
    assert matchings(model, boundary(28) + 20) == {2}
    status = model.read_values(459, rm.REG_ERR_STATUS).pop()
    assert not status >> rm.ERR_LATE_MATCHING & 1


def test_weight_change_while_disabled_skips_first_snapshot():
    # WEIGHT = age becomes active in cycle 58, before the enable. The first
    # frame keeps its snapshot slot 7 but takes no snapshot, and the boundary
    # of slot 12 applies nothing. The snapshot of slot 15 sees three equal age
    # keys and rotation pointer 0: input 0 takes output 1, input 1 has no free
    # output left and input 2 takes output 2. The change goes out at slot 21
    lines = greedy_lines()
    lines = [line for line in lines if not line.startswith("W 60 ")]
    lines += ["W 56 0x008 0x8 0xf", "W 60 0x008 0x9 0xf", "END 360"]
    model = run_free(lines)
    assert snapshot_cycles(model) == [boundary(15) + 1]
    assert model.rotation == 1
    assert matchings(model, boundary(12) + 20) == {0}
    assert matchings(model, boundary(20) + 20) == {1}
    assert predicted(model, "CMD")[1] == (boundary(21), "CMD", 1, 0x5, 0x6, {0: 1, 2: 2})


def test_iterative_snapshot_slot_ends_weight_window():
    # The weight change applied at slot 12 enters iterative mode, whose
    # snapshot slot 15 is taken and closes the window. The greedy frame from
    # slot 20 then takes its snapshot in slot 23 (section 7.4)
    lines = greedy_lines() + ["W 100 0x008 0xb 0xf", "W 250 0x008 0x9 0xf", "ACK 220 1",
                              "END 460"]
    model = run_free(lines)
    assert snapshot_cycles(model) == [boundary(7) + 1, boundary(23) + 1]
    assert matchings(model, boundary(28) + 20) == {3}


def test_voq_emptied_before_frame_boundary():
    # a discard empties (1,1) after the snapshot of slot 7; the matching still
    # connects it at slot 12, and no grant follows
    lines = greedy_lines() + [rep(150, 1, rm.KIND_DISCARD, 1, 3), "ACK 220 1", "END 300"]
    model = run_free(lines)
    assert predicted(model, "CMD")[1] == (boundary(13), "CMD", 1, 0x6, 0x6, {1: 1, 2: 2})
    assert [g[2:] for g in predicted(model, "GRANT")] == [(2, 2)]


def test_discard_in_serve_cycle_precedes_serve():
    # serve cycle of slot 14 is 230: a discard of all 3 cells in that cycle
    # leaves nothing to grant to input 1
    lines = greedy_lines() + [rep(230, 1, rm.KIND_DISCARD, 1, 3), "ACK 220 1", "END 240"]
    model = run_free(lines)
    assert [g[2:] for g in predicted(model, "GRANT")] == [(2, 2)]


def test_arrival_in_serve_cycle_waits():
    # (2,2) empties with the grant of cycle 231; an arrival accepted in the
    # serve cycle 246 is not served there, but in 262
    lines = greedy_lines() + [rep(246, 2, rm.KIND_ARRIVAL, 2, 1), "ACK 220 1", "END 270"]
    grants = [(c, i, j) for c, _, i, j in predicted(run_free(lines), "GRANT")]
    assert grants == [(231, 1, 1), (231, 2, 2), (247, 1, 1), (263, 1, 1), (263, 2, 2)]


def test_tag_skip_rule():
    lines = preamble(4)
    # three resends: marks at slots 4, 5, 6, commands tags 1, 2, 3 at 5, 6, 7
    lines += ["W 60 0x00c 0x1 0xf", "W 76 0x00c 0x1 0xf", "W 92 0x00c 0x1 0xf"]
    lines += [f"ACK {boundary(7) + 3} 3", f"ACK {boundary(7) + 4} 1", "END 160"]
    model = run_free(lines)
    assert [item[2] for item in predicted(model, "CMD")] == [0, 1, 2, 3]
    cycle = 159
    status = model.read_values(cycle, rm.REG_ERR_STATUS)
    # Tag 1 is retired by the resend marked at slot 6 and tag 2, accepted in
    # that boundary cycle, is not. Tag 3 skips tag 2 only, and tag 1 is a bad
    # acknowledgment.
    assert status == {(1 << rm.ERR_SKIPPED_ACK) | (1 << rm.ERR_BAD_ACK)}
    assert model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_SKIPPED_ACKS) == {1}
    assert model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_ACKS) == {2}
    assert model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_COMMANDS) == {4}


def test_late_ack_and_release():
    lines = preamble(4)
    lines = [line for line in lines if line != "ACK 40 0"] + ["ACK 60 0", "END 100"]
    model = run_free(lines)
    # in time only before the boundary of slot 3 (cycle 53)
    assert model.read_values(99, rm.REG_ERR_STATUS) == {1 << rm.ERR_LATE_ACK}
    assert not any(model.branches[0].busy)


def errors_at(model, bit):
    return model.branches[0].log.errors.get(bit, [])


def commands(model):
    return [(cycle, tag) for cycle, _, tag, *_ in predicted(model, "CMD")]


# A resend written in cycle 150 is marked at slot 10 and accepted at slot 11
# (cycle 181). GUARD_LEN = 6 written in cycle 170 applies at the frame
# boundary of slot 12 (cycle 197).
def guard_rewrite_lines(ack):
    lines = preamble(4, ctrl=0x1)
    lines += ["W 150 0x00c 0x1 0xf", "W 170 0x018 0x6 0xf", f"ACK {ack} 1"]
    return lines


def test_guard_rewrite_old_value_in_boundary_cycle():
    # acknowledged before slot 12, so L = 2 of that cycle releases at once
    model = run_free(guard_rewrite_lines(183) + [f"END {boundary(12)}"])
    assert commands(model)[1] == (boundary(11), 1)
    assert not any(model.branches[0].busy)
    assert errors_at(model, rm.ERR_LATE_ACK) == []


def test_guard_rewrite_governs_guard_in_progress():
    # acknowledged after slot 12: L = 6 applies, in time, busy until slot 16
    lines = guard_rewrite_lines(boundary(12) + 3)
    model = run_free(lines + [f"END {boundary(16) - 1}"])
    assert all(model.branches[0].busy)
    model = run_free(lines + [f"END {boundary(16)}"])
    assert not any(model.branches[0].busy)
    assert errors_at(model, rm.ERR_LATE_ACK) == []


def test_guard_rewrite_lateness_in_boundary_cycle():
    # in the boundary cycle of slot 12 L = 2 still applies, so the
    # acknowledgment is late, and it releases at slot 16 under L = 6
    lines = guard_rewrite_lines(boundary(12))
    model = run_free(lines + [f"END {boundary(16)}"])
    assert errors_at(model, rm.ERR_LATE_ACK) == [boundary(12)]
    assert not any(model.branches[0].busy)
    model = run_free(lines + [f"END {boundary(16) - 1}"])
    assert all(model.branches[0].busy)


# The same resend with L = 6, lowered to 2 at the frame boundary of slot 12
def guard_lower_lines(ack):
    lines = preamble(4, guard=6, ctrl=0x1)
    lines += ["W 150 0x00c 0x1 0xf", "W 170 0x018 0x2 0xf", f"ACK {ack} 1"]
    return lines


def test_guard_lowered_governs_guard_in_progress():
    # acknowledged in cycle 183: L = 6 of the boundary cycle of slot 12 keeps
    # the ports busy there, and L = 2 releases them at slot 13, not slot 16
    lines = guard_lower_lines(183)
    model = run_free(lines + [f"END {boundary(13) - 1}"])
    assert all(model.branches[0].busy)
    model = run_free(lines + [f"END {boundary(13)}"])
    assert not any(model.branches[0].busy)
    assert errors_at(model, rm.ERR_LATE_ACK) == []


def test_guard_lowered_ack_in_boundary_cycle_in_time():
    # one boundary of five under L = 6 in the boundary cycle of slot 12
    lines = guard_lower_lines(boundary(12))
    model = run_free(lines + [f"END {boundary(13)}"])
    assert errors_at(model, rm.ERR_LATE_ACK) == []
    assert not any(model.branches[0].busy)


def test_guard_lowered_makes_ack_late():
    # two boundaries after slot 13, in time under L = 6, late under L = 2
    lines = guard_lower_lines(boundary(13) + 3)
    model = run_free(lines + [f"END {boundary(14)}"])
    assert errors_at(model, rm.ERR_LATE_ACK) == [boundary(13) + 3]
    assert not any(model.branches[0].busy)
    model = run_free(lines + [f"END {boundary(14) - 1}"])
    assert all(model.branches[0].busy)


def busy_lines(lines, resend, write_guard, guard, ack, grants):
    """Resend and guard rewrite with the port-side lines of the busy check.

    Slot and command lines are written out as the ports show them, so the
    trace check of busy grants can be run without the design."""
    lines = lines + [f"W {resend} 0x00c 0x1 0xf", f"W {write_guard} 0x018 {guard:#x} 0xf",
                     f"ACK {ack} 1"]
    lines += [f"SLOT {boundary(s)} {s} {int(s >= 4 and s % 8 == 4)}" for s in range(20)]
    marked = min(s for s in range(20) if boundary(s) > resend)
    lines += ["CMD 37 0 0xf 0xf -", f"CMD {boundary(marked + 1)} 1 0xf 0xf 0:0"]
    lines += [f"GRANT {cycle} 0 0" for cycle in grants]
    return lines + [f"END {boundary(19)}"]


def busy_violations(lines):
    trace = parse_lines(sorted_lines(lines))
    model = rm.Model(trace, observe=False).run()
    return check_trace.busy_grant_violations(trace, check_trace.guard_timeline(model))


def test_busy_check_follows_lowered_guard():
    # Accepted at slot 11 with L = 6 and acknowledged in cycle 183. L = 2 is
    # applied at the frame boundary of slot 12, where L = 6 still holds, so
    # the ports leave busy at slot 13 instead of slot 16.
    lines = preamble(4, guard=6, ctrl=0x1)
    early = busy_lines(lines, 150, 170, 2, 183, [boundary(12) + 2])
    assert len(busy_violations(early)) == 2
    assert busy_violations(busy_lines(lines, 150, 170, 2, 183, [boundary(13) + 2])) == []


def test_busy_check_follows_raised_guard():
    # Accepted in the frame boundary cycle of slot 12 with L = 2, the value of
    # that cycle, and acknowledged in cycle 199. L = 6 governs from slot 13,
    # so the ports leave busy at slot 17 instead of slot 13.
    lines = preamble(4, guard=2, ctrl=0x1)
    early = busy_lines(lines, 166, 170, 6, 199, [boundary(13) + 2, boundary(16) + 2])
    assert len(busy_violations(early)) == 4
    assert busy_violations(busy_lines(lines, 166, 170, 6, 199, [boundary(17) + 2])) == []


# A command accepted at slot 3 and acknowledged two cycles later, with
# grants to its ports in the given slots. GUARD_LEN is given per cycle.
def slot_busy_violations(grant_slots, guard_at):
    lines = ["N 4", "RESET 0", f"RUN {RUN}"]
    lines += [f"SLOT {boundary(s)} {s} {int(s % 4 == 1)}" for s in range(10)]
    lines += [f"CMDV {boundary(3)} 0", f"CMD {boundary(3)} 0 0x1 0x1 0:0",
              f"ACK {boundary(3) + 2} 0"]
    lines += [f"GRANT {boundary(s) + 2} 0 0" for s in grant_slots]
    trace = parse_lines(sorted_lines(lines + [f"END {boundary(10) - 1}"]))
    return check_trace.busy_grant_violations(trace, guard_at)


def test_busy_grants_follow_guard_at_each_boundary():
    # L = 6 throughout: max(1, L - 1) = 5 boundaries, so slot 8 is the first
    assert len(slot_busy_violations([7], lambda cycle: 6)) == 2
    assert slot_busy_violations([8], lambda cycle: 6) == []

    # L = 2 applied at the frame boundary of slot 5: that boundary cycle
    # still needs 5, slot 6 needs 1 and has seen 3
    def lowered(cycle):
        return 6 if cycle <= boundary(5) else 2
    assert len(slot_busy_violations([5], lowered)) == 2
    assert slot_busy_violations([6], lowered) == []

    # L = 6 applied at slot 4: that boundary cycle still needs 1 of L = 2
    def raised(cycle):
        return 2 if cycle <= boundary(4) else 6
    assert slot_busy_violations([4], raised) == []


def test_ack_timeout_rewrite_old_value_in_boundary_cycle():
    # A lost resend accepted at slot 10 reaches two boundaries at slot 12,
    # where ACK_TIMEOUT = 2 becomes active only from the next cycle
    lines = preamble(4, ctrl=0x1)
    lines = [line for line in lines if line != "W 22 0x02c 0x20 0xf"]
    lines += ["W 25 0x02c 0x20 0xf", "W 140 0x00c 0x1 0xf", "W 170 0x02c 0x2 0xf", "END 230"]
    model = run_free(lines)
    assert commands(model)[1] == (boundary(10), 1)
    assert errors_at(model, rm.ERR_ACK_TIMEOUT) == [boundary(13)]


# Command 1 waits for ready from slot 5 while a second resend is marked at
# slot 6, so it is accepted in cycle 105 without being retired. Command 2,
# carrying the second resend, is accepted at slot 7.
def held_command_lines(second_resend=True):
    lines = preamble(4)
    lines += ["W 60 0x00c 0x1 0xf", "READY 84 0", "READY 105 1"]
    if second_resend:
        lines.append("W 90 0x00c 0x1 0xf")
    return lines


def test_ack_timeout_skips_boundary_of_valid_ack():
    # ACK_TIMEOUT = 4. Tag 1 is acknowledged in the boundary cycle of slot 8
    # with tag 2 lost, so slots 9 to 12 count and the timeout is raised at 12
    lines = held_command_lines() + ["W 62 0x02c 0x4 0xf", f"ACK {boundary(8)} 1", "END 240"]
    model = run_free(lines)
    assert commands(model)[1:] == [(105, 1), (boundary(7), 2)]
    assert errors_at(model, rm.ERR_ACK_TIMEOUT) == [boundary(12)]
    assert errors_at(model, rm.ERR_SKIPPED_ACK) == []


def test_ack_timeout_not_raised_by_boundary_of_last_ack():
    # the only outstanding command is acknowledged in the cycle of the fourth
    # boundary after its acceptance at slot 5
    lines = preamble(4) + ["W 60 0x00c 0x1 0xf", "W 62 0x02c 0x4 0xf",
                           f"ACK {boundary(9)} 1", "END 240"]
    model = run_free(lines)
    assert commands(model)[1] == (boundary(5), 1)
    assert errors_at(model, rm.ERR_ACK_TIMEOUT) == []
    assert errors_at(model, rm.ERR_LATE_ACK) == [boundary(9)]


def test_late_ack_judged_on_recording_ports():
    # tag 1 is due before slot 7 and acknowledged after it, but every port
    # records tag 2 from slot 7
    acks = ["ACK 120 1", "ACK 122 2", "END 200"]
    model = run_free(held_command_lines() + acks)
    assert commands(model)[1:] == [(105, 1), (boundary(7), 2)]
    assert errors_at(model, rm.ERR_LATE_ACK) == []
    assert not any(model.branches[0].busy)
    model = run_free(held_command_lines(second_resend=False) + ["ACK 120 1", "END 200"])
    assert errors_at(model, rm.ERR_LATE_ACK) == [120]


def test_resend_retires_outstanding_commands():
    # ACK_TIMEOUT = 2. Tag 1 (slot 5) is lost and times out at slot 7. The
    # resend marked at slot 8 retires it, tag 2 goes out at slot 9, the
    # timeout is armed again and raised at slot 11, and the late
    # acknowledgment of tag 1 is bad.
    lines = preamble(4) + ["W 60 0x00c 0x1 0xf", "W 62 0x02c 0x2 0xf",
                           "W 125 0x00c 0x1 0xf", f"ACK {boundary(11) + 5} 1", "END 240"]
    model = run_free(lines)
    assert commands(model)[1:] == [(boundary(5), 1), (boundary(9), 2)]
    assert errors_at(model, rm.ERR_ACK_TIMEOUT) == [boundary(7), boundary(11)]
    assert errors_at(model, rm.ERR_BAD_ACK) == [boundary(11) + 5]
    assert errors_at(model, rm.ERR_SKIPPED_ACK) == []
    assert model.branches[0].outstanding[0].tag == 2


def test_ack_in_resend_boundary_cycle_comes_first():
    # tag 1 is still outstanding when its acknowledgment meets the resend
    # boundary of slot 8
    lines = preamble(4) + ["W 60 0x00c 0x1 0xf", "W 125 0x00c 0x1 0xf",
                           f"ACK {boundary(8)} 1", "END 200"]
    model = run_free(lines)
    assert errors_at(model, rm.ERR_BAD_ACK) == []
    assert model.branches[0].log.total(rm.CNT_ACKS, 199) == 2


def test_resend_before_start_has_no_effect():
    # the start command is accepted at slot 2 (cycle 37)
    model = run_free(preamble(4) + ["W 25 0x00c 0x1 0xf", "W 36 0x00c 0x1 0xf", "END 120"])
    assert commands(model) == [(boundary(2), 0)]
    # a write completing in the acceptance cycle is marked at slot 3
    model = run_free(preamble(4) + ["W 37 0x00c 0x1 0xf", "END 120"])
    assert commands(model) == [(boundary(2), 0), (boundary(4), 1)]


def test_resend_in_last_cycle_of_slot():
    model = run_free(preamble(4) + [f"W {boundary(4) - 1} 0x00c 0x1 0xf", "END 120"])
    assert commands(model)[1] == (boundary(5), 1)
    model = run_free(preamble(4) + [f"W {boundary(4)} 0x00c 0x1 0xf", "END 120"])
    assert commands(model)[1] == (boundary(6), 1)


def test_report_errors():
    lines = preamble(4)
    lines += [rep(60, 0, rm.KIND_ARRIVAL, 2, 3),
              rep(61, 0, rm.KIND_DISCARD, 2, 5),
              rep(62, 1, 5),
              rep(63, 1, rm.KIND_ARRIVAL, 7, 1),
              rep(64, 2, rm.KIND_RESYNC),
              rep(65, 3, rm.KIND_ARRIVAL, 0, 0xFFFF),
              rep(66, 3, rm.KIND_ARRIVAL, 0, 1),
              rep(67, 3, rm.KIND_HEAD, 1, 5),
              "END 100"]
    model = run_free(lines)
    status = model.read_values(99, rm.REG_ERR_STATUS)
    assert status == {(1 << rm.ERR_UNDERFLOW) | (1 << rm.ERR_BAD_REPORT) | (1 << rm.ERR_OVERFLOW)}
    assert model.read_values(99, rm.REG_COUNTERS + 4 * rm.CNT_BAD_REPORTS) == {3}
    assert model.read_values(99, rm.REG_UNDERFLOW_CAPTURE) == {(1 << 31) | (2 << 8) | 0}
    assert model.voqs.occ[3 * 4 + 0] == 65535 and model.voqs.occ[0 * 4 + 2] == 0


def test_reports_dropped_while_resync_high():
    lines = preamble(4)
    lines = [line for line in lines if not line.startswith("REP 10 ")]
    lines += [rep(10, 0, rm.KIND_ARRIVAL, 1, 4), rep(11, 0, 7), rep(12, 0, rm.KIND_RESYNC),
              rep(13, 0, rm.KIND_ARRIVAL, 1, 2), "END 40"]
    model = run_free(lines)
    assert model.voqs.occ[1] == 2
    assert model.read_values(39, rm.REG_ERR_STATUS) == {0}
    assert (13, "RESYNC", 0, 0) in model.predicted


def test_stale_grant_margin():
    # (1,1) is granted in cycles 231, 247 and 263 and is empty after the serve
    # of cycle 262. A discard presented in cycle 240 and accepted in 264 waited
    # through the grants of 247 and 263: an excess of 4 is beyond that margin
    base = greedy_lines() + ["ACK 220 1"]
    model = run_free(base + [f"REP 264 1 {(1 << 29) | (1 << 17) | 4:#x} 240", "END 300"])
    assert model.read_values(299, rm.REG_ERR_STATUS) == {1 << rm.ERR_UNDERFLOW}
    # a discard of 2 cells has excess 2, within the margin: stale grant
    model = run_free(base + [f"REP 264 1 {(1 << 29) | (1 << 17) | 2:#x} 240", "END 300"])
    assert model.read_values(299, rm.REG_ERR_STATUS) == {1 << rm.ERR_STALE_GRANT}


def test_illegal_write_while_disabled():
    lines = preamble(4) + ["W 60 0x014 0x4 0xf", "W 61 0x01c 0x2 0xf", "END 80"]
    model = run_free(lines)
    # K = 4 with m = 5 is illegal, then m = 2 fails m x SLOT_LEN >= 78
    assert model.read_values(79, rm.REG_COUNTERS + 4 * rm.CNT_CFG_ERRORS) == {2}
    assert model.read_values(79, rm.REG_STATUS) == {1}
    assert model.read_values(79, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {8}
    assert model.read_values(79, rm.REG_FRAME_LEN) == {4}


def cfg_errors(model, cycle):
    return model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_CFG_ERRORS)


def test_illegal_shadow_raised_once_per_write():
    # m = 4 gives 64 < 78 cycles. Written in cycle 100, it fails at the frame
    # boundaries of slots 12, 20 and 28 but raises only at slot 12. Written
    # again in cycle 470, it raises once more at slot 36 (section 11.3)
    lines = preamble(4, ctrl=0x1) + ["W 100 0x01c 0x4 0xf", "W 470 0x01c 0x4 0xf", "END 700"]
    model = run_free(lines)
    assert cfg_errors(model, boundary(12) - 1) == {0}
    assert cfg_errors(model, boundary(12) + 20) == {1}
    assert cfg_errors(model, boundary(36) - 1) == {1}
    assert cfg_errors(model, boundary(36) + 20) == {2}
    assert cfg_errors(model, 699) == {2}
    assert model.read_values(699, rm.REG_LOOKAHEAD + rm.ACTIVE_OFFSET) == {5}
    assert model.read_values(699, rm.REG_STATUS) == {1}
    assert model.read_values(699, rm.REG_ERR_STATUS) == {1 << rm.ERR_CFG}


def test_shadow_write_in_frame_boundary_cycle():
    # The boundary of slot 12 checks the set written in cycle 100 and raises.
    # A write completing in that boundary cycle is checked only at slot 20,
    # where it raises again although the set was illegal all along
    start = boundary(12)
    lines = preamble(4, ctrl=0x1) + ["W 100 0x01c 0x4 0xf", f"W {start} 0x01c 0x3 0xf",
                                     "END 600"]
    model = run_free(lines)
    assert cfg_errors(model, start + 20) == {1}
    assert cfg_errors(model, boundary(20) - 1) == {1}
    assert cfg_errors(model, boundary(20) + 20) == {2}
    assert cfg_errors(model, 599) == {2}


def test_legal_write_in_frame_boundary_cycle_waits():
    # a legal set written in the boundary cycle of slot 12 raises nothing and
    # becomes active only after the boundary of slot 20
    start = boundary(12)
    model = run_free(preamble(4, ctrl=0x1) + [f"W {start} 0x014 0x6 0xf", "END 400"])
    assert model.read_values(boundary(20), rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {8}
    assert model.read_values(boundary(20) + 1, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {6}
    assert cfg_errors(model, 399) == {0}


def test_illegal_set_while_disabled_raises_per_write():
    # K = 4 with m = 5 is rejected at once and raises nothing more while it
    # stays. Setting ENABLE is a new write of the same illegal set, so it
    # raises again and the scheduler stays disabled
    lines = preamble(4) + ["W 60 0x014 0x4 0xf", "W 300 0x008 0x1 0xf", "END 400"]
    model = run_free(lines)
    assert cfg_errors(model, 299) == {1}
    assert cfg_errors(model, 399) == {2}
    assert model.read_values(399, rm.REG_CTRL + rm.ACTIVE_OFFSET) == {0}
    assert not [item for item in predicted(model, "SLOT") if item[3]]


def test_write_active_two_cycles_after_while_disabled():
    # while ENABLE is 0 a legal write completing in cycle 60 is active from
    # cycle 62 (section 11.2): ACT_FRAME_LEN still reads 8 in cycle 61
    model = run_free(preamble(4) + ["W 60 0x014 0x6 0xf", "END 80"])
    assert model.read_values(61, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {8}
    assert model.read_values(62, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {6}
    assert model.read_values(79, rm.REG_STATUS) == {0}


def test_slot_len_while_disabled_governs_running_slot():
    # slot 3 starts in cycle 53. SLOT_LEN = 32 written in cycle 56 is active
    # from 58 and governs slot 3, which ends after 32 cycles: slot 4 at 85.
    # SLOT_LEN = 16 written in 105 is active from 107, when slot 4 has lasted
    # 22 cycles already, so slot 4 ends in the next cycle: slot 5 at 108,
    # slot 6 at 124 (section 11.2)
    lines = preamble(4) + ["W 56 0x010 0x20 0xf", "W 105 0x010 0x10 0xf", "END 130"]
    slots = [c for c, *_ in predicted(run_free(lines), "SLOT")]
    assert slots == [boundary(s) for s in range(4)] + [85, 108, 124]


def test_write_in_boundary_cycle_clearing_enable():
    # The boundary of slot 12 (cycle 197) applies ENABLE 0, so a write that
    # completes in that cycle is checked in 198 and is active from 199
    # (section 11.2)
    start = boundary(12)
    lines = preamble(4, ctrl=0x1) + ["W 100 0x008 0x0 0xf", f"W {start} 0x014 0x6 0xf",
                                     "END 400"]
    model = run_free(lines)
    assert model.read_values(start + 1, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {8}
    assert model.read_values(start + 2, rm.REG_FRAME_LEN + rm.ACTIVE_OFFSET) == {6}
    assert model.read_values(399, rm.REG_STATUS) == {0}
    # an illegal m = 4 (64 < 78 cycles) raises at once, not at a later boundary
    lines = preamble(4, ctrl=0x1) + ["W 100 0x008 0x0 0xf", f"W {start} 0x01c 0x4 0xf",
                                     "END 400"]
    model = run_free(lines)
    assert cfg_errors(model, start + 20) == {1}
    assert model.read_values(399, rm.REG_LOOKAHEAD + rm.ACTIVE_OFFSET) == {5}


def test_counter_read_window():
    lines = preamble(4) + ["END 100"]
    model = run_free(lines)
    # the start command was accepted in cycle 37: a read in 38 may or may not
    # see it, a read READ_LATENCY cycles later must
    assert model.read_values(38, rm.REG_COUNTERS + 4 * rm.CNT_COMMANDS) == {0, 1}
    assert model.read_values(38 + rm.READ_LATENCY + 1, rm.REG_COUNTERS + 4 * rm.CNT_COMMANDS) == {1}


def test_flag_deadline_edge():
    # AGE_LIMIT = 3 and an arrival in slot 2 put the URGENT condition of (0,0)
    # at the boundary of slot 5, cycle 85. D_FLAG = 104 at N = 4, so the flag
    # is set in cycle 189 at the latest and shows from cycle 190 (section 5.4).
    # A decision in cycle c samples the state at the end of c.
    voqs = rm.Voqs(4)
    voqs.arrival(0, 3, 2)
    boundaries = np.array([boundary(slot) for slot in range(16)], dtype=np.int64)
    cases = [(84, 4, rm.F_CLEAR), (85, 5, rm.F_UNDECIDED), (188, 11, rm.F_UNDECIDED),
             (189, 11, rm.F_SET)]
    for cycle, slot, state in cases:
        urgent = voqs.urgent_states(cycle, slot, 3, 0, boundaries, rm.FlagWindow(4))
        assert urgent[0] == state, cycle


def undecided_lines():
    # AGE_LIMIT = 3: (0,0) arrives in slot 4, so its urgent condition begins in
    # slot 7, the snapshot slot, well inside D_FLAG = 104 cycles. (1,0) is
    # longer but arrives in slot 6 (from cycle 101).
    lines = preamble(4, age_limit=3, ctrl=0x1)
    lines += [rep(70, 0, rm.KIND_ARRIVAL, 0, 1), rep(101, 1, rm.KIND_ARRIVAL, 0, 5)]
    return lines


def test_undecided_flag_gives_two_outcomes():
    model = run_free(undecided_lines() + ["END 190"])
    assert model.stats["undecided_decisions"] == 1
    assert sorted(b.match for b in model.branches) == [((0, 0),), ((1, 0),)]


def frame_outputs(extra):
    lines = []
    for slot in range(14):
        lines.append(f"SLOT {boundary(slot)} {slot} {int(slot in (4, 12))}")
    lines += [f"RESYNC {11 + i} {i} 0" for i in range(4)]
    lines += [f"CMDV {boundary(2)} 0", f"CMD {boundary(2)} 0 0xf 0xf -"]
    return lines + extra


@pytest.mark.parametrize("winner", [0, 1])
def test_undecided_flag_resolved_by_command(winner):
    cmd = [f"CMDV {boundary(13)} 1",
           f"CMD {boundary(13)} 1 {1 << winner:#x} 0x1 {winner}:0"]
    lines = undecided_lines() + frame_outputs(cmd) + [f"END {boundary(13) + 4}"]
    model = rm.Model(parse_lines(sorted_lines(lines))).run()
    assert model.passed(), [str(m) for m in model.mismatches]
    assert [b.match for b in model.branches] == [None]
    assert model.stats["candidates_dropped"] == 1


def test_keep_minimal_assumption_sets():
    store = {}
    a, b = frozenset({(1, 0, 0)}), frozenset({(2, 0, 0)})
    assert rm.keep_minimal(store, "state", a | b)
    # fewer assumed flags allow every future of more, so they replace them
    assert rm.keep_minimal(store, "state", a)
    assert not rm.keep_minimal(store, "state", a | b)
    # incomparable sets stay apart: merging them would allow both flags clear
    assert rm.keep_minimal(store, "state", b)
    assert sorted(map(sorted, store["state"])) == [[(1, 0, 0)], [(2, 0, 0)]]
    assert rm.keep_minimal(store, "state", frozenset())
    assert rm.minimal_outcomes(store) == [("state", frozenset())]


@pytest.mark.parametrize("winner", [0, 1])
def test_candidate_limit_never_makes_a_pass(winner):
    # With one candidate the model keeps the first outcome only. The run
    # whose command matches it still passes; the other fails as undecided,
    # never as a pass the unlimited model would not give
    cmd = [f"CMDV {boundary(13)} 1",
           f"CMD {boundary(13)} 1 {1 << winner:#x} 0x1 {winner}:0"]
    lines = undecided_lines() + frame_outputs(cmd) + [f"END {boundary(13) + 4}"]
    trace = parse_lines(sorted_lines(lines))
    full = rm.Model(trace).run()
    cut = rm.Model(trace, max_branches=1).run()
    assert full.passed() and full.stats["overflows"] == 0
    assert cut.stats["overflows"] == 1
    kept = rm.Model(trace, observe=False, max_branches=1).run().branches[0].conn
    assert cut.passed() == (kept[winner] == 0)
    assert not cut.passed() or cut.mismatch_count == 0


def test_command_guide_reads_the_trace():
    lines = ["N 4", "RESET 0", "RUN 4",
             "SLOT 5 0 0", "SLOT 21 1 0", "CMDV 21 0", "SLOT 37 2 0", "CMD 40 0 0xf 0xf -",
             "SLOT 53 3 0", "SLOT 69 4 0", "RESET 80", "RUN 84", "SLOT 85 0 0", "END 100"]
    model = rm.Model(parse_lines(lines))
    # the command of slot 1 waits for ready past the boundary of slot 2, so
    # slot 2 may have had changes that it could not present
    assert model._observed_map(5, later=1) == [-1] * 4
    assert not model._quiet(5, later=2)
    # it is accepted before slot 3, which presents nothing, so slot 2 made
    # no change
    assert model._quiet(21, later=2)
    # a boundary after a reset belongs to another run
    assert model._later_boundary(53, later=2) is None
    assert not model._quiet(53, later=2)


def test_undecided_flag_rejects_other_matching():
    cmd = [f"CMDV {boundary(13)} 1", f"CMD {boundary(13)} 1 0x4 0x1 2:0"]
    lines = undecided_lines() + frame_outputs(cmd) + [f"END {boundary(13) + 4}"]
    model = rm.Model(parse_lines(sorted_lines(lines))).run()
    assert not model.passed()
    assert model.mismatches[0].kind == "CMD"


def switch_lines():
    """Asynchronous frames from slot 4, greedy from slot 12 (K = 8, m = 5).

    AGE_LIMIT = 1. Inputs 1 and 2 lock outputs 1 and 2 in the round of slot 4,
    the command of slot 6 connects them and they are served from slot 7.
    (0,1) and (0,2) arrive after the serve of slot 10, so the round of slot 11
    sees both URGENT flags undecided, and (0,0) arrives in that serve cycle and
    is not yet urgent. From pointer 0, input 0 asks output 1 if (0,1) is
    urgent, else output 2 if (0,2) is, else output 0. Outputs 1 and 2 are
    held and refuse, and output 0 would lock input 0, which no command shows.
    So input 0 keeps pointer 1 with (0,1) set or pointer 2 with (0,2) set."""
    lines = preamble(4, age_limit=1, ctrl=0x5)
    lines += [rep(62, 1, rm.KIND_ARRIVAL, 1, 50), rep(63, 2, rm.KIND_ARRIVAL, 2, 50),
              "W 100 0x008 0x1 0xf",
              rep(170, 0, rm.KIND_ARRIVAL, 1, 1), rep(171, 0, rm.KIND_ARRIVAL, 2, 1),
              rep(boundary(11) + 1, 0, rm.KIND_ARRIVAL, 0, 1),
              f"ACK {boundary(6) + 3} 1"]
    for slot in range(22):
        lines.append(f"SLOT {boundary(slot)} {slot} {int(slot in (4, 12, 20))}")
    lines += [f"RESYNC {11 + i} {i} 0" for i in range(4)]
    lines += [f"CMDV {boundary(2)} 0", f"CMD {boundary(2)} 0 0xf 0xf -",
              f"CMDV {boundary(6)} 1", f"CMD {boundary(6)} 1 0x6 0x6 1:1,2:2"]
    for slot in range(7, 20):
        lines += [f"GRANT {boundary(slot) + 2} 1 1", f"GRANT {boundary(slot) + 2} 2 2"]
    return lines


# The snapshot of slot 15 samples (0,1) and (0,2) 65 cycles after their
# condition began, inside D_FLAG = 104. Every path assumed one of them set, so
# (0,0), whose only rivals for output 0 are empty, cannot be matched, and
# inputs 1 and 2 keep their VOQs only where input 0 does not take the output.
SWITCH_MATCHINGS = {
    "urgent_0_1": (["GRANT 327 2 2"], "0x3 0x2 0:1,2:2"),
    "urgent_0_2": (["GRANT 327 1 1"], "0x5 0x4 0:2,1:1"),
    "neither_urgent": (["GRANT 327 1 1", "GRANT 327 2 2"], "0x1 0x1 0:0,1:1,2:2"),
}


@pytest.mark.parametrize("name", sorted(SWITCH_MATCHINGS))
def test_flags_of_pointer_alternatives_hold_at_frame_snapshot(name):
    grants, command = SWITCH_MATCHINGS[name]
    lines = switch_lines() + grants + [f"CMDV {boundary(21)} 2",
                                       f"CMD {boundary(21)} 2 {command}",
                                       f"END {boundary(21) + 1}"]
    model = rm.Model(parse_lines(sorted_lines(lines))).run()
    assert model.stats["overflows"] == 0
    if name == "neither_urgent":
        assert not model.passed()
        assert model.mismatches[0].kind == "GRANT" and model.mismatches[0].cycle == 327
    else:
        assert model.passed(), [str(m) for m in model.mismatches]


def test_pointer_alternatives_before_frame_snapshot():
    lines = switch_lines() + [f"END {boundary(12) + 4}"]
    model = rm.Model(parse_lines(sorted_lines(lines))).run()
    assert model.passed(), [str(m) for m in model.mismatches]
    pointers = [(pointer, sorted(v for v, _, _ in ones))
                for branch in model.branches for pointer, ones in branch.arb.alts.get(0, ())]
    assert sorted(pointers) == [(1, [1]), (2, [2])]


def hold_lines(report_cycle, ctrl=0x1):
    # The undecided snapshot of slot 7, taken in cycle 118, with input 0 shown
    # as the winner
    cmd = [f"CMDV {boundary(13)} 1", f"CMD {boundary(13)} 1 0x1 0x1 0:0"]
    lines = undecided_lines() + frame_outputs(cmd) + [f"END {boundary(13) + 4}"]
    # a head report for an empty VOQ changes nothing (section 4.5)
    lines += [rep(report_cycle, 3, rm.KIND_HEAD, 3, 1)]
    if ctrl != 0x1:
        lines = [line.replace("W 60 0x008 0x1", f"W 60 0x008 {ctrl:#x}") for line in lines]
    return lines


def test_report_in_snapshot_hold_fails():
    assert rm.Model(parse_lines(sorted_lines(hold_lines(117)))).run().passed()
    model = rm.Model(parse_lines(sorted_lines(hold_lines(119)))).run()
    assert not model.passed()
    assert [(m.cycle, m.kind) for m in model.mismatches] == [(119, "REP")]
    # the hold lasts at most 8 cycles
    assert rm.Model(parse_lines(sorted_lines(hold_lines(127)))).run().passed()


def waiting_lines(reports, ctrl=0x1):
    # The snapshot of hold_lines, with head reports for empty VOQs given as
    # (input, first tvalid cycle, accepting cycle)
    lines = hold_lines(117, ctrl)
    for port_in, first, accept in reports:
        data = (rm.KIND_HEAD << 29) | (3 << 17) | 1
        lines.append(f"REP {accept} {port_in} {data:#x} {first}")
    return lines


def hold_mismatches(reports, ctrl=0x1):
    model = rm.Model(parse_lines(sorted_lines(waiting_lines(reports, ctrl)))).run()
    return [(m.cycle, m.kind) for m in model.mismatches]


def test_hold_ends_for_every_input_at_once():
    # S = 118: input 2 accepted in cycle 121 ends the hold, so input 3, with
    # no key that can change, must not wait past it
    assert hold_mismatches([(3, 119, 123), (2, 121, 121)]) == [(121, "REP")]
    assert hold_mismatches([(3, 119, 123), (2, 121, 123)]) == []


def test_hold_lasts_at_most_eight_cycles():
    assert hold_mismatches([(3, 119, 127)]) == []
    assert hold_mismatches([(3, 119, 128)]) == [(127, "REP")]


def test_hold_drains_a_full_backlog():
    # Input 3 waits in the serve cycle, so its backlog is full there and the
    # hold covers S + 1 to S + 3
    assert hold_mismatches([(3, 118, 121)]) == [(121, "REP")]
    assert hold_mismatches([(3, 118, 122)]) == []
    assert hold_mismatches([(3, 118, 122), (2, 120, 120)]) == [(120, "REP")]


def test_iterative_snapshot_has_no_hold():
    # Iterative mode has the same two outcomes here, and an urgent (0,0) wins
    # output 0 as the command shows
    model = rm.Model(parse_lines(sorted_lines(hold_lines(119, ctrl=0x3)))).run()
    assert model.passed(), [str(m) for m in model.mismatches]
    assert hold_mismatches([(3, 119, 128), (2, 121, 121)], ctrl=0x3) == []


# -----------------------------------------------------------------------------
# Flag window lengthened by greedy snapshots
# -----------------------------------------------------------------------------


def test_flag_window_example_of_wait_bound():
    # N = 4, T = 16, m = 5, K = 8: D_FLAG = 104, D_SNAP = 92, snapshots 128
    # cycles apart. The first one counts at G_BOUND + 8 = 84 cycles before the
    # boundary, so the window grows twice to 288 cycles, and section 14.1
    # gives E = 2 and D = ceil(288 / 16) + 1 = 19 slots
    window = rm.FlagWindow(4)
    for cycle in range(1000, 2000, 128):
        window.add_snapshot(cycle)
    assert int(window.due([1084])[0]) == 1084 + 288
    assert (288 + 15) // 16 + 1 == 19
    assert list(window.settled(np.array([1084]), 1084 + 287)) == [False]
    assert list(window.settled(np.array([1084]), 1084 + 288)) == [True]
    # one cycle later the snapshot of cycle 1000 is out of reach, and the
    # one of cycle 1128 alone lengthens nothing
    assert int(window.due([1085])[0]) == 1085 + 104


def test_flag_window_counts_snapshots_before_the_setting():
    window = rm.FlagWindow(4)
    window.add_snapshot(990)
    window.add_snapshot(1104)
    # a snapshot in the last cycle of the window samples the flag set
    assert int(window.due([1000])[0]) == 1104
    window = rm.FlagWindow(4)
    window.add_snapshot(990)
    window.add_snapshot(1103)
    assert int(window.due([1000])[0]) == 1000 + 104 + 92
    # without snapshots, or with one, the window is D_FLAG
    assert int(rm.FlagWindow(4).due([1000])[0]) == 1104


def short_frame_lines(applied):
    """Greedy frames of K = 8 slots with m = 5, 128 cycles, at N = 4.

    (0,1) holds 200 cells from slot 4. The snapshot of slot 7 (cycle 118)
    connects input 0 to output 1 at slot 12, the command goes out at slot 13,
    and input 0 is served from slot 14. (0,0) gets one cell in cycle 130 of
    slot 7, so with AGE_LIMIT = 5 its URGENT condition begins at the boundary
    of slot 12, cycle 197. While (0,0) is not urgent, input 0 keeps offering
    the longer (0,1), whose serve renews its stamp in every slot. Once (0,0)
    is urgent it wins output 0, the map changes at the next frame boundary
    and the change goes out one slot later.

    The greedy snapshots are taken in cycles 118, 246, 374 and 502. From
    G_BOUND + 8 = 84 cycles before the boundary, the window of (0,0) counts
    the snapshots of cycles 118 and 246 by cycle 301, which makes it 196
    cycles long, and then that of cycle 374, which makes it 288. The flag
    must be set by cycle 485. The trace shows the map change at the boundary
    of slot applied, or none."""
    lines = preamble(4, age_limit=5, ctrl=0x1)
    lines += [rep(70, 0, rm.KIND_ARRIVAL, 1, 200), rep(130, 0, rm.KIND_ARRIVAL, 0, 1),
              "ACK 220 1"]
    last = 37
    for slot in range(last + 1):
        lines.append(f"SLOT {boundary(slot)} {slot} {int(slot >= 4 and slot % 8 == 4)}")
    lines += [f"RESYNC {11 + i} {i} 0" for i in range(4)]
    lines += [f"CMDV {boundary(2)} 0", f"CMD {boundary(2)} 0 0xf 0xf -",
              f"CMDV {boundary(13)} 1", f"CMD {boundary(13)} 1 0x1 0x2 0:1"]
    for slot in range(14, last + 1 if applied is None else applied):
        lines.append(f"GRANT {boundary(slot) + 2} 0 1")
    if applied is not None:
        lines += [f"CMDV {boundary(applied + 1)} 2",
                  f"CMD {boundary(applied + 1)} 2 0x1 0x3 0:0"]
    return lines + [f"END {boundary(last) + 4}"]


def test_flag_set_inside_lengthened_window_is_accepted():
    # The snapshot of cycle 374 samples the flag clear 177 cycles after its
    # boundary, past D_FLAG = 104 but inside the lengthened window, and that
    # of cycle 502 sees it set
    model = rm.Model(parse_lines(sorted_lines(short_frame_lines(36)))).run()
    assert model.passed(), [str(m) for m in model.mismatches]
    assert model.stats["overflows"] == 0
    assert model.stats["undecided_decisions"] == 2


def test_flag_set_after_lengthened_window_is_refused():
    # Still clear at the snapshot of cycle 502, 17 cycles past the window:
    # the model expects (0,0) to win output 0, so input 0 is busy from the
    # boundary of slot 36 and its grant there has no candidate
    model = rm.Model(parse_lines(sorted_lines(short_frame_lines(None)))).run()
    assert not model.passed()
    assert (model.mismatches[0].cycle, model.mismatches[0].kind) == (boundary(36) + 2, "GRANT")


def test_underflow_capture_keeps_lowest_input_of_a_cycle():
    lines = preamble(4)
    lines += [rep(60, 3, rm.KIND_DISCARD, 1, 2), rep(60, 1, rm.KIND_DISCARD, 2, 1),
              rep(60, 2, rm.KIND_DISCARD, 3, 4), "END 100"]
    model = run_free(lines)
    assert model.read_values(70, rm.REG_UNDERFLOW_CAPTURE) == {(1 << 31) | (2 << 8) | 1}
    assert model.read_values(70, rm.REG_COUNTERS + 4 * rm.CNT_UNDERFLOWS) == {3}
    # a later single underflow replaces it, whatever its input
    model = run_free(lines[:-1] + [rep(80, 3, rm.KIND_DISCARD, 0, 1), "END 100"])
    assert model.read_values(99, rm.REG_UNDERFLOW_CAPTURE) == {(1 << 31) | (0 << 8) | 3}


def grant_counter(model, cycle):
    return model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_GRANTS)


def frame_counter(model, cycle):
    return model.read_values(cycle, rm.REG_COUNTERS + 4 * rm.CNT_FRAMES)


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_clear_counters_boundary_at_port_events(offset):
    # Grants of (1,1) and (2,2) are seen in cycle 231 = B(14) + 2, the frame
    # boundary of slot 12 in cycle 197. A clear completing in the cycle of a
    # pulse or later drops it, one completing in the cycle before keeps it
    # (section 11.5). Nothing else is granted or framed up to cycle 240.
    for pulse, count, reader in ((231, 2, grant_counter), (197, 1, frame_counter)):
        lines = greedy_lines() + [f"W {pulse + offset} 0x00c 0x2 0xf", "ACK 220 1", "END 240"]
        model = run_free(lines)
        expected = count if offset < 0 else 0
        assert reader(model, pulse + 1 + rm.READ_LATENCY) == {expected}
        if offset < 0:
            # a read soon after the pulse may not see it yet
            assert reader(model, pulse + 2) == {0, count}
        else:
            assert reader(model, pulse + 2) == {0}


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_clear_counters_boundary_at_report_errors(offset):
    # Underflow of (3,1) transferred in cycle 60 and a bad report of input 2
    # in cycle 61. A clear completing in the cycle of a transfer or later
    # drops that error, one completing in the cycle before keeps it (11.5).
    lines = preamble(4)
    lines += [rep(60, 3, rm.KIND_DISCARD, 1, 2), rep(61, 2, 4, 0, 1),
              f"W {60 + offset} 0x00c 0x2 0xf", "END 100"]
    model = run_free(lines)
    underflows = model.read_values(90, rm.REG_COUNTERS + 4 * rm.CNT_UNDERFLOWS)
    bad_reports = model.read_values(90, rm.REG_COUNTERS + 4 * rm.CNT_BAD_REPORTS)
    assert underflows == {1 if offset < 0 else 0}
    assert bad_reports == {1 if offset < 1 else 0}


# -----------------------------------------------------------------------------
# Polling formula and half-maximum check
# -----------------------------------------------------------------------------


def test_polling_meets_large_n_limit():
    import polling
    # Section III.B.2 gives the limit separately; the finite-N expression must
    # approach it
    for rho in (0.3, 0.6, 0.9):
        finite = polling.mean_delay(4096, rho, 10)
        limit = polling.large_n_delay(4096, rho, 10)
        assert abs(finite / limit - 1) < 2e-3
    assert polling.mean_delay(16, 0.8, 10) > polling.mean_delay(16, 0.8, 0) > 0


def test_half_max_on_random_snapshots():
    import check_half_max
    failures, lowest = check_half_max.check_random(150, "half max unit test", 8)
    assert not failures and lowest >= 0.5


# -----------------------------------------------------------------------------
# Trace reader and hand-written traces
# -----------------------------------------------------------------------------


def test_reader_rejects_damage():
    with pytest.raises(TraceError):
        parse_lines(["N 4", "SLOT 5 0"])
    with pytest.raises(TraceError):
        parse_lines(["N 4", "GRANT 5 0 9"])
    with pytest.raises(TraceError):
        parse_lines(["N 4", "GRANT 9 0 1", "GRANT 5 0 1"])
    with pytest.raises(TraceError):
        parse_lines(["N 4", "HELLO 5"])


HAND_TRACES = sorted(glob.glob(os.path.join(CASES, "model_*.trace")))


def test_hand_traces_exist():
    assert HAND_TRACES


@pytest.mark.parametrize("path", HAND_TRACES, ids=os.path.basename)
def test_hand_trace_passes(path):
    model = rm.Model(read_trace(path)).run()
    assert model.passed(), "\n".join(str(m) for m in model.mismatches) + "\n".join(
        v for v in model.violations if v)


@pytest.mark.parametrize("path", HAND_TRACES, ids=os.path.basename)
def test_hand_trace_damage_is_caught(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    outputs = [k for k, line in enumerate(lines) if line.startswith(("GRANT ", "RD "))]
    assert outputs
    damaged = list(lines)
    fields = damaged[outputs[-1]].split()
    if fields[0] == "GRANT":
        fields[3] = str((int(fields[3]) + 1) % 4)
    else:
        fields[3] = hex(int(fields[3], 16) ^ 1)
    damaged[outputs[-1]] = " ".join(fields)
    model = rm.Model(parse_lines(damaged)).run()
    assert not model.passed()


def reenable_lines(offset):
    """ENABLE set again inside the slot whose frame boundary cleared it.

    Asynchronous frames start at slot 4, and inputs 1 and 2 lock outputs 1
    and 2 as in switch_lines. CTRL = 0x4 written in cycle 100 is applied at
    the frame boundary of slot 12, which drops the locks and whose slot serves
    nothing and runs no round. Input 0, idle and disconnected, receives a
    cell for output 3 in the serve cycle of slot 12, and CTRL = 0x5 completes
    offset cycles after that boundary."""
    lines = preamble(4, ctrl=0x5)
    lines += [rep(62, 1, rm.KIND_ARRIVAL, 1, 50), rep(63, 2, rm.KIND_ARRIVAL, 2, 50),
              f"ACK {boundary(6) + 3} 1", "W 100 0x008 0x4 0xf",
              rep(boundary(12) + 1, 0, rm.KIND_ARRIVAL, 3, 5),
              f"W {boundary(12) + offset} 0x008 0x5 0xf", f"END {boundary(22)}"]
    return lines


@pytest.mark.parametrize("offset", [0, 1, 3, 8, 13, 14, 15])
def test_enable_inside_disabled_slot(offset):
    # The write is active two cycles after it completes (section 11.2), and
    # the first boundary from then on starts a frame (section 3.1): slot 13,
    # or slot 14 for a write in the last cycle of slot 12. That boundary
    # enters asynchronous mode with 1 and 2 locked to their connections
    # (section 9.1). Its round locks input 0 to output 3, which is connected
    # at the next boundary and sent at the one after. A round in a disabled
    # slot would have sent it a slot earlier.
    start = 13 if offset <= SLOT - 2 else 14
    model = run_free(reenable_lines(offset))
    frames = [c for c, _, _, frame in predicted(model, "SLOT") if frame]
    assert frames == [boundary(4), boundary(12), boundary(start), boundary(start + 8)]
    grants = [(c, i, j) for c, _, i, j in predicted(model, "GRANT")]
    assert not [g for g in grants if boundary(12) <= g[0] < boundary(start)]
    assert [(i, j) for c, i, j in grants if c == boundary(start) + 2] == [(1, 1), (2, 2)]
    commands = predicted(model, "CMD")
    assert commands[2:] == [(boundary(start + 2), "CMD", 2, 0x1, 0x8, {0: 3, 1: 1, 2: 2})]
    assert model.read_values(boundary(start) - 1, rm.REG_COUNTERS + 4 * rm.CNT_RELEASES) == {0}


def test_enable_kept_runs_round_in_slot_12():
    # Without the disable the round of slot 12 sees the cell of its serve
    # cycle and input 0 goes out one slot earlier than in the cases above
    lines = [line for line in reenable_lines(3) if not line.startswith("W 100 ")
             and not line.startswith(f"W {boundary(12) + 3} ")]
    commands = predicted(run_free(lines), "CMD")
    assert commands[2:] == [(boundary(14), "CMD", 2, 0x1, 0x8, {0: 3, 1: 1, 2: 2})]
