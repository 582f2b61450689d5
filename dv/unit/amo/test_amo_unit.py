# =============================================================================
# test_amo_unit.py  Atomic unit against the specification's results
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import amo_ref as ref

BEAT_BYTES = 32
SEL_INITIAL, SEL_TXN, SEL_NEW = 0, 1, 2
NUM_CTX = 80
IDLE_LIMIT = 32


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

EDGE_BYTES = (0x00, 0x01, 0x7F, 0x80, 0xFE, 0xFF)


def random_line(rng, edges):
    if edges and rng.random() < 0.5:
        fill = rng.choice(EDGE_BYTES)
        line = bytearray([fill] * ref.LINE_BYTES)
        for _ in range(rng.randrange(4)):
            line[rng.randrange(ref.LINE_BYTES)] = rng.randrange(256)
        return bytes(line)
    return bytes(rng.randrange(256) for _ in range(ref.LINE_BYTES))


def make_case(rng, opcode, amo_op, size, endian, poison_rate=0.0):
    offset = rng.choice(list(ref.legal_offsets(opcode, size)))
    init = random_line(rng, True)
    txn = random_line(rng, True)
    # Compares that match are as common as those that do not
    if opcode == ref.COMPARE and rng.random() < 0.5:
        half = 1 << (size - 1)
        init = init[:offset] + txn[offset:offset + half] + init[offset + half:]
    init_poison = [rng.random() < poison_rate for _ in range(8)]
    txn_poison = [rng.random() < poison_rate for _ in range(8)]
    return dict(opcode=opcode, amo_op=amo_op, size=size, offset=offset, endian=endian,
                init=init, txn=txn, init_poison=init_poison, txn_poison=txn_poison)


def every_kind():
    for endian in (0, 1):
        for opcode in (ref.STORE, ref.LOAD):
            for amo_op in range(8):
                for size in ref.LEGAL_SIZES[opcode]:
                    yield opcode, amo_op, size, endian
        for opcode in (ref.SWAP, ref.COMPARE):
            for size in ref.LEGAL_SIZES[opcode]:
                yield opcode, 0, size, endian


# -----------------------------------------------------------------------------
# Buffer model and checker
# -----------------------------------------------------------------------------

def beat_int(line, beat):
    return int.from_bytes(line[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], "little")


def beat_poison(poison, beat):
    return sum(1 << k for k in range(4) if poison[4 * beat + k])


class Bench:
    def __init__(self, dut, rng, rd_ready_rate, wr_ready_rate, max_latency):
        self.dut = dut
        self.rng = rng
        self.rd_ready_rate = rd_ready_rate
        self.wr_ready_rate = wr_ready_rate
        self.max_latency = max_latency
        self.buffers = {}
        self.expected = {}
        self.written = {}
        self.done = []
        self.reads = []
        self.cycle = 0
        self.errors = 0

    def error(self, text):
        self.errors += 1
        self.dut._log.error(text)

    def load(self, ctx, case):
        new, poison = ref.new_data(case["opcode"], case["amo_op"], case["size"], case["offset"],
                                   case["endian"], case["init"], case["txn"],
                                   case["init_poison"], case["txn_poison"])
        for beat in (0, 1):
            self.buffers[(ctx, SEL_INITIAL, beat)] = (beat_int(case["init"], beat),
                                                      beat_poison(case["init_poison"], beat))
            self.buffers[(ctx, SEL_TXN, beat)] = (beat_int(case["txn"], beat),
                                                  beat_poison(case["txn_poison"], beat))
            self.buffers[(ctx, SEL_NEW, beat)] = None
            self.expected[(ctx, beat)] = (beat_int(new, beat), beat_poison(poison, beat))
        self.written[ctx] = set()

    async def run(self, cases):
        """Issue the cases back to back with random handshakes, then drain."""
        dut = self.dut
        pending = list(cases)
        current = None
        busy_ctx = set()
        idle_cycles = 0
        while pending or current or busy_ctx:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.cycle > 200 * (len(cases) + 10):
                self.error(f"timed out with {len(busy_ctx)} atomics unfinished")
                return

            # Request
            if current is None and pending and self.rng.random() < 0.7:
                current = pending.pop(0)
                ctx = current[0]
                self.load(ctx, current[1])
                busy_ctx.add(ctx)
            if current is not None:
                ctx, case = current
                dut.i_req_valid.value = 1
                dut.i_req_ctx.value = ctx
                dut.i_req_opcode.value = case["opcode"]
                dut.i_req_amo_op.value = case["amo_op"]
                dut.i_req_size.value = case["size"]
                dut.i_req_offset.value = case["offset"]
                dut.i_req_endian.value = case["endian"]
            else:
                dut.i_req_valid.value = 0

            # Read data, in request order, at least one cycle after the read
            if self.reads and self.reads[0][0] <= self.cycle:
                _, key = self.reads.pop(0)
                value = self.buffers.get(key)
                if value is None:
                    self.error(f"read of an unwritten buffer {key}")
                    value = (0, 0)
                dut.i_rd_data_valid.value = 1
                dut.i_rd_data.value = value[0]
                dut.i_rd_poison.value = value[1]
            else:
                dut.i_rd_data_valid.value = 0

            dut.i_rd_ready.value = int(self.rng.random() < self.rd_ready_rate)
            dut.i_wr_ready.value = int(self.rng.random() < self.wr_ready_rate)

            await ReadOnly()
            if current is not None and dut.o_req_ready.value == 1:
                current = None
            if dut.o_rd_valid.value == 1 and dut.i_rd_ready.value == 1:
                key = (int(dut.o_rd_ctx.value), int(dut.o_rd_sel.value), int(dut.o_rd_beat.value))
                if key[1] == SEL_NEW:
                    self.error(f"NewData buffer read {key}")
                ready_at = self.cycle + 1 + self.rng.randrange(self.max_latency)
                if self.reads:
                    ready_at = max(ready_at, self.reads[-1][0] + 1)
                self.reads.append((ready_at, key))
            if dut.o_wr_valid.value == 1 and dut.i_wr_ready.value == 1:
                self.check_write(int(dut.o_wr_ctx.value), int(dut.o_wr_sel.value),
                                 int(dut.o_wr_beat.value), int(dut.o_wr_data.value),
                                 int(dut.o_wr_poison.value))
            if dut.o_done_valid.value == 1:
                ctx = int(dut.o_done_ctx.value)
                if ctx not in busy_ctx:
                    self.error(f"done for context {ctx} that has no atomic")
                elif self.written[ctx] != {0, 1}:
                    self.error(f"done for context {ctx} before both beats, {self.written[ctx]}")
                busy_ctx.discard(ctx)
                self.done.append(ctx)

        # Clock enable low once idle
        for idle_cycles in range(IDLE_LIMIT + 1):
            await FallingEdge(dut.i_clk)
            dut.i_req_valid.value = 0
            dut.i_rd_data_valid.value = 0
            await ReadOnly()
            if dut.o_cg_en.value == 0 and dut.o_busy.value == 0:
                break
        else:
            self.error("clock enable still high 32 cycles after the last atomic")
        return idle_cycles

    def check_write(self, ctx, sel, beat, data, poison):
        if sel != SEL_NEW:
            self.error(f"write to buffer selector {sel} of context {ctx}")
            return
        if ctx not in self.written:
            self.error(f"write to context {ctx} that has no atomic")
            return
        if beat in self.written[ctx]:
            self.error(f"beat {beat} of context {ctx} written twice")
        self.written[ctx].add(beat)
        exp_data, exp_poison = self.expected[(ctx, beat)]
        if data != exp_data or poison != exp_poison:
            self.error(f"context {ctx} beat {beat}: data {data:064x} poison {poison:x}, "
                       f"expected {exp_data:064x} poison {exp_poison:x}")


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start(start_high=False))
    dut.i_rst_n.value = 0
    dut.i_req_valid.value = 0
    dut.i_rd_ready.value = 0
    dut.i_rd_data_valid.value = 0
    dut.i_rd_data.value = 0
    dut.i_rd_poison.value = 0
    dut.i_wr_ready.value = 0
    for signal in (dut.i_req_ctx, dut.i_req_opcode, dut.i_req_amo_op, dut.i_req_size,
                   dut.i_req_offset, dut.i_req_endian):
        signal.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)


