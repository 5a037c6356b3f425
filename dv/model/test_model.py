"""Self-tests of the reference model (plain pytest, no simulator)."""

import random

import pytest

from model import (
    LAYOUT,
    SMALL,
    AtomicOp,
    Burst,
    Hint,
    KnConfig,
    LedgerBranches,
    LedgerLimit,
    LedgerRequest,
    LlcModel,
    MemoryPortChecker,
    ModelError,
    Outcome,
    PartitionLedger,
    QuotaChecker,
    Resp,
    expand,
    initial_line,
    port_error,
    split_lines,
    user,
)
from model.atomic import alu
from model.axi import Request, byte_mask

FULL = (1 << 64) - 1
LINE = 64


def line_bytes(value):
    return bytes([value & 0xFF]) * LINE


def as_int(data):
    return int.from_bytes(bytes(data), "little")


def write(m, t, port, axid, addr, data, strb=FULL, length=0, size=6, burst=Burst.INCR,
          lock=0, usr=0):
    """AW and all W beats at cycle t; `data` is one 64-byte image per beat."""
    if isinstance(data, (bytes, bytearray)):
        data = [data]
    strbs = strb if isinstance(strb, list) else [strb] * (length + 1)
    txn = m.aw(port, axid, addr, length, size, burst, lock, usr, time=t)
    for index in range(length + 1):
        m.w(port, as_int(data[index]), strbs[index], index == length, time=t)
    return txn


def read(m, t, port, axid, addr, length=0, size=6, burst=Burst.INCR, lock=0, usr=0):
    return m.ar(port, axid, addr, length, size, burst, lock, usr, time=t)


def beat(m, t, port, axid, data, resp=Resp.OKAY, last=True):
    m.r(port, axid, as_int(data) if not isinstance(data, int) else data, resp, last, time=t)


# Address mapping


def test_slice_hash_two_slices_is_line_parity():
    cfg = LAYOUT
    for line in range(200):
        assert cfg.slice_of(line << 6) == bin(line).count("1") % 2


def test_slice_hash_sixteen_slices_folds_nibbles():
    cfg = KnConfig()
    addr = (0x3 << 6) | (0x5 << 10) | (0x9 << 14) | (1 << 47)
    # PA[47] is line bit 41, which folds onto slice bit 41 mod 4 = 1
    assert cfg.slice_of(addr) == 0x3 ^ 0x5 ^ 0x9 ^ 0x2
    assert cfg.set_of(addr) == (addr >> 6) & 0x7FF
    assert cfg.tag_of(addr) == addr >> 17


def test_lines_in_set_land_in_one_slice_and_set():
    cfg = SMALL
    for slice_index in range(cfg.num_slices):
        lines = cfg.lines_in_set(slice_index, 5, 20)
        assert len(set(lines)) == 20
        for addr in lines:
            assert cfg.slice_of(addr) == slice_index
            assert cfg.set_of(addr) == 5


# Bursts


@pytest.mark.parametrize("size", range(7))
@pytest.mark.parametrize("length", range(4))
def test_incr_aligned_beats_are_contiguous(size, length):
    addr = 0x1000 + (0x40 >> 1)
    addr &= ~((1 << size) - 1)
    beats = expand(addr, length, size, Burst.INCR)
    covered = [a for b in beats for a in b.byte_addrs()]
    assert covered == list(range(addr, addr + (length + 1) * (1 << size)))


def test_incr_unaligned_start_covers_rest_of_first_beat():
    beats = expand(0x1013, 3, 6, Burst.INCR)
    assert beats[0].byte_addrs() == list(range(0x1013, 0x1040))
    assert [b.addr for b in beats[1:]] == [0x1040, 0x1080, 0x10C0]
    assert [p.line for p in split_lines(beats)] == [0x40, 0x41, 0x42, 0x43]


def test_narrow_unaligned_incr():
    beats = expand(0x2005, 2, 2, Burst.INCR)
    assert beats[0].byte_addrs() == [0x2005, 0x2006, 0x2007]
    assert beats[1].byte_addrs() == list(range(0x2008, 0x200C))
    assert beats[2].byte_addrs() == list(range(0x200C, 0x2010))


def test_wrap_four_by_32_splits_into_two_lines_in_beat_order():
    beats = expand(0x1060, 3, 5, Burst.WRAP)
    assert [b.addr for b in beats] == [0x1060, 0x1000, 0x1020, 0x1040]
    pieces = split_lines(beats)
    assert [p.line for p in pieces] == [0x41, 0x40, 0x41]
    assert [[b.index for b in p.beats] for p in pieces] == [[0], [1, 2], [3]]
    assert byte_mask(beats, 0x41) == FULL


def test_wrap_two_by_64_stays_in_128_bytes():
    beats = expand(0x10C0, 1, 6, Burst.WRAP)
    assert [b.addr for b in beats] == [0x10C0, 0x1080]


@pytest.mark.parametrize("size", range(7))
def test_wrap_four_beats_every_size(size):
    nbytes = 1 << size
    addr = 0x4000 + 2 * nbytes
    beats = expand(addr, 3, size, Burst.WRAP)
    addrs = sorted(a for b in beats for a in b.byte_addrs())
    assert addrs == list(range(0x4000, 0x4000 + 4 * nbytes))


def test_wrap_must_be_aligned():
    with pytest.raises(ValueError):
        expand(0x1004, 1, 3, Burst.WRAP)


def test_port_errors():
    assert port_error(Request(0, 0, 6, Burst.FIXED), False)
    assert port_error(Request(0, 4, 6, Burst.INCR), False)
    assert port_error(Request(0, 0, 7, Burst.INCR), False)
    assert port_error(Request(0, 2, 4, Burst.WRAP), False) == "wrap shape"
    assert port_error(Request(8, 1, 4, Burst.WRAP), False) == "wrap shape"
    assert port_error(Request(0x10, 0, 4, Burst.WRAP), False) is None
    assert port_error(Request(0, 3, 6, Burst.INCR), False) is None
    atomic = user(atomic=AtomicOp.ADD)
    assert port_error(Request(0x8, 0, 3, Burst.INCR, 0, atomic), True) is None
    assert port_error(Request(0x4, 0, 3, Burst.INCR, 0, atomic), True) == "atomic alignment"
    assert port_error(Request(0x8, 1, 3, Burst.INCR, 0, atomic), True) == "atomic length"
    assert port_error(Request(0x8, 0, 3, Burst.INCR, 1, atomic), True) == "atomic with lock"
    assert port_error(Request(0x8, 0, 4, Burst.INCR, 0, atomic), True) == "atomic size"
    assert port_error(Request(0x8, 0, 3, Burst.INCR, 0, user(atomic=11)), True) == "atomic opcode"
    cas = user(atomic=AtomicOp.CAS)
    assert port_error(Request(0x10, 0, 4, Burst.INCR, 0, cas), True) is None
    assert port_error(Request(0x10, 0, 2, Burst.INCR, 0, cas), True) == "atomic size"


def test_fixed_read_returns_every_beat_as_zero_slverr():
    m = LlcModel(SMALL)
    read(m, 1, 0, 3, 0x100, length=2, burst=Burst.FIXED)
    for index in range(3):
        beat(m, 5 + index, 0, 3, 0, Resp.SLVERR, last=index == 2)
    m.finish()


def test_long_read_error_data_must_be_zero():
    m = LlcModel(SMALL)
    read(m, 1, 0, 3, 0x100, length=7)
    with pytest.raises(ModelError):
        beat(m, 5, 0, 3, 1, Resp.SLVERR, last=False)


