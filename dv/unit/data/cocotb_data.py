"""Cocotb tests of kn_data with models of the tag pipe, ingress WDB, MSHR,
memory fill path and response network, checked against the data-array model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from unit.ingress.kn_fields import (DATA_OP, ERR, FILL, INJECT, MSHR_INFO, RSP_ACK, RSP_DATA, SEC,
                                    WB_DATA, WDATA, DOP_CLEAN, DOP_READ, DOP_RMW, DOP_VICTIM,
                                    DOP_WRITE_AROUND, DOP_WRITE_FULL, OKAY, EXOKAY, SLVERR,
                                    OP_ATOMIC, OP_READ, OP_WRITE, ERR_DATA_CE, ERR_DATA_UE)
from unit.ingress.kn_fields import DOP_ECC_FIX, DOP_SCRUB
import data_model as dm
import kn_cases

SEEDS = kn_cases.load("unit_data")["seeds"]

NUM_SETS = int(os.environ.get("KN_NUM_SETS", "16"))
RSP_DEPTH = 8
CREDITS = 4
STARVE = 16
FULL = (1 << 64) - 1


class DataTb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = dm.DataArray()
        self.cycle = 0
        # tag pipe
        self.t4 = []  # ops waiting for their T4 reservation
        self.t5_next = None
        self.t5_sched = {}  # cycle -> op (slot model)
        self.ack_t4 = []
        self.issue_cycle = {}
        # ingress write-data buffer
        self.wdb = {}
        self.wdb_free_seen = []
        self.wdb_out = 0
        # mshr and memory
        self.mshr = {}  # idx -> (info, [sec])
        self.walk_idx = None
        self.fills = []
        self.merge_done = []
        self.start_cycles = []
        self.pop_cycles = []
        # response network
        self.hold_ports = set()
        self.credit_return = {}  # cycle -> (rdata mask, ack mask)
        self.rdata = []
        self.acks = []
        self.wb = []
        self.errs = []
        self.fixes = []
        self.rmw_done = []
        self.bubbles = []
        self.inject_done = 0
        self.merge_wait_cycles = 0
        self.locked_log = []
        self.t2_set = 0
        self.rsp_credit = [CREDITS] * 16
        self.ack_credit = [CREDITS] * 16
        self.held_returns = []
        self.replayed = 0
        self.t5_log = []
        # ready of the error event and correction request ports
        self.err_ready = True
        self.fix_ready = True

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ["tagpipe_data_valid_t5_i", "tagpipe_data_op_t5_i", "tagpipe_data_set_t2_i",
                     "tagpipe_data_rsp_reserve_t4_i", "tagpipe_data_ack_reserve_t4_i", "tagpipe_data_ack_t4_i",
                     "tagpipe_data_ack_info_t4_i", "ingress_data_wdb_rd_data_i", "ingress_data_fix_ready_i",
                     "mem_data_fill_valid_i", "mem_data_fill_i", "mshr_data_info_i", "mshr_data_sec_valid_i",
                     "mshr_data_sec_i", "mshr_data_sec_last_i", "dist_slice_rdata_credit_i",
                     "dist_slice_ack_credit_i", "maint_data_pwr_down_i", "csr_inject_i", "csr_inject_cfg_i",
                     "err_data_ready_i"]:
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    # -- operations -------------------------------------------------------

    def put_wdb(self, data, strb):
        idx = next(i for i in range(32) if i not in self.wdb)
        self.wdb[idx] = (data, strb)
        return idx

    def op(self, dop, set_, way, **kw):
        op = dict(dop=dop, set=set_, way=way, **kw)
        need = None
        if dop == DOP_READ:
            need = "rsp"
        elif dop == DOP_RMW and (kw.get("amo", {}).get("op", 0) or kw.get("ack_late", 0)):
            need = "ack"
        self.t4.append((op, need))
        return op

    def ack_now(self, port, idx, resp=OKAY):
        self.ack_t4.append(dict(port=port, idx=idx, resp=resp))

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    async def drain(self, limit=400):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if not self.t4 and self.t5_next is None and not self.t5_sched and not self.ack_t4 \
                    and not self.fills and self.walk_idx is None and not any(self.mshr.values()):
                break
        await self.idle(30)

    # -- the cycle loop ----------------------------------------------------

    async def loop(self):
        dut = self.dut
        rsp_free = RSP_DEPTH
        ack_free = RSP_DEPTH
        # Inputs change at the falling edge, where the registered outputs of
        # this cycle are settled; combinational outputs are sampled after that
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            c = self.cycle
            # T5 issue of the op reserved last cycle, or from the slot model
            t5 = self.t5_next if self.t5_next is not None else self.t5_sched.pop(c, None)
            self.t5_next = None
            dut.tagpipe_data_valid_t5_i.value = 1 if t5 else 0
            dut.tagpipe_data_op_t5_i.value = DATA_OP.pack(t5) if t5 else 0
            if t5:
                self.issue_cycle[id(t5)] = c
            self.t5_log.append((c, t5["dop"] if t5 else None, t5["set"] if t5 else None))
            # T4: reserve for the next op when the unit shows room
            rsp_free = int(dut.data_tagpipe_rsp_free_o.value)
            ack_free = int(dut.data_tagpipe_ack_free_o.value)
            wait = int(dut.data_tagpipe_merge_wait_o.value)
            rsp_res = ack_res = 0
            ack_t4 = None
            slot_op = self.t5_sched.get(c + 1)
            if slot_op is not None:
                # a slot-model read replays when T4 finds no response entry
                need = {DOP_READ: "rsp", DOP_RMW: "ack"}.get(slot_op["dop"])
                if need is not None:
                    if not wait and (rsp_free if need == "rsp" else ack_free) > 0:
                        rsp_res = int(need == "rsp")
                        ack_res = int(need == "ack")
                    else:
                        del self.t5_sched[c + 1]
                        self.replayed += 1
                        if slot_op.get("wdb_idx") is not None and slot_op["dop"] == DOP_RMW:
                            del self.wdb[slot_op["wdb_idx"]]
            elif self.ack_t4 and ack_free > 0 and not wait:
                ack_t4 = self.ack_t4.pop(0)
                ack_res = 1
            elif self.t4:
                op, need = self.t4[0]
                if need is None or (not wait and (rsp_free if need == "rsp" else ack_free) > 0):
                    self.t4.pop(0)
                    self.t5_next = op
                    rsp_res = int(need == "rsp")
                    ack_res = int(need == "ack")
            dut.tagpipe_data_rsp_reserve_t4_i.value = rsp_res
            dut.tagpipe_data_ack_reserve_t4_i.value = ack_res
            dut.tagpipe_data_ack_t4_i.value = 1 if ack_t4 else 0
            dut.tagpipe_data_ack_info_t4_i.value = RSP_ACK.pack(ack_t4) if ack_t4 else 0
            dut.tagpipe_data_set_t2_i.value = self.t2_set
            # WDB read data
            dut.ingress_data_wdb_rd_data_i.value = self.wdb_out
            # MSHR list of the entry named at the last start
            if self.walk_idx is not None:
                info, secs = self.mshr[self.walk_idx]
                dut.mshr_data_info_i.value = MSHR_INFO.pack(info)
                dut.mshr_data_sec_valid_i.value = 1 if secs else 0
                dut.mshr_data_sec_i.value = SEC.pack(secs[0]) if secs else 0
                dut.mshr_data_sec_last_i.value = 1 if len(secs) == 1 else 0
            else:
                dut.mshr_data_sec_valid_i.value = 0
                dut.mshr_data_sec_last_i.value = 0
            # fills
            if self.fills:
                dut.mem_data_fill_valid_i.value = 1
                dut.mem_data_fill_i.value = FILL.pack(self.fills[0])
            else:
                dut.mem_data_fill_valid_i.value = 0
            # credits
            rmask, amask = self.credit_return.pop(c, (0, 0))
            dut.dist_slice_rdata_credit_i.value = rmask
            dut.dist_slice_ack_credit_i.value = amask
            for p in range(16):
                self.rsp_credit[p] += (rmask >> p) & 1
                self.ack_credit[p] += (amask >> p) & 1
            dut.err_data_ready_i.value = int(self.err_ready)
            dut.ingress_data_fix_ready_i.value = int(self.fix_ready)
            err_taken = self.err_ready
            fix_taken = self.fix_ready

            await ReadOnly()
            # WDB port
            if int(dut.data_ingress_wdb_rd_o.value):
                idx = int(dut.data_ingress_wdb_rd_idx_o.value)
                assert idx in self.wdb, f"WDB line {idx} read but not allocated"
                data, strb = self.wdb[idx]
                self.wdb_out = WDATA.pack(data=data, strb=strb)
            if int(dut.data_ingress_wdb_free_o.value):
                idx = int(dut.data_ingress_wdb_free_idx_o.value)
                assert idx in self.wdb, f"WDB line {idx} freed twice"
                del self.wdb[idx]
                self.wdb_free_seen.append(idx)
            # merge walk
            if int(dut.data_mshr_sec_pop_o.value):
                self.mshr[self.walk_idx][1].pop(0)
                self.pop_cycles.append(c)
            if int(dut.data_mshr_merge_start_o.value):
                assert int(dut.data_mem_fill_ready_o.value)
                self.walk_idx = int(dut.data_mshr_merge_idx_o.value)
                self.start_cycles.append(c)
            if int(dut.data_mem_fill_ready_o.value):
                assert self.fills
                self.fills.pop(0)
            if int(dut.data_mshr_merge_done_o.value):
                idx = int(dut.data_mshr_merge_done_idx_o.value)
                self.merge_done.append((c, idx, int(dut.data_mshr_merge_err_o.value)))
                assert not self.mshr[idx][1], f"MSHR {idx} done with elements left"
                del self.mshr[idx]
                if self.walk_idx == idx:
                    self.walk_idx = None
            self.merge_wait_cycles += int(dut.data_tagpipe_merge_wait_o.value)
            # outputs
            if int(dut.slice_dist_rdata_valid_o.value):
                rsp = RSP_DATA.unpack(dut.slice_dist_rdata_o.value)
                self.rsp_credit[rsp["port"]] -= 1
                assert self.rsp_credit[rsp["port"]] >= 0, "response sent without a credit"
                self.rdata.append((c, rsp))
                self._return(c, rsp["port"], 0)
            if int(dut.slice_dist_ack_valid_o.value):
                ack = RSP_ACK.unpack(dut.slice_dist_ack_o.value)
                self.ack_credit[ack["port"]] -= 1
                assert self.ack_credit[ack["port"]] >= 0, "acknowledgement sent without a credit"
                self.acks.append((c, ack))
                self._return(c, ack["port"], 1)
            if int(dut.data_mem_wb_valid_o.value):
                self.wb.append((c, WB_DATA.unpack(dut.data_mem_wb_o.value)))
            if int(dut.data_err_valid_o.value) and err_taken:
                self.errs.append((c, ERR.unpack(dut.data_err_o.value)))
            if int(dut.data_ingress_fix_valid_o.value) and fix_taken:
                self.fixes.append((int(dut.data_ingress_fix_set_o.value), int(dut.data_ingress_fix_way_o.value)))
            if int(dut.data_tagpipe_rmw_done_o.value):
                self.rmw_done.append((c, int(dut.data_tagpipe_rmw_done_set_o.value)))
            if int(dut.data_ingress_bubble_req_o.value):
                self.bubbles.append(c)
            if int(dut.data_csr_inject_done_o.value):
                self.inject_done += 1
            self.locked_log.append((c, int(dut.data_tagpipe_locked_ways_t2_o.value)))

    def _return(self, c, port, lane):
        if port in self.hold_ports:
            self.held_returns.append((port, lane))
            return
        r, a = self.credit_return.get(c + 3, (0, 0))
        if lane == 0:
            r |= 1 << port
        else:
            a |= 1 << port
        self.credit_return[c + 3] = (r, a)

    def release(self, port):
        self.hold_ports.discard(port)
        base = self.cycle + 2
        for k, (p, lane) in enumerate([x for x in self.held_returns if x[0] == port]):
            r, a = self.credit_return.get(base + k, (0, 0))
            if lane == 0:
                r |= 1 << p
            else:
                a |= 1 << p
            self.credit_return[base + k] = (r, a)
        self.held_returns = [x for x in self.held_returns if x[0] != port]

    async def inject(self, bit0, bit1=None):
        """Request a flip as the CSR does: held until the done pulse is seen."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.csr_inject_i.value = 1
        dut.csr_inject_cfg_i.value = INJECT.pack(tag=0, double_bit=int(bit1 is not None), bit0=bit0,
                                                 bit1=bit1 or 0)
        cocotb.start_soon(self._inject_release())
        await RisingEdge(dut.clk_i)
        self.model.inject = [bit0] + ([bit1] if bit1 is not None else [])

    async def inject_held(self, bit0, bit1=None):
        await self.inject(bit0, bit1)

    async def _inject_release(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.data_csr_inject_done_o.value):
                break
        await RisingEdge(dut.clk_i)
        dut.csr_inject_i.value = 0

    # -- helpers of the tests ---------------------------------------------

    def write_full(self, set_, way, data):
        self.model.write_full(set_, way, data)
        idx = self.put_wdb(data, FULL)
        self.op(DOP_WRITE_FULL, set_, way, wdb_idx=idx)

    def read(self, set_, way, tag, port=1, excl_ok=0):
        return self.op(DOP_READ, set_, way, port=port, tag=tag, excl_ok=excl_ok)

    def find_rsp(self, port, slot):
        got = [r for _, r in self.rdata if r["port"] == port and r["slot"] == slot]
        assert len(got) == 1, f"{len(got)} responses for port {port} slot {slot}"
        return got[0]

    def find_ack(self, port, idx):
        got = [a for _, a in self.acks if a["port"] == port and a["idx"] == idx]
        assert len(got) == 1, f"{len(got)} acknowledgements for port {port} entry {idx}"
        return got[0]


