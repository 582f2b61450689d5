# =============================================================================
# test_sf_activity.py  SF macro enables per request on the mixed trace
# =============================================================================

import pyuvm

from khtb.counting import CounterWindow, wait_idle_enables
from khtb.env import KhTest
from khtb.regtest import RegisterTest
from khtb.trace import MixedTrace
from khtb.trackergates import TrackerGateFigure

ENABLES_16_WAYS = 4.5
ENABLES_4_WAYS = 1.3


class SfActivity(KhTest):
    ways = 16
    limit = ENABLES_16_WAYS
    warmup = 2000
    measured = 20000
    tracker_gates = False

    async def body(self, bench):
        if self.ways != 16:
            await bench.set_sf_ways(self.ways)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        footprint = bench.sf_sets * 16 * self.ways // 16 // 4
        trace = MixedTrace(bench, footprint)
        bench.hooks.append(trace)
        await bench.wait_for(lambda: trace.created >= self.warmup, 40000, "the warm-up")
        start_count = len(trace.requests)
        bench.sf_macro_count = 0
        bench.count_sf = True
        if self.tracker_gates:
            gates = TrackerGateFigure(bench)
            await gates.start()
        await bench.wait_for(lambda: trace.created >= self.warmup + self.measured, 200000, "the trace")
        bench.count_sf = False
        bench.hooks.remove(trace)
        window = trace.requests[start_count:]
        if self.tracker_gates:
            await gates.stop(type(self).__name__)
        await bench.drain(40000)
        allocated = sum(1 for t in window if t.done and not t.bad and t.result is None)
        enables = bench.sf_macro_count / max(allocated, 1)
        print(f"sf_enables_per_request_{self.ways}_ways={enables:.2f}")
        bench.log.info(f"sf_enables_per_request_{self.ways}_ways={enables:.2f} over {allocated} requests")
        assert enables <= self.limit, f"{enables:.2f} SF macro enables per request, limit {self.limit}"


@pyuvm.test()
class SfActivity16Ways(SfActivity):
    tracker_gates = True


@pyuvm.test()
class SfActivity4Ways(SfActivity):
    ways = 4
    limit = ENABLES_4_WAYS


@pyuvm.test()
class SfActivityCounters(RegisterTest):
    """CNT_SF_CE and CNT_REQ over a short stretch of the trace match the testbench's counts."""

    async def body(self, bench):
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        await wait_idle_enables(bench)
        window = CounterWindow(bench)
        await window.start()
        trace = MixedTrace(bench, bench.sf_sets * 16 // 4)
        bench.hooks.append(trace)
        await bench.wait_for(lambda: trace.created >= 3000, 40000, "the trace")
        bench.hooks.remove(trace)
        await bench.drain(40000)
        await wait_idle_enables(bench)
        await window.stop()
        values = await window.compare("mixed trace", ("CNT_REQ", "CNT_SF_CE", "CNT_CYCLES"))
        figure = values["CNT_SF_CE"] / max(values["CNT_REQ"], 1)
        print(f"sf_enables_per_request_from_counters={figure:.2f}")