def numbered(cases, rng):
    contexts = rng.sample(range(NUM_CTX), NUM_CTX)
    return [(contexts[n % NUM_CTX], case) for n, case in enumerate(cases)]


async def run_batches(dut, rng, cases, **bench_args):
    """Contexts are reused only after their atomic is done."""
    total_errors = 0
    for first in range(0, len(cases), NUM_CTX):
        bench = Bench(dut, rng, **bench_args)
        batch = numbered(cases[first:first + NUM_CTX], rng)
        await bench.run(batch)
        assert sorted(bench.done) == sorted(ctx for ctx, _ in batch), "done events differ"
        total_errors += bench.errors
    assert total_errors == 0, f"{total_errors} mismatches"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_every_kind(dut):
    """Every opcode, operation, size and byte order at random offsets."""
    rng = random.Random(1)
    await start(dut)
    cases = [make_case(rng, *kind) for kind in every_kind() for _ in range(6)]
    await run_batches(dut, rng, cases, rd_ready_rate=1.0, wr_ready_rate=1.0, max_latency=1)


@cocotb.test()
async def test_backpressure(dut):
    """Random read and write stalls and read latency."""
    rng = random.Random(2)
    await start(dut)
    kinds = list(every_kind())
    cases = [make_case(rng, *rng.choice(kinds)) for _ in range(400)]
    await run_batches(dut, rng, cases, rd_ready_rate=0.6, wr_ready_rate=0.5, max_latency=4)


@cocotb.test()
async def test_poison(dut):
    """Poisoned InitialData and TxnData chunks."""
    rng = random.Random(3)
    await start(dut)
    cases = [make_case(rng, *kind, poison_rate=0.3) for kind in every_kind() for _ in range(3)]
    await run_batches(dut, rng, cases, rd_ready_rate=0.8, wr_ready_rate=0.8, max_latency=2)


@cocotb.test()
async def test_throughput(dut):
    """Without stalls one atomic completes every four cycles."""
    rng = random.Random(4)
    await start(dut)
    cases = numbered([make_case(rng, ref.LOAD, ref.ADD, 3, 0) for _ in range(40)], rng)
    bench = Bench(dut, rng, rd_ready_rate=1.0, wr_ready_rate=1.0, max_latency=1)
    # Present every request at once
    bench.rng = random.Random(0)
    bench.rng.random = lambda: 0.0
    await bench.run(cases)
    assert bench.errors == 0, f"{bench.errors} mismatches"
    dut._log.info(f"{len(cases)} atomics in {bench.cycle} cycles")
    assert bench.cycle <= 4 * len(cases) + 16, f"{len(cases)} atomics took {bench.cycle} cycles"
