"""kn_maint against Python models of ingress, the tag pipe and write tracking."""

import math
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import kn_cases
from kn_records import MAINT_CMD, SLICE_CFG, pack, unpack

SEEDS = kn_cases.load("unit_maint")["seeds"]

NUM_SLICES = int(os.environ["KN_NUM_SLICES"])
NUM_SETS = int(os.environ["KN_NUM_SETS"])
SLICE_IDX = int(os.environ["KN_SLICE_IDX"])
SLICE_BITS = NUM_SLICES.bit_length() - 1
LINES_PER_SLICE = NUM_SETS * 16
LINE_W = 42
WAYS = 16
TRK = 64

# Operation codes and command encodings of the specification's internal interfaces
OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL, OP_SCRUB = 4, 5, 6, 7
MOP_TO_OP = {0: OP_CLEAN, 1: OP_INVAL, 2: OP_CLEAN_INVAL}
SCOPE_RANGE, SCOPE_PART, SCOPE_ALL = 0, 1, 2

PIPE_OP = [
    ("op", 4), ("port", 4), ("io_port", 1), ("axi_id", 8), ("tag", 7), ("line", 42), ("part", 6), ("hint", 2),
    ("stash", 1), ("excl", 1), ("full_line", 1), ("wdb_idx", 5), ("amo", 11), ("by_way", 1), ("way", 4),
    ("mshr", 6), ("age", 12), ("replayed", 1),
]


def slice_hash(line):
    """Bit i of the slice index is the XOR of every line bit j with j mod b = i."""
    h = 0
    if SLICE_BITS == 0:
        return 0
    for j in range(LINE_W):
        if line >> j & 1:
            h ^= 1 << (j % SLICE_BITS)
    return h


def get(signal):
    return int(signal.value)


