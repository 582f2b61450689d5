# =============================================================================
# test_review_cases.py  Design review cases at the top level
# =============================================================================

import pyuvm

from khtb.directed import MemoryReads, PreparedTest, SetPlru, same_set, snoop_entries
from khtb.env import KhTest
from khtb.flits import CState, Req, Snp
from khtb.nodes import Txn

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
LINE = 0xE000
NS_LINE = 0x100_0A00
HOLD_CYCLES = 300


def lines_on_port(bench, first, port, count):
    lines = []
    line = first
    while len(lines) < count:
        if bench.sn_of(line) == port:
            lines.append(line)
        line += 1
    return lines


def memory_of(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)[0]


# -----------------------------------------------------------------------------
# Slow reader at the head of an SN-F port
# -----------------------------------------------------------------------------

@pyuvm.test()
class SlowReaderNoDatCredit(PreparedTest):
    """RN-I 8 grants no DAT credit while other requesters read through the same SN-F port."""

    def prepare(self, bench):
        self.held = bench.rn_links[8].rx["dat"]
        self.held.hold = True

    async def body(self, bench):
        slow_lines = lines_on_port(bench, NS_LINE, 0, 2)
        other_lines = lines_on_port(bench, NS_LINE + 0x40, 0, 2)
        far_line = lines_on_port(bench, NS_LINE + 0x80, 1, 1)[0]

        # Two beats fit the egress FIFO of port 8, so the SN-F port stays free
        slow = [Txn(Req.READ_NO_SNP, slow_lines[0] << 6)]
        bench.rni[0].submit(slow[0])
        await bench.cycles(60)
        await bench.op(9, Req.READ_NO_SNP, other_lines[0], limit=200)
        assert not slow[0].done

        # A second read of port 8 blocks SN-F 0 behind it, but not SN-F 1
        slow.append(Txn(Req.READ_NO_SNP, slow_lines[1] << 6))
        bench.rni[0].submit(slow[1])
        await bench.cycles(60)
        waiting = Txn(Req.READ_NO_SNP, other_lines[1] << 6)
        bench.rni[1].submit(waiting)
        txn = await bench.op(10, Req.READ_NO_SNP, far_line, limit=200)
        assert txn.resp_err == 0

        await bench.cycles(HOLD_CYCLES)
        assert not any(t.done for t in slow), "RN-I 8 received data without a DAT credit"
        self.held.hold = False
        await bench.wait_for(lambda: all(t.done for t in slow) and waiting.done, 500,
                             "the reads behind the slow reader")
        for txn in slow + [waiting]:
            assert txn.data == memory_of(bench, txn.line)


# -----------------------------------------------------------------------------
# Back-invalidation writes while reads hold the SN-F slots
# -----------------------------------------------------------------------------

READ_LATENCY = 600
SN_SLOTS = 32
WRITE_RESERVE = 4


@pyuvm.test()
class BackInvalidationWritesUnderReads(KhTest):
    """Sixteen dirty victims are written back while long reads fill the SN-F port."""

    async def body(self, bench):
        port = 0
        base = lines_on_port(bench, LINE + 0x11, port, 1)[0]
        olds = same_set(bench, base, 16)
        news = same_set(bench, base, 16, start=16)
        for line in olds:
            await bench.make_state(0, line, UD)
        dirty = {line: bench.rnf[0].cache[line].data for line in olds}

        sn = bench.sn[port]
        sn.latency = READ_LATENCY
        state = {"reads": 0}

        def count_reads(cycle):
            busy = sum(1 for slot in sn.slots.values() if slot[0] == "read")
            state["reads"] = max(state["reads"], busy)

        bench.hooks.append(count_reads)
        long_reads = []
        for number, line in enumerate(lines_on_port(bench, NS_LINE + 0x100, port, SN_SLOTS + 4)):
            txn = Txn(Req.READ_NO_SNP, line << 6)
            bench.rni[number % 4].submit(txn)
            long_reads.append(txn)
        await bench.wait_for(lambda: state["reads"] >= SN_SLOTS - WRITE_RESERVE, 300, "the long reads")
        start = bench.cycle

        # Dataless misses into the full set, so only the victims need SN-F 0
        misses = [Txn(Req.MAKE_UNIQUE, line << 6) for line in news]
        for number, txn in enumerate(misses):
            bench.rnf[1 + number % 7].submit(txn)
        await bench.wait_for(lambda: all(memory_of(bench, line) == dirty[line] for line in olds),
                             READ_LATENCY - 100, "the victims' writes to memory")
        assert not any(t.done for t in long_reads), "a long read finished before the victims' writes"
        bench.log.info(f"victims_written_cycles={bench.cycle - start} most_reads={state['reads']}")

        await bench.drain(5000)
        bench.hooks.remove(count_reads)
        assert state["reads"] <= SN_SLOTS - WRITE_RESERVE, \
            f"{state['reads']} reads held SN-F slots, at most {SN_SLOTS - WRITE_RESERVE} may"
        assert all(txn.resp_state == UC for txn in misses)
        for line in olds:
            assert bench.rnf[0].state_of(line) == I
            assert [op for _, op, ctx in snoop_entries(bench, 0, line) if ctx >= bench.num_trk] == \
                [Snp.CLEAN_INVALID], f"line {line:#x} was not back-invalidated once"


