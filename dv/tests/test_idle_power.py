# =============================================================================
# test_idle_power.py  Idle-power review cases at the top level
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from khtb.counting import OWN_COUNTS, READ_LAG, CounterWindow, wait_idle_enables
from khtb.env import CTRL_LAYOUT, read_int
from khtb.errlog import IRQ_PROTOCOL, IRQ_SF_CORR, IRQ_SN_RESP_ERR
from khtb.flits import (NODE_HN, NUM_RN, NUM_RNF, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit,
                        SnpFlit)
from khtb.regtest import RegisterTest, irq_level
from khtb.ways import (bi_snoops, check_back_invalidated, check_macro_power, check_way_done, fill_set,
                       wait_ways, way_changes, write_ways)
from khtb.workload import CpuWorkload, IoWorkload

NS_LINE = 0x100_0900
LINE = 0xB000
TAG_0 = 9
IDLE_CYCLES = 400
LONG_IDLE = 1500

# An event sets its IRQ_STATUS bit by the third cycle after the cycle it is
# valid in, and o_irq follows one cycle after the bit
IRQ_EVENT_LIMIT = 4
# A write takes effect in the cycle after its access phase, and o_irq follows one cycle later
IRQ_WRITE_LIMIT = 2
# No delay is specified for an SN-F error response that is not logged, so the idle window is allowed
IRQ_SN_LIMIT = 32


# -----------------------------------------------------------------------------
# Observers
# -----------------------------------------------------------------------------

class IrqWatch:
    """Level of o_irq in every cycle while attached."""

    def __init__(self, bench):
        self.bench = bench
        self.levels = {}
        bench.hooks.append(self)

    def __call__(self, cycle):
        level = irq_level(self.bench)
        if level is None:
            self.bench.errors.error("o_irq is unknown")
        self.levels[cycle] = level

    def detach(self):
        self.bench.hooks.remove(self)

    def first(self, level, since):
        for cycle in sorted(self.levels):
            if cycle >= since and self.levels[cycle] == level:
                return cycle
        return None

    def check_from(self, level, since, limit, what):
        """o_irq at level from since + limit to now, and its first such cycle."""
        bench = self.bench
        reached = self.first(level, since)
        if reached is None or reached > since + limit:
            bench.errors.error(f"o_irq not {level} within {limit} cycle(s) of cycle {since}, "
                               f"first seen at {reached} ({what})")
            return reached
        changed = [cycle for cycle in range(reached, bench.cycle + 1) if self.levels.get(cycle) != level]
        if changed:
            bench.errors.error(f"o_irq left {level} in cycle {changed[0]}, {changed[0] - reached} cycles "
                               f"after reaching it, with the APB idle ({what})")
        return reached


class EdgeCounts:
    """Running sums of every counted event, taken at each rising edge out of reset.

    Each sum is kept by the cycle the edge ends, so a counter window opened
    by the write sampled in cycle a and closed by the one sampled in cycle b
    must read the sum at b less the sum at a."""

    NAMES = ("CNT_CYCLES", "CNT_SF_CE", "CNT_SNP", "CNT_RETRY", "CNT_CG_TRK", "CNT_CG_BUF", "CNT_CG_PIPE")

    def __init__(self, bench):
        self.bench = bench
        self.sums = {}
        self.total = dict.fromkeys(self.NAMES, 0)
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        dut = bench.dut
        snp_lsb = CTRL_LAYOUT["o_rnf_txsnp_flitv"][0]
        rsp_lsb = CTRL_LAYOUT["o_rn_txrsp_flitv"][0]
        while self.running:
            await RisingEdge(dut.i_clk)
            if not read_int(dut.i_rst_n)[0]:
                continue
            total = self.total
            total["CNT_CYCLES"] += 1
            total["CNT_SF_CE"] += bin(read_int(dut.tb_sf_macro_en)[0]).count("1")
            for name, handle in zip(("CNT_CG_TRK", "CNT_CG_BUF", "CNT_CG_PIPE"), bench.cg_count_nets):
                total[name] += read_int(handle)[0]
            ctrl = read_int(dut.tb_ctrl)[0]
            snoops = (ctrl >> snp_lsb) & ((1 << NUM_RNF) - 1)
            for n in range(NUM_RNF):
                if (snoops >> n) & 1 and _opcode(dut.tb_rnf_txsnp_flit[n], SnpFlit):
                    total["CNT_SNP"] += 1
            responses = (ctrl >> rsp_lsb) & ((1 << NUM_RN) - 1)
            for n in range(NUM_RN):
                if (responses >> n) & 1 and _opcode(dut.tb_rn_txrsp_flit[n], RspFlit) == Rsp.RETRY_ACK:
                    total["CNT_RETRY"] += 1
            self.sums[bench.cycle] = dict(total)

    def between(self, start, stop):
        return {name: self.sums[stop][name] - self.sums[start][name] for name in self.NAMES}

    def stop(self):
        self.running = False


