# =============================================================================
# apb.py  APB master of the register port
# =============================================================================

from cocotb.triggers import FallingEdge

from .env import read_int

WAIT_LIMIT = 16


class ApbResult:
    __slots__ = ("addr", "write", "data", "slverr", "waits", "cycle")

    def __init__(self, addr, write, data, slverr, waits, cycle):
        self.addr = addr
        self.write = write
        self.data = data
        self.slverr = slverr
        self.waits = waits
        self.cycle = cycle

    def __repr__(self):
        kind = "write" if self.write else "read"
        return f"APB {kind} {self.addr:#05x} data {self.data:#010x} slverr {self.slverr}"


class ApbMaster:
    """Setup and access phases driven on the falling edge, one transfer at a time.

    The access phase is sampled on the falling edge inside it, which is the
    value the rising edge that ends the transfer takes. A wait state is a
    failed check unless the caller allows it (the first cycle after reset
    has one), and a transfer that never sees PREADY fails the test."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.busy = False
        self.log = []

    def _idle(self):
        dut = self.dut
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0

    def setup(self, addr, write, data=0, strb=0xF, prot=0):
        """Drive the setup phase; the caller owns the clock edge that follows."""
        dut = self.dut
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = addr & 0xFFF
        dut.i_pwdata.value = data & 0xFFFFFFFF if write else 0
        dut.i_pstrb.value = strb if write else 0
        dut.i_pprot.value = prot

    async def transfer(self, addr, write, data=0, strb=0xF, prot=0, setup_done=False, waits_allowed=0):
        bench = self.bench
        if self.busy:
            raise RuntimeError("APB transfers overlap")
        self.busy = True
        try:
            if not setup_done:
                self.setup(addr, write, data, strb, prot)
                await FallingEdge(self.dut.i_clk)
            self.dut.i_penable.value = 1
            waits = 0
            while True:
                await FallingEdge(self.dut.i_clk)
                ready, ready_x = read_int(self.dut.o_pready)
                if ready and not ready_x:
                    break
                waits += 1
                if waits >= WAIT_LIMIT:
                    self._idle()
                    bench.errors.error(f"APB {'write' if write else 'read'} of {addr:#05x}: "
                                       f"PREADY not seen in {WAIT_LIMIT} cycles")
                    bench.errors.check()
            rdata, rdata_x = read_int(self.dut.o_prdata)
            slverr, slverr_x = read_int(self.dut.o_pslverr)
            if rdata_x and not write:
                bench.errors.error(f"APB read of {addr:#05x}: X on PRDATA")
            if slverr_x:
                bench.errors.error(f"APB access of {addr:#05x}: X on PSLVERR")
            if waits > waits_allowed:
                bench.errors.error(f"APB access of {addr:#05x} took {waits} wait state(s), "
                                   f"{waits_allowed} allowed")
            self._idle()
            if write and not slverr:
                bench.register_written(addr, data, strb)
            # The access ends the idle window as a completion does
            bench.last_completion = max(bench.last_completion, bench.cycle)
            result = ApbResult(addr, write, data if write else rdata, slverr, waits, bench.cycle)
            self.log.append(result)
            return result
        finally:
            self.busy = False

    async def read(self, addr, **options):
        return await self.transfer(addr, False, **options)

    async def write(self, addr, data, strb=0xF, **options):
        return await self.transfer(addr, True, data, strb, **options)

    async def read_ok(self, addr):
        """Read a mapped register; PSLVERR is a failed check."""
        result = await self.read(addr)
        if result.slverr:
            self.bench.errors.error(f"APB read of mapped register {addr:#05x} gave PSLVERR")
        return result.data

    async def write_ok(self, addr, data, strb=0xF):
        result = await self.write(addr, data, strb)
        if result.slverr:
            self.bench.errors.error(f"APB write of mapped register {addr:#05x} gave PSLVERR")
        return result
