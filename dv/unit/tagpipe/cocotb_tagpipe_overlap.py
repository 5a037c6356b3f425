"""Tag-pipeline unit tests: operations that meet in T2, T3 and T4 on one line, set, pair or partition."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from tagpipe_env import Env
from tagpipe_types import HINT, MSHR_ALLOC, OPS, PIPE_OP
import kn_cases

SEEDS = kn_cases.load("unit_tagpipe")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))

STASH = dict(io=True, stash=True, full=True, port=9)


@cocotb.test()
async def secondary_list_limit_back_to_back(dut):
    """A secondary list holds 5, 6 or 7 entries when three more requests to
    its line arrive on consecutive cycles, so appends meet at distances 1 and
    2 and the ninth request replays."""
    env = Env(dut, NUM_SETS, seed=SEEDS["secondary_list_limit_back_to_back"], fill_lat=(300, 300))
    await env.reset()
    for spaced in (4, 5, 6):
        line = env.line(9, 3400 + spaced)
        env.op("READ", line)
        for _ in range(spaced):
            env.op("READ", line, gap=3)
        env.op("READ", line, gap=3)
        env.op("READ", line)
        env.op("READ", line)
        await env.drain()
        assert env.max_sec == 8, f"{spaced} spaced appends: longest list {env.max_sec}"
    assert env.replays["SEC_FULL"] > 0, "no request replayed on a full list"
    await env.check_counters([0])
    env.finish()


async def watch_allocations(env, allocations):
    """MSHR allocation record of every line, the last one kept."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.tagpipe_mshr_alloc_t4_o.value):
            info = MSHR_ALLOC.unpack(dut.tagpipe_mshr_alloc_info_t4_o.value)
            allocations[info["line"]] = info


@cocotb.test()
async def dirty_victim_then_miss_to_it(dut):
    """A miss evicts dirty line V from the only way of its partition, and a
    miss to V follows at distances 1 to 3. V's write-back is tracked, so the
    miss must wait for its B and may not forward. With a two-way mask the
    miss allocates, with a one-way mask it is served without allocation."""
    env = Env(dut, NUM_SETS, seed=SEEDS["dirty_victim_then_miss_to_it"], wb_lat=(30, 30), trk_lat=(20, 20))
    await env.reset()
    allocations = {}
    cocotb.start_soon(watch_allocations(env, allocations))
    tag = 3500
    waited = []
    for mask in (0x0001, 0x0003):
        await env.write_part(1, mask=mask)
        for gap in (0, 1, 2):
            tag += 4
            victim = env.line(3, tag)
            env.op("WRITE", victim, part=1, full=True)
            await env.drain()
            if mask == 0x0003:
                env.op("WRITE", env.line(3, tag + 1), part=1, full=True)
                await env.drain()
            env.op("READ", env.line(3, tag + 2), part=1)
            env.op("READ", victim, part=1, gap=gap)
            await env.drain()
            if mask == 0x0001:
                info = allocations.get(victim)
                assert info is not None and info["no_alloc"] and info["wait_wb"], (
                    f"gap {gap}: miss to the evicted line allocated {info}")
            elif victim in allocations:
                waited.append(allocations[victim]["wait_wb"])
    assert waited and all(waited), f"two-way mask: waits for B {waited}"
    await env.check_counters([0, 1])
    env.finish()


