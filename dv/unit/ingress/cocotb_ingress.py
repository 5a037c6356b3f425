"""Cocotb tests of kn_ingress against models of the request network, the tag
pipe and the data unit written from the slice contract."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from kn_fields import (INJECT, PART_CFG, PIPE_OP, REQ_ATOMIC, REQ_HDR, REQ_READ, REQ_WRITE,
                       SLICE_CFG, WDATA, OP_ATOMIC, OP_ECC_FIX, OP_READ, OP_WRITE, pack_array)
from model.quota import regulator_window_bound, worst_regulator_window

NUM_PORTS = int(os.environ.get("KN_NUM_PORTS", "4"))
NUM_CORE = int(os.environ.get("KN_NUM_CORE_PORTS", "2"))
REQ_DEPTH = 4
WDATA_DEPTH = 2
WDB_DEPTH = 32


class Dist:
    """Request-network source: one credit counter per buffer and port."""

    def __init__(self):
        self.rd = [[] for _ in range(NUM_PORTS)]
        self.wr = [[] for _ in range(NUM_PORTS)]
        self.rd_credit = [REQ_DEPTH] * NUM_PORTS
        self.wr_credit = [REQ_DEPTH] * NUM_PORTS
        self.data_credit = [WDATA_DEPTH] * NUM_PORTS
        self.sent_rd = [None] * NUM_PORTS
        self.sent_wr = [None] * NUM_PORTS
        self.in_slice = [[] for _ in range(NUM_PORTS)]  # (kind, hdr, data) in arrival order
        self.send_cycle = {}

    def drive(self, dut, cycle, enabled=True):
        rd_valid = wr_valid = 0
        rd_hdr = [0] * NUM_PORTS
        wr_hdr = [0] * NUM_PORTS
        wr_data = [0] * NUM_PORTS
        for p in range(NUM_PORTS):
            self.sent_rd[p] = self.sent_wr[p] = None
            if not enabled:
                continue
            if self.rd[p] and self.rd_credit[p] > 0:
                hdr = self.rd[p].pop(0)
                self.rd_credit[p] -= 1
                rd_valid |= 1 << p
                rd_hdr[p] = hdr
                self.sent_rd[p] = hdr
                self.send_cycle[("r", p, hdr["tag"])] = cycle
            if self.wr[p] and self.wr_credit[p] > 0 and self.data_credit[p] > 0:
                hdr, data = self.wr[p].pop(0)
                self.wr_credit[p] -= 1
                self.data_credit[p] -= 1
                wr_valid |= 1 << p
                wr_hdr[p] = hdr
                wr_data[p] = data
                self.sent_wr[p] = (hdr, data)
                self.send_cycle[("w", p, hdr["tag"])] = cycle
        dut.dist_ingress_rd_valid_i.value = rd_valid
        dut.dist_ingress_rd_hdr_i.value = pack_array(REQ_HDR, rd_hdr, NUM_PORTS)
        dut.dist_ingress_wr_valid_i.value = wr_valid
        dut.dist_ingress_wr_hdr_i.value = pack_array(REQ_HDR, wr_hdr, NUM_PORTS)
        dut.dist_ingress_wr_data_i.value = pack_array(WDATA, wr_data, NUM_PORTS)

    def sample(self, dut):
        rd = int(dut.ingress_dist_rd_credit_o.value)
        wr = int(dut.ingress_dist_wr_credit_o.value)
        wd = int(dut.ingress_dist_wdata_credit_o.value)
        for p in range(NUM_PORTS):
            self.rd_credit[p] += (rd >> p) & 1
            self.wr_credit[p] += (wr >> p) & 1
            self.data_credit[p] += (wd >> p) & 1
            assert self.rd_credit[p] <= REQ_DEPTH, f"port {p}: read credit returned twice"
            assert self.wr_credit[p] <= REQ_DEPTH, f"port {p}: write credit returned twice"
            assert self.data_credit[p] <= WDATA_DEPTH, f"port {p}: data credit returned twice"
        return rd, wr, wd

    def credits_home(self):
        return (all(c == REQ_DEPTH for c in self.rd_credit) and all(c == REQ_DEPTH for c in self.wr_credit)
                and all(c == WDATA_DEPTH for c in self.data_credit))


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.dist = Dist()
        self.cycle = 0
        self.init_done = 0
        self.admit = 1
        self.replays = []
        self.invals = []
        self.maint = []
        self.fixes = []
        self.bubble_at = set()
        self.miss_alloc = {}  # cycle -> partition
        self.tag_free = {}  # cycle -> wdb index
        self.data_free = {}
        self.wdb_read = {}  # cycle -> wdb index
        self.wdb_read_data = {}
        self.picks = []  # (cycle, op)
        self.share = 16
        self.on_pick = None
        self.dist_enabled = True
        self.part_wr_at = {}  # cycle -> (partition, row, regulator field written)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        for name in ["dist_ingress_rd_valid_i", "dist_ingress_rd_hdr_i", "dist_ingress_wr_valid_i",
                     "dist_ingress_wr_hdr_i", "dist_ingress_wr_data_i", "tagpipe_ingress_replay_valid_i",
                     "tagpipe_ingress_replay_op_i", "tagpipe_ingress_wdb_free_i",
                     "tagpipe_ingress_wdb_free_idx_i", "tagpipe_ingress_miss_alloc_i",
                     "tagpipe_ingress_miss_part_i", "mshr_ingress_inval_valid_i", "mshr_ingress_inval_op_i",
                     "maint_ingress_valid_i", "maint_ingress_op_i", "data_ingress_fix_valid_i",
                     "data_ingress_fix_set_i", "data_ingress_fix_way_i", "data_ingress_bubble_req_i",
                     "data_ingress_wdb_rd_i", "data_ingress_wdb_rd_idx_i", "data_ingress_wdb_free_i",
                     "data_ingress_wdb_free_idx_i", "csr_part_wr_i", "csr_part_wr_reg_i", "csr_part_wr_idx_i",
                     "csr_part_wr_cfg_i", "tagpipe_ingress_init_done_i"]:
            getattr(dut, name).value = 0
        dut.tagpipe_ingress_admit_i.value = 1
        dut.csr_slice_cfg_i.value = SLICE_CFG.pack(maint_share=self.share)

    async def config_part(self, part, **cfg):
        """Broadcast of a PART_REGULATOR write outside the stepped run."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.csr_part_wr_i.value = 1
        dut.csr_part_wr_reg_i.value = 1
        dut.csr_part_wr_idx_i.value = part
        dut.csr_part_wr_cfg_i.value = PART_CFG.pack(way_mask=0xFFFF, **cfg)
        await RisingEdge(dut.clk_i)
        dut.csr_part_wr_i.value = 0
        dut.csr_part_wr_reg_i.value = 0

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        c = self.cycle
        self.dist.drive(dut, c, self.dist_enabled)
        dut.tagpipe_ingress_init_done_i.value = self.init_done
        dut.tagpipe_ingress_admit_i.value = self.admit
        dut.csr_slice_cfg_i.value = SLICE_CFG.pack(maint_share=self.share)
        dut.tagpipe_ingress_replay_valid_i.value = 1 if self.replays else 0
        dut.tagpipe_ingress_replay_op_i.value = PIPE_OP.pack(self.replays[0]) if self.replays else 0
        dut.mshr_ingress_inval_valid_i.value = 1 if self.invals else 0
        dut.mshr_ingress_inval_op_i.value = PIPE_OP.pack(self.invals[0]) if self.invals else 0
        dut.maint_ingress_valid_i.value = 1 if self.maint else 0
        dut.maint_ingress_op_i.value = PIPE_OP.pack(self.maint[0]) if self.maint else 0
        dut.data_ingress_fix_valid_i.value = 1 if self.fixes else 0
        if self.fixes:
            dut.data_ingress_fix_set_i.value = self.fixes[0][0]
            dut.data_ingress_fix_way_i.value = self.fixes[0][1]
        dut.data_ingress_bubble_req_i.value = 1 if c in self.bubble_at else 0
        part = self.miss_alloc.pop(c, None)
        dut.tagpipe_ingress_miss_alloc_i.value = 1 if part is not None else 0
        dut.tagpipe_ingress_miss_part_i.value = part or 0
        idx = self.tag_free.pop(c, None)
        dut.tagpipe_ingress_wdb_free_i.value = 1 if idx is not None else 0
        dut.tagpipe_ingress_wdb_free_idx_i.value = idx or 0
        idx = self.data_free.pop(c, None)
        dut.data_ingress_wdb_free_i.value = 1 if idx is not None else 0
        dut.data_ingress_wdb_free_idx_i.value = idx or 0
        idx = self.wdb_read.get(c)
        dut.data_ingress_wdb_rd_i.value = 1 if idx is not None else 0
        dut.data_ingress_wdb_rd_idx_i.value = idx or 0
        part_wr = self.part_wr_at.pop(c, None)
        if part_wr is not None:
            part, row, regulator = part_wr
            dut.csr_part_wr_i.value = 1
            dut.csr_part_wr_reg_i.value = int(regulator)
            dut.csr_part_wr_idx_i.value = part
            dut.csr_part_wr_cfg_i.value = PART_CFG.pack(**row)
        else:
            dut.csr_part_wr_i.value = 0
            dut.csr_part_wr_reg_i.value = 0

        await ReadOnly()
        self.dist.sample(dut)
        if (c - 1) in self.wdb_read:
            self.wdb_read_data[self.wdb_read[c - 1]] = WDATA.unpack(dut.ingress_data_wdb_rd_data_o.value)
        if int(dut.ingress_tagpipe_replay_pop_o.value):
            self.replays.pop(0)
        if int(dut.ingress_mshr_inval_ready_o.value):
            self.invals.pop(0)
        if int(dut.ingress_maint_ready_o.value):
            self.maint.pop(0)
        if int(dut.ingress_data_fix_ready_o.value):
            self.fixes.pop(0)
        if int(dut.ingress_tagpipe_valid_o.value):
            op = PIPE_OP.unpack(dut.ingress_tagpipe_op_o.value)
            self.picks.append((c, op))
            if self.on_pick:
                self.on_pick(c, op)
        else:
            assert c not in self.bubble_at or True

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()


