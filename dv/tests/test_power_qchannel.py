# =============================================================================
# test_power_qchannel.py  Q-Channel quiesce, denial and exit
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from khtb.directed import grant_dat_credits
from khtb.env import read_int
from khtb.flits import CState, Req
from khtb.link import Backpressure, RUN, STOP
from khtb.nodes import Txn
from khtb.regtest import RegisterTest
from khtb.ways import check_back_invalidated, fill_set, wait_ways, write_ways

ACCEPT_LIMIT = 200
DENY_LIMIT = 20
EXIT_LIMIT = 20
NS_LINE = 0x100_0B00
LINE = 0xD800
WAY_LINE = 0xE400
HOLD_CYCLES = 300


class QMonitor:
    """Q-Channel rules checked every cycle, and the last output values."""

    def __init__(self, bench):
        self.bench = bench
        self.qreqn = 1
        self.acceptn = 1
        self.deny = 0
        self.active = 0
        self.denials = 0
        self.accepts = 0

    def __call__(self, cycle):
        dut = self.bench.dut
        acceptn = read_int(dut.o_qacceptn)[0]
        deny = read_int(dut.o_qdeny)[0]
        self.active = read_int(dut.o_qactive)[0]
        errors = self.bench.errors
        if not acceptn and deny:
            errors.error("QACCEPTn low and QDENY high together")
        if acceptn != self.acceptn:
            if not acceptn and self.qreqn:
                errors.error("QACCEPTn fell while QREQn was high")
            if acceptn and not self.qreqn:
                errors.error("QACCEPTn rose while QREQn was low")
            self.accepts += not acceptn
        if deny != self.deny:
            if deny and self.qreqn:
                errors.error("QDENY rose while QREQn was high")
            if not deny and not self.qreqn:
                errors.error("QDENY fell while QREQn was low")
            self.denials += deny
        if not acceptn:
            ctrl = self.bench.ctrl_now
            if ctrl.get("o_rn_rxlinkactiveack") or ctrl.get("o_sn_rxlinkactiveack"):
                errors.error("a receive link acknowledged while quiesced")
            if ctrl.get("o_rn_txlinkactivereq") or ctrl.get("o_sn_txlinkactivereq"):
                errors.error("a transmit link requested while quiesced")
        self.acceptn = acceptn
        self.deny = deny

    def request(self, level):
        self.qreqn = level
        self.bench.dut.i_qreqn.value = level


def partner_links(bench):
    return bench.rn_links + bench.sn_links


async def stop_receive_links(bench, keep=()):
    """Partners lower their transmit links, the home node's receive links."""
    for link in partner_links(bench):
        if link.name not in keep:
            link.want_active = False
    await bench.wait_for(lambda: all(l.tx_state == STOP for l in partner_links(bench) if l.name not in keep),
                         200, "the home node's receive links to stop")


def start_receive_links(bench):
    for link in partner_links(bench):
        link.want_active = True
        link.ack_expected = True


async def quiesce(bench, monitor):
    monitor.request(0)
    await bench.wait_for(lambda: not monitor.acceptn or monitor.deny, ACCEPT_LIMIT, "QACCEPTn or QDENY")
    assert not monitor.deny, "quiesce denied with every unit idle and every receive link stopped"
    for link in partner_links(bench):
        assert link.rx_state == STOP, f"{link.name}: QACCEPTn fell before the transmit link reached STOP"


async def leave_quiesce(bench, monitor):
    monitor.request(1)
    await bench.wait_for(lambda: monitor.acceptn, EXIT_LIMIT, "QACCEPTn to rise")


async def qstate(bench):
    regs = bench.regs
    value = await bench.apb.read_ok(regs.offset("PWR_STATUS"))
    return regs.field(value, "KH_PWR_QSTATE")


class QTest(RegisterTest):
    async def early(self, bench):
        self.monitor = QMonitor(bench)
        bench.hooks.append(self.monitor)


# -----------------------------------------------------------------------------
# Accept, quiesced state and exit
# -----------------------------------------------------------------------------

