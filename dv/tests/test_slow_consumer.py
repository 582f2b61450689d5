# =============================================================================
# test_slow_consumer.py  RN-I holding its DAT credits ahead of RN-F reads
# =============================================================================

import pyuvm

from khtb.directed import PreparedTest, WithheldDatCredits, WithholdingTest
from khtb.env import KhTest
from khtb.flits import LINK_CREDITS_MAX, NUM_SNF, CState, Req, Snp, sn_port
from khtb.nodes import Txn
from khtb.regtest import attach_registers

HOLD_CYCLES = 1000
RNI_READS = 12
NS_BASE = 0x100_0800
LINE_BASE = 0xC000


def lines_on(port, base, count):
    out = []
    line = base
    while len(out) < count:
        if sn_port(line) == port:
            out.append(line)
        line += 1
    return out


def latency(txn):
    return txn.done_cycle - txn.first_cycle


@pyuvm.test()
class SlowRniHoldsDatCredits(KhTest):
    """One RN-I stops granting DAT credits while every RN-F reads lines of both SN-F ports."""

    async def body(self, bench):
        rni = bench.rni[0]
        dat = bench.rn_links[rni.port].rx["dat"]

        # Unloaded reference
        unloaded = []
        for number, line in enumerate(lines_on(0, LINE_BASE, 4)):
            txn = await bench.op(number, Req.READ_SHARED, line)
            unloaded.append(latency(txn))

        # RN-I reads fill its egress FIFO and stall SN-F 0 data
        dat.hold = True
        held = [Txn(Req.READ_NO_SNP, line << 6) for line in lines_on(0, NS_BASE, RNI_READS)]
        rni.max_outstanding = RNI_READS
        for txn in held:
            rni.submit(txn)
        await bench.wait_for(lambda: dat.granted == 0 and any(t.sent_cycle for t in held[-4:]), 500,
                             "the RN-I to spend its DAT credits")
        await bench.cycles(40)
        blocked = sum(1 for t in held if not t.done)
        assert blocked > 0, "every RN-I read finished with the DAT credits held"

        # RN-F reads to both ports while the RN-I holds its credits
        start = bench.cycle
        reads = {0: [], 1: []}
        for port in (0, 1):
            for number, line in enumerate(lines_on(port, LINE_BASE + 0x100, 16)):
                txn = Txn(Req.READ_SHARED, line << 6)
                bench.rnf[number % 8].submit(txn)
                reads[port].append(txn)
        await bench.wait_for(lambda: bench.cycle - start >= HOLD_CYCLES, HOLD_CYCLES + 10, "the hold")
        done_in_hold = {port: sum(1 for t in reads[port] if t.done) for port in (0, 1)}
        release = bench.cycle
        dat.hold = False

        await bench.wait_for(lambda: all(t.done for t in held + reads[0] + reads[1]), 2000,
                             "every read after the release")
        sn0 = [latency(t) for t in reads[0]]
        sn1 = [latency(t) for t in reads[1]]
        after = max(t.done_cycle for t in reads[0]) - release
        summary = (f"o5_rnf_read_latency_unloaded={max(unloaded)} "
                   f"o5_rnf_read_latency_sn1_max={max(sn1)} o5_rnf_read_latency_sn0_max={max(sn0)} "
                   f"o5_sn0_done_during_hold={done_in_hold[0]}/{len(sn0)} "
                   f"o5_sn0_last_done_after_release={after}")
        print(summary)
        bench.log.info(summary)

        # With fewer tracker entries than reads, the held reads fill the tracker and every
        # port waits, which the specification allows
        if bench.num_trk >= len(held) + len(sn0) + len(sn1):
            assert done_in_hold[1] == len(sn1), "reads on the other SN-F port waited for the slow RN-I"
        assert after <= 500, f"SN-F 0 reads finished {after} cycles after the RN-I released its credits"


@pyuvm.test()
class SlowRniDatCredits(KhTest):
    """One RN-I keeps two DAT credits at most, the least section 4.1 allows, and
    returns a credit about every 20 cycles while RN-F reads share its SN-F port."""

    async def body(self, bench):
        rni = bench.rni[1]
        bench.set_backpressure(credit=0.95, credit_limit=2, ports=[rni.port])

        # Twice the reads of the held case, because the first 15 beats use credits granted earlier
        rni.max_outstanding = 2 * RNI_READS
        slow = [Txn(Req.READ_NO_SNP, line << 6) for line in lines_on(0, NS_BASE + 0x80, 2 * RNI_READS)]
        for txn in slow:
            rni.submit(txn)
        await bench.cycles(60)

        reads = []
        for number, line in enumerate(lines_on(0, LINE_BASE + 0x200, 16)):
            txn = Txn(Req.READ_SHARED, line << 6)
            bench.rnf[number % 8].submit(txn)
            reads.append(txn)
        await bench.wait_for(lambda: all(t.done for t in slow + reads), 20000, "every read")
        rnf_max = max(latency(t) for t in reads)
        rni_last = max(t.done_cycle for t in slow) - min(t.first_cycle for t in slow)
        summary = f"o5_slow_rnf_read_latency_max={rnf_max} o5_slow_rni_reads_cycles={rni_last}"
        print(summary)
        bench.log.info(summary)
        bench.set_backpressure(ports=[rni.port])


ISOLATION_FACTOR = 2
ISOLATED_READS = 8