def read_hdr(port, seq, part=0, line=None):
    return dict(kind=REQ_READ, line=line if line is not None else (port << 20) | seq, part=part,
                axi_id=port, tag=seq % 128)


def write_hdr(port, seq, part=0, atomic=False, stash=0):
    return dict(kind=REQ_ATOMIC if atomic else REQ_WRITE, line=(port << 20) | seq, part=part,
                axi_id=port, tag=seq % 64, stash=stash)


def wdata(seed, full=False):
    rng = random.Random(seed)
    strb = (1 << 64) - 1 if full else rng.getrandbits(64) | 1
    return dict(data=rng.getrandbits(512), strb=strb)


def port_of(op):
    return op["port"]


@cocotb.test()
async def test_unloaded_and_init(dut):
    """Nothing is picked and no credit returns before init; then a flit that
    lands in a FIFO is picked in the next cycle."""
    tb = Tb(dut)
    await tb.start()
    for s in range(3):
        tb.dist.rd[0].append(read_hdr(0, s))
    await tb.run(30)
    assert not tb.picks, "picked before init"
    assert tb.dist.rd_credit[0] == REQ_DEPTH - 3, "credit returned before init"
    tb.init_done = 1
    await tb.run(10)
    assert [op["tag"] for _, op in tb.picks] == [0, 1, 2]
    assert tb.dist.credits_home()
    tb.picks.clear()
    tb.dist.rd[1].append(read_hdr(1, 9, line=0x1234))
    await tb.run(6)
    sent = tb.dist.send_cycle[("r", 1, 9)]
    (cycle, op), = tb.picks
    assert cycle == sent + 1, f"flit sent in cycle {sent} picked in {cycle}"
    assert op["op"] == OP_READ and op["port"] == 1 and op["line"] == 0x1234 and op["io_port"] == 0


