"""Double-bit tag errors on several pending ways of one set, repaired one per pass."""

import cocotb

import kn_cases
from model import Resp
from top.cocotb_features import arm_ecc
from top.env import KnTb
from top.memory import Timing
from top.stimulus import random_line

FLIPS = kn_cases.load("top_ecc_repair")["tag_double_several_pending_ways"]["flips"]


async def flip_next_tag(tb, slice_index, bits):
    await arm_ecc(tb, slice_index, tag=True, double=True, bit0=bits[0], bit1=bits[1])


async def wait_flipped(tb):
    for _ in range(50):
        if not await tb.regs.read_field("ECC_INJECT", "arm"):
            return
        await tb.cycles(4)
    raise AssertionError("the tag flip was never applied")


@cocotb.test()
async def tag_double_several_pending_ways(dut):
    """Read misses of two and then three lines of one set, each new tag
    flipped with a double-bit error while the fill is slow. Partial writes
    from several ports merge into the middle line and a read misses on a
    further line of the set, so the lookups find every pending way
    uncorrectable. Every request is answered OKAY and the scoreboard checks
    the merged lines when they are read back after the fills."""
    tb = KnTb(dut, timing=Timing(read_latency=600, write_latency=30))
    await tb.start()
    regs = tb.regs
    for count, set_index in ((2, 41), (3, 42)):
        slice_index = set_index % tb.cfg.num_slices
        lines = tb.cfg.lines_in_set(slice_index, set_index, count + 1, first_tag=0x9_0100)
        reported = await regs.read("ERR_CNT_TAG_UNCORR")
        pending = []
        for index in range(count):
            await flip_next_tag(tb, slice_index, FLIPS[index])
            pending.append(tb.ports[0].read_nowait(lines[index], arid=index))
            await wait_flipped(tb)
        for index in range(4):
            port = tb.ports[index % tb.cfg.num_ports]
            pending.append(port.write_line_nowait(lines[1], random_line(tb.rng), strb=0xFF << (8 * index),
                                                  awid=index))
        pending.append(tb.ports[1 % tb.cfg.num_ports].read_nowait(lines[count], arid=7))
        for item in pending:
            await item.wait()
            assert item.resp[0] == Resp.OKAY, f"{count} pending ways: response {item.resp}"
        tb.set_memory_timing(read_latency=40)
        for addr in lines:
            read = await tb.ports[2 % tb.cfg.num_ports].read(addr)
            assert read.resp == [Resp.OKAY], f"read after the fills: {read.resp}"
        assert await regs.read("ERR_CNT_TAG_UNCORR") - reported >= count, "an uncorrectable way was not reported"
        tb.set_memory_timing(read_latency=600)
    await tb.finish()
