# =============================================================================
# test_dct.py  Direct cache transfer from a single owner
# =============================================================================

import pyuvm

from khtb.directed import PreparedTest, grant_dat_credits, same_set, snoop_entries, spend_dat_credits
from khtb.env import KhTest
from khtb.flits import NODE_HN, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit, Snp, SnpFlit, beat_of
from khtb.nodes import Txn
from khtb.regtest import RegisterTest, attach_registers
from khtb.ways import wait_ways, write_ways

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
RNI = 8
LINE = 0x6000
NS_LINE = 0x100_0C00

FORWARD_OF = {Req.READ_ONCE: Snp.ONCE_FWD, Req.READ_CLEAN: Snp.NOT_SHARED_DIRTY_FWD,
              Req.READ_SHARED: Snp.NOT_SHARED_DIRTY_FWD,
              Req.READ_NOT_SHARED_DIRTY: Snp.NOT_SHARED_DIRTY_FWD, Req.READ_UNIQUE: Snp.UNIQUE_FWD}

# State the requester is given for each read and owner state
GIVEN = {Req.READ_ONCE: {UC: I, UD: I}, Req.READ_UNIQUE: {UC: UC, UD: UD}}


def memory_of(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)[0]


def given_state(op, owner_state):
    return GIVEN.get(op, {}).get(owner_state, SC)


# -----------------------------------------------------------------------------
# Forwards
# -----------------------------------------------------------------------------

@pyuvm.test()
class ForwardEachRead(KhTest):
    """Every read type from an RN-F, and ReadOnce from an RN-I, served by the owner."""

    async def body(self, bench):
        line = LINE
        cases = [(op, 1) for op in FORWARD_OF] + [(Req.READ_ONCE, RNI)]
        for op, requester in cases:
            for owner_state in (UC, UD):
                for choice in ("first", "last"):
                    line += 1
                    owner = bench.rnf[0]
                    owner.snoop_choice = choice
                    await bench.make_state(0, line, owner_state)
                    data = owner.cache[line].data
                    owner.snoop_plan[line] = {"forward": True}
                    txn = await bench.op(requester, op, line)
                    what = f"{op.name} from port {requester}, owner {owner_state.name} ({choice})"
                    assert bench.snoops_to(0, line) == [FORWARD_OF[op]], \
                        f"{what}: snoops {bench.snoops_to(0, line)}"
                    assert txn.forwarded_by == 0, f"{what}: CompData came from the home node"
                    assert txn.data == data, f"{what}: forwarded data differs from the owner's line"
                    want = given_state(op, owner_state)
                    assert txn.resp_state == want, f"{what}: given {txn.resp_state.name}, expected {want.name}"
                    assert txn.beats[0].pass_dirty == (want == UD), f"{what}: pass_dirty on the forward"
                    outcome = owner.snoop_log[-1][4]
                    if outcome["pass_dirty"]:
                        await bench.settle()
                        assert memory_of(bench, line) == data, f"{what}: passed-dirty data not in memory"
                    if op == Req.READ_UNIQUE:
                        assert owner.state_of(line) == I, f"{what}: owner kept the line"
        owner.snoop_choice = "random"


@pyuvm.test()
class OwnerDeclines(KhTest):
    """The owner answers without a forward, or no longer holds the line."""

    async def body(self, bench):
        line = LINE + 0x100
        owner = bench.rnf[2]
        for op in FORWARD_OF:
            for owner_state in (UC, UD):
                line += 1
                await bench.make_state(2, line, owner_state)
                data = owner.cache[line].data
                owner.snoop_plan[line] = {"forward": False}
                txn = await bench.op(3, op, line)
                what = f"{op.name}, owner {owner_state.name} declining"
                assert bench.snoops_to(2, line) == [FORWARD_OF[op]], what
                assert txn.forwarded_by is None, f"{what}: CompData came from the owner"
                assert txn.data == data, f"{what}: wrong line"

            # An owner that dropped its clean copy answers Resp I, and memory serves the read
            line += 1
            await bench.make_state(2, line, UC)
            assert owner.silent_drop(line)
            txn = await bench.op(3, op, line)
            assert bench.snoops_to(2, line) == [FORWARD_OF[op]]
            assert txn.forwarded_by is None and txn.data == memory_of(bench, line)
            expected = {Req.READ_ONCE: I, Req.READ_UNIQUE: UC}.get(op, SC)
            assert txn.resp_state == expected, f"{op.name} after a silent drop got {txn.resp_state.name}"


