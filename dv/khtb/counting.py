# =============================================================================
# counting.py  Testbench counts matched against the event counters
# =============================================================================

from .regtest import wait_register

OWN_COUNTS = ("CNT_CYCLES", "CNT_REQ", "CNT_RETRY", "CNT_SNP", "CNT_SF_CE", "CNT_CG_TRK",
              "CNT_CG_BUF", "CNT_CG_PIPE")
CYCLE_SLACK = 1
# A read returns the counts of events up to four cycles before its setup phase
READ_LAG = 4


class CounterWindow:
    """Starts the design's counters and the testbench's own together, and compares them.

    Both ends of a window must be idle (no request in flight and every enable
    low), so only CNT_CYCLES can differ by the cycle the write takes effect."""

    def __init__(self, bench):
        self.bench = bench
        self.regs = bench.regs
        self.apb = bench.apb

    def _zero(self):
        bench = self.bench
        for key in ("req", "retry", "snp", "bad", "cycles"):
            bench.events[key] = 0
        bench.sf_macro_count = 0
        bench.cg_counts = [0, 0, 0]

    def _counting(self, on):
        bench = self.bench
        bench.count_sf = on
        bench.count_cg = on
        bench.count_cycles = on

    async def start(self):
        h = self.regs.h
        await self.apb.write_ok(self.regs.offset("CNT_CTRL"), h["KH_CNT_ENABLE"] | h["KH_CNT_CLEAR"])
        self._zero()
        self._counting(True)

    async def stop(self):
        await self.apb.write_ok(self.regs.offset("CNT_CTRL"), 0)
        self._counting(False)
        await self.bench.cycles(READ_LAG + 2)

    def own(self):
        bench = self.bench
        events = bench.events
        return {
            "CNT_CYCLES": events["cycles"],
            "CNT_REQ": events["req"] - events["retry"] - events["bad"],
            "CNT_RETRY": events["retry"],
            "CNT_SNP": events["snp"],
            "CNT_SF_CE": bench.sf_macro_count,
            "CNT_CG_TRK": bench.cg_counts[0],
            "CNT_CG_BUF": bench.cg_counts[1],
            "CNT_CG_PIPE": bench.cg_counts[2],
        }

    async def read(self):
        return {name: await self.apb.read_ok(self.regs.offset(name)) for name in OWN_COUNTS}

    async def compare(self, what, names=OWN_COUNTS):
        values = await self.read()
        own = self.own()
        for name in names:
            slack = CYCLE_SLACK if name == "CNT_CYCLES" else 0
            if abs(values[name] - own[name]) > slack:
                self.bench.errors.error(f"{name} reads {values[name]}, testbench counted {own[name]} ({what})")
        self.bench.log.info(f"counters {values} own {own}")
        return values


async def wait_idle_enables(bench, limit=2000):
    """Drain and wait until every clock enable is low."""
    await bench.drain()
    await bench.wait_for(lambda: not bench.enables_any and bench.cycle > bench.last_completion + 40,
                         limit, "every clock enable to fall")


__all__ = ["CounterWindow", "wait_idle_enables", "wait_register"]
