"""Top-level environment: clock, reset, bus models, scoreboard, watchdog and coverage."""

import json
import logging
import os
import random
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster

from model import KnConfig, LlcModel, MemoryPortChecker, ModelError, QuotaChecker, initial_line
from model.config import LINE_BYTES, LINE_SHIFT

from . import coverage
from .budget import PollBudget
from .memory import KnMemory, Timing
from .ports import RequestPort
from .regs import Regs

CLOCK_NS = 10


def config_from_env():
    """The configuration the runner built, passed in KN_TB_CONFIG."""
    values = json.loads(os.environ.get("KN_TB_CONFIG", "{}"))
    return KnConfig(
        values.get("NUM_PORTS", 10),
        values.get("NUM_CORE_PORTS", 8),
        values.get("NUM_SLICES", 16),
        values.get("NUM_SETS", 2048),
    )


class Watchdog(Exception):
    pass


class CoveredQuota(QuotaChecker):
    """The quota checks, sampling the misses-at-quota cover point on the way."""

    def occupancy(self, slice_index, partition, value, what="occupancy"):
        if value and value >= self.quota[partition]:
            coverage.sample_hazard("14_misses_at_quota")
        super().occupancy(slice_index, partition, value, what)


class KnTb:
    def __init__(self, dut, seed=None, timing=None, stall_limit=4000, masters="raw"):
        self.dut = dut
        self.cfg = config_from_env()
        self.seed = seed if seed is not None else int(os.environ["KN_TB_SEED"])
        self.rng = random.Random(self.seed)
        self.period = get_sim_steps(CLOCK_NS, "ns")
        self.model = LlcModel(self.cfg, self.seed)
        self.quota = CoveredQuota(self.cfg, self.model)
        self.observer = coverage.Observer(self.cfg)
        self.stall_limit = stall_limit
        self.errors = []
        self.last_progress = 0
        self.last_register_access = 0
        self.mem_latency = {"read": [], "write": []}
        self.log = None
        self.figures = {}
        self.checks = {}
        self.build_dir = Path(os.environ.get("KN_TB_BUILD", "."))
        self.test_name = os.environ.get("KN_TB_TEST", "top")

        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0

        self.masters = masters
        self.ports = []
        self.axi_masters = []
        for index in range(self.cfg.num_ports):
            if masters == "axi_master":
                bus = AxiBus.from_prefix(dut, f"s{index}_axi")
                self.axi_masters.append(AxiMaster(bus, dut.clk, dut.rst_n, reset_active_level=False))
            else:
                port = RequestPort(self, index)
                self.ports.append(port)
                cocotb.start_soon(port.drive_ready())
        if masters != "axi_master":
            for index in range(self.cfg.num_ports):
                self._idle_request_port(index)

        self.memories = [
            KnMemory(dut, index, dut.clk, dut.rst_n, self.now, self.seed, timing or Timing())
            for index in range(self.cfg.num_slices)
        ]
        self.mem_checkers = [MemoryPortChecker(self.cfg, index) for index in range(self.cfg.num_slices)]
        self.mem_reads = {}

        apb = Apb4Bus.from_prefix(dut, "apb")
        self.apb = ApbMaster(apb, dut.clk, timeout_max=20 * self.cfg.num_sets + 10000, seednum=self.seed)
        self.regs = Regs(self.apb, on_maintenance=self._maintenance_started, timer=self,
                         budget=PollBudget(self.cfg, self.memories))
        self.status_offset = self.regs.offset("STATUS")

        # The bus models log every transfer at INFO, which slows long runs down
        for name in [f"s{i}_axi" for i in range(self.cfg.num_ports)] + [
                f"m{i}_axi" for i in range(self.cfg.num_slices)]:
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host.apb").setLevel(logging.WARNING)
        self.apb.log.setLevel(logging.WARNING)

        self._handles()
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watchdog())

    # Time

    def now(self):
        return int(get_sim_time("step")) // self.period

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Reset

    async def reset(self, cycles=8, between_edges=False):
        """Assert reset, then release it; returns the cycle of the release edge.

        With between_edges, rst_n rises at the next falling edge and the call
        returns there, with the cycle of the rising edge before the release.
        """
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.model.reset(self.memory_line)
        self.observer = coverage.Observer(self.cfg)
        self.regs.reset()
        for port in self.ports:
            port.flush()
        for checker in self.mem_checkers:
            checker.reads.clear()
            checker.writes.clear()
            checker.lines_busy.clear()
        if between_edges:
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        if not between_edges:
            await RisingEdge(self.dut.clk)
        self.last_progress = self.now()
        return self.now()

    async def wait_init(self):
        """Initialization is over within NUM_SETS + 64 cycles of the reset release."""
        await self.cycles(self.cfg.num_sets + 64)

    async def start(self, init=True):
        await self.reset()
        if init:
            await self.wait_init()

    def _idle_request_port(self, index):
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(self.dut, f"s{index}_axi_{name}").value = 0

    # Memory helpers

    def memory_of(self, addr):
        return self.memories[self.cfg.slice_of(addr)]

    def memory_line(self, addr):
        return self.memory_of(addr).line(addr)

    def inject_read_error(self, addr, resp):
        self.memory_of(addr).inject_read_error(addr, resp)
        self.model.inject_read_error(addr, resp)

    def inject_write_error(self, addr, resp):
        self.memory_of(addr).inject_write_error(addr, resp)
        self.model.inject_write_error(addr, resp, memory=self.memory_line(addr))

    def clear_memory_errors(self):
        for memory in self.memories:
            memory.clear_errors()
        self.model.clear_memory_errors()

    def set_memory_timing(self, read_latency=None, write_latency=None, jitter=None, stall=None):
        for memory in self.memories:
            if read_latency is not None:
                memory.timing.read_latency = read_latency
            if write_latency is not None:
                memory.timing.write_latency = write_latency
            if jitter is not None:
                memory.timing.jitter = jitter
            if stall is not None:
                memory.set_stall(stall)

    # Bus monitor and scoreboard

    def _handles(self):
        dut = self.dut
        self.fire = {name: getattr(dut, f"mon_{name}_fire") for name in
                     ("s_aw", "s_w", "s_b", "s_ar", "s_r", "m_aw", "m_w", "m_b", "m_ar", "m_r")}

        def group(prefix, count, names):
            return [{name: getattr(dut, f"{prefix}{index}_axi_{name}") for name in names}
                    for index in range(count)]

        self.s_sig = group("s", self.cfg.num_ports, [
            "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awuser",
            "wdata", "wstrb", "wlast", "bid", "bresp", "buser",
            "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "aruser",
            "rid", "rdata", "rresp", "rlast"])
        self.m_sig = group("m", self.cfg.num_slices, [
            "awid", "awaddr", "awlen", "awsize", "awburst", "wstrb", "wlast", "bid", "bresp",
            "arid", "araddr", "arlen", "arsize", "arburst", "rid", "rresp"])

    def _fail(self, message):
        self.errors.append(message)
        self.dut._log.error(message)

    async def _monitor(self):
        """Samples every handshake at the clock edge and reports it to the model."""
        clk = RisingEdge(self.dut.clk)
        fire = self.fire
        while True:
            await clk
            if not self.dut.rst_n.value:
                continue
            now = self.now()
            vectors = {name: int(handle.value) for name, handle in fire.items()}
            if any(vectors.values()):
                self.last_progress = now
            if now % 4096 == 0:
                self.observer.prune(now)
            # A completed register access is progress while no request is
            # outstanding, except a STATUS read: maintenance and power polls
            # are bounded by their own budgets (Regs.deadline)
            if int(self.dut.apb_psel.value) and int(self.dut.apb_penable.value) and int(
                    self.dut.apb_pready.value) and (int(self.dut.apb_pwrite.value) or int(
                        self.dut.apb_paddr.value) != self.status_offset):
                self.last_register_access = now
            try:
                self._sample_requests(vectors, now)
                self._sample_memory(vectors, now)
            except ModelError as error:
                self._fail(f"cycle {now}: {error}")
                raise

    def _ports_of(self, vector):
        index = 0
        while vector:
            if vector & 1:
                yield index
            vector >>= 1
            index += 1

    def _sample_requests(self, vectors, now):
        model = self.model
        # AR and AW first, then data, then responses, as they happened in this cycle
        for port in self._ports_of(vectors["s_ar"]):
            sig = self.s_sig[port]
            req = dict(port=port, write=False, addr=int(sig["araddr"].value),
                       length=int(sig["arlen"].value), size=int(sig["arsize"].value),
                       burst=int(sig["arburst"].value), lock=int(sig["arlock"].value),
                       user=int(sig["aruser"].value), axid=int(sig["arid"].value))
            req["slice"] = self.cfg.slice_of(req["addr"])
            req["slices"] = coverage.burst_slices(req, self.cfg.slice_of)
            txn = model.ar(port, req["axid"], req["addr"], req["length"], req["size"], req["burst"],
                           req["lock"], req["user"], time=now)
            coverage.sample_request(req)
            self.observer.request(txn, False, now,
                                  r_stall=bool(self.ports and self.ports[port].r_stall))
            coverage.sample_same_id_depth(len(model.ports[port].reads.get(req["axid"], ())))
            if self.log is not None:
                self.log["ar"].append((now, port))
            if self.ports:
                self.ports[port].on_ar(req["axid"], now)
        for port in self._ports_of(vectors["s_aw"]):
            sig = self.s_sig[port]
            req = dict(port=port, write=True, addr=int(sig["awaddr"].value),
                       length=int(sig["awlen"].value), size=int(sig["awsize"].value),
                       burst=int(sig["awburst"].value), lock=int(sig["awlock"].value),
                       user=int(sig["awuser"].value), axid=int(sig["awid"].value))
            req["slice"] = self.cfg.slice_of(req["addr"])
            req["slices"] = coverage.burst_slices(req, self.cfg.slice_of)
            txn = model.aw(port, req["axid"], req["addr"], req["length"], req["size"], req["burst"],
                           req["lock"], req["user"], time=now)
            coverage.sample_request(req)
            self.observer.request(txn, True, now)
            if self.ports:
                self.ports[port].on_aw(req["axid"], now)
        for port in self._ports_of(vectors["s_w"]):
            sig = self.s_sig[port]
            waiting = model.ports[port].awaiting_data
            txn = waiting[0] if waiting else None
            model.w(port, int(sig["wdata"].value), int(sig["wstrb"].value),
                    int(sig["wlast"].value), time=now)
            if txn is not None and txn.data_time == now:
                self.observer.write_data(txn, now)
        for port in self._ports_of(vectors["s_r"]):
            sig = self.s_sig[port]
            rid = int(sig["rid"].value)
            data = int(sig["rdata"].value)
            resp = int(sig["rresp"].value)
            last = int(sig["rlast"].value)
            coverage.sample_read_resp(resp)
            if self.log is not None and last:
                self.log["r"].append((now, port))
            if self.ports:
                self.ports[port].on_r(rid, data, resp, last, now)
            queue = model.ports[port].reads.get(rid)
            txn = queue[0] if queue else None
            model.r(port, rid, data, resp, last, time=now)
            if last and txn is not None:
                self.observer.read_done(txn, now)
        for port in self._ports_of(vectors["s_b"]):
            sig = self.s_sig[port]
            bid = int(sig["bid"].value)
            resp = int(sig["bresp"].value)
            buser = int(sig["buser"].value)
            coverage.sample_write_resp(resp)
            if self.log is not None:
                self.log["b"].append((now, port))
            if self.ports:
                self.ports[port].on_b(bid, resp, buser, now)
            queue = model.ports[port].writes.get(bid)
            txn = queue[0] if queue else None
            model.b(port, bid, resp, buser, time=now)
            if txn is not None:
                self.observer.write_done(txn, resp, buser, now)

    def _sample_memory(self, vectors, now):
        for index in self._ports_of(vectors["m_ar"]):
            sig = self.m_sig[index]
            axid = int(sig["arid"].value)
            addr = int(sig["araddr"].value)
            self.mem_checkers[index].ar(axid, addr, int(sig["arlen"].value),
                                        int(sig["arsize"].value), int(sig["arburst"].value))
            self.mem_reads[(index, axid)] = now
            self.observer.mem_ar(index, addr, now)
        for index in self._ports_of(vectors["m_r"]):
            sig = self.m_sig[index]
            axid = int(sig["rid"].value)
            addr = self.mem_checkers[index].reads.get(axid)
            self.mem_checkers[index].r(axid)
            coverage.sample_memory_read(int(sig["rresp"].value))
            self.observer.mem_r(index, addr, int(sig["rresp"].value), now)
            start = self.mem_reads.pop((index, axid), None)
            if start is not None:
                self.mem_latency["read"].append(now - start)
        for index in self._ports_of(vectors["m_aw"]):
            sig = self.m_sig[index]
            addr = int(sig["awaddr"].value)
            self.mem_checkers[index].aw(int(sig["awid"].value), addr,
                                        int(sig["awlen"].value), int(sig["awsize"].value),
                                        int(sig["awburst"].value))
            self.observer.mem_aw(index, addr, now)
        for index in self._ports_of(vectors["m_w"]):
            sig = self.m_sig[index]
            if not int(sig["wlast"].value):
                raise ModelError(f"memory port {index}: WLAST low on a single-beat write")
            coverage.sample_memory_strobes(int(sig["wstrb"].value))
            self.observer.mem_w(index, int(sig["wstrb"].value), now)
        for index in self._ports_of(vectors["m_b"]):
            sig = self.m_sig[index]
            axid = int(sig["bid"].value)
            addr = self.mem_checkers[index].writes.get(axid)
            self.mem_checkers[index].b(axid)
            coverage.sample_memory_write(int(sig["bresp"].value))
            self.observer.mem_b(index, addr, now)

    def start_log(self):
        """Record the cycle of every AR, last R beat and B from now on."""
        self.log = {"ar": [], "r": [], "b": []}
        return self.log

    def _maintenance_started(self, op, scope):
        outstanding = bool(self.model.outstanding())
        coverage.sample_maintenance(op, scope, outstanding)
        if self.observer.mem_write:
            coverage.sample_hazard("10_clean_with_memory_writes_outstanding")

    # Watchdog

    def busy(self):
        if self.model.outstanding():
            return True
        if any(not checker.quiet() for checker in self.mem_checkers):
            return True
        return any(not port.idle() for port in self.ports) or not self.apb.idle

    async def _watchdog(self):
        while True:
            await self.cycles(256)
            limit = self.last_progress + self.stall_limit
            if not self.model.outstanding():
                limit = max(limit, self.last_register_access + self.stall_limit)
            deadline = self.regs.deadline()
            if deadline is not None:
                limit = max(limit, deadline)
            if self.busy() and self.now() > limit:
                message = (f"watchdog: no handshake for {self.now() - self.last_progress} cycles "
                           f"with {self.model.outstanding()} requests outstanding")
                if deadline is not None:
                    message += f", past the budget of {self.regs.running()}"
                self._fail(message)
                raise Watchdog(message)

    # Checks shared by every test

    def check(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    async def drain(self, limit=200_000):
        """Wait until every request was answered, then run the end-of-test checks."""
        start = self.now()
        while self.busy():
            self.check()
            if self.now() - start > limit:
                raise AssertionError(f"requests still outstanding after {limit} cycles")
            await self.cycles(16)
        await self.cycles(8)
        self.check()
        self.model.finish()

    async def compare_memory(self):
        """After a full clean every memory line equals the model; untouched lines kept their pattern."""
        for memory in self.memories:
            for line in memory.lines():
                addr = line * LINE_BYTES
                data = memory.line(addr)
                if line in self.model.store.lines:
                    poisoned = self.model.poison.get(line, set())
                    image = bytearray(data)
                    expected = self.model.line_value(addr)
                    if poisoned and expected is not None:
                        for granule in poisoned:
                            image[granule * 8:granule * 8 + 8] = expected[granule * 8:granule * 8 + 8]
                    self.model.check_memory_line(addr, bytes(image), what=f"memory {memory.index}")
                elif data != initial_line(self.seed, line):
                    raise AssertionError(f"memory {memory.index}: line {addr:#x} written, "
                                         "but no request wrote it")

    # Cycles of one maintenance command of the final clean beyond its walk: the
    # register writes, the STATUS reads and the wait for its last B
    COMMAND_CYCLES = 64

    def final_clean_ranges(self):
        """Line ranges [first, end) to clean at the end of a test, or None to clean every line.

        Only a line that a request has read or written can be in the cache, and
        the model keeps a record of every such line since the test began. Each
        slice walks its own lines of a short range by address, about one cycle
        per NUM_SLICES lines, while a clean of all lines walks every way of every
        set. Touched lines closer together than the cost of a command share one
        range, and the ranges are used only when they cost less than that walk.
        They are used only with KN_TB_FINAL_CLEAN=touched, a quicker run for
        local work. By default every line is cleaned, because a fault that
        leaves a line under a wrong address is seen only by a clean of all lines.
        """
        if os.environ.get("KN_TB_FINAL_CLEAN", "all") != "touched":
            return None
        slices = self.cfg.num_slices
        walk_all = self.cfg.lines_per_slice
        ranges = []
        for line in sorted(self.model.store.lines):
            if ranges and (line - ranges[-1][1]) // slices < self.COMMAND_CYCLES:
                ranges[-1][1] = line + 1
            else:
                ranges.append([line, line + 1])
        if any(end - first >= walk_all for first, end in ranges):
            return None
        cost = sum(-(-(end - first) // slices) + self.COMMAND_CYCLES for first, end in ranges)
        return ranges if cost < walk_all else None

    async def maintenance(self, op, scope, base=0, lines=0, poll=256):
        """One maintenance command within its budget, reading STATUS every poll cycles.

        Back-to-back STATUS reads, as Regs.wait_maintenance does them by
        default, keep the APB master busy for the whole walk.
        """
        await self.regs.maintenance(op, scope, base=base, lines=lines, interval=poll)

    async def clean_and_compare(self):
        """Clean every line a request could have dirtied, then compare all of memory with the model."""
        await self.drain()
        # The final flush is no test of the share, so it runs unlimited
        await self.regs.write_fields("INTERNAL_SHARE", slots=16)
        defs = self.regs.defs
        ranges = self.final_clean_ranges()
        if ranges is None:
            await self.maintenance(defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_SCOPE_ALL"])
        for first, end in ranges or ():
            walk = -(-(end - first) // self.cfg.num_slices)
            await self.maintenance(defs["KN_MAINT_OP_CLEAN"], defs["KN_MAINT_SCOPE_RANGE"],
                                   base=first << LINE_SHIFT, lines=end - first, poll=max(8, min(256, walk // 4)))
        await self.drain()
        await self.compare_memory()
        return "all" if ranges is None else f"{len(ranges)} ranges"

    async def finish(self, clean=True):
        """End of every test: nothing lost, and memory equals the model after a clean.

        KN_TB_CLEAN_ALL=0 leaves the clean and the memory compare out, for
        builds without maintenance commands; the run records that it did so.
        """
        await self.drain()
        if clean and os.environ.get("KN_TB_CLEAN_ALL", "1") != "0":
            cycle, cpu = self.now(), time.process_time()
            scope = await self.clean_and_compare()
            self.checks["memory_after_clean_all"] = "passed"
            self.checks["final_clean"] = {"scope": scope, "cycles": self.now() - cycle,
                                          "cpu_s": round(time.process_time() - cpu, 2)}
        else:
            self.checks["memory_after_clean_all"] = "not run"
            self.dut._log.warning("memory compare after clean all: not run")
        self.checks["responses"] = "passed"
        self.checks["run"] = {"cycles": self.now(), "cpu_s": round(time.process_time(), 2)}
        self.save()
        self.check()

    # Results

    def figure(self, name, value, target=None, better="higher"):
        self.figures[name] = {"value": value, "target": target, "better": better}
        self.dut._log.info(f"figure {name}: {value}" + (f" (target {target})" if target else ""))

    def save(self):
        self.build_dir.mkdir(parents=True, exist_ok=True)
        cover = coverage.report(self.build_dir / f"coverage_{self.test_name}_seed{self.seed}.yml")
        if self.figures:
            (self.build_dir / "figures.json").write_text(json.dumps(self.figures, indent=2) + "\n")
        self.checks["coverage"] = cover
        (self.build_dir / f"checks_seed{self.seed}.json").write_text(json.dumps(self.checks, indent=2) + "\n")
        return cover
