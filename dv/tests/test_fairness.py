# =============================================================================
# test_fairness.py  Lookup wait bound under same-bank traffic
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import sf_bank
from khtb.workload import CpuWorkload, IoWorkload

# Longest wait of one lookup at its SF bank, in cycles from the first cycle
# sf_lkup_valid presents it to the cycle sf_lkup_ready takes it. The value is
# the one section 13.1 states; None until it is stated there.
LOOKUP_WAIT_BOUND = None

BANK = 0
FIRST_LINE = 0x6000
LINES = 48
SF_BANKS = 4


def bank_lines(bank, first, count):
    lines = []
    line = first
    while len(lines) < count:
        if sf_bank(line) == bank:
            lines.append(line)
        line += 1
    return lines


class LookupMonitor:
    """Wait of every lookup presented to each SF bank."""

    def __init__(self, bench):
        self.bench = bench
        self.valid = bench.probe("sf_lkup_valid")
        self.lookup = bench.probe("sf_lkup")
        self.ready = bench.probe("sf_lkup_ready")
        self.present = None not in (self.valid, self.lookup, self.ready)
        self.waiting = [None] * SF_BANKS
        self.waits = [[] for _ in range(SF_BANKS)]
        self.worst = [0] * SF_BANKS
        self.worst_lookup = [None] * SF_BANKS
        self.unreadable = 0

    def _bank_value(self, handle, bank, width):
        try:
            return int(handle[bank].value)
        except (IndexError, TypeError, AttributeError, ValueError):
            pass
        try:
            word = int(handle.value)
        except ValueError:
            self.unreadable += 1
            return 0
        return (word >> (bank * width)) & ((1 << width) - 1)

    def __call__(self, cycle):
        valid = int(self.valid.value) if self.valid.value.is_resolvable else 0
        ready = int(self.ready.value) if self.ready.value.is_resolvable else 0
        width = len(self.lookup) // SF_BANKS if not self._indexable() else None
        for bank in range(SF_BANKS):
            if not (valid >> bank) & 1:
                self.waiting[bank] = None
                continue
            lookup = self._bank_value(self.lookup, bank, width or 1)
            held = self.waiting[bank]
            if held is None or held[1] != lookup:
                held = self.waiting[bank] = (cycle, lookup)
            if (ready >> bank) & 1:
                wait = cycle - held[0]
                self.waits[bank].append(wait)
                if wait > self.worst[bank]:
                    self.worst[bank] = wait
                    self.worst_lookup[bank] = lookup
                self.waiting[bank] = None

    def _indexable(self):
        try:
            self.lookup[0]
            return True
        except (IndexError, TypeError, AttributeError):
            return False


@pyuvm.test()
class SameBankLookupFairness(KhTest):
    """Every RN-F and RN-I keeps one SF bank busy; no lookup waits past the bound."""

    async def body(self, bench):
        monitor = LookupMonitor(bench)
        if monitor.present:
            bench.hooks.append(monitor)
        for sn in bench.sn:
            sn.strict_slot_reuse = False
        lines = bank_lines(BANK, FIRST_LINE, LINES)
        for rnf in bench.rnf:
            rnf.max_outstanding = 16
            rnf.workload = CpuWorkload(lines, 1.0, 400, weights={
                "load": 30, "store": 30, "evict": 25, "clean": 4, "readonce": 5, "cmo": 4, "wu": 4})
        for rni in bench.rni:
            rni.max_outstanding = 16
            rni.workload = IoWorkload(lines, 1.0, 250, weights={"readonce": 40, "wu": 40, "cmo": 20})
        await bench.wait_for(lambda: all(node.workload.remaining <= 0 for node in bench.rn), 40000,
                             "the same-bank streams to finish")
        await bench.drain(20000)
        if monitor.present:
            bench.hooks.remove(monitor)

        total = sum(node.completed for node in bench.rn)
        assert monitor.present, ("the lookup nets sf_lkup_valid, sf_lkup and sf_lkup_ready of "
                                 "section 13.1 are not in kh_hnf")
        assert monitor.unreadable == 0, f"sf_lkup held X or Z in {monitor.unreadable} samples"
        lookups = len(monitor.waits[BANK])
        summary = (f"lookup_wait_max_bank{BANK}={monitor.worst[BANK]} lookups={lookups} "
                   f"requests_completed={total} cycles={bench.cycle} sf_lkup_bits={len(monitor.lookup)}")
        print(summary)
        bench.log.info(summary)
        assert lookups >= total // 2, f"only {lookups} lookups seen at bank {BANK} for {total} requests"
        assert LOOKUP_WAIT_BOUND is not None, \
            f"no lookup wait bound is stated in section 13.1 (worst wait seen {monitor.worst[BANK]})"
        for bank in range(SF_BANKS):
            assert monitor.worst[bank] <= LOOKUP_WAIT_BOUND, \
                (f"a lookup at bank {bank} ({monitor.worst_lookup[bank]:#x}) waited "
                 f"{monitor.worst[bank]} cycles, bound {LOOKUP_WAIT_BOUND}")
