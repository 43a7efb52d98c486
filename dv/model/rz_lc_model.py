# =============================================================================
# rz_lc_model.py : cycle-level reference model of the line-card VOQ manager
# =============================================================================
"""Replays the stimulus of a line-card trace (resets, slot times, accepted
enqueue requests, grants, releases, register accesses, report handshakes and
resynchronization) and predicts every enqueue response, dequeue descriptor,
register access, pause_o, irq_o and s_enq_tready_o value cycle by cycle.
Reports are not predicted one by one, because the cycle in which a report
rises is left to the implementation. Each count report is checked instead
against the range that U(j) and SH(j) at the start of its rising cycle allow,
each head report against the head stamps of the last five cycle starts and
the head reports owed, and every report against the scheduler's own count,
the discard timing rule, the report and head bounds and the resynchronization
rules.

Where the specification leaves a point open, the model reads it as follows.

* slot_count_i holds the count of the latest SLOT line, and 0 before the first.
* A refused configuration write completes without pslverr.
* A report that rises in the cycle after the acceptance of the previous one
  may come without an RVALID line, and then rises in its acceptance cycle.
* The scheduler's own count is lowered by a grant in the cycle before the
  GRANT line, and its stale-grant margin counts the grants from the report's
  rising cycle to the cycle before its acceptance.
* A count obligation is met, or vanishes, in time when the report or the
  change that does it is made in the last cycle of the bound. A head
  obligation dropped at an output that is empty at the start of the cycle
  after the bound is dropped in time.
* The bounds run while m_rep_tready_i is high and rep_resync_i is low, and an
  obligation that stands when they start to run is timed from that cycle.
* A head report is taken as built from the latest cycle of its window whose
  head stamp it carries, and sends only the reports owed at its rising cycle.
"""

import heapq
from collections import defaultdict, deque, namedtuple

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

STAMP_W = 17
STAMP_MOD = 1 << STAMP_W
REP_COUNT_MAX = 65535
GRANT_FIFO_DEPTH = 4
RELEASE_FIFO_DEPTH = 4
CFG_SETTLE = 8
ALPHA_ONE = 7
ALPHA_MAX_CODE = 10
WORD_MASK = 0xFFFFFFFF

KIND_ARRIVAL = 0
KIND_DISCARD = 1
KIND_HEAD = 2
KIND_RESYNC = 3

REASON_NONE = 0
REASON_DISABLED = 1
REASON_NO_BUFFER = 2
REASON_SHARED_LIMIT = 3
REASON_HEADROOM_FULL = 4

REGION_MIN = 0
REGION_SHARED = 1
REGION_HEADROOM = 2

ERR_LOSSLESS_DROP = 0
ERR_UNEXPECTED_GRANT = 1
ERR_GRANT_OVERFLOW = 2
ERR_RELEASE = 3
ERR_CFG = 4
ERR_COUNT = 5

CNT_ENQUEUED = 0
CNT_DROPPED = 1
CNT_LOSSLESS_DROPS = 2
CNT_DEQUEUED = 3
CNT_FLUSHED = 4
CNT_STALE_GRANTS = 5
CNT_UNEXPECTED_GRANTS = 6
CNT_GRANT_OVERFLOWS = 7
CNT_RELEASE_ERRORS = 8
CNT_PAUSE_ASSERTIONS = 9
CNT_CFG_ERRORS = 10
COUNTER_COUNT = 11

# register map, byte addresses
REG_ID = 0x000
REG_PARAM = 0x004
REG_CTRL = 0x008
REG_COMMAND = 0x00C
REG_SHARED_SIZE = 0x010
REG_FLUSH = 0x014
REG_STATUS = 0x018
REG_FREE_CELLS = 0x01C
REG_SHARED_USED = 0x020
REG_PG_INDEX = 0x024
REG_PG_MIN = 0x028
REG_PG_SHARED = 0x02C
REG_PG_HEADROOM = 0x030
REG_QUEUE_INDEX = 0x034
REG_QUEUE_LENGTH = 0x038
REG_ERR_STATUS = 0x080
REG_ERR_IRQ_EN = 0x084
REG_CLASS_BASE = 0x100
REG_COUNTER_BASE = 0x200
REG_CLASS_DROP_BASE = 0x280
CLASS_STRIDE = 16
CLASS_CTRL_OFFSET = 0
CLASS_MIN_OFFSET = 4
CLASS_HEADROOM_OFFSET = 8
CLASS_XON_OFFSET = 12

LC_ID_VALUE = 0x4C430100

BUILDS = {
    "large": (64, 8, 8, 8192),
    "small": (16, 8, 4, 1024),
    "formal": (2, 2, 2, 8),
}

# -----------------------------------------------------------------------------
# Trace reading
# -----------------------------------------------------------------------------

Event = namedtuple("Event", "cycle kind args line")

# field kinds: d decimal, x hex (0x optional), b 0 or 1
FIELDS = {
    "RST": "b",
    "SLOT": "d",
    "ENQ": "ddd",
    "RSP": "bdd",
    "GRANT": "d",
    "DEQ": "dddddb",
    "REL": "d",
    "REP": "x",
    "RVALID": "x",
    "RTREADY": "b",
    "RESYNC": "b",
    "PAUSE": "x",
    "APBW": "xxxb",
    "APBR": "xxb",
    "IRQ": "b",
    "ETREADY": "b",
    "END": "",
}


class TraceError(Exception):
    pass


class Params:
    def __init__(self, n_outputs, n_classes, n_sources, cells):
        for name, value in (("N_OUTPUTS", n_outputs), ("N_CLASSES", n_classes),
                            ("N_SOURCES", n_sources), ("CELLS", cells)):
            if value < 1 or value & (value - 1):
                raise TraceError(f"{name} {value} is not a power of two")
        if n_outputs > 256 or n_classes > 8:
            raise TraceError("N_OUTPUTS above 256 or N_CLASSES above 8")
        self.n_outputs = n_outputs
        self.n_classes = n_classes
        self.n_sources = n_sources
        self.cells = cells
        self.n_pgs = n_sources * n_classes
        self.n_queues = n_outputs * n_classes
        self.addr_w = (cells - 1).bit_length()
        self.cnt_mask = (1 << (self.addr_w + 1)) - 1
        self.report_bound = 2 * n_outputs + 8
        self.head_bound = 2 * n_outputs + 16

    def __repr__(self):
        return (f"N_OUTPUTS {self.n_outputs}, N_CLASSES {self.n_classes}, "
                f"N_SOURCES {self.n_sources}, CELLS {self.cells}")


