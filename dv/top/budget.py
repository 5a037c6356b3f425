"""Cycle budgets of the maintenance and way power polls."""

import math

from model.config import WAYS

# Each budget is twice the time the rules of Knighton-LLC interface give for the work
MARGIN = 2
# The longest time a test holds a memory channel (AW, W or AR) before it lets it go
MEMORY_HOLD = 600
# STATUS reads and the gaps between them, after the work is done
POLL_SLACK = 200


class PollTimeout(AssertionError):
    """A status poll ran past its cycle budget."""


class PollBudget:
    """Cycles that a maintenance command or a way power change may take.

    A walk is one internal operation per way (or per line of a range), and a
    slice picks at most SLOTS of them in 16 cycles, less the slots that an
    enabled scrubber takes (section "Scrubber and internal share"). A walk
    that writes lines back is also limited by how often the memory takes a
    write. The work then waits for the last memory writes to get their B,
    and lines with a pending fill or a write in flight wait for the memory
    once more, so we add two memory round trips and the longest hold a test
    puts on a memory channel.
    """

    def __init__(self, cfg, memories):
        self.cfg = cfg
        self.memories = memories

    def _memory(self):
        timings = [memory.timing for memory in self.memories]
        latency = max(max(t.read_latency, t.write_latency) + t.jitter for t in timings)
        stall = max(t.stall for t in timings)
        return latency, stall

    def cycles_per_operation(self, slots, scrub_interval):
        scrub = math.ceil(16 / scrub_interval) if scrub_interval else 0
        # The walk and the scrubber take turns for the picks both want, so at
        # SLOTS 1 the walk may get only every second one
        least = min(1, slots / 2) if scrub else 1
        picks = max(least, slots - scrub)
        _, stall = self._memory()
        return max(16 / picks, 1 / (1 - min(stall, 0.9)))

    def drain(self):
        latency, _ = self._memory()
        return 2 * latency + MEMORY_HOLD

    def walk(self, operations, slots, scrub_interval):
        return operations * self.cycles_per_operation(slots, scrub_interval) + self.drain()

    def maintenance(self, scope, lines, slots, scrub_interval, power_pending, scope_range):
        """Budget of one command; a running power change first finishes the way it is on."""
        whole = self.cfg.num_sets * WAYS
        operations = min(lines, whole) if scope == scope_range else whole
        work = self.walk(operations, slots, scrub_interval)
        if power_pending:
            work += self.walk(self.cfg.num_sets, slots, scrub_interval)
        return int(MARGIN * work) + POLL_SLACK

    def power(self, changed_ways, slots, scrub_interval):
        """Budget of one WAY_POWER write: every changed way is walked once, one way at a time."""
        work = changed_ways * self.walk(self.cfg.num_sets, slots, scrub_interval)
        return int(MARGIN * work) + POLL_SLACK
