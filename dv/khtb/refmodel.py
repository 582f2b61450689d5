# =============================================================================
# refmodel.py  Transaction-level model of the home node
# =============================================================================

import itertools
import random

from .flits import (ATOMICS, COMP_ACK_REQUIRED, COPYBACKS, NON_SNOOPABLE, NUM_RNF, READS,
                    SHARED_READS, FULL_BE, CState, Err, Req, Snp, chunks_covered, chunks_touched,
                    merge)

# -----------------------------------------------------------------------------
# Serial order of values per line
# -----------------------------------------------------------------------------


def initial_line(line):
    """Memory contents before any write, unique per line."""
    rng = random.Random(line * 7919 + 17)
    return rng.getrandbits(512)


class LineHistory:
    def __init__(self, line, data, poison=0):
        self.line = line
        self.entries = [(0, data, poison)]
        self.mem_index = 0
        self.unknown = False

    @property
    def latest(self):
        return self.entries[-1]

    def add(self, cycle, data, poison):
        self.entries.append((cycle, data, poison))

    def index_of(self, data, poison, start=0, stop=None):
        stop = len(self.entries) if stop is None else stop
        for index in range(stop - 1, start - 1, -1):
            _, value, bad = self.entries[index]
            if value == data and bad == poison:
                return index
        return None

    def index_in_window(self, data, poison, first_cycle, last_cycle):
        """Index of a value that was current at some time in the window."""
        for index, (start, value, bad) in enumerate(self.entries):
            end = self.entries[index + 1][0] if index + 1 < len(self.entries) else None
            if start > last_cycle:
                break
            if end is not None and end < first_cycle:
                continue
            if value == data and bad == poison:
                return index
        return None


class DataOracle:
    """Every observed value of a line must belong to one serial order of writes."""

    def __init__(self, errors):
        self.errors = errors
        self.lines = {}
        self.pending_writes = {}
        self.covered = set()
        self.atomics = {}
        self.atomic_initial = {}
        self.atomic_returned_data = {}

    def history(self, line):
        hist = self.lines.get(line)
        if hist is None:
            hist = self.lines[line] = LineHistory(line, initial_line(line))
        return hist

    def reset(self, write_lines):
        """A home-node reset makes lines with a write in flight unknown."""
        for line in write_lines:
            self.history(line).unknown = True
        self.pending_writes.clear()
        self.covered.clear()
        self.atomics.clear()
        self.atomic_returned_data.clear()

    def latest(self, line):
        _, data, poison = self.history(line).latest
        return data, poison

    def store(self, line, data, poison, cycle):
        self.history(line).add(cycle, data, poison)

    def check_holder(self, line, data, poison, who):
        hist = self.history(line)
        if hist.unknown:
            return
        _, value, bad = hist.latest
        if value != data or bad != poison:
            self.errors.error(f"{who}: copy of line {line:#x} is not the latest value in the serial order")

    def check_read(self, line, data, poison, first_cycle, last_cycle, who, exact=False):
        hist = self.history(line)
        if hist.unknown:
            return
        if exact:
            ok = hist.latest[1] == data and hist.latest[2] == poison
        else:
            ok = hist.index_in_window(data, poison, first_cycle, last_cycle) is not None
        if not ok:
            self.errors.error(
                f"{who}: read of line {line:#x} returned a value outside the serial order "
                f"(window {first_cycle}..{last_cycle}, {len(hist.entries)} versions)")

    def add_pending_write(self, line, data, be, poison, key):
        self.pending_writes.setdefault(line, []).append((key, data, be, poison))

    def pending_write_of(self, line, key):
        return any(w[0] == key for w in self.pending_writes.get(line, []))

    def drop_pending_write(self, line, key):
        writes = self.pending_writes.get(line, [])
        self.pending_writes[line] = [w for w in writes if w[0] != key]
        self.covered.discard(key)

    def unwritten(self, line):
        """Requesters' writes and atomics to line that no memory write has carried out."""
        return [w for w in self.pending_writes.get(line, []) if w[0] not in self.covered] + \
            list(self.atomics.get(line, []))

    # Atomics
    def add_pending_atomic(self, line, key, compute, who, initial_poisons=(None,)):
        """compute(initial, poison) gives the NewData of the atomic and its poison."""
        self.pending_writes.setdefault(line, [])
        self.atomics.setdefault(line, []).append((key, compute, who, tuple(initial_poisons)))

    def _apply_atomic(self, line, mem_data, mem_poison, cycle):
        """Take a memory write as the NewData of a pending atomic, if it is one."""
        hist = self.history(line)
        _, latest, latest_poison = hist.latest
        for item in self.atomics.get(line, []):
            key, compute, who, poisons = item
            for poison in poisons:
                start_poison = latest_poison if poison is None else poison
                if compute(latest, start_poison) != (mem_data, mem_poison):
                    continue
                self.atomics[line].remove(item)
                self.atomic_initial[key] = (latest, start_poison)
                returned = self.atomic_returned_data.pop(key, None)
                if returned is not None and returned != (latest, start_poison):
                    self.errors.error(f"{who}: InitialData returned for line {line:#x} is not the value "
                                      f"its atomic was applied to")
                if (mem_data, mem_poison) != (latest, latest_poison):
                    hist.add(cycle, mem_data, mem_poison)
                hist.mem_index = len(hist.entries) - 1
                return True
        return False

    def atomic_returned(self, line, key, data, poison, first_cycle, last_cycle, who):
        """CompData of an atomic: the value the atomic was applied to."""
        hist = self.history(line)
        if hist.unknown:
            return
        if key in self.atomic_initial:
            if self.atomic_initial[key] != (data, poison):
                self.errors.error(f"{who}: InitialData of line {line:#x} differs from the value its "
                                  f"atomic was applied to")
            return
        self.check_read(line, data, poison, first_cycle, last_cycle, who)
        self.atomic_returned_data[key] = (data, poison)

    def memory_written(self, line, mem_data, mem_poison, cycle, who, be=FULL_BE):
        """Called with the SN-F memory contents after each write, in write order.

        A partial write can only be a requester's write. A full write is a
        requester's write when it makes a value the order does not yet hold,
        and otherwise writes back a value already in the order."""
        hist = self.history(line)
        if hist.unknown:
            return
        if be == FULL_BE and self._apply_atomic(line, mem_data, mem_poison, cycle):
            return
        _, latest, latest_poison = hist.latest
        applied = []
        for key, data, write_be, poison in self.pending_writes.get(line, []):
            if be != FULL_BE and write_be != be:
                continue
            value = merge(latest, data, write_be)
            bad = (latest_poison & ~chunks_covered(write_be)) | (poison & chunks_touched(write_be))
            if value == mem_data and bad == mem_poison:
                applied.append(key)

        index = hist.index_of(mem_data, mem_poison, start=hist.mem_index)
        if applied and (be != FULL_BE or index is None):
            hist.add(cycle, mem_data, mem_poison)
            hist.mem_index = len(hist.entries) - 1
            self.drop_pending_write(line, applied[0])
            return
        if index is not None and be == FULL_BE:
            # A write whose bytes leave the line unchanged cannot be told from a
            # write-back, so it stays pending but no longer counts as lost
            hist.mem_index = index
            self.covered.update(applied)
            return

        stale = hist.index_of(mem_data, mem_poison)
        what = "an older value" if stale is not None else "a value outside the serial order"
        if be != FULL_BE:
            what = "partial data of no requester's write"
        detail = ""
        if hist.index_of(mem_data, hist.latest[2]) is not None or any(
                merge(latest, w[1], w[2]) == mem_data for w in self.pending_writes.get(line, [])):
            detail = f" (data matches, poison {mem_poison:#04x})"
        self.errors.error(f"{who}: memory of line {line:#x} written with {what}{detail}")

    def check_memory_final(self, line, mem_data, mem_poison, who):
        hist = self.history(line)
        if hist.unknown:
            return
        _, value, bad = hist.latest
        if value != mem_data or bad != mem_poison:
            self.errors.error(f"{who}: memory of line {line:#x} does not hold the last value written")


