# =============================================================================
# test_errlog.py  Error log, error counts and interrupt over APB
# =============================================================================

import pyuvm

from khtb.errlog import IRQ_PROTOCOL, IRQ_SF_CORR, IRQ_SF_UNCORR, IRQ_SN_RESP_ERR, sn_node
from khtb.flits import NODE_HN, NUM_RN, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit
from khtb.link import STOP
from khtb.nodes import Txn
from khtb.regtest import RegisterTest, irq_level

NS_LINE = 0x100_0700
LINE = 0x9000
PRESENCE_0 = 1
TAG_0 = 9


def stray_rsp(node, txn_id=5):
    return RspFlit(src_id=node, tgt_id=NODE_HN, txn_id=txn_id, opcode=Rsp.COMP_ACK)


def stray_dat(node, txn_id=9, beat=0):
    return DatFlit(src_id=node, tgt_id=NODE_HN, txn_id=txn_id, opcode=Dat.NCB_WR_DATA, data_id=beat,
                   be=0xFFFFFFFF, data=0x1234 << beat)


async def settle_and_compare(bench, what, cycles=12):
    await bench.cycles(cycles)
    return await bench.errlog.compare_registers(bench.apb, bench.regs, what)


async def check_irq(bench, what):
    """o_irq is high exactly when a cause is set in both IRQ_STATUS and IRQ_ENABLE."""
    regs = bench.regs
    status = await bench.apb.read_ok(regs.offset("IRQ_STATUS"))
    enable = await bench.apb.read_ok(regs.offset("IRQ_ENABLE"))
    await bench.cycles(2)
    want = int(bool(status & enable))
    level = irq_level(bench)
    if level != want:
        bench.errors.error(f"o_irq is {level} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x} ({what})")
    return status


async def write_logged(bench, name, value, strb=0xF):
    result = await bench.apb.write_ok(bench.regs.offset(name), value, strb)
    return result.cycle


# -----------------------------------------------------------------------------
# First-error capture and the counts
# -----------------------------------------------------------------------------

@pyuvm.test()
class CaptureClearAndCount(RegisterTest):
    """ERR_FIRST keeps the first error until VALID is written 1; any write clears a count."""

    async def body(self, bench):
        log = bench.errlog
        regs = bench.regs
        valid = regs.h["KH_ERR_VALID"]
        await settle_and_compare(bench, "no error yet")

        event = log.expect(ErrKind.STRAY_RSP, 4, what="CompAck naming no transaction")
        bench.rn_links[4].send("rsp", stray_rsp(4), bench.cycle)
        await bench.wait_events(event)
        await settle_and_compare(bench, "one stray response")

        addr = NS_LINE << 6
        event = log.expect(ErrKind.BAD_REQ, 8, addr, what="ReadNoSnp of size 7")
        txn = await bench.op(8, Req.READ_NO_SNP, NS_LINE, size=7, expect_bad=True)
        assert txn.bad
        await bench.wait_events(event)
        await settle_and_compare(bench, "a bad request after the first error")

        # VALID is in byte lane 3, so neither of these clears the capture
        await write_logged(bench, "ERR_FIRST", valid, strb=0x7)
        await write_logged(bench, "ERR_FIRST", 0)
        await settle_and_compare(bench, "ERR_FIRST written without a 1 in VALID's lane")

        cycle = await write_logged(bench, "ERR_FIRST", valid)
        log.capture_cleared(cycle)
        first, _ = await settle_and_compare(bench, "capture cleared")
        assert not first & valid, f"ERR_FIRST {first:#010x} still valid after VALID was written 1"

        event = log.expect(ErrKind.STRAY_DAT, 10, what="NCBWrData naming no transaction")
        bench.rn_links[10].send("dat", stray_dat(10), bench.cycle)
        await bench.wait_events(event)
        await settle_and_compare(bench, "next error captured after the clear")

        # Any write with a strobe set clears a count, whatever its data
        await write_logged(bench, "ERR_COUNT[8]", 0, strb=0)
        await settle_and_compare(bench, "ERR_COUNT[8] written with no strobe")
        cycle = await write_logged(bench, "ERR_COUNT[7]", 0)
        log.count_cleared(7, cycle)
        cycle = await write_logged(bench, "ERR_COUNT[4]", 0x1234, strb=0x1)
        log.count_cleared(4, cycle)
        await settle_and_compare(bench, "counts of kinds 4 and 7 cleared")


# -----------------------------------------------------------------------------
# Errors of one kind in one cycle
# -----------------------------------------------------------------------------

