# =============================================================================
# workload.py  Random request streams for RN-F and RN-I models
# =============================================================================

from .amo import ATOMIC_WORKLOADS, SIZES, legal_offsets
from .flits import ATOMICS, CState, Req
from .nodes import Txn

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD

NON_SNOOPABLE_BASE_LINE = 1 << 24
ATOMIC_WEIGHT = 3


def random_atomic(rng, line, op=None, size=None, qos=None, **options):
    """An atomic of a random kind, operation, size, endianness and legal offset."""
    op = op if op is not None else rng.choice(sorted(ATOMICS))
    size = size if size is not None else rng.choice(list(SIZES[op]))
    offset = rng.choice(legal_offsets(op, size))
    fields = {"endian": rng.randrange(2)}
    if op in (Req.ATOMIC_STORE, Req.ATOMIC_LOAD):
        fields["amo_op"] = rng.randrange(8)
    fields.update(options.pop("fields", {}))
    return Txn(op, (line << 6) | offset, size=size, qos=qos, fields=fields, **options)


class CpuWorkload:
    """Loads, stores, evictions and maintenance over a shared footprint."""

    def __init__(self, lines, rate=0.3, count=200, weights=None, qos=None, capacity=None):
        self.lines = lines
        self.rate = rate
        self.remaining = count
        self.qos = qos
        self.capacity = capacity
        self.weights = weights or {"load": 30, "store": 30, "evict": 15, "clean": 4,
                                   "readonce": 5, "cmo": 4, "wu": 4, "nosnp": 4, "silent": 4}
        if ATOMIC_WORKLOADS and weights is None:
            self.weights["atomic"] = ATOMIC_WEIGHT

    def __call__(self, rnf, cycle):
        if self.remaining <= 0 or rnf.rng.random() >= self.rate:
            return
        if len(rnf.outstanding) >= rnf.max_outstanding:
            return
        if not rnf.connected:
            return
        rng = rnf.rng
        if self.capacity is not None and len(rnf.cache) >= self.capacity:
            candidates = [ln for ln in rnf.cache if ln not in rnf.busy_lines]
            if candidates:
                self._evict(rnf, rng.choice(candidates), cycle)
                return
        line = rng.choice(self.lines)
        if line in rnf.busy_lines:
            return
        kind = rng.choices(list(self.weights), weights=list(self.weights.values()))[0]
        state = rnf.state_of(line)
        self.remaining -= 1
        if kind == "load":
            if state == I:
                self._submit(rnf, rng.choice((Req.READ_SHARED, Req.READ_CLEAN, Req.READ_NOT_SHARED_DIRTY)), line)
        elif kind == "store":
            if state in (UC, UD):
                rnf.store(line, cycle)
            elif state == SC:
                op = rng.choice((Req.CLEAN_UNIQUE, Req.CLEAN_UNIQUE, Req.READ_UNIQUE, Req.MAKE_UNIQUE))
                self._submit(rnf, op, line, then=self._store_after)
            else:
                op = rng.choice((Req.READ_UNIQUE, Req.READ_UNIQUE, Req.MAKE_UNIQUE))
                self._submit(rnf, op, line, then=self._store_after)
        elif kind == "evict":
            if state != I:
                self._evict(rnf, line, cycle)
        elif kind == "clean":
            if state == UD:
                self._submit(rnf, Req.WRITE_CLEAN_FULL, line)
        elif kind == "readonce":
            if state == I:
                self._submit(rnf, Req.READ_ONCE, line)
        elif kind == "cmo":
            if state == I:
                self._submit(rnf, rng.choice((Req.CLEAN_SHARED, Req.CLEAN_INVALID, Req.MAKE_INVALID)), line)
            elif state in (SC, UC):
                self._submit(rnf, Req.CLEAN_SHARED, line)
        elif kind == "wu":
            if state == I:
                op = rng.choice((Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL))
                self._submit_write(rnf, op, line)
        elif kind == "nosnp":
            nline = NON_SNOOPABLE_BASE_LINE + (line & 0xFF)
            if rng.random() < 0.5:
                self._submit(rnf, Req.READ_NO_SNP, nline)
            else:
                self._submit_write(rnf, rng.choice((Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL)), nline)
        elif kind == "silent":
            rnf.silent_drop(line)
        elif kind == "atomic":
            rnf.submit(random_atomic(rng, line, qos=self.qos))

    def _submit(self, rnf, op, line, then=None):
        rnf.submit(Txn(op, line << 6, qos=self.qos, then=then))

    def _submit_write(self, node, op, line):
        size, offset = 6, 0
        if op in (Req.WRITE_UNIQUE_PTL, Req.WRITE_NO_SNP_PTL):
            size = node.rng.randrange(0, 7)
            offset = node.rng.randrange(0, 64 >> size) << size if size < 6 else 0
        node.submit(Txn(op, (line << 6) | offset, size=size, qos=self.qos))

    def _evict(self, rnf, line, cycle):
        state = rnf.state_of(line)
        rng = rnf.rng
        if state == UD:
            self._submit(rnf, Req.WRITE_BACK_FULL, line)
        elif state in (SC, UC):
            choice = rng.random()
            if choice < rnf.silent_evict:
                rnf.silent_drop(line)
            elif state == UC and choice < 0.6:
                self._submit(rnf, Req.WRITE_BACK_FULL, line)
            else:
                self._submit(rnf, Req.EVICT, line)

    @staticmethod
    def _store_after(txn, cycle):
        node = txn.node_ref
        if not node.store(txn.line, cycle) and txn.op == Req.CLEAN_UNIQUE and txn.result is None:
            node.submit(Txn(Req.READ_UNIQUE, txn.line << 6, qos=txn.qos, then=CpuWorkload._store_after))


