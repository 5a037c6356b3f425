"""Tags, partitions and stash bits of directed traffic, and the counters they give."""

from dataclasses import dataclass
from enum import Enum

from .axi import Hint, User
from .config import LINE_SHIFT, PARTITIONS, WAYS
from .store import ModelError

ALL_WAYS = (1 << WAYS) - 1


class LedgerLimit(ModelError):
    """The traffic left what the ledger can predict, so the test itself is wrong."""


class Outcome(Enum):
    HIT = "hit"
    ALLOCATED = "allocated"
    WRITTEN_AROUND = "written around"
    NOT_ALLOCATED = "served without allocation"


@dataclass
class LineState:
    partition: int
    way: int
    stash: bool = False
    dirty: bool = False


class PartitionLedger:
    """The lines of every slice and the partition counters, request by request.

    Requests are applied in the order they are reported, which is the order in
    which the slice commits them as long as the test keeps requests that can
    meet on a line or a quota apart in time, or on one port. Replacement
    follows *Knighton-LLC interface*, section "Victims", as far as it needs no
    RRIP state. A miss that would have to choose among valid lines by RRPV
    raises LedgerLimit, so directed tests keep their sets below full.

    Stash bits follow section "Stashing": a stash sets a line's bit only while
    the stash occupancy of the partition that owns the line after the stash is
    below that partition's stash quota. A hit keeps the line's partition, so
    the quota checked on a hit is that of the line's partition, and the
    partition whose stash occupancy rises is always the one whose quota was
    checked.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.lines = {}
        self.ways = {}
        per_slice = cfg.lines_per_slice
        self.mask = {part: ALL_WAYS for part in range(PARTITIONS)}
        self.capacity = {part: per_slice for part in range(PARTITIONS)}
        self.stash_quota = {part: per_slice for part in range(PARTITIONS)}
        self.powered = ALL_WAYS
        self.occupancy = {}
        self.stash_occupancy = {}
        self.hits = {}
        self.misses = {}

    # Configuration

    def set_partition(self, partition, mask=None, capacity=None, stash=None):
        """A partition table write. A lowered stash quota clears no stash bit."""
        if mask is not None:
            self.mask[partition] = mask
        if capacity is not None:
            self.capacity[partition] = capacity
        if stash is not None:
            self.stash_quota[partition] = stash

    # Requests

    def read(self, port, line, usr):
        """A read line request; a read hit from a core port clears the stash bit."""
        user = User.decode(usr)
        key = self._key(line, user.partition)
        state = self.lines.get(line)
        if state is not None:
            self._count(self.hits, key)
            if state.stash and not self.cfg.is_io_port(port):
                self._set_stash(line, state, False)
            return Outcome.HIT
        self._count(self.misses, key)
        if user.hint == Hint.NO_ALLOCATE:
            return Outcome.NOT_ALLOCATED
        return self._allocate(line, user.partition, write=False)

    def write(self, port, line, usr, full):
        """A write, stash or atomic line request."""
        user = User.decode(usr)
        io = self.cfg.is_io_port(port)
        atomic = bool(user.atomic)
        stash = io and user.stash and user.hint != Hint.NO_ALLOCATE and not atomic
        key = self._key(line, user.partition)
        state = self.lines.get(line)
        if state is not None:
            self._count(self.hits, key)
            state.dirty = True
            owner = self._key(line, state.partition)
            if stash and not state.stash and self._stash_room(owner):
                self._set_stash(line, state, True)
            return Outcome.HIT
        self._count(self.misses, key)
        allocates = user.hint != Hint.NO_ALLOCATE and (atomic or stash or not io)
        if stash and not self._stash_room(key):
            allocates = False
        if not allocates:
            outcome = Outcome.NOT_ALLOCATED if atomic else Outcome.WRITTEN_AROUND
            return outcome
        outcome = self._allocate(line, user.partition, write=True, stash=stash)
        if outcome is Outcome.NOT_ALLOCATED and not atomic:
            outcome = Outcome.WRITTEN_AROUND
        return outcome

    # Maintenance

    def invalidate(self, lines):
        """Lines dropped by an invalidate or a clean-and-invalidate."""
        for line in list(lines):
            if line in self.lines:
                self._evict(line)

    def clean(self, lines=None):
        """Lines written to memory by a clean; a write at the quota may evict them again."""
        for line in self.lines if lines is None else lines:
            if line in self.lines:
                self.lines[line].dirty = False

    # Counters

    def counters(self, slice_index, partition):
        key = (slice_index, partition)
        return {
            "occupancy": self.occupancy.get(key, 0),
            "stash_occupancy": self.stash_occupancy.get(key, 0),
            "hits": self.hits.get(key, 0),
            "misses": self.misses.get(key, 0),
        }

    def check(self, slice_index, partition, state, hits_base=0, misses_base=0):
        """Monitor values of a quiet slice against the ledger.

        MON_HITS and MON_MISSES are never cleared, so a test that starts the
        ledger late passes the counts it read at that point as the bases.
        """
        expected = self.counters(slice_index, partition)
        seen = {
            "occupancy": state["occupancy"],
            "stash_occupancy": state["stash_occupancy"],
            "hits": (state["hits"] - hits_base) & 0xFFFF_FFFF,
            "misses": (state["misses"] - misses_base) & 0xFFFF_FFFF,
        }
        wrong = [f"{name} {seen[name]}, expected {expected[name]}"
                 for name in expected if seen[name] != expected[name]]
        if wrong:
            raise ModelError(f"slice {slice_index} partition {partition}: " + ", ".join(wrong))
        return expected

    def stashed(self, line):
        state = self.lines.get(line)
        return state is not None and state.stash

    def owner(self, line):
        state = self.lines.get(line)
        return None if state is None else state.partition

    # Internals

    def _key(self, line, partition):
        return self.cfg.slice_of(line << LINE_SHIFT), partition

    def _set_key(self, line):
        addr = line << LINE_SHIFT
        return self.cfg.slice_of(addr), self.cfg.set_of(addr)

    @staticmethod
    def _count(table, key, step=1):
        table[key] = table.get(key, 0) + step

    def _stash_room(self, key):
        return self.stash_occupancy.get(key, 0) < self.stash_quota[key[1]]

    def _set_stash(self, line, state, value):
        state.stash = value
        self._count(self.stash_occupancy, self._key(line, state.partition), 1 if value else -1)

    def _allocate(self, line, partition, write, stash=False):
        """Victim rules of a miss that may allocate: a way, or no allocation."""
        set_key = self._set_key(line)
        entries = self.ways.setdefault(set_key, [None] * WAYS)
        usable = self.mask[partition] & self.powered
        candidates = [way for way in range(WAYS) if (usable >> way) & 1]
        key = self._key(line, partition)
        held = self.occupancy.get(key, 0)
        quota = self.capacity[partition]
        way = None
        if held < quota:
            free = [way for way in candidates if entries[way] is None]
            if free:
                way = free[0]
            elif candidates:
                raise LedgerLimit(f"line {line << LINE_SHIFT:#x}: the victim among full candidates "
                                  "depends on RRPVs, which the ledger does not keep")
        else:
            own = [way for way in candidates
                   if entries[way] is not None and self.lines[entries[way]].partition == partition]
            if held == quota and len(own) == 1:
                way = own[0]
            elif held == quota and own:
                raise LedgerLimit(f"line {line << LINE_SHIFT:#x}: the own line replaced at the quota "
                                  "depends on RRPVs, which the ledger does not keep")
            else:
                self._evict_own(entries, partition, write)
        if way is None:
            return Outcome.NOT_ALLOCATED
        if entries[way] is not None:
            self._evict(entries[way])
        entries[way] = line
        self.lines[line] = LineState(partition, way, stash=False, dirty=write)
        self._count(self.occupancy, key)
        if stash:
            self._set_stash(line, self.lines[line], True)
        return Outcome.ALLOCATED

    def _evict_own(self, entries, partition, write):
        """At or above the quota without an own candidate: the lowest own way, outside the mask first."""
        mask = self.mask[partition]
        own = [way for way in range(WAYS) if (self.powered >> way) & 1 and entries[way] is not None
               and self.lines[entries[way]].partition == partition]
        order = [way for way in own if not (mask >> way) & 1] + [way for way in own if (mask >> way) & 1]
        if write:
            order = [way for way in order if not self.lines[entries[way]].dirty]
        if order:
            self._evict(entries[order[0]])

    def _evict(self, line):
        state = self.lines.pop(line)
        self.ways[self._set_key(line)][state.way] = None
        key = self._key(line, state.partition)
        self._count(self.occupancy, key, -1)
        if state.stash:
            self._count(self.stash_occupancy, key, -1)
