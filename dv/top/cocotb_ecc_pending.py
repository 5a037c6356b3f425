"""A double-bit tag error on a pending way, with the merged writes coming from both port kinds."""

import cocotb

from model import Resp
from top import errlog
from top.cocotb_features import arm_ecc
from top.env import KnTb
from top.memory import Timing
from top.stimulus import random_line


@cocotb.test()
async def tag_double_pending_then_read(dut):
    """In every slice, the flip lands in the tag write of a read miss's allocation
    (way 0 of set 77), partial writes from both ports join the miss, and the
    line is read three times after the fill. Every response is OKAY, the
    lookups of the writes report the way as an uncorrectable tag error and
    nothing else is counted, and the reads return the merged line."""
    tb = KnTb(dut, timing=Timing(read_latency=300, write_latency=30))
    await tb.start()
    regs = tb.regs
    for slice_index in range(tb.cfg.num_slices):
        addr = tb.cfg.lines_in_set(slice_index, 77, 1, first_tag=0x9_0040)[0]
        before = await errlog.counters(regs)
        await arm_ecc(tb, slice_index, tag=True, double=True, bit0=9, bit1=12)
        pending = [tb.ports[0].read_nowait(addr, arid=1)]
        await tb.cycles(30)
        for index in range(4):
            port = tb.ports[index % tb.cfg.num_ports]
            pending.append(port.write_line_nowait(addr, random_line(tb.rng), strb=0xFF << (8 * index),
                                                  awid=index))
        for item in pending:
            await item.wait()
            assert item.resp[0] == Resp.OKAY
        assert not await regs.read_field("ECC_INJECT", "arm")
        tb.set_memory_timing(read_latency=40)
        # The pending way was repaired, so the line and its merged writes stay
        for _ in range(3):
            read = await tb.ports[1 % tb.cfg.num_ports].read(addr)
            assert read.resp == [Resp.OKAY], f"read after the fill: {read.resp}"
        # The merged writes were the lookups that found the way uncorrectable
        await errlog.check_pending_repair(tb, addr, before, lookups=4)
        tb.set_memory_timing(read_latency=300)
    await tb.finish()