@pyuvm.test()
class CopyBackCrossesForward(KhTest):
    """The owner's WriteBackFull or WriteCleanFull meets the forwarding snoop."""

    async def body(self, bench):
        crossed = 0
        for n in range(16):
            line = LINE + 0x200 + n
            await bench.make_state(0, line, UD)
            copyback = Req.WRITE_BACK_FULL if n % 3 else Req.WRITE_CLEAN_FULL
            first = Txn(copyback, line << 6)
            second = Txn((Req.READ_UNIQUE, Req.READ_SHARED, Req.READ_ONCE)[n % 3], line << 6)
            bench.rnf[0].submit(first)
            await bench.cycles(n % 4)
            bench.rnf[1].submit(second)
            await bench.wait_for(lambda: first.done and second.done, 3000, "the crossing pair")
            snoops = bench.snoops_to(0, line)
            if snoops and first.cb_state == I:
                crossed += 1
                assert second.forwarded_by is None, "an owner with a CopyBack in flight forwarded"
        bench.log.info(f"dct_copybacks_crossed={crossed}")
        assert crossed > 0, "no CopyBack completed with data in state I after a forwarding snoop"


# -----------------------------------------------------------------------------
# Errors in forwarded data
# -----------------------------------------------------------------------------

@pyuvm.test()
class ForwardPoisonAndDerr(KhTest):
    async def body(self, bench):
        owner = bench.rnf[4]
        line = LINE + 0x300

        # Poisoned chunks travel with the forwarded beats
        for op in (Req.READ_SHARED, Req.READ_UNIQUE, Req.READ_ONCE):
            line += 1
            await bench.make_state(4, line, UD)
            entry = owner.cache[line]
            entry.poison = 0x81
            bench.oracle.store(line, entry.data, entry.poison, bench.cycle)
            owner.snoop_plan[line] = {"forward": True}
            txn = await bench.op(5, op, line)
            assert txn.forwarded_by == 4
            assert txn.poison == 0x81, f"{op.name}: poison {txn.poison:#x} after the forward"
            assert txn.resp_err == Err.OK

        # DERR on the forward reaches the requester as sent. The cases leave no
        # clean copy behind that differs from the poisoned one.
        derr_cases = ((Req.READ_UNIQUE, 5, UD, None), (Req.READ_SHARED, 5, UD, (1, I, 1, SC)),
                      (Req.READ_ONCE, RNI, UC, None))
        for op, requester, owner_state, choice in derr_cases:
            line += 1
            await bench.make_state(4, line, owner_state)
            owner.snoop_plan[line] = {"forward": True, "resp_err": Err.DERR}
            if choice:
                owner.snoop_plan[line]["choice"] = choice
            txn = await bench.op(requester, op, line, comp_err_ok=True)
            assert txn.forwarded_by == 4
            assert txn.resp_err == Err.DERR, f"{op.name}: forwarded DERR arrived as {txn.resp_err.name}"


# -----------------------------------------------------------------------------
# Requester withholding DAT credits
# -----------------------------------------------------------------------------

