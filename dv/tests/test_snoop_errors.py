# =============================================================================
# test_snoop_errors.py  Snoop responses carrying RespErr
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, Err, Req

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
LINE = 0xB000

# Snoop answers as (carries data, state after, pass_dirty)
DATA_I_PD = (1, I, 1)
DATA_UC = (1, UC, 0)
RESP_I = (0, I, 0)
RESP_SC = (0, SC, 0)
RESP_UC = (0, UC, 0)


def plan(bench, port, line, choice, resp_err):
    bench.rnf[port].snoop_plan[line] = {"choice": choice, "resp_err": resp_err}


def memory(bench, line):
    return bench.sn[bench.sn_of(line)].line_value(line)


class Findings:
    """Collects every departure so that one run reports all the cases."""

    def __init__(self, bench):
        self.bench = bench
        self.items = []

    def check(self, case, condition, seen):
        if not condition:
            self.items.append(f"{case}: {seen}")
            self.bench.log.error(f"{case}: {seen}")

    def done(self):
        assert not self.items, "; ".join(self.items)


class SnoopErrorBase(KhTest):
    async def body(self, bench):
        for rnf in bench.rnf:
            rnf.snoop_choice = "first"
        found = Findings(bench)
        await self.cases(bench, found)
        await bench.settle()
        await self.after(bench, found)
        found.done()

    async def after(self, bench, found):
        pass