def rows(rng, count):
    chosen = set()
    while len(chosen) < count:
        chosen.add((rng.randrange(NUM_SETS), rng.randrange(16)))
    return list(chosen)


@cocotb.test()
async def test_hits(dut):
    """Full-line writes then read hits across banks and ways; the read hit
    answers four cycles after its T5 issue."""
    tb = DataTb(dut, SEEDS["test_hits"])
    await tb.start()
    where = rows(tb.rng, 24)
    for s, w in where:
        tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    for k, (s, w) in enumerate(where):
        tb.read(s, w, tag=k, excl_ok=int(k % 5 == 0))
    await tb.drain()
    for k, (s, w) in enumerate(where):
        rsp = tb.find_rsp(1, k)
        data, err, _, _ = tb.model.read(s, w)
        assert rsp["data"] == data, f"row {s}/{w} data"
        assert rsp["resp"] == (EXOKAY if k % 5 == 0 else OKAY)
    assert not tb.errs and not tb.fixes
    # unloaded latency
    await tb.idle(10)
    op = tb.read(where[0][0], where[0][1], tag=100)
    await tb.idle(12)
    issue = tb.issue_cycle[id(op)]
    cycle = next(c for c, r in tb.rdata if r["slot"] == 100)
    assert cycle - issue == 4, f"read hit answered {cycle - issue} cycles after T5"
    dut._log.info("unloaded read hit: T5 in cycle %d, response flit valid in cycle %d", issue, cycle)


