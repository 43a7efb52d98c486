# =============================================================================
# rz_model.py : slot-level reference model of Ritzville-OCS
# =============================================================================
"""Reference model built from the interface specification only.

The model replays the stimulus of a trace (resets, register writes, accepted
reports, fabric ready and acknowledgments) and predicts every slot boundary,
grant, fabric command, resynchronization change, register read and interrupt
change. A VOQ flag whose condition began less than D_FLAG cycles before a
decision samples it may or may not be set, so a decision can have several
outcomes. Each greedy snapshot after the first that falls in a flag's window
lengthens it by D_SNAP. The model then carries one candidate state per outcome and drops a
candidate as soon as an observed output contradicts it. A mismatch is an
output that no candidate explains.

Every candidate is one legal path through the flag windows. A candidate
records the flags it has seen set, and two candidates of equal state merge
only when one records a subset of the other's flags. In asynchronous mode an
URGENT flag of row i steers only the request of input i, so the inputs are
searched one by one, combined only where they can meet at a free output, and
a refused input keeps its possible pointers as alternatives inside one
candidate. A frame snapshot samples every flag, so it first splits such a
candidate by the flags that its alternatives assumed set. An asynchronous
round is also held against the map of the command presented two boundaries
later, which carries its connection requests.

The number of candidates and of outcomes per decision is limited, and past
the limit the first ones are kept. A candidate that survives to the end of
the trace is still a complete explanation of every output, so a pass holds
exactly. A mismatch after the limit was reached may come from a dropped
candidate, so such a run fails as undecided.

Where the specification leaves a point open, the model reads it as follows.

* The boundary of slot 0 is the second cycle with rst_ni high.
* A slot's length is fixed at its boundary: the active SLOT_LEN, or at a
  frame boundary the set applied there. Every rule evaluated at a frame
  boundary uses the set applied there.
* A serve needs both the input and its connected output out of the busy state.
* An ENABLE that becomes active in a slot boundary cycle makes that boundary
  a frame boundary. One written in the last cycle of a slot is active only
  after the next boundary, which stays disabled.
* A frame boundary that clears ENABLE raises frame_start_o, counts as a frame,
  applies the matching of the frame it ends and drops asynchronous locks.
  Enabling with MODE = 2 enters asynchronous mode.
* Connections requested by the last asynchronous round before a mode change
  are still applied at the next boundary.
* A refused urgent request leaves the input pointer at the requested output.
* The stale-grant margin counts grants whose grant_valid_o cycle lies from
  the report's first tvalid cycle to the cycle before its acceptance.
* A snapshot hold follows a greedy snapshot that is taken, not one that is
  skipped, and always covers cycle S + 1. It blocks every input, ends once
  the sorter has drained, and leaves no backlog behind, so once a report is
  accepted after S + 1, or from S + 9, an input is refused only where enough
  of its keys may have changed since S to fill its backlog. An input refused
  in cycle S has a full backlog, which drains at one entry per cycle, so the
  hold then covers S + 1 to S + 3. Only reports that wait show tready low in
  the trace, so the end of a hold is bounded, not found.
* An error or counter event reaches its register within READ_LATENCY cycles;
  a read or an irq_o change is accepted against any value in that window.
* Every event counts once: two inputs in error in one cycle count twice, and
  SKIPPED_ACKS counts skipped commands. RELEASES counts a release that turns
  into a switch; MATCHINGS counts empty matchings and MATCHED_PAIRS every pair
  of an applied matching.
* The start marking happens at the first boundary whose slot number reaches
  ACK_TIMEOUT. Acknowledgments are ignored up to and including the cycle in
  which the start command is accepted.
* An acknowledgment in the boundary cycle that marks a RESEND is handled
  against the commands outstanding before that boundary, and the commands
  left outstanding after it are retired.
* A port records the tag of its command from the boundary that presents it.
* While rep_resync_o is high a resync report is applied whatever its PORT.
* Every completed write to a shadow register counts as a shadow write for
  the configuration error, whatever its data and strobes.
* Shadow registers keep their defined bits only; any other address,
  unaligned ones included, is unmapped. Only writes to shadow registers are
  checked at once.
* rep_resync_o may rise anywhere from the first reset cycle to the first
  cycle after reset.
* A greedy snapshot that is taken sees fully sorted keys.
* A flag is set in cycle B + D_FLAG at the latest, B being the boundary of
  the first slot in which its condition holds, and takes effect at the end
  of that cycle like a report. A decision that samples the state at the end
  of cycle c therefore sees the flag set when c - B >= D_FLAG.
* A greedy snapshot counts for a flag window when its serve cycle lies from
  G_BOUND + 8 cycles before the boundary that began the condition to the
  cycle before the one in which the flag is set, so a snapshot that samples
  the flag does not lengthen its own window. A flag still clear when its
  window, as lengthened so far, has run out is late, even if a later
  snapshot would lengthen the window again."""

import heapq
from bisect import bisect_right
from collections import deque
from itertools import product

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

STAMP_MOD = 1 << 17
STAMP_MASK = STAMP_MOD - 1
OCC_MAX = 65535
SAT_AGE = 61440
MIN_SLOT_LEN = 16
TAG_MOD = 64
OUTSTANDING_MAX = 64
ID_VALUE = 0x525A0100
TAG_W = 6
LFSR_TAPS = 0x80200003
COUNTER_MOD = 1 << 32
INF = float("inf")
STIMULUS_KINDS = frozenset(("W", "REP", "READY", "ACK", "RESET", "RUN"))

# Search steps allowed per kept outcome
GUIDED_SEARCH = 16

# Cycles an error or counter event may take to reach its register.
READ_LATENCY = 8

# Snapshot hold (sections 4.2, 7.1 and 7.2)
HOLD_LIMIT = 8
BACKLOG_LIMIT = 4

MODE_GREEDY = 0
MODE_ITER = 1
MODE_ASYNC = 2

KIND_ARRIVAL = 0
KIND_DISCARD = 1
KIND_HEAD = 2
KIND_RESYNC = 3

# flag knowledge
F_CLEAR = 0
F_UNDECIDED = 1
F_SET = 2

FLAG_URGENT = 0
FLAG_SS_SAT = 1
FLAG_HS_SAT = 2

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

REG_ID = 0x000
REG_PARAM = 0x004
REG_CTRL = 0x008
REG_COMMAND = 0x00C
REG_SLOT_LEN = 0x010
REG_FRAME_LEN = 0x014
REG_GUARD_LEN = 0x018
REG_LOOKAHEAD = 0x01C
REG_THRESHOLD = 0x020
REG_SERVICE_CAP = 0x024
REG_AGE_LIMIT = 0x028
REG_ACK_TIMEOUT = 0x02C
REG_LFSR_SEED = 0x030
ACTIVE_OFFSET = 0x040
REG_ERR_STATUS = 0x080
REG_ERR_IRQ_EN = 0x084
REG_UNDERFLOW_CAPTURE = 0x088
REG_STATUS = 0x08C
REG_COUNTERS = 0x100

# shadow registers: offset, reset value, stored bits
SHADOWS = (
    (REG_CTRL, 0x0, 0xF),
    (REG_SLOT_LEN, 16, 0xFFFF),
    (REG_FRAME_LEN, 200, 0xFFFF),
    (REG_GUARD_LEN, 10, 0xFFFF),
    (REG_LOOKAHEAD, 17, 0xFFFF),
    (REG_THRESHOLD, 0, 0xFFFF),
    (REG_SERVICE_CAP, 64, 0xFFFF),
    (REG_AGE_LIMIT, 4096, 0xFFFF),
    (REG_ACK_TIMEOUT, 32, 0xFFFF),
    (REG_LFSR_SEED, 0x1, 0xFFFFFFFF),
)
SHADOW_INDEX = {offset: index for index, (offset, _, _) in enumerate(SHADOWS)}
SHADOW_MASK = {offset: mask for offset, _, mask in SHADOWS}

ERR_UNDERFLOW = 0
ERR_OVERFLOW = 1
ERR_BAD_REPORT = 2
ERR_STALE_GRANT = 3
ERR_LATE_MATCHING = 4
ERR_LATE_ACK = 5
ERR_ACK_TIMEOUT = 6
ERR_BAD_ACK = 7
ERR_SKIPPED_ACK = 8
ERR_CFG = 9
ERR_COUNT = 10
ERR_NAMES = ("UNDERFLOW", "OVERFLOW", "BAD_REPORT", "STALE_GRANT", "LATE_MATCHING",
             "LATE_ACK", "ACK_TIMEOUT", "BAD_ACK", "SKIPPED_ACK", "CFG")

CNT_FRAMES = 0
CNT_MATCHINGS = 1
CNT_MATCHED_PAIRS = 2
CNT_GRANTS = 3
CNT_COMMANDS = 4
CNT_ACKS = 5
CNT_RELEASES = 6
CNT_CAP_EXPIRIES = 7
CNT_LATE_MATCHINGS = 8
CNT_STALE_GRANTS = 9
CNT_UNDERFLOWS = 10
CNT_OVERFLOWS = 11
CNT_BAD_REPORTS = 12
CNT_LATE_ACKS = 13
CNT_ACK_TIMEOUTS = 14
CNT_BAD_ACKS = 15
CNT_SKIPPED_ACKS = 16
CNT_CFG_ERRORS = 17
CNT_COUNT = 18
CNT_NAMES = ("FRAMES", "MATCHINGS", "MATCHED_PAIRS", "GRANTS", "COMMANDS", "ACKS",
             "RELEASES", "CAP_EXPIRIES", "LATE_MATCHINGS", "STALE_GRANTS", "UNDERFLOWS",
             "OVERFLOWS", "BAD_REPORTS", "LATE_ACKS", "ACK_TIMEOUTS", "BAD_ACKS",
             "SKIPPED_ACKS", "CFG_ERRORS")

ERR_COUNTER = {
    ERR_UNDERFLOW: CNT_UNDERFLOWS,
    ERR_OVERFLOW: CNT_OVERFLOWS,
    ERR_BAD_REPORT: CNT_BAD_REPORTS,
    ERR_STALE_GRANT: CNT_STALE_GRANTS,
    ERR_LATE_MATCHING: CNT_LATE_MATCHINGS,
    ERR_LATE_ACK: CNT_LATE_ACKS,
    ERR_ACK_TIMEOUT: CNT_ACK_TIMEOUTS,
    ERR_BAD_ACK: CNT_BAD_ACKS,
    ERR_SKIPPED_ACK: CNT_SKIPPED_ACKS,
    ERR_CFG: CNT_CFG_ERRORS,
}

# Counters of events seen at the ports, errors included, whose clear boundary
# is exact (11.5). Errors are logged in their cycle C of section 11.4.
PORT_COUNTERS = (CNT_FRAMES, CNT_GRANTS, CNT_COMMANDS, CNT_ACKS) + tuple(ERR_COUNTER.values())

# fabric-side events depend on the candidate state
BRANCH_ERRORS = (ERR_LATE_ACK, ERR_ACK_TIMEOUT, ERR_BAD_ACK, ERR_SKIPPED_ACK)
BRANCH_COUNTERS = (CNT_MATCHINGS, CNT_MATCHED_PAIRS, CNT_COMMANDS, CNT_ACKS, CNT_RELEASES,
                   CNT_CAP_EXPIRIES, CNT_LATE_ACKS, CNT_ACK_TIMEOUTS, CNT_BAD_ACKS,
                   CNT_SKIPPED_ACKS)


def iterations_for(n_ports):
    return max(1, (n_ports - 1).bit_length())


def d_flag(n_ports):
    return 6 * n_ports + 80


def g_bound(n_ports):
    return 3 * n_ports + 64


def d_snap(n_ports):
    return g_bound(n_ports) + 16


def i_bound(iterations):
    return 7 * iterations + 6


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------


class Config:
    """One value per shadow register, in address order."""

    __slots__ = ("values",)

    def __init__(self, values=None):
        self.values = list(values) if values is not None else [reset for _, reset, _ in SHADOWS]

    def copy(self):
        return Config(self.values)

    def get(self, offset):
        return self.values[SHADOW_INDEX[offset]]

    def set(self, offset, value):
        self.values[SHADOW_INDEX[offset]] = value & SHADOW_MASK[offset]

    def __eq__(self, other):
        return self.values == other.values

    enable = property(lambda self: self.values[0] & 1)
    mode = property(lambda self: (self.values[0] >> 1) & 3)
    weight = property(lambda self: (self.values[0] >> 3) & 1)
    slot_len = property(lambda self: self.values[1])
    frame_len = property(lambda self: self.values[2])
    guard_len = property(lambda self: self.values[3])
    lookahead = property(lambda self: self.values[4])
    threshold = property(lambda self: self.values[5])
    service_cap = property(lambda self: self.values[6])
    age_limit = property(lambda self: self.values[7])
    ack_timeout = property(lambda self: self.values[8])
    lfsr_seed = property(lambda self: self.values[9])