@pyuvm.test()
class RequesterHoldsCredits(PreparedTest):
    """Forwards to a requester that holds its DAT credits never stall the owner.

    RN-F 1 grants two DAT credits before each read, because a forward is
    chosen only while the requester has two free (section 6.8). It spends
    them on memory reads while the owner keeps the forwarded beats back, so
    the beats reach a forward FIFO with no credit to leave it."""

    def prepare(self, bench):
        self.held = bench.rn_links[1].rx["dat"]
        self.held.hold = True

    async def body(self, bench):
        owner = bench.rnf[0]
        owner.forward = 1.0
        base = LINE + 0x400
        lines = [base, base + 1]
        for line in lines:
            await bench.make_state(0, line, UD if line % 2 else UC)
        own_line = base + 0x40
        await bench.make_state(0, own_line, UD)
        other_line = base + 0x41
        await bench.make_state(0, other_line, UD)

        # Two forwards fill the requester's forward FIFO, their beats kept at the owner
        beats = {"go": False}
        reads = []
        for number, line in enumerate(lines):
            owner.snoop_plan[line] = {"forward": True, "fwd_hold": lambda cycle: beats["go"]}
            since = bench.cycle
            await grant_dat_credits(bench, 1, 2)
            op = Req.READ_UNIQUE if number % 2 else Req.READ_SHARED
            reads.append(bench.rnf[1].submit(Txn(op, line << 6)))
            await bench.wait_for(lambda: bench.snoops_to(0, line, since), 500, "the snoop of the read")
        forwarded = sum(1 for entry in owner.snoop_log if entry[2] in lines and entry[4].get("fwded"))
        seen = [(hex(entry[2]), entry[1].name) for entry in owner.snoop_log if entry[2] in lines]
        assert forwarded == len(lines), f"reads not forwarded with two DAT credits free: {seen}"

        # Memory data takes the free credits, then the beats reach the home node
        spent = await spend_dat_credits(bench, 1, [NS_LINE + n for n in range(20)])
        beats["go"] = True
        await bench.wait_for(lambda: not owner.held_forwards, 100, "the owner to send the forwarded beats")

        # The owner's DAT channel still moves: its CopyBack and a forward to another reader.
        # Line-buffer data to the other reader could wait behind the held requester's
        # (section 14), so that reader is served by a forward too.
        owner.snoop_plan[other_line] = {"forward": True}
        writeback = Txn(Req.WRITE_BACK_FULL, own_line << 6)
        owner.submit(writeback)
        await bench.wait_for(lambda: writeback.done, 2000, "the owner's CopyBack while the requester holds credits")
        other = Txn(Req.READ_UNIQUE, other_line << 6)
        bench.rnf[2].submit(other)
        await bench.wait_for(lambda: other.done, 2000, "another reader while the requester holds credits")
        assert other.forwarded_by == 0, "the other reader was not served by a forward"
        early = [t for t in reads if t.done]
        assert not early, f"{early} finished with no DAT credit of the requester left"

        self.held.hold = False
        await bench.wait_for(lambda: all(t.done for t in reads + spent), 5000, "every read after the release")
        for txn in reads:
            assert txn.resp_state in (SC, UC, UD)
            assert txn.forwarded_by == 0, f"{txn} was not served by the owner's forward"
        bench.log.info(f"dct_forwards_during_hold={forwarded}/{len(reads)}")
        owner.forward = 0.75


# -----------------------------------------------------------------------------
# Forwarded ReadOnce completing after its release
# -----------------------------------------------------------------------------

class HeldReadOnce(PreparedTest):
    """RN-I 8 spends its DAT credits before the owner's forward arrives, so the forward waits in its FIFO.

    RN-I 8 grants the two credits that the choice of a forward needs
    (section 6.8), and memory reads take them while the owner keeps the
    forwarded beats back."""

    def prepare(self, bench):
        self.held = bench.rn_links[RNI].rx["dat"]
        self.held.hold = True

    async def forward_read_once(self, bench, line):
        owner = bench.rnf[0]
        beats = {"go": False}
        owner.snoop_plan[line] = {"forward": True, "fwd_hold": lambda cycle: beats["go"]}
        await grant_dat_credits(bench, RNI, 2)
        read = bench.rni[0].submit(Txn(Req.READ_ONCE, line << 6))
        await bench.wait_for(lambda: bench.snoops_to(0, line) == [Snp.ONCE_FWD], 500,
                             "the forwarding snoop")
        self.spent = await spend_dat_credits(bench, RNI, [NS_LINE + 0x40 + n for n in range(20)])
        beats["go"] = True
        await bench.wait_for(lambda: not owner.held_forwards, 100, "the owner to send the forwarded beats")
        await bench.cycles(20)
        return read

    async def release(self, bench, read, data):
        assert not read.done, "RN-I 8 received its CompData without a DAT credit"
        self.held.hold = False
        await bench.wait_for(lambda: read.done and all(t.done for t in self.spent), 500,
                             "the forwarded ReadOnce and the memory reads")
        assert read.forwarded_by == 0, f"the ReadOnce was served by {read.forwarded_by}, not by the owner"
        assert read.data == data and read.resp_state == I


