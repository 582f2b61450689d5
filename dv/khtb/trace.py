# =============================================================================
# trace.py  Mixed request trace for the SF activity target
# =============================================================================

import random

from .amo import ATOMIC_WORKLOADS, legal_offsets
from .flits import CState, ErrKind, Req
from .nodes import Txn

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD

SHARES = (
    ("ReadShared", 15), ("ReadNotSharedDirty", 5), ("ReadUnique", 5), ("CleanUnique", 5),
    ("WriteBackFull", 10), ("Evict", 5), ("Atomic", 3), ("Maintenance", 2),
    ("NoSnp", 35), ("ReadOnce", 10), ("WriteUnique", 5),
)
GIB_LINES = (1 << 30) >> 6
ATOMICS = (Req.ATOMIC_STORE, Req.ATOMIC_LOAD, Req.ATOMIC_SWAP, Req.ATOMIC_COMPARE)


class MixedTrace:
    """One new request per cycle with probability rate, drawn from the fixed shares."""

    def __init__(self, bench, footprint, rate=0.25, seed=1):
        self.bench = bench
        self.rng = random.Random(seed)
        self.rate = rate
        self.coherent = self.rng.sample(range(GIB_LINES), footprint)
        self.non_snoopable = [GIB_LINES + line for line in self.rng.sample(range(GIB_LINES), footprint)]
        self.kinds = [kind for kind, _ in SHARES]
        self.weights = [share for _, share in SHARES]
        self.created = 0
        self.requests = []
        # Operands come from their own source, so the trace itself is the same either way
        self.operands = random.Random(seed + 1)

    def __call__(self, cycle):
        if self.rng.random() >= self.rate:
            return
        kind = self.rng.choices(self.kinds, self.weights)[0]
        rng = self.rng
        if kind in ("NoSnp", "ReadOnce", "WriteUnique"):
            rni = rng.choice(self.bench.rni)
            if kind == "NoSnp":
                line = rng.choice(self.non_snoopable)
                op = rng.choice((Req.READ_NO_SNP, Req.WRITE_NO_SNP_FULL))
                txn = Txn(op, line << 6)
            elif kind == "ReadOnce":
                txn = Txn(Req.READ_ONCE, rng.choice(self.coherent) << 6)
            else:
                op = rng.choice((Req.WRITE_UNIQUE_PTL, Req.WRITE_UNIQUE_FULL))
                size = 3 if op == Req.WRITE_UNIQUE_PTL else 6
                txn = Txn(op, (rng.choice(self.coherent) << 6) | (8 * rng.randrange(8) if size == 3 else 0),
                          size=size)
            self._add(rni, txn)
            return

        rnf = rng.choice(self.bench.rnf)
        held = [line for line in rnf.cache if line not in rnf.busy_lines]
        wanted = {
            "CleanUnique": (SC,), "WriteBackFull": (UC, UD), "Evict": (SC, UC),
        }.get(kind)
        op = None
        line = None
        if wanted:
            choices = [ln for ln in held if rnf.state_of(ln) in wanted]
            if choices:
                line = rng.choice(choices)
                op = {"CleanUnique": Req.CLEAN_UNIQUE, "WriteBackFull": Req.WRITE_BACK_FULL,
                      "Evict": Req.EVICT}[kind]
        elif kind == "Atomic":
            line = rng.choice(self.coherent)
            if line not in rnf.busy_lines and rnf.state_of(line) == I:
                op = rng.choice(ATOMICS)
        elif kind == "Maintenance":
            line = rng.choice(self.coherent)
            if line not in rnf.busy_lines and rnf.state_of(line) == I:
                op = rng.choice((Req.CLEAN_SHARED, Req.CLEAN_INVALID, Req.MAKE_INVALID))
        elif kind == "ReadUnique":
            line = rng.choice(self.coherent)
            if line not in rnf.busy_lines and rnf.state_of(line) in (I, SC):
                op = Req.READ_UNIQUE
        else:
            line = rng.choice(self.coherent)
            if line not in rnf.busy_lines and rnf.state_of(line) == I:
                op = Req.READ_SHARED if kind == "ReadShared" else Req.READ_NOT_SHARED_DIRTY
        if op is None:
            line = next((ln for ln in (rng.choice(self.coherent) for _ in range(8))
                         if rnf.state_of(ln) == I and ln not in rnf.busy_lines), None)
            if line is None:
                return
            op = Req.READ_SHARED
        if op in ATOMICS and ATOMIC_WORKLOADS:
            offset = self.operands.choice(legal_offsets(op, 3))
            fields = {"endian": self.operands.randrange(2)}
            if op in (Req.ATOMIC_STORE, Req.ATOMIC_LOAD):
                fields["amo_op"] = self.operands.randrange(8)
            txn = Txn(op, (line << 6) | offset, size=3, fields=fields)
        elif op in ATOMICS:
            # Sent with an illegal size, so the request is bad and logged
            txn = Txn(op, (line << 6), size=6, expect_bad=True)
            self.bench.errlog.expect(ErrKind.BAD_REQ, rnf.port, line << 6, 1, "atomic")
        else:
            txn = Txn(op, line << 6)
        self._add(rnf, txn)

    def _add(self, node, txn):
        self.created += 1
        self.requests.append(txn)
        node.submit(txn)