async def wait_done(bench, txn, limit):
    for _ in range(limit):
        if txn.done:
            return True
        await bench.cycles(1)
    return txn.done


@pyuvm.test()
class SlowRniReadIsolation(KhTest):
    """RN-F reads on the SN-F port of an RN-I that holds its DAT credits keep their unloaded latency."""

    async def body(self, bench):
        rni = bench.rni[2]
        dat = bench.rn_links[rni.port].rx["dat"]

        # Unloaded as section 12.3 defines it
        unloaded = []
        for number, line in enumerate(lines_on(0, LINE_BASE + 0x400, 4)):
            await bench.settle(quiet=64)
            txn = await bench.op(number, Req.READ_SHARED, line)
            unloaded.append(latency(txn))
        limit = ISOLATION_FACTOR * max(unloaded)

        dat.hold = True
        held = [Txn(Req.READ_NO_SNP, line << 6) for line in lines_on(0, NS_BASE + 0x200, RNI_READS)]
        rni.max_outstanding = RNI_READS
        for txn in held:
            rni.submit(txn)
        await bench.wait_for(lambda: dat.granted == 0 and any(t.sent_cycle for t in held[-4:]), 500,
                             "the RN-I to spend its DAT credits")
        await bench.cycles(40)
        blocked = sum(1 for t in held if not t.done)
        assert blocked > 0, "every RN-I read finished with the DAT credits held"

        # One read at a time, so each is the only request in flight beside the RN-I's
        loaded = []
        for number, line in enumerate(lines_on(0, LINE_BASE + 0x500, ISOLATED_READS)):
            txn = Txn(Req.READ_SHARED, line << 6)
            bench.rnf[number % 8].submit(txn)
            if not await wait_done(bench, txn, 4 * limit):
                loaded.append(None)
                break
            loaded.append(latency(txn))
        dat.hold = False
        await bench.wait_for(lambda: all(t.done for t in held), 2000, "the RN-I reads after the release")
        await bench.drain(4000)

        seen = [value for value in loaded if value is not None]
        summary = (f"slow_isolation_unloaded_max={max(unloaded)} "
                   f"slow_isolation_loaded_max={max(seen) if seen else 'none'} "
                   f"slow_isolation_reads_done={len(seen)}/{ISOLATED_READS}")
        print(summary)
        bench.log.info(summary)
        assert None not in loaded, \
            f"an RN-F read on SN-F 0 did not finish in {4 * limit} cycles while the RN-I held its credits"
        assert max(seen) <= limit, \
            f"RN-F reads on SN-F 0 took up to {max(seen)} cycles beside the held RN-I, limit {limit}"


# -----------------------------------------------------------------------------
# Isolation of line-buffer data (section 14)
# -----------------------------------------------------------------------------

DIRTY_BASE = 0xC800
LB_READS = 4
# Credits a withholding requester grants, and those a line-buffer flow holds
WITHHELD_CREDITS = 2


async def dirty_line(bench, owner, line):
    """owner holds line UD and will decline a forward, so its data passes a line buffer."""
    await bench.make_state(owner, line, CState.UD)
    bench.rnf[owner].snoop_plan[line] = {"forward": False}


async def snoop_read(bench, reader, owner, line, limit, qos=None):
    """ReadShared of a dirty line. With owner None the line was made dirty beforehand."""
    if owner is not None:
        await dirty_line(bench, owner, line)
    txn = Txn(Req.READ_SHARED, line << 6, qos=qos)
    bench.rn[reader].submit(txn)
    return txn, await wait_done(bench, txn, limit)


async def atomic_read(bench, requester, line, limit, op=Req.ATOMIC_LOAD, qos=None):
    fields = {"endian": 0} if op == Req.ATOMIC_SWAP else {"amo_op": 0, "endian": 0}
    txn = Txn(op, line << 6, size=3, qos=qos, fields=fields)
    bench.rn[requester].submit(txn)
    return txn, await wait_done(bench, txn, limit)