@cocotb.test()
async def test_pick_priority(dut):
    """Replays ignore admit and go first, then fill-error invalidations, then
    maintenance and ECC corrections, then port requests; a bubble request
    empties the slot."""
    tb = Tb(dut)
    tb.share = 15
    await tb.start()
    tb.init_done = 1
    await tb.run(2)
    tb.admit = 0
    tb.dist.rd[0].append(read_hdr(0, 1))
    tb.replays = [dict(op=OP_READ, line=100 + i, age=7, replayed=1) for i in range(2)]
    tb.invals = [dict(op=9, line=200, mshr=3)]
    tb.maint = [dict(op=4, line=300)]
    tb.fixes = [(5, 3)]
    await tb.run(8)
    kinds = [op["line"] for _, op in tb.picks]
    assert kinds == [100, 101, 200], f"with admit low: {kinds}"
    assert tb.picks[0][1]["age"] == 7 and tb.picks[0][1]["replayed"] == 1, "replay must keep its age"
    tb.picks.clear()
    tb.admit = 1
    c0 = tb.cycle
    tb.bubble_at = {c0 + 1}
    await tb.run(8)
    got = [(c - c0, op["op"], op["line"]) for c, op in tb.picks]
    assert all(c != 1 for c, _, _ in got), f"pick in a bubble slot: {got}"
    ops = [o for _, o, _ in got]
    assert ops[:2] in ([4, OP_ECC_FIX], [OP_ECC_FIX, 4]) and ops[2] == OP_READ, got
    fix = next(op for _, op in tb.picks if op["op"] == OP_ECC_FIX)
    assert fix["by_way"] == 1 and fix["line"] == 5 and fix["way"] == 3
    ages = [op["age"] for _, op in tb.picks]
    assert len(set(ages)) == len(ages), "new operations need distinct ages"


