# =============================================================================
# test_error_meetings.py  Two error sources meeting at the error log
# =============================================================================

import random

import pyuvm

from khtb.directed import FAR_LINE, far_region
from khtb.errlog import ERR_KINDS, sn_node
from khtb.flits import NODE_HN, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit, sn_port
from khtb.nodes import Txn
from khtb.regtest import RegisterTest

CPU_LINE = 0x9000
TAG_0 = 9
RESP_I = (0, CState.I, 0)
DIRTY_PASSED = (1, CState.I, 1)

# Each unit counts an event within three cycles of raising it (interface
# specification, section 10.5), so offsets of -6 to +6 between the two units'
# events reach every offset of -3 to +3 at the log.
SPREAD = 6
TXN_LIMIT = 3000

# Delay steps tried about the predicted delay, each with every setting of the
# sources' own timing (snoop delay, requester and opcode), so a target offset
# that SF lookup slots or two flows sharing a pipeline make the first guess
# miss is still reached
NUDGES = (0, -1, 1, -2, 2, -3, 3)
TUNES = 4
EXTRA_TRIALS = 12


def far_atomic(line, data, op=Req.ATOMIC_LOAD, size=3):
    fields = {"endian": 0}
    if op in (Req.ATOMIC_LOAD, Req.ATOMIC_STORE):
        fields["amo_op"] = 0
    return Txn(op, line << 6, size=size, fields=fields, data=data)


def events_since(bench, start, kind, addr=None, port=None):
    return [(cycle, unit, event) for cycle, unit, event in bench.errlog.events
            if cycle >= start and event.kind == kind
            and (addr is None or event.addr == addr) and (port is None or event.port == port)]


# -----------------------------------------------------------------------------
# Error sources
# -----------------------------------------------------------------------------

class Source:
    """One error of a flow, armed before the trial and fired at a chosen cycle.

    The two sources of a pair take their lines from different SF banks, so
    the flows of a trial never wait for each other's lookups."""

    name = ""
    kind = None
    reporting = True

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.txns = []
        self.start = None

    async def arm(self):
        pass

    def tune(self, step):
        pass

    def fire(self, cycle):
        raise NotImplementedError

    def done(self):
        return all(txn.done for txn in self.txns)

    def when(self):
        """Cycle of the event at its unit's port, or None while not seen."""
        found = self.found()
        return found[0][0] if found else None

    def found(self):
        return events_since(self.bench, self.start, self.kind, self.addr, self.port)

    def counts(self):
        """Errors of each kind the stimulus must add to ERR_COUNT."""
        return {int(self.kind): 1}


class SnoopError(Source):
    """A UC holder answers a far AtomicLoad's SnpUnique with NDERR, which is logged."""

    name = "snoop response"
    kind = ErrKind.SN_RESP
    holder = 0
    requester = 1

    async def arm(self):
        bench = self.bench
        self.line = FAR_LINE + 0x200 + 4 * self.index
        self.addr = self.line << 6
        self.port = None
        await bench.make_state(self.holder, self.line, CState.UC)
        bench.rnf[self.holder].snoop_plan[self.line] = {"choice": RESP_I, "resp_err": Err.NDERR}
        # The port of a far atomic's snoop error is not fixed by section 11.1
        for node in (NODE_HN, sn_node(0), sn_node(1)):
            bench.errlog.expect(ErrKind.SN_RESP, node, self.addr, count=(0, 1), what="far atomic snoop NDERR")

    def tune(self, step):
        self.bench.rnf[self.holder].snoop_delay = step % 4

    def fire(self, cycle):
        txn = far_atomic(self.line, self.bench.rng.getrandbits(512))
        self.txns.append(txn)
        self.bench.rnf[self.requester].submit(txn)


class WriteError(Source):
    """The SN-F answers a WriteBackFull's memory write with NDERR, logged since the requester is done."""

    name = "SN-F write response"
    kind = ErrKind.SN_RESP
    owner = 2

    async def arm(self):
        bench = self.bench
        self.line = self.pick_line()
        self.addr = self.line << 6
        self.port = sn_node(sn_port(self.line))
        sn = bench.sn[sn_port(self.line)]
        sn.write_err[self.line] = Err.NDERR
        sn.write_resp = "combined"
        await bench.make_state(self.owner, self.line, CState.UD)
        bench.errlog.expect(ErrKind.SN_RESP, self.port, self.addr, what="WriteBackFull memory write NDERR")

    def pick_line(self):
        return CPU_LINE + 4 * self.index + 1

    def fire(self, cycle):
        txn = Txn(Req.WRITE_BACK_FULL, self.addr)
        self.txns.append(txn)
        self.bench.rnf[self.owner].submit(txn)