def _opcode(handle, flit_type):
    return flit_type.unpack(read_int(handle)[0]).opcode


async def write_sampled(bench, name, value, strb=0xF):
    """Write a register and return the cycle of its access phase."""
    await bench.apb.write_ok(bench.regs.offset(name), value, strb)
    return bench.sampled_cycle


async def read_counters(bench, names=OWN_COUNTS):
    return {name: await bench.apb.read_ok(bench.regs.offset(name)) for name in names}


def compare_counts(bench, values, expected, what):
    for name, want in expected.items():
        if values[name] != want:
            bench.errors.error(f"{name} reads {values[name]}, expected {want} ({what})")


# -----------------------------------------------------------------------------
# I1: a single read and a long idle
# -----------------------------------------------------------------------------

class ReadLog:
    """ReadNoSnp flits at the SN-F ports and CompData beats at the RN ports, per line."""

    def __init__(self, bench):
        self.reads = {}
        self.beats = {}
        bench.watchers.append(self)

    def __call__(self, cycle, where, flit):
        if where.startswith("HN>SN") and flit.opcode == Req.READ_NO_SNP and where[5:].isdigit():
            self.reads.setdefault(flit.addr >> 6, []).append((cycle, int(where[5:]), flit.txn_id))
        elif where.startswith("HN>RN") and isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA:
            self.beats.setdefault(int(where[5:]), []).append((cycle, flit.txn_id))


@pyuvm.test()
class SingleReadThenIdle(RegisterTest):
    """One read on its own, then a long idle: one ReadNoSnp at the SN-F, one completion.

    An RN-I ReadNoSnp and an RN-F ReadShared that misses are each sent with
    nothing else in flight, and every port then stays quiet for 1,500 cycles.
    A ReadShared of a line held UD elsewhere, whose data comes from the
    owner, may send its speculative ReadNoSnp at most once. A memory
    requester input register that held its valid with the gate shut would
    send the same ReadNoSnp again in every cycle."""

    async def body(self, bench):
        log = ReadLog(bench)
        owned = LINE + 0x41
        await bench.make_state(0, owned, CState.UD)
        cases = ((8, Req.READ_NO_SNP, NS_LINE, (1, 1)), (2, Req.READ_SHARED, LINE + 0x40, (1, 1)),
                 (3, Req.READ_SHARED, owned, (0, 1)))
        for port, opcode, line, (fewest, most) in cases:
            await bench.check_idle()
            reads_before = len(log.reads.get(line, []))
            total_before = sum(sn.reads_total for sn in bench.sn)
            beats_before = len(log.beats.get(port, []))
            txn = await bench.op(port, opcode, line)
            await bench.check_idle(quiet=LONG_IDLE)
            reads = log.reads.get(line, [])[reads_before:]
            what = f"{opcode.name} of line {line:#x}"
            if not fewest <= len(reads) <= most:
                bench.errors.error(f"{what} reached SN-F {bench.sn_of(line)} as {len(reads)} ReadNoSnp "
                                   f"flit(s) {reads}, expected {fewest} to {most}")
            if sum(sn.reads_total for sn in bench.sn) - total_before != len(reads):
                bench.errors.error(f"{what}: the SN-F models took ReadNoSnp flits of other lines")
            beats = log.beats.get(port, [])[beats_before:]
            if len(beats) != 2 or any(txn_id != txn.txn_id for _, txn_id in beats):
                bench.errors.error(f"{what} got CompData beats {beats}, expected two for txn_id {txn.txn_id}")
            if not txn.done or txn.retries:
                bench.errors.error(f"{what} done {txn.done} after {txn.retries} retries")
        bench.errors.check()


