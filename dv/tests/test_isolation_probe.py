# =============================================================================
# test_isolation_probe.py  Withholding requesters and the line-buffer waiter
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from khtb.directed import (FAR_LINE, MemoryReads, MemoryRequests, WithholdingTest, far_region,
                           latency_from_first_flit, make_dirty, start_streams)
from khtb.env import KhTest
from khtb.flits import ATOMICS, NUM_RNF, CState, Dat, DatFlit, Req, Rsp, RspFlit, sn_port
from khtb.isolation import ISOLATION_FACTOR, Bound, atomic, occupancy, port_lines, report, submit_all
from khtb.nodes import Txn
from khtb.regtest import attach_registers

# -----------------------------------------------------------------------------
# Bounds (interface specification sections 1.1, 5.3 and 6.1)
# -----------------------------------------------------------------------------

NUM_DBUF         = 32
ATOMIC_BUFFERS   = 3
HIGH_RESERVE     = 4
# At most one far atomic of a withholding requester in an SN-F slot, and one
# more whose InitialData waits in its two-beat egress FIFO of that port
WITHHELD_FAR_LIMIT = 2

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

SN_READ_LATENCY = 20
PROBE_PORT      = 1
SWAP_PORT       = 2
UNLOADED_RUNS   = 2
WITHHOLD_WAIT   = 1500
RELEASE_LIMIT   = 8000
PROBE_LIMIT     = 4000
# Whole-test ceiling in cycles, so that a hang fails
TEST_CYCLES     = 120000

NS_LINE       = 0x340_0000
SNOOPABLE_LINE = 0x3_4000
PROBE_LINE    = 0x2_C000
DIRTY_LINE    = 0x5_0000
SPEND_LINE    = 0x360_0000

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def low_class_size(bench):
    return bench.num_trk - HIGH_RESERVE


class CycleWatchdog:
    """Fails the test once it runs past limit cycles, whatever still moves."""

    def __init__(self, bench, limit=TEST_CYCLES):
        self.bench = bench
        self.limit = limit
        self.start = bench.cycle
        self.stopped = False
        cocotb.start_soon(self.run())

    async def run(self):
        while not self.stopped:
            await FallingEdge(self.bench.dut.i_clk)
            if self.bench.cycle - self.start > self.limit:
                self.bench.errors.error(f"watchdog: test still running {self.limit} cycles after its start "
                                        f"({self.bench.describe_busy()})")
                return


def spread(first, second, count, second_share):
    """count lines, second_share of them from second, interleaved."""
    out = []
    taken = 0
    for number in range(count):
        if taken < second_share and (number * second_share) // count >= taken:
            out.append(next(second))
            taken += 1
        else:
            out.append(next(first))
    return out


# -----------------------------------------------------------------------------
# Base of the withholding cases
# -----------------------------------------------------------------------------

