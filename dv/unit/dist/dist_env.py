"""Testbench of kn_dist: AXI masters on the packed port vectors, a slice model
that answers line requests out of order, and a scoreboard whose expectations
come from the reference model's burst split (model.axi)."""

import os
import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge

from model.axi import AtomicOp, Burst, Resp, User, expand, port_error, split_lines, within_one_line, worst
from model.config import KnConfig

ID_W = 8
ADDR_W = 48
DATA_W = 512
STRB_W = 64
USER_W = 16
BUSER_W = 64
LINE_W = 42
ROB_W = 7
WTRK_W = 6
PORT_W = 4
REQ_FIFO_DEPTH = 4
WDATA_BUF_DEPTH = 2
RSP_BUF_DEPTH = 4
ROB_DEPTH = 128
WTRK_DEPTH = 64

REQ_READ, REQ_WRITE, REQ_ATOMIC = 0, 1, 2

# AR and AW signals besides valid: port signal, request attribute, width
ADDRESS_FIELDS = [("id", "axi_id", ID_W), ("addr", "addr", ADDR_W), ("len", "length", 8), ("size", "size", 3),
                  ("burst", "burst", 2), ("lock", "lock", 1), ("user", "user", USER_W)]

# Packed records, most significant field first
HDR = [
    ("kind", 2),
    ("line", LINE_W),
    ("part", 6),
    ("hint", 2),
    ("stash", 1),
    ("excl", 1),
    ("axi_id", ID_W),
    ("tag", ROB_W),
    ("amo_op", 4),
    ("amo_dw", 1),
    ("amo_offset", 6),
]
WDATA = [("data", DATA_W), ("strb", STRB_W)]
RSP_DATA = [("port", PORT_W), ("slot", ROB_W), ("resp", 2), ("data", DATA_W)]
RSP_ACK = [("port", PORT_W), ("idx", WTRK_W), ("resp", 2), ("amo", BUSER_W)]


def width(fields):
    return sum(w for _, w in fields)


def unpack(fields, value):
    out = {}
    for name, w in reversed(fields):
        out[name] = value & ((1 << w) - 1)
        value >>= w
    return out


def pack(fields, **values):
    value = 0
    for name, w in fields:
        value = (value << w) | (values.get(name, 0) & ((1 << w) - 1))
    return value


def get(vector, index, w):
    return (vector >> (index * w)) & ((1 << w) - 1)


def join(values, w):
    out = 0
    for index, value in enumerate(values):
        out |= (value & ((1 << w) - 1)) << (index * w)
    return out


class TbError(AssertionError):
    pass


def check(cond, msg):
    if not cond:
        raise TbError(msg)


@dataclass
class _Burst:
    """The request of a burst as the port accepted it."""

    port: int
    axi_id: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int
    user: int


@dataclass
class ReadBurst(_Burst):
    err: bool = False
    excl: bool = False
    lines: list = field(default_factory=list)
    beat_line: list = field(default_factory=list)
    beat_lanes: list = field(default_factory=list)
    data: dict = field(default_factory=dict)
    resp: dict = field(default_factory=dict)
    accept_cycle: int = 0


@dataclass
class WriteBurst(_Burst):
    beats: list = field(default_factory=list)  # (data, strb)
    err: bool = False
    local_ok: bool = False
    excl: bool = False
    atomic: int = 0
    stash: bool = False
    pieces: list = field(default_factory=list)  # (line, strb, data) per line request
    sent: int = 0
    tag: int = None
    acks: list = field(default_factory=list)
    amo: int = 0


def describe_read(req, port, io_port):
    """Expected line requests of a read, from the reference split."""
    err = port_error(req, write=False) is not None
    b = ReadBurst(port, req.axi_id, req.addr, req.length, req.size, req.burst, req.lock, req.user, err=err)
    if err:
        return b
    beats = expand(req.addr, req.length, req.size, req.burst)
    pieces = split_lines(beats)
    b.lines = [piece.line for piece in pieces]
    b.beat_line = [index for index, piece in enumerate(pieces) for _ in piece.beats]
    b.beat_lanes = [beat.lanes for beat in beats]
    b.excl = bool(req.lock) and within_one_line(req)
    return b


