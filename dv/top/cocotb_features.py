"""Exclusives, atomics, stashing, partitions, ECC, maintenance and way power."""

import cocotb

import kn_cases
from model import AtomicOp, Burst, Resp, initial_line, user
from model.config import LINE_SHIFT
from top import coverage, errlog
from top.cocotb_corner import _evict_set
from top.cocotb_perf import replay_backstop
from top.cocotb_random import backpressure, hot_lines, random_traffic
from top.env import KnTb
from top.memory import Timing
from top.stimulus import FULL, lines_of_slice, random_line, same_set

POWER = kn_cases.load("top_power")


def atomic_beat(addr, nbytes, operand, compare=None):
    lane = addr % 64
    if compare is None:
        return operand << (8 * lane)
    return (compare << (8 * lane)) | (operand << (8 * (lane + nbytes)))


async def atomic(port, addr, op, size, operand, compare=None, awid=0, partition=0, length=0,
                 burst=Burst.INCR, lock=0):
    nbytes = (1 << size) // 2 if op == AtomicOp.CAS else 1 << size
    data = atomic_beat(addr, nbytes, operand & ((1 << 8 * nbytes) - 1),
                       None if compare is None else compare & ((1 << 8 * nbytes) - 1))
    beats = [(data, 0)] * (length + 1)
    return await port.write(addr, beats, length=length, size=size, burst=burst, lock=lock,
                            awid=awid, user=user(partition=partition, atomic=op))


# Exclusives


@cocotb.test()
async def exclusive_pairs(dut):
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    port, other = tb.ports[0], tb.ports[1]
    addr = lines_of_slice(tb.cfg, 0, 1, start=0x11_0000_0000)[0]
    read = await port.read(addr, lock=1, arid=4)
    assert read.resp == [Resp.EXOKAY]
    write = await port.write_line(addr, random_line(rng), lock=1, awid=4)
    assert write.resp == [Resp.EXOKAY]
    again = await port.write_line(addr, random_line(rng), lock=1, awid=4)
    assert again.resp == [Resp.OKAY], "the passing write cleared its own monitor"
    await port.read(addr, lock=1, arid=4)
    await other.write_line(addr, random_line(rng), strb=1)
    cleared = await port.write_line(addr, random_line(rng), lock=1, awid=4)
    assert cleared.resp == [Resp.OKAY], "a write from another port clears the monitor"
    # Spanning two lines: a normal access, OKAY, no write
    span = await port.read(addr + 32, length=1, lock=1, arid=5)
    assert span.resp == [Resp.OKAY, Resp.OKAY]
    await port.write(addr + 32, [(rng.getrandbits(512), FULL)] * 2, length=1, lock=1, awid=5)
    # 64 newer monitors in the slice replace the oldest
    lines = lines_of_slice(tb.cfg, 0, 65, start=0x12_0000_0000)
    for index, line in enumerate(lines):
        await port.read(line, lock=1, arid=100 + index)
    lost = await port.write_line(lines[0], random_line(rng), lock=1, awid=100)
    assert lost.resp == [Resp.OKAY], "the least recently set monitor was replaced"
    kept = await port.write_line(lines[64], random_line(rng), lock=1, awid=164)
    assert kept.resp == [Resp.EXOKAY]
    await tb.finish()


@cocotb.test()
async def exclusive_race(dut):
    """Design review case 4: two exclusive writes to one line at spacings 0 to 5."""
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    first, second = tb.ports[0], tb.ports[1]
    for spacing in range(6):
        addr = lines_of_slice(tb.cfg, 1, 6, start=0x13_0000_0000)[spacing]
        await first.read(addr, lock=1, arid=1)
        await second.read(addr, lock=1, arid=1)
        one = first.write_line_nowait(addr, random_line(rng), lock=1, awid=1)
        await tb.cycles(spacing)
        two = second.write_line_nowait(addr, random_line(rng), lock=1, awid=1)
        await one.wait()
        await two.wait()
        outcomes = sorted([one.resp[0], two.resp[0]])
        assert outcomes == [Resp.OKAY, Resp.EXOKAY], f"spacing {spacing}: {outcomes}"
    await tb.finish()


# Atomics


@cocotb.test()
async def atomics_every_operation(dut):
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    port = tb.ports[0]
    lines = lines_of_slice(tb.cfg, 2 % tb.cfg.num_slices, 40, start=0x14_0000_0000)
    index = 0
    for op in range(AtomicOp.ADD, AtomicOp.XOR + 1):
        sizes = (3, 4) if op == AtomicOp.CAS else (2, 3)
        for size in sizes:
            for _ in range(3):
                addr = lines[index % len(lines)] + rng.randrange(64 >> size) * (1 << size)
                compare = rng.getrandbits(64) if op == AtomicOp.CAS and rng.random() < 0.5 else None
                if op == AtomicOp.CAS and compare is None:
                    # Compare with the current value so that the swap happens
                    before = await port.read(addr - addr % 64)
                    nbytes = (1 << size) // 2
                    lane = addr % 64
                    compare = (before.data[0] >> (8 * lane)) & ((1 << 8 * nbytes) - 1)
                result = await atomic(port, addr, op, size, rng.getrandbits(64), compare,
                                      burst=rng.choice([Burst.INCR, Burst.WRAP]))
                assert result.resp == [Resp.OKAY]
                index += 1
    # The example of the specification: 64-bit CAS at 0x4000_0010
    cas = 0x4000_0010
    await port.write(cas - 0x10, [(5 << 128, 0xFF << 16)])
    swapped = await atomic(port, cas, AtomicOp.CAS, 4, 9, compare=5, partition=5)
    assert swapped.resp == [Resp.OKAY] and swapped.buser == 5
    kept = await atomic(port, cas, AtomicOp.CAS, 4, 7, compare=5, partition=5)
    assert kept.buser == 9
    await tb.finish()


