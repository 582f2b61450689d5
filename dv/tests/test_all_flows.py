# =============================================================================
# test_all_flows.py  Every built flow and feature at once
# =============================================================================

import random
from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from khtb.directed import FAR_BASE, FAR_LINE, FAR_MASK, MemoryWrites, same_set
from khtb.errlog import sn_node
from khtb.flits import ATOMICS, NUM_RN, NUM_RNF, Err, ErrKind, Req, Rsp, Snp
from khtb.nodes import Txn
from khtb.regtest import RegisterTest
from khtb.workload import NON_SNOOPABLE_BASE_LINE, CpuWorkload, IoWorkload, random_atomic

NEAR_BASE_LINE = 0xD000
EXCL_LINE = 0x40_0000 + 0x9000
ORDERED_LINE = 0x40_0000 + 0x12000
ERROR_LINE = NON_SNOOPABLE_BASE_LINE + 0x900
COPYBACK_ERROR_LINE = 0xE800
FIRST_CYCLE_LINE = 0x100_0500

LEAVING = 6
EXCL_PORTS = (0, 1, 2, 3)
RNI = NUM_RNF
HIGH_QOS = 15
TXN_LIMIT = 6000

CPU_WEIGHTS = {"load": 24, "store": 24, "evict": 14, "clean": 5, "readonce": 5, "cmo": 5,
               "wu": 4, "nosnp": 4, "silent": 3, "atomic": 8}
IO_WEIGHTS = {"readonce": 25, "wu": 20, "cmo": 6, "nosnp_read": 15, "nosnp_write": 15, "atomic": 12}

# Snoops a flow may send in place of another when forwarding is built
FORWARDED = {Snp.ONCE_FWD: Snp.ONCE, Snp.NOT_SHARED_DIRTY_FWD: Snp.NOT_SHARED_DIRTY,
             Snp.UNIQUE_FWD: Snp.UNIQUE}
EXPECTED_SNOOPS = {Snp.ONCE, Snp.NOT_SHARED_DIRTY, Snp.UNIQUE, Snp.CLEAN_SHARED, Snp.CLEAN_INVALID,
                   Snp.MAKE_INVALID}


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

def footprint(bench):
    near = [NEAR_BASE_LINE + n for n in range(16)]
    far = [FAR_LINE + 0x40 + n for n in range(10)]
    crowded = same_set(bench, NEAR_BASE_LINE + 0x80, 18)
    return near + far + crowded


def excl(op, line, lp, **options):
    return Txn(op, line << 6, fields={"excl": 1, "lp_id": lp}, **options)


def ordered(op, line, stream, **options):
    return Txn(op, line << 6, fields={"order": 1, "stream_id": stream}, **options)


async def write_region(bench, index, base, mask, far, enable=True):
    regs = bench.regs
    h = regs.h
    high = (base >> 32) & h["KH_AMO_HI_ADDR_MASK"]
    if far:
        high |= h["KH_AMO_FAR"]
    if enable:
        high |= h["KH_AMO_ENABLE"]
    await bench.apb.write_ok(regs.offset(f"AMO_BASE_LO[{index}]"), base & h["KH_AMO_LO_MASK"])
    await bench.apb.write_ok(regs.offset(f"AMO_MASK_LO[{index}]"), mask & h["KH_AMO_LO_MASK"])
    await bench.apb.write_ok(regs.offset(f"AMO_MASK_HI[{index}]"), (mask >> 32) & h["KH_AMO_HI_ADDR_MASK"])
    await bench.apb.write_ok(regs.offset(f"AMO_BASE_HI[{index}]"), high)


def qos_value(h, high_min, reserve, period):
    return (high_min << h["KH_QOS_HIGH_MIN_SHIFT"]) | (reserve << h["KH_QOS_HIGH_RESERVE_SHIFT"]) \
        | (period << h["KH_QOS_LOW_PERIOD_SHIFT"])


async def write_ways(bench, ways):
    h = bench.regs.h
    code = {16: h["KH_SF_WAYS_16"], 8: h["KH_SF_WAYS_8"], 4: h["KH_SF_WAYS_4"]}[ways]
    await bench.apb.write_ok(bench.regs.offset("SF_WAY_CTRL"), code << h["KH_SF_WAYS_SHIFT"])
    return code


async def way_status(bench):
    h = bench.regs.h
    value = await bench.apb.read_ok(bench.regs.offset("SF_STATUS"))
    return bench.regs.field(value, "KH_SF_STATUS_WAYS"), bool(value & h["KH_SF_WAY_BUSY"])


