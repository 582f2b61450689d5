# =============================================================================
# test_atomics.py  Near and far atomics against the reference model
# =============================================================================

import random

import pyuvm

from khtb.amo import SIZES, legal_offsets, new_line
from khtb.directed import FAR_LINE, MemoryReads, far_region
from khtb.env import KhTest
from khtb.flits import ATOMICS, CState, Dat, Err, ErrKind, Req, Rsp, Snp, sn_port
from khtb.memory import SnWrite
from khtb.nodes import Txn
from khtb.regtest import attach_registers
from khtb.workload import CpuWorkload, IoWorkload, random_atomic

NEAR_LINE = 0x9000
TXN_LIMIT = 3000

PRESENCE_0 = 1
TAG_0 = 9


def every_kind():
    """Every opcode, operation, size and endianness of section 6.10."""
    for op in sorted(ATOMICS):
        operations = range(8) if op in (Req.ATOMIC_STORE, Req.ATOMIC_LOAD) else (0,)
        for size in SIZES[op]:
            for amo_op in operations:
                for endian in (0, 1):
                    yield op, size, amo_op, endian


def atomic(op, line, offset, size, amo_op=0, endian=0, data=None, poison=0):
    fields = {"endian": endian}
    if op in (Req.ATOMIC_STORE, Req.ATOMIC_LOAD):
        fields["amo_op"] = amo_op
    return Txn(op, (line << 6) | offset, size=size, fields=fields, data=data, poison=poison)


def compare_hit_data(bench, txn, rng):
    """TxnData whose compare half equals the line's current bytes at addr."""
    data = rng.getrandbits(512)
    half = (1 << txn.size) // 2
    offset = txn.addr & 63
    current, _ = bench.oracle.latest(txn.line)
    window = ((1 << (8 * half)) - 1) << (8 * offset)
    return (data & ~window) | (current & window)


def expected_after(bench, txn, initial, initial_poison):
    return new_line(txn.op, txn.amo_op, txn.addr, txn.size, txn.endian, initial, initial_poison,
                    txn.write_data, txn.write_poison)


def memory_of(bench, line):
    return bench.sn[sn_port(line)].line_value(line)


def check_isolated(bench, txn, initial, initial_poison):
    """An atomic that met no other request: InitialData back, NewData in memory."""
    assert not txn.bad, f"{txn} completed as a bad request"
    if txn.op != Req.ATOMIC_STORE:
        assert (txn.data, txn.poison) == (initial, initial_poison), f"{txn} returned wrong InitialData"
    want = expected_after(bench, txn, initial, initial_poison)
    seen = memory_of(bench, txn.line)
    assert seen == want, f"{txn} left {seen[0]:#x}/{seen[1]:#x} in memory, expected {want[0]:#x}/{want[1]:#x}"


class AtomicTest(KhTest):
    def sn_atomics(self, bench):
        return sum(sn.atomics_total for sn in bench.sn)


class EveryKind(AtomicTest):
    far = False
    first_line = NEAR_LINE

    async def body(self, bench):
        if self.far:
            far_region(bench)
        rng = random.Random(11 + self.far)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        before = self.sn_atomics(bench)
        reads = MemoryReads(bench)
        kinds = list(every_kind())
        ports = list(range(12))
        batch = []
        for number, (op, size, amo_op, endian) in enumerate(kinds):
            line = self.first_line + number
            offset = rng.choice(legal_offsets(op, size))
            txn = atomic(op, line, offset, size, amo_op, endian)
            if op == Req.ATOMIC_COMPARE and rng.random() < 0.5:
                txn.write_data = compare_hit_data(bench, txn, rng)
            initial = bench.oracle.latest(line)
            batch.append((txn, initial))
            bench.rn[ports[number % len(ports)]].submit(txn)
            if len(batch) == 24 or number == len(kinds) - 1:
                await bench.wait_for(lambda: all(t.done for t, _ in batch), TXN_LIMIT, "a batch of atomics")
                await bench.settle()
                for done, (data, poison) in batch:
                    check_isolated(bench, done, data, poison)
                batch = []
        sent = self.sn_atomics(bench) - before
        expected = len(kinds) if self.far else 0
        assert sent == expected, f"{sent} atomics reached the SN-F ports, expected {expected}"
        if self.far:
            read = sum(reads.count(self.first_line + n) for n in range(len(kinds)))
            assert read == 0, f"far atomics issued {read} memory reads, expected none"
        print(f"atomics_checked={len(kinds)} far={int(self.far)}")


