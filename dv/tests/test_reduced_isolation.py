# =============================================================================
# test_reduced_isolation.py  Withholding requesters in the reduced build
# =============================================================================

import pyuvm

from khtb.directed import (FAR_LINE, MemoryReads, MemoryRequests, PreparedTest, WithholdingTest, far_region,
                           start_streams)
from khtb.flits import ATOMICS, NUM_RNF, CState, Req
from khtb.isolation import (Bound, HeldWriteData, ResponseLog, atomic, class_size, latency_from_acceptance,
                            occupancy, port_lines, report, submit_all)
from khtb.nodes import Txn
from khtb.regtest import attach_registers

# -----------------------------------------------------------------------------
# Reduced sizes (interface specification sections 1.1, 5.3 and 6.1)
# -----------------------------------------------------------------------------

REDUCED_TRK    = 16
NUM_DBUF       = 32
DBUF_RESERVE   = 4
ATOMIC_BUFFERS = 3

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

SN_READ_LATENCY = 20
UNLOADED_RUNS   = 2
WITHHOLD_WAIT   = 600
RELEASE_LIMIT   = 6000
HIGH_QOS        = 15
PROBE_PORT      = 1
SNOOP_PROBE     = 2
ATOMIC_PROBE    = 0
PROBE_OWNER     = 3
DIRTY_OWNERS    = (3, 4, 5, 6)
MEMORY_PORT     = 0

NS_LINE        = 0x380_0000
SNOOPABLE_LINE = 0x3_8000
PROBE_LINE     = 0x2_E000
DIRTY_LINE     = 0x5_8000
ATOMIC_LINE    = 0x7_0000