class OtherPortWriteError(WriteError):
    """The same on the other SN-F port, from another owner."""

    owner = 5

    def pick_line(self):
        line = CPU_LINE + 0xC00 + 4 * self.index + 2
        if sn_port(line) == sn_port(super().pick_line()):
            line += 0x100
        return line


class BackInvalidationError(Source):
    """A full SF set of one UC holder, one more line, and NDERR on the victim's back-invalidation snoop response.

    A back-invalidation has no requester, so its snoop error is logged with
    port 12 (section 11.1). With write_error set, the holder is UD, answers
    with DERR data, and the SN-F answers the victim's write with NDERR, which
    is logged with the SN-F port."""

    name = "back-invalidation snoop response"
    kind = ErrKind.SN_RESP
    holder = 6
    requester = 7
    write_error = False

    async def arm(self):
        bench = self.bench
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        base = CPU_LINE + 0x600 + 4 * self.index + 3
        self.lines = [base + k * bench.sf_sets for k in range(17)]
        self.port = NODE_HN
        self.addr = None
        for line in self.lines[:16]:
            if self.write_error:
                await bench.make_state(self.holder, line, CState.UD)
                bench.rnf[self.holder].snoop_plan[line] = {"choice": DIRTY_PASSED, "resp_err": Err.DERR}
                bench.sn[sn_port(line)].write_err[line] = Err.NDERR
            else:
                await bench.make_state(self.holder, line, CState.UC)
                bench.rnf[self.holder].snoop_plan[line] = {"choice": RESP_I, "resp_err": Err.NDERR}
        addrs = [line << 6 for line in self.lines[:16]]
        bench.errlog.expect(ErrKind.SN_RESP, NODE_HN, addrs, what="back-invalidation snoop error")
        if self.write_error:
            for port in (0, 1):
                bench.errlog.expect(ErrKind.SN_RESP, sn_node(port), addrs, count=(0, 1),
                                    what="back-invalidation write NDERR")

    def tune(self, step):
        self.bench.rnf[self.holder].snoop_delay = step % 4

    def fire(self, cycle):
        txn = Txn(Req.READ_SHARED, self.lines[16] << 6)
        self.txns.append(txn)
        self.bench.rnf[self.requester].submit(txn)

    def found(self):
        addrs = {line << 6 for line in self.lines[:16]}
        return [(cycle, unit, event) for cycle, unit, event in events_since(self.bench, self.start, self.kind)
                if event.port == NODE_HN and event.addr in addrs]

    def counts(self):
        return {int(self.kind): 2 if self.write_error else 1}


class BackInvalidationWriteError(BackInvalidationError):
    """The same with NDERR on the victim's write as well: two errors of one flow."""

    name = "back-invalidation snoop response and write"
    write_error = True

    def tune(self, step):
        super().tune(step)
        for sn in self.bench.sn:
            sn.write_resp = ("combined", "split", "comp_first")[step % 3]


