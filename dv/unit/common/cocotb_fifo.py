"""kn_fifo under random push and pop against a queue model."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common_tb import get, reset, settle, start_clock

WIDTH = int(os.environ["KN_WIDTH"])
DEPTH = int(os.environ["KN_DEPTH"])
FALL_THROUGH = os.environ["KN_FALL_THROUGH"] == "1"
SEED = int(os.environ["KN_SEED"])


def idle(dut):
    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.data_i.value = 0


async def run_traffic(dut, rng, cycles, stats, phases, first_access=False):
    """Drives random traffic for a number of cycles from an empty FIFO."""
    queue = deque()
    for cycle in range(cycles):
        push_rate, pop_rate = phases[(cycle // 200) % len(phases)]
        if first_access and cycle == 0:
            push_rate, pop_rate = 1.0, 1.0
        await FallingEdge(dut.clk_i)
        push = len(queue) < DEPTH and rng.random() < push_rate
        data = rng.getrandbits(WIDTH)
        pop = rng.random() < pop_rate and (len(queue) > 0 or (FALL_THROUGH and push))
        dut.push_i.value = int(push)
        dut.pop_i.value = int(pop)
        dut.data_i.value = data
        await settle()

        empty = len(queue) == 0 and not (FALL_THROUGH and push)
        assert get(dut.count_o) == len(queue), f"cycle {cycle}: count {get(dut.count_o)}, expected {len(queue)}"
        assert get(dut.full_o) == (len(queue) == DEPTH), f"cycle {cycle}: full flag"
        assert get(dut.empty_o) == empty, f"cycle {cycle}: empty flag"
        if not empty:
            head = queue[0] if queue else data
            assert get(dut.data_o) == head, f"cycle {cycle}: head {get(dut.data_o):#x}, expected {head:#x}"

        stats["full"] += len(queue) == DEPTH
        stats["empty"] += len(queue) == 0
        if FALL_THROUGH and not queue and push and pop:
            stats["bypass"] += 1
        else:
            if pop:
                queue.popleft()
                stats["pops"] += 1
            if push:
                queue.append(data)
        await RisingEdge(dut.clk_i)
    return queue


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random pushes and pops in fill, drain and balanced phases, with resets in traffic."""
    rng = random.Random(SEED)
    start_clock(dut)
    stats = dict(full=0, empty=0, bypass=0, pops=0)
    phases = [(0.9, 0.3), (0.5, 0.5), (0.2, 0.9), (1.0, 1.0), (0.7, 0.6)]

    await reset(dut, lambda: idle(dut))
    await run_traffic(dut, rng, 3000, stats, phases, first_access=True)

    # Reset with entries stored, then an access in the first cycle after it
    await reset(dut, lambda: idle(dut))
    await run_traffic(dut, rng, 1000, stats, phases, first_access=True)

    dut._log.info("stats %s", stats)
    assert stats["full"] > 10 and stats["empty"] > 10 and stats["pops"] + stats["bypass"] > 500
    if FALL_THROUGH:
        assert stats["bypass"] > 10
