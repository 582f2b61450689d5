# =============================================================================
# regs.py  Register model read from the software header and the map table
# =============================================================================

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "kh_hnf_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

NUM_RN_PORTS = 12
NUM_RNF_PORTS = 8
SF_DAMAGED_BANKS = 4


# -----------------------------------------------------------------------------
# Header symbols
# -----------------------------------------------------------------------------

def _c_to_python(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    text = re.sub(r"\(uint32_t\)", "", text)
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
    return text.strip()


def parse_access(path=HEADER):
    """Access type written after each register offset of the header."""
    access = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+KH_(\w+?)(\(\w+\))?\s+.*/\*\s*(RO|RW|W1C|WC)\s*\*/", line.strip())
        if match:
            access[match.group(1)] = match.group(3)
    return access


def parse_header(path=HEADER, reduced=False):
    """Every #define of the header as an int or a function of its arguments."""
    symbols = {}
    active = [True]
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if line.startswith("#ifdef"):
            active.append(active[-1] and (line.split()[1] == "KH_CFG_REDUCED") == reduced
                          if line.split()[1] == "KH_CFG_REDUCED" else active[-1])
            continue
        if line.startswith("#ifndef"):
            active.append(active[-1])
            continue
        if line.startswith("#else"):
            active[-1] = (not active[-1]) and active[-2]
            continue
        if line.startswith("#endif"):
            active.pop()
            continue
        if not active[-1] or not line.startswith("#define"):
            continue
        match = re.match(r"#define\s+(\w+)(\(([\w,\s]*)\))?\s*(.*)$", line)
        if not match or not match.group(4):
            continue
        name, params, body = match.group(1), match.group(3), _c_to_python(match.group(4))
        if params is not None:
            args = [p.strip() for p in params.split(",") if p.strip()]
            symbols[name] = eval(f"lambda {', '.join(args)}: {body}", {}, dict(symbols))
        else:
            try:
                symbols[name] = eval(body, {}, dict(symbols))
            except (NameError, SyntaxError, TypeError):
                continue
    return symbols


# -----------------------------------------------------------------------------
# Register map table of the specification (offsets, access, reset)
# -----------------------------------------------------------------------------

def parse_map_table(path=SPEC):
    """Rows of the register map: offset text, name, access, full and reduced reset."""
    text = path.read_text().splitlines()
    rows = []
    inside = False
    for line in text:
        if line.startswith("10.2 Register map"):
            inside = True
            continue
        if inside and line.startswith("10.3"):
            break
        if not inside:
            continue
        match = re.match(r"^(0x[0-9A-Fa-f]+(?:\+\d+\w)?)\s+``(\w+)``\s+(RO|RW|W1C|WC)\s+(\S+)(\s+\[(\S+)\])?", line)
        if match:
            full = int(match.group(4).replace("_", ""), 0)
            reduced = int(match.group(6).replace("_", ""), 0) if match.group(6) else full
            rows.append((match.group(1), match.group(2), match.group(3), full, reduced))
    if not rows:
        raise RuntimeError("register map table not found in the specification")
    return rows


# -----------------------------------------------------------------------------
# The model
# -----------------------------------------------------------------------------

class Register:
    def __init__(self, name, offset, access, reset, defined, writable=0, clear_on_write=0):
        self.name = name
        self.offset = offset
        self.access = access
        self.reset = reset
        self.defined = defined
        self.writable = writable
        self.clear_on_write = clear_on_write

    def __repr__(self):
        return f"{self.name}@{self.offset:#05x}"


def _field(h, prefix):
    return h[f"{prefix}_MASK"] << h[f"{prefix}_SHIFT"]


def _layouts(h):
    """Defined bits of every register, from the header's fields."""
    rn_links = 0
    for port in range(NUM_RN_PORTS):
        rn_links |= h["KH_LINK_MASK"] << h["KH_RN_LINK_SHIFT"](port)
    sn_link = 0
    for k in range(2):
        sn_link |= h["KH_LINK_MASK"] << h["KH_SN_RX_LINK_SHIFT"](k)
        sn_link |= h["KH_LINK_MASK"] << h["KH_SN_TX_LINK_SHIFT"](k)
    macros = 0
    for m in range(4):
        macros |= h["KH_PWR_MACRO_MASK"] << h["KH_PWR_MACRO_SHIFT"](m)
    damaged = 0
    for b in range(SF_DAMAGED_BANKS):
        damaged |= h["KH_SF_DAMAGED_USED_MASK"] << h["KH_SF_DAMAGED_USED_SHIFT"](b)
        damaged |= h["KH_SF_DAMAGED_BANK"](b)
    coh = 0
    for shift in ("KH_COH_SYSCOACK_SHIFT", "KH_COH_DISCONNECTING_SHIFT", "KH_COH_SNP_PENDING_SHIFT"):
        coh |= h["KH_COH_RNF_MASK"] << h[shift]
    irq = (h["KH_IRQ_SF_CORR"] | h["KH_IRQ_SF_UNCORR"] | h["KH_IRQ_PROTOCOL"] | h["KH_IRQ_SN_RESP_ERR"]
           | h["KH_IRQ_WAY_DONE"])
    thr = (h["KH_SF_THR_MASK"] << h["KH_SF_THR_LOW_SHIFT"]) | (h["KH_SF_THR_MASK"] << h["KH_SF_THR_HIGH_SHIFT"])
    return {
        "ID": _field(h, "KH_ID_NUM_TRK") | _field(h, "KH_ID_NUM_DBUF") | _field(h, "KH_ID_SF_LOG2")
        | _field(h, "KH_ID_NUM_RNF") | _field(h, "KH_ID_NUM_RNI"),
        "QOS_CTRL": _field(h, "KH_QOS_HIGH_MIN") | _field(h, "KH_QOS_HIGH_RESERVE")
        | _field(h, "KH_QOS_LOW_PERIOD"),
        "SF_WAY_CTRL": (h["KH_SF_WAYS_MASK"] << h["KH_SF_WAYS_SHIFT"]) | h["KH_SF_WAY_AUTO"]
        | h["KH_SF_WAY_OFF_SELECT"],
        "SF_WAY_THR8": thr,
        "SF_WAY_THR4": thr,
        "AMO_BASE_LO": h["KH_AMO_LO_MASK"],
        "AMO_BASE_HI": h["KH_AMO_HI_ADDR_MASK"] | h["KH_AMO_FAR"] | h["KH_AMO_ENABLE"],
        "AMO_MASK_LO": h["KH_AMO_LO_MASK"],
        "AMO_MASK_HI": h["KH_AMO_HI_ADDR_MASK"],
        "OCC_STATUS": _field(h, "KH_OCC_TRK_USED") | _field(h, "KH_OCC_VB_USED") | _field(h, "KH_OCC_DBUF_USED"),
        "SF_STATUS": _field(h, "KH_SF_OCCUPANCY") | _field(h, "KH_SF_STATUS_WAYS") | h["KH_SF_WAY_BUSY"]
        | h["KH_SF_READY"] | h["KH_SF_SWEEP_BUSY"],
        "RN_RX_LINK": rn_links,
        "RN_TX_LINK": rn_links,
        "SN_LINK": sn_link,
        "COH_STATUS": coh,
        "PWR_STATUS": macros | (h["KH_PWR_QSTATE_MASK"] << h["KH_PWR_QSTATE_SHIFT"]),
        "SF_DAMAGED": damaged,
        "ERR_FIRST": _field(h, "KH_ERR_KIND") | _field(h, "KH_ERR_PORT") | h["KH_ERR_VALID"],
        "ERR_ADDR_LO": 0xFFFFFFFF,
        "ERR_ADDR_HI": h["KH_ERR_ADDR_HI_MASK"],
        "ERR_COUNT": 0xFFFFFFFF,
        "CNT_CTRL": h["KH_CNT_ENABLE"] | h["KH_CNT_CLEAR"],
        "IRQ_STATUS": irq,
        "IRQ_ENABLE": irq,
    }


WRITABLE = {
    "QOS_CTRL": "KH_QOS_CTRL_WMASK", "SF_WAY_CTRL": "KH_SF_WAY_CTRL_WMASK",
    "SF_WAY_THR8": "KH_SF_WAY_THR_WMASK", "SF_WAY_THR4": "KH_SF_WAY_THR_WMASK",
    "AMO_BASE_LO": "KH_AMO_LO_MASK", "AMO_MASK_LO": "KH_AMO_LO_MASK",
    "AMO_BASE_HI": "KH_AMO_BASE_HI_WMASK", "AMO_MASK_HI": "KH_AMO_MASK_HI_WMASK",
    "CNT_CTRL": "KH_CNT_CTRL_WMASK", "IRQ_ENABLE": "KH_IRQ_ENABLE_WMASK",
}


class RegisterMap:
    """Offsets, fields, access types, writable bits and resets from the header.

    The map table of the specification is read as well, and every offset,
    access type and reset value on which the two disagree is listed in
    mismatches."""

    def __init__(self, reduced=False):
        self.h = h = parse_header(reduced=reduced)
        self.reduced = reduced
        self.mismatches = []
        layouts = _layouts(h)
        header_access = parse_access()
        table = {name: (offset, access, full, small) for offset, name, access, full, small in parse_map_table()}
        self.registers = []
        for name, (offset_text, access_spec, full, small) in table.items():
            access = header_access.get(name)
            if access != access_spec:
                self.mismatches.append(f"{name}: header access {access}, specification {access_spec}")
                access = access or access_spec
            reset_spec = small if reduced else full
            symbol = f"KH_{name}"
            if name == "ERR_COUNT":
                count, make = h["KH_ERR_KINDS"], h[symbol]
            elif name.startswith("AMO_"):
                count, make = h["KH_AMO_REGIONS"], h[symbol]
            else:
                count, make = 1, None
            reset = h.get(f"{symbol}_RESET", 0)
            if reset != reset_spec:
                self.mismatches.append(f"{name}: header reset {reset:#010x}, specification {reset_spec:#010x}")
            defined = layouts.get(name, 0xFFFFFFFF)
            for index in range(count):
                offset = make(index) if make else h[symbol]
                label = f"{name}[{index}]" if make else name
                base = int(offset_text.split("+")[0], 16)
                step = int(re.sub(r"\D", "", offset_text.split("+")[1])) if "+" in offset_text else 0
                if offset != base + step * index:
                    self.mismatches.append(f"{label}: header offset {offset:#05x}, "
                                           f"specification {base + step * index:#05x}")
                self.registers.append(self._make(label, name, offset, access, reset, defined))
        self.by_name = {reg.name: reg for reg in self.registers}
        self.by_offset = {reg.offset: reg for reg in self.registers}

    def _make(self, label, name, offset, access, reset, defined):
        h = self.h
        writable = 0
        clear = 0
        if access == "RW":
            writable = h[WRITABLE[name]]
            fields = defined & ~h["KH_CNT_CLEAR"] if name == "CNT_CTRL" else defined
            if writable != fields:
                self.mismatches.append(f"{label}: header writable bits {writable:#010x}, "
                                       f"fields {fields:#010x}")
        elif access == "W1C":
            clear = h["KH_ERR_VALID"] if name == "ERR_FIRST" else defined
        elif access == "WC":
            clear = defined
        return Register(label, offset, access, reset, defined, writable, clear)

    def __getitem__(self, name):
        return self.by_name[name]

    def offset(self, name):
        return self.by_name[name].offset

    def field(self, value, prefix):
        return (value >> self.h[f"{prefix}_SHIFT"]) & self.h[f"{prefix}_MASK"]

    def unmapped(self):
        """Word offsets inside the 4 KiB port that hold no register."""
        return [a for a in range(0, 0x1000, 4) if a not in self.by_offset]
