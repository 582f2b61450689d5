# =============================================================================
# test_protocol.py  Bad requests and protocol errors at the ports
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Err, Req
from khtb.nodes import Txn

NS_LINE = 0x100_0500
LINE = 0x7000


async def expect_bad(bench, port, opcode, line, **options):
    node = bench.rn[port]
    offset = options.pop("offset", 0)
    txn = Txn(opcode, (line << 6) | offset, expect_bad=True, **options)
    writes = sum(sn.writes_total for sn in bench.sn)
    reads = sum(sn.reads_total for sn in bench.sn)
    await bench.run_txn(node, txn, 1000)
    assert txn.bad and txn.resp_err == Err.NDERR, f"{opcode.name} {options} was not rejected with NDERR"
    await bench.cycles(20)
    assert sum(sn.writes_total for sn in bench.sn) == writes, "a bad request reached memory"
    assert sum(sn.reads_total for sn in bench.sn) == reads, "a bad request reached memory"
    return txn


@pyuvm.test()
class BadRequests(KhTest):
    async def body(self, bench):
        # Opcode codes above the last atomic
        for code in (23, 31):
            await expect_bad(bench, 0, Req.READ_NO_SNP, NS_LINE, fields={"opcode": code})
        # RN-F opcodes from an RN-I port
        for opcode in (Req.READ_SHARED, Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.EVICT,
                       Req.WRITE_BACK_FULL, Req.MAKE_UNIQUE):
            await expect_bad(bench, 8, opcode, LINE, fields={"exp_comp_ack": 0})
        # snoopable disagreeing with the opcode
        await expect_bad(bench, 9, Req.READ_NO_SNP, NS_LINE, snoopable=True)
        await expect_bad(bench, 2, Req.READ_SHARED, LINE + 1, snoopable=False)
        # Size and alignment
        await expect_bad(bench, 3, Req.READ_SHARED, LINE + 2, size=5)
        await expect_bad(bench, 3, Req.READ_SHARED, LINE + 2, offset=0x20)
        await expect_bad(bench, 10, Req.READ_NO_SNP, NS_LINE, size=7)
        await expect_bad(bench, 10, Req.READ_NO_SNP, NS_LINE, size=3, offset=4)
        await expect_bad(bench, 11, Req.WRITE_NO_SNP_FULL, NS_LINE, size=5)
        await expect_bad(bench, 11, Req.WRITE_UNIQUE_PTL, LINE + 3, size=2, offset=2)
        # Atomics are rejected until the atomic unit is built
        await expect_bad(bench, 8, Req.ATOMIC_LOAD, LINE + 4, size=3)
        # Good requests still work afterwards
        txn = await bench.op(4, Req.READ_SHARED, LINE + 5)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class NoCreditResend(KhTest):
    """allow_retry clear without a granted credit is completed with NDERR."""

    async def body(self, bench):
        await expect_bad(bench, 8, Req.READ_NO_SNP, NS_LINE, allow_retry=0)
        await expect_bad(bench, 1, Req.READ_SHARED, LINE + 8, allow_retry=0, pcrd_type=1)
        txn = await bench.op(1, Req.READ_SHARED, LINE + 8)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class MissingCompAck(KhTest):
    """A ReadShared without exp_comp_ack completes and releases without CompAck."""

    async def body(self, bench):
        line = LINE + 0x10
        txn = await bench.op(0, Req.READ_SHARED, line, exp_comp_ack=False)
        assert txn.resp_state == CState.UC
        txn = await bench.op(1, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC
        txn = await bench.op(8, Req.READ_ONCE, line + 1, exp_comp_ack=True)
        txn = await bench.op(2, Req.READ_UNIQUE, line + 1)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class SnSlotReuse(KhTest):
    """An SN-F write slot is reused only after its data has been sent."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.write_resp = "combined"
        for n in range(40):
            port = 8 + n % 4
            opcode = Req.WRITE_NO_SNP_FULL if n % 2 == 0 else Req.READ_NO_SNP
            bench.rn[port].submit(Txn(opcode, (NS_LINE + 0x10 + n) << 6))
        await bench.drain(5000)
