"""cocotb tests of kn_dist."""

import os

import cocotb
from cocotb.clock import Clock

from dist_env import ADDR_W, DistEnv, Req, TbError, check
from model.axi import Burst

SEED = int(os.environ["KN_SEED"])
RANDOM_BURSTS = int(os.environ["KN_RANDOM_BURSTS"])


async def start(dut, seed=SEED, init_delay=20):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    env = DistEnv(dut, seed)
    await reset(env, init_delay=init_delay)
    return env


async def reset(env, cycles=4, init_delay=20):
    dut = env.dut
    dut.rst_ni.value = 0
    env.set_init_done(0)
    env.reset_models()
    env.drive_idle()
    for _ in range(cycles):
        await env.cycle_step()
    dut.rst_ni.value = 1
    for _ in range(init_delay):
        await env.cycle_step()
    env.set_init_done(1)


def queue_random(env, bursts, ids):
    for port in range(env.num_ports):
        for _ in range(bursts):
            if env.rng.random() < 0.5:
                env.queue_read(port, env.random_req(False, ids))
            else:
                env.queue_write(port, env.random_req(True, ids))


def shape_reqs(env):
    """Every INCR and WRAP shape of one to four beats, at edge offsets."""
    base = 0x1234_0000
    reqs = []
    for size in range(7):
        nbytes = 1 << size
        for length in range(4):
            offsets = {0, 1, 31, 32, 33, 48, 63, 64 - nbytes, 65, 127, 200}
            for offset in sorted(offsets):
                reqs.append(Req(length % 3, base + offset, length, size, Burst.INCR))
            if length != 2:
                for offset in range(0, 256, max(nbytes, 16)):
                    reqs.append(Req(3, base + offset, length, size, Burst.WRAP))
        base += 0x1_0000
    reqs.append(Req(5, base, 0, 6, Burst.FIXED))
    reqs.append(Req(5, base + 8, 7, 3, Burst.INCR))
    reqs.append(Req(6, base + 60, 1, 3, Burst.INCR, lock=1))
    reqs.append(Req(6, base + 8, 3, 3, Burst.INCR, lock=1))
    return reqs


@cocotb.test()
async def random_traffic(dut):
    """Random bursts from every port, out-of-order slices, R and B backpressure."""
    env = await start(dut)
    queue_random(env, RANDOM_BURSTS, [0, 1, 2, 3, 255])
    await env.drain()
    dut._log.info(f"R bursts {env.sb.r_bursts}, B {env.sb.b_bursts}, cycles {env.cycle}")
    check(env.sb.r_bursts > 0 and env.sb.b_bursts > 0, "no traffic completed")


