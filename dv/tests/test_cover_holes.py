# =============================================================================
# test_cover_holes.py  Node sweeps beside way changes, failing exclusives, damaged sets
# =============================================================================

import cocotb
import pyuvm

from khtb.directed import same_set
from khtb.env import read_int
from khtb.flits import NUM_RNF, CState, Dat, DatFlit, Err, ErrKind, Req, Rsp, RspFlit, Snp
from khtb.nodes import Txn
from khtb.regtest import RegisterTest
from khtb.ways import WAYS_CODE, wait_ways, write_ways

I, SC, UC, UD = CState.I, CState.SC, CState.UC, CState.UD
SWEEP_NODES, SWEEP_EVICT, SWEEP_CLEAR = range(3)
SWEEP_NAMES = ("nodes", "evict", "clear")
SWEEP_KIND_SHIFT = NUM_RNF + 4
SWEEP_NODES_SHIFT = 4

LINE = 0xD000
ANSWER_DELAY = 120
SWEEP_LIMIT = 20000
PRESENCE_0 = 1
TAG_0 = 9


# -----------------------------------------------------------------------------
# Sweep port watch
# -----------------------------------------------------------------------------

class SweepLog:
    """Sweeps accepted at the SF sweep port, the way count at acceptance, and their ends."""

    def __init__(self, bench):
        self.bench = bench
        names = ("sweep_valid", "sweep_ready", "sweep", "sweep_done", "sf_ways", "way_change")
        self.nets = {name: bench.probe(name) for name in names}
        missing = [name for name, net in self.nets.items() if net is None]
        assert not missing, f"observation nets {missing} cannot be read"
        self.sweeps = []
        self.running = None
        self.watchers = []

    def value(self, name):
        return read_int(self.nets[name])[0]

    def __call__(self, cycle):
        if self.value("way_change"):
            self.bench.errlog.way_change_done(cycle)
        if self.value("sweep_done"):
            if self.running is None:
                self.bench.errors.error("sweep_done with no sweep running")
            else:
                self.running["done"] = cycle
                self.running = None
        if self.value("sweep_valid") and self.value("sweep_ready"):
            word = self.value("sweep")
            sweep = {"cycle": cycle, "kind": (word >> SWEEP_KIND_SHIFT) & 3,
                     "nodes": (word >> SWEEP_NODES_SHIFT) & ((1 << NUM_RNF) - 1),
                     "ways": self.value("sf_ways"), "done": None}
            if self.running is not None:
                self.bench.errors.error(f"{SWEEP_NAMES[sweep['kind']]} sweep accepted while the "
                                        f"{SWEEP_NAMES[self.running['kind']]} sweep of cycle "
                                        f"{self.running['cycle']} runs")
            self.running = sweep
            self.sweeps.append(sweep)
            for watcher in list(self.watchers):
                watcher(sweep)

    def node_sweep(self, port, since):
        for sweep in self.sweeps:
            if sweep["kind"] == SWEEP_NODES and (sweep["nodes"] >> port) & 1 and sweep["cycle"] >= since:
                return sweep
        return None

    def first(self, kind, since):
        return next((s for s in self.sweeps if s["kind"] == kind and s["cycle"] >= since), None)


def sysco_cycle(bench, port, what, since=0):
    cycles = [cycle for cycle, node, kind in bench.sysco_log if node == port and kind == what and cycle >= since]
    return cycles[-1] if cycles else None


# -----------------------------------------------------------------------------
# A node that leaves with stale presence bits and a snoop unanswered
# -----------------------------------------------------------------------------

