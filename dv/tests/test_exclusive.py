# =============================================================================
# test_exclusive.py  Exclusive monitors at the ports
# =============================================================================

import random

import cocotb
import pyuvm

from khtb.directed import MemoryWrites
from khtb.env import KhTest
from khtb.flits import NUM_RNF, CState, Err, Req
from khtb.nodes import Txn
from khtb.workload import random_atomic

RNI = 8
LPS = 8
BASE = 0x40_0000
TXN_LIMIT = 5000


def excl(op, line, lp, **options):
    fields = dict(options.pop("fields", {}))
    fields.update(excl=1, lp_id=lp)
    return Txn(op, line << 6, fields=fields, **options)


async def run_all(bench, pairs, what):
    """Submit (port, txn) pairs at once and wait for every one."""
    for port, txn in pairs:
        bench.rn[port].submit(txn)
    await bench.wait_for(lambda: all(txn.done for _, txn in pairs), TXN_LIMIT, what)
    for port, txn in pairs:
        assert txn.result is None, f"{txn} on port {port} ended {txn.result}"


def memory_of(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)[0]


def exok(txn):
    return txn.resp_err == Err.EXOK


class ExclusiveTest(KhTest):
    def counts(self, bench):
        return bench.model.excl_passed, bench.model.excl_failed

    async def load_pair(self, bench, port, lp, line, data=None):
        read = await bench.run_txn(bench.rn[port], excl(Req.READ_NO_SNP, line, lp))
        assert exok(read), f"exclusive ReadNoSnp of line {line:#x} ended {read.resp_err.name}"
        store = await bench.run_txn(bench.rn[port], excl(Req.WRITE_NO_SNP_FULL, line, lp, data=data))
        return store


# -----------------------------------------------------------------------------
# Passing pairs, every monitor at once
# -----------------------------------------------------------------------------

@pyuvm.test()
class EveryMonitorPasses(ExclusiveTest):
    """64 monitors hold 64 lines at once, and every store passes."""

    async def body(self, bench):
        rng = random.Random(3)
        lines = {(p, lp): BASE + 0x40 * p + lp for p in range(NUM_RNF) for lp in range(LPS)}
        reads = [(p, excl(Req.READ_NO_SNP, line, lp)) for (p, lp), line in lines.items()]
        await run_all(bench, reads, "64 exclusive reads")
        assert all(exok(txn) for _, txn in reads), "an exclusive read ended without EXOK"

        stores = [(p, excl(Req.WRITE_NO_SNP_FULL, line, lp, data=rng.getrandbits(512)))
                  for (p, lp), line in lines.items()]
        await run_all(bench, stores, "64 exclusive stores")
        await bench.settle()
        failed = [txn for _, txn in stores if not exok(txn)]
        assert not failed, f"{len(failed)} stores failed, first {failed[0]}"
        for _, txn in stores:
            assert memory_of(bench, txn.line) == txn.write_data, f"{txn} not in memory"
        assert self.counts(bench) == (64, 0), f"model counted {self.counts(bench)}"


@pyuvm.test()
class EveryMonitorOnOneLine(ExclusiveTest):
    """64 monitors hold one line. One store passes and clears the other 63."""

    async def body(self, bench):
        line = BASE + 0x1000
        reads = [(p, excl(Req.READ_NO_SNP, line, lp)) for p in range(NUM_RNF) for lp in range(LPS)]
        await run_all(bench, reads, "64 exclusive reads of one line")
        first = await bench.run_txn(bench.rn[3], excl(Req.WRITE_NO_SNP_PTL, line, 4, size=3))
        assert exok(first), f"the first store ended {first.resp_err.name}"
        stores = [(p, excl(Req.WRITE_NO_SNP_FULL, line, lp)) for p in range(NUM_RNF) for lp in range(LPS)]
        await run_all(bench, stores, "64 exclusive stores to one line")
        passed = [(p, txn.fields["lp_id"]) for p, txn in stores if exok(txn)]
        assert passed == [(3, 4)], f"stores of monitors {passed} passed, expected only (3, 4)"
        await bench.settle()
        assert memory_of(bench, line) == stores[3 * LPS + 4][1].write_data