def test_long_write_gets_slverr_and_writes_nothing():
    m = LlcModel(SMALL)
    write(m, 1, 0, 1, 0x200, [line_bytes(7)] * 5, length=4)
    m.b(0, 1, Resp.SLVERR, time=3)
    read(m, 4, 0, 1, 0x200)
    with pytest.raises(ModelError):
        beat(m, 8, 0, 1, line_bytes(7))


# Data and ordering


def test_unwritten_line_reads_initial_pattern():
    m = LlcModel(SMALL, seed=9)
    read(m, 0, 1, 0, 0x4000)
    beat(m, 10, 1, 0, initial_line(9, 0x100))
    m.finish()


def test_read_after_completed_write_must_see_it():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x40, line_bytes(0xAA))
    m.b(0, 1, Resp.OKAY, time=5)
    read(m, 6, 1, 2, 0x40)
    with pytest.raises(ModelError):
        beat(m, 9, 1, 2, initial_line(1, 1))


def test_read_during_write_may_see_old_or_new():
    for value in (initial_line(1, 1), line_bytes(0xAA)):
        m = LlcModel(SMALL)
        write(m, 0, 0, 1, 0x40, line_bytes(0xAA))
        read(m, 1, 1, 2, 0x40)
        beat(m, 4, 1, 2, value)
        m.b(0, 1, Resp.OKAY, time=5)
        m.finish()


def test_overlapping_writes_either_order_then_reads_agree():
    for first, other in ((0x11, 0x22), (0x22, 0x11)):
        m = LlcModel(SMALL)
        write(m, 0, 0, 1, 0x80, line_bytes(0x11))
        write(m, 1, 1, 1, 0x80, line_bytes(0x22))
        m.b(0, 1, Resp.OKAY, time=6)
        m.b(1, 1, Resp.OKAY, time=7)
        read(m, 8, 2, 0, 0x80)
        beat(m, 12, 2, 0, line_bytes(first))
        read(m, 13, 2, 0, 0x80)
        with pytest.raises(ModelError):
            beat(m, 16, 2, 0, line_bytes(other))


def test_one_port_writes_to_a_line_take_effect_in_aw_order():
    m = LlcModel(SMALL)
    write(m, 0, 0, 4, 0x80, line_bytes(0x11))
    write(m, 1, 0, 5, 0x80, line_bytes(0x22))
    m.b(0, 5, Resp.OKAY, time=6)
    m.b(0, 4, Resp.OKAY, time=7)
    read(m, 8, 2, 0, 0x80)
    with pytest.raises(ModelError):
        beat(m, 12, 2, 0, line_bytes(0x11))


def test_strobes_merge_bytes():
    m = LlcModel(SMALL)
    base = initial_line(1, 3)
    write(m, 0, 0, 1, 0xC0, line_bytes(0x5A), strb=0xF0)
    m.b(0, 1, Resp.OKAY, time=4)
    expected = bytearray(base)
    expected[4:8] = b"\x5a" * 4
    read(m, 5, 0, 2, 0xC0)
    beat(m, 9, 0, 2, expected)
    m.finish()


def test_narrow_write_uses_its_lanes_and_read_beats_carry_the_line():
    m = LlcModel(SMALL)
    data = bytearray(64)
    data[0x18:0x20] = bytes(range(1, 9))
    write(m, 0, 0, 1, 0x118, data, size=3, strb=FULL)
    m.b(0, 1, Resp.OKAY, time=4)
    expected = bytearray(initial_line(1, 4))
    expected[0x18:0x20] = bytes(range(1, 9))
    read(m, 5, 0, 2, 0x11C, size=2)
    lanes_only = bytearray(64)
    lanes_only[0x1C:0x20] = bytes([5, 6, 7, 8])
    with pytest.raises(ModelError):
        beat(m, 9, 0, 2, lanes_only)
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x118, data, size=3, strb=FULL)
    m.b(0, 1, Resp.OKAY, time=4)
    read(m, 5, 0, 2, 0x11C, size=2)
    beat(m, 9, 0, 2, expected)
    m.finish()


def test_beats_of_one_line_request_carry_one_image():
    m = LlcModel(SMALL)
    read(m, 0, 0, 2, 0x100, length=1, size=5)
    beat(m, 4, 0, 2, initial_line(1, 4), last=False)
    with pytest.raises(ModelError):
        beat(m, 5, 0, 2, line_bytes(0))


def test_a_read_never_sees_half_a_write():
    m = LlcModel(SMALL)
    old = initial_line(1, 4)
    write(m, 0, 0, 1, 0x100, line_bytes(0x33))
    read(m, 1, 1, 2, 0x100)
    torn = bytearray(old)
    torn[0:32] = b"\x33" * 32
    with pytest.raises(ModelError):
        beat(m, 3, 1, 2, torn)


def test_wrap_write_then_incr_read_across_two_lines():
    m = LlcModel(SMALL)
    images = []
    for index, addr in enumerate([0x1060, 0x1000, 0x1020, 0x1040]):
        image = bytearray(64)
        image[addr % 64:addr % 64 + 32] = bytes([index + 1]) * 32
        images.append(image)
    write(m, 0, 0, 1, 0x1060, images, length=3, size=5, burst=Burst.WRAP)
    m.b(0, 1, Resp.OKAY, time=8)
    read(m, 9, 1, 1, 0x1000, length=1)
    beat(m, 20, 1, 1, bytes([2]) * 32 + bytes([3]) * 32, last=False)
    beat(m, 21, 1, 1, bytes([4]) * 32 + bytes([1]) * 32)
    m.finish()


def test_deferred_check_waits_for_an_unsettled_exclusive_write():
    m = LlcModel(SMALL)
    # The write overlaps the exclusive read, so whether it passes is open.
    read(m, 0, 0, 1, 0x300, lock=1)
    write(m, 3, 0, 1, 0x300, line_bytes(0x77), lock=1)
    beat(m, 4, 0, 1, initial_line(1, 0xC), Resp.EXOKAY)
    read(m, 6, 1, 1, 0x300)
    beat(m, 9, 1, 1, line_bytes(0x77))
    assert m.deferred
    m.b(0, 1, Resp.EXOKAY, time=10)
    assert not m.deferred
    m.finish()


# Response order


def test_b_with_nothing_outstanding_is_an_error():
    m = LlcModel(SMALL)
    with pytest.raises(ModelError):
        m.b(0, 3, Resp.OKAY, time=1)


def test_b_before_last_w_is_an_error():
    m = LlcModel(SMALL)
    m.aw(0, 1, 0x40, 1, 6, Burst.INCR, time=0)
    m.w(0, 0, FULL, False, time=1)
    with pytest.raises(ModelError):
        m.b(0, 1, Resp.OKAY, time=2)


def test_w_accepted_before_its_aw_is_an_error():
    m = LlcModel(SMALL)
    with pytest.raises(ModelError):
        m.w(0, as_int(line_bytes(3)), FULL, True, time=0)


def test_r_bursts_never_interleave():
    m = LlcModel(SMALL)
    read(m, 0, 0, 1, 0x0, length=1)
    read(m, 0, 0, 2, 0x400)
    beat(m, 5, 0, 1, initial_line(1, 0), last=False)
    with pytest.raises(ModelError):
        beat(m, 6, 0, 2, initial_line(1, 0x10))