class Leaver:
    """RN-F port is named by the SF for lines it has dropped, and holds one line UC.

    The reader's ReadShared of that line snoops the port, which answers
    ANSWER_DELAY cycles late, so the snoop is still outstanding when SYSCOREQ
    falls."""

    def __init__(self, bench, port, reader, base):
        self.bench = bench
        self.port = port
        self.reader = reader
        self.stale = [base + 3 * n for n in range(4)]
        self.line = base + 13
        self.read = None
        self.start = None
        self.answers = []
        bench.watchers.append(self.watch)

    def watch(self, cycle, where, flit):
        if where != f"RN{self.port}>HN":
            return
        if isinstance(flit, RspFlit):
            answer = flit.opcode in (Rsp.SNP_RESP, Rsp.SNP_RESP_FWDED)
        else:
            answer = isinstance(flit, DatFlit) and flit.opcode in (Dat.SNP_RESP_DATA, Dat.SNP_RESP_DATA_FWDED)
        if answer:
            self.answers.append((cycle, flit.txn_id))

    def answer_cycles(self):
        """Cycles in which the port answered the snoop of the reader's ReadShared."""
        contexts = {entry[3] for entry in self.bench.rnf[self.port].snoop_log
                    if entry[2] == self.line and entry[0] >= self.start}
        return [cycle for cycle, txn_id in self.answers if txn_id in contexts and cycle >= self.start]

    async def prepare(self):
        bench = self.bench
        for line in self.stale:
            await bench.op(self.port, Req.READ_SHARED, line)
            assert bench.rnf[self.port].silent_drop(line), f"RN-F {self.port} could not drop line {line:#x}"
        await bench.make_state(self.port, self.line, UC)
        bench.rnf[self.port].leave_silent = 1.0

    def start_read(self):
        self.start = self.bench.cycle
        self.bench.rnf[self.port].snoop_delay = ANSWER_DELAY
        self.read = self.bench.rnf[self.reader].submit(Txn(Req.READ_SHARED, self.line << 6))

    def snooped(self):
        return self.start is not None and bool(self.bench.snoops_to(self.port, self.line, self.start))

    async def leave_now(self):
        """Snoop the port, then disconnect it while the answer is held back."""
        self.start_read()
        await self.bench.wait_for(self.snooped, 300, f"the snoop of line {self.line:#x} to RN-F {self.port}")
        self.bench.disconnect_node(self.port)

    async def wait_left(self):
        rnf = self.bench.rnf[self.port]
        await self.bench.wait_for(lambda: not rnf.syscoack and not rnf.syscoreq, SWEEP_LIMIT,
                                  f"SYSCOACK of RN-F {self.port} to fall")
        rnf.snoop_delay = 0
        return sysco_cycle(self.bench, self.port, "ack_low", self.start)

    async def finish(self, log):
        """Checks from the SYSCOREQ fall to the reconnect; returns the node's clean-up sweep."""
        bench = self.bench
        port = self.port
        rnf = bench.rnf[port]
        left = await self.wait_left()
        await bench.wait_for(lambda: self.read.done, 3000, f"the ReadShared of line {self.line:#x}")
        assert self.read.result is None and self.read.resp_state == SC, \
            f"ReadShared of line {self.line:#x} ended {self.read.result} {self.read.resp_state}"
        fell = sysco_cycle(bench, port, "req_low", self.start)
        answered = self.answer_cycles()
        if not [cycle for cycle in answered if cycle > fell]:
            bench.errors.error(f"RN-F {port} answered its snoop (cycles {answered}) before SYSCOREQ "
                               f"fell in cycle {fell}, so no snoop was outstanding")

        await bench.wait_for(lambda: (log.node_sweep(port, fell) or {}).get("done") is not None, SWEEP_LIMIT,
                             f"the clean-up sweep of RN-F {port}")
        sweep = log.node_sweep(port, fell)
        early = [s for s in log.sweeps if s["kind"] == SWEEP_NODES and (s["nodes"] >> port) & 1
                 and self.start <= s["cycle"] <= fell]
        if early:
            bench.errors.error(f"clean-up sweep {early[0]} took RN-F {port} before the cycle after SYSCOREQ "
                               f"fell in cycle {fell}")
        self.fell = fell
        self.left = left
        bench.reconnect_node(port)
        await bench.wait_for(lambda: rnf.connected, 4000, f"RN-F {port} to reconnect")
        joined = sysco_cycle(bench, port, "ack_high", fell)
        if joined <= sweep["done"]:
            bench.errors.error(f"SYSCOACK of RN-F {port} rose in cycle {joined}, before its clean-up "
                               f"sweep ended in cycle {sweep['done']}")

        # The swept presence bits are gone: nobody snoops the port for these lines
        since = bench.cycle
        others = [n for n in range(NUM_RNF) if n not in (port, self.reader)]
        for number, line in enumerate(self.stale + [self.line]):
            await bench.op(others[number % len(others)], Req.READ_UNIQUE, line)
        for line in self.stale + [self.line]:
            seen = bench.snoops_to(port, line, since)
            if seen:
                bench.errors.error(f"RN-F {port} snooped for line {line:#x} after its clean-up sweep: "
                                   f"{[op.name for op in seen]}")
        bench.log.info(f"RN-F {port}: SYSCOREQ fell in cycle {fell}, SYSCOACK in {left}, clean-up sweep "
                       f"{sweep}, reconnected in {joined}")
        return sweep


