# =============================================================================
# test_buffer_waiter.py  CopyBack streams beside the first line-buffer waiter
# =============================================================================

import pyuvm

from khtb.directed import make_dirty, start_streams
from khtb.env import KhTest
from khtb.flits import NUM_RNF, CState, Dat, DatFlit, Req, Rsp, RspFlit
from khtb.isolation import HeldWriteData, atomic, report
from khtb.regtest import attach_registers

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

STREAM_BASE      = 0x4_0000
ATOMIC_BASE      = 0x8_0000
BLOCKER_BASE     = 0x8_1000
STREAM_LINES     = 150
ENDLESS_LINES    = 300
STREAM_DEPTH     = 6
ATOMIC_PORT      = 9
BLOCKER_PORT     = 10
BLOCKERS         = 9
ATOMIC_AT        = 300
UNLOADED_SAMPLES = 4
WAIT_CYCLES      = 600
ENDLESS_LIMIT    = 3000
SN_WRITE_DELAY   = 60

# -----------------------------------------------------------------------------
# Bounds (interface specification sections 1.1 and 6.1)
# -----------------------------------------------------------------------------

NUM_DBUF       = 32
DBUF_RESERVE   = 4
ATOMIC_BUFFERS = 3
# The SN-F model holds DBIDResp and the Comp after the data each up to
# SN_WRITE_DELAY cycles. A CopyBack's buffer may also wait for the data of
# every other buffer to leave through the line-buffer read port ahead of it,
# and its eight flits (CompDBIDResp, two beats in, WriteNoSnpFull, DBIDResp,
# two beats out, Comp) each cross a link.
BUFFER_DRAIN   = 2 * NUM_DBUF
COPYBACK_LINKS = 16
COPYBACK_HOLD  = 2 * SN_WRITE_DELAY + BUFFER_DRAIN + COPYBACK_LINKS
# The atomic counts as finished long before the stream ends while a quarter
# of the stream's CopyBacks are still to complete
LATE_SHARE     = 4


# -----------------------------------------------------------------------------
# Observation of the RN ports
# -----------------------------------------------------------------------------

class Responses:
    """CompDBIDResp to each RN-F, and the DBIDResp and CompData of watched requests."""

    def __init__(self, bench):
        self.copyback_comps = {port: [] for port in range(NUM_RNF)}
        self.watched = []
        bench.watchers.append(self.seen)

    def watch(self, port, txn):
        times = {"port": port, "txn": txn, "dbid": None, "beats": 0, "data": None}
        self.watched.append(times)
        return times

    def seen(self, cycle, where, flit):
        if not where.startswith("HN>RN"):
            return
        port = int(where[5:])
        if isinstance(flit, RspFlit):
            if port < NUM_RNF and flit.opcode == Rsp.COMP_DBID_RESP:
                self.copyback_comps[port].append(cycle)
            if flit.opcode not in (Rsp.DBID_RESP, Rsp.COMP_DBID_RESP):
                return
        elif not isinstance(flit, DatFlit) or flit.opcode != Dat.COMP_DATA:
            return
        for times in self.watched:
            txn = times["txn"]
            if times["port"] != port or txn.txn_id != flit.txn_id or txn.done:
                continue
            if isinstance(flit, RspFlit):
                if times["dbid"] is None:
                    times["dbid"] = cycle
            else:
                times["beats"] += 1
                if times["beats"] == 2:
                    times["data"] = cycle


def accepted(txn):
    """Cycle in which the send that took an entry was valid at its port."""
    return txn.port_cycle


# -----------------------------------------------------------------------------
# Dirty lines and the CopyBack stream
# -----------------------------------------------------------------------------

def stream_lines(count):
    return {port: [STREAM_BASE + port * count + index for index in range(count)] for port in range(NUM_RNF)}


def copybacks(streams):
    return [txn for stream in streams for txn in stream.sent]


