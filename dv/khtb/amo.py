# =============================================================================
# amo.py  Reference results of atomic operations
# =============================================================================

import os
from enum import IntEnum

from .flits import Req

# Real atomics in the random and mixed workloads. With KH_ATOMICS=0 the mixed
# trace sends its atomics as the bad requests of a design without the atomic
# unit, and the random workloads send none.
ATOMIC_WORKLOADS = os.environ.get("KH_ATOMICS", "1") == "1"

LINE_BYTES = 64


class Amo(IntEnum):
    ADD = 0
    CLR = 1
    EOR = 2
    SET = 3
    SMAX = 4
    SMIN = 5
    UMAX = 6
    UMIN = 7


# Legal sizes per opcode (section 5.1)
SIZES = {
    Req.ATOMIC_STORE: range(0, 4),
    Req.ATOMIC_LOAD: range(0, 4),
    Req.ATOMIC_SWAP: range(0, 6),
    Req.ATOMIC_COMPARE: range(1, 6),
}


def operand_window(op, addr, size):
    """Line offset and length of the TxnData bytes, and of the memory bytes changed."""
    offset = addr & 63
    if op == Req.ATOMIC_COMPARE:
        length = 1 << size
        half = length >> 1
        window = offset & ~(length - 1)
        return (window, length), (offset, half)
    return (offset, 1 << size), (offset, 1 << size)


def txn_be(op, addr, size):
    (start, length), _ = operand_window(op, addr, size)
    return ((1 << length) - 1) << start


def _field(line, start, length):
    return (line >> (8 * start)) & ((1 << (8 * length)) - 1)


def _put(line, start, length, value):
    mask = ((1 << (8 * length)) - 1) << (8 * start)
    return (line & ~mask) | ((value << (8 * start)) & mask)


def _swap_bytes(value, length):
    return int.from_bytes(value.to_bytes(length, "little"), "big")


def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def alu(amo_op, memory, operand, length):
    """New value of an integer of length bytes from memory value M and operand T."""
    bits = 8 * length
    top = (1 << bits) - 1
    if amo_op == Amo.ADD:
        return (memory + operand) & top
    if amo_op == Amo.CLR:
        return memory & ~operand & top
    if amo_op == Amo.EOR:
        return memory ^ operand
    if amo_op == Amo.SET:
        return memory | operand
    if amo_op == Amo.SMAX:
        return memory if _signed(memory, bits) >= _signed(operand, bits) else operand
    if amo_op == Amo.SMIN:
        return memory if _signed(memory, bits) <= _signed(operand, bits) else operand
    if amo_op == Amo.UMAX:
        return max(memory, operand)
    if amo_op == Amo.UMIN:
        return min(memory, operand)
    raise ValueError(f"amo_op {amo_op}")


def _chunks(start, length):
    out = 0
    for byte in range(start, start + length):
        out |= 1 << (byte // 8)
    return out


def new_line(op, amo_op, addr, size, endian, initial, initial_poison, txn_data, txn_poison):
    """NewData and its poison from InitialData and TxnData (section 6.10)."""
    (txn_start, txn_length), (start, length) = operand_window(op, addr, size)
    memory = _field(initial, start, length)
    if op == Req.ATOMIC_COMPARE:
        half = length
        window = txn_start
        compare_start = start
        swap_start = window + half if start == window else window
        compare = _field(txn_data, compare_start, half)
        swap = _field(txn_data, swap_start, half)
        data = _put(initial, start, half, swap) if memory == compare else initial
    elif op == Req.ATOMIC_SWAP:
        data = _put(initial, start, length, _field(txn_data, start, length))
    else:
        operand = _field(txn_data, start, length)
        if endian:
            memory = _swap_bytes(memory, length)
            operand = _swap_bytes(operand, length)
        value = alu(amo_op, memory, operand, length)
        if endian:
            value = _swap_bytes(value, length)
        data = _put(initial, start, length, value)
    poison = initial_poison
    if initial_poison & _chunks(start, length) or txn_poison & _chunks(txn_start, txn_length):
        poison |= _chunks(start, length)
    return data, poison


def legal_offsets(op, size):
    """Offsets in a line at which an atomic of this size may be placed."""
    align = 1 << (size - 1 if op == Req.ATOMIC_COMPARE else size)
    length = 1 << size
    if op == Req.ATOMIC_COMPARE:
        return list(range(0, LINE_BYTES, align))
    return list(range(0, LINE_BYTES - length + 1, align))


def returns_data(op):
    return op != Req.ATOMIC_STORE