@pyuvm.test()
class SnoopDataDerr(SnoopErrorBase):
    """Snoop data with DERR poisons what it reaches, and CompData built from it carries DERR."""

    async def cases(self, bench, found):
        self.lines = {}

        # ReadShared served from a UD owner's passed-dirty data
        line = LINE
        await bench.make_state(0, line, UD)
        data = bench.rnf[0].cache[line].data
        plan(bench, 0, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(1, Req.READ_SHARED, line, comp_err_ok=True)
        found.check("ReadShared, UD owner answers DataI PD DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_state.name} {txn.resp_err.name} poison {txn.poison:#04x}")
        self.lines["ReadShared"] = (line, data)

        # ReadUnique handed the dirty line as UD
        line = LINE + 1
        await bench.make_state(3, line, UD)
        data = bench.rnf[3].cache[line].data
        plan(bench, 3, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(2, Req.READ_UNIQUE, line, comp_err_ok=True)
        found.check("ReadUnique, UD owner answers DataI PD DERR",
                    txn.resp_state == UD and txn.resp_err == Err.DERR and txn.poison == 0xFF
                    and txn.data == data,
                    f"CompData {txn.resp_state.name} {txn.resp_err.name} poison {txn.poison:#04x}")

        # ReadOnce from an RN-I, dirty and clean owner data
        line = LINE + 2
        await bench.make_state(4, line, UD)
        data = bench.rnf[4].cache[line].data
        plan(bench, 4, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(8, Req.READ_ONCE, line, comp_err_ok=True)
        found.check("ReadOnce, UD owner answers DataI PD DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_err.name} poison {txn.poison:#04x}")
        self.lines["ReadOnce"] = (line, data)

        line = LINE + 3
        await bench.make_state(5, line, UC)
        data = bench.rnf[5].cache[line].data
        plan(bench, 5, line, DATA_UC, Err.DERR)
        txn = await bench.op(9, Req.READ_ONCE, line, comp_err_ok=True)
        found.check("ReadOnce, UC owner answers DataUC DERR",
                    txn.resp_err == Err.DERR and txn.poison == 0xFF and txn.data == data,
                    f"CompData {txn.resp_err.name} poison {txn.poison:#04x}")
        found.check("ReadOnce, UC owner answers DataUC DERR", memory(bench, line)[1] == 0,
                    "memory poisoned by clean snoop data")

        # Passed-dirty data written to memory by CleanInvalid and merged by WriteUniquePtl
        line = LINE + 4
        await bench.make_state(6, line, UD)
        data = bench.rnf[6].cache[line].data
        plan(bench, 6, line, DATA_I_PD, Err.DERR)
        await bench.op(10, Req.CLEAN_INVALID, line, comp_err_ok=True)
        self.lines["CleanInvalid"] = (line, data)

        line = LINE + 5
        await bench.make_state(7, line, UD)
        plan(bench, 7, line, DATA_I_PD, Err.DERR)
        await bench.op(11, Req.WRITE_UNIQUE_PTL, line, size=3, offset=0, comp_err_ok=True)
        self.merged = line

    async def after(self, bench, found):
        for case, (line, data) in self.lines.items():
            value, poison = memory(bench, line)
            found.check(f"{case}: memory write of DERR snoop data", value == data and poison == 0xFF,
                        f"memory poison {poison:#04x}, data {'matches' if value == data else 'differs'}")

        # The requester's eight bytes cover chunk 0 whole, every other chunk is snoop data
        poison = memory(bench, self.merged)[1]
        found.check("WriteUniquePtl over DERR snoop data", poison == 0xFE,
                    f"memory poison {poison:#04x}, expected 0xfe")


@pyuvm.test()
class SnoopRespErrToCompletion(SnoopErrorBase):
    """Cases the specification leaves open: the error must reach the requester's completion."""

    async def cases(self, bench, found):
        def reaches(case, txn):
            found.check(case, txn.resp_err in (Err.DERR, Err.NDERR),
                        f"completion {txn.op.name} carries {txn.resp_err.name}")

        # Dataless answers with NDERR
        line = LINE + 0x10
        await bench.make_state(0, line, UC)
        plan(bench, 0, line, RESP_SC, Err.NDERR)
        txn = await bench.op(1, Req.READ_SHARED, line, comp_err_ok=True)
        reaches("ReadShared, UC owner answers RespSC NDERR", txn)

        line = LINE + 0x11
        await bench.make_state(3, line, UC)
        await bench.make_state(4, line, SC)
        plan(bench, 3, line, RESP_I, Err.NDERR)
        txn = await bench.op(2, Req.READ_UNIQUE, line, comp_err_ok=True)
        reaches("ReadUnique, SC holder answers RespI NDERR", txn)

        line = LINE + 0x12
        await bench.make_state(5, line, UC)
        await bench.make_state(6, line, SC)
        plan(bench, 5, line, RESP_I, Err.NDERR)
        txn = await bench.op(6, Req.CLEAN_UNIQUE, line, comp_err_ok=True)
        reaches("CleanUnique, SC holder answers RespI NDERR", txn)

        line = LINE + 0x13
        await bench.make_state(0, line, UC)
        plan(bench, 0, line, RESP_I, Err.NDERR)
        txn = await bench.op(9, Req.MAKE_INVALID, line, comp_err_ok=True)
        reaches("MakeInvalid, UC holder answers RespI NDERR", txn)

        # Dataless DERR and data with NDERR, read by an RN-I
        line = LINE + 0x14
        await bench.make_state(7, line, UC)
        plan(bench, 7, line, RESP_UC, Err.DERR)
        txn = await bench.op(8, Req.READ_ONCE, line, comp_err_ok=True)
        reaches("ReadOnce, UC owner answers RespUC DERR", txn)

        line = LINE + 0x15
        await bench.make_state(1, line, UC)
        plan(bench, 1, line, DATA_UC, Err.NDERR)
        txn = await bench.op(10, Req.READ_ONCE, line, comp_err_ok=True)
        reaches("ReadOnce, UC owner answers DataUC NDERR", txn)

        # DERR data that only reaches memory
        line = LINE + 0x16
        await bench.make_state(2, line, UD)
        plan(bench, 2, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(11, Req.CLEAN_INVALID, line, comp_err_ok=True)
        reaches("CleanInvalid, UD holder answers DataI PD DERR", txn)

        line = LINE + 0x17
        await bench.make_state(3, line, UD)
        plan(bench, 3, line, DATA_I_PD, Err.DERR)
        txn = await bench.op(4, Req.CLEAN_SHARED, line, comp_err_ok=True)
        reaches("CleanShared, UD holder answers DataI PD DERR", txn)
