"""Reference model of the data array, its ECC outcomes and the far-atomic ALU,
written from the slice contract and the atomic encoding."""

from unit.common.secded_ref import Secded

GRANS = 8
MASK64 = (1 << 64) - 1
SECDED = Secded(64)
# Check bits of a granule stored over an uncorrectable error: fresh code XOR a
# fixed even-weight syndrome, so it always decodes as a double error.
POISON = 0x03

ADD, SWAP, CAS, SMIN, SMAX, UMIN, UMAX, AND, OR, XOR = range(1, 11)


def granules(line):
    return [(line >> (64 * g)) & MASK64 for g in range(GRANS)]


def join(grans):
    return sum(v << (64 * g) for g, v in enumerate(grans))


def strb_bytes(strb):
    return [(strb >> b) & 1 for b in range(64)]


def merge_bytes(old, new, strb):
    out = old
    for b in range(64):
        if (strb >> b) & 1:
            out = (out & ~(0xFF << (8 * b))) | (new & (0xFF << (8 * b)))
    return out


def _signed(v, bits):
    return v - (1 << bits) if v >> (bits - 1) else v


def alu(op, old, operand, compare, bits):
    """New memory value from the old value; CAS swaps in `operand` on a match."""
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == ADD:
        return (old + operand) & mask
    if op == SWAP:
        return operand
    if op == CAS:
        return operand if old == (compare & mask) else old
    if op == SMIN:
        return old if _signed(old, bits) <= _signed(operand, bits) else operand
    if op == SMAX:
        return old if _signed(old, bits) >= _signed(operand, bits) else operand
    if op == UMIN:
        return min(old, operand)
    if op == UMAX:
        return max(old, operand)
    if op == AND:
        return old & operand
    if op == OR:
        return old | operand
    if op == XOR:
        return old ^ operand
    raise ValueError(op)


def amo_lanes(op, dw, offset, wdata):
    """(operand bytes, operand, compare) of an atomic from its write data.

    dw selects 64-bit operands.  CAS carries the compare value at the offset
    and the swap value in the next operand-size lanes.
    """
    nbytes = 8 if dw else 4
    beat = wdata.to_bytes(64, "little")
    first = int.from_bytes(beat[offset:offset + nbytes], "little")
    if op == CAS:
        second = int.from_bytes(beat[offset + nbytes:offset + 2 * nbytes], "little")
        return nbytes, second, first
    return nbytes, first, None


def apply_amo(line, op, dw, offset, wdata):
    """(new line, old value, strobes) of an atomic on a line."""
    nbytes, operand, compare = amo_lanes(op, dw, offset, wdata)
    mem = line.to_bytes(64, "little")
    old = int.from_bytes(mem[offset:offset + nbytes], "little")
    new = alu(op, old, operand, compare, nbytes * 8)
    out = bytearray(mem)
    out[offset:offset + nbytes] = new.to_bytes(nbytes, "little")
    strb = ((1 << nbytes) - 1) << offset
    return int.from_bytes(out, "little"), old, strb


class Row:
    """One stored row: eight (data, check) granules as the array holds them."""

    def __init__(self, data=0):
        self.data = granules(data)
        self.check = [SECDED.encode(v) for v in self.data]

    def flip(self, bit):
        """Row bit: 0..511 data (granule bit // 64), 512 + 8 g + j check bit j of granule g."""
        if bit < 512:
            self.data[bit // 64] ^= 1 << (bit % 64)
        else:
            g, j = divmod(bit - 512, 8)
            self.check[g] ^= 1 << j

    def decode(self):
        out, single, double = [], [], []
        for d, c in zip(self.data, self.check):
            v, s, dd, _ = SECDED.decode(d, c)
            out.append(v)
            single.append(s)
            double.append(dd)
        return out, single, double


class DataArray:
    def __init__(self):
        self.rows = {}
        self.inject = None  # (bit0, bit1 or None) for the next row write

    def row(self, set_, way):
        return self.rows.setdefault((set_, way), Row(0))

    def _store(self, set_, way, row):
        if self.inject is not None:
            for bit in self.inject:
                row.flip(bit)
            self.inject = None
        self.rows[(set_, way)] = row

    def write_full(self, set_, way, data):
        self._store(set_, way, Row(data))

    def read(self, set_, way):
        """(data, SLVERR, any single, any double)."""
        data, single, double = self.row(set_, way).decode()
        return join(data), any(double), any(single), any(double)

    def fix(self, set_, way):
        """ECC correction: rewrites correctable granules with good check bits."""
        row = self.row(set_, way)
        data, single, double = row.decode()
        for g in range(8):
            if single[g] and not double[g]:
                row.data[g] = data[g]
                row.check[g] = SECDED.encode(data[g])

    def failing_granules(self, set_, way):
        """Granules with a correctable and with an uncorrectable error."""
        _, single, double = self.row(set_, way).decode()
        return ([g for g in range(8) if single[g] and not double[g]], [g for g in range(8) if double[g]])

    def victim(self, set_, way):
        data, _, double = self.row(set_, way).decode()
        strb = 0
        for g in range(GRANS):
            if not double[g]:
                strb |= 0xFF << (8 * g)
        return join(data), strb

    def partial(self, set_, way, wdata, strb):
        """Partial write; returns its response (True for SLVERR)."""
        old = self.row(set_, way)
        data, _, double = old.decode()
        new = merge_bytes(join(data), wdata, strb)
        row = Row(new)
        err = False
        for g in range(GRANS):
            gs = (strb >> (8 * g)) & 0xFF
            if double[g] and gs != 0xFF:
                row.check[g] ^= POISON
                if gs:
                    err = True
        self._store(set_, way, row)
        return err

    def atomic(self, set_, way, op, dw, offset, wdata):
        """Atomic hit; returns (SLVERR, old value)."""
        old_row = self.row(set_, way)
        data, _, double = old_row.decode()
        g = offset // 8
        if double[g]:
            new = join(data)
            err, old = True, 0
        else:
            new, old, _ = apply_amo(join(data), op, dw, offset, wdata)
            err = False
        row = Row(new)
        for k in range(GRANS):
            if double[k]:
                row.check[k] ^= POISON
        self._store(set_, way, row)
        return err, old