class FlowCoverage:
    """Flits of every kind seen at the ports, for the coverage checks."""

    def __init__(self, bench):
        self.num_trk = bench.num_trk
        self.requests = Counter()
        self.snoops = Counter()
        self.back_invalidations = 0
        self.retries = 0
        self.far_atomics = 0
        self.sn_errors = 0
        self.exclusive = 0
        self.ordered = 0

    def __call__(self, cycle, where, flit):
        kind = type(flit).__name__
        if where.endswith(">HN") and where.startswith("RN") and kind == "ReqFlit" and flit.opcode:
            self.requests[Req(flit.opcode)] += 1
            self.exclusive += flit.excl
            self.ordered += bool(flit.order)
        elif where.startswith("HN>RN") and kind == "SnpFlit" and flit.opcode:
            snoop = Snp(flit.opcode)
            self.snoops[FORWARDED.get(snoop, snoop)] += 1
            self.back_invalidations += flit.txn_id >= self.num_trk
        elif where.startswith("HN>RN") and kind == "RspFlit" and flit.opcode == Rsp.RETRY_ACK:
            self.retries += 1
        elif where.startswith("HN>SN") and kind == "ReqFlit" and flit.opcode in ATOMICS:
            self.far_atomics += 1
        elif where.startswith("SN") and flit.opcode and flit.resp_err not in (Err.OK, Err.EXOK):
            self.sn_errors += 1

    def summary(self):
        return (f"requests={sum(self.requests.values())} snoops={sum(self.snoops.values())} "
                f"back_invalidations={self.back_invalidations} retries={self.retries} "
                f"far_atomics={self.far_atomics} exclusive={self.exclusive} ordered={self.ordered} "
                f"sn_errors={self.sn_errors}")


# -----------------------------------------------------------------------------
# Common base: traffic, side activities and the checks of each
# -----------------------------------------------------------------------------