def check_copybacks(bench, streams, responses):
    """Exactly one CompDBIDResp per CopyBack, and memory holds the data each wrote back."""
    for port, stream in enumerate(streams):
        comps = len(responses.copyback_comps[port])
        assert comps == len(stream.sent), \
            f"RN-F {port} sent {len(stream.sent)} WriteBackFull and received {comps} CompDBIDResp"
        for txn in stream.sent:
            assert txn.done and txn.result is None, f"RN-F {port} {txn} did not complete ({txn.result})"
            assert txn.cb_state == CState.UD, f"RN-F {port} {txn} wrote back in {txn.cb_state}, expected UD"
            data, _ = bench.sn[bench.sn_of(txn.line)].line_value(txn.line)
            assert data == txn.write_data, f"memory of line {txn.line:#x} differs from the data RN-F {port} wrote back"


# -----------------------------------------------------------------------------
# The atomic measured beside the stream
# -----------------------------------------------------------------------------

def slow_memory_writes(bench):
    for sn in bench.sn:
        sn.write_resp = "split"
        sn.write_jitter = SN_WRITE_DELAY


async def unloaded_atomic(bench, responses):
    """Longest DBIDResp and CompData latency of RN-I 9's AtomicLoad, measured as section 12.3 gives."""
    dbid = data = 0
    for index in range(UNLOADED_SAMPLES):
        await bench.settle(quiet=64)
        txn = atomic(Req.ATOMIC_LOAD, ATOMIC_BASE + index)
        times = responses.watch(ATOMIC_PORT, txn)
        await bench.run_txn(bench.rn[ATOMIC_PORT], txn, 2000)
        assert times["dbid"] is not None and times["data"] is not None, \
            f"unloaded AtomicLoad of line {txn.line:#x} finished without a DBIDResp and two CompData beats"
        dbid = max(dbid, times["dbid"] - accepted(txn))
        data = max(data, times["data"] - accepted(txn))
    return dbid, data


async def prepare_stream(bench, count, holds):
    """Slow SN-F writes, count UD lines per RN-F, and the atomic's unloaded latencies and bounds.

    Each bound is holds times COPYBACK_HOLD plus twice the unloaded latency."""
    slow_memory_writes(bench)
    responses = Responses(bench)
    lines = stream_lines(count)
    await make_dirty(bench, lines)
    unloaded = await unloaded_atomic(bench, responses)
    bounds = tuple(holds * COPYBACK_HOLD + 2 * latency for latency in unloaded)
    return responses, lines, unloaded, bounds


def send_atomic(bench, responses, line):
    txn = atomic(Req.ATOMIC_LOAD, line)
    times = responses.watch(ATOMIC_PORT, txn)
    bench.rn[ATOMIC_PORT].submit(txn)
    return txn, times


def check_latency(txn, times, since, bound_dbid, bound_data, what):
    dbid = times["dbid"] - since
    data = times["data"] - since
    assert dbid <= bound_dbid, f"AtomicLoad of RN-I {ATOMIC_PORT} got DBIDResp {dbid} cycles {what}, bound {bound_dbid}"
    assert data <= bound_data, f"AtomicLoad of RN-I {ATOMIC_PORT} got CompData {data} cycles {what}, bound {bound_data}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@pyuvm.test()
