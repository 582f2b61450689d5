# =============================================================================
# test_power_disconnect.py  Coherency disconnect and reconnect of RN-Fs
# =============================================================================

import pyuvm

from khtb.flits import NUM_RNF, CState, Req, Rsp, Snp
from khtb.env import read_int
from khtb.nodes import Txn
from khtb.regtest import RegisterTest
from khtb.workload import CpuWorkload, IoWorkload

LINE = 0xB000
NS_LINE = 0x100_0900
DRAIN_LIMIT = 3000


def sysco_events(bench, port, kind):
    return [cycle for cycle, node, what in bench.sysco_log if node == port and what == kind]


async def wait_left(bench, port, limit=DRAIN_LIMIT):
    await bench.wait_for(lambda: not bench.rnf[port].syscoack and not bench.rnf[port].syscoreq, limit,
                         f"SYSCOACK of RN-F {port} to fall")


async def wait_joined(bench, port, limit=DRAIN_LIMIT):
    await bench.wait_for(lambda: bench.rnf[port].connected, limit, f"RN-F {port} to reconnect")


async def coh_status(bench):
    regs = bench.regs
    h = regs.h
    value = await bench.apb.read_ok(regs.offset("COH_STATUS"))
    mask = h["KH_COH_RNF_MASK"]
    return {"ack": (value >> h["KH_COH_SYSCOACK_SHIFT"]) & mask,
            "disconnecting": (value >> h["KH_COH_DISCONNECTING_SHIFT"]) & mask,
            "pending": (value >> h["KH_COH_SNP_PENDING_SHIFT"]) & mask}


async def wait_sweep_done(bench, port, limit=12000):
    """Poll COH_STATUS until the node's clean-up sweep has finished; return that cycle."""
    start = bench.cycle
    while True:
        status = await coh_status(bench)
        if not (status["disconnecting"] >> port) & 1:
            bench.log.info(f"clean-up sweep of RN-F {port} seen finished after {bench.cycle - start} cycles")
            return bench.cycle
        if bench.cycle - start > limit:
            bench.errors.error(f"COH_STATUS.DISCONNECTING of RN-F {port} still set after {limit} cycles")
            bench.errors.check()
        await bench.cycles(2)


async def stale_lines(bench, port, lines):
    """RN-F port reads lines and drops them silently, so only the SF still names it."""
    for line in lines:
        await bench.op(port, Req.READ_SHARED, line)
        assert bench.rnf[port].silent_drop(line), f"RN-F {port} could not drop line {line:#x}"


def no_snoops_since(bench, port, lines, since, what):
    for line in lines:
        seen = [entry for entry in bench.rnf[port].snoop_log if entry[2] == line and entry[0] >= since]
        if seen:
            bench.errors.error(f"RN-F {port} snooped for line {line:#x} after {what}: {seen[0][1].name}")


# -----------------------------------------------------------------------------
# Snoops outstanding at the disconnect
# -----------------------------------------------------------------------------

@pyuvm.test()
class SnoopQueuedBehindCredit(RegisterTest):
    """RN-F 0 returns no SNP credit, a snoop to it is queued, and it lowers SYSCOREQ."""

    def prepare(self, bench):
        bench.rn_links[0].rx["snp"].hold = True

    async def body(self, bench):
        line = LINE
        await stale_lines(bench, 0, [line])
        txn = Txn(Req.READ_UNIQUE, line << 6)
        bench.rnf[1].submit(txn)
        await bench.cycles(60)
        assert not txn.done, "ReadUnique completed without snooping RN-F 0, which the SF names"

        bench.disconnect_node(0)
        await bench.wait_for(lambda: not bench.rnf[0].syscoreq, 50, "RN-F 0 to lower SYSCOREQ")
        await bench.cycles(80)
        assert bench.rnf[0].syscoack, "SYSCOACK fell while a snoop to RN-F 0 waited for a credit"
        status = await coh_status(bench)
        assert status["ack"] & 1 and status["disconnecting"] & 1, \
            f"COH_STATUS {status} while RN-F 0 drains, expected SYSCOACK and DISCONNECTING set"

        bench.rn_links[0].rx["snp"].hold = False
        await wait_left(bench, 0)
        assert bench.snoops_to(0, line) in ([Snp.UNIQUE], [Snp.UNIQUE_FWD]), \
            f"the queued snoop was not delivered after SYSCOREQ fell: {bench.snoops_to(0, line)}"
        await bench.wait_for(lambda: txn.done, 500, "the ReadUnique")
        assert txn.resp_state in (CState.UC, CState.UD)
        await wait_sweep_done(bench, 0)
        bench.reconnect_node(0)
        await wait_joined(bench, 0)


