"""Testbench pieces for kn_csr: APB master, slice model and record packing."""

import os
import random
from collections import deque

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from kn_records import MAINT_CMD, SLICE_CFG, pack, unpack

NUM_PORTS = int(os.environ["KN_NUM_PORTS"])
NUM_CORE_PORTS = int(os.environ["KN_NUM_CORE_PORTS"])
NUM_SLICES = int(os.environ["KN_NUM_SLICES"])
NUM_SETS = int(os.environ["KN_NUM_SETS"])
SET_BITS = NUM_SETS.bit_length() - 1
LINES_PER_SLICE = NUM_SETS * 16
TAG_CODEWORD = 9 + (42 - SET_BITS) + 7
WAYS = 16

# Packed record layouts, most significant field first
PART_CFG = [("way_mask", 16), ("quota", 16), ("stash_quota", 16), ("reg_en", 1), ("rate", 12), ("burst", 12)]
INJECT = [("tag", 1), ("double_bit", 1), ("bit0", 10), ("bit1", 10)]
STAT_REQ = [("kind", 3), ("part", 6)]
ERR = [("kind", 3), ("set", 11), ("way", 4), ("line", 42), ("granule", 3), ("scrub", 1), ("resp", 2)]
ERR_W = sum(w for _, w in ERR)


def get(signal):
    return int(signal.value)


