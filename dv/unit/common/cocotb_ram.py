"""RAM wrappers under random traffic against a dictionary of written rows."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common_tb import get, settle, start_clock

KIND = os.environ["KN_KIND"]
DEPTH = int(os.environ["KN_DEPTH"])
WIDTH = int(os.environ["KN_WIDTH"])
SEED = int(os.environ["KN_SEED"])


def pick_address(rng, hot):
    # Half the accesses go to a few rows so that reads meet recent writes
    return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(DEPTH)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random reads, writes and power-down windows; every defined read is checked."""
    rng = random.Random(SEED)
    start_clock(dut)
    hot = [rng.randrange(DEPTH) for _ in range(4)] + [0, DEPTH - 1]
    rows = {}
    expected = None
    stats = dict(checked=0, collisions=0, held=0)
    power_down = 0

    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        if power_down == 0 and rng.random() < 0.01:
            power_down = rng.randint(1, 20)
        powered = power_down == 0
        power_down = max(0, power_down - 1)
        write = rng.random() < 0.5
        read = rng.random() < 0.6
        waddr = pick_address(rng, hot)
        raddr = pick_address(rng, hot)
        if KIND == "1r1w" and rng.random() < 0.2:
            raddr = waddr
        elif rows and rng.random() < 0.4:
            raddr = rng.choice(list(rows))
        wdata = rng.getrandbits(WIDTH)

        dut.pwr_down_i.value = int(not powered)
        if KIND == "1rw":
            dut.en_i.value = int(write or read)
            dut.we_i.value = int(write)
            dut.addr_i.value = waddr if write else raddr
            dut.wdata_i.value = wdata
        else:
            dut.we_i.value = int(write)
            dut.waddr_i.value = waddr
            dut.wdata_i.value = wdata
            dut.re_i.value = int(read)
            dut.raddr_i.value = raddr
        await settle()

        if expected is not None:
            value = get(dut.rdata_o)
            assert value == expected, f"cycle {cycle}: read {value:#x}, expected {expected:#x}"
            stats["checked"] += 1

        # Outcome of the coming clock edge
        if not powered:
            expected = None
        elif KIND == "1rw":
            if write:
                rows[waddr] = wdata
                expected = None
            elif read:
                expected = rows.get(raddr)
            elif expected is not None:
                stats["held"] += 1
        else:
            if read:
                expected = rows.get(raddr)
                stats["collisions"] += write and raddr == waddr and expected is not None
            elif expected is not None:
                stats["held"] += 1
            if write:
                rows[waddr] = wdata
        await RisingEdge(dut.clk_i)

    dut._log.info("stats %s", stats)
    assert stats["checked"] > 1000 and stats["held"] > 100
    if KIND == "1r1w":
        assert stats["collisions"] > 50