@pyuvm.test()
class SnoopAnsweredAfterSyscoreqFalls(RegisterTest):
    """The snoop reaches RN-F 0, which lowers SYSCOREQ and answers 150 cycles later."""

    async def body(self, bench):
        line = LINE + 1
        rnf = bench.rnf[0]
        await bench.make_state(0, line, CState.UC)
        rnf.snoop_delay = 150
        rnf.leave_silent = 1.0
        txn = Txn(Req.READ_SHARED, line << 6)
        bench.rnf[1].submit(txn)
        await bench.wait_for(lambda: bench.snoops_to(0, line), 200, "the snoop to RN-F 0")
        bench.disconnect_node(0)
        await bench.wait_for(lambda: not rnf.syscoreq, 50, "RN-F 0 to lower SYSCOREQ")
        await bench.cycles(20)
        status = await coh_status(bench)
        assert status["pending"] & 1, f"COH_STATUS.SNP_PENDING clear with the snoop to RN-F 0 unanswered ({status})"
        await wait_left(bench, 0)
        rnf.snoop_delay = 0
        await bench.wait_for(lambda: txn.done, 500, "the ReadShared")
        status = await coh_status(bench)
        assert not status["ack"] & 1 and not status["pending"] & 1, f"COH_STATUS {status} after SYSCOACK fell"
        await wait_sweep_done(bench, 0)
        bench.reconnect_node(0)
        await wait_joined(bench, 0)


# -----------------------------------------------------------------------------
# Disconnect of a dirty owner
# -----------------------------------------------------------------------------

@pyuvm.test()
class DirtyOwnerDisconnect(RegisterTest):
    """RN-F 3 holds dirty, unique clean and shared lines; it writes back and leaves."""

    async def body(self, bench):
        dirty = [LINE + 0x10 + n for n in range(6)]
        clean = [LINE + 0x20 + n for n in range(4)]
        shared = [LINE + 0x30 + n for n in range(4)]
        for line in dirty:
            await bench.make_state(3, line, CState.UD)
        for line in clean:
            await bench.make_state(3, line, CState.UC)
        for line in shared:
            await bench.make_state(4, line, CState.UC)
            await bench.op(3, Req.READ_SHARED, line)
        bench.disconnect_node(3)
        await wait_left(bench, 3)
        assert not bench.rnf[3].cache, "RN-F 3 left with lines in its cache"

        # The written-back data is read by others without snooping RN-F 3
        left = sysco_events(bench, 3, "ack_low")[-1]
        for n, line in enumerate(dirty + clean + shared):
            await bench.op(5 + n % 3, Req.READ_UNIQUE, line)
        no_snoops_since(bench, 3, dirty + clean + shared, left, "SYSCOACK fell")
        await wait_sweep_done(bench, 3)
        bench.reconnect_node(3)
        await wait_joined(bench, 3)


# -----------------------------------------------------------------------------
# Reconnect before and after the clean-up sweep
# -----------------------------------------------------------------------------

@pyuvm.test()
class ReconnectBeforeSweepEnds(RegisterTest):
    """SYSCOREQ rises again as soon as SYSCOACK falls; SYSCOACK waits for the sweep."""

    async def body(self, bench):
        lines = [LINE + 0x40 + 5 * n for n in range(12)]
        await stale_lines(bench, 2, lines)
        bench.disconnect_node(2)
        await bench.wait_for(lambda: not bench.rnf[2].syscoreq, 100, "RN-F 2 to lower SYSCOREQ")
        bench.reconnect_node(2)
        await bench.wait_for(lambda: bench.rnf[2].syscoreq and not bench.rnf[2].syscoack, 2000,
                             "RN-F 2 to raise SYSCOREQ again after SYSCOACK fell")
        raised = bench.cycle
        done = await wait_sweep_done(bench, 2)
        await wait_joined(bench, 2)
        joined = sysco_events(bench, 2, "ack_high")[-1]
        # COH_STATUS is polled about every six cycles
        assert joined >= done - 8, f"SYSCOACK rose in cycle {joined}, before the clean-up sweep ended ({done})"
        assert joined - raised >= 64, \
            f"SYSCOACK rose {joined - raised} cycles after SYSCOREQ, too soon for a sweep of the SF"
        since = bench.cycle
        for n, line in enumerate(lines):
            await bench.op(4 + n % 2, Req.READ_UNIQUE, line)
        no_snoops_since(bench, 2, lines, since, "the clean-up sweep")