# -----------------------------------------------------------------------------
# Snoop filter model and flow expectations
# -----------------------------------------------------------------------------

class Completion:
    """What the testbench saw of one request, handed to the model.

    flit_errs lists (message, resp_err) for every response and data flit of
    the request other than RetryAck, in arrival order."""

    def __init__(self, port, op, line, ctx, resp_state, resp_err, cycle, sent_cycle,
                 bad=False, expect_bad=False, flit_errs=(), excl=None,
                 forwarded_by=None, txn_id=None, comp_ack=False):
        self.port = port
        self.txn_id = txn_id
        self.op = op
        self.line = line
        self.ctx = ctx
        self.resp_state = resp_state
        self.resp_err = resp_err
        self.cycle = cycle
        self.sent_cycle = sent_cycle
        self.bad = bad
        self.expect_bad = expect_bad
        self.flit_errs = list(flit_errs)
        # None, or the (port, lp_id) monitor of an exclusive request honoured
        # as one
        self.excl = excl
        self.forwarded_by = forwarded_by
        # A CompAck was sent, so the request held its line until it arrived
        self.comp_ack = comp_ack


# -----------------------------------------------------------------------------
# Expected RespErr of a completion
# -----------------------------------------------------------------------------

ERR_RANK = {Err.OK: 0, Err.EXOK: 1, Err.DERR: 2, Err.NDERR: 3}
CLEANING = {Req.CLEAN_UNIQUE, Req.CLEAN_SHARED, Req.CLEAN_INVALID}


def worst(*errs):
    return max(errs, key=lambda err: ERR_RANK[err])


