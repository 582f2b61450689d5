# =============================================================================
# test_power_trace.py  Port dumps of the idle node and the mixed trace
# =============================================================================

import json
import os

import pyuvm
from cocotb.triggers import FallingEdge

from khtb.env import KhTest
from khtb.trace import MixedTrace

DUMP_CYCLES = int(os.environ.get("KH_POWER_CYCLES", "640"))
MEASURED_FROM = int(os.environ.get("KH_POWER_FROM", "320"))
LOAD = 0.25


class PortDump(KhTest):
    """Runs from reset to DUMP_CYCLES with the port dump on, then writes the dump's cycles and completed requests.

    Both runs dump the same number of cycles from time 0, so the reset and
    the link handshakes at their start cost the same energy in each."""

    run_name = None

    async def body(self, bench):
        dut = bench.dut
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        self.start_traffic(bench)
        assert bench.cycle < MEASURED_FROM, f"the links took {bench.cycle} cycles to come up, past {MEASURED_FROM}"

        await bench.wait_for(lambda: bench.cycle >= DUMP_CYCLES, DUMP_CYCLES, "the end of the dump")
        end = bench.cycle
        dut.tb_dump_off.value = 1
        await FallingEdge(dut.i_clk)

        requests = await self.stop_traffic(bench, end)
        window = {"run": self.run_name, "cycles": end, "requests": requests}
        bench.log.info(f"power window: {window}")
        path = os.environ.get("KH_POWER_WINDOW")
        assert path, "KH_POWER_WINDOW names no file for the window figures"
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(window, handle)
            handle.write("\n")


@pyuvm.test()
class PowerIdle(PortDump):
    """Links up, no traffic."""

    run_name = "idle"

    def start_traffic(self, bench):
        pass

    async def stop_traffic(self, bench, end):
        completed = sum(node.completed for node in bench.rn)
        assert completed == 0, f"{completed} requests completed in the idle run"
        return 0


@pyuvm.test()
class PowerQuarterLoad(PortDump):
    """The mixed trace at one new request in four cycles, from the links coming up."""

    run_name = "load"

    def start_traffic(self, bench):
        self.trace = MixedTrace(bench, bench.sf_sets * 16 // 4, rate=LOAD)
        bench.hooks.append(self.trace)

    async def stop_traffic(self, bench, end):
        bench.hooks.remove(self.trace)
        await bench.drain(40000)
        done = [t for t in self.trace.requests if t.done_cycle is not None and t.done_cycle < end]
        assert done, "no request completed inside the dump"
        return len(done)
