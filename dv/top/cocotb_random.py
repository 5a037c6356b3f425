"""Random mixed traffic to a few hot lines from several ports, with backpressure everywhere."""

import cocotb

import kn_cases
from model import Burst, Hint, user
from top.env import KnTb
from top.ledger_traffic import LedgerTraffic
from top.memory import Timing
from top.ports import burst_beats
from top.stimulus import BASE, legal_shapes, random_strobes

CASES = kn_cases.load("top_random")


def hot_lines(cfg, count, rng):
    """Hot lines over every slice, some of them sharing a set."""
    lines = []
    for index in range(count):
        slice_index = index % cfg.num_slices
        if index % 3 == 0:
            lines += cfg.lines_in_set(slice_index, 7, 1, first_tag=0x200 + index)
        else:
            addr = BASE + rng.randrange(1 << 20) * 64
            while cfg.slice_of(addr) != slice_index:
                addr += 64
            lines.append(addr)
    return lines


async def random_traffic(tb, operations, lines, shapes=None, in_flight=48):
    rng = tb.rng
    cfg = tb.cfg
    shapes = shapes or legal_shapes()
    pending = []
    for count in range(operations):
        port = tb.ports[rng.randrange(cfg.num_ports)]
        length, size, burst = rng.choice(shapes)
        nbytes = 1 << size
        line = rng.choice(lines)
        offset = rng.randrange(64)
        if burst == Burst.WRAP or rng.random() < 0.5:
            offset -= offset % nbytes
        addr = line + offset
        hint = rng.choice([Hint.NORMAL, Hint.NORMAL, Hint.RETAIN, Hint.STREAM, Hint.NO_ALLOCATE])
        attributes = user(partition=rng.randrange(4), hint=hint)
        axid = rng.randrange(8)
        if rng.random() < 0.55:
            pending.append(port.read_nowait(addr, length=length, size=size, burst=burst,
                                            arid=axid, user=attributes))
        else:
            beats = burst_beats(addr, length, size, burst, lambda _: rng.getrandbits(8))
            beats = [(data, strb & random_strobes(rng)) for data, strb in beats]
            pending.append(port.write_nowait(addr, beats, length=length, size=size, burst=burst,
                                             awid=axid, user=attributes))
        if len(pending) >= in_flight:
            await pending.pop(0).wait()
        if rng.random() < 0.05:
            await tb.cycles(rng.randrange(30))
    for item in pending:
        await item.wait()


def backpressure(tb, level):
    for port in tb.ports:
        port.set_stall(r_stall=level, b_stall=level, aw_stall=level / 2, w_stall=level / 2,
                       ar_stall=level / 2)
    tb.set_memory_timing(jitter=60, stall=level)


@cocotb.test()
async def random_hot_lines(dut):
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    case = CASES["hot_lines"]
    lines = hot_lines(tb.cfg, case["lines"], tb.rng)
    for level in case["backpressure"]:
        backpressure(tb, level)
        await random_traffic(tb, case["bursts_per_level"], lines)
    backpressure(tb, 0.0)
    await tb.finish()


@cocotb.test()
async def random_long(dut):
    """The long run of the layout build: more lines than the cache sets hold, latency changes."""
    tb = KnTb(dut, timing=Timing(read_latency=40, write_latency=40))
    await tb.start()
    rng = tb.rng
    case = CASES["long"]
    lines = hot_lines(tb.cfg, case["hot_lines"], rng)
    lines += tb.cfg.lines_in_set(0, 3, case["set_lines"], first_tag=0x4000)
    for phase in range(case["phases"]):
        tb.set_memory_timing(read_latency=rng.choice(case["latencies"]),
                             write_latency=rng.choice(case["latencies"]))
        backpressure(tb, rng.choice(case["backpressure"]))
        await random_traffic(tb, case["bursts_per_phase"], lines, in_flight=case["in_flight"])
    backpressure(tb, 0.0)
    await tb.finish()


@cocotb.test()
async def random_ledger(dut):
    """Random bursts to hot lines beside the ledger's traffic, whose partition entries change under it.

    Every 50 to 250 cycles one entry of the ledger's partitions is rewritten
    and the counters of those partitions are read once their traffic is out
    of flight. Each backpressure level ends with every request answered and
    the counters read again.
    """
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    case = CASES["ledger"]
    rng = tb.rng
    ledger = LedgerTraffic(tb, case, tb.seed)
    lines = [addr for addr in hot_lines(tb.cfg, case["hot_lines"], rng) if not ledger.in_set(addr)]
    await ledger.setup(tb.regs)
    for level in case["backpressure"]:
        backpressure(tb, level)
        stream = cocotb.start_soon(ledger.run(case["requests_per_level"]))
        traffic = cocotb.start_soon(random_traffic(tb, case["bursts_per_level"], lines))
        while not stream.done():
            await tb.cycles(rng.randrange(50, 250))
            await ledger.change_and_check(tb.regs)
        await stream
        await traffic
        await tb.drain()
        await ledger.check(tb.regs, f"quiet point after backpressure {level}")
    backpressure(tb, 0.0)
    tb.checks["ledger"] = ledger.summary()
    await tb.finish()