class WithheldProbe(WithholdingTest):
    """Withholding requesters grant two DAT credits and return none (section
    4.1 asks for at least two). The probes are measured unloaded in the same
    test, as section 12.3 gives, then one at a time while the credits are
    withheld, each the only request in flight beside the withheld flows."""

    withholders = (8,)

    async def body(self, bench):
        attach_registers(bench)
        watchdog = CycleWatchdog(bench)
        bench.watchdog = WITHHOLD_WAIT + 3000
        for sn in bench.sn:
            sn.latency = SN_READ_LATENCY
            sn.latency_jitter = 0
        self.memory_reads = MemoryReads(bench)
        self.memory_requests = MemoryRequests(bench)
        self.failures = []
        bound = Bound(failures=self.failures)
        await self.setup(bench)

        # Unloaded probes
        for _ in range(UNLOADED_RUNS):
            for name, port, make in self.probes():
                await bench.settle(quiet=64)
                bound.note_unloaded(name, await latency_from_first_flit(bench, port, make(), 2000))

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
        free = low_class_size(bench) - entries
        assert free >= 1, f"OCC_STATUS shows {entries} tracker entries in use, no free low-class entry for the probe"
        served = {port: sum(1 for txn in mine if txn.done) for port, mine in flows.items()}
        self.check_withheld(bench, flows, served, buffers)

        # Probes beside the withheld flows
        probes = {}
        for name, port, make in self.probes():
            probes[name] = make()
            seen = await latency_from_first_flit(bench, port, probes[name], bound.wait_limit(name))
            bound.check(name, seen, "the withholding requesters")
        still = sum(1 for txn in everything if not txn.done)
        at_memory = self.withheld_at_memory(flows, withheld_from)

        # Credits back
        self.withholding.release()
        released = bench.cycle
        await bench.wait_for(lambda: all(txn.done for txn in everything), RELEASE_LIMIT,
                             "every withheld flow after the credits returned")
        finished = bench.cycle - released
        await bench.drain(RELEASE_LIMIT)
        late = {name: txn for name, txn in probes.items() if bound.loaded[name] is None}
        for name, txn in late.items():
            self.failures.append(f"{name} finished {txn.done_cycle - txn.port_cycle} cycles after its REQ flit, "
                                 f"{txn.done_cycle - released} cycles after the credits returned")
        completions = sum(bench.rn[port].completed - done_before[port] for port in self.withholders)
        beats = self.withholding.received() - beats_before

        figures = {"withholders": len(self.withholders), "flows": len(everything), "entries_used": entries,
                   "low_free": free, "buffers_used": buffers,
                   "served_while_held": sum(served.values()), "waiting_at_release": still,
                   "release_to_last": finished}
        figures.update(bound.figures())
        figures.update(at_memory)
        report(bench, self.tag, figures)

        assert not self.failures, "; ".join(self.failures)
        assert completions == len(everything), \
            f"the withholding requesters saw {completions} completions for {len(everything)} flows"
        assert beats == 2 * len(everything), \
            f"the withholding requesters received {beats} data beats for {len(everything)} flows, " \
            f"expected {2 * len(everything)}"
        self.check_after(bench, flows)
        watchdog.stopped = True

    async def setup(self, bench):
        pass

    async def before_queue(self, bench):
        pass

    def check_withheld(self, bench, flows, served, buffers):
        pass

    def withheld_at_memory(self, flows, since):
        return {}

    def check_after(self, bench, flows):
        pass


# -----------------------------------------------------------------------------
# (a) Withheld reads over both SN-F ports, probe on SN-F 1
# -----------------------------------------------------------------------------

class SpreadReads(WithheldProbe):
    """The withholding requesters queue reads of uncached lines of both SN-F
    ports, filling the low class but for a few entries. An RN-F 1 ReadShared
    of an uncached SN-F 1 line must then finish within twice its unloaded
    latency (interface specification section 6.1). Once the credits return,
    every withheld read finishes once, each after a memory read of its line."""

    tag = "spread_reads"
    read_op = Req.READ_NO_SNP
    # Share of the withheld reads that are SN-F 1 lines
    sn1_share = 0.5

    async def setup(self, bench):
        self.probe_lines = port_lines(1, PROBE_LINE)

    def probes(self):
        return [("RN-F 1 ReadShared of SN-F 1", PROBE_PORT,
                 lambda: Txn(Req.READ_SHARED, next(self.probe_lines) << 6, qos=0))]

    def queue(self, bench):
        count = (low_class_size(bench) - 4) // len(self.withholders)
        base = NS_LINE if self.read_op == Req.READ_NO_SNP else SNOOPABLE_LINE
        sn0, sn1 = port_lines(0, base), port_lines(1, base)
        flows = {}
        for port in self.withholders:
            lines = spread(sn0, sn1, count, round(count * self.sn1_share))
            mine = [Txn(self.read_op, line << 6, qos=0, exp_comp_ack=self.read_op != Req.READ_NO_SNP)
                    for line in lines]
            flows[port] = submit_all(bench, port, mine)
        return flows

    def withheld_at_memory(self, flows, since):
        lines = [txn.line for mine in flows.values() for txn in mine]
        return {"sn1_lines": sum(1 for line in lines if sn_port(line) == 1),
                "sn0_lines": sum(1 for line in lines if sn_port(line) == 0)}

    def check_after(self, bench, flows):
        lines = [txn.line for mine in flows.values() for txn in mine]
        unread = [line for line in lines if self.memory_reads.count(line) == 0]
        assert not unread, f"{len(unread)} withheld reads finished without a memory read, first line {unread[0]:#x}"


