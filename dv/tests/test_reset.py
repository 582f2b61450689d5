# =============================================================================
# test_reset.py  Reset in mid-traffic and the first cycle after it
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Req
from khtb.link import STOP
from khtb.nodes import Txn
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
