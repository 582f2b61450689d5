# =============================================================================
# test_fairness.py  Lookup wait bound under same-bank traffic
# =============================================================================

import pyuvm

from khtb.env import KhTest
from khtb.flits import sf_bank
from khtb.workload import CpuWorkload, IoWorkload

BANK_QUEUE = 4
BANK = 0
FIRST_LINE = 0x6000
LINES = 48
SF_BANKS = 4
NUM_VB = 16


def wait_bound(num_trk, cycles_per_lookup=2):
    """Longest wait of a lookup from the rise of its trk_lkup_req bit to the accepting handshake.

    The test injects no SF error, so no row is repaired and a bank takes two
    cycles per lookup (section 13.1)."""
    return cycles_per_lookup * (num_trk + BANK_QUEUE)


def bank_lines(bank, first, count):
    lines = []
    line = first
    while len(lines) < count:
        if sf_bank(line) == bank:
            lines.append(line)
        line += 1
    return lines


class LookupMonitor:
    """Wait of every tracker entry's lookup, and the entries a bank accepts meanwhile."""

    def __init__(self, bench):
        self.bench = bench
        self.request = bench.probe("trk_lkup_req")
        self.valid = bench.probe("sf_lkup_valid")
        self.lookup = bench.probe("sf_lkup")
        self.ready = bench.probe("sf_lkup_ready")
        self.present = None not in (self.request, self.valid, self.lookup, self.ready)
        self.num_trk = bench.num_trk
        self.started = {}
        self.passed = {}
        self.last_request = 0
        self.waits = {}
        self.accepted = 0
        self.overtaken = []
        self.unreadable = 0
        if self.present:
            self.width = len(self.lookup) // SF_BANKS
            # The context is the top field of kh_sf_lkup_t, whatever the fields below it
            self.ctx_shift = self.width - (bench.num_trk + NUM_VB - 1).bit_length()

    def _read(self, handle):
        value = handle.value
        if not value.is_resolvable:
            self.unreadable += 1
            return int(str(value).lower().replace("x", "0").replace("z", "0"), 2)
        return int(value)

    def __call__(self, cycle):
        request = self._read(self.request)
        rose = request & ~self.last_request
        self.last_request = request
        while rose:
            low = rose & -rose
            entry = low.bit_length() - 1
            self.started[entry] = cycle
            self.passed[entry] = {}
            rose ^= low

        valid = self._read(self.valid)
        ready = self._read(self.ready)
        taken = valid & ready
        if not taken:
            return
        lookups = self._read(self.lookup)
        for bank in range(SF_BANKS):
            if not (taken >> bank) & 1:
                continue
            element = (lookups >> (bank * self.width)) & ((1 << self.width) - 1)
            ctx = element >> self.ctx_shift
            if ctx >= self.num_trk:
                continue
            self.accepted += 1
            start = self.started.pop(ctx, None)
            passed = self.passed.pop(ctx, {})
            if start is not None:
                wait = cycle - start
                self.waits[ctx] = max(self.waits.get(ctx, 0), wait)
                twice = sorted(other for other, count in passed.get(bank, {}).items() if count > 1)
                if twice:
                    self.overtaken.append((ctx, bank, twice))
            for entry, seen in self.passed.items():
                if entry != ctx:
                    counts = seen.setdefault(bank, {})
                    counts[ctx] = counts.get(ctx, 0) + 1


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
        assert monitor.present, ("the lookup nets trk_lkup_req, sf_lkup_valid, sf_lkup and "
                                 "sf_lkup_ready of section 13.1 are not in kh_hnf")
        bound = wait_bound(bench.num_trk)
        worst = max(monitor.waits.values(), default=0)
        summary = (f"lookup_wait_max={worst} bound={bound} entries_seen={len(monitor.waits)} "
                   f"lookups={monitor.accepted} requests_completed={total} cycles={bench.cycle}")
        print(summary)
        bench.log.info(summary)
        assert monitor.unreadable == 0, f"lookup nets held X or Z in {monitor.unreadable} samples"
        assert monitor.accepted >= total // 2, f"only {monitor.accepted} lookups seen for {total} requests"
        assert len(monitor.waits) == bench.num_trk, \
            f"only {len(monitor.waits)} of {bench.num_trk} tracker entries looked up"
        late = {entry: wait for entry, wait in monitor.waits.items() if wait > bound}
        assert not late, f"lookups waited past {bound} cycles: {dict(sorted(late.items()))}"
        assert not monitor.overtaken, \
            f"entries accepted twice by a bank while another waited: {monitor.overtaken[:4]}"
