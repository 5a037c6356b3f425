"""Directed and random scenarios of kn_mshr with kn_mem."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mshr_mem_env import LINE_BYTES, NUM_MSHRS, RESP_SLVERR, Env, Op
import kn_cases

SEEDS = kn_cases.load("unit_mshr_mem")["seeds"]

FULL = (1 << LINE_BYTES) - 1


def pattern(seed):
    return bytes((seed * 7 + i) & 0xFF for i in range(LINE_BYTES))


async def cycles(env, n):
    for _ in range(n):
        await RisingEdge(env.dut.clk)


async def install(env, lines):
    for line in lines:
        env.read(line)
    await env.drain()
    for line in lines:
        assert line in env.cache


@cocotb.test()
async def test_read_miss_dirty_victim(dut):
    """A read miss to a line whose dirty victim waits in the write-back buffer."""
    env = Env(dut, seed=SEEDS["test_read_miss_dirty_victim"], rd_latency=30, wr_latency=30, num_lines=8)
    await env.start()
    a, b = env.lines[0], env.lines[1]
    await install(env, [a, b])
    env.write(a, pattern(1), 0xFF00FF)
    env.write(b, pattern(2), 0xF0)
    await env.drain()

    # Forwarded: the whole line waits in the buffer with AW and W held
    env.hold_writes(True)
    env.evict(a)
    await cycles(env, 12)
    ar_before = len(env.mem.ar_log)
    rd = env.read(a)
    await cycles(env, 40)
    assert rd.answer is not None and rd.answer[0] == 0, "forwarded read not answered"
    assert all(entry[1] != a for entry in env.mem.ar_log[ar_before:]), "read of a forwarded line"

    # Not forwarded yet (victim data not in): the read waits for the B
    env.evict(b)
    rd_b = env.read(b)
    await cycles(env, 40)
    assert rd_b.answer is None, "read passed a held write-back"
    env.hold_writes(False)
    await env.drain()
    b_done = max(c for c, line, _ in env.mem.b_log if line == b)
    ar_b = [c for c, line, _ in env.mem.ar_log if line == b]
    assert ar_b and ar_b[-1] >= b_done, "AR issued before the write-back had its B"
    env.check_memory()


@cocotb.test()
async def test_forward_during_w(dut):
    """Forwarding while the memory port accepts that entry's W, random W backpressure."""
    env = Env(dut, seed=SEEDS["test_forward_during_w"], rd_latency=25, wr_latency=25, num_lines=48)
    await env.start()
    env.backpressure(w=0.6, aw=0.3)
    same_cycle = 0
    forwards = 0
    for rnd in range(6):
        lines = env.lines[rnd * 8:(rnd + 1) * 8]
        await install(env, lines)
        for i, line in enumerate(lines):
            env.write(line, pattern(i + rnd), FULL ^ (0xFF << (i % 8 * 8)))
        await env.drain()
        for offset, line in enumerate(lines):
            env.evict(line)
            await cycles(env, offset + rnd % 3 + 3)
            env.read(line)
        await env.drain()
    w_cycles = {}
    for line, cycle in zip(env.aw_lines, env.w_cycles):
        w_cycles.setdefault(line, []).append(cycle)
    for e in env.mshr_history:
        if e["fwd"]:
            forwards += 1
            if e["alloc"] - 2 in w_cycles.get(e["line"], []):
                same_cycle += 1
    env.check_memory()
    dut._log.info("forwards %d, forward matched in the cycle of its W: %d", forwards, same_cycle)
    assert forwards > 0
    assert same_cycle > 0, "no forward met its W in the same cycle"