@pyuvm.test()
class AcceptWhenIdle(QTest):
    """Idle with every receive link stopped: accepted; traffic from the first cycle after the exit."""

    async def body(self, bench):
        monitor = self.monitor
        h = bench.regs.h
        state = await qstate(bench)
        assert state == h["KH_QSTATE_RUNNING"], f"PWR_STATUS.QSTATE {state} while running"
        await bench.drain()
        await stop_receive_links(bench)
        await bench.cycles(4)
        await quiesce(bench, monitor)
        flits = bench._flit_count()
        await bench.cycles(100)
        assert not monitor.acceptn, "QACCEPTn rose while QREQn stayed low"
        assert not monitor.active, "QACTIVE high while quiesced with every RN-F connected and nothing pending"
        assert bench._flit_count() == flits, "a flit left the home node while quiesced"
        assert not bench.enables_any, "a clock enable was high while quiesced"

        await leave_quiesce(bench, monitor)
        start_receive_links(bench)
        first = [Txn(Req.READ_NO_SNP, (NS_LINE + n) << 6) for n in range(4)]
        for rni, txn in zip(bench.rni, first):
            rni.submit(txn)
        line_txn = Txn(Req.READ_SHARED, LINE << 6)
        bench.rnf[0].submit(line_txn)
        await bench.cycles(1)
        for link in partner_links(bench):
            assert link.tx_req, f"{link.name}: link not requested again in the first cycle after the exit"
        await bench.wait_for(lambda: all(t.done for t in first + [line_txn]), 2000, "the first requests")
        assert line_txn.resp_state == CState.UC
        state = await qstate(bench)
        assert state == h["KH_QSTATE_RUNNING"], f"PWR_STATUS.QSTATE {state} after the exit"


@pyuvm.test()
class ActivationWhileQuiesced(QTest):
    """RN 3 raises its link request while quiesced: no acknowledge until the exit."""

    async def body(self, bench):
        monitor = self.monitor
        await bench.drain()
        await stop_receive_links(bench)
        await quiesce(bench, monitor)
        link = bench.rn_links[3]
        link.ack_expected = False
        link.want_active = True
        await bench.cycles(100)
        assert link.tx_state != RUN and not (bench.ctrl_now["o_rn_rxlinkactiveack"] >> 3) & 1, \
            "the receive link of RN 3 was acknowledged while quiesced"
        await leave_quiesce(bench, monitor)
        start_receive_links(bench)
        await bench.wait_for(lambda: link.tx_state == RUN, 50, "RN 3 link to run after the exit")
        await bench.op(3, Req.READ_SHARED, LINE + 1)


@pyuvm.test()
class WayChangeWhileQuiesced(QTest):
    """A shrink to 4 ways written while quiesced waits, with QACTIVE high, until the exit."""

    async def body(self, bench):
        monitor = self.monitor
        lines = await fill_set(bench, WAY_LINE)
        await bench.drain()
        await stop_receive_links(bench)
        await quiesce(bench, monitor)

        since = bench.cycle
        enables = []
        watch = lambda cycle: enables.append(cycle) if bench.enables_any else None
        bench.hooks.append(watch)
        await write_ways(bench, 4)
        await bench.cycles(HOLD_CYCLES)
        bench.hooks.remove(watch)
        assert not monitor.acceptn, "QACCEPTn rose while QREQn stayed low"
        assert monitor.active, "QACTIVE low while a way change waits"
        assert not enables, f"a clock enable was high while quiesced, first at cycle {enables[0]}"

        await leave_quiesce(bench, monitor)
        start_receive_links(bench)
        await wait_ways(bench, 4)
        check_back_invalidated(bench, lines, range(4, 16), since, "shrink written while quiesced")


# -----------------------------------------------------------------------------
# Denials
# -----------------------------------------------------------------------------