class Trace:
    def __init__(self, params, events, end):
        self.params = params
        self.events = events
        self.end = end
        self.by_cycle = defaultdict(list)
        for event in events:
            self.by_cycle[event.cycle].append(event)


def _fields(words, kinds, number):
    try:
        values = [int(word, 16) if kind == "x" else int(word, 10)
                  for word, kind in zip(words, kinds)]
    except ValueError:
        values = [-1]
    if min(values, default=0) < 0 or any(kind == "b" and value > 1
                                          for value, kind in zip(values, kinds)):
        raise TraceError(f"line {number}: bad field in '{' '.join(words)}'")
    return values


def parse_lines(lines, params=None):
    """Parse trace lines. A PARAM first line overrides params."""
    events = []
    end = None
    last = 0
    for number, raw in enumerate(lines, 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        kind = words[0]
        if kind == "PARAM":
            if events or end is not None or len(words) != 5:
                raise TraceError(f"line {number}: PARAM must be the first line, "
                                 "with four fields")
            params = Params(*_fields(words[1:], "dddd", number))
            continue
        if end is not None:
            raise TraceError(f"line {number}: line after END")
        kinds = FIELDS.get(kind)
        if kinds is None or len(words) != 2 + len(kinds):
            raise TraceError(f"line {number}: unparsed line '{' '.join(words)}'")
        cycle, *args = _fields(words[1:], "d" + kinds, number)
        if cycle < last:
            raise TraceError(f"line {number}: cycle {cycle} goes back in time")
        last = cycle
        if kind == "END":
            end = cycle
            continue
        events.append(Event(cycle, kind, tuple(args), number))
    if params is None:
        raise TraceError("no PARAM line and no build parameters given")
    if not events:
        raise TraceError("empty trace")
    if end is None:
        raise TraceError("no END line")
    return Trace(params, events, end)


def read_trace(path, params=None):
    with open(path, encoding="utf-8") as handle:
        return parse_lines(handle.read().splitlines(), params)


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def stamp_older(a, b):
    diff = (b - a) % STAMP_MOD
    return 1 <= diff <= (1 << (STAMP_W - 1)) - 1


def oldest_stamp(stamps):
    best = None
    for stamp in stamps:
        if best is None or stamp_older(stamp, best):
            best = stamp
    return best


def threshold(alpha_code, shared_size, shared_used):
    free = max(shared_size - shared_used, 0)
    shift = alpha_code - ALPHA_ONE
    return free << shift if shift >= 0 else free >> -shift


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def report_fields(data):
    return data >> 29 & 7, data >> 25 & 0xF, data >> 17 & 0xFF, data & (STAMP_MOD - 1)


Mismatch = namedtuple("Mismatch", "cycle kind text")


class HeadOwed:
    def __init__(self, owed, state, rise):
        self.owed = owed
        self.state = state
        self.rise = rise
        self.live = True
        self.late = False

    def __lt__(self, other):
        return self.owed < other.owed
Open = namedtuple("Open", "rise data")


class ClassConfig:
    def __init__(self):
        self.lossless = 0
        self.strict = 0
        self.alpha = ALPHA_ONE
        self.weight = 1
        self.min = 0
        self.headroom = 0
        self.xon = 0

    def copy(self):
        other = ClassConfig()
        other.__dict__.update(self.__dict__)
        return other


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

READ_ONLY = {"ID", "PARAM", "STATUS", "FREE_CELLS", "SHARED_USED", "PG_MIN", "PG_SHARED",
             "PG_HEADROOM", "QUEUE_LENGTH", "COUNTER", "CLASS_DROPS"}
FIXED_REGISTERS = {
    REG_ID: "ID", REG_PARAM: "PARAM", REG_CTRL: "CTRL", REG_COMMAND: "COMMAND",
    REG_SHARED_SIZE: "SHARED_SIZE", REG_FLUSH: "FLUSH", REG_STATUS: "STATUS",
    REG_FREE_CELLS: "FREE_CELLS", REG_SHARED_USED: "SHARED_USED", REG_PG_INDEX: "PG_INDEX",
    REG_PG_MIN: "PG_MIN", REG_PG_SHARED: "PG_SHARED", REG_PG_HEADROOM: "PG_HEADROOM",
    REG_QUEUE_INDEX: "QUEUE_INDEX", REG_QUEUE_LENGTH: "QUEUE_LENGTH",
    REG_ERR_STATUS: "ERR_STATUS", REG_ERR_IRQ_EN: "ERR_IRQ_EN",
}
CLASS_REGISTERS = {CLASS_CTRL_OFFSET: "CLASS_CTRL", CLASS_MIN_OFFSET: "CLASS_MIN",
                   CLASS_HEADROOM_OFFSET: "CLASS_HEADROOM", CLASS_XON_OFFSET: "CLASS_XON"}
LEVELS = ("ETREADY", "PAUSE", "IRQ")
LEVEL_KEYS = {name: name + " cycles" for name in LEVELS}


class Model:
    def __init__(self, trace, keep=20):
        self.trace = trace
        self.p = trace.params
        self.keep = keep
        self.mismatches = []
        self.mismatch_count = 0
        self.checked = defaultdict(int)
        self.responses = []
        self.descriptors = []
        self.figures = {"count latency max": 0, "head latency max": 0, "head reports": 0}
        self._reset_state()

    def _mismatch(self, cycle, kind, text):
        self.mismatch_count += 1
        if len(self.mismatches) < self.keep:
            self.mismatches.append(Mismatch(cycle, kind, text))

    def passed(self):
        return self.mismatch_count == 0

    # -------------------------------------------------------------------------
    # Reset state
    # -------------------------------------------------------------------------

    def _reset_state(self):
        p = self.p
        self.enable = 0
        self.shared_size = p.cells
        self.classes = [ClassConfig() for _ in range(p.n_classes)]
        self.err_status = 0
        self.err_irq_en = 0
        self.pg_index = 0
        self.queue_index = 0
        self.counters = [0] * COUNTER_COUNT
        self.class_drops = [0] * p.n_classes

        self.minc = [0] * p.n_pgs
        self.shc = [0] * p.n_pgs
        self.hrc = [0] * p.n_pgs
        self.shared_used = 0
        self.free = p.cells
        self.bump = 0
        self.free_fifo = deque()
        self.owned = set()
        self.release_fifo = []

        self.queues = [deque() for _ in range(p.n_queues)]
        self.q_out = [0] * p.n_outputs
        self.g_out = [0] * p.n_outputs
        self.sh = [0] * p.n_outputs
        self.ptr = [0] * p.n_outputs
        self.credit = [0] * p.n_outputs

        self.grant_fifo = []
        self.enq_pipe = []
        self.decided = []
        self.deq_pipe = []
        self.deq_out = {}
        self.flush_busy = False
        self.flush_output = None
        self.flush_counts = None
        self.flush_targets = None
        self.settle_until = -1
        self.pause = 0
        self.irq = 0
        self.dirty = True
        self.lossless_pgs = []
        self.reserved = 0
        self.future = defaultdict(list)
        self.phase_start = None

        # report side
        self.sched = [0] * p.n_outputs
        self.open_report = None
        self.last_accept = None
        self.head_owed = {}
        self.head_owed_last = {}
        self.head_rise_last = {}
        self.commit_last = {}
        self.nonempty_start = ()
        self.resync_owed = None
        self.resync_done = False
        self.resync_open = False
        self.grant_cycles = defaultdict(list)
        self.flush_cycles = defaultdict(list)
        self.pending_arrival = None
        self.start_values = {}
        self.touched = set()
        self.head_changed = set()
        self.bound_live = False
        self.count_sum = {}
        self.count_sign = {}
        self.count_owed = {}
        self.deadlines = []
        self.head_log = {}

    # -------------------------------------------------------------------------
    # Derived values
    # -------------------------------------------------------------------------

    def reservations(self):
        total = 0
        nc = self.p.n_classes
        for pg in range(self.p.n_pgs):
            cls = self.classes[pg % nc]
            total += max(cls.min - self.minc[pg], 0)
            if cls.lossless:
                total += max(cls.headroom - self.hrc[pg], 0)
        return total

    def pg_reservation(self, pg):
        cls = self.classes[pg % self.p.n_classes]
        total = max(cls.min - self.minc[pg], 0)
        if cls.lossless:
            total += max(cls.headroom - self.hrc[pg], 0)
        return total

    def threshold_of(self, cls):
        return threshold(cls.alpha, self.shared_size, self.shared_used)

    def u_of(self, j):
        return max(self.q_out[j] - self.g_out[j], 0)

    def head_stamps(self, j):
        nc = self.p.n_classes
        return [self.queues[j * nc + c][0][1] for c in range(nc) if self.queues[j * nc + c]]

    def reservation_ok(self, classes, shared_size):
        reserved = sum(c.min for c in classes) + sum(c.headroom for c in classes if c.lossless)
        return self.p.n_sources * reserved + shared_size <= self.p.cells

    def next_pause(self):
        if not self.dirty:
            return self.pause
        vector = 0
        nc = self.p.n_classes
        room = self.shared_used < self.shared_size and self.free > self.reserved
        thresholds = {}
        for pg in self.lossless_pgs:
            cls = self.classes[pg % nc]
            t = thresholds.get(cls)
            if t is None:
                t = thresholds[cls] = self.threshold_of(cls)
            minc, shc, hrc = self.minc[pg], self.shc[pg], self.hrc[pg]
            xoff = hrc > 0 or (minc >= cls.min and (shc >= t or not room))
            xon = hrc == 0 and (minc < cls.min or (shc + cls.xon <= t and room))
            if xoff:
                vector |= 1 << pg
            elif not xon:
                vector |= self.pause & (1 << pg)
        return vector

    # -------------------------------------------------------------------------
    # Admission, free list, departures
    # -------------------------------------------------------------------------

    def admit(self, cls_index, source):
        cls = self.classes[cls_index]
        pg = source * self.p.n_classes + cls_index
        if not self.enable:
            return REASON_DISABLED, None
        if self.free == 0:
            return REASON_NO_BUFFER, None
        if self.minc[pg] < cls.min:
            return REASON_NONE, REGION_MIN
        if (self.shc[pg] < self.threshold_of(cls) and self.shared_used < self.shared_size
                and self.free > self.reserved):
            return REASON_NONE, REGION_SHARED
        if cls.lossless and self.hrc[pg] < cls.headroom:
            return REASON_NONE, REGION_HEADROOM
        return (REASON_HEADROOM_FULL if cls.lossless else REASON_SHARED_LIMIT), None

    def _class_change(self):
        nc = self.p.n_classes
        self.lossless_pgs = [pg for pg in range(self.p.n_pgs)
                             if self.classes[pg % nc].lossless]
        self.reserved = self.reservations()

    def opens_settle(self, addr):
        decoded = self.decode(addr)
        return decoded is not None and (decoded[0] == "SHARED_SIZE"
                                        or decoded[0].startswith("CLASS_"))

    def allocate(self):
        if self.bump < self.p.cells:
            self.bump += 1
            return self.bump - 1
        return self.free_fifo.popleft()

    def depart(self, pg):
        self.reserved -= self.pg_reservation(pg)
        if self.hrc[pg] > 0:
            self.hrc[pg] -= 1
        elif self.shc[pg] > 0:
            self.shc[pg] -= 1
            self.shared_used -= 1
        else:
            self.minc[pg] -= 1
        self.reserved += self.pg_reservation(pg)

    # -------------------------------------------------------------------------
    # Class selection
    # -------------------------------------------------------------------------

    def select_class(self, j):
        nc = self.p.n_classes
        nonempty = [bool(self.queues[j * nc + c]) for c in range(nc)]
        for c in reversed(range(nc)):
            if nonempty[c] and self.classes[c].strict:
                return c
        for step in range(nc):
            c = (self.ptr[j] + step) % nc
            if nonempty[c] and not self.classes[c].strict:
                credit = self.credit[j] + 1 if c == self.ptr[j] else 1
                if credit >= self.classes[c].weight:
                    self.ptr[j] = (c + 1) % nc
                    self.credit[j] = 0
                else:
                    self.ptr[j] = c
                    self.credit[j] = credit
                return c
        return None

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    def decode(self, addr):
        p = self.p
        if addr & 3:
            return None
        if addr in FIXED_REGISTERS:
            return FIXED_REGISTERS[addr], 0
        if REG_CLASS_BASE <= addr < REG_CLASS_BASE + CLASS_STRIDE * p.n_classes:
            offset = (addr - REG_CLASS_BASE) % CLASS_STRIDE
            return CLASS_REGISTERS[offset], (addr - REG_CLASS_BASE) // CLASS_STRIDE
        if REG_COUNTER_BASE <= addr < REG_COUNTER_BASE + 4 * COUNTER_COUNT:
            return "COUNTER", (addr - REG_COUNTER_BASE) // 4
        if REG_CLASS_DROP_BASE <= addr < REG_CLASS_DROP_BASE + 4 * p.n_classes:
            return "CLASS_DROPS", (addr - REG_CLASS_DROP_BASE) // 4
        return None

    def read_register(self, name, index):
        p = self.p
        cls = self.classes[index] if name.startswith("CLASS_") else None
        values = {
            "ID": lambda: LC_ID_VALUE,
            "PARAM": lambda: (p.n_outputs & 0xFF | p.n_classes << 8 | p.n_sources << 16
                              | p.addr_w << 24),
            "CTRL": lambda: self.enable,
            "COMMAND": lambda: 0,
            "FLUSH": lambda: 0,
            "SHARED_SIZE": lambda: self.shared_size,
            "STATUS": lambda: int(self.flush_busy),
            "FREE_CELLS": lambda: self.free,
            "SHARED_USED": lambda: self.shared_used,
            "PG_INDEX": lambda: self.pg_index,
            "PG_MIN": lambda: self.minc[self.pg_index],
            "PG_SHARED": lambda: self.shc[self.pg_index],
            "PG_HEADROOM": lambda: self.hrc[self.pg_index],
            "QUEUE_INDEX": lambda: self.queue_index,
            "QUEUE_LENGTH": lambda: len(self.queues[self.queue_index]),
            "ERR_STATUS": lambda: self.err_status,
            "ERR_IRQ_EN": lambda: self.err_irq_en,
            "CLASS_CTRL": lambda: cls.lossless | cls.strict << 1 | cls.alpha << 4 | cls.weight << 8,
            "CLASS_MIN": lambda: cls.min,
            "CLASS_HEADROOM": lambda: cls.headroom,
            "CLASS_XON": lambda: cls.xon,
            "COUNTER": lambda: self.counters[index],
            "CLASS_DROPS": lambda: self.class_drops[index % p.n_classes],
        }
        return values[name]()

    def write_register(self, t, addr, data, strb):
        """Apply a write at the end of cycle t and return its pslverr."""
        p = self.p
        decoded = self.decode(addr)
        if decoded is None or decoded[0] in READ_ONLY:
            return 1
        name, index = decoded
        mask = strobe_mask(strb)
        merged = (self.read_register(name, index) & ~mask | data & mask) & WORD_MASK
        taken = data & mask
        self.dirty = True

        # configuration checked against the reservation rules
        if name == "SHARED_SIZE" or name.startswith("CLASS_"):
            classes = [c.copy() for c in self.classes]
            shared_size = self.shared_size
            if name == "SHARED_SIZE":
                shared_size = merged & p.cnt_mask
            else:
                cls = classes[index]
                if name == "CLASS_CTRL":
                    cls.lossless = merged & 1
                    cls.strict = merged >> 1 & 1
                    cls.alpha = merged >> 4 & 0xF
                    cls.weight = merged >> 8 & 0xFF
                elif name == "CLASS_MIN":
                    cls.min = merged & p.cnt_mask
                elif name == "CLASS_HEADROOM":
                    cls.headroom = merged & p.cnt_mask
                else:
                    cls.xon = merged & p.cnt_mask
            legal = (self.reservation_ok(classes, shared_size)
                     and all(c.alpha <= ALPHA_MAX_CODE and c.weight >= 1 for c in classes))
            if legal:
                self.classes = classes
                self.shared_size = shared_size
                self._class_change()
            else:
                self.future[t + 1].append(("error", CNT_CFG_ERRORS, ERR_CFG))
            return 0

        if name == "CTRL":
            self.enable = merged & 1
        elif name == "COMMAND":
            if taken & 1:
                self.clear_counters = True
        elif name == "FLUSH":
            output, cls, whole = taken & 0xFF, taken >> 8 & 7, taken >> 12 & 1
            if self.flush_busy or output >= p.n_outputs or (not whole and cls >= p.n_classes):
                self.future[t + 1].append(("error", CNT_CFG_ERRORS, ERR_CFG))
            else:
                self.flush_busy = True
                self.flush_output = output
                self.flush_targets = list(range(p.n_classes)) if whole else [cls]
                self.flush_counts = None
        elif name == "PG_INDEX":
            self.pg_index = merged & (p.n_pgs - 1)
        elif name == "QUEUE_INDEX":
            self.queue_index = merged & (p.n_queues - 1)
        elif name == "ERR_STATUS":
            self.err_clear |= taken & ((1 << ERR_COUNT) - 1)
        elif name == "ERR_IRQ_EN":
            self.err_irq_en = merged & ((1 << ERR_COUNT) - 1)
        return 0

    # -------------------------------------------------------------------------
    # Replay
    # -------------------------------------------------------------------------

    def run(self):
        trace = self.trace
        levels = {"RST": 0, "RESYNC": 0, "RTREADY": 0, "ETREADY": 0, "PAUSE": 0, "IRQ": 0}
        self.slot_count = 0
        self.slot_cycles = set()
        self.mismatch_run = {}
        for t in range(trace.end + 1):
            events = trace.by_cycle.get(t, ())
            for event in events:
                if event.kind in levels:
                    levels[event.kind] = event.args[0]
                elif event.kind == "SLOT":
                    self.slot_count = event.args[0] % STAMP_MOD
                    self.slot_cycles.add(t)
            kinds = defaultdict(list)
            for event in events:
                kinds[event.kind].append(event)
            if levels["RST"]:
                if self.phase_start is None:
                    self.phase_start = t
                self._cycle(t, kinds, levels)
            else:
                self._reset_cycle(t, kinds, levels)
        self._finish(trace.end, levels)
        return self

    def _compare_level(self, t, name, predicted, seen):
        self.checked[LEVEL_KEYS[name]] += 1
        if predicted != seen:
            if self.mismatch_run.get(name) != t - 1:
                self._mismatch(t, name, f"{name} {seen:#x}, model {predicted:#x}")
            self.mismatch_run[name] = t

    def _reset_cycle(self, t, kinds, levels):
        for name in LEVELS:
            self._compare_level(t, name, 0, levels[name])
        for kind in ("ENQ", "RSP", "DEQ", "REL", "REP", "RVALID"):
            for event in kinds[kind]:
                self._mismatch(t, kind, f"{kind} line {event.line} while rst_ni is low")
        for event in kinds["APBR"]:
            self.checked["APBR"] += 1
            if event.args[1:] != (0, 0):
                self._mismatch(t, "APBR", f"read in reset gave {event.args[1]:#x} "
                                          f"slverr {event.args[2]}, model 0 slverr 0")
        for event in kinds["APBW"]:
            self.checked["APBW"] += 1
            if event.args[3]:
                self._mismatch(t, "APBW", "write in reset gave pslverr 1, model 0")
        self._reset_state()

    # -------------------------------------------------------------------------
    # One cycle with rst_ni high
    # -------------------------------------------------------------------------

    def _cycle(self, t, kinds, levels):
        p = self.p
        nc = p.n_classes
        enq_phase = (t - self.phase_start) % 2 == 0
        counts = []
        errors = 0
        self.err_clear = 0
        self.clear_counters = False
        self.class_drop = None

        # settle window, decoded from the setup phase of the write
        for event in kinds["APBW"]:
            if self.opens_settle(event.args[0]):
                self.settle_until = t + CFG_SETTLE
        settling = t <= self.settle_until
        self._bound_start(t, levels)

        # level outputs of this cycle
        tready = int(enq_phase and not settling)
        self._compare_level(t, "ETREADY", tready, levels["ETREADY"])
        self._compare_level(t, "PAUSE", self.pause, levels["PAUSE"])
        self._compare_level(t, "IRQ", self.irq, levels["IRQ"])

        # reads and start-of-cycle decisions
        for event in kinds["APBR"]:
            addr, data, slverr = event.args
            decoded = self.decode(addr)
            want = (0, 1) if decoded is None else (self.read_register(*decoded) & WORD_MASK, 0)
            self.checked["APBR"] += 1
            if (data, slverr) != want:
                self._mismatch(t, "APBR", f"read {addr:#05x} gave {data:#x} slverr {slverr}, "
                                          f"model {want[0]:#x} slverr {want[1]}")
        if settling:
            pause = self.pause
        else:
            pause = self.next_pause()
            self.dirty = False
        irq = int(bool(self.err_status & self.err_irq_en))
        self.start_values = {}
        for event in kinds["RVALID"] + kinds["REP"]:
            j = report_fields(event.args[0])[2]
            if j < p.n_outputs:
                self.start_values[j] = (self.u_of(j), self.sh[j])
        if any(report_fields(event.args[0])[0] == KIND_RESYNC for event in kinds["REP"]):
            self.nonempty_start = [j for j in range(p.n_outputs) if self.q_out[j]]

        if self.flush_busy and self.flush_counts is None:
            j = self.flush_output
            self.flush_counts = {c: len(self.queues[j * nc + c]) for c in self.flush_targets}
        if self.enq_pipe and self.enq_pipe[0][0] == t - 1:
            request = self.enq_pipe.pop(0)
            self.decided.append(request + self.admit(request[2], request[3]))
        for entry in self.deq_pipe:
            if entry[0] == t - 1:
                if entry[1] == "grant":
                    entry[3] = self.select_class(entry[2])
                else:
                    entry[3] = next((c for c in range(nc) if self.flush_counts
                                     and self.flush_counts.get(c, 0) > 0), None)

        pushed = None
        for event in kinds["GRANT"]:
            j = event.args[0]
            self.checked["GRANT"] += 1
            if j >= p.n_outputs:
                self._mismatch(t, "GRANT", f"grant to output {j} out of range")
                continue
            self.grant_cycles[j].append(t)
            if self.sh[j] == 0:
                counts.append(CNT_UNEXPECTED_GRANTS)
                errors |= 1 << ERR_UNEXPECTED_GRANT
            elif len(self.grant_fifo) >= GRANT_FIFO_DEPTH:
                counts.append(CNT_GRANT_OVERFLOWS)
                errors |= 1 << ERR_GRANT_OVERFLOW
                self.sh[j] -= 1
            else:
                pushed = j
                self.sh[j] -= 1
            self.touched.add(j)

        release = None
        if not enq_phase:
            if self.grant_fifo:
                self.deq_pipe.append([t, "grant", self.grant_fifo.pop(0), None])
            elif self.flush_busy:
                self.deq_pipe.append([t, "flush", self.flush_output, None])
            if self.release_fifo:
                release = self.release_fifo.pop(0)
        if kinds["REL"] and len(self.release_fifo) + (release is not None) >= RELEASE_FIFO_DEPTH:
            self._mismatch(t, "REL", "release accepted while the release FIFO is full")

        # enqueue commit and response (A + 2)
        predicted = None
        if self.decided and self.decided[0][0] == t - 2:
            _, j, c, source, stamp, reason, region = self.decided.pop(0)
            pg = source * nc + c
            if region is None:
                predicted = (1, reason, None)
                counts.append(CNT_DROPPED)
                self.class_drop = c
                if self.classes[c].lossless and reason in (REASON_NO_BUFFER,
                                                           REASON_HEADROOM_FULL):
                    counts.append(CNT_LOSSLESS_DROPS)
                    errors |= 1 << ERR_LOSSLESS_DROP
            else:
                addr = self.allocate()
                predicted = (0, REASON_NONE, addr)
                counts.append(CNT_ENQUEUED)
                self.reserved -= self.pg_reservation(pg)
                [self.minc, self.shc, self.hrc][region][pg] += 1
                self.reserved += self.pg_reservation(pg)
                if region == REGION_SHARED:
                    self.shared_used += 1
                self.free -= 1
                queue = self.queues[j * nc + c]
                if not queue:
                    self.head_changed.add(j)
                queue.append((addr, stamp, source))
                self.q_out[j] += 1
                self.touched.add(j)
                self.dirty = True
        self._compare_response(t, predicted, kinds["RSP"])

        # dequeue commit (P + 2) and descriptor (P + 3)
        for entry in [e for e in self.deq_pipe if e[0] == t - 2]:
            self.deq_pipe.remove(entry)
            self._commit_dequeue(t, entry, counts)
        self._compare_descriptor(t, self.deq_out.pop(t, None), kinds["DEQ"])

        # release check
        if release is not None:
            if release in self.owned:
                self.owned.discard(release)
                self.free_fifo.append(release)
                self.free += 1
                self.dirty = True
            else:
                counts.append(CNT_RELEASE_ERRORS)
                errors |= 1 << ERR_RELEASE
        for event in kinds["REL"]:
            self.checked["REL"] += 1
            if event.args[0] >= p.cells:
                self._mismatch(t, "REL", f"release address {event.args[0]} out of range")
            self.release_fifo.append(event.args[0] % p.cells)

        # accepted requests
        for event in kinds["ENQ"]:
            output, c, source = event.args
            self.checked["ENQ"] += 1
            if not tready:
                self._mismatch(t, "ENQ", "request accepted while the model holds tready low")
            if output >= p.n_outputs or c >= nc or source >= p.n_sources:
                self._mismatch(t, "ENQ", f"request fields out of range {event.args}")
                continue
            self.enq_pipe.append((t, output, c, source, self.slot_count))

        if pushed is not None:
            self.grant_fifo.append(pushed)
            self.g_out[pushed] += 1

        # reports
        self._reports(t, kinds, levels)

        # end of a flush
        if self.flush_busy and all(v == 0 for v in self.flush_counts.values()):
            self.flush_busy = False
            self.flush_counts = None

        # register writes
        for event in kinds["APBW"]:
            addr, data, strb, slverr = event.args
            want = self.write_register(t, addr, data, strb)
            self.checked["APBW"] += 1
            if slverr != want:
                self._mismatch(t, "APBW", f"write {addr:#05x} gave pslverr {slverr}, "
                                          f"model {want}")

        # counters, error status, irq_o and pause_o
        for item in self.future.pop(t, ()):
            counts.append(item[1])
            if item[2] is not None:
                errors |= 1 << item[2]
        rising = pause & ~self.pause
        for _ in range(bin(rising).count("1")):
            self.future[t + 1].append(("pause", CNT_PAUSE_ASSERTIONS, None))
        for index in counts:
            self.counters[index] = (self.counters[index] + 1) & WORD_MASK
        if self.class_drop is not None:
            self.class_drops[self.class_drop] = (self.class_drops[self.class_drop] + 1) & WORD_MASK
        if self.clear_counters:
            self.counters = [0] * COUNTER_COUNT
            self.class_drops = [0] * nc
        self.irq = irq
        self.err_status = self.err_status & ~self.err_clear | errors
        self.pause = pause

    def _commit_dequeue(self, t, entry, counts):
        p = self.p
        nc = p.n_classes
        _, kind, j, c = entry
        if kind == "grant":
            self.g_out[j] -= 1
            if c is None:
                counts.append(CNT_STALE_GRANTS)
                return
            counts.append(CNT_DEQUEUED)
            self.touched.add(j)
        elif c is None:
            return
        else:
            counts.append(CNT_FLUSHED)
        addr, stamp, source = self.queues[j * nc + c].popleft()
        self.q_out[j] -= 1
        self.touched.add(j)
        self.head_changed.add(j)
        self.owned.add(addr)
        self.depart(source * nc + c)
        self.dirty = True
        if self.flush_busy and j == self.flush_output and self.flush_counts.get(c, 0) > 0:
            self.flush_counts[c] -= 1
        self.deq_out[t + 1] = (addr, j, c, source, stamp, int(kind == "flush"))
        if kind == "flush":
            self.flush_cycles[j].append(t)
        self.commit_last[j] = t
        if self.q_out[j]:
            self._owe_head(j, HeadOwed(t + 2, t + 1, 0))

    def _compare_response(self, t, predicted, seen):
        if predicted is not None:
            self.responses.append((t,) + predicted)
        if predicted is None and not seen:
            return
        self.checked["RSP"] += 1
        if predicted is None:
            self._mismatch(t, "RSP", f"response {seen[0].args} with no request in A - 2")
        elif not seen:
            self._mismatch(t, "RSP", f"no response, model {predicted}")
        else:
            drop, reason, addr = seen[0].args
            if (drop, reason) != predicted[:2] or (not drop and addr != predicted[2]):
                self._mismatch(t, "RSP", f"response drop {drop} reason {reason} address {addr}, "
                                         f"model drop {predicted[0]} reason {predicted[1]} "
                                         f"address {predicted[2]}")

    def _compare_descriptor(self, t, predicted, seen):
        if predicted is not None:
            self.descriptors.append((t,) + predicted)
        if predicted is None and not seen:
            return
        self.checked["DEQ"] += 1
        if predicted is None:
            self._mismatch(t, "DEQ", f"descriptor {seen[0].args} the model does not give")
        elif not seen:
            self._mismatch(t, "DEQ", f"no descriptor, model {predicted}")
        elif seen[0].args != predicted:
            self._mismatch(t, "DEQ", f"descriptor {seen[0].args}, model {predicted}")

    # -------------------------------------------------------------------------
    # Reports
    # -------------------------------------------------------------------------

    def _reports(self, t, kinds, levels):
        p = self.p
        resync = levels["RESYNC"]
        if resync and self.resync_owed is None and not self.resync_done \
                and not self.resync_open:
            self.resync_owed = t
        if not resync:
            self.resync_done = False

        # rising reports, checked against the start of the cycle
        rise = kinds["RVALID"][0] if kinds["RVALID"] else None
        accept = kinds["REP"][0] if kinds["REP"] else None
        if len(kinds["RVALID"]) > 1 or len(kinds["REP"]) > 1:
            self._mismatch(t, "REP", "more than one report line of a kind in one cycle")
        if rise is None and accept is not None and self.open_report is None \
                and self.last_accept == t - 1:
            rise = accept
        if rise is not None:
            self._check_rise(t, rise.args[0])
        elif self.resync_owed is not None and self.resync_owed < t and self.open_report is None:
            self._mismatch(t, "REP", f"resync report owed since cycle {self.resync_owed} "
                                     "does not rise")
            self.resync_owed = t

        # scheduler's own count: discard, serve of the next cycle's grant, then arrival
        if accept is not None:
            self._accept(t, accept.args[0], levels)
        for event in self.trace.by_cycle.get(t + 1, ()):
            if event.kind == "GRANT" and event.args[0] < p.n_outputs:
                j = event.args[0]
                self.sched[j] = max(self.sched[j] - 1, 0)
        if accept is not None and self.pending_arrival is not None:
            j, count = self.pending_arrival
            self.sched[j] = min(self.sched[j] + count, REP_COUNT_MAX)

        # head reports dropped at an empty output
        for j in self.head_changed:
            if not self.q_out[j] and j in self.head_owed:
                self._drop_head(t, j)

        # report bounds, count obligations on the outputs whose U or SH changed
        if self.bound_live:
            for j in self.touched:
                self._count_update(t, j)
            while self.deadlines and self.deadlines[0][0] <= t:
                _, kind, j, item = heapq.heappop(self.deadlines)
                if kind == "count":
                    self._count_deadline(t, j, item)
                elif item.live and not item.late:
                    item.late = True
                    self._mismatch(t, "REP", f"head report for output {j} owed from cycle "
                                             f"{item.owed} not sent by cycle {t}")
        self.touched.clear()

        # head stamps for the start of the next cycle
        for j in self.head_changed:
            log = self.head_log.setdefault(j, [])
            log.append((t + 1, self._head_values(j)))
            while len(log) > 1 and log[1][0] <= t - 3:
                log.pop(0)
        self.head_changed.clear()

    # -------------------------------------------------------------------------
    # Report bounds
    # -------------------------------------------------------------------------
    # A count obligation [c, target] of output j is met once the counts of its
    # kind accepted for j reach target. It starts as their sum before c plus
    # |D| at the start of c, and the start of every later cycle cuts it to
    # that sum plus the |D| then standing. Every obligation with a target at or
    # above the new one is merged into the oldest of them, which is due first.

    def _bound_start(self, t, levels):
        live = bool(levels["RTREADY"] and not levels["RESYNC"])
        if live == self.bound_live:
            return
        self.bound_live = live
        self.count_sum.clear()
        self.count_sign.clear()
        self.count_owed.clear()
        self.deadlines.clear()
        if not live:
            return
        for j in range(self.p.n_outputs):
            self._count_update(t - 1, j)
        for j, owed in self.head_owed.items():
            for item in owed:
                self._head_deadline(j, item, max(item.owed, t))

    def _count_update(self, t, j):
        d = self.u_of(j) - self.sh[j]
        sign = (d > 0) - (d < 0)
        owed = self.count_owed.setdefault(j, deque())
        reported = self.count_sum.setdefault(j, [0, 0])[self.count_sign.get(j, 0) < 0]
        while owed and owed[0][1] <= reported:
            self.figures["count latency max"] = max(self.figures["count latency max"],
                                                    t - owed[0][0])
            owed.popleft()
        if sign != self.count_sign.get(j, 0):
            owed.clear()
            self.count_sign[j] = sign
        if not sign:
            return

        # cut to the difference standing at the start of t + 1
        target = self.count_sum[j][sign < 0] + abs(d)
        since = None
        while owed and owed[-1][1] >= target:
            since = owed.pop()[0]
        if since is None:
            since = t + 1
            heapq.heappush(self.deadlines, (t + 1 + self.p.report_bound, "count", j, t + 1))
        owed.append([since, target])

    def _count_deadline(self, t, j, since):
        owed = self.count_owed.get(j)
        if not owed or owed[0][0] > since:
            return
        self._mismatch(t, "REP", f"output {j}: U {self.u_of(j)} and SH {self.sh[j]}, the "
                                 f"difference of cycle {since} with no report by cycle {t}")
        while owed and owed[0][0] <= since:
            owed.popleft()

    # A head obligation is owed from cycle owed, and only a report rising from
    # then on sends it. A dequeue's is sent by a report built from the start of
    # cycle state or later, a resync's by any report rising in cycle rise or
    # later. The cycle from which a report was built is taken as the latest
    # cycle of its window whose head stamp it carries.

    def _owe_head(self, j, item):
        self.head_owed.setdefault(j, []).append(item)
        if self.bound_live:
            self._head_deadline(j, item, item.owed)

    def _head_deadline(self, j, item, since):
        heapq.heappush(self.deadlines, (since + self.p.head_bound, "head", j, item))

    def _drop_head(self, t, j):
        for item in self.head_owed.pop(j):
            item.live = False
            if item.owed <= t:
                self.head_owed_last[j] = t

    def _send_head(self, t, j, built):
        owed = self.head_owed.get(j, [])
        for item in list(owed):
            if item.owed <= t and t >= item.rise and built >= item.state:
                item.live = False
                owed.remove(item)
                self.head_owed_last[j] = t
                self.figures["head reports"] += 1
                self.figures["head latency max"] = max(self.figures["head latency max"],
                                                       t - item.owed)
        if not owed:
            self.head_owed.pop(j, None)

    def _head_allowed(self, j, t):
        if any(item.owed <= t for item in self.head_owed.get(j, ())):
            return True
        if self.head_owed_last.get(j, -10) >= t - 4:
            return True
        # one further report after one whose state may miss a commit
        return j in self.head_rise_last and \
            self.commit_last.get(j, -10) >= self.head_rise_last[j] - 4

    def _head_values(self, j):
        stamps = self.head_stamps(j)
        if not stamps:
            return None
        oldest = oldest_stamp(stamps)
        if all(s == oldest or stamp_older(oldest, s) for s in stamps):
            return {oldest}
        return set(stamps)

    def _head_window(self, j, t):
        """(cycle, head values) at the start of each cycle from t - 4 to t."""
        window = []
        log = self.head_log.get(j, ())
        for s in range(t - 4, t + 1):
            values = None
            for start, logged in log:
                if start <= s:
                    values = logged
            window.append((s, values))
        return window

    def _check_rise(self, t, data):
        p = self.p
        kind, reserved, port, value = report_fields(data)
        self.checked["REP"] += 1
        if self.open_report is not None:
            self._mismatch(t, "REP", f"report {data:#x} rises while {self.open_report.data:#x} "
                                     "waits")
        self.open_report = Open(t, data)
        if reserved or kind > KIND_RESYNC or (kind != KIND_RESYNC and port >= p.n_outputs):
            self._mismatch(t, "REP", f"malformed report {data:#010x}")
            return
        if kind == KIND_RESYNC:
            if port or value:
                self._mismatch(t, "REP", f"resync report {data:#x} with a port or value")
            if self.resync_owed is None or self.resync_owed >= t:
                self._mismatch(t, "REP", "resync report that is not owed")
            self.resync_owed = None
            self.resync_open = True
            return
        # A report loaded before the resync became owed can rise in its first cycle
        if self.resync_owed is not None and self.resync_owed < t:
            self._mismatch(t, "REP", f"report {data:#x} rises while resynchronization is owed")
        if kind == KIND_HEAD:
            if not self._head_allowed(port, t):
                self._mismatch(t, "REP", f"head report for output {port} that is not owed")
            u, sh = self.start_values[port]
            if not sh and u:
                self._mismatch(t, "REP", f"head report for output {port} rises while SH is 0 "
                                         f"and U is {u}")
            self.head_rise_last[port] = t
            window = self._head_window(port, t)
            if all(values is None for _, values in window):
                self._mismatch(t, "REP", f"head report for output {port}, empty from "
                                         f"cycle {t - 4} to {t}")
                return
            built = [s for s, values in window if values is not None and value in values]
            if not built:
                oldest = sorted(min(values) for _, values in window if values is not None)
                self._mismatch(t, "REP", f"head report for output {port} stamp {value}, "
                                         f"model {oldest} from cycle {t - 4} to {t}")
                return
            self._send_head(t, port, built[-1])
            return

        # count range of the start of the rising cycle
        u, sh = self.start_values[port]
        if kind == KIND_ARRIVAL:
            low, high = 1, min(u - sh, REP_COUNT_MAX)
        else:
            low, high = max(sh - u, 1), min(sh, REP_COUNT_MAX)
        if value >> 16 or not low <= value <= high:
            self._mismatch(t, "REP", f"count report {data:#x} for output {port}: U {u}, SH {sh}")
        if kind == KIND_DISCARD and t - 2 in self.slot_cycles:
            self._mismatch(t, "REP", f"discard report rises in B + 2 (B = {t - 2})")

    def _accept(self, t, data, levels):
        p = self.p
        self.pending_arrival = None
        self.last_accept = t
        if not levels["RTREADY"]:
            self._mismatch(t, "REP", "report accepted while m_rep_tready_i is low")
        if self.open_report is None:
            self._mismatch(t, "REP", f"report {data:#x} accepted with no tvalid rise")
            return
        rise = self.open_report.rise
        if data != self.open_report.data:
            self._mismatch(t, "REP", f"report data {data:#x} differs from its rise "
                                     f"{self.open_report.data:#x}")
        self.open_report = None
        kind, _, j, value = report_fields(data)
        if kind == KIND_RESYNC:
            self.sh = [0] * p.n_outputs
            self.sched = [0] * p.n_outputs
            self.touched.update(range(p.n_outputs))
            self.resync_done = True
            self.resync_open = False
            for k in self.nonempty_start:
                self._owe_head(k, HeadOwed(t + 1, -1, t + 1))
            return
        if j >= p.n_outputs or kind == KIND_HEAD:
            return
        count = value & REP_COUNT_MAX
        self.touched.add(j)
        if self.bound_live:
            self.count_sum.setdefault(j, [0, 0])[kind == KIND_DISCARD] += count
        if kind == KIND_ARRIVAL:
            self.sh[j] = min(self.sh[j] + count, REP_COUNT_MAX)
            if not levels["RESYNC"]:
                self.pending_arrival = (j, count)
            flushed = sum(1 for f in self.flush_cycles[j] if f >= rise)
            if self.sh[j] > self.u_of(j) + flushed:
                self._mismatch(t, "REP", f"arrival leaves SH {self.sh[j]} above U "
                                         f"{self.u_of(j)} for output {j}")
        elif kind == KIND_DISCARD:
            self.sh[j] = max(self.sh[j] - count, 0)
            if not levels["RESYNC"]:
                margin = sum(1 for g in self.grant_cycles[j] if rise <= g < t)
                if count - self.sched[j] > margin:
                    self._mismatch(t, "REP", f"discard of {count} for output {j} underflows the "
                                             f"scheduler's count {self.sched[j]} beyond "
                                             f"{margin} stale grants")
                self.sched[j] = max(self.sched[j] - count, 0)
        self.grant_cycles[j] = [g for g in self.grant_cycles[j] if g >= t - 1]
        self.flush_cycles[j] = [f for f in self.flush_cycles[j] if f >= t - 1]

    def _finish(self, end, levels):
        if self.open_report is not None and levels["RTREADY"]:
            self._mismatch(end, "REP", f"report {self.open_report.data:#x} still waits at END")
        for cycle in sorted(self.deq_out):
            self._mismatch(cycle, "DEQ", f"descriptor {self.deq_out[cycle]} after END")
