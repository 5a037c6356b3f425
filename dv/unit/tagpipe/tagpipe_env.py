"""Cycle models of the units around the tag pipe, built from the slice contract.

The handler runs at every falling edge.  It first answers the T2 lookups from
the models' state at the start of the cycle, then reads the T4 commit of the
cycle, checks it against the reference, applies it to the models, produces the
wake events and finally presents the next ingress pick.
"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tagpipe_ref import Reference, WAYS
from tagpipe_types import (ACK, CAUSES, DATA_OP, DOP_NAMES, ERR, INJECT, MEM_ALLOC, MSHR_ALLOC, OPS,
                           PART_CFG, PIPE_OP, STAT_REQ)

# Events become visible to a T4 decision three cycles after the cycle in which
# they happen (T2 lookup one cycle later, T4 two cycles after that)
EVENT_DELAY = 3
# A flipped tag write reaches the lookups five cycles after its T4: a lookup
# whose T2 is less than three cycles after the write still gets the write
# forwarded as it was meant
FLIP_DELAY = 5


def bits(value):
    return int(value)


class Env:
    def __init__(self, dut, num_sets, seed, mshr_cap=64, wb_cap=32, trk_cap=64, fill_lat=(15, 40),
                 wb_lat=(3, 20), trk_lat=(5, 40), rsp_lat=(1, 6), lock_lat=(2, 6), rsp_cap=4):
        self.dut = dut
        self.num_sets = num_sets
        self.set_w = num_sets.bit_length() - 1
        self.rng = random.Random(seed)
        self.mshr_cap = mshr_cap
        self.wb_cap = wb_cap
        self.trk_cap = trk_cap
        self.fill_lat = fill_lat
        self.wb_lat = wb_lat
        self.trk_lat = trk_lat
        self.rsp_lat = rsp_lat
        self.lock_lat = lock_lat
        self.rsp_cap = rsp_cap
        self.cycle = 0
        self.ref = Reference(num_sets)
        self.failures = []
        # ingress
        self.new_ops = deque()
        self.internal = deque()
        self.next_age = 1
        self.issued = {}
        self.committed = {}
        self.replays = Counter()
        self.commits = 0
        # MSHR table
        self.mshrs = {}
        self.ref_mshr = {}
        self.fill_errors = set()
        # memory write entries
        self.wb = {}
        self.trk = {}
        self.ref_tracked = Counter()
        # data unit
        self.locks = {}
        self.rsp_out = []
        self.ack_out = []
        self.merge_wait = 0
        # Caps on the shown response FIFO counts, as a full bank queue of the
        # data unit applies them (None: no cap)
        self.rsp_shown_cap = None
        self.ack_shown_cap = None
        # pending reference updates from events
        self.delayed = []
        self.t2_lines = deque([None] * 3, maxlen=3)
        self.err_events = []
        # Error-log ready, driven and sampled in the cycle handler
        self.err_ready = 1
        self.inject_kind = None
        self.inject_release = False
        # Injections armed one after another, each as soon as the one before
        # has flipped its write: (double, bit0, bit1)
        self.inject_queue = deque()
        # Replays and reference outcome of each operation, by age
        self.replays_by_age = Counter()
        self.expected_by_age = {}
        self.t5_line = None
        self.stat_result = None
        self.max_sec = 0
        self.trace = []
        # Cycle of the last retirement of each line, and the cycle its MSHR
        # was first ready to retire
        self.retired_at = {}
        self.retire_ready_at = {}
        # MSHR of the repair record of the last two T2 lookups, released when
        # the tag pipe writes the rebuilt way in T4
        self.repair_sel = deque([None] * 2, maxlen=2)

    # ---- setup
    async def reset(self):
        dut = self.dut
        for name in ["ingress_tagpipe_valid_i", "ingress_tagpipe_op_i", "ingress_tagpipe_replay_pop_i",
                     "mshr_tagpipe_hit_t2_i", "mshr_tagpipe_idx_t2_i", "mshr_tagpipe_no_alloc_t2_i",
                     "mshr_tagpipe_wr_reserved_t2_i", "mshr_tagpipe_merging_t2_i", "mshr_tagpipe_sec_full_t2_i",
                     "mshr_tagpipe_sec_count_t2_i", "mshr_tagpipe_pending_ways_t2_i",
                     "mshr_tagpipe_repair_t2_i", "mshr_tagpipe_repair_info_t2_i", "mshr_tagpipe_alloc_idx_t4_i",
                     "mem_tagpipe_wb_hit_t2_i",
                     "mem_tagpipe_wb_fwd_t2_i", "mem_tagpipe_wb_fwd_idx_t2_i", "mem_tagpipe_trk_hit_t2_i",
                     "mem_tagpipe_wb_idx_t4_i", "mem_tagpipe_trk_idx_t4_i", "data_tagpipe_locked_ways_t2_i",
                     "data_tagpipe_merge_wait_i", "mshr_tagpipe_retire_i", "mshr_tagpipe_retire_idx_i",
                     "mshr_tagpipe_retire_line_i", "mem_tagpipe_fill_i", "mem_tagpipe_fill_err_i",
                     "mem_tagpipe_wb_freed_i",
                     "mem_tagpipe_trk_freed_i", "mem_tagpipe_trk_freed_line_i", "data_tagpipe_rmw_done_i",
                     "data_tagpipe_rmw_done_set_i", "data_tagpipe_rsp_freed_i", "data_tagpipe_merge_done_i",
                     "data_tagpipe_merge_done_idx_i", "data_tagpipe_merge_err_i", "maint_tagpipe_pwr_down_i",
                     "maint_tagpipe_way_init_i", "csr_part_wr_i", "csr_part_wr_idx_i", "csr_part_wr_cfg_i",
                     "csr_inject_i", "csr_inject_cfg_i", "csr_stat_req_i", "csr_stat_req_info_i"]:
            getattr(dut, name).value = 0
        dut.mshr_tagpipe_free_count_t2_i.value = self.mshr_cap
        dut.mem_tagpipe_wb_free_count_t2_i.value = self.wb_cap
        dut.mem_tagpipe_trk_free_count_t2_i.value = self.trk_cap
        dut.data_tagpipe_rsp_free_i.value = self.rsp_cap
        dut.data_tagpipe_ack_free_i.value = self.rsp_cap
        dut.maint_tagpipe_alloc_ways_i.value = 0xFFFF
        dut.err_tagpipe_ready_i.value = 1
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        await Timer(25, unit="ns")
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        # An op offered during initialization must not be taken
        for _ in range(self.num_sets + 80):
            await FallingEdge(dut.clk_i)
            if int(dut.tagpipe_ingress_init_done_o.value):
                break
            assert not int(dut.tagpipe_ingress_admit_o.value), "admit during initialization"
        assert int(dut.tagpipe_ingress_init_done_o.value), "initialization did not end"
        cocotb.start_soon(self.run())

    # ---- stimulus helpers
    def op(self, kind, line, port=0, part=0, hint=0, full=False, io=False, stash=False, excl=False, axi_id=0,
           by_way=False, way=0, mshr=0, gap=0):
        record = dict(op=OPS[kind], line=line, port=port, io_port=int(io), axi_id=axi_id, tag=self.rng.randrange(128),
                      part=part, hint=hint, stash=int(stash), excl=int(excl), full_line=int(full),
                      wdb_idx=self.rng.randrange(32), amo_op=1 if kind == "ATOMIC" else 0, amo_dw=1, amo_offset=0,
                      by_way=int(by_way), way=way, mshr=mshr, age=0, replayed=0, gap=gap)
        self.new_ops.append(record)
        return record

    def line(self, set_, tag):
        return (tag << self.set_w) | set_

    async def write_part(self, part, mask=0xFFFF, quota=None, stash_quota=None):
        lines = self.num_sets * WAYS
        quota = lines if quota is None else quota
        stash_quota = lines if stash_quota is None else stash_quota
        await FallingEdge(self.dut.clk_i)
        self.dut.csr_part_wr_i.value = 1
        self.dut.csr_part_wr_idx_i.value = part
        self.dut.csr_part_wr_cfg_i.value = PART_CFG.pack(way_mask=mask, quota=quota, stash_quota=stash_quota)
        await FallingEdge(self.dut.clk_i)
        self.dut.csr_part_wr_i.value = 0
        cfg = self.ref.parts[part]
        cfg.mask, cfg.quota, cfg.stash_quota = mask, quota, stash_quota

    async def inject(self, double, bit0, bit1=0):
        await FallingEdge(self.dut.clk_i)
        self.dut.csr_inject_i.value = 1
        self.dut.csr_inject_cfg_i.value = INJECT.pack(tag=1, double_bit=int(double), bit0=bit0, bit1=bit1)
        self.inject_kind = "ue" if double else "ce"
        # The register block holds the request until the flip is reported
        self.inject_release = True

    async def stat(self, kind, part):
        await FallingEdge(self.dut.clk_i)
        self.stat_result = None
        self.dut.csr_stat_req_i.value = 1
        self.dut.csr_stat_req_info_i.value = STAT_REQ.pack(kind=kind, part=part)
        await FallingEdge(self.dut.clk_i)
        self.dut.csr_stat_req_i.value = 0
        for _ in range(8):
            if self.stat_result is not None:
                return self.stat_result
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("no monitor answer")

    def idle(self):
        return (not self.new_ops and not self.internal and len(self.committed) == len(self.issued)
                and not self.mshrs and not self.wb and not self.trk and not self.locks)

    async def drain(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if self.idle():
                for _ in range(8):
                    await FallingEdge(self.dut.clk_i)
                return
        missing = [a for a in self.issued if a not in self.committed]
        for age in missing[:8]:
            self.dut._log.error(f"uncommitted {self.issued[age]}")
        for entry in self.trace[-40:]:
            self.dut._log.error(f"trace {entry}")
        raise AssertionError(f"pipe did not drain: {len(self.new_ops)} waiting, {len(missing)} uncommitted, "
                             f"mshrs {len(self.mshrs)} replays {dict(self.replays)}")

    def fail(self, message):
        if len(self.failures) < 20:
            self.dut._log.error(message)
        self.failures.append(message)

    async def check_counters(self, parts=(0,)):
        for part in parts:
            occ = await self.stat(0, part)
            if occ != self.ref.occupancy(part):
                self.fail(f"occupancy of partition {part}: {occ}, reference {self.ref.occupancy(part)}")
            socc = await self.stat(1, part)
            if socc != self.ref.stash_occupancy(part):
                self.fail(f"stash occupancy of partition {part}: {socc}, reference {self.ref.stash_occupancy(part)}")

    def finish(self):
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"

    # ---- cycle handler
    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.step()
            self.cycle += 1

    def apply_delayed(self):
        keep = []
        for when, action in self.delayed:
            if when <= self.cycle:
                action()
            else:
                keep.append((when, action))
        self.delayed = keep

    def lowest_free(self, table, cap):
        for index in range(cap):
            if index not in table:
                return index
        return 0

    def answer_t2(self):
        dut = self.dut
        line = bits(dut.tagpipe_mshr_line_t2_o.value)
        set_ = line & (self.num_sets - 1)
        self.t2_lines.append(line if bits(dut.dbg_t2_valid_o.value) else None)
        hit = None
        pending = 0
        for index, entry in self.mshrs.items():
            if entry["line"] == line:
                hit = (index, entry)
            if not entry["no_alloc"] and entry["set"] == set_:
                pending |= 1 << entry["way"]
        # Repair record: the lowest pending way of those the pipe cannot correct.
        # Every named entry is held from retirement until the write of its
        # rebuilt way, and a lookup that names it again holds it anew.
        release = self.repair_sel[0]
        if bits(dut.tagpipe_mshr_repair_done_t4_o.value) and release in self.mshrs:
            self.mshrs[release]["held"] = False
        named = bits(dut.tagpipe_mshr_repair_ways_t2_o.value)
        repair = named & pending
        record = 0
        selected = None
        for entry in self.mshrs.values():
            if not entry["no_alloc"] and entry["set"] == set_ and named >> entry["way"] & 1:
                entry["held"] = True
        if repair:
            way = (repair & -repair).bit_length() - 1
            for index, entry in self.mshrs.items():
                if not entry["no_alloc"] and entry["set"] == set_ and entry["way"] == way:
                    selected = index
                    record = MSHR_ALLOC.pack(line=entry["line"], way=way, part=entry["part"],
                                             stash=entry["stash"])
        self.repair_sel.append(selected)
        dut.mshr_tagpipe_hit_t2_i.value = int(hit is not None)
        dut.mshr_tagpipe_idx_t2_i.value = hit[0] if hit else 0
        dut.mshr_tagpipe_no_alloc_t2_i.value = hit[1]["no_alloc"] if hit else 0
        dut.mshr_tagpipe_wr_reserved_t2_i.value = hit[1]["wr_reserved"] if hit else 0
        dut.mshr_tagpipe_merging_t2_i.value = int(hit[1]["merging"]) if hit else 0
        dut.mshr_tagpipe_sec_full_t2_i.value = int(hit[1]["count"] >= 8) if hit else 0
        dut.mshr_tagpipe_sec_count_t2_i.value = hit[1]["count"] if hit else 0
        dut.mshr_tagpipe_pending_ways_t2_i.value = pending
        dut.mshr_tagpipe_repair_t2_i.value = int(repair != 0)
        dut.mshr_tagpipe_repair_info_t2_i.value = record
        dut.mshr_tagpipe_free_count_t2_i.value = self.mshr_cap - len(self.mshrs)
        dut.mshr_tagpipe_alloc_idx_t4_i.value = self.lowest_free(self.mshrs, self.mshr_cap)
        mem_line = bits(dut.tagpipe_mem_line_t2_o.value)
        dut.mem_tagpipe_wb_hit_t2_i.value = int(any(e["line"] == mem_line for e in self.wb.values()))
        dut.mem_tagpipe_wb_fwd_t2_i.value = 0
        dut.mem_tagpipe_trk_hit_t2_i.value = int(any(e["line"] == mem_line for e in self.trk.values()))
        dut.mem_tagpipe_wb_free_count_t2_i.value = self.wb_cap - len(self.wb)
        dut.mem_tagpipe_trk_free_count_t2_i.value = self.trk_cap - len(self.trk)
        dut.mem_tagpipe_wb_idx_t4_i.value = self.lowest_free(self.wb, self.wb_cap)
        dut.mem_tagpipe_trk_idx_t4_i.value = self.lowest_free(self.trk, self.trk_cap)
        data_set = bits(dut.tagpipe_data_set_t2_o.value)
        locked = 0
        for (lset, lway), (visible, _) in self.locks.items():
            if lset == data_set and visible <= self.cycle:
                locked |= 1 << lway
        dut.data_tagpipe_locked_ways_t2_i.value = locked
        rsp_free = self.rsp_cap - len(self.rsp_out)
        ack_free = self.rsp_cap - len(self.ack_out)
        if self.rsp_shown_cap is not None:
            rsp_free = min(rsp_free, self.rsp_shown_cap)
        if self.ack_shown_cap is not None:
            ack_free = min(ack_free, self.ack_shown_cap)
        dut.data_tagpipe_rsp_free_i.value = rsp_free
        dut.data_tagpipe_ack_free_i.value = ack_free
        dut.data_tagpipe_merge_wait_i.value = self.merge_wait

    def check_t5(self):
        """The data operation of last cycle's commit carries the line its way holds."""
        if self.t5_line is None:
            return
        age, line = self.t5_line
        self.t5_line = None
        dut = self.dut
        if not bits(dut.tagpipe_data_valid_t5_o.value):
            self.fail(f"age {age}: no data operation in T5")
            return
        got = DATA_OP.unpack(dut.tagpipe_data_op_t5_o.value)["line"]
        if got != line:
            self.fail(f"age {age}: data operation line {got:#x}, expected {line:#x}")

    def observe_t4(self):
        dut = self.dut
        if not bits(dut.dbg_t4_valid_o.value):
            return
        op = PIPE_OP.unpack(dut.dbg_t4_op_o.value)
        age = op["age"]
        if bits(dut.dbg_t4_replay_o.value):
            cause = CAUSES[bits(dut.dbg_t4_cause_o.value)]
            self.replays[cause] += 1
            self.replays_by_age[age] += 1
            self.trace.append((self.cycle, age, op["line"], op["op"], cause))
            self.trace = self.trace[-100:]
            if op["op"] == OPS["FILL_INVAL"]:
                self.fail(f"fill invalidation replayed ({cause})")
            return
        if not bits(dut.dbg_t4_commit_o.value):
            self.fail("T4 operation neither committed nor replayed")
            return
        if age in self.committed:
            self.fail(f"age {age} committed twice")
        self.committed[age] = self.cycle
        self.commits += 1
        issued = self.issued.get(age)
        by_line = op["op"] in (OPS["READ"], OPS["WRITE"], OPS["ATOMIC"]) or (
            op["op"] in (OPS["CLEAN"], OPS["INVAL"], OPS["CLEAN_INVAL"]) and not op["by_way"])
        if by_line and issued is not None:
            for older_age, older in self.issued.items():
                if older_age < age and older_age not in self.committed and older["line"] == op["line"] and (
                        older["op"] in (OPS["READ"], OPS["WRITE"], OPS["ATOMIC"])):
                    self.fail(f"line {op['line']:#x}: age {age} committed before older age {older_age}")
        observed = self.read_outcome(op)
        set_ = op["line"] & (self.num_sets - 1)
        view = dict(mshr=self.ref_mshr, tracked={l for l, n in self.ref_tracked.items() if n > 0},
                    pending={e["way"] for e in self.ref_mshr.values() if not e["no_alloc"] and e["set"] == set_})
        expected = self.ref.commit(op, view)
        self.expected_by_age[age] = expected
        if not self.match(expected, observed):
            self.fail(f"cycle {self.cycle} age {age} op {op['op']} line {op['line']:#x}: expected {expected}, "
                      f"observed {observed}")
        if expected["stash_inc"] != observed["stash_inc"]:
            self.fail(f"cycle {self.cycle} age {age} line {op['line']:#x}: stash occupancy raised for partition "
                      f"{observed['stash_inc']}, reference {expected['stash_inc']}")
        if observed["dop"] is not None:
            if "data_line" in expected:
                self.t5_line = (age, expected["data_line"])
            else:
                self.fail(f"age {age}: the reference names no line for data operation {observed['dop']}")
        observed["monitor_set"] = expected.get("monitor_set")
        observed["monitor_clear"] = expected.get("monitor_clear")
        self.apply_commit(op, observed)

    def read_outcome(self, op):
        dut = self.dut
        out = dict(mshr_alloc=None, append=None, mem_line=None, ack=None, rsp=False, dop=None, count=None,
                   wdb_free=False)
        if bits(dut.tagpipe_mshr_alloc_t4_o.value):
            info = MSHR_ALLOC.unpack(dut.tagpipe_mshr_alloc_info_t4_o.value)
            out["mshr_alloc"] = dict(no_alloc=info["no_alloc"], way=None if info["no_alloc"] else info["way"],
                                     wr_reserved=info["wr_reserved"], wait_wb=info["wait_wb"])
            out["alloc_info"] = info
        if bits(dut.tagpipe_mshr_append_t4_o.value):
            out["append"] = bits(dut.tagpipe_mshr_append_idx_t4_o.value)
        if bits(dut.tagpipe_mem_wr_alloc_t4_o.value):
            out["mem_line"] = MEM_ALLOC.unpack(dut.tagpipe_mem_wr_alloc_info_t4_o.value)["line"]
        if bits(dut.tagpipe_data_ack_t4_o.value):
            out["ack"] = ACK.unpack(dut.tagpipe_data_ack_info_t4_o.value)["resp"]
        out["rsp"] = bool(bits(dut.tagpipe_data_rsp_reserve_t4_o.value))
        out["ack_reserve"] = bool(bits(dut.tagpipe_data_ack_reserve_t4_o.value))
        out["wdb_free"] = bool(bits(dut.tagpipe_ingress_wdb_free_o.value))
        if bits(dut.dbg_t4_data_valid_o.value):
            out["dop"] = (DOP_NAMES[bits(dut.dbg_t4_dop_o.value)], bits(dut.dbg_t4_way_o.value))
        if bits(dut.dbg_t4_count_hit_o.value):
            out["count"] = "hit"
        elif bits(dut.dbg_t4_count_miss_o.value):
            out["count"] = "miss"
        out["stash_inc"] = bits(dut.dbg_t4_stash_inc_part_o.value) if bits(dut.dbg_t4_stash_inc_o.value) else None
        return out

    @staticmethod
    def match(expected, observed):
        for key in ("mshr_alloc", "append", "mem_line", "ack", "rsp", "count", "wdb_free"):
            if expected[key] != observed[key]:
                return False
        exp_dop, obs_dop = expected["dop"], observed["dop"]
        if (exp_dop is None) != (obs_dop is None):
            return False
        if exp_dop is not None:
            if exp_dop[0] != obs_dop[0]:
                return False
            if exp_dop[1] is not None and exp_dop[1] != obs_dop[1]:
                return False
        return True

    def apply_commit(self, op, out):
        dut = self.dut
        cycle = self.cycle
        line = op["line"]
        if out["mshr_alloc"] is not None:
            index = self.lowest_free(self.mshrs, self.mshr_cap)
            if index in self.mshrs or len(self.mshrs) >= self.mshr_cap:
                self.fail("MSHR allocated with the table full")
            info = out["alloc_info"]
            entry = dict(line=line, set=line & (self.num_sets - 1), way=info["way"], no_alloc=info["no_alloc"],
                         wr_reserved=info["wr_reserved"], part=info["part"], stash=info["stash"], count=1,
                         merging=False,
                         fill_at=cycle + self.rng.randint(*self.fill_lat), error=line in self.fill_errors,
                         inval_done=False, monitor_set=out.get("monitor_set"),
                         monitor_clear=bool(out.get("monitor_clear")))
            self.mshrs[index] = entry
            self.retire_ready_at.pop(line, None)
            self.ref_mshr[line] = dict(idx=index, no_alloc=info["no_alloc"], wr_reserved=info["wr_reserved"],
                                       count=1, way=info["way"], set=entry["set"])
        if out["append"] is not None:
            index = out["append"]
            entry = self.mshrs.get(index)
            if entry is None or entry["line"] != line:
                self.fail(f"append to MSHR {index} that does not hold line {line:#x}")
            else:
                entry["count"] += 1
                entry["monitor_clear"] = entry["monitor_clear"] or bool(out.get("monitor_clear"))
                self.max_sec = max(self.max_sec, entry["count"])
                if entry["count"] > 8:
                    self.fail("secondary list overflow")
                self.ref_mshr[line]["count"] += 1
        if out["mem_line"] is not None:
            wb_index = self.lowest_free(self.wb, self.wb_cap)
            trk_index = self.lowest_free(self.trk, self.trk_cap)
            if len(self.wb) >= self.wb_cap or len(self.trk) >= self.trk_cap:
                self.fail("memory write allocated with no free entry")
            wb_free = cycle + self.rng.randint(*self.wb_lat)
            self.wb[wb_index] = dict(line=out["mem_line"], free_at=wb_free)
            self.trk[trk_index] = dict(line=out["mem_line"], free_at=wb_free + self.rng.randint(*self.trk_lat))
            self.ref_tracked[out["mem_line"]] += 1
        if out["rsp"]:
            self.rsp_out.append(cycle + self.rng.randint(*self.rsp_lat))
        if out["ack_reserve"]:
            self.ack_out.append(cycle + self.rng.randint(*self.rsp_lat))
        if len(self.rsp_out) > self.rsp_cap or len(self.ack_out) > self.rsp_cap:
            self.fail("response FIFO over-reserved")
        if out["dop"] is not None and out["dop"][0] in ("RMW", "ECC_FIX"):
            key = (line & (self.num_sets - 1), out["dop"][1])
            visible = cycle + 2
            self.locks[key] = (visible, visible + self.rng.randint(*self.lock_lat))
        if bits(dut.tagpipe_mshr_inval_done_t4_o.value):
            index = bits(dut.tagpipe_mshr_inval_idx_t4_o.value)
            if index in self.mshrs:
                self.mshrs[index]["inval_done"] = True
            else:
                self.fail(f"invalidation done for idle MSHR {index}")
        if self.inject_kind is not None and bits(dut.tagpipe_csr_inject_done_o.value):
            we = bits(dut.dbg_t4_tag_we_o.value)
            way = (we & -we).bit_length() - 1
            key, kind = (line & (self.num_sets - 1), way), self.inject_kind
            self.delayed.append((cycle + FLIP_DELAY, lambda: self.ref.tag_errors.update({key: kind})))
            self.inject_kind = None
            if self.inject_release:
                dut.csr_inject_i.value = 0
                self.inject_release = False

    def events(self):
        """Wake events of this cycle, applied to the models at its end."""
        dut = self.dut
        cycle = self.cycle
        fill = 0
        fill_err = 0
        retire = None
        dut.data_tagpipe_merge_done_i.value = 0
        for index, entry in sorted(self.mshrs.items()):
            if not entry["merging"] and entry["fill_at"] <= cycle and not fill:
                fill = 1
                fill_err = int(entry["error"])
                entry["merging"] = True
                dut.data_tagpipe_merge_done_i.value = 1
                dut.data_tagpipe_merge_done_idx_i.value = index
                dut.data_tagpipe_merge_err_i.value = int(entry["error"])
                entry["retire_at"] = cycle + self.rng.randint(1, 4)
                if entry["error"] and not entry["no_alloc"]:
                    self.internal.append(dict(op=OPS["FILL_INVAL"], line=entry["set"], port=0, io_port=0, axi_id=0,
                                              tag=0, part=0, hint=0, stash=0, excl=0, full_line=0, wdb_idx=0,
                                              amo_op=0, amo_dw=0, amo_offset=0, by_way=1, way=entry["way"],
                                              mshr=index, age=0, replayed=0, gap=0))
        for index, entry in sorted(self.mshrs.items()):
            ready = entry["merging"] and cycle >= entry["retire_at"]
            if entry["error"] and not entry["no_alloc"]:
                ready = ready and entry["inval_done"]
            if ready:
                self.retire_ready_at.setdefault(entry["line"], cycle)
            ready = ready and not entry.get("held")
            if ready and entry["line"] not in self.t2_lines and retire is None:
                retire = index
        dut.mem_tagpipe_fill_i.value = fill
        dut.mem_tagpipe_fill_err_i.value = fill_err
        dut.mshr_tagpipe_retire_i.value = int(retire is not None)
        if retire is not None:
            entry = self.mshrs.pop(retire)
            self.retired_at[entry["line"]] = cycle
            dut.mshr_tagpipe_retire_idx_i.value = retire
            dut.mshr_tagpipe_retire_line_i.value = entry["line"]
            line = entry["line"]
            self.delayed.append((cycle + EVENT_DELAY, lambda line=line: self.ref_mshr.pop(line, None)))
            if not entry["error"]:
                # A good fill makes the monitor updates of the entry, set first,
                # in the T4 slot two cycles after the retirement
                self.delayed.append((cycle + 2, lambda entry=entry: self.ref.fill_monitors(
                    entry["line"], entry["monitor_set"], entry["monitor_clear"])))
        wb_freed = [i for i, e in self.wb.items() if e["free_at"] <= cycle]
        dut.mem_tagpipe_wb_freed_i.value = int(bool(wb_freed))
        if wb_freed:
            del self.wb[wb_freed[0]]
        trk_freed = [i for i, e in self.trk.items() if e["free_at"] <= cycle and e["line"] not in
                     [w["line"] for w in self.wb.values()]]
        dut.mem_tagpipe_trk_freed_i.value = int(bool(trk_freed))
        if trk_freed:
            entry = self.trk.pop(trk_freed[0])
            dut.mem_tagpipe_trk_freed_line_i.value = entry["line"]
            line = entry["line"]

            def untrack(line=line):
                self.ref_tracked[line] -= 1
            self.delayed.append((cycle + EVENT_DELAY, untrack))
        done = [k for k, (_, release) in self.locks.items() if release <= cycle]
        dut.data_tagpipe_rmw_done_i.value = int(bool(done))
        if done:
            dut.data_tagpipe_rmw_done_set_i.value = done[0][0]
            del self.locks[done[0]]
        freed = False
        for queue in (self.rsp_out, self.ack_out):
            due = [t for t in queue if t <= cycle]
            if due:
                queue.remove(due[0])
                freed = True
        dut.data_tagpipe_rsp_freed_i.value = int(freed)

    def pick(self):
        dut = self.dut
        dut.ingress_tagpipe_replay_pop_i.value = 0
        dut.ingress_tagpipe_valid_i.value = 0
        if bits(dut.tagpipe_ingress_replay_valid_o.value):
            dut.ingress_tagpipe_replay_pop_i.value = 1
            dut.ingress_tagpipe_valid_i.value = 1
            dut.ingress_tagpipe_op_i.value = bits(dut.tagpipe_ingress_replay_op_o.value)
            return
        if self.internal:
            record = self.internal.popleft()
        elif self.new_ops and bits(dut.tagpipe_ingress_admit_o.value):
            if self.new_ops[0]["gap"] > 0:
                self.new_ops[0]["gap"] -= 1
                return
            record = self.new_ops.popleft()
        else:
            return
        record["age"] = self.next_age
        record["picked_at"] = self.cycle
        self.next_age += 1
        self.issued[record["age"]] = record
        dut.ingress_tagpipe_valid_i.value = 1
        dut.ingress_tagpipe_op_i.value = PIPE_OP.pack(**record)

    def arm_next_injection(self):
        if not self.inject_queue or self.inject_kind is not None:
            return
        double, bit0, bit1 = self.inject_queue.popleft()
        self.dut.csr_inject_i.value = 1
        self.dut.csr_inject_cfg_i.value = INJECT.pack(tag=1, double_bit=int(double), bit0=bit0, bit1=bit1)
        self.inject_kind = "ue" if double else "ce"
        self.inject_release = True

    def step(self):
        dut = self.dut
        self.apply_delayed()
        self.arm_next_injection()
        self.answer_t2()
        self.check_t5()
        self.observe_t4()
        self.events()
        self.pick()
        dut.err_tagpipe_ready_i.value = self.err_ready
        if bits(dut.tagpipe_err_valid_o.value) and self.err_ready:
            self.err_events.append(ERR.unpack(dut.tagpipe_err_o.value))
        if bits(dut.tagpipe_csr_stat_valid_o.value):
            self.stat_result = bits(dut.tagpipe_csr_stat_data_o.value)