def test_rlast_must_close_the_burst():
    m = LlcModel(SMALL)
    read(m, 0, 0, 1, 0x0, length=1)
    with pytest.raises(ModelError):
        beat(m, 5, 0, 1, initial_line(1, 0), last=True)


def test_same_id_reads_answer_in_order_and_ids_may_pass():
    m = LlcModel(SMALL)
    read(m, 0, 0, 1, 0x0)
    read(m, 0, 0, 2, 0x400)
    read(m, 1, 0, 1, 0x800)
    beat(m, 5, 0, 2, initial_line(1, 0x10))
    beat(m, 6, 0, 1, initial_line(1, 0))
    with pytest.raises(ModelError):
        beat(m, 7, 0, 1, initial_line(1, 0x10))


def test_unanswered_requests_fail_finish():
    m = LlcModel(SMALL)
    read(m, 0, 0, 1, 0x0)
    with pytest.raises(ModelError):
        m.finish()


# Exclusives


def exclusive_pair(m, t, port, axid, addr, value):
    read(m, t, port, axid, addr, lock=1)
    beat(m, t + 3, port, axid, initial_line(1, addr >> 6), Resp.EXOKAY)
    return write(m, t + 4, port, axid, addr, line_bytes(value), lock=1)


def test_exclusive_pair_must_pass():
    m = LlcModel(SMALL)
    exclusive_pair(m, 0, 0, 5, 0x500, 0x42)
    with pytest.raises(ModelError):
        m.b(0, 5, Resp.OKAY, time=9)


def test_exclusive_write_without_monitor_fails_and_writes_nothing():
    m = LlcModel(SMALL)
    write(m, 0, 0, 5, 0x500, line_bytes(0x42), lock=1)
    m.b(0, 5, Resp.OKAY, time=3)
    read(m, 4, 1, 0, 0x500)
    beat(m, 7, 1, 0, initial_line(1, 0x14))
    m.finish()


def test_write_between_clears_the_monitor():
    m = LlcModel(SMALL)
    read(m, 0, 0, 5, 0x500, lock=1)
    beat(m, 3, 0, 5, initial_line(1, 0x14), Resp.EXOKAY)
    write(m, 4, 1, 0, 0x500, line_bytes(1), strb=1)
    m.b(1, 0, Resp.OKAY, time=6)
    write(m, 7, 0, 5, 0x500, line_bytes(0x42), lock=1)
    with pytest.raises(ModelError):
        m.b(0, 5, Resp.EXOKAY, time=9)


def test_racing_write_allows_either_outcome():
    for resp in (Resp.OKAY, Resp.EXOKAY):
        m = LlcModel(SMALL)
        read(m, 0, 0, 5, 0x500, lock=1)
        beat(m, 3, 0, 5, initial_line(1, 0x14), Resp.EXOKAY)
        write(m, 4, 1, 0, 0x540, line_bytes(1))
        write(m, 4, 1, 1, 0x500, line_bytes(1), strb=1)
        write(m, 5, 0, 5, 0x500, line_bytes(0x42), lock=1)
        m.b(1, 0, Resp.OKAY, time=8)
        m.b(0, 5, resp, time=8)
        m.b(1, 1, Resp.OKAY, time=9)
        m.finish()


def test_exclusive_write_issued_first_may_lose_to_a_later_one():
    # Both pairs hold a monitor on the line. Port 1's write is issued first and
    # could only pass when its data arrived, but the slice applies port 0's
    # partial write first, which clears both monitors. Port 1 then gets OKAY
    # and writes nothing, so a later read sees only port 0's bytes.
    initial = initial_line(1, 0x14)
    expected = bytearray(initial)
    expected[8] = 0x42
    for first in ("later_wins", "earlier_wins"):
        m = LlcModel(SMALL)
        read(m, 0, 1, 6, 0x500, lock=1)
        read(m, 0, 0, 5, 0x500, lock=1)
        beat(m, 3, 1, 6, initial, Resp.EXOKAY)
        beat(m, 3, 0, 5, initial, Resp.EXOKAY)
        write(m, 10, 1, 6, 0x500, line_bytes(0x11), lock=1)
        write(m, 11, 0, 5, 0x500, line_bytes(0x42), strb=1 << 8, lock=1)
        if first == "later_wins":
            m.b(1, 6, Resp.OKAY, time=14)
            m.b(0, 5, Resp.EXOKAY, time=16)
            image = expected
        else:
            m.b(1, 6, Resp.EXOKAY, time=14)
            m.b(0, 5, Resp.OKAY, time=16)
            image = line_bytes(0x11)
        read(m, 20, 1, 0, 0x500)
        beat(m, 23, 1, 0, image)
        m.finish()


def test_later_exclusive_read_of_one_id_replaces_the_monitor():
    # X misses and Z hits while X is still in flight, on one ID in one slice.
    # The read of Z has the later AR, so the pair's monitor ends on Z.
    line_x = SMALL.line_in_slice(1, 0x20000)
    line_z = SMALL.line_in_slice(1, line_x + 64)
    for order in ("z_first", "x_first"):
        m = LlcModel(SMALL)
        read(m, 0, 0, 5, line_x, lock=1)
        read(m, 2, 0, 5, line_z, lock=1)
        beat(m, 90, 0, 5, initial_line(1, line_x >> 6), Resp.EXOKAY)
        beat(m, 91, 0, 5, initial_line(1, line_z >> 6), Resp.EXOKAY)
        if order == "z_first":
            write(m, 95, 0, 5, line_z, line_bytes(0x42), lock=1)
            with pytest.raises(ModelError):
                m.b(0, 5, Resp.OKAY, time=99)
        else:
            write(m, 95, 0, 5, line_x, line_bytes(0x42), lock=1)
            with pytest.raises(ModelError):
                m.b(0, 5, Resp.EXOKAY, time=99)


def test_exclusive_reads_of_one_id_in_flight_leave_the_write_open():
    # A write issued before the later read has returned may be ordered before it.
    line_x = SMALL.line_in_slice(1, 0x20000)
    line_z = SMALL.line_in_slice(1, line_x + 64)
    for resp in (Resp.OKAY, Resp.EXOKAY):
        m = LlcModel(SMALL)
        read(m, 0, 0, 5, line_x, lock=1)
        beat(m, 10, 0, 5, initial_line(1, line_x >> 6), Resp.EXOKAY)
        read(m, 12, 0, 5, line_z, lock=1)
        write(m, 13, 0, 5, line_x, line_bytes(0x42), lock=1)
        beat(m, 20, 0, 5, initial_line(1, line_z >> 6), Resp.EXOKAY)
        m.b(0, 5, resp, time=21)


def test_exclusive_read_gets_exokay_unless_it_spans_lines():
    m = LlcModel(SMALL)
    read(m, 0, 0, 5, 0x500, length=1, size=5, lock=1)
    with pytest.raises(ModelError):
        beat(m, 3, 0, 5, initial_line(1, 0x14), Resp.OKAY, last=False)
    m = LlcModel(SMALL)
    read(m, 0, 0, 5, 0x520, length=1, lock=1)
    beat(m, 3, 0, 5, initial_line(1, 0x14), Resp.OKAY, last=False)
    beat(m, 4, 0, 5, initial_line(1, 0x15), Resp.OKAY)