def config_legal(cfg, n_ports):
    slot, frame, guard, look = cfg.slot_len, cfg.frame_len, cfg.guard_len, cfg.lookahead
    if slot < MIN_SLOT_LEN:
        return False
    if frame < 2 or not 1 <= guard < frame or not 1 <= look < frame:
        return False
    if cfg.mode == MODE_GREEDY and look * slot < g_bound(n_ports) + 2:
        return False
    if cfg.mode == MODE_ITER and look * slot < i_bound(iterations_for(n_ports)) + 2:
        return False
    if cfg.mode > MODE_ASYNC:
        return False
    if cfg.service_cap < 1 or not 1 <= cfg.age_limit < SAT_AGE:
        return False
    return cfg.ack_timeout >= 1 and cfg.lfsr_seed != 0


# -----------------------------------------------------------------------------
# Algorithm kernels
# -----------------------------------------------------------------------------


def lfsr_next(state):
    return (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)


def first_rr(mask, start, n):
    """First set bit of mask at or after start in round-robin order."""
    rotated = ((mask >> start) | (mask << (n - start))) & ((1 << n) - 1)
    return (start + (rotated & -rotated).bit_length() - 1) % n


def key_value(occ, urgent, ss_sat, hs_sat, age_ss, age_hs, weight):
    """Integer whose order is the key order of section 5.2."""
    if occ == 0:
        return 0
    by_stamp = urgent or weight
    if urgent:
        saturated, value = ss_sat, age_ss
    elif weight:
        saturated, value = hs_sat, age_hs
    else:
        saturated, value = 0, occ
    if saturated:
        value = 0
    return (1 << 21) | (urgent << 20) | (by_stamp << 19) | (saturated << 18) | value


def stamp_older(a, b):
    """True when stamp a is older than stamp b."""
    return 1 <= (b - a) % STAMP_MOD <= (1 << 16) - 1


def keep_minimal(store, key, ones):
    """Adds assumption set ones under key unless a subset is there already.

    An outcome that assumes fewer set flags allows every future of one that
    assumes more, so only the minimal sets are kept. Returns True if added."""
    sets = store.setdefault(key, [])
    if any(other <= ones for other in sets):
        return False
    sets[:] = [other for other in sets if not ones <= other] + [ones]
    return True


def minimal_outcomes(store):
    return [(key, ones) for key, sets in store.items() for ones in sets]


class Option:
    __slots__ = ("key", "ones")

    def __init__(self, key, ones):
        self.key = key
        self.ones = ones


def applied_map(conn, pairs):
    """Input map after a matching is applied as in section 7.4."""
    result = list(conn)
    for i, j in pairs:
        if result[i] != j:
            for k, old in enumerate(result):
                if old == j:
                    result[k] = -1
            result[i] = j
    return result


