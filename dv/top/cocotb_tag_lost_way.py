"""Partition counters of a way that a double-bit tag error invalidates, against the model's ledger."""

import cocotb

import kn_cases
from model import PartitionLedger, Resp, user
from model.config import LINE_SHIFT, PARTITIONS
from top import errlog
from top.cocotb_features import arm_ecc
from top.env import KnTb
from top.stimulus import random_line

CASES = kn_cases.load("top_tag_lost_way")
OCCUPANCY = ("occupancy", "stash_occupancy")
COUNTERS = OCCUPANCY + ("hits", "misses")
# A fetched line stays pending a little after its response, and its fill may
# write the tag then, so the flip is armed this many cycles after the reads
FILL_SETTLE = 64


class LostWayRun:
    """One request at a time from the core port, each applied to the ledger at its response."""

    def __init__(self, tb, partitions):
        self.tb = tb
        self.partitions = set(partitions)
        self.ledger = PartitionLedger(tb.cfg)
        self.port = tb.ports[0]
        self.mismatches = []
        self.sweeps = []

    async def read(self, addr, partition):
        usr = user(partition=partition)
        read = await self.port.read(addr, arid=1, user=usr)
        assert read.resp == [Resp.OKAY], f"read of line {addr:#x}: {read.resp}"
        self.ledger.read(self.port.index, addr >> LINE_SHIFT, usr)

    async def write_line(self, addr, partition):
        usr = user(partition=partition)
        write = await self.port.write_line(addr, random_line(self.tb.rng), awid=1, user=usr)
        assert write.resp == [Resp.OKAY], f"write of line {addr:#x}: {write.resp}"
        self.ledger.write(self.port.index, addr >> LINE_SHIFT, usr, full=True)

    async def counters(self, slice_index, partition, names):
        regs = self.tb.regs
        await regs.write_fields("MON_SELECT", slice=slice_index, partition=partition)
        return {name: await regs.read(f"MON_{name.upper()}") for name in names}

    async def sweep(self, step):
        """Counters of every slice against the ledger, with nothing in flight.

        Occupancy and stash occupancy are read for all 64 partitions, because
        a corrupt codeword can name any of them, and hits and misses for the
        partitions that the requests carry.
        """
        tb = self.tb
        await tb.drain()
        differ = {}
        for slice_index in range(tb.cfg.num_slices):
            for partition in range(PARTITIONS):
                names = COUNTERS if partition in self.partitions else OCCUPANCY
                seen = await self.counters(slice_index, partition, names)
                expected = {name: self.ledger.counters(slice_index, partition)[name] for name in names}
                if seen != expected:
                    differ[f"slice {slice_index} partition {partition}"] = {"read": seen, "model": expected}
                    self.mismatches.append(f"{step}: slice {slice_index} partition {partition} read {seen}, "
                                           f"model {expected}")
        self.sweeps.append({"step": step, "differ": differ})
        tb.dut._log.info(f"{step}: " + ("every counter as the model gives it" if not differ else
                                        "; ".join(f"{key} read {value['read']}, model {value['model']}"
                                                  for key, value in differ.items())))

    async def finish(self, name):
        """Ends the run, then fails on any counter that differed from the ledger."""
        self.tb.checks["counter_sweeps"] = {"case": name, "sweeps": self.sweeps}
        await self.tb.finish()
        assert not self.mismatches, (f"{len(self.mismatches)} counter values differ from the model, first: "
                                     + "; ".join(self.mismatches[:6]))


async def two_lines_in_ways_0_and_1(tb, run, case):
    """Reads two lines of the case's set into ways 0 and 1 and checks the counters."""
    first, second = tb.cfg.lines_in_set(case["slice"], case["set"], 2, first_tag=case["first_tag"])
    first_partition, second_partition = case["partitions"]
    await run.read(first, first_partition)
    await run.read(second, second_partition)
    ways = (run.ledger.way_of(first >> LINE_SHIFT), run.ledger.way_of(second >> LINE_SHIFT))
    assert ways == (0, 1), f"the model placed the lines in ways {ways}"
    await tb.cycles(FILL_SETTLE)
    await run.sweep("two lines allocated")
    return first, second


