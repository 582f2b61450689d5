# =============================================================================
# test_flows.py  Directed tests of every built flow
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import FULL_BE, CState, Err, Req, Snp
from khtb.nodes import Txn

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
RNI = 8
LINE = 0x1000
NON_SNOOPABLE_LINE = 0x100_0000


def memory_of(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)[0]


async def settled_memory(bench, line):
    await bench.settle()
    return memory_of(bench, line)


# -----------------------------------------------------------------------------
# Reads
# -----------------------------------------------------------------------------

@pyuvm.test()
class ReadNoSnpSizes(KhTest):
    async def body(self, bench):
        for size in range(7):
            line = NON_SNOOPABLE_LINE + size
            offset = (1 << size) if size < 6 else 0
            txn = await bench.op(RNI, Req.READ_NO_SNP, line, size=size, offset=offset)
            assert txn.resp_state == I and txn.data == memory_of(bench, line)
        txn = await bench.op(RNI, Req.READ_NO_SNP, NON_SNOOPABLE_LINE + 9, exp_comp_ack=True)
        assert txn.resp_err == Err.OK


@pyuvm.test()
class ReadOnceMissSharedOwned(KhTest):
    async def body(self, bench):
        line = LINE + 1
        txn = await bench.op(RNI, Req.READ_ONCE, line)
        assert txn.resp_state == I and not bench.snoops_to(0, line)

        await bench.make_state(0, line, UC)
        await bench.op(1, Req.READ_SHARED, line)
        mark = bench.cycle
        await bench.op(RNI, Req.READ_ONCE, line)
        assert not bench.snoops_to(0, line, mark) and not bench.snoops_to(1, line, mark), \
            "ReadOnce of an S line sent a snoop"

        for choice in ("first", "last", "random"):
            line += 1
            bench.rnf[2].snoop_choice = choice
            await bench.make_state(2, line, UD)
            mark = bench.cycle
            txn = await bench.op(RNI + 1, Req.READ_ONCE, line)
            assert bench.snoops_to(2, line, mark) == [Snp.ONCE_FWD], "ReadOnce of a UD line did not send SnpOnceFwd"
            assert txn.resp_state == I


@pyuvm.test()
class ReadSharedFlows(KhTest):
    async def body(self, bench):
        for op in (Req.READ_SHARED, Req.READ_CLEAN, Req.READ_NOT_SHARED_DIRTY):
            base = LINE + 0x100 * op
            txn = await bench.op(0, op, base)
            assert txn.resp_state == UC, f"{op.name} miss got {txn.resp_state.name}"

            await bench.op(0, Req.EVICT, base)
            txn = await bench.op(0, op, base)
            assert txn.resp_state == UC, f"{op.name} after Evict got {txn.resp_state.name}"

            txn = await bench.op(1, op, base)
            assert txn.resp_state == SC and bench.snoops_to(0, base) == [Snp.NOT_SHARED_DIRTY_FWD]
            txn = await bench.op(2, op, base)
            assert txn.resp_state == SC, f"{op.name} of an S line got {txn.resp_state.name}"

            for choice in ("first", "last"):
                line = base + (2 if choice == "first" else 3)
                bench.rnf[3].snoop_choice = choice
                await bench.make_state(3, line, UD)
                txn = await bench.op(4, op, line)
                assert txn.resp_state == SC and bench.snoops_to(3, line) == [Snp.NOT_SHARED_DIRTY_FWD]
                assert await settled_memory(bench, line) == bench.rnf[4].cache[line].data, \
                    "passed-dirty data was not written to memory"


@pyuvm.test()
class ReadSharedSilentOwner(KhTest):
    """The U owner dropped its line silently, so the speculative read is used."""

    async def body(self, bench):
        line = LINE + 0x40
        await bench.make_state(0, line, UC)
        assert bench.rnf[0].silent_drop(line)
        txn = await bench.op(1, Req.READ_SHARED, line)
        assert txn.resp_state == SC and bench.snoops_to(0, line) == [Snp.NOT_SHARED_DIRTY_FWD]


