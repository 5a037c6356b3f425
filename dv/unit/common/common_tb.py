"""Clock, reset and cycle helpers shared by the primitive tests."""

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PERIOD_NS = 10


def start_clock(dut, clock="clk_i"):
    Clock(getattr(dut, clock), PERIOD_NS, unit="ns").start()


async def settle():
    """Let combinational outputs follow inputs driven after a falling edge."""
    await Timer(1, unit="ns")


async def reset(dut, idle, cycles=3):
    """Asserts rst_ni at a falling edge with the inputs idle, then releases it."""
    await FallingEdge(dut.clk_i)
    idle()
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def get(signal):
    return int(signal.value)