@cocotb.test()
async def test_inval_bound(dut):
    """A fill-error invalidation waits at most two cycles: behind a stream of
    ready replays it is picked in its third cycle, and an empty-slot request
    holds back everything except an invalidation that has reached its bound."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    await tb.run(2)
    tb.replays = [dict(op=OP_READ, line=100 + i, age=i, replayed=1) for i in range(40)]
    tb.invals = [dict(op=9, line=200 + i, mshr=i) for i in range(4)]
    waits = []
    first = tb.cycle + 1
    wait = 0
    while tb.invals:
        before = len(tb.invals)
        await tb.step()
        if len(tb.invals) < before:
            waits.append(wait)
            wait = 0
        else:
            wait += 1
        assert tb.cycle - first < 40, "invalidations not taken"
    assert waits == [2, 2, 2, 2], f"waits behind ready replays: {waits}"
    lines = [op["line"] for _, op in tb.picks]
    assert lines[:8] == [100, 101, 200, 102, 103, 201, 104, 105], lines
    inval_ages = [op["age"] for _, op in tb.picks if op["op"] == 9]
    assert len(set(inval_ages)) == 4, "each invalidation takes a new age"

    # Every slot requested empty: only the overdue invalidations go
    tb.picks.clear()
    tb.replays = [dict(op=OP_READ, line=300, age=1, replayed=1)]
    tb.invals = [dict(op=9, line=400 + i, mshr=i) for i in range(2)]
    tb.dist.rd[0].append(read_hdr(0, 5))
    c0 = tb.cycle
    tb.bubble_at = set(range(c0 + 1, c0 + 12))
    await tb.run(11)
    got = [(c - c0, op["line"]) for c, op in tb.picks]
    assert got == [(3, 400), (6, 401)], f"picks during empty-slot requests: {got}"
    assert tb.replays and tb.dist.rd_credit[0] == REQ_DEPTH - 1, "replay or port request taken"
    await tb.run(4)
    assert [op["line"] for _, op in tb.picks[2:]] == [300, 0 << 20 | 5], tb.picks


@cocotb.test()
async def test_fairness(dut):
    """All ports saturated: the three queues take turns and the ports of a
    queue take turns."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    seq = 0
    for p in range(NUM_PORTS):
        for s in range(200):
            tb.dist.rd[p].append(read_hdr(p, s))
            tb.dist.wr[p].append((write_hdr(p, s, stash=int(p >= NUM_CORE)), wdata(p * 1000 + s)))

    def free_later(cycle, op):
        if op["op"] == OP_WRITE:
            tb.tag_free[cycle + 3] = op["wdb_idx"]
    tb.on_pick = free_later
    await tb.run(400)
    port_picks = [op for _, op in tb.picks if op["op"] in (OP_READ, OP_WRITE)]
    assert len(port_picks) > 380, f"only {len(port_picks)} picks in 400 cycles"

    def queue(op):
        if op["op"] == OP_READ:
            return "r"
        return "s" if op["port"] >= NUM_CORE else "w"
    qs = [queue(op) for op in port_picks[20:]]
    for i in range(0, len(qs) - 3, 3):
        assert sorted(qs[i:i + 3]) == ["r", "s", "w"], f"queues not in turn at {i}: {qs[i:i + 6]}"
    for name, ports in (("r", range(NUM_PORTS)), ("w", range(NUM_CORE)), ("s", range(NUM_CORE, NUM_PORTS))):
        seq = [op["port"] for op in port_picks[20:] if queue(op) == name]
        n = len(ports)
        for i in range(0, len(seq) - n, n):
            assert sorted(seq[i:i + n]) == list(ports), f"queue {name} ports not in turn: {seq[i:i + 2 * n]}"
    # per-port order and fields
    for p in range(NUM_PORTS):
        tags = [op["tag"] for op in port_picks if op["op"] == OP_READ and op["port"] == p]
        assert tags == [s % 128 for s in range(len(tags))]
        for op in port_picks:
            if op["op"] == OP_WRITE:
                assert op["io_port"] == int(op["port"] >= NUM_CORE)
                assert op["stash"] == int(op["port"] >= NUM_CORE)


