# =============================================================================
# test_far_atomic_stream.py  Streams of far AtomicLoads from one requester
# =============================================================================

import random

import pyuvm

from khtb.amo import legal_offsets, new_line
from khtb.directed import FAR_LINE, MemoryRequests, far_region
from khtb.env import KhTest
from khtb.flits import ATOMICS, Dat, DatFlit, Err, Req, ReqFlit, Rsp, RspFlit, sn_port
from khtb.isolation import port_lines, report
from khtb.nodes import Txn

# -----------------------------------------------------------------------------
# Sizes (interface specification sections 1.1 and 5.3)
# -----------------------------------------------------------------------------

HIGH_RESERVE = 4

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

STREAM_LENGTH  = 32
SN_LATENCY     = 10
UNLOADED_RUNS  = 2
# Completions left out of the steady-state rate
WARM_UP        = 4
UNLOADED_LINE  = FAR_LINE + 0x1000
STREAM_LINE    = FAR_LINE + 0x2000
STREAM_SPACING = 0x100
UNLOADED_LIMIT = 2000

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def far_load(rng, line):
    offset = rng.choice(legal_offsets(Req.ATOMIC_LOAD, 3))
    return Txn(Req.ATOMIC_LOAD, (line << 6) | offset, size=3, qos=0,
               fields={"amo_op": rng.randrange(8), "endian": rng.randrange(2)})


def requester_name(port):
    return f"RN-F {port}" if port < 8 else f"RN-I {port}"


class AtomicEvents:
    """DBIDResp of each far atomic at its requester, and its span at the SN-F.

    The span runs from the atomic's REQ flit at the SN-F port to the second
    CompData beat the SN-F returns for it."""

    def __init__(self, bench):
        self.bench = bench
        self.dbid = {}
        self.sn_start = {}
        self.sn_end = {}
        self.sn_count = {}
        self.slots = {}
        self.beats = {}
        bench.watchers.append(self.seen)

    def seen(self, cycle, where, flit):
        if where.startswith("HN>SN") and isinstance(flit, ReqFlit) and flit.opcode in ATOMICS:
            line = flit.addr >> 6
            self.slots[(where[5:], flit.txn_id)] = line
            self.sn_start.setdefault(line, cycle)
            self.sn_count[line] = self.sn_count.get(line, 0) + 1
        elif where.startswith("SN") and isinstance(flit, DatFlit) and flit.opcode == Dat.COMP_DATA:
            key = (where[2:-3], flit.txn_id)
            if key not in self.slots:
                return
            self.beats[key] = self.beats.get(key, 0) + 1
            if self.beats[key] == 2:
                self.sn_end[self.slots.pop(key)] = cycle
                del self.beats[key]
        elif where.startswith("HN>RN") and isinstance(flit, RspFlit) and flit.opcode == Rsp.DBID_RESP:
            txn = self.bench.rn[int(where[5:])].outstanding.get(flit.txn_id)
            if txn is not None and not txn.done:
                self.dbid.setdefault(txn.uid, cycle)

    def span(self, line):
        return self.sn_start.get(line), self.sn_end.get(line)


def check_result(bench, txn, initial, who):
    """InitialData back in CompData and NewData in memory, for an atomic alone on its line."""
    assert txn.done and not txn.bad, f"{who}: {txn} did not complete normally"
    assert txn.resp_err == Err.OK, f"{who}: {txn} completed with {txn.resp_err.name}"
    data, poison = initial
    assert (txn.data, txn.poison) == (data, poison), \
        f"{who}: {txn} returned {txn.data:#x}/{txn.poison:#x}, expected InitialData {data:#x}/{poison:#x}"
    want = new_line(txn.op, txn.amo_op, txn.addr, txn.size, txn.endian, data, poison,
                    txn.write_data, txn.write_poison)
    seen = bench.sn[sn_port(txn.line)].line_value(txn.line)
    assert seen == want, \
        f"{who}: {txn} left {seen[0]:#x}/{seen[1]:#x} in memory, expected {want[0]:#x}/{want[1]:#x}"


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------