class CopyBackStreamAtomic(KhTest):
    """Every RN-F writes back 150 UD lines, six at a time, while both SN-F
    ports answer writes with DBIDResp and Comp up to 60 cycles late. 300
    cycles in, RN-I 9 sends a near AtomicLoad of an uncached line.

    The atomic waits only for flows that held line buffers or waited before
    it (interface specification section 6.1). Those are stream CopyBacks:
    at most 32 holding a buffer, and at most 48 waiting, because an RN-F
    keeps six outstanding. Each needs one buffer and frees it within
    COPYBACK_HOLD. The 32 holders free their buffers within COPYBACK_HOLD,
    and the CopyBacks that take them free them within another, so at least
    64 buffers are freed within 2 * COPYBACK_HOLD. That covers the 48
    waiters ahead, the atomic's three, and the eight at most that later
    CopyBacks take from the reserve in that time. The atomic then runs
    beside the stream, which shares the line-buffer read port and the SN-F
    ports with it, and twice its unloaded latency is allowed for that. The
    bound of each response is 2 * COPYBACK_HOLD plus twice its unloaded
    latency, from the send that was accepted."""

    async def body(self, bench):
        responses, lines, (unloaded_dbid, unloaded_data), (bound_dbid, bound_data) = \
            await prepare_stream(bench, STREAM_LINES, 2)

        await bench.settle(quiet=64)
        start = bench.cycle
        streams = start_streams(bench, lines, STREAM_DEPTH)
        await bench.cycles(ATOMIC_AT)
        txn, times = send_atomic(bench, responses, ATOMIC_BASE + 0x100)
        await bench.wait_for(lambda: txn.done and not any(stream.remaining for stream in streams)
                             and all(cb.done for cb in copybacks(streams)), 20000,
                             "the AtomicLoad and the end of the CopyBack stream")
        await bench.drain()

        sent = copybacks(streams)
        stream_end = max(cb.done_cycle for cb in sent)
        late = sum(1 for cb in sent if cb.done_cycle > times["data"])
        report(bench, "copyback_atomic", {
            "copybacks": len(sent), "stream_cycles": stream_end - start, "retries": txn.retries,
            "unloaded_dbid": unloaded_dbid, "unloaded_data": unloaded_data,
            "bound_dbid": bound_dbid, "bound_data": bound_data,
            "dbid": times["dbid"] - accepted(txn), "data": times["data"] - accepted(txn),
            "copybacks_after": late, "end_after_data": stream_end - times["data"]})
        check_copybacks(bench, streams, responses)
        check_latency(txn, times, accepted(txn), bound_dbid, bound_data, "after its accepted send")
        assert late * LATE_SHARE >= len(sent), \
            f"only {late} of {len(sent)} CopyBacks completed after the atomic's CompData, " \
            f"fewer than one in {LATE_SHARE}"


@pyuvm.test()
class EndlessCopyBackStream(KhTest):
    """The stream of CopyBackStreamAtomic, with 300 lines per RN-F, runs until
    the atomic has its CompData and then stops. The atomic's bounds are those
    of CopyBackStreamAtomic. The stream must still have lines left when the
    atomic finishes, and the atomic fails once ENDLESS_LIMIT cycles pass."""

    async def body(self, bench):
        responses, lines, (unloaded_dbid, unloaded_data), (bound_dbid, bound_data) = \
            await prepare_stream(bench, ENDLESS_LINES, 2)

        await bench.settle(quiet=64)
        streams = start_streams(bench, lines, STREAM_DEPTH)
        await bench.cycles(ATOMIC_AT)
        txn, times = send_atomic(bench, responses, ATOMIC_BASE + 0x100)
        sent_at = bench.cycle
        await bench.wait_for(lambda: txn.done or any(not stream.lines for stream in streams)
                             or bench.cycle - sent_at >= ENDLESS_LIMIT, ENDLESS_LIMIT + 10,
                             "the AtomicLoad, a stream out of lines or the limit")
        dry = [port for port, stream in enumerate(streams) if not stream.lines]
        done = txn.done
        for stream in streams:
            stream.stopped = True
        assert done, f"AtomicLoad of RN-I {ATOMIC_PORT} had no CompData {bench.cycle - sent_at} cycles after its " \
                     f"send beside the CopyBack stream (DBIDResp " \
                     f"{'none' if times['dbid'] is None else times['dbid'] - sent_at}), bound {bound_data}"
        assert not dry, f"the stream of RN-F {dry[0]} ran out of lines before the atomic finished"

        await bench.wait_for(lambda: all(cb.done for cb in copybacks(streams)), 20000, "the last CopyBacks")
        await bench.drain()
        sent = copybacks(streams)
        report(bench, "endless_copyback", {
            "copybacks": len(sent), "retries": txn.retries,
            "unloaded_dbid": unloaded_dbid, "unloaded_data": unloaded_data,
            "bound_dbid": bound_dbid, "bound_data": bound_data,
            "dbid": times["dbid"] - accepted(txn), "data": times["data"] - accepted(txn)})
        check_copybacks(bench, streams, responses)
        check_latency(txn, times, accepted(txn), bound_dbid, bound_data, "after its accepted send")


