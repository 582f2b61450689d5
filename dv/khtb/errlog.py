# =============================================================================
# errlog.py  Scoreboard of the units' error events
# =============================================================================

from .flits import NODE_HN, NODE_SN_BASE, ErrEvent, ErrKind

UNITS = ("links", "admission", "tracker", "snoop filter", "snoop unit",
         "memory requester", "line buffers")


def sn_node(index):
    return NODE_SN_BASE + index


class Expected:
    """Events of one kind, port and address that a stimulus must cause."""

    def __init__(self, kind, port, addrs, low, high, what):
        self.kind = ErrKind(kind)
        self.port = port
        self.addrs = addrs
        self.low = low
        self.high = high
        self.what = what
        self.seen = []

    @property
    def met(self):
        return len(self.seen) >= self.low

    def takes(self, event):
        if event.kind != self.kind or event.port != self.port or len(self.seen) >= self.high:
            return False
        return event.addr in self.addrs

    def __repr__(self):
        addrs = "/".join(f"{a:#x}" for a in sorted(self.addrs))
        count = f"{self.low}" if self.low == self.high else f"{self.low}..{self.high}"
        return f"{count} x {self.kind.name} port {self.port} addr {addrs} ({self.what})"


class ErrorLog:
    """Every event must be expected, and every expectation must be met."""

    def __init__(self, errors):
        self.errors = errors
        self.expected = []
        self.events = []

    def expect(self, kind, port, addr=0, count=1, what=""):
        """addr is one address or a collection; count is n or (low, high)."""
        addrs = {addr} if isinstance(addr, int) else set(addr)
        low, high = (count, count) if isinstance(count, int) else count
        entry = Expected(kind, port, addrs, low, high, what)
        self.expected.append(entry)
        return entry

    def expect_lookup(self, kind, lines, count=1, what=""):
        """SF events carry the home node and the looked-up line's address."""
        lines = [lines] if isinstance(lines, int) else lines
        return self.expect(kind, NODE_HN, [line << 6 for line in lines], count, what)

    def observe(self, unit, word, cycle):
        event = ErrEvent.unpack(word)
        self.events.append((cycle, unit, event))
        for entry in self.expected:
            if entry.takes(event):
                entry.seen.append(cycle)
                return
        name = UNITS[unit] if unit < len(UNITS) else f"unit {unit}"
        text = f"{event!r} from the {name} (kind {event.kind}, port {event.port}, addr {event.addr:#x})"

        # A near miss is charged to the expectation it was meant for, so the report names it
        for entry in self.expected:
            if entry.met:
                continue
            if entry.kind == event.kind and entry.port == event.port:
                entry.seen.append(cycle)
                self.errors.error(f"error event {text} has the wrong address for {entry}")
                return
            if entry.port == event.port and event.addr in entry.addrs:
                entry.seen.append(cycle)
                self.errors.error(f"error event {text} has the wrong kind for {entry}")
                return
            if entry.kind == event.kind and event.addr in entry.addrs:
                entry.seen.append(cycle)
                self.errors.error(f"error event {text} has the wrong port for {entry}")
                return
        self.errors.error(f"unexpected error event {text}")

    def count(self, kind=None):
        return sum(1 for _, _, event in self.events if kind is None or event.kind == kind)

    def missing(self):
        return [entry for entry in self.expected if not entry.met]

    def check(self):
        for entry in self.missing():
            self.errors.error(f"error event not seen: {entry}, {len(entry.seen)} seen")