def describe_write(req, port, io_port, beats_data):
    """Expected line requests and answer of a write, from the reference split."""
    user = User.decode(req.user)
    b = WriteBurst(port, req.axi_id, req.addr, req.length, req.size, req.burst, req.lock, req.user)
    b.beats = beats_data
    b.err = port_error(req, write=True) is not None
    if b.err:
        return b
    b.atomic = user.atomic
    one_line = within_one_line(req)
    b.local_ok = bool(req.lock) and not b.atomic and not one_line
    b.excl = bool(req.lock) and not b.atomic and one_line
    b.stash = io_port and user.stash and not b.atomic
    if b.local_ok:
        return b
    for piece in split_lines(expand(req.addr, req.length, req.size, req.burst)):
        pstrb, pdata = 0, 0
        for beat in piece.beats:
            data, strb = beats_data[beat.index]
            for lane in beat.lanes:
                if b.atomic or (strb >> lane) & 1:
                    pstrb |= 1 << lane
                    byte = (data >> (8 * lane)) & 0xFF
                    pdata = (pdata & ~(0xFF << (8 * lane))) | (byte << (8 * lane))
        b.pieces.append((piece.line, pstrb, pdata))
    return b


@dataclass
class Req:
    axi_id: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int = 0
    user: int = 0

    @property
    def beats_count(self):
        return self.length + 1


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.reset()

    def reset(self):
        p = self.env.num_ports
        self.rd_lines = [deque() for _ in range(p)]
        self.r_expect = [dict() for _ in range(p)]
        self.r_cur = [None] * p
        self.r_beat_index = [0] * p
        self.rd_slots = [dict() for _ in range(p)]
        self.wr_expect = [deque() for _ in range(p)]
        self.b_expect = [dict() for _ in range(p)]
        self.wr_tags = [dict() for _ in range(p)]
        self.r_bursts = 0
        self.b_bursts = 0
        self.r_beats = 0
        self.latencies = []

    # Acceptance
    def ar_accept(self, port, burst):
        burst.accept_cycle = self.env.cycle
        self.r_expect[port].setdefault(burst.axi_id, deque()).append(burst)
        if not burst.err:
            for index in range(len(burst.lines)):
                self.rd_lines[port].append((burst, index))

    def aw_accept(self, port, burst):
        self.b_expect[port].setdefault(burst.axi_id, deque()).append(burst)
        if not (burst.err or burst.local_ok):
            self.wr_expect[port].append(burst)

    # Slice side
    def rd_line(self, port, slice_index, hdr):
        check(self.rd_lines[port], f"port {port}: read line request with none expected: {hdr}")
        burst, index = self.rd_lines[port].popleft()
        line = burst.lines[index]
        user = User.decode(burst.user)
        check(hdr["line"] == line, f"port {port}: read line {hdr['line']:#x}, expected {line:#x} "
              f"(line {index} of {burst})")
        check(slice_index == self.env.cfg.slice_of(line << 6), f"line {line:#x} sent to slice {slice_index}")
        check(hdr["kind"] == REQ_READ, "read header kind")
        check(hdr["excl"] == int(burst.excl), f"read excl {hdr['excl']} expected {burst.excl}")
        check(hdr["axi_id"] == burst.axi_id, "read header ID")
        check(hdr["part"] == user.partition and hdr["hint"] == user.hint, "read header user fields")
        check(hdr["stash"] == 0 and hdr["amo_op"] == 0, "read header stash or atomic set")
        slot = hdr["tag"]
        check(slot not in self.rd_slots[port], f"port {port}: ROB slot {slot} used twice")
        self.rd_slots[port][slot] = (burst, index)
        return burst, index

    def rd_answer(self, port, slot, resp, data):
        burst, index = self.rd_slots[port].pop(slot)
        burst.resp[index] = resp
        burst.data[index] = data

    def wr_line(self, port, slice_index, hdr, wdata):
        check(self.wr_expect[port], f"port {port}: write line request with none expected")
        burst = self.wr_expect[port][0]
        line = hdr["line"]
        expected, strb, data = burst.pieces[burst.sent]
        check(line == expected, f"port {port}: write line {line:#x}, expected {expected:#x} "
              f"(line {burst.sent} of {burst})")
        check(slice_index == self.env.cfg.slice_of(line << 6), f"write line {line:#x} sent to slice {slice_index}")
        check(wdata["strb"] == strb, f"port {port} line {line:#x}: strobes {wdata['strb']:#x} expected {strb:#x}")
        mask = 0
        for lane in range(64):
            if (strb >> lane) & 1:
                mask |= 0xFF << (8 * lane)
        check((wdata["data"] & mask) == (data & mask), f"port {port} line {line:#x}: write data")
        kind = REQ_ATOMIC if burst.atomic else REQ_WRITE
        check(hdr["kind"] == kind, f"write kind {hdr['kind']} expected {kind}")
        check(hdr["excl"] == int(burst.excl), "write excl")
        check(hdr["stash"] == int(burst.stash), "write stash")
        check(hdr["axi_id"] == burst.axi_id, "write ID")
        user = User.decode(burst.user)
        check(hdr["part"] == user.partition and hdr["hint"] == user.hint, "write user fields")
        if burst.atomic:
            dw = (burst.size == 4) if burst.atomic == AtomicOp.CAS else (burst.size == 3)
            check(hdr["amo_op"] == burst.atomic and hdr["amo_dw"] == int(dw)
                  and hdr["amo_offset"] == burst.addr % 64, f"atomic fields {hdr}")
        else:
            check(hdr["amo_op"] == 0, "atomic op on a plain write")
        tag = hdr["tag"]
        if burst.tag is None:
            # The dist frees an entry once its B is in the output register,
            # so the previous owner may still wait for BREADY
            owner = self.wr_tags[port].get(tag)
            check(owner is None or (owner.sent == len(owner.pieces) and len(owner.acks) == len(owner.pieces)),
                  f"port {port}: tracker entry {tag} given to a second burst before the first completed")
            burst.tag = tag
            self.wr_tags[port][tag] = burst
        check(tag == burst.tag, "lines of one burst carry different tracker entries")
        burst.sent += 1
        if burst.sent == len(burst.pieces):
            self.wr_expect[port].popleft()
        return burst

    def wr_answer(self, burst, resp, amo):
        burst.acks.append(resp)
        if burst.atomic:
            burst.amo = amo

    # Port side
    def r_beat(self, port, rid, data, resp, last):
        self.r_beats += 1
        burst = self.r_cur[port]
        if burst is None:
            queue = self.r_expect[port].get(rid)
            check(queue, f"port {port}: R beat of ID {rid} with no read outstanding")
            burst = queue[0]
            self.r_cur[port] = burst
            self.r_beat_index[port] = 0
            self.latencies.append(self.env.cycle - burst.accept_cycle)
        check(rid == burst.axi_id, f"port {port}: R beat of ID {rid} inside a burst of ID {burst.axi_id}")
        beat = self.r_beat_index[port]
        nbeats = burst.length + 1
        if burst.err:
            check(resp == Resp.SLVERR and data == 0, f"port {port}: error burst beat resp {resp}")
        else:
            index = burst.beat_line[beat]
            check(index in burst.data, f"port {port}: R beat before its line was answered")
            lanes = burst.beat_lanes[beat]
            mask = 0
            for lane in lanes:
                mask |= 0xFF << (8 * lane)
            check((data & mask) == (burst.data[index] & mask),
                  f"port {port} ID {rid}: R data of beat {beat} (line {burst.lines[index]:#x})")
            check(resp == burst.resp[index], f"port {port}: RRESP {resp} expected {burst.resp[index]}")
        check(bool(last) == (beat == nbeats - 1), f"port {port}: RLAST {last} on beat {beat} of {nbeats}")
        self.r_beat_index[port] += 1
        if last:
            self.r_expect[port][rid].popleft()
            self.r_cur[port] = None
            self.r_bursts += 1

    def b_resp(self, port, bid, resp, buser):
        queue = self.b_expect[port].get(bid)
        check(queue, f"port {port}: B of ID {bid} with no write outstanding")
        burst = queue.popleft()
        if burst.err:
            check(resp == Resp.SLVERR and buser == 0, f"port {port}: B of an error burst {resp}")
        elif burst.local_ok:
            check(resp == Resp.OKAY and buser == 0, f"port {port}: B of a split exclusive {resp}")
        else:
            check(len(burst.acks) == len(burst.pieces), f"port {port}: B before every line was acknowledged")
            check(resp == worst(burst.acks), f"port {port}: BRESP {resp} expected {worst(burst.acks)}")
            check(buser == (burst.amo if burst.atomic else 0), f"port {port}: BUSER {buser:#x}")
            if self.wr_tags[port].get(burst.tag) is burst:
                del self.wr_tags[port][burst.tag]
        self.b_bursts += 1

    def idle(self):
        return (
            all(not q for q in self.rd_lines)
            and all(not q for d in self.r_expect for q in d.values())
            and all(not q for q in self.wr_expect)
            and all(not q for d in self.b_expect for q in d.values())
        )

    def leftovers(self):
        return {
            "read lines": sum(len(q) for q in self.rd_lines),
            "R bursts": sum(len(q) for d in self.r_expect for q in d.values()),
            "write lines": sum(len(q) for q in self.wr_expect),
            "B": sum(len(q) for d in self.b_expect for q in d.values()),
        }


