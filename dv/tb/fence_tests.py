# Bank fence smoke tests of csl_lsu

import os
import random

import cocotb

from ..model.sv48 import PAGE_4K, PRIV_S, PTE_A, PTE_D, PTE_R, PTE_W, PageTables, Xlate
from . import streams
from .l2 import L2Config
from .top_tests import STATUS, RemoteAgent, cycles, drain, finish, make, register, start, sv48_ops, until

BANKS = 0x01C
STATUS_FENCING = 1 << 6
ACTIVE_SHIFT = 8
# Active banks of the full map and of the fenced map, which keeps banks 0 and 2 in variant B
ACTIVE_BANKS = {0: 0xF, 1: 0x5 if os.environ.get("CSL_VARIANT", "a") == "b" else 0x3}

# Cycles from the BANKS write to the end of a fence that the specification allows
FENCE_BOUND = 3000


class Fencer:
    """Writes BANKS and polls STATUS until the fence has ended."""

    def __init__(self, harness):
        self.harness = harness
        self.fenced = 0
        self.times = []

    async def fence(self, fenced):
        harness = self.harness
        access = harness.registers.write(BANKS, fenced)
        await until(harness, lambda: access.done, 2000, "BANKS write")
        if access.error:
            raise AssertionError(f"the BANKS write of {fenced} at cycle {access.issued} was refused")
        changed = fenced != self.fenced
        self.fenced = fenced
        await self.wait_end(access, changed)

    async def wait_end(self, access, changed):
        """Poll STATUS as fast as the bus allows until the fence has ended, then check the map."""
        harness = self.harness
        fenced = self.fenced
        while True:
            status = await register(harness, STATUS)
            if not status.rdata & STATUS_FENCING:
                break
            if not changed:
                raise AssertionError(f"a BANKS write of the map in force started a fence at cycle {access.issued}")
            if harness.env.cycle - access.issued > 2 * FENCE_BOUND:
                raise AssertionError(f"STATUS still shows a fence {harness.env.cycle - access.issued} cycles after the write")
        active = (status.rdata >> ACTIVE_SHIFT) & 0xF
        if active != ACTIVE_BANKS[fenced]:
            raise AssertionError(f"STATUS shows active banks {active:#x} after a fence to map {fenced}")
        readback = await register(harness, BANKS)
        if readback.rdata != fenced:
            raise AssertionError(f"BANKS reads {readback.rdata:#x} after a write of {fenced}")
        if changed:
            elapsed = status.issued - access.issued
            self.times.append(elapsed)
            harness.log.info("fence to map %d: written at %d, STATUS clear at %d, %d cycles", fenced, access.issued, status.issued, elapsed)

    async def refused_while_fencing(self):
        """A write taken two cycles after the one that starts a fence answers an error."""
        harness = self.harness
        first = harness.registers.write(BANKS, 1 - self.fenced)
        second = harness.registers.write(BANKS, self.fenced)
        await until(harness, lambda: second.done, 2000, "BANKS writes")
        if first.error:
            raise AssertionError(f"the BANKS write at cycle {first.issued} was refused")
        if second.issued - first.issued > 2:
            raise AssertionError(f"the second BANKS write came {second.issued - first.issued} cycles after the first")
        if not second.error:
            raise AssertionError(f"a BANKS write at cycle {second.issued}, during a fence, was accepted")
        self.fenced = 1 - self.fenced
        await self.wait_end(first, True)

    def report(self):
        if self.times:
            self.harness.log.info("%d fences, longest %d cycles (polled), bound %d", len(self.times), max(self.times), FENCE_BOUND)
            late = [time for time in self.times if time > FENCE_BOUND]
            if late:
                raise AssertionError(f"{len(late)} fences took longer than {FENCE_BOUND} cycles")