# -----------------------------------------------------------------------------
# Victim and waiter on one line in one cycle
# -----------------------------------------------------------------------------

@pyuvm.test()
class VictimMeetsWaiter(KhTest):
    """A read of the set's next victim is sent at a sweep of offsets around the eviction."""

    offsets = range(0, 12)

    async def body(self, bench):
        outcomes = {"taken back": 0, "back-invalidated first": 0}
        for offset in self.offsets:
            base = LINE + 0x400 + 4 * offset
            olds = same_set(bench, base, 16)
            plru = SetPlru()
            for line in olds:
                await bench.make_state(0, line, UD)
                plru.write(plru.place()[0])
            victim = olds[plru.place()[0]]
            dirty = bench.rnf[0].cache[victim].data

            miss = Txn(Req.READ_SHARED, (base + 16 * bench.sf_sets) << 6)
            waiter = Txn(Req.READ_SHARED, victim << 6)
            bench.rnf[1].submit(miss)
            await bench.cycles(offset)
            bench.rnf[2].submit(waiter)
            await bench.wait_for(lambda: miss.done and waiter.done, 2000, "the miss and the waiter")

            assert waiter.data == dirty, f"offset {offset}: the waiter read stale data"
            first = snoop_entries(bench, 0, victim)[0]
            if first[2] < bench.num_trk:
                assert first[1] in (Snp.NOT_SHARED_DIRTY, Snp.NOT_SHARED_DIRTY_FWD) and waiter.resp_state == SC
                outcomes["taken back"] += 1
            else:
                assert first[1] == Snp.CLEAN_INVALID and waiter.resp_state == UC
                outcomes["back-invalidated first"] += 1
            await bench.drain(3000)
        bench.log.info(f"victim_outcomes={outcomes}")
        assert all(outcomes.values()), f"the sweep did not cross the hand-over: {outcomes}"


# -----------------------------------------------------------------------------
# Dirty data returned to a CleanUnique
# -----------------------------------------------------------------------------

@pyuvm.test()
class CleanUniqueTakesDirtyData(KhTest):
    """RN-F 0 upgrades and stores, then RN-F 1's CleanUnique snoops the dirty line."""

    async def body(self, bench):
        bench.rnf[0].snoop_choice = "first"
        crossed = 0
        for gap in range(4):
            line = LINE + 0x600 + gap
            await bench.make_state(0, line, UC)
            await bench.op(1, Req.READ_SHARED, line)
            assert bench.rnf[0].state_of(line) == SC and bench.rnf[1].state_of(line) == SC
            stored = {}

            def store(txn, cycle):
                if bench.rnf[0].store(txn.line, cycle):
                    stored["data"] = bench.rnf[0].cache[txn.line].data

            first = Txn(Req.CLEAN_UNIQUE, line << 6, then=store)
            second = Txn(Req.CLEAN_UNIQUE, line << 6)
            bench.rnf[0].submit(first)
            await bench.cycles(gap)
            bench.rnf[1].submit(second)
            await bench.wait_for(lambda: first.done and second.done, 2000, "both CleanUniques")
            await bench.settle()
            if "data" not in stored:
                continue
            crossed += 1
            assert second.resp_state == UC and bench.rnf[1].state_of(line) == I
            assert bench.rnf[0].state_of(line) == I
            assert memory_of(bench, line) == stored["data"], f"gap {gap}: the dirty line did not reach memory"
        bench.log.info(f"dirty_clean_uniques={crossed}")
        assert crossed, "RN-F 0 never upgraded first, so no dirty line was snooped"


# -----------------------------------------------------------------------------
# Comp held at the home node until RN-F 0 grants a credit
# -----------------------------------------------------------------------------