def check_ways(bench, sweep, ways, what):
    if sweep["ways"] != WAYS_CODE[ways]:
        bench.errors.error(f"{what}: node sweep accepted with sf_ways {sweep['ways']}, "
                           f"expected {WAYS_CODE[ways]} ({ways} ways)")


def check_node_behind(bench, way_sweep, node_sweep, leaver, what):
    """The node sweep was asked for while the way sweep ran, and was accepted after its end.

    SYSCOREQ and SYSCOACK both fall while the way sweep runs, so the meeting
    holds whichever of the two starts the clean-up."""
    if way_sweep is None:
        bench.errors.error(f"{what}: no way-change sweep seen")
        return
    if not way_sweep["cycle"] < leaver.fell <= leaver.left < (way_sweep["done"] or 0):
        bench.errors.error(f"{what}: SYSCOREQ fell in cycle {leaver.fell} and SYSCOACK in {leaver.left}, "
                           f"not both inside the {SWEEP_NAMES[way_sweep['kind']]} sweep ({way_sweep})")
    if node_sweep["cycle"] < (way_sweep["done"] or 0):
        bench.errors.error(f"{what}: node sweep accepted in cycle {node_sweep['cycle']}, before the "
                           f"{SWEEP_NAMES[way_sweep['kind']]} sweep ended")


def check_way_behind(bench, node_sweep, written, way_sweep, kind, what):
    """The way change was written while the node sweep ran, and its sweep followed it."""
    if not node_sweep["cycle"] < written < (node_sweep["done"] or 0):
        bench.errors.error(f"{what}: SF_WAY_CTRL written in cycle {written}, outside the node sweep "
                           f"({node_sweep})")
    if way_sweep is None:
        bench.errors.error(f"{what}: no {SWEEP_NAMES[kind]} sweep after the node sweep")
    elif way_sweep["kind"] != kind or way_sweep["cycle"] < (node_sweep["done"] or 0):
        bench.errors.error(f"{what}: way-change sweep {way_sweep}, expected a {SWEEP_NAMES[kind]} sweep "
                           f"after the node sweep ended in cycle {node_sweep['done']}")


# -----------------------------------------------------------------------------
# The three meetings of a test
# -----------------------------------------------------------------------------