class AllFlowsBase(RegisterTest):
    seed = 31

    def start_traffic(self, bench, lines, per_rnf, per_rni):
        bench.set_backpressure(0.15, 0.25, 4)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
            sn.latency_jitter = 8
            sn.swap_beats = 0.3
            sn.write_jitter = 12
        for rnf in bench.rnf:
            rnf.max_outstanding = 8
            rnf.qos = HIGH_QOS if rnf.port % 2 else 0
            rnf.workload = CpuWorkload(lines, 0.35, per_rnf, weights=dict(CPU_WEIGHTS))
        for rni in bench.rni:
            rni.qos = HIGH_QOS if rni.port % 2 else 0
            rni.workload = IoWorkload(lines, 0.25, per_rni, weights=dict(IO_WEIGHTS))

    def stop_traffic(self, bench):
        for node in bench.rn:
            node.workload = None
        for rnf in bench.rnf:
            rnf.saved_workload = None

    async def exclusive_loops(self, bench, count, stop):
        """Load and store exclusive pairs on two monitors per port, with RN-I writes and atomics between."""
        lines = [EXCL_LINE + n for n in range(3)]
        finished = []

        async def loop(port, lp):
            local = random.Random(port * 8 + lp)
            for _ in range(count):
                if stop:
                    break
                line = local.choice(lines)
                await bench.run_txn(bench.rn[port], excl(Req.READ_NO_SNP, line, lp), TXN_LIMIT)
                await bench.cycles(local.randrange(6))
                store = excl(Req.WRITE_NO_SNP_PTL, line, lp, size=3) if local.random() < 0.5 \
                    else excl(Req.WRITE_NO_SNP_FULL, line, lp)
                await bench.run_txn(bench.rn[port], store, TXN_LIMIT)
            finished.append((port, lp))

        async def disturb():
            local = random.Random(77)
            for _ in range(count):
                if stop:
                    break
                line = local.choice(lines)
                port = RNI + local.randrange(4)
                txn = random_atomic(local, line) if local.random() < 0.5 else Txn(Req.WRITE_NO_SNP_FULL, line << 6)
                await bench.run_txn(bench.rn[port], txn, TXN_LIMIT)
                await bench.cycles(local.randrange(20, 60))
            finished.append("io")

        workers = [(port, lp) for port in EXCL_PORTS for lp in (0, 5)]
        for port, lp in workers:
            cocotb.start_soon(loop(port, lp))
        cocotb.start_soon(disturb())
        return lambda: len(finished) == len(workers) + 1

    def ordered_streams(self, bench, per_stream):
        """Two ordered write streams and one ordered read stream on each RN-I."""
        rng = random.Random(self.seed * 5)
        streams = {}
        line = ORDERED_LINE
        for port in range(RNI, NUM_RN):
            for stream in (2, 9):
                txns = []
                for _ in range(per_stream):
                    op = rng.choice((Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL, Req.WRITE_UNIQUE_FULL,
                                     Req.WRITE_UNIQUE_PTL))
                    size = 6 if op in (Req.WRITE_NO_SNP_FULL, Req.WRITE_UNIQUE_FULL) else 4
                    txns.append(ordered(op, line, stream, size=size))
                    line += 1
                streams[(port, stream)] = txns
            reads = [ordered(Req.READ_ONCE if n % 2 else Req.READ_NO_SNP, line + n, 5) for n in range(per_stream)]
            line += per_stream
            for txn in reads:
                bench.rn[port].submit(txn)
            for pair in zip(streams[(port, 2)], streams[(port, 9)]):
                for txn in pair:
                    bench.rn[port].submit(txn)
            streams[(port, 5)] = reads
        return streams

    def sn_error_requests(self, bench):
        """A ReadNoSnp given DERR and a WriteNoSnpFull given NDERR by the SN-F."""
        read_line, write_line = ERROR_LINE, ERROR_LINE + 1
        bench.sn[bench.sn_of(read_line)].read_err[read_line] = Err.DERR
        bench.sn[bench.sn_of(write_line)].write_err[write_line] = Err.NDERR
        read = bench.rn[RNI + 1].submit(Txn(Req.READ_NO_SNP, read_line << 6))
        write = bench.rn[RNI + 2].submit(Txn(Req.WRITE_NO_SNP_FULL, write_line << 6))
        return read, write

    async def copyback_error(self, bench, port, line):
        """WriteBackFull whose memory write gets NDERR: completed OK, then logged."""
        bench.sn[bench.sn_of(line)].write_err[line] = Err.NDERR
        await bench.op(port, Req.READ_UNIQUE, line, limit=TXN_LIMIT)
        assert bench.rnf[port].store(line, bench.cycle), f"RN-F {port} could not store to line {line:#x}"
        event = bench.errlog.expect(ErrKind.SN_RESP, sn_node(bench.sn_of(line)), line << 6,
                                    what="WriteBackFull memory write under traffic")
        txn = await bench.op(port, Req.WRITE_BACK_FULL, line, limit=TXN_LIMIT)
        if txn.resp_err != Err.OK:
            bench.errors.error(f"{txn} completed with {txn.resp_err.name}, its memory write error must be logged")
        return event

    async def wait_ways(self, bench, ways, limit=20000):
        code = {16: 0, 8: 1, 4: 2}[ways]
        start = bench.cycle
        while True:
            now, busy = await way_status(bench)
            if now == code and not busy:
                bench.errlog.way_change_done(bench.cycle)
                return
            if bench.cycle - start > limit:
                bench.errors.error(f"SF_STATUS did not reach {ways} ways in {limit} cycles")
                bench.errors.check()
            await bench.cycles(16)

    async def wait_left(self, bench, port, limit=4000):
        rnf = bench.rnf[port]
        await bench.wait_for(lambda: not rnf.syscoack and not rnf.syscoreq, limit,
                             f"SYSCOACK of RN-F {port} to fall")

    def check_ordered(self, bench, streams, writes):
        for key, txns in streams.items():
            for txn in txns:
                if txn.result is not None or txn.resp_err != Err.OK:
                    bench.errors.error(f"ordered {txn} of stream {key} ended {txn.result} {txn.resp_err.name}")
            if txns[0].op in (Req.READ_NO_SNP, Req.READ_ONCE):
                late = [txn for txn in txns if txn.receipt is None or txn.receipt > txn.done_cycle]
                if late:
                    bench.errors.error(f"stream {key}: {late[0]} completed without a ReadReceipt before it")
                continue
            done = [txn.done_cycle for txn in txns]
            if done != sorted(done):
                bench.errors.error(f"stream {key}: completions at cycles {done}, not in issue order")
            cycles = [writes.first.get(txn.line) for txn in txns]
            if None in cycles or cycles != sorted(cycles) or len(set(cycles)) != len(cycles):
                bench.errors.error(f"stream {key}: memory writes at cycles {cycles}, not in issue order")


# -----------------------------------------------------------------------------
# Everything at once
# -----------------------------------------------------------------------------

