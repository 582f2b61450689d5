# =============================================================================
# test_model_cases.py  Protocol model counterexamples at the top level
# =============================================================================

import pyuvm

from khtb.directed import MemoryReads, PreparedTest, SetPlru, bank_of, same_set, snoop_entries
from khtb.env import KhTest
from khtb.flits import CState, ErrKind, Req, Snp
from khtb.nodes import Txn

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
LINE = 0xC000
HOLD_CYCLES = 300


# -----------------------------------------------------------------------------
# Line held until CompAck
# -----------------------------------------------------------------------------

@pyuvm.test()
class CompDataHeldBeforeCompAck(PreparedTest):
    """RN-F 0 has no DAT credit, so its CompData waits while RN-F 1 reads the same line."""

    def prepare(self, bench):
        self.held = bench.rn_links[0].rx["dat"]
        self.held.hold = True

    async def body(self, bench):
        line = LINE
        bench.rnf[0].snoop_choice = "first"
        first = Txn(Req.READ_SHARED, line << 6)
        second = Txn(Req.READ_SHARED, line << 6)
        bench.rnf[0].submit(first)
        await bench.cycles(1)
        bench.rnf[1].submit(second)

        await bench.cycles(HOLD_CYCLES)
        assert not first.done, "RN-F 0 received CompData without a DAT credit"
        assert not snoop_entries(bench, 0, line), "RN-F 0 was snooped before its CompData and CompAck"
        assert not second.done, "RN-F 1 completed while RN-F 0 had not acknowledged the line"

        self.held.hold = False
        await bench.wait_for(lambda: first.done and second.done, 2000, "both reads")
        assert first.resp_state == UC, f"RN-F 0 was granted {first.resp_state.name}, expected UC"
        assert second.resp_state == SC, f"RN-F 1 was granted {second.resp_state.name}, expected SC"
        snoops = snoop_entries(bench, 0, line)
        assert [op for _, op, _ in snoops] in ([Snp.NOT_SHARED_DIRTY], [Snp.NOT_SHARED_DIRTY_FWD]), f"RN-F 0 snoops {snoops}"
        assert snoops[0][0] > first.done_cycle, \
            f"RN-F 0 snooped in cycle {snoops[0][0]}, its CompAck left in cycle {first.done_cycle + 1}"
        assert bench.rnf[0].state_of(line) == SC and bench.rnf[1].state_of(line) == SC

        # A ReadUnique invalidates both holders of the shared entry
        await bench.op(2, Req.READ_UNIQUE, line)
        assert snoop_entries(bench, 0, line)[-1][1] == Snp.CLEAN_INVALID
        assert [op for _, op, _ in snoop_entries(bench, 1, line)] == [Snp.CLEAN_INVALID]


# -----------------------------------------------------------------------------
# Full victim buffer and take-back
# -----------------------------------------------------------------------------

@pyuvm.test()
class VictimBufferFullTakeBack(PreparedTest):
    """Sixteen misses fill the victim buffer with victims that wait behind their readers.

    The reads of RN-F 0 to other sets of the bank are looked up first and then
    keep their tracker entries, because their CompData cannot reach RN-F 0.
    The misses and the readers queue behind them in higher entries."""

    fillers = 26

    def prepare(self, bench):
        self.held = bench.rn_links[0].rx["dat"]
        self.held.hold = True

    async def body(self, bench):
        reads = MemoryReads(bench)
        base = LINE + 0x105
        olds = same_set(bench, base, 16)
        news = same_set(bench, base, 16, start=16)
        owners_of = {line: 1 + number % 3 for number, line in enumerate(olds)}
        for rnf in bench.rnf:
            rnf.max_outstanding = 64
            rnf.snoop_choice = "first"

        # Full set and its eviction order
        plru = SetPlru()
        for line in olds:
            await bench.make_state(owners_of[line], line, UC)
            plru.write(plru.place()[0])
        evicted = []
        for _ in news:
            way, _ = plru.place()
            evicted.append(olds[way])
            plru.write(way)

        # Held lookups in other sets of the bank, on the other SN-F port
        fill = []
        for number in range(1, self.fillers + 1):
            line = base + 0x100 + 4 * number
            assert bank_of(line) == bank_of(base) and bench.sn_of(line) != bench.sn_of(base)
            fill.append(bench.rnf[0].submit(Txn(Req.READ_SHARED, line << 6)))
        await bench.wait_for(lambda: all(reads.count(t.line) for t in fill), 500, "the held lookups")

        # Misses first, then the readers of the lines they evict, in eviction order
        misses = [Txn(Req.READ_SHARED, line << 6) for line in news]
        for number, txn in enumerate(misses):
            bench.rnf[4 + number % 4].submit(txn)
        await bench.wait_for(lambda: all(reads.count(line) for line in news), 500, "the misses")
        readers = [Txn(Req.READ_SHARED, line << 6) for line in evicted]
        for number, txn in enumerate(readers):
            bench.rnf[4 + (number + 1) % 4].submit(txn)

        await bench.wait_for(lambda: all(t.done for t in misses + readers), 3000,
                             "the misses and readers while the held lookups wait")
        self.held.hold = False
        await bench.drain(5000)

        # Every victim went back to its reader, whose own victim was back-invalidated
        for line in olds:
            snoops = snoop_entries(bench, owners_of[line], line)
            assert snoops and snoops[0][1] in (Snp.NOT_SHARED_DIRTY, Snp.NOT_SHARED_DIRTY_FWD) and snoops[0][2] < bench.num_trk, \
                f"line {line:#x} was not taken back by its reader: snoops {snoops}"
        for txn in readers:
            assert txn.resp_state == SC, f"{txn} granted {txn.resp_state.name}, expected SC"
            assert bench.rnf[owners_of[txn.line]].state_of(txn.line) == SC
        back_invalidations = {(entry[2], entry[3]) for rnf in bench.rnf for entry in rnf.snoop_log
                              if entry[3] >= bench.num_trk and entry[2] in olds + news}
        assert len(back_invalidations) == 16, \
            f"{len(back_invalidations)} back-invalidations in the set, expected one per reader"


