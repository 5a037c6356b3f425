"""kn_rr_arb against a round-robin model, with a fairness measure."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common_tb import get, reset, settle, start_clock

N = int(os.environ["KN_N"])
SEED = int(os.environ["KN_SEED"])


def model_grant(pointer, requests):
    for offset in range(N):
        index = (pointer + offset) % N
        if (requests >> index) & 1:
            return index
    return None


def idle(dut):
    dut.req_i.value = 0
    dut.accept_i.value = 0


def fresh_state():
    return dict(pointer=0, requests=0, waited=[0] * N)


async def run_traffic(dut, rng, cycles, new_rate, accept_rate, drop_rate, stats, state):
    pointer = state["pointer"]
    requests = state["requests"]
    waited = state["waited"]
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)
        for index in range(N):
            if (requests >> index) & 1:
                if rng.random() < drop_rate:
                    requests &= ~(1 << index)
            elif rng.random() < new_rate:
                requests |= 1 << index
        accept = rng.random() < accept_rate
        dut.req_i.value = requests
        dut.accept_i.value = int(accept)
        await settle()

        expected = model_grant(pointer, requests)
        grant = get(dut.gnt_o)
        expected_vector = 0 if expected is None else 1 << expected
        assert grant == expected_vector, f"cycle {cycle}: grant {grant:#x}, expected {expected_vector:#x} (req {requests:#x})"

        if accept and expected is not None:
            stats["grants"][expected] += 1
            for index in range(N):
                if index != expected and (requests >> index) & 1:
                    waited[index] += 1
                    stats["max_wait"] = max(stats["max_wait"], waited[index])
            waited[expected] = 0
            requests &= ~(1 << expected)
            pointer = (expected + 1) % N
        for index in range(N):
            if not (requests >> index) & 1:
                waited[index] = 0
        await RisingEdge(dut.clk_i)
    state.update(pointer=pointer, requests=requests, waited=waited)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_requests(dut):
    """Random requests and accepts, held until granted, with a reset in traffic."""
    rng = random.Random(SEED)
    start_clock(dut)
    stats = dict(grants=[0] * N, max_wait=0)
    await reset(dut, lambda: idle(dut))
    state = fresh_state()
    await run_traffic(dut, rng, 2000, 0.3, 0.6, 0.0, stats, state)
    await run_traffic(dut, rng, 500, 0.5, 0.5, 0.1, stats, state)
    await reset(dut, lambda: idle(dut))
    await run_traffic(dut, rng, 1000, 0.6, 0.8, 0.0, stats, fresh_state())
    dut._log.info("grants %s, longest wait %d", stats["grants"], stats["max_wait"])
    assert stats["max_wait"] <= N - 1, f"a held request waited {stats['max_wait']} grants"
    assert min(stats["grants"]) > 100


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_saturated_fairness(dut):
    """Every requester asserted and every grant accepted: grants rotate evenly."""
    start_clock(dut)
    await reset(dut, lambda: idle(dut))
    counts = [0] * N
    previous = None
    await FallingEdge(dut.clk_i)
    dut.req_i.value = (1 << N) - 1
    dut.accept_i.value = 1
    for _ in range(20 * N):
        await settle()
        grant = get(dut.gnt_o)
        assert grant != 0 and grant & (grant - 1) == 0
        index = grant.bit_length() - 1
        if previous is not None:
            assert index == (previous + 1) % N, f"grant {index} after {previous}"
        previous = index
        counts[index] += 1
        await FallingEdge(dut.clk_i)
    assert counts == [20] * N, counts


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_grant_not_accepted(dut):
    """Without accept_i the pointer stays and the same requester keeps the grant."""
    start_clock(dut)
    await reset(dut, lambda: idle(dut))
    await FallingEdge(dut.clk_i)
    dut.req_i.value = (1 << N) - 1
    dut.accept_i.value = 0
    for _ in range(10):
        await settle()
        assert get(dut.gnt_o) == 1
        await FallingEdge(dut.clk_i)