# -----------------------------------------------------------------------------
# Failing stores
# -----------------------------------------------------------------------------

@pyuvm.test()
class StoreAfterOtherStore(ExclusiveTest):
    """Two monitors on one line: the store that comes first in line order passes."""

    async def body(self, bench):
        line = BASE + 0x2000
        for p in (0, 1):
            await bench.run_txn(bench.rn[p], excl(Req.READ_NO_SNP, line, 0))
        first = await bench.run_txn(bench.rn[0], excl(Req.WRITE_NO_SNP_FULL, line, 0))
        second = await bench.run_txn(bench.rn[1], excl(Req.WRITE_NO_SNP_FULL, line, 0))
        assert exok(first) and second.resp_err == Err.OK, \
            f"stores ended {first.resp_err.name} and {second.resp_err.name}, expected EXOK and OK"
        await bench.settle()
        assert memory_of(bench, line) == first.write_data, "memory holds the failing store's data"
        assert bench.rn[1].exclusive_failed == 1

        # Both at once: exactly one passes and its data stays
        winners = {}
        for round_ in range(16):
            line = BASE + 0x2100 + round_
            for p in (0, 5):
                await bench.run_txn(bench.rn[p], excl(Req.READ_NO_SNP, line, 2))
            stores = [(p, excl(Req.WRITE_NO_SNP_FULL, line, 2)) for p in (0, 5)]
            await run_all(bench, stores, "two racing stores")
            passed = [p for p, txn in stores if exok(txn)]
            assert len(passed) == 1, f"round {round_}: ports {passed} passed"
            await bench.settle()
            won = dict(stores)[passed[0]]
            assert memory_of(bench, line) == won.write_data
            winners[passed[0]] = winners.get(passed[0], 0) + 1
        print(f"racing_store_winners={winners}")


@pyuvm.test()
class PlainRequestsClear(ExclusiveTest):
    """Every clearing opcode ends the monitors of its line, and the others leave them."""

    async def body(self, bench):
        line = BASE + 0x3000
        clearing = [
            (RNI, Txn(Req.WRITE_NO_SNP_FULL, line << 6)),
            (RNI + 1, Txn(Req.WRITE_NO_SNP_PTL, line << 6, size=2)),
            (RNI, Txn(Req.WRITE_UNIQUE_FULL, line << 6)),
            (RNI + 2, Txn(Req.WRITE_UNIQUE_PTL, line << 6, size=4)),
            (6, Txn(Req.READ_UNIQUE, line << 6)),
            (6, Txn(Req.MAKE_UNIQUE, line << 6)),
            (RNI + 3, Txn(Req.MAKE_INVALID, line << 6)),
            # excl is ignored on RN-I ports, so this is a plain write
            (RNI, excl(Req.WRITE_NO_SNP_FULL, line, 0)),
        ]
        keeping = [
            (RNI, Txn(Req.READ_ONCE, line << 6)),
            (RNI, Txn(Req.READ_NO_SNP, line << 6)),
            (RNI + 1, Txn(Req.CLEAN_SHARED, line << 6)),
            (RNI + 1, Txn(Req.CLEAN_INVALID, line << 6)),
            (6, Txn(Req.READ_SHARED, line << 6)),
            # excl from an RN-I read is ignored, so no EXOK
            (RNI + 2, excl(Req.READ_NO_SNP, line, 0)),
        ]
        for number, (port, txn) in enumerate(clearing + keeping):
            line_now = line + number
            txn.addr = (line_now << 6) | (txn.addr & 63)
            txn.line = line_now
            await bench.run_txn(bench.rn[0], excl(Req.READ_NO_SNP, line_now, 1))
            await bench.run_txn(bench.rn[port], txn)
            assert txn.resp_err == Err.OK, f"{txn} ended {txn.resp_err.name}"
            # The RN-F that took the line unique gives it back first
            if bench.rnf[6].state_of(line_now) != CState.I:
                await bench.op(6, Req.WRITE_BACK_FULL if bench.rnf[6].state_of(line_now) == CState.UD
                               else Req.EVICT, line_now)
            store = await bench.run_txn(bench.rn[0], excl(Req.WRITE_NO_SNP_FULL, line_now, 1))
            want = Err.OK if number < len(clearing) else Err.EXOK
            assert store.resp_err == want, \
                f"store after {txn.op.name} from port {port} ended {store.resp_err.name}, expected {want.name}"


