# =============================================================================
# test_reset.py  Reset in mid-traffic and the first cycle after it
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from khtb.directed import same_set
from khtb.env import KhTest
from khtb.flits import NUM_RN, CState, Req
from khtb.link import STOP
from khtb.nodes import Txn
from khtb.regtest import RegisterTest, attach_registers, wait_register
from khtb.workload import CpuWorkload, IoWorkload

LINES = [0x5000 + n for n in range(24)]


def start_traffic(bench, count=60):
    for sn in bench.sn:
        sn.strict_slot_reuse = False
    for rnf in bench.rnf:
        rnf.workload = CpuWorkload(LINES, 0.4, count)
    for rni in bench.rni:
        rni.workload = IoWorkload(LINES, 0.3, count // 2)


def stop_traffic(bench):
    for node in bench.rn:
        node.workload = None


@pyuvm.test()
class ResetMidTraffic(KhTest):
    """Reset with every port busy, then requests from the first cycle after it."""

    async def body(self, bench):
        start_traffic(bench, 400)
        await bench.cycles(250)
        busy = [n.port for n in bench.rn if n.outstanding]
        assert len(busy) >= 8, f"only ports {busy} were busy at the reset"
        stop_traffic(bench)

        # Queue requests before reset ends so they leave with the first credits
        await bench.reset(3)
        early = [Txn(Req.READ_NO_SNP, (0x100_0300 + n) << 6) for n in range(4)]
        for rni, txn in zip(bench.rni, early):
            rni.submit(txn)
        await bench.cycles(1)
        for link in bench.rn_links + bench.sn_links:
            assert link.tx_req, f"{link.name}: link request not raised in the first cycle after reset"
        await bench.wait_for(lambda: all(t.done for t in early), 2000, "the first requests after reset")
        for rnf in bench.rnf:
            assert not rnf.cache, f"RN-F {rnf.port} kept lines across the home-node reset"
        await bench.wait_connected()
        start_traffic(bench, 60)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 30000, "traffic")


@pyuvm.test()
class ResetDropsSyscoack(KhTest):
    """RN-F 0 holds X dirty, its link is stopped, and the home node is reset."""

    async def body(self, bench):
        line = 0x5100
        await bench.make_state(0, line, CState.UD)
        link = bench.rn_links[0]
        link.want_active = False
        await bench.wait_for(lambda: link.tx_state == STOP, 100, "RN-F 0 link to stop")

        await bench.reset(2)
        assert bench.rnf[0].cache_lost_at_reset >= 1, "RN-F 0 did not see SYSCOACK fall"
        assert line not in bench.rnf[0].cache
        link.want_active = True
        await bench.wait_connected()
        assert bench.rnf[0].sysco_drops == 1, "RN-F 0 never lowered SYSCOREQ before reconnecting"

        txn = await bench.op(1, Req.READ_SHARED, line)
        assert txn.resp_state == CState.UC
        assert bench.snoops_to(0, line) == [], "a line lost at reset was still snooped"


# -----------------------------------------------------------------------------
# Every port in the first cycle after reset, the APB port included
# -----------------------------------------------------------------------------

async def first_cycle_accesses(bench, cycles=1):
    """Reset, then a REQ queued on every RN port and an APB read set up on the releasing edge."""
    regs, apb = attach_registers(bench)
    offset = regs.offset("ID")
    early = [Txn(Req.READ_NO_SNP, (0x100_0400 + n) << 6) for n in range(NUM_RN)]
    await bench.reset(cycles, on_release=lambda: apb.setup(offset, False))
    for node, txn in zip(bench.rn, early):
        node.submit(txn)
    result = await apb.transfer(offset, False, setup_done=True, waits_allowed=1)
    assert not result.slverr and result.data == regs["ID"].reset, \
        f"APB read in the first cycle after reset gave {result.data:#010x} slverr {result.slverr}"
    for link in bench.rn_links + bench.sn_links:
        assert link.tx_req, f"{link.name}: link request not raised in the first cycle after reset"
    await bench.wait_for(lambda: all(t.done for t in early), 2000, "the first requests after reset")
    for txn in early:
        assert txn.result is None and txn.resp_err == 0, f"{txn} after reset ended as {txn.result}"
    await bench.wait_connected()


@pyuvm.test()
class ResetOneEdgeEveryPort(KhTest):
    """A reset one edge long in mid-traffic, then every port and the APB port used at once."""

    async def body(self, bench):
        start_traffic(bench, 400)
        await bench.cycles(200)
        stop_traffic(bench)
        await first_cycle_accesses(bench, cycles=1)
        start_traffic(bench, 40)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 30000, "traffic")


@pyuvm.test()
class ResetDuringSweep(KhTest):
    """A second reset while the initialization sweep is running."""

    async def body(self, bench):
        await bench.op(0, Req.READ_SHARED, 0x5200)
        await bench.reset(2)
        await bench.cycles(40)
        await first_cycle_accesses(bench, cycles=2)
        txn = await bench.op(1, Req.READ_SHARED, 0x5200)
        assert txn.resp_state == CState.UC, "the SF kept a line across a reset during its sweep"