@cocotb.test()
async def memory_write_room_back_to_back(dut):
    """Write-arounds at distances 1 and 2 while the write-back buffer has one
    free entry, with and without an older waiter holding the reservation."""
    env = Env(dut, NUM_SETS, seed=SEEDS["memory_write_room_back_to_back"], wb_cap=2, trk_cap=3, wb_lat=(25, 25), trk_lat=(10, 10))
    await env.reset()
    tag = 3600
    for pattern in ([0] * 10, [1, 0] * 5, [0, 1] * 5, [2, 0, 0] * 4):
        for gap in pattern:
            tag += 1
            env.op("WRITE", env.line(tag % NUM_SETS, tag), io=True, port=8, gap=gap)
        await env.drain()
    assert env.replays["WB_FULL"] > 0, "no write-around waited for a write-back entry"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def full_set_misses_back_to_back(dut):
    """Misses to a set whose sixteen ways are valid, at distances 1 to 3. The
    first takes a way by RRPV, which becomes pending and must not be the next
    miss's victim, and the next miss ages the RRIP state that the first one
    wrote."""
    env = Env(dut, NUM_SETS, seed=SEEDS["full_set_misses_back_to_back"])
    await env.reset()
    hints = [HINT["NORMAL"], HINT["RETAIN"], HINT["STREAM"]]
    for way in range(16):
        env.op("WRITE", env.line(8, 3700 + way), full=True, hint=hints[way % 3])
    await env.drain()
    tag = 3800
    for gap in (0, 1, 2, 0, 1, 2):
        for kind in ("READ", "WRITE"):
            tag += 2
            env.op(kind, env.line(8, tag), full=kind == "WRITE", hint=hints[tag % 3])
            env.op("READ", env.line(8, tag + 1), gap=gap, hint=hints[(tag + 1) % 3])
            await env.drain()
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_writes_behind_plain_write(dut):
    """Two ports hold monitors on line X. A plain write of X from a third
    port is followed by their exclusive writes at distances 1 and 2 (and 2
    and 3), so both must fail."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_writes_behind_plain_write"])
    await env.reset()
    tag = 3900
    for full in (True, False):
        for first_gap, second_gap in ((0, 0), (1, 0), (0, 1)):
            tag += 1
            line = env.line(10, tag)
            env.op("WRITE", line, full=True)
            await env.drain()
            env.op("READ", line, excl=True, port=1, axi_id=2)
            env.op("READ", line, excl=True, port=2, axi_id=2)
            await env.drain()
            env.op("WRITE", line, full=full, port=0)
            env.op("WRITE", line, full=True, excl=True, port=1, axi_id=2, gap=first_gap)
            env.op("WRITE", line, full=True, excl=True, port=2, axi_id=2, gap=second_gap)
            await env.drain()
            assert not env.ref.monitor_ok(1, 2, line) and not env.ref.monitor_ok(2, 2, line)
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_pair_two_lines(dut):
    """One pair reads line X and then line Y exclusively at distances 1 to 4,
    both hits, in the same set and in different sets. The pair keeps one
    monitor, on Y, so an exclusive write of X fails and one of Y succeeds."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_pair_two_lines"])
    await env.reset()
    tag = 4000
    for same_set in (True, False):
        for gap in (0, 1, 2, 3):
            tag += 2
            first = env.line(11, tag)
            second = env.line(11 if same_set else 12, tag + 1)
            env.op("WRITE", first, full=True)
            env.op("WRITE", second, full=True)
            await env.drain()
            env.op("READ", first, excl=True, port=3, axi_id=7)
            env.op("READ", second, excl=True, port=3, axi_id=7, gap=gap)
            await env.drain()
            assert env.ref.monitor_ok(3, 7, second) and not env.ref.monitor_ok(3, 7, first)
            env.op("WRITE", first, full=True, excl=True, port=3, axi_id=7)
            env.op("WRITE", second, full=True, excl=True, port=3, axi_id=7, gap=gap)
            await env.drain()
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def monitors_full_oldest_replaced(dut):
    """All 64 monitors are valid. A new pair's exclusive read takes the oldest
    entry while the exclusive write of the pair that owned it follows at
    distances 1 to 3, so that write fails. The reference decides every
    outcome."""
    env = Env(dut, NUM_SETS, seed=SEEDS["monitors_full_oldest_replaced"])
    await env.reset()
    present = [env.line(set_, 4100 + set_) for set_ in range(8)]
    for line in present:
        env.op("WRITE", line, full=True)
    await env.drain()
    for pair in range(64):
        env.op("READ", present[pair % 8], excl=True, port=0, axi_id=pair)
    await env.drain()
    assert len(env.ref.monitors) == 64, "reference monitors not full"
    for round_ in range(12):
        gap = round_ % 3
        env.op("READ", present[(round_ + 3) % 8], excl=True, port=1, axi_id=round_)
        env.op("WRITE", present[round_ % 8], full=True, excl=True, port=0, axi_id=round_, gap=gap)
        await env.drain()
        assert not env.ref.monitor_ok(0, round_, present[round_ % 8]), f"round {round_}: oldest kept"
    # The pair that has become the oldest still holds its monitor and succeeds
    env.op("WRITE", present[12 % 8], full=True, excl=True, port=0, axi_id=12)
    await env.drain()
    await env.check_counters([0])
    env.finish()