@pyuvm.test()
class TwoLpidsOfOnePort(ExclusiveTest):
    async def body(self, bench):
        line_a, line_b = BASE + 0x4000, BASE + 0x4001
        for lp, line in ((1, line_a), (5, line_b)):
            await bench.run_txn(bench.rn[2], excl(Req.READ_NO_SNP, line, lp))
        for lp, line in ((5, line_b), (1, line_a)):
            store = await bench.run_txn(bench.rn[2], excl(Req.WRITE_NO_SNP_FULL, line, lp))
            assert exok(store), f"lp {lp} store ended {store.resp_err.name}"

        # Same line: the second LP's store fails after the first passes
        for lp in (1, 5):
            await bench.run_txn(bench.rn[2], excl(Req.READ_NO_SNP, line_a, lp))
        first = await bench.run_txn(bench.rn[2], excl(Req.WRITE_NO_SNP_FULL, line_a, 5))
        second = await bench.run_txn(bench.rn[2], excl(Req.WRITE_NO_SNP_FULL, line_a, 1))
        assert exok(first) and second.resp_err == Err.OK

        # A monitor moved to another line no longer passes on the first
        await bench.run_txn(bench.rn[2], excl(Req.READ_NO_SNP, line_a, 3))
        await bench.run_txn(bench.rn[2], excl(Req.READ_NO_SNP, line_b, 3))
        moved = await bench.run_txn(bench.rn[2], excl(Req.WRITE_NO_SNP_FULL, line_a, 3))
        assert moved.resp_err == Err.OK, "a store passed on the monitor's previous line"


# -----------------------------------------------------------------------------
# Exclusive CleanUnique
# -----------------------------------------------------------------------------

@pyuvm.test()
class CleanUniquePassAndFail(ExclusiveTest):
    async def body(self, bench):
        line = BASE + 0x5000
        for p in (0, 1):
            read = await bench.run_txn(bench.rn[p], excl(Req.READ_SHARED, line, 0))
            assert exok(read), f"exclusive ReadShared ended {read.resp_err.name}"

        # A forwarding snoop may leave the first reader in I. A plain read
        # brings the line back and leaves the monitors as they are.
        if bench.rnf[0].state_of(line) != CState.SC:
            await bench.op(0, Req.READ_SHARED, line)
        assert bench.rnf[0].state_of(line) == CState.SC and bench.rnf[1].state_of(line) == CState.SC

        # Monitor (1, 3) was never set, so its CleanUnique fails quietly
        mark = bench.cycle
        fail = await bench.run_txn(bench.rn[1], excl(Req.CLEAN_UNIQUE, line, 3))
        assert fail.resp_state == CState.SC and fail.resp_err == Err.OK, \
            f"failing CleanUnique got {fail.resp_state.name} {fail.resp_err.name}, expected SC OK"
        assert not bench.snoops_to(0, line, mark), "failing CleanUnique snooped RN-F 0"
        assert bench.rnf[0].state_of(line) == CState.SC and bench.rnf[1].state_of(line) == CState.SC

        # RN-F 0 passes, RN-F 1 is invalidated and its monitor cleared
        win = await bench.run_txn(bench.rn[0], excl(Req.CLEAN_UNIQUE, line, 0))
        assert win.resp_state == CState.UC and exok(win), \
            f"passing CleanUnique got {win.resp_state.name} {win.resp_err.name}, expected UC EXOK"
        assert bench.rnf[0].store(line, bench.cycle)
        assert bench.rnf[1].state_of(line) == CState.I

        # RN-F 1 reads again without excl and keeps SC, but its monitor is gone
        await bench.op(1, Req.READ_SHARED, line)
        mark = bench.cycle
        late = await bench.run_txn(bench.rn[1], excl(Req.CLEAN_UNIQUE, line, 0))
        assert late.resp_state == CState.SC and late.resp_err == Err.OK
        assert not bench.snoops_to(0, line, mark)


