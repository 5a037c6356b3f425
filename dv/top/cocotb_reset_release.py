"""APB accesses whose setup phase falls in the first cycles after the release of rst_ni."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import kn_cases
from top.env import KnTb
from top.stimulus import lines_of_slice

CASE = kn_cases.load("top_reset_release")["apb_access_at_reset_release"]


class ApbPins:
    """The APB request signals, driven by hand at falling edges.

    The cocotbext-apb master drives its setup phase after the rising edge at
    which it finds a queued transfer, so it cannot place a setup phase on the
    first rising edge after a release between edges. Its queue stays empty
    while these pins are in use.
    """

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}").value = 0

    def setup(self, addr, write, data):
        dut = self.dut
        dut.apb_paddr.value = addr
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = 0xF if write else 0
        dut.apb_pprot.value = 0
        dut.apb_penable.value = 0
        dut.apb_psel.value = 1

    def access(self):
        self.dut.apb_penable.value = 1


async def held_access(tb, edge, addr, write=False, data=0):
    """Reset, release between rising edges, and one APB access set up at the edge-th rising edge after.

    A read of port 0 waits from the release on, so that its AR handshake marks
    the cycle in which the request-port readies rise. Returns the cycles of
    the release (the rising edge before it), of that handshake and of the
    access's completion (None if PREADY never rose), with PRDATA and PSLVERR.
    """
    dut = tb.dut
    cfg = tb.cfg
    pins = ApbPins(dut)
    # The master is reset with the block, which ends an access still waiting
    dut.rst_n.value = 0
    pins.idle()
    release = await tb.reset(cycles=CASE["reset_cycles"], between_edges=True)
    line = lines_of_slice(cfg, 0, 1)[0]
    reader = tb.ports[0].read_nowait(line, arid=1)
    for _ in range(edge - 1):
        await FallingEdge(dut.clk)
    pins.setup(addr, write, data)

    setup_edge = release + edge
    # Initialization ends within NUM_SETS + 64 cycles of the release, and a
    # request in the first cycle after it is taken
    ready_bound = release + 1 + cfg.num_sets + 64
    deadline = ready_bound + 1 + CASE["hang_cycles"]
    ready_edge = None
    done = None
    prdata = pslverr = None
    selected = []
    while True:
        await RisingEdge(dut.clk)
        now = tb.now()
        if now == release + 1 and not int(dut.rst_n.value):
            raise AssertionError(f"cycle {now}: rst_ni not released before the first rising edge")
        psel, penable = int(dut.apb_psel.value), int(dut.apb_penable.value)
        if psel:
            selected.append((now, penable))
        if ready_edge is None and int(dut.s0_axi_arready.value):
            ready_edge = now
        if psel and penable and int(dut.apb_pready.value):
            done = now
            prdata = int(dut.apb_prdata.value)
            pslverr = int(dut.apb_pslverr.value)
            break
        if now >= deadline:
            break
        if now == setup_edge:
            await FallingEdge(dut.clk)
            pins.access()
    if done is not None:
        await FallingEdge(dut.clk)
        pins.idle()

    # The setup phase sat at the edge asked for, and the access phase followed it
    assert selected and selected[0] == (setup_edge, 0), (
        f"setup phase sampled at {selected[:1]}, expected at cycle {setup_edge} (edge {edge})")
    assert all(penable for _, penable in selected[1:]), "PENABLE low after the setup phase"
    await reader.wait()
    return {"release": release, "ready": ready_edge, "done": done, "prdata": prdata,
            "pslverr": pslverr, "ready_bound": ready_bound}


def check_timing(tb, edge, what, result):
    """The readies rise in time, and the held access completes one cycle after them."""
    release, ready, done = result["release"], result["ready"], result["done"]
    problems = []
    if ready is None or ready > result["ready_bound"]:
        problems.append(f"AR of port 0 not taken by cycle {result['ready_bound']} "
                        f"(release after cycle {release}, NUM_SETS + 64 = {tb.cfg.num_sets + 64})")
    if done is None:
        problems.append(f"PREADY never rose in {CASE['hang_cycles']} cycles past the bound "
                        f"(readies rose at cycle {ready})")
    elif ready is not None and done != ready + 1:
        problems.append(f"completed at cycle {done}, readies rose at cycle {ready}: "
                        "expected one cycle after the readies rise")
    tb.dut._log.info(f"{what}, setup at edge {edge}: release after cycle {release}, readies at "
                     f"{ready}, completion at {done}")
    return [f"{what}, setup phase at rising edge {edge} after the release: {p}" for p in problems]


async def apb_access_at_reset_release(dut, edge):
    """A read of ID and a write of a RW register, each from its own reset, set up at one edge."""
    tb = KnTb(dut)
    regs = tb.regs
    defs = regs.defs
    failures = []

    result = await held_access(tb, edge, regs.offset("ID"))
    failures += check_timing(tb, edge, "read of ID", result)
    if result["done"] is not None and (result["prdata"], result["pslverr"]) != (defs["KN_ID_RESET"], 0):
        failures.append(f"read of ID, setup at edge {edge}: PRDATA {result['prdata']:#010x} PSLVERR "
                        f"{result['pslverr']}, expected {defs['KN_ID_RESET']:#010x} and 0")
    await tb.drain()

    name, value = CASE["write_register"], CASE["write_value"]
    result = await held_access(tb, edge, regs.offset(name), write=True, data=value)
    failures += check_timing(tb, edge, f"write of {name}", result)
    if result["done"] is not None:
        if result["pslverr"]:
            failures.append(f"write of {name}, setup at edge {edge}: PSLVERR 1")
        back = await regs.read(name)
        if back != value:
            failures.append(f"write of {name}, setup at edge {edge}: read back {back:#010x}, "
                            f"expected {value:#010x}")
    assert not failures, "; ".join(failures)
    assert await regs.read("ID") == defs["KN_ID_RESET"]
    await tb.finish()


@cocotb.test()
async def apb_access_at_reset_release_edge1(dut):
    await apb_access_at_reset_release(dut, 1)


@cocotb.test()
async def apb_access_at_reset_release_edge2(dut):
    await apb_access_at_reset_release(dut, 2)


@cocotb.test()
async def apb_access_at_reset_release_edge3(dut):
    await apb_access_at_reset_release(dut, 3)