class IoWorkload:
    """RN-I reads and writes over the shared and non-snoopable footprints."""

    def __init__(self, lines, rate=0.2, count=100, qos=None, weights=None):
        self.lines = lines
        self.rate = rate
        self.remaining = count
        self.qos = qos
        self.weights = weights or {"readonce": 30, "wu": 20, "cmo": 5, "nosnp_read": 25, "nosnp_write": 20}
        if ATOMIC_WORKLOADS and weights is None:
            self.weights["atomic"] = ATOMIC_WEIGHT

    def __call__(self, rni, cycle):
        if self.remaining <= 0 or rni.rng.random() >= self.rate:
            return
        if len(rni.outstanding) >= rni.max_outstanding:
            return
        rng = rni.rng
        self.remaining -= 1
        line = rng.choice(self.lines)
        kind = rng.choices(list(self.weights), weights=list(self.weights.values()))[0]
        if kind == "readonce":
            rni.submit(Txn(Req.READ_ONCE, line << 6, qos=self.qos))
        elif kind == "wu":
            CpuWorkload._submit_write(self, rni, rng.choice((Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL)), line)
        elif kind == "cmo":
            rni.submit(Txn(rng.choice((Req.CLEAN_SHARED, Req.CLEAN_INVALID, Req.MAKE_INVALID)),
                           line << 6, qos=self.qos))
        elif kind == "atomic":
            rni.submit(random_atomic(rng, line, qos=self.qos))
        elif kind == "nosnp_read":
            rni.submit(Txn(Req.READ_NO_SNP, (NON_SNOOPABLE_BASE_LINE + (line & 0xFF)) << 6, qos=self.qos))
        else:
            CpuWorkload._submit_write(self, rni, rng.choice((Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL)),
                                      NON_SNOOPABLE_BASE_LINE + (line & 0xFF))


# Lines of each stream that identify its stimulus
DIGEST_LINES = 64


class StreamReads:
    """ReadShared to fresh lines, each used once, with an Evict per read once full."""

    def __init__(self, first_line, stride, count, capacity=256, qos=None, rate=1.0, spread=0):
        self.next_line = first_line
        self.stride = stride
        # A spread draws each line at random from that many lines, never twice
        self.spread = spread
        self.used = set()
        self.remaining = count
        self.capacity = capacity
        self.qos = qos
        self.rate = rate
        self.resident = []
        self.issued = 0
        self.first_lines = []

    def __call__(self, rnf, cycle):
        if self.remaining <= 0 or not rnf.connected:
            return
        if self.rate < 1.0 and rnf.rng.random() >= self.rate:
            return
        while len(rnf.outstanding) + len(rnf.queue) < rnf.max_outstanding and self.remaining > 0:
            self.resident = [ln for ln in self.resident if rnf.state_of(ln) != I or ln in rnf.busy_lines]
            if len(self.resident) >= self.capacity:
                victim = next((ln for ln in self.resident if ln not in rnf.busy_lines), None)
                if victim is None:
                    return
                self.resident.remove(victim)
                rnf.submit(Txn(Req.EVICT, victim << 6, qos=self.qos))
                continue
            if self.spread:
                line = self.next_line + self.stride * rnf.rng.randrange(self.spread)
                while line in self.used:
                    line = self.next_line + self.stride * rnf.rng.randrange(self.spread)
                self.used.add(line)
            else:
                line = self.next_line
                self.next_line += self.stride
            self.remaining -= 1
            self.issued += 1
            if len(self.first_lines) < DIGEST_LINES:
                self.first_lines.append(line)
            self.resident.append(line)
            rnf.submit(Txn(Req.READ_SHARED, line << 6, qos=self.qos))