@pyuvm.test()
class ReconnectAfterSweepEnds(RegisterTest):
    """RN-F 6 reconnects once its sweep is over: SYSCOACK within 8 cycles, no stale snoop."""

    async def body(self, bench):
        lines = [LINE + 0x80 + 3 * n for n in range(12)]
        await stale_lines(bench, 6, lines)
        bench.disconnect_node(6)
        await wait_left(bench, 6)
        await wait_sweep_done(bench, 6)
        await bench.cycles(20)
        bench.reconnect_node(6)
        await bench.wait_for(lambda: bench.rnf[6].syscoreq, 10, "RN-F 6 to raise SYSCOREQ")
        raised = bench.cycle
        await wait_joined(bench, 6, 40)
        joined = sysco_events(bench, 6, "ack_high")[-1]
        assert joined - raised <= 8, f"SYSCOACK rose {joined - raised} cycles after SYSCOREQ, limit 8"
        since = bench.cycle
        for n, line in enumerate(lines):
            await bench.op(7 - n % 2, Req.READ_UNIQUE, line)
        no_snoops_since(bench, 6, lines, since, "the clean-up sweep")


# -----------------------------------------------------------------------------
# Requests of a disconnected node
# -----------------------------------------------------------------------------

@pyuvm.test()
class DisconnectedNodeNonSnoopable(RegisterTest):
    """A disconnected RN-F sends only ReadNoSnp and WriteNoSnp, and they complete."""

    async def body(self, bench):
        bench.disconnect_node(1)
        await wait_left(bench, 1)
        for n in range(4):
            txn = await bench.op(1, Req.WRITE_NO_SNP_FULL, NS_LINE + n)
            assert txn.resp_err == 0
            txn = await bench.op(1, Req.READ_NO_SNP, NS_LINE + n)
            assert txn.resp_err == 0 and txn.resp_state == CState.I
        since = bench.cycle
        for n in range(6):
            await bench.op(n % 2 * 2, Req.READ_SHARED, LINE + 0xC0 + n)
            await bench.op(3, Req.READ_UNIQUE, LINE + 0xC0 + n)
        assert not [e for e in bench.rnf[1].snoop_log if e[0] >= since], "a disconnected RN-F was snooped"
        await wait_sweep_done(bench, 1)
        bench.reconnect_node(1)
        await wait_joined(bench, 1)


@pyuvm.test()
class SnoopableFromDisconnected(RegisterTest):
    """A disconnected RN-F breaks the rules with a ReadShared: served, but given no presence bit."""

    async def body(self, bench):
        line = LINE + 0xE0
        bench.disconnect_node(1)
        await wait_left(bench, 1)
        await wait_sweep_done(bench, 1)
        txn = await bench.op(1, Req.READ_SHARED, line, unconnected_ok=True)
        assert txn.result is None and txn.resp_err == 0, f"ReadShared from a disconnected RN-F ended {txn.result}"
        # The SF does not cover the copy, so the node drops it before anyone else asks
        assert bench.rnf[1].silent_drop(line), "RN-F 1 holds no clean copy to drop"
        occupancy = await bench.apb.read_ok(bench.regs.offset("SF_STATUS"))
        assert bench.regs.field(occupancy, "KH_SF_OCCUPANCY") == 0, \
            f"SF_STATUS {occupancy:#010x}: the disconnected requester was given a presence bit"
        bench.reconnect_node(1)
        await wait_joined(bench, 1)
        since = bench.cycle
        await bench.op(2, Req.READ_UNIQUE, line)
        no_snoops_since(bench, 1, [line], since, "a read made while disconnected")


# -----------------------------------------------------------------------------
# Random traffic with nodes leaving and joining
# -----------------------------------------------------------------------------