async def lost_way_counters(dut, name):
    """A way invalidated by a double-bit tag error, and the counters it leaves.

    Two clean lines of one set sit in ways 0 and 1. A flip of two bits of the
    codeword, at least one of them in the valid, stash or partition field,
    goes into the next tag write of way 0, and a read of the line in way 1
    finds the error. That read gets SLVERR and is not counted, the error is
    counted and logged once as an uncorrectable tag error of way 0, and way
    0 is invalidated (*Knighton-LLC interface*, sections "ECC at the ports"
    and "Error counters and error log"). Occupancy and stash occupancy then
    follow what way 0 really held, not its corrupt codeword: the line and
    partition of the ledger, and nothing when the way held no line. The
    counters in every slice are compared with the ledger before and after,
    after both lines are read again, and after a clean-and-invalidate of all
    lines, when the occupancy and stash occupancy of every partition must
    read 0.
    """
    case = CASES[name]
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    defs = regs.defs
    run = LostWayRun(tb, case["partitions"])
    slice_index, set_index = case["slice"], case["set"]
    first_partition, second_partition = case["partitions"]
    bit0, bit1 = case["bits"]

    # Two clean lines in ways 0 and 1 of a fresh set
    first, second = await two_lines_in_ways_0_and_1(tb, run, case)

    # The flip goes into the next tag write of way 0
    await arm_ecc(tb, slice_index, tag=True, double=True, bit0=bit0, bit1=bit1)
    assert await regs.read_field("ECC_INJECT", "arm"), "the tag flip was applied before its write"
    if case["taken_by"] == "clean_invalidate":
        await regs.maintenance(defs["KN_MAINT_OP_CLEAN_INVALIDATE"], defs["KN_MAINT_SCOPE_RANGE"],
                               base=first, lines=1)
        run.ledger.invalidate([first >> LINE_SHIFT])
    else:
        await run.write_line(first, first_partition)
    assert not await regs.read_field("ECC_INJECT", "arm"), f"the tag flip by the {case['taken_by']} was not applied"
    await tb.drain()

    # The read of the other line finds way 0 uncorrectable
    before = await errlog.counters(regs)
    tb.model.inject_tag_error(second)
    rejected = await run.port.read(second, arid=2, user=user(partition=second_partition))
    assert rejected.resp == [Resp.SLVERR], f"read of a set with an uncorrectable tag: {rejected.resp}"
    tb.model.clear_tag_errors()
    lost = run.ledger.tag_lost(slice_index, set_index, 0)
    if lost is not None:
        # The line goes with its dirty data, so memory's copy is the latest again
        tb.model.invalidated(tb.memory_line, [lost])
    tb.checks["lost_line"] = None if lost is None else f"{lost << LINE_SHIFT:#x}"
    await tb.drain()
    events = errlog.counted(before, await errlog.counters(regs))
    assert events == dict(errlog.NO_EVENTS, TAG_UNCORR=1), f"error events of the lookup: {events}"
    record = errlog.expected_record(regs, "TAG_UNCORR", slice_index, set_index, way=0)
    errlog.check_records(await errlog.pop_records(regs), [record], "lookup that found way 0")
    assert (await errlog.irq_status(regs, "UNCORR"))["UNCORR"], "IRQ_STATUS.UNCORR not set"
    await errlog.clear_irq(regs)
    await run.sweep("way 0 lost to the uncorrectable tag")

    # Way 0 is invalid now: the other line hits and the first misses into way 0 again
    await run.read(second, second_partition)
    await run.read(first, first_partition)
    assert run.ledger.way_of(first >> LINE_SHIFT) == 0
    await tb.cycles(FILL_SETTLE)
    await run.sweep("both lines read again")

    # Every counter returns to 0 once every line is gone
    await regs.write_fields("INTERNAL_SHARE", slots=16)
    await regs.maintenance(defs["KN_MAINT_OP_CLEAN_INVALIDATE"], defs["KN_MAINT_SCOPE_ALL"], interval=64)
    run.ledger.invalidate(list(run.ledger.lines))
    await run.sweep("clean-and-invalidate of all lines")

    await run.finish(name)