@cocotb.test()
async def atomics_racing_adds(dut):
    tb = KnTb(dut)
    await tb.start()
    addr = lines_of_slice(tb.cfg, 3 % tb.cfg.num_slices, 1, start=0x15_0000_0000)[0] + 24
    await tb.ports[0].write(addr - 24, [(0, 0xFF << 24)])
    pending = []
    for count in range(50):
        for port in tb.ports:
            data = atomic_beat(addr, 8, 1)
            pending.append(port.write_nowait(addr, [(data, 0)], size=3, awid=count % 4,
                                             user=user(atomic=AtomicOp.ADD)))
    olds = []
    for item in pending:
        await item.wait()
        olds.append(item.buser)
    assert sorted(olds) == list(range(len(pending))), "every ADD saw a distinct old value"
    final = await tb.ports[0].read(addr, size=3)
    assert (final.data[0] >> (8 * 24)) & ((1 << 64) - 1) == len(pending)
    await tb.finish()


@cocotb.test()
async def atomics_malformed(dut):
    tb = KnTb(dut)
    await tb.start()
    port = tb.ports[0]
    addr = lines_of_slice(tb.cfg, 0, 1, start=0x16_0000_0000)[0]
    cases = [
        dict(op=11, size=3), dict(op=15, size=3), dict(op=AtomicOp.ADD, size=3, length=1),
        dict(op=AtomicOp.ADD, size=3, burst=Burst.FIXED), dict(op=AtomicOp.ADD, size=4),
        dict(op=AtomicOp.CAS, size=2), dict(op=AtomicOp.ADD, size=3, offset=4),
        dict(op=AtomicOp.ADD, size=3, lock=1),
    ]
    for case in cases:
        result = await atomic(port, addr + case.get("offset", 8), case["op"], case["size"], 1,
                              length=case.get("length", 0), burst=case.get("burst", Burst.INCR),
                              lock=case.get("lock", 0))
        assert result.resp == [Resp.SLVERR] and result.buser == 0, f"{case}"
    await tb.finish()


@cocotb.test()
async def atomics_and_exclusives_racing_range_flush(dut):
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    defs = tb.regs.defs
    addr = lines_of_slice(tb.cfg, 1, 1, start=0x17_0000_0000)[0]
    flusher = cocotb.start_soon(_flush_loop(tb, addr, 12, defs["KN_MAINT_OP_CLEAN_INVALIDATE"]))
    for count in range(40):
        port = tb.ports[count % tb.cfg.num_ports]
        await atomic(port, addr + 8, AtomicOp.ADD, 3, 1, awid=count % 4)
        await port.read(addr, lock=1, arid=9)
        await port.write_line(addr, random_line(rng), strb=0xFF00, lock=1, awid=9)
    await flusher
    await tb.finish()


async def _flush_loop(tb, base, rounds, op):
    defs = tb.regs.defs
    for _ in range(rounds):
        await tb.regs.maintenance(op, defs["KN_MAINT_SCOPE_RANGE"], base=base, lines=4)


# Stashing


@cocotb.test()
async def stash_allocation_and_quota(dut):
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    rng = tb.rng
    regs = tb.regs
    io_port = tb.ports[tb.cfg.num_core_ports]
    core = tb.ports[0]
    part = 3
    stash = user(partition=part, stash=True)
    lines = lines_of_slice(tb.cfg, 0, 8, start=0x18_0000_0000)
    memory = tb.memories[0]
    reads = memory.reads
    await io_port.write_line(lines[0], random_line(rng), user=stash)
    assert memory.reads == reads, "a full-line stash reads no memory"
    await io_port.write_line(lines[1], random_line(rng), strb=0xFF, user=stash)
    assert memory.reads == reads + 1, "a partial stash fetches and merges"
    state = await regs.monitor(0, part)
    assert state["stash_occupancy"] == 2
    await core.read(lines[0], user=user(partition=part))
    state = await regs.monitor(0, part)
    assert state["stash_occupancy"] == 1, "a core read hit clears the stash bit"
    await regs.set_partition(part, stash=1)
    writes = memory.writes
    await io_port.write_line(lines[2], random_line(rng), user=stash)
    await tb.drain()
    # A write-around is answered before its memory write is sent, so the drain
    # can return before that write has its B
    for _ in range(64):
        if memory.writes != writes:
            break
        await tb.cycles(16)
    assert memory.writes == writes + 1, "a stash over its quota is written around"
    state = await regs.monitor(0, part)
    assert state["occupancy"] == 2 and state["stash_occupancy"] == 1, \
        "a stash over its quota allocates nothing"
    await tb.finish()