@cocotb.test()
async def test_write_arounds_then_read(dut):
    """Two partial write-arounds to a line, then a read inside the write window."""
    env = Env(dut, seed=SEEDS["test_write_arounds_then_read"], rd_latency=30, wr_latency=40, num_lines=8)
    await env.start()
    for n, line in enumerate(env.lines[:4]):
        env.write_around(line, pattern(10 + n), 0xFF)
        env.write_around(line, pattern(20 + n), 0xFF00)
        await cycles(env, 2 + n)
        env.read(line)
        await cycles(env, 3)
    await env.drain()
    for line in env.lines[:4]:
        b_last = max(c for c, l, _ in env.mem.b_log if l == line)
        ar = [c for c, l, _ in env.mem.ar_log if l == line]
        assert len(ar) == 1 and ar[0] >= b_last, "read issued inside the write window"
        assert not any(e["fwd"] for e in env.mshr_history if e["line"] == line)
    env.check_memory()


@cocotb.test()
async def test_fill_error_full_secondaries(dut):
    """Fill SLVERR with eight requesters on the list and more queued."""
    env = Env(dut, seed=SEEDS["test_fill_error_full_secondaries"], rd_latency=30, wr_latency=20, num_lines=8)
    await env.start()
    env.inval_ready_rate = 0.5
    a = env.lines[0]
    env.mem.error_lines.add(a)
    ops = [env.read(a)]
    for i in range(11):
        ops.append(env.write(a, pattern(30 + i), 0xFF << i) if i % 2 else env.read(a))
    await env.drain()
    assert all(op.answer[0] == RESP_SLVERR for op in ops), "a requester missed the fill error"
    assert any(kind == 4 and line == a for kind, line in env.err_events), "read error not logged"
    env.mem.error_lines.clear()
    rd = env.read(a)
    await env.drain()
    assert rd.answer[0] == 0
    env.check_memory()


def check_inval_turns(env, what):
    """Fill-error invalidations against *Knighton-LLC microarchitecture*,
    section "Misses, fills and evictions": the waiting entries are offered in turn, so no entry
    waits behind more than 63 others.

    An entry waits from the failed merge end that the fill merge reports.
    Every failure gets exactly one offer of its entry before the entry
    retires. Each offer must be the first waiting entry after the index of
    the offer before it, counting up and wrapping at 64. An entry whose merge
    ended in the two cycles before the offer may or may not be in that pick
    yet, so it is not counted as passed over. Returns the most offers of other
    entries that one entry waited behind and the most entries waiting at one
    offer.
    """
    offers = sorted(env.inval_log)
    fails = sorted(env.failed_merge_log)
    assert len(offers) == len(fails), f"{what}: {len(offers)} invalidations offered for {len(fails)} failed fills"

    # The offer and retirement of each failure
    offer_of = {}
    for cycle, idx in fails:
        offer = next((o for o in offers if o[0] > cycle and o[2] == idx and o not in offer_of.values()), None)
        assert offer is not None, f"{what}: MSHR {idx} failed at cycle {cycle} and was never offered"
        offer_of[(cycle, idx)] = offer
        retired = next((c for c, i in env.retire_log if i == idx and c > cycle), None)
        assert retired is not None and retired > offer[1], (
            f"{what}: MSHR {idx} failed at cycle {cycle}, offered at {offer[0]} to {offer[1]}, "
            f"retired at {retired}")

    # The pick order
    most_waiting = 0
    previous = None
    for start, _, idx in offers:
        waiting = sorted(entry for (cycle, entry), offer in offer_of.items()
                         if cycle < start - 2 and offer[0] >= start)
        most_waiting = max(most_waiting, len(waiting))
        if previous is not None:
            passed = [entry for entry in waiting
                      if (entry - previous - 1) % NUM_MSHRS < (idx - previous - 1) % NUM_MSHRS]
            assert not passed, (f"{what}: MSHR {idx} offered at cycle {start} after MSHR {previous}, "
                                f"passing over waiting entries {passed}")
        previous = idx

    # The wait of each entry, in offers of others
    most_behind = 0
    for (cycle, idx), offer in offer_of.items():
        between = [o[2] for o in offers if cycle < o[0] < offer[0]]
        assert len(between) <= NUM_MSHRS - 1, f"{what}: MSHR {idx} waited behind {len(between)} others"
        repeated = sorted({i for i in between if between.count(i) > 1})
        assert not repeated, (f"{what}: MSHR {idx}, failed at cycle {cycle}, waited while "
                              f"entries {repeated} were offered twice")
        most_behind = max(most_behind, len(between))
    return most_behind, most_waiting


