"""Every feature at once from every port, against the model, with the invariants at each quiet point."""

import json
import os

import cocotb
from cocotb.triggers import Event

import kn_cases
from model import AtomicOp, Burst, Hint, ModelError, Resp, user
from model.config import LINE_SHIFT, PARTITIONS
from top import coverage
from top.cocotb_features import arm_ecc, atomic_beat
from top.env import CoveredQuota, KnTb
from top.ledger_traffic import LedgerTraffic
from top.memory import Timing
from top.ports import burst_beats
from top.stimulus import FULL, legal_shapes, random_line, random_strobes

TRAFFIC_PARTITIONS = 4
STORM_PARTITION = 5
ECC_PARTITION = 62
PROBE_PARTITION = 63
CASES = kn_cases.load("top_allfeature")
CHOICES = CASES["choices"]
HINTS = [Hint[name] for name in CHOICES["hints"]]
POWER_MASKS = CASES["power_masks"]
# The reserved burst type 3 has no Burst member and stays a plain number
ILLEGAL_SHAPES = [(length, size, Burst(burst) if burst <= Burst.WRAP else burst)
                  for length, size, burst in CASES["illegal_shapes"]]
SHAPES = legal_shapes()
ECC_STEPS = CASES["ecc_steps"]
# A step whose flip no write took is run again, at most this many times in a row
ECC_RETRIES = 3


class Pool:
    """Traffic lines of every slice, each with a home partition that all its requests carry.

    Pool lines lie at least eight lines apart, so every line that a burst
    reaches is reached from one pool line only and is allocated by one
    partition. The partition scopes of maintenance are then exact.
    """

    def __init__(self, cfg, rng, hot_per_slice=24, set_lines=20, sets_per_slice=2, avoid=None):
        self.cfg = cfg
        self.home = {}
        self.lines = []
        base = 0x50_0000_0000
        for slice_index in range(cfg.num_slices):
            found = 0
            addr = base + rng.randrange(1 << 16) * 64
            while found < hot_per_slice:
                if cfg.slice_of(addr) == slice_index and not (avoid and avoid(addr)):
                    self._add(addr, rng)
                    found += 1
                addr += 64 * rng.randrange(8, 40)
            for set_index in range(sets_per_slice):
                for addr in cfg.lines_in_set(slice_index, 11 + 17 * set_index, set_lines,
                                             first_tag=0x5_0000 + 0x100 * set_index):
                    self._add(addr, rng)
        self.by_slice = {s: [a for a in self.lines if cfg.slice_of(a) == s]
                         for s in range(cfg.num_slices)}

    def _add(self, addr, rng):
        if addr in self.home:
            return
        self.home[addr] = len(self.lines) % TRAFFIC_PARTITIONS
        self.lines.append(addr)

    def partition_lines(self, partition):
        return [addr for addr, part in self.home.items() if part == partition]


def partition_lines(model, partition):
    """Line addresses that requests of a partition could have allocated."""
    lines = set()
    for (slice_index, part), found in model.installed_lines.items():
        if part == partition:
            lines |= found
    return sorted(line << LINE_SHIFT for line in lines)


