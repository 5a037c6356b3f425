"""Random traffic on partitions and sets of its own, followed by the partition ledger."""

import random

from model import AtomicOp, Burst, Hint, LedgerBranches, LedgerRequest, user
from model.config import LINE_BYTES, LINE_SHIFT
from top.stimulus import FULL, random_strobes

# Two lines per set, so a miss never chooses among valid candidates by RRPV
LINES_PER_SET = 2


class LedgerTraffic:
    """Requests of several partitions on their own sets, each applied to the ledger at its response.

    Two requests in flight never share a set or the counters of a partition
    in a slice, so the order in which a slice applies them changes no
    counter. A line fetched by a miss stays pending until its fill is
    written, a little after its response, and a pending way is no victim
    candidate, so the next request to a set waits a while after the last
    response in it. Table writes of these partitions run under this traffic,
    and counter reads wait until none of it is in flight.
    """

    def __init__(self, tb, case, seed):
        self.tb = tb
        self.cfg = tb.cfg
        self.case = case
        self.rng = random.Random(seed)
        self.partitions = list(case["partitions"])
        self.set_indices = list(case["sets"])
        self.sets = {}
        for slice_index in range(self.cfg.num_slices):
            for set_index in self.set_indices:
                self.sets[slice_index, set_index] = [
                    addr >> LINE_SHIFT for addr in self.cfg.lines_in_set(
                        slice_index, set_index, LINES_PER_SET, first_tag=case["first_tag"])]
        self.lines = [line << LINE_SHIFT for lines in self.sets.values() for line in lines]
        self.totals = {}
        self.core_ports = [port for port in tb.ports if not self.cfg.is_io_port(port.index)]
        self.io_ports = [port for port in tb.ports if self.cfg.is_io_port(port.index)]
        self.ids = list(range(case["first_id"], case["first_id"] + case["ids"]))
        self.reset()

    def reset(self):
        """A block reset: every line, counter and table entry is back at its reset value."""
        if hasattr(self, "branches"):
            self._add_totals()
        self.branches = LedgerBranches(self.cfg)
        self.in_flight = []
        self.busy = set()
        self.set_free_at = {}
        self.paused = 0
        self.issued = 0
        self.table_writes = 0
        self.counter_reads = 0

    def in_set(self, addr):
        return (self.cfg.slice_of(addr), self.cfg.set_of(addr)) in self.sets

    # Requests

    def _keys(self, addr, partition):
        slice_index = self.cfg.slice_of(addr)
        set_index = self.cfg.set_of(addr)
        owners = {partition}
        for line in self.sets[slice_index, set_index]:
            owners |= self.branches.owners(line)
        return frozenset({("set", slice_index, set_index)}
                         | {("partition", slice_index, owner) for owner in owners})

    def _draw(self):
        """One random line request: port, address, burst and attributes."""
        rng = self.rng
        addr = rng.choice(self.lines)
        partition = rng.choice(self.partitions)
        hint = rng.choice([Hint.NORMAL] * 6 + [Hint.RETAIN, Hint.STREAM, Hint.NO_ALLOCATE])
        kind = rng.choices(["core_read", "io_read", "core_write", "io_write", "stash", "atomic"],
                           weights=[22, 8, 15, 5, 40, 10])[0]
        port = rng.choice(self.io_ports if kind in ("io_read", "io_write", "stash") or (
            kind == "atomic" and rng.random() < 0.5) else self.core_ports)
        if kind == "stash" and rng.random() < 0.9:
            hint = Hint.NORMAL
        return dict(kind=kind, port=port, addr=addr, partition=partition, hint=hint)

    def _issue(self, draw, keys):
        rng = self.rng
        port = draw["port"]
        addr = draw["addr"]
        axid = rng.choice(self.ids)
        kind = draw["kind"]
        attributes = dict(partition=draw["partition"], hint=draw["hint"])
        line = addr >> LINE_SHIFT
        if kind in ("core_read", "io_read"):
            size = rng.choice([6, 6, 5, 3, 0])
            length = rng.randrange(LINE_BYTES >> size) if size < 6 else 0
            length = min(length, 3)
            offset = rng.randrange((LINE_BYTES >> size) - length) << size if size < 6 else 0
            usr = user(**attributes)
            pending = port.read_nowait(addr + offset, length=length, size=size, arid=axid, user=usr)
            request = LedgerRequest(port.index, line, usr, write=False)
        elif kind == "atomic":
            # A 64-bit ADD, its operand in the lanes of its doubleword
            offset = rng.randrange(8) * 8
            usr = user(atomic=AtomicOp.ADD, **attributes)
            operand = rng.getrandbits(64) << (8 * offset)
            pending = port.write_nowait(addr + offset, [(operand, 0)], size=3, awid=axid, user=usr)
            request = LedgerRequest(port.index, line, usr, write=True)
        else:
            usr = user(stash=kind == "stash", **attributes)
            full = rng.random() < 0.5
            strobes = FULL if full else random_strobes(rng) & ~(1 << rng.randrange(64))
            data = rng.getrandbits(8 * LINE_BYTES)
            pending = port.write_nowait(addr, [(data, strobes)], size=6, burst=Burst.INCR, awid=axid,
                                        user=usr)
            request = LedgerRequest(port.index, line, usr, write=True, full=full)
        request.keys = keys
        self.busy |= keys
        self.in_flight.append((pending, request, self.tb.now()))
        self.issued += 1

    def _reap(self):
        """Apply every request whose response has arrived."""
        waiting = []
        for pending, request, sent in self.in_flight:
            if pending.done is None:
                waiting.append((pending, request, sent))
                continue
            request.issued = sent if pending.issued is None else pending.issued
            request.done = pending.done
            self.branches.apply(request)
            self.busy -= request.keys
            for key in request.keys:
                if key[0] == "set":
                    self.set_free_at[key] = pending.done + self.case["set_holdoff"]
        self.in_flight = waiting

    def _free(self, keys):
        now = self.tb.now()
        return not keys & self.busy and all(self.set_free_at.get(key, 0) <= now for key in keys)

    async def run(self, requests):
        """Issue `requests` line requests, at most the case's number in flight, then wait for them."""
        sent = 0
        while sent < requests:
            self._reap()
            if not self.paused and len(self.in_flight) < self.case["in_flight"]:
                draw = self._draw()
                keys = self._keys(draw["addr"], draw["partition"])
                if self._free(keys):
                    self._issue(draw, keys)
                    sent += 1
                    continue
            await self.tb.cycles(self.case["poll_cycles"])
        await self.drain()

    async def drain(self):
        while self.in_flight:
            await self.tb.cycles(self.case["poll_cycles"])
            self._reap()
        self.branches.settle()

    async def pause(self):
        """Stop issuing and wait until nothing of this traffic is in flight."""
        self.paused += 1
        await self.drain()

    def resume(self):
        self.paused -= 1

    # Registers, from the one coroutine that owns MON_SELECT

    async def table_write(self, regs):
        """Rewrite the way mask, capacity quota or stash quota of one partition under traffic."""
        rng = self.rng
        partition = rng.choice(self.partitions)
        field = rng.choice(["mask", "capacity", "stash", "stash"])
        value = rng.choice(self.case[{"mask": "way_masks", "capacity": "capacities",
                                      "stash": "stash_limits"}[field]])
        start = self.tb.now()
        await regs.set_partition(partition, **{field: value})
        self.branches.write_entry(partition, start, self.tb.now(), **{field: value})
        if field == "capacity":
            self.tb.quota.set_quota(partition, value)
        elif field == "stash":
            self.tb.quota.set_stash_quota(partition, value)
        self.table_writes += 1

    async def setup(self, regs):
        """A first entry of every partition, before its traffic starts."""
        for partition in self.partitions:
            await self.table_write_of(regs, partition)

    async def table_write_of(self, regs, partition):
        rng = self.rng
        mask = rng.choice(self.case["way_masks"])
        capacity = rng.choice(self.case["capacities"])
        stash = rng.choice(self.case["stash_limits"])
        start = self.tb.now()
        await regs.set_partition(partition, mask=mask, capacity=capacity, stash=stash)
        self.branches.write_entry(partition, start, self.tb.now(), mask=mask, capacity=capacity, stash=stash)
        self.tb.quota.set_quota(partition, capacity)
        self.tb.quota.set_stash_quota(partition, stash)

    async def check(self, regs, where):
        """Read the counters of every partition of the ledger in every slice with none of its traffic in flight."""
        await self.pause()
        try:
            for slice_index in range(self.cfg.num_slices):
                for partition in self.partitions:
                    seen = await regs.monitor(slice_index, partition)
                    self.tb.quota.occupancy(slice_index, partition, seen["occupancy"])
                    self.tb.quota.stash_occupancy(slice_index, partition, seen["stash_occupancy"],
                                                  seen["occupancy"])
                    self.branches.check(slice_index, partition, seen)
            self.counter_reads += 1
            self.tb.dut._log.info(f"cycle {self.tb.now()}: ledger counters agree ({where}), "
                                  f"{len(self.branches.states)} states left, {self.issued} requests, "
                                  f"{self.table_writes} table writes")
        finally:
            self.resume()

    async def change_and_check(self, regs):
        await self.table_write(regs)
        await self.check(regs, "after a table write under traffic")

    def _counts(self):
        return {"requests": self.issued, "table_writes": self.table_writes,
                "counter_reads": self.counter_reads, "forked_requests": self.branches.forks,
                "most_states": self.branches.widest}

    def _add_totals(self):
        self.totals = self.summary()

    def summary(self):
        """Counts over the whole run, resets included."""
        totals = dict(self.totals)
        for name, value in self._counts().items():
            if name == "most_states":
                totals[name] = max(totals.get(name, 1), value)
            else:
                totals[name] = totals.get(name, 0) + value
        # The rules of the first state left, which differ from the others' by forked requests at most
        rules = dict(totals.get("rules", {}))
        for name, value in self.branches.states[0].rules.items():
            rules[name] = rules.get(name, 0) + value
        totals["rules"] = dict(sorted(rules.items()))
        return totals
