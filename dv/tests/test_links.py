# =============================================================================
# test_links.py  Link deactivation, reactivation and credit rules
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.errlog import sn_node
from khtb.flits import NODE_HN, NUM_RN, NUM_SNF, Dat, DatFlit, ErrKind, Req, Rsp, RspFlit
from khtb.link import RUN, STOP
from khtb.nodes import Txn
from khtb.workload import CpuWorkload, IoWorkload

LINES = [0x3000 + n for n in range(24)]


class LinkToggler:
    """Takes one partner transmit link down and up again, port after port."""

    def __init__(self, bench, period=50, down_for=20):
        self.bench = bench
        self.period = period
        self.down_for = down_for
        self.port = 0
        self.down_at = None
        self.links = bench.rn_links + bench.sn_links

    def __call__(self, cycle):
        link = self.links[self.port]
        if self.down_at is None:
            if cycle % self.period == 0 and link.tx_state == RUN:
                link.want_active = False
                self.down_at = cycle
        elif cycle - self.down_at >= self.down_for and link.tx_state == STOP:
            link.want_active = True
            self.down_at = None
            self.port = (self.port + 1) % len(self.links)


@pyuvm.test()
class DeactivateUnderTraffic(KhTest):
    seed = 11

    async def body(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        toggler = LinkToggler(bench)
        bench.hooks.append(toggler)
        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(LINES, 0.25, 80)
        for rni in bench.rni:
            rni.workload = IoWorkload(LINES, 0.2, 40)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 40000, "traffic")
        await bench.drain(20000)
        bench.hooks.remove(toggler)
        for link in toggler.links:
            link.want_active = True
        await bench.wait_for(lambda: all(l.tx_state == RUN for l in toggler.links), 200, "links back in RUN")
        cycled = sum(1 for link in toggler.links if link.deactivations)
        self.bench.log.info(f"links_cycled={cycled}")
        assert cycled >= 6, f"only {cycled} links went through DEACTIVATE and STOP"


@pyuvm.test()
class ReactivateThenRequest(KhTest):
    """Every RN link goes down and up, then carries a request at once."""

    async def body(self, bench):
        for port in range(NUM_RN):
            link = bench.rn_links[port]
            link.want_active = False
            await bench.wait_for(lambda: link.tx_state == STOP, 100, f"RN {port} link to reach STOP")
            assert all(ch.credits == 0 for ch in link.tx.values())
            link.want_active = True
            await bench.wait_for(lambda: link.tx_state == RUN, 20, f"RN {port} link to reach RUN")
            txn = await bench.op(port, Req.READ_NO_SNP, 0x100_0100 + port)
            assert txn.resp_err == 0
        for k in range(NUM_SNF):
            link = bench.sn_links[k]
            link.want_active = False
            await bench.wait_for(lambda: link.tx_state == STOP, 100, f"SN-F {k} link to reach STOP")
            link.want_active = True
        await bench.op(0, Req.READ_SHARED, 0x3100)
        await bench.op(1, Req.READ_SHARED, 0x3101)


