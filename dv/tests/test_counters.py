# =============================================================================
# test_counters.py  Event counters against the testbench's own counts
# =============================================================================

import pyuvm

from khtb.counting import CounterWindow, wait_idle_enables
from khtb.regtest import RegisterTest
from khtb.workload import CpuWorkload, IoWorkload, StreamReads

LINES = [0xA000 + n for n in range(48)]


def traffic(bench, count):
    for rnf in bench.rnf:
        rnf.workload = CpuWorkload(LINES, 0.3, count)
    for rni in bench.rni:
        rni.workload = IoWorkload(LINES, 0.2, count // 2)


@pyuvm.test()
class CountersMatchTraffic(RegisterTest):
    """CNT_REQ, CNT_RETRY, CNT_SNP, CNT_SF_CE, CNT_CG_* and CNT_CYCLES over random traffic."""

    async def body(self, bench):
        regs = bench.regs
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        await wait_idle_enables(bench)
        window = CounterWindow(bench)
        await window.start()
        traffic(bench, 120)
        await bench.drain(40000)
        await wait_idle_enables(bench)
        await window.stop()
        values = await window.compare("random traffic")
        assert bench.events["snp"] > 0 and bench.events["req"] > 0, "traffic sent no request or snoop"

        # Stopped counters hold through more traffic
        traffic(bench, 30)
        await bench.drain(20000)
        await wait_idle_enables(bench)
        again = await window.read()
        for name, value in values.items():
            if again[name] != value:
                bench.errors.error(f"{name} moved from {value} to {again[name]} with CNT_CTRL.ENABLE clear")

        # CLEAR zeroes every counter and reads as 0
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs.h["KH_CNT_CLEAR"])
        ctrl = await bench.apb.read_ok(regs.offset("CNT_CTRL"))
        if ctrl != 0:
            bench.errors.error(f"CNT_CTRL reads {ctrl:#x} after a CLEAR write with ENABLE clear")
        cleared = await window.read()
        for name, value in cleared.items():
            if value:
                bench.errors.error(f"{name} reads {value} after CNT_CTRL.CLEAR")
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs["CNT_CTRL"].reset)


@pyuvm.test()
class RetryCounted(RegisterTest):
    """Reads beyond the tracker's size: RetryAcks and credited resends counted once each."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.latency = 150
        await wait_idle_enables(bench)
        window = CounterWindow(bench)
        await window.start()
        outstanding = max(16, bench.num_trk // 4 + 2)
        for port, rnf in enumerate(bench.rnf):
            rnf.max_outstanding = outstanding
            rnf.workload = StreamReads(0x30_0000 + port, 8, 60, capacity=64)
        await bench.drain(60000)
        await wait_idle_enables(bench)
        await window.stop()
        await window.compare("full tracker")
        assert bench.events["retry"] > 0, "the tracker never filled, so no RetryAck was counted"


@pyuvm.test()
class ClearInTraffic(RegisterTest):
    """CLEAR with ENABLE clear in mid-traffic leaves every counter at zero."""

    async def body(self, bench):
        regs = bench.regs
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        await wait_idle_enables(bench)
        window = CounterWindow(bench)
        await window.start()
        traffic(bench, 80)
        await bench.cycles(400)

        # Events of the write's own cycle and earlier are dropped, and none
        # are counted after it, so nothing may reach a counter from here on
        requests = bench.events["req"]
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs.h["KH_CNT_CLEAR"])
        await bench.drain(40000)
        await wait_idle_enables(bench)
        assert requests > 0 and bench.events["req"] > requests, "the CLEAR write did not fall in traffic"
        cleared = await window.read()
        for name, value in cleared.items():
            if value:
                bench.errors.error(f"{name} reads {value} after CLEAR in traffic")
        await bench.apb.write_ok(regs.offset("CNT_CTRL"), regs["CNT_CTRL"].reset)
