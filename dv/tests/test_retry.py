# =============================================================================
# test_retry.py  Retry, protocol credits and QoS classes
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import Req
from khtb.nodes import Txn
from khtb.workload import StreamReads

STREAM_BASE = 0x10_0000


def streams(bench, count, outstanding, qos=0, capacity=64):
    for port, rnf in enumerate(bench.rnf):
        rnf.max_outstanding = outstanding
        rnf.qos = qos
        rnf.workload = StreamReads(STREAM_BASE + port, 8, count, capacity=capacity, qos=qos)


@pyuvm.test()
class RetryFairnessFullTracker(KhTest):
    """Every RN-F keeps more reads outstanding than the tracker holds."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.latency = 150
        outstanding = max(16, bench.num_trk // 4 + 2)
        streams(bench, 150, outstanding)
        first = Txn(Req.READ_NO_SNP, 0x4000_0000)
        bench.rni[0].submit(first)
        await bench.wait_for(lambda: first.done, 2000, "the first request")
        assert first.retries == 0, "a request to an empty tracker was retried"

        await bench.drain(60000)
        retries = [rnf.retry_count for rnf in bench.rnf]
        grants = [rnf.grant_count for rnf in bench.rnf]
        done = [rnf.completed for rnf in bench.rnf]
        self.bench.log.info(f"retries={retries} grants={grants} completed={done}")
        assert sum(retries) > 0, "the tracker never filled, so retry was not exercised"
        assert retries == grants, "every RetryAck must be matched by one PCrdGrant"
        assert min(grants) * 3 >= max(grants) - 8, f"PCrdGrants unfair across ports: {grants}"


@pyuvm.test()
class LowClassNotStarved(KhTest):
    """A low-class read completes while high-class traffic keeps the tracker full."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.latency = 150
        outstanding = max(16, bench.num_trk // 4 + 2)
        streams(bench, 160, outstanding, qos=15)
        await bench.cycles(300)
        low = []
        for number in range(4):
            txn = Txn(Req.READ_NO_SNP, 0x4000_0000 + 0x40 * number, qos=0)
            bench.rni[number].submit(txn)
            low.append(txn)
        await bench.wait_for(lambda: all(t.done for t in low), 20000, "the low-class reads")
        remaining = sum(rnf.workload.remaining for rnf in bench.rnf)
        busy = sum(len(rnf.outstanding) for rnf in bench.rnf)
        self.bench.log.info(f"low_class_done_cycle={bench.cycle} high_remaining={remaining} "
                            f"high_outstanding={busy} low_retries={[t.retries for t in low]}")
        assert remaining > 0 and busy > bench.num_trk // 2, \
            "the high-class load had ended before the low-class reads finished"
        await bench.drain(80000)


@pyuvm.test()
class CreditedResendClass(KhTest):
    """A credited resend takes its class from pcrd_type, and the credit may serve any request."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.latency = 150
        outstanding = max(16, bench.num_trk // 4 + 2)
        streams(bench, 60, outstanding, qos=9)
        await bench.drain(40000)
        for rnf in bench.rnf:
            assert rnf.credits == {0: 0, 1: 0}, f"RN-F {rnf.port} holds unspent credits {rnf.credits}"