@cocotb.test()
async def test_fill_errors_round_robin(dut):
    """Design review "Found during design" case 3: several MSHRs whose fills
    fail again and again while ingress is slow to take their invalidations.

    Twelve lines answer every read with SLVERR and each is read again as soon
    as its read is answered, so the entries of low index fail again while
    others still wait for their invalidation. Ingress first takes each
    invalidation in the third cycle of its offer, as in the review case, and
    then at random one cycle in four with a slow fill merge."""
    env = Env(dut, seed=SEEDS["test_fill_errors_round_robin"], rd_latency=6, wr_latency=10, num_lines=16)
    await env.start()
    failing = env.lines[:12]
    env.mem.error_lines.update(failing)
    stop = []

    async def keep_failing(line):
        while not stop:
            op = env.read(line)
            while op.answer is None:
                await RisingEdge(dut.clk)
            assert op.answer[0] == RESP_SLVERR, f"read of failing line {line:#x}: response {op.answer[0]}"

    for phase, (accept_cycle, ready_rate, pop_rate) in enumerate(((3, 1.0, 1.0), (None, 0.25, 0.6))):
        env.inval_accept_cycle = accept_cycle
        env.inval_ready_rate = ready_rate
        env.pop_rate = pop_rate
        env.inval_log.clear()
        env.failed_merge_log.clear()
        env.retire_log.clear()
        stop.clear()
        drivers = [cocotb.start_soon(keep_failing(line)) for line in failing]
        await cycles(env, 3000)
        stop.append(True)
        for driver in drivers:
            await driver
        await env.drain()
        what = f"phase {phase}"
        most_behind, most_waiting = check_inval_turns(env, what)
        entries = {idx for _, idx in env.failed_merge_log}
        dut._log.info("%s: %d failed fills on %d entries, at most %d entries waiting at a pick, "
                      "at most %d offers of others before an entry's own", what, len(env.failed_merge_log),
                      len(entries), most_waiting, most_behind)
        assert len(entries) >= 8 and most_waiting >= 4, f"{what}: too little contention to test the pick"
        assert any(kind == 4 for kind, _ in env.err_events), "read errors not logged"

    # The lines read good again
    env.mem.error_lines.clear()
    for line in failing:
        env.read(line)
    await env.drain()
    env.check_memory()


@cocotb.test()
async def test_secondary_at_fill(dut):
    """A secondary swept across the merge start and end cycles."""
    for pop_rate in (1.0, 0.5):
        if pop_rate == 1.0:
            env = Env(dut, seed=SEEDS["test_secondary_at_fill"], rd_latency=20, wr_latency=20, num_lines=40)
            await env.start()
        env.pop_rate = pop_rate
        base = 0 if pop_rate == 1.0 else 20
        for delta in range(20):
            line = env.lines[base + delta]
            env.read(line)
            env.write(line, pattern(delta), 0xF)
            await cycles(env, 18 + delta)
            if delta % 2:
                env.write(line, pattern(delta + 40), 0xF0)
            else:
                env.read(line)
            await env.drain()
        env.check_memory()
    appended_late = sum(1 for e in env.mshr_history if len(e["ops"]) >= 3)
    dut._log.info("entries whose third requester joined the list: %d of 40", appended_late)
    assert appended_late > 0


