"""Memory-port model: AxiRam with programmable latency, backpressure and injected errors."""

import random
from bisect import bisect_right

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from model import initial_line

LINE = 64


class Timing:
    """Latencies in cycles (AR to R, last W to B) and the chance of each ready or valid gap."""

    def __init__(self, read_latency=20, write_latency=20, jitter=0, stall=0.0):
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.jitter = jitter
        self.stall = stall


# An idle cocotbext-axi source drives a queued beat on the clock edge after
# the send, and the handshake lands one edge later, so responses are queued
# two edges before the latency runs out. They are queued at the falling edge:
# a send at the rising edge raced the source's own loop on that edge, which
# sometimes drove the beat at once and answered one cycle early.
SOURCE_EDGES = 2


def _stamped(transaction_class, now):
    """Transaction objects that record the cycle of their handshake."""

    def make():
        obj = transaction_class()
        obj.cycle = now()
        return obj

    return make


class _Delayed:
    """Pending answers, each sent at the first falling edge on or after its cycle, earliest first."""

    def _delayed_init(self, owner):
        self.owner = owner
        self.pending = []
        self._answer_cr = None

    def _start_answers(self):
        if self._answer_cr is None:
            self._answer_cr = cocotb.start_soon(self._answer())

    async def _next_due(self):
        while True:
            await FallingEdge(self.clock)
            if not self.pending:
                continue
            now = self.owner.now()
            due = [entry for entry in self.pending if entry[0] <= now]
            if due:
                entry = min(due, key=lambda e: e[0])
                self.pending.remove(entry)
                return entry

    def _handle_reset(self, state):
        if state and getattr(self, "_answer_cr", None) is not None:
            self._answer_cr.kill()
            self._answer_cr = None
            self.pending = []
        super()._handle_reset(state)


