"""Corner cases of the requirements and the design-review cases at the ports."""

import cocotb

import kn_cases
from model import Hint, Resp, user
from top.env import KnTb
from top.memory import MemoryPortRecorder, Timing
from top.stimulus import lines_of_slice, random_line, same_set

RETAIN = user(hint=Hint.RETAIN)
REPLAY = kn_cases.load("top_replay")

# Replay backstop of Knighton-LLC interface (section "Performance") and the
# allowance from a wake to the pop of Knighton-LLC microarchitecture (section "Replay")
BACKSTOP = 1024
PICK_ALLOWANCE = 32


async def _evict_set(tb, slice_index, set_index, port, tag, count=16):
    """Misses that insert at RRPV 0, so every older line of the set is replaced first."""
    fresh = same_set(tb.cfg, slice_index, set_index, count, start_tag=tag)
    pending = [port.read_nowait(addr, arid=i % 8, user=RETAIN) for i, addr in enumerate(fresh)]
    return pending


@cocotb.test()
async def read_miss_of_dirty_victim_in_writeback(dut):
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40), stall_limit=20000)
    await tb.start()
    rng = tb.rng
    writer, reader = tb.ports[0], tb.ports[1]
    for set_index in (5, 6):
        victims = same_set(tb.cfg, 0, set_index, 16, start_tag=0x300)
        for index, addr in enumerate(victims):
            strobes = (1 << 64) - 1 if index % 2 else 0x00FF_FF00_0000_FFFF
            await writer.write_line(addr, random_line(rng), strb=strobes)
        # Write-backs pile up in the buffer while memory refuses AW and W
        tb.memories[0].set_stall(0.0, hold_aw=True, hold_w=True)
        pending = await _evict_set(tb, 0, set_index, writer, tag=0x900 + set_index * 64)
        await tb.cycles(100)
        reads = [reader.read_nowait(addr, arid=3) for addr in victims]
        await tb.cycles(300)
        tb.memories[0].set_stall(0.3)
        for item in pending + reads:
            await item.wait()
        tb.memories[0].set_stall(0.0)
    await tb.finish()


@cocotb.test()
async def rmw_then_evict(dut):
    """Partial write hit to a dirty line, then a miss of a one-way partition that evicts it."""
    tb = KnTb(dut)
    await tb.start()
    rng = tb.rng
    part = 9
    await tb.regs.set_partition(part, mask=0x0001)
    attributes = user(partition=part)
    for spacing in range(6):
        line_x, line_y = same_set(tb.cfg, 1, 10 + spacing, 2, start_tag=0x500)
        await tb.ports[0].write_line(line_x, random_line(rng), user=attributes)
        partial = tb.ports[0].write_line_nowait(line_x, random_line(rng), strb=0x0F0F << (8 * spacing),
                                                user=attributes)
        await tb.cycles(spacing)
        miss = tb.ports[1].read_nowait(line_y, user=attributes)
        await partial.wait()
        await miss.wait()
        await tb.ports[2 % tb.cfg.num_ports].read(line_x, user=attributes)
    await tb.finish()


def _hold_w(memory, stall):
    memory.set_stall(stall, hold_w=True)


def _release_w(memory):
    channel = memory.write_if.w_channel
    channel.clear_pause_generator()
    channel.pause = False


# W offsets from the read's AR
EVICTED_READ = kn_cases.load("top_corner")["read_of_evicted_line_during_w"]
MEETING = range(EVICTED_READ["meeting"][0], EVICTED_READ["meeting"][1] + 1)
OFFSETS = EVICTED_READ["offsets"]


