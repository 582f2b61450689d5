# =============================================================================
# trackergates.py  Tracker clock-enable cycles per allocated request
# =============================================================================

import os
from pathlib import Path

from .counting import READ_LAG
from .regtest import attach_registers

# Both windows open and close a few cycles apart, one APB write each way
EDGE_CYCLES = 8


class TrackerGateFigure:
    """CNT_CG_TRK over CNT_REQ across a window of running traffic.

    The testbench counts the bits of cg_en_trk over the same window, and the
    two must agree to within the cycles the window edges differ by."""

    def __init__(self, bench):
        self.bench = bench
        if bench.regs is None:
            attach_registers(bench)
        self.regs = bench.regs
        self.apb = bench.apb

    async def start(self):
        h = self.regs.h
        self.bench.cg_counts = [0, 0, 0]
        self.bench.count_cg = True
        await self.apb.write_ok(self.regs.offset("CNT_CTRL"), h["KH_CNT_ENABLE"] | h["KH_CNT_CLEAR"])

    async def stop(self, test):
        bench = self.bench
        await self.apb.write_ok(self.regs.offset("CNT_CTRL"), 0)
        bench.count_cg = False
        await bench.cycles(READ_LAG + 2)
        requests = await self.apb.read_ok(self.regs.offset("CNT_REQ"))
        entry_cycles = await self.apb.read_ok(self.regs.offset("CNT_CG_TRK"))
        bench.errors.check()

        own = bench.cg_counts[0]
        bench.log.info(f"CNT_REQ {requests} CNT_CG_TRK {entry_cycles} testbench cg_en_trk bits {own}")
        assert requests > 0, "CNT_REQ reads 0 over a window of requests"
        assert entry_cycles > 0, "CNT_CG_TRK reads 0 over a window of requests"
        slack = 2 * EDGE_CYCLES * bench.num_trk
        assert abs(entry_cycles - own) <= slack, \
            f"CNT_CG_TRK reads {entry_cycles}, testbench counted {own} bits of cg_en_trk"

        figure = entry_cycles / requests
        print(f"CG_TRK per request: {figure:.2f}")
        bench.log.info(f"CG_TRK per request: {figure:.2f} ({entry_cycles} entry cycles, {requests} requests)")
        record_figure(test, "cg_trk_per_request", figure)
        return figure


def record_figure(test, name, value):
    """One line per test and figure in figures.tsv beside the results file."""
    path = Path(os.environ["COCOTB_RESULTS_FILE"]).parent / "figures.tsv"
    lines = path.read_text().splitlines() if path.exists() else []
    lines = [line for line in lines if line.split("\t")[:2] != [test, name]]
    lines.append(f"{test}\t{name}\t{value:.2f}")
    path.write_text("\n".join(lines) + "\n")