@cocotb.test()
async def test_random_mix(dut):
    """Random reads, writes, evictions and write-arounds on few lines, with backpressure."""
    env = Env(dut, seed=SEEDS["test_random_mix"], rd_latency=15, wr_latency=15, num_lines=12)
    await env.start()
    env.backpressure(aw=0.3, w=0.3, ar=0.3, r=0.3, b=0.3)
    env.fill_ready_rate = 0.7
    env.pop_rate = 0.7
    env.bank_wait = (1, 24)
    rng = env.rng
    for n in range(600):
        line = rng.choice(env.lines)
        choice = rng.random()
        if choice < 0.4:
            env.read(line, no_alloc=rng.random() < 0.2)
        elif choice < 0.7:
            env.write(line, pattern(n), rng.getrandbits(LINE_BYTES), no_alloc=rng.random() < 0.2)
        elif choice < 0.85:
            env.evict(line)
        else:
            env.write_around(line, pattern(n + 1000), rng.getrandbits(LINE_BYTES))
        await cycles(env, rng.randint(0, 3))
        if len(env.outstanding) > 200:
            await env.drain()
    await env.drain()

    # No-allocate misses that reserve a write entry for their merged bytes,
    # and forwards from the write-back buffer while R beats wait for the fill port
    env.backpressure(aw=0.3, w=0.8, ar=0.2, r=0.2, b=0.3)
    env.fill_ready_rate = 0.5
    for n in range(400):
        line = rng.choice(env.lines)
        choice = rng.random()
        if choice < 0.1:
            env.write_around(line, pattern(n + 3000), rng.getrandbits(LINE_BYTES))
        elif choice < 0.35:
            if line in env.cache:
                env.evict(line)
                await cycles(env, rng.randint(0, 12))
            env.write(line, pattern(n + 2000), rng.getrandbits(LINE_BYTES), no_alloc=True, reserve=True)
        elif choice < 0.7 and line in env.cache:
            env.evict(line)
            await cycles(env, rng.randint(4, 12))
            env.read(line)
        else:
            env.read(line)
        await cycles(env, rng.randint(0, 3))
        if len(env.outstanding) > 200:
            await env.drain()
    reserved = sum(1 for e in env.mshr_history if e["wr_reserved"])
    forwards = sum(1 for e in env.mshr_history if e["fwd"])
    dut._log.info("reserved no-allocate misses %d, forwards %d", reserved, forwards)
    assert reserved > 0 and forwards > 0
    await env.drain()
    env.check_memory()


STAT_MEM_BYTES = 4