# -----------------------------------------------------------------------------
# I2: one event, then idle
# -----------------------------------------------------------------------------

@pyuvm.test()
class CounterAfterOneRequest(RegisterTest):
    """CNT_REQ and CNT_SNP hold their exact count through a long idle after one request.

    A sampled event register that kept its 1 behind a shut gate would count
    the request again in every idle cycle and hold the register enable high,
    which the idle check in the middle of the test also catches."""

    async def body(self, bench):
        owner_line = LINE + 0x81
        await bench.make_state(0, owner_line, CState.UC)
        await wait_idle_enables(bench)
        window = CounterWindow(bench)
        await window.start()
        frozen = ("CNT_REQ", "CNT_RETRY", "CNT_SNP", "CNT_SF_CE", "CNT_CG_TRK", "CNT_CG_BUF", "CNT_CG_PIPE")

        # A ReadNoSnp is one allocation and no snoop
        await bench.op(8, Req.READ_NO_SNP, NS_LINE + 1)
        await bench.check_idle(quiet=IDLE_CYCLES)
        first = await window.compare("one ReadNoSnp, then idle", frozen)
        compare_counts(bench, first, {"CNT_REQ": 1, "CNT_SNP": 0, "CNT_RETRY": 0}, "one ReadNoSnp")
        await bench.check_idle(quiet=LONG_IDLE)
        later = await read_counters(bench, frozen)
        compare_counts(bench, later, {name: first[name] for name in frozen},
                       f"{LONG_IDLE} idle cycles after one ReadNoSnp")

        # A ReadShared of a line held UC elsewhere is one allocation and one snoop
        await bench.op(1, Req.READ_SHARED, owner_line)
        await bench.check_idle(quiet=IDLE_CYCLES)
        second = await window.compare("one snooped ReadShared, then idle", frozen)
        compare_counts(bench, second, {"CNT_REQ": 2, "CNT_SNP": 1, "CNT_RETRY": 0}, "one snooped ReadShared")
        await bench.check_idle(quiet=LONG_IDLE)
        later = await read_counters(bench, frozen)
        compare_counts(bench, later, {name: second[name] for name in frozen},
                       f"{LONG_IDLE} idle cycles after one snooped ReadShared")

        await window.stop()
        await bench.apb.write_ok(bench.regs.offset("CNT_CTRL"), bench.regs["CNT_CTRL"].reset)


