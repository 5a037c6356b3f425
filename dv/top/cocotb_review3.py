"""Cases of the review of the pipelined data path and the table changes, driven at the ports."""

import cocotb

import kn_cases
from model import Hint, Resp, user
from model.config import LINE_SHIFT, PARTITIONS
from top.env import KnTb
from top.memory import Timing
from top.stimulus import FULL, lines_of_slice, random_line

POWER = kn_cases.load("top_power")
CASES = kn_cases.load("top_review3")

# Data banks are selected by set[1:0]
BANKS = 4


class Trace:
    """Memory handshakes by line and cycle, and per-cycle hooks, beside the environment's monitor."""

    def __init__(self, tb):
        self.tb = tb
        self.mem_ar = {}    # line -> cycles of memory AR
        self.mem_r = {}     # line -> (cycle, RRESP) of memory R
        self.mem_aw = {}    # line -> cycles of memory AW
        self.on_mem_ar = None
        self.each_cycle = []
        sample = tb._sample_memory

        def traced(vectors, now):
            returned = []
            for index in tb._ports_of(vectors["m_r"]):
                sig = tb.m_sig[index]
                addr = tb.mem_checkers[index].reads.get(int(sig["rid"].value))
                returned.append((addr, int(sig["rresp"].value)))
            sample(vectors, now)
            for index in tb._ports_of(vectors["m_ar"]):
                addr = int(tb.m_sig[index]["araddr"].value)
                self.mem_ar.setdefault(addr >> LINE_SHIFT, []).append(now)
                if self.on_mem_ar is not None:
                    self.on_mem_ar(index, addr, now)
            for addr, resp in returned:
                if addr is not None:
                    self.mem_r.setdefault(addr >> LINE_SHIFT, []).append((now, resp))
            for index in tb._ports_of(vectors["m_aw"]):
                addr = int(tb.m_sig[index]["awaddr"].value)
                self.mem_aw.setdefault(addr >> LINE_SHIFT, []).append(now)
            for hook in self.each_cycle:
                hook(vectors, now)

        tb._sample_memory = traced

    def reads_between(self, addr, start, end):
        return [cycle for cycle in self.mem_ar.get(addr >> LINE_SHIFT, []) if start <= cycle <= end]

    async def memory_read_of(self, addr, after=0):
        """Cycle of the first memory AR of a line at or after `after`."""
        while True:
            cycles = [c for c in self.mem_ar.get(addr >> LINE_SHIFT, []) if c >= after]
            if cycles:
                return cycles[0]
            self.tb.check()
            await self.tb.cycles(1)

    async def memory_return_of(self, addr, after=0):
        while True:
            done = [c for c, _ in self.mem_r.get(addr >> LINE_SHIFT, []) if c >= after]
            if done:
                return done[0]
            self.tb.check()
            await self.tb.cycles(1)


async def settle(tb, items):
    """Wait for every response; a hang ends in the testbench's watchdog."""
    while not all(item.event.is_set() for item in items):
        tb.check()
        await tb.cycles(16)
    tb.check()


async def until(tb, cycle):
    if cycle > tb.now():
        await tb.cycles(cycle - tb.now())


def lines_in_bank(cfg, slice_index, bank, count, start, avoid_sets=()):
    """Lines of one slice in one data bank, one per set while sets last."""
    found = []
    used = set(avoid_sets)
    addr = start
    while len(found) < count:
        set_index = cfg.set_of(addr)
        if cfg.slice_of(addr) == slice_index and set_index % BANKS == bank and set_index not in used:
            found.append(addr)
            used.add(set_index)
            if len(used) >= cfg.num_sets // BANKS:
                used = set(avoid_sets)
        addr += 64
    return found


def partial_strobes(index):
    return (0x0F0F << (8 * (index % 7))) | (1 << (63 - index % 13))


def outstanding_at(writes, cycle):
    """Writes whose AW was accepted by `cycle` and whose B had not come yet."""
    return sum(1 for w in writes if w.issued is not None and w.issued <= cycle
               and (w.done is None or w.done > cycle))


