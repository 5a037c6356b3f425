"""The regulator's window bound on a stream of misses, with and without writes of the partition's row."""

import cocotb

import kn_cases
from model import user
from model.quota import regulator_window_bound, worst_regulator_window
from top.env import KnTb
from top.memory import MemoryPortRecorder, Timing
from top.stimulus import lines_of_slice

CASES = kn_cases.load("top_regulator")
SLICE = 0


async def offer_misses(tb, lines, part, stop):
    """Keep a read of a new line waiting on port 0 in every cycle until stop() is true."""
    port = tb.ports[0]
    issued = []
    while not stop():
        while port.ar.count() < 2:
            addr = lines[len(issued)]
            issued.append(port.read_nowait(addr, arid=len(issued) % 16, user=user(partition=part)))
        await tb.cycles(1)
    return issued


async def rewrite_row(tb, case, part, start, end, unchanged):
    """Write one register of the partition's row with the value it holds every period cycles."""
    names = case["rewrites"]
    writes = 0
    while names:
        due = start + (writes + 1) * case["rewrite_period"]
        if due >= end:
            break
        await tb.cycles(max(1, due - tb.now()))
        name = names[writes % len(names)]
        await tb.regs.write(name, unchanged[name], part)
        writes += 1
    return writes


async def regulated_miss_stream(dut, case_name):
    case = CASES[case_name]
    latency = case["memory_latency"]
    tb = KnTb(dut, timing=Timing(read_latency=latency, write_latency=latency))
    await tb.start()
    cfg = tb.cfg
    regs = tb.regs
    defs = regs.defs
    part = case["partition"]
    value = case["regulator"]
    rate = regs.field("PART_REGULATOR", "RATE", value)
    burst = regs.field("PART_REGULATOR", "BURST", value)
    assert regs.field("PART_REGULATOR", "ENABLE", value)

    # The row's own values, so that every rewrite leaves it unchanged
    unchanged = {
        "PART_WAY_MASK": defs["KN_PART_WAY_MASK_RESET"],
        "PART_QUOTA": regs.make("PART_QUOTA", capacity=cfg.lines_per_slice, stash=cfg.lines_per_slice),
    }
    for name, expected in unchanged.items():
        found = await regs.read(name, part)
        assert found == expected, f"{name}[{part}] reads {found:#x}, reset value {expected:#x}"

    recorders = [MemoryPortRecorder(tb, index) for index in range(cfg.num_slices)]
    for recorder in recorders:
        cocotb.start_soon(recorder.run())
    before = await regs.monitor(SLICE, part)
    await regs.write("PART_REGULATOR", value, part)

    lines = lines_of_slice(cfg, SLICE, 2 * case["cycles"])
    start = tb.now()
    end = start + case["cycles"]
    offered = cocotb.start_soon(offer_misses(tb, lines, part, lambda: tb.now() >= end))
    writes = await rewrite_row(tb, case, part, start, end, unchanged)
    issued = await offered
    # Every miss handshaked from here on may have been picked unregulated
    measured_until = tb.now()
    await regs.write_fields("PART_REGULATOR", part, rate=rate, burst=burst, enable=0)
    for pending in issued:
        await pending.wait()
    await tb.drain()

    # Nothing else runs, so every memory read of the slice is a miss of the partition
    reads = [cycle for cycle, _ in recorders[SLICE].ar()]
    others = [len(recorder.ar()) for index, recorder in enumerate(recorders) if index != SLICE]
    assert not any(others), f"memory reads on other slices: {others}"
    after = await regs.monitor(SLICE, part)
    misses = after["misses"] - before["misses"]
    hits = after["hits"] - before["hits"]
    assert (misses, hits) == (len(issued), 0) == (len(reads), 0), (
        f"{len(issued)} reads of new lines: {misses} misses and {hits} hits counted, "
        f"{len(reads)} memory reads")

    measured = sorted(cycle for cycle in reads if cycle < measured_until)
    assert measured, f"no miss of partition {part} reached memory in {case['cycles']} cycles"
    elapsed = measured[-1] - measured[0] + 1
    excess, first, last, count, bound = worst_regulator_window(measured, burst, rate)
    dut._log.info(f"{len(measured)} misses of partition {part} in slice {SLICE} over {elapsed} cycles "
                  f"(bound {regulator_window_bound(burst, rate, elapsed)}), {writes} row rewrites; worst window "
                  f"cycles {first} to {last}: {count} misses, bound {bound}")
    assert excess <= 0, (
        f"{count} misses of partition {part} committed in slice {SLICE} in cycles {first} to {last} "
        f"({last - first + 1} cycles), bound BURST + RATE x (T / 256 + 1) + 16 = {bound}; "
        f"{len(measured)} misses in {elapsed} cycles over the run with {writes} row rewrites")
    await tb.finish()


@cocotb.test()
async def regulator_bound_mask_quota_rewrites(dut):
    await regulated_miss_stream(dut, "regulator_bound_mask_quota_rewrites")


@cocotb.test()
async def regulator_bound_every_window(dut):
    await regulated_miss_stream(dut, "regulator_bound_every_window")
