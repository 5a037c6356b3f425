"""Throughput and latency targets of the specification, each written to figures.json."""

from bisect import bisect_right

import cocotb
from cocotb.triggers import RisingEdge

import kn_cases
from model import Hint, user
from top import coverage
from top.env import KnTb
from top.memory import MemoryPortRecorder, Timing
from top.stimulus import FULL, lines_of_slice, random_line

WINDOW = 20_000
IN_FLIGHT = kn_cases.load("top_perf")
RETAIN = user(hint=Hint.RETAIN)
# Misses a slice keeps in flight, one per MSHR and memory read ID
MSHRS = 64
# Dirty evictions a slice keeps in flight
WRITE_BACKS = 32


def rate(times, start, length):
    """Events per cycle inside [start, start + length)."""
    return sum(1 for t in times if start <= t < start + length) / length


async def warm(tb, port, lines, dirty=True, hint=Hint.NORMAL):
    pending = []
    for index, addr in enumerate(lines):
        if dirty:
            pending.append(port.write_line_nowait(addr, random_line(tb.rng), awid=index % 16,
                                                  user=user(hint=hint)))
        else:
            pending.append(port.read_nowait(addr, arid=index % 16, user=user(hint=hint)))
        if len(pending) > 96:
            await pending.pop(0).wait()
    for item in pending:
        await item.wait()


async def pace(tb, schedule, cycles):
    """Offer one request per cycle: `schedule(i)` queues the i-th one on some port."""
    for index in range(cycles):
        schedule(index)
        await RisingEdge(tb.dut.clk)


def finish_figure(tb, name, value, target, higher=True):
    tb.figure(name, round(value, 4), target, "higher" if higher else "lower")
    return value >= target if higher else value <= target


async def replay_backstop(tb):
    """MON_REPLAY_BACKSTOP of every slice, which must read 0 in the traffic of every target.

    The figures are saved first, so a failing read leaves the measurement on record.
    """
    tb.save()
    counts = {}
    for slice_index in range(tb.cfg.num_slices):
        # A register the RTL does not have answers PSLVERR, which ends the test here
        tb.dut._log.info(f"reading MON_REPLAY_BACKSTOP of slice {slice_index}")
        counts[slice_index] = await tb.regs.replay_backstop(slice_index)
    tb.checks["replay_backstop"] = counts
    woken = {s: count for s, count in counts.items() if count}
    return f"replay backstop woke entries after the measurement: {woken}" if woken else None


async def warm_slice(dut):
    """A testbench with 512 lines of slice 0 written through port 0, and its log started."""
    tb = KnTb(dut, stall_limit=20000)
    await tb.start()
    lines = lines_of_slice(tb.cfg, 0, 512)
    await warm(tb, tb.ports[0], lines)
    return tb, lines, tb.start_log()


async def window_rate(tb, log, offer, channels):
    """Offers a request per cycle past the window and returns the lines per cycle on `channels`."""
    await pace(tb, offer, WINDOW + 1000)
    await tb.drain()
    start = log["ar"][0][0] + 500
    return rate([t for channel in channels for t, _ in log[channel]], start, WINDOW)


async def conclude(tb, name, value, target, message, higher=True):
    """Records the figure, reads the replay backstop, ends the test and checks both."""
    ok = finish_figure(tb, name, value, target, higher)
    backstop = await replay_backstop(tb)
    await tb.finish()
    assert ok, message
    assert backstop is None, backstop


@cocotb.test()
async def read_hits(dut):
    tb, lines, log = await warm_slice(dut)
    rng = tb.rng
    ports = tb.ports[:tb.cfg.num_core_ports]

    def offer(index):
        ports[index % len(ports)].read_nowait(rng.choice(lines), arid=index % 64)

    value = await window_rate(tb, log, offer, ["r"])
    await conclude(tb, "read_hit_lines_per_cycle", value, 0.95,
                   f"read-hit throughput {value:.3f} lines per cycle, target 0.95")