async def watch_t4(env, seen):
    """Cycle, operation code, set and way of every operation that reaches T4."""
    dut = env.dut
    cycle = 0
    while True:
        await FallingEdge(dut.clk_i)
        cycle += 1
        if int(dut.dbg_t4_valid_o.value):
            op = PIPE_OP.unpack(dut.dbg_t4_op_o.value)
            seen.append((cycle, op["op"], op["line"] & (NUM_SETS - 1), op["way"]))


@cocotb.test()
async def fill_error_invalidation_in_busy_set(dut):
    """A fill fails while a stream of requests to its set and line runs, so
    the fill-error invalidation meets other operations of the set at
    distances 1 and 2 on both sides. It checks only its own way and never
    replays, and the reference decides the outcome of the others."""
    env = Env(dut, NUM_SETS, seed=SEEDS["fill_error_invalidation_in_busy_set"], fill_lat=(30, 30))
    await env.reset()
    seen = []
    cocotb.start_soon(watch_t4(env, seen))
    present = [env.line(13, 4200 + index) for index in range(6)]
    for line in present:
        env.op("WRITE", line, full=True)
    await env.drain()
    tag = 4300
    for round_ in range(6):
        tag += 1
        bad = env.line(13, tag)
        env.fill_errors.add(bad)
        env.op("READ", bad)
        # Hits of the set keep the pick busy without filling the replay queue
        for index in range(70):
            line = bad if index in (20 + round_, 45) else present[index % len(present)]
            env.op("READ" if index % 3 else "WRITE", line, full=True)
        await env.drain()
        env.fill_errors.discard(bad)
    invals = [cycle for cycle, op, set_, _ in seen if op == OPS["FILL_INVAL"] and set_ == 13]
    others = [cycle for cycle, op, set_, _ in seen if op != OPS["FILL_INVAL"] and set_ == 13]
    offsets = {other - inval for inval in invals for other in others if abs(other - inval) <= 2}
    dut._log.info(f"{len(invals)} invalidations, T4 offsets of the set's other operations {sorted(offsets)}")
    assert {-2, -1, 1, 2} <= offsets, f"invalidations never met the set at distances 1 and 2: {sorted(offsets)}"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def stash_quota_with_allocations_in_flight(dut):
    """Stash misses of one partition at distances 1 and 2 while its stash
    occupancy is one or two below its stash quota, so the allocations in T3
    and T4 decide which stash still allocates. A core read hit behind a
    stash hit clears the stash bit that the hit set."""
    env = Env(dut, NUM_SETS, seed=SEEDS["stash_quota_with_allocations_in_flight"])
    await env.reset()
    await env.write_part(1, stash_quota=3)
    tag = 4400
    for gap in (0, 1, 2):
        tag += 10
        seed_line = env.line(14, tag)
        env.op("WRITE", seed_line, part=1, **STASH)
        await env.drain()
        # Occupancy 1 of 3: two more stashes allocate, the third is written around
        env.op("WRITE", env.line(14, tag + 1), part=1, **STASH)
        env.op("WRITE", env.line(15, tag + 2), part=1, gap=gap, **STASH)
        env.op("WRITE", env.line(14, tag + 3), part=1, gap=gap, **STASH)
        await env.drain()
        # A stash hit that sets the bit of a plain line, then a core read hit
        plain = env.line(15, tag + 4)
        env.op("WRITE", plain, part=1, full=True)
        for line in (seed_line, env.line(14, tag + 1), env.line(15, tag + 2)):
            env.op("READ", line, part=1)
        await env.drain()
        env.op("WRITE", plain, part=1, **STASH)
        env.op("READ", plain, part=1, gap=gap)
        await env.drain()
        env.op("READ", plain, part=1)
        await env.drain()
    await env.check_counters([0, 1])
    env.finish()


