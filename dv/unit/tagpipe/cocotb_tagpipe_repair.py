"""Tag-pipeline tests of the repair passes and lost ways: retirement between passes, counters, full event FIFO."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from tagpipe_env import Env
import kn_cases

SEEDS = kn_cases.load("unit_tagpipe")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))

REPAIR = kn_cases.load("unit_tagpipe")["repair"]
TAG_FLIPS = REPAIR["tag_flips"]
SET = REPAIR["set"]
COUNTED_FLIPS = REPAIR["counted_flips"]


async def started(dut, seed, **options):
    env = Env(dut, NUM_SETS, seed=seed, **options)
    await env.reset()
    return env


async def settle(env, cycles):
    for _ in range(cycles):
        await FallingEdge(env.dut.clk_i)


async def flipped_set(env, pending, lost, extra=()):
    """Full-line writes of `lost` lines, then read misses of `pending` lines,
    all in one set, each new tag written with a double-bit flip. The writes
    hold no MSHR, so their ways are lost at the next lookup. `extra` lists
    further (flip, kind, line) tag writes made after them in other sets.
    The injections need a free cycle between the writes, and a lookup three
    or more cycles after a flipped write sees the flip, so at most three
    flipped ways are set up this way without one of them finding another."""
    assert lost + pending <= 3
    lines = [env.line(SET, 3000 + index) for index in range(lost + pending)]
    env.inject_queue.extend((True, bit0, bit1) for bit0, bit1 in TAG_FLIPS[:lost + pending])
    for flip, _, _ in extra:
        env.inject_queue.append(flip)
    for index, line in enumerate(lines):
        kind = dict(kind="WRITE", full=True) if index < lost else dict(kind="READ")
        env.op(line=line, gap=0 if index == 0 else 1, **kind)
    for _, kind, line in extra:
        env.op(line=line, gap=1, **kind)
    await settle(env, 40)
    assert not env.inject_queue and env.inject_kind is None, "an injection found no tag write"
    return lines[:lost], lines[lost:]


def tag_events(env):
    return sorted((e["kind"], e["set"], e["way"]) for e in env.err_events)


def check_events_against_reference(env):
    events = tag_events(env)
    assert events == sorted(env.ref.err_log), f"tag error events {events}, reference {env.ref.err_log}"


async def read_again(env, lines):
    """Reads each line once more, then checks the partition counters and ends the test."""
    for line in lines:
        env.op("READ", line)
    await env.drain()
    await env.check_counters([0])
    env.finish()


def mshr_of(env, line):
    for index, entry in env.mshrs.items():
        if entry["line"] == line:
            return index, entry
    return None, None


@cocotb.test()
async def repair_retire_between_passes(dut):
    """Uncorrectable pending ways 0 and 1, found by a read miss of another
    line of the set. Right after the first pass has looked up the set, the
    MSHR of way 1 is filled and becomes ready to retire. By the interface the
    read must end as if both ways had been repaired at once (a miss that
    allocates), and the line of way 1 must still hit afterwards. The MSHR
    holds the entry until its way is rebuilt, so it retires only after the
    second pass."""
    env = await started(dut, SEEDS["repair_retire_between_passes"], fill_lat=(900, 900))
    _, pending = await flipped_set(env, pending=2, lost=0)
    assert [mshr_of(env, line)[1]["way"] for line in pending] == [0, 1], "pending ways"
    target = env.line(SET, 3100)
    final = env.op("READ", target)

    # Follow the lookups of the read and retire way 1's MSHR after the first
    t2_cycles = []
    forced = None
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        if int(dut.dbg_t2_valid_o.value) and int(dut.tagpipe_mshr_line_t2_o.value) == target:
            t2_cycles.append(env.cycle)
            if forced is None:
                index, entry = mshr_of(env, pending[1])
                entry["fill_at"] = 0
                forced = index
        _, entry = mshr_of(env, pending[1])
        if entry is not None and entry["merging"]:
            entry["retire_at"] = min(entry["retire_at"], env.cycle + 1)
        if final["age"] in env.committed:
            break
    assert final["age"] in env.committed, "the read never committed"
    ready = env.retire_ready_at.get(pending[1])
    dut._log.info(f"lookups of the read at {t2_cycles}, way 1 ready to retire at {ready}, "
                  f"window {t2_cycles[1] - t2_cycles[0] if len(t2_cycles) > 1 else None} cycles")
    assert len(t2_cycles) >= 2, "the first pass did not replay"
    assert ready is not None and t2_cycles[0] < ready < t2_cycles[1], "way 1 not ready to retire in the window"
    allocated = mshr_of(env, target)[1] is not None
    await env.drain()
    retired = env.retired_at.get(pending[1])
    dut._log.info(f"way 1 retired at {retired}")
    assert retired is not None and retired > t2_cycles[1], "way 1 retired before the pass that rebuilds it"
    before = env.retired_at.get(pending[1])
    env.op("READ", pending[1])
    await env.drain()
    refetched = env.retired_at.get(pending[1]) != before
    env.finish()
    assert allocated, "the read did not allocate: it was answered as if way 1 were lost"
    assert not refetched, "the line of way 1 was lost with its merged writes and missed again"


@cocotb.test()
async def two_lost_ways_occupancy(dut):
    """Two ways outside pending lines turn uncorrectable, and one read of a
    third line in the set finds both. It gets SLVERR and invalidates both, so
    the partition's occupancy must fall by two."""
    env = await started(dut, SEEDS["two_lost_ways_occupancy"])
    lost, _ = await flipped_set(env, pending=0, lost=2)
    await env.drain()
    await env.check_counters([0])
    env.op("READ", env.line(SET, 3100))
    await env.drain()
    assert all(env.ref.find(line) is None for line in lost), "reference kept a lost line"
    check_events_against_reference(env)
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def lost_way_partition_bits_flipped(dut):
    """A full-line write of partition 0 whose tag entry then takes a
    double-bit flip in its partition field (bits 5 and 21). The read that
    finds the way invalidates it, so partition 0 must lose the line from its
    occupancy."""
    env = await started(dut, SEEDS["lost_way_partition_bits_flipped"])
    line = env.line(SET, 3000)
    env.inject_queue.append((True, 5, 21))
    env.op("WRITE", line, full=True)
    await settle(env, 40)
    assert not env.inject_queue and env.inject_kind is None, "the injection found no tag write"
    await env.drain()
    env.op("READ", env.line(SET, 3100))
    await env.drain()
    assert env.ref.find(line) is None, "reference kept the lost line"
    await env.check_counters([0])
    env.finish()


