"""Partition accounting checks on counter samples read from the registers."""

from .config import PARTITIONS, WAYS
from .store import ModelError


class QuotaChecker:
    """Occupancy and counter bounds that hold whatever the replacement did.

    Occupancy may stay above a lowered quota, but it never grows while above
    it, so each (slice, partition) keeps a ceiling: the quota, or the lowest
    occupancy seen since the quota dropped below it.
    """

    def __init__(self, cfg, model=None):
        self.cfg = cfg
        self.model = model
        default = cfg.lines_per_slice
        self.quota = {part: default for part in range(PARTITIONS)}
        self.ceiling = {}
        self.way_mask = {part: (1 << WAYS) - 1 for part in range(PARTITIONS)}

    def set_quota(self, partition, quota):
        old = self.quota[partition]
        self.quota[partition] = quota
        for slice_index in range(self.cfg.num_slices):
            key = (slice_index, partition)
            self.ceiling[key] = max(quota, self.ceiling.get(key, old))

    def occupancy(self, slice_index, partition, value, what="occupancy"):
        key = (slice_index, partition)
        quota = self.quota[partition]
        ceiling = self.ceiling.get(key, quota)
        if value > ceiling:
            raise ModelError(
                f"{what} of partition {partition} in slice {slice_index} is {value}, "
                f"above {ceiling} (quota {quota})")
        self.ceiling[key] = max(quota, min(ceiling, value))
        if self.model is not None:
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
