"""Replay queue alone: a woken entry is offered within the pick bound while
older entries replay and are woken again at once."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import kn_cases

# Passes over a ready entry before it is starved and slots of the queue, from
# Knighton-LLC microarchitecture, section "Replay"
STARVE_PASSES = 16
DEPTH = 8
PICK_BOUND = STARVE_PASSES + DEPTH - 1

# Cause codes of the replay queue
CAUSE_ORDER = 10
CAUSE_MON_BUSY = 13

# Cycles from a pop to the push back in T4
RETURN_CYCLES = 4

OLDER_ENTRIES = kn_cases.load("unit_tagpipe")["replay_pick"]["older_entries"]


def drive(dut, push=0, cause=0, line=0, age=0, pop=0, retire=0):
    dut.push_i.value = push
    dut.push_cause_i.value = cause
    dut.push_line_i.value = line
    dut.push_age_i.value = age
    dut.pop_i.value = pop
    dut.retire_i.value = retire
    dut.retire_line_i.value = 0


@cocotb.test()
async def woken_entry_not_starved(dut):
    """Five entries are pushed back with an order replay, which wakes them at
    once, so each is ready again five cycles after its pick. A younger entry
    waiting for a monitor is woken by an MSHR retirement. Ingress takes every
    offer, and the younger entry must be popped before it has been passed
    over more than PICK_BOUND times."""
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    drive(dut)
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # Older entries first, then the waiter, with ingress holding off
    for index in range(OLDER_ENTRIES):
        drive(dut, push=1, cause=CAUSE_ORDER, line=1 + index, age=1 + index)
        await FallingEdge(dut.clk_i)
    waiter_age = OLDER_ENTRIES + 1
    drive(dut, push=1, cause=CAUSE_MON_BUSY, line=40, age=waiter_age)
    await FallingEdge(dut.clk_i)
    drive(dut, retire=1)
    await FallingEdge(dut.clk_i)

    # Ingress takes every offer and T4 pushes every older entry back
    returns = {}
    passes = 0
    for cycle in range(8 * PICK_BOUND):
        back = returns.pop(cycle, None)
        push = {}
        if back is not None:
            push = {"push": 1, "cause": CAUSE_ORDER, "line": back, "age": back}
        valid = int(dut.out_valid_o.value)
        age = int(dut.out_age_o.value) if valid else None
        drive(dut, pop=valid, **push)
        await FallingEdge(dut.clk_i)
        if age == waiter_age:
            dut._log.info("waiter popped after %d passes", passes)
            break
        if valid:
            passes += 1
            returns[cycle + RETURN_CYCLES] = age
        assert passes <= PICK_BOUND, f"woken entry passed over {passes} times, over the bound of {PICK_BOUND}"
    else:
        assert False, f"woken entry never offered in {8 * PICK_BOUND} cycles"
    drive(dut)