@pyuvm.test()
class SpreadReadsOneRequester(SpreadReads):
    """RN-I 8 queues ReadNoSnps, half of SN-F 0 lines and half of SN-F 1."""


@pyuvm.test()
class SpreadReadsSkewed(SpreadReads):
    """RN-I 8 queues ReadNoSnps, 34 of 56 of them SN-F 1 lines on the full
    build, more than the 32 slots of that port, so the probe needs a slot that
    a withheld read holds."""

    sn1_share = 34 / 56


@pyuvm.test()
class SpreadSpeculativeReadsTwoRequesters(SpreadReads):
    """RN-F 5 and RN-I 9 queue reads of both ports, RN-F 5 ReadShareds of
    uncached snoopable lines with their speculative memory reads and RN-I 9
    ReadNoSnps."""

    withholders = (5, 9)

    def queue(self, bench):
        count = (low_class_size(bench) - 4) // len(self.withholders)
        flows = {}
        for port, op, base in ((5, Req.READ_SHARED, SNOOPABLE_LINE), (9, Req.READ_NO_SNP, NS_LINE)):
            lines = spread(port_lines(0, base), port_lines(1, base), count, count // 2)
            mine = [Txn(op, line << 6, qos=0, exp_comp_ack=op != Req.READ_NO_SNP) for line in lines]
            flows[port] = submit_all(bench, port, mine)
        return flows


# -----------------------------------------------------------------------------
# (b) Snooped dirty data of a withholding RN-F
# -----------------------------------------------------------------------------

DIRTY_OWNERS = (3, 4, 6, 7)


@pyuvm.test()
class WithheldSnoopedDirtyData(WithheldProbe):
    """RN-F 5 withholds its DAT credits and reads lines that RN-F 3, 4, 6 and 7
    hold UD, ReadShareds and ReadUniques in turn, all SN-F 0 lines, 16 on the
    full build and four fewer than the low class on the reduced. Each
    owner declines to forward, so the data RN-F 5 cannot take is snooped dirty
    data that would pass through a line buffer. Beside them an RN-F 1
    ReadShared of an uncached SN-F 0 line must finish within twice its
    unloaded latency (section 6.1). At most one of RN-F 5's flows gets data on
    its two credits, and the rest wait for credits before they take line
    buffers, so no buffer is held once that one has finished."""

    tag = "snooped_dirty"
    withholders = (5,)
    reads = 16

    async def setup(self, bench):
        self.probe_lines = port_lines(0, PROBE_LINE + 0x1000)
        source = port_lines(0, DIRTY_LINE)
        count = min(self.reads, low_class_size(bench) - 4)
        self.dirty = [next(source) for _ in range(count)]
        for number, line in enumerate(self.dirty):
            await bench.make_state(DIRTY_OWNERS[number % len(DIRTY_OWNERS)], line, CState.UD)

    def probes(self):
        return [("RN-F 1 ReadShared of SN-F 0", PROBE_PORT,
                 lambda: Txn(Req.READ_SHARED, next(self.probe_lines) << 6, qos=0))]

    def queue(self, bench):
        mine = []
        for number, line in enumerate(self.dirty):
            owner = DIRTY_OWNERS[number % len(DIRTY_OWNERS)]
            bench.rnf[owner].snoop_plan[line] = {"forward": False}
            op = Req.READ_SHARED if number % 2 == 0 else Req.READ_UNIQUE
            mine.append(Txn(op, line << 6, qos=0))
        return {5: submit_all(bench, 5, mine)}

    def check_withheld(self, bench, flows, served, buffers):
        assert served[5] <= 1, f"RN-F 5 finished {served[5]} snooped reads on its two DAT credits"
        assert buffers == 0, f"OCC_STATUS shows {buffers} line buffers in use while only RN-F 5's flows wait"

    def check_after(self, bench, flows):
        for txn in flows[5]:
            want = CState.SC if txn.op == Req.READ_SHARED else CState.UD
            assert txn.resp_state == want, \
                f"RN-F 5 {txn} of a line held UD elsewhere got CompData {txn.resp_state}, expected {want.name}"


# -----------------------------------------------------------------------------
# (c) Two far AtomicLoad streams of withholding requesters
# -----------------------------------------------------------------------------

@pyuvm.test()
class WithheldFarAtomicStreams(WithheldProbe):
    """RN-I 8 and RN-F 5 each spend their two DAT credits on one ReadNoSnp and
    then queue far AtomicLoads of SN-F 0 lines, eight each on the full build.
    Far atomics send no line-buffer data, so they take their three buffers
    without credits (section 6.1), and together they ask for more than the 28
    buffers outside the CopyBack reserve. Beside them an RN-F 1 ReadShared
    and an RN-F 2 far AtomicSwap, both of SN-F 0 lines, must each finish
    within twice its unloaded latency. The AtomicSwap's InitialData is memory
    data returned through the home node (section 6.10), which no withholding
    requester may delay. At most two far atomics of each withholder reach the
    SN-F while it withholds, because one is sent only while no other of its
    requester holds a slot."""

    tag = "far_streams"
    withholders = (8, 5)

    async def setup(self, bench):
        far_region(bench)
        self.probe_lines = port_lines(0, PROBE_LINE + 0x2000)
        self.far_lines = port_lines(0, FAR_LINE)

    def probes(self):
        return [("RN-F 1 ReadShared of SN-F 0", PROBE_PORT,
                 lambda: Txn(Req.READ_SHARED, next(self.probe_lines) << 6, qos=0)),
                ("RN-F 2 far AtomicSwap of SN-F 0", SWAP_PORT, lambda: atomic(Req.ATOMIC_SWAP, next(self.far_lines)))]

    async def before_queue(self, bench):
        await self.withholding.spend_granted(port_lines(0, SPEND_LINE))

    def queue(self, bench):
        count = min(8, (low_class_size(bench) - 2) // len(self.withholders))
        return {port: submit_all(bench, port,
                                 [atomic(Req.ATOMIC_LOAD, next(self.far_lines)) for _ in range(count)])
                for port in self.withholders}

    def withheld_at_memory(self, flows, since):
        self.at_memory = {port: self.memory_requests.count(ATOMICS, {txn.line for txn in mine}, since=since)
                          for port, mine in flows.items()}
        return {f"far_at_memory_port{port}": count for port, count in self.at_memory.items()}

    def check_after(self, bench, flows):
        for port, count in self.at_memory.items():
            assert count <= WITHHELD_FAR_LIMIT, \
                f"{count} far AtomicLoads of port {port} reached the SN-F while it withheld its credits, " \
                f"bound {WITHHELD_FAR_LIMIT}"
        for port, mine in flows.items():
            counts = [self.memory_requests.count(ATOMICS, {txn.line}) for txn in mine]
            assert all(count == 1 for count in counts), \
                f"far AtomicLoads of port {port} reached the SN-F {counts} times, each once expected"


# -----------------------------------------------------------------------------
# (d) A waiting atomic beside CopyBacks of both SN-F ports
# -----------------------------------------------------------------------------

STREAM_BASE     = 0x6_0000
STREAM_LINES    = 80
STREAM_DEPTH    = 6
WAITER_PORT     = 9
WAITER_LINE     = 0x9_0000
# The CopyBacks fill the low class, so the waiter is in the high class
WAITER_QOS      = 15
WAITER_AT       = 400
UNLOADED_SAMPLES = 4
SN_WRITE_JITTER = 200
FILL_SAMPLES    = 20
FILL_STEP       = 50


class BufferEvents:
    """CompDBIDResp and DBIDResp at the RN ports, and the last write beat of each SN-F write."""

    def __init__(self, bench):
        self.copyback_grant = {}
        self.dbid = {}
        self.data = {}
        self.write_beats = {}
        self.frees = []
        self.watched = {}
        bench.watchers.append(self.seen)

    def watch(self, port, txn):
        self.watched[(port, txn.uid)] = txn

    def seen(self, cycle, where, flit):
        if where.startswith("HN>SN"):
            if isinstance(flit, DatFlit) and flit.opcode == Dat.NCB_WR_DATA:
                key = (where, flit.txn_id)
                self.write_beats[key] = self.write_beats.get(key, 0) + 1
                if self.write_beats[key] == 2:
                    del self.write_beats[key]
                    self.frees.append(cycle)
            return
        if not where.startswith("HN>RN"):
            return
        port = int(where[5:])
        if isinstance(flit, RspFlit) and flit.opcode == Rsp.COMP_DBID_RESP and port < NUM_RNF:
            self.copyback_grant.setdefault((port, flit.txn_id), []).append(cycle)
        for (watched_port, uid), txn in self.watched.items():
            if watched_port != port or txn.txn_id != flit.txn_id or txn.done:
                continue
            if isinstance(flit, RspFlit) and flit.opcode in (Rsp.DBID_RESP, Rsp.COMP_DBID_RESP):
                self.dbid.setdefault(uid, cycle)
            elif isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA:
                self.data[uid] = cycle


@pyuvm.test()
class WaiterBesideCopyBacks(KhTest):
    """Every RN-F writes back 80 UD lines of both SN-F ports, six at a time,
    while both SN-F ports answer each write with CompDBIDResp up to 200 cycles
    late, so the CopyBacks hold nearly every line buffer while their data
    waits. Once OCC_STATUS shows fewer than three buffers free, RN-I 9 sends a
    high-class near AtomicLoad of an uncached line, which then waits.

    From then on every freed buffer goes to the flows that waited before it
    and then to it, and no later CopyBack takes one while CopyBacks hold four
    or more (interface specification section 6.1). A CopyBack holds its
    buffer from its CompDBIDResp (section 6.6), so the flows waiting ahead are
    at most the CopyBacks sent by then, not retried, without a CompDBIDResp
    (W). A buffer is
    free at the latest once the second data beat of its write has left for
    the SN-F, its CompDBIDResp having come first. The AtomicLoad's DBIDResp
    must come within twice its unloaded DBIDResp latency of the (W + 3)-th
    such beat after it reached its port, counted from that latency on."""

    async def body(self, bench):
        attach_registers(bench)
        watchdog = CycleWatchdog(bench)
        events = BufferEvents(bench)
        lines = {port: [STREAM_BASE + port * STREAM_LINES + index for index in range(STREAM_LINES)]
                 for port in range(NUM_RNF)}
        ports = {sn_port(line) for mine in lines.values() for line in mine}
        assert ports == {0, 1}, f"the CopyBack lines cover SN-F ports {sorted(ports)} only"
        await make_dirty(bench, lines)

        # Unloaded AtomicLoad, before the SN-F writes are slowed
        unloaded_dbid = unloaded_data = 0
        for index in range(UNLOADED_SAMPLES):
            await bench.settle(quiet=64)
            txn = atomic(Req.ATOMIC_LOAD, WAITER_LINE + index, WAITER_QOS)
            events.watch(WAITER_PORT, txn)
            await bench.run_txn(bench.rn[WAITER_PORT], txn, 2000)
            assert txn.uid in events.dbid and txn.uid in events.data, \
                f"unloaded AtomicLoad of line {txn.line:#x} finished without DBIDResp and CompData"
            unloaded_dbid = max(unloaded_dbid, events.dbid[txn.uid] - txn.port_cycle)
            unloaded_data = max(unloaded_data, events.data[txn.uid] - txn.port_cycle)

        # Stream with slow write responses
        for sn in bench.sn:
            sn.write_resp = "combined"
            sn.write_jitter = SN_WRITE_JITTER
        await bench.settle(quiet=64)
        streams = start_streams(bench, lines, STREAM_DEPTH)
        await bench.cycles(WAITER_AT)
        samples = []
        while True:
            entries, buffers = await occupancy(bench)
            samples.append((bench.cycle, entries, buffers))
            if buffers > NUM_DBUF - ATOMIC_BUFFERS or len(samples) >= FILL_SAMPLES:
                break
            await bench.cycles(FILL_STEP)
        assert buffers > NUM_DBUF - ATOMIC_BUFFERS, \
            f"OCC_STATUS shows {buffers} line buffers in use before the AtomicLoad, so it would not wait"

        # The waiter
        txn = atomic(Req.ATOMIC_LOAD, WAITER_LINE + 0x100, WAITER_QOS)
        events.watch(WAITER_PORT, txn)
        bench.rn[WAITER_PORT].submit(txn)
        await bench.wait_for(lambda: txn.port_cycle is not None, 200, "the REQ flit of the AtomicLoad")
        arrived = txn.port_cycle
        counted_from = arrived + unloaded_dbid
        await bench.wait_for(lambda: bench.cycle >= counted_from, unloaded_dbid + 10, "the count start")
        # A send retried later never held an entry, so it waits for no buffer
        snapshot = [(cb, cb.retries) for stream in streams for cb in stream.sent
                    if cb.port_cycle is not None and not cb.waiting_credit and
                    not self.granted_by(events, cb, arrived)]
        await bench.wait_for(lambda: txn.uid in events.dbid, 20000, "the DBIDResp of the waiting AtomicLoad")
        await bench.wait_for(lambda: txn.done and all(cb.done for stream in streams for cb in stream.sent)
                             and not any(stream.remaining for stream in streams), 40000,
                             "the AtomicLoad and the end of the CopyBack stream")
        await bench.drain()

        ahead = sum(1 for cb, retries in snapshot if cb.retries == retries)
        assert txn.retries == 0, f"the high-class AtomicLoad of RN-I {WAITER_PORT} was retried {txn.retries} times"
        dbid = events.dbid[txn.uid]
        frees = [cycle for cycle in events.frees if cycle >= counted_from]
        needed = ahead + ATOMIC_BUFFERS
        slack = ISOLATION_FACTOR * unloaded_dbid
        frees_before = sum(1 for cycle in events.frees if arrived <= cycle < dbid)
        sent = [cb for stream in streams for cb in stream.sent]
        report(bench, "waiter_copybacks", {
            "copybacks": len(sent), "buffers_before": buffers, "fill_samples": len(samples),
            "waiting_ahead": ahead,
            "frees_until_dbid": frees_before, "frees_allowed": needed,
            "unloaded_dbid": unloaded_dbid, "unloaded_data": unloaded_data,
            "dbid": dbid - arrived, "data": events.data[txn.uid] - arrived, "retries": txn.retries})
        if len(frees) >= needed:
            bound = frees[needed - 1] + slack
            assert dbid <= bound, \
                f"AtomicLoad of RN-I {WAITER_PORT} got DBIDResp {dbid - arrived} cycles after its REQ flit, " \
                f"after {frees_before} SN-F writes sent, bound {bound - arrived} cycles (the {needed}th write " \
                f"sent from cycle {counted_from - arrived}, {ahead} CopyBacks waiting ahead, plus {slack})"
        for stream in streams:
            for cb in stream.sent:
                assert cb.done and cb.result is None, f"{cb} did not complete ({cb.result})"
                assert cb.cb_state == CState.UD, f"{cb} wrote back in {cb.cb_state}, expected UD"
        watchdog.stopped = True

    @staticmethod
    def granted_by(events, cb, cycle):
        grants = events.copyback_grant.get((cb.node_ref.port, cb.txn_id), [])
        return any(cb.port_cycle <= when <= cycle for when in grants)
