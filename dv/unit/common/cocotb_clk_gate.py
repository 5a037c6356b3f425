"""kn_clk_gate: gated clock pulses follow the enable sampled in the low phase."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common_tb import PERIOD_NS, get, start_clock


async def count_pulses(dut, cycles):
    pulses = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        pulses += get(dut.clk_o)
        await FallingEdge(dut.clk_i)
    return pulses


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_gating(dut):
    """Enable, disable and test enable; an enable change in the high phase waits."""
    start_clock(dut)
    dut.en_i.value = 0
    dut.test_en_i.value = 0
    await FallingEdge(dut.clk_i)
    assert await count_pulses(dut, 10) == 0

    dut.en_i.value = 1
    assert await count_pulses(dut, 10) == 10

    dut.en_i.value = 0
    dut.test_en_i.value = 1
    assert await count_pulses(dut, 10) == 10

    dut.test_en_i.value = 0
    assert await count_pulses(dut, 5) == 0

    # Enable raised in the high phase: no glitch, the pulse starts a cycle later
    await RisingEdge(dut.clk_i)
    await Timer(PERIOD_NS // 4, unit="ns")
    dut.en_i.value = 1
    await Timer(1, unit="ns")
    assert get(dut.clk_o) == 0, "clock output glitched"
    await FallingEdge(dut.clk_i)
    assert await count_pulses(dut, 3) == 3
