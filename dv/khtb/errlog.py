# =============================================================================
# errlog.py  Scoreboard of the units' error events
# =============================================================================

from .flits import NODE_HN, NODE_SN_BASE, ErrEvent, ErrKind

IRQ_SF_CORR, IRQ_SF_UNCORR, IRQ_PROTOCOL, IRQ_SN_RESP_ERR, IRQ_WAY_DONE = (1 << n for n in range(5))
ERR_KINDS = 10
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
        self.capture_from = 0
        self.count_from = [0] * ERR_KINDS
        self.irq_from = [0] * 5
        self.sn_errors = []
        self.way_done = []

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
        name = UNITS[unit] if unit < len(UNITS) else f"unit {unit}"
        text = f"{event!r} from the {name} (kind {event.kind}, port {event.port}, addr {event.addr:#x})"
        if event.count == 0:
            self.errors.error(f"error event {text} stands for no error (count 0)")
        self._match(event, cycle, text)
        if event.count > 1:
            self._merged(event, cycle, text)

    def _match(self, event, cycle, text):
        for entry in self.expected:
            if entry.takes(event):
                entry.seen.append(cycle)
                return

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

    def _merged(self, event, cycle, text):
        """A merged event carries the earliest error's port and address; the rest are of its kind only."""
        for _ in range(event.count - 1):
            open_entries = [e for e in self.expected if e.kind == event.kind and len(e.seen) < e.high]
            unmet = [e for e in open_entries if not e.met]
            entry = (unmet or open_entries or [None])[0]
            if entry is None:
                self.errors.error(f"error event {text} stands for {event.count} errors, more than expected")
                return
            entry.seen.append(cycle)

    def count(self, kind=None):
        return sum(event.count for _, _, event in self.events if kind is None or event.kind == kind)

    def missing(self):
        return [entry for entry in self.expected if not entry.met]

    def check(self):
        for entry in self.missing():
            self.errors.error(f"error event not seen: {entry}, {len(entry.seen)} seen")

    # -------------------------------------------------------------------------
    # Error log, counts and interrupt causes as the registers must hold them
    # -------------------------------------------------------------------------

    def sn_error(self, cycle):
        """An SN-F response or data flit carried resp_err not OK."""
        self.sn_errors.append(cycle)

    def way_change_done(self, cycle):
        self.way_done.append(cycle)

    def first_events(self):
        """Events that may be captured since the capture was cleared.

        Of the events of one cycle the lowest-numbered unit is captured. Units
        reach the log within three cycles, so an event up to three cycles
        later may arrive first."""
        since = [(cycle, unit, event) for cycle, unit, event in self.events if cycle >= self.capture_from]
        if not since:
            return []
        first = since[0][0]
        lowest = min(unit for cycle, unit, _ in since if cycle == first)
        return [event for cycle, unit, event in since
                if (cycle == first and unit == lowest) or first < cycle <= first + 3]

    def kind_count(self, kind):
        return sum(event.count for cycle, _, event in self.events
                   if event.kind == kind and cycle >= self.count_from[kind])

    def irq_causes(self):
        """Bits every event so far must have set, and bits it may have set."""
        need = 0
        allowed = 0
        for cycle, _, event in self.events:
            bit = {0: 0, 1: 1, 9: 3}.get(int(event.kind), 2)
            if cycle < self.irq_from[bit]:
                continue
            if int(event.kind) == 9 and event.port == NODE_HN:
                # A back-invalidation's snoop error is not an SN-F response
                allowed |= 1 << bit
            else:
                need |= 1 << bit
        if any(cycle >= self.irq_from[3] for cycle in self.sn_errors):
            need |= IRQ_SN_RESP_ERR
        if any(cycle >= self.irq_from[4] for cycle in self.way_done):
            need |= IRQ_WAY_DONE
        return need, need | allowed

    def capture_cleared(self, cycle):
        self.capture_from = cycle + 1

    def count_cleared(self, kind, cycle):
        self.count_from[kind] = cycle + 1

    def irq_cleared(self, mask, cycle):
        for bit in range(5):
            if (mask >> bit) & 1:
                self.irq_from[bit] = cycle + 1

    async def compare_registers(self, apb, regs, what=""):
        """Read the log, the counts and IRQ_STATUS and compare them with the events seen."""
        tag = f" ({what})" if what else ""
        first = await apb.read_ok(regs.offset("ERR_FIRST"))
        addr_lo = await apb.read_ok(regs.offset("ERR_ADDR_LO"))
        addr_hi = await apb.read_ok(regs.offset("ERR_ADDR_HI"))
        candidates = self.first_events()
        valid = bool(first & regs.h["KH_ERR_VALID"])
        if not candidates:
            if first or addr_lo or addr_hi:
                self.errors.error(f"ERR_FIRST {first:#010x}, ERR_ADDR {addr_hi:#x}_{addr_lo:08x} with no "
                                  f"error since reset or the last clear{tag}")
        elif not valid:
            self.errors.error(f"ERR_FIRST {first:#010x} not valid after {candidates[0]!r}{tag}")
        else:
            kind = regs.field(first, "KH_ERR_KIND")
            port = regs.field(first, "KH_ERR_PORT")
            addr = addr_lo | (addr_hi << 32)
            if not any((int(e.kind), e.port, e.addr) == (kind, port, addr) for e in candidates):
                wanted = ", ".join(f"kind {int(e.kind)} port {e.port} addr {e.addr:#x}" for e in candidates)
                self.errors.error(f"ERR_FIRST kind {kind} port {port} addr {addr:#x}, "
                                  f"expected {wanted}{tag}")
        for kind in range(ERR_KINDS):
            count = await apb.read_ok(regs.offset(f"ERR_COUNT[{kind}]"))
            expected = self.kind_count(kind)
            if count != expected:
                self.errors.error(f"ERR_COUNT[{kind}] ({ErrKind(kind).name}) reads {count}, "
                                  f"{expected} events raised{tag}")
        status = await apb.read_ok(regs.offset("IRQ_STATUS"))
        need, allowed = self.irq_causes()
        if status & need != need or status & ~allowed:
            self.errors.error(f"IRQ_STATUS {status:#x}, expected {need:#x}"
                              f"{f' (may also hold {allowed & ~need:#x})' if allowed != need else ''}{tag}")
        return first, status