@pyuvm.test()
class ReadUniqueFlows(KhTest):
    async def body(self, bench):
        line = LINE + 0x200
        txn = await bench.op(0, Req.READ_UNIQUE, line)
        assert txn.resp_state == UC

        line += 1
        await bench.make_state(0, line, UC)
        await bench.op(1, Req.READ_SHARED, line)
        await bench.op(2, Req.READ_SHARED, line)
        txn = await bench.op(3, Req.READ_UNIQUE, line)
        assert txn.resp_state == UC
        for port in (0, 1, 2):
            assert bench.snoops_to(port, line)[-1] == Snp.CLEAN_INVALID
            assert bench.rnf[port].state_of(line) == I

        line += 1
        await bench.make_state(0, line, UD)
        txn = await bench.op(1, Req.READ_UNIQUE, line)
        assert txn.resp_state == UD and txn.beats[0].pass_dirty, "dirty snoop data must pass as UD"
        assert bench.snoops_to(0, line) == [Snp.UNIQUE_FWD]

        for choice in ("first", "last"):
            line += 1
            bench.rnf[4].snoop_choice = choice
            await bench.make_state(4, line, UC)
            txn = await bench.op(5, Req.READ_UNIQUE, line)
            assert txn.resp_state == UC and bench.snoops_to(4, line) == [Snp.UNIQUE_FWD]

        line += 1
        await bench.make_state(6, line, UC)
        await bench.op(7, Req.READ_SHARED, line)
        txn = await bench.op(6, Req.READ_UNIQUE, line)
        assert txn.resp_state == UC and bench.snoops_to(7, line)[-1] == Snp.CLEAN_INVALID
        assert not bench.snoops_to(6, line)[1:], "ReadUnique snooped its own requester"


# -----------------------------------------------------------------------------
# Dataless requests and CopyBacks
# -----------------------------------------------------------------------------

@pyuvm.test()
class CleanMakeUnique(KhTest):
    async def body(self, bench):
        line = LINE + 0x300
        await bench.make_state(0, line, UC)
        await bench.op(1, Req.READ_SHARED, line)
        await bench.op(2, Req.READ_SHARED, line)
        txn = await bench.op(1, Req.CLEAN_UNIQUE, line)
        assert txn.resp_state == UC and bench.rnf[1].state_of(line) == UC
        assert bench.rnf[0].state_of(line) == I and bench.rnf[2].state_of(line) == I
        assert bench.rnf[1].store(line, bench.cycle)

        line += 1
        await bench.make_state(3, line, UD)
        txn = await bench.op(4, Req.MAKE_UNIQUE, line)
        assert txn.resp_state == UC and bench.snoops_to(3, line) == [Snp.MAKE_INVALID]
        assert bench.rnf[4].state_of(line) == UD

        line += 1
        await bench.make_state(5, line, UC)
        await bench.op(6, Req.READ_SHARED, line)
        txn = await bench.op(6, Req.MAKE_UNIQUE, line)
        assert txn.resp_state == UC and bench.snoops_to(5, line)[-1] == Snp.MAKE_INVALID


@pyuvm.test()
class CopyBacksAndEvict(KhTest):
    async def body(self, bench):
        line = LINE + 0x400
        await bench.make_state(0, line, UD)
        data = bench.rnf[0].cache[line].data
        txn = await bench.op(0, Req.WRITE_BACK_FULL, line)
        assert txn.cb_state == UD and await settled_memory(bench, line) == data

        line += 1
        await bench.make_state(1, line, UC)
        writes = bench.sn[bench.sn_of(line)].writes_total
        await bench.op(1, Req.WRITE_BACK_FULL, line)
        assert bench.sn[bench.sn_of(line)].writes_total == writes, "clean CopyBack wrote memory"
        txn = await bench.op(2, Req.READ_SHARED, line)
        assert txn.resp_state == UC and not bench.snoops_to(1, line)

        line += 1
        await bench.make_state(2, line, UD)
        data = bench.rnf[2].cache[line].data
        await bench.op(2, Req.WRITE_CLEAN_FULL, line)
        assert bench.rnf[2].state_of(line) == UC and await settled_memory(bench, line) == data
        txn = await bench.op(3, Req.READ_SHARED, line)
        assert txn.resp_state == SC and bench.snoops_to(2, line) == [Snp.NOT_SHARED_DIRTY_FWD]

        line += 1
        await bench.make_state(4, line, UC)
        txn = await bench.op(4, Req.EVICT, line)
        assert txn.resp_state == I
        txn = await bench.op(5, Req.READ_SHARED, line)
        assert txn.resp_state == UC and not bench.snoops_to(4, line), "Evict left the presence bit"


# -----------------------------------------------------------------------------
# Writes
# -----------------------------------------------------------------------------

@pyuvm.test()
class WriteNoSnpFullAndPartial(KhTest):
    async def body(self, bench):
        line = NON_SNOOPABLE_LINE + 0x20
        txn = await bench.op(RNI, Req.WRITE_NO_SNP_FULL, line)
        assert await settled_memory(bench, line) == txn.write_data
        for size in (0, 2, 3, 5, 6):
            offset = 0 if size == 6 else (64 - (1 << size))
            old = await settled_memory(bench, line)
            txn = await bench.op(RNI + 1, Req.WRITE_NO_SNP_PTL, line, size=size, offset=offset)
            mask = int.from_bytes(bytes([0xFF] * (1 << size)), "little") << (8 * offset)
            assert await settled_memory(bench, line) == (old & ~mask) | (txn.write_data & mask)
        txn = await bench.op(0, Req.WRITE_NO_SNP_FULL, line + 1)
        assert await settled_memory(bench, line + 1) == txn.write_data