def test_exclusive_write_across_two_lines_is_okay_and_writes_nothing():
    m = LlcModel(SMALL)
    read(m, 0, 0, 5, 0x520, length=1, lock=1)
    beat(m, 3, 0, 5, initial_line(1, 0x14), last=False)
    beat(m, 4, 0, 5, initial_line(1, 0x15))
    write(m, 5, 0, 5, 0x520, [line_bytes(9)] * 2, length=1, lock=1)
    with pytest.raises(ModelError):
        m.b(0, 5, Resp.EXOKAY, time=8)


def test_monitors_are_per_slice_and_key():
    m = LlcModel(SMALL)
    line_a = SMALL.line_in_slice(0, 0x10000)
    exclusive_pair(m, 0, 0, 5, line_a, 0x42)
    m.b(0, 5, Resp.EXOKAY, time=9)
    # The pair passed and its write cleared the monitor: a second write fails.
    write(m, 10, 0, 5, line_a, line_bytes(0x43), lock=1)
    m.b(0, 5, Resp.OKAY, time=12)
    read(m, 13, 1, 0, line_a)
    beat(m, 15, 1, 0, line_bytes(0x42))
    m.finish()


def test_exclusive_read_with_failed_fill_sets_no_monitor():
    m = LlcModel(SMALL)
    m.inject_read_error(0x500, Resp.SLVERR)
    read(m, 0, 0, 5, 0x500, lock=1)
    beat(m, 90, 0, 5, 0, Resp.SLVERR)
    m.clear_memory_errors()
    write(m, 91, 0, 5, 0x500, line_bytes(0x42), lock=1)
    with pytest.raises(ModelError):
        m.b(0, 5, Resp.EXOKAY, time=95)


def test_exclusive_read_with_failed_fill_then_write_fails():
    m = LlcModel(SMALL)
    m.inject_read_error(0x500, Resp.DECERR)
    read(m, 0, 0, 5, 0x500, lock=1)
    beat(m, 90, 0, 5, 0, Resp.DECERR)
    m.clear_memory_errors()
    write(m, 91, 0, 5, 0x500, line_bytes(0x42), lock=1)
    m.b(0, 5, Resp.OKAY, time=95)
    read(m, 96, 1, 0, 0x500)
    beat(m, 99, 1, 0, initial_line(1, 0x14))
    m.finish()


def test_exclusive_read_refused_for_a_poisoned_line_leaves_the_monitor_open():
    for resp in (Resp.OKAY, Resp.EXOKAY):
        m = LlcModel(SMALL)
        write(m, 0, 0, 1, 0x500, line_bytes(7))
        m.b(0, 1, Resp.OKAY, time=2)
        m.inject_ecc(0x500, 3, bits=2)
        read(m, 3, 0, 5, 0x500, lock=1)
        beat(m, 6, 0, 5, 0, Resp.SLVERR)
        write(m, 7, 0, 5, 0x500, line_bytes(0x42), lock=1)
        m.b(0, 5, resp, time=9)


def test_failed_atomic_clears_no_monitor():
    m = LlcModel(SMALL)
    read(m, 0, 0, 5, 0x500, lock=1)
    beat(m, 3, 0, 5, initial_line(1, 0x14), Resp.EXOKAY)
    m.inject_read_error(0x500, Resp.SLVERR)
    write(m, 4, 1, 2, 0x508, line_bytes(0), size=3, usr=user(atomic=AtomicOp.ADD))
    m.b(1, 2, Resp.SLVERR, buser=0, time=8)
    m.clear_memory_errors()
    write(m, 9, 0, 5, 0x500, line_bytes(0x42), lock=1)
    with pytest.raises(ModelError):
        m.b(0, 5, Resp.OKAY, time=12)


# Atomics


def atomic_beat(addr, nbytes, operand, compare=None):
    image = bytearray(64)
    lane = addr % 64
    if compare is None:
        image[lane:lane + nbytes] = operand.to_bytes(nbytes, "little")
    else:
        image[lane:lane + nbytes] = compare.to_bytes(nbytes, "little")
        image[lane + nbytes:lane + 2 * nbytes] = operand.to_bytes(nbytes, "little")
    return image


def test_alu_operations():
    assert alu(AtomicOp.ADD, 0xFFFFFFFF, 2, nbytes=4) == 1
    assert alu(AtomicOp.SMIN, 0x80000000, 1, nbytes=4) == 0x80000000
    assert alu(AtomicOp.UMIN, 0x80000000, 1, nbytes=4) == 1
    assert alu(AtomicOp.SMAX, 0xFFFFFFFFFFFFFFFF, 0, nbytes=8) == 0
    assert alu(AtomicOp.UMAX, 0xFFFFFFFFFFFFFFFF, 0, nbytes=8) == 0xFFFFFFFFFFFFFFFF
    assert alu(AtomicOp.CAS, 5, 9, compare=5, nbytes=8) == 9
    assert alu(AtomicOp.CAS, 5, 9, compare=4, nbytes=8) == 5
    assert alu(AtomicOp.XOR, 0b1100, 0b1010, nbytes=4) == 0b0110
    assert alu(AtomicOp.SWAP, 3, 7, nbytes=4) == 7


def test_atomic_add_returns_old_value_and_updates_memory():
    m = LlcModel(SMALL)
    addr = 0x608
    write(m, 0, 0, 1, 0x600, line_bytes(0))
    m.b(0, 1, Resp.OKAY, time=3)
    write(m, 4, 1, 2, addr, atomic_beat(addr, 8, 5), size=3, usr=user(atomic=AtomicOp.ADD))
    with pytest.raises(ModelError):
        m.b(1, 2, Resp.OKAY, buser=7, time=8)


def test_atomic_sequence_is_checked_through_reads():
    m = LlcModel(SMALL)
    addr = 0x608
    write(m, 0, 0, 1, 0x600, line_bytes(0))
    m.b(0, 1, Resp.OKAY, time=3)
    addr = 0x610
    write(m, 4, 1, 2, addr, atomic_beat(addr, 8, 5), size=3, usr=user(atomic=AtomicOp.ADD))
    m.b(1, 2, Resp.OKAY, buser=0, time=8)
    write(m, 9, 1, 2, addr, atomic_beat(addr, 8, 3, compare=5), size=4,
          usr=user(atomic=AtomicOp.CAS))
    m.b(1, 2, Resp.OKAY, buser=5, time=12)
    read(m, 13, 0, 0, 0x600)
    expected = bytearray(64)
    expected[16:24] = (3).to_bytes(8, "little")
    beat(m, 16, 0, 0, expected)
    m.finish()


def test_racing_atomics_may_serialize_either_way():
    for first in (0, 1):
        m = LlcModel(SMALL)
        addr = 0x700
        write(m, 0, 0, 1, addr, line_bytes(0))
        m.b(0, 1, Resp.OKAY, time=2)
        write(m, 3, 1, 2, addr, atomic_beat(addr, 4, 1), size=2, usr=user(atomic=AtomicOp.ADD))
        write(m, 3, 2, 2, addr, atomic_beat(addr, 4, 2), size=2, usr=user(atomic=AtomicOp.ADD))
        olds = (0, 1) if first == 0 else (2, 0)
        m.b(1, 2, Resp.OKAY, buser=olds[0], time=6)
        m.b(2, 2, Resp.OKAY, buser=olds[1], time=7)
        read(m, 8, 0, 0, addr, size=2)
        image = bytearray(64)
        image[0:4] = (3).to_bytes(4, "little")
        beat(m, 10, 0, 0, image)
        m.finish()


