# =============================================================================
# test_memory_isolation.py  Memory slots beside withholding requesters
# =============================================================================

import pyuvm

from khtb.directed import (FAR_LINE, MemoryReads, MemoryRequests, WithholdingTest, far_region,
                           latency_from_first_flit)
from khtb.flits import ATOMICS, Req
from khtb.isolation import Bound, atomic, class_size, occupancy, port_lines
from khtb.nodes import Txn
from khtb.regtest import attach_registers

SN_READ_LATENCY = 20
WITHHOLD_WAIT = 1520
PROBE_PORT = 1
ATOMIC_PORT = 2
RELEASE_LIMIT = 8000
# No flit moves while every queued flow waits for withheld credits
WITHHOLD_WATCHDOG = WITHHOLD_WAIT + 3000

PROBE_LINE = 0x2_8000
SNOOPABLE_LINE = 0x3_0000
NS_LINE = 0x300_0000
MEMORY_PORT = 0
WITHHELD_FAR_ATOMIC_LIMIT = 2
# A probe is waited for four times its bound
PROBE_WAIT = 4

READ_PROBE = "RN-F 1 ReadShared"
ATOMIC_PROBE = "RN-F 2 far AtomicLoad"


async def low_class_room(bench):
    """Free low-class entries, entries in use and line buffers in use, from OCC_STATUS and QOS_CTRL.

    Every request of these tests is in the low class."""
    used, buffers = await occupancy(bench)
    return await class_size(bench, False) - used, used, buffers


class WithheldSlots(WithholdingTest):
    """Both SN-F ports return read data 20 cycles after the request, and every
    other partner is prompt. The withholding requesters grant two DAT credits,
    return none, and queue their reads of SN-F 0 lines. 1,520 cycles later an
    RN-F 1 ReadShared of an uncached SN-F 0 line is the only other request in
    flight, and must finish within twice its unloaded latency (interface
    specification section 6.1). Once the credits return, every queued flow
    finishes exactly once with the right data."""

    withholders = (8,)
    reads = 56
    read_op = Req.READ_NO_SNP
    far_atomics = 0
    spend_first = False

    async def body(self, bench):
        attach_registers(bench)
        for sn in bench.sn:
            sn.latency = SN_READ_LATENCY
            sn.latency_jitter = 0
        if self.far_atomics:
            far_region(bench)
        self.memory_reads = MemoryReads(bench)
        self.memory_requests = MemoryRequests(bench)
        self.probe_lines = port_lines(MEMORY_PORT, PROBE_LINE)
        self.far_lines = port_lines(MEMORY_PORT, FAR_LINE)
        self.failures = []
        bound = Bound(wait=PROBE_WAIT, failures=self.failures)

        # Unloaded latency, as section 12.3 measures it
        for _ in range(2):
            await bench.settle(quiet=64)
            seen = await latency_from_first_flit(bench, PROBE_PORT, self.probe_read(), 2000)
            bound.note_unloaded(READ_PROBE, seen)
            if self.far_atomics:
                await bench.settle(quiet=64)
                probe = atomic(Req.ATOMIC_LOAD, next(self.far_lines))
                seen = await latency_from_first_flit(bench, ATOMIC_PORT, probe, 2000)
                bound.note_unloaded(ATOMIC_PROBE, seen)

        # The withholding requesters queue their flows
        await bench.settle(quiet=64)
        bench.watchdog = WITHHOLD_WATCHDOG
        await self.withholding.stop()
        if self.spend_first:
            await self.withholding.spend_granted(port_lines(MEMORY_PORT, NS_LINE + 0x10_0000))
        withheld_from = bench.cycle
        beats_before = self.withholding.received()
        done_before = {port: bench.rn[port].completed for port in self.withholders}
        flows = self.queue(bench)
        everything = [txn for mine in flows.values() for txn in mine]
        await bench.wait_for(lambda: bench.cycle - withheld_from >= WITHHOLD_WAIT, WITHHOLD_WAIT + 10,
                             "the withholding window")
        unsent = sum(1 for txn in everything if txn.sent_cycle is None)
        assert unsent == 0, f"{unsent} withheld flows were never sent"
        free, used, buffers = await low_class_room(bench)
        served = sum(1 for txn in everything if txn.done)
        assert free >= 1, \
            f"OCC_STATUS shows {used} tracker entries in use and no free low-class entry before the probe"

        # Probes, one at a time, while the credits are withheld
        beside = "the withholding requesters"
        seen = await latency_from_first_flit(bench, PROBE_PORT, self.probe_read(), bound.wait_limit(READ_PROBE))
        bound.check(READ_PROBE, seen, beside)
        if self.far_atomics:
            probe = atomic(Req.ATOMIC_LOAD, next(self.far_lines))
            seen = await latency_from_first_flit(bench, ATOMIC_PORT, probe, bound.wait_limit(ATOMIC_PROBE))
            bound.check(ATOMIC_PROBE, seen, beside)
        still = sum(1 for txn in everything if not txn.done)
        withheld_atomics = self.memory_requests.count(ATOMICS, self.withheld_far_lines(flows),
                                                      since=withheld_from)

        # Credits back: every flow finishes once
        self.withholding.release()
        released = bench.cycle
        await bench.wait_for(lambda: all(txn.done for txn in everything), RELEASE_LIMIT,
                             "every withheld flow after the credits returned")
        finished = bench.cycle - released
        await bench.drain(RELEASE_LIMIT)
        completions = sum(bench.rn[port].completed - done_before[port] for port in self.withholders)
        beats = self.withholding.received() - beats_before

        # Memory reads per withheld line, a reclaimed line being read again
        read_lines = [txn.line for txn in everything if txn.op not in ATOMICS]
        read_counts = [self.memory_reads.count(line) for line in read_lines]
        extra_reads = sum(max(0, count - 1) for count in read_counts)
        reread_lines = sum(1 for count in read_counts if count > 1)
        unread = sum(1 for count in read_counts if count == 0)
        far_lines = self.withheld_far_lines(flows)
        far_counts = [self.memory_requests.count(ATOMICS, {line}) for line in far_lines]

        summary = (f"withheld_ports={len(self.withholders)} withheld_flows={len(everything)} "
                   f"withheld_entries_used={used} withheld_low_free={free} withheld_buffers_used={buffers} "
                   f"withheld_served_while_held={served} withheld_waiting_at_release={still} "
                   f"probe_read_unloaded={bound.unloaded[READ_PROBE]} probe_read_loaded={bound.loaded[READ_PROBE]} "
                   f"extra_memory_reads={extra_reads} reread_lines={reread_lines} "
                   f"withheld_completions={completions} withheld_beats={beats} "
                   f"release_to_last={finished}")
        if self.far_atomics:
            summary += (f" far_atomic_unloaded={bound.unloaded[ATOMIC_PROBE]} "
                        f"far_atomic_loaded={bound.loaded[ATOMIC_PROBE]}"
                        f" withheld_far_atomics_at_memory={withheld_atomics}")
        print(summary)
        bench.log.info(summary)

        if self.far_atomics and withheld_atomics > WITHHELD_FAR_ATOMIC_LIMIT:
            self.failures.append(f"{withheld_atomics} far AtomicLoads of the withholding requester reached memory "
                                 f"while it withheld its DAT credits, at most {WITHHELD_FAR_ATOMIC_LIMIT} allowed")
        assert not self.failures, "; ".join(self.failures)
        assert completions == len(everything), \
            f"the withholding requesters saw {completions} completions for {len(everything)} flows"
        assert beats == 2 * len(everything), \
            f"the withholding requesters received {beats} data beats for {len(everything)} flows, " \
            f"expected {2 * len(everything)}"
        assert unread == 0, f"{unread} withheld reads finished without a memory read of their line"
        if far_lines:
            assert max(far_counts) == 1 and min(far_counts) == 1, \
                f"far AtomicLoads of the withholding requester reached memory {far_counts} times, each once expected"

    def probe_read(self):
        return Txn(Req.READ_SHARED, next(self.probe_lines) << 6, qos=0)

    def queue(self, bench):
        flows = {}
        ns_lines = port_lines(MEMORY_PORT, NS_LINE)
        snoopable_lines = port_lines(MEMORY_PORT, SNOOPABLE_LINE)
        for port in self.withholders:
            source = ns_lines if self.read_op == Req.READ_NO_SNP else snoopable_lines
            reads = [Txn(self.read_op, next(source) << 6, qos=0, exp_comp_ack=self.read_op != Req.READ_NO_SNP)
                     for _ in range(self.reads)]
            atomics = [atomic(Req.ATOMIC_LOAD, next(self.far_lines)) for _ in range(self.far_atomics)]
            mine = []
            for number in range(max(len(reads), len(atomics))):
                if number < len(atomics):
                    mine.append(atomics[number])
                if number < len(reads):
                    mine.append(reads[number])
            node = bench.rn[port]
            node.max_outstanding = max(node.max_outstanding, len(mine))
            for txn in mine:
                node.submit(txn)
            flows[port] = mine
        return flows

    def withheld_far_lines(self, flows):
        return {txn.line for mine in flows.values() for txn in mine if txn.op in ATOMICS}