@pyuvm.test()
class RandomDisconnects(RegisterTest):
    """Several RN-Fs leave and rejoin under random traffic; the usual invariants hold throughout."""

    async def body(self, bench):
        lines = [LINE + 0x100 + n for n in range(40)]
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(lines, 0.3, 250)
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.2, 120)
        rng = bench.rng
        away = {}
        cycles = 0
        rounds = 0
        while cycles < 12000 and any(n.workload and n.workload.remaining > 0 for n in bench.rni):
            await bench.cycles(100)
            cycles += 100
            for port in list(away):
                rnf = bench.rnf[port]
                if not rnf.syscoack and not rnf.syscoreq and bench.cycle >= away[port]:
                    bench.reconnect_node(port)
                    del away[port]
            if len(away) < 3 and rng.random() < 0.5:
                port = rng.choice([n for n in range(NUM_RNF) if n not in away and bench.rnf[n].connected])
                bench.disconnect_node(port)
                away[port] = bench.cycle + rng.choice((0, 300, 900))
                rounds += 1
        for port in list(away):
            await wait_left(bench, port)
            bench.reconnect_node(port)
        for rnf in bench.rnf:
            await wait_joined(bench, rnf.port, 4000)
        left = sum(1 for _, _, what in bench.sysco_log if what == "ack_low")
        bench.log.info(f"{rounds} disconnects started, {left} finished")
        assert left >= 4, f"only {left} disconnects finished under traffic"
        for rnf in bench.rnf:
            rnf.workload = None
            rnf.saved_workload = None
        for rni in bench.rni:
            rni.workload = None


# -----------------------------------------------------------------------------
# SYSCOREQ falling in the cycle of a lookup
# -----------------------------------------------------------------------------

class LookupResults:
    """Lookup results of the SF banks (kh_sf's result events), with each result's presence."""

    def __init__(self, bench):
        self.bench = bench
        self.valid = bench.probe("u_sf.o_res_valid")
        self.result = bench.probe("u_sf.o_res")
        self.connected = bench.probe("connected")
        self.present = None not in (self.valid, self.result, self.connected)
        self.seen = []
        self.connected_log = {}
        if self.present:
            self.width = len(self.result) // 4
            ctx_w = (bench.num_trk + 15).bit_length()
            # Fields from the top of kh_sf_res_t: ctx, hit, presence, uniq, damaged,
            # replay, took_back, took_back_vb, line
            self.ctx_lsb = self.width - ctx_w
            self.presence_lsb = self.ctx_lsb - 1 - NUM_RNF
            self.replay_lsb = self.presence_lsb - 3
            self.line_lsb = self.replay_lsb - 1 - 4 - 38

    def __call__(self, cycle):
        self.connected_log[cycle] = read_int(self.connected)[0]
        valid = read_int(self.valid)[0]
        if not valid:
            return
        # Lanes of banks without a result may hold X
        word = read_int(self.result)[0]
        for bank in range(4):
            if not (valid >> bank) & 1:
                continue
            element = (word >> (bank * self.width)) & ((1 << self.width) - 1)
            self.seen.append({"cycle": cycle, "ctx": element >> self.ctx_lsb,
                              "presence": (element >> self.presence_lsb) & 0xFF,
                              "replay": (element >> self.replay_lsb) & 1,
                              "line": (element >> self.line_lsb) & ((1 << 38) - 1)})

    def of_line(self, line, since):
        return [r for r in self.seen if r["line"] == line and r["cycle"] >= since and not r["replay"]]


SWEEP_OFFSETS = range(0, 12)
LATE_ANSWER = 40


