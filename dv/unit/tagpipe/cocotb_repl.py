"""Partition counter tests on the tag-pipeline testbench."""

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from tagpipe_env import Env
import kn_cases

SEEDS = kn_cases.load("unit_tagpipe")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))
STAT_HITS = 2
STAT_MISSES = 3


def tally_counts(env):
    """Counts the hits and misses that the reference predicts, per partition."""
    hits, misses = Counter(), Counter()
    commit = env.ref.commit

    def counted_commit(op, view):
        expected = commit(op, view)
        if expected["count"] == "hit":
            hits[op["part"]] += 1
        elif expected["count"] == "miss":
            misses[op["part"]] += 1
        return expected
    env.ref.commit = counted_commit
    return hits, misses


async def monitor_reads(env, rng, parts):
    """Reads hit and miss counts under traffic, often of the partition being
    counted at that moment; the bound checker compares every answer."""
    while True:
        await env.stat(rng.choice([STAT_HITS, STAT_MISSES]), rng.choice(parts))
        for _ in range(rng.randint(0, 6)):
            await FallingEdge(env.dut.clk_i)


@cocotb.test()
async def hit_miss_counts(dut):
    """Random traffic of four partitions with monitor reads at every spacing,
    then every count against the reference."""
    env = Env(dut, NUM_SETS, seed=SEEDS["hit_miss_counts"])
    await env.reset()
    hits, misses = tally_counts(env)
    await env.write_part(1, mask=0x00FF)
    await env.write_part(2, mask=0xFF00)
    rng = random.Random(SEEDS["hit_miss_counts"])
    parts = [0, 1, 2, 3]
    lines = [env.line(s, t) for s in range(4) for t in range(30, 62)]
    reader = cocotb.start_soon(monitor_reads(env, rng, parts))
    kinds = [dict(kind="READ"), dict(kind="WRITE", full=True), dict(kind="WRITE"), dict(kind="ATOMIC")]
    for _ in range(3000):
        spec = dict(rng.choice(kinds))
        env.op(spec.pop("kind"), rng.choice(lines), part=rng.choice(parts), gap=rng.choice([0, 0, 0, 2]),
               **spec)
    await env.drain(limit=100000)
    reader.cancel()
    await env.drain()
    for part in parts:
        got_hits = await env.stat(STAT_HITS, part)
        got_misses = await env.stat(STAT_MISSES, part)
        if (got_hits, got_misses) != (hits[part], misses[part]):
            env.fail(f"partition {part}: {got_hits} hits and {got_misses} misses, "
                     f"reference {hits[part]} and {misses[part]}")
    assert sum(hits.values()) > 500 and sum(misses.values()) > 200, f"traffic too thin: {hits} {misses}"
    await env.check_counters(parts)
    env.finish()


STASH = dict(io=True, stash=True, full=True, port=9)
QUOTA_W = 16


async def watch_stash_occupancy(env, limits, breaches):
    """Samples the stash occupancy of the partitions in limits every cycle and
    keeps the samples above their limit."""
    mask = (1 << QUOTA_W) - 1
    while True:
        await FallingEdge(env.dut.clk_i)
        packed = int(env.dut.dbg_stash_occ_o.value)
        for part, limit in limits.items():
            occupancy = (packed >> (part * QUOTA_W)) & mask
            if occupancy > limit:
                breaches.append((env.cycle, part, occupancy))


def stash_lines(env, part, stashed):
    """Lines of the partition in the reference, with or without the stash bit."""
    lines = []
    for set_, ways in enumerate(env.ref.tags):
        for entry in ways:
            if entry is not None and entry.part == part and entry.stash == stashed:
                lines.append(env.line(set_, entry.tag))
    return sorted(lines)


@cocotb.test()
async def stash_hits_onto_full_partition(dut):
    """Partition 2 is at its stash quota. Stashes of partitions 1 and 3 hit
    its lines back to back at spacings 0 to 4, and none may set a stash bit.
    Then a core read clears one bit of partition 2 just ahead of another such
    burst, with a stash miss of partition 2 inside it, so exactly one stash
    takes the free place. The stash occupancy of partition 2 never passes its
    quota and that of partitions 1 and 3 stays 0, sampled every cycle; each
    commit's stash increment is checked against the unit reference."""
    env = Env(dut, NUM_SETS, seed=SEEDS["stash_hits_onto_full_partition"])
    await env.reset()
    owner, stashers, quota = 2, (1, 3), 3
    await env.write_part(owner, stash_quota=quota)
    # The stash quota of the stashing partition does not count on a hit
    await env.write_part(3, stash_quota=0)

    for tag in range(quota):
        env.op("WRITE", env.line(tag, 5100 + tag), part=owner, **STASH)
    for tag in range(24):
        env.op("READ", env.line(tag % 8, 5200 + tag), part=owner)
    await env.drain()
    assert env.ref.stash_occupancy(owner) == quota

    breaches = []
    watcher = cocotb.start_soon(watch_stash_occupancy(env, {owner: quota, 1: 0, 3: 0}, breaches))
    raised = []
    commit = env.ref.commit

    def counted_commit(op, view):
        expected = commit(op, view)
        if expected["stash_inc"] is not None:
            raised.append(expected["stash_inc"])
        return expected
    env.ref.commit = counted_commit

    # At the quota: stash hits on plain and on stashed lines of partition 2
    for spacing in range(5):
        plain = stash_lines(env, owner, False)
        stashed = stash_lines(env, owner, True)
        targets = plain[spacing * 3:spacing * 3 + 3] + stashed[:1]
        for index, line in enumerate(targets):
            env.op("WRITE", line, part=stashers[index % 2], gap=spacing, **STASH)
        await env.drain()
    assert not raised, f"stash occupancy raised at the quota: {raised}"

    # One place freed by a core read, then stashes of the other partitions
    # and a stash miss of partition 2 behind it
    for spacing in range(5):
        plain = stash_lines(env, owner, False)
        stashed = stash_lines(env, owner, True)
        env.op("READ", stashed[spacing % len(stashed)], part=stashers[0])
        burst = [(plain[0], stashers[0]), (env.line(9, 5300 + spacing), owner), (plain[1], stashers[1]),
                 (plain[2], stashers[0]), (plain[3], stashers[1])]
        for line, part in burst:
            env.op("WRITE", line, part=part, gap=spacing, **STASH)
        await env.drain()
        assert env.ref.stash_occupancy(owner) == quota
    assert raised == [owner] * 5, f"stash increments after each freed place: {raised}"

    watcher.cancel()
    assert not breaches, f"stash occupancy above its limit (cycle, partition, value): {breaches[:5]}"
    await env.check_counters([0, 1, 2, 3])
    env.finish()
