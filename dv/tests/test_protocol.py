# =============================================================================
# test_protocol.py  Bad requests and protocol errors at the ports
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.errlog import sn_node
from khtb.flits import NODE_HN, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit, Snp
from khtb.nodes import Txn

NS_LINE = 0x100_0500
LINE = 0x7000


async def expect_bad(bench, port, opcode, line, kind=ErrKind.BAD_REQ, count=1, **options):
    node = bench.rn[port]
    offset = options.pop("offset", 0)
    addr = (line << 6) | offset
    txn = Txn(opcode, addr, expect_bad=True, **options)
    event = bench.errlog.expect(kind, port, addr, count, f"{opcode.name} {options}")
    writes = sum(sn.writes_total for sn in bench.sn)
    reads = sum(sn.reads_total for sn in bench.sn)
    await bench.run_txn(node, txn, 1000)
    assert txn.bad and txn.resp_err == Err.NDERR, f"{opcode.name} {options} was not rejected with NDERR"
    await bench.wait_events(event)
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
        # Atomics with an illegal size, alignment or snoopable value
        await expect_bad(bench, 9, Req.ATOMIC_SWAP, LINE + 4, size=3, snoopable=False)
        await expect_bad(bench, 8, Req.ATOMIC_LOAD, LINE + 4, size=4)
        await expect_bad(bench, 9, Req.ATOMIC_STORE, LINE + 4, size=3, offset=4)
        await expect_bad(bench, 10, Req.ATOMIC_COMPARE, LINE + 4, size=0)
        await expect_bad(bench, 11, Req.ATOMIC_SWAP, LINE + 4, size=6)
        await expect_bad(bench, 8, Req.ATOMIC_COMPARE, LINE + 4, size=4, offset=4)
        # Good requests still work afterwards
        txn = await bench.op(4, Req.READ_SHARED, LINE + 5)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class NoCreditResend(KhTest):
    """allow_retry clear without a granted credit is completed with NDERR."""

    async def body(self, bench):
        await expect_bad(bench, 8, Req.READ_NO_SNP, NS_LINE, ErrKind.NO_PCRD, allow_retry=0)
        await expect_bad(bench, 1, Req.READ_SHARED, LINE + 8, ErrKind.NO_PCRD, allow_retry=0,
                         pcrd_type=1)
        txn = await bench.op(1, Req.READ_SHARED, LINE + 8)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class MissingCompAck(KhTest):
    """A ReadShared without exp_comp_ack completes and releases without CompAck."""

    async def body(self, bench):
        line = LINE + 0x10
        event = bench.errlog.expect(ErrKind.NO_COMP_ACK, 0, line << 6, what="ReadShared")
        txn = await bench.op(0, Req.READ_SHARED, line, exp_comp_ack=False)
        assert txn.resp_state == CState.UC
        await bench.wait_events(event)
        txn = await bench.op(1, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC
        txn = await bench.op(8, Req.READ_ONCE, line + 1, exp_comp_ack=True)
        txn = await bench.op(2, Req.READ_UNIQUE, line + 1)
        assert txn.resp_state == CState.UC

        # Dataless upgrade without CompAck, then a snoop of the new owner
        await bench.make_state(4, line + 2, CState.UC)
        await bench.make_state(3, line + 2, CState.SC)
        event = bench.errlog.expect(ErrKind.NO_COMP_ACK, 3, (line + 2) << 6, what="MakeUnique")
        txn = await bench.op(3, Req.MAKE_UNIQUE, line + 2, exp_comp_ack=False)
        assert txn.resp_state == CState.UC
        await bench.wait_events(event)
        assert bench.snoops_to(4, line + 2)[-1] == Snp.MAKE_INVALID
        txn = await bench.op(4, Req.READ_SHARED, line + 2)
        assert txn.resp_state == CState.SC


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


# -----------------------------------------------------------------------------
# SrcID mismatch and stray flits
# -----------------------------------------------------------------------------

def stray_rsp(port, txn_id, opcode):
    return RspFlit(src_id=port, tgt_id=NODE_HN, txn_id=txn_id, opcode=opcode)


def stray_dat(port, txn_id, opcode, beat=0):
    return DatFlit(src_id=port, tgt_id=NODE_HN, txn_id=txn_id, opcode=opcode, data_id=beat,
                   be=0xFFFFFFFF, data=0x5A5A << (beat * 16))


@pyuvm.test()
class SrcIdMismatch(KhTest):
    """Flits carrying another node's src_id are logged and used as the port's own."""

    async def body(self, bench):
        log = bench.errlog

        # REQ from an RN-I and an RN-F
        event = log.expect(ErrKind.SRC_ID, 8, addr=(NS_LINE + 0x20) << 6, what="ReadNoSnp REQ")
        txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE + 0x20, fields={"src_id": 3})
        assert txn.resp_err == Err.OK
        await bench.wait_events(event)
        event = log.expect(ErrKind.SRC_ID, 2, addr=(LINE + 0x20) << 6, what="ReadShared REQ")
        txn = await bench.op(2, Req.READ_SHARED, LINE + 0x20, fields={"src_id": 5})
        assert txn.resp_state == CState.UC
        await bench.wait_events(event)

        # CompAck: the line is released only if the ack is taken from port 4
        line = LINE + 0x21
        event = log.expect(ErrKind.SRC_ID, 4, what="CompAck")
        txn = await bench.op(4, Req.READ_SHARED, line, send_comp_ack=False)
        bench.rn_links[4].send("rsp", stray_rsp(9, txn.dbid, Rsp.COMP_ACK), bench.cycle)
        await bench.wait_events(event)
        txn = await bench.op(5, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC

        # Write data, one event per beat
        event = log.expect(ErrKind.SRC_ID, 9, count=2, what="NCBWrData")
        await bench.op(9, Req.WRITE_NO_SNP_FULL, NS_LINE + 0x21, dat_fields={"src_id": 0})
        await bench.wait_events(event)

        # Snoop responses with and without data
        line = LINE + 0x22
        await bench.make_state(6, line, CState.UD)
        bench.rnf[6].snoop_plan[line] = {"choice": (1, CState.I, 1), "fields": {"src_id": 1}}
        event = log.expect(ErrKind.SRC_ID, 6, count=2, what="SnpRespData")
        txn = await bench.op(7, Req.READ_UNIQUE, line)
        assert txn.resp_state == CState.UD
        await bench.wait_events(event)
        line = LINE + 0x23
        await bench.make_state(7, line, CState.UC)
        bench.rnf[7].snoop_plan[line] = {"choice": (0, CState.SC, 0), "fields": {"src_id": 11}}
        event = log.expect(ErrKind.SRC_ID, 7, what="SnpResp")
        txn = await bench.op(0, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC
        await bench.wait_events(event)

        # SN-F read data and write response
        for k in range(2):
            line = NS_LINE + 0x30 + k
            sn = bench.sn[bench.sn_of(line)]
            node = sn_node(sn.index)
            sn.fields = {"src_id": 8}
            sn.write_resp = "combined"
            event = log.expect(ErrKind.SRC_ID, node, count=2, what=f"SN-F {sn.index} CompData")
            await bench.op(10, Req.READ_NO_SNP, line)
            await bench.wait_events(event)
            event = log.expect(ErrKind.SRC_ID, node, what=f"SN-F {sn.index} CompDBIDResp")
            await bench.op(10, Req.WRITE_NO_SNP_FULL, line)
            await bench.wait_events(event)
            sn.fields = {}
            sn.write_resp = "random"
            await bench.op(11, Req.READ_NO_SNP, line)


@pyuvm.test()
class StrayResponses(KhTest):
    """CompAck and snoop responses that name no transaction are dropped and logged.

    RN-I ports are never snooped, so their snoop responses are stray whatever
    TxnID they carry.
    """

    async def body(self, bench):
        log = bench.errlog
        cases = (
            (0, 5, Rsp.COMP_ACK),
            (1, 200, Rsp.COMP_ACK),
            (2, 7, Rsp.SNP_RESP),
            (3, bench.num_trk + 3, Rsp.SNP_RESP),
            (9, 4, Rsp.COMP_ACK),
            (10, 6, Rsp.SNP_RESP),
            (11, bench.num_trk, Rsp.SNP_RESP_FWDED),
        )
        for port, txn_id, opcode in cases:
            event = log.expect(ErrKind.STRAY_RSP, port, what=f"{opcode.name} txn_id {txn_id}")
            bench.rn_links[port].send("rsp", stray_rsp(port, txn_id, opcode), bench.cycle)
            await bench.wait_events(event)

        # A CompAck sent twice: the second names a released entry
        line = LINE + 0x30
        event = log.expect(ErrKind.STRAY_RSP, 1, what="second CompAck")
        txn = await bench.op(1, Req.READ_SHARED, line)
        await bench.cycles(30)
        bench.rn_links[1].send("rsp", stray_rsp(1, txn.dbid, Rsp.COMP_ACK), bench.cycle)
        await bench.wait_events(event)

        # Ports still work and the lines are not disturbed
        txn = await bench.op(2, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC
        txn = await bench.op(9, Req.READ_NO_SNP, NS_LINE + 0x40)
        assert txn.resp_err == Err.OK


@pyuvm.test()
class StrayData(KhTest):
    """Write data and snoop data that name no transaction are dropped, one event a flit."""

    async def body(self, bench):
        log = bench.errlog
        event = log.expect(ErrKind.STRAY_DAT, 10, what="one NCBWrData beat")
        bench.rn_links[10].send("dat", stray_dat(10, 9, Dat.NCB_WR_DATA), bench.cycle)
        await bench.wait_events(event)

        event = log.expect(ErrKind.STRAY_DAT, 2, count=2, what="SnpRespData, two beats")
        for beat in (0, 1):
            bench.rn_links[2].send("dat", stray_dat(2, 11, Dat.SNP_RESP_DATA, beat), bench.cycle)
        await bench.wait_events(event)

        event = log.expect(ErrKind.STRAY_DAT, 5, count=2, what="CBWrData, two beats")
        for beat in (0, 1):
            bench.rn_links[5].send("dat", stray_dat(5, bench.num_trk + 1, Dat.CB_WR_DATA, beat),
                                   bench.cycle)
        await bench.wait_events(event)

        # Extra beats after a write: its data has already been taken
        event = log.expect(ErrKind.STRAY_DAT, 11, what="beat after the write finished")
        txn = await bench.op(11, Req.WRITE_NO_SNP_FULL, NS_LINE + 0x50)
        await bench.settle()
        bench.rn_links[11].send("dat", stray_dat(11, txn.dbid, Dat.NCB_WR_DATA), bench.cycle)
        await bench.wait_events(event)

        txn = await bench.op(11, Req.WRITE_NO_SNP_FULL, NS_LINE + 0x51)
        txn = await bench.op(10, Req.READ_NO_SNP, NS_LINE + 0x51)
        assert txn.resp_err == Err.OK
        txn = await bench.op(2, Req.READ_SHARED, LINE + 0x40)
        assert txn.resp_state == CState.UC


@pyuvm.test()
class SnStrayFlits(KhTest):
    """Responses and data from an SN-F that name no slot in use."""

    async def body(self, bench):
        log = bench.errlog
        cases = (
            (0, "rsp", RspFlit(opcode=Rsp.COMP, txn_id=17, dbid=3)),
            (1, "rsp", RspFlit(opcode=Rsp.DBID_RESP, txn_id=3, dbid=9)),
            (1, "rsp", RspFlit(opcode=Rsp.COMP_DBID_RESP, txn_id=31, dbid=2)),
            (0, "dat", DatFlit(opcode=Dat.COMP_DATA, txn_id=20, be=0xFFFFFFFF, data=0x77)),
        )
        for k, channel, flit in cases:
            node = sn_node(k)
            flit.src_id = node
            flit.tgt_id = NODE_HN
            kind = ErrKind.STRAY_RSP if channel == "rsp" else ErrKind.STRAY_DAT
            event = log.expect(kind, node, what=f"SN-F {k} {flit.op_name()}")
            bench.sn_links[k].send(channel, flit, bench.cycle)
            await bench.wait_events(event)

        # Both beats of a read repeated after it finished
        line = NS_LINE + 0x60
        sn = bench.sn[bench.sn_of(line)]
        await bench.op(8, Req.READ_NO_SNP, line)
        event = log.expect(ErrKind.STRAY_DAT, sn_node(sn.index), count=2, what="read beats repeated")
        for beat in (0, 1):
            bench.sn_links[sn.index].send("dat", DatFlit(src_id=sn_node(sn.index), tgt_id=NODE_HN,
                                                         opcode=Dat.COMP_DATA, txn_id=sn.last_read_slot,
                                                         data_id=beat, be=0xFFFFFFFF), bench.cycle)
        await bench.wait_events(event)

        for k in range(2):
            txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE + 0x61 + k)
            assert txn.resp_err == Err.OK
            await bench.op(9, Req.WRITE_NO_SNP_FULL, NS_LINE + 0x61 + k)
        txn = await bench.op(3, Req.READ_SHARED, LINE + 0x50)
        assert txn.resp_state == CState.UC
