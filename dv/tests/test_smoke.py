# =============================================================================
# test_smoke.py  One ReadNoSnp and one WriteNoSnp through the top
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import Req
from khtb.nodes import Txn

NON_SNOOPABLE_BASE = 0x4000_0000


@pyuvm.test(timeout_time=2, timeout_unit="ms")
class SmokeReadWrite(KhTest):
    async def body(self, bench):
        rni = bench.rni[0]
        addr = NON_SNOOPABLE_BASE + 0x1C0

        read = await bench.run_txn(rni, Txn(Req.READ_NO_SNP, addr))
        expected, _ = bench.sn[bench.sn_of(addr >> 6)].line_value(addr >> 6)
        assert read.data == expected, "ReadNoSnp returned the wrong line"

        write = await bench.run_txn(rni, Txn(Req.WRITE_NO_SNP_FULL, addr))
        stored, _ = bench.sn[bench.sn_of(addr >> 6)].line_value(addr >> 6)
        assert stored == write.write_data, "WriteNoSnpFull did not reach memory"

        again = await bench.run_txn(rni, Txn(Req.READ_NO_SNP, addr))
        assert again.data == write.write_data, "ReadNoSnp after the write returned stale data"
