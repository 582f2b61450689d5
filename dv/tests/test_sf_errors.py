# =============================================================================
# test_sf_errors.py  Single, stuck and double bit errors in the SF RAMs
# =============================================================================

import pyuvm

from khtb.env import KhTest, read_int
from khtb.flits import NUM_RNF, CState, ErrKind, Req, Snp
from khtb.regtest import attach_registers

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



# -----------------------------------------------------------------------------
# Occupancy after an uncorrectable entry
# -----------------------------------------------------------------------------

OCC_LINE = 0x8200
PRESENCE_2 = 3
TAG_1 = 10
RNI = 8


async def occupancy(bench):
    """SF occupancy from the observed net and from SF_STATUS, which must agree once settled."""
    await bench.settle(quiet=16)
    net = bench.probe("sf_occupancy")
    assert net is not None, "sf_occupancy cannot be read"
    value, unknown = read_int(net)
    assert not unknown, "sf_occupancy holds X"
    status = await bench.apb.read_ok(bench.regs.offset("SF_STATUS"))
    register = bench.regs.field(status, "KH_SF_OCCUPANCY")
    if register != value:
        bench.errors.error(f"SF_STATUS.OCCUPANCY reads {register}, sf_occupancy is {value}")
    return value


@pyuvm.test()
class OccupancyAfterUncorrectable(KhTest):
    """Two bits flip in one way of a set, and a lookup of another line of the set drops the way.

    A dropped way is counted out when its presence bits, as read with the
    error, are not all zero, so the occupancy drifts for an entry whose
    presence bits read zero and for an empty way whose bits read non-zero.
    The clean-up sweep of a disconnect then recounts every entry, and the
    occupancy must equal the entries left."""

    async def body(self, bench):
        attach_registers(bench)
        _, _, width = bench.sf_place(OCC_LINE)
        # What flips, the way position, the flipped entry bits, and whether an entry is dropped
        cases = (("presence and tag bit of an entry", 0, (PRESENCE_0, TAG_0), True),
                 ("two tag bits of an entry", 0, (TAG_0, TAG_1), True),
                 ("presence and tag bit of an empty way", 1, (PRESENCE_2, TAG_0), False),
                 ("presence and tag bit of a second entry", 0, (PRESENCE_0, TAG_0), True))
        wrong = []
        entries = 0
        for number, (what, position, entry_bits, dropped) in enumerate(cases):
            line = OCC_LINE + 5 * number
            other = line + bench.sf_sets
            bank, row, _ = bench.sf_place(line)
            await bench.make_state(0, line, CState.UD)
            entries += 1
            before = await occupancy(bench)
            for bit in entry_bits:
                await bench.sf_inject(bench.FLIP, bank, 0, row, position * width + bit)
            stored = 1 << (PRESENCE_0 - 1) if position == 0 else 0
            for bit in entry_bits:
                if PRESENCE_0 <= bit < PRESENCE_0 + NUM_RNF:
                    stored ^= 1 << (bit - PRESENCE_0)
            change = -1 if stored else 0
            if dropped:
                entries -= 1
                bench.model.damage(line)
            else:
                bench.model.damage(other)

            # An RN-I read of another line of the set finds the damaged way and adds no entry
            event = bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, other, 1, what)
            await bench.op(RNI, Req.READ_ONCE, other)
            await bench.wait_events(event)
            after = await occupancy(bench)
            bench.log.info(f"sf_occupancy {what}: {before} before, {after} after, {entries} entries left")
            if after - before != change:
                wrong.append(f"{what}: sf_occupancy went from {before} to {after}, expected {before + change}")

        # The clean-up sweep of RN-F 7, which holds nothing, recounts the entries
        sweep_done = bench.probe("sweep_done")
        assert sweep_done is not None, "sweep_done cannot be read"
        done = []
        bench.hooks.append(lambda cycle: done.append(cycle) if read_int(sweep_done)[0] else None)
        bench.disconnect_node(7)
        await bench.wait_for(lambda: not bench.rnf[7].syscoack and done and done[-1] > bench.rnf[7].left_cycle,
                             8000, "the clean-up sweep of RN-F 7")
        await bench.cycles(2)
        value, unknown = read_int(bench.probe("sf_occupancy"))
        bench.log.info(f"sf_occupancy after the clean-up sweep: {value}, {entries} entries left")
        if unknown or value != entries:
            wrong.append(f"sf_occupancy is {value} two cycles after the clean-up sweep, {entries} entries left")
        if await occupancy(bench) != entries:
            wrong.append(f"SF_STATUS.OCCUPANCY differs from the {entries} entries left after the clean-up sweep")
        bench.reconnect_node(7)
        await bench.wait_connected()
        for text in wrong:
            bench.errors.error(text)
        bench.errors.check()