@cocotb.test()
async def hit_mix_strobed(dut):
    """Two reads to one write, writes half full-line and half strobed, all hits."""
    tb, lines, log = await warm_slice(dut)
    rng = tb.rng
    readers = tb.ports[:max(1, tb.cfg.num_core_ports - 1)]
    writer = tb.ports[tb.cfg.num_core_ports - 1] if tb.cfg.num_core_ports > 1 else tb.ports[0]

    def offer(index):
        if index % 3 == 2:
            strobes = FULL if index % 2 else rng.getrandbits(64)
            writer.write_line_nowait(rng.choice(lines), random_line(rng), strb=strobes,
                                     awid=index % 64)
        else:
            readers[index % len(readers)].read_nowait(rng.choice(lines), arid=index % 64)

    value = await window_rate(tb, log, offer, ["r", "b"])
    await conclude(tb, "mixed_hit_lines_per_cycle", value, 0.85,
                   f"2:1 read-write hit throughput {value:.3f} lines per cycle, target 0.85")


async def _streaming_misses(tb, dirty, hits_every=0):
    """Read misses to one slice from one port; optionally a hit to the same slice every few."""
    per_slice = tb.cfg.lines_per_slice
    resident = lines_of_slice(tb.cfg, 0, per_slice, start=0x20_0000_0000)
    await warm(tb, tb.ports[0], resident, dirty=dirty)
    stream = lines_of_slice(tb.cfg, 0, per_slice, start=0x40_0000_0000)
    hot = lines_of_slice(tb.cfg, 0, 16, start=0x50_0000_0000)
    if hits_every:
        await warm(tb, tb.ports[0], hot, dirty=False, hint=Hint.RETAIN)
    log = tb.start_log()
    tb.mem_latency["read"].clear()
    # Retained fills age slower than the resident lines, so every victim is a resident line
    retain = user(hint=Hint.RETAIN)
    for index, addr in enumerate(stream):
        tb.ports[0].read_nowait(addr, arid=index % 32, user=retain)
        if hits_every and index % hits_every == 0:
            tb.ports[0].read_nowait(hot[index % len(hot)], arid=32 + index % 32, user=retain)
    await tb.drain(limit=10 * per_slice + 100_000)
    first = log["ar"][0][0]
    last = log["r"][-1][0]
    value = len(stream) / (last - first + 1)
    lowest = min(tb.mem_latency["read"])
    assert lowest == tb.memories[0].timing.read_latency, (
        f"memory model answered in {lowest} cycles, set to {tb.memories[0].timing.read_latency}")
    return value


async def miss_stream(dut, name, target, what, dirty, hits_every=0):
    """One streaming-miss measurement with the memory models at 80 cycles."""
    tb = KnTb(dut, timing=Timing(read_latency=80, write_latency=80), stall_limit=20000)
    await tb.start()
    value = await _streaming_misses(tb, dirty=dirty, hits_every=hits_every)
    await conclude(tb, name, value, target, f"{what} {value:.3f} lines per cycle, target {target:.2f}")


@cocotb.test()
async def miss_stream_clean(dut):
    await miss_stream(dut, "miss_clean_lines_per_cycle", 0.70, "streaming misses with clean victims",
                      dirty=False)


@cocotb.test()
async def miss_stream_clean_with_hits(dut):
    """The clean-victim miss stream with a hit to the same slice and port every fourth miss."""
    await miss_stream(dut, "miss_clean_with_hits_lines_per_cycle", 0.70, "misses beside hits",
                      dirty=False, hits_every=4)


@cocotb.test()
async def miss_stream_dirty(dut):
    await miss_stream(dut, "miss_dirty_lines_per_cycle", 0.50, "streaming misses with dirty victims",
                      dirty=True)


@cocotb.test()
async def hit_latency(dut):
    """Unloaded read hit: cycles from the AR handshake to the first R beat, every port and slice."""
    tb = KnTb(dut)
    await tb.start()
    worst = 0
    for slice_index in range(tb.cfg.num_slices):
        addr = lines_of_slice(tb.cfg, slice_index, 1, start=0x60_0000_0000)[0]
        await tb.ports[0].write_line(addr, random_line(tb.rng))
        for port in tb.ports:
            await tb.cycles(100)
            pending = await port.read(addr, arid=slice_index)
            worst = max(worst, pending.done - pending.issued)
    await conclude(tb, "read_hit_latency_cycles", worst, 14,
                   f"unloaded read-hit latency {worst} cycles, limit 14", higher=False)