class SliceModel:
    """The slice side of the configuration, status and event buses."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.init_at = [NUM_SETS + 10 + 3 * s for s in range(NUM_SLICES)]
        self.way_power = [0xFFFF] * NUM_SLICES
        self.power_follow = True
        self.power_delay = [20 + 7 * s for s in range(NUM_SLICES)]
        self.power_due = [None] * NUM_SLICES
        self.power_switched = 0
        self.maint_done = [0] * NUM_SLICES
        self.maint_delay = [30 + 11 * s for s in range(NUM_SLICES)]
        self.maint_due = [None] * NUM_SLICES
        self.maint_auto = True
        self.starts = []
        self.stat_delay = 3
        self.stat_due = None
        self.stat_requests = []
        self.stat_values = {}
        self.part_writes = []
        self.inject_done_pulse = 0
        # Flip model: takes a request when the level rises, applies it at the
        # one data write given by flip_write_at and reports it flip_done_delay
        # cycles later. A request dropped before that write is withdrawn.
        self.flip_model = False
        self.flip_done_delay = 1
        self.flip_write_at = None
        self.flip_taken = [False] * NUM_SLICES
        self.flip_armed = [None] * NUM_SLICES
        self.flip_done_due = []
        self.flip_requests = []
        self.flips = []
        self.err_queues = [deque() for _ in range(NUM_SLICES)]
        self.err_accepted = []
        self.err_accept_now = []
        self.err_ready_seen = 0

    def idle(self):
        dut = self.dut
        dut.slice_csr_init_done_i.value = 0
        dut.slice_csr_maint_done_i.value = 0
        dut.slice_csr_way_power_i.value = self.way_power_word()
        dut.slice_csr_inject_done_i.value = 0
        dut.slice_csr_stat_valid_i.value = 0
        dut.slice_csr_stat_data_i.value = 0
        dut.slice_csr_err_valid_i.value = 0
        dut.slice_csr_err_i.value = 0

    def way_power_word(self):
        word = 0
        for s in range(NUM_SLICES):
            word |= self.way_power[s] << (WAYS * s)
        return word

    def stat_value(self, slice_idx, kind, part):
        key = (slice_idx, kind, part)
        if key not in self.stat_values:
            self.stat_values[key] = self.rng.getrandbits(48)
        return self.stat_values[key]

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.step()
            await Timer(1, unit="ns")
            ready = get(dut.csr_slice_err_ready_o)
            valid = get(dut.slice_csr_err_valid_i)
            self.err_accept_now = [s for s in range(NUM_SLICES) if (ready & valid) >> s & 1]
            self.err_ready_seen |= ready & ~valid

    def step(self):
        dut = self.dut
        init = 0
        for s in range(NUM_SLICES):
            if self.cycle >= self.init_at[s]:
                init |= 1 << s
        dut.slice_csr_init_done_i.value = init

        # Partition broadcast
        if get(dut.csr_slice_part_wr_o):
            cfg = unpack(get(dut.csr_slice_part_wr_cfg_o), PART_CFG)
            self.part_writes.append((self.cycle, get(dut.csr_slice_part_wr_idx_o), cfg, get(dut.apb_pready_o),
                                     get(dut.csr_slice_part_wr_reg_o)))
        else:
            assert not get(dut.csr_slice_part_wr_reg_o), "regulator write flag without a broadcast"

        # Way power follows the request after a per-slice delay
        requested = unpack(get(dut.csr_slice_cfg_o), SLICE_CFG)["way_power"]
        for s in range(NUM_SLICES):
            if not self.power_follow or self.way_power[s] == requested:
                self.power_due[s] = None
            elif self.power_due[s] is None:
                self.power_due[s] = self.cycle + self.power_delay[s]
            elif self.cycle >= self.power_due[s]:
                self.way_power[s] = requested
                self.power_due[s] = None
                self.power_switched = self.cycle
        dut.slice_csr_way_power_i.value = self.way_power_word()

        # Maintenance: done level cleared by start, set after a delay
        if get(dut.csr_slice_maint_start_o):
            self.starts.append((self.cycle, unpack(get(dut.csr_slice_maint_cmd_o), MAINT_CMD)))
            for s in range(NUM_SLICES):
                self.maint_done[s] = 0
                self.maint_due[s] = self.cycle + self.maint_delay[s] if self.maint_auto else None
        for s in range(NUM_SLICES):
            if self.maint_due[s] is not None and self.cycle >= self.maint_due[s]:
                self.maint_done[s] = 1
                self.maint_due[s] = None
        dut.slice_csr_maint_done_i.value = sum(d << s for s, d in enumerate(self.maint_done))

        # Injection done pulse
        if self.flip_model:
            self.flip_step()
        else:
            dut.slice_csr_inject_done_i.value = self.inject_done_pulse
            self.inject_done_pulse = 0

        # Status bus answers after a delay
        req = get(dut.csr_slice_stat_req_o)
        dut.slice_csr_stat_valid_i.value = 0
        if req:
            info = unpack(get(dut.csr_slice_stat_req_info_o), STAT_REQ)
            slice_idx = req.bit_length() - 1
            self.stat_requests.append((self.cycle, req, info))
            self.stat_due = (self.cycle + self.stat_delay, slice_idx, info)
        if self.stat_due is not None and self.cycle >= self.stat_due[0]:
            _, slice_idx, info = self.stat_due
            dut.slice_csr_stat_valid_i.value = 1 << slice_idx
            data = self.stat_value(slice_idx, info["kind"], info["part"])
            dut.slice_csr_stat_data_i.value = data << (64 * slice_idx)
            self.stat_due = None

        # Error events: drop what was accepted last cycle, present the heads
        for s in self.err_accept_now:
            self.err_accepted.append((s, self.err_queues[s].popleft()))
        self.err_accept_now = []
        valid = 0
        word = 0
        for s in range(NUM_SLICES):
            if self.err_queues[s]:
                event = self.err_queues[s][0]
                valid |= 1 << s
                word |= pack(event, ERR) << (ERR_W * s)
        dut.slice_csr_err_valid_i.value = valid
        dut.slice_csr_err_i.value = word


    def flip_step(self):
        dut = self.dut
        level = get(dut.csr_slice_inject_o)
        cfg = get(dut.csr_slice_inject_cfg_o)
        done = 0
        for due, s in list(self.flip_done_due):
            if self.cycle >= due:
                done |= 1 << s
                self.flip_done_due.remove((due, s))
        write_now = self.flip_write_at is not None and self.cycle >= self.flip_write_at
        if write_now:
            self.flip_write_at = None
        for s in range(NUM_SLICES):
            # The write sees the request registered in the cycle before, so a
            # request dropped in this cycle can still be applied
            if write_now and self.flip_armed[s] is not None:
                self.flips.append((self.cycle, s, self.flip_armed[s]))
                self.flip_armed[s] = None
                self.flip_done_due.append((self.cycle + self.flip_done_delay, s))
            if not (level >> s) & 1:
                self.flip_taken[s] = False
                self.flip_armed[s] = None
            elif not self.flip_taken[s]:
                self.flip_taken[s] = True
                self.flip_armed[s] = cfg
                self.flip_requests.append((self.cycle, s, cfg))
        dut.slice_csr_inject_done_i.value = done


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slices = SliceModel(dut, self.rng)
        bus = Apb4Bus(
            dut,
            prefix="apb",
            signals={
                "psel": "psel_i",
                "pwrite": "pwrite_i",
                "paddr": "paddr_i",
                "pwdata": "pwdata_i",
                "pready": "pready_o",
                "prdata": "prdata_o",
                "penable": "penable_i",
            },
            optional_signals={"pstrb": "pstrb_i", "pprot": "pprot_i", "pslverr": "pslverr_o"},
        )
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=20000)
        self.apb.return_int = True
        self.slice_task = None

    async def start(self, wait_init=True):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        self.slices.idle()
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.slice_task = start_soon(self.slices.run())
        if wait_init:
            await self.cycles(max(self.slices.init_at) + 4)

    async def top_reset(self):
        """Reset again as kn_top resets the register block, with fresh slices.

        Returns at the falling edge where the top-level reset is released. The
        block's own rst_ni follows 1 ns after the second rising edge after
        that, as kn_reset_sync releases it, and the slices start there too.
        """
        dut = self.dut
        if self.slice_task is not None:
            self.slice_task.cancel()
            self.slice_task = None
        self.slices = SliceModel(dut, self.rng)
        self.slices.idle()
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        start_soon(self.synchronized_release())

    async def synchronized_release(self):
        for _ in range(2):
            await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 1
        self.slice_task = start_soon(self.slices.run())

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, error=False, strb=-1):
        await self.apb.write(addr, data, strb=strb, error_expected=error)