def test_malformed_atomic_is_slverr_with_zero_buser_and_no_change():
    m = LlcModel(SMALL)
    addr = 0x704
    write(m, 0, 1, 2, addr, atomic_beat(addr, 4, 1), size=3, usr=user(atomic=AtomicOp.ADD))
    with pytest.raises(ModelError):
        m.b(1, 2, Resp.OKAY, buser=0, time=4)
    m = LlcModel(SMALL)
    write(m, 0, 1, 2, addr, atomic_beat(addr, 4, 1), size=3, usr=user(atomic=AtomicOp.ADD))
    m.b(1, 2, Resp.SLVERR, buser=0, time=4)
    read(m, 5, 0, 0, 0x700)
    beat(m, 8, 0, 0, initial_line(1, 0x1C))
    m.finish()


# ECC


def test_double_bit_error_poisons_only_its_line():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x800, line_bytes(1))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_ecc(0x800, 2, bits=2)
    read(m, 5, 0, 1, 0x7C0, length=1)
    beat(m, 9, 0, 1, initial_line(1, 0x1F), Resp.OKAY, last=False)
    with pytest.raises(ModelError):
        beat(m, 10, 0, 1, line_bytes(1), Resp.OKAY)


def test_partial_write_keeps_poison_and_full_granule_write_heals():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x800, line_bytes(1))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_ecc(0x800, 2, bits=2)
    write(m, 4, 0, 1, 0x800, line_bytes(2), strb=0xF << 16)
    with pytest.raises(ModelError):
        m.b(0, 1, Resp.OKAY, time=6)
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x800, line_bytes(1))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_ecc(0x800, 2, bits=2)
    write(m, 4, 0, 1, 0x800, line_bytes(2), strb=0xF << 16)
    m.b(0, 1, Resp.SLVERR, time=6)
    read(m, 7, 0, 1, 0x800)
    beat(m, 9, 0, 1, 0, Resp.SLVERR)
    write(m, 10, 0, 1, 0x800, line_bytes(3), strb=0xFF << 16)
    m.b(0, 1, Resp.OKAY, time=12)
    read(m, 13, 0, 1, 0x800)
    expected = bytearray(line_bytes(1))
    expected[16:24] = b"\x03" * 8
    beat(m, 15, 0, 1, expected)
    m.finish()


def test_single_bit_error_is_invisible():
    m = LlcModel(SMALL)
    m.inject_ecc(0x800, 0, bits=1)
    read(m, 1, 0, 1, 0x800)
    beat(m, 4, 0, 1, initial_line(1, 0x20))
    assert m.corrected == 1


def test_atomic_on_poisoned_granule_is_slverr():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x800, line_bytes(1))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_ecc(0x800, 1, bits=2)
    write(m, 4, 1, 2, 0x808, atomic_beat(0x808, 8, 1), size=3, usr=user(atomic=AtomicOp.ADD))
    m.b(1, 2, Resp.SLVERR, buser=0, time=8)


# Memory errors


def test_fill_error_on_untouched_line_is_certain():
    m = LlcModel(SMALL)
    m.inject_read_error(0x900, Resp.DECERR)
    read(m, 0, 0, 1, 0x900)
    with pytest.raises(ModelError):
        beat(m, 90, 0, 1, initial_line(1, 0x24), Resp.OKAY)


def test_partial_write_with_failed_fill_is_dropped():
    m = LlcModel(SMALL)
    m.inject_read_error(0x900, Resp.SLVERR)
    write(m, 0, 0, 1, 0x900, line_bytes(5), strb=0xFF)
    m.b(0, 1, Resp.SLVERR, time=90)
    m.clear_memory_errors()
    read(m, 91, 0, 1, 0x900)
    with pytest.raises(ModelError):
        beat(m, 190, 0, 1, line_bytes(5))


def test_full_line_write_installs_so_hit_or_error_are_both_allowed():
    for resp in (Resp.OKAY, Resp.SLVERR):
        m = LlcModel(SMALL)
        m.inject_read_error(0x900, Resp.SLVERR)
        write(m, 0, 0, 1, 0x900, line_bytes(5))
        m.b(0, 1, Resp.OKAY, time=3)
        read(m, 4, 0, 1, 0x900)
        beat(m, 9, 0, 1, line_bytes(5) if resp == Resp.OKAY else 0, resp)
        m.finish()


def test_io_partial_write_goes_around_a_failing_line():
    cfg = SMALL
    io = cfg.num_core_ports
    m = LlcModel(cfg)
    m.inject_read_error(0x900, Resp.SLVERR)
    write(m, 0, io, 1, 0x900, line_bytes(5), strb=0xFF)
    m.b(io, 1, Resp.OKAY, time=5)


def test_core_partial_write_may_be_written_around_a_failing_line():
    # A write miss with no allocation candidate is written around and answered OKAY
    for resp in (Resp.OKAY, Resp.DECERR):
        m = LlcModel(SMALL)
        m.inject_read_error(0x900, Resp.DECERR)
        write(m, 0, 0, 1, 0x900, line_bytes(5), strb=0x1)
        m.b(0, 1, resp, time=30)
        m.clear_memory_errors()
        expected = bytearray(initial_line(1, 0x24))
        if resp == Resp.OKAY:
            expected[0] = 5
        read(m, 31, 0, 1, 0x900)
        beat(m, 90, 0, 1, expected)
        m.finish()

        wrong = bytearray(expected)
        wrong[0] = initial_line(1, 0x24)[0] if resp == Resp.OKAY else 5
        read(m, 91, 0, 1, 0x900)
        with pytest.raises(ModelError):
            beat(m, 150, 0, 1, wrong)


def test_atomic_on_a_failing_line_never_in_the_cache_gets_the_error():
    m = LlcModel(SMALL)
    m.inject_read_error(0x900, Resp.DECERR)
    write(m, 0, 0, 1, 0x908, atomic_beat(0x908, 8, 1), size=3, usr=user(atomic=AtomicOp.ADD))
    with pytest.raises(ModelError):
        m.b(0, 1, Resp.OKAY, buser=0, time=30)


def test_write_errors_make_the_line_uncertain():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0xA00, line_bytes(5))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_write_error(0xA00)
    read(m, 4, 0, 1, 0xA00)
    beat(m, 9, 0, 1, initial_line(1, 0x28))


def test_write_error_keeps_what_memory_held_after_older_writes_were_dropped():
    # Two completed writes cover the line, so pruning drops its initial content
    # from the records. A write-back refused afterwards leaves that content in
    # memory, and a miss may read it back.
    for memory in (None, initial_line(1, 0x28)):
        m = LlcModel(SMALL)
        write(m, 0, 0, 1, 0xA00, line_bytes(5))
        m.b(0, 1, Resp.OKAY, time=3)
        write(m, 4, 0, 1, 0xA00, line_bytes(6))
        m.b(0, 1, Resp.OKAY, time=7)
        m.prune()
        m.inject_write_error(0xA00, memory=memory)
        read(m, 10, 0, 1, 0xA00)
        if memory is None:
            with pytest.raises(ModelError):
                beat(m, 14, 0, 1, initial_line(1, 0x28))
        else:
            beat(m, 14, 0, 1, initial_line(1, 0x28))
            m.finish()