@pyuvm.test()
class SameCycleCounted(RegisterTest):
    """Stray flits on every port in the same cycle are each counted."""

    async def body(self, bench):
        log = bench.errlog
        await bench.cycles(20)
        entries = []
        for port in range(NUM_RN):
            entries.append(log.expect(ErrKind.STRAY_RSP, port, what="same-cycle CompAck"))
            bench.rn_links[port].send("rsp", stray_rsp(port, 3), bench.cycle)
        for k in range(2):
            entries.append(log.expect(ErrKind.STRAY_RSP, sn_node(k), what="same-cycle SN-F Comp"))
            bench.sn_links[k].send("rsp", RspFlit(src_id=sn_node(k), tgt_id=NODE_HN, txn_id=200,
                                                  opcode=Rsp.COMP), bench.cycle)
        await bench.wait_events(entries)
        await settle_and_compare(bench, "14 stray responses in one cycle")

        entries = []
        for port in range(NUM_RN):
            entries.append(log.expect(ErrKind.STRAY_DAT, port, what="same-cycle data beat"))
            bench.rn_links[port].send("dat", stray_dat(port, 11), bench.cycle)
        await bench.wait_events(entries)
        await settle_and_compare(bench, "12 stray data beats in one cycle")
        cycles = [cycle for cycle, _, event in log.events if event.kind == ErrKind.STRAY_RSP]
        bench.log.info(f"stray response events raised over {len(set(cycles))} cycle(s)")


# -----------------------------------------------------------------------------
# Interrupt causes and o_irq
# -----------------------------------------------------------------------------

@pyuvm.test()
class InterruptCauses(RegisterTest):
    """Each cause sets its IRQ_STATUS bit whatever its enable; o_irq follows status and enable."""

    async def body(self, bench):
        log = bench.errlog
        regs = bench.regs
        reset_enable = regs["IRQ_ENABLE"].reset
        await check_irq(bench, "after reset")

        # Protocol error, not enabled at reset
        event = log.expect(ErrKind.STRAY_RSP, 6, what="stray CompAck")
        bench.rn_links[6].send("rsp", stray_rsp(6), bench.cycle)
        await bench.wait_events(event)
        await settle_and_compare(bench, "protocol error")
        await check_irq(bench, "PROTOCOL set, not enabled")
        await write_logged(bench, "IRQ_ENABLE", reset_enable | IRQ_PROTOCOL)
        await check_irq(bench, "PROTOCOL enabled")
        await write_logged(bench, "IRQ_STATUS", IRQ_PROTOCOL, strb=0x2)
        await write_logged(bench, "IRQ_STATUS", 0)
        await settle_and_compare(bench, "IRQ_STATUS written without a 1 in the PROTOCOL bit")
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_PROTOCOL)
        log.irq_cleared(IRQ_PROTOCOL, cycle)
        await settle_and_compare(bench, "PROTOCOL cleared")
        await check_irq(bench, "PROTOCOL cleared")

        # SN-F read error passed to the requester: not logged, but a cause
        line = NS_LINE + 4
        bench.sn[bench.sn_of(line)].read_err[line] = Err.DERR
        txn = await bench.op(9, Req.READ_NO_SNP, line)
        assert txn.resp_err == Err.DERR
        await settle_and_compare(bench, "SN-F read DERR")
        status = await bench.apb.read_ok(regs.offset("IRQ_STATUS"))
        assert status & IRQ_SN_RESP_ERR, \
            f"IRQ_STATUS {status:#x}: an SN-F read DERR passed to its requester set no SN_RESP_ERR"
        await check_irq(bench, "SN_RESP_ERR set and enabled")
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_SN_RESP_ERR)
        log.irq_cleared(IRQ_SN_RESP_ERR, cycle)
        await check_irq(bench, "SN_RESP_ERR cleared")

        # SN-F error on a speculative read whose data a dirty snoop replaced:
        # passed to nobody, still a cause
        line = LINE + 2
        await bench.make_state(0, line, CState.UD)
        bench.sn[bench.sn_of(line)].read_err[line] = Err.DERR
        txn = await bench.op(1, Req.READ_SHARED, line)
        assert txn.resp_err == Err.OK, f"{txn.resp_err} on data taken from the snoop"
        await settle_and_compare(bench, "SN-F DERR on discarded read data")
        status = await bench.apb.read_ok(regs.offset("IRQ_STATUS"))
        assert status & IRQ_SN_RESP_ERR, \
            f"IRQ_STATUS {status:#x}: an SN-F DERR on discarded data set no SN_RESP_ERR"
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_SN_RESP_ERR)
        log.irq_cleared(IRQ_SN_RESP_ERR, cycle)
        await check_irq(bench, "SN_RESP_ERR cleared after the discarded read")

        # SN-F write response error passed to the requester's Comp: not logged,
        # still a cause
        line = NS_LINE + 6
        bench.sn[bench.sn_of(line)].write_err[line] = Err.NDERR
        txn = await bench.op(9, Req.WRITE_NO_SNP_FULL, line)
        assert txn.resp_err == Err.NDERR, f"SN-F write NDERR returned as {txn.resp_err.name}"
        await settle_and_compare(bench, "SN-F write NDERR")
        status = await bench.apb.read_ok(regs.offset("IRQ_STATUS"))
        assert status & IRQ_SN_RESP_ERR, \
            f"IRQ_STATUS {status:#x}: an SN-F write NDERR passed to its requester set no SN_RESP_ERR"
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_SN_RESP_ERR)
        log.irq_cleared(IRQ_SN_RESP_ERR, cycle)
        await check_irq(bench, "SN_RESP_ERR cleared after the write")

        # Corrected SF error, not enabled at reset
        line = LINE
        await bench.make_state(0, line, CState.UC)
        await bench.sf_inject_entry_bits(bench.FLIP, line, [TAG_0])
        event = log.expect_lookup(ErrKind.SF_CORRECTED, line, (1, 16), "flipped tag bit")
        await bench.op(1, Req.READ_SHARED, line)
        await bench.wait_events(event)
        await settle_and_compare(bench, "corrected SF error")
        await check_irq(bench, "SF_CORR set, not enabled")
        await write_logged(bench, "IRQ_ENABLE", reset_enable | IRQ_SF_CORR)
        await check_irq(bench, "SF_CORR enabled")
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_SF_CORR)
        log.irq_cleared(IRQ_SF_CORR, cycle)
        await check_irq(bench, "SF_CORR cleared")

        # Uncorrectable SF error, enabled at reset, and its damaged-set record
        line = LINE + 1
        await bench.make_state(2, line, CState.UD)
        await bench.sf_inject_entry_bits(bench.FLIP, line, [PRESENCE_0 + 2, TAG_0])
        bench.model.damage(line)
        event = log.expect_lookup(ErrKind.SF_UNCORRECTED, line, (1, 16), "double-bit error")
        await bench.op(3, Req.READ_SHARED, line)
        await bench.wait_events(event)
        await settle_and_compare(bench, "uncorrectable SF error")
        await check_irq(bench, "SF_UNCORR set and enabled")
        bank = line & 3
        damaged = await bench.apb.read_ok(regs.offset("SF_DAMAGED"))
        used = (damaged >> regs.h["KH_SF_DAMAGED_USED_SHIFT"](bank)) & regs.h["KH_SF_DAMAGED_USED_MASK"]
        assert used == 1, f"SF_DAMAGED {damaged:#x}: bank {bank} holds {used} records after one damaged set"
        cycle = await write_logged(bench, "IRQ_STATUS", IRQ_SF_UNCORR | IRQ_SF_CORR)
        log.irq_cleared(IRQ_SF_UNCORR | IRQ_SF_CORR, cycle)
        await check_irq(bench, "every cause cleared")
        await write_logged(bench, "IRQ_ENABLE", reset_enable)


