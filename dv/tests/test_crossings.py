# =============================================================================
# test_crossings.py  CopyBack crossings, back-invalidation and races
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Req
from khtb.nodes import Txn
from khtb.workload import CpuWorkload, IoWorkload

LINE = 0x9000


def same_set(bench, base, count):
    return [base + k * bench.sf_sets for k in range(count)]


def bi_snoops(bench):
    return sum(1 for rnf in bench.rnf for entry in rnf.snoop_log if entry[3] >= bench.num_trk)


@pyuvm.test()
class CopyBackCrossedBySnoop(KhTest):
    async def body(self, bench):
        crossed = 0
        for n in range(12):
            line = LINE + n
            await bench.make_state(0, line, CState.UD)
            copyback = Req.WRITE_BACK_FULL if n % 3 else Req.WRITE_CLEAN_FULL
            first = Txn(copyback, line << 6)
            second = Txn(Req.READ_UNIQUE if n % 2 else Req.READ_SHARED, line << 6)
            bench.rnf[0].submit(first)
            await bench.cycles(n % 4)
            bench.rnf[1].submit(second)
            await bench.wait_for(lambda: first.done and second.done, 3000, "the crossing pair")
            if first.cb_state != CState.UD:
                crossed += 1
        evict = Txn(Req.EVICT, (LINE + 20) << 6)
        await bench.make_state(2, LINE + 20, CState.UC)
        bench.rnf[2].submit(evict)
        await bench.op(3, Req.READ_UNIQUE, LINE + 20)
        await bench.wait_for(lambda: evict.done, 2000, "the Evict")
        self.bench.log.info(f"copybacks_crossed={crossed}")
        assert crossed > 0, "no CopyBack was crossed by a snoop"


@pyuvm.test()
class CopyBackCrossedByBackInvalidation(KhTest):
    """One set filled past 16 ways while its owner writes the lines back."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = same_set(bench, LINE + 0x40, 17)
        for line in lines[:16]:
            await bench.make_state(0, line, CState.UD)
        for line in lines[:16]:
            bench.rnf[0].submit(Txn(Req.WRITE_BACK_FULL, line << 6))
        bench.rnf[1].submit(Txn(Req.READ_UNIQUE, lines[16] << 6))
        await bench.drain(5000)
        for round_number in range(3):
            for line in lines[:16]:
                await bench.make_state(2 + round_number, line, CState.UD)
            bench.rnf[1].submit(Txn(Req.EVICT, lines[16] << 6))
            await bench.drain(3000)
            await bench.op(5 + round_number % 3, Req.READ_SHARED, lines[16])
            for line in lines[:16]:
                bench.rnf[2 + round_number].submit(Txn(Req.WRITE_BACK_FULL, line << 6))
            await bench.drain(5000)
        count = bi_snoops(bench)
        self.bench.log.info(f"back_invalidation_snoops={count}")
        assert count > 0, "no back-invalidation was seen"


@pyuvm.test()
class VictimTakeBack(KhTest):
    """Full set, 16 misses to new lines of it queued ahead of reads of its lines."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = same_set(bench, LINE + 0x80, 32)
        old, new = lines[:16], lines[16:]
        for line in old:
            await bench.make_state(0, line, CState.UC)
        for number, line in enumerate(new):
            bench.rnf[1 + number % 3].max_outstanding = 16
            bench.rnf[1 + number % 3].submit(Txn(Req.READ_SHARED, line << 6))
        for number, line in enumerate(old):
            bench.rnf[4 + number % 4].max_outstanding = 16
            bench.rnf[4 + number % 4].submit(Txn(Req.READ_SHARED, line << 6))
        await bench.drain(20000)
        self.bench.log.info(f"back_invalidation_snoops={bi_snoops(bench)}")


@pyuvm.test()
class SpeculativeReadRace(KhTest):
    """Snoop answers and memory data arrive close together, SN-F faster than the lookup."""

    async def body(self, bench):
        for latency in (1, 2, 3, 4, 6, 8, 10, 12):
            for sn in bench.sn:
                sn.latency = latency
                sn.swap_beats = 0.5
                sn.beat_gap = latency % 3
            line = LINE + 0x100 + latency
            await bench.make_state(0, line, CState.UC)
            bench.rnf[0].silent_drop(line)
            txn = await bench.op(1, Req.READ_SHARED, line)
            assert txn.resp_state == CState.SC
            line += 0x40
            await bench.make_state(2, line, CState.UD)
            txn = await bench.op(3, Req.READ_UNIQUE, line)
            assert txn.resp_state == CState.UD
            await bench.op(8, Req.READ_ONCE, line)


@pyuvm.test()
class RandomBackInvalidation(KhTest):
    """Random traffic over two sets, so victims and back-invalidations never stop."""

    seed = 21

    async def body(self, bench):
        lines = same_set(bench, LINE + 0x200, 20) + same_set(bench, LINE + 0x201, 20)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
            sn.latency = 4
        for rnf in bench.rnf:
            rnf.workload = CpuWorkload(lines, 0.3, 80)
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.1, 20)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 40000, "traffic")
        await bench.drain(20000)
        count = bi_snoops(bench)
        self.bench.log.info(f"back_invalidation_snoops={count}")
        assert count > 0, "no back-invalidation was seen"
