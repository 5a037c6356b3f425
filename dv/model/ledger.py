"""Tags, partitions and stash bits of the traffic a test follows, and the counters they give."""

from dataclasses import dataclass, field
from enum import Enum
from itertools import product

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
    RRIP state. A miss that would have to choose among two or more valid
    candidates by RRPV raises LedgerLimit, so directed tests keep their sets
    below full.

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
        # How often each rule decided an outcome, for the test's report
        self.rules = {}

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
                self._rule("core read hit clears the stash bit")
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
            other = "another partition's" if state.partition != user.partition else "its own"
            if stash and state.stash:
                self._rule("stash hit on a stashed line")
            elif stash and self._stash_room(owner):
                self._set_stash(line, state, True)
                self._rule(f"stash hit on {other} line sets the bit")
            elif stash:
                self._rule(f"stash hit on {other} line at that partition's stash quota")
            return Outcome.HIT
        self._count(self.misses, key)
        allocates = user.hint != Hint.NO_ALLOCATE and (atomic or stash or not io)
        if stash and not self._stash_room(key):
            allocates = False
            self._rule("stash miss at its stash quota is written around")
        if not allocates:
            outcome = Outcome.NOT_ALLOCATED if atomic else Outcome.WRITTEN_AROUND
            return outcome
        outcome = self._allocate(line, user.partition, write=True, stash=stash)
        if outcome is Outcome.NOT_ALLOCATED and not atomic:
            outcome = Outcome.WRITTEN_AROUND
        return outcome

    # Maintenance and way power

    def invalidate(self, lines):
        """Lines dropped by an invalidate or a clean-and-invalidate."""
        for line in list(lines):
            if line in self.lines:
                self._evict(line)

    def tag_lost(self, slice_index, set_index, way):
        """A way invalidated by an uncorrectable tag error; returns the line it held, or None.

        The counters follow what the way really held, not its corrupt
        codeword: a valid line leaves the occupancy of its own partition, and
        its stash occupancy only if the line was stashed. A way that held no
        line changes no counter.
        """
        entries = self.ways.get((slice_index, set_index))
        line = entries[way] if entries else None
        if line is not None:
            self._evict(line)
            self._rule("line lost to an uncorrectable tag")
        return line

    def way_of(self, line):
        state = self.lines.get(line)
        return None if state is None else state.way

    def partition_lines(self, partition):
        return [line for line, state in self.lines.items() if state.partition == partition]

    def power(self, mask):
        """A completed WAY_POWER change: the lines of every way powered down are gone."""
        off = self.powered & ~mask
        dropped = [line for line, state in self.lines.items() if (off >> state.way) & 1]
        self.invalidate(dropped)
        self.powered = mask
        self._rule("line dropped by a way power-down", len(dropped))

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

    def copy(self):
        twin = PartitionLedger.__new__(PartitionLedger)
        twin.cfg = self.cfg
        twin.lines = {line: LineState(state.partition, state.way, state.stash, state.dirty)
                      for line, state in self.lines.items()}
        twin.ways = {key: list(entries) for key, entries in self.ways.items()}
        for name in ("mask", "capacity", "stash_quota", "occupancy", "stash_occupancy", "hits", "misses"):
            setattr(twin, name, dict(getattr(self, name)))
        twin.powered = self.powered
        twin.rules = dict(self.rules)
        return twin

    def signature(self):
        """Everything that later requests and counter reads can tell apart."""
        lines = tuple(sorted((line, state.partition, state.way, state.stash, state.dirty)
                             for line, state in self.lines.items()))
        counts = tuple(tuple(sorted((key, value) for key, value in table.items() if value))
                       for table in (self.hits, self.misses))
        return lines, counts

    def entry(self, partition):
        return self.mask[partition], self.capacity[partition], self.stash_quota[partition]

    # Internals

    def _key(self, line, partition):
        return self.cfg.slice_of(line << LINE_SHIFT), partition

    def _set_key(self, line):
        addr = line << LINE_SHIFT
        return self.cfg.slice_of(addr), self.cfg.set_of(addr)

    def _rule(self, name, count=1):
        self.rules[name] = self.rules.get(name, 0) + count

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
            elif len(candidates) == 1:
                way = candidates[0]
                self._rule("the only candidate is replaced")
            elif candidates:
                raise LedgerLimit(f"line {line << LINE_SHIFT:#x}: the victim among full candidates "
                                  "depends on RRPVs, which the ledger does not keep")
        else:
            own = [way for way in candidates
                   if entries[way] is not None and self.lines[entries[way]].partition == partition]
            if held == quota and len(own) == 1:
                way = own[0]
                self._rule("own line replaced at the capacity quota")
            elif held == quota and own:
                raise LedgerLimit(f"line {line << LINE_SHIFT:#x}: the own line replaced at the quota "
                                  "depends on RRPVs, which the ledger does not keep")
            else:
                self._evict_own(entries, partition, write)
        if way is None:
            self._rule("miss served without allocation")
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
            self._rule("own line evicted at or above the capacity quota")

    def _evict(self, line):
        state = self.lines.pop(line)
        self.ways[self._set_key(line)][state.way] = None
        key = self._key(line, state.partition)
        self._count(self.occupancy, key, -1)
        if state.stash:
            self._count(self.stash_occupancy, key, -1)


@dataclass
class TableWrite:
    """One partition table write: the cycles around its APB access and the entry it leaves."""

    start: int
    end: int
    entry: tuple


