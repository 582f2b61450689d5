# =============================================================================
# timeline.py  Where a read's tracker time goes
# =============================================================================

from .flits import Dat, Req, Rsp

STAGES = (
    ("alloc_to_sn_req", "Allocation to ReadNoSnp at the SN-F port"),
    ("sn_latency", "ReadNoSnp to the first SN-F data beat"),
    ("data_to_requester", "First SN-F beat to the last CompData beat at the requester"),
    ("comp_ack", "Last CompData beat to CompAck at the home node"),
    ("ack_to_release", "CompAck to the entry's release"),
    ("release_to_alloc", "Release to the entry's next allocation"),
    ("retry_to_grant", "RetryAck to PCrdGrant"),
    ("grant_to_resend", "PCrdGrant to the re-sent request"),
)


class Read:
    __slots__ = ("port", "line", "first_req", "last_req", "sn_req", "slot", "sn_data", "rn_data",
                 "entry", "ack", "alloc", "release")

    def __init__(self, port, line, cycle):
        self.port = port
        self.line = line
        self.first_req = cycle
        self.last_req = cycle
        self.sn_req = None
        self.slot = None
        self.sn_data = None
        self.rn_data = None
        self.entry = None
        self.ack = None
        self.alloc = None
        self.release = None


def mean(values):
    return sum(values) / len(values) if values else float("nan")


