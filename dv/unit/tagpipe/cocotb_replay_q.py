"""Replay-queue tests on the tag-pipeline testbench: order through a long wait
and the backstop wake."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from tagpipe_env import Env
import kn_cases

SEEDS = kn_cases.load("unit_tagpipe")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))

FILLER_PICKS = kn_cases.load("unit_tagpipe")["replay_q"]["filler_picks"]

# Backstop of the replay queue and the status kind of its wake count, from
# Knighton-LLC interface (MON_REPLAY_BACKSTOP)
BACKSTOP = 1024
STAT_BACKSTOP = 5
# Pick, T1 to T3 and the T4 commit after the wake
REPLAY_LATENCY = 5


class DroppingEnv(Env):
    """The data unit of the testbench loses the RMW-done event of the sets in
    drop_sets: the row unlocks, but nothing tells the replay queue."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.drop_sets = set()
        self.dropped = []

    def events(self):
        for key, (_, release) in list(self.locks.items()):
            if key[0] in self.drop_sets and release <= self.cycle:
                del self.locks[key]
                self.dropped.append((self.cycle, key))
        super().events()


@cocotb.test()
async def long_wait_keeps_line_order(dut):
    """A read refused by a full secondary list waits in the queue while more
    than 2,047 new operations are picked. A write to its line that arrives
    after them must still commit after it."""
    env = Env(dut, NUM_SETS, seed=SEEDS["long_wait_keeps_line_order"], fill_lat=(9000, 9000), rsp_lat=(1, 2))
    await env.reset()
    filler = [env.line(3, 50 + tag) for tag in range(8)]
    for line in filler:
        env.op("WRITE", line, full=True)
    await env.drain()

    line = env.line(5, 70)
    env.op("READ", line)
    for _ in range(7):
        env.op("READ", line)
    waiter = env.op("READ", line)
    for index in range(FILLER_PICKS):
        env.op("READ", filler[index % len(filler)])
    writer = env.op("WRITE", line, full=True)

    while writer["age"] == 0:
        await FallingEdge(dut.clk_i)
    assert waiter["age"] != 0, "the waiting read was never picked"
    assert writer["age"] - waiter["age"] > 2047, f"ages {waiter['age']} and {writer['age']} too close"
    assert waiter["age"] not in env.committed, "the read did not wait for the fill"
    assert env.replays["SEC_FULL"] > 0, "the secondary list never refused the read"

    await env.drain(limit=30000)
    assert env.committed[waiter["age"]] < env.committed[writer["age"]], "write committed ahead of the read"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def mshr_waiter_after_long_wait(dut):
    """A miss waits for the only MSHR while more than 2,047 new operations
    are picked, and a younger miss then waits too. When the MSHR frees, the
    reservation must go to the older miss, which commits first."""
    env = Env(dut, NUM_SETS, seed=SEEDS["mshr_waiter_after_long_wait"], mshr_cap=1, fill_lat=(3000, 3000), rsp_lat=(1, 2))
    await env.reset()
    filler = [env.line(3, 80 + tag) for tag in range(8)]
    for line in filler:
        env.op("WRITE", line, full=True)
    await env.drain()

    env.op("READ", env.line(6, 90))
    older = env.op("READ", env.line(7, 91), gap=2)
    for index in range(FILLER_PICKS):
        env.op("READ", filler[index % len(filler)])
    younger = env.op("READ", env.line(8, 92))

    while younger["age"] == 0:
        await FallingEdge(dut.clk_i)
    assert younger["age"] - older["age"] > 2047, f"ages {older['age']} and {younger['age']} too close"
    assert older["age"] not in env.committed, "the older miss did not wait for the MSHR"

    await env.drain(limit=20000)
    assert env.committed[older["age"]] < env.committed[younger["age"]], "younger miss took the MSHR first"
    await env.check_counters([0])
    env.finish()


@cocotb.test()
async def backstop_wakes_lost_event(dut):
    """A miss whose only victim way is locked by a read-modify-write waits for
    the RMW-done event of its set, and that event is lost. The backstop wakes
    the miss BACKSTOP cycles after its push, it commits, and the slice counts
    one backstop wake."""
    env = DroppingEnv(dut, NUM_SETS, seed=SEEDS["backstop_wakes_lost_event"], lock_lat=(30, 30), fill_lat=(20, 20), rsp_lat=(1, 2))
    await env.reset()
    await env.write_part(0, mask=0x0001)
    owner = env.line(4, 10)
    env.op("WRITE", owner, full=True)
    await env.drain()
    assert await env.stat(STAT_BACKSTOP, 0) == 0, "backstop count not zero after reset"

    env.drop_sets = {4}
    env.op("WRITE", owner)
    waiter = env.op("READ", env.line(4, 11), gap=6)
    await env.drain(limit=BACKSTOP + 2000)

    pushes = [c for c, age, _, _, cause in env.trace if age == waiter["age"] and cause == "RMW_LOCK"]
    assert len(pushes) == 1, f"the miss replayed {len(pushes)} times on the lock"
    assert env.dropped, "no RMW-done event was dropped"
    assert env.dropped[0][0] < pushes[0] + 64, "the event was dropped after the miss could see it"
    waited = env.committed[waiter["age"]] - pushes[0]
    assert waited == BACKSTOP + REPLAY_LATENCY, f"committed {waited} cycles after its push"
    assert await env.stat(STAT_BACKSTOP, 0) == 1, "backstop wake not counted"
    assert await env.stat(STAT_BACKSTOP, 7) == 1, "the partition field changed the count"
    await env.check_counters([0])
    env.finish()