@cocotb.test()
async def test_partial_writes(dut):
    """Partial write hits merge their bytes and are acknowledged after the
    ECC check; full-line overwrites follow in order."""
    tb = DataTb(dut, SEEDS["test_partial_writes"])
    await tb.start()
    where = rows(tb.rng, 12)
    for s, w in where:
        tb.write_full(s, w, tb.rng.getrandbits(512))
    for k in range(60):
        s, w = tb.rng.choice(where)
        data = tb.rng.getrandbits(512)
        strb = tb.rng.getrandbits(64) & tb.rng.getrandbits(64)
        err = tb.model.partial(s, w, data, strb)
        assert not err
        idx = tb.put_wdb(data, strb)
        tb.op(DOP_RMW, s, w, port=2, tag=k, wdb_idx=idx, ack_late=1, excl_ok=int(k % 7 == 0))
        if k % 9 == 0:
            tb.read(s, w, tag=k, port=3)
        await tb.idle(tb.rng.choice([0, 0, 1, 3]))
        while len(tb.wdb) > 24:
            await tb.idle(1)
    await tb.drain()
    for k in range(60):
        ack = tb.find_ack(2, k)
        assert ack["resp"] == (EXOKAY if k % 7 == 0 else OKAY) and ack["amo_data"] == 0
    for k, (s, w) in enumerate(where):
        tb.read(s, w, tag=64 + k)
    await tb.drain()
    for k, (s, w) in enumerate(where):
        assert tb.find_rsp(1, 64 + k)["data"] == tb.model.read(s, w)[0], f"row {s}/{w}"
    assert not tb.wdb, "WDB lines not released"
    assert len(tb.rmw_done) == 60


def amo_cases(rng):
    edges32 = [0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF]
    edges64 = [0, 1, (1 << 63) - 1, 1 << 63, (1 << 64) - 1]
    for op in range(1, 11):
        for dw in (0, 1):
            for k in range(4):
                bits = 64 if dw else 32
                edges = edges64 if dw else edges32
                old = rng.choice(edges) if k < 2 else rng.getrandbits(bits)
                operand = rng.choice(edges) if k % 2 else rng.getrandbits(bits)
                yield op, dw, old, operand, k