@pyuvm.test()
class DenyWithRequestInFlight(QTest):
    """A read waits at the SN-F with every receive link stopped: the tracker is busy, so denied."""

    async def body(self, bench):
        monitor = self.monitor
        h = bench.regs.h
        for sn in bench.sn:
            sn.latency = 300
        txn = Txn(Req.READ_NO_SNP, NS_LINE << 6)
        bench.rni[0].submit(txn)
        await bench.wait_for(lambda: any(sn.slots for sn in bench.sn), 200, "the read at the SN-F")
        await stop_receive_links(bench)
        monitor.request(0)
        await bench.wait_for(lambda: monitor.deny, DENY_LIMIT, "QDENY with a read in flight")
        state = await qstate(bench)
        assert state == h["KH_QSTATE_DENIED"], f"PWR_STATUS.QSTATE {state} while denied"
        await bench.cycles(20)
        assert monitor.acceptn, "QACCEPTn fell with a read in flight"
        monitor.request(1)
        await bench.wait_for(lambda: not monitor.deny, EXIT_LIMIT, "QDENY to fall after QREQn rose")
        start_receive_links(bench)
        await bench.wait_for(lambda: txn.done, 2000, "the read")


@pyuvm.test()
class DenyWithReceiveLinkInRun(QTest):
    """Idle, but SN-F 1 keeps its transmit link in RUN: denied."""

    async def body(self, bench):
        monitor = self.monitor
        await bench.drain()
        await stop_receive_links(bench, keep=("SN1",))
        monitor.request(0)
        await bench.wait_for(lambda: monitor.deny, DENY_LIMIT, "QDENY with a receive link in RUN")
        assert monitor.acceptn
        monitor.request(1)
        await bench.wait_for(lambda: not monitor.deny, EXIT_LIMIT, "QDENY to fall")
        start_receive_links(bench)
        await bench.op(9, Req.READ_NO_SNP, NS_LINE + 8)


@pyuvm.test()
class QreqnToggleAtDenial(QTest):
    """QREQn rises in the cycle QDENY is first seen, falls again as soon as QDENY falls, then an accept."""

    async def body(self, bench):
        monitor = self.monitor
        await bench.drain()
        for _ in range(3):
            monitor.request(0)
            await bench.wait_for(lambda: monitor.deny, DENY_LIMIT, "QDENY with every link in RUN")
            monitor.request(1)
            await bench.wait_for(lambda: not monitor.deny, EXIT_LIMIT, "QDENY to fall")
            assert monitor.acceptn
        await stop_receive_links(bench)
        await quiesce(bench, monitor)
        await leave_quiesce(bench, monitor)
        start_receive_links(bench)
        await bench.op(10, Req.READ_NO_SNP, NS_LINE + 9)
        assert monitor.denials == 3 and monitor.accepts == 1, \
            f"{monitor.denials} denials and {monitor.accepts} accepts, expected 3 and 1"


# -----------------------------------------------------------------------------
# Reset while quiesced
# -----------------------------------------------------------------------------

@pyuvm.test()
class ResetWhileQuiesced(QTest):
    """The controller raises QREQn with reset; the node leaves reset running."""

    async def body(self, bench):
        monitor = self.monitor
        await bench.drain()
        await stop_receive_links(bench)
        await quiesce(bench, monitor)
        monitor.request(1)
        bench.hooks.remove(monitor)
        start_receive_links(bench)
        dut = bench.dut
        levels = []

        async def sample():
            while bench.in_reset or not levels:
                await FallingEdge(dut.i_clk)
                if bench.in_reset:
                    levels.append((read_int(dut.o_qacceptn)[0], read_int(dut.o_qdeny)[0],
                                   read_int(dut.o_qactive)[0]))

        cocotb.start_soon(sample())
        await bench.reset(4)
        wrong = [value for value in levels[1:] if value != (1, 0, 0)]
        assert not wrong, f"QACCEPTn, QDENY, QACTIVE were {wrong[0]} in reset, expected (1, 0, 0)"
        monitor = QMonitor(bench)
        bench.hooks.append(monitor)
        await bench.wait_connected()
        assert monitor.acceptn and not monitor.deny, "the node did not leave reset running"
        txn = await bench.op(0, Req.READ_SHARED, LINE + 2)
        assert txn.resp_state == CState.UC


