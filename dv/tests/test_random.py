# =============================================================================
# test_random.py  Random traffic on fixed seeds with collisions
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.workload import CpuWorkload, IoWorkload

COHERENT_BASE_LINE = 0x2000


def footprint(count, stride=1, base=COHERENT_BASE_LINE):
    return [base + n * stride for n in range(count)]


class RandomBase(KhTest):
    lines = footprint(32)
    per_rnf = 120
    per_rni = 60
    rnf_rate = 0.3
    rni_rate = 0.2
    send_stall = 0.0
    credit_stall = 0.0
    credit_limit = 15
    rnf_outstanding = 8
    limit = 40000

    async def body(self, bench):
        bench.set_backpressure(self.send_stall, self.credit_stall, self.credit_limit)
        # Early slot reuse has its own test; here it must not hide other faults
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        for rnf in bench.rnf:
            rnf.max_outstanding = self.rnf_outstanding
            rnf.workload = CpuWorkload(self.lines, self.rnf_rate, self.per_rnf)
        for rni in bench.rni:
            rni.workload = IoWorkload(self.lines, self.rni_rate, self.per_rni)
        await bench.wait_for(lambda: all(node.workload.remaining <= 0 for node in bench.rn),
                             self.limit, "the random streams to finish")
        total = sum(node.completed for node in bench.rn)
        self.bench.log.info(f"requests_completed={total} cycles={bench.cycle} "
                            f"forwarding_snoops={bench.events['fwd_snoop']} "
                            f"forwards_made={bench.events['fwd_made']}")
        assert total > 0.5 * (8 * self.per_rnf * 0.4 + 4 * self.per_rni)


@pyuvm.test()
class RandomMixedSeed1(RandomBase):
    seed = 1


@pyuvm.test()
class RandomMixedSeed2(RandomBase):
    seed = 2
    lines = footprint(64, stride=257)


@pyuvm.test()
class SameLineCollisions(RandomBase):
    seed = 3
    lines = footprint(2)
    per_rnf = 80
    per_rni = 40


@pyuvm.test()
class BackpressureEveryChannel(RandomBase):
    seed = 4
    lines = footprint(16)
    send_stall = 0.4
    credit_stall = 0.5
    credit_limit = 2


# Seeds found by sweeps of the random modules with varied stimulus
@pyuvm.test()
class BackpressureEveryChannelSeed20004(BackpressureEveryChannel):
    seed = 20004


@pyuvm.test()
class BackpressureEveryChannelSeed3004(BackpressureEveryChannel):
    seed = 3004


@pyuvm.test()
class RandomMixedSeed13002(RandomMixedSeed2):
    seed = 13002


# Seed 97004 fails only after seed 77004 has run in the same simulation, so the pair is kept in order
@pyuvm.test()
class BackpressureEveryChannelSeed77004(BackpressureEveryChannel):
    seed = 77004


@pyuvm.test()
class BackpressureEveryChannelSeed97004(BackpressureEveryChannel):
    seed = 97004
