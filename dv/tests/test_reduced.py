# =============================================================================
# test_reduced.py  Random mix and set filling in the reduced build
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Req, Snp
from khtb.nodes import Txn
from khtb.workload import CpuWorkload, IoWorkload

REDUCED_TRK = 16
REDUCED_SETS = 256
LINE = 0xD000


def bi_snoops(bench, line=None):
    return [entry for rnf in bench.rnf for entry in rnf.snoop_log
            if entry[3] >= bench.num_trk and (line is None or entry[2] == line)]


class ReducedTest(KhTest):
    async def body(self, bench):
        assert (bench.num_trk, bench.sf_sets) == (REDUCED_TRK, REDUCED_SETS), \
            (f"built with {bench.num_trk} tracker entries and {bench.sf_sets} SF sets, so the "
             "simulator was not given the reduced-build define")
        await self.run(bench)


@pyuvm.test()
class ReducedRandomMix(ReducedTest):
    """Every port busy over a footprint of a few sets, more requests than tracker entries."""

    seed = 31

    async def run(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
            sn.latency_jitter = 6
        lines = [LINE + 0x40 + k for k in range(24)] + [LINE + 0x80 + k * bench.sf_sets for k in range(20)]
        for rnf in bench.rnf:
            rnf.max_outstanding = 6
            rnf.workload = CpuWorkload(lines, 0.3, 100)
        for rni in bench.rni:
            rni.workload = IoWorkload(lines, 0.2, 50)
        await bench.wait_for(lambda: all(n.workload.remaining <= 0 for n in bench.rn), 60000, "traffic")
        await bench.drain(30000)
        retries = sum(n.retry_count for n in bench.rn)
        victims = len(bi_snoops(bench))
        total = sum(n.completed for n in bench.rn)
        bench.log.info(f"reduced_requests_completed={total} retries={retries} back_invalidation_snoops={victims}")
        assert victims > 0, "no back-invalidation in a footprint of 20 lines of one set"


@pyuvm.test()
class ReducedSetFill(ReducedTest):
    """Sixteen dirty lines fill one set, and each new line of the set back-invalidates one."""

    async def run(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = [LINE + 0x10 + k * bench.sf_sets for k in range(20)]
        for number, line in enumerate(lines[:16]):
            await bench.make_state(number % 8, line, CState.UD)
        dirty = {line: bench.rnf[number % 8].cache[line].data for number, line in enumerate(lines[:16])}

        for extra in lines[16:]:
            before = len(bi_snoops(bench))
            txn = await bench.op(0, Req.READ_SHARED, extra)
            assert txn.resp_state == CState.UC
            await bench.settle()
            snoops = bi_snoops(bench)[before:]
            assert snoops, f"allocating line {extra:#x} in a full set sent no back-invalidation"
            victim = snoops[0][2]
            assert all(entry[1] == Snp.CLEAN_INVALID and entry[2] == victim for entry in snoops)
            assert all(victim not in rnf.cache for rnf in bench.rnf), \
                f"line {victim:#x} still cached after its back-invalidation"
            if victim in dirty:
                data, _ = bench.sn[bench.sn_of(victim)].line_value(victim)
                assert data == dirty.pop(victim), f"dirty line {victim:#x} not written back"

        # Every line of the set read again, so victims keep leaving while lines return
        for number, line in enumerate(lines):
            bench.rnf[(number + 3) % 8].submit(Txn(Req.READ_SHARED, line << 6))
        await bench.drain(20000)
        bench.log.info(f"reduced_set_fill_back_invalidations={len(bi_snoops(bench))}")