@pyuvm.test()
class CorrectedErrorThenIdle(RegisterTest):
    """One corrected SF error, then idle: log, count and status hold, and a cleared interrupt stays clear.

    An error input register that kept its 1 behind a shut gate would raise
    the count in every idle cycle and set SF_CORR again after each clear."""

    async def body(self, bench):
        log = bench.errlog
        regs = bench.regs
        reset_enable = regs["IRQ_ENABLE"].reset
        line = LINE + 0x82
        irq = IrqWatch(bench)

        await bench.make_state(0, line, CState.UC)
        await bench.sf_inject_entry_bits(bench.FLIP, line, [TAG_0])
        event = log.expect_lookup(ErrKind.SF_CORRECTED, line, (1, 16), "flipped tag bit")
        await bench.op(1, Req.READ_SHARED, line)
        await bench.wait_events(event)
        await bench.check_idle(quiet=IDLE_CYCLES)
        first, status = await log.compare_registers(bench.apb, regs, "one corrected error, then idle")
        if not status & IRQ_SF_CORR:
            bench.errors.error(f"IRQ_STATUS {status:#x} without SF_CORR after a corrected error")
        since = bench.cycle
        await bench.check_idle(quiet=LONG_IDLE)
        await log.compare_registers(bench.apb, regs, f"{LONG_IDLE} idle cycles after the error")
        if irq.first(1, since) is not None:
            bench.errors.error("o_irq rose with SF_CORR not enabled")

        # Enabled, then cleared: o_irq follows each write and holds
        access = await write_sampled(bench, "IRQ_ENABLE", reset_enable | IRQ_SF_CORR)
        await bench.cycles(IDLE_CYCLES)
        irq.check_from(1, access, IRQ_WRITE_LIMIT, "SF_CORR enabled while set")
        access = await write_sampled(bench, "IRQ_STATUS", IRQ_SF_CORR)
        log.irq_cleared(IRQ_SF_CORR, access)
        await bench.check_idle(quiet=LONG_IDLE)
        irq.check_from(0, access, IRQ_WRITE_LIMIT, "SF_CORR cleared, then idle")
        await log.compare_registers(bench.apb, regs, "SF_CORR cleared, then idle")

        # The log and the count cleared, then idle: nothing comes back
        log.capture_cleared(await write_sampled(bench, "ERR_FIRST", regs.h["KH_ERR_VALID"]))
        kind = int(ErrKind.SF_CORRECTED)
        access = await write_sampled(bench, f"ERR_COUNT[{kind}]", 0)
        log.count_cleared(kind, access)
        await bench.check_idle(quiet=LONG_IDLE)
        first, status = await log.compare_registers(bench.apb, regs, "log and count cleared, then idle")
        if first or status:
            bench.errors.error(f"ERR_FIRST {first:#x} and IRQ_STATUS {status:#x} after the clears and an idle")
        irq.check_from(0, access, IRQ_WRITE_LIMIT, "every cause cleared")
        await bench.apb.write_ok(regs.offset("IRQ_ENABLE"), reset_enable)
        irq.detach()


# -----------------------------------------------------------------------------
# I3: o_irq with the APB idle
# -----------------------------------------------------------------------------

def stray_comp_ack(bench, port):
    event = bench.errlog.expect(ErrKind.STRAY_RSP, port, what="CompAck naming no transaction")
    bench.rn_links[port].send("rsp", RspFlit(src_id=port, tgt_id=NODE_HN, txn_id=7, opcode=Rsp.COMP_ACK),
                              bench.cycle)
    return event