async def flip_next_tag_write(env, flip, kind, line, **options):
    """Arms a double-bit flip of the codeword bits `flip` and makes the one
    operation whose tag write takes it."""
    env.inject_queue.append((True, *flip))
    env.op(kind, line, **options)
    await settle(env, 40)
    assert not env.inject_queue and env.inject_kind is None, "the injection found no tag write"
    await env.drain()


async def lose_way_and_clear(env, reader, parts):
    """A read of `reader` finds the flipped way, gets SLVERR and invalidates
    it. The counters of `parts` are checked against the reference after the
    read and again after a clean-and-invalidate of the reader's line."""
    final = env.op("READ", reader)
    await env.drain()
    assert env.expected_by_age[final["age"]]["rsp"], "the read of the set was not answered"
    check_events_against_reference(env)
    await env.check_counters(parts)
    env.op("CLEAN_INVAL", reader)
    await env.drain()
    assert all(env.ref.occupancy(part) == 0 for part in parts), "reference kept a line"
    await env.check_counters(parts)
    env.finish()


@cocotb.test()
async def lost_way_invalid_entry_valid_bit(dut):
    """Lines x of partition 3 and y of partition 4 in one set. A
    clean-and-invalidate of x writes its entry invalid with a double-bit flip
    of the valid bit and a tag bit, so the codeword says valid. The read of y
    invalidates the way again, which must lower no counter, since the way
    held no line."""
    env = await started(dut, SEEDS["lost_way_invalid_entry_valid_bit"])
    x, y = env.line(SET, 4000), env.line(SET, 4001)
    env.op("WRITE", x, full=True, part=3)
    env.op("WRITE", y, full=True, part=4)
    await env.drain()
    await flip_next_tag_write(env, COUNTED_FLIPS["invalid_entry_valid"], "CLEAN_INVAL", x)
    await lose_way_and_clear(env, y, [0, 3, 4])


async def lose_clean_line(dut, seed, flip, part):
    """Two clean lines of `part` in one set. A write hit on the first sets
    its dirty bit, and that tag write takes the double-bit flip `flip`. The
    read of the second line invalidates the first one's way, which must
    leave the counters of `part` by what the line really was."""
    env = await started(dut, seed)
    lost, reader = env.line(SET, 4100), env.line(SET, 4101)
    env.op("READ", lost, part=part)
    env.op("READ", reader, part=part)
    await env.drain()
    await flip_next_tag_write(env, flip, "WRITE", lost, full=True, part=part)
    return env, reader


@cocotb.test()
async def lost_way_valid_bit_flipped(dut):
    """The flip clears the valid bit in the codeword of a valid line of
    partition 5, whose occupancy must still fall by the lost line."""
    env, reader = await lose_clean_line(dut, SEEDS["lost_way_valid_bit_flipped"], COUNTED_FLIPS["valid"], 5)
    await lose_way_and_clear(env, reader, [0, 5])


@cocotb.test()
async def lost_way_stash_bit_flipped(dut):
    """The flip sets the stash bit in the codeword of a line of partition 6
    that has none, so the stash occupancy of partition 6 must not fall."""
    env, reader = await lose_clean_line(dut, SEEDS["lost_way_stash_bit_flipped"], COUNTED_FLIPS["stash"], 6)
    await lose_way_and_clear(env, reader, [0, 6])