class NodeSweepTest(RegisterTest):
    """A disconnect at a steady way count, one during a way change, and a way
    change written during a clean-up sweep."""

    ways = 8
    change = None
    change_kind = None
    back = None
    back_kind = None

    async def body(self, bench):
        log = SweepLog(bench)
        bench.hooks.append(log)
        await write_ways(bench, self.ways, off=True)
        await wait_ways(bench, self.ways, limit=SWEEP_LIMIT)
        ports = self.ports

        # Steady way count
        steady = Leaver(bench, ports[0], ports[1], LINE)
        await steady.prepare()
        await steady.leave_now()
        sweep = await steady.finish(log)
        check_ways(bench, sweep, self.ways, f"disconnect at {self.ways} ways")

        # Disconnect while the way change's sweep runs
        moving = Leaver(bench, ports[2], ports[3], LINE + 0x40)
        await moving.prepare()
        plan = {}

        def on_sweep(sweep):
            if sweep["kind"] == self.change_kind and "way" not in plan:
                plan["way"] = sweep
                moving.start_read()

        def leave_when_snooped(cycle):
            if "way" in plan and "left" not in plan and moving.snooped():
                plan["left"] = cycle
                bench.disconnect_node(moving.port)

        log.watchers.append(on_sweep)
        bench.hooks.append(leave_when_snooped)
        await write_ways(bench, self.change, off=True)
        await bench.wait_for(lambda: "left" in plan, SWEEP_LIMIT, f"the {SWEEP_NAMES[self.change_kind]} sweep")
        await moving.wait_left()
        await wait_ways(bench, self.change, limit=SWEEP_LIMIT)
        bench.hooks.remove(leave_when_snooped)
        log.watchers.remove(on_sweep)
        sweep = await moving.finish(log)
        check_node_behind(bench, plan["way"], sweep, moving, f"disconnect during the {self.ways} to "
                          f"{self.change} way change")

        # Way change written while a clean-up sweep runs
        held = Leaver(bench, ports[4], ports[5], LINE + 0x80)
        await held.prepare()
        written = {}

        async def change_ways():
            await write_ways(bench, self.back, off=True)
            written["cycle"] = bench.cycle

        def on_node_sweep(sweep):
            if sweep["kind"] == SWEEP_NODES and (sweep["nodes"] >> held.port) & 1 and "sweep" not in written:
                written["sweep"] = sweep
                cocotb.start_soon(change_ways())

        log.watchers.append(on_node_sweep)
        await held.leave_now()
        await held.wait_left()
        await bench.wait_for(lambda: "cycle" in written, SWEEP_LIMIT, "the SF_WAY_CTRL write")
        log.watchers.remove(on_node_sweep)
        await wait_ways(bench, self.back, limit=SWEEP_LIMIT)
        sweep = await held.finish(log)
        check_ways(bench, sweep, self.change, f"disconnect at {self.change} ways")
        check_way_behind(bench, sweep, written["cycle"], log.first(self.back_kind, sweep["cycle"]),
                         self.back_kind, f"{self.change} to {self.back} ways written during a node sweep")

        await bench.errlog.compare_registers(bench.apb, bench.regs, "after the node sweeps")


@pyuvm.test()
class NodeSweepsAtEightWays(NodeSweepTest):
    """Node sweeps at 8 ways: steady, behind a shrink to 4, and ahead of a grow back to 8."""

    ways = 8
    change = 4
    change_kind = SWEEP_EVICT
    back = 8
    back_kind = SWEEP_CLEAR
    ports = (0, 1, 2, 3, 4, 5)


@pyuvm.test()
class NodeSweepsAtFourWays(NodeSweepTest):
    """Node sweeps at 4 ways: steady, behind a grow to 8, and ahead of a shrink back to 4."""

    ways = 4
    change = 8
    change_kind = SWEEP_CLEAR
    back = 4
    back_kind = SWEEP_EVICT
    ports = (5, 6, 7, 0, 1, 2)


@pyuvm.test()
class CleanUpAfterSyscoack(RegisterTest):
    """The clean-up sweep of a node starts after its SYSCOREQ falls, while a late snoop answer holds SYSCOACK up.

    Interface section 9.1 lets the sweep be accepted from the cycle after SYSCOREQ is sampled low, because
    no lookup counts the node from then on. The reconnect must still wait for the sweep's end.
    """

    async def body(self, bench):
        log = SweepLog(bench)
        bench.hooks.append(log)
        leaver = Leaver(bench, 3, 4, LINE + 0xC0)
        await leaver.prepare()
        await leaver.leave_now()
        sweep = await leaver.finish(log)
        if sweep["cycle"] <= leaver.fell:
            bench.errors.error(f"clean-up sweep of RN-F 3 accepted in cycle {sweep['cycle']}, not after "
                               f"SYSCOREQ fell in cycle {leaver.fell}")


# -----------------------------------------------------------------------------
# Exclusive reads whose data carries DERR or NDERR
# -----------------------------------------------------------------------------

XLINE = 0x49_0000


def excl(op, line, lp):
    return Txn(op, line << 6, fields={"excl": 1, "lp_id": lp}, comp_err_ok=True)


