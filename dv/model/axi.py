"""AXI4 request decoding: burst expansion, line split, AxUSER fields and port errors."""

from dataclasses import dataclass, field
from enum import IntEnum

from .config import DATA_BYTES, LINE_SHIFT


class Burst(IntEnum):
    FIXED = 0
    INCR = 1
    WRAP = 2


class Resp(IntEnum):
    OKAY = 0
    EXOKAY = 1
    SLVERR = 2
    DECERR = 3


# Worst-first order used to merge line responses into one BRESP
RESP_RANK = {Resp.OKAY: 0, Resp.EXOKAY: 1, Resp.SLVERR: 2, Resp.DECERR: 3}


def worst(responses):
    return max(responses, key=lambda r: RESP_RANK[Resp(r)])


class Hint(IntEnum):
    NORMAL = 0
    RETAIN = 1
    STREAM = 2
    NO_ALLOCATE = 3


class AtomicOp(IntEnum):
    NONE = 0
    ADD = 1
    SWAP = 2
    CAS = 3
    SMIN = 4
    SMAX = 5
    UMIN = 6
    UMAX = 7
    AND = 8
    OR = 9
    XOR = 10


@dataclass(frozen=True)
class User:
    partition: int = 0
    hint: int = Hint.NORMAL
    stash: bool = False
    atomic: int = 0

    @classmethod
    def decode(cls, value):
        return cls(
            partition=value & 0x3F,
            hint=(value >> 6) & 0x3,
            stash=bool((value >> 8) & 1),
            atomic=(value >> 9) & 0xF,
        )

    def encode(self):
        return (
            (self.partition & 0x3F)
            | ((self.hint & 0x3) << 6)
            | (int(self.stash) << 8)
            | ((self.atomic & 0xF) << 9)
        )


def user(partition=0, hint=Hint.NORMAL, stash=False, atomic=0):
    return User(partition, hint, stash, atomic).encode()


@dataclass
class Beat:
    index: int
    addr: int
    lanes: range

    @property
    def line(self):
        return self.addr >> LINE_SHIFT

    def byte_addrs(self):
        base = self.addr & ~(DATA_BYTES - 1)
        return [base + lane for lane in self.lanes]


@dataclass
class LinePiece:
    """The part of a burst that falls in one 64-byte line."""

    line: int
    beats: list = field(default_factory=list)

    @property
    def addr(self):
        return self.line << LINE_SHIFT


@dataclass
class Request:
    addr: int
    length: int
    size: int
    burst: int
    lock: int = 0
    user: int = 0

    @property
    def beats_count(self):
        return self.length + 1


def expand(addr, length, size, burst):
    """Beats of an INCR or WRAP burst (AXI4 address rules, 64-byte bus)."""
    count = length + 1
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    beats = []
    if burst == Burst.WRAP:
        if addr != aligned or count not in (1, 2, 4, 8, 16):
            raise ValueError("WRAP burst must be aligned and of 1, 2, 4, 8 or 16 beats")
        total = nbytes * count
        lower = addr & ~(total - 1)
        for i in range(count):
            beat_addr = lower + ((addr - lower) + i * nbytes) % total
            lane = beat_addr % DATA_BYTES
            beats.append(Beat(i, beat_addr, range(lane, lane + nbytes)))
        return beats
    for i in range(count):
        if burst == Burst.FIXED:
            beat_addr = addr
            lane_end = aligned % DATA_BYTES + nbytes
        else:
            beat_addr = addr if i == 0 else aligned + i * nbytes
            lane_end = (aligned + i * nbytes) % DATA_BYTES + nbytes
        beats.append(Beat(i, beat_addr, range(beat_addr % DATA_BYTES, lane_end)))
    return beats


def split_lines(beats):
    """Line requests: one per run of consecutive beats in the same line, in beat order."""
    pieces = []
    for beat in beats:
        if not pieces or pieces[-1].line != beat.line:
            pieces.append(LinePiece(beat.line))
        pieces[-1].beats.append(beat)
    return pieces


def byte_mask(beats, line):
    """Mask of the line's bytes that the beats cover."""
    mask = 0
    for beat in beats:
        if beat.line != line:
            continue
        for lane in beat.lanes:
            mask |= 1 << ((beat.addr & ~(DATA_BYTES - 1)) + lane - (line << LINE_SHIFT))
    return mask


def port_error(req, write):
    """The SLVERR a port answers itself, or None when the request reaches a slice."""
    if req.burst == Burst.FIXED:
        return "fixed burst"
    if req.burst not in (Burst.INCR, Burst.WRAP):
        return "reserved burst type"
    if req.length > 3:
        return "more than four beats"
    if req.size > 6:
        return "beat wider than the bus"
    if req.burst == Burst.WRAP and (req.beats_count == 3 or req.addr % (1 << req.size)):
        return "wrap shape"
    if write:
        op = User.decode(req.user).atomic
        if op:
            reason = atomic_error(req, op)
            if reason:
                return reason
    return None


def atomic_size(op, size):
    """Operand bytes of an atomic, or None for a size the operation does not take."""
    if op == AtomicOp.CAS:
        return {3: 4, 4: 8}.get(size)
    return {2: 4, 3: 8}.get(size)


def atomic_error(req, op):
    if op > AtomicOp.XOR:
        return "atomic opcode"
    if req.length != 0:
        return "atomic length"
    if req.burst == Burst.FIXED:
        return "atomic fixed burst"
    if req.lock:
        return "atomic with lock"
    if atomic_size(op, req.size) is None:
        return "atomic size"
    if req.addr % (1 << req.size):
        return "atomic alignment"
    return None


def lines_of(req):
    return sorted({beat.line for beat in expand(req.addr, req.length, req.size, req.burst)})


def within_one_line(req):
    beats = expand(req.addr, req.length, req.size, req.burst)
    return len({beat.line for beat in beats}) == 1
