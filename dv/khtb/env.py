# =============================================================================
# env.py  Testbench environment around kh_tb
# =============================================================================

import logging
import os
import random
from bisect import bisect_right
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from pyuvm import uvm_env, uvm_test

from .flits import (NUM_RN, NUM_RNF, NUM_SNF, RN_DAT_CREDITS_MIN, DatFlit, Dat, Err, ErrEvent, ReqFlit, Req,
                    RspFlit, Rsp, Snp, SnpFlit, CState)
from .amo import new_line
from .errlog import ErrorLog
from .link import Backpressure, LinkPort
from .memory import SnfModel
from .nodes import RniModel, RnfModel
from .refmodel import DataOracle, HomeModel

IDLE_WINDOW = 32
CLOCK_NS = 10
ERR_UNITS = 7
ERR_W = 61
AMO_REGION_W = 66
QOS_HIGH_MIN_RESET = 8

# Order of tb_ctrl, least significant field first
CTRL_FIELDS = (
    ("o_rn_rxlinkactiveack", NUM_RN),
    ("o_rn_txlinkactivereq", NUM_RN),
    ("o_rn_rxreq_lcrdv", NUM_RN),
    ("o_rn_rxrsp_lcrdv", NUM_RN),
    ("o_rn_rxdat_lcrdv", NUM_RN),
    ("o_rn_txrsp_flitv", NUM_RN),
    ("o_rn_txdat_flitv", NUM_RN),
    ("o_rnf_txsnp_flitv", NUM_RNF),
    ("o_rnf_syscoack", NUM_RNF),
    ("o_sn_txlinkactivereq", NUM_SNF),
    ("o_sn_rxlinkactiveack", NUM_SNF),
    ("o_sn_txreq_flitv", NUM_SNF),
    ("o_sn_txdat_flitv", NUM_SNF),
    ("o_sn_rxrsp_lcrdv", NUM_SNF),
    ("o_sn_rxdat_lcrdv", NUM_SNF),
    ("o_tb_err_valid", ERR_UNITS),
)


def _ctrl_layout():
    layout = {}
    lsb = 0
    for name, width in CTRL_FIELDS:
        layout[name] = (lsb, (1 << width) - 1)
        lsb += width
    return layout


CTRL_LAYOUT = _ctrl_layout()


def read_int(handle):
    """Signal value as an int; X and Z read as zero, with a flag."""
    value = handle.value
    try:
        if hasattr(value, "to_unsigned"):
            return value.to_unsigned(), False
        return int(value), False
    except ValueError:
        text = str(value).lower()
        return int(text.replace("x", "0").replace("z", "0"), 2), True


class Errors:
    def __init__(self, log, limit=20):
        self.log = log
        self.messages = []
        self.limit = limit
        self.cycle = 0

    def error(self, message):
        if len(self.messages) < 200:
            self.messages.append(f"[{self.cycle}] {message}")
        if len(self.messages) <= self.limit:
            self.log.error(f"[{self.cycle}] {message}")

    def check(self):
        if self.messages:
            head = "\n".join(self.messages[:12])
            raise AssertionError(f"{len(self.messages)} check(s) failed:\n{head}")


class ThresholdLog:
    """QOS_HIGH_MIN by cycle. Each value applies to REQ flits valid at a port from its first cycle."""

    def __init__(self, reset_value):
        self.reset_value = reset_value
        self.starts = [0]
        self.values = [reset_value]

    @property
    def current(self):
        return self.values[-1]

    def set(self, cycle, value):
        if cycle < self.starts[-1]:
            raise ValueError(f"QOS_HIGH_MIN change from cycle {cycle} precedes one from cycle {self.starts[-1]}")
        self.starts.append(cycle)
        self.values.append(value)

    def restart(self, cycle):
        self.set(cycle, self.reset_value)

    def at(self, cycle):
        return self.values[bisect_right(self.starts, cycle) - 1]


