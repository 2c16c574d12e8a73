# Directed tests of the pipelining for 400 MHz

import os

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from . import streams
from .core import COMPLETED, PENDING, CoreConfig
from .fence_tests import BANKS, Fencer
from .structs import FLUSH, LQ_ID_W
from .top_tests import cycles, drain, finish, make, start, until, warm

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")
BASE = streams.DATA_BASE + 0xB0_0000
LQ_DEPTH = 160
INDEX_MASK = (1 << (LQ_ID_W - 1)) - 1


def seed_for(number):
    return 1000 * SEED + number


def lq_distance(older, younger):
    """Entries from one LQ id to a younger one, counting the wrap bit."""
    older_index, younger_index = older & INDEX_MASK, younger & INDEX_MASK
    if older >> (LQ_ID_W - 1) == younger >> (LQ_ID_W - 1):
        return younger_index - older_index
    return younger_index + LQ_DEPTH - older_index


def full_rate(**options):
    return CoreConfig(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        group_sizes=(4,),
        load_commit_limits=(4,),
        offset_mode="zero",
        **options,
    )


class FlushWatch:
    """Records each flush with the distance from its point to the LQ tail before it."""

    def __init__(self, harness):
        self.harness = harness
        self.tail = None
        self.flushes = []
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        bus = self.harness.env.bus
        core = self.harness.core
        if bus.get("flush_valid_i") and self.tail is not None:
            point = FLUSH.unpack(bus.get("flush_i")).lq_id
            self.flushes.append((self.harness.env.cycle, lq_distance(point, self.tail)))
        self.tail = core.next_lq


# Pipelining review: the flushed load is dispatched again in the next cycle


@cocotb.test()
async def redispatch_after_flush(dut):
    """An ordering violation flushes a load with 120 younger loads behind it,
    and the core dispatches the load again in the cycle after the flush."""
    younger = 120
    rounds = 2
    lines = [BASE + 0x40 * index for index in range(32)]
    harness = make(dut, seed_for(1), [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    watch = FlushWatch(harness)

    for round_index in range(rounds):
        target = lines[round_index]
        program = [MemOp(STORE, target, 8, 0x0123_4567_89AB_CDEF + round_index), MemOp(LOAD, target, 8)]
        for index in range(younger):
            program.append(MemOp(LOAD, lines[2 + index % 30] + 8 * (index % 8), 8))
        last = len(program) - 1

        # Hold the store until its load has completed and every younger load is in the LQ
        def store_waits(core, uop, last=last):
            if uop.seq != 0:
                return True
            load = core._find_seq(1)
            tail = core._find_seq(last)
            return load is not None and load.state == COMPLETED and tail is not None and tail.state != PENDING

        core = harness.new_phase(program, streams.plain_stream(program), core=full_rate(window_limit=200))
        core.issue_filter = store_waits
        harness.log.info("redispatch_after_flush: round %d, store and load of %#x, %d younger loads", round_index, target, younger)
        await until(harness, core.done, 40000, f"retirement of round {round_index}")
        harness.log.info("round %d retired at cycle %d", round_index, harness.env.cycle)

        # The load must have been flushed far from the tail and dispatched again in the next cycle
        load = core._find_seq(1)
        flush_cycles = [event[1] for event in load.history if event[0] == "flush"]
        dispatch_cycles = [event[1] for event in load.history if event[0] == "dispatch"]
        far = {cycle: distance for cycle, distance in watch.flushes if distance >= 100}
        hits = [cycle for cycle in flush_cycles if cycle in far and cycle + 1 in dispatch_cycles]
        harness.log.info(
            "round %d: load flushed at %s, dispatched at %s, flushes 100 or more entries from the tail at %s",
            round_index,
            flush_cycles,
            dispatch_cycles,
            sorted(far.items()),
        )
        assert hits, f"round {round_index}: no flush of the load {younger} entries from the tail was followed by its dispatch in the next cycle"
        harness.log.info("round %d: flush at cycle %d, %d entries from the tail, dispatch in the next cycle", round_index, hits[0], far[hits[0]])

        # Let the store reach the L2 before the next round's model reads memory
        await drain(harness)

    finish(harness, "redispatch_after_flush")


# Pipelining review: bank map copies after a fence

# Bank that takes every load of a direction, and the address bits that send a load of a port there
HOT = {
    ("a", 1): lambda port: 0x80 if port >= 2 else 0x00,
    ("a", 0): lambda port: 0x80,
    ("b", 1): lambda port: 0x00,
    ("b", 0): lambda port: 0x40,
}


def hot_loads(count, fenced, base):
    """Loads of one bank under the new map, for ports 0 to 3 in turn, each in a set of its own."""
    offset = HOT[(VARIANT, fenced)]
    return [MemOp(LOAD, base + 0x100 * (index // 4) + offset(index % 4) + 8 * (index % 8), 8) for index in range(count)]


class ReopenWatch:
    """Records the issue ports offered and accepted in the first cycle that issue reopens."""

    def __init__(self, harness):
        self.harness = harness
        self.armed = False
        self.reopen = None
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        if not self.armed or self.reopen is not None:
            return
        bus = self.harness.env.bus
        ready = bus.get("issue_ready_o")
        if ready:
            valid = bus.get("issue_valid_i")
            self.reopen = (self.harness.env.cycle, valid, valid & ready)


@cocotb.test()
async def reroute_after_fence(dut):
    """Loads that the new map sends to one bank wait on all four ports during a
    fence and issue at full rate from the first cycle after it, from four
    banks to two and back."""
    count = 48
    harness = make(dut, seed_for(2), [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    fencer = Fencer(harness)
    await cycles(harness, 20)

    for step, fenced in enumerate((1, 0)):
        base = BASE + 0x1_0000 * (step + 1)
        program = hot_loads(count, fenced, base)
        await warm(harness, sorted({op.va & ~0x3F for op in program}))

        watch = ReopenWatch(harness)
        gate = {"open": False}
        core = harness.new_phase(program, streams.plain_stream(program), core=full_rate(issue_window=48))
        core.port_filter = lambda core, uop, port: uop.seq % 4
        core.issue_filter = lambda core, uop: gate["open"]
        await until(harness, lambda: core.dispatch_ptr >= 16, 2000, "dispatch of the first loads")

        # Offer the loads only once the write has closed issue, so that the first cycle after the fence takes them
        access = harness.registers.write(BANKS, fenced)
        await until(harness, lambda: access.done, 2000, "BANKS write")
        if access.error:
            raise AssertionError(f"the BANKS write of {fenced} was refused")
        gate["open"] = True
        watch.armed = True
        fencer.fenced = fenced
        await fencer.wait_end(access, True)
        await until(harness, lambda: watch.reopen is not None, 2000, "issue after the fence")
        cycle, offered, accepted = watch.reopen
        harness.log.info(
            "fence to map %d: issue reopened at cycle %d with ports %#x offered and %#x accepted",
            fenced,
            cycle,
            offered,
            accepted,
        )
        assert offered == 0xF, f"ports {offered:#x} offered in the first cycle after the fence, not all four"
        await until(harness, core.done, 40000, f"retirement of the loads after the fence to map {fenced}")
        harness.env.cycle_hooks.remove(watch.tick)

    await drain(harness)
    fencer.report()
    finish(harness, "reroute_after_fence")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "redispatch_after_flush",
    "reroute_after_fence",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