@pyuvm.test()
class WriteUniqueFlows(KhTest):
    async def body(self, bench):
        line = LINE + 0x500
        await bench.make_state(0, line, UC)
        await bench.op(1, Req.READ_SHARED, line)
        txn = await bench.op(RNI, Req.WRITE_UNIQUE_FULL, line)
        assert bench.snoops_to(0, line)[-1] == Snp.MAKE_INVALID
        assert bench.snoops_to(1, line)[-1] == Snp.MAKE_INVALID
        assert await settled_memory(bench, line) == txn.write_data

        # Partial write merged into dirty data with a disjoint byte mask
        line += 1
        await bench.make_state(2, line, UD)
        dirty = bench.rnf[2].cache[line].data
        be = 0xFF << 8
        txn = await bench.op(RNI, Req.WRITE_UNIQUE_PTL, line, size=3, offset=8, be=be)
        assert bench.snoops_to(2, line) == [Snp.CLEAN_INVALID]
        mask = ((1 << 64) - 1) << 64
        assert await settled_memory(bench, line) == (dirty & ~mask) | (txn.write_data & mask), \
            "partial write was not merged over the dirty snoop data"

        # No dirty data: WriteNoSnpPtl of the requester's bytes
        line += 1
        await bench.make_state(3, line, UC)
        old = await settled_memory(bench, line)
        txn = await bench.op(RNI + 2, Req.WRITE_UNIQUE_PTL, line, size=4, offset=32)
        mask = ((1 << 128) - 1) << 256
        assert await settled_memory(bench, line) == (old & ~mask) | (txn.write_data & mask)

        line += 1
        txn = await bench.op(4, Req.WRITE_UNIQUE_FULL, line)
        assert await settled_memory(bench, line) == txn.write_data


@pyuvm.test()
class WritesLeavingLineUnchanged(KhTest):
    """Writes whose bytes already equal the line still make exactly one memory write."""

    async def body(self, bench):
        def writes():
            return sum(sn.writes_total for sn in bench.sn)

        # WriteNoSnpPtl of the bytes memory holds
        line = NON_SNOOPABLE_LINE + 0x20
        before, count = memory_of(bench, line), writes()
        await bench.op(RNI, Req.WRITE_NO_SNP_PTL, line, size=3, offset=16, data=before)
        assert await settled_memory(bench, line) == before and writes() == count + 1

        # WriteUniquePtl with no dirty copy, sent on as WriteNoSnpPtl
        line = LINE + 0x580
        before, count = memory_of(bench, line), writes()
        await bench.op(RNI + 1, Req.WRITE_UNIQUE_PTL, line, size=2, offset=4, data=before)
        assert await settled_memory(bench, line) == before and writes() == count + 1

        # WriteUniquePtl merged over dirty data that already holds its bytes
        line += 1
        await bench.make_state(5, line, UD)
        dirty = bench.rnf[5].cache[line].data
        count = writes()
        await bench.op(RNI + 2, Req.WRITE_UNIQUE_PTL, line, size=0, offset=9, data=dirty)
        assert bench.snoops_to(5, line) == [Snp.CLEAN_INVALID]
        assert await settled_memory(bench, line) == dirty and writes() == count + 1


# -----------------------------------------------------------------------------
# Cache maintenance
# -----------------------------------------------------------------------------

@pyuvm.test()
class CacheMaintenance(KhTest):
    async def body(self, bench):
        for choice in ("first", "last"):
            bench.rnf[0].snoop_choice = choice
            line = LINE + 0x600 + (choice == "last")
            await bench.make_state(0, line, UD)
            data = bench.rnf[0].cache[line].data
            txn = await bench.op(RNI, Req.CLEAN_SHARED, line)
            assert txn.resp_state == I and bench.snoops_to(0, line) == [Snp.CLEAN_SHARED]
            assert await settled_memory(bench, line) == data, "CleanShared left dirty data out of memory"

        line = LINE + 0x610
        await bench.make_state(1, line, UD)
        data = bench.rnf[1].cache[line].data
        await bench.op(2, Req.CLEAN_INVALID, line)
        assert bench.rnf[1].state_of(line) == I and await settled_memory(bench, line) == data

        line += 1
        await bench.make_state(3, line, UD)
        old = await settled_memory(bench, line)
        await bench.op(RNI + 3, Req.MAKE_INVALID, line)
        assert bench.rnf[3].state_of(line) == I and bench.snoops_to(3, line) == [Snp.MAKE_INVALID]
        assert await settled_memory(bench, line) == old, "MakeInvalid wrote memory"

        line += 1
        await bench.make_state(4, line, UC)
        await bench.op(5, Req.READ_SHARED, line)
        await bench.op(4, Req.CLEAN_SHARED, line)
        assert bench.snoops_to(5, line)[-1] == Snp.CLEAN_SHARED
