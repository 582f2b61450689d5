# =============================================================================
# ways.py  Snoop-filter way control helpers for tests
# =============================================================================

from khtb.directed import same_set
from khtb.errlog import IRQ_WAY_DONE
from khtb.flits import Req, Snp
from khtb.regtest import wait_register

WAYS_CODE = {16: 0, 8: 1, 4: 2}


async def write_ways(bench, ways, off=False, auto=False):
    h = bench.regs.h
    value = WAYS_CODE[ways] << h["KH_SF_WAYS_SHIFT"]
    if off:
        value |= h["KH_SF_WAY_OFF_SELECT"]
    if auto:
        value |= h["KH_SF_WAY_AUTO"]
    await bench.apb.write_ok(bench.regs.offset("SF_WAY_CTRL"), value)


async def wait_ways(bench, ways, limit=6000, seen=None):
    """Poll SF_STATUS until the way count is reached and no change is running."""
    h = bench.regs.h

    def reached(value):
        code = (value >> h["KH_SF_STATUS_WAYS_SHIFT"]) & h["KH_SF_STATUS_WAYS_MASK"]
        if seen is not None:
            seen.add(code)
        return code == WAYS_CODE[ways] and not value & h["KH_SF_WAY_BUSY"]

    await wait_register(bench, "SF_STATUS", reached, limit, f"{ways} SF ways")


async def way_changes(bench):
    return await bench.apb.read_ok(bench.regs.offset("CNT_WAY_CHANGE"))


async def check_way_done(bench, changes_before, steps, what):
    """CNT_WAY_CHANGE moved by steps and WAY_DONE is set; WAY_DONE is then cleared."""
    changes = await way_changes(bench)
    if changes - changes_before != steps:
        bench.errors.error(f"CNT_WAY_CHANGE went from {changes_before} to {changes}, "
                           f"expected {steps} change(s) ({what})")
    status = await bench.apb.read_ok(bench.regs.offset("IRQ_STATUS"))
    if not status & IRQ_WAY_DONE:
        bench.errors.error(f"IRQ_STATUS {status:#x} without WAY_DONE after {what}")
    await bench.apb.write_ok(bench.regs.offset("IRQ_STATUS"), IRQ_WAY_DONE)
    return changes


async def check_macro_power(bench, on, state, what):
    """Macros below on are on; the others are in state (1 retention, 2 off)."""
    h = bench.regs.h
    value = await bench.apb.read_ok(bench.regs.offset("PWR_STATUS"))
    for macro in range(4):
        got = (value >> h["KH_PWR_MACRO_SHIFT"](macro)) & h["KH_PWR_MACRO_MASK"]
        want = h["KH_PWR_MACRO_ON"] if macro < on else state
        if got != want:
            bench.errors.error(f"PWR_STATUS macro {macro} is {got}, expected {want} ({what})")


async def fill_set(bench, first, count=16):
    """Each line of one set read by a different RN-F in turn, so line k takes way k."""
    lines = same_set(bench, first, count)
    for k, line in enumerate(lines):
        await bench.op(k % 8, Req.READ_SHARED, line)
    return lines


def bi_snoops(bench, line, since=0):
    return [(rnf.port, entry) for rnf in bench.rnf for entry in rnf.snoop_log
            if entry[2] == line and entry[3] >= bench.num_trk and entry[0] >= since]


def check_back_invalidated(bench, lines, leaving, since, what):
    """Lines in leaving ways got one SnpCleanInvalid from a victim context; the others none."""
    for k, line in enumerate(lines):
        seen = bi_snoops(bench, line, since)
        if k in leaving:
            if len(seen) != 1 or seen[0][1][1] != Snp.CLEAN_INVALID or seen[0][0] != k % 8:
                bench.errors.error(f"line {line:#x} in leaving way {k}: back-invalidation snoops "
                                   f"{[(p, e[1].name) for p, e in seen]}, expected one SnpCleanInvalid "
                                   f"to RN-F {k % 8} ({what})")
        elif seen:
            bench.errors.error(f"line {line:#x} in kept way {k} was back-invalidated ({what})")