@cocotb.test()
async def stash_quota_behind_stash_hit(dut):
    """Stash occupancy is one below the stash quota. A stash hit on a line
    that already carries the stash bit changes no occupancy, and a stash miss
    of the same partition follows at distance 1, 2 or 3. The occupancy seen
    by that miss is below the quota, so the interface specification has it
    allocate with the stash bit set at every distance."""
    env = Env(dut, NUM_SETS, seed=SEEDS["stash_quota_behind_stash_hit"])
    await env.reset()
    await env.write_part(1, stash_quota=2)
    stashed = env.line(2, 4500)
    env.op("WRITE", stashed, part=1, **STASH)
    await env.drain()
    tag = 4500
    for gap in (2, 1, 0):
        tag += 1
        fresh = env.line(3, tag)
        env.op("WRITE", stashed, part=1, **STASH)
        env.op("WRITE", fresh, part=1, gap=gap, **STASH)
        await env.drain()
        # A core read hit clears the new line's bit, back to occupancy 1
        env.op("READ", fresh, part=1)
        await env.drain()
    await env.check_counters([0, 1])
    env.finish()


@cocotb.test()
async def stash_quota_behind_other_partition_stash_hit(dut):
    """Partition 2 has a stash quota of 1 and no stashed line. A stash of
    partition 1 hits a clean line of partition 2 and sets its stash bit,
    which raises the stash occupancy of partition 2 to its quota. A stash
    miss of partition 2 follows at distance 1, 2 or 3 and must be written
    around at every distance."""
    env = Env(dut, NUM_SETS, seed=SEEDS["stash_quota_behind_other_partition_stash_hit"])
    await env.reset()
    await env.write_part(2, stash_quota=1)
    shared = env.line(2, 4800)
    env.op("READ", shared, part=2)
    await env.drain()
    tag = 4800
    for gap in (2, 1, 0):
        tag += 1
        env.op("WRITE", shared, part=1, **STASH)
        env.op("WRITE", env.line(3, tag), part=2, gap=gap, **STASH)
        await env.drain()
        # A core read hit clears the shared line's bit
        env.op("READ", shared, part=2)
        await env.drain()
    await env.check_counters([0, 1, 2])
    env.finish()


@cocotb.test()
async def quota_behind_non_allocating_miss(dut):
    """A partition is one line below its capacity quota. A miss of the
    partition that does not allocate (a read with the no-allocate hint, or a
    read that becomes a secondary of the allocation just ahead of it) is
    followed by a miss of the partition at distance 1 in a set where it owns
    lines and has invalid ways. The occupancy seen by that miss is below the
    quota, so the interface specification has it allocate in the lowest
    invalid way, not replace an own line."""
    env = Env(dut, NUM_SETS, seed=SEEDS["quota_behind_non_allocating_miss"])
    await env.reset()

    # No-allocate read ahead, partition 1 with quota 3 and two lines in set 5
    await env.write_part(1, quota=3)
    for tag in (4600, 4601):
        env.op("READ", env.line(5, tag), part=1)
    await env.drain()
    env.op("READ", env.line(6, 4602), part=1, hint=HINT["NO_ALLOC"])
    env.op("READ", env.line(5, 4603), part=1)
    await env.drain()

    # Secondary ahead, partition 2 with quota 4 and two lines in set 7: the
    # allocation in T4 makes three lines, and the secondary in T3 adds none
    await env.write_part(2, quota=4)
    for tag in (4700, 4701):
        env.op("READ", env.line(7, tag), part=2)
    await env.drain()
    env.op("READ", env.line(8, 4702), part=2)
    env.op("READ", env.line(8, 4702), part=2)
    env.op("READ", env.line(7, 4703), part=2)
    await env.drain()
    await env.check_counters([0, 1, 2])
    env.finish()
