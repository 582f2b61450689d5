# =============================================================================
# amo_ref.py  Atomic results as the interface specification defines them
# =============================================================================
"""NewData of one atomic from InitialData and TxnData, whole lines."""

STORE, LOAD, SWAP, COMPARE = 19, 20, 21, 22
ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN = range(8)

LINE_BYTES = 64
CHUNK_BYTES = 8

LEGAL_SIZES = {
    STORE: range(0, 4),
    LOAD: range(0, 4),
    SWAP: range(0, 6),
    COMPARE: range(1, 6),
}


def legal_offsets(opcode, size):
    """Addresses in the line allowed for this opcode and size."""
    align = 1 << (size - 1) if opcode == COMPARE else 1 << size
    return range(0, LINE_BYTES, align)


def _signed(value, nbytes):
    top = 1 << (8 * nbytes - 1)
    return value - 2 * top if value & top else value


def _arith(amo_op, mem, opnd, nbytes):
    mask = (1 << (8 * nbytes)) - 1
    if amo_op == ADD:
        return (mem + opnd) & mask
    if amo_op == CLR:
        return mem & ~opnd & mask
    if amo_op == EOR:
        return mem ^ opnd
    if amo_op == SET:
        return mem | opnd
    if amo_op in (SMAX, SMIN):
        larger = _signed(mem, nbytes) >= _signed(opnd, nbytes)
    else:
        larger = mem >= opnd
    if amo_op in (SMAX, UMAX):
        return mem if larger else opnd
    return opnd if larger else mem


def new_data(opcode, amo_op, size, offset, endian, init, txn, init_poison, txn_poison):
    """Return (NewData bytes, NewData poison per 8-byte chunk).

    init and txn are 64-byte lines, the poison lists have eight flags.
    """
    new = bytearray(init)
    if opcode == COMPARE:
        half = 1 << (size - 1)
        base = offset - offset % (1 << size)
        other = base + half if offset == base else base
        written = range(offset, offset + half)
        sent = range(base, base + (1 << size))
        if init[offset:offset + half] == txn[offset:offset + half]:
            new[offset:offset + half] = txn[other:other + half]
    elif opcode == SWAP:
        nbytes = 1 << size
        written = sent = range(offset, offset + nbytes)
        new[offset:offset + nbytes] = txn[offset:offset + nbytes]
    else:
        nbytes = 1 << size
        written = sent = range(offset, offset + nbytes)
        order = "big" if endian else "little"
        mem = int.from_bytes(init[offset:offset + nbytes], order)
        opnd = int.from_bytes(txn[offset:offset + nbytes], order)
        result = _arith(amo_op, mem, opnd, nbytes)
        new[offset:offset + nbytes] = result.to_bytes(nbytes, order)

    poison = list(init_poison)
    hit = any(init_poison[b // CHUNK_BYTES] for b in written) or \
        any(txn_poison[b // CHUNK_BYTES] for b in sent)
    if hit:
        for b in written:
            poison[b // CHUNK_BYTES] = True
    return bytes(new), poison
