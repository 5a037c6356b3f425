"""Request-port drivers.

Bursts are driven with cocotbext-axi's channel sources, so every AW, AR and
W beat goes out exactly as the test builds it (any strobes, WRAP lanes,
over-long and FIXED bursts).  The bus monitor of the environment completes
the waiting requests, so the driver holds no checking of its own.
"""

from collections import deque

from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiWSource

from model import Burst
from model.axi import expand

FULL = (1 << 64) - 1
LINE = 64


class Pending:
    """One request waiting for its response."""

    def __init__(self, beats):
        self.beats = beats
        self.event = Event()
        self.data = []
        self.resp = []
        self.buser = 0
        self.issued = None
        self.done = None

    async def wait(self):
        await self.event.wait()
        return self


def burst_beats(addr, length, size, burst, image, strobes=None):
    """W beats of a burst whose bytes come from `image(byte_addr)`; strobes default to the active bytes."""
    if burst in (Burst.INCR, Burst.WRAP):
        try:
            beats = expand(addr, length, size, burst)
        except ValueError:
            beats = expand(addr, length, size, Burst.FIXED)
    else:
        beats = expand(addr, length, size, Burst.FIXED)
    out = []
    for index, beat in enumerate(beats):
        data = 0
        strb = 0
        base = beat.addr & ~(LINE - 1)
        for lane in beat.lanes:
            if lane >= LINE:
                break
            data |= image(base + lane) << (8 * lane)
            strb |= 1 << lane
        if strobes is not None:
            strb = strobes[index]
        out.append((data, strb))
    return out


class RequestPort:
    def __init__(self, tb, index):
        self.tb = tb
        self.index = index
        dut = tb.dut
        bus = AxiBus.from_prefix(dut, f"s{index}_axi")
        self.aw = AxiAWSource(bus.write.aw, dut.clk, dut.rst_n, reset_active_level=False)
        self.w = AxiWSource(bus.write.w, dut.clk, dut.rst_n, reset_active_level=False)
        self.ar = AxiARSource(bus.read.ar, dut.clk, dut.rst_n, reset_active_level=False)
        self.rready = getattr(dut, f"s{index}_axi_rready")
        self.bready = getattr(dut, f"s{index}_axi_bready")
        self.rready.value = 0
        self.bready.value = 0
        self.reads = {}
        self.writes = {}
        self.r_stall = 0.0
        self.b_stall = 0.0
        self.stall_changed = Event()

    def flush(self):
        """A reset drops every request in flight; their waiters are released."""
        for table in (self.reads, self.writes):
            for queue in table.values():
                for pending in queue:
                    pending.event.set()
            table.clear()
        self.aw.clear()
        self.w.clear()
        self.ar.clear()

    def set_stall(self, r_stall=0.0, b_stall=0.0, aw_stall=0.0, w_stall=0.0, ar_stall=0.0):
        """Random RREADY/BREADY gaps and random gaps on the request channels."""
        rng = self.tb.rng

        def gaps(chance):
            while True:
                yield chance > 0 and rng.random() < chance

        self.r_stall = r_stall
        self.b_stall = b_stall
        self.stall_changed.set()
        for source, chance in ((self.aw, aw_stall), (self.w, w_stall), (self.ar, ar_stall)):
            if chance > 0:
                source.set_pause_generator(gaps(chance))
            else:
                source.clear_pause_generator()
                source.pause = False

    async def drive_ready(self):
        rng = self.tb.rng
        clock = RisingEdge(self.tb.dut.clk)
        while True:
            if not self.r_stall and not self.b_stall:
                self.rready.value = 1
                self.bready.value = 1
                self.stall_changed.clear()
                await self.stall_changed.wait()
                continue
            await clock
            self.rready.value = int(not (self.r_stall and rng.random() < self.r_stall))
            self.bready.value = int(not (self.b_stall and rng.random() < self.b_stall))

    # Writes

    def write_nowait(self, addr, beats, length=None, size=6, burst=Burst.INCR, lock=0, user=0,
                     awid=0, prot=0, cache=0b0011, qos=0, region=0):
        length = len(beats) - 1 if length is None else length
        aw = self.aw._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = length
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = qos
        aw.awregion = region
        aw.awuser = user
        pending = Pending(len(beats))
        self.writes.setdefault(awid, deque()).append(pending)
        self.aw.send_nowait(aw)
        for index, (data, strb) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)
        return pending

    async def write(self, addr, beats, **kwargs):
        pending = self.write_nowait(addr, beats, **kwargs)
        await pending.wait()
        return pending

    async def write_line(self, addr, data, strb=FULL, **kwargs):
        value = int.from_bytes(bytes(data), "little") if not isinstance(data, int) else data
        return await self.write(addr, [(value, strb)], **kwargs)

    def write_line_nowait(self, addr, data, strb=FULL, **kwargs):
        value = int.from_bytes(bytes(data), "little") if not isinstance(data, int) else data
        return self.write_nowait(addr, [(value, strb)], **kwargs)

    # Reads

    def read_nowait(self, addr, length=0, size=6, burst=Burst.INCR, lock=0, user=0, arid=0,
                    prot=0, cache=0b0011, qos=0, region=0):
        ar = self.ar._transaction_obj()
        ar.arid = arid
        ar.araddr = addr
        ar.arlen = length
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = qos
        ar.arregion = region
        ar.aruser = user
        pending = Pending(length + 1)
        self.reads.setdefault(arid, deque()).append(pending)
        self.ar.send_nowait(ar)
        return pending

    async def read(self, addr, **kwargs):
        pending = self.read_nowait(addr, **kwargs)
        await pending.wait()
        return pending

    async def read_line(self, addr, **kwargs):
        pending = await self.read(addr, **kwargs)
        return pending.data[0].to_bytes(LINE, "little") if pending.data else None

    # Completions from the bus monitor

    def on_ar(self, arid, cycle):
        for pending in self.reads.get(arid, ()):
            if pending.issued is None:
                pending.issued = cycle
                return

    def on_aw(self, awid, cycle):
        for pending in self.writes.get(awid, ()):
            if pending.issued is None:
                pending.issued = cycle
                return

    def on_r(self, rid, data, resp, last, cycle):
        queue = self.reads.get(rid)
        if not queue:
            return
        pending = queue[0]
        pending.data.append(data)
        pending.resp.append(resp)
        if last:
            queue.popleft()
            pending.done = cycle
            pending.event.set()

    def on_b(self, bid, resp, buser, cycle):
        queue = self.writes.get(bid)
        if not queue:
            return
        pending = queue.popleft()
        pending.resp = [resp]
        pending.buser = buser
        pending.done = cycle
        pending.event.set()

    def idle(self):
        return not any(self.reads.values()) and not any(self.writes.values())