# -----------------------------------------------------------------------------
# Double-bit error found by the lookup of its own line
# -----------------------------------------------------------------------------

PRESENCE_1 = 2
TAG_0 = 9


@pyuvm.test()
class DoubleBitOnOwnEntry(KhTest):
    """RN-F 1 holds A dirty, two bits of A's entry flip, and RN-F 0 reads A."""

    async def body(self, bench):
        line = LINE + 0x200
        await bench.make_state(1, line, UD)
        dirty = bench.rnf[1].cache[line].data

        # A is the only entry of its set, so it sits in way 0 (macro 0, position 0)
        bank, row, _ = bench.sf_place(line)
        for bit in (PRESENCE_1, TAG_0):
            await bench.sf_inject(bench.FLIP, bank, 0, row, bit)
        bench.model.damage(line)
        event = bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, line, 1, "double-bit error in A's entry")

        txn = await bench.op(0, Req.READ_SHARED, line)
        await bench.wait_events(event)
        assert txn.resp_state == UC, f"RN-F 0 was granted {txn.resp_state.name}, expected UC"
        assert txn.data == dirty, "RN-F 0 did not receive the dirty data of RN-F 1"
        for port in range(1, 8):
            snoops = [op for _, op, _ in snoop_entries(bench, port, line)]
            assert snoops == [Snp.CLEAN_INVALID], f"RN-F {port} received {snoops} for the damaged-set miss"
        assert bench.rnf[1].state_of(line) == I
        await bench.settle()
        assert bench.sn[bench.sn_of(line)].line_value(line)[0] == dirty, "dirty data did not reach memory"

        # The entry written by that lookup is correct and names RN-F 0 alone
        txn = await bench.op(2, Req.READ_SHARED, line)
        assert txn.resp_state == SC
        assert [op for _, op, _ in snoop_entries(bench, 0, line)] in ([Snp.NOT_SHARED_DIRTY],
                                                                  [Snp.NOT_SHARED_DIRTY_FWD])


# -----------------------------------------------------------------------------
# Row written in L3 forwarded to the next lookup
# -----------------------------------------------------------------------------

@pyuvm.test()
class BackToBackAllocationsOneSet(KhTest):
    """Two reads into an empty set allocate in consecutive cycles, then A is read unique."""

    async def body(self, bench):
        cases = ((1, 1, 0), (1, 2, 0), (1, 2, 1), (1, 2, 2), (1, 2, 3), (3, 1, 0))
        for number, (port_a, port_b, gap) in enumerate(cases):
            line_a = LINE + 0x300 + 4 * number
            line_b = line_a + bench.sf_sets
            first = Txn(Req.READ_SHARED, line_a << 6)
            second = Txn(Req.READ_SHARED, line_b << 6)
            bench.rnf[port_a].submit(first)
            await bench.cycles(gap)
            bench.rnf[port_b].submit(second)
            await bench.wait_for(lambda: first.done and second.done, 1000, "the two reads")
            assert first.resp_state == UC and second.resp_state == UC

            # Were B written over A, the ReadUnique of A would find no owner to snoop
            for line, port in ((line_a, port_a), (line_b, port_b)):
                txn = await bench.op(0, Req.READ_UNIQUE, line)
                assert txn.resp_state == UC
                snoops = [op for _, op, _ in snoop_entries(bench, port, line)]
                assert snoops in ([Snp.UNIQUE], [Snp.UNIQUE_FWD]), \
                    f"case {number}: RN-F {port} holder of {line:#x} received {snoops}"
                assert bench.rnf[port].state_of(line) == I