class ReducedIsolation(WithholdingTest):
    """Withholding requesters grant two DAT credits, the least section 4.1
    allows, and return none. Each probe is measured unloaded first, as
    section 12.3 gives, then while the withheld flows wait, each probe the
    only other request in flight. The withheld flows leave the probe's class
    at least one free entry, so section 6.1 bounds every probe at twice its
    unloaded latency. Once the credits return, every withheld flow finishes
    exactly once."""

    withholders = (8,)
    probe_qos = 0
    # Most free low-class entries the stimulus is sized to leave, where it matters
    low_room = None
    tag = "reduced"

    async def body(self, bench):
        assert bench.num_trk == REDUCED_TRK, \
            f"built with {bench.num_trk} tracker entries, so the reduced-build define was not given"
        attach_registers(bench)
        bench.watchdog = WITHHOLD_WAIT + 3000
        for sn in bench.sn:
            sn.latency = SN_READ_LATENCY
            sn.latency_jitter = 0
        self.memory_reads = MemoryReads(bench)
        self.memory_requests = MemoryRequests(bench)
        self.bound = Bound()
        await self.setup(bench)

        # Unloaded probes
        for _ in range(UNLOADED_RUNS):
            for name, port, make in self.probes():
                await bench.settle(quiet=64)
                self.bound.note_unloaded(name, await latency_from_acceptance(bench, port, make(), 2000))

        # Withheld flows
        await bench.settle(quiet=64)
        await self.withholding.stop()
        await self.before_queue(bench)
        withheld_from = bench.cycle
        beats_before = self.withholding.received()
        done_before = {port: bench.rn[port].completed for port in self.withholders}
        flows = self.queue(bench)
        everything = [txn for mine in flows.values() for txn in mine]
        await bench.wait_for(lambda: bench.cycle - withheld_from >= WITHHOLD_WAIT, WITHHOLD_WAIT + 10,
                             "the withholding window")
        unsent = sum(1 for txn in everything if txn.sent_cycle is None)
        assert unsent == 0, f"{unsent} withheld flows were never sent"
        entries, buffers = await occupancy(bench)
        room = await class_size(bench, self.probe_qos >= 8) - entries
        assert room >= 1, \
            f"OCC_STATUS shows {entries} tracker entries in use, no free entry in the probe's class"
        if self.low_room is not None:
            low = await class_size(bench, False) - entries
            assert low <= self.low_room, \
                f"OCC_STATUS shows {entries} tracker entries in use, {low} free in the low class where the " \
                f"stimulus is sized to leave at most {self.low_room}"
        served = {port: sum(1 for txn in mine if txn.done) for port, mine in flows.items()}
        waiting = sum(1 for txn in everything if not txn.done)
        assert waiting, "the withholding requesters finished every flow without their credits"
        for port, count in served.items():
            assert count <= 1, f"port {port} finished {count} flows on its two DAT credits"
        self.check_withheld(bench, flows, buffers)
        self.figures = {}

        # Probes beside the withheld flows
        beside = f"{len(self.withholders)} withholding requester(s)"
        for name, port, make in self.probes():
            seen = await latency_from_acceptance(bench, port, make(), self.bound.wait_limit(name))
            self.bound.check(name, seen, beside)
        still = sum(1 for txn in everything if not txn.done)
        self.at_memory(flows, withheld_from)

        # Credits back
        self.withholding.release()
        released = bench.cycle
        await bench.wait_for(lambda: all(txn.done for txn in everything), RELEASE_LIMIT,
                             "every withheld flow after the credits returned")
        finished = bench.cycle - released
        await bench.drain(RELEASE_LIMIT)
        completions = sum(bench.rn[port].completed - done_before[port] for port in self.withholders)
        beats = self.withholding.received() - beats_before
        retries = sum(txn.retries for txn in everything)

        figures = {"withholders": len(self.withholders), "flows": len(everything), "entries_used": entries,
                   "probe_class_free": room, "buffers_used": buffers, "served_while_held": sum(served.values()),
                   "waiting_at_probe": waiting, "waiting_at_release": still, "withheld_retries": retries,
                   "release_to_last": finished}
        figures.update(self.bound.figures())
        figures.update(self.figures)
        report(bench, self.tag, figures)

        assert not self.bound.failures, "; ".join(self.bound.failures)
        assert still == waiting, "the withholding requesters received data while they withheld their credits"
        assert completions == len(everything), \
            f"the withholding requesters saw {completions} completions for {len(everything)} flows"
        assert beats == 2 * len(everything), \
            f"the withholding requesters received {beats} data beats for {len(everything)} flows, " \
            f"expected {2 * len(everything)}"
        self.check_after(bench, flows)

    async def setup(self, bench):
        pass

    async def before_queue(self, bench):
        pass

    def check_withheld(self, bench, flows, buffers):
        pass

    def at_memory(self, flows, since):
        pass

    def check_after(self, bench, flows):
        pass


# -----------------------------------------------------------------------------
# Memory reads of withholding requesters
# -----------------------------------------------------------------------------

class WithheldReads(ReducedIsolation):
    """The withholders queue reads of uncached SN-F 0 lines, each with its
    memory read. Beside them an RN-F 1 ReadShared of an uncached SN-F 0 line
    must finish within twice its unloaded latency, and every withheld read
    reads its line from memory."""

    tag = "reduced_reads"
    reads = 10
    read_op = Req.READ_NO_SNP
    comp_ack = False

    async def setup(self, bench):
        self.probe_lines = port_lines(MEMORY_PORT, PROBE_LINE)

    def probes(self):
        return [("RN-F 1 ReadShared", PROBE_PORT,
                 lambda: Txn(Req.READ_SHARED, next(self.probe_lines) << 6, qos=self.probe_qos))]

    def queue(self, bench):
        base = NS_LINE if self.read_op == Req.READ_NO_SNP else SNOOPABLE_LINE
        lines = port_lines(MEMORY_PORT, base)
        comp_ack = self.comp_ack or self.read_op != Req.READ_NO_SNP
        flows = {}
        for port in self.withholders:
            mine = [Txn(self.read_op, next(lines) << 6, qos=0, exp_comp_ack=comp_ack) for _ in range(self.reads)]
            flows[port] = submit_all(bench, port, self.mix(mine))
        return flows

    def mix(self, reads):
        return reads

    def check_after(self, bench, flows):
        unread = [txn.line for mine in flows.values() for txn in mine
                  if txn.op not in ATOMICS and self.memory_reads.count(txn.line) == 0]
        assert not unread, f"{len(unread)} withheld reads finished without a memory read, first line {unread[0]:#x}"


