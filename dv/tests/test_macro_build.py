# =============================================================================
# test_macro_build.py  Directed flows on the RAM macro build
# =============================================================================

# The flows of test_flows, run with the RAM wrappers mapped onto the macro
# models that synthesis uses (KH_RAM_MACROS), so the macro mapping is
# simulated as well as synthesized. pyuvm registers each test under a name
# that starts with two underscores, which a star import skips.
import test_flows

globals().update({name: test for name, test in vars(test_flows).items()
                  if name.startswith("__") and not name.endswith("__")})


import pyuvm  # noqa: E402

from khtb.env import KhTest  # noqa: E402
from khtb.flits import CState, Req  # noqa: E402

# A full-build SF macro of 512 rows is split over two macros, and row bit 8
# (line-address bit 10) chooses between them
MACRO_ROW_BIT = 1 << 10


@pyuvm.test()
class MacroRowsKeptApart(KhTest):
    """Lines whose SF rows differ only in the bit that picks the macro never alias."""

    async def body(self, bench):
        for offset in range(4):
            low = 0x2000 + offset
            high = low + MACRO_ROW_BIT
            await bench.make_state(0, low, CState.UC)
            await bench.make_state(1, high, CState.UD)
            txn = await bench.op(2, Req.READ_SHARED, low)
            assert txn.resp_state in (CState.SC, CState.UC), f"line {low:#x} read as {txn.resp_state}"
            txn = await bench.op(3, Req.READ_SHARED, high)
            assert txn.resp_state in (CState.SC, CState.UC), f"line {high:#x} read as {txn.resp_state}"
        await bench.settle()