def test_tag_error_allows_slverr_and_drops_the_write():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0xA00, line_bytes(5))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_tag_error(0xA00)
    write(m, 4, 0, 1, 0xA00, line_bytes(6))
    m.b(0, 1, Resp.SLVERR, time=8)
    read(m, 9, 0, 1, 0xA00)
    beat(m, 12, 0, 1, 0, Resp.SLVERR)
    m.clear_tag_errors()
    read(m, 13, 0, 1, 0xA00)
    with pytest.raises(ModelError):
        beat(m, 16, 0, 1, 0, Resp.SLVERR)
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0xA00, line_bytes(5))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_tag_error(0xA00)
    write(m, 4, 0, 1, 0xA00, line_bytes(6))
    m.b(0, 1, Resp.SLVERR, time=8)
    m.clear_tag_errors()
    read(m, 9, 0, 1, 0xA00)
    with pytest.raises(ModelError):
        beat(m, 12, 0, 1, line_bytes(6))


# Reset and memory compare


def test_reset_takes_memory_content():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0xB00, line_bytes(5))
    read(m, 1, 1, 1, 0xB00)
    m.reset(lambda addr: line_bytes(9))
    assert m.outstanding() == 0
    read(m, 10, 0, 1, 0xB00)
    beat(m, 12, 0, 1, line_bytes(9))
    m.finish()


def test_memory_compare_after_clean():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0xB00, line_bytes(5), strb=0xFF)
    m.b(0, 1, Resp.OKAY, time=3)
    expected = bytearray(initial_line(1, 0x2C))
    expected[0:8] = b"\x05" * 8
    m.check_memory_line(0xB00, expected)
    assert m.line_value(0xB00) == bytes(expected)
    with pytest.raises(ModelError):
        m.check_memory_line(0xB00, initial_line(1, 0x2C))


# Partition accounting and memory ports


def test_quota_ceiling_follows_a_lowered_quota():
    q = QuotaChecker(SMALL)
    q.occupancy(0, 3, 500)
    q.set_quota(3, 100)
    q.occupancy(0, 3, 400)
    with pytest.raises(ModelError):
        q.occupancy(0, 3, 401)
    q.occupancy(0, 3, 90)
    q.occupancy(0, 3, 100)
    with pytest.raises(ModelError):
        q.occupancy(0, 3, 101)


def test_occupancy_bounded_by_lines_the_partition_touched():
    m = LlcModel(SMALL)
    q = QuotaChecker(SMALL, m)
    addr = SMALL.line_in_slice(1)
    read(m, 0, 0, 1, addr, usr=user(partition=7))
    beat(m, 5, 0, 1, initial_line(1, addr >> 6))
    q.occupancy(1, 7, 1)
    with pytest.raises(ModelError):
        q.occupancy(1, 7, 2)
    q.counters(1, 7, hits=0, misses=1)
    with pytest.raises(ModelError):
        q.counters(1, 7, hits=1, misses=1)


def test_no_allocate_reads_do_not_count_as_installs():
    m = LlcModel(SMALL)
    q = QuotaChecker(SMALL, m)
    addr = SMALL.line_in_slice(1)
    read(m, 0, 0, 1, addr, usr=user(partition=7, hint=Hint.NO_ALLOCATE))
    beat(m, 5, 0, 1, initial_line(1, addr >> 6))
    with pytest.raises(ModelError):
        q.occupancy(1, 7, 1)


def test_memory_port_rules():
    cfg = SMALL
    port = MemoryPortChecker(cfg, 2)
    addr = cfg.line_in_slice(2)
    port.ar(0, addr)
    with pytest.raises(ModelError):
        port.aw(1, addr)
    with pytest.raises(ModelError):
        port.ar(3, cfg.line_in_slice(1))
    with pytest.raises(ModelError):
        port.ar(4, addr + 8)
    port.r(0)
    port.aw(1, addr)
    port.b(1)
    assert port.quiet()



# Stash quotas

CORE, IO = 0, 3
PART_A, PART_B = 5, 9


def stash_ledger():
    """A ledger on SMALL (port 3 is the I/O port) with four lines of partition B in slice 1."""
    ledger = PartitionLedger(SMALL)
    lines = [addr >> 6 for addr in SMALL.lines_in_set(1, 7, 6)]
    for line in lines[:4]:
        assert ledger.write(CORE, line, user(partition=PART_B), full=True) is Outcome.ALLOCATED
    return ledger, lines


def stash(ledger, line, partition=PART_A, full=True):
    return ledger.write(IO, line, user(partition=partition, stash=True), full)


def test_stash_hit_below_line_partition_quota_charges_the_line_partition():
    ledger, lines = stash_ledger()
    ledger.set_partition(PART_A, stash=0)
    ledger.set_partition(PART_B, stash=2)
    assert stash(ledger, lines[0]) is Outcome.HIT
    assert ledger.stashed(lines[0]) and ledger.owner(lines[0]) == PART_B
    assert ledger.counters(1, PART_B) == {"occupancy": 4, "stash_occupancy": 1, "hits": 0, "misses": 4}
    # The stashing partition is at its own stash quota of 0, which a hit does not check
    assert ledger.counters(1, PART_A) == {"occupancy": 0, "stash_occupancy": 0, "hits": 1, "misses": 0}


def test_stash_hit_at_line_partition_quota_is_written_without_the_bit():
    ledger, lines = stash_ledger()
    ledger.set_partition(PART_B, stash=1)
    stash(ledger, lines[0])
    # B is at its stash quota, A has all the room it wants: the bit stays clear
    assert stash(ledger, lines[1]) is Outcome.HIT
    assert not ledger.stashed(lines[1])
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 1
    assert ledger.counters(1, PART_A)["stash_occupancy"] == 0
    assert ledger.counters(1, PART_A)["hits"] == 2


def test_stash_hit_on_a_stashed_line_changes_no_counter():
    ledger, lines = stash_ledger()
    ledger.set_partition(PART_B, stash=1)
    stash(ledger, lines[0])
    ledger.set_partition(PART_A, stash=0)
    ledger.set_partition(PART_B, stash=0)
    before = ledger.counters(1, PART_B)
    assert stash(ledger, lines[0]) is Outcome.HIT
    assert ledger.stashed(lines[0])
    assert ledger.counters(1, PART_B) == before


def test_stash_miss_over_its_own_quota_is_written_around():
    ledger, lines = stash_ledger()
    ledger.set_partition(PART_A, stash=1)
    assert stash(ledger, lines[4], full=False) is Outcome.ALLOCATED
    assert ledger.owner(lines[4]) == PART_A and ledger.stashed(lines[4])
    # B has room, but a miss joins the stash's own partition, which is full
    assert stash(ledger, lines[5]) is Outcome.WRITTEN_AROUND
    assert ledger.owner(lines[5]) is None
    assert ledger.counters(1, PART_A) == {"occupancy": 1, "stash_occupancy": 1, "hits": 0, "misses": 2}


def test_lowered_stash_quota_keeps_bits_until_core_reads_make_room():
    ledger, lines = stash_ledger()
    for line in lines[:3]:
        stash(ledger, line)
    ledger.set_partition(PART_B, stash=1)
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 3
    ledger.read(IO, lines[0], user(partition=PART_B))
    assert ledger.stashed(lines[0]), "an I/O read hit keeps the stash bit"
    ledger.read(CORE, lines[0], user(partition=PART_A))
    ledger.read(CORE, lines[1], user(partition=PART_A))
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 1
    # At the lowered quota nothing is stashed, one more read makes room for one line
    stash(ledger, lines[0])
    assert not ledger.stashed(lines[0])
    ledger.read(CORE, lines[2], user(partition=PART_B))
    stash(ledger, lines[3])
    stash(ledger, lines[1])
    assert ledger.stashed(lines[3]) and not ledger.stashed(lines[1])
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 1


