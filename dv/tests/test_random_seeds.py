# =============================================================================
# test_random_seeds.py  Heavier random traffic over many seeds
# =============================================================================

import random

import pyuvm

from khtb.env import KhTest
from khtb.workload import CpuWorkload, IoWorkload

BASE_LINE = 0x6000


class SeededTraffic(KhTest):
    """Traffic shape drawn from the seed, then exactly one completion per request."""

    # The shape's own seed, when it differs from the stimulus seed
    shape_seed = None

    async def body(self, bench):
        rng = random.Random((self.seed if self.shape_seed is None else self.shape_seed) * 7919)
        same_set = [BASE_LINE + 0x100 + k * bench.sf_sets for k in range(rng.choice((4, 18, 24)))]
        spread = [BASE_LINE + rng.randrange(0x400) for _ in range(rng.choice((4, 12, 32)))]
        lines = sorted(set(same_set + spread))
        stall = rng.choice((0.0, 0.1, 0.3))
        bench.set_backpressure(stall, stall, rng.choice((2, 4, 15)))
        for sn in bench.sn:
            sn.strict_slot_reuse = False
            sn.latency = rng.choice((2, 10, 30))
            sn.latency_jitter = rng.choice((0, 8))
            sn.swap_beats = rng.random() * 0.5
            sn.beat_gap = rng.choice((0, 0, 2))
        for rnf in bench.rnf:
            rnf.max_outstanding = rng.choice((4, 8, 16))
            rnf.qos = rng.choice((0, 8, 15))
            rnf.workload = CpuWorkload(lines, 0.5, 90)
        for rni in bench.rni:
            rni.max_outstanding = rng.choice((4, 16))
            rni.workload = IoWorkload(lines, 0.3, 45)
        bench.log.info(f"seed {self.seed}: {len(lines)} lines, {len(same_set)} in one set, stall {stall}")

        await bench.wait_for(lambda: all(node.workload.remaining <= 0 for node in bench.rn), 60000,
                             "the random streams")
        await bench.drain(30000)
        for node in bench.rn:
            assert node.completed == node.issued, \
                f"port {node.port}: {node.issued} requests issued, {node.completed} completed"
        total = sum(node.completed for node in bench.rn)
        retries = sum(node.retry_count for node in bench.rn)
        bench.log.info(f"seed {self.seed}: requests_completed={total} retries={retries} cycles={bench.cycle}")
        assert total >= 8 * 20 + 4 * 20, f"only {total} requests completed"


@pyuvm.test()
class Seed101(SeededTraffic):
    seed = 101


@pyuvm.test()
class Seed102(SeededTraffic):
    seed = 102


@pyuvm.test()
class Seed103(SeededTraffic):
    seed = 103


@pyuvm.test()
class Seed104(SeededTraffic):
    seed = 104


@pyuvm.test()
class Seed105(SeededTraffic):
    seed = 105


@pyuvm.test()
class Seed106(SeededTraffic):
    seed = 106


@pyuvm.test()
class Seed107(SeededTraffic):
    seed = 107


@pyuvm.test()
class Seed108(SeededTraffic):
    seed = 108


# Seeds found by sweeps of the random modules with varied stimulus, on the
# traffic shape of the test they moved
@pyuvm.test()
class Seed10103(SeededTraffic):
    seed = 10103
    shape_seed = 103