@pyuvm.test()
class ReducedWithheldReadNoSnp(WithheldReads):
    """RN-I 8 queues ten ReadNoSnps of non-snoopable lines without CompAck.
    Such a read may release its entry once its data waits at the port."""


@pyuvm.test()
class ReducedWithheldReadNoSnpCompAck(WithheldReads):
    """RN-I 8 queues twelve ReadNoSnps with CompAck, so each keeps its entry
    until its data is taken. With one read served on the two credits, eleven
    entries of the low class are held and one is left for the probe."""

    reads = 12
    comp_ack = True
    low_room = 1


@pyuvm.test()
class ReducedWithheldSpeculativeReads(WithheldReads):
    """RN-F 5 queues twelve ReadShareds of uncached snoopable lines, each with
    a speculative memory read, which leave the low class one entry."""

    withholders = (5,)
    reads = 12
    read_op = Req.READ_SHARED
    low_room = 1


@pyuvm.test()
class ReducedWithheldReadsThreeRequesters(WithheldReads):
    """RN-I 8, 9 and 10 queue four ReadNoSnps with CompAck each, of which nine
    keep low-class entries."""

    withholders = (8, 9, 10)
    reads = 4
    comp_ack = True


@pyuvm.test()
class ReducedWithheldReadsFullLowClass(WithheldReads):
    """Every RN-I queues five ReadNoSnps with CompAck, twenty in all, so the
    twelve entries of the low class are held and the rest are retried. The
    probe is in the high class, which still has its four entries."""

    withholders = (8, 9, 10, 11)
    reads = 5
    comp_ack = True
    probe_qos = HIGH_QOS
    low_room = 0


# -----------------------------------------------------------------------------
# Far atomics of a withholding requester
# -----------------------------------------------------------------------------

# At most one far atomic of a withholding requester in an SN-F slot, and one
# more whose InitialData waits in its two-beat egress FIFO of that port
WITHHELD_FAR_LIMIT = 2


@pyuvm.test()
class ReducedWithheldFarAtomics(WithheldReads):
    """RN-I 8 spends its two DAT credits on one ReadNoSnp, then queues four
    far AtomicLoads and six ReadNoSnps with CompAck of SN-F 0 lines in turn,
    ten low-class entries. Far atomics take their three buffers without
    credits, and one of them is sent to the SN-F only while no other of its
    requester is past its buffer grant (section 6.1), so at most two reach
    the SN-F while RN-I 8 withholds. Beside them an RN-F 1 ReadShared and an
    RN-F 2 far AtomicLoad of SN-F 0 lines must each finish within twice
    their unloaded latency. The AtomicLoad's InitialData is memory data sent
    through the home node (section 6.10)."""

    tag = "reduced_far"
    reads = 6
    far_atomics = 4
    comp_ack = True

    async def setup(self, bench):
        far_region(bench)
        self.probe_lines = port_lines(MEMORY_PORT, PROBE_LINE + 0x1000)
        self.far_lines = port_lines(MEMORY_PORT, FAR_LINE)

    def probes(self):
        return super().probes() + [("RN-F 2 far AtomicLoad", SNOOP_PROBE,
                                    lambda: atomic(Req.ATOMIC_LOAD, next(self.far_lines)))]

    async def before_queue(self, bench):
        await self.withholding.spend_granted(port_lines(MEMORY_PORT, NS_LINE + 0x1_0000))

    def mix(self, reads):
        atomics = [atomic(Req.ATOMIC_LOAD, next(self.far_lines)) for _ in range(self.far_atomics)]
        mixed = []
        for number in range(max(len(reads), len(atomics))):
            mixed += [kind[number] for kind in (atomics, reads) if number < len(kind)]
        return mixed

    def at_memory(self, flows, since):
        lines = {txn.line for mine in flows.values() for txn in mine if txn.op in ATOMICS}
        self.withheld_far = self.memory_requests.count(ATOMICS, lines, since=since)
        self.figures["far_atomics_at_memory"] = self.withheld_far

    def check_after(self, bench, flows):
        super().check_after(bench, flows)
        assert self.withheld_far <= WITHHELD_FAR_LIMIT, \
            f"{self.withheld_far} far AtomicLoads of RN-I 8 reached the SN-F while it withheld its credits, " \
            f"bound {WITHHELD_FAR_LIMIT}"
        for txn in (txn for mine in flows.values() for txn in mine if txn.op in ATOMICS):
            count = self.memory_requests.count(ATOMICS, {txn.line})
            assert count == 1, f"far AtomicLoad of line {txn.line:#x} reached the SN-F {count} times"


