# =============================================================================
# test_cover_excl.py  Exclusive loads of every honoured read type
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import Err, Req
from khtb.nodes import Txn

BASE = 0x48_0000
LOADS = (Req.READ_CLEAN, Req.READ_SHARED, Req.READ_NOT_SHARED_DIRTY)


def excl(op, line, lp):
    return Txn(op, line << 6, fields={"excl": 1, "lp_id": lp})


@pyuvm.test()
class ExclusiveLoadEveryRead(KhTest):
    """ReadClean, ReadShared and ReadNotSharedDirty with excl set return EXOK,
    on an uncached line and on a line another RN-F holds dirty."""

    async def body(self, bench):
        for index, op in enumerate(LOADS):
            line = BASE + 2 * index
            read = await bench.run_txn(bench.rn[0], excl(op, line, index))
            assert read.resp_err == Err.EXOK, f"exclusive {op.name} of an uncached line ended {read.resp_err.name}"

            dirty = line + 1
            await bench.op(1, Req.READ_UNIQUE, dirty)
            assert bench.rnf[1].store(dirty, bench.cycle)
            read = await bench.run_txn(bench.rn[2], excl(op, dirty, index))
            assert read.resp_err == Err.EXOK, f"exclusive {op.name} of a dirty line ended {read.resp_err.name}"