@pyuvm.test()
class ForwardedReadOnceOvertaken(HeldReadOnce):
    """Four reads of the line complete before the ReadOnce that was ordered ahead of them."""

    async def body(self, bench):
        line = LINE + 0x600
        await bench.make_state(0, line, UD)
        data = bench.rnf[0].cache[line].data
        read = await self.forward_read_once(bench, line)

        for port in range(1, 5):
            await bench.op(port, Req.READ_SHARED, line, limit=500)
        await self.release(bench, read, data)


@pyuvm.test()
class ForwardedReadOnceBeforeBackInvalidation(HeldReadOnce):
    """The line of the ReadOnce is evicted from the SF, and back-invalidated, before its CompData arrives."""

    async def body(self, bench):
        # With four ways the in-row bits alone choose the victim, and after
        # four allocations they point at the first. The way count is set
        # through SF_WAY_CTRL, so the test runs on every build.
        attach_registers(bench)
        await write_ways(bench, 4)
        await wait_ways(bench, 4)
        olds = same_set(bench, LINE + 0x700, 4)
        new_line = same_set(bench, LINE + 0x700, 1, start=4)[0]
        victim = olds[0]

        # Full set, with RN-F 0 the owner of the victim
        await bench.make_state(0, victim, UD)
        for line in olds[1:]:
            await bench.make_state(1, line, UC)
        data = bench.rnf[0].cache[victim].data
        read = await self.forward_read_once(bench, victim)

        await bench.op(2, Req.READ_SHARED, new_line, limit=500)
        await bench.wait_for(lambda: any(context >= bench.num_trk for _, _, context in
                                         snoop_entries(bench, 0, victim)), 500, "the back-invalidation")
        assert bench.rnf[0].state_of(victim) == I, "RN-F 0 kept the victim line"
        await self.release(bench, read, data)


# -----------------------------------------------------------------------------
# CompData that no forward asked for
# -----------------------------------------------------------------------------

def unasked_beats(sender, target, txn_id, dbid, data):
    return [DatFlit(src_id=sender, tgt_id=target, txn_id=txn_id, opcode=Dat.COMP_DATA, home_nid=NODE_HN,
                    dbid=dbid, state=SC, data_id=beat, be=0xFFFFFFFF, data=beat_of(data, beat))
            for beat in (0, 1)]