class _LatencyRead(_Delayed, AxiRamRead):
    """Takes every AR at once and answers each when its latency has passed."""

    async def _process_read(self):
        self._start_answers()
        while True:
            ar = await self.ar_channel.recv()
            self.pending.append((ar.cycle + self.owner.read_delay() - SOURCE_EDGES, ar))

    async def _answer(self):
        while True:
            ar = (await self._next_due())[1]
            addr = int(ar.araddr)
            r = self.r_channel._transaction_obj()
            r.rid = int(ar.arid)
            r.rlast = 1
            resp = self.owner.read_errors.get(addr // LINE)
            if resp is None:
                r.rresp = AxiResp.OKAY
                r.rdata = int.from_bytes(self.owner.line(addr), "little")
            else:
                r.rresp = resp
                r.rdata = 0
            self.owner.reads += 1
            await self.r_channel.send(r)


class _LatencyWrite(_Delayed, AxiRamWrite):
    """Pairs AW and W in order, stores the line and answers B after the write latency."""

    async def _process_write(self):
        self._start_answers()
        while True:
            aw = await self.aw_channel.recv()
            w = await self.w_channel.recv()
            addr = int(aw.awaddr)
            resp = self.owner.write_errors.get(addr // LINE)
            if resp is None:
                self.owner.store(addr, int(w.wdata), int(w.wstrb))
            start = max(aw.cycle, w.cycle)
            self.pending.append((start + self.owner.write_delay() - SOURCE_EDGES, int(aw.awid), resp))

    async def _answer(self):
        while True:
            entry = await self._next_due()
            b = self.b_channel._transaction_obj()
            b.bid = entry[1]
            b.bresp = AxiResp.OKAY if entry[2] is None else entry[2]
            self.owner.writes += 1
            await self.b_channel.send(b)


class KnMemory(AxiRam):
    """One memory port: lines not yet written hold the model's initial pattern."""

    def __init__(self, dut, index, clock, reset, now, seed, timing=None, rng=None):
        self.index = index
        self.now = now
        self.seed = seed
        self.timing = timing or Timing()
        self.rng = rng or random.Random(seed * 1000 + index)
        self.read_errors = {}
        self.write_errors = {}
        self.touched = set()
        self.reads = 0
        self.writes = 0
        bus = AxiBus.from_prefix(dut, f"m{index}_axi")
        super().__init__(bus, clock, reset, reset_active_level=False, size=2**48)
        # Swap the serial AxiRam engines for the pipelined ones above, on the
        # same channel objects and backing store.
        self.read_if.__class__ = _LatencyRead
        self.read_if._delayed_init(self)
        self.write_if.__class__ = _LatencyWrite
        self.write_if._delayed_init(self)
        # The stock engines start in the constructor when the reset input reads
        # as released, and a reset input that starts low never gives the edge
        # that would stop them. Stop them here, so that only the engines above
        # run, from the next reset release on.
        for engine in (self.read_if, self.write_if):
            engine._handle_reset(True)
            engine._reset_state = True
        self.write_if.w_channel.queue_occupancy_limit = 8
        for channel in (self.read_if.ar_channel, self.write_if.aw_channel, self.write_if.w_channel):
            channel._transaction_obj = _stamped(channel._transaction_obj, now)
        self.set_stall(self.timing.stall)

    # Timing

    def read_delay(self):
        jitter = self.rng.randint(0, self.timing.jitter) if self.timing.jitter else 0
        return self.timing.read_latency + jitter

    def write_delay(self):
        jitter = self.rng.randint(0, self.timing.jitter) if self.timing.jitter else 0
        return self.timing.write_latency + jitter

    def set_stall(self, stall, hold_aw=False, hold_w=False, hold_ar=False):
        """Random gaps on every channel; a held channel stays not ready until released."""
        self.timing.stall = stall

        def gaps(held):
            while True:
                yield held or (stall > 0 and self.rng.random() < stall)

        channels = [
            (self.read_if.ar_channel, hold_ar),
            (self.read_if.r_channel, False),
            (self.write_if.aw_channel, hold_aw),
            (self.write_if.w_channel, hold_w),
            (self.write_if.b_channel, False),
        ]
        for channel, held in channels:
            if stall > 0 or held:
                channel.set_pause_generator(gaps(held))
            else:
                # No generator at all when always ready, to keep long runs fast
                channel.clear_pause_generator()
                channel.pause = False

    # Backing store

    def _touch(self, line_addr):
        line = line_addr // LINE
        if line not in self.touched:
            self.touched.add(line)
            self.mem.write(line * LINE, initial_line(self.seed, line))

    def line(self, addr):
        base = addr - addr % LINE
        self._touch(base)
        return self.mem.read(base, LINE)

    def store(self, addr, data, strb):
        base = addr - addr % LINE
        self._touch(base)
        image = bytearray(self.mem.read(base, LINE))
        new = data.to_bytes(LINE, "little")
        for index in range(LINE):
            if (strb >> index) & 1:
                image[index] = new[index]
        self.mem.write(base, bytes(image))

    def lines(self):
        return sorted(self.touched)

    # Faults

    def inject_read_error(self, addr, resp=AxiResp.SLVERR):
        self.read_errors[addr // LINE] = AxiResp(resp)

    def inject_write_error(self, addr, resp=AxiResp.SLVERR):
        self.write_errors[addr // LINE] = AxiResp(resp)

    def clear_errors(self):
        self.read_errors.clear()
        self.write_errors.clear()


class MemoryPortRecorder:
    """Handshakes of one memory port, sampled at the clock edge as the scoreboard samples them."""

    CHANNELS = ("aw", "w", "b", "ar", "r")

    def __init__(self, tb, index):
        self.tb = tb
        self.index = index
        self.sig = tb.m_sig[index]
        self.wvalid = getattr(tb.dut, f"m{index}_axi_wvalid")
        self.clear()

    def clear(self):
        """Start a new record; nothing may be in flight at the port."""
        self.cycles = {name: [] for name in self.CHANNELS}
        self.aw_ids = []
        self.aw_lines = []
        self.w_strobes = []
        self.b_ids = []
        self.ar_lines = []

    async def run(self):
        tb = self.tb
        bit = 1 << self.index
        sig = self.sig
        while True:
            await RisingEdge(tb.dut.clk)
            if not tb.dut.rst_n.value:
                continue
            now = tb.now()
            for name in self.CHANNELS:
                if not int(tb.fire[f"m_{name}"].value) & bit:
                    continue
                self.cycles[name].append(now)
                if name == "aw":
                    self.aw_ids.append(int(sig["awid"].value))
                    self.aw_lines.append(int(sig["awaddr"].value))
                elif name == "w":
                    self.w_strobes.append(int(sig["wstrb"].value))
                elif name == "b":
                    self.b_ids.append(int(sig["bid"].value))
                elif name == "ar":
                    self.ar_lines.append(int(sig["araddr"].value))

    # Records as (cycle, fields) tuples

    def aw(self):
        return list(zip(self.cycles["aw"], self.aw_ids, self.aw_lines))

    def b(self):
        return list(zip(self.cycles["b"], self.b_ids))

    def ar(self):
        return list(zip(self.cycles["ar"], self.ar_lines))

    # Counts

    def count(self, name, cycle):
        """Handshakes of a channel up to and including `cycle`."""
        return bisect_right(self.cycles[name], cycle)

    def in_flight(self, opened, closed, cycle):
        return self.count(opened, cycle) - self.count(closed, cycle)

    def most(self, opened, closed, first, last):
        """The most transactions between their `opened` and `closed` handshakes at once in [first, last]."""
        events = {first} | {c for c in self.cycles[opened] + self.cycles[closed] if first <= c <= last}
        return max(self.in_flight(opened, closed, cycle) for cycle in events)

    async def wait_write_back(self, addr, limit=4000):
        """The write-back of `addr` has its AW accepted and shows its W; returns the AW."""
        for _ in range(limit):
            found = [entry for entry in self.aw() if entry[2] == addr]
            if found and int(self.wvalid.value):
                return found[-1]
            await self.tb.cycles(1)
        raise AssertionError(f"memory port {self.index}: no write-back of line {addr:#x} waiting with its W")