def check_failed_read(bench, txn, err, state, data, poison, what):
    beats = [e for message, e in txn.flit_errs if message == "CompData"]
    if txn.result is not None or len(beats) != 2:
        bench.errors.error(f"{what}: ended {txn.result} with {len(beats)} CompData beats")
        return
    if Err.EXOK in beats or txn.resp_err != err:
        bench.errors.error(f"{what}: CompData beats carry {[Err(e).name for e in beats]}, expected {err.name} "
                           f"and no EXOK")
    if txn.resp_state != state:
        bench.errors.error(f"{what}: CompData {txn.resp_state.name}, expected {state.name}")
    if txn.data != data:
        bench.errors.error(f"{what}: CompData holds other data than its source")
    if txn.poison != poison:
        bench.errors.error(f"{what}: CompData poison {txn.poison:#04x}, expected {poison:#04x}")


@pyuvm.test()
class ExclusiveReadsFail(RegisterTest):
    """Each exclusive read kind given DERR or NDERR data completes without EXOK."""

    async def body(self, bench):
        for rnf in bench.rnf:
            rnf.snoop_choice = "first"

        # Direct memory transfer. DERR data is poisoned in every chunk, NDERR
        # data keeps the SN-F's poison.
        misses = ((Req.READ_NO_SNP, 0, Err.DERR, I), (Req.READ_NO_SNP, 1, Err.NDERR, I),
                  (Req.READ_CLEAN, 4, Err.DERR, UC), (Req.READ_SHARED, 5, Err.NDERR, UC),
                  (Req.READ_NOT_SHARED_DIRTY, 6, Err.DERR, UC))
        for number, (op, port, err, state) in enumerate(misses):
            line = XLINE + number
            sn = bench.sn[bench.sn_of(line)]
            sn.read_err[line] = err
            data, poison = sn.line_value(line)
            if err == Err.DERR:
                poison = 0xFF
            txn = await bench.run_txn(bench.rn[port], excl(op, line, number))
            check_failed_read(bench, txn, err, state, data, poison, f"exclusive {op.name} with SN-F {err.name}")

        # Data from a snooped owner, passed dirty or clean
        cases = ((Req.READ_CLEAN, 2, UD, (1, I, 1), Err.DERR),
                 (Req.READ_SHARED, 4, UC, (1, SC, 0), Err.NDERR),
                 (Req.READ_NOT_SHARED_DIRTY, 6, UD, (1, I, 1), Err.NDERR),
                 (Req.READ_SHARED, 0, UD, (1, I, 1), Err.DERR))
        for number, (op, owner, state, answer, err) in enumerate(cases):
            line = XLINE + 0x10 + number
            requester = (owner + 1) % NUM_RNF
            await bench.make_state(owner, line, state)
            entry = bench.rnf[owner].cache[line]
            data = entry.data
            poison = 0xFF if err == Err.DERR else entry.poison
            bench.rnf[owner].snoop_plan[line] = {"choice": answer, "resp_err": err}
            txn = await bench.run_txn(bench.rn[requester], excl(op, line, number))
            what = f"exclusive {op.name} given {err.name} snoop data by a {state.name} owner"
            check_failed_read(bench, txn, err, SC, data, poison, what)

        await bench.settle()
        await bench.errlog.compare_registers(bench.apb, bench.regs, "after the failing exclusive reads")


# -----------------------------------------------------------------------------
# Reads that miss in a damaged set
# -----------------------------------------------------------------------------

DLINE = 0x3A5


