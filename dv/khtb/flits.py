# =============================================================================
# flits.py  Flit layouts, opcodes and pack/unpack
# =============================================================================

from enum import IntEnum

# -----------------------------------------------------------------------------
# Sizes and node IDs
# -----------------------------------------------------------------------------

NUM_RNF = 8
NUM_RNI = 4
NUM_RN = NUM_RNF + NUM_RNI
NUM_SNF = 2
NODE_HN = 12
NODE_SN_BASE = 13
LINK_CREDITS = 4
LINK_CREDITS_MAX = 15
RN_DAT_CREDITS_MIN = 2
LINE_BYTES = 64
BEAT_BYTES = 32
LINE_MASK = (1 << 512) - 1
BEAT_MASK = (1 << 256) - 1
FULL_BE = (1 << 64) - 1


def sn_port(line):
    return (line ^ (line >> 8)) & 1


def sf_bank(line):
    return line & 3


# -----------------------------------------------------------------------------
# Opcodes and encodings
# -----------------------------------------------------------------------------

class Req(IntEnum):
    LCRD_RETURN = 0
    READ_NO_SNP = 1
    READ_ONCE = 2
    READ_CLEAN = 3
    READ_SHARED = 4
    READ_NOT_SHARED_DIRTY = 5
    READ_UNIQUE = 6
    CLEAN_UNIQUE = 7
    MAKE_UNIQUE = 8
    EVICT = 9
    WRITE_BACK_FULL = 10
    WRITE_CLEAN_FULL = 11
    WRITE_NO_SNP_FULL = 12
    WRITE_NO_SNP_PTL = 13
    WRITE_UNIQUE_FULL = 14
    WRITE_UNIQUE_PTL = 15
    CLEAN_SHARED = 16
    CLEAN_INVALID = 17
    MAKE_INVALID = 18
    ATOMIC_STORE = 19
    ATOMIC_LOAD = 20
    ATOMIC_SWAP = 21
    ATOMIC_COMPARE = 22


class Rsp(IntEnum):
    LCRD_RETURN = 0
    COMP_ACK = 1
    SNP_RESP = 2
    SNP_RESP_FWDED = 3
    RETRY_ACK = 4
    COMP = 5
    DBID_RESP = 6
    COMP_DBID_RESP = 7
    PCRD_GRANT = 8
    READ_RECEIPT = 9


class Snp(IntEnum):
    LCRD_RETURN = 0
    ONCE = 1
    CLEAN = 2
    SHARED = 3
    NOT_SHARED_DIRTY = 4
    UNIQUE = 5
    CLEAN_SHARED = 6
    CLEAN_INVALID = 7
    MAKE_INVALID = 8
    ONCE_FWD = 9
    NOT_SHARED_DIRTY_FWD = 10
    UNIQUE_FWD = 11


class Dat(IntEnum):
    LCRD_RETURN = 0
    COMP_DATA = 1
    SNP_RESP_DATA = 2
    SNP_RESP_DATA_FWDED = 3
    CB_WR_DATA = 4
    NCB_WR_DATA = 5


class CState(IntEnum):
    I = 0
    SC = 1
    UC = 2
    UD = 3


class Err(IntEnum):
    OK = 0
    EXOK = 1
    DERR = 2
    NDERR = 3


class ErrKind(IntEnum):
    SF_CORRECTED = 0
    SF_UNCORRECTED = 1
    NO_CREDIT = 2
    SRC_ID = 3
    BAD_REQ = 4
    NO_PCRD = 5
    NO_COMP_ACK = 6
    STRAY_RSP = 7
    STRAY_DAT = 8
    SN_RESP = 9


READS = {Req.READ_NO_SNP, Req.READ_ONCE, Req.READ_CLEAN, Req.READ_SHARED,
         Req.READ_NOT_SHARED_DIRTY, Req.READ_UNIQUE}
SHARED_READS = {Req.READ_CLEAN, Req.READ_SHARED, Req.READ_NOT_SHARED_DIRTY}
COMP_ACK_REQUIRED = SHARED_READS | {Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE}
COPYBACKS = {Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL}
NCB_WRITES = {Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL,
              Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL}
NON_SNOOPABLE = {Req.READ_NO_SNP, Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL}
ATOMICS = {Req.ATOMIC_STORE, Req.ATOMIC_LOAD, Req.ATOMIC_SWAP, Req.ATOMIC_COMPARE}
RNI_OPS = {Req.READ_NO_SNP, Req.READ_ONCE, Req.WRITE_NO_SNP_FULL, Req.WRITE_NO_SNP_PTL,
           Req.WRITE_UNIQUE_FULL, Req.WRITE_UNIQUE_PTL, Req.CLEAN_SHARED,
           Req.CLEAN_INVALID, Req.MAKE_INVALID} | ATOMICS
FULL_LINE_OPS = {Req.READ_CLEAN, Req.READ_SHARED, Req.READ_NOT_SHARED_DIRTY,
                 Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE, Req.EVICT,
                 Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL, Req.WRITE_NO_SNP_FULL,
                 Req.WRITE_UNIQUE_FULL, Req.CLEAN_SHARED, Req.CLEAN_INVALID,
                 Req.MAKE_INVALID}


# -----------------------------------------------------------------------------
# Layouts, most significant field first
# -----------------------------------------------------------------------------

REQ_FIELDS = (
    ("qos", 4), ("src_id", 4), ("txn_id", 8), ("opcode", 5), ("amo_op", 3),
    ("addr", 44), ("size", 3), ("snoopable", 1), ("mem_attr", 4),
    ("exp_comp_ack", 1), ("allow_retry", 1), ("pcrd_type", 2), ("excl", 1),
    ("lp_id", 3), ("order", 1), ("stream_id", 4), ("endian", 1),
)