# -----------------------------------------------------------------------------
# Wake-up with the clock stopped
# -----------------------------------------------------------------------------

WAKE_LIMIT = 2
STOPPED_CYCLES = 40
RESTART_CYCLES = 2


class ClockEdges:
    """Rising edges of the design's clock, the one the controller stops."""

    def __init__(self, dut):
        self.count = 0
        cocotb.start_soon(self._count(dut.tb_clk))

    async def _count(self, clock):
        while True:
            await RisingEdge(clock)
            self.count += 1


class StoppedClockTest(QTest):
    """Every RN-F disconnected and every receive link stopped, so QACTIVE is low once quiesced."""

    async def quiesce_all(self, bench):
        monitor = self.monitor
        for rnf in bench.rnf:
            bench.disconnect_node(rnf.port)
        await bench.wait_for(lambda: all(not r.syscoreq and not r.syscoack for r in bench.rnf), 4000,
                             "every RN-F to leave")
        await bench.drain()
        await stop_receive_links(bench)
        await bench.wait_for(lambda: not monitor.active, 20000, "QACTIVE to fall with every input idle")
        await quiesce(bench, monitor)
        await bench.cycles(4)
        assert not monitor.active, "QACTIVE high while quiesced with every wake input low"
        self.edges = ClockEdges(bench.dut)

    def stop_clock(self, bench):
        bench.dut.i_tb_clk_stop.value = 1
        self.stopped_edges = self.edges.count

    def raise_wake(self, bench, kind):
        if kind == "rn_link":
            link = bench.rn_links[0]
            link.ack_expected = False
            link.want_active = True
        elif kind == "sn_link":
            link = bench.sn_links[1]
            link.ack_expected = False
            link.want_active = True
        elif kind == "syscoreq":
            bench.reconnect_node(0)
        elif kind == "syscoreq_fall":
            bench.disconnect_node(3)
        else:
            bench.apb.setup(bench.regs.offset("ID"), False)

    def wake_level(self, bench, kind):
        """The wake input as kh_hnf sees it."""
        if kind == "rn_link":
            return read_int(bench.dut.i_rn_rxlinkactivereq)[0] & 1
        if kind == "sn_link":
            return (read_int(bench.dut.i_sn_rxlinkactivereq)[0] >> 1) & 1
        if kind == "syscoreq":
            return read_int(bench.dut.i_rnf_syscoreq)[0] & 1
        if kind == "syscoreq_fall":
            return not (read_int(bench.dut.i_rnf_syscoreq)[0] >> 3) & 1
        return read_int(bench.dut.i_psel)[0]

    async def wait_qactive(self, bench, kind):
        """QACTIVE must follow the wake input with the clock held low."""
        monitor = self.monitor
        raised = None
        for _ in range(STOPPED_CYCLES):
            await bench.cycles(1)
            if raised is None and self.wake_level(bench, kind):
                raised = bench.cycle
            if raised is not None and bench.cycle - raised >= WAKE_LIMIT:
                break
        assert raised is not None, f"the {kind} wake input never rose"
        assert self.edges.count == self.stopped_edges, "the design's clock ran while stopped"
        assert monitor.active, \
            f"QACTIVE still low {bench.cycle - raised} cycles after the {kind} wake input rose, " \
            f"with the clock stopped"
        assert not monitor.acceptn, "QACCEPTn rose with the clock stopped"

    async def restart(self, bench, kind):
        """The controller starts the clock, then raises QREQn; traffic follows the exit."""
        monitor = self.monitor
        bench.dut.i_tb_clk_stop.value = 0
        await bench.cycles(RESTART_CYCLES)
        if kind is None:
            assert not monitor.active, "QACTIVE high after the restart with no wake input"
        if kind == "psel":
            result = await bench.apb.transfer(bench.regs.offset("ID"), False, setup_done=True)
            assert not result.slverr and result.data == bench.regs["ID"].reset, \
                f"ID read as the wake access gave {result}"
        await leave_quiesce(bench, monitor)
        start_receive_links(bench)
        for rnf in bench.rnf:
            bench.reconnect_node(rnf.port)
        await bench.wait_connected(4000)
        txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE + 0x20)
        assert txn.resp_err == 0
        txn = await bench.op(0, Req.READ_SHARED, LINE + 0x20)
        assert txn.resp_state == CState.UC