@cocotb.test()
async def full_line_write_stream(dut):
    """One port writing whole lines to one slice, one offered per cycle: at least half a line per cycle."""
    tb, lines, log = await warm_slice(dut)
    rng = tb.rng
    port = tb.ports[0]

    def offer(index):
        port.write_line_nowait(rng.choice(lines), random_line(rng), awid=index % 64)

    await pace(tb, offer, 4000)
    await tb.drain()
    times = [t for t, _ in log["b"]]
    value = len(times) / (times[-1] - times[0] + 1)
    await conclude(tb, "full_line_write_lines_per_cycle", value, 0.5,
                   f"one-port full-line write stream {value:.3f} lines per cycle, target 0.5")


def evictions_in_flight(misses, port, first, last):
    """The most dirty evictions known to be in flight at once in [first, last].

    Each miss evicts one dirty line when it commits, before it is answered,
    and each write-back AW belongs to an eviction, so the larger of the two
    counts is a lower bound of the evictions started. An eviction ends with
    the B of its write-back.
    """
    answered = sorted(item.done for item in misses)
    events = {first} | {c for c in answered + port.cycles["aw"] + port.cycles["b"] if first <= c <= last}
    most = 0
    for cycle in events:
        started = max(bisect_right(answered, cycle), port.count("aw", cycle))
        most = max(most, started - port.count("b", cycle))
    return most


def _hold(memory, channel):
    """The memory keeps WREADY or BVALID low until released."""
    if channel == "w":
        memory.set_stall(0.0, hold_w=True)
    else:
        memory.write_if.b_channel.pause = True


@cocotb.test()
async def dirty_evictions_in_flight(dut):
    """Read misses that evict dirty lines while the memory holds W, and then B.

    Every set used is full of lines written at RRPV 2, and the misses insert
    at RRPV 0, so every victim is one of the written lines and every memory
    write of the slice is the write-back of a dirty eviction. With W held the
    write-backs wait in the write-back buffer, where the memory port need not
    show them on AW, so we count evictions from the misses answered as well.
    With B held they wait for their responses in the write-tracking table.
    """
    case = IN_FLIGHT["dirty_evictions_in_flight"]
    tb = KnTb(dut, timing=Timing(read_latency=case["read_latency"], write_latency=case["write_latency"]),
              stall_limit=20000)
    await tb.start()
    cfg = tb.cfg
    target = case["slice"]
    memory = tb.memories[target]
    sets = range(case["sets"])
    resident = [cfg.lines_in_set(target, set_index, 16, first_tag=case["resident_tag"]) for set_index in sets]
    await warm(tb, tb.ports[0], [addr for group in resident for addr in group])
    dirty = {addr for group in resident for addr in group}

    port = MemoryPortRecorder(tb, target)
    watcher = cocotb.start_soon(port.run())
    results = {}
    problems = []
    first_tag = case["stream_tag"]
    for phase in ("w", "b"):
        per_set = case["misses_per_set"][f"{phase}_held"]
        groups = [cfg.lines_in_set(target, set_index, per_set, first_tag=first_tag) for set_index in sets]
        first_tag = max(cfg.tag_of(addr) for group in groups for addr in group) + 1
        stream = [group[k] for k in range(per_set) for group in groups]

        await tb.drain()
        port.clear()
        _hold(memory, phase)
        held = tb.now()
        pending = [tb.ports[index % cfg.num_ports].read_nowait(addr, arid=index % 32, user=RETAIN)
                   for index, addr in enumerate(stream)]
        await tb.cycles(case["hold_cycles"])
        released = tb.now()
        memory.set_stall(0.0)
        for item in pending:
            await item.wait()
        await tb.drain()

        # Measured while the channel was held
        write_backs = port.aw_lines
        results[phase] = {"misses": len(stream), "write_backs": len(write_backs),
                          "hold": [held, released],
                          "most_evictions_in_flight": evictions_in_flight(pending, port, held, released),
                          "most_memory_writes_in_flight": port.most("aw", "b", held, released),
                          "most_waiting_for_w": port.most("aw", "w", held, released)}
        summary = results[phase]
        dut._log.info(f"{phase.upper()} held for {case['hold_cycles']} cycles: {len(stream)} misses, "
                      f"at most {summary['most_evictions_in_flight']} dirty evictions in flight, "
                      f"{summary['most_memory_writes_in_flight']} memory writes in flight (AW to B) "
                      f"and {summary['most_waiting_for_w']} waiting for W; "
                      f"{len(write_backs)} dirty write-backs in all")
        strays = [hex(addr) for addr in write_backs if addr not in dirty]
        if strays:
            problems.append(f"{phase} held: memory writes of lines that were not dirty: {strays[:4]}")
        if not len(set(write_backs)) == len(write_backs) == len(stream):
            problems.append(f"{phase} held: {len(write_backs)} write-backs of {len(set(write_backs))} lines "
                            f"for {len(stream)} misses that each evict one dirty line")
        partial = [hex(strb) for strb in port.w_strobes if strb != FULL]
        if partial:
            problems.append(f"{phase} held: write-backs with strobes cleared: {partial[:4]}")
        dirty -= set(write_backs)
    watcher.cancel()
    # The slice shows one write-back on AW at a time while W is held, so the
    # port observer never sees this buffer full
    if results["w"]["most_evictions_in_flight"] >= coverage.WRITE_BACK_ENTRIES:
        coverage.sample_replay("write_back_buffer_full")
    tb.checks["dirty_evictions_in_flight"] = results

    ok = [finish_figure(tb, f"dirty_evictions_in_flight_{phase}_held",
                        results[phase]["most_evictions_in_flight"], WRITE_BACKS)
          for phase in ("w", "b")]
    backstop = await replay_backstop(tb)
    await tb.finish()
    assert not problems, "; ".join(problems)
    assert all(ok), (f"dirty evictions in flight in one slice: {results['w']['most_evictions_in_flight']} "
                     f"with W held and {results['b']['most_evictions_in_flight']} with B held, "
                     f"target {WRITE_BACKS}")
    assert backstop is None, backstop


