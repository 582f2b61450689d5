# =============================================================================
# regtest.py  Base test with the APB master and the register model
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from .apb import ApbMaster
from .env import KhTest, read_int
from .regs import RegisterMap


def attach_registers(bench):
    bench.regs = RegisterMap(reduced=bench.num_trk == 16)
    bench.apb = ApbMaster(bench)
    if bench.regs.mismatches:
        for text in bench.regs.mismatches:
            bench.errors.error(f"register header disagrees with the map table: {text}")
    return bench.regs, bench.apb


class RegisterTest(KhTest):
    """Starts the bench with the APB master; first_read names a register read in the first cycle out of reset."""

    first_read = None

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.attach(cocotb.top, self.seed)
        self.bench = bench
        regs, apb = attach_registers(bench)
        self.prepare(bench)
        self.first_result = None
        if self.first_read:
            offset = regs.offset(self.first_read)
            await bench.start(on_release=lambda: apb.setup(offset, False))
            # PREADY is low in the first cycle after reset, so this access has one wait state
            self.first_result = await apb.transfer(offset, False, setup_done=True, waits_allowed=1)
        else:
            await bench.start()
        await self.early(bench)
        await bench.wait_connected()
        await self.body(bench)
        await bench.finish()
        self.drop_objection()

    def prepare(self, bench):
        pass

    async def early(self, bench):
        pass


async def read_field(bench, name, prefix):
    value = await bench.apb.read_ok(bench.regs.offset(name))
    return bench.regs.field(value, prefix)


async def wait_register(bench, name, condition, limit, what, interval=4):
    """Poll a register until condition(value) holds."""
    start = bench.cycle
    while True:
        value = await bench.apb.read_ok(bench.regs.offset(name))
        if condition(value):
            return value
        if bench.cycle - start > limit:
            bench.errors.error(f"timed out after {limit} cycles waiting for {what} "
                               f"({name} reads {value:#010x})")
            bench.errors.check()
        bench.errors.check()
        for _ in range(interval):
            await FallingEdge(bench.dut.i_clk)


def irq_level(bench):
    value, unknown = read_int(bench.dut.o_irq)
    return None if unknown else value