class Model:
    """Ingress, tag pipe, tracking table and tag init around one kn_maint."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ready_rate = 0.7
        self.replay_rate = 0.2
        self.write_rate = 0.3
        self.accepted = []
        self.commit_at = {}
        self.replay_at = set()
        self.commits = []
        self.busy = {}
        self.intervals = []
        self.init_delay = 40
        self.init_due = {}
        self.init_prev = 0
        self.done_rises = []
        self.done_prev = 0
        self.cfg = {"scrub_en": 0, "scrub_interval": 1024, "maint_share": 4, "way_power": 0xFFFF}
        self.start_pulse = False
        self.history = []
        # Ingress share: at most share_slots accepts in any 16 cycles, and with
        # share_even at most one in every 16 / share_slots cycles
        self.share_slots = None
        self.share_even = False
        self.share_picks = []

    def idle(self):
        dut = self.dut
        dut.slice_idx_i.value = SLICE_IDX
        dut.csr_maint_start_i.value = 0
        dut.csr_maint_cmd_i.value = 0
        dut.csr_slice_cfg_i.value = pack(self.cfg, SLICE_CFG)
        dut.ingress_maint_ready_i.value = 0
        dut.tagpipe_maint_commit_i.value = 0
        dut.tagpipe_maint_replay_i.value = 0
        dut.tagpipe_maint_way_init_done_i.value = 0
        dut.mem_maint_trk_busy_i.value = 0

    def share_open(self, cycle):
        recent = [c for c in self.share_picks[-16:] if c > cycle - 16]
        if len(recent) >= self.share_slots:
            return False
        spacing = 16 // self.share_slots if self.share_even else 1
        return not recent or cycle - recent[-1] >= spacing

    def set_cfg(self, **kwargs):
        self.cfg.update(kwargs)
        self.dut.csr_slice_cfg_i.value = pack(self.cfg, SLICE_CFG)

    def track(self, hold):
        """Allocates a free tracking entry for hold cycles."""
        free = [b for b in range(TRK) if b not in self.busy]
        if not free:
            return
        bit = self.rng.choice(free)
        self.busy[bit] = self.cycle + hold
        self.intervals.append((bit, self.cycle, self.cycle + hold))

    def free_commit_cycle(self, cycle):
        while cycle in self.commit_at.values() or cycle in self.replay_at:
            cycle += 1
        return cycle

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            c = self.cycle

            dut.csr_maint_start_i.value = int(self.start_pulse)
            self.start_pulse = False

            # Ingress handshake of this cycle
            if self.share_slots is None:
                ready = self.rng.random() < self.ready_rate
            else:
                ready = self.share_open(c)
            dut.ingress_maint_ready_i.value = int(ready)
            if ready and get(dut.maint_ingress_valid_o):
                op = unpack(get(dut.maint_ingress_op_o), PIPE_OP)
                self.accepted.append((c, op))
                self.share_picks.append(c)
                index = len(self.accepted) - 1
                if self.rng.random() < self.replay_rate:
                    replay = self.free_commit_cycle(c + 4)
                    self.replay_at.add(replay)
                    self.commit_at[index] = self.free_commit_cycle(replay + self.rng.randint(3, 40))
                else:
                    self.commit_at[index] = self.free_commit_cycle(c + 4)

            # Commits and replays, at most one of each per cycle
            commit = [i for i, at in self.commit_at.items() if at == c]
            dut.tagpipe_maint_commit_i.value = int(bool(commit))
            dut.tagpipe_maint_replay_i.value = int(c in self.replay_at)
            self.replay_at.discard(c)
            for i in commit:
                del self.commit_at[i]
                self.commits.append((c, i))
                if self.accepted[i][1]["op"] in (OP_CLEAN, OP_CLEAN_INVAL) and self.rng.random() < self.write_rate:
                    self.track(self.rng.randint(2, 150))

            # Write tracking: entries freed at their B
            for bit, until in list(self.busy.items()):
                if until <= c:
                    del self.busy[bit]
            dut.mem_maint_trk_busy_i.value = sum(1 << b for b in self.busy)

            # Tag initialization of a way being powered up
            init = get(dut.maint_tagpipe_way_init_o)
            done = 0
            for w in range(WAYS):
                if init >> w & 1 and not self.init_prev >> w & 1:
                    self.init_due[w] = c + self.init_delay
                if self.init_due.get(w) == c:
                    done |= 1 << w
                    del self.init_due[w]
            self.init_prev = init
            dut.tagpipe_maint_way_init_done_i.value = done

            level = get(dut.maint_csr_done_o)
            if level and not self.done_prev:
                self.done_rises.append(c)
            self.done_prev = level
            self.history.append(
                (c, get(dut.maint_tagpipe_alloc_ways_o), get(dut.maint_tagpipe_pwr_down_o), get(dut.maint_csr_way_power_o))
            )

    def start(self, op, scope, part=0, base=0, lines=0):
        cmd = {"op": op, "scope": scope, "part": part, "base": base, "lines": lines}
        self.dut.csr_maint_cmd_i.value = pack(cmd, MAINT_CMD)
        self.start_pulse = True
        return cmd

    def outstanding(self):
        return len(self.commit_at)

    def check_completion(self, first_op, done_cycle):
        """Done only after every write tracked when the walk drained has its B."""
        ops = range(first_op, len(self.accepted))
        last_commit = max((c for c, i in self.commits if i in ops), default=0)
        for bit, set_at, free_at in self.intervals:
            if set_at <= last_commit + 1 < free_at:
                assert free_at <= done_cycle, f"done at {done_cycle} while entry {bit} busy until {free_at}"


async def setup(dut, seed=1):
    Clock(dut.clk_i, 10, unit="ns").start()
    model = Model(dut, seed)
    model.idle()
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    cocotb.start_soon(model.run())
    await RisingEdge(dut.clk_i)
    return model


async def wait_done(model, count, limit=200000):
    for _ in range(limit):
        if len(model.done_rises) >= count:
            return model.done_rises[count - 1]
        await RisingEdge(model.dut.clk_i)
    raise AssertionError("command never completed")


async def run_command(model, op, scope, part=0, base=0, lines=0, background=0):
    first = len(model.accepted)
    for _ in range(background):
        model.track(model.rng.randint(50, 400))
    cmd = model.start(op, scope, part, base, lines)
    await RisingEdge(model.dut.clk_i)
    await RisingEdge(model.dut.clk_i)
    done_at = await wait_done(model, len(model.done_rises) + 1)
    await RisingEdge(model.dut.clk_i)
    model.check_completion(first, done_at)
    assert model.outstanding() == 0
    return cmd, [op for _, op in model.accepted[first:]], done_at


def expected_set_way(ways_mask):
    return [(s, w) for s in range(NUM_SETS) for w in range(WAYS) if ways_mask >> w & 1]


@cocotb.test()
async def range_walk(dut):
    model = await setup(dut, seed=SEEDS["range_walk"])
    rng = model.rng
    cases = [
        (rng.getrandbits(LINE_W - 1), 37),
        (rng.getrandbits(LINE_W - 1), 1),
        (0x3_FFFF_FFFF_FF - 9, 10),
        (rng.getrandbits(20) * 7 + 3, 301),
        (rng.getrandbits(LINE_W - 1), LINES_PER_SLICE - 1),
    ]
    for mop, (base, lines) in zip([0, 1, 2, 0, 2], cases):
        cmd, ops, _ = await run_command(model, mop, SCOPE_RANGE, part=3, base=base, lines=lines, background=3)
        expected = [line for line in range(base, base + lines) if slice_hash(line) == SLICE_IDX]
        got = [op["line"] for op in ops]
        assert got == expected, f"range {base:#x}+{lines}: {len(got)} lines, expected {len(expected)}"
        for op in ops:
            assert op["op"] == MOP_TO_OP[mop] and op["by_way"] == 0
        # The command filter is held for the tag pipe
        assert unpack(get(dut.maint_tagpipe_cmd_o), MAINT_CMD) == cmd


@cocotb.test()
async def set_way_walks(dut):
    model = await setup(dut, seed=SEEDS["set_way_walks"])
    all_ways = expected_set_way(0xFFFF)
    for mop, scope, lines in [
        (2, SCOPE_RANGE, LINES_PER_SLICE),
        (0, SCOPE_RANGE, 0xFFFFFFFF),
        (1, SCOPE_PART, 0),
        (2, SCOPE_ALL, 0),
    ]:
        cmd, ops, _ = await run_command(model, mop, scope, part=11, base=0x1234, lines=lines, background=2)
        got = [(op["line"], op["way"]) for op in ops]
        assert got == all_ways, f"scope {scope}: {len(got)} operations"
        assert all(op["by_way"] == 1 and op["op"] == MOP_TO_OP[mop] for op in ops)
        assert unpack(get(dut.maint_tagpipe_cmd_o), MAINT_CMD) == cmd


@cocotb.test()
async def completion_waits_for_tracked(dut):
    model = await setup(dut, seed=SEEDS["completion_waits_for_tracked"])
    model.ready_rate = 1.0
    model.replay_rate = 0.0
    # Writes tracked at the start and held long after the walk ends
    for bit, hold in [(5, 900), (63, 1200)]:
        model.busy[bit] = model.cycle + hold
        model.intervals.append((bit, model.cycle, model.cycle + hold))
    start = model.cycle
    _, ops, done_at = await run_command(model, 0, SCOPE_RANGE, base=0x100, lines=8)
    assert len(ops) == len([x for x in range(0x100, 0x108) if slice_hash(x) == SLICE_IDX])
    assert done_at >= start + 1200

    # Writes caused by the walk itself
    model.write_rate = 1.0
    model.replay_rate = 0.3
    _, ops, done_at = await run_command(model, 2, SCOPE_RANGE, base=0x5000, lines=64)
    assert ops


@cocotb.test()
async def power_down_and_up(dut):
    model = await setup(dut, seed=SEEDS["power_down_and_up"])
    way = 5
    first = len(model.accepted)
    model.set_cfg(way_power=0xFFFF & ~(1 << way))
    change = model.cycle
    await FallingEdge(dut.clk_i)
    assert not get(dut.maint_tagpipe_alloc_ways_o) >> way & 1, "way still allocatable after the write"

    # A command started during the flush runs after it
    await RisingEdge(dut.clk_i)
    cmd = model.start(2, SCOPE_ALL)
    for _ in range(200000):
        await RisingEdge(dut.clk_i)
        if get(dut.maint_csr_way_power_o) == 0xFFFF & ~(1 << way):
            break
    else:
        raise AssertionError("power-down never finished")
    down_at = model.cycle
    flush = [op for _, op in model.accepted[first:]]
    assert [(op["line"], op["way"]) for op in flush[:NUM_SETS]] == [(s, way) for s in range(NUM_SETS)]
    assert all(op["op"] == OP_CLEAN_INVAL and op["by_way"] == 1 for op in flush[:NUM_SETS])
    model.check_completion(first, down_at)
    assert get(dut.maint_tagpipe_pwr_down_o) == 1 << way
    for c, alloc, pwr_down, powered in model.history:
        if c > change:
            assert not alloc >> way & 1
        if pwr_down >> way & 1:
            assert c >= down_at - 1

    # Then the command, skipping the powered-down way
    cmd_first = first + NUM_SETS
    done_at = await wait_done(model, 1)
    await RisingEdge(dut.clk_i)
    model.check_completion(cmd_first, done_at)
    ops = [op for _, op in model.accepted[cmd_first:]]
    assert [(op["line"], op["way"]) for op in ops] == expected_set_way(0xFFFF & ~(1 << way))
    assert unpack(get(dut.maint_tagpipe_cmd_o), MAINT_CMD) == cmd

    # Power-up: RAMs on, tags rewritten, then allocatable again
    model.set_cfg(way_power=0xFFFF)
    up = model.cycle
    seen_init = None
    for _ in range(1000):
        await FallingEdge(dut.clk_i)
        if get(dut.maint_tagpipe_way_init_o) >> way & 1 and seen_init is None:
            seen_init = model.cycle
            assert not get(dut.maint_tagpipe_pwr_down_o) >> way & 1
            assert not get(dut.maint_tagpipe_alloc_ways_o) >> way & 1
        if get(dut.maint_csr_way_power_o) == 0xFFFF:
            break
    else:
        raise AssertionError("power-up never finished")
    assert seen_init is not None and model.cycle >= seen_init + model.init_delay
    assert get(dut.maint_tagpipe_alloc_ways_o) == 0xFFFF
    assert get(dut.maint_tagpipe_way_init_o) == 0
    assert model.cycle > up


@cocotb.test()
async def scrub_cadence(dut):
    model = await setup(dut, seed=SEEDS["scrub_cadence"])
    model.ready_rate = 1.0
    model.replay_rate = 0.0
    interval = 7
    model.set_cfg(scrub_en=1, scrub_interval=interval)
    await wait_cycles(dut, interval * 40)
    scrubs = [(c, op) for c, op in model.accepted if op["op"] == OP_SCRUB]
    assert len(scrubs) >= 38
    gaps = {b[0] - a[0] for a, b in zip(scrubs, scrubs[1:])}
    assert gaps == {interval}, gaps
    positions = [(op["line"], op["way"]) for _, op in scrubs]
    assert positions == expected_set_way(0xFFFF)[: len(positions)]
    assert all(op["by_way"] == 1 for _, op in scrubs)

    # Interval 1 with a stalling ingress: one step per accepted slot
    model.ready_rate = 0.5
    model.set_cfg(scrub_interval=1)
    await wait_cycles(dut, 200)

    # A powered-down way is skipped
    model.set_cfg(scrub_en=0)
    model.ready_rate = 1.0
    model.set_cfg(way_power=0xFFFF & ~(1 << 3) & ~(1 << 15))
    for _ in range(200000):
        await RisingEdge(dut.clk_i)
        if get(dut.maint_csr_way_power_o) == model.cfg["way_power"]:
            break
    mark = len(model.accepted)
    model.set_cfg(scrub_en=1, scrub_interval=3)
    await wait_cycles(dut, 3 * 100)
    later = [op for _, op in model.accepted[mark:] if op["op"] == OP_SCRUB]
    assert len(later) >= 95
    assert all(op["way"] not in (3, 15) for op in later)
    ways = [op["way"] for op in later]
    for a, b in zip(ways, ways[1:]):
        assert b == next(w for w in list(range(a + 1, 16)) + list(range(16)) if w not in (3, 15))


async def wait_cycles(dut, n):
    for _ in range(n):
        await RisingEdge(dut.clk_i)


async def wait_bounded(model, what, bound, finished):
    """Waits until finished() holds and fails once bound cycles have passed."""
    start = model.cycle
    while not finished():
        assert model.cycle - start <= bound, f"{what} not finished within its bound of {bound} cycles"
        await RisingEdge(model.dut.clk_i)
    model.dut._log.info(f"{what}: {model.cycle - start} cycles, bound {bound}")


def check_turns(model, first, set_way):
    """Walk and scrub alternate over the picks from a walk's first to its last operation."""
    kinds = [op["op"] == OP_SCRUB for _, op in model.accepted[first:]]
    walk = [i for i, scrub in enumerate(kinds) if not scrub]
    kinds = kinds[walk[0] : walk[-1] + 1]
    for a, b in zip(kinds, kinds[1:]):
        # The interval is shorter than the spacing of evenly spread picks, so a
        # step is due at every pick and the walk never gets two in a row
        assert a or b or not model.share_even, "two walk operations in a row while a scrub step was due"
        # A walk by set and way has an operation ready at every pick
        assert not (a and b and set_way), "scrub step picked twice in a row while a walk operation was ready"