@cocotb.test()
async def misses_in_flight(dut):
    """Read misses to one slice against a memory slow enough that 64 must be outstanding."""
    case = IN_FLIGHT["misses_in_flight"]
    tb = KnTb(dut, timing=Timing(read_latency=case["read_latency"], write_latency=case["write_latency"]),
              stall_limit=20000)
    await tb.start()
    cfg = tb.cfg
    target = case["slice"]
    lines = lines_of_slice(cfg, target, case["misses"], start=case["start"])
    port = MemoryPortRecorder(tb, target)
    watcher = cocotb.start_soon(port.run())
    tb.mem_latency["read"].clear()
    start = tb.now()
    pending = [tb.ports[index % cfg.num_ports].read_nowait(addr, arid=index % 32)
               for index, addr in enumerate(lines)]
    for item in pending:
        await item.wait()
    await tb.drain()
    watcher.cancel()

    reads = port.cycles["ar"]
    most = port.most("ar", "r", start, tb.now())
    # From the first cycle with that many reads out to the last memory read, misses were waiting
    first = next(cycle for cycle in reads if port.in_flight("ar", "r", cycle) == most)
    window = [port.in_flight("ar", "r", cycle) for cycle in range(first, reads[-1] + 1)]
    summary = {"misses": len(lines), "memory_reads": len(reads), "most_in_flight": most,
               "cycles_at_most": window.count(most), "window_cycles": len(window),
               "mean_in_flight": round(sum(window) / len(window), 2)}
    tb.checks["misses_in_flight"] = summary
    dut._log.info(f"{len(lines)} read misses, memory at {case['read_latency']} cycles: at most {most} reads "
                  f"in flight, {summary['cycles_at_most']} of {summary['window_cycles']} cycles at that "
                  f"while misses waited, {summary['mean_in_flight']} on average")
    lowest = min(tb.mem_latency["read"])
    assert lowest == case["read_latency"], (
        f"memory model answered in {lowest} cycles, set to {case['read_latency']}")
    assert len(reads) == len(lines), f"{len(reads)} memory reads for {len(lines)} misses"
    # No more than the 64 read IDs of a memory port (*Knighton-LLC interface*, section "Memory ports")
    assert most <= MSHRS, f"{most} memory reads in flight, the memory port allows {MSHRS}"
    await conclude(tb, "misses_in_flight", most, MSHRS,
                   f"misses in flight at one memory port: {most}, target {MSHRS}")