@cocotb.test()
async def stash_to_pending_miss_with_secondaries(dut):
    tb = KnTb(dut, timing=Timing(read_latency=300, write_latency=30))
    await tb.start()
    rng = tb.rng
    io_port = tb.ports[tb.cfg.num_core_ports]
    for index, addr in enumerate(lines_of_slice(tb.cfg, 2 % tb.cfg.num_slices, 4, start=0x19_0000_0000)):
        pending = [tb.ports[0].read_nowait(addr, arid=1)]
        for secondary in range(5):
            pending.append(tb.ports[secondary % 2].write_line_nowait(
                addr, random_line(rng), strb=0xFF << (8 * secondary), awid=2))
        full = index % 2 == 0
        pending.append(io_port.write_line_nowait(addr, random_line(rng),
                                                 strb=FULL if full else 0xFFFF_0000,
                                                 user=user(stash=True), awid=3))
        pending.append(tb.ports[1].read_nowait(addr, arid=4))
        for item in pending:
            await item.wait()
    await tb.finish()


# Partitions


async def checked_monitor(tb, slice_index, part):
    """Reads a partition monitor and checks its occupancy against the quota model."""
    state = await tb.regs.monitor(slice_index, part)
    tb.quota.occupancy(slice_index, part, state["occupancy"])
    return state


async def set_capacity(tb, part, quota, **fields):
    await tb.regs.set_partition(part, capacity=quota, **fields)
    tb.quota.set_quota(part, quota)


async def _sample_occupancy(tb, slices, partitions, stop):
    while not stop():
        for slice_index in slices:
            for part in partitions:
                await checked_monitor(tb, slice_index, part)
        await tb.cycles(50)


@cocotb.test()
async def partition_quota_and_counters(dut):
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40))
    await tb.start()
    part = 12
    attributes = user(partition=part)
    await set_capacity(tb, part, 24)
    done = []
    sampler = cocotb.start_soon(_sample_occupancy(tb, [0], [part], lambda: done))
    lines = lines_of_slice(tb.cfg, 0, 200, start=0x1A_0000_0000)
    pending = [tb.ports[i % 2].read_nowait(addr, arid=i % 8, user=attributes)
               for i, addr in enumerate(lines)]
    for item in pending:
        await item.wait()
    # Lower the quota under traffic, then back-to-back misses at the quota
    await set_capacity(tb, part, 8)
    pending = [tb.ports[0].read_nowait(addr, arid=i % 8, user=attributes)
               for i, addr in enumerate(lines_of_slice(tb.cfg, 0, 100, start=0x1B_0000_0000))]
    for item in pending:
        await item.wait()
    done.append(True)
    await sampler
    await tb.drain()
    state = await checked_monitor(tb, 0, part)
    tb.quota.counters(0, part, state["hits"], state["misses"])
    # Only this partition reached slice 0, so its byte counter covers the whole memory port
    checker = tb.mem_checkers[0]
    expected = 64 * (checker.read_count + checker.write_count)
    assert state["mem_bytes"] == expected, f"memory bytes {state['mem_bytes']}, port moved {expected}"
    await tb.finish()


@cocotb.test()
async def quota_back_to_back(dut):
    """Design review case 14: back-to-back misses of one partition at its quota, from two ports."""
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40))
    await tb.start()
    part = 13
    quota = 16
    await set_capacity(tb, part, quota)
    attributes = user(partition=part)
    for round_index in range(4):
        lines = lines_of_slice(tb.cfg, 0, 64, start=0x1A_8000_0000 + round_index * 0x100_0000)
        pending = [tb.ports[i % tb.cfg.num_ports].read_nowait(addr, arid=i % 8, user=attributes)
                   for i, addr in enumerate(lines)]
        for item in pending:
            await item.wait()
        state = await checked_monitor(tb, 0, part)
        assert state["occupancy"] <= quota
    await tb.finish()


@cocotb.test()
async def quota_shrink_mask_move(dut):
    """Second review case 3: a lowered quota is reached and lines leave ways outside a moved mask."""
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    part = 14
    attributes = user(partition=part)
    sets = 8
    lines = []
    for set_index in range(sets):
        lines += same_set(tb.cfg, 0, set_index, 12, start_tag=0x3000 + set_index * 64)
    for addr in lines:
        await tb.ports[0].write_line(addr, random_line(tb.rng), user=attributes)
    state = await checked_monitor(tb, 0, part)
    assert state["occupancy"] == len(lines)
    quota = 4 * sets
    await set_capacity(tb, part, quota, mask=0xF000)
    for round_index in range(3):
        fresh = []
        for set_index in range(sets):
            fresh += same_set(tb.cfg, 0, set_index, 12, start_tag=0x8000 + round_index * 0x1000
                              + set_index * 64)
        for addr in fresh:
            await tb.ports[1 % tb.cfg.num_ports].read(addr, user=attributes)
            state = await checked_monitor(tb, 0, part)
    assert state["occupancy"] <= quota, f"occupancy {state['occupancy']} above the lowered quota"
    await tb.finish()