class InputBus:
    """One input of kh_tb written only when its value changes."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = value
        self.written = None

    def set_bit(self, index, bit):
        if bit:
            self.value |= 1 << index
        else:
            self.value &= ~(1 << index)

    def set_slice(self, index, width, word):
        mask = ((1 << width) - 1) << (index * width)
        self.value = (self.value & ~mask) | (word << (index * width))

    def flush(self):
        if self.value != self.written:
            self.handle.value = self.value
            self.written = self.value


# -----------------------------------------------------------------------------
# The environment
# -----------------------------------------------------------------------------

class KhBench:
    """Partners on every port, scoreboards, model and the cycle loop."""

    def __init__(self, dut, seed=1, log=None):
        self.dut = dut
        self.log = log or logging.getLogger("kh")
        self.errors = Errors(self.log)
        self.rng = random.Random(seed)
        self.seed = seed
        self.num_trk = int(dut.tb_num_trk.value.to_unsigned())
        self.sf_sets = int(dut.tb_sf_sets.value.to_unsigned())
        self.qos_threshold = ThresholdLog(QOS_HIGH_MIN_RESET)
        self.regs = None
        self.cycle = 0
        self.sampled_cycle = 0
        self.in_reset = True
        self.running = False
        self.watchdog = 1500
        self.last_progress = 0
        self.last_completion = 0
        self.completion_log = []
        self.enables_any = 0
        self.enable_high_cycles = 0
        self.sf_macro_count = 0
        self.count_sf = False
        self.connect_all = True
        self.disconnect = set()
        self.inflight_writes = set()
        self.hooks = []
        self.watchers = []
        self.reset_cycles_seen = 0
        self.req_sent_cycle = {}
        self.ctrl_now = {}
        self.reset_release_cycle = 0
        self.events = Counter()
        self.count_cg = False
        self.count_cycles = False
        self.sysco_log = []
        self.cg_counts = [0, 0, 0]

        self.oracle = DataOracle(self.errors)
        self.errlog = ErrorLog(self.errors)
        self.model = HomeModel(self.errors, self.num_trk, self.sf_sets, self.memory_errors)
        self.oracle_changed = self.line_changed

        self.bp = [Backpressure(random.Random(seed * 100 + n)) for n in range(NUM_RN + NUM_SNF)]
        self.rn_links = []
        self.rn = []
        for n in range(NUM_RN):
            rx = ("rsp", "dat", "snp") if n < NUM_RNF else ("rsp", "dat")
            link = LinkPort(f"RN{n}", {"req": ReqFlit, "rsp": RspFlit, "dat": DatFlit}, rx,
                            self.errors, self.bp[n], {"dat": RN_DAT_CREDITS_MIN})
            self.rn_links.append(link)
            cls = RnfModel if n < NUM_RNF else RniModel
            self.rn.append(cls(n, link, self, random.Random(seed * 1000 + n)))
        self.rnf = self.rn[:NUM_RNF]
        self.rni = self.rn[NUM_RNF:]
        self.sn_links = []
        self.sn = []
        for k in range(NUM_SNF):
            link = LinkPort(f"SN{k}", {"rsp": RspFlit, "dat": DatFlit}, ("req", "dat"),
                            self.errors, self.bp[NUM_RN + k])
            self.sn_links.append(link)
            self.sn.append(SnfModel(k, link, self, random.Random(seed * 7 + k)))

        self.trace = None
        trace_path = os.environ.get("KH_TRACE")
        if trace_path:
            self.trace = open(trace_path, "w")

        self._bind_signals()

    def note(self, where, flit):
        if self.trace:
            self.trace.write(f"{self.cycle} {where} {flit}\n")
        for watcher in self.watchers:
            watcher(self.cycle, where, flit)

    def probe(self, path):
        """Handle of a net inside kh_hnf by its dotted path, or None when it is absent."""
        handle = self.dut.u_dut
        try:
            for name in path.split("."):
                handle = getattr(handle, name)
            handle.value
        except (AttributeError, ValueError, TypeError):
            return None
        return handle

    # -------------------------------------------------------------------------
    # Signals
    # -------------------------------------------------------------------------

    def _bind_signals(self):
        dut = self.dut
        self.ctrl = dut.tb_ctrl
        names = ("i_rn_rxlinkactivereq", "i_rn_txlinkactiveack", "i_rn_rxreq_flitv",
                 "i_rn_rxrsp_flitv", "i_rn_rxdat_flitv", "i_rn_txrsp_lcrdv", "i_rn_txdat_lcrdv",
                 "i_rnf_txsnp_lcrdv", "i_rnf_syscoreq", "i_sn_txlinkactiveack",
                 "i_sn_rxlinkactivereq", "i_sn_txreq_lcrdv", "i_sn_txdat_lcrdv",
                 "i_sn_rxrsp_flitv", "i_sn_rxdat_flitv", "i_rn_rxreq_flit", "i_rn_rxrsp_flit",
                 "i_rn_rxdat_flit", "i_sn_rxrsp_flit", "i_sn_rxdat_flit")
        self.inputs = {name: InputBus(getattr(dut, name)) for name in names}
        self.out_flit = {
            "rn_rsp": dut.tb_rn_txrsp_flit, "rn_dat": dut.tb_rn_txdat_flit,
            "rnf_snp": dut.tb_rnf_txsnp_flit, "sn_req": dut.tb_sn_txreq_flit,
            "sn_dat": dut.tb_sn_txdat_flit,
        }
        self.enables = dut.tb_enables_any
        self.err_bus = dut.o_tb_err
        self.sf_macro_en = dut.tb_sf_macro_en
        self.cg_count_nets = (dut.tb_cg_trk, dut.tb_cg_buf, dut.tb_cg_pipe)

    def _drive_idle(self):
        dut = self.dut
        for bus in self.inputs.values():
            bus.value = 0
            bus.written = None
            bus.flush()
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        dut.i_paddr.value = 0
        dut.i_pwdata.value = 0
        dut.i_pstrb.value = 0
        dut.i_pprot.value = 0
        dut.i_qreqn.value = 1
        dut.i_tb_clk_stop.value = 0
        for name in ("i_tb_sf_inject", "i_tb_sf_kind", "i_tb_sf_bank", "i_tb_sf_macro",
                     "i_tb_sf_row", "i_tb_sf_bit"):
            getattr(dut, name).value = 0
        dut.i_tb_sf_ways.value = getattr(self, "sf_ways_code", 0)
        dut.i_tb_amo_region.value = 0
        dut.i_tb_amo_force.value = 0

    # -------------------------------------------------------------------------
    # Start, reset and the cycle loop
    # -------------------------------------------------------------------------

    async def start(self, reset_cycles=5, on_release=None):
        self.dut.i_rst_n.value = 0
        self._drive_idle()
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.running = True
        cocotb.start_soon(self._loop())
        cocotb.start_soon(self._edge_counts())
        await self.reset(reset_cycles, on_release)

    async def reset(self, cycles=5, on_release=None):
        """Hold reset; every partner sees the link abort.

        on_release runs on the edge that releases reset, so whatever it drives
        is sampled in the first cycle out of reset."""
        self.dut.i_rst_n.value = 0
        self.in_reset = True
        self.qos_threshold.restart(self.sampled_cycle + 1)
        self._abort_all()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.reset_release_cycle = self.cycle + 1
        # The edge that samples the release also counts the cycle before it, as the design's counters do
        self._count_enables()
        if on_release is not None:
            on_release()
        await FallingEdge(self.dut.i_clk)
        self.in_reset = False

    async def set_sf_ways(self, ways, reset_cycles=5):
        """Reset the node with 16, 8 or 4 SF ways on, before any traffic."""
        self.sf_ways_code = {16: 0, 8: 1, 4: 2}[ways]
        self.dut.i_rst_n.value = 0
        self.dut.i_tb_sf_ways.value = self.sf_ways_code
        await self.reset(reset_cycles)
        await self.wait_connected()

    def set_amo_regions(self, regions):
        """Atomic regions as (base, mask, far) byte addresses, region 0 first; others disabled.

        The regions are forced onto cfg.amo_region in place of the AMO
        registers for the rest of the test."""
        word = 0
        for index, (base, mask, far) in enumerate(regions):
            region = (1 << 65) | (int(far) << 64) | (((base >> 12) & 0xFFFFFFFF) << 32) | \
                ((mask >> 12) & 0xFFFFFFFF)
            word |= region << (AMO_REGION_W * index)
        self.dut.i_tb_amo_region.value = word
        self.dut.i_tb_amo_force.value = 1

        def far_line(line):
            # The lowest-numbered matching region decides, on address bits [43:12]
            for base, mask, far in regions:
                mask &= ~0xFFF
                if ((line << 6) ^ base) & mask == 0:
                    return bool(far)
            return False

        self.model.far_line = far_line

    def _abort_all(self):
        write_lines = set(self.inflight_writes)
        for node in self.rn:
            for txn in node.outstanding.values():
                if txn.op in (Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL) or txn.write_data is not None \
                        or txn.op in (Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL, Req.WRITE_UNIQUE_FULL,
                                      Req.WRITE_UNIQUE_PTL, Req.CLEAN_SHARED, Req.CLEAN_INVALID,
                                      Req.CLEAN_UNIQUE, Req.READ_UNIQUE, Req.READ_SHARED,
                                      Req.READ_CLEAN, Req.READ_NOT_SHARED_DIRTY, Req.READ_ONCE):
                    write_lines.add(txn.line)
            node.abort()
        for link in self.rn_links + self.sn_links:
            link.abort()
        for sn in self.sn:
            for slot in sn.slots.values():
                if slot[0] in ("write", "atomic"):
                    write_lines.add(slot[1].line)
            sn.abort()
        self.oracle.reset(write_lines)
        for line in list(self.oracle.lines):
            if not self.oracle.history(line).unknown:
                self.dirty_discarded(line, self.cycle)
        self.model.reset()
        self.inflight_writes.clear()

    async def _edge_counts(self):
        """Clock enables counted as the rising edge takes them, and the cycle it samples.

        Some pipeline enables follow the port inputs, which the partners change
        on the falling edge, so they are read at the rising edge, before it
        updates any flop, and only in cycles the edge samples out of reset."""
        while self.running:
            await RisingEdge(self.dut.i_clk)
            self.sampled_cycle = self.cycle
            if self.count_cg and read_int(self.dut.i_rst_n)[0]:
                for index, handle in enumerate(self.cg_count_nets):
                    self.cg_counts[index] += read_int(handle)[0]

    async def _loop(self):
        while self.running:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.errors.cycle = self.cycle
            try:
                self._step()
            except Exception as err:  # keep the loop alive so the test reports
                self.errors.error(f"testbench exception: {err!r}")
                raise

    def _step(self):
        cycle = self.cycle
        raw, has_x = read_int(self.ctrl)
        ctrl = {name: (raw >> lsb) & mask for name, (lsb, mask) in CTRL_LAYOUT.items()}
        self.ctrl_now = ctrl
        # A simulator may start i_clk high, so the first cycle of reset can be
        # sampled before any edge has reset a flop. Its error valids are left
        # out, as are its other outputs below.
        first_reset_cycle = self.in_reset and self.reset_cycles_seen == 0
        if ctrl["o_tb_err_valid"] and not first_reset_cycle:
            self._error_events(ctrl["o_tb_err_valid"], cycle)

        if self.in_reset:
            if read_int(self.dut.i_rst_n)[0]:
                self._count_enables()
            err_lsb = CTRL_LAYOUT["o_tb_err_valid"][0]
            if (raw & ((1 << err_lsb) - 1) or has_x) and self.reset_cycles_seen > 0:
                self.errors.error(f"outputs not at their reset values in reset (tb_ctrl={raw:#x})")
            self.reset_cycles_seen += 1
            for n in range(NUM_RNF):
                self.rnf[n].update_sysco(0, cycle)
            for name, bus in self.inputs.items():
                bus.value = 0
            for n in range(NUM_RNF):
                self.inputs["i_rnf_syscoreq"].set_bit(n, self.rnf[n].syscoreq)
            for bus in self.inputs.values():
                bus.flush()
            return
        self.reset_cycles_seen = 0
        if has_x:
            self.errors.error("X on a valid, credit or link output")

        moved = False
        enables, enables_x = read_int(self.enables)
        self.enables_any = enables or enables_x
        if self.enables_any:
            self.enable_high_cycles += 1
        self._count_enables()

        # Home node to partners: flits
        for n in range(NUM_RN):
            link = self.rn_links[n]
            node = self.rn[n]
            link.rx_state_now = None
            if (ctrl["o_rn_txrsp_flitv"] >> n) & 1:
                flit = RspFlit.unpack(read_int(self.out_flit["rn_rsp"][n])[0])
                self.note(f"HN>RN{n}", flit)
                link.rx["rsp"].flit_in(self._rx_state(link, ctrl["o_rn_txlinkactivereq"], n),
                                       flit.opcode == 0)
                if flit.opcode in (Rsp.COMP, Rsp.COMP_DBID_RESP, Rsp.RETRY_ACK):
                    self.last_completion = cycle
                if flit.opcode == Rsp.RETRY_ACK:
                    self.events["retry"] += 1
                node.on_rsp(flit, cycle)
                moved = True
            if (ctrl["o_rn_txdat_flitv"] >> n) & 1:
                flit = DatFlit.unpack(read_int(self.out_flit["rn_dat"][n])[0])
                self.note(f"HN>RN{n}", flit)
                link.rx["dat"].flit_in(self._rx_state(link, ctrl["o_rn_txlinkactivereq"], n),
                                       flit.opcode == 0)
                if flit.opcode == Dat.COMP_DATA:
                    self.last_completion = cycle
                node.on_dat(flit, cycle)
                moved = True
            if n < NUM_RNF and (ctrl["o_rnf_txsnp_flitv"] >> n) & 1:
                flit = SnpFlit.unpack(read_int(self.out_flit["rnf_snp"][n])[0])
                self.note(f"HN>RN{n}", flit)
                link.rx["snp"].flit_in(self._rx_state(link, ctrl["o_rn_txlinkactivereq"], n),
                                       flit.opcode == 0)
                if flit.opcode:
                    self.events["snp"] += 1
                node.on_snp(flit, cycle)
                moved = True
        for k in range(NUM_SNF):
            link = self.sn_links[k]
            sn = self.sn[k]
            if (ctrl["o_sn_txreq_flitv"] >> k) & 1:
                flit = ReqFlit.unpack(read_int(self.out_flit["sn_req"][k])[0])
                self.note(f"HN>SN{k}", flit)
                link.rx["req"].flit_in(self._rx_state(link, ctrl["o_sn_txlinkactivereq"], k),
                                       flit.opcode == 0)
                sn.on_req(flit, cycle)
                moved = True
            if (ctrl["o_sn_txdat_flitv"] >> k) & 1:
                flit = DatFlit.unpack(read_int(self.out_flit["sn_dat"][k])[0])
                self.note(f"HN>SN{k}", flit)
                link.rx["dat"].flit_in(self._rx_state(link, ctrl["o_sn_txlinkactivereq"], k),
                                       flit.opcode == 0)
                sn.on_dat(flit, cycle)
                moved = True

        # Coherency connect
        syscoack = ctrl["o_rnf_syscoack"]
        connected = 0
        for n in range(NUM_RNF):
            if (syscoack >> n) & 1 and not self.rnf[n].syscoack:
                # SYSCOACK follows the SF sweep, whose last row is a completion
                self.last_completion = max(self.last_completion, cycle)
            self.rnf[n].update_sysco((syscoack >> n) & 1, cycle)
            if self.rnf[n].connected:
                connected |= 1 << n
        self.model.connected = connected

        # Partner work
        for hook in self.hooks:
            hook(cycle)
        for node in self.rn:
            node.step(cycle)
        for sn in self.sn:
            sn.step(cycle)

        # Partners to home node: link handshakes, flits, credits
        inp = self.inputs
        for n in range(NUM_RN):
            link = self.rn_links[n]
            link.update_links((ctrl["o_rn_rxlinkactiveack"] >> n) & 1,
                              (ctrl["o_rn_txlinkactivereq"] >> n) & 1)
            for key, valid, bus, width in (("req", "i_rn_rxreq_flitv", "i_rn_rxreq_flit", 90),
                                           ("rsp", "i_rn_rxrsp_flitv", "i_rn_rxrsp_flit", 37),
                                           ("dat", "i_rn_rxdat_flitv", "i_rn_rxdat_flit", 329)):
                flit = link.tx[key].pick(cycle, link.tx_state)
                inp[valid].set_bit(n, flit is not None)
                if flit is not None:
                    inp[bus].set_slice(n, width, flit.pack())
                    moved = True
                    self.note(f"RN{n}>HN", flit)
                    self._sent_to_hn(n, key, flit, cycle)
            for key, credit in (("req", "o_rn_rxreq_lcrdv"), ("rsp", "o_rn_rxrsp_lcrdv"),
                                ("dat", "o_rn_rxdat_lcrdv")):
                if (ctrl[credit] >> n) & 1:
                    link.tx[key].credit_in(link.tx_state)
            for key, credit in (("rsp", "i_rn_txrsp_lcrdv"), ("dat", "i_rn_txdat_lcrdv")):
                inp[credit].set_bit(n, link.rx[key].grant(link.rx_state))
            if n < NUM_RNF:
                inp["i_rnf_txsnp_lcrdv"].set_bit(n, link.rx["snp"].grant(link.rx_state))
                inp["i_rnf_syscoreq"].set_bit(n, self.rnf[n].syscoreq)
            inp["i_rn_rxlinkactivereq"].set_bit(n, link.tx_req)
            inp["i_rn_txlinkactiveack"].set_bit(n, link.rx_ack)
        for k in range(NUM_SNF):
            link = self.sn_links[k]
            link.update_links((ctrl["o_sn_rxlinkactiveack"] >> k) & 1,
                              (ctrl["o_sn_txlinkactivereq"] >> k) & 1)
            for key, valid, bus, width in (("rsp", "i_sn_rxrsp_flitv", "i_sn_rxrsp_flit", 37),
                                           ("dat", "i_sn_rxdat_flitv", "i_sn_rxdat_flit", 329)):
                flit = link.tx[key].pick(cycle, link.tx_state)
                inp[valid].set_bit(k, flit is not None)
                if flit is not None:
                    inp[bus].set_slice(k, width, flit.pack())
                    moved = True
                    self.note(f"SN{k}>HN", flit)
                    if key == "rsp" and flit.opcode in (Rsp.COMP, Rsp.COMP_DBID_RESP):
                        self.last_completion = cycle
                    if flit.opcode and flit.resp_err not in (Err.OK, Err.EXOK):
                        self.errlog.sn_error(cycle)
            for key, credit in (("rsp", "o_sn_rxrsp_lcrdv"), ("dat", "o_sn_rxdat_lcrdv")):
                if (ctrl[credit] >> k) & 1:
                    link.tx[key].credit_in(link.tx_state)
            for key, credit in (("req", "i_sn_txreq_lcrdv"), ("dat", "i_sn_txdat_lcrdv")):
                inp[credit].set_bit(k, link.rx[key].grant(link.rx_state))
            inp["i_sn_rxlinkactivereq"].set_bit(k, link.tx_req)
            inp["i_sn_txlinkactiveack"].set_bit(k, link.rx_ack)
        for bus in inp.values():
            bus.flush()

        # Watchdog
        if moved or not self.busy():
            self.last_progress = cycle
        elif cycle - self.last_progress > self.watchdog:
            self.errors.error(f"watchdog: no flit moved for {self.watchdog} cycles with work outstanding "
                              f"({self.describe_busy()})")
            self.last_progress = cycle

    def _count_enables(self):
        if self.count_sf:
            macro, _ = read_int(self.sf_macro_en)
            self.sf_macro_count += bin(macro).count("1")
        if self.count_cycles:
            self.events["cycles"] += 1

    def _error_events(self, valid, cycle):
        # Payloads of units without a valid event may hold X, so each is read on its own
        text = str(self.err_bus.value).lower()
        for unit in range(ERR_UNITS):
            if not (valid >> unit) & 1:
                continue
            bits = text[len(text) - (unit + 1) * ERR_W:len(text) - unit * ERR_W]
            if "x" in bits or "z" in bits:
                self.errors.error(f"X on the error event of unit {unit}: {bits}")
                bits = bits.replace("x", "0").replace("z", "0")
            event = int(bits, 2)
            self.note(f"ERR{unit}", ErrEvent.unpack(event))
            self.errlog.observe(unit, event, cycle)

    def _rx_state(self, link, reqs, index):
        from .link import link_state
        return link_state((reqs >> index) & 1, link.rx_ack)

    def _sent_to_hn(self, port, key, flit, cycle):
        if key == "rsp" and flit.opcode == Rsp.COMP_ACK:
            self.last_completion = cycle
        elif key == "req" and flit.opcode:
            self.req_sent_cycle[port] = cycle
            self.events["req"] += 1
            self.rn[port].req_at_port(flit, cycle)

    # -------------------------------------------------------------------------
    # Register writes that change the checks
    # -------------------------------------------------------------------------

    def register_written(self, addr, data, strb):
        """A write whose access phase the last rising edge sampled.

        A new QOS_HIGH_MIN classifies REQ flits valid from the next cycle on."""
        if self.regs is None or addr != self.regs.offset("QOS_CTRL"):
            return
        h = self.regs.h
        shift = h["KH_QOS_HIGH_MIN_SHIFT"]
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        word = ((self.qos_threshold.current << shift) & ~lanes) | (data & lanes)
        value = (word >> shift) & h["KH_QOS_HIGH_MIN_MASK"]
        if value != self.qos_threshold.current:
            self.qos_threshold.set(self.sampled_cycle + 1, value)

    # -------------------------------------------------------------------------
    # Scoreboard hooks called by the partner models
    # -------------------------------------------------------------------------

    def request_sent(self, node, txn):
        self.model.request_sent((node.port, txn.uid), txn.op, txn.line, txn.sent_cycle, txn.txn_id)
        if txn.write_data is not None or txn.op in (Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL,
                                                    Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL):
            self.inflight_writes.add(txn.line)

    def atomic_data_sent(self, node, txn, data, be, poison):
        def compute(initial, initial_poison):
            return new_line(txn.op, txn.amo_op, txn.addr, txn.size, txn.endian, initial, initial_poison,
                            data, poison)

        # InitialData that arrives with DERR is poisoned in every chunk (section 3.6)
        poisons = (None, 0xFF) if self.memory_errors(txn.line)[0] == Err.DERR \
            else (None,)
        self.oracle.add_pending_atomic(txn.line, (node.port, txn.uid), compute,
                                       f"{node.name()} {txn.op.name}", poisons)

    def atomic_returned(self, node, txn, data, poison, cycle):
        if txn.resp_err != Err.OK:
            return
        self.oracle.atomic_returned(txn.line, (node.port, txn.uid), data, poison, txn.sent_cycle, cycle,
                                    f"{node.name()} {txn.op.name}")

    def txn_finished(self, node, txn):
        self.inflight_writes.discard(txn.line)
        if txn.bad:
            self.events["bad"] += 1

    def txn_aborted(self, node, txn):
        pass

    def snoop_seen(self, rnf, flit, outcome, cycle):
        if not rnf.connected:
            if rnf.syscoack and not rnf.syscoreq:
                pass  # draining: snoops sent or queued before SYSCOREQ fell
            elif flit.txn_id < self.num_trk or rnf.left_cycle is not None:
                self.errors.error(f"RN-F {rnf.port} snooped while not connected ({flit})")
        if flit.opcode in (Snp.ONCE_FWD, Snp.NOT_SHARED_DIRTY_FWD, Snp.UNIQUE_FWD):
            self.events["fwd_snoop"] += 1
            if outcome.get("fwded"):
                self.events["fwd_made"] += 1
        self.model.snoop_seen(rnf.port, flit, outcome, cycle)

    # -------------------------------------------------------------------------
    # Coherency disconnect
    # -------------------------------------------------------------------------

    def disconnect_node(self, port):
        self.disconnect.add(port)
        self.rnf[port].leave()

    def reconnect_node(self, port):
        self.disconnect.discard(port)
        self.rnf[port].rejoin()

    def node_leaving(self, rnf, cycle):
        """SYSCOREQ falls: the node's presence bits no longer count."""
        self.log.info(f"[{cycle}] RN-F {rnf.port} lowers SYSCOREQ")
        self.sysco_log.append((cycle, rnf.port, "req_low"))
        self.model.leave(rnf.port, cycle)

    def node_left(self, rnf, cycle):
        """SYSCOACK falls after SYSCOREQ: every snoop sent to the node must have been answered."""
        self.sysco_log.append((cycle, rnf.port, "ack_low"))
        link = self.rn_links[rnf.port]
        waiting = [flit for _, flit in link.tx["rsp"].queue if flit.opcode in (Rsp.SNP_RESP, Rsp.SNP_RESP_FWDED)]
        waiting += [flit for _, flit in link.tx["dat"].queue if flit.opcode == Dat.SNP_RESP_DATA]
        if waiting:
            self.errors.error(f"SYSCOACK of RN-F {rnf.port} fell with {len(waiting)} snoop answer(s) not yet sent")

    def node_joined(self, rnf, cycle):
        self.sysco_log.append((cycle, rnf.port, "ack_high"))
        self.model.join(rnf.port)

    def mem_read_seen(self, sn, line, cycle):
        pass

    def mem_written(self, sn, line, data, poison, cycle, be):
        before = len(self.oracle.history(line).entries)
        self.oracle.memory_written(line, data, poison, cycle, f"SN-F {sn}", be)
        if len(self.oracle.history(line).entries) != before:
            self.line_changed(line)

    def dirty_discarded(self, line, cycle):
        """A snoop dropped dirty data, so the line reverts to memory."""
        data, poison = self.sn[self.sn_of(line)].line_value(line)
        self.oracle.store(line, data, poison, cycle)
        hist = self.oracle.history(line)
        hist.mem_index = len(hist.entries) - 1

    def memory_errors(self, line):
        """RespErr the SN-F gives on a read and on a write of line."""
        sn = self.sn[self.sn_of(line)]
        return sn.read_err.get(line, Err.OK), sn.write_err.get(line, Err.OK)

    def want_connected(self, rnf):
        return self.connect_all and rnf.port not in self.disconnect

    def line_changed(self, line):
        holders = []
        unique = 0
        for rnf in self.rnf:
            entry = rnf.cache.get(line)
            if entry is None:
                continue
            holders.append(rnf.port)
            if entry.state in (CState.UC, CState.UD):
                unique += 1
            self.oracle.check_holder(line, entry.data, entry.poison, f"RN-F {rnf.port}")
        if unique > 1 or (unique == 1 and len(holders) > 1):
            states = {r.port: r.state_of(line).name for r in self.rnf if line in r.cache}
            self.errors.error(f"line {line:#x} held unique alongside other copies: {states}")

    # -------------------------------------------------------------------------
    # Waiting and the end of a test
    # -------------------------------------------------------------------------

    def busy(self):
        if any(node.workload is not None and getattr(node.workload, "remaining", 0) > 0 for node in self.rn):
            return True
        return any(node.busy() for node in self.rn) or any(not sn.idle() for sn in self.sn) or \
            any(not link.tx_idle() for link in self.rn_links + self.sn_links)

    def describe_busy(self):
        parts = []
        for node in self.rn:
            if node.outstanding:
                txns = list(node.outstanding.values())[:3]
                held = " ".join(f"{key}={ch.granted}" for key, ch in self.rn_links[node.port].rx.items())
                parts.append(f"port {node.port}: {len(node.outstanding)} outstanding {txns}, "
                             f"credits held by the home node {held}")
            elif node.queue:
                parts.append(f"port {node.port}: {len(node.queue)} queued")
        for sn in self.sn:
            if sn.slots:
                parts.append(f"SN-F {sn.index}: {len(sn.slots)} slots busy")
        return "; ".join(parts) or "links"

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.errors.error(f"timed out after {limit} cycles waiting for {what} ({self.describe_busy()})")
                self.errors.check()
            if self.errors.messages:
                self.errors.check()
            await FallingEdge(self.dut.i_clk)

    async def drain(self, limit=20000):
        await self.wait_for(lambda: not self.busy(), limit, "every transaction to finish")

    async def settle(self, limit=2000, quiet=40):
        """Wait until memory writes have landed and the SN-F ports are quiet."""
        state = {"since": self.cycle}

        def quiet_enough():
            if self.busy() or not all(sn.idle() for sn in self.sn):
                state["since"] = self.cycle
            return self.cycle - state["since"] >= quiet

        await self.wait_for(quiet_enough, limit, "SN-F writes to land")

    async def finish(self, limit=20000, idle_check=True):
        """Drain, then check idle gating, quiet ports, the model and memory."""
        await self.drain(limit)
        if idle_check:
            await self.check_idle()
        self.model.flush()
        for line in self.oracle.pending_writes:
            if self.oracle.unwritten(line) and not self.oracle.history(line).unknown:
                self.errors.error(f"write data to line {line:#x} never reached memory")
        self.check_memory()
        self.errlog.check()
        self.errors.check()

    async def check_idle(self, quiet=64):
        start = self.cycle
        # The requesters can be done while the home node still owes a memory
        # write (an AtomicStore's NewData after its early Comp), and that
        # write's SN-F Comp is the last completion. The write data lands at
        # the SN-F before that Comp is sent, so the window starts once every
        # write has landed and the SN-F ports and links are quiet again, from
        # the latest completion.
        await self.wait_for(lambda: not self._writes_owed() and not self.busy()
                            and self.cycle >= self.last_completion + IDLE_WINDOW,
                            IDLE_WINDOW + 2000, "idle window")
        late = self.cycle - self.last_completion
        if self.enables_any:
            self.errors.error(f"clock enables still high {late} cycles after the last completion "
                              f"({self._enables_text()})")
        flits_before = self._flit_count()
        for _ in range(quiet):
            await FallingEdge(self.dut.i_clk)
            if self.enables_any:
                self.errors.error(f"clock enable high while idle, {self.cycle - self.last_completion} "
                                  f"cycles after the last completion ({self._enables_text()})")
                break
        if self._flit_count() != flits_before or self.busy():
            self.errors.error("home node sent a flit after every transaction had finished")
        del start

    def _enables_text(self):
        # Read on a failure only, from the nets of interface specification section 13.1
        parts = []
        for name in ("cg_en_trk", "cg_en_buf", "cg_en_pipe"):
            value, has_x = read_int(getattr(self.dut.u_dut, name))
            parts.append(f"{name}={value:#x}{' with X' if has_x else ''}")
        return " ".join(parts)

    def _writes_owed(self):
        return any(self.oracle.unwritten(line) and not self.oracle.history(line).unknown
                   for line in self.oracle.pending_writes)

    def _flit_count(self):
        total = 0
        for link in self.rn_links + self.sn_links:
            total += sum(ch.received for ch in link.rx.values())
        return total

    def check_memory(self):
        for line, hist in self.oracle.lines.items():
            if any(line in r.cache and r.cache[line].state == CState.UD for r in self.rnf):
                continue
            data, poison = self.sn[self.sn_of(line)].line_value(line)
            self.oracle.check_memory_final(line, data, poison, f"SN-F {self.sn_of(line)}")

    @staticmethod
    def sn_of(line):
        return (line ^ (line >> 8)) & 1

    # -------------------------------------------------------------------------
    # Conveniences for tests
    # -------------------------------------------------------------------------

    def set_backpressure(self, send=0.0, credit=0.0, credit_limit=15, ports=None):
        for index, bp in enumerate(self.bp):
            if ports is None or index in ports:
                bp.send_stall = send
                bp.credit_stall = credit
                bp.credit_limit = credit_limit

    async def wait_connected(self, limit=2000):
        await self.wait_for(lambda: all(r.connected for r in self.rnf if self.want_connected(r)),
                            limit, "every RN-F to connect")

    async def op(self, port, opcode, line, limit=5000, **options):
        """Run one request from RN port to line and return it when done."""
        from .nodes import Txn
        offset = options.pop("offset", 0)
        txn = Txn(opcode, (line << 6) | offset, **options)
        return await self.run_txn(self.rn[port], txn, limit)

    async def make_state(self, port, line, state):
        """Bring RN-F port's copy of line to state through requests."""
        rnf = self.rnf[port]
        if state == CState.UD:
            await self.op(port, Req.READ_UNIQUE, line)
            assert rnf.store(line, self.cycle), f"RN-F {port} could not store to line {line:#x}"
        elif state == CState.UC:
            txn = await self.op(port, Req.READ_SHARED, line)
            assert txn.resp_state == CState.UC, f"ReadShared of an uncached line got {txn.resp_state.name}"
        elif state == CState.SC:
            await self.op(port, Req.READ_SHARED, line)
        assert rnf.state_of(line) == state, \
            f"RN-F {port} holds line {line:#x} in {rnf.state_of(line).name}, wanted {state.name}"

    def snoops_to(self, port, line, since=0):
        return [entry[1] for entry in self.rnf[port].snoop_log if entry[2] == line and entry[0] >= since]

    # SF RAM injection: kind 0 flips, 1 sticks at 0, 2 sticks at 1, 3 releases
    FLIP, STUCK0, STUCK1, RELEASE = range(4)

    def sf_place(self, line):
        """Bank, row and way width of a line's SF row."""
        rows = self.sf_sets // 4
        return line & 3, (line >> 2) % rows, 43 if self.sf_sets == 2048 else 46

    async def sf_inject(self, kind, bank, macro, row, bit):
        dut = self.dut
        dut.i_tb_sf_kind.value = kind
        dut.i_tb_sf_bank.value = bank
        dut.i_tb_sf_macro.value = macro
        dut.i_tb_sf_row.value = row
        dut.i_tb_sf_bit.value = bit
        dut.i_tb_sf_inject.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_tb_sf_inject.value = 0

    async def sf_inject_entry_bits(self, kind, line, entry_bits):
        """Apply kind to the given entry bits of every way in the line's set."""
        bank, row, width = self.sf_place(line)
        for macro in range(4):
            for position in range(4):
                for bit in entry_bits:
                    await self.sf_inject(kind, bank, macro, row, position * width + bit)

    async def wait_events(self, entries, limit=300):
        """Wait until every given error expectation is met."""
        entries = [entries] if not isinstance(entries, (list, tuple)) else entries
        await self.wait_for(lambda: all(entry.met for entry in entries), limit,
                            f"error events {entries}")

    async def run_txn(self, node, txn, limit=5000):
        node.submit(txn)
        await self.wait_for(lambda: txn.done, limit, f"{txn} on port {node.port}")
        return txn


# -----------------------------------------------------------------------------
# pyuvm wrappers
# -----------------------------------------------------------------------------

class KhEnv(uvm_env):
    def build_phase(self):
        self.bench = None

    def attach(self, dut, seed):
        self.bench = KhBench(dut, seed, self.logger)
        return self.bench


class KhTest(uvm_test):
    """Base test: start the bench, run the body, check at the end."""

    seed = 1

    def build_phase(self):
        self.env = KhEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        # SEED of the Makefile moves every test to other stimulus, and SEED 1
        # keeps each test's own seed
        seed_offset = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1
        bench = self.env.attach(dut, self.seed + 1000 * seed_offset)
        self.bench = bench
        await bench.start()
        await bench.wait_connected()
        await self.body(bench)
        await bench.finish()
        self.drop_objection()

    async def body(self, bench):
        raise NotImplementedError
