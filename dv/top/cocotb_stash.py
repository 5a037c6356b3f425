"""Stash quotas seen at the ports, with the partition counters taken from the model's ledger."""

import cocotb

import kn_cases
from model import ModelError, PartitionLedger, user
from top.env import KnTb
from top.memory import Timing
from top.stimulus import lines_of_slice, random_line

CASE = kn_cases.load("top_stash")["stash_hit_quota_of_line_partition"]
COUNTERS = ("occupancy", "stash_occupancy", "hits", "misses")


class StashRun:
    """Requests of one run, with every counter compared with the ledger after each step."""

    def __init__(self, tb):
        self.tb = tb
        self.ledger = PartitionLedger(tb.cfg)
        tb.model.ledger = self.ledger
        self.core = tb.ports[0]
        self.io = tb.ports[tb.cfg.num_core_ports]
        self.stashing = CASE["stashing"]
        self.owner = CASE["owner"]
        self.slices = range(tb.cfg.num_slices)
        self.mismatches = []
        self.steps = []

    async def set_stash_quota(self, partition, quota):
        await self.tb.regs.set_partition(partition, stash=quota)
        self.ledger.set_partition(partition, stash=quota)
        self.tb.quota.set_stash_quota(partition, quota)

    def stash_nowait(self, addr, partition=None):
        partition = self.stashing if partition is None else partition
        return self.io.write_line_nowait(addr, random_line(self.tb.rng), awid=1,
                                         user=user(partition=partition, stash=True))

    async def stash(self, addr, partition=None):
        await self.stash_nowait(addr, partition).wait()

    async def spaced(self, lines):
        """One stash at a time, each after the previous one's B and a gap."""
        for addr in lines:
            await self.stash(addr)
            await self.tb.cycles(CASE["spacing"])

    async def back_to_back(self, lines):
        """Stashes whose AW handshakes follow each other on the I/O port."""
        pending = [self.stash_nowait(addr) for addr in lines]
        for item in pending:
            await item.wait()

    async def core_read(self, addr, partition=None):
        partition = self.owner if partition is None else partition
        await self.core.read(addr, arid=2, user=user(partition=partition))

    async def check(self, step):
        """MON registers of both partitions in every slice against the ledger."""
        tb = self.tb
        await tb.drain()
        seen = {}
        for slice_index in self.slices:
            for partition in (self.stashing, self.owner):
                state = await tb.regs.monitor(slice_index, partition)
                expected = self.ledger.counters(slice_index, partition)
                observed = {name: state[name] for name in COUNTERS}
                seen[f"slice {slice_index} partition {partition}"] = {"expected": expected,
                                                                      "observed": observed}
                for name in COUNTERS:
                    if observed[name] != expected[name]:
                        self.mismatches.append(f"{step}: slice {slice_index} partition {partition} "
                                               f"{name} {observed[name]}, model {expected[name]}")
                try:
                    tb.quota.stash_occupancy(slice_index, partition, observed["stash_occupancy"],
                                             observed["occupancy"])
                except ModelError as error:
                    self.mismatches.append(f"{step}: {error}")
        self.steps.append({"step": step, "counters": seen})
        tb.dut._log.info(f"{step}: " + "; ".join(
            f"{key} stash {value['observed']['stash_occupancy']} (model {value['expected']['stash_occupancy']})"
            for key, value in seen.items()))


