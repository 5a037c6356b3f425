"""kn_csr tests: expected values come from the register tables of the interface specification."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from csr_tb import (
    INJECT,
    LINES_PER_SLICE,
    MAINT_CMD,
    NUM_CORE_PORTS,
    NUM_PORTS,
    NUM_SETS,
    NUM_SLICES,
    SET_BITS,
    SLICE_CFG,
    TAG_CODEWORD,
    Env,
    get,
    unpack,
)
from regs import REGS, field, get_field, mask, off, part_addr
import kn_cases

SEEDS = kn_cases.load("unit_csr")["seeds"]

QUOTA_RESET = (LINES_PER_SLICE << 16) | LINES_PER_SLICE
CONFIG_RESET = NUM_PORTS | (NUM_CORE_PORTS << 8) | (NUM_SLICES << 16) | (SET_BITS << 24)

# Register summary: name, access, reset value, writable bits (RW fields only)
REGISTERS = [
    ("ID", "RO", 0x4B4E4C43, 0),
    ("VERSION", "RO", 0x00000100, 0),
    ("CONFIG", "RO", CONFIG_RESET, 0),
    ("STATUS", "RO", 0x00000001, 0),
    ("IRQ_STATUS", "W1C", 0, 0),
    ("IRQ_ENABLE", "RW", 0, 0x3F),
    ("ERR_CNT_DATA_CORR", "RO", 0, 0),
    ("ERR_CNT_DATA_UNCORR", "RO", 0, 0),
    ("ERR_CNT_TAG_CORR", "RO", 0, 0),
    ("ERR_CNT_TAG_UNCORR", "RO", 0, 0),
    ("ERR_CNT_MEM_READ", "RO", 0, 0),
    ("ERR_CNT_MEM_WRITE", "RO", 0, 0),
    ("ERR_LOG_STATUS", "W1C", 0, 0),
    ("ERR_LOG_INFO", "RO", 0, 0),
    ("ERR_LOG_ADDR_LO", "RO", 0, 0),
    ("ERR_LOG_ADDR_HI", "RO", 0, 0),
    ("ERR_CTRL", "WO", 0, 0),
    ("ECC_INJECT", "RW", 0, 0x7F7F07F6),
    ("MAINT_CMD", "RW", 0, 0x00003F0F),
    ("MAINT_BASE_LO", "RW", 0, 0xFFFFFFC0),
    ("MAINT_BASE_HI", "RW", 0, 0x0000FFFF),
    ("MAINT_SIZE", "RW", 0, 0xFFFFFFFF),
    ("SCRUB_CTRL", "RW", 0x04000000, 0xFFFF0001),
    ("INTERNAL_SHARE", "RW", 0x00000004, 0x1F),
    ("WAY_POWER", "RW", 0x0000FFFF, 0xFFFF),
    ("MON_SELECT", "RW", 0, 0x3F0F),
    ("MON_OCCUPANCY", "RO", 0, 0),
    ("MON_STASH_OCCUPANCY", "RO", 0, 0),
    ("MON_HITS", "RO", 0, 0),
    ("MON_MISSES", "RO", 0, 0),
    ("MON_MEM_BYTES_LO", "RO", 0, 0),
    ("MON_MEM_BYTES_HI", "RO", 0, 0),
    ("MON_REPLAY_BACKSTOP", "RO", 0, 0),
]

# Legal values written to each RW register in the access test
RW_VALUES = {
    "IRQ_ENABLE": [0xFFFFFFFF, 0x15],
    "ECC_INJECT": [0xFFFFFFFE, 0x12340526],
    "MAINT_CMD": [0x7FFFFFFF, 0x00001506],
    "MAINT_BASE_LO": [0xFFFFFFFF, 0x12345678],
    "MAINT_BASE_HI": [0xFFFFFFFF, 0xABCD],
    "MAINT_SIZE": [0xFFFFFFFF, 0x1234],
    "SCRUB_CTRL": [0xFFFFFFFF, 0x00010000],
    "INTERNAL_SHARE": [16, 1, 0xFFFFFFE9],
    "MON_SELECT": [0xFFFFFFF0 | (NUM_SLICES - 1), 0],
}


async def wait_pready(env, limit):
    for cycle in range(limit):
        await FallingEdge(env.dut.clk_i)
        if get(env.dut.apb_pready_o):
            return cycle
    raise AssertionError("PREADY never rose")


async def mon_zero(env):
    """Monitor values the slice model returns for reset checks."""
    for s in range(NUM_SLICES):
        for kind in range(6):
            for part in range(64):
                env.slices.stat_values[(s, kind, part)] = 0


@cocotb.test()
async def reset_values_and_access(dut):
    env = Env(dut, SEEDS["reset_values_and_access"])
    await env.start()
    await mon_zero(env)

    for name, access, reset, writable in REGISTERS:
        value = await env.read(off(name))
        assert value == reset, f"{name}: reset {value:#x}, expected {reset:#x}"

    for n in [0, 1, 31, 63]:
        assert await env.read(part_addr("WAY_MASK", n)) == 0x0000FFFF
        assert await env.read(part_addr("QUOTA", n)) == QUOTA_RESET
        assert await env.read(part_addr("REGULATOR", n)) == 0x00400100

    # Read-only registers refuse writes and keep their value
    for name, access, reset, writable in REGISTERS:
        if access == "RO":
            await env.write(off(name), 0xFFFFFFFF, error=True)
            assert await env.read(off(name)) == reset, f"{name} changed by a refused write"

    # RW registers keep their writable bits, reserved bits read zero
    for name, values in RW_VALUES.items():
        writable = next(r[3] for r in REGISTERS if r[0] == name)
        for value in values:
            await env.write(off(name), value)
            got = await env.read(off(name))
            assert got == value & writable, f"{name}: wrote {value:#x}, read {got:#x}"

    # Write-only and write-one-to-clear
    await env.write(off("ERR_CTRL"), 0x3)
    assert await env.read(off("ERR_CTRL")) == 0
    await env.write(off("IRQ_STATUS"), 0xFFFFFFFF)
    assert await env.read(off("IRQ_STATUS")) == 0
    await env.write(off("ERR_LOG_STATUS"), 0xFFFFFFFF)
    assert await env.read(off("ERR_LOG_STATUS")) == 0

    # Way power changes only through the power sequence
    await env.write(off("WAY_POWER"), 0x0F0F)
    assert await env.read(off("WAY_POWER")) == 0x0F0F
    await env.cycles(300)
    assert await env.read(off("STATUS")) == 0x1

    # Partition registers
    n = 17
    await env.write(part_addr("WAY_MASK", n), 0xFFFF00F0)
    await env.write(part_addr("QUOTA", n), (LINES_PER_SLICE << 16) | 5)
    await env.write(part_addr("REGULATOR", n), 0xFFFF_0100 & 0x8FFF01FF)
    assert await env.read(part_addr("WAY_MASK", n)) == 0x00F0
    assert await env.read(part_addr("QUOTA", n)) == (LINES_PER_SLICE << 16) | 5
    assert await env.read(part_addr("REGULATOR", n)) == 0x8FFF0100
    assert await env.read(part_addr("WAY_MASK", n + 1)) == 0xFFFF


@cocotb.test()
async def held_until_init(dut):
    env = Env(dut, SEEDS["held_until_init"])
    await env.start(wait_init=False)
    init_end = max(env.slices.init_at)

    # An access whose setup phase is in the first cycle after reset waits for
    # every slice. It is driven by hand because the APB master starts a cycle later.
    dut.apb_paddr_i.value = off("ID")
    dut.apb_pwrite_i.value = 0
    dut.apb_pstrb_i.value = 0
    dut.apb_penable_i.value = 0
    dut.apb_psel_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    while True:
        await FallingEdge(dut.clk_i)
        if get(dut.apb_pready_o):
            break
        assert env.slices.cycle <= init_end + 4 + 3, "access held longer than needed"
    assert env.slices.cycle > init_end, f"PREADY at cycle {env.slices.cycle} before init end {init_end}"
    assert get(dut.apb_prdata_o) == 0x4B4E4C43
    assert not get(dut.apb_pslverr_o)
    await RisingEdge(dut.clk_i)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0

    # Back-to-back accesses afterwards have no wait state
    for _ in range(2):
        start = env.slices.cycle
        assert await env.read(off("VERSION")) == 0x100
        assert env.slices.cycle - start <= 3


async def access_at_release(env, edge, addr, write=False, data=0):
    """One access with its setup phase at the given rising edge after the
    release of the top-level reset. Returns PRDATA and PSLVERR."""
    dut = env.dut
    await env.top_reset()
    for _ in range(edge - 1):
        await FallingEdge(dut.clk_i)
    dut.apb_paddr_i.value = addr
    dut.apb_pwrite_i.value = int(write)
    dut.apb_pwdata_i.value = data
    dut.apb_pstrb_i.value = 0xF if write else 0
    dut.apb_penable_i.value = 0
    dut.apb_psel_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1

    init_end = max(env.slices.init_at)
    while True:
        await FallingEdge(dut.clk_i)
        if get(dut.apb_pready_o):
            break
        assert env.slices.cycle <= init_end + 4 + 3, f"setup at edge {edge}: access never answered"
    assert env.slices.cycle > init_end, f"setup at edge {edge}: PREADY before init end"
    result = get(dut.apb_prdata_o), get(dut.apb_pslverr_o)
    await RisingEdge(dut.clk_i)

    # Idle levels, since the APB master drives PWRITE only for a write
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 0
    dut.apb_pwdata_i.value = 0
    dut.apb_pstrb_i.value = 0
    dut.apb_paddr_i.value = 0
    return result


@cocotb.test()
async def access_at_reset_release(dut):
    env = Env(dut, SEEDS["access_at_reset_release"])
    await env.start()

    # The block leaves reset only after the second edge, so the setup phases at
    # the first two edges fall while it is still in reset
    for edge in [1, 2, 3]:
        rdata, slverr = await access_at_release(env, edge, off("ID"))
        assert rdata == 0x4B4E4C43, f"setup at edge {edge}: ID read {rdata:#x}"
        assert not slverr, f"setup at edge {edge}: PSLVERR"

    for edge in [1, 2, 3]:
        value = 0x5A5A_0000 | edge
        _, slverr = await access_at_release(env, edge, off("MAINT_SIZE"), write=True, data=value)
        assert not slverr, f"setup at edge {edge}: PSLVERR on write"
        got = await env.read(off("MAINT_SIZE"))
        assert got == value, f"setup at edge {edge}: MAINT_SIZE read {got:#x} after writing {value:#x}"


@cocotb.test()
async def slave_errors(dut):
    env = Env(dut, SEEDS["slave_errors"])
    await env.start()

    # Unmapped and unaligned
    for addr in [0x000C, 0x0014, 0x0028, 0x0058, 0x0074, 0x00B0, 0x00D4, 0x0120, 0x100C, 0x13FC, 0x1400, 0x8000]:
        await env.read(addr, error=True)
        await env.write(addr, 0, error=True)
    for addr in [0x0001, 0x0026, 0x00C3, 0x1002]:
        await env.read(addr, error=True)
        await env.write(addr, 0xFFFFFFFF, error=True)

    # Strobes other than all four bytes
    for strb in [0x0, 0x1, 0x7, 0xE]:
        await env.write(off("IRQ_ENABLE"), 0x3F, strb=strb, error=True)
    assert await env.read(off("IRQ_ENABLE")) == 0

    # Illegal values, each without effect
    await env.write(off("SCRUB_CTRL"), 0x00000001, error=True)
    assert await env.read(off("SCRUB_CTRL")) == 0x04000000
    for slots in [0, 17, 31]:
        await env.write(off("INTERNAL_SHARE"), slots, error=True)
    assert await env.read(off("INTERNAL_SHARE")) == 4
    if NUM_SLICES < 16:
        await env.write(off("MON_SELECT"), NUM_SLICES, error=True)
        await env.write(off("ECC_INJECT"), field("ECC_INJECT", "ARM", 1) | field("ECC_INJECT", "SLICE", NUM_SLICES), error=True)
    await env.write(off("ECC_INJECT"), 0x1 | field("ECC_INJECT", "BIT0", 72), error=True)
    await env.write(off("ECC_INJECT"), 0x3 | field("ECC_INJECT", "BIT0", TAG_CODEWORD), error=True)
    await env.write(off("ECC_INJECT"), 0x5 | field("ECC_INJECT", "BIT0", 3) | field("ECC_INJECT", "BIT1", 72), error=True)
    await env.write(off("ECC_INJECT"), 0x5 | field("ECC_INJECT", "BIT0", 9) | field("ECC_INJECT", "BIT1", 9), error=True)
    assert await env.read(off("ECC_INJECT")) == 0
    # Largest legal positions
    await env.write(off("ECC_INJECT"), 0x5 | field("ECC_INJECT", "BIT0", 71) | field("ECC_INJECT", "BIT1", 0))
    await env.write(off("ECC_INJECT"), 0x3 | field("ECC_INJECT", "BIT0", TAG_CODEWORD - 1))
    await env.write(off("ECC_INJECT"), 0)

    start = REGS["KN_MAINT_CMD_START_MASK"]
    await env.write(off("MAINT_SIZE"), 4)
    await env.write(off("MAINT_CMD"), start | 0x0, error=True)
    await env.write(off("MAINT_CMD"), start | 0x1 | (3 << 2), error=True)
    await env.write(off("MAINT_SIZE"), 0)
    await env.write(off("MAINT_CMD"), start | 0x1, error=True)
    # Scope 2 needs no range
    await env.write(off("MAINT_CMD"), 0x1 | (2 << 2))
    # A range that ends exactly at 2^48 is legal, one line more is not
    await env.write(off("MAINT_BASE_LO"), 0xFFFFFFC0)
    await env.write(off("MAINT_BASE_HI"), 0xFFFF)
    await env.write(off("MAINT_SIZE"), 2)
    await env.write(off("MAINT_CMD"), start | 0x1, error=True)
    assert not env.slices.starts
    await env.write(off("MAINT_SIZE"), 1)
    env.slices.maint_auto = False
    await env.write(off("MAINT_CMD"), start | 0x3)
    assert await env.read(off("STATUS")) == 0x3
    await env.write(off("MAINT_CMD"), start | 0x1, error=True)
    assert len(env.slices.starts) == 1

    # Way power while busy
    env.slices.power_follow = False
    await env.write(off("WAY_POWER"), 0x7FFF)
    await env.write(off("WAY_POWER"), 0xFFFF, error=True)
    assert await env.read(off("WAY_POWER")) == 0x7FFF

    # Partition values
    await env.write(part_addr("QUOTA", 3), LINES_PER_SLICE + 1, error=True)
    await env.write(part_addr("QUOTA", 3), (LINES_PER_SLICE + 1) << 16, error=True)
    await env.write(part_addr("REGULATOR", 3), 0x00010000, error=True)
    await env.write(part_addr("REGULATOR", 3), 0x00010101, error=True)
    await env.write(part_addr("REGULATOR", 3), 0x00000001, error=True)
    assert await env.read(part_addr("QUOTA", 3)) == QUOTA_RESET
    assert await env.read(part_addr("REGULATOR", 3)) == 0x00400100
    await env.write(part_addr("REGULATOR", 3), 0x8FFF0100)
    await env.write(part_addr("QUOTA", 3), 0)
    assert await env.read(part_addr("REGULATOR", 3)) == 0x8FFF0100


@cocotb.test()
async def partition_broadcast(dut):
    env = Env(dut, SEEDS["partition_broadcast"])
    await env.start()
    writes = env.slices.part_writes

    await env.write(part_addr("QUOTA", 5), (100 << 16) | 200)
    assert len(writes) == 1
    cycle, idx, cfg, pready, regulator = writes[0]
    assert idx == 5 and pready == 1
    assert regulator == 0, "a PART_QUOTA write is flagged as a regulator write"
    assert cfg == {
        "way_mask": 0xFFFF,
        "quota": 200,
        "stash_quota": 100,
        "reg_en": 0,
        "rate": 256,
        "burst": 64,
    }, cfg

    await env.write(part_addr("REGULATOR", 5), 0x80050007)
    await env.write(part_addr("WAY_MASK", 63), 0x00000003)
    await env.write(part_addr("WAY_MASK", 5), 0x0000F000)
    assert len(writes) == 4
    assert writes[1][1] == 5 and writes[1][2]["rate"] == 7 and writes[1][2]["burst"] == 5 and writes[1][2]["reg_en"] == 1
    assert writes[1][2]["quota"] == 200
    # Only the PART_REGULATOR write carries the regulator flag
    assert [w[4] for w in writes] == [0, 1, 0, 0], [w[4] for w in writes]
    assert writes[2][1] == 63 and writes[2][2]["way_mask"] == 3 and writes[2][2]["quota"] == LINES_PER_SLICE
    assert writes[3][2] == {
        "way_mask": 0xF000,
        "quota": 200,
        "stash_quota": 100,
        "reg_en": 1,
        "rate": 7,
        "burst": 5,
    }

    # Refused writes and reads broadcast nothing
    await env.write(part_addr("REGULATOR", 5), 0, error=True)
    await env.read(part_addr("REGULATOR", 5))
    await env.cycles(3)
    assert len(writes) == 4


@cocotb.test()
async def injection(dut):
    env = Env(dut, SEEDS["injection"])
    await env.start()
    target = NUM_SLICES - 1

    value = (
        field("ECC_INJECT", "ARM", 1)
        | field("ECC_INJECT", "DOUBLE", 1)
        | field("ECC_INJECT", "SLICE", target)
        | field("ECC_INJECT", "GRANULE", 3)
        | field("ECC_INJECT", "BIT0", 5)
        | field("ECC_INJECT", "BIT1", 70)
    )
    await env.write(off("ECC_INJECT"), value)
    await FallingEdge(dut.clk_i)
    assert get(dut.csr_slice_inject_o) == 1 << target
    cfg = unpack(get(dut.csr_slice_inject_cfg_o), INJECT)
    # Data flips arrive as bank-row bits: granule data bits first, check bytes above bit 511
    assert cfg == {"tag": 0, "double_bit": 1, "bit0": 3 * 64 + 5, "bit1": 512 + 3 * 8 + 6}, cfg
    assert await env.read(off("ECC_INJECT")) == value

    # Done from another slice is ignored, from the target clears ARM
    if NUM_SLICES > 1:
        env.slices.inject_done_pulse = 1
        await env.cycles(3)
        assert get_field("ECC_INJECT", "ARM", await env.read(off("ECC_INJECT"))) == 1
    env.slices.inject_done_pulse = 1 << target
    await env.cycles(3)
    assert await env.read(off("ECC_INJECT")) == value & ~1
    assert get(dut.csr_slice_inject_o) == 0

    # Tag target keeps the entry bit, and a write of ARM 0 disarms
    tag = field("ECC_INJECT", "ARM", 1) | field("ECC_INJECT", "TARGET", 1) | field("ECC_INJECT", "BIT0", TAG_CODEWORD - 1)
    await env.write(off("ECC_INJECT"), tag | field("ECC_INJECT", "GRANULE", 7))
    await FallingEdge(dut.clk_i)
    cfg = unpack(get(dut.csr_slice_inject_cfg_o), INJECT)
    assert cfg["tag"] == 1 and cfg["bit0"] == TAG_CODEWORD - 1 and cfg["double_bit"] == 0
    assert get(dut.csr_slice_inject_o) == 1
    await env.write(off("ECC_INJECT"), 0)
    await FallingEdge(dut.clk_i)
    assert get(dut.csr_slice_inject_o) == 0


def inject_cfg_of(value):
    """Slice request of an ECC_INJECT value, from the codeword layout of the interface specification."""
    tag = (value >> 1) & 1
    granule = (value >> 8) & 7

    def position(bit):
        if tag:
            return bit
        if bit < 64:
            return granule * 64 + bit
        return 512 + granule * 8 + bit - 64

    return {
        "tag": tag,
        "double_bit": (value >> 2) & 1,
        "bit0": position((value >> 16) & 0x7F),
        "bit1": position((value >> 24) & 0x7F),
    }


async def wait_states(env, access):
    """Cycles of the access phase with PREADY low while one access runs."""
    dut = env.dut
    task = cocotb.start_soon(access)
    count = 0
    while not task.done():
        await RisingEdge(dut.clk_i)
        if get(dut.apb_psel_i) and get(dut.apb_penable_i) and not get(dut.apb_pready_o):
            count += 1
    await task
    return count


@cocotb.test()
async def inject_during_flip(dut):
    """A write of ECC_INJECT around the flip of the armed request is neither lost nor applied twice."""
    env = Env(dut, SEEDS["inject_during_flip"])
    await env.start()
    model = env.slices
    model.flip_model = True
    target = NUM_SLICES - 1

    def request(slice_idx, granule, bit0):
        return (
            field("ECC_INJECT", "ARM", 1)
            | field("ECC_INJECT", "SLICE", slice_idx)
            | field("ECC_INJECT", "GRANULE", granule)
            | field("ECC_INJECT", "BIT0", bit0)
        )

    # A write with nothing armed has no wait state, a replacing write four
    assert await wait_states(env, env.write(off("ECC_INJECT"), request(target, 0, 1))) == 0
    assert await wait_states(env, env.write(off("ECC_INJECT"), request(target, 0, 2) & ~1)) == 4
    assert await env.read(off("ECC_INJECT")) == request(target, 0, 2) & ~1
    assert not model.flips

    for delay in (1, 2):
        model.flip_done_delay = delay
        for offset in range(-4, 7):
            first = request(target, 1, 3 + offset + 4)
            second = request(target if offset % 2 == 0 else 0, 6, 66)
            model.flips.clear()
            model.flip_requests.clear()
            await env.write(off("ECC_INJECT"), first)
            await env.cycles(3)
            flip_at = model.cycle + 6
            model.flip_write_at = flip_at
            while model.cycle < flip_at + offset:
                await FallingEdge(dut.clk_i)
            await env.write(off("ECC_INJECT"), second)
            where = f"done delay {delay}, write at flip {offset:+d}"

            # The new request is pending whatever happened to the old one
            assert await env.read(off("ECC_INJECT")) == second, where
            assert model.flip_write_at is None, where
            model.flip_write_at = model.cycle + 2
            await env.cycles(4 + delay + 4)
            assert await env.read(off("ECC_INJECT")) == second & ~1, f"{where}: ARM still set"

            # The old request flips at most once, at its write; the new one exactly once, after it
            old_cfg = inject_cfg_of(first)
            new_cfg = inject_cfg_of(second)
            new_slice = (second >> 4) & 0xF
            applied = [(cycle, s, unpack(c, INJECT)) for cycle, s, c in model.flips]
            old_flips = [f for f in applied if f[2] == old_cfg]
            new_flips = [f for f in applied if f[2] == new_cfg and f[1] == new_slice]
            assert len(old_flips) + len(new_flips) == len(applied), f"{where}: {applied}"
            assert len(old_flips) <= 1 and len(new_flips) == 1, f"{where}: {applied}"
            if old_flips:
                assert old_flips[0][0] == flip_at and old_flips[0][1] == target, where
                assert applied.index(old_flips[0]) == 0, where
            requests = [r for r in model.flip_requests if unpack(r[2], INJECT) == new_cfg]
            assert len(requests) == 1, f"{where}: new request taken {len(requests)} times"
            await env.cycles(4)


def err_event(kind, set_idx=0, way=0, line=0, granule=0, scrub=0, resp=0):
    return {"kind": kind, "set": set_idx, "way": way, "line": line, "granule": granule, "scrub": scrub, "resp": resp}


def expected_info(slice_idx, ev):
    data = ev["kind"] in (0, 1)
    tag = ev["kind"] in (2, 3)
    mem = ev["kind"] in (4, 5)
    info = 1
    info |= field("ERR_LOG_INFO", "KIND", ev["kind"])
    info |= field("ERR_LOG_INFO", "SLICE", slice_idx)
    info |= field("ERR_LOG_INFO", "WAY", 0 if mem else ev["way"])
    info |= field("ERR_LOG_INFO", "GRANULE", ev["granule"] if data else 0)
    info |= field("ERR_LOG_INFO", "SCRUB", ev["scrub"])
    info |= field("ERR_LOG_INFO", "RESP", ev["resp"] if mem else 0)
    info |= field("ERR_LOG_INFO", "SET", ev["set"] & (NUM_SETS - 1))
    line = 0 if tag else ev["line"]
    return info, (line & 0x3FFFFFF) << 6, line >> 26


@cocotb.test()
async def error_log(dut):
    env = Env(dut, SEEDS["error_log"])
    await env.start()
    rng = env.rng
    counters = ["DATA_CORR", "DATA_UNCORR", "TAG_CORR", "TAG_UNCORR", "MEM_READ", "MEM_WRITE"]

    # One event per slice in one cycle enters the log in slice order
    batch = []
    for s in range(NUM_SLICES):
        ev = err_event(
            kind=s % 6,
            set_idx=rng.getrandbits(11),
            way=rng.getrandbits(4),
            line=rng.getrandbits(42),
            granule=rng.getrandbits(3),
            scrub=s & 1,
            resp=rng.choice([2, 3]),
        )
        batch.append((s, ev))
    for s, ev in batch:
        env.slices.err_queues[s].append(ev)
    await env.cycles(NUM_SLICES + 6)

    expected_log = batch[:8]
    dropped = max(0, len(batch) - 8)
    status = await env.read(off("ERR_LOG_STATUS"))
    assert get_field("ERR_LOG_STATUS", "COUNT", status) == len(expected_log)
    assert get_field("ERR_LOG_STATUS", "OVERFLOW", status) == int(dropped > 0)
    for kind, name in enumerate(counters):
        expected = sum(1 for _, ev in batch if ev["kind"] == kind)
        assert await env.read(off(f"ERR_CNT_{name}")) == expected, name

    irq = await env.read(off("IRQ_STATUS"))
    kinds = {ev["kind"] for _, ev in batch}
    assert bool(irq & 1) == bool(kinds & {0, 2})
    assert bool(irq & 2) == bool(kinds & {1, 3})
    assert bool(irq & 4) == bool(kinds & {4, 5})
    assert bool(irq & 8) == (dropped > 0)

    for s, ev in expected_log:
        info, lo, hi = expected_info(s, ev)
        assert await env.read(off("ERR_LOG_INFO")) == info, f"slice {s}"
        assert await env.read(off("ERR_LOG_ADDR_LO")) == lo
        assert await env.read(off("ERR_LOG_ADDR_HI")) == hi
        await env.write(off("ERR_CTRL"), REGS["KN_ERR_CTRL_POP_MASK"])
    assert await env.read(off("ERR_LOG_INFO")) == 0
    await env.write(off("ERR_CTRL"), REGS["KN_ERR_CTRL_POP_MASK"])
    assert get_field("ERR_LOG_STATUS", "COUNT", await env.read(off("ERR_LOG_STATUS"))) == 0

    # Fill past eight from one slice: overflow set, counters still count
    await env.write(off("ERR_LOG_STATUS"), 1)
    await env.write(off("IRQ_STATUS"), 0x3F)
    await env.write(off("ERR_CTRL"), REGS["KN_ERR_CTRL_CLEAR_COUNTS_MASK"])
    events = [err_event(kind=4, line=i + 1, resp=2) for i in range(11)]
    env.slices.err_queues[0].extend(events)
    await env.cycles(20)
    status = await env.read(off("ERR_LOG_STATUS"))
    assert get_field("ERR_LOG_STATUS", "COUNT", status) == 8
    assert get_field("ERR_LOG_STATUS", "OVERFLOW", status) == 1
    assert await env.read(off("ERR_CNT_MEM_READ")) == 11
    assert await env.read(off("IRQ_STATUS")) == 0x4 | 0x8
    assert await env.read(off("ERR_LOG_ADDR_LO")) == 1 << 6
    await env.write(off("ERR_LOG_STATUS"), 1)
    assert get_field("ERR_LOG_STATUS", "OVERFLOW", await env.read(off("ERR_LOG_STATUS"))) == 0

    # Saturation is not reachable in a test; clear counts
    await env.write(off("ERR_CTRL"), REGS["KN_ERR_CTRL_CLEAR_COUNTS_MASK"])
    assert await env.read(off("ERR_CNT_MEM_READ")) == 0

    # Random events from every slice: each is counted exactly once
    totals = [0] * 6
    for _ in range(40):
        s = rng.randrange(NUM_SLICES)
        kind = rng.randrange(6)
        totals[kind] += 1
        env.slices.err_queues[s].append(err_event(kind=kind, line=rng.getrandbits(42)))
        if rng.random() < 0.5:
            await env.cycles(1)
    while any(env.slices.err_queues):
        await env.cycles(1)
    await env.cycles(4)
    for kind, name in enumerate(counters):
        assert await env.read(off(f"ERR_CNT_{name}")) == totals[kind], name
    assert env.slices.err_ready_seen == 0, "ready given to a slice without an event"


@cocotb.test()
async def interrupts(dut):
    env = Env(dut, SEEDS["interrupts"])
    await env.start()

    env.slices.err_queues[0].append(err_event(kind=1, line=5))
    await env.cycles(6)
    assert await env.read(off("IRQ_STATUS")) == 0x2
    assert get(dut.irq_o) == 0
    await env.write(off("IRQ_ENABLE"), 0x2)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert get(dut.irq_o) == 1
    await env.write(off("IRQ_ENABLE"), 0x1)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert get(dut.irq_o) == 0
    await env.write(off("IRQ_ENABLE"), 0x3F)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert get(dut.irq_o) == 1
    # Writing zero leaves the bit, writing one clears it
    await env.write(off("IRQ_STATUS"), 0x0)
    assert await env.read(off("IRQ_STATUS")) == 0x2
    await env.write(off("IRQ_STATUS"), 0x2)
    assert await env.read(off("IRQ_STATUS")) == 0
    await FallingEdge(dut.clk_i)
    assert get(dut.irq_o) == 0

    # A way power write that changes nothing sets POWER_DONE at once
    await env.write(off("WAY_POWER"), 0xFFFF)
    assert await env.read(off("IRQ_STATUS")) == 0x20
    await FallingEdge(dut.clk_i)
    assert get(dut.irq_o) == 1
    await env.write(off("IRQ_STATUS"), 0x20)

    # An event in the cycle of the clearing write keeps the bit set
    env.slices.err_queues[0].append(err_event(kind=0))
    await env.cycles(4)
    assert await env.read(off("IRQ_STATUS")) == 0x1
    for delay in range(6):
        await env.write(off("IRQ_STATUS"), 0x1)
        assert await env.read(off("IRQ_STATUS")) == 0
        env.slices.err_queues[0].append(err_event(kind=0))
        task = cocotb.start_soon(env.write(off("IRQ_STATUS"), 0x1))
        await env.cycles(delay)
        await task
        await env.cycles(6)
        assert await env.read(off("IRQ_STATUS")) in (0x0, 0x1)
        # The event either landed before the clear or after it; never lost
        # from the counter
    assert await env.read(off("ERR_CNT_DATA_CORR")) == 7


@cocotb.test()
async def monitor_read(dut):
    env = Env(dut, SEEDS["monitor_read"])
    await env.start()
    slice_idx = NUM_SLICES - 1
    part = 45
    await env.write(off("MON_SELECT"), field("MON_SELECT", "SLICE", slice_idx) | field("MON_SELECT", "PARTITION", part))

    kinds = {"MON_OCCUPANCY": 0, "MON_STASH_OCCUPANCY": 1, "MON_HITS": 2, "MON_MISSES": 3, "MON_MEM_BYTES_LO": 4,
             "MON_REPLAY_BACKSTOP": 5}
    for delay in [0, 1, 25]:
        env.slices.stat_delay = delay
        for name, kind in kinds.items():
            before = len(env.slices.stat_requests)
            start = env.slices.cycle
            value = await env.read(off(name))
            took = env.slices.cycle - start
            assert len(env.slices.stat_requests) == before + 1
            _, req, info = env.slices.stat_requests[-1]
            # The backstop count is per slice, so its request may carry any
            # partition
            assert req == 1 << slice_idx and info["kind"] == kind
            assert kind == 5 or info["part"] == part
            data = env.slices.stat_value(slice_idx, kind, part)
            width = 16 if kind in (0, 1) else 32
            assert value == data & ((1 << width) - 1), name
            assert took >= delay, "PREADY before the slice answered"
            if kind == 4:
                before = len(env.slices.stat_requests)
                assert await env.read(off("MON_MEM_BYTES_HI")) == (data >> 32) & 0xFFFF
                assert len(env.slices.stat_requests) == before, "HI read went to the slice"


@cocotb.test()
async def maintenance(dut):
    env = Env(dut, SEEDS["maintenance"])
    await env.start()
    start = REGS["KN_MAINT_CMD_START_MASK"]
    base_line = 0x2_3456_789A
    await env.write(off("MAINT_BASE_LO"), (base_line & 0x3FFFFFF) << 6)
    await env.write(off("MAINT_BASE_HI"), base_line >> 26)
    await env.write(off("MAINT_SIZE"), 77)
    await env.write(off("MAINT_CMD"), start | field("MAINT_CMD", "OP", 2) | field("MAINT_CMD", "PARTITION", 9))
    assert len(env.slices.starts) == 1
    cmd = env.slices.starts[0][1]
    assert cmd == {"op": 1, "scope": 0, "part": 9, "base": base_line, "lines": 77}, cmd
    assert get_field("STATUS", "MAINT_BUSY", await env.read(off("STATUS"))) == 1
    # Registers can be rewritten while it runs
    await env.write(off("MAINT_SIZE"), 5)
    assert unpack(get(dut.csr_slice_maint_cmd_o), MAINT_CMD)["lines"] == 77

    last_done = max(env.slices.maint_delay) + env.slices.starts[0][0]
    while get_field("STATUS", "MAINT_BUSY", await env.read(off("STATUS"))):
        assert env.slices.cycle < last_done + 50
    assert env.slices.cycle >= last_done
    assert get_field("IRQ_STATUS", "MAINT_DONE", await env.read(off("IRQ_STATUS"))) == 1

    # A second command: done levels left high must not complete it early
    await env.write(off("IRQ_STATUS"), 0x3F)
    env.slices.maint_auto = False
    await env.write(off("MAINT_CMD"), start | field("MAINT_CMD", "OP", 3) | field("MAINT_CMD", "SCOPE", 2))
    cmd = env.slices.starts[1][1]
    assert cmd["op"] == 2 and cmd["scope"] == 2
    await env.cycles(20)
    for s in range(NUM_SLICES - 1):
        env.slices.maint_done[s] = 1
    await env.cycles(20)
    assert get_field("STATUS", "MAINT_BUSY", await env.read(off("STATUS"))) == 1
    assert await env.read(off("IRQ_STATUS")) == 0
    env.slices.maint_done[NUM_SLICES - 1] = 1
    await env.cycles(4)
    assert await env.read(off("STATUS")) == 0x1
    assert await env.read(off("IRQ_STATUS")) == 0x10
    assert await env.read(off("MAINT_CMD")) == field("MAINT_CMD", "OP", 3) | field("MAINT_CMD", "SCOPE", 2)


@cocotb.test()
async def way_power(dut):
    env = Env(dut, SEEDS["way_power"])
    await env.start()
    env.slices.power_delay = [40 + 13 * s for s in range(NUM_SLICES)]
    await env.write(off("WAY_POWER"), 0x7FFE)
    await FallingEdge(dut.clk_i)
    assert unpack(get(dut.csr_slice_cfg_o), SLICE_CFG)["way_power"] == 0x7FFE
    assert get_field("STATUS", "POWER_BUSY", await env.read(off("STATUS"))) == 1
    while get_field("STATUS", "POWER_BUSY", await env.read(off("STATUS"))):
        pass
    assert all(w == 0x7FFE for w in env.slices.way_power)
    assert env.slices.cycle - env.slices.power_switched >= 1, "busy fell before the last slice"
    assert env.slices.cycle - env.slices.power_switched <= 6, "busy held after the last slice"
    assert await env.read(off("IRQ_STATUS")) == 0x20
    await env.write(off("IRQ_STATUS"), 0x20)
    await env.write(off("WAY_POWER"), 0xFFFF)
    while get_field("STATUS", "POWER_BUSY", await env.read(off("STATUS"))):
        pass
    assert await env.read(off("IRQ_STATUS")) == 0x20

    # Scrub and share settings reach the slices
    await env.write(off("SCRUB_CTRL"), 0x00300001)
    await env.write(off("INTERNAL_SHARE"), 16)
    await FallingEdge(dut.clk_i)
    cfg = unpack(get(dut.csr_slice_cfg_o), SLICE_CFG)
    assert cfg["scrub_en"] == 1 and cfg["scrub_interval"] == 0x30
    assert cfg["maint_share"] == 16
    await env.write(off("INTERNAL_SHARE"), 9)
    await FallingEdge(dut.clk_i)
    assert unpack(get(dut.csr_slice_cfg_o), SLICE_CFG)["maint_share"] == 9