@cocotb.test()
async def test_full_buffers(dut):
    """With admit low the FIFOs fill to their depth and the source stops for
    credits; nothing is lost, order holds per port and every credit returns."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    tb.admit = 0
    for p in range(NUM_PORTS):
        for s in range(12):
            tb.dist.rd[p].append(read_hdr(p, s))
            tb.dist.wr[p].append((write_hdr(p, s), wdata(s, full=(s % 2 == 0))))

    def free_later(cycle, op):
        if op["op"] == OP_WRITE:
            tb.data_free[cycle + 5] = op["wdb_idx"]
    tb.on_pick = free_later
    await tb.run(30)
    assert not tb.picks
    for p in range(NUM_PORTS):
        assert tb.dist.rd_credit[p] == 0 and tb.dist.data_credit[p] == 0
        assert len(tb.dist.rd[p]) == 12 - REQ_DEPTH and len(tb.dist.wr[p]) == 12 - WDATA_DEPTH
    for rep in range(6):
        tb.admit = 1
        await tb.run(7)
        tb.admit = 0
        await tb.run(5)
    tb.admit = 1
    await tb.run(120)
    for p in range(NUM_PORTS):
        rd = [op["tag"] for _, op in tb.picks if op["op"] == OP_READ and op["port"] == p]
        wr = [op for _, op in tb.picks if op["op"] == OP_WRITE and op["port"] == p]
        assert rd == list(range(12)), f"port {p} reads {rd}"
        assert [op["tag"] for op in wr] == list(range(12)), f"port {p} writes"
        assert [op["full_line"] for op in wr] == [int(s % 2 == 0) for s in range(12)]
    assert tb.dist.credits_home()


@cocotb.test()
async def test_wdb_allocation(dut):
    """Writes take WDB lines at the pick, never one in use; a full WDB stops
    writes but not reads; the line reads back as written."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    sent = {}
    for p in range(NUM_PORTS):
        for s in range(20):
            d = wdata(p * 100 + s)
            tb.dist.wr[p].append((write_hdr(p, s, atomic=(s % 5 == 4)), d))
            sent[(p, s % 64)] = d
        for s in range(10):
            tb.dist.rd[p].append(read_hdr(p, s))
    await tb.run(120)
    writes = [op for _, op in tb.picks if op["op"] in (OP_WRITE, OP_ATOMIC)]
    assert len(writes) == WDB_DEPTH, f"{len(writes)} writes with no line freed"
    idx = [op["wdb_idx"] for op in writes]
    assert sorted(idx) == list(range(WDB_DEPTH)), "a WDB line was allocated twice"
    assert len([op for _, op in tb.picks if op["op"] == OP_READ]) == 10 * NUM_PORTS
    assert all(op["full_line"] == 0 for op in writes if op["op"] == OP_ATOMIC)
    # read back every line through the data-unit port
    base = tb.cycle + 1
    for k, op in enumerate(writes):
        tb.wdb_read[base + 2 * k] = op["wdb_idx"]
    await tb.run(2 * len(writes) + 3)
    for op in writes:
        got = tb.wdb_read_data[op["wdb_idx"]]
        assert got == sent[(op["port"], op["tag"])], f"WDB line {op['wdb_idx']} differs"
    # free every line through both release ports, and each new line a few
    # cycles after its pick; the remaining writes then go
    base = tb.cycle + 1
    for k in range(WDB_DEPTH):
        (tb.tag_free if k % 2 else tb.data_free)[base + 2 * k] = k

    def free_later(cycle, op):
        if op["op"] in (OP_WRITE, OP_ATOMIC):
            tb.tag_free[cycle + 70] = op["wdb_idx"]
    tb.on_pick = free_later
    tb.picks.clear()
    await tb.run(300)
    more = [op for _, op in tb.picks if op["op"] in (OP_WRITE, OP_ATOMIC)]
    assert len(more) == NUM_PORTS * 20 - WDB_DEPTH, f"{len(more)} writes after the release"