def test_ledger_invalidation_returns_stash_occupancy():
    ledger, lines = stash_ledger()
    stash(ledger, lines[0])
    ledger.invalidate([lines[0], lines[1]])
    assert ledger.counters(1, PART_B)["occupancy"] == 2
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 0


def test_ledger_way_lost_to_a_tag_error_leaves_its_own_partition():
    ledger, lines = stash_ledger()
    stash(ledger, lines[1])
    way = ledger.way_of(lines[1])
    assert ledger.tag_lost(1, SMALL.set_of(lines[1] << 6), way) == lines[1]
    assert ledger.counters(1, PART_B)["occupancy"] == 3
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 0
    assert ledger.counters(1, PART_A) == {"occupancy": 0, "stash_occupancy": 0, "hits": 1, "misses": 0}
    # The next miss of the set takes the freed way
    assert ledger.read(CORE, lines[4], user(partition=PART_A)) is Outcome.ALLOCATED
    assert ledger.way_of(lines[4]) == way


def test_ledger_way_lost_without_a_line_changes_no_counter():
    ledger, lines = stash_ledger()
    ledger.invalidate([lines[0]])
    before = [ledger.counters(1, part) for part in range(64)]
    assert ledger.tag_lost(1, SMALL.set_of(lines[0] << 6), 0) is None
    assert ledger.tag_lost(1, SMALL.set_of(lines[0] << 6), 15) is None
    assert [ledger.counters(1, part) for part in range(64)] == before


def test_ledger_refuses_a_victim_choice_by_rrpv():
    ledger = PartitionLedger(SMALL)
    lines = [addr >> 6 for addr in SMALL.lines_in_set(2, 3, 17)]
    for line in lines[:16]:
        ledger.read(CORE, line, user(partition=1))
    with pytest.raises(LedgerLimit):
        ledger.read(CORE, lines[16], user(partition=1))


def test_ledger_follows_the_victim_rules_at_the_capacity_quota():
    ledger = PartitionLedger(SMALL)
    lines = [addr >> 6 for addr in SMALL.lines_in_set(2, 3, 4)]
    ledger.set_partition(1, capacity=1, mask=0x000E)
    ledger.read(CORE, lines[0], user(partition=1))
    # One own candidate at the quota: it is replaced
    assert ledger.read(CORE, lines[1], user(partition=1)) is Outcome.ALLOCATED
    assert ledger.owner(lines[0]) is None and ledger.counters(2, 1)["occupancy"] == 1
    # Quota 0 with the own line in a way outside the mask: that line goes and nothing is allocated
    ledger.set_partition(1, capacity=0, mask=0x0001)
    assert ledger.read(CORE, lines[2], user(partition=1)) is Outcome.NOT_ALLOCATED
    assert ledger.counters(2, 1)["occupancy"] == 0


def test_model_feeds_the_ledger_from_handshakes():
    m = LlcModel(SMALL)
    m.ledger = PartitionLedger(SMALL)
    m.ledger.set_partition(PART_B, stash=1)
    first, second = SMALL.lines_in_set(1, 9, 2)
    write(m, 0, CORE, 1, first, line_bytes(1), usr=user(partition=PART_B))
    write(m, 0, CORE, 1, second, line_bytes(2), usr=user(partition=PART_B))
    m.b(CORE, 1, Resp.OKAY, time=4)
    m.b(CORE, 1, Resp.OKAY, time=5)
    write(m, 6, IO, 2, first, line_bytes(3), usr=user(partition=PART_A, stash=True))
    write(m, 6, IO, 2, second, line_bytes(4), strb=0xFF, usr=user(partition=PART_A, stash=True))
    m.b(IO, 2, Resp.OKAY, time=9)
    m.b(IO, 2, Resp.OKAY, time=10)
    read(m, 11, CORE, 3, first, usr=user(partition=PART_A))
    beat(m, 20, CORE, 3, line_bytes(3))
    m.finish()
    assert m.ledger.check(1, PART_B, {"occupancy": 2, "stash_occupancy": 0, "hits": 0, "misses": 2})
    assert m.ledger.check(1, PART_A, {"occupancy": 0, "stash_occupancy": 0, "hits": 3, "misses": 0})
    with pytest.raises(ModelError):
        m.ledger.check(1, PART_B, {"occupancy": 2, "stash_occupancy": 1, "hits": 0, "misses": 2})
    with pytest.raises(LedgerLimit):
        write(m, 30, CORE, 1, second, line_bytes(5), lock=1, usr=user(partition=PART_B))


def test_stash_ceiling_follows_a_lowered_stash_quota():
    q = QuotaChecker(SMALL)
    q.set_stash_quota(PART_B, 2)
    q.stash_occupancy(1, PART_B, 2, occupancy=4)
    with pytest.raises(ModelError):
        q.stash_occupancy(1, PART_B, 3)
    q.stash_occupancy(0, PART_B, 2)
    q.set_stash_quota(PART_B, 1)
    q.stash_occupancy(1, PART_B, 2)
    q.stash_occupancy(1, PART_B, 1)
    with pytest.raises(ModelError):
        q.stash_occupancy(1, PART_B, 2)
    with pytest.raises(ModelError):
        q.stash_occupancy(0, PART_B, 1, occupancy=0)


def test_ledger_takes_the_only_candidate_whatever_its_rrpv():
    ledger = PartitionLedger(SMALL)
    lines = [addr >> 6 for addr in SMALL.lines_in_set(2, 3, 3)]
    ledger.read(CORE, lines[0], user(partition=2))
    ledger.set_partition(1, mask=0x0001)
    assert ledger.read(CORE, lines[1], user(partition=1)) is Outcome.ALLOCATED
    assert ledger.owner(lines[0]) is None and ledger.lines[lines[1]].way == 0
    assert ledger.counters(2, 2)["occupancy"] == 0
    # Two valid candidates: the choice needs the RRPVs
    ledger.read(CORE, lines[0], user(partition=2))
    ledger.set_partition(1, mask=0x0003)
    with pytest.raises(LedgerLimit):
        ledger.read(CORE, lines[2], user(partition=1))


def test_ledger_power_down_drops_the_lines_of_the_way():
    ledger, lines = stash_ledger()
    stash(ledger, lines[1])
    ledger.power(0xFFFD)
    assert ledger.owner(lines[1]) is None and ledger.owner(lines[0]) == PART_B
    assert ledger.counters(1, PART_B)["occupancy"] == 3
    assert ledger.counters(1, PART_B)["stash_occupancy"] == 0
    # The next allocation skips the powered-down way
    assert ledger.read(CORE, lines[4], user(partition=PART_B)) is Outcome.ALLOCATED
    assert ledger.lines[lines[4]].way == 4


def branch_request(line, partition, issued, done, port=IO, stash_hint=True):
    usr = user(partition=partition, stash=stash_hint)
    return LedgerRequest(port, line, usr, write=True, full=True, issued=issued, done=done)