# -----------------------------------------------------------------------------
# Line-buffer data of withholding requesters
# -----------------------------------------------------------------------------

class WithheldLineBuffers(ReducedIsolation):
    """The withholders queue ReadOnces of lines that RN-F 3 to 6 hold UD and
    decline to forward, so their data would pass through a line buffer, and
    near AtomicLoads of uncached lines. At most one flow of each gets data on
    its two credits, and the rest wait for credits before they take buffers,
    so OCC_STATUS shows no buffer in use. Beside them an RN-F 2 ReadShared of
    a line RN-F 3 holds UD and declines to forward, and an RN-F 0 near
    AtomicSwap of an uncached line, each take their data from a line buffer.
    Section 6.1 lets no withholding requester delay that data, and each must
    finish within twice its unloaded latency."""

    tag = "reduced_buffers"
    reads = 5
    atomics = 5

    async def setup(self, bench):
        dirty = port_lines(MEMORY_PORT, DIRTY_LINE)
        self.atomic_lines = port_lines(MEMORY_PORT, ATOMIC_LINE)
        self.withheld_lines = {port: [next(dirty) for _ in range(self.reads)] for port in self.withholders}
        self.probe_dirty = [next(dirty) for _ in range(UNLOADED_RUNS + 1)]
        for port, lines in self.withheld_lines.items():
            for number, line in enumerate(lines):
                owner = DIRTY_OWNERS[(number + port) % len(DIRTY_OWNERS)]
                await bench.make_state(owner, line, CState.UD)
        for line in self.probe_dirty:
            await bench.make_state(PROBE_OWNER, line, CState.UD)
        self.next_dirty = iter(self.probe_dirty)

    def snooped_read(self, bench):
        line = next(self.next_dirty)
        bench.rnf[PROBE_OWNER].snoop_plan[line] = {"forward": False}
        return Txn(Req.READ_SHARED, line << 6, qos=self.probe_qos)

    def probes(self):
        bench = self.bench
        return [("RN-F 2 snooped ReadShared", SNOOP_PROBE, lambda: self.snooped_read(bench)),
                ("RN-F 0 near AtomicSwap", ATOMIC_PROBE,
                 lambda: atomic(Req.ATOMIC_SWAP, next(self.atomic_lines), self.probe_qos))]

    def queue(self, bench):
        flows = {}
        for port, lines in self.withheld_lines.items():
            reads = []
            for line in lines:
                owner = next(rnf for rnf in range(NUM_RNF) if bench.rnf[rnf].state_of(line) == CState.UD)
                bench.rnf[owner].snoop_plan[line] = {"forward": False}
                reads.append(Txn(Req.READ_ONCE, line << 6, qos=0, exp_comp_ack=0))
            atomics = [atomic(Req.ATOMIC_LOAD, next(self.atomic_lines)) for _ in range(self.atomics)]
            mine = []
            for number in range(max(len(reads), len(atomics))):
                mine += [kind[number] for kind in (atomics, reads) if number < len(kind)]
            flows[port] = submit_all(bench, port, mine)
        return flows

    def check_withheld(self, bench, flows, buffers):
        assert buffers == 0, f"OCC_STATUS shows {buffers} line buffers in use while only withheld flows wait"