@pyuvm.test()
class SlowRniLineBufferIsolation(KhTest):
    """Reads whose data leaves a line buffer, beside an RN-I that holds its DAT credits.

    An RN-F reads a line held dirty by another RN-F that declines to forward,
    and an RN-F sends a near AtomicLoad. Each must finish within twice its
    unloaded latency while the RN-I's own line-buffer data waits for credits."""

    async def body(self, bench):
        rni = bench.rni[3]
        dat = bench.rn_links[rni.port].rx["dat"]
        lines = iter(lines_on(0, DIRTY_BASE, 64))
        kinds = {"snoop_read": lambda n, limit: snoop_read(bench, 1 + n % 3, 6, next(lines), limit),
                 "atomic_load": lambda n, limit: atomic_read(bench, 4 + n % 2, next(lines), limit)}

        # Unloaded latency of each kind, as section 12.3 defines it
        unloaded = {}
        for name, start in kinds.items():
            for number in range(LB_READS):
                await bench.settle(quiet=64)
                if name == "snoop_read":
                    await bench.cycles(64)
                txn, done = await start(number, 2000)
                assert done, f"unloaded {name} did not finish"
                unloaded[name] = max(unloaded.get(name, 0), latency(txn))

        # The RN-I's reads of dirty lines come back through line buffers and wait for its credits
        held_lines = [next(lines) for _ in range(RNI_READS)]
        for line in held_lines:
            await dirty_line(bench, 7, line)
        dat.hold = True
        held = [Txn(Req.READ_ONCE, line << 6) for line in held_lines]
        rni.max_outstanding = RNI_READS
        for txn in held:
            rni.submit(txn)
        # Line-buffer data takes two credits at a time (section 6.1), so an odd one can stay unspent
        await bench.wait_for(lambda: dat.granted < WITHHELD_CREDITS and all(t.sent_cycle for t in held), 800,
                             "the RN-I to spend its DAT credits")
        await bench.cycles(60)
        blocked = sum(1 for t in held if not t.done)
        assert blocked > 0, "every RN-I read finished with the DAT credits held"

        # One read at a time, each the only request in flight beside the RN-I's
        loaded = {name: [] for name in kinds}
        for name, start in kinds.items():
            limit = ISOLATION_FACTOR * unloaded[name]
            for number in range(LB_READS):
                txn, done = await start(number, 4 * limit)
                loaded[name].append(latency(txn) if done else None)
                if not done:
                    break
        dat.hold = False
        await bench.wait_for(lambda: all(t.done for t in held), 3000, "the RN-I reads after the release")
        await bench.drain(4000)

        parts = []
        for name in kinds:
            seen = [value for value in loaded[name] if value is not None]
            parts.append(f"lb_isolation_{name}_unloaded={unloaded[name]} "
                         f"lb_isolation_{name}_loaded_max={max(seen) if seen else 'none'} "
                         f"lb_isolation_{name}_done={len(seen)}/{LB_READS}")
        summary = " ".join(parts)
        print(summary)
        bench.log.info(summary)
        for name in kinds:
            limit = ISOLATION_FACTOR * unloaded[name]
            if None in loaded[name]:
                bench.errors.error(f"{name}: a read did not finish in {4 * limit} cycles while the RN-I held "
                                   "its credits")
            elif max(loaded[name]) > limit:
                bench.errors.error(f"{name} took up to {max(loaded[name])} cycles beside the held RN-I, "
                                   f"limit {limit}")
        bench.errors.check()


# -----------------------------------------------------------------------------
# Requesters that stop returning their DAT credits
# -----------------------------------------------------------------------------

# Section 4.1 asks every RN port for at least two DAT credits, so a
# withholding requester here grants its credits and then returns none
# (WithheldDatCredits).


async def occupancy(bench):
    value = await bench.apb.read_ok(bench.regs.offset("OCC_STATUS"))
    return bench.regs.field(value, "KH_OCC_DBUF_USED"), bench.regs.field(value, "KH_OCC_TRK_USED")


# -----------------------------------------------------------------------------
# Line-buffer flows beside withholding requesters
# -----------------------------------------------------------------------------

WITHHELD_LINE = 0xE000
WITHHELD_NS_LINE = 0x100_1000
WITHHELD_WAIT = 400
OWNERS = (3, 4, 5, 6)
DIRTY_OWNER = 3
# Section 6.1 allows a memory read twice its unloaded latency beside a
# requester that withholds its DAT credits. Line-buffer flows must not be
# delayed by it at all, and the same factor is their bound here, against the
# same mix of flows run without the withholding requesters.
WITHHELD_FACTOR = 2