# -----------------------------------------------------------------------------
# Every logged kind counted
# -----------------------------------------------------------------------------

@pyuvm.test()
class EveryKindCounted(RegisterTest):
    """Missing credit, SrcID, missing PCrd, missing CompAck and SN-F write errors."""

    async def body(self, bench):
        log = bench.errlog

        # REQ flit without a credit
        rni = bench.rni[1]
        link = bench.rn_links[rni.port]
        dropped = Txn(Req.READ_NO_SNP, (NS_LINE + 0x10) << 6)
        event = log.expect(ErrKind.NO_CREDIT, rni.port, addr=dropped.addr, what="REQ without credit")
        link.want_active = False
        await bench.wait_for(lambda: link.tx_state == STOP, 100, "the link to stop")
        rni.submit(dropped)
        link.tx["req"].force_no_credit = 1
        link.want_active = True
        await bench.wait_for(lambda: link.tx["req"].force_no_credit == 0, 100, "the flit without credit")
        await bench.wait_events(event)
        await bench.cycles(100)
        del rni.outstanding[dropped.txn_id]
        bench.model.request_done((rni.port, dropped.uid))
        await settle_and_compare(bench, "flit without credit")

        # src_id of another node
        line = NS_LINE + 0x11
        event = log.expect(ErrKind.SRC_ID, 8, addr=line << 6, what="ReadNoSnp with src_id 3")
        await bench.op(8, Req.READ_NO_SNP, line, fields={"src_id": 3})
        await bench.wait_events(event)

        # allow_retry clear without a credit
        line = NS_LINE + 0x12
        event = log.expect(ErrKind.NO_PCRD, 10, line << 6, what="allow_retry clear")
        txn = await bench.op(10, Req.READ_NO_SNP, line, allow_retry=0, expect_bad=True)
        assert txn.bad
        await bench.wait_events(event)

        # Required CompAck not requested
        line = LINE + 0x10
        event = log.expect(ErrKind.NO_COMP_ACK, 5, line << 6, what="ReadShared without exp_comp_ack")
        await bench.op(5, Req.READ_SHARED, line, exp_comp_ack=False)
        await bench.wait_events(event)
        await settle_and_compare(bench, "SrcID, PCrd and CompAck errors")

        # SN-F error on a CopyBack write, logged because the requester is done
        line = LINE + 0x11
        bench.sn[bench.sn_of(line)].write_err[line] = Err.NDERR
        await bench.make_state(2, line, CState.UD)
        event = log.expect(ErrKind.SN_RESP, sn_node(bench.sn_of(line)), line << 6, what="WriteBackFull write")
        await bench.op(2, Req.WRITE_BACK_FULL, line)
        await bench.wait_events(event)
        await settle_and_compare(bench, "SN-F write error on a CopyBack")
