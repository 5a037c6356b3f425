"""Testbench of kn_mshr with kn_mem: memory with latency, models of the tag
pipe commits, of the fill merge in kn_data and of ingress, and the reference
model that gives every expected response and the final memory contents."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.constants import AxiResp

LINE_BYTES = 64
SEC_MAX = 8
NUM_MSHRS = 64
OP_READ = 1
OP_WRITE = 2
RESP_OKAY = 0
RESP_SLVERR = 2


def merge_bytes(old, new, strb):
    out = bytearray(old)
    for i in range(LINE_BYTES):
        if (strb >> i) & 1:
            out[i] = new[i]
    return bytes(out)


class LatencyMemory(AxiRam):
    """AxiRam whose R beats leave rd_latency cycles after the AR handshake and
    whose B leaves wr_latency cycles after the W beat. Lines in error_lines
    answer reads with SLVERR."""

    def __init__(self, env, bus, clock, reset, size, rd_latency, wr_latency):
        super().__init__(bus, clock, reset=reset, reset_active_level=False, size=size)
        self.env = env
        self.rd_latency = rd_latency
        self.wr_latency = wr_latency
        self.error_lines = set()
        self.ar_log = []
        self.b_log = []
        self.read_if._process_read = self._process_read
        self.write_if._process_write = self._process_write
        self._rd_due = collections.deque()
        self._b_due = collections.deque()
        cocotb.start_soon(self._r_sender())
        cocotb.start_soon(self._b_sender())

    async def _process_read(self):
        while True:
            ar = await self.read_if.ar_channel.recv()
            line = int(ar.araddr) // LINE_BYTES
            self.ar_log.append((self.env.cycle, line, int(ar.arid)))
            self._rd_due.append((self.env.cycle + self.rd_latency, int(ar.arid), line))

    async def _r_sender(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            while self._rd_due and self._rd_due[0][0] <= self.env.cycle:
                _, arid, line = self._rd_due.popleft()
                r = self.read_if.r_channel._transaction_obj()
                r.rid = arid
                r.rlast = 1
                if line in self.error_lines:
                    r.rresp = AxiResp.SLVERR
                    r.rdata = 0
                else:
                    r.rresp = AxiResp.OKAY
                    r.rdata = int.from_bytes(self.read(line * LINE_BYTES, LINE_BYTES), "little")
                await self.read_if.r_channel.send(r)

    async def _process_write(self):
        while True:
            aw = await self.write_if.aw_channel.recv()
            w = await self.write_if.w_channel.recv()
            line = int(aw.awaddr) // LINE_BYTES
            data = int(w.wdata).to_bytes(LINE_BYTES, "little")
            strb = int(w.wstrb)
            old = self.read(line * LINE_BYTES, LINE_BYTES)
            self.write(line * LINE_BYTES, merge_bytes(old, data, strb))
            self._b_due.append((self.env.cycle + self.wr_latency, int(aw.awid), line))

    async def _b_sender(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            while self._b_due and self._b_due[0][0] <= self.env.cycle:
                _, awid, line = self._b_due.popleft()
                self.b_log.append((self.env.cycle, line, awid))
                b = self.write_if.b_channel._transaction_obj()
                b.bid = awid
                b.bresp = AxiResp.OKAY
                await self.write_if.b_channel.send(b)


def pause_gen(rate, rng):
    """Backpressure: stall with probability rate on every cycle."""
    while True:
        yield rng.random() < rate


class Op:
    """One tag-pipeline operation of the test."""

    def __init__(self, kind, line, data=None, strb=0, no_alloc=False, part=0, reserve=False):
        self.kind = kind  # read, write, evict, wround
        self.line = line
        self.data = data
        self.strb = strb
        self.no_alloc = no_alloc
        # A no-allocate write miss that fetches and reserves a write entry for
        # its merged bytes, as a no-allocate atomic does in the tag pipe
        self.reserve = reserve and no_alloc and kind == "write"
        self.part = part
        self.id = None
        self.age = None
        self.answer = None
        self.t2 = None
        self.decision = None
        # Uncorrectable ways that the tag pipe names in this op's T2 lookup,
        # and whether the rebuilt way of its record is written in T4
        self.repair_ways = None
        self.repair_write = True


class Env:
    def __init__(self, dut, seed=1, rd_latency=20, wr_latency=20, num_lines=64, line_base=0x100):
        self.dut = dut
        self.rng = random.Random(seed)
        # Uncorrectable ways named to the repair lookup, drawn apart from the
        # scenario so that its own stream stays as it was
        self.repair_rng = random.Random(seed + 7919)
        # A record returned in T2 is written back by the tag pipe in T4,
        # unless a test holds the write back. A test may also name the ways
        # of every lookup itself, with or without an operation in T2.
        self.repair_t2 = 0
        self.repair_t3 = 0
        self.repair_write = True
        self.repair_force = None
        self.t2_line = 0
        self.cycle = 0
        self.lines = [line_base + i for i in range(num_lines)]
        self.line_base = line_base
        self.mem = LatencyMemory(self, AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                                 size=(line_base + num_lines + 64) * LINE_BYTES,
                                 rd_latency=rd_latency, wr_latency=wr_latency)
        # Reference state, in commit order
        self.ref = {}
        self.cache = {}
        for line in self.lines:
            value = bytes(self.rng.getrandbits(8) for _ in range(LINE_BYTES))
            self.mem.write(line * LINE_BYTES, value)
            self.ref[line] = value
        # Tag pipe
        self.new_ops = collections.deque()
        self.replay = []
        self.pipe = {0: None, 1: None, 2: None, 3: None, 4: None, 5: None}
        self.aw_lines = []
        self.w_cycles = []
        self.mshr = {}
        self.next_age = 0
        self.next_id = 0
        self.outstanding = {}
        self.expected = {}
        self.done_ops = 0
        self.wdb = {}
        self.alloc_log = collections.defaultdict(list)
        self.mshr_history = []
        self.wb_sends = []
        # Data unit
        self.fill_ready_rate = 1.0
        self.pop_rate = 1.0
        self.bank_wait = (1, 1)
        self.merge = None
        self.pending_fill = None
        self.done_queue = collections.deque()
        # Ingress
        self.inval_ready_rate = 1.0
        # When set, ingress takes each invalidation in this cycle of its offer
        # instead of at random
        self.inval_accept_cycle = None
        self.inval_offer_age = 0
        self.inval_done_due = []
        self.inval_log = []
        self.failed_merge_log = []
        self.errors = []
        self.err_events = []
        self.fill_log = []
        self.retire_log = []
        self.last_event = {}
        self.history = {}

    # Setup and clocking

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        for name in ["t1_line", "t2_line", "t2_repair_ways", "t4_repair_done", "alloc", "append", "inval_done", "wr_alloc", "fwd_pin",
                     "merge_start", "sec_pop", "merge_done", "merge_err", "wb_valid",
                     "fill_ready", "inval_ready", "stat_req", "err_ready"]:
            getattr(self.dut, name).value = 0
        self.dut.err_ready.value = 1
        self.dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self._counter())
        cocotb.start_soon(self._main())

    async def _counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    @staticmethod
    def _set_pause(channel, generator):
        channel.set_pause_generator(generator)
        if generator is None:
            channel.pause = False

    def backpressure(self, aw=0.0, w=0.0, ar=0.0, r=0.0, b=0.0):
        rng = random.Random(self.rng.random())
        for channel, rate in ((self.mem.write_if.aw_channel, aw), (self.mem.write_if.w_channel, w),
                              (self.mem.read_if.ar_channel, ar), (self.mem.read_if.r_channel, r),
                              (self.mem.write_if.b_channel, b)):
            self._set_pause(channel, pause_gen(rate, rng) if rate else None)

    def hold_writes(self, held):
        """Hold AW and W completely (memory write backpressure)."""
        for channel in (self.mem.write_if.aw_channel, self.mem.write_if.w_channel):
            self._set_pause(channel, iter(lambda: True, None) if held else None)

    # Test interface

    def issue(self, op):
        op.id = self.next_id
        self.next_id = (self.next_id + 1) % 2048
        if op.id in self.outstanding:
            old = self.outstanding[op.id]
            raise AssertionError(f"operation {old.id} {old.kind} line {old.line:#x} stuck, "
                                 f"decision {old.decision} ready {getattr(old, 'ready', None)} "
                                 f"in replay {old in self.replay} history {self.history.get(old.line)}")
        self.outstanding[op.id] = op
        self.new_ops.append(op)
        return op

    def read(self, line, **kw):
        return self.issue(Op("read", line, **kw))

    def write(self, line, data, strb, **kw):
        return self.issue(Op("write", line, data=data, strb=strb, **kw))

    def evict(self, line):
        return self.issue(Op("evict", line))

    def write_around(self, line, data, strb):
        return self.issue(Op("wround", line, data=data, strb=strb))

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.outstanding and not self.mshr and self.merge is None and not self.done_queue
                    and int(self.dut.trk_busy.value) == 0 and not self.wb_sends
                    and all(v is None for v in self.pipe.values())):
                return
        for idx, entry in self.mshr.items():
            state = int(self.dut.u_mshr.u_issue.state_q[idx].value)
            self.dut._log.error("MSHR %d line %#x state %d model %s", idx, entry["line"], state,
                                {k: v for k, v in entry.items() if k != "ops"})
        for op in self.outstanding.values():
            self.dut._log.error("op %d %s line %#x decision %s", op.id, op.kind, op.line, op.decision)
        raise AssertionError(f"not drained: {len(self.outstanding)} ops, {len(self.mshr)} MSHRs")

    def check_memory(self):
        for line in self.lines:
            got = self.cache[line] if line in self.cache else self.mem.read(line * LINE_BYTES, LINE_BYTES)
            assert got == self.ref[line], f"line {line:#x} holds the wrong value at the end"

    def sig(self, name):
        return int(getattr(self.dut, name).value)

    # Cycle model

    async def _main(self):
        while True:
            await FallingEdge(self.dut.clk)
            self._phase_a()
            await Timer(1, unit="ps")
            self._phase_b()

    def _phase_a(self):
        d = self.dut
        d.alloc.value = 0
        d.append.value = 0
        d.wr_alloc.value = 0
        d.fwd_pin.value = 0
        d.merge_start.value = 0
        d.sec_pop.value = 0
        d.merge_done.value = 0
        d.merge_err.value = 0
        d.wb_valid.value = 0
        d.inval_done.value = 0
        self.pipe[5] = self.pipe[4]
        self.pipe[4] = self.pipe[3]
        self.pipe[3] = self.pipe[2]
        self.pipe[2] = self.pipe[1]
        self.pipe[1] = self.pipe[0]
        self.pipe[0] = None
        if self.pipe[2] is not None:
            self.dut.t2_line.value = self.pipe[2].line
            self.t2_line = self.pipe[2].line
        # The set of the next T2 lookup, which keeps its line when no op comes
        self.dut.t1_line.value = self.pipe[1].line if self.pipe[1] is not None else self.t2_line
        # The tag pipe names uncorrectable ways only for an operation in T2
        named = self.repair_rng.getrandbits(16) if self.repair_rng.random() < 0.5 else 0
        if self.repair_force is not None:
            self.dut.t2_repair_ways.value = self.repair_force
        elif self.pipe[2] is not None and self.pipe[2].repair_ways is not None:
            self.dut.t2_repair_ways.value = self.pipe[2].repair_ways
        else:
            self.dut.t2_repair_ways.value = named if self.pipe[2] is not None else 0
        self.dut.t4_repair_done.value = self.repair_t3 if self.repair_write else 0
        self.repair_t3 = self.repair_t2
        if self.sig("retire"):
            self._on_retire(self.sig("retire_idx"), self.sig("retire_line"))
        self._commit(self.pipe[4])
        self._decide(self.pipe[3])
        self._pick()
        self._data_unit_a()
        self._ingress_a()
        self._wb_data_a()

    def _phase_b(self):
        d = self.dut
        self.repair_t2 = self.sig("t2_repair") and (self.pipe[2] is None or self.pipe[2].repair_write)
        op = self.pipe[2]
        if op is not None:
            op.t2 = {
                "hit": self.sig("t2_hit"), "idx": self.sig("t2_idx"),
                "merging": self.sig("t2_merging"), "full": self.sig("t2_sec_full"),
                "no_alloc": self.sig("t2_no_alloc"), "wr_reserved": self.sig("t2_wr_reserved"),
                "fwd": self.sig("t2_fwd"), "fwd_idx": self.sig("t2_fwd_idx"),
                "trk_hit": self.sig("t2_trk_hit"), "wb_free": self.sig("t2_wb_free"),
                "trk_free": self.sig("t2_trk_free"),
            }
        # Events of this cycle
        if self.sig("m_axi_awvalid") and self.sig("m_axi_awready"):
            self.aw_lines.append(self.sig("m_axi_awaddr") // LINE_BYTES)
        if self.sig("m_axi_wvalid") and self.sig("m_axi_wready"):
            self.w_cycles.append(self.cycle)
        if self.sig("fill_valid") and self.sig("fill_ready"):
            assert self.pending_fill is None
            self.pending_fill = (self.sig("fill_mshr"), self.sig("fill_resp"),
                                 int(d.fill_data.value).to_bytes(LINE_BYTES, "little"))
            self.fill_log.append((self.cycle, self.sig("fill_mshr")))
            self._wake("fill")
        if self.sig("trk_freed") or self.sig("wb_freed"):
            self._wake("write")
        if self.sig("inval_valid"):
            self.inval_offer_age += 1
        if self.sig("inval_valid") and self.sig("inval_ready"):
            idx = self.sig("inval_mshr")
            assert self.sig("inval_op") == 9 and self.sig("inval_by_way") == 1
            assert idx in self.mshr and self.sig("inval_line") == self.mshr[idx]["line"]
            assert self.sig("inval_way") == self.mshr[idx]["way"], f"invalidation of MSHR {idx} names another way"
            self.inval_done_due.append((self.cycle + 5, idx))
            self.inval_log.append((self.cycle - self.inval_offer_age + 1, self.cycle, idx))
            self.inval_offer_age = 0
        if self.sig("err_valid") and self.sig("err_ready"):
            self.err_events.append((self.sig("err_kind"), self.sig("err_line")))

    # Tag pipe: pick, T3 decision with the corrections against T4 and T5, T4 commit

    def _pick(self):
        for op in self.replay:
            if op.ready and not any(o.line == op.line and o.age < op.age for o in self.replay):
                self.replay.remove(op)
                break
        else:
            op = self.new_ops.popleft() if self.new_ops else None
        if op is None:
            return
        if op.age is None:
            op.age = self.next_age
            self.next_age += 1
        op.t2 = None
        self.pipe[0] = op

    def _replay(self, op, cause):
        op.decision = ("replay", cause)
        op.ready = False
        op.cause = cause
        op.decided = self.cycle

    def _enqueue(self, op):
        # An event between the decision and the queue entry still wakes it
        last = max(self.last_event.get(op.cause, -1), self.last_event.get("retire", -1))
        op.ready = op.cause == "order" or last >= op.decided
        self.replay.append(op)
        self.replay.sort(key=lambda o: o.age)

    def _wake(self, event):
        self.last_event[event] = self.cycle
        for op in self.replay:
            if op.cause == event or event == "retire" or op.cause == "order":
                op.ready = True

    def _commits_of(self, stage):
        op = self.pipe[stage]
        return op.decision if op is not None and op.decision else ("none",)

    def _decide(self, op):
        if op is None:
            return
        t2 = op.t2
        later = [self._commits_of(4), self._commits_of(5)]
        if any(o.line == op.line and o.age < op.age for o in self.replay) or any(
                o is not None and o is not op and o.line == op.line and o.age < op.age
                and o.decision and o.decision[0] == "replay" for o in (self.pipe[4], self.pipe[5])):
            self._replay(op, "order")
            return
        # Pending line, from T2 or from an allocation in T4 or T5
        idx = t2["idx"] if t2["hit"] else None
        merging = bool(t2["merging"]) if t2["hit"] else False
        for c in later:
            if c[0] == "alloc" and c[2] == op.line:
                idx, merging = c[1], False
        if op.kind in ("read", "write") and idx is not None:
            entry = self.mshr.get(idx)
            if entry is None or merging:
                self._replay(op, "retire")
            elif entry["count"] >= SEC_MAX:
                self._replay(op, "retire")
            elif entry["no_alloc"] and op.kind == "write" and not entry["wr_reserved"]:
                self._replay(op, "retire")
            else:
                op.decision = ("append", idx, op.line)
                entry["count"] += 1
            return
        if idx is not None:
            self._replay(op, "retire")
            return
        if op.kind == "evict" and op.line not in self.cache:
            op.decision = ("hit",)
            return
        if op.line in self.cache and op.kind in ("read", "write", "wround"):
            op.decision = ("hit",)
            return
        wr_allocs = sum(1 for c in later if c[0] in ("wr", "alloc") and c[-1])
        if op.kind in ("evict", "wround") or (op.kind == "write" and op.no_alloc and not op.reserve):
            if t2["wb_free"] - wr_allocs <= 0 or t2["trk_free"] - wr_allocs <= 0:
                self._replay(op, "write")
                return
            op.decision = ("wr", op.line, True)
            return
        # Miss that fetches
        fwd = bool(t2["fwd"])
        wait_wb = bool(t2["trk_hit"])
        for c in later:
            if c[0] == "wr" and c[1] == op.line:
                fwd, wait_wb = False, True
        reserve = op.no_alloc and op.kind == "write"
        if reserve and (t2["wb_free"] - wr_allocs <= 0 or t2["trk_free"] - wr_allocs <= 0):
            self._replay(op, "write")
            return
        op.decision = ["alloc", None, op.line, fwd, t2["fwd_idx"], wait_wb, reserve]

    def _commit(self, op):
        if op is None or op.decision is None:
            return
        d = self.dut
        kind = op.decision[0]
        if kind == "replay":
            self._enqueue(op)
            return
        older_waiter = any(o.cause == "fill" and o.age < op.age for o in self.replay)
        if kind == "alloc" and (self.sig("t2_free_count") == 0 or older_waiter):
            # A freed MSHR goes to the oldest op waiting for one
            # The free count is registered, so T4 may check it again
            self._replay(op, "fill")
            self._enqueue(op)
            return
        self.history.setdefault(op.line, []).append((self.cycle, op.id, op.kind, op.decision))
        sec_op = OP_READ if op.kind == "read" else OP_WRITE
        d.sec_op.value = sec_op
        d.sec_id.value = op.id
        if kind == "hit":
            if op.kind == "evict":
                self._answer(op, RESP_OKAY, None)
                return
            if op.kind in ("write", "wround"):
                self.cache[op.line] = merge_bytes(self.cache[op.line], op.data, op.strb)
                self.ref[op.line] = self.cache[op.line]
            else:
                assert self.cache[op.line] == self.ref[op.line]
            self._answer(op, RESP_OKAY, self.ref[op.line])
            return
        if kind == "append":
            idx = op.decision[1]
            d.append.value = 1
            d.append_idx.value = idx
            self._record(op, self.mshr[idx])
            return
        if kind == "wr":
            wb, trk = self.sig("wb_idx_t4"), self.sig("trk_idx_t4")
            d.wr_alloc.value = 1
            d.wr_alloc_line.value = op.line
            d.wr_alloc_part.value = op.part
            if op.kind == "evict":
                data, strb = self.cache.pop(op.line), (1 << LINE_BYTES) - 1
                assert data == self.ref[op.line]
            else:
                data, strb = op.data, op.strb
                self.ref[op.line] = merge_bytes(self.ref[op.line], data, strb)
            self.wb_sends.append([self.cycle + 3, wb, data, strb])
            self._answer(op, RESP_OKAY, None)
            return
        # Allocation
        _, _, line, fwd, fwd_idx, wait_wb, reserve = op.decision
        idx = self.sig("alloc_idx")
        op.decision[1] = idx
        assert idx not in self.mshr, f"allocation index {idx} is in use"
        d.alloc.value = 1
        d.alloc_line.value = line
        way = self.rng.randrange(16)
        d.alloc_way.value = way
        d.alloc_no_alloc.value = int(op.no_alloc)
        d.alloc_part.value = op.part
        d.alloc_fwd.value = int(fwd)
        d.alloc_fwd_idx.value = fwd_idx
        d.alloc_wait_wb.value = int(wait_wb)
        d.alloc_wr_reserved.value = int(reserve)
        entry = {"line": line, "count": 1, "no_alloc": op.no_alloc, "wr_reserved": reserve,
                 "fail": (line in self.mem.error_lines) and not fwd, "ops": [], "alloc": self.cycle,
                 "fwd": fwd, "way": way}
        self.mshr_history.append(entry)
        if reserve:
            wb, trk = self.sig("wb_idx_t4"), self.sig("trk_idx_t4")
            d.wr_alloc.value = 1
            d.wr_alloc_line.value = line
            d.wr_alloc_part.value = op.part
            d.alloc_wr_wb_idx.value = wb
            d.alloc_wr_trk_idx.value = trk
            entry["wb"] = wb
        if fwd:
            d.fwd_pin.value = 1
            d.fwd_pin_idx.value = fwd_idx
        self.mshr[idx] = entry
        self.alloc_log[idx].append(self.cycle)
        self._record(op, entry)

    def _record(self, op, entry):
        """Reference effect of an op that joins an MSHR, in commit order."""
        entry["ops"].append(op.id)
        if entry["fail"]:
            self.expected[op.id] = (RESP_SLVERR, None)
        elif op.kind == "read":
            self.expected[op.id] = (RESP_OKAY, self.ref[op.line])
        else:
            self.ref[op.line] = merge_bytes(self.ref[op.line], op.data, op.strb)
            self.wdb[op.id] = (op.data, op.strb)
            self.expected[op.id] = (RESP_OKAY, None)

    def _answer(self, op, resp, data):
        op.answer = (resp, data)
        del self.outstanding[op.id]
        self.done_ops += 1

    def _on_retire(self, idx, line):
        entry = self.mshr.pop(idx, None)
        assert entry is not None, f"retirement of MSHR {idx} that the model does not hold"
        assert entry["line"] == line
        self.retire_log.append((self.cycle, idx))
        self._wake("retire")

    # Data unit: fill merge

    def _data_unit_a(self):
        d = self.dut
        # The entry's record is shown from the cycle after the merge start, so
        # a start in the cycle of the previous walk's last pop leaves that pop alone
        if self.merge is not None and self.merge.get("info") is None \
                and self.cycle > self.merge["start_cycle"]:
            self.merge["info"] = {
                "line": self.sig("info_line"), "no_alloc": self.sig("info_no_alloc"),
                "wr_reserved": self.sig("info_wr_reserved"), "wb": self.sig("info_wr_wb_idx"),
            }
        # Bank writes finish in the order the lists closed
        if self.done_queue and self.cycle >= self.done_queue[0][0]:
            _, resp, idx = self.done_queue.popleft()
            d.merge_done.value = 1
            d.merge_err.value = int(resp != RESP_OKAY)
            # A failed no-allocate entry retires without an invalidation
            if resp != RESP_OKAY and not self.mshr[idx]["no_alloc"]:
                self.failed_merge_log.append((self.cycle, idx))
        merge = self.merge
        closing = False
        if merge is not None and self.sig("sec_valid"):
            if self.rng.random() < self.pop_rate:
                d.sec_pop.value = 1
                op_id = self.sig("sec_out_id")
                entry = self.mshr[merge["idx"]]
                assert entry["ops"][merge["pos"]] == op_id, "list out of arrival order"
                merge["pos"] += 1
                op = self.outstanding[op_id]
                if merge["resp"] != RESP_OKAY:
                    self._check_answer(op, merge["resp"], None)
                elif op.kind == "read":
                    self._check_answer(op, RESP_OKAY, merge["data"])
                else:
                    wdata, wstrb = self.wdb.pop(op_id)
                    merge["data"] = merge_bytes(merge["data"], wdata, wstrb)
                    merge["written"] |= wstrb
                    self._check_answer(op, RESP_OKAY, None)
                if self.sig("sec_last"):
                    assert merge["pos"] == len(entry["ops"]), "list closed early"
                    closing = True
                    self._close(merge, entry)
        # At most four closed lists wait for their bank write
        if (merge is None or closing) and self.pending_fill is not None and len(self.done_queue) < 4:
            idx, resp, data = self.pending_fill
            self.pending_fill = None
            entry = self.mshr[idx]
            assert resp == (RESP_SLVERR if entry["fail"] else RESP_OKAY), "fill response"
            self.merge = {"idx": idx, "resp": resp, "data": data, "written": 0, "info": None,
                          "pos": 0, "start_cycle": self.cycle}
            d.merge_start.value = 1
            d.merge_idx.value = idx
        elif closing:
            self.merge = None
        d.fill_ready.value = int(self.pending_fill is None and self.rng.random() < self.fill_ready_rate)

    def _close(self, merge, entry):
        last_due = self.done_queue[-1][0] if self.done_queue else 0
        wait = self.rng.randint(*self.bank_wait)
        self.done_queue.append((max(self.cycle + wait, last_due + 1), merge["resp"], merge["idx"]))
        info = merge["info"]
        if info["no_alloc"]:
            if info["wr_reserved"]:
                strb = merge["written"] if merge["resp"] == RESP_OKAY else 0
                self.wb_sends.append([self.cycle + 1, info["wb"], merge["data"], strb])
        elif merge["resp"] == RESP_OKAY:
            if merge["data"] != self.ref[entry["line"]]:
                for h in self.history.get(entry["line"], []):
                    self.dut._log.error("  %s", h)
                raise AssertionError(f"fill merge of line {entry['line']:#x} differs from the model")
            self.cache[entry["line"]] = merge["data"]

    def _check_answer(self, op, resp, data):
        exp_resp, exp_data = self.expected.pop(op.id)
        assert resp == exp_resp, f"op {op.id} line {op.line:#x}: response {resp} expected {exp_resp}"
        if exp_data is not None:
            assert data == exp_data, f"op {op.id} read of line {op.line:#x} returned wrong data"
        self._answer(op, resp, data)

    def _ingress_a(self):
        d = self.dut
        if self.inval_accept_cycle is None:
            d.inval_ready.value = int(self.rng.random() < self.inval_ready_rate)
        else:
            d.inval_ready.value = int(self.inval_offer_age >= self.inval_accept_cycle - 1)
        for due in list(self.inval_done_due):
            if self.cycle >= due[0]:
                self.inval_done_due.remove(due)
                d.inval_done.value = 1
                d.inval_done_idx.value = due[1]
                self.cache.pop(self.mshr[due[1]]["line"], None)
                break

    def _wb_data_a(self):
        d = self.dut
        for send in self.wb_sends:
            if self.cycle >= send[0]:
                self.wb_sends.remove(send)
                d.wb_valid.value = 1
                d.wb_idx.value = send[1]
                d.wb_data.value = int.from_bytes(send[2], "little")
                d.wb_strb.value = send[3]
                break
