# =============================================================================
# test_snoop_errors.py  Snoop responses carrying RespErr
# =============================================================================

import random

import pyuvm

from khtb.amo import new_line
from khtb.directed import FAR_LINE, PreparedTest, far_region, grant_dat_credits, spend_dat_credits
from khtb.env import KhTest
from khtb.flits import (NODE_SN_BASE, CState, Dat, DatFlit, Err, ErrKind, Req, ReqFlit, Snp, chunks_covered,
                        chunks_touched, merge, sn_port)
from khtb.nodes import Txn
from khtb.regtest import attach_registers

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
LINE = 0xB000
RNI = 8
HELD_RNF = 7
NS_LINE = 0x100_0E00

# Snoop answers as (carries data, state after, pass_dirty)
DATA_I_PD = (1, I, 1)
DATA_UC = (1, UC, 0)
RESP_I = (0, I, 0)
RESP_SC = (0, SC, 0)
RESP_UC = (0, UC, 0)
FORWARD = {"forward": True}


def plan(bench, port, line, choice, resp_err):
    bench.rnf[port].snoop_plan[line] = {"choice": choice, "resp_err": resp_err}


def memory(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)


class Findings:
    """Collects every departure so that one run reports all the cases."""

    def __init__(self, bench):
        self.bench = bench
        self.items = []

    def check(self, case, condition, seen):
        if not condition:
            self.items.append(f"{case}: {seen}")
            self.bench.log.error(f"{case}: {seen}")

    def done(self):
        assert not self.items, "; ".join(self.items)


class SnoopErrorBase(KhTest):
    async def body(self, bench):
        for rnf in bench.rnf:
            rnf.snoop_choice = "first"
        found = Findings(bench)
        await self.cases(bench, found)
        await bench.settle()
        await self.after(bench, found)
        found.done()

    async def after(self, bench, found):
        pass