def test_ledger_branches_fork_on_a_stash_quota_written_in_flight():
    branches = LedgerBranches(SMALL)
    lines = [addr >> 6 for addr in SMALL.lines_in_set(1, 7, 3)]
    branches.write_entry(PART_B, 0, 2, stash=0)
    for cycle, line in enumerate(lines[:2]):
        branches.apply(branch_request(line, PART_B, 10 + cycle, 12 + cycle, port=CORE, stash_hint=False))
    # A stash of A onto B's line is in flight while B's stash quota is raised to 1
    branches.write_entry(PART_B, 20, 22, stash=1)
    branches.apply(branch_request(lines[0], PART_A, 18, 30))
    assert len(branches.states) == 2 and branches.forks == 1
    # Decided after the write's end: the new quota only
    branches.apply(branch_request(lines[1], PART_A, 23, 40))
    counts = sorted(state.counters(1, PART_B)["stash_occupancy"] for state in branches.states)
    assert counts == [1, 1]
    assert branches.check(1, PART_B, {"occupancy": 2, "stash_occupancy": 1, "hits": 0, "misses": 2})
    assert len(branches.states) == 2, "the counters cannot tell which line holds the bit"
    branches.apply(branch_request(lines[0], PART_B, 41, 45, port=CORE, stash_hint=False))
    branches.apply(LedgerRequest(CORE, lines[0], user(partition=PART_B), write=False, issued=46, done=50))
    branches.apply(LedgerRequest(CORE, lines[1], user(partition=PART_B), write=False, issued=51, done=55))
    assert len(branches.states) == 1, "the states meet again once both bits are cleared"
    with pytest.raises(ModelError):
        branches.check(1, PART_B, {"occupancy": 2, "stash_occupancy": 1, "hits": 3, "misses": 2})


def test_ledger_branches_keep_the_states_a_counter_read_allows():
    branches = LedgerBranches(SMALL)
    held = SMALL.lines_in_set(1, 7, 1)[0] >> 6
    fresh = SMALL.lines_in_set(1, 8, 1)[0] >> 6
    branches.write_entry(PART_A, 0, 2, capacity=1)
    branches.apply(LedgerRequest(CORE, held, user(partition=PART_A), write=False, issued=5, done=9))
    # The capacity quota rises to 2 while a miss of A in another set is in flight
    branches.write_entry(PART_A, 12, 14, capacity=2)
    branches.apply(LedgerRequest(CORE, fresh, user(partition=PART_A), write=False, issued=10, done=20))
    assert len(branches.states) == 2
    branches.check(1, PART_A, {"occupancy": 1, "stash_occupancy": 0, "hits": 0, "misses": 2})
    assert len(branches.states) == 1 and branches.states[0].owner(fresh) is None
    # A request that ended before the next write began saw the old entry only
    branches.write_entry(PART_A, 30, 32, capacity=1)
    branches.apply(LedgerRequest(CORE, fresh, user(partition=PART_A), write=False, issued=25, done=29))
    assert len(branches.states) == 1 and branches.states[0].owner(fresh) == PART_A
    with pytest.raises(ModelError):
        branches.check(1, PART_A, {"occupancy": 1, "stash_occupancy": 0, "hits": 0, "misses": 3})


# Random serializations must all be accepted


class IdealMemory:
    """Applies each operation at one random instant inside its request window."""

    def __init__(self, seed):
        self.seed = seed
        self.bytes = {}

    def line(self, line):
        return bytearray(self.bytes.get(line, initial_line(self.seed, line)))

    def store(self, line, image):
        self.bytes[line] = bytes(image)


def random_run(seed, corrupt=False):
    # One port per operation, so that no two writes share the per-port line order
    cfg = KnConfig(240, 240, 4, 64)
    rng = random.Random(seed)
    m = LlcModel(cfg, seed=seed)
    mem = IdealMemory(seed)
    lines = [0x40, 0x41, 0x80]
    ops = []
    for index in range(240):
        issue = rng.randrange(0, 2000)
        ops.append({
            "kind": rng.choice(["read", "read", "write", "atomic"]),
            "port": index,
            "axid": index % 256,
            "line": rng.choice(lines),
            "issue": issue,
            "complete": issue + rng.randrange(1, 40),
            "value": rng.randrange(256),
            "strb": rng.getrandbits(64) or 1,
            "offset": rng.randrange(8) * 8,
        })
    for op in ops:
        op["effect"] = rng.uniform(op["issue"], op["complete"] - 0.01) + 0.005
    events = []
    for op in sorted(ops, key=lambda o: o["effect"]):
        image = mem.line(op["line"])
        if op["kind"] == "read":
            op["seen"] = bytes(image)
        elif op["kind"] == "write":
            for index in range(64):
                if (op["strb"] >> index) & 1:
                    image[index] = op["value"]
            mem.store(op["line"], image)
        else:
            old = int.from_bytes(image[op["offset"]:op["offset"] + 8], "little")
            op["old"] = old
            new = alu(AtomicOp.ADD, old, op["value"], nbytes=8)
            image[op["offset"]:op["offset"] + 8] = new.to_bytes(8, "little")
            mem.store(op["line"], image)
    for op in ops:
        events.append((op["issue"], 0, op))
        events.append((op["complete"], 1, op))
    victim = rng.choice([op for op in ops if op["kind"] == "read"])
    for time, phase, op in sorted(events, key=lambda e: (e[0], e[1], e[2]["axid"])):
        addr = op["line"] << 6
        if op["kind"] == "read":
            if phase == 0:
                read(m, time, op["port"], op["axid"], addr)
            else:
                seen = bytearray(op["seen"])
                if corrupt and op is victim:
                    seen[5] ^= 0xFF
                beat(m, time, op["port"], op["axid"], seen)
        elif op["kind"] == "write":
            if phase == 0:
                write(m, time, op["port"], op["axid"], addr, line_bytes(op["value"]), op["strb"])
            else:
                m.b(op["port"], op["axid"], Resp.OKAY, time=time)
        else:
            target = addr + op["offset"]
            if phase == 0:
                write(m, time, op["port"], op["axid"], target,
                      atomic_beat(target, 8, op["value"]), size=3,
                      usr=user(atomic=AtomicOp.ADD))
            else:
                m.b(op["port"], op["axid"], Resp.OKAY, buser=op["old"], time=time)
    m.finish()
    for line in lines:
        m.check_memory_line(line << 6, mem.line(line))


@pytest.mark.parametrize("seed", range(20))
def test_random_serializations_are_accepted(seed):
    random_run(seed)


@pytest.mark.parametrize("seed", range(10))
def test_random_corruption_is_caught(seed):
    with pytest.raises(ModelError):
        random_run(seed, corrupt=True)


def test_evicted_poisoned_granule_takes_memory_bytes():
    m = LlcModel(SMALL)
    write(m, 0, 0, 1, 0x800, line_bytes(1))
    m.b(0, 1, Resp.OKAY, time=3)
    m.inject_ecc(0x800, 2, bits=2)
    memory = bytearray(line_bytes(7))
    m.lost_granules(0x800, lambda addr: bytes(memory))
    expected = bytearray(line_bytes(1))
    expected[16:24] = b"\x07" * 8
    read(m, 5, 0, 1, 0x800)
    beat(m, 8, 0, 1, expected)
    m.finish()


def test_no_allocate_atomic_does_not_install():
    m = LlcModel(SMALL)
    q = QuotaChecker(SMALL, m)
    addr = SMALL.line_in_slice(2)
    write(m, 0, 0, 1, addr + 8, atomic_beat(addr + 8, 8, 1), size=3,
          usr=user(partition=5, hint=Hint.NO_ALLOCATE, atomic=AtomicOp.ADD))
    with pytest.raises(ModelError):
        q.occupancy(2, 5, 1)