@pyuvm.test()
class UnaskedCompData(RegisterTest):
    """RN-F 3 sends CompData to RN-F 5 that no forward asked for, alone and beside a real forward.

    Both beats of each transfer are stray data, dropped and logged with the
    sender's port and address 0. The real forward from RN-F 0 to RN-F 5 still
    delivers the owner's line."""

    async def body(self, bench):
        sender, target = 3, 5
        delivered = []

        def watch(cycle, where, flit):
            if where == f"HN>RN{target}" and getattr(flit, "opcode", 0) == Dat.COMP_DATA \
                    and getattr(flit, "src_id", 0) == sender:
                delivered.append(cycle)

        bench.watchers.append(watch)

        # With no transaction of the target in flight
        event = bench.errlog.expect(ErrKind.STRAY_DAT, sender, count=2, what="CompData to an idle RN-F")
        for flit in unasked_beats(sender, target, 0x21, 3, bench.rng.getrandbits(512)):
            bench.rn_links[sender].send("dat", flit, bench.cycle)
        await bench.wait_events(event)
        await bench.cycles(20)
        await bench.errlog.compare_registers(bench.apb, bench.regs, "CompData to an idle RN-F")

        # Beside a forward to the same requester, with the forward's TxnID and context
        line = LINE + 0x500
        owner = bench.rnf[0]
        await bench.make_state(0, line, UD)
        data = owner.cache[line].data
        owner.snoop_plan[line] = {"forward": True}
        owner.snoop_delay = 20
        sent = []

        def on_snoop(cycle, where, flit):
            if where == "HN>RN0" and getattr(flit, "opcode", 0) == Snp.NOT_SHARED_DIRTY_FWD and not sent:
                sent.append(cycle)
                for beat in unasked_beats(sender, target, flit.fwd_txn_id, flit.txn_id, data ^ ((1 << 512) - 1)):
                    bench.rn_links[sender].send("dat", beat, cycle)

        bench.watchers.append(on_snoop)
        event = bench.errlog.expect(ErrKind.STRAY_DAT, sender, count=2, what="CompData beside a forward")
        txn = await bench.op(target, Req.READ_SHARED, line, limit=2000)
        bench.watchers.remove(on_snoop)
        owner.snoop_delay = 0
        assert sent, "the forwarding snoop never reached the owner"
        await bench.wait_events(event)
        await bench.cycles(20)
        assert txn.forwarded_by == 0, f"the read was served by {txn.forwarded_by}, not by the owner's forward"
        assert txn.data == data, "the requester did not receive the owner's line"
        assert txn.resp_state == SC
        assert not delivered, f"RN-F {target} received CompData from RN-F {sender} in cycles {delivered}"
        await bench.errlog.compare_registers(bench.apb, bench.regs, "CompData beside a forward")


# -----------------------------------------------------------------------------
# Forwards that outlive their context
# -----------------------------------------------------------------------------

OWNER = 5
READER = 0
FILL_PORTS = (1, 2, 3, 4, 6)
HIGH_QOS = 15
REUSE_BASE = LINE + 0x800
# Cycles the forwarded beats wait after the reused context's snoop is answered
BEAT_LAG = 20
HOLD_LIMIT = 600


def tracker_used(bench):
    return bin(int(bench.probe("trk_valid").value)).count("1")