@pyuvm.test()
class EveryFlowAtOnce(AllFlowsBase):
    """Random traffic with every side activity of the design running through it."""

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        apb = bench.apb
        coverage = FlowCoverage(bench)
        bench.watchers.append(coverage)
        writes = MemoryWrites(bench)

        await write_region(bench, 0, FAR_BASE, FAR_MASK, far=True)
        self.start_traffic(bench, footprint(bench), 100000, 100000)
        stop = []
        loops_done = await self.exclusive_loops(bench, 10, stop)
        streams = self.ordered_streams(bench, 6)
        read, write = self.sn_error_requests(bench)
        copyback = {}

        async def copyback_side():
            copyback["event"] = await self.copyback_error(bench, 7, COPYBACK_ERROR_LINE)

        cocotb.start_soon(copyback_side())

        # Register writes, a disconnect and a way change, all under the traffic
        await bench.cycles(200)
        await apb.write_ok(regs.offset("QOS_CTRL"), qos_value(h, 12, 16, 2))
        await write_ways(bench, 4)
        bench.disconnect_node(LEAVING)
        await bench.cycles(150)
        await write_region(bench, 0, FAR_BASE, FAR_MASK, far=False)
        await self.wait_ways(bench, 4)
        await self.wait_left(bench, LEAVING)
        await write_region(bench, 0, FAR_BASE, FAR_MASK, far=True)
        await apb.write_ok(regs.offset("QOS_CTRL"), qos_value(h, 8, 2, 6))
        bench.reconnect_node(LEAVING)
        await write_ways(bench, 16)
        await self.wait_ways(bench, 16)
        await bench.wait_for(lambda: bench.rnf[LEAVING].connected, 4000, f"RN-F {LEAVING} to reconnect")
        await apb.write_ok(regs.offset("QOS_CTRL"), regs["QOS_CTRL"].reset)
        await bench.cycles(300)

        everything = [txn for txns in streams.values() for txn in txns] + [read, write]
        await bench.wait_for(lambda: loops_done() and all(txn.done for txn in everything) and "event" in copyback,
                             40000, "the exclusive loops, ordered streams and SN-F error requests")
        self.stop_traffic(bench)
        await bench.drain(30000)
        await bench.wait_events(copyback["event"], 2000)
        await bench.settle()
        bench.watchers.remove(coverage)

        # Outcomes of the directed parts
        assert read.resp_err == Err.DERR, f"ReadNoSnp given DERR by the SN-F completed {read.resp_err.name}"
        assert write.resp_err == Err.NDERR, f"WriteNoSnpFull given NDERR by the SN-F completed {write.resp_err.name}"
        self.check_ordered(bench, streams, writes)
        await bench.errlog.compare_registers(apb, regs, "after every flow at once")

        # Coverage: every request opcode, every snoop the flows use, and each side activity
        print(f"all_flows {coverage.summary()} excl_passed={bench.model.excl_passed} "
              f"excl_failed={bench.model.excl_failed} cycles={bench.cycle}")
        missing = [op.name for op in Req if op != Req.LCRD_RETURN and not coverage.requests[op]]
        assert not missing, f"requests never sent: {missing}"
        unsent = [snoop.name for snoop in EXPECTED_SNOOPS if not coverage.snoops[snoop]]
        assert not unsent, f"snoops never sent: {unsent}"
        near = sum(coverage.requests[op] for op in ATOMICS) - coverage.far_atomics
        assert coverage.far_atomics > 0 and near > 0, \
            f"{coverage.far_atomics} far and {near} near atomics, expected some of both"
        assert coverage.back_invalidations > 0, "no back-invalidation during the way change"
        assert bench.model.excl_passed > 0 and bench.model.excl_failed > 0, \
            f"exclusive stores: {bench.model.excl_passed} passed, {bench.model.excl_failed} failed"
        assert coverage.sn_errors >= 3, f"{coverage.sn_errors} SN-F error responses, expected at least 3"
        left = [entry for entry in bench.sysco_log if entry[1] == LEAVING and entry[2] == "ack_low"]
        assert left, f"RN-F {LEAVING} never completed its disconnect"


# -----------------------------------------------------------------------------
# Reset with everything busy, then every port in the first cycle after it
# -----------------------------------------------------------------------------

