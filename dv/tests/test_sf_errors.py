# =============================================================================
# test_sf_errors.py  Single, stuck and double bit errors in the SF RAMs
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import CState, ErrKind, Req, Snp

PRESENCE_0 = 1
TAG_0 = 9
LINE = 0x8000


@pyuvm.test()
class SingleBitCorrected(KhTest):
    async def body(self, bench):
        line = LINE
        await bench.make_state(0, line, CState.UD)
        data = bench.rnf[0].cache[line].data
        await bench.sf_inject_entry_bits(bench.FLIP, line, [TAG_0])

        # Every way of the set holds one flipped bit. One event per lookup or per
        # entry are both readings of the specification, so 1 to 16 are accepted.
        event = bench.errlog.expect_lookup(ErrKind.SF_CORRECTED, line, (1, 16), "flipped tag bit")
        txn = await bench.op(1, Req.READ_SHARED, line)
        await bench.wait_events(event)
        assert bench.snoops_to(0, line) in ([Snp.NOT_SHARED_DIRTY], [Snp.NOT_SHARED_DIRTY_FWD]), \
            "corrected entry lost its owner"
        assert txn.resp_state == CState.SC and txn.data == data


@pyuvm.test()
class StuckBitCorrected(KhTest):
    async def body(self, bench):
        line = LINE + 1
        await bench.make_state(0, line, CState.UD)
        await bench.sf_inject_entry_bits(bench.STUCK0, line, [PRESENCE_0])

        # Only the entry of the line has presence bit 0 set, so each lookup of the
        # line reads exactly one error and logs one event
        event = bench.errlog.expect_lookup(ErrKind.SF_CORRECTED, line, 1, "stuck bit, first lookup")
        txn = await bench.op(1, Req.READ_SHARED, line)
        assert bench.snoops_to(0, line) in ([Snp.NOT_SHARED_DIRTY], [Snp.NOT_SHARED_DIRTY_FWD]), \
            "stuck presence bit hid the owner"
        assert txn.resp_state == CState.SC
        await bench.wait_events(event)
        event = bench.errlog.expect_lookup(ErrKind.SF_CORRECTED, line, 1, "stuck bit, second lookup")
        txn = await bench.op(2, Req.READ_SHARED, line)
        assert txn.resp_state == CState.SC
        await bench.wait_events(event)
        await bench.sf_inject_entry_bits(bench.RELEASE, line, [PRESENCE_0])


@pyuvm.test()
class DoubleBitDamagedSet(KhTest):
    """RN-F 0 holds X in UD, two bits of X's entry flip, RN-F 1 reads X."""

    async def body(self, bench):
        line = LINE + 2
        await bench.make_state(0, line, CState.UD)
        data = bench.rnf[0].cache[line].data
        await bench.sf_inject_entry_bits(bench.FLIP, line, [PRESENCE_0, TAG_0])
        bench.model.damage(line)
        other = line + bench.sf_sets

        # Every way of the set is damaged. A lookup may log one event or one per way,
        # and the second lookup may still find ways that the first left in place.
        event = bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, line, (1, 16), "first lookup")
        bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, other, (0, 16), "second lookup")
        txn = await bench.op(1, Req.READ_SHARED, line)
        await bench.wait_events(event)
        snoops = bench.snoops_to(0, line)
        assert snoops == [Snp.CLEAN_INVALID], f"RN-F 0 got {snoops} for the damaged-set miss"
        assert txn.data == data, "the requester did not receive the dirty data of RN-F 0"
        assert txn.resp_state == CState.UC
        for port in range(2, 8):
            assert bench.snoops_to(port, line) == [Snp.CLEAN_INVALID], f"RN-F {port} not snooped"

        # A later miss in the damaged set snoops every connected RN-F again
        txn = await bench.op(2, Req.READ_SHARED, other)
        for port in (0, 1, 3):
            assert bench.snoops_to(port, other) == [Snp.CLEAN_INVALID]

