"""Smoke tests: every port to every slice, registers, reset and the first cycle after it."""

import cocotb
from cocotb.triggers import RisingEdge

from top.env import KnTb
from top.stimulus import as_int, lines_of_slice, random_line


@cocotb.test()
async def smoke_every_port_every_slice(dut):
    tb = KnTb(dut)
    await tb.start()
    cfg = tb.cfg
    for port in range(cfg.num_ports):
        for slice_index in range(cfg.num_slices):
            addr = lines_of_slice(cfg, slice_index, cfg.num_ports, start=0x4000_0000)[port]
            data = random_line(tb.rng)
            await tb.ports[port].write_line(addr, data, awid=port)
            reader = (port + 1) % cfg.num_ports
            pending = await tb.ports[reader].read(addr, arid=slice_index)
            assert pending.data[0] == as_int(data), f"port {reader} read {addr:#x}"
    await tb.finish()


@cocotb.test()
async def smoke_registers(dut):
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    defs = regs.defs
    assert await regs.read("ID") == defs["KN_ID_RESET"]
    assert await regs.read("VERSION") == defs["KN_VERSION_RESET"]
    config = await regs.read("CONFIG")
    assert regs.field("CONFIG", "PORTS", config) == tb.cfg.num_ports
    assert regs.field("CONFIG", "CORE_PORTS", config) == tb.cfg.num_core_ports
    assert regs.field("CONFIG", "SLICES", config) == tb.cfg.num_slices
    assert regs.field("CONFIG", "SET_BITS", config) == tb.cfg.set_bits
    assert await regs.read("STATUS") & defs["KN_STATUS_INIT_DONE_MASK"]
    lines = tb.cfg.lines_per_slice
    for part in (0, 17, 63):
        assert await regs.read("PART_WAY_MASK", part) == defs["KN_PART_WAY_MASK_RESET"]
        assert await regs.read("PART_QUOTA", part) == regs.make("PART_QUOTA", capacity=lines, stash=lines)
        assert await regs.read("PART_REGULATOR", part) == defs["KN_PART_REGULATOR_RESET"]
    for name in ("IRQ_STATUS", "IRQ_ENABLE", "ERR_CNT_DATA_CORR", "ERR_LOG_STATUS", "ECC_INJECT"):
        assert await regs.read(name) == defs[f"KN_{name}_RESET"]
    await regs.write("ID", 0, error_expected=True)
    await tb.apb.read(0x0002, error_expected=True)
    await tb.apb.read(0x100C, error_expected=True)
    await regs.write("IRQ_ENABLE", 0x3F)
    assert await regs.read("IRQ_ENABLE") == 0x3F
    await tb.finish()


@cocotb.test()
async def replay_backstop_after_reset(dut):
    """MON_REPLAY_BACKSTOP of every slice reads 0 after reset, whatever partition is selected."""
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    for slice_index in range(tb.cfg.num_slices):
        for partition in (0, 63):
            await regs.write_fields("MON_SELECT", slice=slice_index, partition=partition)
            dut._log.info(f"reading MON_REPLAY_BACKSTOP of slice {slice_index}, partition {partition}")
            count = await regs.read("MON_REPLAY_BACKSTOP")
            assert count == regs.defs["KN_MON_REPLAY_BACKSTOP_RESET"], (
                f"slice {slice_index}: MON_REPLAY_BACKSTOP {count:#x} after reset")
    await tb.finish()


async def _first_cycle_access(tb, addr, data):
    """Present a write, a read and an APB read before initialization ends; all must wait."""
    dut = tb.dut
    release = tb.now()
    port = tb.ports[0]
    port.write_line_nowait(addr, data, awid=1)
    reader = port.read_nowait(addr, arid=2)
    apb = cocotb.start_soon(tb.regs.read("ID"))
    ready_seen = None
    while ready_seen is None:
        await RisingEdge(dut.clk)
        if int(dut.s0_axi_arready.value) or int(dut.s0_axi_awready.value):
            ready_seen = tb.now()
        for index in range(tb.cfg.num_slices):
            if int(getattr(dut, f"m{index}_axi_arvalid").value) or int(
                    getattr(dut, f"m{index}_axi_awvalid").value):
                raise AssertionError("a memory port issued a request during initialization")
        if tb.now() - release > tb.cfg.num_sets + 64:
            raise AssertionError("initialization took longer than NUM_SETS + 64 cycles")
    await reader.wait()
    assert await apb == tb.regs.defs["KN_ID_RESET"]
    return reader


async def _check_default_partitions(tb, addr):
    """The partition table holds its reset values and the first requests were served by them.

    Partition 0 has every way, a quota of every line and no regulator, so the
    write of the first cycle allocated its line. Of the write and the read,
    which meet in either order, one missed and the other hit the line.
    """
    regs = tb.regs
    defs = regs.defs
    lines = tb.cfg.lines_per_slice
    for part in (0, 31, 63):
        assert await regs.read("PART_WAY_MASK", part) == defs["KN_PART_WAY_MASK_RESET"], f"partition {part}"
        assert await regs.read("PART_QUOTA", part) == regs.make("PART_QUOTA", capacity=lines, stash=lines), (
            f"partition {part}")
        assert await regs.read("PART_REGULATOR", part) == defs["KN_PART_REGULATOR_RESET"], f"partition {part}"
    slice_index = tb.cfg.slice_of(addr)
    state = await regs.monitor(slice_index, 0)
    lookups = tb.model.lookups.get((slice_index, 0), 0)
    expected = {"occupancy": 1, "stash_occupancy": 0, "hits": 1, "misses": 1}
    found = {name: state[name] for name in expected}
    assert found == expected and lookups == 2, (
        f"slice {slice_index} partition 0 after the first requests: {found}, expected {expected} "
        f"from {lookups} line requests")


@cocotb.test()
async def first_cycle_after_reset(dut):
    tb = KnTb(dut)
    await tb.reset()
    addr = lines_of_slice(tb.cfg, 0, 1)[0]
    data = random_line(tb.rng)
    await _first_cycle_access(tb, addr, data)
    await tb.drain()
    await _check_default_partitions(tb, addr)
    # A second reset with traffic in flight, then the same again
    writers = [tb.ports[p].write_line_nowait(addr + 64 * p, random_line(tb.rng), awid=p)
               for p in range(tb.cfg.num_ports)]
    await tb.cycles(3)
    await tb.reset()
    for pending in writers:
        await pending.wait()
    await _first_cycle_access(tb, addr, random_line(tb.rng))
    await tb.drain()
    await _check_default_partitions(tb, addr)
    await tb.finish()


@cocotb.test()
async def smoke_axi_master(dut):
    """The stock cocotbext-axi AxiMaster on every port, INCR traffic only."""
    tb = KnTb(dut, masters="axi_master")
    await tb.start()
    cfg = tb.cfg
    for port, master in enumerate(tb.axi_masters):
        for slice_index in range(cfg.num_slices):
            addr = lines_of_slice(cfg, slice_index, cfg.num_ports, start=0x2000_0000)[port] + 8
            data = random_line(tb.rng)[:100 % 64 + 20]
            await master.write(addr, data, awid=port)
            back = await master.read(addr, len(data), arid=port)
            assert back.data == data, f"port {port} slice {slice_index}"
    await tb.finish()