class WithheldLineBuffers(WithholdingTest):
    """RN-I 8 grants two DAT credits, returns none, and queues near AtomicLoads
    and ReadOnces of dirty lines. At most one of its flows gets data. The rest
    wait for credits before they take line buffers, so no buffer is held for
    it. The other requesters' flows
    that need a line buffer finish within twice their unloaded latency, and
    everything finishes once the credits are returned."""

    withholders = (8,)
    atomics = 16
    reads = 8
    reads_first = False

    async def body(self, bench):
        attach_registers(bench)
        self.lines = iter(range(WITHHELD_LINE, WITHHELD_LINE + 0x400))
        self.ns_lines = iter(range(WITHHELD_NS_LINE, WITHHELD_NS_LINE + 0x40))
        held_lines = [next(self.lines) for _ in range(self.reads * len(self.withholders))]
        for number, line in enumerate(held_lines):
            await dirty_line(bench, OWNERS[number % len(OWNERS)], line)

        dirty = [next(self.lines) for _ in range(3)]
        for line in dirty:
            await bench.make_state(DIRTY_OWNER, line, CState.UD)
        # One write response form, so that the SN-F adds the same time to each run
        for sn in bench.sn:
            sn.write_resp = "combined"

        # The mix alone, twice, as section 12.3 measures latency
        unloaded = {}
        for trial in range(2):
            await bench.settle(quiet=64)
            for txn in self.mix(bench, dirty[trial]):
                await bench.wait_for(lambda: txn.done, 2000, f"unloaded {txn}")
                unloaded[txn.op] = max(unloaded.get(txn.op, 0), latency(txn))

        # The withholding requesters queue their flows
        await self.withholding.stop()
        held = {}
        for index, port in enumerate(self.withholders):
            node = bench.rn[port]
            atomics = [Txn(Req.ATOMIC_LOAD, next(self.lines) << 6, size=3, fields={"amo_op": 0, "endian": 0})
                       for _ in range(self.atomics)]
            reads = [Txn(Req.READ_ONCE, line << 6, exp_comp_ack=0)
                     for line in held_lines[index * self.reads:(index + 1) * self.reads]]
            held[port] = reads + atomics if self.reads_first else atomics + reads
            node.max_outstanding = len(held[port])
            for txn in held[port]:
                node.submit(txn)
        flows = [txn for mine in held.values() for txn in mine]
        await bench.cycles(WITHHELD_WAIT)
        buffers, entries = await occupancy(bench)
        waiting = sum(1 for txn in flows if not txn.done)
        assert all(txn.sent_cycle is not None for txn in flows), "a withholding requester could not send"
        for port, mine in held.items():
            served = sum(1 for txn in mine if txn.done)
            assert served <= WITHHELD_CREDITS // 2, \
                f"port {port} finished {served} flows on {WITHHELD_CREDITS} DAT credits"
        assert buffers == 0, f"{buffers} line buffers held while only withholding requesters' flows wait"

        # The mix again while the credits are withheld
        loaded = {}
        for txn in self.mix(bench, dirty[2]):
            limit = WITHHELD_FACTOR * unloaded[txn.op]
            await bench.wait_for(lambda: txn.done or (txn.first_cycle is not None and
                                                      bench.cycle > txn.first_cycle + limit),
                                 limit + 10, f"{txn}")
            loaded[txn.op] = latency(txn) if txn.done else None
        still = sum(1 for txn in flows if not txn.done)

        self.withholding.release()
        await bench.wait_for(lambda: all(txn.done for txn in flows), 3000,
                             "the withholding requesters after their credits")
        summary = (f"withheld_ports={len(self.withholders)} withheld_buffers_used={buffers} "
                   f"withheld_entries_used={entries} withheld_still_waiting={still} " +
                   " ".join(f"withheld_{op.name.lower()}_unloaded={unloaded[op]} "
                            f"withheld_{op.name.lower()}_loaded={loaded[op]}" for op in unloaded))
        print(summary)
        bench.log.info(summary)
        assert still == waiting, "the withholding requesters received data without credits"
        for op, value in loaded.items():
            limit = WITHHELD_FACTOR * unloaded[op]
            if value is None:
                bench.errors.error(f"{op.name} did not finish within {limit} cycles while "
                                   f"{len(self.withholders)} requester(s) withheld their DAT credits")
            elif value > limit:
                bench.errors.error(f"{op.name} took {value} cycles beside the withheld credits, limit {limit}")
        bench.errors.check()

    def mix(self, bench, dirty):
        """AtomicSwap of an uncached line, WriteUniqueFull, WriteNoSnpFull, and a ReadShared
        of a dirty line whose owner declines to forward, all sent in one cycle."""
        bench.rnf[DIRTY_OWNER].snoop_plan[dirty] = {"forward": False}
        flows = [(0, Txn(Req.ATOMIC_SWAP, next(self.lines) << 6, size=3, fields={"endian": 0})),
                 (11, Txn(Req.WRITE_UNIQUE_FULL, next(self.lines) << 6)),
                 (1, Txn(Req.WRITE_NO_SNP_FULL, next(self.ns_lines) << 6)),
                 (2, Txn(Req.READ_SHARED, dirty << 6))]
        for port, txn in flows:
            bench.rn[port].submit(txn)
        return [txn for _, txn in flows]


@pyuvm.test()
class WithheldLineBuffersOneRequester(WithheldLineBuffers):
    """One RN-I withholds its credits with 16 AtomicLoads and 8 ReadOnces of dirty lines."""


@pyuvm.test()
class WithheldLineBuffersThreeRequesters(WithheldLineBuffers):
    """RN-I 8, 9 and 10 withhold their credits at once, each with 8 ReadOnces of
    dirty lines followed by 4 AtomicLoads."""

    withholders = (8, 9, 10)
    atomics = 4
    reads = 8
    reads_first = True


@pyuvm.test()
class WithheldLineBuffersFourRequesters(WithheldLineBuffersThreeRequesters):
    """RN-I 8, 9 and 10 and RN-F 7 withhold their credits at once, each with 8
    ReadOnces of dirty lines followed by 4 AtomicLoads."""

    withholders = (8, 9, 10, 7)


# -----------------------------------------------------------------------------
# Any number of withholding requesters
# -----------------------------------------------------------------------------

ISOLATION_LINE = 0x1_0000
ISOLATION_READS = 8
ISOLATION_ATOMICS = 3
ISOLATION_LATE_READS = 2
PROBE_OWNER = 3
PROBE_QOS = 15
PROBE_LIMIT = 2000
# Section 6.1 lets no number of withholding requesters delay line-buffer data
# of another requester. The bound is twice the figure of the same probe beside
# one withholding requester, measured first in the same test.
WITHHOLDERS_FACTOR = 2


def queue_withheld(bench, port, dirty, lines):
    """ReadOnces of the dirty lines with three AtomicLoads of fresh lines after the eighth."""
    reads = [Txn(Req.READ_ONCE, line << 6, exp_comp_ack=0) for line in dirty]
    atomics = [Txn(Req.ATOMIC_LOAD, next(lines) << 6, size=3, fields={"amo_op": 0, "endian": 0})
               for _ in range(ISOLATION_ATOMICS)]
    flows = reads[:ISOLATION_READS] + atomics + reads[ISOLATION_READS:]
    bench.rn[port].max_outstanding = len(flows)
    for txn in flows:
        bench.rn[port].submit(txn)
    return flows