class WakeTest(StoppedClockTest):
    kind = None

    async def body(self, bench):
        await self.quiesce_all(bench)
        self.stop_clock(bench)
        await bench.cycles(STOPPED_CYCLES)
        assert not self.monitor.active, "QACTIVE rose with the clock stopped and no wake input"
        self.raise_wake(bench, self.kind)
        await self.wait_qactive(bench, self.kind)
        await self.restart(bench, self.kind)


@pyuvm.test()
class WakeByRnLinkWithClockStopped(WakeTest):
    """RN 0 raises its link request while the clock is held low: QACTIVE rises without an edge."""

    kind = "rn_link"


@pyuvm.test()
class WakeBySnLinkWithClockStopped(WakeTest):
    """SN-F 1 raises its link request while the clock is held low: QACTIVE rises without an edge."""

    kind = "sn_link"


@pyuvm.test()
class WakeBySyscoreqWithClockStopped(WakeTest):
    """RN-F 0 raises SYSCOREQ while the clock is held low: QACTIVE rises without an edge."""

    kind = "syscoreq"


@pyuvm.test()
class WakeByPselWithClockStopped(WakeTest):
    """An APB setup phase starts while the clock is held low: QACTIVE rises without an edge."""

    kind = "psel"


@pyuvm.test()
class WakeAsClockStops(StoppedClockTest):
    """RN 0 raises its link request in the cycle the clock stops, so no edge samples it."""

    async def body(self, bench):
        await self.quiesce_all(bench)
        await bench.cycles(10)

        def stop_and_wake(cycle):
            self.stop_clock(bench)
            self.raise_wake(bench, "rn_link")
            bench.hooks.remove(stop_and_wake)

        bench.hooks.append(stop_and_wake)
        await self.wait_qactive(bench, "rn_link")
        await bench.cycles(STOPPED_CYCLES)
        assert self.monitor.active, "QACTIVE fell again with the link request high and the clock stopped"
        await self.restart(bench, "rn_link")


@pyuvm.test()
class RestartWithoutWake(StoppedClockTest):
    """The controller restarts the clock and raises QREQn with no wake input: a clean exit."""

    async def body(self, bench):
        monitor = self.monitor
        await self.quiesce_all(bench)
        self.stop_clock(bench)
        low = True
        for _ in range(HOLD_CYCLES):
            await bench.cycles(1)
            low = low and not monitor.active
        assert low, "QACTIVE rose with the clock stopped and no wake input"
        assert self.edges.count == self.stopped_edges, "the design's clock ran while stopped"
        denials = monitor.denials
        await self.restart(bench, None)
        assert monitor.denials == denials, "QDENY at the exit"


@pyuvm.test()
class WakeBySyscoreqFallWithClockStopped(StoppedClockTest):
    """RN-F 3, connected and idle, lowers SYSCOREQ while the clock is held low: QACTIVE rises without an edge."""

    async def body(self, bench):
        monitor = self.monitor
        await bench.drain()
        await stop_receive_links(bench)
        await bench.wait_for(lambda: not monitor.active, 2000,
                             "QACTIVE to fall with every RN-F connected and no handshake pending")
        await quiesce(bench, monitor)
        self.edges = ClockEdges(bench.dut)
        self.stop_clock(bench)
        await bench.cycles(STOPPED_CYCLES)
        assert not monitor.active, "QACTIVE rose with the clock stopped and no wake input"
        self.raise_wake(bench, "syscoreq_fall")
        await self.wait_qactive(bench, "syscoreq_fall")
        await self.restart(bench, "syscoreq_fall")


# -----------------------------------------------------------------------------
# Quiesce while a requester withholds DAT credits
# -----------------------------------------------------------------------------