@pyuvm.test()
class InterruptWithApbIdle(RegisterTest):
    """o_irq rises, falls, is masked and unmasked, each with no APB access after the step.

    With o_irq behind a gate opened only by PSEL or the event, each change
    would wait for an unrelated access."""

    async def body(self, bench):
        log = bench.errlog
        regs = bench.regs
        reset_enable = regs["IRQ_ENABLE"].reset
        enabled = reset_enable | IRQ_PROTOCOL
        irq = IrqWatch(bench)

        access = await write_sampled(bench, "IRQ_ENABLE", enabled)
        await bench.check_idle(quiet=IDLE_CYCLES)
        irq.check_from(0, access, 0, "PROTOCOL enabled, no cause")

        # Raised by an event
        for step in ("first raise", "raise after a clear"):
            event = stray_comp_ack(bench, 4)
            await bench.wait_events(event)
            valid = max(cycle for cycle, _, seen in log.events if seen.kind == ErrKind.STRAY_RSP)
            await bench.check_idle(quiet=IDLE_CYCLES)
            raised = irq.check_from(1, valid, IRQ_EVENT_LIMIT, f"PROTOCOL {step}")
            bench.log.info(f"o_irq rose {None if raised is None else raised - valid} cycles after the event")

            if step == "first raise":
                access = await write_sampled(bench, "IRQ_ENABLE", reset_enable)
                await bench.check_idle(quiet=IDLE_CYCLES)
                irq.check_from(0, access, IRQ_WRITE_LIMIT, "PROTOCOL masked")

                access = await write_sampled(bench, "IRQ_ENABLE", enabled)
                await bench.check_idle(quiet=IDLE_CYCLES)
                irq.check_from(1, access, IRQ_WRITE_LIMIT, "PROTOCOL unmasked while set")

            access = await write_sampled(bench, "IRQ_STATUS", IRQ_PROTOCOL)
            log.irq_cleared(IRQ_PROTOCOL, access)
            await bench.check_idle(quiet=IDLE_CYCLES)
            irq.check_from(0, access, IRQ_WRITE_LIMIT, f"PROTOCOL cleared after the {step}")
            await log.compare_registers(bench.apb, regs, f"PROTOCOL cleared after the {step}")

        # An SN-F error response, a cause enabled at reset, raises o_irq with no access
        await bench.apb.write_ok(regs.offset("IRQ_ENABLE"), reset_enable)
        line = NS_LINE + 2
        bench.sn[bench.sn_of(line)].read_err[line] = Err.DERR
        since = bench.cycle
        txn = await bench.op(9, Req.READ_NO_SNP, line)
        if txn.resp_err != Err.DERR:
            bench.errors.error(f"SN-F read DERR returned as {txn.resp_err.name}")
        await bench.check_idle(quiet=IDLE_CYCLES)
        seen = [cycle for cycle in log.sn_errors if cycle >= since]
        if not seen:
            bench.errors.error("no SN-F response with DERR was seen")
        else:
            raised = irq.check_from(1, seen[0], IRQ_SN_LIMIT, "SN_RESP_ERR raised by an SN-F read DERR")
            bench.log.info(f"o_irq rose {None if raised is None else raised - seen[0]} cycles after the "
                           f"SN-F response")
        access = await write_sampled(bench, "IRQ_STATUS", IRQ_SN_RESP_ERR)
        log.irq_cleared(IRQ_SN_RESP_ERR, access)
        await bench.check_idle(quiet=IDLE_CYCLES)
        irq.check_from(0, access, IRQ_WRITE_LIMIT, "SN_RESP_ERR cleared")
        await log.compare_registers(bench.apb, regs, "every cause cleared")
        irq.detach()


# -----------------------------------------------------------------------------
# I4: stopped counters
# -----------------------------------------------------------------------------

def traffic(bench, count, lines):
    for rnf in bench.rnf:
        rnf.workload = CpuWorkload(lines, 0.3, count)
    for rni in bench.rni:
        rni.workload = IoWorkload(lines, 0.2, count // 2)


@pyuvm.test()
class StoppedCountersClear(RegisterTest):
    """Counters stopped, read, cleared while stopped and read again, each after a long idle.

    CNT_CYCLES and CNT_CG_PIPE clocked only while counting is enabled would
    lose the clear written while counting is stopped."""

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        edges = EdgeCounts(bench)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        await wait_idle_enables(bench)
        start = await write_sampled(bench, "CNT_CTRL", h["KH_CNT_ENABLE"] | h["KH_CNT_CLEAR"])
        traffic(bench, 40, [LINE + 0x100 + n for n in range(32)])
        await bench.drain(40000)
        await wait_idle_enables(bench)
        stop = await write_sampled(bench, "CNT_CTRL", 0)
        await bench.cycles(READ_LAG + 2)
        expected = edges.between(start, stop)
        stopped = await read_counters(bench)
        compare_counts(bench, stopped, expected, "stopped after traffic")
        if not stopped["CNT_REQ"] or not stopped["CNT_CG_PIPE"]:
            bench.errors.error(f"counters {stopped} after traffic: nothing was counted")

        await bench.check_idle(quiet=LONG_IDLE)
        again = await read_counters(bench)
        compare_counts(bench, again, stopped, f"stopped, then {LONG_IDLE} idle cycles")

        # CLEAR with ENABLE clear, read after an idle and again after another
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), h["KH_CNT_CLEAR"])
        zeros = {name: 0 for name in OWN_COUNTS + ("CNT_WAY_CHANGE",)}
        await bench.check_idle(quiet=IDLE_CYCLES)
        compare_counts(bench, await read_counters(bench, zeros), zeros, "cleared while stopped")
        await bench.check_idle(quiet=LONG_IDLE)
        compare_counts(bench, await read_counters(bench, zeros), zeros,
                       f"cleared while stopped, then {LONG_IDLE} idle cycles")

        # ENABLE alone counts on from zero
        start = await write_sampled(bench, "CNT_CTRL", h["KH_CNT_ENABLE"])
        await bench.op(8, Req.READ_NO_SNP, NS_LINE + 3)
        await bench.check_idle(quiet=IDLE_CYCLES)
        stop = await write_sampled(bench, "CNT_CTRL", 0)
        await bench.cycles(READ_LAG + 2)
        expected = edges.between(start, stop)
        expected["CNT_REQ"] = 1
        compare_counts(bench, await read_counters(bench), expected, "enabled again after the clear")
        edges.stop()
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs["CNT_CTRL"].reset)