@cocotb.test()
async def lost_invalid_way(dut):
    """Way 0 was written invalid by a clean-and-invalidate of its line, and
    the flip sets its valid bit in the codeword: no counter changes."""
    await lost_way_counters(dut, "lost_invalid_way")


@cocotb.test()
async def lost_valid_line(dut):
    """The flip clears the valid bit of a valid line: its partition loses it."""
    await lost_way_counters(dut, "lost_valid_line")


@cocotb.test()
async def lost_unstashed_line(dut):
    """The flip sets the stash bit of a line without it: occupancy falls,
    stash occupancy does not."""
    await lost_way_counters(dut, "lost_unstashed_line")


@cocotb.test()
async def lost_line_partition_bits(dut):
    """The flip changes a partition bit of a line of partition 1 in slice 0:
    partition 1 loses the line and the partition the codeword names keeps 0."""
    await lost_way_counters(dut, "lost_line_partition_bits")


async def lost_way_found_by_walk(dut, name):
    """A dirty line lost to a double-bit tag error that a walk by set and way finds.

    Two clean lines of one partition sit in ways 0 and 1 of a fresh set. A
    full-line write hit makes the line in way 0 dirty and takes a flip of
    two tag bits, so its codeword still says valid, dirty and the right
    partition, with a wrong tag. No read looks the set up afterwards. The
    first lookup is the walk's operation for way 0 itself: a
    clean-and-invalidate of all lines, or the flush of a power-down of way
    0. The way is lost, so its contents go without being written anywhere
    and its partition loses exactly one line (*Knighton-LLC interface*,
    "ECC at the ports"). The counters of every slice must then equal the
    ledger, and after the final clean no memory line may have been written
    that no request wrote.
    """
    case = CASES[name]
    tb = KnTb(dut)
    await tb.start()
    regs = tb.regs
    defs = regs.defs
    run = LostWayRun(tb, case["partitions"])
    slice_index, set_index = case["slice"], case["set"]
    first_partition = case["partitions"][0]
    bit0, bit1 = case["bits"]

    first, _ = await two_lines_in_ways_0_and_1(tb, run, case)

    await arm_ecc(tb, slice_index, tag=True, double=True, bit0=bit0, bit1=bit1)
    await run.write_line(first, first_partition)
    assert not await regs.read_field("ECC_INJECT", "arm"), "the tag flip of the write hit was not applied"
    await tb.drain()

    before = await errlog.counters(regs)
    await regs.write_fields("INTERNAL_SHARE", slots=16)
    if case["found_by"] == "clean_invalidate_all":
        await regs.maintenance(defs["KN_MAINT_OP_CLEAN_INVALIDATE"], defs["KN_MAINT_SCOPE_ALL"], interval=64)
    else:
        await regs.write("WAY_POWER", 0xFFFE)
        await regs.wait_power()
        await regs.write("WAY_POWER", 0xFFFF)
        await regs.wait_power()
    lost = run.ledger.tag_lost(slice_index, set_index, 0)
    assert lost == first >> LINE_SHIFT, f"ledger: way 0 held {lost}"
    tb.model.invalidated(tb.memory_line, [lost])
    if case["found_by"] == "clean_invalidate_all":
        run.ledger.invalidate(list(run.ledger.lines))
    await tb.drain()
    events = errlog.counted(before, await errlog.counters(regs))
    tb.dut._log.info(f"error events of the walk: {events}")
    assert events["TAG_UNCORR"] >= 1, f"the walk reported no uncorrectable tag: {events}"
    await errlog.pop_records(regs)
    await errlog.clear_irq(regs)
    await run.sweep(f"way 0 lost, found by the {case['found_by']}")

    await run.finish(name)


@cocotb.test()
async def lost_dirty_line_walk(dut):
    """The clean-and-invalidate of all lines finds way 0 lost."""
    await lost_way_found_by_walk(dut, "lost_dirty_line_walk")


@cocotb.test()
async def lost_dirty_line_power_down(dut):
    """The power-down flush of way 0 finds it lost."""
    await lost_way_found_by_walk(dut, "lost_dirty_line_power_down")