@pyuvm.test()
class ExclusiveReadFromDirtyOwner(ExclusiveTest):
    """An exclusive read of a line another RN-F holds dirty still returns EXOK."""

    async def body(self, bench):
        for index in range(8):
            line = BASE + 0x5800 + index
            await bench.op(1, Req.READ_UNIQUE, line)
            assert bench.rnf[1].store(line, bench.cycle)
            read = await bench.run_txn(bench.rn[0], excl(Req.READ_SHARED, line, index % LPS))
            assert exok(read), f"exclusive ReadShared of a dirty line ended {read.resp_err.name}"


# -----------------------------------------------------------------------------
# Disconnect
# -----------------------------------------------------------------------------

@pyuvm.test()
class DisconnectClears(ExclusiveTest):
    async def body(self, bench):
        for lp in range(LPS):
            for port in (4, 5):
                await bench.run_txn(bench.rn[port], excl(Req.READ_NO_SNP, BASE + 0x6000 + lp, lp))
        bench.disconnect_node(4)
        await bench.wait_for(lambda: not bench.rnf[4].syscoack and not bench.rnf[4].syscoreq, 4000,
                             "RN-F 4 to leave")
        await bench.cycles(200)
        bench.reconnect_node(4)
        await bench.wait_for(lambda: bench.rnf[4].connected, 4000, "RN-F 4 to rejoin")
        for lp in range(LPS):
            gone = await bench.run_txn(bench.rn[4], excl(Req.WRITE_NO_SNP_FULL, BASE + 0x6000 + lp, lp))
            assert gone.resp_err == Err.OK, f"RN-F 4 lp {lp} store passed after a disconnect"
        # RN-F 5's monitors were on the same lines, and RN-F 4's failing
        # stores do not clear them
        for lp in range(LPS):
            kept = await bench.run_txn(bench.rn[5], excl(Req.WRITE_NO_SNP_FULL, BASE + 0x6000 + lp, lp))
            assert exok(kept), f"RN-F 5 lp {lp} store failed"


@pyuvm.test()
class ResetClearsInTraffic(ExclusiveTest):
    """A home-node reset while exclusive loops run: every monitor is gone after it."""

    async def body(self, bench):
        lines = {(p, lp): BASE + 0x6800 + 8 * p + lp for p in range(NUM_RNF) for lp in (0, 7)}
        reads = [(p, excl(Req.READ_NO_SNP, line, lp)) for (p, lp), line in lines.items()]
        await run_all(bench, reads, "exclusive reads before the reset")
        busy = [(p, excl(Req.READ_NO_SNP, line + 0x100, lp)) for (p, lp), line in lines.items()]
        for port, txn in busy:
            bench.rn[port].submit(txn)
        await bench.cycles(6)
        await bench.reset(3)
        await bench.wait_connected()
        stores = [(p, excl(Req.WRITE_NO_SNP_FULL, line, lp)) for (p, lp), line in lines.items()]
        await run_all(bench, stores, "exclusive stores after the reset")
        passed = [txn for _, txn in stores if exok(txn)]
        assert not passed, f"{len(passed)} stores passed on monitors set before the reset"


# -----------------------------------------------------------------------------
# Exclusive pairs of an RN-F that is not connected
# -----------------------------------------------------------------------------

UNCONNECTED = 2
UNCONNECTED_LINE = 0x45A72540 >> 6
LEAVE_LIMIT = 4000