class SfCorrected(Source):
    """A single-bit flip in the looked-up entry, found by a ReadShared of another RN-F."""

    name = "SF ECC"
    kind = ErrKind.SF_CORRECTED
    holder = 3
    requester = 4
    opcode = Req.READ_SHARED

    async def arm(self):
        bench = self.bench
        self.line = CPU_LINE + 0x400 + 4 * self.index + 2
        self.addr = self.line << 6
        self.port = NODE_HN
        await bench.make_state(self.holder, self.line, CState.UC)
        # A fresh set places the line in way 0, macro 0 position 0
        bank, row, _ = bench.sf_place(self.line)
        await bench.sf_inject(bench.FLIP, bank, 0, row, TAG_0)
        bench.errlog.expect(ErrKind.SF_CORRECTED, NODE_HN, self.addr, what="flipped tag bit")

    def tune(self, step):
        self.requester = 4 + step % 2
        self.opcode = (Req.READ_SHARED, Req.READ_ONCE)[step // 2 % 2]

    def fire(self, cycle):
        txn = Txn(self.opcode, self.addr)
        self.txns.append(txn)
        self.bench.rnf[self.requester].submit(txn)


class StrayData(Source):
    """A data beat from an RN-I naming no transaction."""

    name = "link stray data"
    kind = ErrKind.STRAY_DAT
    sender = 10

    async def arm(self):
        self.addr = 0
        self.port = self.sender
        self.bench.errlog.expect(ErrKind.STRAY_DAT, self.sender, what="stray NCBWrData")

    def fire(self, cycle):
        flit = DatFlit(src_id=self.sender, tgt_id=NODE_HN, txn_id=0x80 + self.index % 64,
                       opcode=Dat.NCB_WR_DATA, data_id=0, be=0xFFFFFFFF, data=0x5A5A << 8, poison=0x3)
        self.bench.rn_links[self.sender].send("dat", flit, cycle)


class PoisonedData(Source):
    """A UD owner's snoop data with every chunk poisoned: poison is carried, never logged (section 11.1)."""

    name = "data poison"
    reporting = False
    owner = 6
    requester = 7

    async def arm(self):
        bench = self.bench
        self.line = CPU_LINE + 0x800 + 4 * self.index + 3
        self.beats = []
        await bench.make_state(self.owner, self.line, CState.UD)
        entry = bench.rnf[self.owner].cache[self.line]
        entry.poison = 0xFF
        bench.oracle.store(self.line, entry.data, 0xFF, bench.cycle)
        sent = bench._sent_to_hn

        def watch(port, key, flit, cycle):
            if port == self.owner and key == "dat" and flit.poison:
                self.beats.append(cycle)
            sent(port, key, flit, cycle)

        self.restore = sent
        bench._sent_to_hn = watch

    def tune(self, step):
        self.bench.rnf[self.owner].snoop_delay = step % 4

    def fire(self, cycle):
        txn = Txn(Req.READ_SHARED, self.line << 6)
        self.txns.append(txn)
        self.bench.rnf[self.requester].submit(txn)

    def when(self):
        return self.beats[0] if self.beats else None

    def found(self):
        return []

    def counts(self):
        return {}

    def done(self):
        finished = super().done() and bool(self.beats)
        if finished and self.restore is not None:
            self.bench._sent_to_hn = self.restore
            self.restore = None
        return finished


SOURCES = {
    "snoop":                       SnoopError,
    "back-invalidation":           BackInvalidationError,
    "back-invalidation and write": BackInvalidationWriteError,
    "write":                       WriteError,
    "other write":                 OtherPortWriteError,
    "sf":                          SfCorrected,
    "stray":                       StrayData,
    "poison":                      PoisonedData,
}


# -----------------------------------------------------------------------------
# Pair sweep
# -----------------------------------------------------------------------------

class Schedule:
    """Calls each action in the given cycle, from the bench's cycle loop."""

    def __init__(self, bench):
        self.bench = bench
        self.actions = {}
        bench.hooks.insert(0, self.run)

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def run(self, cycle):
        for action in self.actions.pop(cycle, []):
            action(cycle)


class PairSweep(RegisterTest):
    """Both sources of the pair, their events swept from -6 to +6 cycles apart at the units' ports.

    Two events of one unit are swept from -3 to +3, since they share the
    unit's path to the log.

    Every trial checks ERR_COUNT of every kind against the errors the stimulus
    caused, and ERR_FIRST, ERR_ADDR and IRQ_STATUS against the events seen,
    then clears the capture for the next trial."""

    pair = ()

    async def body(self, bench):
        far_region(bench)
        self.schedule = Schedule(bench)
        self.totals = [0] * ERR_KINDS
        self.index = 0
        self.offsets = {}
        self.units = set()
        first, second = self.pair
        label = f"{first}+{second}"

        # Offset of the second event against the first, for a zero delay between the stimuli
        skew = await self.trial(0)
        if skew is None:
            bench.errors.error(f"{label}: the first trial gave no offset")
            bench.errors.check()
        # Two events of one unit take one path to the log, so their offset there is the offset at the
        # unit, and a unit raises one event a cycle. Events of two units need -6 to +6 at the units.
        one_unit = self.one_unit()
        spread = 3 if one_unit is not None else SPREAD
        rng = random.Random(len(label))
        missed = []
        for target in range(-spread, spread + 1):
            grid = [(nudge, tune) for nudge in NUDGES for tune in range(TUNES)]
            grid += [(rng.randint(-4, 4), rng.randrange(TUNES)) for _ in range(EXTRA_TRIALS)]
            for nudge, tune in grid:
                if target in self.offsets or (target == 0 and one_unit is not None and nudge):
                    break
                delay = target - skew + nudge
                offset = await self.trial(delay, tune)
                # Only the untuned trials predict the next delay
                if offset is not None and tune == 0:
                    skew = offset - delay
            if target not in self.offsets:
                missed.append(target)
        if one_unit is not None and 0 in missed and self.one_unit() == one_unit:
            missed.remove(0)
            bench.log.info(f"{label}: both errors are raised by unit {one_unit}, which raises one event a cycle, "
                           f"and none of {self.index} trials merged them, so offset 0 is not reachable")
        if missed:
            bench.errors.error(f"{label}: offsets {missed} between the events never reached in {self.index} "
                               f"trials (offsets reached {sorted(self.offsets)})")
        reached = ", ".join(f"{offset}:{len(self.offsets[offset])}" for offset in sorted(self.offsets))
        bench.log.info(f"pair {label} trials={self.index} offsets_reached={reached}")
        bench.errors.check()

    async def trial(self, delay, step=0):
        """Fire the pair with the second source delay cycles after the first; the offset of their events."""
        bench = self.bench
        first_cls, second_cls = (SOURCES[name] for name in self.pair)
        first = first_cls(bench, self.index)
        second = second_cls(bench, self.index)
        self.index += 1
        await first.arm()
        await second.arm()
        # Only the second source's own timing moves, so the setting changes the offset
        first.tune(0)
        second.tune(step)
        await bench.settle()
        # Alternate trials start a cycle later, so the flows meet the SF lookup slots in either phase
        start = bench.cycle + 4 + self.index % 2
        first.start = second.start = start
        self.schedule.at(start + max(0, -delay), first.fire)
        self.schedule.at(start + max(0, delay), second.fire)
        await bench.cycles(6 + abs(delay))
        await bench.wait_for(lambda: first.done() and second.done() and None not in self.locate(first, second),
                             TXN_LIMIT, f"the {first.name} and {second.name} errors")
        await bench.settle()
        await bench.cycles(8)

        # Every error of the stimulus counted once, whatever the offset, also when merged into one event
        caused = {}
        for source in (first, second):
            for kind, count in source.counts().items():
                self.totals[kind] += count
                caused[kind] = caused.get(kind, 0) + count
        for kind in range(ERR_KINDS):
            raised = [event for _, _, event in events_since(bench, start, kind)]
            if sum(event.count for event in raised) != caused.get(kind, 0):
                bench.errors.error(f"trial {self.index - 1} ({first.name} and {second.name}, delay {delay}): "
                                   f"events of kind {ErrKind(kind).name} stand for "
                                   f"{sum(event.count for event in raised)} errors, the stimulus caused "
                                   f"{caused.get(kind, 0)} ({raised})")
        await bench.errlog.compare_registers(bench.apb, bench.regs,
                                             f"{first.name} and {second.name}, delay {delay}")
        for kind in range(ERR_KINDS):
            count = await bench.apb.read_ok(bench.regs.offset(f"ERR_COUNT[{kind}]"))
            if count != self.totals[kind]:
                bench.errors.error(f"ERR_COUNT[{kind}] ({ErrKind(kind).name}) reads {count} after trial "
                                   f"{self.index - 1} ({first.name} and {second.name}, delay {delay}), "
                                   f"the stimulus caused {self.totals[kind]}")
        result = await bench.apb.write_ok(bench.regs.offset("ERR_FIRST"), bench.regs.h["KH_ERR_VALID"])
        bench.errlog.capture_cleared(result.cycle)

        times = self.locate(first, second)
        offset = None if None in times else times[1] - times[0]
        merged = [event for _, _, event in events_since(bench, start, first.kind) if event.count > 1]
        units = [sorted({unit for _, unit, _ in source.found()}) for source in (first, second)]
        ports = [sorted({event.port for _, _, event in source.found()}) for source in (first, second)]
        self.units.update(units[0] + units[1])
        bench.log.info(f"trial {self.index - 1} delay {delay} tune {step}: {first.name} at {times[0]} units "
                       f"{units[0]} ports {ports[0]}, {second.name} at {times[1]} units {units[1]} ports "
                       f"{ports[1]}, offset {offset}{' (merged)' if merged else ''}")
        if offset is not None:
            self.offsets.setdefault(offset, []).append(delay)
        bench.errors.check()
        return offset

    def one_unit(self):
        """The unit that raised every event of the pair, when there is only one."""
        reporting = all(SOURCES[name].reporting for name in self.pair)
        return next(iter(self.units)) if reporting and len(self.units) == 1 else None

    def locate(self, first, second):
        """Cycle of each source's event; one merged into the other's event shares its cycle."""
        times = []
        for source in (first, second):
            if not source.reporting:
                times.append(source.when())
                continue
            found = source.found()
            if found:
                times.append(found[0][0])
                continue
            merged = [cycle for cycle, _, event in events_since(self.bench, source.start, source.kind)
                      if event.count > 1]
            times.append(merged[0] if merged else None)
        return times


@pyuvm.test()
class SnoopMeetsWrite(PairSweep):
    pair = ("write", "snoop")


@pyuvm.test()
class WriteMeetsWrite(PairSweep):
    pair = ("write", "other write")


@pyuvm.test()
class BackInvalidationMeetsWrite(PairSweep):
    pair = ("write", "back-invalidation")


@pyuvm.test()
class BackInvalidationMeetsSf(PairSweep):
    pair = ("sf", "back-invalidation")


@pyuvm.test()
class BackInvalidationMeetsStray(PairSweep):
    pair = ("stray", "back-invalidation")


@pyuvm.test()
class BackInvalidationMeetsSnoop(PairSweep):
    pair = ("snoop", "back-invalidation")


@pyuvm.test()
class BackInvalidationErrorsMeetSf(PairSweep):
    """Snoop and write errors of one back-invalidation, an SF error swept about the snoop error."""

    pair = ("sf", "back-invalidation and write")


@pyuvm.test()
class SnoopMeetsSf(PairSweep):
    pair = ("snoop", "sf")


@pyuvm.test()
class SnoopMeetsStray(PairSweep):
    pair = ("snoop", "stray")


@pyuvm.test()
class WriteMeetsSf(PairSweep):
    pair = ("write", "sf")


@pyuvm.test()
class WriteMeetsStray(PairSweep):
    pair = ("write", "stray")


@pyuvm.test()
class SfMeetsStray(PairSweep):
    pair = ("sf", "stray")


@pyuvm.test()
class PoisonBesideSnoop(PairSweep):
    pair = ("poison", "snoop")


@pyuvm.test()
class PoisonBesideWrite(PairSweep):
    pair = ("poison", "write")


@pyuvm.test()
class PoisonBesideSf(PairSweep):
    pair = ("sf", "poison")


@pyuvm.test()
class PoisonBesideStray(PairSweep):
    pair = ("poison", "stray")


# -----------------------------------------------------------------------------
# Far atomic with snoop and write errors in one flow
# -----------------------------------------------------------------------------

@pyuvm.test()
class FarAtomicErrorsVaried(RegisterTest):
    """A UD owner answers a far atomic's SnpUnique with DERR data and the SN-F answers its write with NDERR.

    The snoop error is logged (section 6.10). The write error is carried by the
    CompData or, when it is not, logged, so each atomic accounts for two
    errors. The owner's snoop delay, the SN-F write response and latency
    change from atomic to atomic, one at a time and eight at once."""

    async def body(self, bench):
        far_region(bench)
        rng = random.Random(29)
        total = 0
        index = 0
        both = {}
        close = {}
        rounds = [[r] for r in range(40)] + [list(range(8)) for _ in range(8)]
        for number, members in enumerate(rounds):
            start = bench.cycle
            txns = []
            for slot in members:
                owner = slot if len(members) > 1 else number % 8
                line = FAR_LINE + 0x800 + index
                index += 1
                await bench.make_state(owner, line, CState.UD)
                bench.rnf[owner].snoop_plan[line] = {"choice": DIRTY_PASSED, "resp_err": Err.DERR}
                bench.rnf[owner].snoop_delay = rng.randint(0, 12)
                sn = bench.sn[sn_port(line)]
                sn.write_err[line] = Err.NDERR
                for node in (NODE_HN, sn_node(0), sn_node(1)):
                    bench.errlog.expect(ErrKind.SN_RESP, node, line << 6, count=(0, 2),
                                        what="far atomic snoop DERR and write NDERR")
                txns.append((owner, far_atomic(line, rng.getrandbits(512))))
            for sn in bench.sn:
                sn.write_resp = rng.choice(("combined", "split", "comp_first", "random"))
                sn.write_jitter = rng.randint(0, 8)
                sn.latency = rng.randint(4, 24)
            for owner, txn in txns:
                bench.rnf[(owner + 1) % 8].submit(txn)
            await bench.wait_for(lambda: all(txn.done for _, txn in txns), TXN_LIMIT,
                                 f"round {number} of far atomics")
            await bench.settle()
            await bench.cycles(8)

            for owner, txn in txns:
                carried = txn.resp_err == Err.NDERR
                want = 1 if carried else 2
                total += want
                found = events_since(bench, start, ErrKind.SN_RESP, txn.line << 6)
                seen = sum(event.count for _, _, event in found)
                if seen != want:
                    bench.errors.error(f"round {number}: {txn} with snoop DERR and write NDERR logged {seen} "
                                       f"errors, expected {want} (CompData carries {txn.resp_err.name}, "
                                       f"events {[(cycle, unit, event) for cycle, unit, event in found]})")
                if txn.resp_err not in (Err.OK, Err.NDERR):
                    bench.errors.error(f"round {number}: {txn} CompData carries {txn.resp_err.name}, expected "
                                       "the SN-F's OK or the write's NDERR")
                if len(found) == 2:
                    gap = found[1][0] - found[0][0]
                    both[gap] = both.get(gap, 0) + 1
            # Events of different atomics of one round one to three cycles apart
            lines = {txn.line << 6 for _, txn in txns}
            raised = sorted((cycle, event.addr) for cycle, _, event in events_since(bench, start, ErrKind.SN_RESP)
                            if event.addr in lines)
            for (cycle, addr), (later, other) in zip(raised, raised[1:]):
                if addr != other and later - cycle <= 3:
                    close[later - cycle] = close.get(later - cycle, 0) + 1
            await bench.errlog.compare_registers(bench.apb, bench.regs, f"round {number} of far atomics")
            count = await bench.apb.read_ok(bench.regs.offset(f"ERR_COUNT[{int(ErrKind.SN_RESP)}]"))
            if count != total:
                bench.errors.error(f"ERR_COUNT[9] reads {count} after round {number}, the far atomics "
                                   f"caused {total} errors that are not carried")
            result = await bench.apb.write_ok(bench.regs.offset("ERR_FIRST"), bench.regs.h["KH_ERR_VALID"])
            bench.errlog.capture_cleared(result.cycle)
            bench.errors.check()
        gaps = ", ".join(f"{gap}:{count}" for gap, count in sorted(both.items()))
        near = ", ".join(f"{gap}:{count}" for gap, count in sorted(close.items()))
        bench.log.info(f"far_atomics={index} logged_errors={total} two_event_gaps={gaps or 'none'} "
                       f"gaps_between_atomics_up_to_3={near or 'none'}")


# -----------------------------------------------------------------------------
# Far atomics with both errors beside a stream of stray CompAcks
# -----------------------------------------------------------------------------

FAR_KINDS = ((Req.ATOMIC_LOAD, 3), (Req.ATOMIC_SWAP, 3), (Req.ATOMIC_COMPARE, 4))
STRAY_PORT = 9
STRAY_INTERVALS = (1, 2)
STRAY_LEADS = (19, 20, 21, 22)
COMP_DATA_BEATS = ["CompData beat 0", "CompData beat 1"]


class StrayStream:
    """Stray CompAcks from one RN-I, offered every interval cycles and counted at the port.

    At most two wait in the channel, one leaving and one behind it, so the
    port sends one every cycle while it holds a RSP credit and the queue
    never runs on after the stream stops."""

    def __init__(self, bench, port, txn_id, interval):
        self.bench = bench
        self.channel = bench.rn_links[port].tx["rsp"]
        self.where = f"RN{port}>HN"
        self.flit = RspFlit(src_id=port, tgt_id=NODE_HN, txn_id=txn_id, opcode=Rsp.COMP_ACK)
        self.interval = interval
        self.running = True
        self.sent = []
        bench.hooks.append(self.offer)
        bench.watchers.append(self.watch)

    def offer(self, cycle):
        if self.running and cycle % self.interval == 0 and len(self.channel.queue) < 2:
            self.channel.push(self.flit.copy(), cycle)

    def watch(self, cycle, where, flit):
        if where == self.where and isinstance(flit, RspFlit) and flit.opcode == Rsp.COMP_ACK:
            self.sent.append(cycle)

    def remove(self):
        self.bench.hooks.remove(self.offer)
        self.bench.watchers.remove(self.watch)


class Completions:
    """Comp, CompDBIDResp and CompData beats sent to each RN, by port and TxnID."""

    def __init__(self, bench):
        self.bench = bench
        self.seen = {}
        bench.watchers.append(self)

    def __call__(self, cycle, where, flit):
        if not where.startswith("HN>RN"):
            return
        key = (int(where[5:]), flit.txn_id)
        if isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA:
            self.seen.setdefault(key, []).append(f"CompData beat {flit.data_id}")
        elif isinstance(flit, RspFlit) and flit.opcode in (Rsp.COMP, Rsp.COMP_DBID_RESP):
            self.seen.setdefault(key, []).append(flit.op_name())

    def remove(self):
        self.bench.watchers.remove(self)


@pyuvm.test()
class FarAtomicErrorsBesideStrays(RegisterTest):
    """Eight far atomics whose snoop data and its write both carry errors, while RN-I 9 sends stray CompAcks.

    UD owners answer SnpUnique with DERR data and the SN-F answers the data
    write with NDERR. The strays keep the tracker's error report busy, so an
    atomic's first SN-F error can still be waiting when its second arrives.
    Each atomic accounts for two errors, logged or carried by its CompData
    (section 6.10), every stray is counted as EVT_ERR_STRAY_RSP with port 9
    and address 0 (section 11.1), and each atomic gets exactly one CompData.
    Strays come every cycle or every second cycle, from 19 to 22 cycles
    before the atomics until the last one completes."""

    async def body(self, bench):
        far_region(bench)
        rng = random.Random(83)
        stray_ids = (5, bench.num_trk - 1)
        totals = {ErrKind.SN_RESP: 0, ErrKind.STRAY_RSP: 0}
        index = 0
        carried = 0
        merged = 0
        bench.errlog.expect(ErrKind.STRAY_RSP, STRAY_PORT, 0, count=(1, 1 << 32), what="stray CompAcks")
        rounds = [(interval, lead) for interval in STRAY_INTERVALS for lead in STRAY_LEADS]
        for number, (interval, lead) in enumerate(rounds):
            txns = []
            for owner in range(8):
                op, size = FAR_KINDS[(owner + number) % 3]
                line = FAR_LINE + 0xD00 + index
                index += 1
                await bench.make_state(owner, line, CState.UD)
                bench.rnf[owner].snoop_plan[line] = {"choice": DIRTY_PASSED, "resp_err": Err.DERR}
                bench.sn[sn_port(line)].write_err[line] = Err.NDERR
                txns.append(((owner + 1) % 8, far_atomic(line, rng.getrandbits(512), op, size)))
            lines = [txn.line << 6 for _, txn in txns]
            # The port of a far atomic's snoop error is not fixed by section 11.1
            for node in (NODE_HN, sn_node(0), sn_node(1)):
                bench.errlog.expect(ErrKind.SN_RESP, node, lines, count=(0, 4 * len(txns)),
                                    what="far atomic snoop DERR and write NDERR")
            await bench.settle()

            # Strays from lead cycles before the atomics until every atomic is done
            start = bench.cycle
            completions = Completions(bench)
            stream = StrayStream(bench, STRAY_PORT, stray_ids[number % 2], interval)
            await bench.cycles(lead)
            submitted = bench.cycle
            for requester, txn in txns:
                bench.rnf[requester].submit(txn)
            await bench.wait_for(lambda: all(txn.done for _, txn in txns), TXN_LIMIT,
                                 f"round {number} of far atomics")
            finished = bench.cycle
            stream.running = False
            await bench.settle()
            await bench.cycles(16)
            stream.remove()
            completions.remove()
            label = f"round {number} (strays every {interval} cycles from {lead} cycles before)"

            # Two errors of each atomic
            for requester, txn in txns:
                found = events_since(bench, start, ErrKind.SN_RESP, txn.line << 6)
                seen = sum(event.count for _, _, event in found)
                want = 1 if txn.resp_err == Err.NDERR else 2
                carried += 2 - want
                merged += sum(1 for _, _, event in found if event.count > 1)
                totals[ErrKind.SN_RESP] += want
                if seen != want:
                    bench.errors.error(f"{label}: {txn} with snoop DERR and write NDERR logged {seen} errors, "
                                       f"expected {want} (CompData carries {txn.resp_err.name}, events "
                                       f"{[(cycle, unit, event) for cycle, unit, event in found]})")
                if txn.resp_err not in (Err.OK, Err.NDERR):
                    bench.errors.error(f"{label}: {txn} CompData carries {txn.resp_err.name}, expected the "
                                       "SN-F's OK or the write's NDERR")
                messages = sorted(completions.seen.get((requester, txn.txn_id), []))
                if messages != COMP_DATA_BEATS:
                    bench.errors.error(f"{label}: {txn} from RN-F {requester} received {messages}, expected "
                                       "one CompData of two beats")
            logged = sum(event.count for _, _, event in events_since(bench, start, ErrKind.SN_RESP))
            if logged != sum(2 - (txn.resp_err == Err.NDERR) for _, txn in txns):
                bench.errors.error(f"{label}: {logged} EVT_ERR_SN_RESP errors logged in all")

            # Every stray counted, with its port and no address
            sent = stream.sent
            strays = events_since(bench, start, ErrKind.STRAY_RSP)
            counted = sum(event.count for _, _, event in strays)
            totals[ErrKind.STRAY_RSP] += len(sent)
            if not sent or sent[0] > submitted or sent[-1] < finished:
                span = f"{sent[0]} to {sent[-1]}" if sent else "none"
                bench.errors.error(f"{label}: strays sent in cycles {span}, the atomics ran from {submitted} "
                                   f"to {finished}")
            if counted != len(sent):
                bench.errors.error(f"{label}: {len(sent)} stray CompAcks sent, EVT_ERR_STRAY_RSP events stand "
                                   f"for {counted}")
            for cycle, _, event in strays:
                if (event.port, event.addr) != (STRAY_PORT, 0):
                    bench.errors.error(f"{label}: stray CompAck logged in cycle {cycle} with port {event.port} "
                                       f"address {event.addr:#x}, expected port {STRAY_PORT} address 0")
            gaps = [later - cycle for cycle, later in zip(sent, sent[1:])]
            bench.log.info(f"{label}: strays_sent={len(sent)} longest_gap={max(gaps, default=0)} "
                           f"stray_events={len(strays)} sn_resp_logged={logged} atomic_cycles={finished - submitted}")

            # Counts against the stimulus, then the log and interrupt against the events
            for kind, total in totals.items():
                count = await bench.apb.read_ok(bench.regs.offset(f"ERR_COUNT[{int(kind)}]"))
                if count != total:
                    bench.errors.error(f"{label}: ERR_COUNT[{int(kind)}] ({kind.name}) reads {count}, the stimulus "
                                       f"caused {total}")
            await bench.errlog.compare_registers(bench.apb, bench.regs, label)
            result = await bench.apb.write_ok(bench.regs.offset("ERR_FIRST"), bench.regs.h["KH_ERR_VALID"])
            bench.errlog.capture_cleared(result.cycle)
            bench.errors.check()
        bench.log.info(f"far_atomics={index} sn_resp_errors={totals[ErrKind.SN_RESP]} carried={carried} "
                       f"merged_events={merged} strays={totals[ErrKind.STRAY_RSP]}")