class Master:
    """AXI4 master of one port: valid held with stable payload until ready."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.io_port = port >= env.cfg.num_core_ports
        self.reset()

    def reset(self):
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_cur = None
        self.aw_cur = None
        self.w_cur = None
        self.ar_fire = False
        self.aw_fire = False
        self.w_fire = False
        self.rready = 0
        self.bready = 0

    def busy(self):
        return bool(self.ar_queue or self.aw_queue or self.w_queue or self.ar_cur or self.aw_cur or self.w_cur)

    def step(self, outs, rng):
        env = self.env
        p = self.port
        if self.ar_fire:
            self.ar_cur, self.ar_fire = None, False
        if self.aw_fire:
            self.aw_cur, self.aw_fire = None, False
        if self.w_fire:
            self.w_cur, self.w_fire = None, False

        if self.ar_cur is None and self.ar_queue and rng.random() < env.ar_rate:
            self.ar_cur = self.ar_queue.popleft()
        if self.aw_cur is None and self.aw_queue and rng.random() < env.aw_rate:
            self.aw_cur = self.aw_queue.popleft()
            for index, (data, strb) in enumerate(self.aw_cur.beats):
                self.w_queue.append((data, strb, index == len(self.aw_cur.beats) - 1))
        if self.w_cur is None and self.w_queue and rng.random() < env.w_rate:
            self.w_cur = self.w_queue.popleft()

        arready = get(outs["s_axi_arready_o"], p, 1)
        awready = get(outs["s_axi_awready_o"], p, 1)
        wready = get(outs["s_axi_wready_o"], p, 1)
        if not env.ready_open:
            check(not (arready or awready or wready), f"port {p}: ready before init done")
        if self.ar_cur is not None and arready:
            self.ar_fire = True
            env.sb.ar_accept(p, self.ar_cur)
            env.events["ar"] += 1
            env.last_ar_cycle = env.cycle
        if self.aw_cur is not None and awready:
            self.aw_fire = True
            env.sb.aw_accept(p, self.aw_cur)
        if self.w_cur is not None and wready:
            self.w_fire = True

        self.rready = int(rng.random() < env.rready_rate)
        self.bready = int(rng.random() < env.bready_rate)
        if get(outs["s_axi_rvalid_o"], p, 1) and self.rready:
            env.sb.r_beat(
                p,
                get(outs["s_axi_rid_o"], p, ID_W),
                get(outs["s_axi_rdata_o"], p, DATA_W),
                get(outs["s_axi_rresp_o"], p, 2),
                get(outs["s_axi_rlast_o"], p, 1),
            )
        if get(outs["s_axi_bvalid_o"], p, 1) and self.bready:
            env.sb.b_resp(
                p,
                get(outs["s_axi_bid_o"], p, ID_W),
                get(outs["s_axi_bresp_o"], p, 2),
                get(outs["s_axi_buser_o"], p, BUSER_W),
            )


class SliceModel:
    """One slice as the dist sees it: header FIFOs that pop after a delay and
    return credits, and answers in any order under response credits."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.reset()

    def reset(self):
        p = self.env.num_ports
        self.credit_due = {lane: [deque() for _ in range(p)] for lane in ("rd", "wr", "wdata")}
        depth = self.env.rsp_credits
        self.rsp_credit = {lane: [depth] * p for lane in ("data", "ack")}
        self.rsp_gain = []
        self.data_answers = []
        self.ack_answers = []
        self.drive_rd_credit = 0
        self.drive_wr_credit = 0
        self.drive_wdata_credit = 0
        self.drive_data = None
        self.drive_ack = None

    def pop_delay(self, rng):
        env = self.env
        return 2 + (rng.randint(0, env.pop_jitter) if env.pop_jitter else 0)

    def answer_delay(self, rng):
        env = self.env
        return rng.randint(env.latency_min, env.latency_max)

    def receive_read(self, port, hdr, rng):
        env = self.env
        env.sb.rd_line(port, self.index, hdr)
        env.last_rd_flit_cycle = env.cycle
        self.credit_due["rd"][port].append(env.cycle + self.pop_delay(rng))
        roll = rng.random()
        resp = Resp.OKAY
        if hdr["excl"] and roll < 0.5:
            resp = Resp.EXOKAY
        elif roll < env.error_rate:
            resp = rng.choice([Resp.SLVERR, Resp.DECERR])
        data = rng.getrandbits(DATA_W)
        self.data_answers.append((env.cycle + self.answer_delay(rng), port, hdr["tag"], int(resp), data))

    def receive_write(self, port, hdr, wdata, rng):
        env = self.env
        burst = env.sb.wr_line(port, self.index, hdr, wdata)
        delay = self.pop_delay(rng)
        self.credit_due["wr"][port].append(env.cycle + delay)
        self.credit_due["wdata"][port].append(env.cycle + delay)
        roll = rng.random()
        resp = Resp.OKAY
        if hdr["excl"] and roll < 0.5:
            resp = Resp.EXOKAY
        elif roll < env.error_rate:
            resp = rng.choice([Resp.SLVERR, Resp.DECERR])
        amo = rng.getrandbits(BUSER_W) if hdr["kind"] == REQ_ATOMIC else 0
        self.ack_answers.append((env.cycle + self.answer_delay(rng), port, hdr["tag"], int(resp), amo, burst))

    def credit_back(self, lane, port):
        # The dist's pulse is counted at the end of this cycle and can back a
        # flit that is on the lane two cycles later
        self.rsp_gain.append((self.env.cycle + 2, lane, port))

    def choose(self, rng):
        env = self.env
        now = env.cycle
        keep = []
        for when, lane, port in self.rsp_gain:
            if when <= now:
                self.rsp_credit[lane][port] += 1
                check(self.rsp_credit[lane][port] <= self.env.rsp_credits, "response credit above depth")
            else:
                keep.append((when, lane, port))
        self.rsp_gain = keep

        self.drive_data = None
        ready = [a for a in self.data_answers if a[0] <= now and self.rsp_credit["data"][a[1]] > 0]
        if ready:
            pick = min(ready) if env.in_order else rng.choice(ready)
            self.data_answers.remove(pick)
            _, port, slot, resp, data = pick
            self.rsp_credit["data"][port] -= 1
            env.sb.rd_answer(port, slot, resp, data)
            self.drive_data = pack(RSP_DATA, port=port, slot=slot, resp=resp, data=data)
            env.events["rdata"] += 1
            env.last_rdata_cycle = now

        self.drive_ack = None
        ready = [a for a in self.ack_answers if a[0] <= now and self.rsp_credit["ack"][a[1]] > 0]
        if ready:
            pick = min(ready, key=lambda a: a[0]) if env.in_order else rng.choice(ready)
            self.ack_answers.remove(pick)
            _, port, idx, resp, amo, burst = pick
            self.rsp_credit["ack"][port] -= 1
            env.sb.wr_answer(burst, resp, amo)
            self.drive_ack = pack(RSP_ACK, port=port, idx=idx, resp=resp, amo=amo)

        for lane in ("rd", "wr", "wdata"):
            bits = 0
            for port, due in enumerate(self.credit_due[lane]):
                if due and due[0] <= now:
                    due.popleft()
                    bits |= 1 << port
            setattr(self, f"drive_{lane}_credit", bits)