@pyuvm.test()
class EveryKindNear(EveryKind):
    pass


@pyuvm.test()
class EveryKindFar(EveryKind):
    far = True
    first_line = FAR_LINE + 0x100


class RaceOrder:
    """Memory read beats of the current line against the owner's snoop data at the home node."""

    def __init__(self, owner):
        self.owner = owner
        self.line = None
        self.slots = {}
        self.memory = []
        self.snoop = []

    def __call__(self, cycle, where, flit):
        kind = type(flit).__name__
        if where.startswith("HN>SN") and kind == "ReqFlit" and flit.opcode == Req.READ_NO_SNP:
            self.slots[(where[5:], flit.txn_id)] = flit.addr >> 6
        elif where.startswith("SN") and kind == "DatFlit" and flit.opcode == Dat.COMP_DATA:
            if self.slots.get((where[2:-3], flit.txn_id)) == self.line:
                self.memory.append(cycle)
        elif where == f"RN{self.owner}>HN" and kind == "DatFlit" and flit.opcode == Dat.SNP_RESP_DATA:
            self.snoop.append(cycle)

    def start(self, line):
        self.line = line
        self.memory = []
        self.snoop = []

    def order(self):
        if not self.memory or not self.snoop:
            return "no race"
        if max(self.memory) < min(self.snoop):
            return "memory before"
        if min(self.memory) > max(self.snoop):
            return "memory after"
        return "memory between"


class SpeculativeRace(AtomicTest):
    """RN-F 1 holds the line UD while the atomic's speculative read returns."""

    async def body(self, bench):
        rng = random.Random(21)
        owner = 1
        cases = 0
        race = RaceOrder(owner)
        bench.watchers.append(race)
        orders = {}
        for latency in (1, 6, 12, 24, 48):
            for gap in (0, 8):
                for op in (Req.ATOMIC_LOAD, Req.ATOMIC_SWAP, Req.ATOMIC_COMPARE, Req.ATOMIC_STORE):
                    line = NEAR_LINE + 0x400 + cases
                    sn = bench.sn[sn_port(line)]
                    sn.latency = latency
                    sn.beat_gap = gap
                    await bench.make_state(owner, line, CState.UD)
                    dirty = bench.rnf[owner].cache[line].data
                    size = 3
                    txn = random_atomic(rng, line, op=op, size=size)
                    if op == Req.ATOMIC_COMPARE:
                        txn.write_data = compare_hit_data(bench, txn, rng)
                    race.start(line)
                    await bench.run_txn(bench.rn[(cases % 11) + (cases % 11 >= owner)], txn, TXN_LIMIT)
                    await bench.settle()
                    orders[race.order()] = orders.get(race.order(), 0) + 1
                    assert bench.snoops_to(owner, line) == [Snp.UNIQUE], \
                        f"the UD owner got {bench.snoops_to(owner, line)}, expected SnpUnique"
                    assert bench.rnf[owner].state_of(line) == CState.I
                    check_isolated(bench, txn, dirty, 0)
                    cases += 1
        bench.watchers.remove(race)
        for sn in bench.sn:
            sn.latency = 10
            sn.beat_gap = 0
        print(f"atomic_speculative_races={cases} orders={orders}")
        # A speculative read is optional, but once the design issues one, every order must be met
        if set(orders) != {"no race"}:
            missing = {"memory before", "memory between", "memory after"} - set(orders)
            assert not missing, f"race orders not reached: {sorted(missing)} (seen {orders})"



@pyuvm.test()
class SpeculativeRaceNear(SpeculativeRace):
    pass


@pyuvm.test()
class OwnDirtyLine(AtomicTest):
    """An RN-F that holds the line UD sends the atomic and is snooped itself."""

    async def body(self, bench):
        rng = random.Random(31)
        for number, op in enumerate(sorted(ATOMICS)):
            for far in (False, True):
                port = number % 8
                line = (FAR_LINE if far else NEAR_LINE) + 0x600 + 2 * number + far
                if far:
                    far_region(bench)
                await bench.make_state(port, line, CState.UD)
                dirty = bench.rnf[port].cache[line].data
                txn = random_atomic(rng, line, op=op, size=2)
                await bench.run_txn(bench.rnf[port], txn, TXN_LIMIT)
                await bench.settle()
                assert bench.snoops_to(port, line) == [Snp.UNIQUE], \
                    f"the requester got {bench.snoops_to(port, line)} for its own dirty line"
                assert bench.rnf[port].state_of(line) == CState.I
                check_isolated(bench, txn, dirty, 0)