@pyuvm.test()
class ReducedWithheldLineBuffers(WithheldLineBuffers):
    """RN-I 8 queues six AtomicLoads and six ReadOnces of dirty lines in turn.
    With one served on the two credits, eleven entries of the low class are
    held and one is left for the probes."""

    reads = 6
    atomics = 6


@pyuvm.test()
class ReducedWithheldLineBuffersFourRequesters(WithheldLineBuffers):
    """RN-I 8, 9 and 10 and RN-F 7 queue two AtomicLoads and one ReadOnce of a
    dirty line each, of which eight keep low-class entries."""

    withholders = (8, 9, 10, 7)
    reads = 1
    atomics = 2


@pyuvm.test()
class ReducedWithheldLineBuffersFullLowClass(WithheldLineBuffers):
    """Every RN-I queues three AtomicLoads and two ReadOnces of dirty lines,
    twenty flows, so the twelve entries of the low class are held and the
    rest are retried. Both probes are in the high class."""

    withholders = (8, 9, 10, 11)
    reads = 2
    atomics = 3
    probe_qos = HIGH_QOS


# -----------------------------------------------------------------------------
# The first line-buffer waiter beside CopyBack streams
# -----------------------------------------------------------------------------

STREAM_BASE     = 0x6_8000
STREAM_PORTS    = (0, 1, 2, 3, 4)
STREAM_LINES    = 60
STREAM_DEPTH    = 1
BLOCKER_PORT    = 10
BLOCKER_LINE    = 0x8_1000
BLOCKERS        = 9
WAITER_PORT     = 9
WAITER_LINE     = 0x8_0000
LATE_PORT       = 11
LATE_LINE       = 0x390_0000
WAIT_CYCLES     = 800
OCC_SAMPLES     = 40
SN_WRITE_DELAY  = 60
# A buffer of a memory write is free once the SN-F has answered it, DBIDResp
# and Comp each up to SN_WRITE_DELAY cycles late. Before that its data may
# wait for every other buffer's data at the line-buffer read port, and the
# write's eight flits each cross a link.
COPYBACK_HOLD   = 2 * SN_WRITE_DELAY + 2 * NUM_DBUF + 16
# The held TxnData of the AtomicStores enters at one beat a cycle
TXN_DATA_CYCLES = 2 * BLOCKERS


