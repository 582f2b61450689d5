# =============================================================================
# directed.py  Set placement, memory reads and setup for directed tests
# =============================================================================

from .env import KhTest
from .flits import RN_DAT_CREDITS_MIN, CState, ReqFlit, Req
from .isolation import CopyBackStream
from .link import Backpressure
from .nodes import Txn


# -----------------------------------------------------------------------------
# Far atomic region
# -----------------------------------------------------------------------------

# Atomics to the 512 MiB at FAR_BASE are sent to the SN-F
FAR_BASE = 0x2000_0000
FAR_MASK = ((1 << 44) - 1) & ~((1 << 29) - 1)
FAR_LINE = FAR_BASE >> 6


def far_region(bench):
    bench.set_amo_regions([(FAR_BASE, FAR_MASK, True)])


# -----------------------------------------------------------------------------
# Memory logs, set placement and setup
# -----------------------------------------------------------------------------

class MemoryReads:
    """Cycle of every ReadNoSnp the SN-F models receive, per line."""

    def __init__(self, bench):
        self.bench = bench
        self.seen = {}
        self._chained = bench.mem_read_seen
        bench.mem_read_seen = self.read_seen

    def read_seen(self, sn, line, cycle):
        self.seen.setdefault(line, []).append(cycle)
        self._chained(sn, line, cycle)

    def count(self, line, since=0):
        return sum(1 for cycle in self.seen.get(line, []) if cycle >= since)


class MemoryRequests:
    """(cycle, SN-F port, opcode, line) of every request sent to the SN-F ports."""

    def __init__(self, bench):
        self.bench = bench
        self.log = []
        bench.watchers.append(self.seen)

    def seen(self, cycle, where, flit):
        if where.startswith("HN>SN") and isinstance(flit, ReqFlit) and flit.opcode:
            self.log.append((cycle, int(where[5:]), Req(flit.opcode), flit.addr >> 6))

    def count(self, opcodes, lines, since=0, until=None):
        return sum(1 for cycle, _, opcode, line in self.log
                   if opcode in opcodes and line in lines and cycle >= since and (until is None or cycle < until))


class MemoryWrites:
    """Cycle of the first memory write of each line at the SN-F models."""

    def __init__(self, bench):
        self.first = {}
        self.inner = bench.mem_written
        bench.mem_written = self

    def __call__(self, sn, line, data, poison, cycle, be):
        self.first.setdefault(line, cycle)
        self.inner(sn, line, data, poison, cycle, be)


class PreparedTest(KhTest):
    """Calls prepare() on the bench before reset, so a partner can hold credits from the start."""

    async def run_phase(self):
        attach = self.env.attach

        def attach_and_prepare(dut, seed):
            bench = attach(dut, seed)
            self.prepare(bench)
            return bench

        self.env.attach = attach_and_prepare
        await super().run_phase()

    def prepare(self, bench):
        pass


def same_set(bench, first, count, start=0):
    """Lines in the SF set of first, which is line modulo the set count."""
    return [first + (start + k) * bench.sf_sets for k in range(count)]


def bank_of(line):
    return line & 3


def snoop_entries(bench, port, line):
    """(cycle, opcode, context) of every snoop RN-F port received for line."""
    return [(entry[0], entry[1], entry[3]) for entry in bench.rnf[port].snoop_log if entry[2] == line]