class ReusedContext(KhTest):
    """Every tracker entry but one is held by a read whose CompAck waits.

    A ReadOnce without CompAck served by a forward takes the free entry and
    releases on the owner's SnpRespFwded, so the next request takes the same
    entry while the forwarded beats are still held by the owner."""

    async def body(self, bench):
        assert bench.probe("trk_valid") is not None, "trk_valid is not visible in this build"
        self.lines = iter(range(REUSE_BASE, REUSE_BASE + 0x100))
        self.flits = []
        bench.watchers.append(lambda cycle, where, flit: self.flits.append((cycle, where, flit)))
        await self.prepare_lines(bench)

        # Fill the tracker with reads whose CompAck is held back
        fill = []
        for number in range(bench.num_trk - 1):
            port = FILL_PORTS[number % len(FILL_PORTS)]
            fill.append(bench.rnf[port].submit(Txn(Req.READ_SHARED, (REUSE_BASE + 0x400 + number) << 6,
                                                   qos=HIGH_QOS, send_comp_ack=False)))
        await bench.wait_for(lambda: all(txn.done for txn in fill), 3000, "the reads that fill the tracker")
        await bench.cycles(10)
        assert tracker_used(bench) == bench.num_trk - 1, \
            f"{tracker_used(bench)} tracker entries in use, expected {bench.num_trk - 1}"

        await self.cases(bench)

        for txn in fill:
            txn.node_ref.send_comp_ack(txn, bench.cycle)

    async def prepare_lines(self, bench):
        pass

    async def cases(self, bench):
        raise NotImplementedError

    async def free_entry(self, bench, what):
        await bench.wait_for(lambda: tracker_used(bench) < bench.num_trk, 300, f"a free entry for {what}")

    # -------------------------------------------------------------------------
    # Port observations
    # -------------------------------------------------------------------------

    def snoops(self, since, context=None, line=None):
        """(cycle, flit) of the snoops to the owner from cycle since."""
        return [(cycle, flit) for cycle, where, flit in self.flits
                if where == f"HN>RN{OWNER}" and isinstance(flit, SnpFlit) and flit.opcode
                and cycle >= since and (context is None or flit.txn_id == context)
                and (line is None or flit.addr == line)]

    def answers(self, since, context):
        """(cycle, flit) of the owner's snoop answers with TxnID context from cycle since."""
        return [(cycle, flit) for cycle, where, flit in self.flits
                if where == f"RN{OWNER}>HN" and cycle >= since and flit.txn_id == context and (
                    (isinstance(flit, RspFlit) and flit.opcode in (Rsp.SNP_RESP, Rsp.SNP_RESP_FWDED)) or
                    (isinstance(flit, DatFlit) and flit.opcode in (Dat.SNP_RESP_DATA,
                                                                   Dat.SNP_RESP_DATA_FWDED)))]

    def forwarded_beats(self, txn):
        return [cycle for cycle, where, flit in self.flits
                if where == f"RN{OWNER}>HN" and isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA
                and flit.tgt_id == READER and flit.txn_id == txn.txn_id]

    # -------------------------------------------------------------------------
    # Steps
    # -------------------------------------------------------------------------

    async def held_forward(self, bench, line, release, choice=None):
        """ReadOnce from the reader of line, forwarded by the owner with its beats held until release().

        Returns the request and the context its forwarding snoop carried."""
        owner = bench.rnf[OWNER]
        data = owner.cache[line].data
        start = bench.cycle

        def due(cycle):
            return release(cycle) or cycle - start >= HOLD_LIMIT

        owner.snoop_plan[line] = {"forward": True, "rsp_delay": 0, "fwd_hold": due}
        if choice is not None:
            owner.snoop_plan[line]["choice"] = choice
        await self.free_entry(bench, "the ReadOnce")
        read = bench.rnf[READER].submit(Txn(Req.READ_ONCE, line << 6, qos=HIGH_QOS, exp_comp_ack=0))
        await bench.wait_for(lambda: self.snoops(start, line=line), 300, "the forwarding snoop")
        cycle, snoop = self.snoops(start, line=line)[0]
        assert snoop.opcode == Snp.ONCE_FWD, f"ReadOnce snooped with {Snp(snoop.opcode).name}, expected SnpOnceFwd"
        context = snoop.txn_id
        await bench.wait_for(lambda: self.answers(cycle, context), 100, "the owner's SnpRespFwded")
        read.owner_data = data
        read.context = context
        read.fwded_cycle = self.answers(cycle, context)[0][0]
        return read

    async def reuse(self, bench, read, port, txn, opcode):
        """Send txn once the ReadOnce's entry is free and check that its snoop reuses the context."""
        await self.free_entry(bench, txn.op.name)
        start = bench.cycle
        bench.rn[port].submit(txn)
        await bench.wait_for(lambda: self.snoops(start, line=txn.line), 300, f"the snoop of {txn.op.name}")
        cycle, snoop = self.snoops(start, line=txn.line)[0]
        assert snoop.opcode == opcode, f"{txn.op.name} snooped with {Snp(snoop.opcode).name}"
        assert snoop.txn_id == read.context, \
            f"{txn.op.name} took context {snoop.txn_id}, not the released context {read.context}"
        await bench.wait_for(lambda: self.answers(cycle, read.context), 100,
                             f"the answer to the snoop of {txn.op.name}")
        return self.answers(cycle, read.context)[0]

    async def delivered(self, bench, read, what):
        """The held ReadOnce must complete with the owner's line once its beats are sent."""
        await bench.wait_for(lambda: len(self.forwarded_beats(read)) == 2, HOLD_LIMIT + 100,
                             f"the forwarded beats of {what}")
        beats = self.forwarded_beats(read)
        for _ in range(200):
            if read.done:
                break
            await bench.cycles(1)
        assert read.done, f"{what}: the forwarded beats sent in cycles {beats} never reached RN-F {READER}"
        assert read.forwarded_by == OWNER, f"{what}: CompData came from {read.forwarded_by}, not RN-F {OWNER}"
        assert read.data == read.owner_data and read.resp_state == I, f"{what}: wrong line or state"
        return beats


