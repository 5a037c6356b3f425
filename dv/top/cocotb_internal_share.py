"""Maintenance commands and way power changes beside a scrubber that wants every internal pick."""

import math

import cocotb

import kn_cases
from model.config import LINE_BYTES, WAYS
from top.env import KnTb
from top.stimulus import lines_of_slice, random_line

CASES = kn_cases.load("top_internal_share")

# Cycles between two STATUS reads of a wait
POLL_RANGE = 4
POLL_LONG = 32
# Register writes, the way through the pipeline to the memory port and back,
# the completion reaching STATUS, and the STATUS read that sees it
FIXED = 128
# A walk whose next operation is not ready at its turn loses that turn, which
# the interface does not bound, so the turns get a quarter more time
TURN_MARGIN = 1.25


def walk_bound(operations, slots, timing, poll):
    """Cycles that a walk of `operations` per slice may take with the scrubber always ready.

    The scrubber and a walk take turns for the internal picks of a slice, and
    a slice makes at most SLOTS of them in 16 cycles, so a walk gets one
    operation at least every 32 / SLOTS cycles. Its first operation may wait
    one turn more. The last memory writes of the walk then need their B, and
    we allow the write latency twice, for a write-back issued behind another.
    For example, the flush of one way at SLOTS 4 with writes answered in 20
    cycles gets 1.25 x 257 x 8 + 2 x 20 + 128 + 32 = 2,770 cycles, where the
    walk alone at SLOTS 4 without a scrubber needs 256 x 4 = 1,024.
    """
    latency = timing.write_latency + timing.jitter
    return math.ceil(TURN_MARGIN * (operations + 1) * 32 / slots) + 2 * latency + FIXED + poll


async def wait_bounded(tb, field, what, start, bound, poll):
    """Poll STATUS until `field` reads 0; fail once `bound` cycles have passed since `start`."""
    regs = tb.regs
    while await regs.read_field("STATUS", field, poll=what):
        if tb.now() - start > bound:
            raise AssertionError(f"{what}: STATUS.{field.upper()} still 1 after {tb.now() - start} cycles, "
                                 f"bound {bound} cycles")
        await tb.cycles(poll)
    return tb.now() - start


class ShareRun:
    """One point of the scrubber interval and INTERNAL_SHARE, and the cycles each step took."""

    def __init__(self, tb, point):
        self.tb = tb
        self.slots = point["slots"]
        self.interval = point["interval"]
        self.timing = tb.memories[0].timing
        self.steps = {}

    async def dirty(self, lines):
        for addr in lines:
            await self.tb.ports[0].write_line(addr, random_line(self.tb.rng))
        await self.tb.drain()

    async def command(self, what, op, scope, operations, base=0, lines=0, poll=POLL_LONG):
        tb = self.tb
        regs = tb.regs
        await regs.write("MAINT_BASE_LO", base & 0xFFFFFFC0)
        await regs.write("MAINT_BASE_HI", (base >> 32) & 0xFFFF)
        await regs.write("MAINT_SIZE", lines)
        await regs.write_fields("MAINT_CMD", op=op, scope=scope, start=1)
        start = tb.now()
        bound = walk_bound(operations, self.slots, self.timing, poll)
        cycles = await wait_bounded(tb, "maint_busy", what, start, bound, poll)
        self.record(what, cycles, bound)

    async def power(self, what, mask):
        tb = self.tb
        await tb.regs.write("WAY_POWER", mask)
        start = tb.now()
        bound = walk_bound(tb.cfg.num_sets, self.slots, self.timing, POLL_LONG)
        cycles = await wait_bounded(tb, "power_busy", what, start, bound, POLL_LONG)
        self.record(what, cycles, bound)

    def record(self, what, cycles, bound):
        self.steps[what] = {"cycles": cycles, "bound": bound}
        self.tb.dut._log.info(f"{what}: {cycles} cycles, bound {bound}")


async def walks_beside_scrubber(dut, name):
    """A clean of a range, a clean of all lines and a way power-down and
    power-up with the scrubber offering a step every INTERVAL cycles, at
    least as often as INTERNAL_SHARE admits internal picks. Each must
    complete within the time that taking turns with the scrubber gives it
    (*Knighton-LLC interface*, sections "Scrubber and internal share",
    "Maintenance" and "Way power-down and power-up"), and memory must hold
    the model's data of every line that a clean or the flush wrote.
    """
    point = CASES[name]
    tb = KnTb(dut)
    await tb.start()
    cfg = tb.cfg
    regs = tb.regs
    defs = regs.defs
    run = ShareRun(tb, point)
    clean = defs["KN_MAINT_OP_CLEAN"]

    # Four dirty lines of one range, settled before the scrubber starts
    span = CASES["range"]
    inside = [span["base"] + LINE_BYTES * index for index in range(span["lines"])]
    await run.dirty(inside)
    await regs.write_fields("INTERNAL_SHARE", slots=run.slots)
    await regs.write_fields("SCRUB_CTRL", enable=1, interval=run.interval)
    await tb.cycles(100)

    # Clean by range: at most one operation per line of the range in each slice
    await run.command("clean of the range", clean, defs["KN_MAINT_SCOPE_RANGE"], span["lines"],
                      base=span["base"], lines=span["lines"], poll=POLL_RANGE)
    for addr in inside:
        tb.model.check_memory_line(addr, tb.memory_line(addr), what="memory after the clean of the range")

    # Clean of all lines: every way of every set in each slice
    if point["clean_all"]:
        spread = CASES["all_lines"]
        await run.dirty([addr for slice_index in range(cfg.num_slices)
                         for addr in lines_of_slice(cfg, slice_index, spread["per_slice"], start=spread["base"])])
        await run.command("clean of all lines", clean, defs["KN_MAINT_SCOPE_ALL"], cfg.num_sets * WAYS)
        await tb.compare_memory()

    # Way power-down flushes the way in every set, power-up writes every set of it invalid
    power = CASES["power"]
    filled = [cfg.lines_in_set(slice_index, power["set"], power["way"] + 1, first_tag=power["first_tag"])
              for slice_index in range(cfg.num_slices)]
    await run.dirty([addr for lines in filled for addr in lines])
    down, up = power["masks"]
    await run.power(f"power-down to {down:#06x}", down)
    # The last line of each fresh set took the highest of its ways, the one powered down
    for lines in filled:
        tb.model.check_memory_line(lines[-1], tb.memory_line(lines[-1]), what="memory after the flush")
    await run.power(f"power-up to {up:#06x}", up)

    # The final clean is no test of the scrubber
    await regs.write_fields("SCRUB_CTRL", enable=0, interval=run.interval)
    tb.checks["internal_share"] = {"interval": run.interval, "slots": run.slots, "steps": run.steps}
    await tb.finish()


@cocotb.test()
async def scrub_interval1_slots1(dut):
    await walks_beside_scrubber(dut, "scrub_interval1_slots1")


@cocotb.test()
async def scrub_interval2_slots1(dut):
    await walks_beside_scrubber(dut, "scrub_interval2_slots1")


@cocotb.test()
async def scrub_interval1_slots4(dut):
    await walks_beside_scrubber(dut, "scrub_interval1_slots4")


@cocotb.test()
async def scrub_interval2_slots4(dut):
    await walks_beside_scrubber(dut, "scrub_interval2_slots4")
