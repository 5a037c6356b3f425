"""kn_credit_cnt with a sender and a receiver that returns credits late."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common_tb import get, reset, settle, start_clock

DEPTH = int(os.environ["KN_DEPTH"])
SEED = int(os.environ["KN_SEED"])


def idle(dut):
    dut.take_i.value = 0
    dut.return_i.value = 0


def fresh_state():
    return dict(credits=DEPTH, in_flight=[], cycle=0)


async def run_traffic(dut, rng, cycles, take_rate, stats, state, first_access=False):
    credits = state["credits"]
    in_flight = state["in_flight"]
    start = state["cycle"]
    for cycle in range(start, start + cycles):
        await FallingEdge(dut.clk_i)
        take = credits > 0 and (rng.random() < take_rate or (first_access and cycle == start))
        ret = bool(in_flight) and in_flight[0] <= cycle
        dut.take_i.value = int(take)
        dut.return_i.value = int(ret)
        await settle()

        assert get(dut.count_o) == credits, f"cycle {cycle}: count {get(dut.count_o)}, expected {credits}"
        assert get(dut.avail_o) == (credits > 0), f"cycle {cycle}: avail flag"
        stats["empty"] += credits == 0
        stats["both"] += take and ret

        if ret:
            in_flight.pop(0)
            credits += 1
        if take:
            credits -= 1
            in_flight.append(max([cycle + rng.randint(1, 8)] + in_flight[-1:]))
        await RisingEdge(dut.clk_i)
    state.update(credits=credits, in_flight=in_flight, cycle=start + cycles)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_credits(dut):
    """Random sends and late returns, with a reset in traffic."""
    rng = random.Random(SEED)
    start_clock(dut)
    stats = dict(empty=0, both=0)
    await reset(dut, lambda: idle(dut))
    state = fresh_state()
    await run_traffic(dut, rng, 1500, 0.7, stats, state, first_access=True)
    await run_traffic(dut, rng, 1500, 0.3, stats, state)
    await reset(dut, lambda: idle(dut))
    await run_traffic(dut, rng, 1000, 0.9, stats, fresh_state(), first_access=True)
    dut._log.info("stats %s", stats)
    assert stats["empty"] > 10
    # With one credit a take and a return never meet in one cycle
    assert stats["both"] > 10 or DEPTH == 1