@pyuvm.test()
class ForwardDeclineByReusedContext(ReusedContext):
    """The reused context's snoop is answered with a SnpResp before the forwarded beats arrive."""

    async def prepare_lines(self, bench):
        self.forwarded = next(self.lines)
        self.cleaned = next(self.lines)
        await bench.make_state(OWNER, self.forwarded, UC)
        await bench.make_state(OWNER, self.cleaned, UC)

    async def cases(self, bench):
        answered = {}
        read = await self.held_forward(
            bench, self.forwarded, lambda cycle: "at" in answered and cycle >= answered["at"] + BEAT_LAG)
        bench.rnf[OWNER].snoop_plan[self.cleaned] = {"choice": (0, UC, 0)}
        clean = Txn(Req.CLEAN_SHARED, self.cleaned << 6, qos=HIGH_QOS)
        cycle, answer = await self.reuse(bench, read, 7, clean, Snp.CLEAN_SHARED)
        assert isinstance(answer, RspFlit) and answer.opcode == Rsp.SNP_RESP
        answered["at"] = cycle
        assert not self.forwarded_beats(read), "the forwarded beats left before the reused context's SnpResp"
        beats = await self.delivered(bench, read, "ReadOnce after a SnpResp on its reused context")
        await bench.wait_for(lambda: clean.done, 500, "the CleanShared")
        bench.log.info(f"fwd_reuse: SnpRespFwded {read.fwded_cycle}, SnpResp {cycle}, beats {beats}")


@pyuvm.test()
class ForwardDeclineByReusedContextData(ReusedContext):
    """The reused context's snoop is answered with SnpRespData, on the DAT channel the beats use."""

    async def prepare_lines(self, bench):
        self.forwarded = next(self.lines)
        self.cleaned = next(self.lines)
        await bench.make_state(OWNER, self.forwarded, UC)
        await bench.make_state(OWNER, self.cleaned, UD)

    async def cases(self, bench):
        answered = {}
        read = await self.held_forward(
            bench, self.forwarded, lambda cycle: "at" in answered and cycle >= answered["at"] + BEAT_LAG)
        bench.rnf[OWNER].snoop_plan[self.cleaned] = {"choice": (1, UC, 1)}
        clean = Txn(Req.CLEAN_SHARED, self.cleaned << 6, qos=HIGH_QOS)
        cycle, answer = await self.reuse(bench, read, 7, clean, Snp.CLEAN_SHARED)
        assert isinstance(answer, DatFlit) and answer.opcode == Dat.SNP_RESP_DATA
        answered["at"] = cycle
        assert not self.forwarded_beats(read), "the forwarded beats left before the reused context's SnpRespData"
        await self.delivered(bench, read, "ReadOnce after a SnpRespData on its reused context")
        await bench.wait_for(lambda: clean.done, 500, "the CleanShared")