def greedy_solve(n, keys, options, busy_in, busy_out, rotation, limit=64):
    """Greedy matchings for every resolution of the undecided keys.

    keys holds the key of every VOQ (flat, input major); options maps a VOQ
    whose key is undecided to its possible Options. Returns a list of
    (pairs, assumed set flags) and an overflow flag."""
    nn = n * n
    tie = [0] * nn
    for i in range(n):
        rank = (n - 1 - ((i - rotation) % n)) * n
        for j in range(n):
            tie[i * n + j] = rank + n - 1 - j
    base = []
    for v in range(nn):
        if v in options:
            continue
        key = keys[v]
        if key and not busy_in[v // n] and not busy_out[v % n]:
            full = key * nn + tie[v]
            base.append((full, full, v))
    loose = [v for v in options if not busy_in[v // n] and not busy_out[v % n]]

    results = {}
    stack = [{}]
    runs = 0
    overflow = False
    while stack:
        choice = stack.pop()
        runs += 1
        if runs > limit:
            overflow = True
            break
        entries = list(base)
        for v in loose:
            if v in choice:
                full = options[v][choice[v]].key * nn + tie[v]
                if options[v][choice[v]].key:
                    entries.append((full, full, v))
            else:
                keys_v = [option.key for option in options[v]]
                high, low = max(keys_v), min(keys_v)
                if high:
                    low_full = low * nn + tie[v] if low else -1
                    entries.append((high * nn + tie[v], low_full, v))
        entries.sort(reverse=True)
        used_in = list(busy_in)
        used_out = list(busy_out)
        pairs = []
        need = None
        top = 0
        count = len(entries)
        while True:
            while top < count and (used_in[entries[top][2] // n] or used_out[entries[top][2] % n]):
                top += 1
            if top >= count:
                break
            best = None
            best_low = -2
            k = top
            while k < count:
                high, low, v = entries[k]
                if high < best_low:
                    break
                if not used_in[v // n] and not used_out[v % n] and low > best_low:
                    best_low, best = low, entries[k]
                k += 1
            for entry in entries[top:k]:
                v = entry[2]
                if entry is best or used_in[v // n] or used_out[v % n]:
                    continue
                if entry[0] > best_low:
                    need = best[2] if best[0] != best[1] else v
                    break
            if need is None and best[1] < 0:
                need = best[2]
            if need is not None:
                break
            v = best[2]
            pairs.append((v // n, v % n))
            used_in[v // n] = True
            used_out[v % n] = True
        if need is not None:
            for index in range(len(options[need])):
                stack.append({**choice, need: index})
            continue
        ones = frozenset().union(*[options[v][index].ones for v, index in choice.items()])
        pairs = tuple(sorted(pairs))
        keep_minimal(results, pairs, ones)
    return minimal_outcomes(results), overflow


def greedy_guided(n, keys, options, busy_in, busy_out, rotation, guide):
    """The greedy matching that turns map guide[0] into the observed map guide[1].

    A maximal matching holds every nonempty, unbusy pair that the observed map
    keeps connected, because neither of its ports can be matched elsewhere,
    so the observed map fixes the only candidate. A matching is the greedy one
    exactly when every other live pair loses to an adjacent pair of the
    matching, and each VOQ sits on one side of those comparisons only: the
    candidate is reachable when the greedy pass with its own VOQs at their
    greatest possible key and every other VOQ at its least returns it.
    Returns [(pairs, flags assumed by that pass)] or an empty list. The least
    key of a VOQ is the one with all its undecided flags clear."""
    conn, target = guide
    nn = n * n

    def live(i, j):
        v = i * n + j
        return not busy_in[i] and not busy_out[j] and (v in options or keys[v] > 0)

    moved = [(i, j) for i, j in enumerate(target) if j >= 0 and j != conn[i]]
    if applied_map(conn, moved) != list(target) or not all(live(i, j) for i, j in moved):
        return []
    kept = [(i, j) for i, j in enumerate(target) if j >= 0 and j == conn[i] and live(i, j)]
    pairs = tuple(sorted(moved + kept))
    chosen = {i * n + j for i, j in pairs}
    trial = list(keys)
    for v in range(nn):
        if v in options:
            values = [option.key for option in options[v]]
            trial[v] = max(values) if v in chosen else min(values)
    if greedy_matching(n, trial, busy_in, busy_out, rotation) != pairs:
        return []
    ones = frozenset().union(*[max(options[v], key=lambda option: option.key).ones
                               for v in chosen if v in options])
    return [(pairs, ones)]


def greedy_matching(n, keys, busy_in, busy_out, rotation):
    """Greedy matching of fully decided keys, as a sorted tuple of pairs."""
    outcomes, _ = greedy_solve(n, keys, {}, busy_in, busy_out, rotation)
    return outcomes[0][0]


def iterative_matching(n, iterations, keys, busy_in, busy_out, state):
    """Request-grant-accept matching; returns (pairs, LFSR state after)."""
    key = np.asarray(keys, dtype=np.int64).reshape(n, n)
    rows = np.arange(n)[:, None]
    cols = np.arange(n)[None, :]
    slice_shift = 4 * ((rows + cols) % 8)
    free_in = ~np.asarray(busy_in, dtype=bool)
    free_out = ~np.asarray(busy_out, dtype=bool)
    pairs = []
    for _ in range(iterations):
        grant_state = state
        accept_state = lfsr_next(grant_state)
        grant_random = (np.int64(grant_state) >> slice_shift) & 15
        accept_random = (np.int64(accept_state) >> slice_shift) & 15
        request = (key > 0) & free_in[:, None] & free_out[None, :]
        score = np.where(request, (key * 16 + grant_random) * n + (n - 1 - rows), -1)
        winner = score.argmax(axis=0)
        granted = np.zeros((n, n), dtype=bool)
        has = score.max(axis=0) >= 0
        granted[winner[has], np.nonzero(has)[0]] = True
        score = np.where(granted, (key * 16 + accept_random) * n + (n - 1 - cols), -1)
        choice = score.argmax(axis=1)
        for i in np.nonzero(score.max(axis=1) >= 0)[0]:
            j = int(choice[i])
            pairs.append((int(i), j))
            free_in[i] = False
            free_out[j] = False
        state = lfsr_next(accept_state)
    return tuple(sorted(pairs)), state


def _iterative_run(n, iterations, keys, options, choice, busy_in, busy_out, state, guide):
    """One pass of the iterative matcher that resolves undecided keys lazily.

    Raises NeedFlag for an undecided VOQ whose key decides a grant or an
    accept; returns None when a matched pair contradicts the guide."""

    def bounds(v, random, order):
        if v in options and v not in choice:
            keys_v = [option.key for option in options[v]]
            return (min(keys_v) * 16 + random) * n + order, (max(keys_v) * 16 + random) * n + order
        key = options[v][choice[v]].key if v in options else keys[v]
        score = (key * 16 + random) * n + order
        return score, score

    def pick(candidates):
        best = max(candidates, key=lambda c: c[0])
        for entry in candidates:
            if entry is not best and entry[1] > best[0]:
                v = best[2] if best[0] != best[1] else entry[2]
                raise NeedFlag(v, frozenset(pairs), (tuple(free_in), tuple(free_out)))
        return best

    def key_of(v):
        if v in options:
            if v not in choice:
                return max(option.key for option in options[v])
            return options[v][choice[v]].key
        return keys[v]

    free_in = [not b for b in busy_in]
    free_out = [not b for b in busy_out]
    pairs = []
    for _ in range(iterations):
        grant_state = state
        accept_state = lfsr_next(grant_state)
        grants = {}
        for j in range(n):
            if not free_out[j]:
                continue
            candidates = []
            for i in range(n):
                v = i * n + j
                if free_in[i] and key_of(v):
                    random = (grant_state >> (4 * ((i + j) % 8))) & 15
                    low, high = bounds(v, random, n - 1 - i)
                    candidates.append((low, high, v))
            if candidates:
                winner = pick(candidates)[2]
                grants.setdefault(winner // n, []).append(winner)
        for i, granted in grants.items():
            candidates = []
            for v in granted:
                j = v % n
                random = (accept_state >> (4 * ((i + j) % 8))) & 15
                low, high = bounds(v, random, n - 1 - j)
                candidates.append((low, high, v))
            j = pick(candidates)[2] % n
            if guide is not None and guide[1][i] != j:
                return None, None
            pairs.append((i, j))
            free_in[i] = False
            free_out[j] = False
        state = lfsr_next(accept_state)
    return tuple(sorted(pairs)), state


def iterative_solve(n, iterations, keys, options, busy_in, busy_out, state, limit=64,
                    guide=None):
    """Iterative matchings for every resolution of the undecided keys."""
    loose = {v: options[v] for v in options if not busy_in[v // n] and not busy_out[v % n]}
    if not loose and guide is None:
        pairs, after = iterative_matching(n, iterations, keys, busy_in, busy_out, state)
        return [(pairs, frozenset())], after, False
    results = {}
    after = state
    for _ in range(iterations):
        after = lfsr_next(lfsr_next(after))
    stack = [{}]
    runs = 0
    seen = set()
    while stack:
        choice = stack.pop()
        runs += 1
        if runs > limit:
            return minimal_outcomes(results), after, True
        try:
            pairs, _ = _iterative_run(n, iterations, keys, loose, choice, busy_in, busy_out,
                                      state, guide)
        except NeedFlag as need:
            if guide is not None:
                free_in, free_out = need.free
                key = (need.pairs, tuple(sorted(
                    (v, index) for v, index in choice.items()
                    if free_in[v // n] and free_out[v % n])))
                if key in seen:
                    continue
                seen.add(key)
            for index in range(len(loose[need.voq])):
                stack.append({**choice, need.voq: index})
            continue
        if pairs is None:
            continue
        if guide is not None and applied_map(guide[0], pairs) != list(guide[1]):
            continue
        ones = frozenset().union(*[loose[v][index].ones for v, index in choice.items()])
        keep_minimal(results, pairs, ones)
    return minimal_outcomes(results), after, False


# -----------------------------------------------------------------------------
# Asynchronous engine
# -----------------------------------------------------------------------------

IDLE = 0
LOCKED = 1
FREE = 0
HELD = 1
RESERVED = 2


class NeedFlag(Exception):
    def __init__(self, voq, pairs=None, free=None):
        super().__init__(voq)
        self.voq = voq
        self.pairs = pairs
        self.free = free


class AsyncState:
    """Arbitration state. An input whose pointer depends on undecided flags
    holds its possible pointers in alts, each with the URGENT flags that its
    path assumed set, and its in_ptr entry is then unused."""

    __slots__ = ("in_state", "lock", "count", "reserve", "countdown", "in_ptr", "out_state",
                 "out_ptr", "alts")

    def __init__(self, n):
        self.in_state = [IDLE] * n
        self.lock = [-1] * n
        self.count = [0] * n
        self.reserve = [-1] * n
        self.countdown = [0] * n
        self.in_ptr = [0] * n
        self.out_state = [FREE] * n
        self.out_ptr = [0] * n
        self.alts = {}

    def copy(self):
        other = AsyncState.__new__(AsyncState)
        for name in AsyncState.__slots__[:-1]:
            setattr(other, name, list(getattr(self, name)))
        other.alts = dict(self.alts)
        return other

    def key(self):
        lists = tuple(tuple(getattr(self, name)) for name in AsyncState.__slots__[:-1])
        return lists + (tuple(sorted(self.alts.items())),)

    def drop_locks(self):
        n = len(self.in_state)
        self.in_state = [IDLE] * n
        self.lock = [-1] * n
        self.count = [0] * n
        self.reserve = [-1] * n
        self.countdown = [0] * n
        self.out_state = [FREE] * n


def _lock_checks(n, state, busy, occ, served, cap, requests):
    """Checks of the locked inputs. Returns the release and cap-expiry counts,
    the inputs that switched and the inputs whose pointer was set."""
    releases = 0
    expiries = 0
    switched = set()
    pointed = set()

    def switch(i):
        switched.add(i)
        pointed.add(i)
        target, old = state.reserve[i], state.lock[i]
        state.lock[i] = target
        state.count[i] = 0
        state.reserve[i] = -1
        state.in_ptr[i] = target
        state.out_ptr[target] = i
        state.out_ptr[old] = (i + 1) % n
        state.out_state[old] = FREE
        state.out_state[target] = HELD
        requests.append((i, target))

    for i in range(n):
        if state.in_state[i] != LOCKED or busy[i]:
            continue
        j = state.lock[i]
        if busy[n + j]:
            continue
        granted = served.get(i) == j
        if granted:
            state.count[i] += 1
        released = occ[i * n + j] == 0
        expired = not released and state.count[i] >= cap
        if released or expired:
            releases += 1
            expiries += expired
            if state.reserve[i] >= 0:
                switch(i)
            else:
                pointed.add(i)
                state.in_ptr[i] = (j + 1) % n
                state.out_ptr[j] = (i + 1) % n
                state.in_state[i] = IDLE
                state.out_state[j] = FREE
        elif state.reserve[i] >= 0 and granted:
            state.countdown[i] -= 1
            if state.countdown[i] == 0:
                switch(i)
    return releases, expiries, switched, pointed


def _request(n, state, i, pointer, busy_out, rows, occ, threshold, switched, urgent_set,
             urgent_open, assign):
    """Request of input i as (output, urgent), or None.

    urgent_set and urgent_open are the masks of row i; assign resolves
    undecided flags, and NeedFlag is raised for one that the request needs."""
    if state.in_state[i] == IDLE:
        start, exclude = pointer, busy_out
    elif (state.reserve[i] < 0 and i not in switched
          and occ[i * n + state.lock[i]] < threshold):
        start = (state.lock[i] + 1) % n
        exclude = busy_out | (1 << state.lock[i])
    else:
        return None
    candidates = rows[i] & ~exclude
    if not candidates:
        return None
    for v, value in assign.items():
        bit = 1 << (v % n)
        urgent_open &= ~bit
        if value:
            urgent_set |= bit
    urgent = (urgent_set | urgent_open) & candidates
    if urgent:
        j = first_rr(urgent, start, n)
        if urgent_open >> j & 1:
            raise NeedFlag(i * n + j)
        return j, True
    return first_rr(candidates, start, n), False


def _grants(n, state, busy, asked):
    askers = {}
    for i, (j, urgent) in asked.items():
        entry = askers.setdefault(j, [0, 0])
        entry[0] |= 1 << i
        if urgent:
            entry[1] |= 1 << i
    winner = {}
    for j, (all_mask, urgent_mask) in askers.items():
        if state.out_state[j] != FREE or busy[n + j]:
            continue
        winner[first_rr(urgent_mask or all_mask, state.out_ptr[j], n)] = j
    return winner


def _apply_round(n, state, conn, occ, asked, winner, requests):
    for i, (j, urgent) in asked.items():
        won = winner.get(i) == j
        if state.in_state[i] == IDLE:
            if won:
                state.in_state[i] = LOCKED
                state.lock[i] = j
                state.count[i] = 0
                state.reserve[i] = -1
                state.in_ptr[i] = j
                state.out_ptr[j] = i
                state.out_state[j] = HELD
                if conn[i] != j:
                    requests.append((i, j))
            else:
                state.in_ptr[i] = j if urgent else (j + 1) % n
        elif won:
            state.reserve[i] = j
            state.out_state[j] = RESERVED
            state.countdown[i] = occ[i * n + state.lock[i]]


def _busy_outputs(n, busy):
    return sum(1 << j for j in range(n) if busy[n + j])


def async_slot(n, state, conn, busy, occ, rows, served, urgent_set, urgent_open, assign, cap,
               threshold):
    """One slot of EDRRM with every flag given: lock checks, then one
    request-grant round.

    state is changed in place. urgent_set and urgent_open are per-input masks
    of VOQs whose URGENT flag is set or undecided; assign resolves undecided
    flags, and NeedFlag is raised for one that the round needs. Returns the
    connection requests and the release and cap-expiry counts."""
    requests = []
    releases, expiries, switched, _ = _lock_checks(n, state, busy, occ, served, cap, requests)
    busy_out = _busy_outputs(n, busy)
    asked = {}
    for i in range(n):
        if busy[i]:
            continue
        row = {v: value for v, value in assign.items() if v // n == i}
        request = _request(n, state, i, state.in_ptr[i], busy_out, rows, occ, threshold,
                           switched, urgent_set[i], urgent_open[i], row)
        if request is not None:
            asked[i] = request
    winner = _grants(n, state, busy, asked)
    _apply_round(n, state, conn, occ, asked, winner, requests)
    return requests, releases, expiries


def _canonical(alternatives):
    return tuple(sorted(alternatives, key=lambda item: (item[0], sorted(item[1]))))


def async_round(n, state, conn, busy, occ, rows, served, urgent_set, urgent_open, epochs, cap,
                threshold, limit, guide=None):
    """One slot of EDRRM over every pointer alternative and undecided flag.

    A URGENT flag of row i only steers the request of input i, so each input
    is searched on its own. Only inputs whose possible requests reach a free
    output are combined, because a request to an output that is not free is
    refused whatever the others do. A refused input keeps its possible
    pointers as alternatives. guide, when given, is the map that the trace
    shows after the next boundary, and only outcomes leading to it are kept.
    Returns a list of ((state, requests, releases, expiries), assumed flags)
    and whether the search was cut off by limit."""
    base = state.copy()
    requests = []
    releases, expiries, switched, pointed = _lock_checks(n, base, busy, occ, served, cap,
                                                        requests)

    # A pointer set by the checks ends the alternatives, whose flags then
    # split the outcome
    starts = [frozenset()]
    for i in sorted(pointed & base.alts.keys()):
        choices = {}
        for _, ones in base.alts.pop(i):
            keep_minimal(choices, None, ones)
        starts = [start | ones for start in starts for ones in choices[None]]

    # possible requests of each input
    busy_out = _busy_outputs(n, busy)
    possible = {}
    for i in range(n):
        if busy[i]:
            continue
        alternatives = base.alts.get(i, ((base.in_ptr[i], frozenset()),))
        entries = []
        for pointer, ones in alternatives:
            row_set, row_open = urgent_set[i], urgent_open[i]
            ones = frozenset(item for item in ones if epochs[item[0]] == item[2]
                             and not row_set >> (item[0] % n) & 1)
            for v, _, _ in ones:
                row_set |= 1 << (v % n)
                row_open &= ~(1 << (v % n))
            stack = [{}]
            while stack:
                assign = stack.pop()
                try:
                    request = _request(n, base, i, pointer, busy_out, rows, occ, threshold,
                                       switched, row_set, row_open, assign)
                except NeedFlag as need:
                    stack.append({**assign, need.voq: 0})
                    stack.append({**assign, need.voq: 1})
                    continue
                assumed = frozenset((v, FLAG_URGENT, epochs[v])
                                    for v, value in assign.items() if value)
                entries.append((request, pointer, ones | assumed))
        groups = {}
        for entry in entries:
            request = entry[0]
            asks = request is not None and base.out_state[request[0]] == FREE
            groups.setdefault(request if asks else None, []).append(entry)
        possible[i] = list(groups.items())

    # Inputs that can ask one free output compete; groups of inputs that
    # share no free output are searched apart
    before = applied_map(conn, requests)
    wanted = None
    if guide is not None:
        wanted = {(i, j) for i, j in enumerate(guide) if j >= 0 and j != before[i]}
        # an input that the guide shows newly connected must win that output
        for i, j in wanted:
            groups = [group for group in possible.get(i, ())
                      if group[0] is not None and group[0][0] == j]
            if groups and base.in_state[i] == IDLE:
                possible[i] = groups
    owner = list(range(2 * n))

    def root(k):
        while owner[k] != k:
            owner[k] = owner[owner[k]]
            k = owner[k]
        return k

    asks = {i: {key[0] for key, _ in groups if key is not None} for i, groups in possible.items()}
    for i, outputs in asks.items():
        for j in outputs:
            owner[root(n + j)] = root(i)
    parts = {}
    for i in possible:
        parts.setdefault(root(i) if asks[i] else ("alone", i), []).append(i)

    budget = limit * GUIDED_SEARCH
    overflow = False
    results = []
    for inputs in parts.values():
        found, cut = _search_part(n, base, conn, busy, occ, possible, inputs, wanted, budget)
        overflow |= cut
        if not found:
            return [], overflow
        results.append(found)

    outcomes = []
    for combo in product(*results):
        if len(outcomes) >= limit:
            overflow = True
            break
        result = base.copy()
        changes = list(requests)
        assumed = set()
        for inputs_state, outputs_state, part_changes, pointers in combo:
            for i, values in inputs_state:
                (result.in_state[i], result.lock[i], result.count[i], result.reserve[i],
                 result.countdown[i]) = values
            for j, values in outputs_state:
                result.out_state[j], result.out_ptr[j] = values
            changes += part_changes
            for i, alternatives in pointers.items():
                result.alts.pop(i, None)
                if len(alternatives) == 1:
                    result.in_ptr[i], ones = alternatives[0]
                    assumed |= ones
                else:
                    result.alts[i] = _canonical(alternatives)
        changes[len(requests):] = sorted(changes[len(requests):])
        if guide is not None and applied_map(conn, changes) != list(guide):
            continue
        for start in starts:
            outcomes.append(((result.copy() if len(starts) > 1 else result, changes, releases,
                              expiries), frozenset(assumed | start)))
    return outcomes, overflow


def _search_part(n, base, conn, busy, occ, possible, inputs, wanted, budget):
    """Every outcome of a set of inputs that compete for the same free
    outputs. Outcomes equal but for the pointers of one input are merged into
    one with the union of those pointers, as pointers of different inputs are
    independent. Returns the outcomes and whether the search was cut off."""
    inputs = sorted(inputs)
    outputs = sorted({key[0] for i in inputs for key, _ in possible[i] if key is not None})

    # An output is settled once the last input that can ask it has chosen,
    # and a guide then prunes every choice that gives it another owner.
    last = {}
    for depth, i in enumerate(inputs):
        for key, _ in possible[i]:
            if key is not None:
                last[key[0]] = depth
    settles = {}
    for j, depth in last.items():
        settles.setdefault(depth, []).append(j)

    def harmless(i, j):
        return base.in_state[i] != IDLE or conn[i] == j or (i, j) in wanted

    def rank(i, key):
        # order of section 9.2: urgent requests first, then round robin
        return key[1], -((i - base.out_ptr[key[0]]) % n)

    rescuers = {}
    for depth, i in enumerate(inputs if wanted is not None else ()):
        for key, _ in possible[i]:
            if key is not None and harmless(i, key[0]):
                rescuers.setdefault(key[0], []).append((depth, rank(i, key)))

    def consistent(picked, depth):
        # the best asker so far must be harmless or lose to a harmless one
        best = {}
        for i, (key, _) in zip(inputs, picked):
            if key is not None and (key[0] not in best or rank(i, key) > best[key[0]][0]):
                best[key[0]] = (rank(i, key), i)
        for j, (top, i) in best.items():
            if last[j] > depth and not harmless(i, j):
                if not any(later > depth and better > top
                           for later, better in rescuers.get(j, ())):
                    return False
        for j in settles.get(depth, ()):
            askers = {i: key for i, (key, _) in zip(inputs, picked)
                      if key is not None and key[0] == j}
            owner = next(iter(_grants(n, base, busy, askers)), None)
            change = (owner is not None and base.in_state[owner] == IDLE
                      and conn[owner] != j)
            need = [i for i, k in wanted if k == j]
            if (need or change) and need != ([owner] if change else []):
                return False
        return True

    combos = []
    overflow = False
    if wanted is not None and any(i in inputs and (base.in_state[i] != IDLE or j not in outputs)
                                  for i, j in wanted):
        return [], overflow
    stack = [()]
    runs = 0
    while stack:
        picked = stack.pop()
        runs += 1
        if runs > budget:
            overflow = True
            break
        depth = len(picked) - 1
        if picked and wanted is not None and not consistent(picked, depth):
            continue
        if len(picked) == len(inputs):
            combos.append(picked)
            continue
        for group in reversed(possible[inputs[len(picked)]]):
            stack.append(picked + (group,))

    found = []
    for combo in combos:
        chosen = dict(zip(inputs, combo))
        result = base.copy()
        changes = []
        asked = {i: chosen[i][0] for i in inputs if chosen[i][0] is not None}
        idle = {i: result.in_state[i] == IDLE for i in inputs}
        winner = _grants(n, result, busy, asked)
        _apply_round(n, result, conn, occ, asked, winner, changes)
        if wanted is not None and set(changes) != {(i, j) for i, j in wanted if i in chosen}:
            continue
        pointers = {}
        for i in inputs:
            options = {}
            for request, pointer, ones in chosen[i][1]:
                if idle[i] and request is not None:
                    j, urgent = request
                    if winner.get(i) == j or urgent:
                        pointer = j
                    else:
                        pointer = (j + 1) % n
                keep_minimal(options, pointer, ones)
            pointers[i] = minimal_outcomes(options)
        inputs_state = tuple((i, (result.in_state[i], result.lock[i], result.count[i],
                                  result.reserve[i], result.countdown[i])) for i in inputs)
        outputs_state = tuple((j, (result.out_state[j], result.out_ptr[j])) for j in outputs)
        found.append([inputs_state, outputs_state, tuple(changes), pointers])

    for i in inputs:
        groups = {}
        for inputs_state, outputs_state, changes, pointers in found:
            rest = tuple((k, _canonical(pointers[k])) for k in inputs if k != i)
            key = (inputs_state, outputs_state, changes, rest)
            if key in groups:
                union = {}
                for pointer, ones in groups[key][3][i] + pointers[i]:
                    keep_minimal(union, pointer, ones)
                groups[key][3][i] = minimal_outcomes(union)
            else:
                groups[key] = [inputs_state, outputs_state, changes, dict(pointers)]
        found = list(groups.values())
    return found, overflow


# -----------------------------------------------------------------------------
# Event logs
# -----------------------------------------------------------------------------


class Log:
    """Counter increments and error events with their cycles."""

    __slots__ = ("cycles", "totals", "errors")

    def __init__(self):
        self.cycles = {}
        self.totals = {}
        self.errors = {}

    def copy(self):
        other = Log()
        other.cycles = {k: list(v) for k, v in self.cycles.items()}
        other.totals = {k: list(v) for k, v in self.totals.items()}
        other.errors = {k: list(v) for k, v in self.errors.items()}
        return other

    def add(self, cycle, counter, amount=1):
        cycles = self.cycles.setdefault(counter, [])
        totals = self.totals.setdefault(counter, [])
        last = totals[-1] if totals else 0
        if cycles and cycles[-1] == cycle:
            totals[-1] = last + amount
        else:
            cycles.append(cycle)
            totals.append(last + amount)

    def error(self, cycle, bit, amount=1):
        self.errors.setdefault(bit, []).append(cycle)
        self.add(cycle, ERR_COUNTER[bit], amount)

    def total(self, counter, cutoff):
        cycles = self.cycles.get(counter)
        if not cycles:
            return 0
        index = bisect_right(cycles, cutoff)
        return self.totals[counter][index - 1] if index else 0

    def raised(self, bit, low, high):
        cycles = self.errors.get(bit)
        if not cycles or high < low:
            return False
        index = bisect_right(cycles, high)
        return index > 0 and cycles[index - 1] >= low

    def summary(self):
        return tuple(sorted((k, v[-1]) for k, v in self.totals.items()))


# -----------------------------------------------------------------------------
# Flag window
# -----------------------------------------------------------------------------


class FlagWindow:
    """Latest setting of a VOQ flag (section 5.4).

    A flag whose condition began at boundary cycle b must be set by the first
    cycle t with t - b >= D_FLAG + D_SNAP x (n - 1), where n counts the greedy
    snapshots taken from b - G_BOUND - 8 up to cycle t - 1."""

    def __init__(self, n):
        self.d_flag = d_flag(n)
        self.d_snap = d_snap(n)
        self.reach = g_bound(n) + 8
        self.snapshots = np.zeros(0, dtype=np.int64)

    def add_snapshot(self, cycle):
        self.snapshots = np.append(self.snapshots, np.int64(cycle))

    def due(self, begin, cycle=None):
        """Deadline of each begin cycle, exact up to the given cycle."""
        begin = np.asarray(begin, dtype=np.int64)
        due = begin + self.d_flag
        if self.snapshots.size < 2:
            return due
        low = np.searchsorted(self.snapshots, begin - self.reach, side="left")
        live = np.ones(due.shape, dtype=bool) if cycle is None else due <= cycle
        while live.any():
            high = np.searchsorted(self.snapshots, due, side="left")
            longer = begin + self.d_flag + self.d_snap * np.maximum(high - low - 1, 0)
            grown = live & (longer > due)
            if not grown.any():
                break
            due = np.where(grown, longer, due)
            live = grown if cycle is None else due <= cycle
        return due

    def settled(self, begin, cycle):
        """True where a flag must be set in the state at the end of cycle."""
        return cycle >= self.due(begin, cycle)


# -----------------------------------------------------------------------------
# VOQ state
# -----------------------------------------------------------------------------


class Voqs:
    """Occupancy, stamps and flag timing of every VOQ, shared by all candidates."""

    def __init__(self, n):
        self.n = n
        nn = n * n
        self.occ = [0] * nn
        self.rows = [0] * n
        self.nonempty = np.zeros(nn, dtype=bool)
        self.ss_abs = np.zeros(nn, dtype=np.int64)
        self.hs_abs = np.zeros(nn, dtype=np.int64)
        self.hs_fixed = np.zeros(nn, dtype=bool)
        self.urgent_sticky = np.zeros(nn, dtype=np.int8)
        self.ss_epoch = [0] * nn
        self.hs_epoch = [0] * nn
        self.grant_cycles = [[] for _ in range(n)]
        self.grant_outputs = [[] for _ in range(n)]

    def _fill(self, v, slot):
        self.nonempty[v] = True
        self.rows[v // self.n] |= 1 << (v % self.n)
        self.ss_abs[v] = slot
        self.hs_abs[v] = slot
        self._clear_flags(v)

    def _clear_flags(self, v):
        self.hs_fixed[v] = False
        self.urgent_sticky[v] = F_CLEAR
        self.ss_epoch[v] += 1
        self.hs_epoch[v] += 1

    def _empty(self, v):
        self.nonempty[v] = False
        self.rows[v // self.n] &= ~(1 << (v % self.n))
        self._clear_flags(v)

    def arrival(self, v, count, slot):
        """Adds cells; returns True on overflow."""
        if self.occ[v] == 0:
            self.occ[v] = count
            self._fill(v, slot)
            return False
        total = self.occ[v] + count
        self.occ[v] = min(total, OCC_MAX)
        return total > OCC_MAX

    def discard(self, v, count):
        """Removes cells; returns the excess over the occupancy."""
        occ = self.occ[v]
        if count < occ:
            self.occ[v] = occ - count
            return 0
        self.occ[v] = 0
        if occ:
            self._empty(v)
        return count - occ

    def head(self, v, stamp, slot):
        if self.occ[v] == 0:
            return
        age = ((slot & STAMP_MASK) - stamp) & STAMP_MASK
        self.hs_abs[v] = slot - age
        self.hs_fixed[v] = age >= SAT_AGE
        self.hs_epoch[v] += 1

    def serve(self, v, slot, cycle):
        i, j = divmod(v, self.n)
        self.grant_cycles[i].append(cycle)
        self.grant_outputs[i].append(j)
        self.occ[v] -= 1
        if self.occ[v]:
            self.ss_abs[v] = slot
            self.urgent_sticky[v] = F_CLEAR
            self.ss_epoch[v] += 1
        else:
            self._empty(v)

    def grants_between(self, i, j, first, last):
        cycles = self.grant_cycles[i]
        low = bisect_right(cycles, first - 1)
        high = bisect_right(cycles, last)
        outputs = self.grant_outputs[i]
        return sum(1 for k in range(low, high) if outputs[k] == j)

    @staticmethod
    def _window(start, cycle, slot, boundaries, window):
        # A flag whose condition begins at the boundary in cycle B is set in
        # cycle B + D_FLAG at the latest, so the key shows it from
        # B + D_FLAG + 1. The state at the end of cycle B + D_FLAG holds it.
        state = np.zeros(start.shape, dtype=np.int8)
        began = start <= slot
        if began.any():
            begin_cycle = boundaries[np.clip(start[began], 0, None)]
            state[began] = np.where(window.settled(begin_cycle, cycle), F_SET, F_UNDECIDED)
        return state

    def urgent_states(self, cycle, slot, age_limit, change_slot, boundaries, window):
        start = np.maximum(self.ss_abs + age_limit, change_slot)
        state = np.maximum(self._window(start, cycle, slot, boundaries, window),
                           self.urgent_sticky)
        state[~self.nonempty] = F_CLEAR
        return state

    def flag_states(self, cycle, slot, age_limit, change_slot, boundaries, window):
        urgent = self.urgent_states(cycle, slot, age_limit, change_slot, boundaries, window)
        ss_sat = self._window(self.ss_abs + SAT_AGE, cycle, slot, boundaries, window)
        hs_sat = self._window(self.hs_abs + SAT_AGE, cycle, slot, boundaries, window)
        hs_sat[self.hs_fixed] = F_SET
        ss_sat[~self.nonempty] = F_CLEAR
        hs_sat[~self.nonempty] = F_CLEAR
        return urgent, ss_sat, hs_sat

    def settle_urgent(self, cycle, slot, age_limit, change_slot, boundaries, window):
        state = self.urgent_states(cycle, slot, age_limit, change_slot, boundaries, window)
        self.urgent_sticky = np.maximum(self.urgent_sticky, state)


# -----------------------------------------------------------------------------
# Candidate state
# -----------------------------------------------------------------------------


class Command:
    __slots__ = ("serial", "tag", "present", "in_mask", "out_mask", "conn", "accept",
                 "accept_slot", "ack", "skipped")

    def __init__(self, serial, tag, present, in_mask, out_mask, conn):
        self.serial = serial
        self.tag = tag
        self.present = present
        self.in_mask = in_mask
        self.out_mask = out_mask
        self.conn = conn
        self.accept = None
        self.accept_slot = None
        self.ack = None
        self.skipped = False

    def copy(self):
        other = Command(self.serial, self.tag, self.present, self.in_mask, self.out_mask, self.conn)
        other.accept, other.accept_slot = self.accept, self.accept_slot
        other.ack, other.skipped = self.ack, self.skipped
        return other

    def key(self):
        return (self.serial, self.tag, self.present, self.in_mask, self.out_mask, self.conn,
                self.accept, self.accept_slot, self.ack, self.skipped)


# start command progress
START_WAIT = 0
START_MARKED = 1
START_PRESENTED = 2
START_DONE = 3


class Branch:
    """Connection map, fabric and arbitration state of one candidate."""

    def __init__(self, n):
        self.n = n
        self.conn = [-1] * n
        self.partner = [-1] * n
        self.busy = [True] * (2 * n)
        self.pend = [False] * (2 * n)
        self.port_cmd = [None] * (2 * n)
        self.cmds = {}
        self.wait = None
        self.outstanding = []
        self.next_tag = 0
        self.next_serial = 0
        self.last_accept = None
        self.ack_count = 0
        self.ack_raised = False
        self.ack_cycle = None
        self.start = START_WAIT
        self.arb = AsyncState(n)
        self.conn_req = []
        self.match = None
        self.assumed = {}
        self.log = Log()

    def copy(self):
        other = Branch.__new__(Branch)
        other.n = self.n
        other.conn = list(self.conn)
        other.partner = list(self.partner)
        other.busy = list(self.busy)
        other.pend = list(self.pend)
        other.port_cmd = list(self.port_cmd)
        other.cmds = {serial: cmd.copy() for serial, cmd in self.cmds.items()}
        other.wait = other.cmds[self.wait.serial] if self.wait else None
        other.outstanding = [other.cmds[cmd.serial] for cmd in self.outstanding]
        for name in ("next_tag", "next_serial", "last_accept", "ack_count", "ack_raised",
                     "ack_cycle", "start", "match"):
            setattr(other, name, getattr(self, name))
        other.arb = self.arb.copy()
        other.conn_req = list(self.conn_req)
        other.assumed = dict(self.assumed)
        other.log = self.log.copy()
        return other

    def key(self):
        return (tuple(self.conn), tuple(self.busy), tuple(self.pend), tuple(self.port_cmd),
                tuple(sorted(cmd.key() for cmd in self.cmds.values())),
                self.wait.serial if self.wait else None,
                tuple(cmd.serial for cmd in self.outstanding), self.next_tag, self.last_accept,
                self.ack_count, self.ack_raised, self.ack_cycle, self.start, self.arb.key(),
                tuple(self.conn_req), self.match, self.log.summary())

    def prune_commands(self):
        live = {serial for serial in self.port_cmd if serial is not None}
        live.update(cmd.serial for cmd in self.outstanding)
        if self.wait:
            live.add(self.wait.serial)
        self.cmds = {serial: cmd for serial, cmd in self.cmds.items() if serial in live}

    def connect(self, i, j):
        old_output = self.conn[i]
        if old_output >= 0:
            self.partner[old_output] = -1
        old_input = self.partner[j]
        if old_input >= 0:
            self.conn[old_input] = -1
        self.conn[i] = j
        self.partner[j] = i

    def serve_set(self, occ):
        n = self.n
        served = []
        for i in range(n):
            j = self.conn[i]
            if j >= 0 and not self.busy[i] and not self.busy[n + j] and occ[i * n + j]:
                served.append((i, j))
        return served


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------


class Mismatch:
    def __init__(self, cycle, kind, expected, observed, context):
        self.cycle = cycle
        self.kind = kind
        self.expected = expected
        self.observed = observed
        self.context = context

    def __str__(self):
        lines = [f"cycle {self.cycle}: {self.kind}",
                 f"  expected: {self.expected}",
                 f"  observed: {self.observed}"]
        lines += [f"  context:  {line}" for line in self.context]
        return "\n".join(lines)


class Model:
    """Replays a trace; with observe set, checks its outputs on the way."""

    def __init__(self, trace, observe=True, max_branches=256, max_outcomes=256,
                 keep_mismatches=20):
        self.trace = trace
        self.n = trace.n_ports
        self.iterations = iterations_for(self.n)
        self.observe = observe
        self.max_branches = max_branches
        self.max_outcomes = max_outcomes
        self.keep_mismatches = keep_mismatches
        self.mismatches = []
        self.mismatch_count = 0
        self.violations = []
        self.predicted = []
        self.compared = {}
        self.stats = {
            "decisions": 0,
            "undecided_decisions": 0,
            "flag_samples_undecided": 0,
            "candidates_dropped": 0,
            "max_candidates": 1,
            "overflows": 0,
            "maximality_checked": 0,
            "maximality_unobserved": 0,
            "guided": 0,
        }
        self.first_overflow = None
        self.greedy_snapshots = []
        self.recent = deque(maxlen=6)
        self.running = False
        self.run_cycle = None
        self.ready = 0
        self.irq_checks = deque()
        irq_lines = [e for e in trace.events if e.kind == "IRQ"]
        self.irq_cycles = [e.cycle for e in irq_lines]
        self.irq_levels = [e.args[0] for e in irq_lines]
        self.end = trace.end if trace.end is not None else (trace.cycles[-1] if trace.cycles else 0)
        self.slot_cycles = [e.cycle for e in trace.events if e.kind == "SLOT"]
        self.cmdv_at = {e.cycle: e.args[0] for e in trace.events if e.kind == "CMDV"}
        self.cmdv_cycles = sorted(self.cmdv_at)
        self.reset_cycles = [e.cycle for e in trace.events if e.kind == "RESET"]
        self.cmd_lines = [(e.cycle, e) for e in trace.events if e.kind == "CMD"]
        self.cmd_cycles = [cycle for cycle, _ in self.cmd_lines]
        self.rep_lines = [[] for _ in range(self.n)]
        for event in trace.events:
            if event.kind == "REP" and event.args[0] < self.n:
                self.rep_lines[event.args[0]].append(event)
        for lines in self.rep_lines:
            lines.sort(key=lambda e: e.cycle)
        self.rep_cycles = [[e.cycle for e in lines] for lines in self.rep_lines]
        self._fresh()

    # ------------------------------------------------------------------ setup

    def _fresh(self):
        n = self.n
        self.voqs = Voqs(n)
        self.window = FlagWindow(n)
        self.branches = [Branch(n)]
        self.shadow = Config()
        self.active = Config()
        self.shadow_line = [(-1, self.shadow.copy())]
        self.active_line = [(-1, self.active.copy())]
        self.irq_en_line = [(-1, 0)]
        self.log = Log()
        self.counter_clears = []
        self.status_clears = {bit: [] for bit in range(ERR_COUNT)}
        self.captures = []
        self.resync = [True] * n
        self.resync_falls = {}
        self.boundaries = np.zeros(1024, dtype=np.int64)
        self.slot = -1
        self.slot_cycle = None
        self.next_boundary = None
        self.next_serve = None
        self.grant_cycle = None
        self.frames_running = False
        self.frame_slot = 0
        self.frame_len = self.active.frame_len
        self.slot_enabled = False
        self.slot_mode = MODE_GREEDY
        self.async_running = False
        self.snapshot_taken = False
        self.snapshot_mode = None
        self.rotation = 0
        self.lfsr = self.active.lfsr_seed
        self.age_change_slot = 0
        self.weight_changed = False
        self.resend = False
        self.resend_marked = False
        self.boundary_cfg = self.active
        self.cfg_written = False
        self.served = {}
        self.max_check = None

    def reset(self, cycle):
        lines = (self.shadow_line, self.active_line, self.irq_en_line)
        self._fresh()
        self.shadow_line, self.active_line, self.irq_en_line = lines
        self.shadow_line.append((cycle, self.shadow.copy()))
        self.active_line.append((cycle, self.active.copy()))
        self.irq_en_line.append((cycle, 0))
        self.running = False

    def start_run(self, cycle):
        self.running = True
        self.run_cycle = cycle
        self.next_boundary = cycle + 1
        self.lfsr = self.active.lfsr_seed

    # ------------------------------------------------------------ reporting

    def _context(self):
        state = "reset" if not self.running else (
            f"slot {self.slot} (count {self.slot & STAMP_MASK}) from cycle {self.slot_cycle}, "
            f"frame slot {self.frame_slot}, mode {self.slot_mode}, "
            f"{'enabled' if self.slot_enabled else 'disabled'}, "
            f"{len(self.branches)} candidate(s)")
        return [state] + list(self.recent)

    def _mismatch(self, cycle, kind, expected, observed):
        self.mismatch_count += 1
        if len(self.mismatches) < self.keep_mismatches:
            self.mismatches.append(Mismatch(cycle, kind, expected, observed, self._context()))

    def _violation(self, cycle, text):
        if len(self.violations) < self.keep_mismatches:
            self.violations.append(f"cycle {cycle}: {text}")
        else:
            self.violations.append(None)

    def _compare(self, cycle, kind, oks, expected, observed):
        """Keeps the candidates that explain an observation."""
        self.compared[kind] = self.compared.get(kind, 0) + 1
        if not self.observe or all(oks):
            return
        if any(oks):
            self.stats["candidates_dropped"] += oks.count(False)
            self.branches = [b for b, ok in zip(self.branches, oks) if ok]
            return
        self._mismatch(cycle, kind, expected(self.branches[0]), observed)
        self.branches = self.branches[:1]

    def _set_branches(self, branches, cycle):
        # Candidates of equal state merge only where one assumes a subset of
        # the other's live flags, so every candidate stays one path through
        # the flag windows.
        # Flags whose window has passed are set on every path, so assuming
        # them tells the candidates nothing.
        voqs = self.voqs
        settled = voqs.flag_states(cycle, self.slot, self.active.age_limit, self.age_change_slot,
                                   self.boundaries, self.window)
        merged = {}
        sets = {}
        for branch in branches:
            branch.assumed = {
                (v, flag): epoch for (v, flag), epoch in branch.assumed.items()
                if epoch == (voqs.hs_epoch[v] if flag == FLAG_HS_SAT else voqs.ss_epoch[v])
                and settled[flag][v] != F_SET}
            key = branch.key()
            ones = frozenset(branch.assumed.items())
            if keep_minimal(sets, key, ones):
                merged[(key, ones)] = branch
        result = [merged[item] for item in minimal_outcomes(sets)]
        if len(result) > self.max_branches:
            self.stats["overflows"] += 1
            if self.first_overflow is None:
                self.first_overflow = cycle
            # keep the candidates that assume the fewest set flags
            result.sort(key=lambda branch: len(branch.assumed))
            result = result[:self.max_branches]
        self.branches = result
        self.stats["max_candidates"] = max(self.stats["max_candidates"], len(result))

    # --------------------------------------------------------------- main loop

    def run(self):
        trace = self.trace
        cycles = trace.cycles
        index = 0
        end = trace.end if trace.end is not None else (cycles[-1] if cycles else 0)
        extra = []
        self._extra = extra
        while True:
            trace_cycle = cycles[index] if index < len(cycles) else INF
            model_cycle = INF
            if self.running:
                model_cycle = self.next_boundary
                if self.next_serve is not None:
                    model_cycle = min(model_cycle, self.next_serve)
            if extra:
                model_cycle = min(model_cycle, extra[0])
            cycle = min(trace_cycle, model_cycle)
            if cycle == INF or cycle > end:
                break
            while extra and extra[0] <= cycle:
                heapq.heappop(extra)
            events = ()
            if cycle == trace_cycle:
                events = trace.by_cycle[cycle]
                index += 1
            self._cycle(cycle, events)
        self._finish(end)
        return self

    def _schedule(self, cycle):
        heapq.heappush(self._extra, cycle)

    def _cycle(self, c, events):
        kinds = {}
        for event in events:
            kind = event.kind
            if kind in kinds:
                kinds[kind].append(event)
            else:
                kinds[kind] = [event]
            if kind in STIMULUS_KINDS:
                self.recent.append(event.line)
        for event in kinds.get("RESET", ()):
            self.reset(c)
        for event in kinds.get("RUN", ()):
            self.start_run(c)
        for event in kinds.get("READY", ()):
            self.ready = event.args[0]
        if not self.running:
            self._check_idle(c, kinds)
            return

        boundary = c == self.next_boundary
        if boundary:
            self._boundary(c, kinds.get("CMDV", ()))
        elif kinds.get("CMDV"):
            for event in kinds["CMDV"]:
                self._compare(c, "CMDV", [False] * len(self.branches),
                              lambda b: "no command presented", event.line)
        if kinds.get("SLOT") or boundary:
            self._check_slot(c, boundary, kinds.get("SLOT", ()))
        for event in kinds.get("ACK", ()):
            for branch in self.branches:
                self._ack(branch, c, event.args[0])
        if boundary and self.resend_marked:
            for branch in self.branches:
                self._retire(branch)
        if "CMD" in kinds or (self.ready and any(b.wait for b in self.branches)):
            self._accept(c, kinds.get("CMD", ()))
        if boundary:
            for branch in self.branches:
                self._ack_timeout(branch, c, self.boundary_cfg)

        serve = c == self.next_serve
        self._reports(c, kinds.get("REP", ()), serve)
        if serve:
            self.next_serve = None
            self._after_serve(c)

        for event in kinds.get("W", ()):
            self._write(c, *event.args)
        for event in kinds.get("RD", ()):
            self._read(c, *event.args, line=event.line)
        if kinds.get("GRANT") and c != self.grant_cycle:
            observed = " ".join(e.line for e in kinds["GRANT"])
            self._compare(c, "GRANT", [False] * len(self.branches),
                          lambda b: "no grant in this cycle", observed)
        if "RESYNC" in kinds or c in self.resync_falls:
            self._check_resync(c, kinds.get("RESYNC", ()))
        if "IRQ" in kinds or (self.irq_checks and self.irq_checks[0] <= c):
            self._check_irq(c, kinds.get("IRQ", ()))

    def _check_idle(self, c, kinds):
        """Outputs while rst_ni is low or before the first reset ends."""
        for kind in ("SLOT", "GRANT", "CMDV", "CMD", "REP"):
            for event in kinds.get(kind, ()):
                self._mismatch(c, kind, "nothing while in reset", event.line)
        for event in kinds.get("RD", ()):
            if event.args[1] != 0:
                self._mismatch(c, "RD", "prdata 0 while in reset", event.line)
        for event in kinds.get("IRQ", ()):
            if event.args[0]:
                self._mismatch(c, "IRQ", "irq_o low while in reset", event.line)
        for event in kinds.get("RESYNC", ()):
            if not event.args[1]:
                self._mismatch(c, "RESYNC", "rep_resync_o high while in reset", event.line)

    # ------------------------------------------------------------- boundaries

    def _record_boundary(self, c):
        self.slot += 1
        if self.slot >= len(self.boundaries):
            grown = np.zeros(2 * len(self.boundaries), dtype=np.int64)
            grown[:len(self.boundaries)] = self.boundaries
            self.boundaries = grown
        self.boundaries[self.slot] = c
        self.slot_cycle = c

    def _boundary(self, c, cmdv_events):
        self._record_boundary(c)
        t = self.slot
        # A write while disabled is active two cycles after it completes, so
        # an ENABLE written in the last cycle of a slot misses this boundary
        before = self._at(self.active_line, c)
        frame = False
        if before.enable:
            if not self.frames_running:
                frame = True
            else:
                self.frame_slot += 1
                frame = self.frame_slot >= self.frame_len
        else:
            self.frames_running = False
        apply_matching = False
        was_async = self.async_running
        snapshot_mode = self.snapshot_mode
        if frame:
            self.log.add(c, CNT_FRAMES)
            apply_matching = self.snapshot_taken
            self.snapshot_taken = False
            if self.shadow != self.active:
                if config_legal(self.shadow, self.n):
                    self._activate(self.shadow.copy(), c + 1)
                else:
                    self._cfg_error(c)
            cfg = self.active
            self.frames_running = bool(cfg.enable)
            self.frame_slot = 0
            self.frame_len = cfg.frame_len
            self.async_running = self.frames_running and cfg.mode == MODE_ASYNC
        cfg = self.active
        self.slot_enabled = bool(cfg.enable) and self.frames_running
        self.slot_mode = cfg.mode
        self.frame_start = frame
        self.next_boundary = c + cfg.slot_len
        self.next_serve = c + 1 if self.slot_enabled else None
        enter_async = self.async_running and not was_async
        leave_async = was_async and not self.async_running
        resend, self.resend = self.resend, False
        self.resend_marked = resend
        self.boundary_cfg = self._at(self.active_line, c)

        if self.max_check is not None and frame:
            self.stats["maximality_unobserved"] += 1
            self.max_check = None

        presented = []
        for branch in self.branches:
            presented.append(self._branch_boundary(branch, c, t, self.boundary_cfg, apply_matching,
                                                   resend, enter_async, leave_async))
        if apply_matching and snapshot_mode == MODE_GREEDY and self.greedy_snapshots:
            if self.slot_mode != MODE_ASYNC:
                self.max_check = (c, self.greedy_snapshots[-1]["candidates"])
        observed = {e.args[0] for e in cmdv_events}
        expect = []
        for branch, command in zip(self.branches, presented):
            rise = command is not None and branch.last_accept != c - 1
            expect.append({command.tag} if rise else set())
        if cmdv_events or any(expect):
            oks = [e == observed for e in expect]
            first = expect[0]
            self._compare(c, "CMDV", oks, lambda b: self._describe_cmdv(first),
                          " ".join(e.line for e in cmdv_events) or "no CMDV line")
        if expect[0]:
            self.predicted.append((c, "CMDV", next(iter(expect[0]))))

    @staticmethod
    def _describe_cmdv(tags):
        return "CMDV tag " + ",".join(str(t) for t in sorted(tags)) if tags else "no CMDV line"

    def _activate(self, cfg, from_cycle):
        old = self.active
        self.active = cfg
        self.active_line.append((from_cycle, cfg.copy()))
        if cfg.lfsr_seed != old.lfsr_seed:
            self.lfsr = cfg.lfsr_seed
        if cfg.weight != old.weight:
            self.weight_changed = True
        if cfg.age_limit != old.age_limit and self.slot >= 0:
            self.voqs.settle_urgent(from_cycle - 1, self.slot, old.age_limit,
                                    self.age_change_slot, self.boundaries, self.window)
            self.age_change_slot = self.slot

    def _branch_boundary(self, branch, c, t, cfg, apply_matching, resend, enter_async,
                         leave_async):
        # cfg holds the values active before the boundary, which still govern
        # the exits and the start check of the boundary cycle itself (10.1)
        n = self.n
        need = max(1, cfg.guard_len - 1)

        # busy release
        for port in range(2 * n):
            if branch.busy[port] and not branch.pend[port]:
                serial = branch.port_cmd[port]
                if serial is None:
                    continue
                cmd = branch.cmds[serial]
                if (cmd.accept_slot is not None and cmd.ack is not None and cmd.ack < c
                        and t - cmd.accept_slot >= need):
                    branch.busy[port] = False

        # command presentation
        presented = None
        if (branch.wait is None and branch.start != START_WAIT and any(branch.pend)
                and len(branch.outstanding) < OUTSTANDING_MAX):
            in_mask = sum(1 << i for i in range(n) if branch.pend[i])
            out_mask = sum(1 << j for j in range(n) if branch.pend[n + j])
            cmd = Command(branch.next_serial, branch.next_tag, c, in_mask, out_mask,
                          tuple(branch.conn))
            branch.cmds[cmd.serial] = cmd
            for port in range(2 * n):
                if branch.pend[port]:
                    branch.port_cmd[port] = cmd.serial
                    branch.pend[port] = False
            branch.wait = cmd
            branch.next_serial += 1
            branch.next_tag = (branch.next_tag + 1) % TAG_MOD
            if branch.start == START_MARKED:
                branch.start = START_PRESENTED
            presented = cmd
            branch.prune_commands()

        # map changes
        old_conn = list(branch.conn)
        old_partner = list(branch.partner)
        if apply_matching and branch.match is not None:
            for i, j in branch.match:
                if branch.conn[i] != j:
                    branch.connect(i, j)
            branch.log.add(c, CNT_MATCHINGS)
            if branch.match:
                branch.log.add(c, CNT_MATCHED_PAIRS, len(branch.match))
        if apply_matching:
            branch.match = None
        for i, j in branch.conn_req:
            if branch.conn[i] != j:
                branch.connect(i, j)
        branch.conn_req = []
        mark_all = resend
        if branch.start == START_WAIT and t >= cfg.ack_timeout:
            branch.start = START_MARKED
            mark_all = True
        for i in range(n):
            if mark_all or branch.conn[i] != old_conn[i]:
                branch.busy[i] = True
                branch.pend[i] = True
            if mark_all or branch.partner[i] != old_partner[i]:
                branch.busy[n + i] = True
                branch.pend[n + i] = True

        # mode change
        if leave_async:
            branch.arb.drop_locks()
        if enter_async:
            arb = branch.arb
            for i in range(n):
                j = branch.conn[i]
                if j >= 0:
                    arb.in_state[i] = LOCKED
                    arb.lock[i] = j
                    arb.count[i] = 0
                    arb.reserve[i] = -1
                    arb.out_state[j] = HELD
        return presented

    def _check_slot(self, c, boundary, events):
        observed = [(e.args[0], e.args[1]) for e in events]
        if boundary:
            expected = [(self.slot & STAMP_MASK, int(self.frame_start))]
            self.predicted.append((c, "SLOT", expected[0][0], expected[0][1]))
        else:
            expected = []
        if observed != expected:
            text = (f"SLOT {c} {expected[0][0]} {expected[0][1]}" if expected
                    else "no slot boundary")
            self._compare(c, "SLOT", [False] * len(self.branches), lambda b: text,
                          " ".join(e.line for e in events) or "no SLOT line")
        else:
            self.compared["SLOT"] = self.compared.get("SLOT", 0) + 1

    # ----------------------------------------------------------------- fabric

    def _ack(self, branch, c, tag):
        if branch.start != START_DONE:
            return
        position = None
        for index, cmd in enumerate(branch.outstanding):
            if cmd.tag == tag:
                position = index
                break
        if position is None:
            branch.log.error(c, ERR_BAD_ACK)
            self._status_event(c)
            return
        skipped = branch.outstanding[:position]
        cmd = branch.outstanding[position]
        for old in skipped:
            old.skipped = True
        if skipped:
            branch.log.error(c, ERR_SKIPPED_ACK, len(skipped))
            self._status_event(c)
        cmd.ack = c
        need = max(1, self._cfg_in(c).guard_len - 1)
        if self.slot >= cmd.accept_slot + need and cmd.serial in branch.port_cmd:
            branch.log.error(c, ERR_LATE_ACK)
            self._status_event(c)
        branch.log.add(c, CNT_ACKS)
        branch.outstanding = branch.outstanding[position + 1:]
        branch.ack_count = 0
        branch.ack_raised = False
        branch.ack_cycle = c
        branch.prune_commands()

    @staticmethod
    def _retire(branch):
        # Commands outstanding at a RESEND boundary are retired without an
        # acknowledgment, and the timeout is armed again (10.4)
        for cmd in branch.outstanding:
            cmd.skipped = True
        branch.outstanding = []
        branch.ack_count = 0
        branch.ack_raised = False
        branch.prune_commands()

    def _cfg_in(self, c):
        if c == self.slot_cycle:
            return self.boundary_cfg
        return self._at(self.active_line, c)

    def _accept(self, c, cmd_events):
        observed = [(e.args[0], e.args[1], e.args[2], e.args[3]) for e in cmd_events]
        expect = []
        for branch in self.branches:
            cmd = branch.wait
            if cmd is not None and self.ready:
                cmd.accept = c
                cmd.accept_slot = self.slot
                branch.outstanding.append(cmd)
                branch.wait = None
                branch.last_accept = c
                branch.log.add(c, CNT_COMMANDS)
                if branch.start == START_PRESENTED:
                    branch.start = START_DONE
                conn = {i: j for i, j in enumerate(cmd.conn) if j >= 0}
                expect.append([(cmd.tag, cmd.in_mask, cmd.out_mask, conn)])
            else:
                expect.append([])
        if expect[0]:
            tag, in_mask, out_mask, conn = expect[0][0]
            self.predicted.append((c, "CMD", tag, in_mask, out_mask, conn))
        if observed or any(expect):
            oks = [e == observed for e in expect]

            def describe(branch):
                e = expect[0]
                if not e:
                    return "no command accepted"
                tag, in_mask, out_mask, conn = e[0]
                text = ",".join(f"{i}:{j}" for i, j in sorted(conn.items())) or "-"
                return f"CMD {c} {tag} {in_mask:#x} {out_mask:#x} {text}"
            self._compare(c, "CMD", oks, describe,
                          " ".join(e.line for e in cmd_events) or "no CMD line")
        for event in cmd_events:
            self._check_command_invariants(c, event)

    def _check_command_invariants(self, c, event):
        n = self.n
        tag, in_mask, out_mask, conn = event.args
        outputs = list(conn.values())
        if len(set(outputs)) != len(outputs):
            self._violation(c, f"command map is not a partial permutation: {event.line}")
        branch = self.branches[0]
        for i in range(n):
            if in_mask >> i & 1 and not branch.busy[i]:
                self._violation(c, f"command names input {i}, which is not busy")
            if out_mask >> i & 1 and not branch.busy[n + i]:
                self._violation(c, f"command names output {i}, which is not busy")
        check = self.max_check
        if check is not None:
            present = None
            for cmd in branch.cmds.values():
                if cmd.accept == c:
                    present = cmd.present
            if present is not None and present > check[0]:
                connected_out = set(outputs)
                for i, j in check[1]:
                    if i not in conn and j not in connected_out:
                        self._violation(c, f"greedy matching applied at cycle {check[0]} is not "
                                           f"maximal: pair {i}:{j} nonempty and unbusy in the "
                                           f"snapshot, both ports unconnected")
                self.stats["maximality_checked"] += 1
                self.max_check = None

    def _ack_timeout(self, branch, c, cfg):
        if branch.start != START_DONE:
            return
        # The boundary of a valid acknowledgment's cycle is not counted (10.3)
        if branch.ack_cycle == c:
            return
        if any(cmd.accept < c for cmd in branch.outstanding):
            if not branch.ack_raised:
                branch.ack_count += 1
                if branch.ack_count >= cfg.ack_timeout:
                    branch.log.error(c, ERR_ACK_TIMEOUT)
                    self._status_event(c)
                    branch.ack_raised = True
        else:
            branch.ack_count = 0

    # ---------------------------------------------------------------- reports

    def _reports(self, c, reports, serve):
        if not reports and not serve:
            return
        if not serve:
            for event in reports:
                self._report(c, *event.args[:3])
            return
        later = []
        for event in reports:
            i, data, first = event.args
            if not self.resync[i] and data >> 29 == KIND_DISCARD:
                self._report(c, i, data, first)
            else:
                later.append(event)
        self._serve(c)
        for event in later:
            self._report(c, *event.args[:3])

    def _report(self, c, i, data, first):
        n = self.n
        kind = data >> 29
        port = (data >> 17) & 0xFF
        value = data & 0x1FFFF
        if self.resync[i]:
            if kind == KIND_RESYNC:
                self.resync[i] = False
                self.resync_falls.setdefault(c + 1, set()).add(i)
                self._schedule(c + 1)
            return
        if kind > KIND_RESYNC or kind == KIND_RESYNC or port >= n:
            self.log.error(c, ERR_BAD_REPORT)
            self._status_event(c)
            return
        v = i * n + port
        if kind == KIND_ARRIVAL:
            count = value & 0xFFFF
            if count and self.voqs.arrival(v, count, self.slot):
                self.log.error(c, ERR_OVERFLOW)
                self._status_event(c)
        elif kind == KIND_DISCARD:
            count = value & 0xFFFF
            if not count:
                return
            excess = self.voqs.discard(v, count)
            if excess:
                grants = self.voqs.grants_between(i, port, first, c - 1)
                if excess <= grants:
                    self.log.error(c, ERR_STALE_GRANT)
                else:
                    self.log.error(c, ERR_UNDERFLOW)
                    self.captures.append((c, (1 << 31) | (port << 8) | i))
                self._status_event(c)
        else:
            self.voqs.head(v, value, self.slot)

    def _waiting(self, i, c):
        """The report of input i that waits in cycle c with tready low, or None."""
        cycles = self.rep_cycles[i]
        k = bisect_right(cycles, c)
        if k < len(cycles) and self.rep_lines[i][k].args[2] <= c:
            return self.rep_lines[i][k]
        return None

    def _check_hold(self, c, flags):
        # Greedy hold after the serve cycle c (4.2, 7.1, 7.2)
        if not self.observe:
            return
        n = self.n
        self.compared["HOLD"] = self.compared.get("HOLD", 0) + 1
        stop = min(c + HOLD_LIMIT + 2, self._next_reset(c))
        accepted = {}
        for cycle in range(c + 1, stop):
            reports = [e for e in self.trace.by_cycle.get(cycle, ()) if e.kind == "REP"]
            if reports:
                accepted[cycle] = reports

        full = [i for i in range(n) if self._waiting(i, c) is not None]
        least = BACKLOG_LIMIT - 1 if full else 1
        if full:
            self.compared["HOLD_FULL"] = self.compared.get("HOLD_FULL", 0) + 1
        early = False
        for cycle in range(c + 1, c + 1 + least):
            for event in accepted.get(cycle, ()):
                early = True
                if cycle == c + 1:
                    expected = "no report accepted in cycle S + 1 of the snapshot hold"
                else:
                    expected = (f"no report accepted in cycle S + {cycle - c}: input {full[0]} "
                                f"was at its backlog limit in S, so the hold lasts at least "
                                f"{least} cycles")
                self._mismatch(cycle, "REP", expected, event.line)
        end = min(accepted, default=c + HOLD_LIMIT + 1)
        if early or end >= stop:
            return

        # Keys that a sweep may still flag can refill a backlog after the hold
        undecided = np.zeros(n * n, dtype=bool)
        for states in flags:
            undecided |= states == F_UNDECIDED
        changeable = undecided.reshape(n, n).sum(axis=1)
        if any(e.args[2] <= c + 1 for e in accepted.get(end, ())):
            self.compared["HOLD_END"] = self.compared.get("HOLD_END", 0) + 1
        for i in range(n):
            event = self._waiting(i, end)
            if event is None or changeable[i] >= BACKLOG_LIMIT:
                continue
            if end in accepted:
                expected = (f"input {i} ready in cycle {end}: a report of input "
                            f"{accepted[end][0].args[0]} is accepted, so the hold from cycle "
                            f"{c + 1} has ended, and only {changeable[i]} of its keys can change")
            else:
                expected = (f"input {i} ready in cycle {end}: the hold from cycle {c + 1} lasts "
                            f"at most {HOLD_LIMIT} cycles, and only {changeable[i]} of its keys "
                            f"can change")
            self._mismatch(end, "REP", expected, event.line)

    def _serve(self, c):
        n = self.n
        occ = self.voqs.occ
        grant_cycle = c + 1
        events = self.trace.by_cycle.get(grant_cycle, ())
        observed = sorted((e.args[0], e.args[1]) for e in events if e.kind == "GRANT")
        inputs = [i for i, _ in observed]
        if len(set(inputs)) != len(inputs):
            self._violation(grant_cycle, "two grants for one input")
        outputs = [j for _, j in observed]
        if len(set(outputs)) != len(outputs):
            self._violation(grant_cycle, "grants are not a partial permutation")
        for i, j in observed:
            if occ[i * n + j] == 0:
                self._violation(grant_cycle, f"grant {i}:{j} to an empty VOQ")
        if grant_cycle <= self.end:
            sets = [branch.serve_set(occ) for branch in self.branches]
            oks = [s == observed for s in sets]
            self._compare(grant_cycle, "GRANT", oks,
                          lambda b: self._describe_grants(b.serve_set(occ)),
                          self._describe_grants(observed))
        self.grant_cycle = grant_cycle
        served = self.branches[0].serve_set(occ)
        for i, j in served:
            self.predicted.append((grant_cycle, "GRANT", i, j))
            self.voqs.serve(i * n + j, self.slot, grant_cycle)
        if served:
            self.log.add(grant_cycle, CNT_GRANTS, len(served))
        self.served = dict(served)

    @staticmethod
    def _describe_grants(pairs):
        return " ".join(f"{i}:{j}" for i, j in pairs) if pairs else "no grants"

    # -------------------------------------------------------------- decisions

    def _after_serve(self, c):
        mode = self.slot_mode
        if mode in (MODE_GREEDY, MODE_ITER):
            if self.frame_slot == self.frame_len - self.active.lookahead:
                # Every snapshot slot of a frame mode closes the weight-change
                # window, also one whose snapshot is skipped (7.4)
                skip = mode == MODE_GREEDY and self.weight_changed
                self.weight_changed = False
                if not skip:
                    self._snapshot(c, mode)
        elif mode == MODE_ASYNC and self.async_running:
            self._async(c)

    def _overlay(self, branch, states, flag):
        epochs = self.voqs.hs_epoch if flag == FLAG_HS_SAT else self.voqs.ss_epoch
        result = states
        copied = False
        for (v, f), epoch in branch.assumed.items():
            if f == flag and epochs[v] == epoch and states[v] == F_UNDECIDED:
                if not copied:
                    result = states.copy()
                    copied = True
                result[v] = F_SET
        return result

    def _split_alternatives(self, c):
        """Gives every set of URGENT flags that pointer alternatives assumed
        set a candidate of its own.

        An input's possible pointers from asynchronous mode sit inside one
        candidate, each with the flags its path assumed set. A frame snapshot
        samples every flag, and a flag set on the path of a pointer is still
        set there, so each candidate assumes the flags of its pointers."""
        if not any(branch.arb.alts for branch in self.branches):
            return
        voqs = self.voqs
        urgent = voqs.urgent_states(c, self.slot, self.active.age_limit, self.age_change_slot,
                                    self.boundaries, self.window)
        children = []
        for branch in self.branches:
            choices = []
            for i, alternatives in sorted(branch.arb.alts.items()):
                groups = {}
                for pointer, ones in alternatives:
                    live = frozenset(item for item in ones if voqs.ss_epoch[item[0]] == item[2]
                                     and urgent[item[0]] != F_SET)
                    groups.setdefault(live, []).append((pointer, ones))
                choices.append([(i, live, kept) for live, kept in groups.items()])
            combos = list(product(*choices))
            for combo in combos:
                child = branch.copy() if len(combos) > 1 else branch
                for i, live, kept in combo:
                    if len(kept) == 1:
                        del child.arb.alts[i]
                        child.arb.in_ptr[i] = kept[0][0]
                    else:
                        child.arb.alts[i] = _canonical(kept)
                    self._assume(child, live)
                children.append(child)
        self._set_branches(children, c)

    def _snapshot(self, c, mode):
        n = self.n
        voqs = self.voqs
        cfg = self.active
        t = self.slot
        self._split_alternatives(c)
        urgent, ss_sat, hs_sat = voqs.flag_states(c, t, cfg.age_limit, self.age_change_slot,
                                                  self.boundaries, self.window)
        if mode == MODE_GREEDY:
            self._check_hold(c, (urgent, ss_sat, hs_sat))
        occ = np.asarray(voqs.occ, dtype=np.int64)
        t17 = t & STAMP_MASK
        age_ss = (t17 - (voqs.ss_abs & STAMP_MASK)) & STAMP_MASK
        age_hs = (t17 - (voqs.hs_abs & STAMP_MASK)) & STAMP_MASK
        weight = cfg.weight
        rotation = self.rotation
        lfsr_before = self.lfsr
        outcomes_all = []
        any_undecided = False
        for branch in self.branches:
            u = self._overlay(branch, urgent, FLAG_URGENT)
            s = self._overlay(branch, ss_sat, FLAG_SS_SAT)
            h = self._overlay(branch, hs_sat, FLAG_HS_SAT)
            keys, options = self._keys(occ, u, s, h, age_ss, age_hs, weight, voqs)
            busy_in = branch.busy[:n]
            busy_out = branch.busy[n:]
            if any(not busy_in[v // n] and not busy_out[v % n] for v in options):
                any_undecided = True
            outcomes, after, overflow = self._solve(mode, keys, options, busy_in, busy_out,
                                                    rotation, lfsr_before, None)
            if overflow and self.observe:
                guide = self._guide(branch)
                if guide is not None:
                    self.stats["guided"] += 1
                    outcomes, after, overflow = self._solve(
                        mode, keys, options, busy_in, busy_out, rotation, lfsr_before, guide,
                        GUIDED_SEARCH * self.max_outcomes)
                    if not outcomes:
                        outcomes, after, _ = self._solve(mode, keys, {}, busy_in, busy_out,
                                                         rotation, lfsr_before, None)
            if overflow:
                self.stats["overflows"] += 1
                if self.first_overflow is None:
                    self.first_overflow = c
            outcomes_all.append((branch, outcomes))
            if branch is self.branches[0] and mode == MODE_GREEDY:
                pairs = {(v // n, v % n) for v in range(n * n)
                         if occ[v] and not busy_in[v // n] and not busy_out[v % n]}
                self.greedy_snapshots.append({
                    "cycle": c, "weight": weight, "occ": occ.reshape(n, n).copy(),
                    "age_ss": age_ss.reshape(n, n).copy(), "age_hs": age_hs.reshape(n, n).copy(),
                    "urgent": u.reshape(n, n).copy(), "ss_sat": s.reshape(n, n).copy(),
                    "hs_sat": h.reshape(n, n).copy(), "busy_in": list(busy_in),
                    "busy_out": list(busy_out), "outcomes": [o[0] for o in outcomes],
                    "candidates": pairs})
        if mode == MODE_GREEDY:
            self.rotation = (self.rotation + 1) % n
        else:
            self.lfsr = after
        self.snapshot_taken = True
        self.snapshot_mode = mode
        self._decision(c, outcomes_all, any_undecided, lambda branch, pairs: setattr(
            branch, "match", pairs))
        if mode == MODE_GREEDY:
            self.window.add_snapshot(c)

    def _solve(self, mode, keys, options, busy_in, busy_out, rotation, lfsr, guide, limit=None):
        limit = limit or self.max_outcomes
        if mode == MODE_GREEDY:
            if guide is not None:
                return greedy_guided(self.n, keys, options, busy_in, busy_out, rotation,
                                     guide), self.lfsr, False
            outcomes, overflow = greedy_solve(self.n, keys, options, busy_in, busy_out, rotation,
                                              limit)
            return outcomes, self.lfsr, overflow
        return iterative_solve(self.n, self.iterations, keys, options, busy_in, busy_out, lfsr,
                               limit, guide)

    def _later_boundary(self, change, later):
        """Cycle of the later-th boundary after cycle change within the same
        run, or None."""
        index = bisect_right(self.slot_cycles, change) + later - 1
        if index >= len(self.slot_cycles):
            return None
        present = self.slot_cycles[index]
        return present if present < self._next_reset(change) else None

    def _next_reset(self, cycle):
        index = bisect_right(self.reset_cycles, cycle)
        return self.reset_cycles[index] if index < len(self.reset_cycles) else INF

    def _last_reset(self, cycle):
        index = bisect_right(self.reset_cycles, cycle)
        return self.reset_cycles[index - 1] if index else -1

    def _observed_map(self, change, later=1):
        """Map after the boundary in cycle change, as the trace shows it.

        The command presented at the next boundary carries the map as it
        stands after that change (section 10.2), so a candidate that leads to
        another map is dropped there anyway. Returns None when no command is
        presented at that boundary."""
        present = self._later_boundary(change, later)
        tag = self.cmdv_at.get(present)
        if tag is None:
            return None
        start = bisect_right(self.cmd_cycles, present - 1)
        for cycle, event in self.cmd_lines[start:]:
            if cycle >= self._next_reset(present):
                break
            if event.args[0] == tag:
                conn = [-1] * self.n
                for i, j in event.args[3].items():
                    conn[i] = j
                return conn
        return None

    def _quiet(self, change, later=1):
        """True when the trace shows that the boundary in cycle change made no
        map change: the next boundary presents no command although the last
        command presented before it was accepted in time (section 10.2)."""
        present = self._later_boundary(change, later)
        if present is None or present in self.cmdv_at:
            return False
        last = bisect_right(self.cmdv_cycles, present - 1)
        if not last or self.cmdv_cycles[last - 1] < self._last_reset(present):
            return True
        shown = self.cmdv_cycles[last - 1]
        tag = self.cmdv_at[shown]
        start = bisect_right(self.cmd_cycles, shown - 1)
        for cycle, event in self.cmd_lines[start:]:
            if cycle >= present:
                break
            if event.args[0] == tag:
                return True
        return False

    def _async_guide(self, branch):
        """Map after the next boundary as the trace shows it, or None."""
        guide = self._observed_map(self.slot_cycle, later=2)
        if (guide is None and len(branch.outstanding) + 2 < OUTSTANDING_MAX
                and self._quiet(self.slot_cycle, later=2)):
            guide = list(branch.conn)
        return guide

    def _guide(self, branch):
        """Observed map after the coming frame boundary, or None."""
        frame_end = self.slot_cycle + (self.frame_len - self.frame_slot) * self.active.slot_len
        observed = self._observed_map(frame_end)
        return None if observed is None else (list(branch.conn), observed)

    def _keys(self, occ, urgent, ss_sat, hs_sat, age_ss, age_hs, weight, voqs):
        """Key of every VOQ, and the options of VOQs whose key is undecided."""
        decided_u = (urgent == F_SET).astype(np.int64)
        decided_s = (ss_sat == F_SET).astype(np.int64)
        decided_h = (hs_sat == F_SET).astype(np.int64)
        by_stamp = decided_u | weight
        saturated = np.where(decided_u == 1, decided_s, decided_h * weight)
        value = np.where(decided_u == 1, age_ss, age_hs if weight else occ)
        value = np.where(saturated == 1, 0, value)
        keys = np.where(occ > 0, (1 << 21) | (decided_u << 20) | (by_stamp << 19)
                        | (saturated << 18) | value, 0)
        keys = [int(k) for k in keys]
        options = {}
        open_flags = (urgent == F_UNDECIDED) | (ss_sat == F_UNDECIDED) | (hs_sat == F_UNDECIDED)
        for v in np.nonzero(open_flags & (occ > 0))[0]:
            v = int(v)
            states = (int(urgent[v]), int(ss_sat[v]), int(hs_sat[v]))
            choices = [(0, 1) if s == F_UNDECIDED else (1 if s == F_SET else 0,)
                       for s in states]
            by_key = {}
            for u, s, h in product(*choices):
                key = key_value(int(occ[v]), u, s, h, int(age_ss[v]), int(age_hs[v]), weight)
                ones = set()
                for flag, bit, state in ((FLAG_URGENT, u, states[0]), (FLAG_SS_SAT, s, states[1]),
                                         (FLAG_HS_SAT, h, states[2])):
                    if state == F_UNDECIDED and bit:
                        epoch = voqs.hs_epoch[v] if flag == FLAG_HS_SAT else voqs.ss_epoch[v]
                        ones.add((v, flag, epoch))
                ones = frozenset(ones)
                by_key[key] = by_key[key] & ones if key in by_key else ones
            if len(by_key) > 1:
                options[v] = [Option(k, o) for k, o in sorted(by_key.items())]
            else:
                keys[v] = next(iter(by_key))
        return keys, options

    def _decision(self, c, outcomes_all, any_undecided, apply):
        self.stats["decisions"] += 1
        if any_undecided:
            self.stats["flag_samples_undecided"] += 1
        if all(len(outcomes) == 1 for _, outcomes in outcomes_all):
            for branch, outcomes in outcomes_all:
                result, ones = outcomes[0]
                apply(branch, result)
                self._assume(branch, ones)
            return
        self.stats["undecided_decisions"] += 1
        branches = []
        for branch, outcomes in outcomes_all:
            for result, ones in outcomes:
                child = branch.copy() if len(outcomes) > 1 else branch
                apply(child, result)
                self._assume(child, ones)
                branches.append(child)
        if not branches:
            # Only a search cut off by the limit leaves no outcome at all
            self._mismatch(c, "DECISION", "an outcome within the candidate limit",
                           "none found")
            return
        self._set_branches(branches, c)

    @staticmethod
    def _assume(branch, ones):
        for v, flag, epoch in ones:
            branch.assumed[(v, flag)] = epoch

    def _async(self, c):
        n = self.n
        voqs = self.voqs
        cfg = self.active
        urgent = voqs.urgent_states(c, self.slot, cfg.age_limit, self.age_change_slot,
                                    self.boundaries, self.window)
        marked = np.nonzero(urgent)[0]
        any_undecided = False
        masks = []
        for branch in self.branches:
            urgent_set = [0] * n
            urgent_open = [0] * n
            for v in marked:
                v = int(v)
                state = int(urgent[v])
                if state == F_UNDECIDED and branch.assumed.get((v, FLAG_URGENT)) == voqs.ss_epoch[v]:
                    state = F_SET
                if state == F_SET:
                    urgent_set[v // n] |= 1 << (v % n)
                elif state == F_UNDECIDED:
                    urgent_open[v // n] |= 1 << (v % n)
            if any(urgent_open) or branch.arb.alts:
                any_undecided = True
            masks.append((urgent_set, urgent_open))

        # A candidate that cannot lead to the map of the command two
        # boundaries on is dropped. If none can, the search runs unguided so
        # that the comparison of that command reports the mismatch.
        guided = self.observe
        while True:
            outcomes_all = []
            for branch, (urgent_set, urgent_open) in zip(self.branches, masks):
                guide = self._async_guide(branch) if guided else None
                outcomes, overflow = async_round(
                    n, branch.arb, branch.conn, branch.busy, voqs.occ, voqs.rows, self.served,
                    urgent_set, urgent_open, voqs.ss_epoch, cfg.service_cap, cfg.threshold,
                    self.max_outcomes, guide)
                if overflow:
                    self.stats["overflows"] += 1
                    if self.first_overflow is None:
                        self.first_overflow = c
                merged = {}
                results = {}
                for result, ones in outcomes:
                    key = (result[0].key(), tuple(result[1]), result[2], result[3])
                    merged.setdefault(key, result)
                    keep_minimal(results, key, ones)
                outcomes_all.append((branch, [(merged[key], ones)
                                              for key, ones in minimal_outcomes(results)]))
            if not guided or any(outcomes for _, outcomes in outcomes_all):
                break
            guided = False

        def apply(branch, result):
            arb, requests, releases, expiries = result
            branch.arb = arb
            branch.conn_req = list(requests)
            if releases:
                branch.log.add(c, CNT_RELEASES, releases)
            if expiries:
                branch.log.add(c, CNT_CAP_EXPIRIES, expiries)
        self._decision(c, outcomes_all, any_undecided, apply)

    # -------------------------------------------------------------- registers

    def _write(self, c, addr, data, strb):
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        if addr in SHADOW_INDEX:
            old = self.shadow.get(addr)
            self.shadow.set(addr, (old & ~mask) | (data & mask))
            self.shadow_line.append((c + 1, self.shadow.copy()))
            self.cfg_written = True
            # The active ENABLE of the next cycle decides, so a write in the
            # boundary cycle that clears ENABLE is checked at once (11.2)
            if not self._at(self.active_line, c + 1).enable:
                if config_legal(self.shadow, self.n):
                    if self.shadow != self.active:
                        old_len = self.active.slot_len
                        self._activate(self.shadow.copy(), c + 2)
                        # A new SLOT_LEN governs the running slot from c + 2 (3.1)
                        if (self.running and self.slot_cycle is not None
                                and self.active.slot_len != old_len
                                and self.next_boundary > c + 2):
                            self.next_boundary = max(c + 3, self.slot_cycle + self.active.slot_len)
                else:
                    self._cfg_error(c)
        elif addr == REG_COMMAND:
            value = data & mask
            if value & 1 and self.branches[0].start == START_DONE:
                self.resend = True
            if value & 2:
                self.counter_clears.append(c)
        elif addr == REG_ERR_STATUS:
            value = data & mask
            for bit in range(ERR_COUNT):
                if value >> bit & 1:
                    self.status_clears[bit].append(c)
            self._status_event(c)
        elif addr == REG_ERR_IRQ_EN:
            old = self.irq_en_line[-1][1]
            self.irq_en_line.append((c + 1, ((old & ~mask) | (data & mask)) & 0x3FF))
            self._status_event(c)

    def _cfg_error(self, c):
        # Raised by the first failing check after a shadow write only (11.3)
        if self.cfg_written:
            self.cfg_written = False
            self.log.error(c, ERR_CFG)
            self._status_event(c)

    @staticmethod
    def _at(line, cycle):
        index = bisect_right([entry[0] for entry in line], cycle)
        return line[index - 1][1]

    def _counter_values(self, branch, counter, r):
        log = branch.log if counter in BRANCH_COUNTERS else self.log
        clears = [w for w in self.counter_clears if w <= r - 1]
        last = clears[-1] if clears else None
        values = set()
        for d in range(READ_LATENCY + 1):
            seen = r - 1 - d
            if last is None:
                values.add(log.total(counter, seen) % COUNTER_MOD)
            elif counter in PORT_COUNTERS:
                # Events of the clear cycle or earlier are never counted
                high = log.total(counter, max(seen, last))
                values.add((high - log.total(counter, last)) % COUNTER_MOD)
            else:
                high = log.total(counter, seen)
                values.add((high - log.total(counter, last - d - 1)) % COUNTER_MOD)
        return values

    def _bit_values(self, branch, bit, r):
        log = branch.log if bit in BRANCH_ERRORS else self.log
        clears = [w for w in self.status_clears[bit] if w <= r - 1]
        last = clears[-1] if clears else -INF
        values = set()
        for d in range(READ_LATENCY + 1):
            values.add(int(log.raised(bit, last - d, r - 1 - d)))
        return values

    def _capture_values(self, r):
        values = set()
        cycles = [cycle for cycle, _ in self.captures]
        for d in range(READ_LATENCY + 1):
            index = bisect_right(cycles, r - 1 - d)
            if not index:
                values.add(0)
                continue
            last = cycles[index - 1]
            values.add(min((value for cycle, value in self.captures if cycle == last),
                           key=lambda value: value & 0xFF))
        return values

    def _register_values(self, branch, r, addr):
        """Set of values a read of addr in cycle r may return, and pslverr."""
        if addr == REG_ID:
            return {ID_VALUE}, 0
        if addr == REG_PARAM:
            return {self.n | (self.iterations << 8) | (TAG_W << 12)}, 0
        if addr == REG_COMMAND:
            return {0}, 0
        if addr in SHADOW_INDEX:
            return {self._at(self.shadow_line, r).get(addr)}, 0
        if addr - ACTIVE_OFFSET in SHADOW_INDEX:
            return {self._at(self.active_line, r).get(addr - ACTIVE_OFFSET)}, 0
        if addr == REG_ERR_IRQ_EN:
            return {self._at(self.irq_en_line, r)}, 0
        if addr == REG_STATUS:
            return {int(self._at(self.shadow_line, r) != self._at(self.active_line, r))}, 0
        if addr == REG_UNDERFLOW_CAPTURE:
            return self._capture_values(r), 0
        if addr == REG_ERR_STATUS:
            values = {0}
            for bit in range(ERR_COUNT):
                bits = self._bit_values(branch, bit, r)
                values = {v | (b << bit) for v in values for b in bits}
            return values, 0
        if REG_COUNTERS <= addr < REG_COUNTERS + 4 * CNT_COUNT and addr % 4 == 0:
            return self._counter_values(branch, (addr - REG_COUNTERS) // 4, r), 0
        return {0}, 1

    def _read(self, c, addr, data, slverr, line):
        results = [self._register_values(branch, c, addr) for branch in self.branches]
        oks = [data in values and slverr == err for values, err in results]

        def describe(branch):
            values, err = self._register_values(branch, c, addr)
            text = " or ".join(f"{v:#010x}" for v in sorted(values)[:8])
            return f"RD {c} {addr:#05x} {text} {err}"
        self._compare(c, "RD", oks, describe, line)

    # ---------------------------------------------------------- status events

    def _status_event(self, c):
        x = c + READ_LATENCY + 2
        if not self.irq_checks or self.irq_checks[-1] != x:
            self.irq_checks.append(x)
            self._schedule(x)

    def _irq_values(self, branch, x):
        en = self._at(self.irq_en_line, x - 1)
        values = set()
        for d in range(READ_LATENCY + 1):
            level = 0
            for bit in range(ERR_COUNT):
                if not en >> bit & 1:
                    continue
                log = branch.log if bit in BRANCH_ERRORS else self.log
                clears = [w for w in self.status_clears[bit] if w <= x - 2]
                last = clears[-1] if clears else -INF
                if log.raised(bit, last - d, x - 2 - d):
                    level = 1
                    break
            values.add(level)
        return values

    def _observed_irq(self, x):
        index = bisect_right(self.irq_cycles, x)
        return self.irq_levels[index - 1] if index else 0

    def _check_irq(self, c, events):
        for event in events:
            oks = [event.args[0] in self._irq_values(b, c) for b in self.branches]
            self._compare(c, "IRQ", oks,
                          lambda b: "irq_o " + " or ".join(map(str, sorted(self._irq_values(b, c)))),
                          event.line)
        while self.irq_checks and self.irq_checks[0] <= c:
            x = self.irq_checks.popleft()
            if x != c or events:
                continue
            observed = self._observed_irq(x)
            oks = [observed in self._irq_values(b, x) for b in self.branches]
            self._compare(x, "IRQ", oks,
                          lambda b: "irq_o " + " or ".join(map(str, sorted(self._irq_values(b, x)))),
                          f"irq_o {observed}")

    # ----------------------------------------------------------------- resync

    def _check_resync(self, c, events):
        expected_falls = self.resync_falls.pop(c, set())
        for event in events:
            i, value = event.args
            if value and c == self.run_cycle:
                self.compared["RESYNC"] = self.compared.get("RESYNC", 0) + 1
            elif value:
                self._compare(c, "RESYNC", [False] * len(self.branches),
                              lambda b: "rep_resync_o rises only in reset", event.line)
            elif i in expected_falls:
                expected_falls.discard(i)
                self.predicted.append((c, "RESYNC", i, 0))
                self.compared["RESYNC"] = self.compared.get("RESYNC", 0) + 1
            else:
                self._compare(c, "RESYNC", [False] * len(self.branches),
                              lambda b: "no rep_resync_o change", event.line)
        for i in sorted(expected_falls):
            self.predicted.append((c, "RESYNC", i, 0))
            self._compare(c, "RESYNC", [False] * len(self.branches),
                          lambda b, i=i: f"RESYNC {c} {i} 0", "no RESYNC line")

    # ------------------------------------------------------------------- end

    def _finish(self, end):
        if self.trace.end is None:
            self._mismatch(end, "END", "END line", "trace ends without END")
        if self.running and self.observe:
            observed = self._observed_irq(end)
            oks = [observed in self._irq_values(b, end) for b in self.branches]
            self._compare(end, "IRQ", oks,
                          lambda b: "irq_o " + " or ".join(map(str, sorted(self._irq_values(b, end)))),
                          f"irq_o {observed} at END")

    # --------------------------------------------------------------- results

    def read_values(self, cycle, addr):
        """Values a read of addr in cycle may return, for the first candidate."""
        return self._register_values(self.branches[0], cycle, addr)[0]

    def passed(self):
        return self.mismatch_count == 0 and not self.violations and self.trace.end is not None