@pyuvm.test()
class SnoopDataDerr(SnoopErrorBase):
    """Snoop data with DERR poisons what it reaches, and CompData built from it carries DERR."""

    async def cases(self, bench, found):
        self.lines = {}

        # ReadShared served from a UD owner's passed-dirty data
        line = LINE
        await bench.make_state(0, line, UD)
        data = bench.rnf[0].cache[line].data
        plan(bench, 0, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(1, Req.READ_SHARED, line, comp_err_ok=True)
        found.check("ReadShared, UD owner answers DataI PD DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_state.name} {txn.resp_err.name} poison {txn.poison:#04x}")
        self.lines["ReadShared"] = (line, data)

        # ReadUnique handed the dirty line as UD
        line = LINE + 1
        await bench.make_state(3, line, UD)
        data = bench.rnf[3].cache[line].data
        plan(bench, 3, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(2, Req.READ_UNIQUE, line, comp_err_ok=True)
        found.check("ReadUnique, UD owner answers DataI PD DERR",
                    txn.resp_state == UD and txn.resp_err == Err.DERR and txn.poison == 0xFF
                    and txn.data == data,
                    f"CompData {txn.resp_state.name} {txn.resp_err.name} poison {txn.poison:#04x}")

        # ReadOnce from an RN-I, dirty and clean owner data
        line = LINE + 2
        await bench.make_state(4, line, UD)
        data = bench.rnf[4].cache[line].data
        plan(bench, 4, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(8, Req.READ_ONCE, line, comp_err_ok=True)
        found.check("ReadOnce, UD owner answers DataI PD DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_err.name} poison {txn.poison:#04x}")
        self.lines["ReadOnce"] = (line, data)

        line = LINE + 3
        await bench.make_state(5, line, UC)
        data = bench.rnf[5].cache[line].data
        plan(bench, 5, line, DATA_UC, Err.DERR)
        txn = await bench.op(9, Req.READ_ONCE, line, comp_err_ok=True)
        found.check("ReadOnce, UC owner answers DataUC DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_err.name} poison {txn.poison:#04x}")
        found.check("ReadOnce, UC owner answers DataUC DERR", memory(bench, line)[1] == 0,
                    "memory poisoned by clean snoop data")

        # Passed-dirty data written to memory by CleanInvalid and merged by WriteUniquePtl
        line = LINE + 4
        await bench.make_state(6, line, UD)
        data = bench.rnf[6].cache[line].data
        plan(bench, 6, line, DATA_I_PD, Err.DERR)
        await bench.op(10, Req.CLEAN_INVALID, line, comp_err_ok=True)
        self.lines["CleanInvalid"] = (line, data)

        line = LINE + 5
        await bench.make_state(7, line, UD)
        plan(bench, 7, line, DATA_I_PD, Err.DERR)
        await bench.op(11, Req.WRITE_UNIQUE_PTL, line, size=3, offset=0, comp_err_ok=True)
        self.merged = line

    async def after(self, bench, found):
        for case, (line, data) in self.lines.items():
            value, poison = memory(bench, line)
            found.check(f"{case}: memory write of DERR snoop data", value == data and poison == 0xFF,
                        f"memory poison {poison:#04x}, data {'matches' if value == data else 'differs'}")

        # The requester's eight bytes cover chunk 0 whole, every other chunk is snoop data
        poison = memory(bench, self.merged)[1]
        found.check("WriteUniquePtl over DERR snoop data", poison == 0xFE,
                    f"memory poison {poison:#04x}, expected 0xfe")


@pyuvm.test()
class SnoopRespErrToCompletion(SnoopErrorBase):
    """Cases the specification leaves open: the error must reach the requester's completion."""

    async def cases(self, bench, found):
        def reaches(case, txn):
            found.check(case, txn.resp_err in (Err.DERR, Err.NDERR),
                        f"completion {txn.op.name} carries {txn.resp_err.name}")

        # Dataless answers with NDERR
        line = LINE + 0x10
        await bench.make_state(0, line, UC)
        plan(bench, 0, line, RESP_SC, Err.NDERR)
        txn = await bench.op(1, Req.READ_SHARED, line, comp_err_ok=True)
        reaches("ReadShared, UC owner answers RespSC NDERR", txn)

        line = LINE + 0x11
        await bench.make_state(3, line, UC)
        await bench.make_state(4, line, SC)
        plan(bench, 3, line, RESP_I, Err.NDERR)
        txn = await bench.op(2, Req.READ_UNIQUE, line, comp_err_ok=True)
        reaches("ReadUnique, SC holder answers RespI NDERR", txn)

        line = LINE + 0x12
        await bench.make_state(5, line, UC)
        await bench.make_state(6, line, SC)
        plan(bench, 5, line, RESP_I, Err.NDERR)
        txn = await bench.op(6, Req.CLEAN_UNIQUE, line, comp_err_ok=True)
        reaches("CleanUnique, SC holder answers RespI NDERR", txn)

        line = LINE + 0x13
        await bench.make_state(0, line, UC)
        plan(bench, 0, line, RESP_I, Err.NDERR)
        txn = await bench.op(9, Req.MAKE_INVALID, line, comp_err_ok=True)
        reaches("MakeInvalid, UC holder answers RespI NDERR", txn)

        # Dataless DERR and data with NDERR, read by an RN-I
        line = LINE + 0x14
        await bench.make_state(7, line, UC)
        plan(bench, 7, line, RESP_UC, Err.DERR)
        txn = await bench.op(8, Req.READ_ONCE, line, comp_err_ok=True)
        reaches("ReadOnce, UC owner answers RespUC DERR", txn)

        line = LINE + 0x15
        await bench.make_state(1, line, UC)
        plan(bench, 1, line, DATA_UC, Err.NDERR)
        txn = await bench.op(10, Req.READ_ONCE, line, comp_err_ok=True)
        reaches("ReadOnce, UC owner answers DataUC NDERR", txn)

        # DERR data that only reaches memory
        line = LINE + 0x16
        await bench.make_state(2, line, UD)
        plan(bench, 2, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(11, Req.CLEAN_INVALID, line, comp_err_ok=True)
        reaches("CleanInvalid, UD holder answers DataI PD DERR", txn)

        line = LINE + 0x17
        await bench.make_state(3, line, UD)
        plan(bench, 3, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(4, Req.CLEAN_SHARED, line, comp_err_ok=True)
        reaches("CleanShared, UD holder answers DataI PD DERR", txn)


# -----------------------------------------------------------------------------
# Reads whose requester has no room for a forward
# -----------------------------------------------------------------------------

class HeldRequesterBase(PreparedTest, SnoopErrorBase):
    """The requester withholds its DAT credits, and two forwards fill its forward FIFO.

    A read that looks up a single U owner while that FIFO has no room for a
    line is sent the non-forwarding snoop (interface section 6.8). The
    requester grants two DAT credits before each read, which a forward needs
    free and a flow that sends line-buffer data sets aside (section 6.1). The
    owner keeps the forwarded beats back until memory reads have taken every
    credit left, so the forwards finish only after the release."""

    requester = None
    forward_op = None
    direct_op = None

    def prepare(self, bench):
        self.held = bench.rn_links[self.requester].rx["dat"]
        self.held.hold = True
        self.beats_go = False

    async def fill_forward_fifo(self, bench, found, lines, op):
        owner = bench.rnf[0]
        reads = []
        for line in lines:
            await bench.make_state(0, line, UC)
            owner.snoop_plan[line] = dict(FORWARD, fwd_hold=lambda cycle: self.beats_go)
            since = bench.cycle
            await grant_dat_credits(bench, self.requester, 2)
            reads.append(bench.rn[self.requester].submit(Txn(op, line << 6)))
            await bench.wait_for(lambda: bench.snoops_to(0, line, since), 500, "the forwarding snoop")
            found.check(f"{op.name} of line {line:#x} with room for a forward",
                        bench.snoops_to(0, line, since) == [self.forward_op],
                        f"snoops {[s.name for s in bench.snoops_to(0, line, since)]}")
        return reads

    async def direct(self, bench, found, owner, line, op, answer, err):
        plan(bench, owner, line, answer, err)
        since = bench.cycle
        await grant_dat_credits(bench, self.requester, 2)
        txn = bench.rn[self.requester].submit(Txn(op, line << 6, comp_err_ok=True))
        await bench.wait_for(lambda: bench.snoops_to(owner, line, since), 500, f"the snoop of {op.name}")
        found.check(f"{op.name} of line {line:#x} with a full forward FIFO",
                    bench.snoops_to(owner, line, since) == [self.direct_op],
                    f"snoops {[s.name for s in bench.snoops_to(owner, line, since)]}")
        return txn

    async def release(self, bench, forwarded, from_buffer, others):
        """Spend the credits left, send the forwarded beats, and return the forwards that finished early."""
        # Snoop data leaves its line buffer on the credits set aside with the buffer
        await bench.wait_for(lambda: from_buffer.done, 500, "the read served from a line buffer")
        spent = await spend_dat_credits(bench, self.requester, [NS_LINE + n for n in range(20)])
        self.beats_go = True
        await bench.wait_for(lambda: not bench.rnf[0].held_forwards, 100, "the owner to send the forwarded beats")
        await bench.cycles(20)
        early = [t for t in forwarded if t.done]
        self.held.hold = False
        await bench.wait_for(lambda: all(t.done for t in forwarded + others + spent), 3000,
                             "the reads after the release")
        return early

    async def after(self, bench, found):
        for line, want in self.memory_after.items():
            seen = memory(bench, line)
            found.check(f"memory of line {line:#x} after a snoop error", seen == want,
                        f"poison {seen[1]:#04x}, expected {want[1]:#04x}, "
                        f"data {'matches' if seen[0] == want[0] else 'differs'}")
        await check_error_registers(bench)


@pyuvm.test()
class SnoopOnceError(HeldRequesterBase):
    """ReadOnce from an RN-I sent SnpOnce, answered with DERR data and with NDERR."""

    requester = RNI
    forward_op = Snp.ONCE_FWD
    direct_op = Snp.ONCE

    async def cases(self, bench, found):
        base = LINE + 0x20
        forwarded = await self.fill_forward_fifo(bench, found, [base, base + 1], Req.READ_ONCE)

        # Dirty owner passes its line with DERR
        dirty = base + 2
        await bench.make_state(1, dirty, UD)
        dirty_data = bench.rnf[1].cache[dirty].data
        first = await self.direct(bench, found, 1, dirty, Req.READ_ONCE, DATA_I_PD, Err.DERR)

        # Clean owner keeps its line and answers without data
        clean = base + 3
        await bench.make_state(2, clean, UC)
        clean_data = memory(bench, clean)[0]
        second = await self.direct(bench, found, 2, clean, Req.READ_ONCE, RESP_UC, Err.NDERR)

        early = await self.release(bench, forwarded, first, [second])
        found.check("ReadOnce forwards with no DAT credit left", not early, f"{early} completed without a DAT credit")
        found.check("SnpOnce, UD owner answers DataI PD DERR",
                    (first.resp_state, first.resp_err, first.data, first.poison) == (I, Err.DERR, dirty_data, 0xFF),
                    f"CompData {first.resp_state.name} {first.resp_err.name} poison {first.poison:#04x}, "
                    f"data {'matches' if first.data == dirty_data else 'differs'}")
        found.check("SnpOnce, UC owner answers RespUC NDERR",
                    (second.resp_state, second.resp_err, second.data, second.poison) == (I, Err.NDERR, clean_data, 0),
                    f"CompData {second.resp_state.name} {second.resp_err.name} poison {second.poison:#04x}, "
                    f"data {'matches' if second.data == clean_data else 'differs'}")
        found.check("SnpOnce, UC owner answers RespUC NDERR", bench.rnf[2].state_of(clean) == UC,
                    f"owner left in {bench.rnf[2].state_of(clean).name}")
        self.memory_after = {dirty: (dirty_data, 0xFF), clean: (clean_data, 0)}


@pyuvm.test()
class SnoopNotSharedDirtyError(HeldRequesterBase):
    """ReadClean and ReadNotSharedDirty sent SnpNotSharedDirty, answered with DERR data and with NDERR."""

    requester = HELD_RNF
    forward_op = Snp.NOT_SHARED_DIRTY_FWD
    direct_op = Snp.NOT_SHARED_DIRTY

    async def cases(self, bench, found):
        base = LINE + 0x30
        forwarded = await self.fill_forward_fifo(bench, found, [base, base + 1], Req.READ_SHARED)

        dirty = base + 2
        await bench.make_state(1, dirty, UD)
        dirty_data = bench.rnf[1].cache[dirty].data
        first = await self.direct(bench, found, 1, dirty, Req.READ_CLEAN, DATA_I_PD, Err.DERR)

        clean = base + 3
        await bench.make_state(2, clean, UC)
        clean_data = memory(bench, clean)[0]
        second = await self.direct(bench, found, 2, clean, Req.READ_NOT_SHARED_DIRTY, RESP_SC, Err.NDERR)

        early = await self.release(bench, forwarded, first, [second])
        found.check("shared read forwards with no DAT credit left", not early,
                    f"{early} completed without a DAT credit")
        found.check("ReadClean, UD owner answers DataI PD DERR",
                    (first.resp_state, first.resp_err, first.data, first.poison) == (SC, Err.DERR, dirty_data, 0xFF),
                    f"CompData {first.resp_state.name} {first.resp_err.name} poison {first.poison:#04x}, "
                    f"data {'matches' if first.data == dirty_data else 'differs'}")
        found.check("ReadNotSharedDirty, UC owner answers RespSC NDERR",
                    (second.resp_state, second.resp_err, second.data, second.poison) == (SC, Err.NDERR, clean_data, 0),
                    f"CompData {second.resp_state.name} {second.resp_err.name} poison {second.poison:#04x}, "
                    f"data {'matches' if second.data == clean_data else 'differs'}")
        found.check("ReadNotSharedDirty, UC owner answers RespSC NDERR", bench.rnf[2].state_of(clean) == SC,
                    f"owner left in {bench.rnf[2].state_of(clean).name}")
        self.memory_after = {dirty: (dirty_data, 0xFF), clean: (clean_data, 0)}


# -----------------------------------------------------------------------------
# MakeUnique and WriteUniqueFull
# -----------------------------------------------------------------------------

@pyuvm.test()
class SnoopMakeInvalidError(SnoopErrorBase):
    """SnpMakeInvalid of MakeUnique and WriteUniqueFull answered with NDERR or DERR."""

    async def cases(self, bench, found):
        def comp(case, txn, state, err):
            seen = txn.resp_state.name if txn.resp_state is not None else "-"
            found.check(case, (txn.resp_state, txn.resp_err) == (state, err),
                        f"Comp {seen} {txn.resp_err.name}, expected {state.name if state else '-'} {err.name}")

        # MakeUnique from I and from SC
        line = LINE + 0x40
        await bench.make_state(2, line, UC)
        plan(bench, 2, line, RESP_I, Err.NDERR)
        txn = await bench.op(3, Req.MAKE_UNIQUE, line, comp_err_ok=True)
        comp("MakeUnique from I, UC holder answers RespI NDERR", txn, UC, Err.NDERR)

        line = LINE + 0x41
        await bench.make_state(5, line, UC)
        await bench.make_state(4, line, SC)
        plan(bench, 5, line, RESP_I, Err.DERR)
        txn = await bench.op(4, Req.MAKE_UNIQUE, line, comp_err_ok=True)
        comp("MakeUnique from SC, SC holder answers RespI DERR", txn, UC, Err.DERR)

        # WriteUniqueFull from an RN-I over a dirty owner and from an RN-F over a clean one
        self.written = {}
        line = LINE + 0x42
        await bench.make_state(6, line, UD)
        plan(bench, 6, line, RESP_I, Err.DERR)
        txn = await bench.op(10, Req.WRITE_UNIQUE_FULL, line, comp_err_ok=True)
        comp("WriteUniqueFull, UD owner answers RespI DERR", txn, None, Err.DERR)
        self.written[line] = txn.write_data

        line = LINE + 0x43
        await bench.make_state(0, line, UC)
        plan(bench, 0, line, RESP_I, Err.NDERR)
        txn = await bench.op(1, Req.WRITE_UNIQUE_FULL, line, comp_err_ok=True)
        comp("WriteUniqueFull, UC holder answers RespI NDERR", txn, None, Err.NDERR)
        self.written[line] = txn.write_data

    async def after(self, bench, found):
        # A dataless answer poisons nothing, so memory holds the requester's line as sent
        for line, data in self.written.items():
            seen = memory(bench, line)
            found.check(f"WriteUniqueFull of line {line:#x} after a snoop error", seen == (data, 0),
                        f"poison {seen[1]:#04x}, data {'matches' if seen[0] == data else 'differs'}")
        await check_error_registers(bench)


# -----------------------------------------------------------------------------
# Atomics
# -----------------------------------------------------------------------------

def atomic(op, line, offset, size, data, amo_op=0):
    fields = {"endian": 0}
    if op in (Req.ATOMIC_STORE, Req.ATOMIC_LOAD):
        fields["amo_op"] = amo_op
    return Txn(op, (line << 6) | offset, size=size, fields=fields, data=data, comp_err_ok=True)


@pyuvm.test()
class SnoopUniqueErrorAtomics(SnoopErrorBase):
    """SnpUnique of each atomic answered with an error, near and far."""

    logged = 0

    async def cases(self, bench, found):
        far_region(bench)
        rng = random.Random(29)
        self.expected = []

        async def run(case, requester, txn, initial, err):
            await bench.run_txn(bench.rn[requester], txn, 3000)
            found.check(case, txn.resp_err == err, f"completion carries {txn.resp_err.name}, expected {err.name}")
            if txn.op != Req.ATOMIC_STORE:
                found.check(case, (txn.data, txn.poison) == initial,
                            f"InitialData poison {txn.poison:#04x}, expected {initial[1]:#04x}, "
                            f"data {'matches' if txn.data == initial[0] else 'differs'}")
            want = new_line(txn.op, txn.amo_op, txn.addr, txn.size, txn.endian, initial[0], initial[1],
                            txn.write_data, txn.write_poison)
            self.expected.append((case, txn.line, want))

        # Near AtomicLoad: dirty InitialData from the owner with DERR
        line = LINE + 0x50
        await bench.make_state(0, line, UD)
        initial = (bench.rnf[0].cache[line].data, 0xFF)
        plan(bench, 0, line, DATA_I_PD, Err.DERR)
        await run("near AtomicLoad, UD owner answers DataI PD DERR", 1,
                  atomic(Req.ATOMIC_LOAD, line, 8, 3, rng.getrandbits(512)), initial, Err.DERR)

        # Near AtomicSwap: a UC holder answers RespI NDERR, InitialData from memory
        line = LINE + 0x51
        await bench.make_state(2, line, UC)
        initial = memory(bench, line)
        plan(bench, 2, line, RESP_I, Err.NDERR)
        await run("near AtomicSwap, UC holder answers RespI NDERR", 9,
                  atomic(Req.ATOMIC_SWAP, line, 16, 4, rng.getrandbits(512)), initial, Err.NDERR)

        # Near AtomicCompare: dirty InitialData with NDERR, which poisons nothing. The compare
        # half of the window at offset 0 holds the owner's bytes, so the swap is made.
        line = LINE + 0x52
        await bench.make_state(3, line, UD)
        initial = (bench.rnf[3].cache[line].data, 0)
        plan(bench, 3, line, DATA_I_PD, Err.NDERR)
        low = (1 << 64) - 1
        operand = (rng.getrandbits(512) & ~low) | (initial[0] & low)
        await run("near AtomicCompare, UD owner answers DataI PD NDERR", 4,
                  atomic(Req.ATOMIC_COMPARE, line, 0, 4, operand), initial, Err.NDERR)
        found.check("near AtomicCompare, UD owner answers DataI PD NDERR", self.expected[-1][2][0] != initial[0],
                    "stimulus: the compare value misses the owner's bytes, so no swap is tested")

        # Near AtomicStore: one of two SC holders answers RespI DERR. Comp follows the responses.
        line = LINE + 0x53
        await bench.make_state(5, line, UC)
        await bench.make_state(6, line, SC)
        initial = memory(bench, line)
        plan(bench, 6, line, RESP_I, Err.DERR)
        await run("near AtomicStore, SC holder answers RespI DERR", 10,
                  atomic(Req.ATOMIC_STORE, line, 4, 2, rng.getrandbits(512)), initial, Err.DERR)

        # Far AtomicStore: its Comp waits for the snoop responses and carries their error
        line = FAR_LINE + 0x60
        await bench.make_state(7, line, UC)
        initial = memory(bench, line)
        plan(bench, 7, line, RESP_I, Err.NDERR)
        await run("far AtomicStore, UC holder answers RespI NDERR", 11,
                  atomic(Req.ATOMIC_STORE, line, 0, 3, rng.getrandbits(512)), initial, Err.NDERR)

        # Far AtomicLoad: its CompData carries the SN-F's RespErr alone, and the snoop error is logged
        line = FAR_LINE + 0x61
        await bench.make_state(5, line, UC)
        initial = memory(bench, line)
        plan(bench, 5, line, RESP_I, Err.NDERR)
        # A far atomic's snoop error carries the line's SN-F port
        bench.errlog.expect(ErrKind.SN_RESP, NODE_SN_BASE + sn_port(line), line << 6,
                            what="far AtomicLoad snoop NDERR")
        self.logged = 1
        await run("far AtomicLoad, UC holder answers RespI NDERR", 2,
                  atomic(Req.ATOMIC_LOAD, line, 32, 2, rng.getrandbits(512), amo_op=3), initial, Err.OK)

    async def after(self, bench, found):
        for case, line, want in self.expected:
            seen = memory(bench, line)
            found.check(f"{case}: NewData in memory", seen == want,
                        f"poison {seen[1]:#04x}, expected {want[1]:#04x}, "
                        f"data {'matches' if seen[0] == want[0] else 'differs'}")
        await check_error_registers(bench, self.logged)


# -----------------------------------------------------------------------------
# Clean snoop data, which no flow writes to memory
# -----------------------------------------------------------------------------

DATA_I = (1, I, 0)
DATA_SC = (1, SC, 0)
SN_WRITES = (Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL)


class SnWrites:
    """Write requests and data beats that the home node sends to the SN-F ports, per line."""

    def __init__(self, bench):
        self.bench = bench
        self.lines = {}
        self.open = {}
        bench.watchers.append(self.watch)

    def watch(self, cycle, where, flit):
        if not where.startswith("HN>SN"):
            return
        port = int(where[5:])
        if isinstance(flit, ReqFlit) and flit.opcode in SN_WRITES:
            record = {"opcode": Req(flit.opcode), "beats": {}, "cycle": cycle}
            self.lines.setdefault(flit.addr >> 6, []).append(record)
            self.open[(port, flit.txn_id)] = record
        elif isinstance(flit, DatFlit) and flit.opcode == Dat.NCB_WR_DATA:
            write = self.bench.sn[port].writes_by_dbid.get(flit.txn_id)
            record = self.open.get((port, getattr(write, "slot", None)))
            if record is not None and not hasattr(write, "flit"):
                record["beats"][flit.data_id] = (flit.be, flit.poison)

    def of(self, line):
        return self.lines.get(line, [])


def describe(writes):
    parts = []
    for write in writes:
        beats = ", ".join(f"beat {beat} be {be:#010x} poison {poison:#x}"
                          for beat, (be, poison) in sorted(write["beats"].items()))
        parts.append(f"{write['opcode'].name} in cycle {write['cycle']} ({beats})")
    return "; ".join(parts) or "no write"


@pyuvm.test()
class CleanSnoopDataDiscarded(SnoopErrorBase):
    """Clean snoop data, with and without DERR, never reaches memory.

    A WriteUniquePtl over a clean copy writes the requester's bytes alone
    with WriteNoSnpPtl, a WriteUniqueFull writes the requester's line, and
    CleanInvalid, ReadShared and a far AtomicStore write nothing of the
    clean data their snoop returned."""

    async def cases(self, bench, found):
        far_region(bench)
        self.writes = SnWrites(bench)
        self.expected = []
        self.verified = 0
        rng = random.Random(41)

        async def unique_copy(port, line):
            txn = await bench.op(port, Req.READ_UNIQUE, line)
            assert txn.resp_state == UC, f"ReadUnique of an uncached line got {txn.resp_state.name}"

        async def write_case(case, txn, old, err):
            found.check(case, txn.resp_err == err, f"Comp carries {txn.resp_err.name}, expected {err.name}")
            data = merge(old[0], txn.write_data, txn.write_be)
            poison = (old[1] & ~chunks_covered(txn.write_be)) | (txn.write_poison & chunks_touched(txn.write_be))
            opcode = Req.WRITE_NO_SNP_FULL if txn.op == Req.WRITE_UNIQUE_FULL else Req.WRITE_NO_SNP_PTL
            self.expected.append((case, txn.line, (data, poison), [(opcode, txn.write_be, txn.write_poison)]))
            await self.verify(bench, found)

        # WriteUniquePtl of 16 bytes at 0x20 with sparse byte enables, over a UC copy
        for number, err in enumerate((Err.OK, Err.DERR)):
            line = LINE + 0x70 + number
            await unique_copy(2, line)
            old = memory(bench, line)
            plan(bench, 2, line, DATA_I, err)
            txn = await bench.op(11, Req.WRITE_UNIQUE_PTL, line, offset=0x20, size=4, be=0xE96D << 32,
                                 comp_err_ok=True)
            await write_case(f"WriteUniquePtl be 0xe96d at 0x20, UC copy answers DataI {err.name}", txn, old, err)

        # A full-size WriteUniquePtl with scattered byte enables, and a poisoned 8-byte one, from an RN-F
        cases = ((6, 0, rng.getrandbits(64) & ~(0xFF << 8), 0, Err.OK), (3, 0x18, None, 0x08, Err.DERR))
        for number, (size, offset, be, poison, err) in enumerate(cases):
            line = LINE + 0x72 + number
            await bench.make_state(4, line, UC)
            old = memory(bench, line)
            plan(bench, 4, line, DATA_I, err)
            txn = await bench.op(1, Req.WRITE_UNIQUE_PTL, line, offset=offset, size=size, be=be,
                                 poison=poison, comp_err_ok=True)
            await write_case(f"WriteUniquePtl size {size} at {offset:#x} poison {poison:#x}, UC copy answers "
                             f"DataI {err.name}", txn, old, err)

        # A poisoned clean copy under a 4-byte WriteUniquePtl, which writes part of the poisoned chunk
        line = LINE + 0x78
        sn = bench.sn[bench.sn_of(line)]
        sn.set_line(line, sn.line_value(line)[0], 0x01)
        bench.oracle.history(line).entries[0] = (0, sn.line_value(line)[0], 0x01)
        await unique_copy(2, line)
        old = memory(bench, line)
        plan(bench, 2, line, DATA_I, Err.OK)
        txn = await bench.op(11, Req.WRITE_UNIQUE_PTL, line, offset=0, size=2, comp_err_ok=True)
        await write_case("WriteUniquePtl size 2 at 0, UC copy with chunk 0 poisoned answers DataI OK", txn, old,
                         Err.OK)

        # WriteUniqueFull over a UC copy, whose SnpMakeInvalid answer has no data
        for number, err in enumerate((Err.OK, Err.DERR)):
            line = LINE + 0x74 + number
            await unique_copy(3, line)
            old = memory(bench, line)
            plan(bench, 3, line, RESP_I, err)
            txn = await bench.op(10, Req.WRITE_UNIQUE_FULL, line, poison=0x20, comp_err_ok=True)
            await write_case(f"WriteUniqueFull with poison 0x20, UC copy answers RespI {err.name}", txn, old, err)

        # Requests that write passed-dirty data only
        line = LINE + 0x76
        await unique_copy(5, line)
        plan(bench, 5, line, DATA_I, Err.DERR)
        old = memory(bench, line)
        txn = await bench.op(9, Req.CLEAN_INVALID, line, comp_err_ok=True)
        found.check("CleanInvalid, UC copy answers DataI DERR", txn.resp_err == Err.DERR,
                    f"Comp carries {txn.resp_err.name}")
        self.expected.append(("CleanInvalid, UC copy answers DataI DERR", line, old, []))
        await self.verify(bench, found)

        line = LINE + 0x77
        await bench.make_state(6, line, UC)
        plan(bench, 6, line, DATA_SC, Err.DERR)
        old = memory(bench, line)
        txn = await bench.op(0, Req.READ_SHARED, line, comp_err_ok=True)
        found.check("ReadShared, UC owner answers DataSC DERR", txn.forwarded_by is None and
                    txn.resp_err == Err.DERR and txn.data == old[0],
                    f"CompData {txn.resp_err.name} from {txn.forwarded_by}")
        self.expected.append(("ReadShared, UC owner answers DataSC DERR", line, old, []))
        await self.verify(bench, found)

        line = FAR_LINE + 0x70
        await unique_copy(7, line)
        plan(bench, 7, line, DATA_I, Err.DERR)
        old = memory(bench, line)
        txn = atomic(Req.ATOMIC_STORE, line, 8, 3, rng.getrandbits(512), amo_op=2)
        await bench.run_txn(bench.rn[8], txn, 3000)
        found.check("far AtomicStore, UC copy answers DataI DERR", txn.resp_err == Err.DERR,
                    f"Comp carries {txn.resp_err.name}")
        want = new_line(txn.op, txn.amo_op, txn.addr, txn.size, txn.endian, old[0], old[1],
                        txn.write_data, txn.write_poison)
        self.expected.append(("far AtomicStore, UC copy answers DataI DERR", line, want, []))

    async def verify(self, bench, found):
        """Check each case as soon as its writes have landed, so every finding is logged."""
        await bench.settle()
        for case, line, want, writes in self.expected[self.verified:]:
            seen = self.writes.of(line)
            shape = [(write["opcode"], dict(write["beats"])) for write in seen]
            wanted = [(opcode, {0: (be & 0xFFFFFFFF, poison & 0xF), 1: (be >> 32, poison >> 4)})
                      for opcode, be, poison in writes]
            # Poison of a chunk with no byte written has no effect, so it is not compared
            for written in shape + wanted:
                for beat, (be, poison) in written[1].items():
                    written[1][beat] = (be, poison & chunks_touched(be))
            found.check(f"{case}: SN-F writes", shape == wanted,
                        f"sent {describe(seen)}, expected "
                        f"{'; '.join(f'{op.name} be {be:#018x}' for op, be, _ in writes) or 'no write'}")
            value = memory(bench, line)
            found.check(f"{case}: memory", value == want,
                        f"poison {value[1]:#04x}, expected {want[1]:#04x}, "
                        f"data {'matches' if value[0] == want[0] else 'differs'}")
        self.verified = len(self.expected)

    async def after(self, bench, found):
        await self.verify(bench, found)
        await check_error_registers(bench)


async def check_error_registers(bench, logged=0):
    """Snoop errors that reach a requester are not logged, so only the expected events may stand."""
    regs, apb = attach_registers(bench)
    await bench.errlog.compare_registers(apb, regs, "after the snoop errors")
    total = bench.errlog.count()
    if total != logged:
        bench.errors.error(f"{total} error event(s) raised by the snoop errors, expected {logged}")