def expected_resp_err(op, snoops, read_err, write_err, bad=False, far=False):
    """RespErr values a request's completion may carry.

    snoops holds the outcomes of the request's snoops, read_err and write_err
    the SN-F's answers for the line. More than one value is returned where the
    timing decides."""
    if bad:
        return {Err.NDERR}
    if op in COPYBACKS or op == Req.EVICT:
        return {Err.OK}
    snoop_err = Err.OK
    with_data = passed_dirty = forwarded = False
    for _, _, outcome in snoops:
        if not outcome:
            continue
        forwarded = forwarded or bool(outcome.get("fwded"))
        snoop_err = worst(snoop_err, Err(outcome.get("resp_err", Err.OK)))
        if outcome.get("data"):
            with_data = True
            passed_dirty = passed_dirty or bool(outcome.get("pass_dirty"))
    if op == Req.READ_NO_SNP:
        return {read_err}
    if op in READS:
        if forwarded:
            # The owner's CompData carries its own RespErr, and nothing else reaches the requester
            return {snoop_err}
        if not with_data:
            return {worst(snoop_err, read_err)}
        # The discarded speculative read may or may not pass its error on
        allowed = {snoop_err, worst(snoop_err, read_err)}
        if passed_dirty and op != Req.READ_UNIQUE:
            # The memory write's Comp can arrive before or after the CompData
            allowed |= {worst(err, write_err) for err in allowed}
        return allowed
    if op in CLEANING:
        return {worst(snoop_err, write_err) if passed_dirty else snoop_err}
    if op in (Req.MAKE_UNIQUE, Req.MAKE_INVALID):
        return {snoop_err}
    if op in (Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL):
        return {write_err}
    if op in (Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL):
        return {worst(snoop_err, write_err)}
    if op in ATOMICS:
        # Near or far, the InitialData read and the memory write may or may not
        # have answered before the completion was sent
        if far and op != Req.ATOMIC_STORE:
            # The SN-F's CompData carries its own RespErr, and snoop errors are logged instead
            snoop_err = Err.OK
        return {worst(snoop_err, read, write) for read in (Err.OK, read_err) for write in (Err.OK, write_err)}
    raise ValueError(f"no RespErr rule for {op}")


def resp_err_faults(comp, allowed):
    """Messages for every flit of comp whose RespErr breaks the expectation."""
    names = "/".join(err.name for err in sorted(allowed))
    where = f"{comp.op.name} from port {comp.port} line {comp.line:#x}"
    faults = []
    beats = []
    for message, err in comp.flit_errs:
        err = Err(err)
        if message == "DBIDResp":
            if err != Err.OK:
                faults.append(f"{where}: DBIDResp carries {err.name}, expected OK")
        elif message == "CompData":
            beats.append(err)
        elif err not in allowed:
            faults.append(f"{where}: {message} carries {err.name}, expected {names}")
    if beats:
        # The beats may differ, and the worse of the two is the transfer's RespErr
        ceiling = max(ERR_RANK[err] for err in allowed)
        odd = any(err not in ERR_RANK or ERR_RANK[err] > ceiling for err in beats)
        if odd or worst(*beats) not in allowed:
            faults.append(f"{where}: CompData beats carry {'/'.join(err.name for err in beats)}, "
                          f"expected {names}")
    return faults


# -----------------------------------------------------------------------------
# Exclusive monitors
# -----------------------------------------------------------------------------

EXCL_READS = {Req.READ_NO_SNP, Req.READ_CLEAN, Req.READ_SHARED, Req.READ_NOT_SHARED_DIRTY}
EXCL_STORES = {Req.CLEAN_UNIQUE, Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL}
EXCL_CLEARING = {Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL, Req.WRITE_UNIQUE_FULL,
                 Req.WRITE_UNIQUE_PTL, Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE,
                 Req.MAKE_INVALID} | ATOMICS


def excl_monitor(port, op, fields):
    """The monitor an exclusive request uses, or None where excl is ignored."""
    if not fields.get("excl") or port >= NUM_RNF or op not in EXCL_READS | EXCL_STORES:
        return None
    return (port, fields.get("lp_id", 0))


def with_exok(err):
    """RespErr of a completion that also reports an exclusive success."""
    return worst(err, Err.EXOK)


class ExclusiveHistory:
    """Sets and clears of each monitor in time, for the monitors of section 6.11.

    A monitor's own history decides which line it was last set to before a
    store was sent. Which monitors still hold a line is decided in the line's
    serial order by the home model. An exclusive read sets its monitor, and
    a store is decided, when the request becomes active, which the ports do
    not show. A read in flight when its node's monitors are cleared on a
    disconnect may or may not have survived the clear, so its set is marked
    uncertain, and a store in flight then may pass or fail."""

    def __init__(self):
        self.events = {}
        self.clears = {}

    def reset(self):
        self.events.clear()
        self.clears.clear()

    def set(self, monitor, line, cycle, sent_cycle=None):
        start = cycle if sent_cycle is None else sent_cycle
        uncertain = self.cleared_between(monitor[0], start, cycle)
        self.events.setdefault(monitor, []).append((cycle, line, uncertain))

    def disconnect(self, port, cycle):
        self.clears.setdefault(port, []).append(cycle)
        for monitor in list(self.events):
            if monitor[0] == port:
                self.events[monitor].append((cycle, None, False))

    def cleared_between(self, port, first, last):
        """True when the node's monitors were cleared by a disconnect from cycle first to last."""
        return any(first <= when <= last for when in self.clears.get(port, ()))

    def line_before(self, monitor, cycle):
        """The line the monitor was last set to before cycle, and whether that set is uncertain."""
        line = None
        uncertain = False
        for when, value, doubt in self.events.get(monitor, []):
            if when < cycle:
                line = value
                uncertain = doubt
        return line, uncertain