@cocotb.test()
async def read_of_evicted_line_during_w(dut):
    """Design review case 5: the read of an evicted line meets the W of its write-back.

    Each round evicts a dirty line while the memory holds W, and then places
    the memory's W handshake of that write-back at a chosen offset from the
    AR handshake of a read of the line on the other port. The offsets come
    from the ports alone, and every offset of the meeting window must be met.
    Random backpressure stays on every other memory channel, and on W once it
    was released. The scoreboard checks the data. A read whose AR follows the
    W handshake cannot be forwarded, so it must read memory after the
    write-back's B (*Knighton-LLC interface*, section "Memory ports").
    """
    stall = 0.5
    tb = KnTb(dut, timing=Timing(read_latency=20, write_latency=20, stall=stall))
    await tb.start()
    rng = tb.rng
    port, other = tb.ports[0], tb.ports[1]
    slice_index = 2 % tb.cfg.num_slices
    memory = tb.memories[slice_index]
    activity = MemoryPortRecorder(tb, slice_index)
    watcher = cocotb.start_soon(activity.run())
    # Cycles from a call to its handshake, learned as the rounds go
    ar_latency, w_latency = 1, 2
    met = {}
    for spacing, planned in enumerate(OFFSETS):
        missing = [offset for offset in MEETING if offset not in met]
        target = missing[0] if missing and spacing >= len(OFFSETS) - len(MEETING) - 3 else planned
        set_index = spacing % tb.cfg.num_sets
        victim = same_set(tb.cfg, slice_index, set_index, 1, start_tag=0x700 + spacing)[0]
        await port.write_line(victim, random_line(rng))
        _hold_w(memory, stall)
        pending = await _evict_set(tb, slice_index, set_index, port, tag=0x1000 + 32 * spacing)
        aw_cycle, awid, _ = await activity.wait_write_back(victim)
        writes_seen = len(activity.cycles["w"])

        # Issue the read and release W so that their handshakes lie `target` cycles apart
        lead = target + ar_latency - w_latency
        issue_at, release_at = max(0, -lead), max(0, lead)
        start = tb.now()
        read = None
        for cycle in range(max(issue_at, release_at) + 1):
            if cycle == issue_at:
                read = other.read_nowait(victim, arid=1)
            if cycle == release_at:
                _release_w(memory)
            await tb.cycles(1)
        for _ in range(2000):
            if read.issued is not None and len(activity.cycles["w"]) > writes_seen:
                break
            await tb.cycles(1)
        else:
            raise AssertionError(f"round {spacing}: no AR handshake of the read or no W of the write-back")
        ar_cycle = read.issued
        w_cycle = activity.cycles["w"][writes_seen]
        memory.set_stall(stall)
        ar_latency = ar_cycle - (start + issue_at)
        w_latency = w_cycle - (start + release_at)
        offset = w_cycle - ar_cycle

        for item in pending:
            await item.wait()
        await read.wait()
        fetched = [cycle for cycle, addr in activity.ar() if addr == victim and ar_cycle <= cycle <= read.done]
        met.setdefault(offset, []).append("memory read" if fetched else "forwarded")
        dut._log.info(f"round {spacing}: W accepted {offset} cycles after the read's AR (asked {target}), "
                      f"{'read from memory' if fetched else 'no memory read'}")
        if offset <= 0:
            assert fetched, f"round {spacing}: W accepted before the read's AR, but the read did not read memory"
        if fetched:
            answered = [cycle for cycle, bid in activity.b() if bid == awid and aw_cycle < cycle < fetched[0]]
            assert answered, (f"round {spacing}: memory read of line {victim:#x} at cycle {fetched[0]} "
                              "before the B of its write-back")
    watcher.cancel()
    tb.checks["read_meets_w"] = {str(offset): outcomes for offset, outcomes in sorted(met.items())}
    missed = [offset for offset in MEETING if offset not in met]
    assert not missed, f"offsets of the meeting window never met: {missed}; met {sorted(met)}"
    await tb.finish()


@cocotb.test()
async def partial_writearound_read(dut):
    """Two I/O partial write-arounds to one line, then a read inside their write window."""
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=200))
    await tb.start()
    rng = tb.rng
    io_port = tb.ports[tb.cfg.num_core_ports]
    core = tb.ports[0]
    for index, addr in enumerate(lines_of_slice(tb.cfg, 3 % tb.cfg.num_slices, 8, start=0x7_0000_0000)):
        first = io_port.write_line_nowait(addr, random_line(rng), strb=0xFF << (index % 8 * 8), awid=1)
        second = io_port.write_line_nowait(addr, random_line(rng), strb=0xF0F0, awid=2)
        await tb.cycles(20 + index * 7)
        read = core.read_nowait(addr, arid=index)
        for item in (first, second, read):
            await item.wait()
    await tb.finish()


@cocotb.test()
async def fill_error_full_secondaries(dut):
    tb = KnTb(dut, timing=Timing(read_latency=300, write_latency=30))
    await tb.start()
    rng = tb.rng
    cfg = tb.cfg
    for round_index, resp in enumerate((Resp.SLVERR, Resp.DECERR)):
        addr = lines_of_slice(cfg, 1, 1, start=0x8_0000_0000 + round_index * 0x10000)[0]
        tb.inject_read_error(addr, resp)
        pending = []
        for index in range(14):
            port = tb.ports[index % cfg.num_ports]
            if index % 3 == 2:
                pending.append(port.write_line_nowait(addr, random_line(rng),
                                                      strb=0xFF << (8 * (index % 8)), awid=index))
            else:
                pending.append(port.read_nowait(addr + 8 * (index % 8), size=3, arid=index))
        for item in pending:
            await item.wait()
            assert item.resp[0] == resp
        tb.clear_memory_errors()
    await tb.finish()


