# =============================================================================
# test_random_init.py  Traffic after a start from random register values
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Req
from khtb.workload import CpuWorkload, IoWorkload

LINES = [0x6000 + n for n in range(16)]


@pyuvm.test()
class RandomStartTraffic(KhTest):
    """Nothing may depend on flops starting at zero; reset alone sets the state."""

    async def body(self, bench):
        txn = await bench.op(8, Req.READ_NO_SNP, 0x100_0400)
        assert txn.resp_err == 0
        await bench.make_state(0, LINES[0], CState.UD)
        txn = await bench.op(1, Req.READ_SHARED, LINES[0])
        assert txn.resp_state == CState.SC
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(LINES, 0.3, 40)
        for rni in bench.rni:
            rni.workload = IoWorkload(LINES, 0.2, 20)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 20000, "traffic")