@pyuvm.test()
class WithheldReadSlots(WithheldSlots):
    """RN-I 8 queues 56 ReadNoSnps of distinct non-snoopable lines."""


@pyuvm.test()
class WithheldReadSlotsThreeRequesters(WithheldSlots):
    """RN-I 8, 9 and 10 queue 19 ReadNoSnps each. 57 entries and the probe's
    stay within the 60 of the low class, whether or not the home node serves
    one read of each on its two granted credits."""

    withholders = (8, 9, 10)
    reads = 19


@pyuvm.test()
class WithheldSpeculativeReads(WithheldSlots):
    """RN-F 5 queues 56 ReadShareds of uncached snoopable lines, each with a
    speculative memory read."""

    withholders = (5,)
    read_op = Req.READ_SHARED


@pyuvm.test()
class WithheldFarAtomics(WithheldSlots):
    """RN-I 8 spends its two DAT credits on one ReadNoSnp, then queues eight
    far AtomicLoads and 40 ReadNoSnps of SN-F 0 lines, more than the SN-F
    port has slots. At most two of the atomics reach the SN-F while it
    withholds its credits. Section 6.1 sends one only while no other of its
    requester holds an SN-F slot, and the line of one that has left its slot
    can only wait in the requester's two-beat egress FIFO for SN-F 0 data
    (section 4.1), which holds one line and drains no beat without a credit.
    So one atomic may wait there and one in a slot. A far
    AtomicLoad of RN-F 2 follows the RN-F 1 probe. Its InitialData is memory data returned through the home node
    (section 6.10), which section 6.1 lets no withholding requester delay, so
    its bound is that of the read, twice its own unloaded latency."""

    reads = 40
    far_atomics = 8
    spend_first = True