HELD_LINE = 0xF200
HELD_READS = 4
HELD_OWNERS = (3, 4, 5, 6)
HELD_WAIT = 300
# Section 4.1 asks every RN port for at least two DAT credits
HELD_CREDITS = 2
ONE_CREDIT_WAIT = 200
LINK_RESTART_LIMIT = 50


class QuiesceWithHeldCredits(QTest):
    """The requester grants two DAT credits and returns none, with ReadOnces of
    lines other RN-Fs hold UD outstanding. Their data must pass a line buffer,
    which a flow takes only together with two held credits (section 6.1). With
    every receive link stopped the controller asks to quiesce, and the node may
    accept or deny. After the exit the requester grants one credit, on which no
    line-buffer data may leave, then returns credits again. Every read ends
    with one CompData of two beats holding the owner's line. Once idle with
    both credits granted, a quiesce must be accepted and return them, and after
    that exit a ReadOnce of a dirty line waits on one new credit until the
    requester grants the second."""

    port = None

    def prepare(self, bench):
        bench.rn_links[self.port].rx["dat"].bp = Backpressure(credit_limit=HELD_CREDITS)

    async def body(self, bench):
        monitor = self.monitor
        h = bench.regs.h
        bench.watchdog = 3000
        node = bench.rn[self.port]
        dat = bench.rn_links[self.port].rx["dat"]

        # Dirty lines whose owners answer SnpOnce with data
        owners = [owner for owner in HELD_OWNERS if owner != self.port]
        expected = {}
        for number in range(HELD_READS + 1):
            line = HELD_LINE + number
            owner = bench.rnf[owners[number % len(owners)]]
            await bench.make_state(owner.port, line, CState.UD)
            owner.snoop_plan[line] = {"forward": False}
            expected[line] = owner.cache[line].data
        self.late_line = line
        await bench.drain()

        # Credits granted, then withheld
        await bench.wait_for(lambda: dat.granted == HELD_CREDITS, 200, f"{HELD_CREDITS} DAT credits of RN {self.port}")
        dat.hold = True
        beats_before = dat.received
        reads = [Txn(Req.READ_ONCE, line << 6, exp_comp_ack=0) for line in expected if line != self.late_line]
        node.max_outstanding = len(reads)
        for txn in reads:
            node.submit(txn)
        await bench.wait_for(lambda: all(txn.sent_cycle is not None for txn in reads), 200, "the ReadOnces to be sent")
        await bench.cycles(HELD_WAIT)
        served = sum(1 for txn in reads if txn.done)
        assert served <= HELD_CREDITS // 2, f"RN {self.port} finished {served} reads on {HELD_CREDITS} DAT credits"
        assert served < len(reads), f"RN {self.port} finished every read with its DAT credits withheld"

        # Quiesce with the reads waiting
        await stop_receive_links(bench)
        await bench.cycles(4)
        held = dat.granted
        monitor.request(0)
        await bench.wait_for(lambda: not monitor.acceptn or monitor.deny, ACCEPT_LIMIT, "QACCEPTn or QDENY")
        outcome = "deny" if monitor.deny else "accept"
        if outcome == "accept":
            for link in partner_links(bench):
                assert link.rx_state == STOP, f"{link.name}: QACCEPTn fell before the transmit link reached STOP"
            assert dat.granted == 0, f"RN {self.port}: {dat.granted} DAT credits not returned at the quiesce"
            flits = bench._flit_count()
            await bench.cycles(100)
            assert not monitor.acceptn, "QACCEPTn rose while QREQn stayed low"
            assert bench._flit_count() == flits, "a flit left the home node while quiesced"
            await leave_quiesce(bench, monitor)
        else:
            state = await qstate(bench)
            assert state == h["KH_QSTATE_DENIED"], f"PWR_STATUS.QSTATE {state} while denied"
            assert monitor.acceptn, "QACCEPTn fell with QDENY high"
            monitor.request(1)
            await bench.wait_for(lambda: not monitor.deny, EXIT_LIMIT, "QDENY to fall after QREQn rose")
        summary = (f"held_credits_port={self.port} held_credits_outcome={outcome} "
                   f"held_credits_at_request={held} held_credits_served_before={served}/{len(reads)}")
        print(summary)
        bench.log.info(summary)

        # Links back to RUN
        start_receive_links(bench)
        await bench.wait_for(lambda: all(link.rx_state == RUN and link.tx_state == RUN
                                         for link in partner_links(bench)),
                             LINK_RESTART_LIMIT, "every link to run after the exit")

        # One credit is too few for any line-buffer data. A denial can leave the
        # node holding credits from before, and then the check does not apply.
        credits = dat.granted + 1
        before = dat.received
        await grant_dat_credits(bench, self.port, 1)
        await bench.cycles(ONE_CREDIT_WAIT)
        if credits < HELD_CREDITS:
            assert dat.received == before, \
                f"RN {self.port} received {dat.received - before} DAT beats while the home node held one credit"
        print(f"held_credits_one_credit_checked={int(credits < HELD_CREDITS)}")

        # Credits returned again
        dat.hold = False
        await bench.wait_for(lambda: all(txn.done for txn in reads), 3000, f"the reads of RN {self.port}")
        for txn in reads:
            assert sorted(txn.beats) == [0, 1], f"{txn}: CompData beats {sorted(txn.beats)}"
            assert txn.resp_state == CState.I, f"{txn}: CompData {txn.resp_state.name}, expected I"
            assert txn.resp_err == 0, f"{txn}: RespErr {txn.resp_err}"
            assert txn.data == expected[txn.line], f"{txn}: data differs from the owner's line"
        beats = dat.received - beats_before
        assert beats == 2 * len(reads), f"RN {self.port} received {beats} DAT beats for {len(reads)} reads"
        await bench.settle()

        # Idle with both credits granted: accepted, and the credits come back
        await bench.wait_for(lambda: dat.granted == HELD_CREDITS, 200, f"RN {self.port} to grant its credits again")
        await stop_receive_links(bench)
        await bench.cycles(4)
        await quiesce(bench, monitor)
        assert dat.granted == 0, f"RN {self.port}: {dat.granted} DAT credits not returned at the quiesce"
        await leave_quiesce(bench, monitor)
        dat.hold = True
        start_receive_links(bench)
        await bench.wait_for(lambda: all(link.rx_state == RUN and link.tx_state == RUN
                                         for link in partner_links(bench)),
                             LINK_RESTART_LIMIT, "every link to run after the second exit")

        # One credit after the restart, then the second
        await grant_dat_credits(bench, self.port, 1)
        before = dat.received
        late = node.submit(Txn(Req.READ_ONCE, self.late_line << 6, exp_comp_ack=0))
        await bench.cycles(ONE_CREDIT_WAIT)
        assert dat.received == before and not late.done, \
            f"RN {self.port} received {dat.received - before} DAT beats on the one credit granted since the restart"
        await grant_dat_credits(bench, self.port, 1)
        await bench.wait_for(lambda: late.done, 1000, f"the ReadOnce of RN {self.port} on two credits")
        assert sorted(late.beats) == [0, 1] and late.data == expected[self.late_line], \
            f"{late}: beats {sorted(late.beats)}, data {'right' if late.data == expected[self.late_line] else 'wrong'}"
        assert dat.received - before == 2, f"RN {self.port} received {dat.received - before} DAT beats for one read"
        dat.hold = False
        await bench.drain()
        state = await qstate(bench)
        assert state == h["KH_QSTATE_RUNNING"], f"PWR_STATUS.QSTATE {state} after the exit"


@pyuvm.test()
class QuiesceWithHeldCreditsRni(QuiesceWithHeldCredits):
    """RN-I 8 withholds its DAT credits."""

    port = 8


@pyuvm.test()
class QuiesceWithHeldCreditsRnf(QuiesceWithHeldCredits):
    """RN-F 1 withholds its DAT credits."""

    port = 1