@pyuvm.test()
class DamagedSetReads(RegisterTest):
    """ReadOnce, ReadClean and ReadNotSharedDirty miss in a damaged set and snoop every other RN-F."""

    async def body(self, bench):
        once, clean, nsd = same_set(bench, DLINE, 3)

        # Holders: a dirty owner, two sharers and a clean owner
        await bench.make_state(2, once, UD)
        dirty = bench.rnf[2].cache[once].data
        await bench.make_state(3, clean, UC)
        bench.rnf[3].snoop_plan[clean] = {"choice": (0, SC, 0)}
        await bench.op(4, Req.READ_SHARED, clean)
        assert bench.rnf[3].state_of(clean) == SC and bench.rnf[4].state_of(clean) == SC
        await bench.make_state(6, nsd, UC)
        clean_data = bench.sn[bench.sn_of(clean)].line_value(clean)[0]
        nsd_data = bench.rnf[6].cache[nsd].data

        # Two flipped bits in every way of the set
        await bench.sf_inject_entry_bits(bench.FLIP, DLINE, [PRESENCE_0, TAG_0])
        for line in (once, clean, nsd):
            bench.model.damage(line)
        first = bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, once, (1, 16), "first lookup in the set")
        bench.errlog.expect_lookup(ErrKind.SF_UNCORRECTED, [once, clean, nsd], (0, 64), "later lookups")

        def snooped_all_but(requester, line, since, what):
            for port in range(NUM_RNF):
                seen = bench.snoops_to(port, line, since)
                want = [] if port == requester else [Snp.CLEAN_INVALID]
                if seen != want:
                    bench.errors.error(f"{what}: RN-F {port} got {[op.name for op in seen]}, "
                                       f"expected {[op.name for op in want]}")

        def snooped_only(owner, line, since, what):
            for port in range(NUM_RNF):
                seen = bench.snoops_to(port, line, since)
                if bool(seen) != (port == owner):
                    bench.errors.error(f"{what}: RN-F {port} got {[op.name for op in seen]}, "
                                       f"only RN-F {owner} is present")

        # ReadOnce: the dirty owner's data, memory written, the SF left without an entry
        since = bench.cycle
        txn = await bench.op(1, Req.READ_ONCE, once, exp_comp_ack=True)
        await bench.wait_events(first)
        snooped_all_but(1, once, since, "ReadOnce damaged-set miss")
        if txn.resp_state != I or txn.resp_err != Err.OK or txn.data != dirty:
            bench.errors.error(f"ReadOnce damaged-set miss: CompData {txn.resp_state.name} {txn.resp_err.name}, "
                               f"data {'matches' if txn.data == dirty else 'differs from'} the dirty copy")
        await bench.settle()
        if bench.sn[bench.sn_of(once)].line_value(once)[0] != dirty:
            bench.errors.error("ReadOnce damaged-set miss: the passed-dirty data was not written to memory")
        since = bench.cycle
        await bench.op(0, Req.READ_SHARED, once)
        snooped_all_but(0, once, since, "ReadShared after the ReadOnce, still a damaged-set miss")

        # ReadClean: the sharers invalidated, the line by DMT, the requester the U owner
        since = bench.cycle
        txn = await bench.op(5, Req.READ_CLEAN, clean)
        snooped_all_but(5, clean, since, "ReadClean damaged-set miss")
        if txn.resp_state != UC or txn.data != clean_data:
            bench.errors.error(f"ReadClean damaged-set miss: CompData {txn.resp_state.name}, "
                               f"data {'matches' if txn.data == clean_data else 'differs from'} memory")
        for port in (3, 4):
            if bench.rnf[port].state_of(clean) != I:
                bench.errors.error(f"ReadClean damaged-set miss left RN-F {port} in "
                                   f"{bench.rnf[port].state_of(clean).name}")
        since = bench.cycle
        await bench.op(6, Req.READ_SHARED, clean)
        snooped_only(5, clean, since, "ReadShared after the ReadClean")

        # ReadNotSharedDirty: the clean owner's data, the requester the U owner
        bench.rnf[6].snoop_plan[nsd] = {"choice": (1, I, 0)}
        since = bench.cycle
        txn = await bench.op(7, Req.READ_NOT_SHARED_DIRTY, nsd)
        snooped_all_but(7, nsd, since, "ReadNotSharedDirty damaged-set miss")
        if txn.resp_state != UC or txn.data != nsd_data:
            bench.errors.error(f"ReadNotSharedDirty damaged-set miss: CompData {txn.resp_state.name}, "
                               f"data {'matches' if txn.data == nsd_data else 'differs from'} the owner's")
        since = bench.cycle
        await bench.op(1, Req.READ_SHARED, nsd)
        snooped_only(7, nsd, since, "ReadShared after the ReadNotSharedDirty")

        await bench.settle()
        await bench.errlog.compare_registers(bench.apb, bench.regs, "after the damaged-set reads")