@cocotb.test()
async def one_id_traffic(dut):
    """Every burst on one ID: the per-ID chains are as long as they get."""
    env = await start(dut)
    env.rready_rate = 0.5
    queue_random(env, RANDOM_BURSTS // 2, [7])
    await env.drain()


@cocotb.test()
async def shapes(dut):
    """Directed sweep of burst shapes, reads and writes, from every port."""
    env = await start(dut)
    for port in range(env.num_ports):
        for req in shape_reqs(env):
            env.queue_read(port, req)
            env.queue_write(port, req)
    await env.drain(limit=60000)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then traffic again from the first open cycle."""
    env = await start(dut)
    queue_random(env, 100, [0, 1, 2])
    for _ in range(150):
        await env.cycle_step()
    check(env.busy(), "traffic finished before the reset")
    await reset(env, init_delay=10)
    queue_random(env, 60, [0, 1, 2])
    await env.drain()
    # Short reset with the masters waiting on the closed readies
    queue_random(env, 20, [1])
    for _ in range(3):
        await env.cycle_step()
    await reset(env, cycles=1, init_delay=3)
    queue_random(env, 20, [1])
    await env.drain()


def stream_lines(env, slice_index, count):
    addr = 0x4_0000
    lines = []
    while len(lines) < count:
        addr = env.cfg.line_in_slice(slice_index, addr)
        lines.append(addr)
        addr += 64
    return lines


def full_rate(env, latency):
    """Reads offered and R taken every cycle, slices answering in a fixed latency."""
    env.ar_rate = 1.0
    env.rready_rate = 1.0
    env.pop_jitter = 0
    env.latency_min = env.latency_max = latency


async def measure_stream(dut, rsp_credits):
    env = await start(dut)
    env.rsp_credits = rsp_credits
    for model in env.slices:
        model.reset()
    full_rate(env, latency=10)
    env.in_order = True
    total = 2400
    for addr in stream_lines(env, 0, total):
        env.queue_read(0, Req(0, addr, 0, 6, Burst.INCR))
    warmup, window = 200, 2000
    for _ in range(warmup):
        await env.cycle_step()
    start_beats = env.sb.r_beats
    for _ in range(window):
        await env.cycle_step()
    rate = (env.sb.r_beats - start_beats) / window
    dut._log.info(f"one-port one-slice read stream, {rsp_credits} response credits: {rate:.3f} lines per cycle")
    with open(os.path.join(os.environ.get("KN_RESULTS", "."), f"dist_stream_{rsp_credits}.txt"), "w") as out:
        out.write(f"{rate:.4f}\n")
    await env.drain()
    return rate


@cocotb.test()
async def read_stream(dut):
    """One port streams single-line reads of one ID to one slice."""
    rate = await measure_stream(dut, 4)
    check(rate >= 0.95, f"stream rate {rate:.3f} below 0.95")


@cocotb.test()
async def read_stream_two_credits(dut):
    """The same stream if the response buffers were two deep: the credit
    loop through the registered buffer and the registered credit is four
    cycles, so two credits carry half a line per cycle."""
    rate = await measure_stream(dut, 2)
    check(abs(rate - 0.5) < 0.05, f"two-credit stream rate {rate:.3f}, expected 0.5")


@cocotb.test()
async def read_latency(dut):
    """Unloaded read: cycles the dist adds on each side of the slice."""
    env = await start(dut)
    full_rate(env, latency=1)
    for _ in range(5):
        await env.cycle_step()
    env.queue_read(0, Req(0, 0x8000, 0, 6, Burst.INCR))
    rvalid_cycle = None
    for _ in range(40):
        await env.cycle_step()
        if rvalid_cycle is None and int(dut.s_axi_rvalid_o.value) & 1:
            rvalid_cycle = env.cycle
    check(rvalid_cycle is not None, "no R beat")
    request = env.last_rd_flit_cycle - env.last_ar_cycle
    response = rvalid_cycle - env.last_rdata_cycle
    dut._log.info(
        f"AR handshake in cycle 0, header on the lane in cycle {request}, "
        f"slice answer on the lane in cycle {env.last_rdata_cycle - env.last_ar_cycle}, RVALID in cycle "
        f"{rvalid_cycle - env.last_ar_cycle}; dist adds {request} + {response} cycles"
    )
    with open(os.path.join(os.environ.get("KN_RESULTS", "."), "dist_latency.txt"), "w") as out:
        out.write(f"{request} {response}\n")
    check(request == 2, f"request side takes {request} cycles, budget 2")
    check(response == 2, f"response side takes {response} cycles, budget 2")
    await env.drain()


@cocotb.test()
async def read_stream_two_ports(dut):
    """Two ports stream single-line reads over both slices at once, in
    opposite slice order, so both slices answer both ports in most cycles.
    Every port must still get close to one line per cycle."""
    env = await start(dut)
    check(env.num_ports >= 2 and env.num_slices >= 2, "needs two ports and two slices")
    full_rate(env, latency=10)
    env.in_order = True
    total = 2400
    lines = [stream_lines(env, s, total // 2) for s in (0, 1)]
    for index in range(total // 2):
        for port in (0, 1):
            for s in ((0, 1) if port == 0 else (1, 0)):
                addr = lines[s][index] + (0x100_0000 if port == 1 else 0)
                env.queue_read(port, Req(0, env.cfg.line_in_slice(s, addr), 0, 6, Burst.INCR))
    warmup, window = 200, 2000
    for _ in range(warmup):
        await env.cycle_step()
    start_beats = env.sb.r_beats
    for _ in range(window):
        await env.cycle_step()
    rate = (env.sb.r_beats - start_beats) / (2 * window)
    dut._log.info(f"two-port two-slice read stream: {rate:.3f} lines per cycle per port")
    with open(os.path.join(os.environ.get("KN_RESULTS", "."), "dist_stream_two_ports.txt"), "w") as out:
        out.write(f"{rate:.4f}\n")
    check(rate >= 0.95, f"two-port stream rate {rate:.3f} per port, below 0.95")
    await env.drain()