@pyuvm.test()
class ResetEverythingBusy(AllFlowsBase):
    """Reset asserted during an APB write, a way change, a disconnect and full traffic."""

    seed = 32

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        apb = bench.apb
        dut = bench.dut
        lines = footprint(bench)

        await write_region(bench, 0, FAR_BASE, FAR_MASK, far=True)
        self.start_traffic(bench, lines, 100000, 100000)
        event = await self.copyback_error(bench, 7, COPYBACK_ERROR_LINE)
        await bench.wait_events(event, 2000)
        stop = []
        await self.exclusive_loops(bench, 1000, stop)
        self.ordered_streams(bench, 12)
        self.sn_error_requests(bench)

        # Bring every activity into flight
        await bench.cycles(150)
        await apb.write_ok(regs.offset("QOS_CTRL"), qos_value(h, 12, 16, 2))
        bench.disconnect_node(LEAVING)
        await write_ways(bench, 4)
        start = bench.cycle
        while not (await way_status(bench))[1]:
            assert bench.cycle - start < 200, "SF_STATUS never showed the way change running"
        await bench.wait_for(lambda: not bench.rnf[LEAVING].syscoreq, 3000, f"RN-F {LEAVING} to lower SYSCOREQ")
        ports = [node.port for node in bench.rn if node.outstanding]
        pending = [txn for node in bench.rn for txn in list(node.outstanding.values()) + list(node.queue)]
        exclusive = sum(1 for txn in pending if txn.fields.get("excl"))
        ordered_left = sum(1 for txn in pending if txn.fields.get("order"))
        far = sum(1 for sn in bench.sn for slot in sn.slots.values() if slot[0] == "atomic")
        way_busy = (await way_status(bench))[1]
        print(f"reset_busy ports={ports} exclusive={exclusive} ordered={ordered_left} far_atomics_at_sn={far} "
              f"way_busy={way_busy} leaving_ack={bench.rnf[LEAVING].syscoack} cycle={bench.cycle}")
        assert len(ports) >= 10, f"only ports {ports} had requests outstanding at the reset"
        assert exclusive and ordered_left, \
            f"{exclusive} exclusive and {ordered_left} ordered requests pending at the reset, expected some of both"
        assert way_busy, "the way change had finished before the reset"

        # An APB write in its access phase when reset is asserted
        stop.append(True)
        self.stop_traffic(bench)
        apb.setup(regs.offset("QOS_CTRL"), True, qos_value(h, 3, 9, 7))
        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1

        async def release_bus():
            await FallingEdge(dut.i_clk)
            apb._idle()

        cocotb.start_soon(release_bus())
        identity = regs.offset("ID")
        early = [Txn(Req.READ_NO_SNP, (FIRST_CYCLE_LINE + n) << 6) for n in range(NUM_RN)]
        await bench.reset(3, on_release=lambda: apb.setup(identity, False))

        # Every port in the first cycle after reset, the APB port included
        for node, txn in zip(bench.rn, early):
            node.submit(txn)
        result = await apb.transfer(identity, False, setup_done=True, waits_allowed=1)
        assert not result.slverr and result.data == regs["ID"].reset, \
            f"APB read in the first cycle after reset gave {result.data:#010x} slverr {result.slverr}"
        for link in bench.rn_links + bench.sn_links:
            assert link.tx_req, f"{link.name}: link request not raised in the first cycle after reset"
        bench.reconnect_node(LEAVING)
        await bench.wait_for(lambda: all(txn.done for txn in early), 3000, "the first requests after reset")
        for txn in early:
            assert txn.result is None and txn.resp_err == Err.OK, f"{txn} after reset ended {txn.result}"
        await bench.wait_connected(4000)
        for rnf in bench.rnf:
            assert not rnf.cache, f"RN-F {rnf.port} kept lines across the reset"

        # The registers are back at reset, the abandoned write included
        for name in ("QOS_CTRL", "SF_WAY_CTRL", "AMO_BASE_HI[0]", "AMO_BASE_LO[0]"):
            value = await apb.read_ok(regs.offset(name))
            assert value == regs[name].reset, f"{name} reads {value:#010x} after the reset"
        ways, busy = await way_status(bench)
        assert ways == 0 and not busy, f"SF_STATUS shows way code {ways}, busy {busy} after the reset"

        # With the regions reset, atomics to the old far window run near
        sent = sum(sn.atomics_total for sn in bench.sn)
        rng = random.Random(91)
        atomics = [random_atomic(rng, FAR_LINE + 0x60 + n) for n in range(4)]
        for number, txn in enumerate(atomics):
            bench.rni[number].submit(txn)
        await bench.wait_for(lambda: all(txn.done for txn in atomics), TXN_LIMIT, "atomics after the reset")
        assert sum(sn.atomics_total for sn in bench.sn) == sent, "an atomic went far with every region reset"

        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(lines, 0.35, 40, weights=dict(CPU_WEIGHTS))
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.25, 20, weights=dict(IO_WEIGHTS))
        await bench.wait_for(lambda: all(node.workload.remaining <= 0 for node in bench.rn), 20000,
                             "traffic after the reset")
