# =============================================================================
# test_latency.py  Unloaded latency targets
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Req, Snp

MISS_LIMIT = 6
HIT_LIMIT = 8


async def quiet(bench, cycles=64):
    await bench.settle(quiet=cycles)


@pyuvm.test()
class LatencySfMiss(KhTest):
    async def body(self, bench):
        line = 0xA000
        await quiet(bench)
        sn = bench.sn[bench.sn_of(line)]
        before = len(sn.read_req_cycles)
        txn = await bench.op(0, Req.READ_SHARED, line)
        sent = bench.req_sent_cycle[0]
        latency = sn.read_req_cycles[before] - sent
        bench.log.info(f"latency_sf_miss_cycles={latency}")
        print(f"latency_sf_miss_cycles={latency}")
        assert txn.resp_state == CState.UC
        assert latency <= MISS_LIMIT, f"SF miss reached ReadNoSnp in {latency} cycles, limit {MISS_LIMIT}"


@pyuvm.test()
class LatencySingleOwnerHit(KhTest):
    async def body(self, bench):
        line = 0xA001
        await bench.make_state(0, line, CState.UC)
        await quiet(bench)
        mark = len(bench.rnf[0].snoop_log)
        await bench.op(1, Req.READ_SHARED, line)
        sent = bench.req_sent_cycle[1]
        latency = bench.rnf[0].snoop_log[mark][0] - sent
        opcode = bench.rnf[0].snoop_log[mark][1]
        assert opcode == Snp.NOT_SHARED_DIRTY_FWD, f"single-owner hit sent {opcode.name}, not the forwarding snoop"
        bench.log.info(f"latency_owner_hit_cycles={latency}")
        print(f"latency_owner_hit_cycles={latency}")
        assert latency <= HIT_LIMIT, f"single-owner hit reached its snoop in {latency} cycles, limit {HIT_LIMIT}"