@cocotb.test()
async def lost_way_partition_bit_1_flipped(dut):
    """The flip turns partition 1 into partition 3 in the codeword of a line
    of partition 1. Partition 1 must lose the line and partition 3 keep its
    count."""
    env, reader = await lose_clean_line(dut, SEEDS["lost_way_partition_bit_1_flipped"],
                                        COUNTED_FLIPS["partition"], 1)
    await lose_way_and_clear(env, reader, [0, 1, 3])


@cocotb.test()
async def repair_passes_with_event_fifo_full(dut):
    """Two uncorrectable pending ways and one lost way in one set, found by
    a read miss while the error log is not ready and four earlier records of
    correctable errors hold the event FIFO. The passes that find the FIFO
    full replay without a repair, and once the log drains, every way is
    reported once, the pending ways are repaired and the read gets SLVERR on
    its last pass."""
    env = await started(dut, SEEDS["repair_passes_with_event_fifo_full"], fill_lat=(1500, 1500))
    others = [env.line(8 + index, 3200 + index) for index in range(4)]
    extra = [((False, 3 + index, 0), dict(kind="WRITE", full=True), line) for index, line in enumerate(others)]
    _, pending = await flipped_set(env, pending=2, lost=1, extra=extra)
    env.err_ready = 0
    for line in others:
        env.op("READ", line)
    final = env.op("READ", env.line(SET, 3100), gap=2)
    await settle(env, 200)
    assert final["age"] not in env.committed, "the read committed while the event FIFO was full"
    env.err_ready = 1
    await env.drain()
    expected = env.expected_by_age[final["age"]]
    assert len(expected["repairs"]) == 2, f"repairs {expected['repairs']}"
    assert env.replays["ERR_FULL"] > 2, "the event FIFO never filled"
    check_events_against_reference(env)
    await read_again(env, pending)


@cocotb.test()
async def repair_passes_many_readers(dut):
    """Three uncorrectable pending ways in one set and six read misses of
    other lines of the set picked back to back, each replaying at once while
    a way is left. Every read must commit within a bounded time (no livelock
    among the immediate wakes), with the outcome the reference gives."""
    env = await started(dut, SEEDS["repair_passes_many_readers"], fill_lat=(1500, 1500))
    _, pending = await flipped_set(env, pending=3, lost=0)
    readers = [env.op("READ", env.line(SET, 3100 + index)) for index in range(6)]
    start = env.cycle
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        if all(r["age"] in env.committed for r in readers):
            break
    took = env.cycle - start
    dut._log.info(f"six readers committed in {took} cycles, replays {dict(env.replays)}")
    assert all(r["age"] in env.committed for r in readers), f"readers still uncommitted after {took} cycles"
    assert env.replays["ERR_FULL"] >= 2, "no pass left a way over"
    await env.drain()
    await read_again(env, pending)


@cocotb.test()
async def repair_passes_scrub_step(dut):
    """A scrub step of way 2 in a set with uncorrectable pending ways 0 and 1
    repairs way 0, replays, repairs way 1 and then commits. Both pending
    lines keep their ways."""
    env = await started(dut, SEEDS["repair_passes_scrub_step"], fill_lat=(1500, 1500))
    _, pending = await flipped_set(env, pending=2, lost=0)
    step = env.op("SCRUB", SET, by_way=True, way=2)
    await env.drain()
    assert env.replays_by_age[step["age"]] == 1, f"{env.replays_by_age[step['age']]} replays of the scrub step"
    events = tag_events(env)
    assert events == [(3, SET, 0), (3, SET, 1)], f"tag error events {events}"
    await read_again(env, pending)


@cocotb.test()
async def repair_fill_invalidation_beside_pending_way(dut):
    """Uncorrectable pending ways 0 and 1, and the fill of way 1 fails. Its
    invalidation checks only way 1, rebuilds it from its own MSHR and
    invalidates it without a replay. A later read miss of another line in
    the set repairs way 0, reports it once, allocates, and way 0 keeps its
    line."""
    env = await started(dut, SEEDS["repair_fill_invalidation_beside_pending_way"], fill_lat=(1500, 1500))
    lines = [env.line(SET, 3000 + index) for index in range(2)]
    env.fill_errors.add(lines[1])
    _, pending = await flipped_set(env, pending=2, lost=0)
    assert pending == lines
    _, entry = mshr_of(env, lines[1])
    entry["fill_at"] = 0
    for _ in range(60):
        await FallingEdge(dut.clk_i)
    assert mshr_of(env, lines[1])[1] is None, "the failed MSHR did not retire"
    assert not env.err_events, f"the fill invalidation reported {env.err_events}"
    target = env.line(SET, 3100)
    final = env.op("READ", target)
    for _ in range(40):
        await FallingEdge(dut.clk_i)
    assert final["age"] in env.committed, "the read did not commit"
    assert mshr_of(env, target)[1] is not None, "the read did not allocate"
    assert env.replays_by_age[final["age"]] == 0, "the read replayed with no way left over"
    events = tag_events(env)
    assert events == [(3, SET, 0)], f"tag error events {events}"
    await env.drain()
    await read_again(env, lines[:1])