class WithholderIsolation(PreparedTest):
    """Each withholding requester sends eight ReadOnces of lines other RN-Fs hold
    UD and answer with snoop data, three AtomicLoads, and two more such
    ReadOnces. 400 cycles later the probe port sends an AtomicSwap of an
    uncached line, then a ReadShared of a dirty line whose owner declines to
    forward, both in the high class. This runs with RN-I 8 alone withholding,
    then with every port of withholders."""

    withholders = (8, 9, 10, 11)
    probe_port = 0
    credits = LINK_CREDITS_MAX

    def prepare(self, bench):
        self.withholding = WithheldDatCredits(bench, sorted(set(self.withholders) | {8}), self.credits)

    def owner(self, port, number):
        candidates = [rnf for rnf in range(8) if rnf not in (port, self.probe_port)]
        return candidates[number % len(candidates)]

    async def body(self, bench):
        attach_registers(bench)
        bench.watchdog = 3000
        self.lines = iter(range(ISOLATION_LINE, ISOLATION_LINE + 0x1000))
        phases = (("one", (8,)), ("all", self.withholders))

        # Dirty lines first, since a withholding RN-F could not take them
        plan = {}
        per_port = ISOLATION_READS + ISOLATION_LATE_READS
        for name, ports in phases:
            plan[name] = {"lines": {}, "dirty": next(self.lines)}
            await dirty_line(bench, PROBE_OWNER, plan[name]["dirty"])
            for port in ports:
                mine = [next(self.lines) for _ in range(per_port)]
                for number, line in enumerate(mine):
                    await dirty_line(bench, self.owner(port, number), line)
                plan[name]["lines"][port] = mine

        self.failures = []
        seen = {}
        for name, ports in phases:
            await bench.settle(quiet=64)
            seen[name] = await self.phase(bench, ports, plan[name])

        parts = [f"withholders_{name}_ports={len(ports)} " +
                 " ".join(f"withholders_{name}_{kind}={value}" for kind, value in seen[name].items())
                 for name, ports in phases]
        summary = " ".join(parts)
        print(summary)
        bench.log.info(summary)
        for text in self.failures:
            bench.errors.error(text)
        for kind in ("atomic_swap", "read_shared"):
            reference = seen["one"][kind]
            assert reference is not None, f"{kind} did not finish beside one withholding requester"
            limit = WITHHOLDERS_FACTOR * reference
            value = seen["all"][kind]
            if value is None or value > limit:
                took = f"did not finish in {PROBE_LIMIT} cycles" if value is None else f"took {value} cycles"
                bench.errors.error(f"{kind} of port {self.probe_port} {took} beside {len(self.withholders)} "
                                   f"withholding requesters, limit {limit} (twice the {reference} beside one)")
        bench.errors.check()

    async def phase(self, bench, ports, plan):
        await self.withholding.stop(ports)
        held = {port: queue_withheld(bench, port, plan["lines"][port], self.lines) for port in ports}
        flows = [txn for mine in held.values() for txn in mine]
        await bench.cycles(WITHHELD_WAIT)
        buffers, entries = await occupancy(bench)
        result = {"buffers_used": buffers, "entries_used": entries,
                  "waiting": sum(1 for txn in flows if not txn.done)}
        for port, mine in held.items():
            assert not all(txn.done for txn in mine), f"port {port} withheld its credits yet finished every flow"
        if buffers:
            self.failures.append(f"{buffers} line buffers held while {len(ports)} withholding requesters' "
                                 "flows wait for credits")

        swap, _ = await atomic_read(bench, self.probe_port, next(self.lines), PROBE_LIMIT,
                                    op=Req.ATOMIC_SWAP, qos=PROBE_QOS)
        result["atomic_swap"] = latency(swap) if swap.done else None
        read, _ = await snoop_read(bench, self.probe_port, None, plan["dirty"], PROBE_LIMIT, qos=PROBE_QOS)
        result["read_shared"] = latency(read) if read.done else None

        self.withholding.release()
        await bench.wait_for(lambda: all(txn.done for txn in flows + [swap, read]), 6000,
                             "every flow after the credits")
        return result


@pyuvm.test()
class WithholdingFourRequesters(WithholderIsolation):
    """RN-I 8, 9, 10 and 11 stop returning DAT credits, and RN-F 0 probes."""


@pyuvm.test()
class WithholdingElevenRequesters(WithholderIsolation):
    """Every RN-I and RN-F 0 to 6 stop returning DAT credits, and RN-F 7 probes.
    Their flows fill the low class, so the probe's high class matters."""

    withholders = (8, 9, 10, 11, 0, 1, 2, 3, 4, 5, 6)
    probe_port = 7


# -----------------------------------------------------------------------------
# Held credits and a line held by a read
# -----------------------------------------------------------------------------