# -----------------------------------------------------------------------------
# Reset alone during each power and register activity
# -----------------------------------------------------------------------------

@pyuvm.test()
class ResetDuringApbWrite(RegisterTest):
    """A QOS_CTRL write in its access phase when reset is asserted is abandoned."""

    async def body(self, bench):
        regs = bench.regs
        apb = bench.apb
        dut = bench.dut
        apb.setup(regs.offset("QOS_CTRL"), True, 0x000F0F01)
        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1

        async def release_bus():
            await FallingEdge(dut.i_clk)
            apb._idle()

        cocotb.start_soon(release_bus())
        await bench.reset(3)
        await bench.wait_connected()
        value = await apb.read_ok(regs.offset("QOS_CTRL"))
        assert value == regs["QOS_CTRL"].reset, f"QOS_CTRL {value:#010x} after a write abandoned by reset"


@pyuvm.test()
class ResetDuringWayChange(RegisterTest):
    """Reset while a shrink to 4 ways sweeps: 16 ways and every register at reset afterwards."""

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        for first in range(4):
            lines = same_set(bench, 0x5300 + first, 16)
            for k, line in enumerate(lines):
                await bench.op(k % 8, Req.READ_SHARED, line)
        await bench.apb.write_ok(regs.offset("SF_WAY_CTRL"), 2 << h["KH_SF_WAYS_SHIFT"])
        await wait_register(bench, "SF_STATUS", lambda v: v & h["KH_SF_WAY_BUSY"], 200, "the shrink to start",
                            interval=0)
        await bench.reset(2)
        await bench.wait_connected()
        for name in ("SF_WAY_CTRL", "PWR_STATUS", "CNT_WAY_CHANGE", "IRQ_STATUS"):
            value = await bench.apb.read_ok(regs.offset(name))
            assert value == regs[name].reset, f"{name} reads {value:#010x} after a reset during a way change"
        status = await bench.apb.read_ok(regs.offset("SF_STATUS"))
        assert regs.field(status, "KH_SF_STATUS_WAYS") == 0 and not status & h["KH_SF_WAY_BUSY"], \
            f"SF_STATUS {status:#010x} after a reset during a way change"
        start_traffic(bench, 40)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 30000, "traffic")


@pyuvm.test()
class ResetDuringDisconnect(RegisterTest):
    """Reset while RN-F 2 drains and its clean-up sweep runs; it reconnects after the reset."""

    async def body(self, bench):
        for n in range(8):
            await bench.op(2, Req.READ_SHARED, 0x5400 + n)
            bench.rnf[2].silent_drop(0x5400 + n)
        bench.disconnect_node(2)
        await bench.wait_for(lambda: not bench.rnf[2].syscoreq, 100, "RN-F 2 to lower SYSCOREQ")
        await bench.cycles(3)
        await bench.reset(2)
        bench.reconnect_node(2)
        await bench.wait_connected()
        since = bench.cycle
        for n in range(8):
            await bench.op(3, Req.READ_UNIQUE, 0x5400 + n)
        assert not [e for e in bench.rnf[2].snoop_log if e[0] >= since], "RN-F 2 snooped for a line lost at reset"


@pyuvm.test()
class ResetUnderBackpressureDuringChanges(RegisterTest):
    """Reset one edge long at several points of a shrink and a disconnect under stalled traffic.

    Every port and the APB port are used in the first cycle after each reset,
    and traffic then runs to its end at 16 ways."""

    async def body(self, bench):
        regs = bench.regs
        h = regs.h
        for number, offset in enumerate((0, 5, 17, 43, 90)):
            bench.set_backpressure(send=0.3, credit=0.4, credit_limit=3)
            start_traffic(bench, 300)
            await bench.cycles(150)
            await bench.apb.write_ok(regs.offset("SF_WAY_CTRL"), 2 << h["KH_SF_WAYS_SHIFT"])
            bench.disconnect_node(3)
            await bench.cycles(offset)
            stop_traffic(bench)
            bench.rnf[3].saved_workload = None
            await first_cycle_accesses(bench, cycles=1)
            bench.reconnect_node(3)
            await bench.wait_connected()
            bench.regs, bench.apb = attach_registers(bench)
            status = await bench.apb.read_ok(regs.offset("SF_STATUS"))
            if regs.field(status, "KH_SF_STATUS_WAYS") != 0 or status & h["KH_SF_WAY_BUSY"]:
                bench.errors.error(f"reset {offset} cycles into the shrink: SF_STATUS {status:#010x}")
            start_traffic(bench, 30)
            await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 30000,
                                 f"traffic after reset {number}")
            stop_traffic(bench)
            await bench.drain(20000)
        bench.set_backpressure()