class ReadTimeline:
    """Port events of ReadShared requests, and trk_valid of section 13.1 when the net exists.

    Without trk_valid, allocation is taken as the cycle of the speculative
    ReadNoSnp (issued when the entry is allocated) and release as CompAck."""

    def __init__(self, bench):
        self.bench = bench
        self.trk_valid = bench.probe("trk_valid")
        self.by_id = {}
        self.by_line = {}
        self.slots = {}
        self.reads = []
        self.awaiting_ack = {}
        self.retries = {}
        self.grants = {}
        self.retry_to_grant = []
        self.grant_to_resend = []
        self.entry_spans = {}
        self.entry_open = {}
        self.other_uses = {}
        self.last_valid = 0
        self.window = None
        bench.watchers.append(self.flit)
        if self.trk_valid is not None:
            bench.hooks.append(self.sample)

    def start(self, first, last):
        self.window = (first, last)

    def stop(self):
        self.bench.watchers.remove(self.flit)
        if self.trk_valid is not None:
            self.bench.hooks.remove(self.sample)

    # -------------------------------------------------------------------------
    # Event capture
    # -------------------------------------------------------------------------

    def sample(self, cycle):
        value = self.trk_valid.value
        try:
            valid = int(value)
        except ValueError:
            valid = int(str(value).lower().replace("x", "0").replace("z", "0"), 2)
        changed = valid ^ self.last_valid
        while changed:
            low = changed & -changed
            entry = low.bit_length() - 1
            if valid & low:
                self.entry_open[entry] = cycle
            elif entry in self.entry_open:
                self.entry_spans.setdefault(entry, []).append((self.entry_open.pop(entry), cycle))
            changed ^= low
        self.last_valid = valid

    def flit(self, cycle, where, flit):
        kind = type(flit).__name__
        if where.startswith("RN") and where.endswith(">HN"):
            port = int(where[2:-3])
            if kind == "ReqFlit":
                self._request(port, flit, cycle)
            elif kind == "RspFlit" and flit.opcode == Rsp.COMP_ACK:
                read = self.awaiting_ack.pop((port, flit.txn_id), None)
                if read is not None:
                    read.ack = cycle
        elif where.startswith("HN>RN"):
            port = int(where[5:])
            if kind == "RspFlit":
                self._response(port, flit, cycle)
            elif kind == "DatFlit" and flit.opcode == Dat.COMP_DATA:
                read = self.by_id.get((port, flit.txn_id))
                if read is not None:
                    read.rn_data = cycle
                    read.entry = flit.dbid
                    self.awaiting_ack[(port, flit.dbid)] = read
        elif where.startswith("HN>SN") and kind == "ReqFlit" and flit.opcode == Req.READ_NO_SNP:
            read = self.by_line.get(flit.addr >> 6)
            if read is not None and read.sn_req is None:
                read.sn_req = cycle
                read.slot = (where, flit.txn_id)
                self.slots[read.slot] = read
        elif where.startswith("SN") and kind == "DatFlit" and flit.opcode == Dat.COMP_DATA:
            read = self.slots.get((f"HN>SN{where[2:-3]}", flit.txn_id))
            if read is not None and read.sn_data is None:
                read.sn_data = cycle

    def _request(self, port, flit, cycle):
        if not flit.allow_retry:
            pending = self.grants.get(port)
            if pending:
                self.grant_to_resend.append(cycle - pending.pop(0))
        if flit.opcode != Req.READ_SHARED:
            return
        read = self.by_id.get((port, flit.txn_id))
        if read is None or read.line != flit.addr >> 6 or read.rn_data is not None:
            read = Read(port, flit.addr >> 6, cycle)
            self.by_id[(port, flit.txn_id)] = read
            self.by_line[read.line] = read
            self.reads.append(read)
        read.last_req = cycle

    def _response(self, port, flit, cycle):
        if flit.opcode == Rsp.RETRY_ACK:
            self.retries.setdefault(port, []).append(cycle)
        elif flit.opcode == Rsp.PCRD_GRANT:
            pending = self.retries.get(port)
            if pending:
                self.retry_to_grant.append(cycle - pending.pop(0))
            self.grants.setdefault(port, []).append(cycle)
        elif flit.opcode in (Rsp.COMP, Rsp.COMP_DBID_RESP, Rsp.DBID_RESP):
            # The entry served another request (an Evict in the bandwidth stream)
            self.other_uses.setdefault(flit.dbid, []).append(cycle)

    # -------------------------------------------------------------------------
    # Figures
    # -------------------------------------------------------------------------

    def _in_window(self, read):
        first, last = self.window or (0, 1 << 62)
        return read.sn_req is not None and first <= read.sn_req < last

    def figures(self):
        done = [r for r in self.reads if self._in_window(r) and None not in
                (r.sn_data, r.rn_data, r.ack, r.entry)]
        figures = {"reads": len(done), "trk_valid": self.trk_valid is not None}
        if self.trk_valid is not None:
            self._attach_spans(done)
            spanned = [r for r in done if r.alloc is not None]
            figures["alloc_to_sn_req"] = mean([r.sn_req - r.alloc for r in spanned])
            figures["ack_to_release"] = mean([r.release - r.ack for r in spanned])
            first, last = self.window or (0, 1 << 62)
            gaps = []
            for entry, spans in self.entry_spans.items():
                for (_, end), (start, _) in zip(spans, spans[1:]):
                    if first <= start < last:
                        gaps.append(start - end)
            figures["release_to_alloc"] = mean(gaps)
        else:
            figures["alloc_to_sn_req"] = mean([r.sn_req - r.last_req for r in done])
            figures["ack_to_release"] = float("nan")
            figures["release_to_alloc"] = mean(self._port_gaps(done))
        figures["sn_latency"] = mean([r.sn_data - r.sn_req for r in done])
        figures["data_to_requester"] = mean([r.rn_data - r.sn_data for r in done])
        figures["comp_ack"] = mean([r.ack - r.rn_data for r in done])
        figures["retry_to_grant"] = mean(self.retry_to_grant)
        figures["grant_to_resend"] = mean(self.grant_to_resend)
        figures["retries"] = len(self.retry_to_grant)
        return figures

    def _attach_spans(self, reads):
        for read in reads:
            for start, end in self.entry_spans.get(read.entry, []):
                if start <= read.sn_req and end >= read.ack:
                    read.alloc, read.release = start, end
                    break

    def _port_gaps(self, reads):
        """CompAck to the next ReadNoSnp on the same entry, skipping spans that served an Evict."""
        per_entry = {}
        for read in reads:
            per_entry.setdefault(read.entry, []).append(read)
        gaps = []
        for entry, entry_reads in per_entry.items():
            entry_reads.sort(key=lambda r: r.sn_req)
            others = self.other_uses.get(entry, [])
            for before, after in zip(entry_reads, entry_reads[1:]):
                if any(before.ack <= cycle <= after.sn_req for cycle in others):
                    continue
                gaps.append(after.sn_req - before.ack)
        return gaps

    def report(self, figures):
        source = "trk_valid" if figures["trk_valid"] else "port events only (trk_valid absent)"
        lines = [f"read_breakdown source={source} reads={figures['reads']} retries={figures['retries']}"]
        for key, text in STAGES:
            lines.append(f"read_breakdown_{key}={figures[key]:.1f}  {text}")
        return lines