@pyuvm.test()
class HeldLineAtomicAndWrites(WithholdingTest):
    """RN-I 8 grants two DAT credits and returns none. Its AtomicLoad waits on a
    line behind a read whose CompAck is held, and seven WriteUniquePtl of the
    RN-I to the same line queue behind it. None of them holds a line buffer
    before it is active on the line. Once the CompAck is sent the atomic
    returns its data on the two credits, and the writes, which send no data to
    the RN-I, finish after it."""

    withholders = (8,)

    async def body(self, bench):
        attach_registers(bench)
        line = WITHHELD_LINE + 0x300
        read = await bench.op(0, Req.READ_SHARED, line, send_comp_ack=False)
        await self.withholding.stop()
        rni = bench.rni[0]
        rni.max_outstanding = 16
        queued = [rni.submit(Txn(Req.ATOMIC_LOAD, (line << 6) | 0x38, size=3,
                                 fields={"amo_op": 0, "endian": 0}))]
        await bench.cycles(4)
        queued += [rni.submit(Txn(Req.WRITE_UNIQUE_PTL, (line << 6) | (8 * number), size=3))
                   for number in range(7)]
        await bench.wait_for(lambda: all(txn.sent_cycle is not None for txn in queued), 200,
                             "the RN-I requests to be sent")
        await bench.cycles(100)
        assert not any(txn.done for txn in queued), "a request finished while the line was held"
        buffers, entries = await occupancy(bench)
        print(f"held_line_buffers_used={buffers} held_line_entries_used={entries}")
        assert buffers == 0, f"{buffers} line buffers held by requests that wait on their line"

        bench.rnf[0].send_comp_ack(read, bench.cycle)
        await bench.wait_for(lambda: all(txn.done for txn in queued), 1000,
                             "the RN-I requests after the CompAck")
        self.withholding.release()


class HeldRnf(WithholdingTest):
    withholders = (1,)


@pyuvm.test()
class DeclinedForwardWithHeldCredits(HeldRnf):
    """RN-F 1 grants two DAT credits and returns none. Its ReadShared of a line
    RN-F 0 holds UD may be forwarded, and RN-F 0 declines after 40 cycles with
    dirty data, while seven snooped reads of RN-F 1 queue. Exactly one of these
    reads gets its data, on the two credits. RN-F 1 then has no two credits
    free, so its next read of a line RN-F 0 holds UD is looked up without a
    forward and gets the non-forwarding snoop (interface specification section
    6.8), sent once it has buffers and credits. RN-F 0's own CopyBack and a
    read of RN-F 2 that it may forward still finish, because a requester that
    withholds its credits never holds up the owner's DAT channel."""

    async def body(self, bench):
        lines = iter(range(WITHHELD_LINE + 0x340, WITHHELD_LINE + 0x380))
        waiting = [next(lines) for _ in range(7)]
        for line in waiting:
            await dirty_line(bench, 4, line)
        declined, unforwarded, written, forwarded = (next(lines) for _ in range(4))
        owner = bench.rnf[0]
        for line in (declined, unforwarded, written, forwarded):
            await bench.make_state(0, line, CState.UD)
        await self.withholding.stop()

        # The forward may be chosen while both credits are free
        reader = bench.rnf[1]
        owner.snoop_plan[declined] = {"choice": (1, CState.SC, 1)}
        owner.snoop_delay = 40
        start = bench.cycle
        held = [reader.submit(Txn(Req.READ_SHARED, declined << 6))]
        await bench.wait_for(lambda: bench.snoops_to(0, declined, since=start), 200, "the snoop to RN-F 0")
        first = bench.snoops_to(0, declined, since=start)[0]
        held += [reader.submit(Txn(Req.READ_SHARED, line << 6)) for line in waiting]
        await bench.cycles(100)
        owner.snoop_delay = 0
        served = sum(1 for txn in held if txn.done)
        assert served == 1, f"RN-F 1 finished {served} reads on its two DAT credits"

        # No two credits free at the lookup, so no forward. The snoop itself may
        # wait until the flow has its buffer and credits.
        owner.snoop_plan[unforwarded] = {"choice": (1, CState.SC, 1)}
        second_start = bench.cycle
        held.append(reader.submit(Txn(Req.READ_SHARED, unforwarded << 6)))
        await bench.cycles(40)

        # The owner's DAT channel still carries its CopyBack and data for another reader
        owner.snoop_plan[forwarded] = {"forward": True}
        writeback = owner.submit(Txn(Req.WRITE_BACK_FULL, written << 6))
        other = bench.rnf[2].submit(Txn(Req.READ_SHARED, forwarded << 6))
        await bench.wait_for(lambda: writeback.done and other.done, 400,
                             "RN-F 0's CopyBack and its forward to RN-F 2 while RN-F 1 withholds")
        assert sum(1 for txn in held if txn.done) == served, "RN-F 1 received data without DAT credits"
        during = bench.snoops_to(0, unforwarded, since=second_start)

        self.withholding.release()
        await bench.wait_for(lambda: all(txn.done for txn in held), 2000, "RN-F 1's reads after its credits")
        second = bench.snoops_to(0, unforwarded, since=second_start)[0]
        print(f"declined_first_snoop={first.name} declined_second_snoop={second.name} "
              f"declined_second_snoop_while_withheld={bool(during)} "
              f"declined_other_forwarded_by={other.forwarded_by}")
        assert second == Snp.NOT_SHARED_DIRTY, \
            f"RN-F 1, looked up with no two DAT credits free, was sent {second.name} for its ReadShared"


# -----------------------------------------------------------------------------
# A requester that grants two DAT credits
# -----------------------------------------------------------------------------

TWO_CREDIT_LINE = 0x1_8000
TWO_CREDIT_NS_LINE = 0x100_2000
TWO_CREDIT_WITHHOLDERS = (8, 10, 11, 7)
TWO_CREDIT_LIMIT = 2000