class UnconnectedTest(ExclusiveTest):
    """RN-F 2 leaves before the pairs, so it sends them with SYSCOREQ low."""

    async def leave(self, bench):
        bench.disconnect_node(UNCONNECTED)
        rnf = bench.rnf[UNCONNECTED]
        await bench.wait_for(lambda: not rnf.syscoreq and not rnf.syscoack, LEAVE_LIMIT,
                             f"RN-F {UNCONNECTED} to leave")

    async def join(self, bench):
        bench.reconnect_node(UNCONNECTED)
        await bench.wait_for(lambda: bench.rnf[UNCONNECTED].connected, LEAVE_LIMIT,
                             f"RN-F {UNCONNECTED} to reconnect")

    async def load(self, bench, line, lp=UNCONNECTED):
        read = await bench.run_txn(bench.rn[UNCONNECTED], excl(Req.READ_NO_SNP, line, lp))
        assert exok(read), f"exclusive ReadNoSnp of line {line:#x} ended {read.resp_err.name}"

    async def store(self, bench, line, data, passes, what, lp=UNCONNECTED):
        # The SN-F can answer a write before its data lands, so memory is read once the port is quiet
        await bench.settle()
        before = memory_of(bench, line)
        store = await bench.run_txn(bench.rn[UNCONNECTED], excl(Req.WRITE_NO_SNP_FULL, line, lp, data=data))
        await bench.settle()
        if passes:
            assert exok(store), f"exclusive store {what} ended {store.resp_err.name}, expected EXOK"
            assert memory_of(bench, line) == data, f"exclusive store {what} passed but memory holds other data"
        else:
            assert store.resp_err == Err.OK, f"exclusive store {what} ended {store.resp_err.name}, expected OK"
            assert memory_of(bench, line) == before, f"failing exclusive store {what} changed memory"


@pyuvm.test()
class UnconnectedPairsPass(UnconnectedTest):
    """Ten load and store pairs of RN-F 2 with SYSCOREQ low: every store passes and is written."""

    async def body(self, bench):
        rng = random.Random(14)
        await self.leave(bench)
        before = self.counts(bench)
        for round_ in range(10):
            assert not bench.rnf[UNCONNECTED].syscoreq
            await self.load(bench, UNCONNECTED_LINE)
            await self.store(bench, UNCONNECTED_LINE, rng.getrandbits(512), True, f"of round {round_}")
        passed, failed = self.counts(bench)
        assert (passed - before[0], failed - before[1]) == (10, 0), \
            f"the model counted {passed - before[0]} passing and {failed - before[1]} failing stores"
        await self.join(bench)


@pyuvm.test()
class UnconnectedPairOtherWriter(UnconnectedTest):
    """A write of another requester between RN-F 2's load and store makes the store fail."""

    async def body(self, bench):
        rng = random.Random(15)
        await self.leave(bench)
        line = UNCONNECTED_LINE + 1
        await self.load(bench, line)
        other = rng.getrandbits(512)
        await bench.run_txn(bench.rn[RNI], Txn(Req.WRITE_NO_SNP_FULL, line << 6, data=other))
        await self.store(bench, line, rng.getrandbits(512), False, "after an RN-I write")
        assert memory_of(bench, line) == other

        # A passing exclusive store of a connected RN-F clears the monitor too
        line += 1
        await bench.run_txn(bench.rn[3], excl(Req.READ_NO_SNP, line, UNCONNECTED))
        await self.load(bench, line)
        winner = await bench.run_txn(bench.rn[3], excl(Req.WRITE_NO_SNP_FULL, line, UNCONNECTED,
                                                       data=rng.getrandbits(512)))
        assert exok(winner), f"RN-F 3 exclusive store ended {winner.resp_err.name}"
        await self.store(bench, line, rng.getrandbits(512), False, "after RN-F 3's passing store")

        # Other monitors of the line are cleared, and the store's own stays set
        line += 1
        await self.load(bench, line)
        await self.load(bench, line, lp=5)
        await self.store(bench, line, rng.getrandbits(512), True, "of monitor 2", lp=UNCONNECTED)
        await self.store(bench, line, rng.getrandbits(512), False, "of monitor 5", lp=5)
        await self.store(bench, line, rng.getrandbits(512), True, "of monitor 2 again", lp=UNCONNECTED)
        await self.join(bench)