@pyuvm.test()
class ForwardDeclineAfterFwdedData(ReusedContext):
    """The owner passes its dirty line back with SnpRespDataFwded, the entry
    releases after the memory write, and the reused context's snoop is
    answered with a SnpResp before the forwarded beats arrive."""

    async def prepare_lines(self, bench):
        self.forwarded = next(self.lines)
        self.cleaned = next(self.lines)
        await bench.make_state(OWNER, self.forwarded, UD)
        await bench.make_state(OWNER, self.cleaned, UC)

    async def cases(self, bench):
        answered = {}
        read = await self.held_forward(
            bench, self.forwarded, lambda cycle: "at" in answered and cycle >= answered["at"] + BEAT_LAG,
            choice=(1, I, 1, I))
        bench.rnf[OWNER].snoop_plan[self.cleaned] = {"choice": (0, UC, 0)}
        clean = Txn(Req.CLEAN_SHARED, self.cleaned << 6, qos=HIGH_QOS)
        cycle, answer = await self.reuse(bench, read, 7, clean, Snp.CLEAN_SHARED)
        answered["at"] = cycle
        assert not self.forwarded_beats(read), "the forwarded beats left before the reused context's SnpResp"
        await self.delivered(bench, read, "ReadOnce after SnpRespDataFwded and a SnpResp on its reused context")
        await bench.wait_for(lambda: clean.done, 500, "the CleanShared")
        await bench.settle()
        assert memory_of(bench, self.forwarded) == read.owner_data, "passed-dirty data not in memory"


@pyuvm.test()
class ForwardCompletesAfterItsLineMoves(ReusedContext):
    """A CleanShared of the forwarded line takes the released context, and the
    forwarded beats reach the reader while the owner still holds back its
    answer to the CleanShared's snoop, so the ReadOnce completes first."""

    async def prepare_lines(self, bench):
        self.forwarded = next(self.lines)
        await bench.make_state(OWNER, self.forwarded, UC)

    async def cases(self, bench):
        seen = {}

        def snooped(cycle):
            if "from" in seen and "at" not in seen:
                found = self.snoops(seen["from"], line=self.forwarded)
                if found:
                    seen["at"] = found[0][0]
            return "at" in seen

        read = await self.held_forward(bench, self.forwarded, snooped)
        owner = bench.rnf[OWNER]
        owner.snoop_plan[self.forwarded] = {"choice": (0, UC, 0)}
        owner.snoop_delay = 60
        seen["from"] = bench.cycle
        clean = Txn(Req.CLEAN_SHARED, self.forwarded << 6, qos=HIGH_QOS)
        await self.reuse(bench, read, 7, clean, Snp.CLEAN_SHARED)
        owner.snoop_delay = 0
        await self.delivered(bench, read, "ReadOnce whose line was snooped again on its context")
        await bench.wait_for(lambda: clean.done, 500, "the CleanShared")
        assert read.done_cycle < clean.done_cycle, "the CleanShared completed before the forwarded ReadOnce"


@pyuvm.test()
class TwoForwardsOnOneContext(ReusedContext):
    """Two ReadOnce of one requester forwarded by one owner on the same context.

    The second is declined with a SnpResp, then, on other lines, forwarded
    with its beats ahead of those of the first."""

    async def prepare_lines(self, bench):
        self.pairs = [(next(self.lines), next(self.lines)) for _ in range(2)]
        for first, second in self.pairs:
            await bench.make_state(OWNER, first, UC)
            await bench.make_state(OWNER, second, UC)

    async def cases(self, bench):
        for round_number, (first_line, second_line) in enumerate(self.pairs):
            declined = round_number == 0
            what = "second forward declined" if declined else "second forward made"
            state = {}
            first = await self.held_forward(
                bench, first_line, lambda cycle: "done" in state and cycle >= state["done"] + BEAT_LAG)
            owner = bench.rnf[OWNER]
            owner.snoop_plan[second_line] = {"choice": (0, UC, 0)} if declined else \
                {"forward": True, "rsp_delay": 0}
            second = Txn(Req.READ_ONCE, second_line << 6, qos=HIGH_QOS, exp_comp_ack=0)
            await self.reuse(bench, first, READER, second, Snp.ONCE_FWD)
            await bench.wait_for(lambda: second.done, 500, f"the second ReadOnce ({what})")
            state["done"] = bench.cycle
            assert second.forwarded_by == (None if declined else OWNER), \
                f"{what}: second ReadOnce served by {second.forwarded_by}"
            assert second.data == owner.cache[second_line].data
            assert not self.forwarded_beats(first), f"{what}: the first forward's beats left too early"
            await self.delivered(bench, first, f"first ReadOnce, {what}")