@cocotb.test()
async def test_atomics(dut):
    """Every atomic at 32 and 64 bits on a hit: old value returned, new value
    stored, CAS with match and mismatch."""
    tb = DataTb(dut, SEEDS["test_atomics"])
    await tb.start()
    n = 0
    for op, dw, old, operand, k in amo_cases(tb.rng):
        s, w = tb.rng.randrange(NUM_SETS), tb.rng.randrange(16)
        nbytes = 8 if dw else 4
        size = 2 * nbytes if op == dm.CAS else nbytes
        offset = tb.rng.randrange(64 // size) * size
        line = tb.rng.getrandbits(512)
        line = (line & ~(((1 << (8 * nbytes)) - 1) << (8 * offset))) | (old << (8 * offset))
        tb.write_full(s, w, line)
        wdata = tb.rng.getrandbits(512)
        if op == dm.CAS:
            compare = old if k % 2 == 0 else old ^ 1
            wdata = (wdata & ~(((1 << (8 * nbytes)) - 1) << (8 * offset))) | (compare << (8 * offset))
        else:
            wdata = (wdata & ~(((1 << (8 * nbytes)) - 1) << (8 * offset))) | (operand << (8 * offset))
        err, expect_old = tb.model.atomic(s, w, op, dw, offset, wdata)
        assert not err and expect_old == old
        idx = tb.put_wdb(wdata, tb.rng.getrandbits(64))
        tb.op(DOP_RMW, s, w, port=4, tag=n % 64, wdb_idx=idx, amo=dict(op=op, dw=dw, offset=offset))
        tb.read(s, w, tag=n % 128, port=5)
        await tb.drain()
        ack = tb.find_ack(4, n % 64)
        assert ack["resp"] == OKAY and ack["amo_data"] == expect_old, f"op {op} dw {dw} old value"
        rsp = tb.find_rsp(5, n % 128)
        assert rsp["data"] == tb.model.read(s, w)[0], f"op {op} dw {dw} off {offset}: stored value"
        tb.acks.clear()
        tb.rdata.clear()
        n += 1
    dut._log.info("%d atomic cases checked", n)


@cocotb.test()
async def test_rmw_lock_victim(dut):
    """A partial write hit followed at once by a victim read of the same row:
    the victim copy carries the write (design review 3). The row shows as
    locked in T2 until the RMW write is done."""
    tb = DataTb(dut, SEEDS["test_rmw_lock_victim"])
    await tb.start()
    s, w = 6, 9
    tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    tb.t2_set = s
    data = tb.rng.getrandbits(512)
    strb = 0x00FF00000000F00F
    tb.model.partial(s, w, data, strb)
    idx = tb.put_wdb(data, strb)
    rmw = tb.op(DOP_RMW, s, w, port=2, tag=1, wdb_idx=idx, ack_late=1)
    vic = tb.op(DOP_VICTIM, s, w, wb_idx=7)
    rd = tb.read(s, w, tag=3)
    await tb.drain()
    expect, estrb = tb.model.victim(s, w)
    (_, wb), = tb.wb
    assert wb["wb_idx"] == 7 and wb["data"] == expect and wb["strb"] == estrb, "victim copy missed the RMW"
    assert tb.find_rsp(1, 3)["data"] == expect
    t5 = tb.issue_cycle[id(rmw)]
    locked = [c for c, ways in tb.locked_log if (ways >> w) & 1]
    assert locked and min(locked) <= t5 and max(locked) >= t5 + 4, f"lock seen in {locked}, T5 {t5}"
    (done_cycle, done_set), = tb.rmw_done
    assert done_set == s and max(locked) <= done_cycle
    assert tb.issue_cycle[id(vic)] == t5 + 1
    assert tb.find_ack(2, 1)["resp"] == OKAY
    assert rd


@cocotb.test()
async def test_ecc(dut):
    """Injected single errors in data and check bits are corrected and
    reported with a correction request; double errors give SLVERR and an
    event; a partial write into a double-error granule stores its bytes and
    answers SLVERR; a victim read clears that granule's strobes; a covering
    write heals it."""
    tb = DataTb(dut, SEEDS["test_ecc"])
    await tb.start()
    tag = 0
    for g in range(8):
        for bit in (g * 64 + tb.rng.randrange(64), 512 + 8 * g + tb.rng.randrange(8)):
            s, w = tb.rng.randrange(NUM_SETS), tb.rng.randrange(16)
            await tb.inject(bit)
            tb.write_full(s, w, tb.rng.getrandbits(512))
            await tb.drain()
            tb.errs.clear()
            tb.fixes.clear()
            tb.read(s, w, tag=tag)
            await tb.drain()
            rsp = tb.find_rsp(1, tag)
            data, err, single, double = tb.model.read(s, w)
            assert single and not double and rsp["resp"] == OKAY and rsp["data"] == data, f"bit {bit}"
            (_, ev), = tb.errs
            assert ev["kind"] == ERR_DATA_CE and ev["set"] == s and ev["way"] == w
            assert tb.fixes == [(s, w)]
            tag += 1
    assert tb.inject_done == 16
    # double errors per granule
    for g in range(8):
        s, w = 4 * (g % 4) + 1, g
        b0 = g * 64 + 3
        await tb.inject(b0, b0 + 17)
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        tb.errs.clear()
        tb.read(s, w, tag=tag)
        await tb.drain()
        rsp = tb.find_rsp(1, tag)
        data, err, single, double = tb.model.read(s, w)
        assert double and rsp["resp"] == SLVERR and rsp["data"] == data
        assert [e["kind"] for _, e in tb.errs] == [ERR_DATA_UE]
        tag += 1
        # victim copy with that granule's strobes cleared
        tb.op(DOP_VICTIM, s, w, wb_idx=g)
        await tb.drain()
        edata, estrb = tb.model.victim(s, w)
        wb = tb.wb[-1][1]
        assert wb["strb"] == estrb and wb["data"] & estrb_mask(estrb) == edata & estrb_mask(estrb)
        assert (wb["strb"] >> (8 * g)) & 0xFF == 0
        # partial write into the granule: SLVERR, bytes kept, still failing
        pdata = tb.rng.getrandbits(512)
        pstrb = 0x3C << (8 * g)
        assert tb.model.partial(s, w, pdata, pstrb)
        tb.op(DOP_RMW, s, w, port=2, tag=g, wdb_idx=tb.put_wdb(pdata, pstrb), ack_late=1)
        tb.read(s, w, tag=tag)
        await tb.drain()
        assert tb.find_ack(2, g)["resp"] == SLVERR
        rsp = tb.find_rsp(1, tag)
        data, err, _, double = tb.model.read(s, w)
        assert err and rsp["resp"] == SLVERR and rsp["data"] == data, "partial write into a double error"
        tag += 1
        # a write covering the granule heals it
        hdata = tb.rng.getrandbits(512)
        hstrb = 0xFF << (8 * g)
        assert not tb.model.partial(s, w, hdata, hstrb)
        tb.op(DOP_RMW, s, w, port=2, tag=8 + g, wdb_idx=tb.put_wdb(hdata, hstrb), ack_late=1)
        tb.read(s, w, tag=tag)
        await tb.drain()
        assert tb.find_ack(2, 8 + g)["resp"] == OKAY
        rsp = tb.find_rsp(1, tag)
        assert rsp["resp"] == OKAY and rsp["data"] == tb.model.read(s, w)[0]
        tag += 1
    # an atomic on a double-error granule: SLVERR, old value 0
    s, w = 3, 3
    await tb.inject(5 * 64 + 1, 5 * 64 + 2)
    tb.write_full(s, w, tb.rng.getrandbits(512))
    wdata = tb.rng.getrandbits(512)
    err, old = tb.model.atomic(s, w, dm.ADD, 1, 40, wdata)
    tb.op(DOP_RMW, s, w, port=4, tag=1, wdb_idx=tb.put_wdb(wdata, FULL), amo=dict(op=dm.ADD, dw=1, offset=40))
    await tb.drain()
    ack = tb.find_ack(4, 1)
    assert err and ack["resp"] == SLVERR and ack["amo_data"] == 0



@cocotb.test()
async def test_heal_then_clean(dut):
    """A partial write covering a double-error granule heals it, so a later
    clean or victim read of the line carries every strobe, also when it
    follows the healing write at once."""
    tb = DataTb(dut, SEEDS["test_heal_then_clean"])
    await tb.start()
    for case, (s, w, g) in enumerate([(5, 2, 2), (10, 7, 0), (3, 12, 7)]):
        await tb.inject(g * 64 + 5, g * 64 + 40)
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        tb.read(s, w, tag=3 * case)
        await tb.drain()
        assert tb.find_rsp(1, 3 * case)["resp"] == SLVERR
        # partial write into the granule keeps it failing
        pdata = tb.rng.getrandbits(512)
        pstrb = 0x0F << (8 * g)
        assert tb.model.partial(s, w, pdata, pstrb)
        tb.op(DOP_RMW, s, w, port=2, tag=2 * case, wdb_idx=tb.put_wdb(pdata, pstrb), ack_late=1)
        await tb.drain()
        assert tb.find_ack(2, 2 * case)["resp"] == SLVERR
        # covering write, then a clean right behind it
        hdata = tb.rng.getrandbits(512)
        hstrb = 0xFF << (8 * g)
        assert not tb.model.partial(s, w, hdata, hstrb)
        tb.op(DOP_RMW, s, w, port=2, tag=2 * case + 1, wdb_idx=tb.put_wdb(hdata, hstrb), ack_late=1)
        tb.op(DOP_CLEAN, s, w, wb_idx=2 * case, victim=1)
        await tb.drain()
        assert tb.find_ack(2, 2 * case + 1)["resp"] == OKAY
        edata, estrb = tb.model.victim(s, w)
        assert estrb == FULL
        wb = tb.wb[-1][1]
        assert wb["wb_idx"] == 2 * case and wb["strb"] == estrb and wb["data"] == edata, "clean after heal"
        # a read and a victim read later on
        tb.read(s, w, tag=3 * case + 1)
        await tb.drain()
        rsp = tb.find_rsp(1, 3 * case + 1)
        assert rsp["resp"] == OKAY and rsp["data"] == tb.model.read(s, w)[0]
        tb.op(DOP_VICTIM, s, w, wb_idx=2 * case + 1)
        await tb.drain()
        wb = tb.wb[-1][1]
        assert wb["wb_idx"] == 2 * case + 1 and wb["strb"] == estrb and wb["data"] == edata, "victim after heal"


@cocotb.test()
async def test_inject_held_once(dut):
    """A flip requested by a held CSR request goes into exactly one row
    write, even when more writes follow before the request drops."""
    tb = DataTb(dut, SEEDS["test_inject_held_once"])
    await tb.start()
    for case, (g, bits) in enumerate([(2, (2 * 64 + 7, 2 * 64 + 30)), (5, (5 * 64 + 11,))]):
        first, second, third = (4 * case + 1, 3), (4 * case + 2, 4), (4 * case + 3, 5)
        tb.write_full(*third, tb.rng.getrandbits(512))
        await tb.drain()
        await tb.inject_held(*bits)
        tb.write_full(*first, tb.rng.getrandbits(512))
        tb.write_full(*second, tb.rng.getrandbits(512))
        pdata, pstrb = tb.rng.getrandbits(512), 0xFF << 8
        tb.model.partial(*third, pdata, pstrb)
        tb.op(DOP_RMW, *third, port=2, tag=case, wdb_idx=tb.put_wdb(pdata, pstrb), ack_late=1)
        await tb.drain()
        assert int(dut.csr_inject_i.value) == 0
        assert tb.inject_done == case + 1, f"{tb.inject_done} flips applied"
        tb.errs.clear()
        for k, (s, w) in enumerate((first, second, third)):
            tb.read(s, w, tag=3 * case + k)
        await tb.drain()
        for k, (s, w) in enumerate((first, second, third)):
            data, err, single, double = tb.model.read(s, w)
            rsp = tb.find_rsp(1, 3 * case + k)
            assert rsp["resp"] == (SLVERR if err else OKAY) and rsp["data"] == data, f"row {s}/{w}"
            assert tb.model.failing_granules(s, w) == (([], []) if k else
                                                       (([g], []) if len(bits) == 1 else ([], [g])))
        assert len(tb.errs) == 1 and tb.errs[0][1]["set"] == first[0], f"events {tb.errs}"

def estrb_mask(strb):
    return sum(0xFF << (8 * b) for b in range(64) if (strb >> b) & 1)


def make_secs(tb, count, port=6, base_tag=0, kinds=None):
    secs = []
    for k in range(count):
        kind = kinds[k] if kinds else tb.rng.choice(["r", "w", "a"])
        if kind == "r":
            secs.append(dict(op=OP_READ, port=port, tag=base_tag + k, excl=int(k == 3)))
        elif kind == "w":
            data, strb = tb.rng.getrandbits(512), tb.rng.getrandbits(64)
            secs.append(dict(op=OP_WRITE, port=port, tag=base_tag + k, has_wdb=1, wdb_idx=tb.put_wdb(data, strb),
                             excl=int(k == 5)))
        else:
            op = tb.rng.randrange(1, 11)
            dw = tb.rng.randrange(2)
            size = (8 if dw else 4) * (2 if op == dm.CAS else 1)
            offset = tb.rng.randrange(64 // size) * size
            data = tb.rng.getrandbits(512)
            secs.append(dict(op=OP_ATOMIC, port=port, tag=base_tag + k, has_wdb=1,
                             wdb_idx=tb.put_wdb(data, tb.rng.getrandbits(64)),
                             amo=dict(op=op, dw=dw, offset=offset)))
    return secs


def expect_merge(tb, fill_data, secs):
    """Responses of a walk from the list and the fill line, in list order."""
    line = fill_data
    strb_acc = 0
    rsp, ack = {}, {}
    for sec in secs:
        if sec["op"] == OP_READ:
            rsp[sec["tag"]] = (line, EXOKAY if sec["excl"] else OKAY)
        elif sec["op"] == OP_WRITE:
            data, strb = tb.wdb[sec["wdb_idx"]]
            line = dm.merge_bytes(line, data, strb)
            strb_acc |= strb
            ack[sec["tag"]] = (EXOKAY if sec["excl"] else OKAY, 0)
        else:
            data, _ = tb.wdb[sec["wdb_idx"]]
            a = sec["amo"]
            line, old, strb = dm.apply_amo(line, a["op"], a["dw"], a["offset"], data)
            strb_acc |= strb
            ack[sec["tag"]] = (OKAY, old)
    return line, strb_acc, rsp, ack


@cocotb.test()
async def test_fill_merge(dut):
    """Fills whose lists hold 8 mixed secondaries: reads see the line merged so
    far, writes and atomics are acknowledged with the fill's response and old
    value, the merged line lands in the bank; back-to-back fills overlap their
    walks; a no-allocate entry sends its merged bytes to its write-back entry."""
    tb = DataTb(dut, SEEDS["test_fill_merge"])
    await tb.start()
    fills = []
    for m in range(3):
        s, w = tb.rng.randrange(NUM_SETS), m
        secs = make_secs(tb, 8, port=6 + (m % 2), base_tag=8 * m)
        fill_data = tb.rng.getrandbits(512)
        line, strb, rsp, ack = expect_merge(tb, fill_data, secs)
        tb.mshr[10 + m] = (dict(line=(0x55 << 10) | s, way=w, no_alloc=0), secs)
        fills.append((10 + m, s, w, line, rsp, ack, 6 + (m % 2)))
        tb.fills.append(dict(mshr=10 + m, resp=OKAY, data=fill_data))
    # single-element fills back to back
    for m in range(8):
        s, w = m + 4, 12
        secs = make_secs(tb, 1, port=8, base_tag=m, kinds=["r"])
        fill_data = tb.rng.getrandbits(512)
        line, strb, rsp, ack = expect_merge(tb, fill_data, secs)
        tb.mshr[30 + m] = (dict(line=s, way=w), secs)
        fills.append((30 + m, s, w, line, rsp, ack, 8))
        tb.fills.append(dict(mshr=30 + m, resp=OKAY, data=fill_data))
    # no-allocate entry with a reserved write-back entry
    secs = make_secs(tb, 5, port=9, kinds=["w", "r", "a", "w", "r"])
    fill_data = tb.rng.getrandbits(512)
    na_line, na_strb, na_rsp, na_ack = expect_merge(tb, fill_data, secs)
    tb.mshr[50] = (dict(line=7, way=0, no_alloc=1, wr_reserved=1, wr_wb_idx=21), secs)
    tb.fills.append(dict(mshr=50, resp=OKAY, data=fill_data))
    await tb.drain(800)
    order = [idx for _, idx, _ in tb.merge_done]
    assert order == [f[0] for f in fills] + [50], f"done order {order}"
    assert all(err == 0 for _, _, err in tb.merge_done)
    for idx, s, w, line, rsp, ack, port in fills:
        for tag, (data, resp) in rsp.items():
            got = tb.find_rsp(port, tag)
            assert got["data"] == data and got["resp"] == resp, f"MSHR {idx} read {tag}"
        for tag, (resp, old) in ack.items():
            got = tb.find_ack(port, tag)
            assert got["resp"] == resp and got["amo_data"] == old, f"MSHR {idx} ack {tag}"
        tb.model.write_full(s, w, line)
    for tag, (data, resp) in na_rsp.items():
        assert tb.find_rsp(9, tag)["data"] == data
    for tag, (resp, old) in na_ack.items():
        assert tb.find_ack(9, tag)["amo_data"] == old
    (_, wb), = [x for x in tb.wb if x[1]["wb_idx"] == 21]
    assert wb["strb"] == na_strb and wb["data"] & estrb_mask(na_strb) == na_line & estrb_mask(na_strb)
    # overlapped walks: single-element fills start one per cycle
    starts = tb.start_cycles[3:11]
    assert max(b - a for a, b in zip(starts, starts[1:])) <= 2, f"walk starts {starts}"
    assert not tb.wdb, "WDB lines of merged writes not released"
    # bank contents
    for k, (idx, s, w, *_rest) in enumerate(fills):
        tb.read(s, w, tag=k, port=1)
    await tb.drain()
    for k, (idx, s, w, line, *_rest) in enumerate(fills):
        rsp = tb.find_rsp(1, k)
        assert rsp["data"] == tb.model.read(s, w)[0] and rsp["resp"] == OKAY, f"MSHR {idx} bank line"


@cocotb.test()
async def test_fill_error(dut):
    """A fill with SLVERR: every requester gets SLVERR, writes are dropped and
    their WDB lines freed, the bank keeps its line, merge_err with done."""
    tb = DataTb(dut, SEEDS["test_fill_error"])
    await tb.start()
    s, w = 9, 4
    old = tb.rng.getrandbits(512)
    tb.write_full(s, w, old)
    await tb.drain()
    secs = make_secs(tb, 8, port=3, kinds=["r", "w", "a", "r", "w", "a", "w", "r"])
    tb.mshr[2] = (dict(line=s, way=w), secs)
    tb.fills.append(dict(mshr=2, resp=SLVERR, data=tb.rng.getrandbits(512)))
    await tb.drain()
    assert tb.merge_done[-1][1:] == (2, 1)
    for sec in secs:
        if sec["op"] == OP_READ:
            assert tb.find_rsp(3, sec["tag"])["resp"] == SLVERR
        else:
            ack = tb.find_ack(3, sec["tag"])
            assert ack["resp"] == SLVERR and ack["amo_data"] == 0
    assert not tb.wdb
    tb.read(s, w, tag=99)
    await tb.drain()
    assert tb.find_rsp(1, 99)["data"] == old


@cocotb.test()
async def test_rsp_full_merge_wait(dut):
    """With the network holding a port's credits, hits fill the response FIFO;
    the merge then waits for an entry (merge_wait) and nothing is lost."""
    tb = DataTb(dut, SEEDS["test_rsp_full_merge_wait"])
    await tb.start()
    # enough hits to fill every entry behind the held credits
    where = rows(tb.rng, RSP_DEPTH + CREDITS + 2)
    for s, w in where:
        tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    tb.hold_ports.add(1)
    for k, (s, w) in enumerate(where):
        tb.read(s, w, tag=k, port=1)
    secs = make_secs(tb, 6, port=1, base_tag=40, kinds=["r", "r", "w", "r", "a", "r"])
    fill_data = tb.rng.getrandbits(512)
    line, strb, rsp, ack = expect_merge(tb, fill_data, secs)
    tb.mshr[5] = (dict(line=2, way=2), secs)
    # the fill arrives once the hits hold every entry
    await tb.idle(len(where) + 8)
    tb.fills.append(dict(mshr=5, resp=OKAY, data=fill_data))
    await tb.idle(80)
    assert tb.merge_wait_cycles > 0, "merge never waited"
    assert len([r for _, r in tb.rdata if r["port"] == 1]) == CREDITS
    tb.release(1)
    for _ in range(6):
        await tb.idle(20)
        tb.release(1)
    await tb.drain()
    for k in range(len(where)):
        assert tb.find_rsp(1, k)["data"] == tb.model.read(*where[k])[0]
    for tag, (data, resp) in rsp.items():
        assert tb.find_rsp(1, tag)["data"] == data
    for tag, (resp, old) in ack.items():
        assert tb.find_ack(1, tag)["amo_data"] == old
    dut._log.info("merge waited %d cycles", tb.merge_wait_cycles)


@cocotb.test()
async def test_bank_flood_fill(dut):
    """One bank flooded with read hits in every pick slot while a fill for that
    bank waits: the fill asks for an empty slot and completes within the
    starvation bound (second review case 2)."""
    tb = DataTb(dut, SEEDS["test_bank_flood_fill"])
    await tb.start()
    for s in (0, 4, 8, 12):
        for w in range(4):
            tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    start = tb.cycle + 2
    total = 400
    # ingress and pipe model: a slot picked in cycle k reaches T5 in k + 5,
    # unless a bubble was requested in cycle k
    picked = 0
    fill_sent = None
    waits = []
    secs = None
    for k in range(total):
        await tb.idle(1)
        c = tb.cycle
        if c in tb.bubbles:
            continue
        s, w = 4 * (picked % 4), picked % 4
        op = dict(dop=DOP_READ, set=s, way=w, port=8 + picked % 4, tag=picked % 128)
        tb.t5_sched[c + 5] = op
        picked += 1
        if k == 50:
            secs = make_secs(tb, 1, port=2, kinds=["w"])
            tb.mshr[9] = (dict(line=8, way=9), secs)
            tb.fills.append(dict(mshr=9, resp=OKAY, data=tb.rng.getrandbits(512)))
            fill_sent = c
    await tb.drain()
    (done_cycle, idx, err), = tb.merge_done
    walk_end = tb.pop_cycles[-1] + 1
    wait = done_cycle - walk_end
    dut._log.info("flooded bank: fill line ready in cycle %d, done in %d (%d cycles); %d bubbles; "
                  "%d hits, %d replayed", walk_end, done_cycle, wait, len(tb.bubbles), picked, tb.replayed)
    assert wait > STARVE, "the bank was not flooded"
    assert tb.replayed < 10
    assert wait <= STARVE + 8, f"fill waited {wait} cycles for its bank"
    assert len(tb.rdata) == picked - tb.replayed, f"{len(tb.rdata)} responses for {picked - tb.replayed} reads"
    assert fill_sent is not None


@cocotb.test()
async def test_hit_throughput(dut):
    """Random hits offered in every pick slot: read hits alone, then a 2:1 mix
    of read hits and partial write hits (requirement targets 0.95 and 0.85
    lines per cycle at the slice)."""
    tb = DataTb(dut, SEEDS["test_hit_throughput"])
    await tb.start()
    for s in range(NUM_SETS):
        for w in range(4):
            tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
    results = {}
    for name, write_share in (("reads", 0.0), ("mix", 1 / 3)):
        tb.rdata.clear()
        tb.acks.clear()
        tb.replayed = 0
        first = tb.cycle + 6
        slots = 2000
        for k in range(slots):
            await tb.idle(1)
            c = tb.cycle
            if c in tb.bubbles:
                continue
            s, w = tb.rng.randrange(NUM_SETS), tb.rng.randrange(4)
            if tb.rng.random() < write_share and len(tb.wdb) < 28:
                data, strb = tb.rng.getrandbits(512), tb.rng.getrandbits(64) | 1
                tb.model.partial(s, w, data, strb)
                op = dict(dop=DOP_RMW, set=s, way=w, port=8 + k % 4, tag=k % 64, ack_late=1,
                          wdb_idx=tb.put_wdb(data, strb))
            else:
                op = dict(dop=DOP_READ, set=s, way=w, port=8 + k % 4, tag=k % 128)
            tb.t5_sched[c + 5] = op
        last = tb.cycle + 5
        await tb.drain()
        done = len([1 for c, _ in tb.rdata if first <= c <= last + 4])
        done += len([1 for c, _ in tb.acks if first <= c <= last + 4])
        rate = done / (last - first + 1)
        results[name] = rate
        dut._log.info("%s: %.3f lines per cycle, %d bubbles, %d replayed", name, rate, len(tb.bubbles),
                      tb.replayed)
        tb.bubbles.clear()
    assert results["reads"] >= 0.95, f"read hits {results['reads']:.3f} lines per cycle"
    assert results["mix"] >= 0.85, f"2:1 mix {results['mix']:.3f} lines per cycle"


@cocotb.test()
async def test_scrub_and_fix(dut):
    """A scrub read reports what it finds with SCRUB set and asks for a
    correction of a single error; the correction rewrites the row, so a second
    scrub and a read find it clean; a double error is reported as
    uncorrectable."""
    tb = DataTb(dut, SEEDS["test_scrub_and_fix"])
    await tb.start()
    tag = 0
    for g in range(8):
        s, w = 4 * (g % 4) + 2, 15 - g
        bit = g * 64 + tb.rng.randrange(64) if g % 2 == 0 else 512 + 8 * g + tb.rng.randrange(8)
        await tb.inject(bit)
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        assert tb.model.failing_granules(s, w) == ([g], [])
        tb.errs.clear()
        tb.fixes.clear()
        tb.rdata.clear()
        tb.wb.clear()

        # scrub: one correctable event, one correction request, nothing else
        tb.op(DOP_SCRUB, s, w)
        await tb.drain()
        assert [(e["kind"], e["set"], e["way"], e["granule"], e["scrub"]) for _, e in tb.errs] == \
            [(ERR_DATA_CE, s, w, g, 1)], f"scrub of granule {g}: {tb.errs}"
        assert tb.fixes == [(s, w)]
        assert not tb.rdata and not tb.wb, "a scrub answered a port or wrote back"

        # correction: the row is clean afterwards
        tb.model.fix(s, w)
        tb.op(DOP_ECC_FIX, s, w)
        await tb.drain()
        assert tb.model.failing_granules(s, w) == ([], [])
        tb.errs.clear()
        tb.fixes.clear()
        tb.op(DOP_SCRUB, s, w)
        tb.read(s, w, tag=tag)
        await tb.drain()
        assert not tb.errs and not tb.fixes, f"row still failing after the correction: {tb.errs}"
        rsp = tb.find_rsp(1, tag)
        assert rsp["resp"] == OKAY and rsp["data"] == tb.model.read(s, w)[0]
        tag += 1

    # a double error is reported by the scrub as uncorrectable
    s, w = 5, 9
    await tb.inject(3 * 64 + 7, 3 * 64 + 40)
    tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    assert tb.model.failing_granules(s, w) == ([], [3])
    tb.errs.clear()
    tb.op(DOP_SCRUB, s, w)
    await tb.drain()
    assert [(e["kind"], e["set"], e["way"], e["granule"], e["scrub"]) for _, e in tb.errs] == \
        [(ERR_DATA_UE, s, w, 3, 1)], f"scrub of a double error: {tb.errs}"


@cocotb.test()
async def test_correction_silent(dut):
    """An ECC correction reports no event of its own, also when its reread
    finds the single error it removes."""
    tb = DataTb(dut, SEEDS["test_correction_silent"])
    await tb.start()
    for g in (0, 5):
        s, w = 6 + g, 4 + g
        await tb.inject(g * 64 + 9)
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        tb.errs.clear()
        tb.model.fix(s, w)
        tb.op(DOP_ECC_FIX, s, w)
        await tb.drain()
        assert not tb.errs, f"correction reported {tb.errs}"
        tb.read(s, w, tag=g)
        await tb.drain()
        rsp = tb.find_rsp(1, g)
        assert not tb.errs and rsp["resp"] == OKAY and rsp["data"] == tb.model.read(s, w)[0]


@cocotb.test()
async def test_err_granule_rule(dut):
    """A data error record names the lowest granule of its own kind: a row with
    a single error in a low granule and a double error in a higher one gives
    an uncorrectable record naming the double error's granule."""
    tb = DataTb(dut, SEEDS["test_err_granule_rule"])
    await tb.start()
    tag = 0
    for low, high in ((0, 5), (2, 7), (1, 3)):
        s, w = tb.rng.randrange(NUM_SETS), tb.rng.randrange(16)
        await tb.inject(high * 64 + 4, high * 64 + 33)
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        # a partial write away from both granules adds a single error below
        pdata = tb.rng.getrandbits(512)
        free = next(g for g in range(8) if g not in (low, high))
        pstrb = 0x0F << (8 * free)
        await tb.inject(low * 64 + 11)
        assert not tb.model.partial(s, w, pdata, pstrb)
        tb.op(DOP_RMW, s, w, port=2, tag=tag, wdb_idx=tb.put_wdb(pdata, pstrb), ack_late=1)
        await tb.drain()
        singles, doubles = tb.model.failing_granules(s, w)
        assert singles == [low] and doubles == [high], f"model row {singles} {doubles}"
        tb.errs.clear()
        tb.read(s, w, tag=tag)
        await tb.drain()
        (_, ev), = tb.errs
        assert ev["kind"] == ERR_DATA_UE and ev["granule"] == min(doubles), f"record {ev}"
        assert tb.find_rsp(1, tag)["resp"] == SLVERR
        tag += 1
    # correctable records name the lowest single error
    s, w = 3, 3
    await tb.inject(6 * 64 + 1, 4 * 64 + 60)
    tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    tb.errs.clear()
    tb.op(DOP_SCRUB, s, w)
    await tb.drain()
    (_, ev), = tb.errs
    assert ev["kind"] == ERR_DATA_CE and ev["granule"] == min(tb.model.failing_granules(s, w)[0])


@cocotb.test()
async def test_inject_withdrawn(dut):
    """A request withdrawn before any row write flips nothing, nor does a tag
    request that replaces it; the data request after them flips exactly one
    write."""
    tb = DataTb(dut, SEEDS["test_inject_withdrawn"])
    await tb.start()
    rows_written = [(2, 1), (6, 5), (9, 14), (13, 8)]
    for target_tag in (0, 1):
        await FallingEdge(dut.clk_i)
        dut.csr_inject_i.value = 1
        dut.csr_inject_cfg_i.value = INJECT.pack(tag=0, double_bit=0, bit0=3 * 64 + 9, bit1=0)
        await tb.idle(3)
        await FallingEdge(dut.clk_i)
        dut.csr_inject_i.value = 0
        await tb.idle(4)
        if target_tag:
            # the replacing request names the tag array and stays up
            await FallingEdge(dut.clk_i)
            dut.csr_inject_i.value = 1
            dut.csr_inject_cfg_i.value = INJECT.pack(tag=1, double_bit=0, bit0=4, bit1=0)
        for s, w in rows_written:
            tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
        await FallingEdge(dut.clk_i)
        dut.csr_inject_i.value = 0
        assert tb.inject_done == 0, f"a withdrawn request flipped {tb.inject_done} row writes"
        for k, (s, w) in enumerate(rows_written):
            tb.read(s, w, tag=4 * target_tag + k)
        await tb.drain()
        assert not tb.errs, f"error events {tb.errs}"
        for k, (s, w) in enumerate(rows_written):
            rsp = tb.find_rsp(1, 4 * target_tag + k)
            assert rsp["resp"] == OKAY and rsp["data"] == tb.model.read(s, w)[0], f"row {s}/{w}"
    # the data request after them
    s, w = 11, 3
    await tb.inject(5 * 64 + 20)
    tb.write_full(s, w, tb.rng.getrandbits(512))
    tb.write_full(*rows_written[0], tb.rng.getrandbits(512))
    await tb.drain()
    assert tb.inject_done == 1, f"{tb.inject_done} flips applied"
    assert tb.model.failing_granules(s, w) == ([5], [])
    tb.read(s, w, tag=20)
    tb.read(*rows_written[0], tag=21)
    await tb.drain()
    assert [(e["kind"], e["set"], e["way"], e["granule"]) for _, e in tb.errs] == [(ERR_DATA_CE, s, w, 5)], \
        f"error events {tb.errs}"


@cocotb.test()
async def test_err_record_line(dut):
    """A data error record carries the line address of the row, which the
    tag pipe passes with the operation."""
    tb = DataTb(dut, SEEDS["test_err_record_line"])
    await tb.start()
    s, w = 7, 2
    line = (0x1234 << 4) | s
    await tb.inject(2 * 64 + 9)
    tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    tb.errs.clear()
    tb.op(DOP_READ, s, w, port=1, tag=0, line=line)
    await tb.drain()
    (_, ev), = tb.errs
    assert ev["line"] == line, f"record line {ev['line']:#x}, expected {line:#x}"


@cocotb.test()
async def test_error_burst_backpressure(dut):
    """A burst of reads that find errors while the event and correction ports
    are held: no event is lost or duplicated, and every row with a single
    error is corrected, by ingress or by the unit itself."""
    tb = DataTb(dut, SEEDS["test_error_burst_backpressure"])
    await tb.start()
    where = rows(tb.rng, 14)
    for k, (s, w) in enumerate(where):
        g = k % 8
        if k % 5 == 4:
            await tb.inject(g * 64 + 2, g * 64 + 40)
        else:
            await tb.inject(g * 64 + tb.rng.randrange(64))
        tb.write_full(s, w, tb.rng.getrandbits(512))
        await tb.drain()
    tb.errs.clear()
    tb.fixes.clear()
    tb.err_ready = False
    tb.fix_ready = False
    for k, (s, w) in enumerate(where):
        tb.read(s, w, tag=k)
    await tb.idle(60)
    assert not tb.errs and not tb.fixes
    tb.err_ready = True
    await tb.idle(20)
    tb.fix_ready = True
    await tb.drain()
    expect = sorted((s, w, ERR_DATA_UE if tb.model.failing_granules(s, w)[1] else ERR_DATA_CE)
                    for s, w in where)
    got = sorted((e["set"], e["way"], e["kind"]) for _, e in tb.errs)
    assert got == expect, f"events {got}, expected {expect}"
    for k, (s, w) in enumerate(where):
        data, err, _, _ = tb.model.read(s, w)
        rsp = tb.find_rsp(1, k)
        assert rsp["data"] == data and rsp["resp"] == (SLVERR if err else OKAY), f"row {s}/{w}"
    # requests that reached the ingress port are run as ingress would
    dut._log.info("%d rows, %d correction requests reached ingress", len(where), len(tb.fixes))
    for s, w in tb.fixes:
        tb.op(DOP_ECC_FIX, s, w)
    await tb.drain()
    for s, w in where:
        tb.model.fix(s, w)
    tb.errs.clear()
    tb.fixes.clear()
    for s, w in where:
        tb.op(DOP_SCRUB, s, w)
    await tb.drain()
    left = sorted((e["set"], e["way"]) for _, e in tb.errs if e["kind"] == ERR_DATA_CE)
    assert not left, f"single errors left uncorrected in {left}"
    assert not tb.fixes


@cocotb.test()
async def test_ack_reserve_merge(dut):
    """A stream of partial write hits to one row of bank 0 keeps eight of them
    queued behind its row lock, holding every acknowledgement entry they may
    take, while a fill merge walk of a read and then a write secondary starts.
    The fill's arrival is swept over the lock period. The merge always finds
    an acknowledgement entry, the partial writes behind the lock keep issuing,
    and every request is answered within the watchdog (third review, case 4)."""
    tb = DataTb(dut, SEEDS["test_ack_reserve_merge"])
    await tb.start()
    s, w = 4, 5
    fill_set, fill_way = 9, 2
    tb.write_full(s, w, tb.rng.getrandbits(512))
    await tb.drain()
    watchdog = 400
    tag = 0
    max_queued = 0
    for offset in range(12):
        tb.acks.clear()
        tb.rdata.clear()
        writes = []
        for _ in range(16):
            data, strb = tb.rng.getrandbits(512), tb.rng.getrandbits(64) & tb.rng.getrandbits(64)
            assert not tb.model.partial(s, w, data, strb)
            tb.op(DOP_RMW, s, w, port=2, tag=tag, wdb_idx=tb.put_wdb(data, strb), ack_late=1)
            writes.append(tag)
            tag = (tag + 1) % 64
        secs = make_secs(tb, 2, port=6, base_tag=0, kinds=["r", "w"])
        fill_data = tb.rng.getrandbits(512)
        line, _, rsp, ack = expect_merge(tb, fill_data, secs)
        tb.mshr[20] = (dict(line=fill_set, way=fill_way), secs)
        await tb.idle(10 + offset)
        max_queued = max(max_queued, int(dut.g_bank[0].u_bank.count_o.value))
        tb.fills.append(dict(mshr=20, resp=OKAY, data=fill_data))
        start = tb.cycle
        done = False
        while tb.cycle - start < watchdog:
            await tb.idle(1)
            got_acks = {(a["port"], a["idx"]) for _, a in tb.acks}
            done = (all((2, t) in got_acks for t in writes) and all((6, t) in got_acks for t in ack)
                    and all(r["port"] == 6 for _, r in tb.rdata) and len(tb.rdata) == len(rsp)
                    and 20 not in tb.mshr)
            if done:
                break
        assert done, (f"fill at offset {offset}: requests unanswered {watchdog} cycles after the fill, "
                      f"merge waiting {int(dut.data_tagpipe_merge_wait_o.value)}, "
                      f"bank 0 queue {int(dut.g_bank[0].u_bank.count_o.value)}")
        for t in writes:
            assert tb.find_ack(2, t)["resp"] == OKAY
        for t, (data, resp) in rsp.items():
            got = tb.find_rsp(6, t)
            assert got["data"] == data and got["resp"] == resp
        for t, (resp, old) in ack.items():
            got = tb.find_ack(6, t)
            assert got["resp"] == resp and got["amo_data"] == old
        tb.model.write_full(fill_set, fill_way, line)
        await tb.drain()
    assert max_queued >= 6, f"at most {max_queued} partial writes queued in bank 0"
    tb.read(s, w, tag=0)
    tb.read(fill_set, fill_way, tag=1)
    await tb.drain()
    assert tb.find_rsp(1, 0)["data"] == tb.model.read(s, w)[0]
    assert tb.find_rsp(1, 1)["data"] == tb.model.read(fill_set, fill_way)[0]
    assert not tb.wdb, "WDB lines not released"