class AllFeatures:
    def __init__(self, tb, operations, phases, reset_phase, case=None):
        self.tb = tb
        self.cfg = tb.cfg
        self.rng = tb.rng
        self.regs = tb.regs
        self.defs = tb.regs.defs
        self.operations = operations
        self.phases = phases
        self.reset_phase = reset_phase
        # The ledger's traffic keeps sets of its own, which no other step reaches
        case = case or {}
        self.ledger = LedgerTraffic(tb, case["ledger"], tb.seed) if "ledger" in case else None
        self.pool = Pool(self.cfg, self.rng, avoid=self.ledger.in_set if self.ledger else None)
        self.exclusive_lines = [lines[index] for lines in self.pool.by_slice.values() for index in range(3)]
        self.fresh_tag = 0x9_0000
        self.stop = False
        self.tasks = []
        self.pair_ids = {}
        self.power_busy = False
        self.regulated = None
        self.ecc_index = 0
        self.ecc_checked = dict.fromkeys(coverage.ECC_EVENTS, 0)
        self.ecc_missed = []
        self.ecc_retries = 0
        self.invalidate_index = 0
        self.storm_index = 0
        self.maint_index = 0
        self.power_index = 0
        self.errors_injected = []
        # The case table may narrow the scopes and power changes, to size the run
        every_scope = ["range", "partition", "all"]
        self.traffic_scopes = [self._scope(name) for name in case.get("traffic_scopes", every_scope)]
        self.quiet_scopes = [self._scope(name) for name in case.get("quiet_scopes", every_scope)]
        self.invalidate_scopes = [self._scope(name) for name in case.get("invalidate_scopes", every_scope)]
        self.power_masks = case.get("power_masks", POWER_MASKS)
        self.power_phases = case.get("power_phases", list(range(phases)))
        self.power_at_start = case.get("power_at_phase_start", False)
        self.invariant_phases = case.get("invariant_phases", list(range(phases)))
        self.steps = []
        self.last_mark = 0
        if self.ledger is not None:
            self._check_ledger_sets()

    def _check_ledger_sets(self):
        """The storms of every phase stay out of the ledger's sets."""
        reached = set()
        for storm_index in range(self.phases):
            slice_index = storm_index % self.cfg.num_slices
            reached |= {(slice_index, self.cfg.set_of(addr)) for addr in self._miss_storm_lines(storm_index)}
            reached |= {(slice_index, set_index) for set_index in self._eviction_storm_sets(storm_index)}
        for addr in self.pool.lines:
            reached.add((self.cfg.slice_of(addr), self.cfg.set_of(addr)))
        shared = reached & set(self.ledger.sets)
        assert not shared, f"the ledger's sets {sorted(shared)} are reached by other steps"

    def _any_set(self, slice_index):
        """A random set of the slice outside the ledger's sets."""
        set_index = self.rng.randrange(self.cfg.num_sets)
        while self.ledger is not None and (slice_index, set_index) in self.ledger.sets:
            set_index = self.rng.randrange(self.cfg.num_sets)
        return set_index

    # Stimulus of one port

    def _attributes(self, addr, write, **extra):
        hint = self.rng.choice(HINTS)
        return user(partition=self.pool.home.get(addr - addr % 64, 0), hint=hint, **extra)

    def _address(self, shape):
        length, size, burst = shape
        line = self.rng.choice(self.pool.lines)
        offset = self.rng.randrange(64)
        if burst == Burst.WRAP or self.rng.random() < 0.5:
            offset -= offset % (1 << min(size, 6))
        return line + offset

    def _read(self, port, axid):
        rng = self.rng
        shape = rng.choice(SHAPES) if rng.random() > 0.06 else rng.choice(ILLEGAL_SHAPES)
        addr = self._address(shape)
        length, size, burst = shape
        return port.read_nowait(addr, length=length, size=size, burst=burst, arid=axid,
                                user=self._attributes(addr, False))

    def _write(self, port, axid, stash=False):
        rng = self.rng
        shape = rng.choice(SHAPES) if rng.random() > 0.06 else rng.choice(ILLEGAL_SHAPES)
        full_line = stash and rng.random() < 0.5
        if full_line:
            shape = (0, 6, Burst.INCR)
        addr = self._address(shape)
        if full_line:
            addr -= addr % 64
        length, size, burst = shape
        beats = burst_beats(addr, length, size, burst, lambda _: rng.getrandbits(8))
        if not full_line:
            beats = [(data, strb & random_strobes(rng)) for data, strb in beats]
        attributes = user(partition=self.pool.home.get(addr - addr % 64, 0),
                          hint=rng.choice(HINTS) if rng.random() < 0.3 else Hint.NORMAL,
                          stash=stash)
        return port.write_nowait(addr, beats, length=length, size=size, burst=burst, awid=axid,
                                 user=attributes)

    def _atomic(self, port, axid):
        rng = self.rng
        op = rng.randrange(AtomicOp.ADD, AtomicOp.XOR + 1)
        size = rng.choice((3, 4) if op == AtomicOp.CAS else (2, 3))
        nbytes = (1 << size) // 2 if op == AtomicOp.CAS else 1 << size
        line = rng.choice(self.pool.lines)
        addr = line + rng.randrange(64 >> size) * (1 << size)
        length, burst, lock = 0, rng.choice([Burst.INCR, Burst.WRAP]), 0
        if rng.random() < 0.12:
            flaw = rng.randrange(6)
            if flaw == 0:
                op = rng.randrange(11, 16)
            elif flaw == 1:
                length = 1
            elif flaw == 2:
                burst = Burst.FIXED
            elif flaw == 3:
                size = 4 if op != AtomicOp.CAS else 2
            elif flaw == 4:
                addr = line + (1 << min(size, 5)) - 1 if size > 0 else line
            else:
                lock = 1
        operand = rng.getrandbits(8 * nbytes)
        compare = None
        if op == AtomicOp.CAS:
            compare = rng.choice([0, operand, rng.getrandbits(8 * nbytes)])
        data = atomic_beat(addr, nbytes, operand, compare) & ((1 << 512) - 1)
        hint = Hint.NO_ALLOCATE if rng.random() < 0.2 else Hint.NORMAL
        attributes = user(partition=self.pool.home[line], hint=hint, atomic=op)
        return port.write_nowait(addr, [(data, 0)] * (length + 1), length=length, size=size,
                                 burst=burst, lock=lock, awid=axid, user=attributes)

    async def _swap_then_cas(self, port, axid):
        """A SWAP stores a known value, so the CAS after it usually swaps."""
        rng = self.rng
        size = rng.choice((3, 4))
        nbytes = (1 << size) // 2
        line = rng.choice(self.pool.lines)
        addr = line + rng.randrange(64 >> size) * (1 << size)
        attributes = user(partition=self.pool.home[line], atomic=AtomicOp.SWAP)
        value = rng.getrandbits(8 * nbytes)
        swap_size = 3 if nbytes == 8 else 2
        try:
            await port.write(addr, [(atomic_beat(addr, nbytes, value), 0)], size=swap_size, awid=axid,
                             user=attributes)
            data = atomic_beat(addr, nbytes, rng.getrandbits(8 * nbytes), value)
            await port.write(addr, [(data, 0)], size=size, awid=axid,
                             user=user(partition=self.pool.home[line], atomic=AtomicOp.CAS))
        finally:
            self.pair_ids[port.index].discard(axid)

    async def _exclusive_pair(self, port, axid):
        rng = self.rng
        # Most pairs use a few lines of each slice, so pairs of both ports meet
        lines = self.pool.lines if rng.random() < 0.3 else self.exclusive_lines
        line = rng.choice(lines)
        attributes = user(partition=self.pool.home[line])
        try:
            if rng.random() < 0.1:
                # Bytes in two lines: a normal read and a write that is refused
                await port.read(line + 32, length=1, size=5, lock=1, arid=axid, user=attributes)
                beats = [(rng.getrandbits(512), FULL)] * 2
                await port.write(line + 32, beats, length=1, size=5, lock=1, awid=axid, user=attributes)
                return
            size = rng.randrange(7)
            offset = rng.randrange(64 >> size) << size
            await port.read(line + offset, size=size, lock=1, arid=axid, user=attributes)
            if rng.random() < 0.3:
                await self.tb.cycles(rng.randrange(40))
            beats = burst_beats(line + offset, 0, size, Burst.INCR, lambda _: rng.getrandbits(8))
            await port.write(line + offset, beats, size=size, lock=1, awid=axid, user=attributes)
        finally:
            self.pair_ids[port.index].discard(axid)

    async def port_stream(self, port, count, in_flight=32):
        rng = self.rng
        io = self.cfg.is_io_port(port.index)
        pending = []
        self.pair_ids.setdefault(port.index, set())
        for _ in range(count):
            if self.stop:
                break
            choice = rng.random()
            axid = rng.randrange(8)
            if choice < 0.36:
                pending.append(self._read(port, axid))
            elif choice < 0.66:
                pending.append(self._write(port, axid))
            elif choice < 0.76:
                # The stash hint is honoured on I/O ports and ignored on core ports
                pending.append(self._write(port, axid, stash=io or rng.random() < 0.2))
            elif choice < 0.90:
                pending.append(self._atomic(port, axid))
            else:
                free = [i for i in range(16, 24) if i not in self.pair_ids[port.index]]
                if free:
                    pair_id = rng.choice(free)
                    self.pair_ids[port.index].add(pair_id)
                    task = self._exclusive_pair if rng.random() < 0.75 else self._swap_then_cas
                    self.tasks.append(cocotb.start_soon(task(port, pair_id)))
            if len(pending) >= in_flight:
                await pending.pop(0).wait()
            if rng.random() < 0.03:
                await self.tb.cycles(rng.randrange(20))
        for item in pending:
            await item.wait()

    async def illegal_sweep(self):
        """Every shape the ports answer themselves, read and written once."""
        port = self.tb.ports[0]
        pending = []
        for index, (length, size, burst) in enumerate(ILLEGAL_SHAPES):
            addr = self.pool.lines[index % len(self.pool.lines)] + (1 << min(size, 5)) * (index % 2)
            pending.append(port.read_nowait(addr, length=length, size=size, burst=burst, arid=index % 8))
            beats = burst_beats(addr, length, size, burst, lambda _: self.rng.getrandbits(8))
            pending.append(port.write_nowait(addr, beats, length=length, size=size, burst=burst,
                                             awid=index % 8))
        line = self.pool.lines[0]
        flaws = [dict(op=11), dict(op=15), dict(length=1), dict(burst=Burst.FIXED), dict(size=4),
                 dict(offset=4), dict(lock=1)]
        for index, flaw in enumerate(flaws):
            op = flaw.get("op", AtomicOp.ADD)
            size = flaw.get("size", 3)
            addr = line + 8 + flaw.get("offset", 0)
            length = flaw.get("length", 0)
            pending.append(port.write_nowait(addr, [(atomic_beat(addr, 8, 1), 0)] * (length + 1),
                                             length=length, size=size, burst=flaw.get("burst", Burst.INCR),
                                             lock=flaw.get("lock", 0), awid=index % 8,
                                             user=user(partition=self.pool.home[line], atomic=op)))
        for item in pending:
            await item.wait()

    # Storms that fill the slice's tables

    async def miss_storm(self):
        """Many reads of fresh lines of one slice at a long memory latency fill its MSHR table."""
        tb = self.tb
        slice_index = self.storm_index % self.cfg.num_slices
        lines = self._miss_storm_lines(self.storm_index)
        tb.set_memory_timing(read_latency=300)
        attributes = user(partition=STORM_PARTITION, hint=Hint.STREAM)
        pending = [tb.ports[i % self.cfg.num_ports].read_nowait(line, arid=8 + i % 8, user=attributes)
                   for i, line in enumerate(lines)]
        for item in pending:
            await item.wait()
        await self.failing_fill(slice_index)
        tb.set_memory_timing(read_latency=40)

    def _miss_storm_lines(self, storm_index):
        slice_index = storm_index % self.cfg.num_slices
        lines = []
        addr = 0x60_0000_0000 + storm_index * 0x10_0000
        while len(lines) < 96:
            if self.cfg.slice_of(addr) == slice_index:
                lines.append(addr)
            addr += 64
        return lines

    @staticmethod
    def _eviction_storm_sets(storm_index):
        return [100 + storm_index * 4 + k for k in range(4)]

    async def failing_fill(self, slice_index):
        """A fill that fails with a dozen requests joined to it, and a request as its fill returns."""
        tb = self.tb
        rng = self.rng
        addr = self.cfg.lines_in_set(slice_index, self._any_set(slice_index), 1,
                                     first_tag=self._fresh())[0]
        tb.inject_read_error(addr, rng.choice([Resp.SLVERR, Resp.DECERR]))
        attributes = user(partition=STORM_PARTITION)
        pending = [tb.ports[0].read_nowait(addr, arid=8, user=attributes)]
        await tb.cycles(30)
        for index in range(11):
            port = tb.ports[index % self.cfg.num_ports]
            if index % 3 == 2:
                pending.append(port.write_line_nowait(addr, random_line(rng), strb=0xFF << (8 * (index % 8)),
                                                      awid=8 + index % 8, user=attributes))
            else:
                pending.append(port.read_nowait(addr, arid=8 + index % 8, user=attributes))
        line = addr >> LINE_SHIFT
        while line not in tb.observer.mem_read_done:
            await tb.cycles(1)
        pending.append(tb.ports[0].read_nowait(addr, arid=9, user=attributes))
        for item in pending:
            await item.wait()
        tb.model.read_errors.pop(line, None)
        tb.memory_of(addr).read_errors.pop(line, None)

    async def eviction_storm(self):
        """Dirty evictions while the memory holds W fill the write-back buffer and write tracking."""
        tb = self.tb
        slice_index = self.storm_index % self.cfg.num_slices
        sets = self._eviction_storm_sets(self.storm_index)
        first = []
        second = []
        for set_index in sets:
            lines = self.cfg.lines_in_set(slice_index, set_index, 40, first_tag=self._fresh(256))
            first += lines[:20]
            second += lines[20:]
        port = tb.ports[0]
        attributes = user(partition=STORM_PARTITION)
        pending = [port.write_line_nowait(addr, random_line(self.rng), awid=8 + i % 8, user=attributes)
                   for i, addr in enumerate(first)]
        for item in pending:
            await item.wait()
        memory = tb.memories[slice_index]
        stall = memory.timing.stall
        latency = memory.timing.write_latency
        memory.timing.write_latency = 300
        memory.set_stall(stall, hold_w=True)

        async def release():
            await tb.cycles(400)
            tb.dut._log.info(f"eviction storm: at most {tb.observer.max_write_wait.get(slice_index, 0)} "
                             "memory writes waited for W")
            memory.set_stall(stall)
            await tb.cycles(400)
            memory.timing.write_latency = latency

        releaser = cocotb.start_soon(release())
        pending = [port.write_line_nowait(addr, random_line(self.rng), awid=8 + i % 8, user=attributes)
                   for i, addr in enumerate(second)]
        for item in pending:
            await item.wait()
        await releaser

    def _fresh(self, step=1):
        self.fresh_tag += step
        return self.fresh_tag

    # Register events under traffic

    async def occupancy_sample(self):
        regs = self.regs
        for slice_index in range(self.cfg.num_slices):
            for part in range(TRAFFIC_PARTITIONS):
                await regs.write_fields("MON_SELECT", slice=slice_index, partition=part)
                occupancy = await regs.read("MON_OCCUPANCY")
                stash = await regs.read("MON_STASH_OCCUPANCY")
                self.tb.quota.occupancy(slice_index, part, occupancy)
                if stash > occupancy:
                    raise ModelError(f"slice {slice_index} partition {part}: stash occupancy "
                                     f"{stash} above occupancy {occupancy}")

    def _scope(self, name):
        return self.defs[f"KN_MAINT_SCOPE_{name.upper()}"]

    async def maintenance_under_traffic(self, scopes=None):
        rng = self.rng
        defs = self.defs
        # Every operation and scope in turn
        scopes = scopes or self.traffic_scopes
        op = [defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_OP_CLEAN_INVALIDATE"]][self.maint_index % 2]
        scope = scopes[(self.maint_index // 2) % len(scopes)]
        self.maint_index += 1
        partition = rng.randrange(TRAFFIC_PARTITIONS)
        base = rng.choice(self.pool.lines)
        count = rng.randrange(1, 128)
        if self.ledger is not None:
            await self.ledger.pause()
        start = self.tb.now()
        await self.regs.maintenance(op, scope, base=base, lines=count, partition=partition)
        if self.ledger is not None:
            self._ledger_maintenance(op, scope, base, count, partition)
            self.ledger.resume()
        if scope == defs["KN_MAINT_SCOPE_RANGE"]:
            scoped = [addr for addr in self.pool.lines if base <= addr < base + 64 * count]
        elif scope == defs["KN_MAINT_SCOPE_PARTITION"]:
            scoped = partition_lines(self.tb.model, partition)
        else:
            scoped = sorted(line << LINE_SHIFT for line in self.tb.model.store.lines)
        self.check_cleaned(scoped, start)
        await self.occupancy_sample()

    def _ledger_maintenance(self, op, scope, base, count, partition):
        """A command that ran with none of the ledger's traffic in flight."""
        defs = self.defs
        branches = self.ledger.branches
        drop = op in (defs["KN_MAINT_OP_INVALIDATE"], defs["KN_MAINT_OP_CLEAN_INVALIDATE"])
        if scope == defs["KN_MAINT_SCOPE_PARTITION"]:
            if drop:
                branches.invalidate_partition(partition)
            else:
                branches.clean_partition(partition)
            return
        if scope == defs["KN_MAINT_SCOPE_RANGE"]:
            lines = [addr >> LINE_SHIFT for addr in self.ledger.lines if base <= addr < base + 64 * count]
        else:
            lines = [addr >> LINE_SHIFT for addr in self.ledger.lines]
        if drop:
            branches.invalidate(lines)
        else:
            branches.clean(lines)

    def check_cleaned(self, lines, start):
        """Lines of the scope that nothing wrote since the command started must be in memory."""
        model = self.tb.model
        busy = set()
        for state in model.ports:
            for queue in state.writes.values():
                for txn in queue:
                    busy |= {beat.line for beat in txn.beats}
        for addr in lines:
            line = addr >> LINE_SHIFT
            records = model.store.lines.get(line)
            if records is None or line in busy or line in model.store.uncertain_lines:
                continue
            if model.poison.get(line) or line in model.read_errors:
                continue
            if any(record.kind != "base" and (record.complete is None or record.complete >= start
                                              or record.issue >= start) for record in records):
                continue
            model.check_memory_line(addr, self.tb.memory_line(addr),
                                    what=f"memory after a clean that started at cycle {start}")

    async def partition_change(self):
        rng = self.rng
        part = rng.randrange(TRAFFIC_PARTITIONS)
        choice = rng.random()
        if choice < 0.4:
            mask = rng.choice(CHOICES["way_masks"] + [rng.getrandbits(16)])
            await self.regs.set_partition(part, mask=mask)
        elif choice < 0.8:
            capacity = rng.choice(CHOICES["capacities"] + [self.cfg.lines_per_slice])
            await self.regs.set_partition(part, capacity=capacity)
            self.tb.quota.set_quota(part, capacity)
        else:
            await self.regs.set_partition(part, stash=rng.choice(CHOICES["stash_limits"] + [self.cfg.lines_per_slice]))

    async def power_change(self):
        if self.power_busy:
            if await self.regs.power_busy():
                return
            self.power_busy = False
        mask = self.power_masks[self.power_index % len(self.power_masks)]
        self.power_index += 1
        if self.ledger is not None:
            # The ledger cannot tell when the flush reaches a line, so its traffic waits for the change
            await self.ledger.pause()
        self.tb.dut._log.info(f"cycle {self.tb.now()}: WAY_POWER {mask:#06x}")
        await self.regs.write("WAY_POWER", mask)
        self.power_busy = True
        if self.ledger is not None:
            await self.power_settle()
            self.ledger.branches.power(mask)
            self.ledger.resume()

    async def power_settle(self):
        await self.regs.wait_power(50)
        self.power_busy = False

    async def regulator_window(self):
        """A regulated partition commits at most BURST + RATE x (T / 256 + 1) + 16 misses in T cycles."""
        rng = self.rng
        part = rng.randrange(TRAFFIC_PARTITIONS)
        rate = rng.choice(CHOICES["regulator_rates"])
        burst = rng.choice(CHOICES["regulator_bursts"])
        slice_index = rng.randrange(self.cfg.num_slices)
        await self.regs.write_fields("PART_REGULATOR", part, rate=rate, burst=burst, enable=1)
        start = self.tb.now()
        before = await self.regs.monitor(slice_index, part)
        # Misses of the partition to fresh lines of the slice, more than the tokens allow
        port = self.tb.ports[rng.randrange(self.cfg.num_ports)]
        attributes = user(partition=part, hint=Hint.STREAM)
        misses = []
        for index in range(48):
            addr = self.cfg.lines_in_set(slice_index, self._any_set(slice_index), 1,
                                         first_tag=self._fresh())[0]
            misses.append(port.read_nowait(addr, arid=24 + index % 8, user=attributes))
        await self.tb.cycles(rng.randrange(600, 1200))
        after = await self.regs.monitor(slice_index, part)
        cycles = self.tb.now() - start
        committed = (after["misses"] - before["misses"]) & 0xFFFFFFFF
        bound = burst + rate * (cycles / 256 + 1) + 16
        if committed > bound:
            raise ModelError(f"partition {part} slice {slice_index}: {committed} misses in "
                             f"{cycles} cycles, regulator bound {bound:.0f}")
        if committed >= burst + rate * cycles / 256 - 2:
            coverage.sample_regulator("throttled")
            coverage.sample_hazard("6_regulated_misses_beside_hits")
        await self.regs.write_fields("PART_REGULATOR", part, rate=256, burst=64, enable=0)
        for item in misses:
            await item.wait()

    async def controller(self, phase, done):
        rng = self.rng
        events = [self.maintenance_under_traffic, self.partition_change, self.power_change,
                  self.occupancy_sample, self.regulator_window, self.share_change,
                  self.maintenance_under_traffic, self.partition_change]
        if self.power_at_start or phase not in self.power_phases:
            events.remove(self.power_change)
        if self.ledger is not None:
            events += [self.ledger_table_write] * self.ledger.case["table_writes_per_round"]
        while not done.is_set():
            rng.shuffle(events)
            for event in events:
                await self.tb.cycles(rng.randrange(50, 250))
                if done.is_set():
                    break
                await event()

    async def ledger_table_write(self):
        await self.ledger.change_and_check(self.regs)

    async def share_change(self):
        await self.regs.write_fields("INTERNAL_SHARE", slots=self.rng.choice(CHOICES["share_slots"]))

    # Quiet points

    async def quiesce(self):
        await self.power_settle()
        await self.tb.drain()

    async def check_invariants(self, probe=True):
        """Occupancy equals the lines that hit and stays within the quotas and the powered ways."""
        tb = self.tb
        regs = self.regs
        await self.quiesce()
        self.mark("quiet point")
        occupancy = {}
        for slice_index in range(self.cfg.num_slices):
            total = 0
            for part in range(PARTITIONS):
                await regs.write_fields("MON_SELECT", slice=slice_index, partition=part)
                value = await regs.read("MON_OCCUPANCY")
                stash = await regs.read("MON_STASH_OCCUPANCY")
                if stash > value:
                    raise ModelError(f"slice {slice_index} partition {part}: stash occupancy "
                                     f"{stash} above occupancy {value}")
                tb.quota.occupancy(slice_index, part, value)
                total += value
            tb.quota.slice_total(slice_index, [total], powered_ways=bin(regs.way_power).count("1"))
            occupancy[slice_index] = total
        self.mark("occupancy of every partition")
        if self.ledger is not None:
            await self.ledger.check(regs, "quiet point")
        if probe:
            await self.probe_lines(occupancy)
            self.mark("probes")

    async def probe_lines(self, occupancy):
        """Read every line that could be cached once; the hits of each slice must equal its occupancy.

        The probes use the I/O port, the no-allocate hint and a partition of
        their own, so they change no line and their hits are counted apart. A
        line held in two ways, or a counter that lost track of the tags,
        makes the two differ.
        """
        tb = self.tb
        model = tb.model
        port = tb.ports[self.cfg.num_core_ports % self.cfg.num_ports]
        before = {s: await tb.regs.monitor(s, PROBE_PARTITION) for s in range(self.cfg.num_slices)}
        lines = sorted(set(model.installs) | set(model.store.lines))
        pending = []
        attributes = user(partition=PROBE_PARTITION, hint=Hint.NO_ALLOCATE)
        for index, line in enumerate(lines):
            pending.append(port.read_nowait(line << LINE_SHIFT, arid=index % 16, user=attributes))
            if len(pending) >= 64:
                await pending.pop(0).wait()
        for item in pending:
            await item.wait()
        await tb.drain()
        for slice_index in range(self.cfg.num_slices):
            after = await tb.regs.monitor(slice_index, PROBE_PARTITION)
            hits = (after["hits"] - before[slice_index]["hits"]) & 0xFFFFFFFF
            misses = (after["misses"] - before[slice_index]["misses"]) & 0xFFFFFFFF
            probed = sum(1 for line in lines if self.cfg.slice_of(line << LINE_SHIFT) == slice_index)
            if hits + misses != probed:
                raise ModelError(f"slice {slice_index}: {probed} probes counted as {hits} hits "
                                 f"and {misses} misses")
            if hits != occupancy[slice_index]:
                raise ModelError(f"slice {slice_index}: occupancy {occupancy[slice_index]}, "
                                 f"but {hits} distinct lines hit")
        tb.dut._log.info(f"probes: {len(lines)} lines, occupancy {occupancy}")

    async def invalidate_quiet(self):
        """Invalidate of one scope with nothing in flight: the lines fall back to memory's content."""
        tb = self.tb
        defs = self.defs
        scope = self.invalidate_scopes[self.invalidate_index % len(self.invalidate_scopes)]
        self.invalidate_index += 1
        partition = self.rng.randrange(TRAFFIC_PARTITIONS)
        base = self.rng.choice(self.pool.lines)
        count = self.rng.randrange(1, 256)
        await self.quiesce()
        await self.regs.write_fields("INTERNAL_SHARE", slots=16)
        await self.regs.maintenance(defs["KN_MAINT_OP_INVALIDATE"], scope, base=base, lines=count,
                                    partition=partition)
        model = tb.model
        if scope == defs["KN_MAINT_SCOPE_RANGE"]:
            lines = [(base >> LINE_SHIFT) + k for k in range(count)]
        elif scope == defs["KN_MAINT_SCOPE_PARTITION"]:
            lines = [addr >> LINE_SHIFT for addr in partition_lines(model, partition)]
        else:
            lines = sorted(set(model.installs) | set(model.store.lines))
        model.invalidated(tb.memory_line, lines)
        if self.ledger is not None:
            self._ledger_maintenance(defs["KN_MAINT_OP_INVALIDATE"], scope, base, count, partition)
        for slice_index in range(self.cfg.num_slices):
            parts = range(PARTITIONS) if scope == defs["KN_MAINT_SCOPE_ALL"] else (
                [partition] if scope == defs["KN_MAINT_SCOPE_PARTITION"] else [])
            for part in parts:
                state = await self.regs.monitor(slice_index, part)
                if state["occupancy"] or state["stash_occupancy"]:
                    raise ModelError(f"slice {slice_index} partition {part} holds "
                                     f"{state['occupancy']} lines after an invalidate of its scope")

    # ECC with the traffic stopped: the flip lands on the next write of the slice

    def _ecc_line(self, slice_index):
        return self.cfg.lines_in_set(slice_index, self._any_set(slice_index), 1,
                                     first_tag=self._fresh())[0]

    async def _flip_into(self, slice_index, addr, tag=False, double=False, granule=0,
                         bit0=3, bit1=40, read=False):
        """Arm a flip and make the write that takes it; False when no write of the slice took it."""
        tb = self.tb
        await arm_ecc(tb, slice_index, granule=granule, double=double, tag=tag, bit0=bit0, bit1=bit1)
        attributes = user(partition=ECC_PARTITION)
        if read:
            pending = tb.ports[0].read_nowait(addr, user=attributes)
        else:
            pending = tb.ports[0].write_line_nowait(addr, random_line(self.rng), user=attributes)
        await pending.wait()
        await tb.cycles(10)
        if await self.regs.read_field("ECC_INJECT", "arm"):
            await self.regs.write("ECC_INJECT", 0)
            return None
        return pending

    async def ecc_step(self):
        tb = self.tb
        regs = self.regs
        model = tb.model
        await self.quiesce()
        await self.power_settle()
        await self.pop_error_log()
        step = ECC_STEPS[self.ecc_index % len(ECC_STEPS)]
        self.ecc_index += 1
        slice_index = self.rng.randrange(self.cfg.num_slices)
        addr = self._ecc_line(slice_index)
        granule = self.rng.randrange(8)
        port = tb.ports[0]
        attributes = user(partition=ECC_PARTITION)
        tb.dut._log.info(f"cycle {tb.now()}: ECC step {step}, slice {slice_index}, line {addr:#x}, "
                         f"granule {granule}")
        if step == "data_single":
            if await self._flip_into(slice_index, addr, granule=granule) is None:
                return self._flip_missed(step, slice_index)
            model.inject_ecc(addr, granule, bits=1)
            read = await port.read(addr, user=attributes)
            assert read.resp == [Resp.OKAY]
            self._ecc_checked("data_single_read")
            await tb.cycles(200)
        elif step in ("data_double", "data_double_evicted"):
            if await self._flip_into(slice_index, addr, granule=granule, double=True) is None:
                return self._flip_missed(step, slice_index)
            model.inject_ecc(addr, granule, bits=2)
            read = await port.read(addr, user=attributes)
            assert read.resp == [Resp.SLVERR], f"read of an uncorrectable line: {read.resp}"
            self._ecc_checked("data_double_read")
            if step == "data_double_evicted":
                # Written back without the poisoned granule, so memory keeps its older bytes there
                await regs.maintenance(self.defs["KN_MAINT_OP_CLEAN_INVALIDATE"],
                                       self.defs["KN_MAINT_SCOPE_RANGE"], base=addr, lines=1)
                model.invalidated(tb.memory_line, [addr >> LINE_SHIFT])
                self._ecc_checked("data_double_evicted")
                read = await port.read(addr, user=attributes)
                assert read.resp == [Resp.OKAY]
                return
            target = addr + granule * 8
            failed = await port.write(target, [(atomic_beat(target, 8, 1), 0)], size=3,
                                      user=user(partition=ECC_PARTITION, atomic=AtomicOp.ADD))
            assert failed.resp == [Resp.SLVERR] and failed.buser == 0
            self._ecc_checked("data_double_atomic")
            partial = await port.write_line(addr, random_line(self.rng), strb=0x0F << (8 * granule),
                                            user=attributes)
            assert partial.resp == [Resp.SLVERR]
            self._ecc_checked("data_double_partial_write")
            healed = await port.write_line(addr, random_line(self.rng), strb=0xFF << (8 * granule),
                                           user=attributes)
            assert healed.resp == [Resp.OKAY]
            read = await port.read(addr, user=attributes)
            assert read.resp == [Resp.OKAY]
            self._ecc_checked("data_double_healed")
        elif step == "tag_single":
            if await self._flip_into(slice_index, addr, tag=True, bit0=9 + self.rng.randrange(20)) is None:
                return self._flip_missed(step, slice_index)
            before = await regs.read("ERR_CNT_TAG_CORR")
            read = await port.read(addr, user=attributes)
            assert read.resp == [Resp.OKAY]
            assert await regs.read("ERR_CNT_TAG_CORR") == before + 1
            self._ecc_checked("tag_single_lookup")
        elif step == "tag_double_other":
            if await self._flip_into(slice_index, addr, tag=True, double=True, bit0=10, bit1=30) is None:
                return self._flip_missed(step, slice_index)
            model.inject_tag_error(addr)
            # Lookups may find the error until the way is invalidated, and each gets SLVERR
            responses = []
            for _ in range(4):
                read = await port.read(addr, user=attributes)
                responses.append(read.resp[0])
                if read.resp[0] != Resp.SLVERR:
                    break
                # The way is lost with its dirty data
                model.invalidated(tb.memory_line, [addr >> LINE_SHIFT])
            assert responses[0] == Resp.SLVERR, f"lookup of a set with an uncorrectable tag: {responses}"
            assert responses[-1] == Resp.OKAY, f"the way with the error was not invalidated: {responses}"
            model.clear_tag_errors()
            self._ecc_checked("tag_double_other_way")
        elif step == "tag_double_pending":
            tb.set_memory_timing(read_latency=300)
            await arm_ecc(tb, slice_index, tag=True, double=True, bit0=9, bit1=12)
            pending = [port.read_nowait(addr, arid=1, user=attributes)]
            await tb.cycles(30)
            for index in range(4):
                pending.append(tb.ports[index % self.cfg.num_ports].write_line_nowait(
                    addr, random_line(self.rng), strb=0xFF << (8 * index), awid=index,
                    user=attributes))
            for item in pending:
                await item.wait()
                assert item.resp[0] == Resp.OKAY
            tb.set_memory_timing(read_latency=40)
            taken = not await regs.read_field("ECC_INJECT", "arm")
            if not taken:
                await regs.write("ECC_INJECT", 0)
            # The repaired way keeps the line and every merged write
            read = await tb.ports[1 % self.cfg.num_ports].read(addr, user=attributes)
            assert read.resp == [Resp.OKAY]
            if not taken:
                return self._flip_missed(step, slice_index)
            self._ecc_checked("tag_double_pending_way")
        elif step == "data_single_scrub":
            if await self._flip_into(slice_index, addr, granule=granule) is None:
                return self._flip_missed(step, slice_index)
            model.inject_ecc(addr, granule, bits=1)
            before = await regs.read("ERR_CNT_DATA_CORR")
            await regs.write_fields("INTERNAL_SHARE", slots=16)
            await regs.write_fields("SCRUB_CTRL", enable=1, interval=1)
            # One pass of the scrubber visits every way of the slice
            for _ in range(2 * self.cfg.lines_per_slice // 500 + 2):
                await tb.cycles(500)
                if await regs.read("ERR_CNT_DATA_CORR") != before:
                    break
            await regs.write_fields("SCRUB_CTRL", enable=0, interval=1024)
            assert await regs.read("ERR_CNT_DATA_CORR") == before + 1, "the scrubber found the error once"
            self._ecc_checked("data_single_scrub")
        await self.pop_error_log()

    def _ecc_checked(self, outcome):
        coverage.sample_ecc(outcome)
        self.ecc_checked[outcome] += 1
        self.ecc_retries = 0

    def _flip_missed(self, step, slice_index):
        """No write of the slice took the flip, so nothing was checked: count it and run the step again."""
        tb = self.tb
        self.ecc_missed.append((step, slice_index, tb.now()))
        tb.dut._log.warning(f"cycle {tb.now()}: ECC step {step} in slice {slice_index}: "
                            "the flip was not applied, the step runs again")
        self.ecc_index -= 1
        self.ecc_retries += 1
        if self.ecc_retries >= ECC_RETRIES:
            raise AssertionError(f"ECC step {step}: the flip was not applied in {ECC_RETRIES} attempts "
                                 f"in a row ({self.ecc_missed[-ECC_RETRIES:]})")

    def check_ecc_outcomes(self):
        """Every ECC outcome was checked at least once in the run."""
        tb = self.tb
        tb.checks["ecc_outcomes_checked"] = dict(self.ecc_checked)
        tb.checks["ecc_flips_not_applied"] = [list(item) for item in self.ecc_missed]
        missing = [outcome for outcome, count in self.ecc_checked.items() if not count]
        assert not missing, f"ECC outcomes never checked: {', '.join(missing)}"

    async def pop_error_log(self):
        regs = self.regs
        for _ in range(16):
            info = await regs.read("ERR_LOG_INFO")
            if not regs.field("ERR_LOG_INFO", "VALID", info):
                break
            await regs.read("ERR_LOG_ADDR_LO")
            await regs.read("ERR_LOG_ADDR_HI")
            await regs.write_fields("ERR_CTRL", pop=1)
        await regs.write("IRQ_STATUS", 0x3F)

    # Memory errors for the next phase

    def set_memory_errors(self):
        tb = self.tb
        tb.clear_memory_errors()
        rng = self.rng
        for slice_index in range(self.cfg.num_slices):
            lines = self.pool.by_slice[slice_index]
            for addr in rng.sample(lines, 2):
                tb.inject_read_error(addr, rng.choice([Resp.SLVERR, Resp.DECERR]))
            for addr in rng.sample(lines, 2):
                tb.inject_write_error(addr, rng.choice([Resp.SLVERR, Resp.DECERR]))

    # Reset

    async def reset_in_traffic(self, traffic):
        tb = self.tb
        await tb.cycles(self.rng.randrange(200, 1200))
        self.stop = True
        for task in traffic + self.tasks:
            task.cancel()
        self.tasks = []
        await tb.reset()
        await tb.wait_init()
        tb.quota = CoveredQuota(self.cfg, tb.model)
        if self.ledger is not None:
            self.ledger.reset()
        self.power_busy = False
        self.stop = False
        for state in self.pair_ids.values():
            state.clear()

    # The run

    def _backpressure(self, level):
        tb = self.tb
        for port in tb.ports:
            port.set_stall(r_stall=level, b_stall=level, aw_stall=level / 2, w_stall=level / 2,
                           ar_stall=level / 2)
        tb.set_memory_timing(jitter=int(60 * level), stall=level)

    async def phase(self, index):
        tb = self.tb
        rng = self.rng
        self._backpressure(rng.choice(CHOICES["backpressure"]) if index else 0.0)
        tb.set_memory_timing(read_latency=rng.choice(CHOICES["read_latencies"]),
                             write_latency=rng.choice(CHOICES["write_latencies"]))
        if index % 2:
            await self.regs.write_fields("SCRUB_CTRL", enable=1, interval=rng.choice(CHOICES["scrub_intervals"]))
        count = self.operations // (self.phases * self.cfg.num_ports)
        if self.ledger is not None:
            await self.ledger.setup(self.regs)
        traffic = [cocotb.start_soon(self.port_stream(port, count)) for port in tb.ports]
        if self.ledger is not None:
            traffic.append(cocotb.start_soon(self.ledger.run(self.ledger.case["requests_per_phase"])))
        if index == self.reset_phase:
            await self.reset_in_traffic(traffic)
            return
        done = Event()
        control = cocotb.start_soon(self.controller(index, done))
        if self.power_at_start and index in self.power_phases:
            await self.power_change()
        if self.storm_index % 2 == 0:
            await self.miss_storm()
        else:
            await self.eviction_storm()
        self.storm_index += 1
        for task in traffic:
            await task
        for task in self.tasks:
            await task
        self.tasks = []
        done.set()
        await control
        await self.regs.write_fields("SCRUB_CTRL", enable=0, interval=1024)
        self._backpressure(0.0)

    def mark(self, step):
        """Log the cycles each step of the run took."""
        now = self.tb.now()
        self.tb.dut._log.info(f"cycle {now}: {step} took {now - self.last_mark} cycles")
        self.steps.append((step, now - self.last_mark))
        self.last_mark = now

    def save_steps(self):
        """Cycles of every step and of every maintenance and power wait, for sizing the run."""
        tb = self.tb
        tb.build_dir.mkdir(parents=True, exist_ok=True)
        record = {"cycles": tb.now(), "steps": self.steps, "waits": tb.regs.completed,
                  "ecc_outcomes_checked": self.ecc_checked,
                  "ecc_flips_not_applied": [list(item) for item in self.ecc_missed]}
        if self.ledger is not None:
            record["ledger"] = self.ledger.summary()
        (tb.build_dir / f"steps_seed{tb.seed}.json").write_text(json.dumps(record, indent=1) + "\n")

    async def run(self):
        tb = self.tb
        self.last_mark = tb.now()
        await self.illegal_sweep()
        self.mark("illegal sweep")
        for index in range(self.phases):
            if index:
                self.set_memory_errors()
            await self.phase(index)
            await self.quiesce()
            tb.clear_memory_errors()
            self.mark(f"phase {index} traffic")
            if index in self.invariant_phases:
                await self.check_invariants(probe=True)
                self.mark(f"phase {index} invariants")
            await self.invalidate_quiet()
            self.mark(f"phase {index} invalidate")
            # With nothing in flight every line of the scope must reach memory
            await self.maintenance_under_traffic(self.quiet_scopes)
            self.mark(f"phase {index} quiet maintenance")
            if index in self.power_phases and not self.power_at_start:
                await self.power_change()
            await self.power_settle()
            self.mark(f"phase {index} power change")
            await self.ecc_step()
            await self.ecc_step()
            self.mark(f"phase {index} ECC steps")
        # The last scopes not yet run, then the end checks
        while self.invalidate_index < len(self.invalidate_scopes):
            await self.invalidate_quiet()
        while self.ecc_index < len(ECC_STEPS):
            await self.ecc_step()
        self.check_ecc_outcomes()
        self.mark("remaining invalidates and ECC steps")
        await self.check_invariants(probe=True)
        self.mark("final invariants")

        # The end: a clean and invalidate of all lines leaves memory equal to the model and
        # every partition empty
        await self.regs.write_fields("INTERNAL_SHARE", slots=16)
        await self.regs.maintenance(self.defs["KN_MAINT_OP_CLEAN_INVALIDATE"],
                                    self.defs["KN_MAINT_SCOPE_ALL"])
        await tb.drain()
        self.mark("final clean and invalidate")
        await tb.compare_memory()
        for slice_index in range(self.cfg.num_slices):
            for part in range(PARTITIONS):
                await self.regs.write_fields("MON_SELECT", slice=slice_index, partition=part)
                if await self.regs.read("MON_OCCUPANCY"):
                    raise ModelError(f"slice {slice_index} partition {part} not empty after a "
                                     "clean and invalidate of all lines")
        tb.checks["memory_after_clean_all"] = "passed"
        tb.checks["responses"] = "passed"
        tb.save()
        tb.check()


@cocotb.test()
async def all_features(dut):
    operations = int(os.environ.get("KN_TB_OPERATIONS", "2400"))
    phases = int(os.environ.get("KN_TB_PHASES", "5"))
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40), stall_limit=20000)
    await tb.start()
    case = CASES[os.environ["KN_TB_CASE"]] if os.environ.get("KN_TB_CASE") else None
    run = AllFeatures(tb, operations, phases, reset_phase=phases // 2, case=case)
    try:
        await run.run()
    finally:
        run.save_steps()