@cocotb.test()
async def fence_round_trip(dut):
    rng = random.Random(31)
    lines = streams.line_pool(rng, 16, span_pages=4)
    program = streams.random_ops(rng, 600, lines, misaligned=0.2)
    harness = make(dut, 31, program)
    await start(dut, harness)
    fencer = Fencer(harness)
    await cycles(harness, 20)
    await fencer.fence(0)
    await fencer.fence(1)
    await fencer.refused_while_fencing()
    await fencer.fence(1)
    await until(harness, harness.core.done, 400000, "retirement of the program")
    await fencer.fence(0)
    await fencer.fence(1)
    await drain(harness)
    fencer.report()
    finish(harness, "fence_round_trip")


@cocotb.test()
async def fences_during_random_stream(dut):
    rng = random.Random(32)
    lines = streams.line_pool(rng, 64, span_pages=32)
    program = streams.random_ops(rng, 3000, lines, misaligned=0.2)
    harness = make(dut, 32, program, l2=L2Config(request_ready=0.7, fill_jitter=6))
    await start(dut, harness)
    fencer = Fencer(harness)
    await fence_until_done(harness, fencer, rng, 50, 400)
    await drain(harness)
    fencer.report()
    if len(fencer.times) < 4:
        raise AssertionError(f"only {len(fencer.times)} fences ran during the program")
    finish(harness, "fences_during_random_stream")


async def fence_until_done(harness, fencer, rng, low, high):
    """Toggle the map at random intervals until the program has retired, and end in the full map."""
    while not harness.core.done():
        await cycles(harness, rng.randint(low, high))
        if harness.core.done():
            break
        await fencer.fence(1 - fencer.fenced)
    if fencer.fenced:
        await fencer.fence(0)


@cocotb.test()
async def fences_with_remote_writes(dut):
    rng = random.Random(33)
    lines = streams.line_pool(rng, 10, span_pages=2)
    program = streams.random_ops(rng, 2000, lines, misaligned=0.2, limit=48)
    harness = make(dut, 33, program, l2=L2Config(fill_jitter=4))
    agent = RemoteAgent(harness, lines, list(range(56, 64)), 0.05)
    await start(dut, harness)
    fencer = Fencer(harness)
    await fence_until_done(harness, fencer, rng, 40, 250)
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)
    harness.log.info("remote writes: %d, probes: %d", agent.done, harness.l2.stats.get("probes", 0))
    fencer.report()
    if agent.done <= 20 or len(fencer.times) < 4:
        raise AssertionError(f"{agent.done} remote writes and {len(fencer.times)} fences, too few")
    finish(harness, "fences_with_remote_writes")


@cocotb.test()
async def fences_with_aliases(dut):
    """Three virtual pages share one physical page, so the alias of a line changes with the map."""
    rng = random.Random(34)
    tables = PageTables()
    flags = PTE_R | PTE_W | PTE_A | PTE_D
    tables.map(1, 0x0001_0000, 0x8030_0000, PAGE_4K, flags)
    tables.map(1, 0x0001_3000, 0x8030_0000, PAGE_4K, flags)
    tables.map(1, 0x0001_5000, 0x8030_0000, PAGE_4K, flags)
    program = sv48_ops(rng, 1200, [(0x0001_0000, 0x200), (0x0001_3000, 0x200), (0x0001_5000, 0x200)])
    harness = make(dut, 34, program, xlate=Xlate(sv48=True, asid=1, priv=PRIV_S), tables=tables)
    await start(dut, harness)
    fencer = Fencer(harness)
    await fence_until_done(harness, fencer, rng, 40, 250)
    await drain(harness)
    harness.log.info("alias probes: %d", harness.l2.stats["alias_probes"])
    fencer.report()
    if harness.l2.stats["alias_probes"] == 0 or len(fencer.times) < 4:
        raise AssertionError(f"{harness.l2.stats['alias_probes']} alias probes and {len(fencer.times)} fences, too few")
    finish(harness, "fences_with_aliases")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "fence_round_trip",
    "fences_during_random_stream",
    "fences_with_remote_writes",
    "fences_with_aliases",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