@cocotb.test()
async def partition_mask_shrunk_under_traffic(dut):
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    part = 4
    lines = hot_lines(tb.cfg, 48, tb.rng)
    traffic = cocotb.start_soon(random_traffic(tb, 1500, lines))
    await tb.cycles(800)
    await tb.regs.set_partition(0, mask=0x000F)
    await tb.regs.set_partition(part, mask=0x00F0)
    await traffic
    await random_traffic(tb, 800, lines)
    await tb.finish()


async def regulated_misses_beside_hits(tb, slow, fast, rate_value, burst, hit_lines, miss_lines,
                                       hit_base, miss_base, cycles):
    """Port 0 streams misses of a regulated partition while port 1 reads hits of another.

    Checks the misses committed against the regulator's bound and returns them, the
    cycles measured, the hits served to port 1 in that window and the outstanding
    requests.
    """
    regs = tb.regs
    await regs.write_fields("PART_REGULATOR", slow, rate=rate_value, burst=burst, enable=1)
    hits = lines_of_slice(tb.cfg, 0, hit_lines, start=hit_base)
    for addr in hits:
        await tb.ports[1].write_line(addr, random_line(tb.rng), user=user(partition=fast))
    before = await regs.monitor(0, slow)
    log = tb.start_log()
    misses = lines_of_slice(tb.cfg, 0, miss_lines, start=miss_base)
    pending = [tb.ports[0].read_nowait(addr, arid=i % 8, user=user(partition=slow))
               for i, addr in enumerate(misses)]
    start = tb.now()
    reads = []
    for index in range(cycles // 2):
        reads.append(tb.ports[1].read_nowait(tb.rng.choice(hits), arid=index % 8,
                                             user=user(partition=fast)))
        await tb.cycles(2)
    after = await regs.monitor(0, slow)
    elapsed = tb.now() - start
    committed = after["misses"] - before["misses"]
    bound = burst + rate_value * elapsed / 256 + 16
    assert committed <= bound, f"{committed} misses committed, regulator bound {bound:.0f}"
    served = len([t for t, p in log["r"] if p == 1 and start <= t < start + cycles])
    return committed, elapsed, served, pending + reads


@cocotb.test()
async def regulator_isolation(dut):
    """Design review case 6: a regulated partition streams misses while another one hits."""
    tb = KnTb(dut, timing=Timing(read_latency=80, write_latency=80), stall_limit=20000)
    await tb.start()
    slow, fast = 20, 21
    rate_value, burst = 16, 8
    cycles = 4000
    committed, elapsed, served, outstanding = await regulated_misses_beside_hits(
        tb, slow, fast, rate_value, burst, 64, 400, 0x1C_0000_0000, 0x1D_0000_0000, cycles)
    assert served >= 0.9 * cycles / 2, "hits of the other partition were held up"
    for item in outstanding:
        await item.wait()
    await tb.regs.write_fields("PART_REGULATOR", slow, rate=256, burst=64, enable=0)
    await tb.finish()


@cocotb.test()
async def partition_isolation(dut):
    """An 8-way partition at 75% of its ways keeps its hit rate while another streams misses."""
    tb = KnTb(dut, timing=Timing(read_latency=80, write_latency=80), stall_limit=20000)
    await tb.start()
    rng = tb.rng
    regs = tb.regs
    own, noisy = 30, 31
    await regs.set_partition(own, mask=0x00FF)
    await regs.set_partition(noisy, mask=0xFF00)
    working = lines_of_slice(tb.cfg, 0, tb.cfg.num_sets * 6, start=0x1E_0000_0000)
    for addr in working:
        await tb.ports[0].read(addr, user=user(partition=own))

    async def measure(reads):
        before = await regs.monitor(0, own)
        pending = []
        for index in range(reads):
            pending.append(tb.ports[0].read_nowait(rng.choice(working), arid=index % 16,
                                                   user=user(partition=own)))
            await tb.cycles(2)
        for item in pending:
            await item.wait()
        after = await regs.monitor(0, own)
        hits = after["hits"] - before["hits"]
        misses = after["misses"] - before["misses"]
        return hits / max(1, hits + misses)

    solo = await measure(3000)
    stream = lines_of_slice(tb.cfg, 0, 6000, start=0x1F_0000_0000)
    noise = [tb.ports[1].read_nowait(addr, arid=i % 64, user=user(partition=noisy))
             for i, addr in enumerate(stream)]
    shared = await measure(3000)
    for item in noise:
        await item.wait()
    tb.figure("isolation_solo_hit_rate", round(solo, 4))
    tb.figure("isolation_shared_hit_rate", round(shared, 4))
    tb.figure("isolation_hit_rate_drop_points", round(100 * (solo - shared), 2), 2, "lower")
    backstop = await replay_backstop(tb)
    await tb.finish()
    assert 100 * (solo - shared) <= 2, f"hit rate fell from {solo:.3f} to {shared:.3f}"
    assert backstop is None, backstop


# ECC


async def arm_ecc(tb, slice_index, granule=0, double=False, tag=False, bit0=3, bit1=40):
    regs = tb.regs
    await regs.write_fields("ECC_INJECT", arm=1, target=int(tag), double=int(double),
                            slice=slice_index, granule=granule, bit0=bit0, bit1=bit1)


@cocotb.test()
async def partial_write_uncorrectable(dut):
    """Single-bit error corrected, double-bit error read, partly written and healed.

    Every data-row read that finds an error is one event with one record
    (*Knighton-LLC interface*, section "ECC at the ports"): the corrected read,
    the uncorrectable read, and the read-modify-writes of the partial and of
    the covering write, which both read the row before the merge.
    """
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    regs = tb.regs
    port = tb.ports[0]
    single, double = lines_of_slice(tb.cfg, 1, 2, start=0x21_0000_0000)
    await arm_ecc(tb, 1, granule=5)
    await port.write_line(single, random_line(rng))
    tb.model.inject_ecc(single, 5, bits=1)
    assert not await regs.read_field("ECC_INJECT", "arm"), "the flip was applied"
    read = await port.read(single)
    assert read.resp == [Resp.OKAY]
    assert await regs.read("ERR_CNT_DATA_CORR") == 1
    # That read queued an ECC correction, which is a data write of slice 1 as
    # well. We let it finish before arming the next flip, so that the flip goes
    # into the write of the second line, and a second read shows it was done.
    await tb.cycles(200)
    read = await port.read(single)
    assert read.resp == [Resp.OKAY]
    assert await regs.read("ERR_CNT_DATA_CORR") == 1, "the correction was not done"
    await arm_ecc(tb, 1, granule=2, double=True)
    await port.write_line(double, random_line(rng))
    tb.model.inject_ecc(double, 2, bits=2)
    bad = await port.read(double, length=1, size=5)
    assert bad.resp == [Resp.SLVERR, Resp.SLVERR]
    # The log shows its oldest record first: the corrected read of the first
    # line, then the uncorrectable read. Both lines sit in way 0 of a fresh set.
    corrected = errlog.line_record(tb.cfg, regs, "DATA_CORR", single, granule=5)
    uncorrectable = errlog.line_record(tb.cfg, regs, "DATA_UNCORR", double, granule=2)
    errlog.check_records(await errlog.pop_records(regs), [corrected, uncorrectable], "reads")
    partial = await port.write_line(double, random_line(rng), strb=0x0F << 16)
    assert partial.resp == [Resp.SLVERR]
    errlog.check_records(await errlog.pop_records(regs), [uncorrectable], "partial write")
    # The covering write still reads the row first and finds the granule failing
    healed = await port.write_line(double, random_line(rng), strb=0xFF << 16)
    assert healed.resp == [Resp.OKAY]
    errlog.check_records(await errlog.pop_records(regs), [uncorrectable], "covering write")
    good = await port.read(double)
    assert good.resp == [Resp.OKAY]
    errlog.check_records(await errlog.pop_records(regs), [], "read after the covering write")
    events = await errlog.counters(regs)
    assert events == dict(errlog.NO_EVENTS, DATA_CORR=1, DATA_UNCORR=3), f"error counters {events}"
    assert await errlog.irq_status(regs, "CORR", "UNCORR") == {"CORR": True, "UNCORR": True}
    await tb.finish()


@cocotb.test()
async def evicted_uncorrectable_granule(dut):
    """Design review case 7: eviction of a line with an uncorrectable granule, then a read."""
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    port = tb.ports[0]
    addr = same_set(tb.cfg, 2 % tb.cfg.num_slices, 9, 1, start_tag=0x2200)[0]
    await arm_ecc(tb, 2 % tb.cfg.num_slices, granule=6, double=True)
    await port.write_line(addr, random_line(rng))
    tb.model.inject_ecc(addr, 6, bits=2)
    for item in await _evict_set(tb, 2 % tb.cfg.num_slices, 9, port, tag=0x2300):
        await item.wait()
    await tb.drain()
    tb.model.lost_granules(addr, tb.memory_line)
    read = await port.read(addr)
    assert read.resp == [Resp.OKAY]
    await tb.finish()


async def dirty_uncorrectable_line(tb, slice_index, set_index, high_addr, granule):
    """A line of the set written in full, so dirty in way 0 of the fresh set,
    with a double-bit flip in one granule. Its address is near high_addr, so
    that ERR_LOG_ADDR_HI of its records is not zero."""
    addr = tb.cfg.lines_in_set(slice_index, set_index, 1, first_tag=tb.cfg.tag_of(high_addr))[0]
    assert addr >> 32, f"line {addr:#x} does not reach ERR_LOG_ADDR_HI"
    await arm_ecc(tb, slice_index, granule=granule, double=True, bit0=5, bit1=33)
    await tb.ports[0].write_line(addr, random_line(tb.rng))
    assert not await tb.regs.read_field("ECC_INJECT", "arm"), f"the flip into {addr:#x} was not applied"
    tb.model.inject_ecc(addr, granule, bits=2)
    return addr


@cocotb.test()
async def uncorrectable_line_logged_address(dut):
    """Fourth review case 9: the logged address of the uncorrectable data
    record of a clean and of a victim read.

    In every slice two dirty lines carry a double-bit flip. A clean by range
    of the first and then the eviction of the second by misses to its set
    read each row, and every record they log must name the line itself, with
    PA[47:6] in ERR_LOG_ADDR_HI and ERR_LOG_ADDR_LO, the slice, set, way 0 and
    the flipped granule. Memory must get each line with that granule's
    strobes cleared (*Knighton-LLC interface*, sections "ECC at the ports" and
    "Error counters and error log"). How many records the clean logs is
    checked by ``clean_uncorrectable_counted_once``.
    """
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    defs = regs.defs
    clean_records = []
    for slice_index in range(tb.cfg.num_slices):
        cleaned = await dirty_uncorrectable_line(tb, slice_index, 0xB5, 0xC3A5_6000_0000, granule=3)
        evicted = await dirty_uncorrectable_line(tb, slice_index, 0x4A, 0xA70F_4400_0000, granule=6)
        errlog.check_records(await errlog.pop_records(regs), [], "full-line writes")

        # Clean by range
        await tb.maintenance(defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_SCOPE_RANGE"], base=cleaned, lines=1)
        records = await errlog.pop_records(regs)
        expected = errlog.line_record(tb.cfg, regs, "DATA_UNCORR", cleaned, granule=3)
        assert records, f"clean of line {cleaned:#x}: no record logged"
        errlog.check_records(records, [expected] * len(records), f"clean of line {cleaned:#x}")
        clean_records.append(len(records))
        check_written_without_granule(tb, cleaned, 3)

        # Eviction by misses that insert at RRPV 0
        for item in await _evict_set(tb, slice_index, 0x4A, tb.ports[0], tag=0x1_5000):
            await item.wait()
        await tb.drain()
        expected = errlog.line_record(tb.cfg, regs, "DATA_UNCORR", evicted, granule=6)
        errlog.check_records(await errlog.pop_records(regs), [expected], f"eviction of line {evicted:#x}")
        check_written_without_granule(tb, evicted, 6)
        tb.model.lost_granules(evicted, tb.memory_line)
    tb.checks["clean_records_per_slice"] = clean_records
    await tb.finish()


@cocotb.test()
async def clean_uncorrectable_counted_once(dut):
    """A clean by range of a dirty line with a double-bit granule, with no
    other traffic and the scrubber off, is one access that reads the row, so
    it counts one DATA_UNCORR event and logs one record (*Knighton-LLC
    interface*, sections "ECC at the ports" and "Error counters and error
    log")."""
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    defs = regs.defs
    for slice_index in range(tb.cfg.num_slices):
        addr = await dirty_uncorrectable_line(tb, slice_index, 0x3C, 0x5E21_0000_0000, granule=1)
        before = await errlog.counters(regs)
        await tb.maintenance(defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_SCOPE_RANGE"], base=addr, lines=1)
        events = errlog.counted(before, await errlog.counters(regs))
        expected = errlog.line_record(tb.cfg, regs, "DATA_UNCORR", addr, granule=1)
        errlog.check_records(await errlog.pop_records(regs), [expected], f"clean of line {addr:#x}")
        assert events == dict(errlog.NO_EVENTS, DATA_UNCORR=1), f"clean of line {addr:#x}: error events {events}"
    await tb.finish()


def check_written_without_granule(tb, addr, granule):
    """Memory holds the model's line with the failing granule's older bytes."""
    written = tb.memory_line(addr)
    expected = bytearray(tb.model.line_value(addr))
    older = initial_line(tb.seed, addr >> LINE_SHIFT)
    span = slice(granule * 8, granule * 8 + 8)
    expected[span] = older[span]
    assert written == bytes(expected), f"memory line {addr:#x} after its write-back"


@cocotb.test()
async def tag_double_pending(dut):
    """Design review case 11: the tag of a pending way is repaired from its miss.

    The flip lands in the tag write of the read miss's allocation (way 0 of a
    fresh set), and the four partial writes that join the miss are the lookups
    that can find it. Besides every response OKAY, the flip must have been
    applied, the error counted and logged as an uncorrectable tag error, and
    the line must read back with the merged writes after the fill.
    """
    tb = KnTb(dut, timing=Timing(read_latency=300, write_latency=30))
    await tb.start()
    rng = tb.rng
    addr = lines_of_slice(tb.cfg, 3 % tb.cfg.num_slices, 1, start=0x23_0000_0000)[0]
    before = await errlog.counters(tb.regs)
    await arm_ecc(tb, 3 % tb.cfg.num_slices, tag=True, double=True, bit0=9, bit1=12)
    pending = [tb.ports[0].read_nowait(addr, arid=1)]
    await tb.cycles(30)
    for index in range(4):
        pending.append(tb.ports[1].write_line_nowait(addr, random_line(rng),
                                                     strb=0xFF << (8 * index), awid=index))
    for item in pending:
        await item.wait()
        assert item.resp[0] == Resp.OKAY
    assert not await tb.regs.read_field("ECC_INJECT", "arm"), "the tag flip was never applied"
    # The repair came before this read, so its lookup finds no error
    read = await tb.ports[0].read(addr, arid=2)
    assert read.resp == [Resp.OKAY], f"read of the repaired line: {read.resp}"
    await errlog.check_pending_repair(tb, addr, before, lookups=4)
    coverage.sample_ecc("tag_double_pending_way")
    coverage.sample_hazard("11_tag_error_pending_way")
    await tb.finish()


@cocotb.test()
async def tag_single_hit_way_during_fill(dut):
    tb = KnTb(dut, timing=Timing(read_latency=60, write_latency=30))
    await tb.start()
    rng = tb.rng
    hit, fill = same_set(tb.cfg, 0, 12, 2, start_tag=0x2400)
    await arm_ecc(tb, 0, tag=True, bit0=10)
    await tb.ports[0].write_line(hit, random_line(rng))
    miss = tb.ports[1].read_nowait(fill)
    reads = [tb.ports[0].read_nowait(hit, arid=i) for i in range(4)]
    for item in [miss] + reads:
        await item.wait()
    assert await tb.regs.read("ERR_CNT_TAG_CORR") >= 1
    await tb.finish()


@cocotb.test()
async def ecc_scrubber_corrects(dut):
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    addr = lines_of_slice(tb.cfg, 0, 1, start=0x25_0000_0000)[0]
    await arm_ecc(tb, 0, granule=1)
    await tb.ports[0].write_line(addr, random_line(tb.rng))
    tb.model.inject_ecc(addr, 1, bits=1)
    await regs.write_fields("SCRUB_CTRL", enable=1, interval=1)
    await tb.cycles(tb.cfg.lines_per_slice * 3)
    await regs.write_fields("SCRUB_CTRL", enable=0, interval=1024)
    info = await regs.read("ERR_LOG_INFO")
    assert regs.field("ERR_LOG_INFO", "SCRUB", info) == 1
    assert await regs.read("ERR_CNT_DATA_CORR") >= 1
    await tb.finish()


# Maintenance and power


@cocotb.test()
async def clean_with_backpressure(dut):
    """Design review case 10: a clean by range completes only after its writes have their B."""
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    defs = tb.regs.defs
    base = lines_of_slice(tb.cfg, 0, 1, start=0x26_0000_0000)[0]
    lines = [base + 64 * index for index in range(32)]
    for addr in lines:
        await tb.ports[0].write_line(addr, random_line(rng))
    for memory in tb.memories:
        memory.set_stall(0.0, hold_aw=True, hold_w=True)

    async def release():
        await tb.cycles(600)
        for memory in tb.memories:
            memory.set_stall(0.2)

    cocotb.start_soon(release())
    await tb.regs.maintenance(defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_SCOPE_RANGE"],
                              base=base, lines=len(lines))
    for addr in lines:
        tb.model.check_memory_line(addr, tb.memory_line(addr), what="memory after clean by range")
    for memory in tb.memories:
        memory.set_stall(0.0)
    await tb.finish()


@cocotb.test()
async def maint_invalidate_drops_dirty_lines(dut):
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    defs = tb.regs.defs
    part = 6
    lines = lines_of_slice(tb.cfg, 1, 16, start=0x27_0000_0000)
    for addr in lines:
        await tb.ports[0].write_line(addr, random_line(rng), user=user(partition=part))
    await tb.drain()
    await tb.regs.maintenance(defs["KN_MAINT_OP_INVALIDATE"], defs["KN_MAINT_SCOPE_PARTITION"],
                              partition=part)
    tb.model.invalidated(tb.memory_line, [addr >> 6 for addr in lines])
    state = await tb.regs.monitor(1, part)
    assert state["occupancy"] == 0
    for addr in lines:
        await tb.ports[1].read(addr)
    await tb.finish()


@cocotb.test()
async def maint_under_traffic(dut):
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    defs = tb.regs.defs
    lines = hot_lines(tb.cfg, 32, tb.rng)
    backpressure(tb, 0.2)
    traffic = cocotb.start_soon(random_traffic(tb, 2000, lines))
    for op in (defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_OP_CLEAN_INVALIDATE"]):
        for scope in (defs["KN_MAINT_SCOPE_ALL"], defs["KN_MAINT_SCOPE_PARTITION"]):
            await tb.regs.maintenance(op, scope, partition=1)
    await tb.regs.maintenance(defs["KN_MAINT_OP_CLEAN_INVALIDATE"], defs["KN_MAINT_SCOPE_RANGE"],
                              base=lines[0], lines=64)
    await traffic
    backpressure(tb, 0.0)
    await tb.finish()


@cocotb.test()
async def maint_walk_internal_share(dut):
    """A clean of all lines gets at most INTERNAL_SHARE picks in 16 cycles, even with no traffic."""
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    for slice_index in range(tb.cfg.num_slices):
        for addr in lines_of_slice(tb.cfg, slice_index, 16, start=0x28_0000_0000):
            await tb.ports[0].write_line(addr, random_line(tb.rng))
    await tb.drain()
    slots = 4
    await regs.write_fields("INTERNAL_SHARE", slots=slots)
    start = tb.now()
    await regs.clean_all()
    cycles = tb.now() - start
    # Every way of a slice is one operation of the walk
    bound = tb.cfg.lines_per_slice * 16 // slots
    tb.figure("clean_all_cycles", cycles, bound)
    await tb.finish()
    assert cycles >= bound, (f"clean of all lines took {cycles} cycles at INTERNAL_SHARE {slots}, "
                             f"at least {bound} expected")


@cocotb.test()
async def power_down_under_traffic(dut):
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    regs = tb.regs
    lines = hot_lines(tb.cfg, 64, tb.rng)
    lines += tb.cfg.lines_in_set(0, 2, 20, first_tag=0x5000)
    traffic = cocotb.start_soon(random_traffic(tb, 2500, lines))
    for mask in POWER["power_down_under_traffic"]["masks"]:
        await regs.write("WAY_POWER", mask)
        await regs.wait_power(50)
        assert await regs.read("IRQ_STATUS") & regs.defs["KN_IRQ_STATUS_POWER_DONE_MASK"]
        await regs.write("IRQ_STATUS", regs.defs["KN_IRQ_STATUS_POWER_DONE_MASK"])
    await traffic
    await tb.finish()


# Cover closure


@cocotb.test()
async def atomics_reserved_opcodes(dut):
    """Every reserved atomic opcode at both operand sizes is malformed and answered SLVERR."""
    tb = KnTb(dut)
    await tb.start()
    port = tb.ports[0]
    addr = lines_of_slice(tb.cfg, 1, 1, start=0x2F_0000_0000)[0]
    for op in range(int(AtomicOp.XOR) + 1, 16):
        for size in (2, 3):
            result = await atomic(port, addr + 8, op, size, 1)
            assert result.resp == [Resp.SLVERR] and result.buser == 0, f"opcode {op} size {size}"
    await tb.finish()


@cocotb.test()
async def regulator_throttles_beside_hits(dut):
    """Design review case 6 with more misses than the regulated partition has tokens for.

    Port 1 offers H = T / 2 reads of 32 lines of the other partition in the
    window of T = 2,000 cycles, one every other cycle. The regulated partition
    commits at most BURST + RATE x (T / 256 + 1) + 16 = 153 misses in the
    window, each taking one pick, which leaves more pick slots than H, and its
    requests wait in port 0's queue only. So the reads are not held, and only
    those of the window's last 2 x 14 cycles (twice the read-hit latency
    target) may be answered after it: at least H - 14 reads must be served in
    the window. The other partition's counters must hold the 32 writes as
    misses and every read, of which only the first read of each line may miss,
    and only where port 1 is an I/O port, whose writes went around to memory.
    """
    tb = KnTb(dut, stall_limit=20000)
    await tb.start()
    slow, fast = 22, 23
    # The balance is capped at BURST after each refill, so a BURST below RATE
    # would throttle below RATE / 256
    rate_value, burst = 1, 128
    miss_lines = 200
    cycles = 2000
    committed, elapsed, served, outstanding = await regulated_misses_beside_hits(
        tb, slow, fast, rate_value, burst, 32, miss_lines, 0x30_0000_0000, 0x31_0000_0000, cycles)
    dut._log.info(f"{committed} of {miss_lines} misses committed in {elapsed} cycles, "
                  f"{served} hits of the other partition")
    offered = cycles // 2
    # Reads offered in the window's last 2 x 14 cycles may be answered after it
    late = 2 * 14 // 2
    assert served >= offered - late, (
        f"{served} of {offered} reads of the other partition served in {cycles} cycles")
    # The regulator was the limit when it used up its tokens with misses still waiting
    if miss_lines > committed >= burst + rate_value * elapsed / 256 - 2:
        coverage.sample_regulator("throttled")
        if served >= 0.9 * cycles / 2:
            coverage.sample_hazard("6_regulated_misses_beside_hits")
    await tb.regs.write_fields("PART_REGULATOR", slow, rate=256, burst=64, enable=0)
    for item in outstanding:
        await item.wait()
    # Its 32 lines lie in 32 sets, each beside at most one line of the other
    # partition, so none is evicted once it is in the cache
    fast_state = await tb.regs.monitor(0, fast)
    hits, misses = fast_state["hits"], fast_state["misses"]
    first_reads = 32 if tb.cfg.is_io_port(1) else 0
    assert hits + misses == offered + 32 == tb.model.lookups.get((0, fast)), (
        f"partition {fast}: {hits} hits and {misses} misses for {offered} reads and 32 writes")
    assert misses <= 32 + first_reads, (
        f"partition {fast}: {misses} misses, at most {32 + first_reads} expected for 32 lines")
    await tb.finish()