class SfEntry:
    __slots__ = ("presence", "uniq")

    def __init__(self, presence=0, uniq=False):
        self.presence = presence
        self.uniq = uniq


def bits(vector):
    return [n for n in range(NUM_RNF) if (vector >> n) & 1]


def expected_flow(op, requester, presence, uniq, damaged, connected):
    """Snoop opcode, target vector, allowed response states and SF after.

    requester is the RN-F number or None for an RN-I. The SF after is a
    function of the snoop outcome (whether dirty data was passed)."""
    own = (1 << requester) if requester is not None else 0
    presence &= connected
    others = presence & ~own
    u_other = uniq and others != 0
    u_own = uniq and presence == own and own != 0
    miss = presence == 0

    if damaged and miss:
        others = connected & ~own
        if op == Req.READ_ONCE:
            return Snp.CLEAN_INVALID, others, {CState.I}, None
        if op in SHARED_READS:
            return Snp.CLEAN_INVALID, others, {CState.UC}, (own, True)
        if op == Req.READ_UNIQUE:
            return Snp.UNIQUE, others, {CState.UC, CState.UD}, (own, True)
        u_other = False

    if op in NON_SNOOPABLE:
        return None, 0, {CState.I}, None
    if op == Req.READ_ONCE:
        if u_other:
            return Snp.ONCE, others, {CState.I}, None
        return None, 0, {CState.I}, None
    if op in SHARED_READS:
        if miss or u_own:
            return None, 0, {CState.UC}, (own, True)
        if not uniq:
            return None, 0, {CState.SC}, (presence | own, False)
        return Snp.NOT_SHARED_DIRTY, others, {CState.SC}, (presence | own, False)
    if op == Req.READ_UNIQUE:
        if u_other:
            return Snp.UNIQUE, others, {CState.UC, CState.UD}, (own, True)
        if others:
            return Snp.CLEAN_INVALID, others, {CState.UC}, (own, True)
        return None, 0, {CState.UC}, (own, True)
    if op == Req.CLEAN_UNIQUE:
        return (Snp.CLEAN_INVALID if others else None), others, {CState.UC}, (own, True)
    if op == Req.MAKE_UNIQUE:
        return (Snp.MAKE_INVALID if others else None), others, {CState.UC}, (own, True)
    if op in (Req.EVICT, Req.WRITE_BACK_FULL):
        left = presence & ~own
        return None, 0, {CState.I}, (left, uniq and left != 0)
    if op == Req.WRITE_CLEAN_FULL:
        return None, 0, {CState.I}, None
    if op == Req.WRITE_UNIQUE_FULL:
        return (Snp.MAKE_INVALID if others else None), others, {CState.I}, (0, False)
    if op == Req.WRITE_UNIQUE_PTL:
        return (Snp.CLEAN_INVALID if others else None), others, {CState.I}, (0, False)
    if op == Req.CLEAN_SHARED:
        return (Snp.CLEAN_SHARED if others else None), others, {CState.I}, None
    if op == Req.CLEAN_INVALID:
        return (Snp.CLEAN_INVALID if others else None), others, {CState.I}, (0, False)
    if op == Req.MAKE_INVALID:
        return (Snp.MAKE_INVALID if others else None), others, {CState.I}, (0, False)
    if op in ATOMICS:
        # A damaged-set miss is a U hit of every connected RN-F, the requester included
        everyone = connected if damaged and miss else presence
        return (Snp.UNIQUE if everyone else None), everyone, {CState.I}, (0, False)
    raise ValueError(f"no flow for {op}")


# Forwarding snoop that may replace each non-forwarding one (section 6.8)
FORWARDING = {Snp.ONCE: Snp.ONCE_FWD, Snp.NOT_SHARED_DIRTY: Snp.NOT_SHARED_DIRTY_FWD,
              Snp.UNIQUE: Snp.UNIQUE_FWD}


