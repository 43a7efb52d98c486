# =============================================================================
# rz_trace.py : reader for top-level traces, cell and result files
# =============================================================================
"""Trace lines are parsed into Event tuples grouped by cycle. A line that does
not parse raises TraceError, so a damaged trace can never pass a check. Lines
starting with '#' and blank lines are comments."""

from collections import namedtuple

Event = namedtuple("Event", "cycle kind args line")
Cell = namedtuple("Cell", "input output accept_cycle arrival_slot position grant_cycle grant_slot")

STIMULUS = ("RESET", "RUN", "W", "REP", "READY", "ACK")
OBSERVED = ("RD", "SLOT", "CMDV", "CMD", "GRANT", "RESYNC", "IRQ")

# field kinds: d decimal, x 0x-hex, b 0 or 1, c connection list
FIELDS = {
    "RESET": "",
    "RUN": "",
    "W": "xxx",
    "RD": "xxb",
    "SLOT": "db",
    "REP": "dxd",
    "READY": "b",
    "CMDV": "d",
    "CMD": "dxxc",
    "ACK": "d",
    "GRANT": "dd",
    "RESYNC": "db",
    "IRQ": "b",
    "END": "",
}


class TraceError(Exception):
    pass


def _number(text, kind, where):
    try:
        if kind == "x":
            if not text.lower().startswith("0x"):
                raise ValueError
            return int(text, 16)
        value = int(text, 10)
    except ValueError:
        raise TraceError(f"{where}: bad field '{text}'") from None
    if value < 0 or (kind == "b" and value > 1):
        raise TraceError(f"{where}: bad field '{text}'")
    return value


def _connections(text, where):
    if text == "-":
        return {}
    conn = {}
    for item in text.split(","):
        parts = item.split(":")
        if len(parts) != 2:
            raise TraceError(f"{where}: bad connection '{item}'")
        port_in = _number(parts[0], "d", where)
        if port_in in conn:
            raise TraceError(f"{where}: input {port_in} listed twice")
        conn[port_in] = _number(parts[1], "d", where)
    return conn


class Trace:
    """Parsed trace: ports, events in file order and events by cycle."""

    def __init__(self, n_ports, events, path=""):
        self.n_ports = n_ports
        self.events = events
        self.path = path
        self.by_cycle = {}
        for event in events:
            self.by_cycle.setdefault(event.cycle, []).append(event)
        self.cycles = sorted(self.by_cycle)
        ends = [e.cycle for e in events if e.kind == "END"]
        self.end = ends[-1] if ends else None

    def count(self, kind):
        return sum(1 for e in self.events if e.kind == kind)


def _hex(text):
    if text[:2] not in ("0x", "0X"):
        raise ValueError(text)
    return int(text, 16)


def _decimal(text):
    value = int(text, 10)
    if value < 0:
        raise ValueError(text)
    return value


def _bit(text):
    if text not in ("0", "1"):
        raise ValueError(text)
    return int(text)


CONVERT = {"d": _decimal, "x": _hex, "b": _bit}


def _check(kind, args, cycle, n_ports, where):
    if kind in ("REP", "GRANT", "RESYNC") and args[0] >= n_ports:
        raise TraceError(f"{where}: input {args[0]} out of range")
    if kind == "GRANT" and args[1] >= n_ports:
        raise TraceError(f"{where}: output {args[1]} out of range")
    if kind == "REP" and args[2] > cycle:
        raise TraceError(f"{where}: report presented after its acceptance")
    if kind == "CMD":
        for port_in, port_out in args[3].items():
            if port_in >= n_ports or port_out >= n_ports:
                raise TraceError(f"{where}: connection out of range")


def parse_lines(lines, path="<trace>"):
    n_ports = None
    events = []
    append = events.append
    last_cycle = -1
    converters = {kind: [CONVERT.get(field) for field in spec] for kind, spec in FIELDS.items()}
    for number, raw in enumerate(lines, 1):
        tokens = raw.split()
        if not tokens or tokens[0].startswith("#"):
            continue
        kind = tokens[0]
        if n_ports is None:
            where = f"{path}:{number}"
            if kind != "N" or len(tokens) != 2:
                raise TraceError(f"{where}: first line must be 'N <ports>'")
            n_ports = _number(tokens[1], "d", where)
            if n_ports < 2 or n_ports > 64 or n_ports & (n_ports - 1):
                raise TraceError(f"{where}: unsupported port count {n_ports}")
            continue
        if kind == "REP" and len(tokens) == 5:
            try:
                cycle = int(tokens[1])
                args = (int(tokens[2]), _hex(tokens[3]), int(tokens[4]))
            except ValueError:
                raise TraceError(f"{path}:{number}: bad field in '{raw.strip()}'") from None
            if cycle < last_cycle or args[0] >= n_ports or args[0] < 0 or not 0 <= args[2] <= cycle:
                _check(kind, args, cycle, n_ports, f"{path}:{number}")
                raise TraceError(f"{path}:{number}: bad report line or cycle order")
            last_cycle = cycle
            append(Event(cycle, kind, args, raw.strip()))
            continue
        spec = converters.get(kind)
        if spec is None or len(tokens) != 2 + len(spec):
            where = f"{path}:{number}"
            if spec is None:
                raise TraceError(f"{where}: unknown line kind '{kind}'")
            raise TraceError(f"{where}: {kind} takes {len(spec) + 1} fields")
        try:
            cycle = _decimal(tokens[1])
            args = tuple(convert(token) if convert else _connections(token, "")
                         for convert, token in zip(spec, tokens[2:]))
        except (ValueError, TraceError):
            raise TraceError(f"{path}:{number}: bad field in '{raw.strip()}'") from None
        if cycle < last_cycle:
            raise TraceError(f"{path}:{number}: cycle {cycle} goes backwards")
        last_cycle = cycle
        if kind in ("REP", "GRANT", "RESYNC", "CMD"):
            _check(kind, args, cycle, n_ports, f"{path}:{number}")
        append(Event(cycle, kind, args, raw.strip()))
    if n_ports is None:
        raise TraceError(f"{path}: empty trace")
    return Trace(n_ports, events, path)


def read_trace(path):
    with open(path, encoding="utf-8") as handle:
        return parse_lines(handle, path)


def read_cells(path):
    cells = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            tokens = raw.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if tokens[0] != "CELL" or len(tokens) != 8:
                raise TraceError(f"{path}:{number}: expected a CELL line of 7 fields")
            try:
                values = [int(token) for token in tokens[1:]]
            except ValueError:
                raise TraceError(f"{path}:{number}: bad number") from None
            cells.append(Cell(*values))
    return cells


def read_results(path):
    results = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            if "=" not in text:
                raise TraceError(f"{path}:{number}: expected key=value")
            key, value = text.split("=", 1)
            results[key.strip()] = value.strip()
    return results
