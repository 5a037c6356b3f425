"""Partition accounting checks on counter samples read from the registers."""

from .config import PARTITIONS, WAYS
from .store import ModelError


def regulator_window_bound(burst, rate, cycles):
    """Misses a regulated partition may commit in one slice over a window of this many cycles.

    *Knighton-LLC interface*, "Regulator": BURST + RATE x (T / 256 + 1) + 16,
    where T / 256 + 1 counts the refills that a window can hold.
    """
    return burst + rate * (cycles // 256 + 1) + 16


def worst_regulator_window(cycles, burst, rate):
    """The window between two commits whose count exceeds its bound the most.

    Returns (excess, first cycle, last cycle, misses, bound) over every pair
    of commit cycles in `cycles` (sorted), the pair included.
    """
    worst = None
    for first in range(len(cycles)):
        for last in range(first, len(cycles)):
            length = cycles[last] - cycles[first] + 1
            count = last - first + 1
            bound = regulator_window_bound(burst, rate, length)
            if worst is None or count - bound > worst[0]:
                worst = (count - bound, cycles[first], cycles[last], count, bound)
    return worst


class QuotaChecker:
    """Occupancy and counter bounds that hold whatever the replacement did.

    Occupancy may stay above a lowered quota, but it never grows while above
    it, so each (slice, partition) keeps a ceiling: the quota, or the lowest
    occupancy seen since the quota dropped below it. Stash occupancy keeps a
    ceiling of its own against the stash quota, because a stash sets a stash
    bit only while the stash occupancy of the line's partition is below that
    partition's stash quota, whichever partition sent the stash.
    """

    def __init__(self, cfg, model=None):
        self.cfg = cfg
        self.model = model
        default = cfg.lines_per_slice
        self.quota = {part: default for part in range(PARTITIONS)}
        self.ceiling = {}
        self.stash_quota = {part: default for part in range(PARTITIONS)}
        self.stash_ceiling = {}
        self.way_mask = {part: (1 << WAYS) - 1 for part in range(PARTITIONS)}

    def set_quota(self, partition, quota):
        self._lower(self.quota, self.ceiling, partition, quota)

    def set_stash_quota(self, partition, quota):
        """A lowered stash quota clears no stash bit, so the old count stays allowed."""
        self._lower(self.stash_quota, self.stash_ceiling, partition, quota)

    def _lower(self, quotas, ceilings, partition, quota):
        old = quotas[partition]
        quotas[partition] = quota
        for slice_index in range(self.cfg.num_slices):
            key = (slice_index, partition)
            ceilings[key] = max(quota, ceilings.get(key, old))

    @staticmethod
    def _below_ceiling(quotas, ceilings, slice_index, partition, value, what):
        key = (slice_index, partition)
        quota = quotas[partition]
        ceiling = ceilings.get(key, quota)
        if value > ceiling:
            raise ModelError(
                f"{what} of partition {partition} in slice {slice_index} is {value}, "
                f"above {ceiling} (quota {quota})")
        ceilings[key] = max(quota, min(ceiling, value))

    def stash_occupancy(self, slice_index, partition, value, occupancy=None):
        """Stash occupancy never rises while at or above the stash quota, and stays within occupancy."""
        self._below_ceiling(self.stash_quota, self.stash_ceiling, slice_index, partition, value,
                            "stash occupancy")
        if occupancy is not None and value > occupancy:
            raise ModelError(f"stash occupancy of partition {partition} in slice {slice_index} is "
                             f"{value}, above its occupancy {occupancy}")

    def occupancy(self, slice_index, partition, value, what="occupancy"):
        self._below_ceiling(self.quota, self.ceiling, slice_index, partition, value, what)
        if self.model is not None:
            key = (slice_index, partition)
            bound = len(self.model.installed_lines.get(key, ()))
            if value > bound:
                raise ModelError(
                    f"{what} of partition {partition} in slice {slice_index} is {value}, "
                    f"but only {bound} of its lines could have been allocated")

    def slice_total(self, slice_index, values, powered_ways=WAYS):
        total = sum(values)
        limit = self.cfg.num_sets * powered_ways
        if total > limit:
            raise ModelError(f"slice {slice_index} holds {total} lines in {limit} places")

    def counters(self, slice_index, partition, hits, misses):
        """Hits and misses of a quiet block add up to the line lookups the model counted."""
        if self.model is None:
            return
        expected = self.model.lookups.get((slice_index, partition), 0)
        if hits + misses != expected:
            raise ModelError(
                f"partition {partition} slice {slice_index}: {hits} hits + {misses} misses, "
                f"{expected} line lookups issued")
