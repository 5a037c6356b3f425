"""kn_reset_sync: immediate assertion, deassertion after the stated stages."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common_tb import get, start_clock

STAGES = int(os.environ["KN_STAGES"])


async def release_latency(dut):
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    edges = 0
    while True:
        await RisingEdge(dut.clk_i)
        edges += 1
        await Timer(1, unit="ns")
        if get(dut.rst_no):
            return edges
        assert edges < 10


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_assert_and_release(dut):
    """Assertion reaches rst_no without a clock edge; release takes STAGES edges."""
    start_clock(dut)
    dut.rst_ni.value = 0
    await Timer(25, unit="ns")
    assert get(dut.rst_no) == 0
    assert await release_latency(dut) == STAGES

    for _ in range(3):
        # A short pulse between clock edges
        await RisingEdge(dut.clk_i)
        await Timer(2, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert get(dut.rst_no) == 0, "assertion waited for a clock edge"
        await Timer(1, unit="ns")
        assert await release_latency(dut) == STAGES
