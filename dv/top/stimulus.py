"""Addresses and data shared by the top-level tests."""

from model import Burst
from model.config import LINE_BYTES

FULL = (1 << 64) - 1
BASE = 0x10_0000_0000


def lines_of_slice(cfg, slice_index, count, start=BASE):
    """`count` line addresses of one slice, each in a different set."""
    found = []
    addr = start
    sets = set()
    while len(found) < count:
        if cfg.slice_of(addr) == slice_index and cfg.set_of(addr) not in sets:
            found.append(addr)
            sets.add(cfg.set_of(addr))
            if len(sets) == cfg.num_sets:
                sets.clear()
        addr += LINE_BYTES
    return found


def same_set(cfg, slice_index, set_index, count, start_tag=0x100):
    return cfg.lines_in_set(slice_index, set_index, count, first_tag=start_tag)


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))


def as_int(data):
    return int.from_bytes(bytes(data), "little")


def random_strobes(rng):
    choice = rng.random()
    if choice < 0.3:
        return FULL
    if choice < 0.5:
        granule = rng.randrange(8)
        return 0xFF << (8 * granule)
    return rng.getrandbits(64)


def legal_shapes():
    """Every (length, size, burst) the ports serve: INCR 1 to 4 beats and WRAP 1, 2 or 4."""
    shapes = []
    for size in range(7):
        for length in range(4):
            shapes.append((length, size, Burst.INCR))
        for length in (0, 1, 3):
            shapes.append((length, size, Burst.WRAP))
    return shapes