class SetPlru:
    """Way choice of one 16-way SF set: lowest free way, else the two-level pseudo-LRU."""

    def __init__(self):
        self.valid = [False] * 16
        self.macro_bits = [0, 0, 0]
        self.row_bits = [[0, 0, 0] for _ in range(4)]

    @staticmethod
    def _choose(bits):
        if bits[0]:
            return 3 if bits[2] else 2
        return 1 if bits[1] else 0

    @staticmethod
    def _point_away(bits, index):
        bits[0] = 1 - (index >> 1)
        bits[1 if index < 2 else 2] = 1 - (index & 1)

    def write(self, way):
        self.valid[way] = True
        self._point_away(self.macro_bits, way // 4)
        self._point_away(self.row_bits[way // 4], way % 4)

    def place(self):
        """Way the next allocation takes, and whether it evicts."""
        for way, used in enumerate(self.valid):
            if not used:
                return way, False
        macro = self._choose(self.macro_bits)
        return 4 * macro + self._choose(self.row_bits[macro]), True


# -----------------------------------------------------------------------------
# Probe latency
# -----------------------------------------------------------------------------

async def latency_from_first_flit(bench, port, txn, limit):
    """Cycles from the first REQ flit of txn at its port to its completion, or None past limit."""
    bench.rn[port].submit(txn)
    await bench.wait_for(lambda: txn.port_cycle is not None, 200, f"the REQ flit of {txn}")
    start = txn.port_cycle
    await bench.wait_for(lambda: txn.done or bench.cycle > start + limit, limit + 10, f"{txn}")
    return txn.done_cycle - start if txn.done else None


# -----------------------------------------------------------------------------
# DAT credits of a requester that withholds them
# -----------------------------------------------------------------------------

async def grant_dat_credits(bench, port, count, limit=200):
    """Let the held DAT channel of RN port grant count more credits."""
    dat = bench.rn_links[port].rx["dat"]
    dat.grant_while_held(count)
    await bench.wait_for(lambda: not dat.extra, limit, f"RN {port} to grant {count} DAT credits")


async def spend_dat_credits(bench, port, lines, quiet=100):
    """ReadNoSnp of lines from held RN port, one at a time, until one waits for a DAT credit.

    Memory data takes only the credits not set aside for line-buffer data
    (interface specification section 6.1), so once a read waits the home
    node has no credit of the port left for memory or forwarded data.
    Returns the reads."""
    node = bench.rn[port]
    dat = bench.rn_links[port].rx["dat"]
    node.max_outstanding = max(node.max_outstanding, len(lines))
    reads = []
    for line in lines:
        txn = node.submit(Txn(Req.READ_NO_SNP, line << 6))
        reads.append(txn)
        await bench.wait_for(lambda: txn.sent_cycle is not None, 500, f"RN {port} to send its ReadNoSnp")
        seen = {"count": dat.received, "since": bench.cycle}

        def settled():
            if dat.received != seen["count"]:
                seen.update(count=dat.received, since=bench.cycle)
            return txn.done or bench.cycle - seen["since"] >= quiet

        await bench.wait_for(settled, 2000, f"the ReadNoSnp of RN {port} to finish or stall")
        if not txn.done:
            return reads
    raise AssertionError(f"RN {port} still had DAT credits for memory data after {len(lines)} reads")


class WithheldDatCredits:
    """RN ports that keep at most credits DAT credits granted, and grant none while withholding.

    The limit takes effect from reset, so the object is made before reset
    (PreparedTest.prepare)."""

    def __init__(self, bench, ports, credits=RN_DAT_CREDITS_MIN):
        self.bench = bench
        self.ports = tuple(ports)
        self.credits = credits
        self.channels = [bench.rn_links[port].rx["dat"] for port in self.ports]
        for channel in self.channels:
            channel.bp = Backpressure(credit_limit=credits)

    async def stop(self, ports=None, limit=200):
        """Wait until the ports (all by default) have granted their credits, then hold them."""
        ports = tuple(ports or self.ports)
        channels = [self.bench.rn_links[port].rx["dat"] for port in ports]
        await self.bench.wait_for(lambda: all(channel.granted == self.credits for channel in channels),
                                  limit, f"{self.credits} DAT credits granted by RN ports {ports}")
        for channel in channels:
            channel.hold = True

    async def spend_granted(self, lines):
        """One ReadNoSnp of the next of lines per port takes the credits it granted, so none is left."""
        for port in self.ports:
            txn = self.bench.rn[port].submit(Txn(Req.READ_NO_SNP, next(lines) << 6, qos=0, exp_comp_ack=0))
            await self.bench.wait_for(lambda: txn.done, 500, f"RN {port} to spend its granted DAT credits")
        left = [channel.granted for channel in self.channels]
        assert not any(left), f"DAT credits {left} still granted after one read each"

    def release(self):
        for channel in self.channels:
            channel.hold = False

    def received(self):
        return sum(channel.received for channel in self.channels)


class WithholdingTest(PreparedTest):
    """The RN ports a subclass names in withholders hold their DAT credits from reset (self.withholding)."""

    def prepare(self, bench):
        self.withholding = WithheldDatCredits(bench, self.withholders)


# -----------------------------------------------------------------------------
# Dirty lines and CopyBack streams of every RN-F
# -----------------------------------------------------------------------------

async def make_dirty(bench, lines_by_port, depth=6):
    """ReadUnique and a store to every line, so each RN-F holds its lines in UD."""
    reads = []
    for port, lines in lines_by_port.items():
        rnf = bench.rnf[port]
        rnf.max_outstanding = depth

        def store(txn, cycle, rnf=rnf):
            rnf.store(txn.line, cycle)

        for line in lines:
            reads.append(rnf.submit(Txn(Req.READ_UNIQUE, line << 6, then=store)))
    await bench.wait_for(lambda: all(txn.done for txn in reads), 40 * len(reads),
                         "the ReadUniques of the stream lines")
    for port, lines in lines_by_port.items():
        clean = [line for line in lines if bench.rnf[port].state_of(line) != CState.UD]
        assert not clean, f"RN-F {port} holds {len(clean)} stream lines outside UD, first {clean[0]:#x}"


def start_streams(bench, lines_by_port, depth):
    """One CopyBackStream per RN-F, as its workload."""
    streams = []
    for port, lines in lines_by_port.items():
        stream = CopyBackStream(lines, depth)
        bench.rnf[port].max_outstanding = depth
        bench.rnf[port].workload = stream
        streams.append(stream)
    return streams