@pyuvm.test()
class StopWhileEventsArrive(RegisterTest):
    """Counting stopped under traffic, three times: every event up to the stop write is counted.

    The counters must hold the events of every cycle up to and including
    the access phase of the write that clears ENABLE, the last cycles of the
    event sums included, and nothing after it. CNT_REQ counts allocations,
    which the ports do not show by cycle, so it is bounded by the requests
    sent and must not move after the stop."""

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        edges = EdgeCounts(bench)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = [LINE + 0x200 + n for n in range(40)]
        for trial, run in enumerate((150, 331, 517)):
            await wait_idle_enables(bench)
            start = await write_sampled(bench, "CNT_CTRL", h["KH_CNT_ENABLE"] | h["KH_CNT_CLEAR"])
            requests_before = bench.events["req"]
            traffic(bench, 60, lines)
            await bench.cycles(run)
            await bench.wait_for(lambda: bench.enables_any, 200, "a clock enable under traffic")
            stop = await write_sampled(bench, "CNT_CTRL", 0)
            requests_sent = bench.events["req"] - requests_before
            await bench.cycles(READ_LAG + 2)
            expected = edges.between(start, stop)
            values = await read_counters(bench)
            what = f"stop {trial} under traffic, {stop - start} cycles counted"
            compare_counts(bench, values, expected, what)
            if not 0 < values["CNT_REQ"] <= requests_sent:
                bench.errors.error(f"CNT_REQ reads {values['CNT_REQ']} with {requests_sent} requests sent "
                                   f"before the stop ({what})")
            # The sums of the last three cycles must hold something, or a dropped tail goes unseen
            tail = edges.between(stop - 3, stop)
            if not tail["CNT_CG_PIPE"] or not tail["CNT_CG_TRK"]:
                bench.errors.error(f"enables in the last three cycles before the stop {tail} ({what})")
            bench.log.info(f"{what}: {values}")

            await bench.drain(40000)
            await wait_idle_enables(bench)
            compare_counts(bench, await read_counters(bench), values, f"{what}, after the traffic drained")
        edges.stop()
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs["CNT_CTRL"].reset)


# -----------------------------------------------------------------------------
# I5: grow after the macros were off
# -----------------------------------------------------------------------------