@pyuvm.test()
class AtomicStoreComp(AtomicTest):
    """AtomicStore merges Comp into CompDBIDResp only when no RN-F is snooped."""

    async def body(self, bench):
        rng = random.Random(41)
        for far in (False, True):
            if far:
                far_region(bench)
            base = (FAR_LINE if far else NEAR_LINE) + 0x700
            for holder, state in ((None, None), (2, CState.SC), (3, CState.UC), (4, CState.UD)):
                line = base + (0 if holder is None else holder)
                if state == CState.SC:
                    # A second reader leaves both copies shared
                    await bench.make_state(5, line, CState.UC)
                    await bench.make_state(holder, line, CState.SC)
                elif holder is not None:
                    await bench.make_state(holder, line, state)
                initial = bench.oracle.latest(line)
                txn = random_atomic(rng, line, op=Req.ATOMIC_STORE, size=3)
                await bench.run_txn(bench.rn[9], txn, TXN_LIMIT)
                await bench.settle()
                messages = [message for message, _ in txn.flit_errs]
                if holder is None:
                    assert messages == ["CompDBIDResp"], f"AtomicStore with no holder got {messages}"
                else:
                    assert messages == ["DBIDResp", "Comp"], f"AtomicStore with a holder got {messages}"
                    assert bench.snoops_to(holder, line) == [Snp.UNIQUE]
                check_isolated(bench, txn, *initial)


@pyuvm.test()
class SameLineMix(AtomicTest):
    """Atomics meet reads, stores, writes, CopyBacks and other atomics on four lines."""

    async def body(self, bench):
        lines = [NEAR_LINE + 0x800 + n for n in range(2)] + [FAR_LINE + 0x800 + n for n in range(2)]
        far_region(bench)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        weights = {"load": 20, "store": 25, "evict": 15, "readonce": 5, "wu": 8, "atomic": 25}
        for rnf in bench.rnf:
            rnf.max_outstanding = 4
            rnf.workload = CpuWorkload(lines, 0.3, 40, weights=weights)
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.2, 30, weights={"readonce": 30, "wu": 30, "atomic": 40})
        await bench.wait_for(lambda: all(node.workload.remaining <= 0 for node in bench.rn), 30000,
                             "the same-line streams to finish")
        await bench.drain(20000)
        print(f"same_line_atomics_far={self.sn_atomics(bench)}")
        assert self.sn_atomics(bench) > 0, "no far atomic reached an SN-F port"


@pyuvm.test()
class DamagedSet(AtomicTest):
    """An atomic that misses in a damaged set snoops every other connected RN-F."""

    async def body(self, bench):
        rng = random.Random(51)
        line = NEAR_LINE + 0x900
        await bench.make_state(0, line, CState.UD)
        dirty = bench.rnf[0].cache[line].data
        await bench.sf_inject_entry_bits(bench.FLIP, line, [PRESENCE_0, TAG_0])
        bench.model.damage(line)
        event = bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, line, (1, 16), "atomic lookup")
        txn = random_atomic(rng, line, op=Req.ATOMIC_LOAD, size=3)
        await bench.run_txn(bench.rn[8], txn, TXN_LIMIT)
        await bench.wait_events(event)
        await bench.settle()
        for port in range(8):
            assert bench.snoops_to(port, line) == [Snp.UNIQUE], \
                f"RN-F {port} got {bench.snoops_to(port, line)} for an atomic's damaged-set miss"
        check_isolated(bench, txn, dirty, 0)