@pyuvm.test()
class UnconnectedPairAcrossConnect(UnconnectedTest):
    """RN-F 2 connects between its load and store: the store passes. A disconnect between them fails it."""

    async def body(self, bench):
        rng = random.Random(16)
        await self.leave(bench)
        line = UNCONNECTED_LINE + 8
        await self.load(bench, line)
        await self.join(bench)
        await self.store(bench, line, rng.getrandbits(512), True, "after a connect")

        await self.load(bench, line)
        await self.leave(bench)
        await self.store(bench, line, rng.getrandbits(512), False, "after a disconnect")

        await self.load(bench, line)
        await self.join(bench)
        await self.leave(bench)
        await self.store(bench, line, rng.getrandbits(512), False, "after a connect and a disconnect")

        await self.load(bench, line)
        await self.store(bench, line, rng.getrandbits(512), True, "after a new load")
        await self.join(bench)


# -----------------------------------------------------------------------------
# Exclusives meeting atomics
# -----------------------------------------------------------------------------

@pyuvm.test()
class AtomicsClear(ExclusiveTest):
    async def body(self, bench):
        rng = random.Random(5)
        line = BASE + 0x7000
        for p in range(4):
            await bench.run_txn(bench.rn[p], excl(Req.READ_NO_SNP, line, 2))
        await bench.run_txn(bench.rn[RNI], random_atomic(rng, line))
        for p in range(4):
            store = await bench.run_txn(bench.rn[p], excl(Req.WRITE_NO_SNP_FULL, line, 2))
            assert store.resp_err == Err.OK, f"RN-F {p} store passed after an atomic"

        # Store and atomic at once: the model checks the outcome against the
        # line order it finds
        outcomes = {}
        for round_ in range(24):
            line = BASE + 0x7100 + round_
            await bench.run_txn(bench.rn[1], excl(Req.READ_NO_SNP, line, 0))
            store = excl(Req.WRITE_NO_SNP_FULL, line, 0)
            atomic = random_atomic(rng, line)
            first, second = (atomic, store) if round_ % 2 else (store, atomic)
            ports = {id(atomic): bench.rn[RNI + round_ % 4], id(store): bench.rn[1]}
            ports[id(first)].submit(first)
            await bench.cycles(round_ % 5)
            ports[id(second)].submit(second)
            await bench.wait_for(lambda: store.done and atomic.done, TXN_LIMIT, "store and atomic")
            outcomes[store.resp_err.name] = outcomes.get(store.resp_err.name, 0) + 1
        print(f"store_against_atomic={outcomes}")
        assert len(outcomes) == 2, f"racing stores all ended the same way: {outcomes}"


# -----------------------------------------------------------------------------
# Random exclusive loops
# -----------------------------------------------------------------------------

@pyuvm.test()
class RandomLoops(ExclusiveTest):
    """Load-exclusive and store-exclusive loops on a few lines, with plain
    writes and atomics from the RN-I ports."""

    async def body(self, bench):
        rng = random.Random(9)
        lines = [BASE + 0x8000 + n for n in range(3)]
        before = self.counts(bench)
        done = []

        async def loop(port, lp, count):
            local = random.Random(port * 8 + lp)
            for _ in range(count):
                line = local.choice(lines)
                await bench.run_txn(bench.rn[port], excl(Req.READ_NO_SNP, line, lp))
                await bench.cycles(local.randrange(8))
                await bench.run_txn(bench.rn[port],
                                    excl(Req.WRITE_NO_SNP_PTL, line, lp, size=3)
                                    if local.random() < 0.5 else
                                    excl(Req.WRITE_NO_SNP_FULL, line, lp))
            done.append((port, lp))

        async def disturb(count):
            for _ in range(count):
                line = rng.choice(lines)
                port = RNI + rng.randrange(4)
                txn = random_atomic(rng, line) if rng.random() < 0.5 else Txn(Req.WRITE_NO_SNP_FULL, line << 6)
                await bench.run_txn(bench.rn[port], txn)
                await bench.cycles(rng.randrange(40, 120))
            done.append("io")

        workers = [(p, lp) for p in range(4) for lp in (0, 6)]
        for port, lp in workers:
            cocotb.start_soon(loop(port, lp, 30))
        cocotb.start_soon(disturb(40))
        await bench.wait_for(lambda: len(done) == len(workers) + 1, 200000, "the exclusive loops")
        passed = self.counts(bench)[0] - before[0]
        failed = self.counts(bench)[1] - before[1]
        print(f"exclusive_passed={passed} exclusive_failed={failed}")
        assert passed > 20 and failed > 20, f"{passed} passed and {failed} failed, too few of either"