@pyuvm.test()
class GrowAfterMacrosOff(RegisterTest):
    """Shrink to 4 ways with macros 1 to 3 off, idle, grow to 16, then use the regrown ways.

    The simulation model of the SF RAM makes an array read as unknown once
    it has been off. A grow that skipped the clear sweep would leave ways 4
    to 15 unknown: the first lookup of any set would then spread X into the
    SF's results, its error events and the occupancy (or, under Verilator,
    random entries with ECC errors and stray presence bits), and this test
    would fail on the X checks and the design's assertions, on an
    unexpected SF error event, on a snoop the reference model does not
    expect or on OCCUPANCY. With the sweep, every
    lookup finds the regrown ways empty, new lines allocate in them without
    a victim, and every read returns the right data."""

    async def body(self, bench):
        regs = bench.regs
        firsts = [LINE + 0x300 + bank for bank in range(4)]
        filled = [await fill_set(bench, first) for first in firsts]
        changes = await way_changes(bench)

        since = bench.cycle
        await write_ways(bench, 4, off=True)
        await wait_ways(bench, 4, limit=20000)
        for lines in filled:
            check_back_invalidated(bench, lines, range(4, 16), since, "16 to 4 ways, macros off")
        changes = await check_way_done(bench, changes, 2, "16 to 4 ways")
        await check_macro_power(bench, 1, 2, "4 ways, off")
        await bench.check_idle(quiet=IDLE_CYCLES)
        await check_macro_power(bench, 1, 2, "4 ways, off, after an idle")

        # Every cycle from the grow on: occupancy known
        occupancy = bench.probe("sf_occupancy")
        assert occupancy is not None, "sf_occupancy cannot be read"
        unknown = []

        def watch(cycle):
            if read_int(occupancy)[1] and len(unknown) < 4:
                unknown.append(cycle)

        bench.hooks.append(watch)
        grown = bench.cycle
        await write_ways(bench, 16)
        await wait_ways(bench, 16, limit=20000)
        await check_way_done(bench, changes, 2, "4 to 16 ways")
        await check_macro_power(bench, 4, 0, "16 ways after off")

        # The back-invalidated lines come back into ways 4 to 15, then are looked up
        for lines in filled:
            for k, line in enumerate(lines[4:], start=4):
                await bench.op((k + 1) % 8, Req.READ_SHARED, line)
        for lines in filled:
            for k, line in enumerate(lines[4:], start=4):
                mark = bench.cycle
                await bench.op((k + 2) % 8, Req.READ_SHARED, line)
                if not bench.snoops_to((k + 1) % 8, line, mark):
                    bench.errors.error(f"line {line:#x} in regrown way {k}: its holder RN-F {(k + 1) % 8} "
                                       f"was not snooped")
        for lines in filled:
            for k, line in enumerate(lines[4:8], start=4):
                await bench.op((k + 3) % 8, Req.READ_UNIQUE, line)
                assert bench.rnf[(k + 3) % 8].store(line, bench.cycle), f"store to line {line:#x} refused"
                await bench.op((k + 3) % 8, Req.WRITE_BACK_FULL, line)

        # Fresh sets see nothing in the regrown ways
        used = {bench.model.set_of(first) for first in firsts}
        fresh = [line for line in range(LINE + 0x400, LINE + 0x400 + 37 * 64, 37)
                 if bench.model.set_of(line) not in used]
        for n, line in enumerate(fresh[:16]):
            mark = bench.cycle
            await bench.op(n % 8, Req.READ_SHARED, line)
            snooped = [rnf.port for rnf in bench.rnf if bench.snoops_to(rnf.port, line, mark)]
            if snooped:
                bench.errors.error(f"fresh line {line:#x} snooped RN-F(s) {snooped}")

        for lines in filled:
            for line in lines:
                if bi_snoops(bench, line, grown):
                    bench.errors.error(f"line {line:#x} back-invalidated after the grow with ways free")
        await bench.drain()
        bench.hooks.remove(watch)
        if unknown:
            bench.errors.error(f"sf_occupancy unknown after the grow, first in cycles {unknown}")
        await bench.check_idle()
        bench.model.flush()
        held = sum(1 for entry in bench.model.sf.values() if entry.presence)
        status = await bench.apb.read_ok(regs.offset("SF_STATUS"))
        bench.log.info(f"after the grow: occupancy {regs.field(status, 'KH_SF_OCCUPANCY')}, model {held}")
        if regs.field(status, "KH_SF_OCCUPANCY") != held:
            bench.errors.error(f"SF_STATUS {status:#x}: occupancy {regs.field(status, 'KH_SF_OCCUPANCY')}, "
                               f"the reference model holds {held} entries")
        await bench.errlog.compare_registers(bench.apb, regs, "after the grow and its traffic")