@pyuvm.test()
class ReducedWaiterBesideCopyBacks(PreparedTest):
    """RN-I 10 holds the TxnData of nine high-class near AtomicStores, whose 27
    line buffers stay allocated. RN-I 9 then sends a high-class near
    AtomicLoad, which cannot fit, because four of the five free buffers are
    the reserve (interface specification section 6.1), and becomes the first
    flow to wait. RN-I 11 sends a high-class WriteNoSnpFull after it, and
    RN-F 0 to 4 write back UD lines, one at a time each, while both SN-F
    ports answer writes with DBIDResp and Comp up to 60 cycles late. The
    CopyBacks fill the rest of the sixteen tracker entries, five or more.

    While the AtomicLoad waits, no other flow takes a buffer except
    CopyBacks, and those only while they hold fewer than the reserve. So the
    WriteNoSnpFull gets no DBIDResp, OCC_STATUS never shows more than 31
    buffers, and CopyBacks go on completing, no gap between their
    CompDBIDResps above COPYBACK_HOLD. Once the TxnData is sent, the
    AtomicStores free their buffers within TXN_DATA_CYCLES plus
    COPYBACK_HOLD, and the AtomicLoad, first in line, then runs with twice its
    unloaded latency allowed beside the stream."""

    async def body(self, bench):
        assert bench.num_trk == REDUCED_TRK, \
            f"built with {bench.num_trk} tracker entries, so the reduced-build define was not given"
        attach_registers(bench)
        log = ResponseLog(bench)
        lines = {port: [STREAM_BASE + port * STREAM_LINES + index for index in range(STREAM_LINES)]
                 for port in STREAM_PORTS}
        for port, mine in lines.items():
            for line in mine:
                await bench.make_state(port, line, CState.UD)

        # Unloaded AtomicLoad, before the SN-F writes are slowed
        unloaded_dbid = unloaded_data = 0
        for index in range(4):
            await bench.settle(quiet=64)
            txn = atomic(Req.ATOMIC_LOAD, WAITER_LINE + index, HIGH_QOS)
            log.watch(WAITER_PORT, txn)
            await bench.run_txn(bench.rn[WAITER_PORT], txn, 2000)
            assert txn.uid in log.dbid and txn.uid in log.data, \
                f"unloaded AtomicLoad of line {txn.line:#x} finished without DBIDResp and CompData"
            unloaded_dbid = max(unloaded_dbid, log.dbid[txn.uid] - txn.port_cycle)
            unloaded_data = max(unloaded_data, log.data[txn.uid] - txn.port_cycle)
        bound_dbid = TXN_DATA_CYCLES + COPYBACK_HOLD + 2 * unloaded_dbid
        bound_data = TXN_DATA_CYCLES + COPYBACK_HOLD + 2 * unloaded_data

        for sn in bench.sn:
            sn.write_resp = "split"
            sn.write_jitter = SN_WRITE_DELAY
        await bench.settle(quiet=64)

        # AtomicStores that keep their buffers
        blocker = bench.rn[BLOCKER_PORT]
        blocker.max_outstanding = BLOCKERS
        held = HeldWriteData(blocker)
        blockers = [blocker.submit(atomic(Req.ATOMIC_STORE, BLOCKER_LINE + index, HIGH_QOS))
                    for index in range(BLOCKERS)]
        await bench.wait_for(lambda: all(txn.dbid_seen for txn in blockers), 2000,
                             f"DBIDResp of every AtomicStore of RN-I {BLOCKER_PORT}")
        entries, buffers = await occupancy(bench)
        assert buffers == BLOCKERS * ATOMIC_BUFFERS, \
            f"{BLOCKERS} AtomicStores waiting for TxnData hold {buffers} line buffers, " \
            f"expected {BLOCKERS * ATOMIC_BUFFERS}"

        # The first waiter, a later write and the streams
        waiter = atomic(Req.ATOMIC_LOAD, WAITER_LINE + 0x100, HIGH_QOS)
        log.watch(WAITER_PORT, waiter)
        bench.rn[WAITER_PORT].submit(waiter)
        await bench.wait_for(lambda: waiter.port_cycle is not None and not waiter.waiting_credit, 200,
                             "the REQ flit of the AtomicLoad")
        await bench.cycles(20)
        late = Txn(Req.WRITE_NO_SNP_FULL, LATE_LINE << 6, qos=HIGH_QOS)
        log.watch(LATE_PORT, late)
        bench.rn[LATE_PORT].submit(late)
        await bench.wait_for(lambda: late.port_cycle is not None and not late.waiting_credit, 200,
                             "the REQ flit of the WriteNoSnpFull")
        streams = start_streams(bench, lines, STREAM_DEPTH)

        # The wait, OCC_STATUS read throughout
        wait_start = waiter.port_cycle
        most = 0
        entries_most = 0
        for _ in range(OCC_SAMPLES):
            entries, buffers = await occupancy(bench)
            most = max(most, buffers)
            entries_most = max(entries_most, entries)
            await bench.cycles(WAIT_CYCLES // OCC_SAMPLES)
        release = bench.cycle
        waiter_early = log.dbid.get(waiter.uid)
        late_early = log.dbid.get(late.uid)
        during = sorted(cycle for cycle in log.copyback_grants if wait_start <= cycle <= release)
        marks = [wait_start] + during + [release]
        gap = max(later - earlier for earlier, later in zip(marks, marks[1:]))
        copybacks_before = sum(len(stream.sent) for stream in streams)

        # TxnData sent
        held.release(bench.cycle)
        await bench.wait_for(lambda: waiter.done or any(not stream.lines for stream in streams), 20000,
                             "the AtomicLoad or the end of the stream lines")
        dry = [port for port, stream in zip(STREAM_PORTS, streams) if not stream.lines]
        for stream in streams:
            stream.stopped = True
        sent = [txn for stream in streams for txn in stream.sent]
        await bench.wait_for(lambda: waiter.done and late.done and all(txn.done for txn in sent + blockers),
                             20000, "the AtomicLoad, the write, the AtomicStores and the last CopyBacks")
        await bench.drain()

        report(bench, "reduced_waiter", {
            "copybacks": len(sent), "copybacks_in_wait": len(during), "copybacks_sent_in_wait": copybacks_before,
            "entries_most": entries_most, "buffers_most": most, "longest_gap": gap, "gap_bound": COPYBACK_HOLD,
            "unloaded_dbid": unloaded_dbid, "unloaded_data": unloaded_data,
            "bound_dbid": bound_dbid, "bound_data": bound_data,
            "dbid_after_release": log.dbid[waiter.uid] - release, "data_after_release": log.data[waiter.uid] - release,
            "late_dbid_after_release": log.dbid[late.uid] - release, "waiter_retries": waiter.retries,
            "stream_dry_first": int(bool(dry))})
        assert waiter_early is None, \
            f"AtomicLoad of RN-I {WAITER_PORT} got DBIDResp {waiter_early - wait_start} cycles into its wait " \
            f"while {BLOCKERS * ATOMIC_BUFFERS} buffers were held and {DBUF_RESERVE} kept for CopyBacks"
        assert late_early is None, \
            f"WriteNoSnpFull of RN-I {LATE_PORT}, sent after the waiting AtomicLoad, got DBIDResp " \
            f"{late_early - wait_start} cycles into the wait"
        assert most <= BLOCKERS * ATOMIC_BUFFERS + DBUF_RESERVE, \
            f"OCC_STATUS showed {most} line buffers in use while the AtomicLoad waited, at most " \
            f"{BLOCKERS * ATOMIC_BUFFERS} of the AtomicStores and {DBUF_RESERVE} of the CopyBacks allowed"
        assert entries_most == REDUCED_TRK, \
            f"the CopyBacks filled {entries_most} of {REDUCED_TRK} tracker entries, so fewer than five ran"
        assert during, f"no CopyBack got CompDBIDResp in the {release - wait_start} cycles the AtomicLoad waited"
        assert gap <= COPYBACK_HOLD, \
            f"no CopyBack got CompDBIDResp for {gap} cycles while the AtomicLoad waited, bound {COPYBACK_HOLD}"
        assert not dry, f"the stream of RN-F {dry[0]} ran out of lines before the AtomicLoad finished"
        dbid = log.dbid[waiter.uid] - release
        data = log.data[waiter.uid] - release
        assert dbid <= bound_dbid, \
            f"AtomicLoad of RN-I {WAITER_PORT} got DBIDResp {dbid} cycles after the TxnData was released, " \
            f"bound {bound_dbid}"
        assert data <= bound_data, \
            f"AtomicLoad of RN-I {WAITER_PORT} got CompData {data} cycles after the TxnData was released, " \
            f"bound {bound_data}"
