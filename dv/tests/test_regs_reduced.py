# =============================================================================
# test_regs_reduced.py  Register reset values in the reduced build
# =============================================================================

import pyuvm

from khtb.regcases import ResetValuesCase


@pyuvm.test()
class ResetValuesReduced(ResetValuesCase):
    """The reduced build's ID and way thresholds, with every other reset value."""

    async def body(self, bench):
        assert bench.num_trk == 16, \
            f"built with {bench.num_trk} tracker entries, so the reduced-build define was not given"
        await super().body(bench)