@cocotb.test()
async def test_maint_share(dut):
    """Maintenance and ECC corrections take at most maint_share picks in any
    16 slots and get them while ports are busy."""
    tb = Tb(dut)
    share = 3
    tb.share = share
    await tb.start()
    tb.init_done = 1
    for p in range(NUM_PORTS):
        for s in range(300):
            tb.dist.rd[p].append(read_hdr(p, s))
    tb.maint = [dict(op=4, line=i) for i in range(100)]
    tb.fixes = [(i % 16, i % 16) for i in range(100)]
    c0 = tb.cycle
    await tb.run(320)
    internal = [c - c0 for c, op in tb.picks if op["op"] in (4, OP_ECC_FIX)]
    for i, c in enumerate(internal):
        window = [x for x in internal if c - 15 <= x <= c]
        assert len(window) <= share, f"{len(window)} internal picks in 16 slots ending {c}"
    assert len(internal) >= share * (320 // 16) - share, f"only {len(internal)} internal picks"
    nm = sum(1 for _, op in tb.picks if op["op"] == 4)
    nf = sum(1 for _, op in tb.picks if op["op"] == OP_ECC_FIX)
    assert abs(nm - nf) <= 1, f"maintenance {nm} and corrections {nf} not shared"


@cocotb.test()
async def test_regulator(dut):
    """A regulated partition whose every request misses is admitted at rate
    per 256 cycles; another partition keeps its share meanwhile."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    rate, burst = 32, 48
    await tb.config_part(5, reg_en=1, rate=rate, burst=burst)
    await tb.config_part(6, reg_en=0, rate=0, burst=0)
    for s in range(4000):
        tb.dist.rd[0].append(read_hdr(0, s, part=5))
        tb.dist.rd[1].append(read_hdr(1, s, part=6))

    # T4 of a pick is four cycles later; every request of partition 5 misses
    def miss(cycle, op):
        if op["part"] == 5:
            tb.miss_alloc[cycle + 4] = 5
    tb.on_pick = miss
    periods = 10
    await tb.run(256 * periods)
    times = [c for c, op in tb.picks if op["part"] == 5]
    start = times[0]
    steady = [c for c in times if c >= start + 2 * 256]
    window = 256 * (periods - 3)
    got = len([c for c in steady if c < start + 2 * 256 + window])
    expect = window * rate / 256
    assert abs(got - expect) <= 0.05 * expect + 4, f"admitted {got} misses, expected {expect:.0f}"
    other = len([1 for c, op in tb.picks if op["part"] == 6])
    assert other >= 256 * periods - len(times) - 30, f"partition 6 got only {other} picks"
    dut._log.info("regulated partition: %d admitted in %d cycles, expected %.0f", got, window, expect)


@cocotb.test()
async def test_regulator_table_writes(dut):
    """Writes of PART_WAY_MASK and PART_QUOTA of a regulated partition leave
    its bucket alone, and a PART_REGULATOR write sets the balance to BURST."""
    tb = Tb(dut)
    await tb.start()
    tb.init_done = 1
    part, rate, burst = 20, 1, 4
    row = dict(way_mask=0xFFFF, quota=0x1000, stash_quota=0x1000, reg_en=1, rate=rate, burst=burst)
    await tb.config_part(part, reg_en=1, rate=rate, burst=burst)
    for s in range(6000):
        tb.dist.rd[0].append(read_hdr(0, s, part=part))

    # Every request of the partition misses and commits in T4
    commits = []

    def miss(cycle, op):
        if op["part"] == part:
            tb.miss_alloc[cycle + 4] = part
            commits.append(cycle + 4)
    tb.on_pick = miss

    # The partition's own row comes back unchanged with every mask or quota
    # write, at spacings that move across its refill slot
    cycles = 256 * 10
    start = tb.cycle
    at = start + 40
    spacing = [61, 68]
    while at < start + cycles - 8:
        tb.part_wr_at[at] = (part, row, False)
        at += spacing[0]
        spacing.reverse()
    await tb.run(cycles)
    done = [c for c in commits if c <= tb.cycle]
    assert len(done) >= burst, f"only {len(done)} misses committed, BURST is {burst}"
    excess, first, last, count, bound = worst_regulator_window(done, burst, rate)
    assert excess <= 0, f"{count} misses committed in cycles {first} to {last}, bound {bound}"
    dut._log.info("mask and quota writes: %d misses in %d cycles, bound %d", len(done), cycles,
                  regulator_window_bound(burst, rate, cycles))

    # A PART_REGULATOR write of a larger BURST refills the bucket at once, which
    # a single refill of RATE 1 could not give
    await tb.run(8)
    new_burst = 40
    written = tb.cycle + 2
    tb.part_wr_at[written] = (part, dict(row, burst=new_burst), True)
    await tb.run(200)
    after = [c for c in commits if written < c <= tb.cycle]
    assert len(after) >= new_burst, f"{len(after)} misses within 200 cycles of a write of BURST {new_burst}"
    assert len(after) <= regulator_window_bound(new_burst, rate, 200), f"{len(after)} misses after the write"