class TwoDatCredits(PreparedTest):
    """A requester keeps exactly two DAT credits granted, the least section 4.1
    allows, and returns each as soon as it is used. It sends at once snooped
    reads of dirty lines whose owners decline to forward, AtomicLoads,
    AtomicSwaps and memory reads, and an RN-F also reads lines another RN-F
    may forward. The mix runs alone, then while RN-I 8, 10 and 11 and RN-F 7
    stop returning DAT credits with their own line-buffer flows queued. Beside
    them it must finish within twice its time alone."""

    port = 9

    def prepare(self, bench):
        bench.set_backpressure(credit_limit=2, ports=[self.port])
        self.withholding = WithheldDatCredits(bench, TWO_CREDIT_WITHHOLDERS, LINK_CREDITS_MAX)

    async def body(self, bench):
        bench.watchdog = 3000
        self.lines = iter(range(TWO_CREDIT_LINE, TWO_CREDIT_LINE + 0x400))
        self.ns_lines = iter(range(TWO_CREDIT_NS_LINE, TWO_CREDIT_NS_LINE + 0x40))
        node = bench.rn[self.port]
        mixes = [await self.prepare_mix(bench, node) for _ in range(2)]
        withheld = {}
        for port in TWO_CREDIT_WITHHOLDERS:
            withheld[port] = [next(self.lines) for _ in range(ISOLATION_READS + ISOLATION_LATE_READS)]
            for number, line in enumerate(withheld[port]):
                await dirty_line(bench, OWNERS[number % len(OWNERS)], line)

        await bench.settle(quiet=64)
        alone = await self.run_mix(bench, node, mixes[0], TWO_CREDIT_LIMIT)
        assert alone is not None, f"the mix of port {self.port} did not finish alone"
        limit = WITHHOLDERS_FACTOR * alone

        await bench.settle(quiet=64)
        await self.withholding.stop()
        flows = []
        for port, lines in withheld.items():
            flows += queue_withheld(bench, port, lines, self.lines)
        await bench.cycles(WITHHELD_WAIT)
        beside = await self.run_mix(bench, node, mixes[1], 4 * limit)
        still = sum(1 for txn in flows if not txn.done)
        self.withholding.release()
        await bench.wait_for(lambda: all(txn.done for txn in flows + mixes[1]), 6000,
                             "every flow after the credits")

        summary = (f"two_credits_port={self.port} two_credits_flows={len(mixes[0])} "
                   f"two_credits_alone={alone} two_credits_beside_withholders={beside} "
                   f"two_credits_withheld_waiting={still} "
                   f"two_credits_forwarded={sum(1 for txn in mixes[0] + mixes[1] if txn.forwarded_by is not None)}")
        print(summary)
        bench.log.info(summary)
        assert still, "the withholding requesters finished every flow"
        took = f"did not finish in {4 * limit} cycles" if beside is None else f"took {beside} cycles"
        assert beside is not None and beside <= limit, \
            (f"the mix of port {self.port} on two DAT credits {took} beside {len(TWO_CREDIT_WITHHOLDERS)} "
             f"withholding requesters, limit {limit} (twice {alone} alone)")

    async def prepare_mix(self, bench, node):
        read_op = Req.READ_SHARED if node.is_rnf else Req.READ_ONCE
        snooped = [next(self.lines) for _ in range(6)]
        for number, line in enumerate(snooped):
            await dirty_line(bench, OWNERS[number % len(OWNERS)], line)
        forwarded = [next(self.lines) for _ in range(4)] if node.is_rnf else []
        for line in forwarded:
            await bench.make_state(1, line, CState.UD)
        kinds = [[Txn(read_op, line << 6) for line in snooped],
                 [Txn(Req.ATOMIC_LOAD, next(self.lines) << 6, size=3, fields={"amo_op": 0, "endian": 0})
                  for _ in range(4)],
                 [Txn(Req.ATOMIC_SWAP, next(self.lines) << 6, size=3, fields={"endian": 0}) for _ in range(2)],
                 [Txn(Req.READ_NO_SNP, next(self.ns_lines) << 6) for _ in range(6)],
                 [Txn(read_op, line << 6) for line in forwarded]]
        mix = []
        for number in range(max(len(kind) for kind in kinds)):
            mix += [kind[number] for kind in kinds if number < len(kind)]
        return mix

    async def run_mix(self, bench, node, mix, limit):
        for txn in mix:
            if txn.op == Req.READ_SHARED and bench.rnf[1].state_of(txn.line) == CState.UD:
                bench.rnf[1].snoop_plan[txn.line] = {"forward": True}
        node.max_outstanding = len(mix)
        start = bench.cycle
        for txn in mix:
            node.submit(txn)
        await bench.wait_for(lambda: all(txn.done for txn in mix) or bench.cycle - start > limit, limit + 10,
                             f"the mix of port {self.port}")
        if not all(txn.done for txn in mix):
            return None
        return max(txn.done_cycle for txn in mix) - start


@pyuvm.test()
class TwoDatCreditsRni(TwoDatCredits):
    """RN-I 9 keeps two DAT credits granted."""


@pyuvm.test()
class TwoDatCreditsRnf(TwoDatCredits):
    """RN-F 2 keeps two DAT credits granted."""

    port = 2


# -----------------------------------------------------------------------------
# The first flow to wait for line buffers
# -----------------------------------------------------------------------------

STREAM_NS_LINE = 0x200_0000
STREAM_CYCLES = 4000
STREAM_ATOMIC_AT = 300
STREAM_ATOMIC_LINE = 0x1_C000
SN_WRITE_DELAY = 60
# A write's buffer is free once the SN-F has answered it: DBIDResp and Comp
# each up to SN_WRITE_DELAY cycles late, plus the link cycles of the request,
# both responses and the two data beats.
SN_WRITE_TURN = 2 * SN_WRITE_DELAY + 8
# Line buffers outside the four kept for CopyBacks (section 6.1)
DBUF_GENERAL = 28


