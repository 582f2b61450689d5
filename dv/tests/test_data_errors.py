# =============================================================================
# test_data_errors.py  Poison, DERR and SN-F response errors
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.errlog import sn_node
from khtb.flits import CState, Err, ErrKind, Req, Snp

NS_LINE = 0x100_0600
LINE = 0x7800


def poison_memory(bench, line, poison):
    sn = bench.sn[bench.sn_of(line)]
    data, _ = sn.line_value(line)
    sn.set_line(line, data, poison)
    hist = bench.oracle.history(line)
    hist.entries[0] = (0, data, poison)


@pyuvm.test()
class PoisonCarried(KhTest):
    async def body(self, bench):
        poison_memory(bench, NS_LINE, 0x5A)
        txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE)
        assert txn.poison == 0x5A, f"ReadNoSnp poison {txn.poison:#x}, memory holds 0x5a"

        poison_memory(bench, LINE, 0x81)
        txn = await bench.op(0, Req.READ_SHARED, LINE)
        assert txn.poison == 0x81 and bench.rnf[0].cache[LINE].poison == 0x81

        # Poisoned write data reaches memory per chunk
        txn = await bench.op(9, Req.WRITE_NO_SNP_FULL, NS_LINE + 1, poison=0x24)
        await bench.settle()
        assert bench.sn[bench.sn_of(NS_LINE + 1)].line_value(NS_LINE + 1)[1] == 0x24

        # A merge that overwrites a whole poisoned chunk clears it, a partial one keeps it
        line = LINE + 1
        poison_memory(bench, line, 0x03)
        await bench.op(10, Req.WRITE_UNIQUE_PTL, line, size=3, offset=0)
        await bench.op(10, Req.WRITE_UNIQUE_PTL, line, size=2, offset=8)
        await bench.settle()
        assert bench.sn[bench.sn_of(line)].line_value(line)[1] == 0x02

        # Dirty snoop data with poison merged under a partial write
        line = LINE + 2
        await bench.make_state(1, line, CState.UD)
        entry = bench.rnf[1].cache[line]
        entry.poison = 0x10
        bench.oracle.store(line, entry.data, 0x10, bench.cycle)
        await bench.op(11, Req.WRITE_UNIQUE_PTL, line, size=3, offset=0x30)
        await bench.settle()
        assert bench.sn[bench.sn_of(line)].line_value(line)[1] == 0x10


@pyuvm.test()
class DerrAndRespErr(KhTest):
    async def body(self, bench):
        sn = bench.sn[bench.sn_of(NS_LINE + 4)]
        sn.read_err[NS_LINE + 4] = Err.DERR
        txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE + 4)
        assert txn.resp_err == Err.DERR, f"DERR from the SN-F returned as {txn.resp_err.name}"

        line = LINE + 8
        bench.sn[bench.sn_of(line)].read_err[line] = Err.DERR
        txn = await bench.op(8, Req.READ_ONCE, line)
        assert txn.resp_err == Err.DERR

        sn = bench.sn[bench.sn_of(NS_LINE + 5)]
        sn.write_err[NS_LINE + 5] = Err.NDERR
        txn = await bench.op(9, Req.WRITE_NO_SNP_FULL, NS_LINE + 5)
        assert txn.resp_err == Err.NDERR, f"SN-F write NDERR returned as {txn.resp_err.name}"

        # A CopyBack write error is logged, the requester already has its completion
        line = LINE + 9
        bench.sn[bench.sn_of(line)].write_err[line] = Err.NDERR
        await bench.make_state(2, line, CState.UD)
        event = bench.errlog.expect(ErrKind.SN_RESP, sn_node(bench.sn_of(line)), line << 6,
                                    what="WriteBackFull memory write")
        txn = await bench.op(2, Req.WRITE_BACK_FULL, line)
        assert txn.resp_err == Err.OK
        await bench.wait_events(event)

        # The same for WriteCleanFull, which also completes before its memory write
        line = LINE + 10
        bench.sn[bench.sn_of(line)].write_err[line] = Err.DERR
        await bench.make_state(3, line, CState.UD)
        event = bench.errlog.expect(ErrKind.SN_RESP, sn_node(bench.sn_of(line)), line << 6,
                                    what="WriteCleanFull memory write")
        txn = await bench.op(3, Req.WRITE_CLEAN_FULL, line)
        assert txn.resp_err == Err.OK
        await bench.wait_events(event)


@pyuvm.test()
class BackInvalidationWriteError(KhTest):
    """A full set of dirty lines, one more allocation, and an SN-F error on the victim's write."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = [LINE + 0x20 + k * bench.sf_sets for k in range(17)]
        sn = bench.sn[bench.sn_of(lines[0])]
        for line in lines[:16]:
            await bench.make_state(0, line, CState.UD)
            sn.write_err[line] = Err.NDERR
        event = bench.errlog.expect(ErrKind.SN_RESP, sn_node(sn.index), [ln << 6 for ln in lines[:16]],
                                    what="back-invalidation write")
        txn = await bench.op(1, Req.READ_SHARED, lines[16])
        assert txn.resp_state == CState.UC and txn.resp_err == Err.OK
        await bench.wait_events(event, 2000)
        victims = [ln for ln in lines[:16] if ln not in bench.rnf[0].cache]
        assert len(victims) == 1, f"{len(victims)} lines of RN-F 0 were back-invalidated"
        assert bench.snoops_to(0, victims[0])[-1] == Snp.CLEAN_INVALID
        logged = [e.addr >> 6 for _, _, e in bench.errlog.events if e.kind == ErrKind.SN_RESP]
        assert logged == victims, f"SN-F error logged for lines {logged}, victim {victims}"