class DistEnv:
    OUTPUTS = [
        "s_axi_arready_o",
        "s_axi_awready_o",
        "s_axi_wready_o",
        "s_axi_rvalid_o",
        "s_axi_rid_o",
        "s_axi_rdata_o",
        "s_axi_rresp_o",
        "s_axi_rlast_o",
        "s_axi_bvalid_o",
        "s_axi_bid_o",
        "s_axi_bresp_o",
        "s_axi_buser_o",
        "dist_slice_rd_valid_o",
        "dist_slice_rd_hdr_o",
        "dist_slice_wr_valid_o",
        "dist_slice_wr_hdr_o",
        "dist_slice_wr_data_o",
        "dist_slice_rdata_credit_o",
        "dist_slice_ack_credit_o",
    ]

    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = KnConfig(
            int(os.environ.get("KN_NUM_PORTS", "2")),
            int(os.environ.get("KN_NUM_CORE_PORTS", "1")),
            int(os.environ.get("KN_NUM_SLICES", "2")),
        )
        self.num_ports = self.cfg.num_ports
        self.num_slices = self.cfg.num_slices
        self.rng = random.Random(seed)
        self.cycle = 0
        self.events = {"ar": 0, "rdata": 0}
        self.last_rdata_cycle = None
        self.last_rd_flit_cycle = None
        self.last_ar_cycle = None
        self.ready_open = False
        self.init_done = 0
        self.init_done_prev = 0
        # Traffic shape
        self.ar_rate = 0.7
        self.aw_rate = 0.7
        self.w_rate = 0.8
        self.rready_rate = 0.7
        self.bready_rate = 0.7
        self.pop_jitter = 3
        self.latency_min = 1
        self.latency_max = 30
        self.error_rate = 0.05
        self.in_order = False
        self.rsp_credits = RSP_BUF_DEPTH
        self.sb = Scoreboard(self)
        self.masters = [Master(self, p) for p in range(self.num_ports)]
        self.slices = [SliceModel(self, s) for s in range(self.num_slices)]
        self.drive_idle()

    # Inputs
    def drive_idle(self):
        dut = self.dut
        for name in (
            "s_axi_awvalid_i",
            "s_axi_wvalid_i",
            "s_axi_arvalid_i",
            "s_axi_rready_i",
            "s_axi_bready_i",
            "slice_dist_rd_credit_i",
            "slice_dist_wr_credit_i",
            "slice_dist_wdata_credit_i",
            "slice_dist_rdata_valid_i",
            "slice_dist_ack_valid_i",
        ):
            getattr(dut, name).value = 0
        dut.init_done_i.value = self.init_done

    def reset_models(self):
        self.sb.reset()
        for master in self.masters:
            master.reset()
        for model in self.slices:
            model.reset()
        self.ready_open = False

    def set_init_done(self, value):
        self.init_done = value

    async def cycle_step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        outs = {name: int(getattr(dut, name).value) for name in self.OUTPUTS}
        rng = self.rng
        np, ns = self.num_ports, self.num_slices
        rst = int(dut.rst_ni.value)

        # Readies may open one cycle after init done
        self.ready_open = bool(self.init_done_prev) and bool(rst)
        self.init_done_prev = self.init_done if rst else 0

        # Nothing is sampled in reset: before the first edge the outputs still
        # show the random initial state
        if not rst:
            self.drive(outs)
            return

        # Request lanes
        hdr_w = width(HDR)
        wd_w = width(WDATA)
        for p in range(np):
            rd_valid = get(outs["dist_slice_rd_valid_o"], p, ns)
            wr_valid = get(outs["dist_slice_wr_valid_o"], p, ns)
            check(rd_valid & (rd_valid - 1) == 0, f"port {p}: read valid not one-hot")
            check(wr_valid & (wr_valid - 1) == 0, f"port {p}: write valid not one-hot")
            if rd_valid:
                hdr = unpack(HDR, get(outs["dist_slice_rd_hdr_o"], p, hdr_w))
                self.slices[rd_valid.bit_length() - 1].receive_read(p, hdr, rng)
            if wr_valid:
                hdr = unpack(HDR, get(outs["dist_slice_wr_hdr_o"], p, hdr_w))
                wdata = unpack(WDATA, get(outs["dist_slice_wr_data_o"], p, wd_w))
                self.slices[wr_valid.bit_length() - 1].receive_write(p, hdr, wdata, rng)

        # Response credits from the dist
        for s in range(ns):
            data_bits = get(outs["dist_slice_rdata_credit_o"], s, np)
            ack_bits = get(outs["dist_slice_ack_credit_o"], s, np)
            for p in range(np):
                if (data_bits >> p) & 1:
                    self.slices[s].credit_back("data", p)
                if (ack_bits >> p) & 1:
                    self.slices[s].credit_back("ack", p)

        # Ports
        for master in self.masters:
            master.step(outs, rng)

        # Slices
        for model in self.slices:
            model.choose(rng)

        self.drive(outs)

    def drive(self, outs):
        dut = self.dut
        np, ns = self.num_ports, self.num_slices
        ms = self.masters

        def field_vec(items, w):
            return join(items, w)

        # Address channels
        for channel in ("ar", "aw"):
            requests = [getattr(m, f"{channel}_cur") for m in ms]
            getattr(dut, f"s_axi_{channel}valid_i").value = field_vec([int(x is not None) for x in requests], 1)
            for name, attribute, bits in ADDRESS_FIELDS:
                getattr(dut, f"s_axi_{channel}{name}_i").value = field_vec(
                    [getattr(x, attribute) if x else 0 for x in requests], bits)
        w = [m.w_cur for m in ms]
        dut.s_axi_wvalid_i.value = field_vec([int(x is not None) for x in w], 1)
        dut.s_axi_wdata_i.value = field_vec([x[0] if x else 0 for x in w], DATA_W)
        dut.s_axi_wstrb_i.value = field_vec([x[1] if x else 0 for x in w], STRB_W)
        dut.s_axi_wlast_i.value = field_vec([int(x[2]) if x else 0 for x in w], 1)
        dut.s_axi_rready_i.value = field_vec([m.rready for m in ms], 1)
        dut.s_axi_bready_i.value = field_vec([m.bready for m in ms], 1)

        sl = self.slices
        dut.slice_dist_rd_credit_i.value = field_vec([m.drive_rd_credit for m in sl], np)
        dut.slice_dist_wr_credit_i.value = field_vec([m.drive_wr_credit for m in sl], np)
        dut.slice_dist_wdata_credit_i.value = field_vec([m.drive_wdata_credit for m in sl], np)
        dut.slice_dist_rdata_valid_i.value = field_vec([int(m.drive_data is not None) for m in sl], 1)
        dut.slice_dist_rdata_i.value = field_vec([m.drive_data or 0 for m in sl], width(RSP_DATA))
        dut.slice_dist_ack_valid_i.value = field_vec([int(m.drive_ack is not None) for m in sl], 1)
        dut.slice_dist_ack_i.value = field_vec([m.drive_ack or 0 for m in sl], width(RSP_ACK))
        dut.init_done_i.value = self.init_done

    # Traffic
    def random_addr(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.1:
            return rng.getrandbits(ADDR_W)
        return (rng.getrandbits(4) << 40) | rng.randrange(0, 1 << 13)

    def random_req(self, write, ids):
        rng = self.rng
        roll = rng.random()
        if roll < 0.03:
            burst = Burst.FIXED
        elif roll < 0.04:
            burst = 3
        elif roll < 0.3:
            burst = Burst.WRAP
        else:
            burst = Burst.INCR
        size = rng.choice([0, 1, 2, 3, 4, 5, 5, 6, 6, 6, 6])
        if burst == Burst.WRAP:
            length = rng.choice([0, 1, 3, 0, 1, 3, 2])
        elif rng.random() < 0.04:
            length = rng.randint(4, 15)
        else:
            length = rng.randint(0, 3)
        addr = self.random_addr()
        if burst == Burst.WRAP and rng.random() < 0.9:
            addr &= ~((1 << size) - 1)
        if rng.random() < 0.01:
            size = 7
        lock = int(rng.random() < 0.08)
        user = rng.getrandbits(9)
        if write and rng.random() < 0.08:
            op = rng.randint(1, 10) if rng.random() < 0.8 else rng.randint(11, 15)
            if op == AtomicOp.CAS:
                size = rng.choice([3, 4])
            else:
                size = rng.choice([2, 3])
            addr &= ~((1 << size) - 1)
            burst = Burst.INCR
            length = 0
            lock = 0
            roll = rng.random()
            if roll < 0.1:
                addr |= 1
            elif roll < 0.2:
                length = 1
            elif roll < 0.25:
                size = 5
            elif roll < 0.3:
                lock = 1
            user = (user & 0x1FF) | (op << 9)
        return Req(rng.choice(ids), addr, length, size, burst, lock, user)

    def random_beats(self, req):
        rng = self.rng
        beats = []
        for _ in range(req.length + 1):
            strb = (1 << 64) - 1 if rng.random() < 0.6 else rng.getrandbits(64)
            beats.append((rng.getrandbits(DATA_W), strb))
        return beats

    def queue_read(self, port, req):
        self.masters[port].ar_queue.append(describe_read(req, port, self.masters[port].io_port))

    def queue_write(self, port, req, beats=None):
        beats = beats or self.random_beats(req)
        self.masters[port].aw_queue.append(describe_write(req, port, self.masters[port].io_port, beats))

    def busy(self):
        return any(m.busy() for m in self.masters) or not self.sb.idle()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                return
            await self.cycle_step()
        raise TbError(f"traffic did not drain: {self.sb.leftovers()}")