@pyuvm.test()
class LookupInCycleSyscoreqFalls(RegisterTest):
    """RN-F 0 lowers SYSCOREQ at every offset around the lookup of a ReadUnique to a line it is named for.

    A lookup decided in the first cycle in which SYSCOREQ is sampled low, or
    earlier, counts the node, so the node must be snooped and the flow must
    wait for its answer, which RN-F 0 gives late on purpose."""

    async def body(self, bench):
        results = LookupResults(bench)
        assert results.present, "the SF result nets or connected cannot be read"
        bench.hooks.append(results)
        leaver = bench.rnf[0]
        answers = {}

        def watch(cycle, where, flit):
            if where == "RN0>HN" and getattr(flit, "opcode", 0) in (Rsp.SNP_RESP, Rsp.SNP_RESP_FWDED):
                answers.setdefault(flit.txn_id, cycle)

        bench.watchers.append(watch)
        trials = []
        for offset in SWEEP_OFFSETS:
            line = LINE + 0x200 + 3 * offset
            await bench.op(0, Req.READ_SHARED, line)
            leaver.snoop_plan[line] = {"choice": (0, CState.SC, 0, CState.SC)}
            await bench.op(2, Req.READ_SHARED, line)
            assert leaver.silent_drop(line), f"RN-F 0 could not drop line {line:#x}"
            await bench.settle(quiet=64)
            leaver.snoop_delay = LATE_ANSWER
            answers.clear()
            txn = Txn(Req.READ_UNIQUE, line << 6)
            start = bench.cycle + 2
            plan = {"start": start}

            def stimulus(cycle, plan=plan, txn=txn):
                if cycle == plan["start"]:
                    bench.rnf[1].submit(txn)
                if cycle == plan["start"] + plan["offset"]:
                    bench.disconnect_node(0)

            plan["offset"] = offset
            bench.hooks.append(stimulus)
            await bench.wait_for(lambda: txn.done, 2000, f"the ReadUnique of offset {offset}")
            bench.hooks.remove(stimulus)
            await wait_left(bench, 0)
            fell = sysco_events(bench, 0, "req_low")[-1]
            snooped = [entry for entry in leaver.snoop_log if entry[2] == line and entry[0] >= start]
            found = results.of_line(line, start)
            counted = bool(found) and bool(found[0]["presence"] & 1)
            decided = found[0]["cycle"] if found else None
            trial = {"offset": offset, "req": txn.sent_cycle, "fell": fell, "decided": decided,
                     "counted": counted, "snooped": bool(snooped), "done": txn.done_cycle,
                     "answer": answers.get(snooped[0][3]) if snooped else None}
            trials.append(trial)
            bench.log.info(f"SYSCOREQ offset {offset}: {trial}")
            leaver.snoop_delay = 0
            await wait_sweep_done(bench, 0)
            bench.reconnect_node(0)
            await wait_joined(bench, 0)

        # The sweep must reach both a lookup that still counted the node and one that masked it
        assert any(t["counted"] for t in trials) and any(not t["counted"] for t in trials), \
            f"the SYSCOREQ sweep never crossed the lookup: {trials}"
        for trial in trials:
            offset = trial["offset"]
            if trial["decided"] is None:
                bench.errors.error(f"offset {offset}: no lookup result seen for the ReadUnique")
                continue
            if trial["counted"]:
                if not trial["snooped"]:
                    bench.errors.error(f"offset {offset}: the lookup in cycle {trial['decided']} counted RN-F 0 "
                                       f"(SYSCOREQ first low in cycle {trial['fell']}), but RN-F 0 "
                                       f"was never snooped")
                elif trial["answer"] is None or trial["done"] <= trial["answer"]:
                    bench.errors.error(f"offset {offset}: the ReadUnique completed in cycle {trial['done']} "
                                       f"before RN-F 0 answered its snoop ({trial['answer']})")
            elif trial["snooped"]:
                bench.errors.error(f"offset {offset}: RN-F 0 snooped although the lookup masked it")
        bench.errors.check()


# -----------------------------------------------------------------------------
# Disconnects with backpressure on every channel
# -----------------------------------------------------------------------------

@pyuvm.test()
class DisconnectsUnderBackpressure(RegisterTest):
    """Random traffic, every partner stalling its flits and credits, and RN-Fs leaving and rejoining."""

    async def body(self, bench):
        lines = [LINE + 0x300 + n for n in range(32)]
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        bench.set_backpressure(send=0.3, credit=0.4, credit_limit=3)
        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(lines, 0.3, 200)
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.2, 100)
        rng = bench.rng
        away = {}
        finished = 0
        start = bench.cycle
        while bench.cycle - start < 15000 and any(n.workload and n.workload.remaining > 0 for n in bench.rn):
            await bench.cycles(rng.choice((20, 50, 120)))
            for port in list(away):
                rnf = bench.rnf[port]
                if not rnf.syscoack and not rnf.syscoreq:
                    finished += 1
                    bench.reconnect_node(port)
                    del away[port]
            if len(away) < 4 and rng.random() < 0.6:
                candidates = [n for n in range(NUM_RNF) if n not in away and bench.rnf[n].connected]
                if candidates:
                    port = rng.choice(candidates)
                    bench.disconnect_node(port)
                    away[port] = bench.cycle
        for port in list(away):
            await wait_left(bench, port, 6000)
            finished += 1
            bench.reconnect_node(port)
        for rnf in bench.rnf:
            await wait_joined(bench, rnf.port, 6000)
        for rnf in bench.rnf:
            rnf.workload = None
            rnf.saved_workload = None
        for rni in bench.rni:
            rni.workload = None
        await bench.drain(20000)
        bench.set_backpressure()
        bench.log.info(f"disconnects finished under backpressure: {finished}")
        assert finished >= 6, f"only {finished} disconnects finished under backpressure"