@cocotb.test()
async def write_miss_fill_error(dut):
    tb = KnTb(dut, timing=Timing(read_latency=250, write_latency=20))
    await tb.start()
    rng = tb.rng
    port = tb.ports[0]
    bad = lines_of_slice(tb.cfg, 0, 1, start=0x9_0000_0000)[0]
    tb.inject_read_error(bad, Resp.SLVERR)
    failing = port.write_line_nowait(bad, random_line(rng), strb=0xFFFF, awid=1)
    others = []
    good = lines_of_slice(tb.cfg, 1, 100, start=0xA_0000_0000)
    for index, addr in enumerate(good):
        others.append(port.write_line_nowait(addr, random_line(rng), awid=1 + index % 3))
    await failing.wait()
    assert failing.resp == [Resp.SLVERR]
    for item in others:
        await item.wait()
    tb.clear_memory_errors()
    await tb.finish()


@cocotb.test()
async def two_slices_one_port(dut):
    tb = KnTb(dut, timing=Timing(read_latency=100, write_latency=30))
    await tb.start()
    rng = tb.rng
    port = tb.ports[0]
    hits = lines_of_slice(tb.cfg, 1, 64, start=0xB_0000_0000)
    for addr in hits:
        await port.write_line(addr, random_line(rng))
    misses = lines_of_slice(tb.cfg, 0, 256, start=0xC_0000_0000)
    pending = []
    for index in range(512):
        if index % 2:
            pending.append(port.read_nowait(hits[index % len(hits)], arid=index % 4))
        else:
            pending.append(port.read_nowait(misses[index // 2], arid=4 + index % 4))
    for item in pending:
        await item.wait()
    await tb.finish()


@cocotb.test()
async def write_back_buffer_full(dut):
    """No-allocate write misses to one slice, more than the write-back buffer holds, while memory holds W."""
    tb = KnTb(dut, stall_limit=20000)
    await tb.start()
    rng = tb.rng
    lines = lines_of_slice(tb.cfg, 0, 40, start=0x2E_0000_0000)
    for memory in tb.memories:
        memory.set_stall(0.0, hold_w=True)
    attributes = user(hint=Hint.NO_ALLOCATE)
    pending = [tb.ports[0].write_line_nowait(addr, random_line(rng), strb=0xFF << (8 * (index % 8)),
                                             awid=index % 4, user=attributes)
               for index, addr in enumerate(lines)]
    await tb.cycles(1500)
    for memory in tb.memories:
        memory.set_stall(0.0)
    for item in pending:
        await item.wait()
    await tb.finish()


@cocotb.test()
async def replay_backstop_slow_memory(dut):
    """Requests held behind a full secondary list for longer than the backstop are retried and counted.

    A memory far slower than the backstop keeps the fill of one line away
    while more reads join its miss than the list takes. The first held read
    waits until the fill, so it is retried once per backstop period, and
    MON_REPLAY_BACKSTOP of its slice counts each retry. The other slice holds
    nothing and reads 0.
    """
    case = REPLAY["backstop_slow_memory"]
    tb = KnTb(dut, timing=Timing(read_latency=case["read_latency"]), stall_limit=20000)
    await tb.start()
    cfg = tb.cfg
    target = case["slice"]
    for slice_index in range(cfg.num_slices):
        assert await tb.regs.replay_backstop(slice_index) == 0, f"slice {slice_index}: count not 0 after reset"

    addr = lines_of_slice(cfg, target, 1, start=case["line_base"])[0]
    pending = [tb.ports[index % cfg.num_ports].read_nowait(addr, arid=index) for index in range(case["reads"])]
    for item in pending:
        await item.wait()
    tb.set_memory_timing(read_latency=40)

    counts = {slice_index: await tb.regs.replay_backstop(slice_index) for slice_index in range(cfg.num_slices)}
    tb.checks["replay_backstop"] = counts
    await tb.finish()
    expected = (case["read_latency"] - case["hold_margin"]) // (BACKSTOP + PICK_ALLOWANCE)
    assert counts[target] >= expected, (
        f"slice {target}: MON_REPLAY_BACKSTOP {counts[target]}, at least {expected} retries expected")
    others = {slice_index: count for slice_index, count in counts.items() if slice_index != target}
    assert not any(others.values()), f"MON_REPLAY_BACKSTOP of slices that held nothing: {others}"