class WriteStream:
    """Keeps depth WriteNoSnpFull to fresh non-snoopable lines outstanding until cycle end."""

    def __init__(self, bench, lines, depth, end):
        self.bench = bench
        self.lines = lines
        self.depth = depth
        self.end = end
        self.writes = []

    @property
    def remaining(self):
        return max(0, self.end - self.bench.cycle)

    def __call__(self, node, cycle):
        if cycle >= self.end:
            return
        if sum(1 for txn in node.outstanding.values() if txn.op == Req.WRITE_NO_SNP_FULL) < self.depth:
            self.writes.append(node.submit(Txn(Req.WRITE_NO_SNP_FULL, next(self.lines) << 6)))


class FirstWaiter(KhTest):
    """Both SN-F ports answer writes with DBIDResp and Comp up to 60 cycles late
    while streams of WriteNoSnpFull keep the line buffers busy for 4,000
    cycles. 300 cycles in, RN-I 8 and RN-I 9 each send an AtomicLoad of an
    uncached line. Both must finish while the streams run.

    A flow waits only for flows that held line buffers or waited before it
    (interface specification section 6.1). When an atomic begins to wait, at
    most DBUF_GENERAL buffers are held, each by a write that frees it within
    SN_WRITE_TURN. Taking the writes of one SN-F port one after another, they
    clear within DBUF_GENERAL / 2 turns. The second atomic may also wait for
    the first, which holds its buffers for its own run and its NewData write,
    one turn more. Each atomic then runs as unloaded, so the bound is
    (DBUF_GENERAL / 2 + 1) * SN_WRITE_TURN plus twice the unloaded latency."""

    streams = {8: 24}

    async def body(self, bench):
        attach_registers(bench)
        for sn in bench.sn:
            sn.write_resp = "split"
            sn.write_jitter = SN_WRITE_DELAY
        atomic_lines = iter(range(STREAM_ATOMIC_LINE, STREAM_ATOMIC_LINE + 0x40))

        # Unloaded atomics, as section 12.3 measures latency
        unloaded = 0
        for port in (8, 9, 8, 9):
            await bench.settle(quiet=64)
            txn, done = await atomic_read(bench, port, next(atomic_lines), 2000)
            assert done, f"unloaded AtomicLoad of port {port} did not finish"
            unloaded = max(unloaded, latency(txn))
        bound = (DBUF_GENERAL // NUM_SNF + 1) * SN_WRITE_TURN + 2 * unloaded

        await bench.settle(quiet=64)
        start = bench.cycle
        end = start + STREAM_CYCLES
        ns_lines = iter(range(STREAM_NS_LINE, STREAM_NS_LINE + 0x1000))
        streams = []
        for port, depth in self.streams.items():
            stream = WriteStream(bench, ns_lines, depth, end)
            bench.rn[port].max_outstanding = depth + 1
            bench.rn[port].workload = stream
            streams.append(stream)
        await bench.cycles(STREAM_ATOMIC_AT)
        buffers, entries = await occupancy(bench)
        atomics = [(await atomic_read(bench, port, next(atomic_lines), 0))[0] for port in (8, 9)]
        await bench.wait_for(lambda: all(txn.done for txn in atomics) or bench.cycle >= end, STREAM_CYCLES,
                             "the atomics or the end of the streams")
        await bench.wait_for(lambda: not any(stream.remaining for stream in streams), STREAM_CYCLES,
                             "the end of the streams")
        await bench.wait_for(lambda: all(txn.done for txn in atomics), 4000, "the atomics after the streams")
        await bench.drain(8000)

        writes = [txn for stream in streams for txn in stream.writes]
        last = max(txn.done_cycle for txn in atomics)
        after = sum(1 for txn in writes if txn.done_cycle > last)
        seen = [latency(txn) for txn in atomics]
        summary = (f"first_waiter_ports={len(streams)} first_waiter_writes={len(writes)} "
                   f"first_waiter_buffers_used={buffers} first_waiter_entries_used={entries} "
                   f"first_waiter_unloaded={unloaded} first_waiter_bound={bound} "
                   f"first_waiter_atomic_rni8={seen[0]} first_waiter_atomic_rni9={seen[1]} "
                   f"first_waiter_writes_after_atomics={after}")
        print(summary)
        bench.log.info(summary)
        for port, txn in zip((8, 9), atomics):
            if txn.done_cycle >= end:
                bench.errors.error(f"AtomicLoad of RN-I {port} finished {txn.done_cycle - end} cycles after "
                                   "the write streams ended")
            elif latency(txn) > bound:
                bench.errors.error(f"AtomicLoad of RN-I {port} took {latency(txn)} cycles beside the write "
                                   f"streams, bound {bound}")
        bench.errors.check()
        assert after > 0, "the write streams stopped before the atomics finished"


@pyuvm.test()
class FirstWaiterOneStream(FirstWaiter):
    """RN-I 8 keeps 24 writes outstanding."""


@pyuvm.test()
class FirstWaiterFourStreams(FirstWaiter):
    """RN-I 8 keeps 24 writes outstanding, RN-I 10 and 11 12 each, and RN-F 1 8."""

    streams = {8: 24, 10: 12, 11: 12, 1: 8}