@pyuvm.test()
class PoisonAndDerr(AtomicTest):
    """Poison per 64-bit chunk through InitialData and TxnData, and DERR from the SN-F."""

    async def body(self, bench):
        rng = random.Random(61)
        for far in (False, True):
            if far:
                far_region(bench)
            base = (FAR_LINE if far else NEAR_LINE) + 0xA00

            # Memory poisoned in the operand's chunk and in another chunk
            line = base
            sn = bench.sn[sn_port(line)]
            data, _ = sn.line_value(line)
            sn.set_line(line, data, 0x11)
            bench.oracle.history(line).entries[0] = (0, data, 0x11)
            txn = atomic(Req.ATOMIC_LOAD, line, 0, 3, amo_op=0)
            await bench.run_txn(bench.rn[8], txn, TXN_LIMIT)
            await bench.settle()
            check_isolated(bench, txn, data, 0x11)
            assert memory_of(bench, line)[1] == 0x11

            # Poisoned TxnData in the operand's chunk
            line = base + 1
            initial = bench.oracle.latest(line)
            txn = atomic(Req.ATOMIC_SWAP, line, 16, 3, poison=0x04)
            await bench.run_txn(bench.rn[9], txn, TXN_LIMIT)
            await bench.settle()
            check_isolated(bench, txn, *initial)
            assert memory_of(bench, line)[1] == 0x04

            # Poison outside the operand leaves the result clean
            line = base + 2
            initial = bench.oracle.latest(line)
            txn = atomic(Req.ATOMIC_COMPARE, line, 8, 4, poison=0x80)
            txn.write_data = compare_hit_data(bench, txn, rng)
            await bench.run_txn(bench.rn[10], txn, TXN_LIMIT)
            await bench.settle()
            check_isolated(bench, txn, *initial)

            # DERR on the memory read of the InitialData
            line = base + 3
            sn = bench.sn[sn_port(line)]
            sn.read_err[line] = Err.DERR
            txn = atomic(Req.ATOMIC_LOAD, line, 8, 3, amo_op=3)
            await bench.run_txn(bench.rn[11], txn, TXN_LIMIT)
            await bench.settle()
            assert txn.resp_err == Err.DERR, f"InitialData read with DERR completed {txn.resp_err.name}"
            del sn.read_err[line]


class HeldWriteComp:
    """Holds back the SN-F's Comp of WriteNoSnpFull to one line and logs the SN-F flits of that line."""

    def __init__(self, bench, line):
        self.line = line
        self.sn = bench.sn[sn_port(line)]
        self.sn.write_resp = "split"
        self.send = self.sn._send_rsp
        self.sn._send_rsp = self.respond
        self.holding = True
        self.held = []
        self.write_ids = set()
        self.order = []

    def respond(self, opcode, write, when, err):
        if self.holding and opcode == Rsp.COMP and isinstance(write, SnWrite) and write.line == self.line:
            self.held.append((write, err))
            return
        self.send(opcode, write, when, err)

    def release(self, cycle):
        self.holding = False
        for write, err in self.held:
            self.send(Rsp.COMP, write, cycle + 1, err)
        self.held = []

    def __call__(self, cycle, where, flit):
        kind = type(flit).__name__
        if where.startswith("HN>SN") and kind == "ReqFlit" and flit.addr >> 6 == self.line:
            if flit.opcode == Req.WRITE_NO_SNP_FULL:
                self.write_ids.add(flit.txn_id)
            self.order.append((cycle, flit.op_name()))
        elif where.startswith("SN") and kind == "RspFlit" and flit.opcode == Rsp.COMP \
                and flit.txn_id in self.write_ids:
            self.write_ids.discard(flit.txn_id)
            self.order.append((cycle, "COMP"))

    def cycles_of(self, name):
        return [cycle for cycle, what in self.order if what == name]


