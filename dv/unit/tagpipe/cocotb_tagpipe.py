"""Tag-pipeline unit tests: directed pairs, storms, exclusives, quotas, ECC and maintenance."""

import itertools
import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from tagpipe_env import Env
from tagpipe_types import HINT, INJECT, OPS
import kn_cases

SEEDS = kn_cases.load("unit_tagpipe")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))


async def settle(env, cycles=4):
    for _ in range(cycles):
        await FallingEdge(env.dut.clk_i)


@cocotb.test()
async def basic_policy(dut):
    env = Env(dut, NUM_SETS, seed=SEEDS["basic_policy"])
    await env.reset()
    a, b, c = env.line(1, 5), env.line(1, 6), env.line(2, 7)
    env.op("READ", a)
    await env.drain()
    env.op("READ", a)
    env.op("WRITE", a, full=True)
    env.op("WRITE", a)
    env.op("ATOMIC", a)
    env.op("WRITE", b, full=True)
    env.op("WRITE", c)
    env.op("WRITE", env.line(3, 9), io=True, port=8)
    env.op("WRITE", env.line(3, 10), io=True, stash=True, full=True, port=8)
    env.op("READ", env.line(3, 10), gap=6)
    env.op("READ", env.line(4, 11), hint=HINT["NO_ALLOC"])
    env.op("ATOMIC", env.line(4, 12), hint=HINT["NO_ALLOC"])
    await env.drain()
    await env.check_counters([0])
    env.finish()


KINDS = {
    "R": dict(kind="READ"),
    "WF": dict(kind="WRITE", full=True),
    "WP": dict(kind="WRITE"),
    "A": dict(kind="ATOMIC"),
    "S": dict(kind="WRITE", io=True, stash=True, full=True, port=9),
}


@cocotb.test()
async def pairs_same_line_and_set(dut):
    """Every pair of operations to one line or one set at pipe distances 1 to 5."""
    env = Env(dut, NUM_SETS, seed=SEEDS["pairs_same_line_and_set"])
    await env.reset()
    tag = 100
    for first, second in itertools.product(KINDS, KINDS):
        for same_line in (True, False):
            for prior in ("absent", "clean", "dirty", "pending"):
                for distance in range(1, 6):
                    tag += 2
                    set_ = tag % NUM_SETS
                    line0 = env.line(set_, tag)
                    line1 = line0 if same_line else env.line(set_, tag + 1)
                    if prior != "absent":
                        env.op("READ" if prior != "dirty" else "WRITE", line0, full=prior == "dirty")
                        if prior != "pending":
                            await env.drain()
                    spec0 = dict(KINDS[first])
                    spec1 = dict(KINDS[second])
                    env.op(spec0.pop("kind"), line0, **spec0)
                    env.op(spec1.pop("kind"), line1, gap=distance - 1, **spec1)
                    await env.drain()
    await env.check_counters([0])
    dut._log.info(f"pairs: {env.commits} commits, replays {dict(env.replays)}")
    # Nothing is injected, so no tag error may be reported
    assert not env.err_events, f"tag error events without an injection: {env.err_events[:3]}"
    env.finish()


@cocotb.test()
async def storm_full_tables(dut):
    """Random traffic on a few lines with the MSHR table, lists and replay queue full."""
    env = Env(dut, NUM_SETS, seed=SEEDS["storm_full_tables"], mshr_cap=3, wb_cap=2, trk_cap=3, rsp_cap=2, fill_lat=(30, 80),
              wb_lat=(5, 40))
    await env.reset()
    rng = random.Random(SEEDS["storm_full_tables"])
    lines = [env.line(s, t) for s in (1, 2) for t in range(20, 24)]
    await env.write_part(0, mask=0x000F)
    for _ in range(2500):
        kind = rng.choice(["R", "R", "WF", "WP", "A", "S"])
        spec = dict(KINDS[kind])
        spec["hint"] = rng.choice([0, 0, 0, 1, 2, 3])
        env.op(spec.pop("kind"), rng.choice(lines), gap=rng.choice([0, 0, 0, 1, 3]), **spec)
    await env.drain(limit=200000)
    await env.check_counters([0])
    dut._log.info(f"storm: {env.commits} commits, replays {dict(env.replays)}, longest list {env.max_sec}")
    assert env.replays["ORDER"] > 0 and env.replays["MSHR_FULL"] > 0, "storm did not reach full tables"
    assert env.max_sec == 8, "secondary lists never filled"
    env.finish()