async def warm(tb, lines, port=0):
    """Full-line writes allocate without a fetch, so the lines hit afterwards."""
    pending = [tb.ports[port].write_line_nowait(addr, random_line(tb.rng), awid=index % 8)
               for index, addr in enumerate(lines)]
    await settle(tb, pending)


# Case 1


@cocotb.test()
async def power_down_dirty_way(dut):
    """Dirty lines in a way being powered down, read and written while its flush walks."""
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    trace = Trace(tb)
    cfg = tb.cfg
    rng = tb.rng
    regs = tb.regs
    done_mask = regs.defs["KN_IRQ_STATUS_POWER_DONE_MASK"]
    early_hits = 0
    flush_writes = 0
    for round_index, way in enumerate(POWER["power_down_dirty_way"]["ways"]):
        # Fresh sets spread over the walk, filled in order, so line k of a set sits in way k
        sets = [8 + 32 * k + round_index for k in range(cfg.num_sets // 32)]
        groups = [cfg.lines_in_set(s, set_index, 16, first_tag=0x3000 + 0x400 * round_index)
                  for s in range(cfg.num_slices) for set_index in sets]
        fill = []
        for index in range(16):
            for group in groups:
                fill.append(tb.ports[0].write_line_nowait(group[index], random_line(rng),
                                                          awid=index % 8))
        await settle(tb, fill)
        targets = [group[way] for group in groups]

        start = tb.now()
        await regs.write("WAY_POWER", 0xFFFF & ~(1 << way))
        traffic = []
        reads = []
        busy = True
        sweep = 0
        while busy:
            batch = []
            for index, addr in enumerate(targets):
                read = tb.ports[1].read_nowait(addr, arid=index % 8)
                reads.append((addr, read))
                batch.append(read)
                batch.append(tb.ports[0].write_line_nowait(
                    addr, random_line(rng), strb=partial_strobes(index + sweep), awid=index % 8))
                if index % 3 == 0:
                    other = groups[index][(way + 1 + sweep) % 16]
                    batch.append(tb.ports[1].read_nowait(other, arid=8 + index % 4))
            traffic += batch
            sweep += 1
            await settle(tb, batch)
            busy = await regs.power_busy("power-down flush sweep")
        end = tb.now()
        assert await regs.read("IRQ_STATUS") & done_mask, "POWER_DONE after the power-down"
        await regs.write("IRQ_STATUS", done_mask)

        # A read with no memory read of its line since the power-down started found the
        # dirty copy in the way, because any later copy would have been fetched again
        for addr, read in reads:
            if not trace.reads_between(addr, start, read.done):
                early_hits += 1
        flush_writes += sum(1 for addr in targets for cycle in trace.mem_aw.get(addr >> LINE_SHIFT, [])
                            if start <= cycle <= end)

        # Everything reads back with the way off, then the way comes back
        back = [tb.ports[i % 2].read_nowait(addr, arid=i % 8)
                for i, group in enumerate(groups) for addr in group]
        await settle(tb, back)
        await regs.write("WAY_POWER", 0xFFFF)
        await regs.wait_power(50)
        await regs.write("IRQ_STATUS", done_mask)

    dut._log.info(f"way lines read as hits during the flush: {early_hits}, "
                  f"memory writes of way lines during the flush: {flush_writes}")
    tb.checks["review3_case1"] = {"early_hits": early_hits, "flush_writes": flush_writes}
    assert early_hits > 0, "no read of a line of the way hit before the flush reached its set"
    assert flush_writes > 0, "the flush wrote no line of the way to memory"
    await tb.finish()


# Case 2


@cocotb.test()
async def fill_errors_mshr_full(dut):
    """The MSHR table full of read misses, more waiting, and a run of 64 DECERR fills."""
    tb = KnTb(dut, timing=Timing(read_latency=300, write_latency=30))
    await tb.start()
    trace = Trace(tb)
    cfg = tb.cfg
    target = 0
    state = {}

    def on_mem_ar(slice_index, addr, now):
        if slice_index != target:
            return
        number = state["memory_reads"]
        state["memory_reads"] += 1
        if state["first"] <= number < state["first"] + 64:
            tb.inject_read_error(addr, Resp.DECERR)

    def each_cycle(vectors, now):
        state["accepted"] += bin(vectors["s_ar"]).count("1")
        waiting = state["accepted"] - state["memory_reads"]
        if len(tb.mem_checkers[target].reads) >= 64 and waiting > 0:
            state["full_cycles"] += 1
            state["most_waiting"] = max(state["most_waiting"], waiting)

    trace.on_mem_ar = on_mem_ar
    trace.each_cycle.append(each_cycle)
    summary = []
    # (read latency, memory read that starts the failing run, reads)
    for index, (latency, first, count) in enumerate(((300, 0, 96), (200, 16, 128), (120, 8, 112))):
        tb.set_memory_timing(read_latency=latency)
        lines = lines_of_slice(cfg, target, count, start=0x60_0000_0000 + index * 0x100_0000)
        state.update(memory_reads=0, accepted=0, first=first, full_cycles=0, most_waiting=0)
        reads = [tb.ports[i % cfg.num_ports].read_nowait(addr, arid=i % 8)
                 for i, addr in enumerate(lines)]
        await settle(tb, reads)
        failed = sum(1 for read in reads if read.resp == [Resp.DECERR])
        summary.append((latency, first, count, failed, state["full_cycles"], state["most_waiting"]))
        dut._log.info(f"latency {latency}: {failed} DECERR reads of {count}, "
                      f"{state['full_cycles']} cycles with 64 memory reads outstanding and "
                      f"up to {state['most_waiting']} misses waiting")
        assert failed == 64, f"{failed} reads got DECERR, 64 fills failed"
        assert state["full_cycles"] > 0, "no miss waited while the MSHR table was full"
        tb.clear_memory_errors()
    tb.checks["review3_case2"] = summary
    await tb.finish()


# Case 3


@cocotb.test()
async def read_hit_behind_locked_bank(dut):
    """Partial writes from both ports to one line of bank 0, a read hit in bank 1, then silence."""
    tb = KnTb(dut)
    await tb.start()
    cfg = tb.cfg
    rng = tb.rng
    target = 0
    line_x = lines_in_bank(cfg, target, 0, 1, start=0x61_0000_0000)[0]
    hits = lines_in_bank(cfg, target, 1, 16, start=0x62_0000_0000)
    await warm(tb, [line_x] + hits)
    covered = 0
    deepest = 0
    rounds = 0
    # Nothing follows the reads of a round, because a later read that is answered would
    # wake a stuck one. About eight writes fill the bank queue behind the row lock, while
    # many more fill the replay queue and keep ingress from picking the reads. A stream of
    # reads also has reads answered just before the last one arrives.
    plan = [(total, 1, offset) for total in (8, 12) for offset in range(0, 14)]
    plan += [(10, 3, offset) for offset in range(0, 13)]
    for total, count, offset in plan:
        writes = [tb.ports[index % 2].write_line_nowait(
            line_x, random_line(rng), strb=partial_strobes(index + offset), awid=index // 2 % 4)
            for index in range(total)]
        await tb.cycles(offset)
        reads = []
        for number in range(count):
            reads.append(tb.ports[(offset + number) % 2].read_nowait(
                hits[(offset + number) % len(hits)], arid=1 + number % 4))
            await tb.cycles(1)
        await settle(tb, writes + reads)
        last = reads[-1]
        depth = outstanding_at(writes, last.issued)
        dut._log.info(f"{total} partial writes, {count} reads from {offset} cycles into them: "
                      f"{depth} writes waiting at the last AR, answered after "
                      f"{[read.done - read.issued for read in reads]} cycles")
        deepest = max(deepest, depth)
        covered += depth >= 8
        rounds += 1
    dut._log.info(f"{covered} of {rounds} rounds sent a read while 8 or more partial writes "
                  f"to the bank 0 line waited, at most {deepest}")
    tb.checks["review3_case3"] = {"rounds": rounds, "covered": covered, "deepest": deepest}
    assert covered > 0, "no read met 8 waiting partial writes"
    await tb.finish()


# Case 4


@cocotb.test()
async def merge_walk_beside_locked_row(dut):
    """Partial write hits queued on one locked row while a fill walks a read and then a write."""
    latency = 60
    tb = KnTb(dut, timing=Timing(read_latency=latency, write_latency=30))
    await tb.start()
    trace = Trace(tb)
    cfg = tb.cfg
    rng = tb.rng
    target = 0
    line_x = lines_in_bank(cfg, target, 0, 1, start=0x63_0000_0000)[0]
    await warm(tb, [line_x])
    covered = 0
    rounds = 0
    misses = lines_in_bank(cfg, target, 1, 80, start=0x64_0000_0000, avoid_sets=(cfg.set_of(line_x),))
    # One or two read secondaries ahead of the write secondary shift the walk by a cycle
    for readers in (1, 2):
        for lead in range(6, 40):
            line_m = misses[rounds]
            waits = [tb.ports[0].read_nowait(line_m, arid=1)]
            for number in range(readers):
                await tb.cycles(3)
                waits.append(tb.ports[1].read_nowait(line_m, arid=2 + number))
            await tb.cycles(3)
            merged = tb.ports[0].write_line_nowait(line_m, random_line(rng), strb=0xFF00FF << 8,
                                                   awid=3)
            fill = await trace.memory_read_of(line_m, after=tb.now() - 20) + latency
            await until(tb, fill - lead)
            writes = []
            for number in range(12):
                for port in tb.ports:
                    writes.append(port.write_line_nowait(line_x, random_line(rng),
                                                         strb=partial_strobes(number + lead),
                                                         awid=4 + number % 4))
            dut._log.info(f"round {rounds}: {readers} read secondaries, partial writes "
                          f"{lead} cycles before the fill of {line_m:#x}")
            await settle(tb, waits + [merged] + writes)
            returned = await trace.memory_return_of(line_m, after=fill - 5)
            joined = merged.issued is not None and merged.issued < returned
            depth = outstanding_at(writes, returned)
            covered += joined and depth >= 8
            rounds += 1
            dut._log.info(f"{readers} read secondaries, partial writes from {lead} cycles "
                          f"before the fill: {depth} waiting at the fill, write secondary "
                          f"{'joined' if joined else 'late'}")
    dut._log.info(f"{covered} of {rounds} fills returned with the write secondary joined and "
                  "8 or more partial writes waiting on the locked row")
    tb.checks["review3_case4"] = {"rounds": rounds, "covered": covered}
    assert covered > 0, "no fill met the partial writes on the locked row"
    await tb.finish()


# Case 5


@cocotb.test()
async def exclusive_miss_then_hit_same_id(dut):
    """Exclusive reads of a missing line and then of a hitting line on one ID, then both writes."""
    tb = KnTb(dut, timing=Timing(read_latency=80, write_latency=30))
    await tb.start()
    trace = Trace(tb)
    cfg = tb.cfg
    rng = tb.rng
    target = 1
    covered = 0
    rounds = 0
    for port_index, port in enumerate(tb.ports):
        for gap in CASES["exclusive_miss_then_hit_same_id"]["gaps"]:
            for order in ("hit_line_first", "missing_line_first"):
                base = 0x65_0000_0000 + (port_index * 0x100 + rounds) * 0x1_0000
                line_x, line_z = lines_of_slice(cfg, target, 2, start=base)
                # From the core port, because an I/O write miss is written around
                await warm(tb, [line_z])
                read_x = port.read_nowait(line_x, lock=1, arid=1)
                await tb.cycles(gap)
                read_z = port.read_nowait(line_z, lock=1, arid=1)
                dut._log.info(f"port {port_index}, gap {gap}, {order}: X {line_x:#x}, Z {line_z:#x}")
                await settle(tb, [read_x, read_z])
                returned = await trace.memory_return_of(line_x, after=read_x.issued)
                hit = not trace.reads_between(line_z, read_z.issued, read_z.done)
                covered += hit and read_z.issued < returned
                # The later exclusive read of the pair was of Z
                first, second = (line_z, line_x) if order == "hit_line_first" else (line_x, line_z)
                for addr in (first, second):
                    write = port.write_line_nowait(addr, random_line(rng), lock=1, awid=1)
                    await settle(tb, [write])
                    expected = Resp.EXOKAY if addr == line_z else Resp.OKAY
                    assert write.resp == [expected], (
                        f"port {port_index}, gap {gap}, {order}: exclusive write of "
                        f"{'Z' if addr == line_z else 'X'} got {Resp(write.resp[0]).name}, "
                        f"expected {expected.name}")
                rounds += 1
    dut._log.info(f"{covered} of {rounds} rounds read Z as a hit while the miss of X was pending")
    tb.checks["review3_case5"] = {"rounds": rounds, "covered": covered}
    assert covered > 0, "the read of Z never hit while X was pending"
    await tb.finish()


# Case 6


async def _all_counts(tb):
    counts = {}
    for slice_index in range(tb.cfg.num_slices):
        for partition in range(PARTITIONS):
            await tb.regs.write_fields("MON_SELECT", slice=slice_index, partition=partition)
            counts[(slice_index, partition)] = (await tb.regs.read("MON_HITS"),
                                                await tb.regs.read("MON_MISSES"))
    return counts


def _check_counts(tb, counts, what):
    for (slice_index, partition), (hits, misses) in counts.items():
        try:
            tb.quota.counters(slice_index, partition, hits, misses)
        except Exception as error:
            raise AssertionError(f"{what}: {error}") from error


async def _short_stream(tb, count, lines):
    rng = tb.rng
    pending = []
    for index in range(count):
        addr = rng.choice(lines)
        attributes = user(partition=rng.randrange(8),
                          hint=rng.choice([Hint.NORMAL, Hint.RETAIN, Hint.NO_ALLOCATE]))
        port = tb.ports[index % tb.cfg.num_ports]
        if rng.random() < 0.5:
            pending.append(port.read_nowait(addr, arid=index % 8, user=attributes))
        else:
            strb = FULL if rng.random() < 0.5 else rng.getrandbits(64)
            pending.append(port.write_line_nowait(addr, random_line(rng), strb=strb,
                                                  awid=index % 8, user=attributes))
    return pending


@cocotb.test()
async def monitor_counts_after_reset(dut):
    """MON_HITS and MON_MISSES of every partition before any traffic and after a short stream."""
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    cfg = tb.cfg
    lines = []
    for slice_index in range(cfg.num_slices):
        lines += lines_of_slice(cfg, slice_index, 24, start=0x66_0000_0000)
        lines += cfg.lines_in_set(slice_index, 9, 20, first_tag=0x7000)
    counted = {}
    for phase in ("first reset", "reset in mid-traffic"):
        before = await _all_counts(tb)
        _check_counts(tb, before, f"{phase}, before any traffic")
        pending = await _short_stream(tb, 300, lines)
        await settle(tb, pending)
        await tb.drain()
        after = await _all_counts(tb)
        _check_counts(tb, after, f"{phase}, after a short stream")
        counted[phase] = {"rows_read": len(after),
                          "line_requests": sum(hits + misses for hits, misses in after.values())}
        if phase == "first reset":
            # Reset again with a stream in flight, then the same checks
            await _short_stream(tb, 200, lines)
            await tb.cycles(150)
            await tb.reset()
            await tb.wait_init()
    dut._log.info(f"hit and miss counts read: {counted}")
    tb.checks["review3_case6"] = counted
    await tb.finish()


# Case 7


@cocotb.test()
async def exclusive_write_across_retirement(dut):
    """An exclusive write to a line whose MSHR holds another port's merged write, swept across
    the retirement while hits to the bank delay the fill write."""
    latency = 24
    tb = KnTb(dut, timing=Timing(read_latency=latency, write_latency=30))
    await tb.start()
    trace = Trace(tb)
    cfg = tb.cfg
    rng = tb.rng
    target = 1
    bank = 2
    core, holder = tb.ports[0], tb.ports[1]
    hits = lines_in_bank(cfg, target, bank, 32, start=0x67_0000_0000)
    await warm(tb, hits)
    avoid = {cfg.set_of(addr) for addr in hits}
    fresh = lines_in_bank(cfg, target, bank, 120, start=0x68_0000_0000, avoid_sets=avoid)
    outcomes = {"after_b": {}, "before_b": {}}
    busy_bank = 0
    latencies = []
    rounds = 0
    # The hits start at two phases, because ingress alternates between its queues and
    # could otherwise pick the exclusive write only in cycles of one parity
    plan = [("allocating write", offset, 12) for offset in range(-6, 25)]
    plan += [("allocating write", offset, 13) for offset in range(-6, 25, 2)]
    plan += [("write joined to a read miss", offset, 12) for offset in range(-6, 25, 4)]
    for kind, offset, lead in plan:
        line_x = fresh[rounds]
        # A no-allocate exclusive read sets the monitor and leaves X out of the cache
        monitor = holder.read_nowait(line_x, lock=1, arid=1, user=user(hint=Hint.NO_ALLOCATE))
        await settle(tb, [monitor])
        start = tb.now()
        waits = []
        if kind == "write joined to a read miss":
            waits.append(core.read_nowait(line_x, arid=2))
            await tb.cycles(3)
        merged = core.write_line_nowait(line_x, random_line(rng), strb=partial_strobes(rounds),
                                        awid=2)
        fill = await trace.memory_read_of(line_x, after=start) + latency
        await until(tb, fill - lead)
        traffic = [core.read_nowait(hits[index % len(hits)], arid=4 + index % 4)
                   for index in range(44)]
        await until(tb, fill + offset - 2)
        exclusive = holder.write_line_nowait(line_x, random_line(rng), lock=1, awid=1)
        await settle(tb, waits + [merged, exclusive] + traffic)
        returned = await trace.memory_return_of(line_x, after=start)
        latencies.append(exclusive.done - exclusive.issued)
        side = "after_b" if exclusive.issued > merged.done else "before_b"
        name = Resp(exclusive.resp[0]).name
        outcomes[side][name] = outcomes[side].get(name, 0) + 1
        busy_bank += sum(1 for read in traffic if returned <= read.done <= merged.done + 20)
        dut._log.info(f"{kind}, hits from {lead} cycles before the fill, exclusive AW "
                      f"{exclusive.issued - returned:+d} cycles from the fill, merged B "
                      f"{merged.done - returned:+d}, exclusive B {exclusive.done - returned:+d}: {name}")
        rounds += 1
    dut._log.info(f"{rounds} rounds, exclusive write outcomes after the merged write's B "
                  f"{outcomes['after_b']}, before it {outcomes['before_b']}; "
                  f"{busy_bank} bank hits answered around the fills")
    # An exclusive write that found X pending waited for the retirement, so the sweep
    # crossed the retirement when some writes waited and later ones did not
    waited = sum(1 for latency in latencies if latency > min(latencies) + 12)
    dut._log.info(f"{waited} exclusive writes waited for the line, {rounds - waited} did not")
    tb.checks["review3_case7"] = {"rounds": rounds, "outcomes": outcomes, "bank_hits": busy_bank,
                                  "waited": waited}
    assert outcomes["after_b"], "no exclusive write arrived after the merged write was acknowledged"
    assert 0 < waited < rounds, "the sweep did not cross the retirement of the MSHR"
    assert busy_bank > 0, "no hit to the bank ran while the fill was written"
    await tb.finish()