@pyuvm.test()
class CopyBacksProgressBesideWaiter(KhTest):
    """RN-I 10 holds the TxnData of nine near AtomicStores, whose 27 line
    buffers stay allocated. Every RN-F then writes back its UD lines, six at
    a time, and RN-I 9 sends a near AtomicLoad, which cannot fit because four
    of the five free buffers are kept for CopyBacks (interface specification
    section 6.1).

    While the AtomicLoad waits, CopyBacks must go on completing through the
    reserve. Each reserve buffer turns within COPYBACK_HOLD, so no gap between
    CopyBack completions in the wait may exceed it. Once RN-I 10 sends its
    TxnData, the AtomicStores release within COPYBACK_HOLD, every stream
    CopyBack that waited ahead of the AtomicLoad has a buffer and frees it
    within 2 * COPYBACK_HOLD more, and the AtomicLoad then runs, with twice
    its unloaded latency allowed beside the stream."""

    async def body(self, bench):
        attach_registers(bench)
        responses, lines, (unloaded_dbid, unloaded_data), (bound_dbid, bound_data) = \
            await prepare_stream(bench, STREAM_LINES, 3)

        # AtomicStores that keep their buffers
        await bench.settle(quiet=64)
        blocker = bench.rn[BLOCKER_PORT]
        held = HeldWriteData(blocker)
        blockers = [blocker.submit(atomic(Req.ATOMIC_STORE, BLOCKER_BASE + index)) for index in range(BLOCKERS)]
        await bench.wait_for(lambda: all(txn.comp for txn in blockers), 2000,
                             f"the completions of RN-I {BLOCKER_PORT}'s AtomicStores")
        value = await bench.apb.read_ok(bench.regs.offset("OCC_STATUS"))
        used = bench.regs.field(value, "KH_OCC_DBUF_USED")
        expected = BLOCKERS * ATOMIC_BUFFERS
        assert used == expected, f"{BLOCKERS} AtomicStores waiting for TxnData hold {used} line buffers, expected {expected}"

        # The waiter beside the stream
        streams = start_streams(bench, lines, STREAM_DEPTH)
        await bench.cycles(ATOMIC_AT)
        txn, times = send_atomic(bench, responses, ATOMIC_BASE + 0x100)
        await bench.cycles(WAIT_CYCLES)
        assert txn.port_cycle is not None and not txn.waiting_credit, \
            f"AtomicLoad of RN-I {ATOMIC_PORT} still waits for a protocol credit {WAIT_CYCLES} cycles after its send"
        assert times["dbid"] is None, \
            f"AtomicLoad of RN-I {ATOMIC_PORT} got DBIDResp {times['dbid'] - accepted(txn)} cycles after its send " \
            f"while {BLOCKERS * ATOMIC_BUFFERS} buffers were held and {DBUF_RESERVE} kept for CopyBacks"
        wait_start = accepted(txn)
        release = bench.cycle
        during = [cycle for port in range(NUM_RNF) for cycle in responses.copyback_comps[port]
                  if wait_start <= cycle <= release]
        marks = [wait_start] + sorted(during) + [release]
        gap = max(later - earlier for earlier, later in zip(marks, marks[1:]))

        held.release(bench.cycle)
        await bench.wait_for(lambda: txn.done or any(not stream.lines for stream in streams), 20000,
                             "the AtomicLoad or the end of the stream lines")
        dry = [port for port, stream in enumerate(streams) if not stream.lines]
        for stream in streams:
            stream.stopped = True
        await bench.wait_for(lambda: txn.done and all(cb.done for cb in copybacks(streams) + blockers), 20000,
                             "the AtomicLoad, the AtomicStores and the last CopyBacks")
        await bench.drain()

        report(bench, "waiter_copybacks", {
            "copybacks": len(copybacks(streams)), "retries": txn.retries, "wait_cycles": release - wait_start,
            "copybacks_in_wait": len(during), "longest_gap": gap, "gap_bound": COPYBACK_HOLD,
            "unloaded_dbid": unloaded_dbid, "unloaded_data": unloaded_data,
            "bound_dbid": bound_dbid, "bound_data": bound_data,
            "dbid_after_release": times["dbid"] - release, "data_after_release": times["data"] - release,
            "stream_dry_first": int(bool(dry))})
        assert during, f"no CopyBack completed in the {release - wait_start} cycles the AtomicLoad waited"
        assert gap <= COPYBACK_HOLD, \
            f"no CopyBack completed for {gap} cycles while the AtomicLoad waited, bound {COPYBACK_HOLD}"
        check_copybacks(bench, streams, responses)
        check_latency(txn, times, release, bound_dbid, bound_data, "after the AtomicStores' TxnData was released")