@cocotb.test()
async def exclusive_two_ports(dut):
    """Exclusive reads from two ports, then exclusive writes at spacings 0 to 5."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_two_ports"])
    await env.reset()
    for spacing in range(6):
        for present in (False, True):
            line = env.line(3, 40 + spacing * 2 + int(present))
            if present:
                env.op("READ", line)
                await env.drain()
            env.op("READ", line, excl=True, port=0, axi_id=3)
            env.op("READ", line, excl=True, port=1, axi_id=3)
            await env.drain()
            env.op("WRITE", line, excl=True, port=0, axi_id=3)
            env.op("WRITE", line, excl=True, port=1, axi_id=3, gap=spacing)
            await env.drain()
    env.finish()


@cocotb.test()
async def quota_shrink_and_mask_move(dut):
    """A partition above its quota and a partition whose mask moved away."""
    env = Env(dut, NUM_SETS, seed=SEEDS["quota_shrink_and_mask_move"])
    await env.reset()
    await env.write_part(1, mask=0x00FF)
    for tag in range(8):
        env.op("WRITE", env.line(5, 200 + tag), part=1, full=True, gap=3)
    for tag in range(4):
        env.op("READ", env.line(6, 300 + tag), part=1, gap=3)
    await env.drain()
    # Shrink the quota below the occupancy: misses evict own lines without allocating
    await env.write_part(1, mask=0x00FF, quota=6)
    for tag in range(8):
        env.op("READ", env.line(5, 400 + tag), part=1, gap=4)
        env.op("WRITE", env.line(6, 500 + tag), part=1, gap=4)
    await env.drain()
    # At the quota with the mask moved away from the own lines
    await env.write_part(1, mask=0xFF00, quota=env.ref.occupancy(1))
    for tag in range(6):
        env.op("READ", env.line(5, 600 + tag), part=1, gap=4)
    await env.drain()
    await env.check_counters([0, 1])
    env.finish()


@cocotb.test()
async def tag_errors_with_fill(dut):
    """Single and double tag errors on the hit way while a fill targets the same set."""
    env = Env(dut, NUM_SETS, seed=SEEDS["tag_errors_with_fill"], fill_lat=(40, 40))
    await env.reset()
    for double, bit0, bit1 in ((False, 20, 0), (True, 12, 30)):
        base = 700 if not double else 800
        hit_line = env.line(7, base)
        await env.inject(double, bit0, bit1)
        env.op("WRITE", hit_line, full=True)
        await env.drain()
        # A miss to the set, then a read of the erroneous way while the fill is pending
        env.op("READ", env.line(7, base + 1))
        env.op("READ", hit_line, gap=8)
        env.op("READ", hit_line, gap=8)
        await env.drain()
    kinds = [e["kind"] for e in env.err_events]
    assert kinds == [2, 3], f"tag error events {env.err_events}"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def tag_error_corrected_ahead_of_lookup(dut):
    """A single-bit and a double-bit tag flip, each found by a read that
    writes the way back, with a read of another line of the set behind it at
    pipe distances 1 to 5. The write back reaches the second lookup by
    forwarding or through the RAM, so each flip is reported once."""
    env = Env(dut, NUM_SETS, seed=SEEDS["tag_error_corrected_ahead_of_lookup"])
    await env.reset()
    tag = 3000
    for double, bit0, bit1 in ((False, 20, 0), (True, 12, 30)):
        for distance in range(1, 6):
            tag += 2
            line = env.line(distance, tag)
            await env.inject(double, bit0, bit1)
            env.op("WRITE", line, full=True)
            await env.drain()
            env.op("READ", line)
            env.op("READ", env.line(distance, tag + 1), gap=distance - 1)
            await env.drain()
    events = [(e["kind"], e["set"], e["way"]) for e in env.err_events]
    assert len(env.ref.err_log) == 10, f"reference events {env.ref.err_log}"
    assert sorted(events) == sorted(env.ref.err_log), f"tag error events {events}, reference {env.ref.err_log}"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def maintenance_and_fill_error(dut):
    """Clean and invalidate by line and by way, and a fill-error invalidation."""
    env = Env(dut, NUM_SETS, seed=SEEDS["maintenance_and_fill_error"])
    await env.reset()
    lines = [env.line(9, 900 + t) for t in range(4)]
    for line in lines:
        env.op("WRITE", line, full=True)
    await env.drain()
    env.op("CLEAN", lines[0])
    env.op("INVAL", lines[1])
    env.op("CLEAN_INVAL", lines[2])
    env.op("CLEAN_INVAL", 9, by_way=True, way=3)
    env.op("CLEAN", lines[0])
    env.op("SCRUB", 9, by_way=True, way=0)
    await env.drain()
    bad = env.line(10, 950)
    env.fill_errors.add(bad)
    env.op("READ", bad)
    env.op("WRITE", bad, gap=2)
    env.op("READ", bad, gap=2)
    await env.drain()
    env.op("READ", bad)
    await env.drain()
    await env.check_counters([0])
    env.finish()


async def cycle_empty_way_power(env, way, period):
    """Powers a way down and up again every few cycles in the order of the
    maintenance unit: RAMs on, then the tag rewrite. No partition may allocate
    the way, so it stays empty and nothing that is seen may change."""
    dut = env.dut
    bit = 1 << way
    while True:
        dut.maint_tagpipe_pwr_down_i.value = bit
        for _ in range(period):
            await FallingEdge(dut.clk_i)
        dut.maint_tagpipe_pwr_down_i.value = 0
        await FallingEdge(dut.clk_i)
        dut.maint_tagpipe_way_init_i.value = bit
        await FallingEdge(dut.clk_i)
        while not int(dut.tagpipe_maint_way_init_done_o.value) & bit:
            await FallingEdge(dut.clk_i)
        dut.maint_tagpipe_way_init_i.value = 0
        for _ in range(period):
            await FallingEdge(dut.clk_i)


@cocotb.test()
async def way_power_cycle_under_traffic(dut):
    """Random traffic while an empty way outside the mask is powered down and
    up; a powered-up way must look empty, so no tag error may be reported."""
    env = Env(dut, NUM_SETS, seed=SEEDS["way_power_cycle_under_traffic"])
    await env.reset()
    await env.write_part(0, mask=0x7FFF)
    power = cocotb.start_soon(cycle_empty_way_power(env, 15, 3))
    rng = random.Random(SEEDS["way_power_cycle_under_traffic"])
    lines = [env.line(s, t) for s in range(NUM_SETS) for t in range(60, 66)]
    for _ in range(1500):
        kind = rng.choice(["R", "R", "WF", "WP", "A"])
        spec = dict(KINDS[kind])
        env.op(spec.pop("kind"), rng.choice(lines), gap=rng.choice([0, 0, 1]), **spec)
    await env.drain(limit=100000)
    power.cancel()
    await env.check_counters([0])
    assert not env.err_events, f"tag error events without an injection: {env.err_events[:3]}"
    env.finish()


@cocotb.test()
async def inject_request_held(dut):
    """The register block holds its request until it sees the done pulse; one
    arming flips exactly one tag write, however long the request is held."""
    env = Env(dut, NUM_SETS, seed=SEEDS["inject_request_held"])
    await env.reset()
    done_pulses = 0
    for hold in (1, 3, 12):
        lines = [env.line(11, 1000 + 16 * hold + t) for t in range(4)]
        await FallingEdge(dut.clk_i)
        dut.csr_inject_i.value = 1
        dut.csr_inject_cfg_i.value = INJECT.pack(tag=1, double_bit=0, bit0=5, bit1=0)
        env.inject_kind = "ce"
        for line in lines:
            env.op("WRITE", line, full=True)
        seen = 0
        for _ in range(400):
            await FallingEdge(dut.clk_i)
            if int(dut.tagpipe_csr_inject_done_o.value):
                seen += 1
                # The request drops only after the done pulse, as the register block does
                for _ in range(hold):
                    await FallingEdge(dut.clk_i)
                    seen += int(dut.tagpipe_csr_inject_done_o.value)
                dut.csr_inject_i.value = 0
                break
        await env.drain()
        done_pulses += seen
        assert seen == 1, f"request held {hold} cycles after done: {seen} flips"
        # Reading the lines back finds exactly the one flipped way
        for line in lines:
            env.op("READ", line)
        await env.drain()
    kinds = [e["kind"] for e in env.err_events]
    assert kinds == [2, 2, 2], f"tag error events {env.err_events}"
    assert done_pulses == 3
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def inject_withdrawn(dut):
    """A request withdrawn before any tag write flips nothing; the request
    that replaces it flips exactly one write."""
    env = Env(dut, NUM_SETS, seed=SEEDS["inject_withdrawn"])
    await env.reset()
    await FallingEdge(dut.clk_i)
    dut.csr_inject_i.value = 1
    dut.csr_inject_cfg_i.value = INJECT.pack(tag=1, double_bit=0, bit0=7, bit1=0)
    done = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        done += int(dut.tagpipe_csr_inject_done_o.value)
    dut.csr_inject_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        done += int(dut.tagpipe_csr_inject_done_o.value)
    lines = [env.line(5, 1400 + t) for t in range(4)]
    for line in lines:
        env.op("WRITE", line, full=True)
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        done += int(dut.tagpipe_csr_inject_done_o.value)
    await env.drain()
    assert done == 0, f"a withdrawn request flipped {done} tag writes"
    for line in lines:
        env.op("READ", line)
    await env.drain()
    assert env.err_events == [], f"tag error events {env.err_events}"
    # The replacing request
    await env.inject(False, 4, 0)
    line = env.line(6, 1500)
    env.op("WRITE", line, full=True)
    await env.drain()
    env.op("READ", line)
    await env.drain()
    kinds = [e["kind"] for e in env.err_events]
    assert kinds == [2], f"tag error events {env.err_events}"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def tag_error_events_backpressure(dut):
    """More tag errors than the event FIFO holds while the error log is not
    ready: every error is reported once, none is dropped."""
    env = Env(dut, NUM_SETS, seed=SEEDS["tag_error_events_backpressure"])
    await env.reset()
    lines = [env.line(s, 1200 + s) for s in range(12)]
    for index, line in enumerate(lines):
        await env.inject(False, 3 + index, 0)
        env.op("WRITE", line, full=True)
        await env.drain()
    env.err_ready = 0
    for line in lines:
        env.op("READ", line)
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    env.err_ready = 1
    await env.drain()
    sets = sorted(e["set"] for e in env.err_events)
    assert sets == sorted(line & (NUM_SETS - 1) for line in lines), f"tag error events {env.err_events}"
    assert all(e["kind"] == 2 for e in env.err_events)
    assert env.replays["ERR_FULL"] > 0, "the event FIFO never filled"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_read_fill_error(dut):
    """An exclusive read whose fill fails sets no monitor, one whose fill is
    good sets it when the fill is done."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_read_fill_error"])
    await env.reset()
    for error in (True, False):
        line = env.line(12, 1300 + int(error))
        if error:
            env.fill_errors.add(line)
        env.op("READ", line, excl=True, port=0, axi_id=3)
        await env.drain()
        env.fill_errors.discard(line)
        expected = not error
        assert env.ref.monitor_ok(0, 3, line) == expected, "reference monitor state"
        env.op("WRITE", line, full=True, excl=True, port=0, axi_id=3)
        await env.drain()
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_write_merged_into_fill(dut):
    """A write merged into a fill that fails clears no monitor, a write merged
    into a good fill clears the monitors of its line when the fill is done."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_write_merged_into_fill"])
    await env.reset()
    for error in (True, False):
        line = env.line(13, 1400 + int(error))
        env.op("WRITE", line, full=True)
        await env.drain()
        env.op("READ", line, excl=True, port=1, axi_id=5)
        env.op("INVAL", line)
        await env.drain()
        if error:
            env.fill_errors.add(line)
        env.op("READ", line)
        env.op("WRITE", line, gap=1)
        # An exclusive write of the pair waits for the fill
        env.op("WRITE", line, full=True, excl=True, port=1, axi_id=5, gap=1)
        await env.drain()
        env.fill_errors.discard(line)
        assert env.ref.monitor_ok(1, 5, line) is False
    assert env.replays["MSHR_MERGE"] > 0, "the exclusive write never waited for a fill"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def fill_errors_with_mshr_table_full(dut):
    """The MSHR table is full, more misses wait in the replay queue, and every
    fill of a run fails. The failed entries retire only after their
    invalidations, which ingress takes after ready replays, so the waiters
    must not be woken by failed fills. Every operation commits."""
    env = Env(dut, NUM_SETS, seed=SEEDS["fill_errors_with_mshr_table_full"], mshr_cap=8, fill_lat=(30, 30))
    await env.reset()
    lines = [env.line(s % NUM_SETS, 1600 + s) for s in range(24)]
    for line in lines:
        env.fill_errors.add(line)
        env.op("READ", line)
    await env.drain(limit=20000)
    invalidations = sum(1 for record in env.issued.values() if record["op"] == 9)
    assert invalidations == len(lines), f"{invalidations} fill-error invalidations for {len(lines)} misses"
    assert env.replays["MSHR_FULL"] > 0, "no miss waited for an MSHR"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def response_count_raised_without_free(dut):
    """Read and write hits replay on response FIFO counts capped to zero by
    the data unit's bank queues. The caps are then lifted with no entry freed,
    and every hit must still commit."""
    env = Env(dut, NUM_SETS, seed=SEEDS["response_count_raised_without_free"])
    await env.reset()
    lines = [env.line(s, 1700 + s) for s in range(6)]
    for line in lines:
        env.op("WRITE", line, full=True)
    await env.drain()
    for kind in ("rsp", "ack"):
        setattr(env, f"{kind}_shown_cap", 0)
        for line in lines[:3]:
            if kind == "rsp":
                env.op("READ", line)
            else:
                env.op("WRITE", line, full=True)
        # The other kind is not capped and goes ahead
        other = env.op("WRITE" if kind == "rsp" else "READ", lines[5], full=True, gap=2)
        for _ in range(60):
            await FallingEdge(dut.clk_i)
        assert other["age"] in env.committed, f"{kind} cap held back an operation of the other kind"
        assert env.replays["RSP_FULL"] > 0, f"no operation replayed on the {kind} cap"
        waiting = [age for age in env.issued if age not in env.committed]
        assert len(waiting) == 3, f"{len(waiting)} operations waiting on the {kind} cap"
        setattr(env, f"{kind}_shown_cap", None)
        await env.drain(limit=2000)
        env.replays.clear()
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_deferred_set_then_hit(dut):
    """One pair reads line X exclusively, which misses, and then line Z, which
    hits. The last exclusive read of the pair is of Z, so the monitor must end
    on Z whatever the order of the fill of X and the hit."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_deferred_set_then_hit"], fill_lat=(20, 40))
    await env.reset()
    for round_ in range(4):
        x = env.line(2, 1800 + 2 * round_)
        z = env.line(3, 1801 + 2 * round_)
        env.op("WRITE", z, full=True)
        await env.drain()
        env.op("READ", x, excl=True, port=0, axi_id=1)
        env.op("READ", z, excl=True, port=0, axi_id=1, gap=round_)
        # Another pair is not held back
        env.op("READ", z, excl=True, port=0, axi_id=2, gap=1)
        await env.drain()
        assert env.ref.monitor_ok(0, 1, z), f"round {round_}: the pair's monitor is not on Z"
        assert not env.ref.monitor_ok(0, 1, x), f"round {round_}: the pair's monitor is on X"
        # The reference decides both outcomes: Z succeeds and X fails
        env.op("WRITE", z, full=True, excl=True, port=0, axi_id=1)
        env.op("WRITE", x, full=True, excl=True, port=0, axi_id=1, gap=2)
        await env.drain()
    assert env.replays["MON_BUSY"] > 0, "no exclusive access waited for a deferred set"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_write_beside_deferred_update(dut):
    """One pair streams exclusive reads and writes of a line that hits while
    the MSHR of another line, which holds a deferred set, retires. Two plain
    reads separate each exclusive read from its write, so the write finds the
    monitor by its own T2 lookup. In the retirement cycle the deferred update
    takes the monitor compares, so the operation then in T2 must replay and
    be checked again, an exclusive write among them. The reference decides
    every outcome."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_write_beside_deferred_update"], fill_lat=(20, 30))
    await env.reset()
    tag = 2100
    lost_lookups = Counter()
    for round_ in range(24):
        tag += 3
        missed = env.line(5, tag)
        held = env.line(6, tag + 1)
        other = env.line(7, tag + 2)
        env.op("WRITE", held, full=True)
        env.op("WRITE", other, full=True)
        await env.drain()
        start = env.cycle
        env.op("READ", missed, excl=True, port=1, axi_id=6)
        for group in range(12):
            env.op("READ", held, excl=True, port=0, axi_id=4, gap=14 + round_ % 8 if group == 0 else 0)
            env.op("READ", other, port=2)
            env.op("READ", other, port=2)
            env.op("WRITE", held, full=True, excl=True, port=0, axi_id=4)
        await env.drain()
        assert env.retired_at.get(missed, 0) > start, f"round {round_}: the miss did not retire"
        for cycle, _, line, op, cause in env.trace:
            if cycle > start and cause == "MON_BUSY" and line == held:
                lost_lookups[op] += 1
    dut._log.info(f"replays for a deferred update by operation: {dict(lost_lookups)}")
    assert lost_lookups[OPS["WRITE"]] > 0, "no exclusive write lost its lookup to a deferred update"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def exclusive_write_across_deferred_update(dut):
    """An exclusive write arrives at every offset around the retirement of an
    MSHR that holds a deferred clear (a merged write of another port) or a
    deferred set (the pair's own exclusive read). The reference decides the
    outcome from the order of the commits and the fill."""
    env = Env(dut, NUM_SETS, seed=SEEDS["exclusive_write_across_deferred_update"], fill_lat=(20, 30))
    await env.reset()
    tag = 1900
    offsets = {"clear": set(), "set": set()}
    for deferred in ("clear", "set"):
        for gap in list(range(10, 45)) * 3:
            tag += 1
            line = env.line(4 + tag % 4, tag)
            if deferred == "clear":
                env.op("WRITE", line, full=True)
                await env.drain()
                env.op("READ", line, excl=True, port=1, axi_id=5)
                env.op("INVAL", line)
                await env.drain()
                env.op("WRITE", line, port=2)
            else:
                env.op("READ", line, excl=True, port=1, axi_id=5)
            write = env.op("WRITE", line, full=True, excl=True, port=1, axi_id=5, gap=gap)
            await env.drain()
            assert not env.ref.monitor_ok(1, 5, line), f"{deferred} gap {gap}: monitor still set"
            # First T2 lookup of the write, two cycles after its pick, against
            # the cycle in which the MSHR retired. The deferred update takes
            # the T2 compares at offset 0 and the T4 slot two cycles later, so
            # offsets 1 and 2 look up the monitors before it is written and
            # see it through the T3 corrections.
            offsets[deferred].add(write["picked_at"] + 2 - env.retired_at[line])
    for deferred, seen in offsets.items():
        dut._log.info(f"deferred {deferred}: first lookups at retirement offsets {sorted(seen)}")
        assert {1, 2} <= seen, f"deferred {deferred}: offsets {sorted(seen)} miss the retirement"
    await env.check_counters([0])
    env.finish()


DOUBLE_FLIPS = kn_cases.load("unit_tagpipe")["pending_ways"]["double_flips"]


async def repair_pending_ways(dut, seed, pending, lost, last):
    """Misses allocate `pending` ways of one set two cycles apart and a
    double-bit flip lands in each new tag, after `lost` full-line writes whose
    tags are flipped the same way outside any pending line. Each of these
    lookups still gets the tags ahead of it forwarded, so none of them sees
    the flips. The operation `last` then finds every flipped way: the pending
    ones are repaired one per pass, lowest way first, and it commits on the
    last pass with the outcome the reference gives."""
    env = Env(dut, NUM_SETS, seed=seed, fill_lat=(150, 150))
    await env.reset()
    set_ = 5
    lines = [env.line(set_, 2000 + index) for index in range(lost + pending + 1)]
    env.inject_queue.extend((True, bit0, bit1) for bit0, bit1 in DOUBLE_FLIPS[:lost + pending])
    for index in range(lost + pending):
        kind = dict(kind="WRITE", full=True) if index < lost else dict(kind="READ")
        env.op(line=lines[index], gap=0 if index == 0 else 1, **kind)
    await settle(env, 30)
    assert not env.inject_queue and env.inject_kind is None, "an injection found no tag write"
    assert len(env.ref.tag_errors) == lost + pending, f"flipped ways {env.ref.tag_errors}"
    pending_lines = lines[lost:lost + pending]
    target = lines[-1] if last["kind"] == "READ" else pending_lines[1]
    final = env.op(line=target, **last)
    await env.drain()
    expected = env.expected_by_age[final["age"]]
    assert len(expected["repairs"]) == pending, f"repairs {expected['repairs']}"
    replays = env.replays_by_age[final["age"]]
    assert replays == expected["passes"] - 1, f"{replays} replays for {expected['passes']} passes"
    events = [(e["kind"], e["set"], e["way"]) for e in env.err_events]
    assert sorted(events) == sorted(env.ref.err_log), f"tag error events {events}, reference {env.ref.err_log}"
    repaired = [way for kind, _, way in events if kind == 3 and way in expected["repairs"]]
    assert repaired == sorted(expected["repairs"]), f"repair order {repaired}"
    # The repaired ways keep their lines after the fills
    for line in pending_lines:
        env.op("READ", line)
    await env.drain()
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def tag_errors_two_pending_ways(dut):
    """Two uncorrectable pending ways in one set, found by a read miss."""
    await repair_pending_ways(dut, seed=SEEDS["tag_errors_two_pending_ways"], pending=2, lost=0, last=dict(kind="READ"))


@cocotb.test()
async def tag_errors_three_pending_ways(dut):
    """Three uncorrectable pending ways in one set, found by a partial write
    that joins one of their MSHRs."""
    await repair_pending_ways(dut, seed=SEEDS["tag_errors_three_pending_ways"], pending=3, lost=0, last=dict(kind="WRITE"))


@cocotb.test()
async def tag_errors_pending_and_lost_ways(dut):
    """Two uncorrectable pending ways and one outside pending lines: the read
    that finds them gets SLVERR on its last pass, which invalidates the lost
    way, and both pending ways are repaired."""
    await repair_pending_ways(dut, seed=SEEDS["tag_errors_pending_and_lost_ways"], pending=2, lost=1, last=dict(kind="READ"))