class FarLoadStream(KhTest):
    """Each requester in ports sends a stream of far AtomicLoads of 8 bytes to
    distinct uncached lines of both SN-F ports, all at once, with every partner
    prompt and SN-F read latency 10. Its unloaded latency L (REQ flit to the
    second CompData beat, section 12.3 conditions) is measured first, alone,
    on one line of each SN-F port.

    A far atomic that returns data takes its line buffers only while no other
    of its requester is past its buffer grant and still in flight (interface
    specification section 6.1). So a requester's atomics reach the SN-F one
    at a time, which is checked on the SN-F ports, and each next atomic takes
    its buffers once the one before has finished. From that grant on its flow
    is that of an unloaded atomic, so it completes within L of the one before.
    L also counts the D cycles from the REQ flit to the DBIDResp (admission,
    allocation and the buffer grant), of which a queued atomic needs only the
    grant, so the rest of those D cycles is the margin for the hand-over.

    With R requesters streaming, each holds at most one atomic past its grant,
    so even if the home node served the R in flight strictly one after
    another, a step of one stream would take at most R times L. The bound
    checked is therefore that each completion of a stream comes within R x L
    of the completion before it while another atomic of the stream has
    reached its port unanswered, and within R x L of the next arrival
    otherwise. Every atomic must return its line's value from before the
    stream as InitialData and leave the result of its operation in memory,
    with exactly one completion each."""

    ports = (0,)
    seed_base = 31

    async def body(self, bench):
        far_region(bench)
        for sn in bench.sn:
            sn.latency = SN_LATENCY
            sn.latency_jitter = 0
        rng = random.Random(100 * bench.seed + self.seed_base)
        events = AtomicEvents(bench)
        requests = MemoryRequests(bench)
        requesters = len(self.ports)

        # Unloaded latency, one requester at a time
        unloaded = {}
        unloaded_dbid = {}
        for port in self.ports:
            sources = [port_lines(sn, UNLOADED_LINE + port * STREAM_SPACING) for sn in (0, 1)]
            worst = worst_dbid = 0
            for _ in range(UNLOADED_RUNS):
                for source in sources:
                    await bench.settle(quiet=64)
                    line = next(source)
                    txn = far_load(rng, line)
                    initial = bench.oracle.latest(line)
                    await bench.run_txn(bench.rn[port], txn, UNLOADED_LIMIT)
                    await bench.settle()
                    check_result(bench, txn, initial, f"unloaded {requester_name(port)}")
                    worst = max(worst, txn.done_cycle - txn.port_cycle)
                    worst_dbid = max(worst_dbid, events.dbid[txn.uid] - txn.port_cycle)
            unloaded[port] = worst
            unloaded_dbid[port] = worst_dbid

        # Streams
        await bench.settle(quiet=64)
        count = min(STREAM_LENGTH, (bench.num_trk - HIGH_RESERVE) // requesters)
        streams = {}
        for port in self.ports:
            node = bench.rn[port]
            node.max_outstanding = max(node.max_outstanding, count)
            mine = []
            for index in range(count):
                line = STREAM_LINE + port * STREAM_SPACING + index
                mine.append((far_load(rng, line), bench.oracle.latest(line)))
            streams[port] = mine
        completed = {port: bench.rn[port].completed for port in self.ports}
        started = bench.cycle
        for port, mine in streams.items():
            for txn, _ in mine:
                bench.rn[port].submit(txn)
        everything = [txn for mine in streams.values() for txn, _ in mine]
        limit = 2 * count * requesters * max(unloaded.values()) + UNLOADED_LIMIT
        await bench.wait_for(lambda: all(txn.done for txn in everything), limit, "every far AtomicLoad of the streams")
        await bench.settle()

        # Results against the reference model
        for port, mine in streams.items():
            who = f"{requester_name(port)} stream"
            for txn, initial in mine:
                check_result(bench, txn, initial, who)
            seen = bench.rn[port].completed - completed[port]
            assert seen == count, f"{who}: {seen} completions for {count} far AtomicLoads"
        lines = {txn.line for txn in everything}
        reads = requests.count({Req.READ_NO_SNP}, lines, since=started)
        assert reads == 0, f"the far AtomicLoads issued {reads} memory reads, expected none (section 6.10)"
        sent = {line: events.sn_count.get(line, 0) for line in lines}
        twice = [line for line, number in sent.items() if number != 1]
        assert not twice, f"{len(twice)} far AtomicLoads reached the SN-F other than once, first line {twice[0]:#x}"

        # One atomic of each requester at the SN-F at a time
        failures = []
        for port, mine in streams.items():
            spans = sorted(events.span(txn.line) for txn, _ in mine)
            for (_, end), (start, _) in zip(spans, spans[1:]):
                if start <= end:
                    failures.append(f"{requester_name(port)} had two far AtomicLoads at the SN-F at once "
                                    f"(one sent in cycle {start}, the one before answered in cycle {end})")
                    break

        # Step bound and figures
        for port, mine in streams.items():
            figures = self.stream_figures(port, [txn for txn, _ in mine], requesters * unloaded[port],
                                          failures, events)
            figures.update(unloaded=unloaded[port], unloaded_dbid=unloaded_dbid[port], requesters=requesters)
            report(bench, f"far_stream_{'rnf' if port < 8 else 'rni'}{port}", figures)
        if requesters > 1:
            overlap = self.overlap(events, streams)
            report(bench, "far_stream", {"overlapping_spans": overlap})
            if overlap == 0:
                failures.append("no far AtomicLoad of one requester was at the SN-F while one of another "
                                "requester was, so the streams were served one requester at a time")
        assert not failures, "; ".join(failures)

    @staticmethod
    def stream_figures(port, txns, bound, failures, events):
        who = requester_name(port)
        order = sorted(txns, key=lambda txn: txn.done_cycle)
        steps = []
        previous = None
        for txn in order:
            if previous is None:
                start = min(other.port_cycle for other in txns)
            elif any(other.port_cycle <= previous for other in txns if other.done_cycle > previous):
                start = previous
            else:
                start = min(other.port_cycle for other in txns if other.done_cycle > previous)
            steps.append(txn.done_cycle - start)
            previous = txn.done_cycle
        late = [number for number, step in enumerate(steps) if step > bound]
        if late:
            worst = max(range(len(steps)), key=lambda number: steps[number])
            failures.append(f"{who}: {len(late)} of {len(txns)} completions came more than {bound} cycles after "
                            f"the completion before them or the next arrival, first completion {late[0] + 1}, "
                            f"worst {steps[worst]} cycles (completion {worst + 1})")
        arrivals = [txn.port_cycle for txn in txns]
        done = [txn.done_cycle for txn in order]
        handover = [events.dbid[txn.uid] - before.done_cycle for before, txn in zip(order, order[1:])
                    if txn.uid in events.dbid]
        spans = [events.span(txn.line) for txn in order]
        sn_gaps = [start - end for (_, end), (start, _) in zip(spans, spans[1:])]
        steady = (done[-1] - done[WARM_UP]) / (len(done) - 1 - WARM_UP)
        return {"atomics": len(txns), "per_atomic": f"{steady:.1f}",
                "total": done[-1] - min(arrivals), "arrival_spread": max(arrivals) - min(arrivals),
                "first": steps[0], "max_step": max(steps[1:]), "step_bound": bound,
                "handover_min": min(handover), "handover_max": max(handover),
                "sn_gap_min": min(sn_gaps), "sn_gap_max": max(sn_gaps),
                "retries": sum(txn.retries for txn in txns)}

    @staticmethod
    def overlap(events, streams):
        """Atomics of the first requester whose SN-F span meets one of another requester."""
        ports = list(streams)
        spans = {port: [events.span(txn.line) for txn, _ in streams[port]] for port in ports}
        return sum(1 for start, end in spans[ports[0]]
                   if any(start <= other_end and other_start <= end
                          for port in ports[1:] for other_start, other_end in spans[port]))


@pyuvm.test()
class StreamRnf(FarLoadStream):
    """RN-F 0 streams 32 far AtomicLoads."""

    ports = (0,)


@pyuvm.test()
class StreamRni(FarLoadStream):
    """RN-I 8 streams 32 far AtomicLoads."""

    ports = (8,)
    seed_base = 32


@pyuvm.test()
class StreamRnfAndRni(FarLoadStream):
    """RN-F 0 and RN-I 8 each stream 30 far AtomicLoads at once, so that both
    streams fit the 60 entries of the low class."""

    ports = (0, 8)
    seed_base = 33