async def read_mem_bytes(env, part):
    """One status-bus read of a partition's memory byte counter."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.stat_kind.value = STAT_MEM_BYTES
    dut.stat_part.value = part
    dut.stat_req.value = 1
    request = env.cycle
    await FallingEdge(dut.clk)
    dut.stat_req.value = 0
    for _ in range(64):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.stat_valid.value):
            return request, env.cycle, int(dut.stat_data.value)
    raise AssertionError(f"no status answer for partition {part}")


@cocotb.test()
async def test_byte_counters(dut):
    """Memory byte counters per partition under traffic, read over the status bus."""
    env = Env(dut, seed=SEEDS["test_byte_counters"], rd_latency=12, wr_latency=12, num_lines=32)
    await env.start()
    env.backpressure(aw=0.2, w=0.3, ar=0.2, r=0.2, b=0.2)
    env.fill_ready_rate = 0.8
    rng = env.rng
    part_of = {line: rng.randrange(8) * 9 for line in env.lines}

    # Reference: every AR and AW handshake, by cycle and partition
    handshakes = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for valid, ready, addr in (("m_axi_arvalid", "m_axi_arready", "m_axi_araddr"),
                                       ("m_axi_awvalid", "m_axi_awready", "m_axi_awaddr")):
                if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
                    line = int(getattr(dut, addr).value) // LINE_BYTES
                    handshakes.append((env.cycle, part_of[line]))

    def moved(part, last_cycle):
        return LINE_BYTES * sum(1 for cycle, p in handshakes if p == part and cycle <= last_cycle)

    cocotb.start_soon(monitor())
    done = []

    async def poll():
        seen = {}
        reads = 0
        while not done:
            part = rng.choice(sorted(set(part_of.values())))
            request, answer, value = await read_mem_bytes(env, part)
            assert value <= moved(part, answer), f"partition {part}: {value} bytes, more than moved"
            assert value >= moved(part, request - 4), f"partition {part}: {value} bytes, events lost"
            assert value >= seen.get(part, 0), f"partition {part}: counter went back"
            seen[part] = value
            reads += 1
            await cycles(env, rng.randint(0, 6))
        dut._log.info("status reads under traffic: %d", reads)

    poller = cocotb.start_soon(poll())
    for n in range(500):
        line = rng.choice(env.lines)
        part = part_of[line]
        choice = rng.random()
        if choice < 0.45:
            env.read(line, part=part)
        elif choice < 0.7:
            env.write(line, pattern(n), rng.getrandbits(LINE_BYTES), part=part)
        elif choice < 0.9:
            env.issue(Op("evict", line, part=part))
        else:
            env.issue(Op("wround", line, data=pattern(n + 500), strb=rng.getrandbits(LINE_BYTES), part=part))
        if rng.random() < 0.7:
            await cycles(env, rng.randint(0, 2))
        if len(env.outstanding) > 200:
            await env.drain()
    await env.drain()
    done.append(True)
    await poller
    env.check_memory()

    # Every partition, including those without traffic, once the port is idle
    for part in range(64):
        _, answer, value = await read_mem_bytes(env, part)
        assert value == moved(part, answer), f"partition {part}: {value} bytes, moved {moved(part, answer)}"
    assert len(handshakes) > 100


@cocotb.test()
async def test_reuse_period(dut):
    """MSHR reuse period at full load with an 80-cycle memory."""
    env = Env(dut, seed=SEEDS["test_reuse_period"], rd_latency=80, wr_latency=80, num_lines=2600)
    await env.start()
    start = env.cycle
    for line in env.lines[:2500]:
        while len(env.outstanding) >= 256:
            await RisingEdge(dut.clk)
        env.read(line)
    await env.drain(limit=100000)
    elapsed = env.cycle - start
    periods = []
    for allocs in env.alloc_log.values():
        periods += [b - a for a, b in zip(allocs, allocs[1:])]
    steady = sorted(periods)
    mean = sum(steady) / len(steady)
    dut._log.info("MSHR reuse period: mean %.1f, max %d, min %d cycles over %d reuses; "
                  "%.3f misses per cycle", mean, steady[-1], steady[0], len(steady), 2500 / elapsed)
    env.check_memory()
    assert mean <= 91, f"reuse period {mean:.1f} above the 91-cycle budget"


@cocotb.test()
async def test_repair_hold(dut):
    """A lookup names the way of a pending line as uncorrectable and the
    rebuilt way is not written back, as when its pass is held by the event
    FIFO. After the fill the entry must stay pending until a later lookup of
    the set returns its record and the write of that record is reported in
    T4, and it must then retire."""
    env = Env(dut, seed=SEEDS["test_repair_hold"], rd_latency=40, num_lines=8)
    await env.start()
    env.repair_force = 0
    env.repair_write = False
    line = env.lines[0]
    rd = env.read(line)
    for _ in range(30):
        await RisingEdge(dut.clk)
        if env.mshr:
            break
    assert env.mshr, "the read did not allocate"
    idx = next(iter(env.mshr))

    # One lookup of the set names every way, and its write is lost
    await cycles(env, 2)
    env.repair_force = 0xFFFF
    await RisingEdge(dut.clk)
    env.repair_force = 0
    await cycles(env, 4)
    assert int(dut.u_mshr.u_cam.hold_q.value) >> idx & 1, "the named entry is not held"
    for _ in range(200):
        await RisingEdge(dut.clk)
        if rd.answer is not None:
            break
    assert rd.answer is not None and rd.answer[0] == 0, "the read was not answered by its fill"
    await cycles(env, 100)
    assert idx in env.mshr and not any(i == idx for _, i in env.retire_log), "the held entry retired"

    # A later lookup returns the record and its write is made
    env.repair_write = True
    released = env.cycle
    env.repair_force = 0xFFFF
    await RisingEdge(dut.clk)
    env.repair_force = None
    await env.drain()
    retired = [c for c, i in env.retire_log if i == idx]
    assert retired and retired[-1] >= released + 2, f"retired at {retired}, write reported after {released}"
    env.check_memory()


async def hold_ready_entry(env, line):
    """Allocate line, hold its entry by a lookup whose write is lost, and
    wait until the entry is filled and ready to retire."""
    env.repair_force = 0
    env.repair_write = False
    rd = env.read(line)
    for _ in range(30):
        await RisingEdge(env.dut.clk)
        if env.mshr:
            break
    assert env.mshr, "the read did not allocate"
    idx = next(iter(env.mshr))
    await cycles(env, 2)
    env.repair_force = 0xFFFF
    await RisingEdge(env.dut.clk)
    env.repair_force = 0
    for _ in range(200):
        await RisingEdge(env.dut.clk)
        if rd.answer is not None:
            break
    assert rd.answer is not None and rd.answer[0] == 0, "the read was not answered by its fill"
    await cycles(env, 20)
    assert idx in env.mshr, "the held entry retired"
    env.repair_force = None
    env.repair_write = True
    return idx


@cocotb.test()
async def test_repair_hold_reallocated(dut):
    """Two lookups of a set name the way of a held entry in consecutive
    cycles, a hit on the held line and then a miss of another line of the
    set. The write of the first record releases the entry, which retires
    while the second record is in T3, and the miss allocates the same entry
    in its own T4. The write of the second record must not act on the new
    allocation."""
    sets = 2048
    env = Env(dut, seed=SEEDS["test_repair_hold_reallocated"], rd_latency=40, num_lines=sets + 1)
    await env.start()
    line, other = env.lines[0], env.lines[sets]
    idx = await hold_ready_entry(env, line)

    first = Op("read", line)
    second = Op("read", other)
    first.repair_ways = 0xFFFF
    second.repair_ways = 0xFFFF
    env.issue(first)
    env.issue(second)
    for _ in range(20):
        await RisingEdge(dut.clk)
        if second.decision is not None and second.decision[0] == "alloc" and second.decision[1] is not None:
            break
    assert second.decision[0] == "alloc" and second.decision[1] == idx, \
        f"the miss did not take entry {idx} again: {second.decision}"
    retired = [c for c, i in env.retire_log if i == idx]
    assert retired and env.alloc_log[idx][-1] - retired[-1] <= 1, \
        f"entry {idx} retired at {retired} and was allocated at {env.alloc_log[idx]}, not inside the window"
    await env.drain()
    env.check_memory()


@cocotb.test()
async def test_repair_hold_second_pass_no_write(dut):
    """Two lookups of a set name the way of a held entry in consecutive
    cycles, and only the first writes the rebuilt way, as when the T3 of the
    second takes the T4 write of the first. The first write must release
    the entry for both, so that it retires."""
    env = Env(dut, seed=SEEDS["test_repair_hold_second_pass_no_write"], rd_latency=40, num_lines=8)
    await env.start()
    line = env.lines[0]
    idx = await hold_ready_entry(env, line)

    first = Op("read", line)
    second = Op("read", line)
    first.repair_ways = 0xFFFF
    second.repair_ways = 0xFFFF
    second.repair_write = False
    env.issue(first)
    env.issue(second)
    await env.drain()
    assert any(i == idx for _, i in env.retire_log), f"entry {idx} did not retire"
    env.check_memory()