@pyuvm.test()
class CleanUniqueCompHeld(PreparedTest):
    """RN-F 0 has no RSP credit, so its Comp waits while RN-F 2 reads the line."""

    def prepare(self, bench):
        self.held = bench.rn_links[0].rx["rsp"]
        self.held.hold = True

    async def body(self, bench):
        line = LINE + 0x700
        bench.rnf[2].snoop_choice = "first"
        await bench.make_state(2, line, UC)
        await bench.op(0, Req.READ_SHARED, line)
        assert bench.rnf[0].state_of(line) == SC and bench.rnf[2].state_of(line) == SC

        upgrade = Txn(Req.CLEAN_UNIQUE, line << 6)
        bench.rnf[0].submit(upgrade)
        await bench.wait_for(lambda: bench.rnf[2].state_of(line) == I, 500, "RN-F 2 to be invalidated")
        read = Txn(Req.READ_SHARED, line << 6)
        bench.rnf[2].submit(read)
        mark = bench.cycle

        await bench.cycles(HOLD_CYCLES)
        assert not upgrade.done, "RN-F 0 received Comp without an RSP credit"
        assert not [s for s in snoop_entries(bench, 0, line) if s[0] >= mark], \
            "RN-F 0 was snooped before its Comp and CompAck"
        assert not read.done

        self.held.hold = False
        await bench.wait_for(lambda: upgrade.done and read.done, 1000, "the upgrade and the read")
        assert upgrade.resp_state == UC and read.resp_state == SC
        snoops = [s for s in snoop_entries(bench, 0, line) if s[0] >= mark]
        assert [op for _, op, _ in snoops] in ([Snp.NOT_SHARED_DIRTY], [Snp.NOT_SHARED_DIRTY_FWD]), f"RN-F 0 snoops {snoops}"
        assert snoops[0][0] > upgrade.done_cycle, \
            f"RN-F 0 snooped in cycle {snoops[0][0]}, its CompAck left in cycle {upgrade.done_cycle + 1}"


@pyuvm.test()
class ReadsWithoutCompAckRelease(KhTest):
    """ReadNoSnp and ReadOnce with exp_comp_ack clear release after their last beat."""

    async def body(self, bench):
        nosnp = NS_LINE + 0x300
        for port in (8, 0):
            await bench.op(port, Req.READ_NO_SNP, nosnp, exp_comp_ack=False)
            await bench.op(9, Req.READ_NO_SNP, nosnp, limit=300)
        line = LINE + 0x780
        for port in (8, 3):
            await bench.op(port, Req.READ_ONCE, line, exp_comp_ack=False)
            txn = await bench.op(1, Req.READ_UNIQUE, line, limit=300)
            assert txn.resp_state == UC
            await bench.op(1, Req.EVICT, line)


# -----------------------------------------------------------------------------
# Idle gating after a final memory write
# -----------------------------------------------------------------------------

@pyuvm.test()
class IdleAfterFinalWriteBack(KhTest):
    """The last completion is the SN-F Comp of a WriteBackFull's memory write."""

    async def body(self, bench):
        line = LINE + 0x800
        sn = bench.sn[bench.sn_of(line)]
        sn.write_resp = "split"
        await bench.make_state(3, line, UD)
        await bench.settle()
        writes = sn.writes_total
        txn = await bench.op(3, Req.WRITE_BACK_FULL, line)
        await bench.wait_for(lambda: sn.writes_total > writes and sn.idle(), 300, "the memory write")
        assert bench.last_completion > txn.done_cycle, \
            "the memory write's Comp did not come after the requester's completion"
        bench.log.info(f"final_comp_after_copyback_cycles={bench.last_completion - txn.done_cycle}")


# -----------------------------------------------------------------------------
# Read confirmed between its two memory beats
# -----------------------------------------------------------------------------

@pyuvm.test()
class ReadConfirmedBetweenBeats(KhTest):
    """Memory beats a few cycles apart arrive around the lookup and the snoop answer."""

    async def body(self, bench):
        reads = MemoryReads(bench)
        again = 0
        line = LINE + 0x900
        for latency in range(1, 17):
            for gap in (1, 2, 3):
                for sn in bench.sn:
                    sn.latency = latency
                    sn.beat_gap = gap
                line += 1
                mark = bench.cycle
                txn = await bench.op(4, Req.READ_SHARED, line)
                assert txn.resp_state == UC
                again += reads.count(line, mark) > 1

                line += 1
                await bench.make_state(5, line, UC)
                assert bench.rnf[5].silent_drop(line)
                mark = bench.cycle
                txn = await bench.op(6, Req.READ_SHARED, line)
                assert txn.resp_state == SC
                again += reads.count(line, mark) > 1
        bench.log.info(f"reads_issued_again={again}")
        assert again, "no memory beat was dropped and read again, so the race was not reached"
