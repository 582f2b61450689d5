# =============================================================================
# isolation.py  Probes and stimulus for requester-isolation tests
# =============================================================================

from collections import deque

from .flits import NUM_RNF, Dat, DatFlit, Req, Rsp, RspFlit, sn_port
from .nodes import Txn

# Section 6.1 of the interface specification bounds a read beside
# withholding requesters at twice its unloaded latency
ISOLATION_FACTOR = 2

# -----------------------------------------------------------------------------
# Lines and requests
# -----------------------------------------------------------------------------


def port_lines(port, base):
    """Lines of SN-F port from base upwards, without end."""
    line = base
    while True:
        if sn_port(line) == port:
            yield line
        line += 1


def submit_all(bench, port, txns):
    """Every one of txns at RN port at once, outstanding together."""
    node = bench.rn[port]
    node.max_outstanding = max(node.max_outstanding, len(txns))
    for txn in txns:
        node.submit(txn)
    return txns


def atomic(op, line, qos=0):
    """An 8-byte atomic at the start of line, little-endian, AMO_ADD where an operation is given."""
    fields = {"endian": 0} if op in (Req.ATOMIC_SWAP, Req.ATOMIC_COMPARE) else {"amo_op": 0, "endian": 0}
    return Txn(op, line << 6, size=3, qos=qos, fields=fields)


# -----------------------------------------------------------------------------
# Timing and occupancy
# -----------------------------------------------------------------------------

async def latency_from_acceptance(bench, port, txn, limit):
    """Cycles from the accepted REQ flit of txn at its port to its completion, or None past limit."""
    bench.rn[port].submit(txn)
    await bench.wait_for(lambda: txn.port_cycle is not None and not txn.waiting_credit, 2000,
                         f"the accepted REQ flit of {txn}")
    start = txn.port_cycle
    await bench.wait_for(lambda: txn.done or bench.cycle > start + limit, limit + 10, f"{txn}")
    return txn.done_cycle - start if txn.done else None


async def occupancy(bench):
    """Tracker entries and line buffers in use, from OCC_STATUS."""
    value = await bench.apb.read_ok(bench.regs.offset("OCC_STATUS"))
    return bench.regs.field(value, "KH_OCC_TRK_USED"), bench.regs.field(value, "KH_OCC_DBUF_USED")


async def class_size(bench, high):
    """Entries a class may hold: the whole tracker for the high class, less HIGH_RESERVE for the low."""
    if high:
        return bench.num_trk
    value = await bench.apb.read_ok(bench.regs.offset("QOS_CTRL"))
    reserve = min(bench.regs.field(value, "KH_QOS_HIGH_RESERVE"), bench.num_trk - 1)
    return bench.num_trk - reserve


class Bound:
    """Latencies against twice their unloaded figure, with the failures in words.

    A probe is waited for wait times its bound, so a late one is still seen."""

    def __init__(self, wait=2, failures=None):
        self.wait = wait
        self.unloaded = {}
        self.loaded = {}
        self.failures = [] if failures is None else failures

    def limit(self, name):
        return ISOLATION_FACTOR * self.unloaded[name]

    def wait_limit(self, name):
        return self.wait * self.limit(name)

    def note_unloaded(self, name, seen):
        assert seen is not None, f"unloaded {name} did not finish"
        self.unloaded[name] = max(self.unloaded.get(name, 0), seen)

    def check(self, name, seen, beside):
        self.loaded[name] = seen
        limit = self.limit(name)
        if seen is None:
            self.failures.append(f"{name} did not finish within {self.wait * limit} cycles beside {beside}, "
                                 f"bound {limit} (twice {self.unloaded[name]} unloaded)")
        elif seen > limit:
            self.failures.append(f"{name} took {seen} cycles beside {beside}, bound {limit} "
                                 f"(twice {self.unloaded[name]} unloaded)")

    def figures(self):
        out = {}
        for name in self.unloaded:
            key = name.lower().replace(" ", "_").replace("-", "")
            out[f"{key}_unloaded"] = self.unloaded[name]
            out[f"{key}_loaded"] = self.loaded.get(name)
        return out


def report(bench, tag, figures):
    summary = " ".join(f"{tag}_{key}={value}" for key, value in figures.items())
    print(summary)
    bench.log.info(summary)


# -----------------------------------------------------------------------------
# Held write data
# -----------------------------------------------------------------------------

class HeldWriteData:
    """A requester whose write data (TxnData included) stays back until release."""

    def __init__(self, node):
        self.node = node
        self.held = []
        self.send = node.send_write_data
        node.send_write_data = self.hold

    def hold(self, txn, cycle, *args, **options):
        self.held.append((txn, args, options))

    def release(self, cycle):
        del self.node.send_write_data
        for txn, args, options in self.held:
            self.send(txn, cycle, *args, **options)
            # Completion came before the data, so the request ends with it
            if txn.comp and not txn.done:
                self.node.finish(txn, cycle)
        self.held = []


# -----------------------------------------------------------------------------
# CopyBack streams and the responses around them
# -----------------------------------------------------------------------------

class CopyBackStream:
    """WriteBackFull of one RN-F's lines, depth outstanding, until the lines run out or it stops."""

    def __init__(self, lines, depth):
        self.lines = deque(lines)
        self.depth = depth
        self.stopped = False
        self.sent = []

    @property
    def remaining(self):
        return 0 if self.stopped else len(self.lines)

    def __call__(self, node, cycle):
        if self.stopped or not self.lines:
            return
        if sum(1 for txn in node.outstanding.values() if txn.op == Req.WRITE_BACK_FULL) < self.depth:
            self.sent.append(node.submit(Txn(Req.WRITE_BACK_FULL, self.lines.popleft() << 6)))


class ResponseLog:
    """Cycles of CompDBIDResp to every RN-F, and of DBIDResp and CompData of watched requests."""

    def __init__(self, bench):
        self.copyback_grants = []
        self.dbid = {}
        self.data = {}
        self.watched = []
        bench.watchers.append(self.seen)

    def watch(self, port, txn):
        self.watched.append((port, txn))

    def seen(self, cycle, where, flit):
        if not where.startswith("HN>RN"):
            return
        port = int(where[5:])
        if isinstance(flit, RspFlit) and flit.opcode == Rsp.COMP_DBID_RESP and port < NUM_RNF:
            self.copyback_grants.append(cycle)
        for watched_port, txn in self.watched:
            if watched_port != port or txn.done or txn.txn_id != flit.txn_id:
                continue
            if isinstance(flit, RspFlit) and flit.opcode in (Rsp.DBID_RESP, Rsp.COMP_DBID_RESP):
                self.dbid.setdefault(txn.uid, cycle)
            elif isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA:
                self.data[txn.uid] = cycle