@pyuvm.test()
class FlitWithoutCredit(KhTest):
    """Flits sent with no credit are dropped, logged and answered by nothing."""

    async def body(self, bench):
        rni = bench.rni[1]
        link = bench.rn_links[rni.port]
        dropped = Txn(Req.READ_NO_SNP, 0x4000_0000)
        event = bench.errlog.expect(ErrKind.NO_CREDIT, rni.port, addr=dropped.addr,
                                    what="REQ flit without credit")
        link.want_active = False
        await bench.wait_for(lambda: link.tx_state == STOP, 100, "the link to stop")
        rni.submit(dropped)
        link.tx["req"].force_no_credit = 1
        link.want_active = True
        await bench.wait_for(lambda: link.tx["req"].force_no_credit == 0, 100, "the flit without credit")
        await bench.cycles(300)
        assert not dropped.done, "a flit sent without a credit was served"
        assert event.met, "the dropped flit was not logged"
        del rni.outstanding[dropped.txn_id]
        bench.model.request_done((rni.port, dropped.uid))
        txn = await bench.op(rni.port, Req.READ_NO_SNP, 0x100_0200)
        assert txn.resp_err == 0

        # RSP and DAT flits that would be stray are dropped for the missing credit alone
        cases = (
            (bench.rn_links[2], 2, "dat", DatFlit(src_id=2, tgt_id=NODE_HN, opcode=Dat.NCB_WR_DATA,
                                                  txn_id=9, be=0xFFFFFFFF)),
            (bench.rn_links[4], 4, "rsp", RspFlit(src_id=4, tgt_id=NODE_HN, opcode=Rsp.COMP_ACK, txn_id=3)),
            (bench.sn_links[0], sn_node(0), "rsp", RspFlit(src_id=sn_node(0), tgt_id=NODE_HN,
                                                            opcode=Rsp.COMP, txn_id=12)),
            (bench.sn_links[1], sn_node(1), "dat", DatFlit(src_id=sn_node(1), tgt_id=NODE_HN,
                                                            opcode=Dat.COMP_DATA, txn_id=7, be=0xFFFFFFFF)),
        )
        for link, node, channel, flit in cases:
            link.want_active = False
            await bench.wait_for(lambda: link.tx_state == STOP, 100, f"{link.name} to stop")
            event = bench.errlog.expect(ErrKind.NO_CREDIT, node, what=f"{link.name} {flit.op_name()}")
            link.tx[channel].force_no_credit = 1
            link.send(channel, flit, bench.cycle)
            link.want_active = True
            await bench.wait_for(lambda: link.tx[channel].force_no_credit == 0, 100, "the flit without credit")
            await bench.wait_events(event)
        await bench.cycles(50)
        txn = await bench.op(2, Req.READ_SHARED, 0x3300)
        txn = await bench.op(4, Req.READ_SHARED, 0x3300)
        for line in (0x100_0210, 0x100_0211):
            await bench.op(9, Req.WRITE_NO_SNP_FULL, line)
            txn = await bench.op(9, Req.READ_NO_SNP, line)
            assert txn.resp_err == 0


class DropOnCredit:
    """Lowers a partner's link request in the cycle a credit of the channel arrives."""

    def __init__(self, bench, port, signal):
        self.bench = bench
        self.port = port
        self.signal = signal
        self.armed = True
        self.cycle = None

    def __call__(self, cycle):
        if self.armed and (self.bench.ctrl_now.get(self.signal, 0) >> self.port) & 1:
            self.bench.rn_links[self.port].want_active = False
            self.armed = False
            self.cycle = cycle


@pyuvm.test()
class DeactivateAsCreditArrives(KhTest):
    """The request falls in the cycle a credit arrives, and that credit is then returned."""

    async def body(self, bench):
        cases = (
            (9, "o_rn_rxreq_lcrdv", Req.READ_NO_SNP),
            (2, "o_rn_rxreq_lcrdv", Req.READ_SHARED),
            (3, "o_rn_rxrsp_lcrdv", Req.READ_SHARED),
            (10, "o_rn_rxdat_lcrdv", Req.WRITE_NO_SNP_FULL),
        )
        for number, (port, signal, opcode) in enumerate(cases):
            link = bench.rn_links[port]
            line = (0x100_0700 if opcode in (Req.READ_NO_SNP, Req.WRITE_NO_SNP_FULL) else 0x3200) + number
            hook = DropOnCredit(bench, port, signal)
            bench.hooks.append(hook)
            txn = await bench.op(port, opcode, line)
            await bench.wait_for(lambda: link.tx_state == STOP and link.deactivations, 200,
                                 f"port {port} link to stop after a credit on {signal}")
            bench.hooks.remove(hook)
            assert hook.cycle is not None, f"no credit on {signal} was seen"
            bench.log.info(f"port {port}: request lowered with a credit on {signal} in cycle {hook.cycle}")
            link.want_active = True
            await bench.wait_for(lambda: link.tx_state == RUN, 50, f"port {port} link to run")
            link.deactivations = 0
            txn = await bench.op(port, opcode, line)
            assert txn.resp_err == 0
