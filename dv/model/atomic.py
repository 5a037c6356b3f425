"""Far atomic arithmetic on little-endian 32 and 64-bit operands."""

from .axi import AtomicOp


def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def alu(op, old, operand, compare=None, nbytes=8):
    """New memory value of an atomic; CAS takes `operand` as the swap value."""
    bits = nbytes * 8
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == AtomicOp.ADD:
        return (old + operand) & mask
    if op == AtomicOp.SWAP:
        return operand
    if op == AtomicOp.CAS:
        return operand if old == (compare & mask) else old
    if op == AtomicOp.SMIN:
        return old if _signed(old, bits) <= _signed(operand, bits) else operand
    if op == AtomicOp.SMAX:
        return old if _signed(old, bits) >= _signed(operand, bits) else operand
    if op == AtomicOp.UMIN:
        return min(old, operand)
    if op == AtomicOp.UMAX:
        return max(old, operand)
    if op == AtomicOp.AND:
        return old & operand
    if op == AtomicOp.OR:
        return old | operand
    if op == AtomicOp.XOR:
        return old ^ operand
    raise ValueError(f"not an atomic operation: {op}")


def operands(op, addr, size, wdata):
    """Operand bytes, compare value and swap value taken from the W beat lanes.

    Returns (nbytes, operand, compare).  For CAS the compare value sits in the
    lanes at AWADDR and the swap value in the next operand-size lanes.
    """
    lane = addr % 64
    beat = wdata.to_bytes(64, "little") if isinstance(wdata, int) else bytes(wdata)
    if op == AtomicOp.CAS:
        nbytes = (1 << size) // 2
        compare = int.from_bytes(beat[lane:lane + nbytes], "little")
        swap = int.from_bytes(beat[lane + nbytes:lane + 2 * nbytes], "little")
        return nbytes, swap, compare
    nbytes = 1 << size
    return nbytes, int.from_bytes(beat[lane:lane + nbytes], "little"), None