# -----------------------------------------------------------------------------
# Ordered write streams
# -----------------------------------------------------------------------------

ORDERED_WRITES = (Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL, Req.WRITE_UNIQUE_FULL,
                  Req.WRITE_UNIQUE_PTL)


def ordered(op, line, stream, **options):
    fields = dict(options.pop("fields", {}))
    fields.update(order=1, stream_id=stream)
    return Txn(op, line << 6, fields=fields, **options)


@pyuvm.test()
class OrderedWriteStreams(KhTest):
    """Streams of ordered writes, with SN-F write responses held for random
    times so that they return out of order. Each stream's writes must reach
    memory and complete in issue order."""

    async def body(self, bench):
        rng = random.Random(13)
        for sn in bench.sn:
            sn.write_jitter = 40
        writes = MemoryWrites(bench)
        streams = {}
        line = BASE + 0x10000
        for port in range(RNI, RNI + 4):
            for stream in (3, 12):
                txns = []
                for _ in range(12):
                    op = rng.choice(ORDERED_WRITES)
                    size = 6 if op in (Req.WRITE_NO_SNP_FULL, Req.WRITE_UNIQUE_FULL) else 4
                    txns.append(ordered(op, line, stream, size=size))
                    line += 1
                streams[(port, stream)] = txns
        # The two streams of a port interleave in its queue
        for port in range(RNI, RNI + 4):
            for pair in zip(streams[(port, 3)], streams[(port, 12)]):
                for txn in pair:
                    bench.rn[port].submit(txn)
        every = [txn for txns in streams.values() for txn in txns]
        await bench.wait_for(lambda: all(txn.done for txn in every), 60000, "the ordered streams")
        await bench.settle()

        crossings = 0
        for key, txns in streams.items():
            cycles = [writes.first.get(txn.line) for txn in txns]
            assert None not in cycles, f"stream {key}: a write never reached memory"
            assert cycles == sorted(cycles) and len(set(cycles)) == len(cycles), \
                f"stream {key}: memory writes at cycles {cycles}, not in issue order"
            done = [txn.done_cycle for txn in txns]
            assert done == sorted(done), f"stream {key}: completions at cycles {done}, not in issue order"
            crossings += sum(bench.sn_of(a.line) != bench.sn_of(b.line) for a, b in zip(txns, txns[1:]))
        for sn in bench.sn:
            sn.write_jitter = 0
        print(f"ordered_writes={len(every)} sn_port_changes={crossings}")


@pyuvm.test()
class OrderedReadsGetReceipt(KhTest):
    async def body(self, bench):
        line = BASE + 0x11000
        reads = []
        for number in range(16):
            op = Req.READ_ONCE if number % 2 else Req.READ_NO_SNP
            reads.append((RNI + number % 4, ordered(op, line + number, number % 3)))
        await run_all(bench, reads, "ordered reads")
        for _, txn in reads:
            assert txn.receipt is not None and txn.receipt < txn.done_cycle, \
                f"{txn} got no ReadReceipt before its data"
        # Unordered reads and RN-F reads get none, which the port models check
        plain = [(RNI, Txn(Req.READ_NO_SNP, (line + 20) << 6)),
                 (0, ordered(Req.READ_NO_SNP, line + 21, 1))]
        await run_all(bench, plain, "reads without receipt")
        assert all(txn.receipt is None for _, txn in plain)
