"""Memory errors on reads and writes, and reset in the middle of traffic."""

import cocotb

from model import Hint, Resp, user
from top import errlog
from top.cocotb_random import backpressure, hot_lines, random_traffic
from top.env import KnTb
from top.memory import Timing
from top.stimulus import lines_of_slice, random_line


async def memory_read_errors(dut, logged):
    tb = KnTb(dut, timing=Timing(read_latency=60, write_latency=30))
    await tb.start()
    cfg = tb.cfg
    regs = tb.regs
    rng = tb.rng
    before = await regs.read("ERR_CNT_MEM_READ") if logged else 0
    failures = 0
    for slice_index in range(cfg.num_slices):
        lines = lines_of_slice(cfg, slice_index, 6, start=0x3_0000_0000)
        for index, addr in enumerate(lines):
            tb.inject_read_error(addr, Resp.SLVERR if index % 2 else Resp.DECERR)
        port = tb.ports[0]
        # Read miss, no-allocate read miss and partial write miss all see the error
        await port.read(lines[0])
        await port.read(lines[1], user=user(hint=Hint.NO_ALLOCATE))
        await port.write_line(lines[2], random_line(rng), strb=0xFF)
        # A full-line write needs no fill, so it and the reads after it are fine
        await port.write_line(lines[3], random_line(rng))
        await port.read(lines[3])
        # Several requesters of one failing fill all get the error
        group = [tb.ports[p].read_nowait(lines[4], arid=p) for p in range(cfg.num_ports)]
        group.append(port.write_line_nowait(lines[4], random_line(rng), strb=0xF0, awid=7))
        for item in group:
            await item.wait()
        failures += 4
        tb.memories[slice_index].clear_errors()
        tb.model.clear_memory_errors()
        await port.read(lines[0])
        await port.read(lines[2])
    await tb.drain()
    if logged:
        after = await regs.read("ERR_CNT_MEM_READ")
        assert after - before >= failures, f"memory read errors counted {after - before}"
        status = await regs.read("IRQ_STATUS")
        assert status & regs.defs["KN_IRQ_STATUS_MEM_ERR_MASK"]
        info = await regs.read("ERR_LOG_INFO")
        assert regs.field("ERR_LOG_INFO", "VALID", info)
        assert regs.field("ERR_LOG_INFO", "KIND", info) == regs.defs["KN_ERR_KIND_MEM_READ"]
        low = await regs.read("ERR_LOG_ADDR_LO")
        assert low & 0x3F == 0
    await tb.finish()


@cocotb.test()
async def errors_memory_read(dut):
    await memory_read_errors(dut, logged=False)


@cocotb.test()
async def errors_memory_read_logged(dut):
    await memory_read_errors(dut, logged=True)


@cocotb.test()
async def errors_memory_write_logged(dut):
    """Write-backs and write-arounds that memory refuses: OKAY at the port, counted and logged.

    Each of the four lines takes exactly one memory write, so ERR_CNT_MEM_WRITE
    counts four events, IRQ_STATUS.MEM_ERR is set and the log holds one memory
    write record per line with SLVERR, the line's slice, set and address
    (*Knighton-LLC interface*, sections "Memory ports" and "Error counters and
    error log").
    """
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    cfg = tb.cfg
    regs = tb.regs
    rng = tb.rng
    io_port = tb.ports[cfg.num_core_ports]
    bad = lines_of_slice(cfg, 0, 4, start=0x5_0000_0000)
    for addr in bad:
        tb.inject_write_error(addr, Resp.SLVERR)
    # Write-around from an I/O port without the stash hint
    around = await io_port.write_line(bad[0], random_line(rng), strb=0xFF)
    assert around.resp == [Resp.OKAY]
    # Dirty lines written back by a clean
    for addr in bad[1:]:
        await tb.ports[0].write_line(addr, random_line(rng))
    await tb.regs.clean_all()
    await tb.drain()
    count = await regs.read("ERR_CNT_MEM_WRITE")
    assert count >= len(bad), f"memory write errors counted {count}"
    info = await regs.read("ERR_LOG_INFO")
    assert regs.field("ERR_LOG_INFO", "KIND", info) == regs.defs["KN_ERR_KIND_MEM_WRITE"]
    assert regs.field("ERR_LOG_INFO", "RESP", info) == Resp.SLVERR
    # One memory write per line, each an event of its own with the line's address
    assert count == len(bad), f"{count} memory write errors counted for {len(bad)} failing writes"
    assert (await errlog.irq_status(regs, "MEM_ERR"))["MEM_ERR"], "IRQ_STATUS.MEM_ERR not set"
    records = await errlog.pop_records(regs)
    expected = [errlog.line_record(cfg, regs, "MEM_WRITE", addr, resp=Resp.SLVERR) for addr in bad]
    # Records enter the log in the order of the memory's B responses, which the test leaves open
    errlog.check_records(sorted(records, key=errlog.by_address), sorted(expected, key=errlog.by_address),
                         "failing memory writes")
    tb.clear_memory_errors()
    await tb.finish()


@cocotb.test()
async def errors_reset_mid_traffic(dut):
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40))
    await tb.start()
    lines = hot_lines(tb.cfg, 16, tb.rng)
    for round_index in range(3):
        backpressure(tb, 0.2)
        traffic = cocotb.start_soon(random_traffic(tb, 400, lines))
        await tb.cycles(300 + 97 * round_index)
        traffic.cancel()
        await tb.reset()
        await tb.wait_init()
        backpressure(tb, 0.0)
        await random_traffic(tb, 300, lines)
        await tb.drain()
    await tb.finish()


@cocotb.test()
async def errors_reset_during_init(dut):
    """A reset while the tags are still being initialized, then normal traffic."""
    tb = KnTb(dut)
    await tb.reset()
    await tb.cycles(tb.cfg.num_sets // 2)
    await tb.reset()
    await tb.wait_init()
    lines = hot_lines(tb.cfg, 8, tb.rng)
    await random_traffic(tb, 200, lines)
    await tb.finish()


@cocotb.test()
async def errors_memory_write(dut):
    """Write-arounds and evictions that memory refuses are still OKAY at the port."""
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    rng = tb.rng
    cfg = tb.cfg
    io_port = tb.ports[cfg.num_core_ports]
    core = tb.ports[0]
    for set_index in (20, 21):
        victim = cfg.lines_in_set(0, set_index, 1, first_tag=0x600)[0]
        tb.inject_write_error(victim, Resp.DECERR if set_index % 2 else Resp.SLVERR)
        around = await io_port.write_line(victim, random_line(rng), strb=0xF0F0)
        assert around.resp == [Resp.OKAY]
        written = await core.write_line(victim, random_line(rng))
        assert written.resp == [Resp.OKAY]
        fresh = cfg.lines_in_set(0, set_index, 16, first_tag=0x700)
        for index, addr in enumerate(fresh):
            await core.read(addr, arid=index % 4, user=user(hint=Hint.RETAIN))
        await core.read(victim)
    tb.clear_memory_errors()
    await tb.finish()
