# =============================================================================
# test_bandwidth.py  Read bandwidth of the two SN-F ports
# =============================================================================

import hashlib

import pyuvm

from khtb.env import KhTest
from khtb.timeline import ReadTimeline
from khtb.trackergates import TrackerGateFigure
from khtb.workload import StreamReads

TARGET = 0.85
SN_LATENCY = 40
CACHE_LINES = 256
SETTLE = 2000
WINDOW = 20000


@pyuvm.test()
class ReadBandwidth(KhTest):
    async def body(self, bench):
        for sn in bench.sn:
            sn.latency = SN_LATENCY
            sn.write_resp = "combined"
            sn.strict_slot_reuse = False
        for port, rnf in enumerate(bench.rnf):
            rnf.max_outstanding = 16
            rnf.silent_evict = 0.0
            # Random lines of the RN-F's own region, each read once, so every read misses
            rnf.workload = StreamReads(0x40_0000 + (port << 20), 1, 10 ** 6, capacity=CACHE_LINES,
                                       spread=1 << 20)
        await bench.wait_for(lambda: all(len(r.cache) >= CACHE_LINES for r in bench.rnf), 40000,
                             "every cache to fill")
        await bench.cycles(SETTLE)

        # The first lines of every stream show whether SEED moved the stimulus
        digest = hashlib.sha1(repr([r.workload.first_lines for r in bench.rnf]).encode()).hexdigest()[:12]
        print(f"read_stimulus_digest={digest}")
        bench.log.info(f"read_stimulus_digest={digest}")
        gates = TrackerGateFigure(bench)
        await gates.start()
        timeline = ReadTimeline(bench)
        start = sum(link.tx["dat"].sent for link in bench.sn_links)
        first = bench.cycle
        await bench.cycles(WINDOW)
        beats = sum(link.tx["dat"].sent for link in bench.sn_links) - start
        cycles = bench.cycle - first
        timeline.start(first, bench.cycle)
        for rnf in bench.rnf:
            rnf.workload.remaining = 0
        await gates.stop(type(self).__name__)
        bandwidth = beats / (2 * cycles)
        print(f"read_bandwidth_fraction={bandwidth:.3f}")
        bench.log.info(f"read_bandwidth_fraction={bandwidth:.3f} beats={beats} cycles={cycles}")
        await bench.drain(20000)
        timeline.stop()
        self.breakdown = timeline.figures()
        for line in timeline.report(self.breakdown):
            print(line)
            bench.log.info(line)
        assert bandwidth >= TARGET, f"read bandwidth {bandwidth:.3f} of the SN-F ports, target {TARGET}"