@dataclass
class LedgerRequest:
    """A line request of traffic that the ledger follows, applied when its response arrives."""

    port: int
    line: int
    usr: int
    write: bool
    full: bool = False
    issued: int = 0
    done: int = 0
    keys: frozenset = field(default_factory=frozenset)

    def apply(self, ledger):
        if self.write:
            return ledger.write(self.port, self.line, self.usr, self.full)
        return ledger.read(self.port, self.line, self.usr)


class LedgerBranches:
    """Every state of the ledger that the order rules of the interface allow.

    The caller keeps requests that are in flight together apart: no two of
    them meet on a set of a slice or on the counters of a partition in a
    slice (their own partition and the partitions that own lines in their
    set). Their order then changes nothing, so each is applied when its
    response arrives. What stays free is the partition table entry a request
    was decided with. A request in flight while an entry is written may use
    the old or the new one (*Knighton-LLC interface*, sections "Partition
    table" and "Stashing"), so the ledger forks into one state per entry that
    the request could have seen, for its own partition and for the partition
    that owns its line. Equal states are merged, and a counter read keeps only
    the states that give the values read.
    """

    LIMIT = 256

    def __init__(self, cfg):
        self.cfg = cfg
        self.states = [PartitionLedger(cfg)]
        reset = self.states[0].entry(0)
        self.writes = {part: [TableWrite(-1, -1, reset)] for part in range(PARTITIONS)}
        self.forks = 0
        self.widest = 1

    # Configuration

    def entry(self, partition):
        return self.writes[partition][-1].entry

    def write_entry(self, partition, start, end, mask=None, capacity=None, stash=None):
        """A partition table write whose APB access ran from cycle `start` to cycle `end`."""
        old = self.entry(partition)
        entry = tuple(old[index] if value is None else value
                      for index, value in enumerate((mask, capacity, stash)))
        self.writes[partition].append(TableWrite(start, end, entry))
        for state in self.states:
            state.set_partition(partition, *entry)

    def entries_seen(self, partition, issued, done):
        """The entries that a request in flight from cycle `issued` to `done` may have used.

        Entry k holds from its write, which takes effect at some cycle of its
        APB access, until the next write does. A request is decided at some
        cycle of its flight, so it may see entry k when it can be decided
        after write k takes effect and before write k + 1 does.
        """
        writes = self.writes[partition]
        seen = []
        for index, write in enumerate(writes):
            after = index == 0 or done >= write.start
            before = index + 1 == len(writes) or issued <= writes[index + 1].end
            if after and before and write.entry not in seen:
                seen.append(write.entry)
        return seen

    def settle(self):
        """With nothing in flight only the current entries matter."""
        for partition, writes in self.writes.items():
            del writes[:-1]

    # Requests

    def owners(self, line):
        """Partitions that own the line in some state."""
        return {state.owner(line) for state in self.states} - {None}

    def apply(self, request):
        user = User.decode(request.usr)
        next_states = []
        for state in self.states:
            partitions = sorted({user.partition} | ({state.owner(request.line)} - {None}))
            choices = [self.entries_seen(part, request.issued, request.done) for part in partitions]
            current = [[self.entry(part)] for part in partitions]
            if choices == current:
                request.apply(state)
                next_states.append(state)
                continue
            combinations = list(product(*choices))
            if len(combinations) > 1:
                self.forks += 1
            for entries in combinations:
                twin = state.copy() if len(combinations) > 1 else state
                for part, entry in zip(partitions, entries):
                    twin.set_partition(part, *entry)
                request.apply(twin)
                for part in partitions:
                    twin.set_partition(part, *self.entry(part))
                next_states.append(twin)
        self._merge(next_states)

    def _merge(self, states):
        unique = {}
        for state in states:
            unique.setdefault(state.signature(), state)
        self.states = list(unique.values())
        self.widest = max(self.widest, len(self.states))
        if len(self.states) > self.LIMIT:
            raise LedgerLimit(f"{len(self.states)} ledger states are possible; read the counters "
                              "more often to tell them apart")

    # Maintenance and way power, applied with no request of the ledger in flight

    def each(self, action):
        for state in self.states:
            action(state)
        self._merge(self.states)

    def invalidate(self, lines):
        self.each(lambda state: state.invalidate(lines))

    def invalidate_partition(self, partition):
        self.each(lambda state: state.invalidate(state.partition_lines(partition)))

    def clean(self, lines=None):
        self.each(lambda state: state.clean(lines))

    def clean_partition(self, partition):
        self.each(lambda state: state.clean(state.partition_lines(partition)))

    def power(self, mask):
        self.each(lambda state: state.power(mask))

    # Counter reads

    def check(self, slice_index, partition, seen):
        """Keep the states whose counters of one slice and partition equal the values read."""
        names = ("occupancy", "stash_occupancy", "hits", "misses")
        observed = {name: seen[name] for name in names}
        kept = [state for state in self.states if state.counters(slice_index, partition) == observed]
        if not kept:
            allowed = sorted({tuple(state.counters(slice_index, partition).values())
                              for state in self.states})
            raise ModelError(f"slice {slice_index} partition {partition}: occupancy, stash occupancy, "
                             f"hits and misses read {tuple(observed.values())}, the ledger allows "
                             f"{allowed}")
        self.states = kept
        return kept[0].counters(slice_index, partition)