@pyuvm.test()
class FarAtomicWaitsForWriteComp(AtomicTest):
    """Protocol model case C7: a far atomic meets a UD owner whose data write has its Comp held."""

    async def body(self, bench):
        line = FAR_LINE + 0xB00
        hold = 300
        far_region(bench)
        await bench.make_state(0, line, CState.UC)
        assert bench.rnf[0].store(line, bench.cycle), "RN-F 0 could not store to its UC line"
        dirty = bench.rnf[0].cache[line].data

        held = HeldWriteComp(bench, line)
        bench.watchers.append(held)
        txn = atomic(Req.ATOMIC_LOAD, line, 8, 3, amo_op=0, data=random.Random(71).getrandbits(512))
        bench.rn[1].submit(txn)
        await bench.wait_for(lambda: held.held, TXN_LIMIT, "the SN-F to receive RN-F 0's dirty data")
        stalled = bench.cycle
        await bench.cycles(hold)
        early = [cycle for cycle, what in held.order if what != "WRITE_NO_SNP_FULL"]
        assert not early, f"{held.order} reached the SN-F while the write's Comp was held since cycle {stalled}"
        assert not txn.done, f"{txn} completed while the snoop data write had no Comp"
        held.release(bench.cycle)
        await bench.wait_for(lambda: txn.done, TXN_LIMIT, "the far atomic after the released Comp")
        await bench.settle()
        bench.watchers.remove(held)

        writes = held.cycles_of("WRITE_NO_SNP_FULL")
        comps = held.cycles_of("COMP")
        atomics = held.cycles_of("ATOMIC_LOAD")
        print(f"c7_order={held.order}")
        assert len(writes) == 1 and len(comps) == 1 and len(atomics) == 1, \
            f"SN-F flits of line {line:#x}: {held.order}, expected WriteNoSnpFull, Comp, AtomicLoad"
        assert writes[0] < comps[0] < atomics[0], f"SN-F flits of line {line:#x} in the order {held.order}"
        assert bench.snoops_to(0, line) == [Snp.UNIQUE], f"RN-F 0 got {bench.snoops_to(0, line)}"
        assert bench.rnf[0].state_of(line) == CState.I
        assert txn.resp_state == CState.I, f"{txn} completed with CompData {txn.resp_state.name}"
        check_isolated(bench, txn, dirty, 0)



# -----------------------------------------------------------------------------
# Far atomics with an error in the snoop data and in its memory write
# -----------------------------------------------------------------------------

SN_NODES = (13, 14)
DIRTY_PASSED = (1, CState.I, 1)


def logged_errors(bench, line, kind=ErrKind.SN_RESP):
    """Errors of kind logged with line's address, counting every merged error."""
    return sum(event.count for _, _, event in bench.errlog.events if event.kind == kind and event.addr == line << 6)


@pyuvm.test()
class FarAtomicSnoopAndWriteErrors(AtomicTest):
    """A UD owner answers the far atomic's SnpUnique with DERR data, and the SN-F answers its write with NDERR.

    The snoop error is logged, because the CompData of a far AtomicLoad,
    AtomicSwap or AtomicCompare carries the SN-F's own RespErr. The write
    error is carried by that CompData or logged. Neither may be lost, one
    atomic at a time or eight at once, and ERR_COUNT must add up."""

    async def body(self, bench):
        attach_registers(bench)
        far_region(bench)
        rng = random.Random(83)
        kinds = ((Req.ATOMIC_LOAD, 3), (Req.ATOMIC_SWAP, 3), (Req.ATOMIC_COMPARE, 4))
        rounds = [[(kind, 0)] for kind in kinds] + [[(kinds[n % 3], n) for n in range(8)]]
        base = FAR_LINE + 0xC00
        for number, atomics in enumerate(rounds):
            txns = []
            for (op, size), owner in atomics:
                line = base
                base += 1
                await bench.make_state(owner, line, CState.UD)
                bench.rnf[owner].snoop_plan[line] = {"choice": DIRTY_PASSED, "resp_err": Err.DERR}
                bench.sn[sn_port(line)].write_err[line] = Err.NDERR
                # The port of a far atomic's snoop error is not fixed by section 11.1
                for node in SN_NODES + (12,):
                    bench.errlog.expect(ErrKind.SN_RESP, node, line << 6, count=(0, 2), what=f"{op.name} errors")
                txns.append(atomic(op, line, 0, size, amo_op=0, data=rng.getrandbits(512)))
            for txn, ((_, _), owner) in zip(txns, atomics):
                bench.rn[(owner + 1) % 8].submit(txn)
            await bench.wait_for(lambda: all(t.done for t in txns), TXN_LIMIT, f"round {number} of far atomics")
            await bench.settle()
            for txn in txns:
                carried = txn.resp_err == Err.NDERR
                want = 1 if carried else 2
                seen = logged_errors(bench, txn.line)
                if seen != want:
                    bench.errors.error(f"{txn}: {seen} EVT_ERR_SN_RESP logged for line {txn.line:#x}, expected "
                                       f"{want} (CompData carries {txn.resp_err.name})")
                if txn.resp_err not in (Err.OK, Err.NDERR):
                    bench.errors.error(f"{txn}: CompData carries {txn.resp_err.name}, expected the SN-F's OK "
                                       "or the write's NDERR")
            await bench.cycles(8)
            await bench.errlog.compare_registers(bench.apb, bench.regs, f"round {number} of far atomics")
            bench.errors.check()