RSP_FIELDS = (
    ("src_id", 4), ("tgt_id", 4), ("txn_id", 8), ("opcode", 4), ("dbid", 8),
    ("pass_dirty", 1), ("state", 2), ("fwd_state", 2), ("resp_err", 2),
    ("pcrd_type", 2),
)

SNP_FIELDS = (
    ("src_id", 4), ("txn_id", 8), ("opcode", 4), ("addr", 38), ("fwd_nid", 4),
    ("fwd_txn_id", 8),
)

DAT_FIELDS = (
    ("src_id", 4), ("tgt_id", 4), ("txn_id", 8), ("opcode", 3), ("home_nid", 4),
    ("dbid", 8), ("pass_dirty", 1), ("state", 2), ("resp_err", 2), ("data_id", 1),
    ("be", 32), ("data", 256), ("poison", 4),
)

ERR_FIELDS = (("count", 8), ("kind", 4), ("port", 5), ("addr", 44))


def _layout(fields):
    out = []
    lsb = sum(width for _, width in fields)
    for name, width in fields:
        lsb -= width
        out.append((name, lsb, (1 << width) - 1))
    return tuple(out)


class Flit:
    """Flit fields as attributes; unlisted fields read as zero."""

    LAYOUT = ()
    WIDTH = 0
    OPS = int

    def __init__(self, **fields):
        for name, _, _ in self.LAYOUT:
            setattr(self, name, 0)
        for name, value in fields.items():
            if not hasattr(self, name):
                raise AttributeError(f"{type(self).__name__} has no field {name}")
            setattr(self, name, value)

    def pack(self):
        word = 0
        for name, lsb, mask in self.LAYOUT:
            value = int(getattr(self, name))
            if value & ~mask:
                raise ValueError(f"{type(self).__name__}.{name}={value:#x} too wide")
            word |= value << lsb
        return word

    @classmethod
    def unpack(cls, word):
        flit = cls.__new__(cls)
        for name, lsb, mask in cls.LAYOUT:
            setattr(flit, name, (word >> lsb) & mask)
        return flit

    def copy(self, **changes):
        flit = type(self).unpack(self.pack())
        for name, value in changes.items():
            setattr(flit, name, value)
        return flit

    def op_name(self):
        try:
            return self.OPS(self.opcode).name
        except ValueError:
            return f"op{self.opcode}"

    def __repr__(self):
        parts = [self.op_name()]
        for name, _, _ in self.LAYOUT:
            if name in ("opcode", "kind", "data"):
                continue
            value = getattr(self, name)
            if value:
                parts.append(f"{name}={value:#x}" if name in ("addr", "be") else f"{name}={value}")
        return f"{type(self).__name__}({' '.join(parts)})"


class ReqFlit(Flit):
    LAYOUT = _layout(REQ_FIELDS)
    WIDTH = 90
    OPS = Req

    @property
    def line(self):
        return self.addr >> 6


class RspFlit(Flit):
    LAYOUT = _layout(RSP_FIELDS)
    WIDTH = 37
    OPS = Rsp


class SnpFlit(Flit):
    LAYOUT = _layout(SNP_FIELDS)
    WIDTH = 66
    OPS = Snp


class DatFlit(Flit):
    LAYOUT = _layout(DAT_FIELDS)
    WIDTH = 329
    OPS = Dat


class ErrEvent(Flit):
    """Error event of a unit (kh_err_evt_t), laid out like a flit."""

    LAYOUT = _layout(ERR_FIELDS)
    WIDTH = 61
    OPS = ErrKind

    def op_name(self):
        try:
            return ErrKind(self.kind).name
        except ValueError:
            return f"kind{self.kind}"


for _cls, _fields in ((ReqFlit, REQ_FIELDS), (RspFlit, RSP_FIELDS),
                      (SnpFlit, SNP_FIELDS), (DatFlit, DAT_FIELDS), (ErrEvent, ERR_FIELDS)):
    assert sum(width for _, width in _fields) == _cls.WIDTH


# -----------------------------------------------------------------------------
# Line helpers
# -----------------------------------------------------------------------------

def beat_of(line_data, beat):
    return (line_data >> (256 * beat)) & BEAT_MASK


def beat_be(line_be, beat):
    return (line_be >> (32 * beat)) & 0xFFFFFFFF


def beat_poison(line_poison, beat):
    return (line_poison >> (4 * beat)) & 0xF


def bytes_to_bits(be):
    """Expand a byte-enable mask into a bit mask."""
    mask = 0
    index = 0
    while be:
        if be & 1:
            mask |= 0xFF << (8 * index)
        be >>= 1
        index += 1
    return mask


def merge(old, new, be):
    bits = bytes_to_bits(be)
    return (old & ~bits) | (new & bits)


def chunks_touched(be):
    """Poison chunks (8 bytes) touched by any enabled byte."""
    out = 0
    for chunk in range(8):
        if (be >> (8 * chunk)) & 0xFF:
            out |= 1 << chunk
    return out


def chunks_covered(be):
    """Poison chunks whose eight bytes are all enabled."""
    out = 0
    for chunk in range(8):
        if (be >> (8 * chunk)) & 0xFF == 0xFF:
            out |= 1 << chunk
    return out


def ptl_be(addr, size):
    """Line byte enables of a partial access."""
    offset = addr & 63
    return ((1 << (1 << size)) - 1) << offset