@cocotb.test()
async def stash_hit_quota_of_line_partition(dut):
    """Partition A stashes from the I/O port onto lines that the core port wrote for partition B.

    The stash quota checked on a hit is that of the line's partition, B,
    whose stash occupancy is the one that rises. B sits one below or at its
    stash quota while A has room, then A sits at its own quota while B has
    room. Core read hits clear stash bits to make room, and B's quota is
    lowered below its stash occupancy. Every step is followed by the
    counters of both partitions in every slice, each against the ledger.
    """
    tb = KnTb(dut, timing=Timing(read_latency=30, write_latency=30))
    await tb.start()
    run = StashRun(tb)
    cfg = tb.cfg
    owned = {s: lines_of_slice(cfg, s, CASE["owner_lines"], start=CASE["line_base"]) for s in run.slices}
    fresh = {s: lines_of_slice(cfg, s, CASE["stashing_lines"], start=CASE["stashing_base"]) for s in run.slices}

    def lines(*indices):
        return [owned[s][index] for index in indices for s in run.slices]

    # B's lines, written whole from the core port
    for addr in lines(*range(CASE["owner_lines"])):
        await run.core.write_line(addr, random_line(tb.rng), user=user(partition=run.owner))
    await run.set_stash_quota(run.stashing, CASE["stashing_quota"])
    await run.set_stash_quota(run.owner, CASE["owner_quota"])
    await run.check("B's lines written from the core port")

    # B stashes one of its own lines, then A stashes while B is one below its quota
    for addr in lines(0):
        await run.stash(addr, partition=run.owner)
    await run.check("B stashes its line 0")
    await run.spaced(lines(1))
    await run.check("A stashes B's line 1 with B one below its stash quota")

    # B at its quota: A's stashes are written and leave the bit clear
    await run.spaced(lines(2, 3))
    await run.check("A stashes B's lines 2 and 3, spaced, with B at its stash quota")
    await run.back_to_back(lines(4, 5))
    await run.check("A stashes B's lines 4 and 5, back to back, with B at its stash quota")
    await run.spaced(lines(1))
    await run.check("A stashes B's line 1 again, its stash bit already set")

    # A core read hit clears a stash bit, so B is one below again
    for addr in lines(0):
        await run.core_read(addr)
    await run.check("core read hit on B's line 0 clears its stash bit")
    await run.back_to_back(lines(6, 7))
    await run.check("A stashes B's lines 6 and 7, back to back, with B one below its stash quota")
    for addr in lines(1):
        await run.core_read(addr)
    await run.spaced(lines(8, 9))
    await run.check("core read hit on B's line 1, then A stashes lines 8 and 9, spaced")

    # A at its own stash quota while B has room: B's quota decides
    for s in run.slices:
        await run.core_read(next(addr for addr in owned[s] if run.ledger.stashed(addr >> 6)))
    await run.set_stash_quota(run.stashing, 0)
    await run.check("core read hit on a stashed line of B, A's stash quota set to 0")
    await run.spaced(lines(10))
    await run.check("A at its stash quota of 0 stashes B's line 10 with B one below")

    # A's own misses: allocated with the bit under A's quota, written around at it
    await run.set_stash_quota(run.stashing, 1)
    for s in run.slices:
        await run.spaced(fresh[s])
    await run.check("A stashes two new lines with a stash quota of 1")

    # B's quota lowered below its stash occupancy: no bit is cleared and no bit is set
    await run.set_stash_quota(run.owner, CASE["owner_lowered_quota"])
    await run.check(f"B's stash quota lowered to {CASE['owner_lowered_quota']}")
    await run.spaced(lines(11))
    await run.check("A stashes B's line 11 above B's lowered stash quota")
    for s in run.slices:
        stashed = [addr for addr in owned[s] if run.ledger.stashed(addr >> 6)]
        for addr in stashed:
            await run.core_read(addr)
            await run.check(f"core read hit on stashed line {addr:#x} of slice {s}")
    await run.spaced(lines(11))
    await run.check("A stashes B's line 11 again once B is below its lowered quota")

    # Every line read back from the I/O port, which keeps the stash bits
    for addr in lines(*range(CASE["owner_lines"])) + [addr for s in run.slices for addr in fresh[s]]:
        await run.io.read(addr, arid=3, user=user(partition=run.stashing))
    await run.check("every line read back from the I/O port")

    tb.checks["stash_counters"] = {"steps": run.steps, "mismatches": run.mismatches}
    await tb.finish()
    assert not run.mismatches, (f"{len(run.mismatches)} counter values differ from the model, first: "
                                + "; ".join(run.mismatches[:6]))