@cocotb.test()
async def walks_beside_scrubber(dut):
    case = kn_cases.load("unit_maint")["scrub_share"][os.environ["KN_SCRUB_CASE"]]
    slots = case["slots"]
    model = await setup(dut, seed=SEEDS["walks_beside_scrubber"])
    model.replay_rate = 0.0
    model.share_slots = slots
    model.share_even = case["even"]
    model.set_cfg(scrub_en=1, scrub_interval=case["interval"], maint_share=slots)
    await wait_cycles(dut, 100)

    # Walk and scrub take turns, so a walk of n operations is done after at
    # most 2n + 1 picks (a step may wait in the register when it starts). A
    # range walk steps over the lines of other slices one per cycle, and each
    # such cycle may let one more step in. Ingress gives SLOTS picks in every
    # 16 cycles, and one more window covers the window in flight. The last
    # operation commits 4 cycles after its pick and the writes it causes are
    # tracked for at most 150 cycles, so 200 cycles cover that and the start
    # and completion of the command.
    def bound(ops, skipped=0):
        return 16 * (math.ceil((2 * ops + 1 + skipped) / slots) + 1) + skipped + 200

    async def command(what, mop, scope, base=0, lines=0, ops=0, skipped=0):
        first = len(model.accepted)
        model.start(mop, scope, base=base, lines=lines)
        count = len(model.done_rises) + 1
        await wait_bounded(model, what, bound(ops, skipped), lambda: len(model.done_rises) >= count)
        await RisingEdge(dut.clk_i)
        model.check_completion(first, model.done_rises[-1])
        assert all(model.accepted[i][1]["op"] == OP_SCRUB for i in model.commit_at), "walk operation outstanding"
        return first, [op for _, op in model.accepted[first:] if op["op"] != OP_SCRUB]

    # Clean of a small range
    base = model.rng.getrandbits(LINE_W - 8)
    expected = [line for line in range(base, base + 16) if slice_hash(line) == SLICE_IDX]
    first, ops = await command("range clean", 0, SCOPE_RANGE, base=base, lines=16, ops=len(expected), skipped=16)
    assert [op["line"] for op in ops] == expected
    check_turns(model, first, set_way=False)

    # Clean of all lines
    first, ops = await command("clean of all lines", 0, SCOPE_ALL, ops=LINES_PER_SLICE)
    assert [(op["line"], op["way"]) for op in ops] == expected_set_way(0xFFFF)
    check_turns(model, first, set_way=True)

    # Way power-down: one flush operation per set
    way = 5
    mask = 0xFFFF & ~(1 << way)
    first = len(model.accepted)
    model.set_cfg(way_power=mask)
    await wait_bounded(model, "way power-down", bound(NUM_SETS), lambda: get(dut.maint_csr_way_power_o) == mask)
    ops = [op for _, op in model.accepted[first:] if op["op"] != OP_SCRUB]
    assert [(op["line"], op["way"]) for op in ops] == [(s, way) for s in range(NUM_SETS)]
    check_turns(model, first, set_way=True)

    # Power-up takes no pick: the tag rewrite and a few cycles to start and end
    model.set_cfg(way_power=0xFFFF)
    await wait_bounded(model, "way power-up", model.init_delay + 16, lambda: get(dut.maint_csr_way_power_o) == 0xFFFF)