class HomeModel:
    """Snoop filter of the home node as the specification defines it.

    Completions of one line are applied in their order at the home node.
    Requests that release without CompAck may have their completion seen at
    the port after a later request's, so completions are held until no such
    request is outstanding and then matched against every order."""

    def __init__(self, errors, num_trk, sf_sets=2048, memory_errors=None):
        self.errors = errors
        self.memory_errors = memory_errors or (lambda line: (Err.OK, Err.OK))
        self.num_trk = num_trk
        self.sf_sets = sf_sets
        self.sf = {}
        self.snoops = {}
        # Forwarding snoops by (line, requester, txn_id), because a ReadOnce
        # without CompAck frees its context before its CompData arrives
        self.forwards = {}
        # Cycle of the first snoop of each key of snoops and forwards
        self.snoop_cycle = {}
        self.bi = {}
        # SF entries a request may have looked up, for requests ordered before
        # a back-invalidation whose completion had not yet arrived
        self.before_bi = {}
        # The same for ReadOnces without a forward that were outstanding when
        # the victim started, which may be ordered before it or after it
        self.maybe_before_bi = {}
        self.held = {}
        self.damaged = set()
        self.connected = (1 << NUM_RNF) - 1
        # Line to whether its atomics run far, set with the atomic regions
        self.far_line = None
        self.outstanding = {}
        self.strict = True
        self.applied = 0
        # Nodes between SYSCOREQ falling and reconnecting, whose snoops are neither required nor barred
        self.optional = 0
        # Cycle in which each optional node lowered SYSCOREQ
        self.left_at = {}
        self.excl_history = ExclusiveHistory()
        self.excl_holders = {}
        self.excl_passed = 0
        self.excl_failed = 0

    def reset(self):
        self.sf.clear()
        self.snoops.clear()
        self.forwards.clear()
        self.snoop_cycle.clear()
        self.bi.clear()
        self.before_bi.clear()
        self.maybe_before_bi.clear()
        self.held.clear()
        self.damaged.clear()
        self.outstanding.clear()
        self.excl_history.reset()
        self.excl_holders.clear()

    def set_of(self, line):
        return line % self.sf_sets

    def leave(self, rnf, cycle=0):
        """SYSCOREQ fell: lookups mask the node through connected, its snoops become optional
        and its exclusive monitors are cleared."""
        self.optional |= 1 << rnf
        self.left_at[rnf] = cycle
        self.excl_history.disconnect(rnf, cycle)
        for holders in self.excl_holders.values():
            holders -= {monitor for monitor in holders if monitor[0] == rnf}

    def join(self, rnf):
        """The clean-up sweep has cleared the node's presence bits before its reconnect."""
        bit = 1 << rnf
        self.optional &= ~bit
        self.left_at.pop(rnf, None)
        for line in list(self.sf):
            entry = self.sf[line]
            entry.presence &= ~bit
            if not entry.presence:
                del self.sf[line]

    def entry(self, line):
        return self.sf.get(line, SfEntry())

    # Requests seen at the ports
    def request_sent(self, key, op, line, cycle, txn_id=None):
        self.outstanding[key] = (op, line, cycle, txn_id)
        self.maybe_before_bi.pop((line, key[0], txn_id), None)

    def request_done(self, key):
        self.outstanding.pop(key, None)

    # Snoops seen at the RN-F ports
    def snoop_seen(self, rnf, flit, outcome, cycle):
        line = flit.addr
        if flit.txn_id >= self.num_trk:
            self._bi_snoop(rnf, flit, cycle)
            return
        op = Snp(flit.opcode)
        if op in FORWARDING.values():
            key = (line, flit.fwd_nid, flit.fwd_txn_id)
            seen = self.forwards
        else:
            key = (line, flit.txn_id)
            seen = self.snoops
        self.snoop_cycle.setdefault(key, cycle)
        seen.setdefault(key, []).append((rnf, op, outcome))

    def _bi_snoop(self, rnf, flit, cycle):
        line = flit.addr
        if flit.opcode != Snp.CLEAN_INVALID:
            self.errors.error(f"back-invalidation of line {line:#x} to RN-F {rnf} uses {flit.op_name()}")
        states = [self.entry(line)]
        if line in self.held:
            # The victim is ordered after every completion already seen on its line
            states = self._drain(line, final=True)
        record = self.bi.get(line)
        if record is None or record[0] != flit.txn_id:
            # A forwarded ReadOnce without CompAck releases on the owner's
            # response, so the victim can start before its CompData arrives
            for key in self.forwards:
                if key[0] == line:
                    self.before_bi[key] = states
            # A ReadOnce releases once its last CompData beat has entered the
            # egress queue (interface section 8), so one whose completion is
            # still to arrive may have looked up before the victim started
            for (port, _), (op, req_line, _, txn_id) in self.outstanding.items():
                if req_line == line and op == Req.READ_ONCE and txn_id is not None:
                    self.maybe_before_bi[(line, port, txn_id)] = states
            entry = self.entry(line)
            expected = entry.presence & self.connected
            if self.set_of(line) in self.damaged and not expected:
                expected = self.connected
            self.bi[line] = record = [flit.txn_id, expected, 0]
            self.sf.pop(line, None)
        if (record[2] >> rnf) & 1:
            self.errors.error(f"back-invalidation of line {line:#x} snoops RN-F {rnf} twice")
        elif not (record[1] >> rnf) & 1 and self.strict and not (self.optional >> rnf) & 1:
            self.errors.error(f"back-invalidation of line {line:#x} snoops RN-F {rnf}, not in its presence")
        record[2] |= 1 << rnf

    def _bi_close(self, line):
        record = self.bi.pop(line, None)
        if record and record[1] & ~record[2] & self.connected:
            self.errors.error(f"back-invalidation of line {line:#x} missed RN-F(s) {bits(record[1] & ~record[2])}")

    def damage(self, line):
        """An uncorrectable SF error dropped the entry of line."""
        self.sf.pop(line, None)
        self.damaged.add(self.set_of(line))

    # Completions seen at the requester
    def completion(self, comp):
        if comp.bad:
            self._check_resp_err(comp, [])
            return
        key = (comp.line, comp.ctx)
        forward_key = (comp.line, comp.port, comp.txn_id)
        states = self.before_bi.pop(forward_key, None)
        maybe_states = self.maybe_before_bi.pop(forward_key, None)
        if states is None and maybe_states is None:
            self._bi_close(comp.line)
        # Take the snoops now, because the context can be reused on this line.
        # A forwarded read sent its forwarding snoop alone, and a ReadOnce
        # without CompAck can see its CompData after a later request on the
        # line has snooped with the same context, so it takes none by context.
        comp.snoops = self.forwards.pop(forward_key, [])
        if comp.forwarded_by is None:
            comp.snoops = self.snoops.pop(key, []) + comp.snoops
            self.snoop_cycle.pop(key, None)
        comp.order_cycle = comp.cycle
        forward_cycle = self.snoop_cycle.pop(forward_key, None)
        if comp.forwarded_by is not None and comp.op not in COMP_ACK_REQUIRED and forward_cycle is not None:
            # Only a forward without CompAck can complete after its release
            comp.order_cycle = forward_cycle
        # The lookup came before the completion, so a node that leaves while
        # the completion is held still counted for it
        comp.connected = self.connected
        comp.optional = self.optional
        # Nodes that left after the request was sent may have counted in its lookup without a snoop
        comp.recent = 0
        for rnf, cycle in self.left_at.items():
            if cycle >= comp.sent_cycle:
                comp.recent |= 1 << rnf
        if comp.excl is not None and comp.op in EXCL_READS:
            self.excl_history.set(comp.excl, comp.line, comp.cycle, comp.sent_cycle)
        self._check_resp_err(comp, comp.snoops)
        if states is not None:
            self._before_bi(comp, states)
            return
        if maybe_states is not None:
            if self._before_bi_errors(comp, maybe_states) is None:
                self.applied += 1
                return
            # Ordered after the victim, which has therefore finished
            self._bi_close(comp.line)
        self.held.setdefault(comp.line, []).append(comp)
        self._drain(comp.line)

    def _before_bi(self, comp, states):
        """A request ordered before the back-invalidation of its line.

        Its lookup found one of the entries that the completions ordered
        before the victim passed through. The victim has since replaced the
        entry, so nothing is committed."""
        for message in self._before_bi_errors(comp, states) or []:
            self.errors.error(message)
        self.applied += 1

    def _before_bi_errors(self, comp, states):
        """None when comp fits one of states, else the errors against the latest."""
        first_errors = None
        for entry in reversed(states):
            errors, _, _, _ = self._run(comp.line, entry, [comp])
            if not errors:
                return None
            if first_errors is None:
                first_errors = errors
        return first_errors

    def _check_resp_err(self, comp, snoops):
        read_err, write_err = self.memory_errors(comp.line)
        far = self.far_line is not None and self.far_line(comp.line)
        allowed = expected_resp_err(comp.op, snoops, read_err, write_err,
                                    bad=comp.bad or comp.expect_bad, far=far)
        if comp.excl is not None and not comp.bad:
            # A failing store ends with OK. Whether it should have failed is
            # decided in line order.
            allowed = {with_exok(err) for err in allowed}
            if comp.op in EXCL_STORES:
                allowed.add(Err.OK)
        for message in resp_err_faults(comp, allowed):
            self.errors.error(message)

    def _blocking(self, line, comps):
        """True while a request that may have released first is outstanding.

        A request that has already snooped the line is ordered before a
        CopyBack or Evict of the snooped node whose completion arrives first,
        so that completion waits for it."""
        last = comps[-1].cycle
        for op, req_line, sent, _ in self.outstanding.values():
            if req_line == line and op not in COMP_ACK_REQUIRED and sent <= last:
                return True
        copyback_ports = {comp.port for comp in comps if comp.op in COPYBACKS or comp.op == Req.EVICT}
        for key, seen in list(self.snoops.items()) + list(self.forwards.items()):
            if key[0] == line and any(rnf in copyback_ports for rnf, _, _ in seen):
                return True
        return False

    def _drain(self, line, final=False):
        """Apply the held completions of line, and return the SF entries
        that the order applied passed through, the first before any of them."""
        comps = self.held.get(line)
        if not comps:
            return [self.entry(line)]
        if not final and self._blocking(line, comps):
            return [self.entry(line)]
        del self.held[line]
        start = self.entry(line)
        # A forward is ordered by its snoop, because it can complete after its release
        comps = sorted(comps, key=lambda comp: comp.order_cycle)
        orders = [comps]
        if 1 < len(comps) <= 4:
            orders = [list(p) for p in itertools.permutations(comps)]
        elif len(comps) > 4:
            orders.append(self._snooped_first(comps))
        first_errors = None
        for order in orders:
            errors, end, holders, states = self._run(line, start, order)
            if not errors:
                self._commit(line, order, end, holders)
                return states
            if first_errors is None:
                first_errors = errors
        if len(comps) > 4:
            for base in orders:
                order = self._early_releases_ahead(line, start, base)
                if order is not None:
                    _, end, holders, states = self._run(line, start, order)
                    self._commit(line, order, end, holders)
                    return states
        for message in first_errors:
            self.errors.error(message)
        _, end, holders, states = self._run(line, start, comps)
        self._commit(line, comps, end, holders)
        return states

    @staticmethod
    def _released_early(comp):
        """The request released without waiting for a CompAck, so its
        completion can reach its port after that of a request ordered behind it."""
        return comp.op not in COMP_ACK_REQUIRED and not getattr(comp, "comp_ack", False)

    @staticmethod
    def _moves_ahead(order, index, highest):
        """Orders with order[index] moved ahead, to each place from highest
        down. A completion seen at or before the cycle the request was sent
        was ordered before it, so no move passes one."""
        comp = order[index]
        for place in range(index - 1, -1, -1):
            if order[place].cycle <= comp.sent_cycle:
                return
            if place <= highest:
                yield order[:place] + [comp] + order[place:index] + order[index + 1:]

    def _first_fault(self, line, start, order):
        """Index of the first completion of order that breaks a rule, or None."""
        entry = SfEntry(start.presence, start.uniq)
        holders = set(self.excl_holders.get(line, ()))
        for index, comp in enumerate(order):
            errors = []
            if self._exclusive(line, comp, holders, errors):
                entry = self._apply(line, entry, comp, errors)
            if errors:
                return index
        return None

    def _early_releases_ahead(self, line, start, order):
        """An order that passes, found from order by moving completions of
        requests that released early ahead of the first completion that fails,
        or None.

        Each step moves one such completion, the failing one or a later one,
        to the nearest place at which every completion up to the failing
        position passes, so the steps end within one per completion."""
        order = list(order)
        fault = self._first_fault(line, start, order)
        while fault is not None:
            # Only a place at or before the failing position can help it
            candidates = [self._moves_ahead(order, index, fault) for index in range(fault, len(order))
                          if self._released_early(order[index])]
            step = None
            for moves in candidates:
                for candidate in moves:
                    index = self._first_fault(line, start, candidate)
                    if index is None or index > fault:
                        step = candidate, index
                        break
                if step is not None:
                    break
            if step is None:
                return None
            order, fault = step
        return order

    @staticmethod
    def _snooped_first(comps):
        """Completion order, except that a request which snooped a node is
        moved ahead of that node's CopyBack or Evict completed just before it.

        Its snoop shows that its lookup still found the node present, so it
        was ordered before the CopyBack even though its completion came later."""
        order = list(comps)
        for index in range(1, len(order)):
            comp = order[index]
            snooped = {rnf for rnf, _, _ in comp.snoops}
            for earlier in range(index - 1, -1, -1):
                other = order[earlier]
                if other.port in snooped and (other.op in COPYBACKS or other.op == Req.EVICT):
                    order.insert(earlier, order.pop(index))
                    break
                if other.port in snooped:
                    break
        return order

    def _commit(self, line, order, end, holders):
        for comp in order:
            self.applied += 1
            if comp.excl is not None and comp.op in EXCL_STORES:
                if comp.resp_err == Err.OK:
                    self.excl_failed += 1
                else:
                    self.excl_passed += 1
        if holders:
            self.excl_holders[line] = holders
        else:
            self.excl_holders.pop(line, None)
        if end.presence:
            self.sf[line] = end
        else:
            self.sf.pop(line, None)

    def _run(self, line, start, order):
        entry = SfEntry(start.presence, start.uniq)
        holders = set(self.excl_holders.get(line, ()))
        errors = []
        states = [entry]
        for comp in order:
            if self._exclusive(line, comp, holders, errors):
                entry = self._apply(line, entry, comp, errors)
            states.append(entry)
        return errors, entry, holders, states

    def _exclusive(self, line, comp, holders, errors):
        """Monitor rules of one completion in line order. False for a failing
        CleanUnique, which sends no snoop and leaves the SF as it was."""
        where = f"{comp.op.name} from port {comp.port} line {line:#x}"
        if comp.excl is not None and comp.op in EXCL_READS:
            holders.add(comp.excl)
            return True
        if comp.excl is not None and comp.op in EXCL_STORES:
            last_line, uncertain = self.excl_history.line_before(comp.excl, comp.sent_cycle)
            # A store in flight when its node disconnects may be decided before the clear or after it
            uncertain = uncertain or self.excl_history.cleared_between(comp.excl[0], comp.sent_cycle, comp.cycle)
            should_pass = comp.excl in holders and last_line == line
            passed = comp.resp_err != Err.OK
            if passed != should_pass and not (uncertain and last_line == line):
                errors.append(f"{where}: exclusive store of monitor {comp.excl} "
                              f"{'passed' if passed else 'failed'}, expected the opposite")
            if not passed:
                if comp.op == Req.CLEAN_UNIQUE:
                    if comp.snoops:
                        errors.append(f"{where}: failing exclusive CleanUnique sent snoops")
                    if comp.resp_state is not None and comp.resp_state != CState.SC:
                        errors.append(f"{where}: failing exclusive CleanUnique got Comp "
                                      f"{CState(comp.resp_state).name}, expected SC")
                    return False
                return True
            holders.intersection_update({comp.excl})
            return True
        if comp.op in EXCL_CLEARING and not comp.bad:
            holders.clear()
        return True

    def _apply(self, line, entry, comp, errors):
        """The flow as the SF saw it: a node that has lowered SYSCOREQ may or may not have counted."""
        connected = getattr(comp, "connected", self.connected)
        optional = getattr(comp, "optional", self.optional)
        # Only a lookup made before the node left can count it, so the request
        # must have been sent no later than the cycle SYSCOREQ fell
        recent = getattr(comp, "recent", 0) & optional
        seen_optional = 0
        for rnf, _, _ in comp.snoops:
            seen_optional |= (1 << rnf) & recent
        if not optional:
            return self._apply_with(line, entry, comp, errors, connected)
        first = []
        result = self._apply_with(line, entry, comp, first, connected)
        if first:
            for counted in (connected | seen_optional, connected | seen_optional | recent):
                alternative = []
                other = self._apply_with(line, entry, comp, alternative, counted)
                if not alternative:
                    return other
        errors.extend(first)
        return result

    def _apply_with(self, line, entry, comp, errors, connected):
        requester = comp.port if comp.port < NUM_RNF else None
        damaged = self.set_of(line) in self.damaged
        snoop_op, targets, states, after = expected_flow(
            comp.op, requester, entry.presence, entry.uniq, damaged, connected)
        seen = comp.snoops
        seen_targets = 0
        passed_dirty = False
        gave_ud = False
        forwarder = None
        # A single U owner outside a damaged set may get the forwarding snoop
        damaged_miss = damaged and not entry.presence & connected
        allowed = {snoop_op}
        if comp.op in READS and snoop_op in FORWARDING and not damaged_miss and \
                bin(targets).count("1") == 1:
            allowed.add(FORWARDING[snoop_op])
        for rnf, op, outcome in seen:
            seen_targets |= 1 << rnf
            if op not in allowed:
                errors.append(f"{comp.op.name} from port {comp.port} line {line:#x}: "
                              f"snoop {op.name} to RN-F {rnf}, expected {snoop_op.name if snoop_op else 'none'}")
            if outcome and outcome.get("pass_dirty"):
                passed_dirty = True
            if outcome and outcome.get("fwded"):
                forwarder = rnf
                gave_ud = outcome.get("fwd_state") == CState.UD
        if comp.resp_state is not None and forwarder != comp.forwarded_by:
            errors.append(f"{comp.op.name} from port {comp.port} line {line:#x}: CompData from "
                          f"{'RN-F %d' % comp.forwarded_by if comp.forwarded_by is not None else 'the home node'}, "
                          f"forward made by {'RN-F %d' % forwarder if forwarder is not None else 'no owner'}")
        if self.strict and seen_targets != targets:
            errors.append(f"{comp.op.name} from port {comp.port} line {line:#x}: "
                          f"snooped {bits(seen_targets)}, expected {bits(targets)}")
        elif targets & ~seen_targets:
            errors.append(f"{comp.op.name} from port {comp.port} line {line:#x}: "
                          f"holders {bits(targets & ~seen_targets)} not snooped")
        if comp.resp_state is not None and comp.resp_state not in states:
            errors.append(f"{comp.op.name} from port {comp.port} line {line:#x}: "
                          f"response state {CState(comp.resp_state).name}, "
                          f"expected {'/'.join(s.name for s in sorted(states))}")
        if comp.op == Req.READ_UNIQUE and comp.resp_state is not None:
            want_ud = (passed_dirty and snoop_op in (Snp.UNIQUE,) and forwarder is None) or gave_ud
            if want_ud != (comp.resp_state == CState.UD) and comp.resp_state in (CState.UC, CState.UD):
                errors.append(f"ReadUnique from port {comp.port} line {line:#x}: "
                              f"state {CState(comp.resp_state).name} after passed_dirty={passed_dirty}")
        if comp.op == Req.ATOMIC_STORE:
            merged = any(message == "CompDBIDResp" for message, _ in comp.flit_errs)
            if merged and targets:
                errors.append(f"AtomicStore from port {comp.port} line {line:#x}: CompDBIDResp "
                              f"with snoop targets {bits(targets)}")
            elif not merged and not targets:
                errors.append(f"AtomicStore from port {comp.port} line {line:#x}: separate Comp "
                              "with no snoop target")
        if after is None:
            return entry
        presence, uniq = after
        if requester is not None and not (connected >> requester) & 1:
            # A lookup never records a node that is not connected
            presence &= ~(1 << requester)
            uniq = uniq and presence != 0
        return SfEntry(presence, uniq)

    def flush(self):
        for line in list(self.held):
            self._drain(line, final=True)
        for line in list(self.bi):
            self._bi_close(line)
        leftover = [key for key, value in list(self.snoops.items()) + list(self.forwards.items()) if value]
        if leftover and self.strict:
            lines = sorted({key[0] for key in leftover})[:4]
            self.errors.error(f"snoops with no completed request, lines {[hex(x) for x in lines]}")
