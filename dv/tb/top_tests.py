# Top-level tests of csl_lsu

import atexit
import cProfile
import os
import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from ..model.refmodel import LOAD, STORE, MemOp
from ..model.sv48 import (
    PAGE_1G,
    PAGE_2M,
    PAGE_4K,
    PRIV_M,
    PRIV_S,
    PTE_A,
    PTE_D,
    PTE_R,
    PTE_U,
    PTE_W,
    PageTables,
    Xlate,
)
from . import coverage, streams
from .core import CoreConfig
from .harness import Harness
from .l2 import L2Config
from .registers import COUNTER_BASE, ID_ADDRESS, ID_VALUE
from .signals import CocotbBus
from .structs import INPUTS, L2_PROBE, PORT_WIDTHS
from .walker import WalkerConfig

# Profile the testbench's Python with CSL_PROFILE=1, one stats file a run in build/tb/profile
PROFILE = os.environ.get("CSL_PROFILE") == "1"
profiler = None

# Cycles the core waits after a completion before it commits (0 unless set for diagnosis)
COMMIT_DELAY = int(os.environ.get("CSL_COMMIT_DELAY", "0"))

STATUS = 0x00C
ERROR = 0x010
COUNTER_CTRL = 0x014
VERSION = 0x004
CONFIG = 0x008
STATUS_DRAINED = (1 << 3) | (1 << 4)
CONFIG_VALUE = {"a": 0x08081040, "b": 0x08081041}[os.environ.get("CSL_VARIANT", "a")]


class RemoteAgent:
    """Another hart writing the bytes of shared lines that this hart never touches."""

    def __init__(self, harness, lines, offsets, rate):
        self.harness = harness
        self.lines = lines
        self.offsets = offsets
        self.rate = rate
        self.active = True
        self.outstanding = 0
        self.done = 0
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        env = self.harness.env
        if not self.active or env.in_reset or self.outstanding >= 4 or env.rng.random() >= self.rate:
            return
        line = env.rng.choice(self.lines)
        count = env.rng.randint(1, len(self.offsets))
        values = {line + offset: env.rng.getrandbits(8) for offset in env.rng.sample(self.offsets, count)}
        self.outstanding += 1
        self.harness.l2.remote_write(values, on_done=self.finished)

    def finished(self, write):
        self.outstanding -= 1
        self.done += 1
        for pa, value in write.values.items():
            self.harness.model.remote_write(pa, value)


def probes_pending(l2):
    """A probe is queued, on the channel or waiting for its acknowledgement."""
    queued = any(response.op == L2_PROBE for response in l2.responses)
    presenting = l2.presenting is not None and l2.presenting.op == L2_PROBE
    return bool(queued or presenting or l2.probes_out)


def save_profile():
    if profiler is None:
        return
    folder = pathlib.Path(__file__).resolve().parents[2] / "build" / "tb" / "profile"
    folder.mkdir(parents=True, exist_ok=True)
    module = os.environ.get("COCOTB_TEST_MODULES", "tests").rpartition(".")[2]
    variant = os.environ.get("CSL_VARIANT", "a")
    seed = os.environ.get("CSL_SEED", "0")
    profiler.dump_stats(folder / f"{variant}_{module}.s{seed}.prof")
    profiler.enable()


def make(dut, seed, program, stream=None, **options):
    global profiler
    if PROFILE and profiler is None:
        profiler = cProfile.Profile()
        atexit.register(save_profile)
        profiler.enable()
    bus = CocotbBus(dut, PORT_WIDTHS)
    harness = Harness(bus, seed, stream or streams.plain_stream(program), program, log=dut._log, **options)
    harness.core.config.commit_delay = COMMIT_DELAY
    coverage.attach(harness)
    return harness


async def loop(dut, harness, probe=None):
    env = harness.env
    while True:
        await RisingEdge(dut.clk_i)
        env.drive_all()

        # Look at this cycle's redispatch request once the outputs have settled
        await Timer(1, unit="ns")
        harness.core.settle()
        if probe is not None:
            await probe()
        await ReadOnly()
        env.sample_all()


async def start(dut, harness, reset_cycles=8, probe=None):
    """Reset and run the cycle loop, awaiting probe() in every cycle once the outputs have settled."""
    bus = harness.env.bus

    # Assert reset and hold the clock low before anything else, because the initial state is random
    bus.set("rst_ni", 0)
    bus.set("clk_i", 0)
    await Timer(1, unit="ns")
    for name in INPUTS:
        bus.set(name, 0)
    bus.set("link_ready_i", 1)
    harness.l2.link_ready = True
    harness.env.start_reset(reset_cycles)
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 10, unit="ns").start(start_high=False)
    harness.task = cocotb.start_soon(loop(dut, harness, probe))


async def until(harness, predicate, limit=200000, what="condition"):
    env = harness.env
    start_cycle = env.cycle
    while not predicate():
        await RisingEdge(harness.env.bus.handles["clk_i"])
        if env.errors:
            raise AssertionError(env.errors[0])
        if harness.task.done():
            harness.task.result()
            raise AssertionError("cycle loop stopped")
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"cycle {env.cycle}: {what} not reached in {limit} cycles")


async def cycles(harness, count):
    target = harness.env.cycle + count
    await until(harness, lambda: harness.env.cycle >= target, count + 10)


async def register(harness, address, value=None):
    driver = harness.registers
    access = driver.read(address) if value is None else driver.write(address, value)
    await until(harness, lambda: access.done, 2000, f"register access {address:#x}")
    return access


async def drain(harness):
    """Wait until STATUS shows every committed store acknowledged, then compare memory."""
    await until(harness, harness.core.done, 400000, "retirement of the program")
    harness.log.info("program retired at cycle %d, waiting for the drain", harness.env.cycle)
    while True:
        access = await register(harness, STATUS)
        if access.error:
            raise AssertionError("STATUS read answered with an error")
        if (access.rdata & STATUS_DRAINED) == STATUS_DRAINED:
            break
        await cycles(harness, 40)
    await until(harness, harness.l2.idle, 2000, "L2 idle")
    unwritten = harness.scoreboard.unwritten()
    if unwritten:
        raise AssertionError(f"STATUS shows the drain empty but {len(unwritten)} committed bytes never reached the L2")
    harness.check_memory()


def finish(harness, name):
    save_profile()
    coverage.sample_stats(harness)
    coverage.export(name)
    harness.log.info("%s: %s", name, harness.summary())
    if harness.env.soft_errors:
        raise AssertionError("; ".join(harness.env.soft_errors[:5]))


async def run_program(dut, harness, name):
    await start(dut, harness)
    await drain(harness)
    finish(harness, name)


# Directed and random streams


@cocotb.test()
async def single_loads_and_stores(dut):
    rng = random.Random(11)
    program = []
    base = streams.DATA_BASE + 0x3000
    for index, size in enumerate((1, 2, 4, 8) * 4):
        va = base + 64 * index + size * rng.randrange(8 // size)
        program.append(MemOp(LOAD, va, size, is_unsigned=index % 2 == 0))
        program.append(MemOp(STORE, va + 64 * 32, size, rng.getrandbits(8 * size)))
    for op in list(program):
        if op.is_store:
            program.append(MemOp(LOAD, op.va, op.size, is_unsigned=False))
    harness = make(dut, 11, program, core=CoreConfig(dispatch_rate=0.3, issue_rate=0.5))
    await run_program(dut, harness, "single_loads_and_stores")


@cocotb.test()
async def load_after_store(dut):
    rng = random.Random(12)
    program = []
    lines = streams.line_pool(rng, 16)
    for _ in range(300):
        size = rng.choice((1, 2, 4, 8))
        va = rng.choice(lines) + size * rng.randrange(64 // size)
        program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        load_size = rng.choice([s for s in (1, 2, 4, 8) if s <= size])
        program.append(MemOp(LOAD, va + load_size * rng.randrange(size // load_size), load_size, is_unsigned=rng.random() < 0.5))
    harness = make(dut, 12, program)
    await run_program(dut, harness, "load_after_store")


@cocotb.test()
async def load_from_two_stores_and_cache(dut):
    rng = random.Random(13)
    program = []
    for index in range(120):
        granule = streams.DATA_BASE + 0x1_0000 + 64 * (index % 24) + 8 * rng.randrange(8)
        program.append(MemOp(LOAD, granule, 8))
        first, second = sorted(rng.sample(range(8), 2))
        program.append(MemOp(STORE, granule + first, 1, rng.getrandbits(8)))
        program.append(MemOp(STORE, granule + second, 1, rng.getrandbits(8)))
        program.append(MemOp(LOAD, granule, 8, is_unsigned=True))
    harness = make(dut, 13, program)
    mixed = [o for o, op in zip(harness.outcomes, program) if not op.is_store and len(o.store_sources) >= 2 and o.memory_bytes]
    assert len(mixed) >= 100, "stream builds too few loads from two stores and cache bytes"
    await run_program(dut, harness, "load_from_two_stores_and_cache")


@cocotb.test()
async def crossing_accesses(dut):
    rng = random.Random(14)
    program = streams.crossing_ops(rng, 600)
    harness = make(dut, 14, program)
    await run_program(dut, harness, "crossing_accesses")


@cocotb.test()
async def line_reuse(dut):
    rng = random.Random(15)
    lines = streams.line_pool(rng, 3, span_pages=1)
    program = streams.random_ops(rng, 2500, lines, misaligned=0.25)
    harness = make(dut, 15, program)
    await run_program(dut, harness, "line_reuse")


async def random_stream(dut, seed, name):
    rng = random.Random(seed)
    lines = streams.line_pool(rng, 64, span_pages=32)
    program = streams.random_ops(rng, 3000, lines, misaligned=0.2)
    harness = make(dut, seed, program, l2=L2Config(request_ready=0.7, fill_jitter=6))
    await run_program(dut, harness, name)


@cocotb.test()
async def random_stream_seed1(dut):
    await random_stream(dut, 101, "random_stream_seed1")


@cocotb.test()
async def random_stream_seed2(dut):
    await random_stream(dut, 102, "random_stream_seed2")


@cocotb.test()
async def wrong_path_and_mispredictions(dut):
    rng = random.Random(16)
    lines = streams.line_pool(rng, 24, span_pages=4)
    program = streams.random_ops(rng, 2000, lines)
    stream = streams.with_wrong_path(rng, program, 0.08, lines)
    harness = make(dut, 16, program, stream, core=CoreConfig(mispredict=0.3))
    await run_program(dut, harness, "wrong_path_and_mispredictions")
    stats = harness.core.stats
    assert stats["wrong_path_flushes"] > 0 and stats["mispredicts"] > 0


@cocotb.test()
async def order_violation_redispatch(dut):
    """A younger load issues before an older store to the same bytes."""
    rng = random.Random(17)
    program = []
    for index in range(150):
        va = streams.DATA_BASE + 0x2_0000 + 64 * (index % 40) + 8 * rng.randrange(8)
        program.append(MemOp(LOAD, va, 8))
        program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        program.append(MemOp(LOAD, va, 8))
    harness = make(dut, 17, program, core=CoreConfig(issue_rate=0.9))

    def hold_store(core, uop):
        if not uop.op.is_store or uop.seq is None or uop.redispatches:
            return True
        younger = core.window[core.index_of(uop) + 1] if core.index_of(uop) + 1 < len(core.window) else None
        if younger is None or younger.state == "pending":
            return True
        waited = core.env.cycle - uop.history[-1][1] if uop.history else 0
        return younger.first_data_cycle is not None or younger.state == "completed" or waited > 40

    harness.core.issue_filter = hold_store
    await run_program(dut, harness, "order_violation_redispatch")
    redispatches = harness.core.stats["redispatches"]
    harness.log.info("redispatches requested: %d", redispatches)
    assert redispatches > 0, "no ordering violation was reported"


# Translation


def sv48_tables():
    tables = PageTables()
    flags = PTE_R | PTE_W | PTE_A | PTE_D
    for index in range(8):
        tables.map(1, 0x0001_0000 + 0x1000 * index, 0x8010_0000 + 0x3000 * index, PAGE_4K, flags)
    tables.map(1, 0x0040_0000, 0x8060_0000, PAGE_2M, flags)
    tables.map(1, 0x4000_0000, 0x1_4000_0000, PAGE_1G, flags)
    tables.map(2, 0x0001_0000, 0x8090_0000, PAGE_4K, flags)
    return tables


def sv48_ops(rng, count, regions):
    ops = []
    for _ in range(count):
        base, span = rng.choice(regions)
        size = rng.choice((1, 2, 4, 8))
        va = base + rng.randrange(span - 8)
        if rng.random() < 0.8:
            va -= va % size
        if rng.random() < 0.4:
            ops.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        else:
            ops.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
    return ops


@cocotb.test()
async def tlb_misses_page_sizes(dut):
    rng = random.Random(18)
    tables = sv48_tables()
    regions = [(0x0001_0000, 0x8000), (0x0040_0000 + 0x1_0000 * rng.randrange(16), 0x3000), (0x4000_0000 + 0x10_0000 * rng.randrange(512), 0x3000)]
    program = sv48_ops(rng, 1500, regions)
    xlate = Xlate(sv48=True, asid=1, priv=PRIV_S)
    harness = make(dut, 18, program, xlate=xlate, tables=tables, walker=WalkerConfig(delay=(5, 40)))
    await start(dut, harness)
    await drain(harness)
    harness.log.info("phase 1: %d walks", len(harness.walker.walks))

    # Switch to another address space with the same virtual pages
    program = sv48_ops(rng, 400, [(0x0001_0000, 0x1000)])
    harness.new_phase(program, streams.plain_stream(program), xlate=Xlate(sv48=True, asid=2, priv=PRIV_S))
    await drain(harness)
    sizes = {leaf.page_size for _, _, _, leaf in harness.walker.walks if not leaf.page_fault}
    asids = {asid for _, _, asid, _ in harness.walker.walks}
    assert sizes == {PAGE_4K, PAGE_2M, PAGE_1G}, f"walks covered page sizes {sizes}"
    assert asids == {1, 2}, f"walks covered ASIDs {asids}"
    finish(harness, "tlb_misses_page_sizes")


@cocotb.test()
async def tlb_faults(dut):
    rng = random.Random(19)
    tables = sv48_tables()
    tables.map(1, 0x0002_0000, 0x8020_0000, PAGE_4K, PTE_R | PTE_A)
    tables.map(1, 0x0002_1000, 0x8020_1000, PAGE_4K, PTE_R | PTE_W | PTE_A | PTE_D | PTE_U)
    tables.map(1, 0x0002_2000, 0x8020_2000, PAGE_4K, PTE_R | PTE_W | PTE_A)
    tables.map(1, 0x0002_4000, 0x8020_4000, PAGE_4K)
    tables.poison(1, 0x0002_4000, 0)
    regions = [(0x0001_0000, 0x2000), (0x0002_0000, 0x5000), (0x0003_0000, 0x1000), (0x0000_8000_0000_0000, 0x100)]
    program = sv48_ops(rng, 800, regions)
    xlate = Xlate(sv48=True, asid=1, priv=PRIV_S)
    harness = make(dut, 19, program, xlate=xlate, tables=tables)
    faults = {o.cause for o in harness.outcomes if o.faults}
    assert faults == {5, 7, 13, 15}, f"stream produces causes {faults}"
    await run_program(dut, harness, "tlb_faults")
    assert harness.core.stats["traps"] == sum(1 for o in harness.outcomes if o.faults)


# Addresses above 2^47 with translation off

HIGH_LOAD = 0x0000_8000_0012_3470
HIGH_SHARED = [0x0000_8000_0012_5800 + 64 * index for index in range(6)]


def high_address_ops(rng):
    """Accesses between 2^47 and 2^56, each store read back, with split accesses and the two edges."""
    ops = [MemOp(LOAD, HIGH_LOAD, 8)]

    # Store across a granule, a page and 2^47, at the top of the range, and at random places
    stores = [
        MemOp(STORE, HIGH_LOAD + 0x48, 8, rng.getrandbits(64)),
        MemOp(STORE, HIGH_LOAD + 0x8D, 8, rng.getrandbits(64)),
        MemOp(STORE, (HIGH_LOAD | 0xFFF) - 2, 4, rng.getrandbits(32)),
        MemOp(STORE, (1 << 47) - 4, 8, rng.getrandbits(64)),
        MemOp(STORE, (1 << 56) - 8, 8, rng.getrandbits(64)),
    ]
    for _ in range(24):
        size = rng.choice((1, 2, 4, 8))
        va = rng.randrange(1 << 47, (1 << 56) - 16)
        if rng.random() < 0.7:
            va -= va % size
        stores.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
    for store in stores:
        ops.append(store)
        ops.append(MemOp(LOAD, store.va, store.size, is_unsigned=rng.random() < 0.5))
    ops += [
        MemOp(LOAD, HIGH_LOAD + 0x45, 8),
        MemOp(LOAD, (HIGH_LOAD | 0x3F) - 3, 8),
        MemOp(LOAD, (1 << 47) - 2, 4),
        MemOp(LOAD, (1 << 56) - 4, 4),
    ]

    # Read the low half of lines whose upper half another agent writes
    for _ in range(60):
        position = rng.randrange(1, len(ops) + 1)
        ops.insert(position, MemOp(LOAD, rng.choice(HIGH_SHARED) + 8 * rng.randrange(4), 8))
    return ops


async def high_addresses(dut, name, seed, xlate):
    """Run high_address_ops under xlate; no access may fault, and each must reach the L2 at VA[55:0]."""
    rng = random.Random(seed)
    program = high_address_ops(rng)
    harness = make(dut, seed, program, xlate=xlate, tables=PageTables())
    faults = [seq for seq, outcome in enumerate(harness.outcomes) if outcome.faults]
    assert not faults, f"the model faults {len(faults)} accesses, first {program[faults[0]]}"
    lines = {}

    def on_l2(event, *args):
        if event in ("read", "write"):
            lines.setdefault(args[0], set()).add(event)

    harness.l2.listeners.append(on_l2)
    agent = RemoteAgent(harness, HIGH_SHARED, list(range(32, 64)), 0.05)
    harness.log.info(
        "%s: sv48 %d, priv %d, %d accesses from %#x to %#x, %d of them split",
        name, xlate.sv48, xlate.priv, len(program), min(op.va for op in program), max(op.va for op in program),
        sum(op.va >> 3 != (op.va + op.size - 1) >> 3 for op in program),
    )
    await start(dut, harness)
    await until(harness, harness.core.done, 100000, "retirement of the program")
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)
    finish(harness, name)
    harness.log.info("%s: %d remote writes, %d probes", name, agent.done, harness.l2.stats["probes"])
    assert agent.done > 0, "no remote write was performed on the shared lines"

    # Compare the lines at the L2 port with the PAs of the model
    first = HIGH_LOAD // 64
    touched = {pa // 64 for outcome in harness.outcomes for pa in outcome.pas}
    written = {pa // 64 for op, outcome in zip(program, harness.outcomes) if op.is_store for pa in outcome.pas}
    harness.log.info("%s: %d lines read or written at the L2, %d lines written by the model", name, len(lines), len(written))
    assert "read" in lines.get(first, ()), f"no READ of line {first:#x} (PA {HIGH_LOAD:#x}) reached the L2"
    missing = sorted(line for line in written if "write" not in lines.get(line, ()))
    assert not missing, f"no WRITE reached the L2 for {len(missing)} lines the stores write, first {missing[0]:#x}"
    touched |= {pa // 64 for pa in HIGH_SHARED}
    stray = sorted(line for line in lines if line not in touched)
    assert not stray, f"{len(stray)} lines at the L2 that no access touches at VA[55:0], first {stray[0]:#x}"


@cocotb.test()
async def bare_high_addresses(dut):
    """Loads, stores and split accesses between 2^47 and 2^56 with sv48 off in S mode."""
    await high_addresses(dut, "bare_high_addresses", 30, Xlate(sv48=False, asid=1, priv=PRIV_S))


@cocotb.test()
async def m_mode_high_addresses(dut):
    """Loads, stores and split accesses between 2^47 and 2^56 in M mode with sv48 on."""
    await high_addresses(dut, "m_mode_high_addresses", 31, Xlate(sv48=True, asid=1, priv=PRIV_M))


def top_byte_ops(rng):
    """Accesses with a bit of VA[63:56] set, each between two loads of a warm line."""
    warm = streams.DATA_BASE + 0x7_A000
    addresses = [
        0x0100_0000_0012_3470,
        0x8000_0000_0000_0040,
        0xFFFF_FFFF_FFFF_F008,
        0xFFFF_8000_0000_0010,
        0x7F00_0000_0000_0000 | rng.getrandbits(48) & ~7,
    ]
    ops = [MemOp(LOAD, warm, 8)]
    for va in addresses:
        for size in (8, 4):
            ops.append(MemOp(LOAD, va + 8 - size, size))
            ops.append(MemOp(LOAD, warm + 8 * rng.randrange(8), 8))
            ops.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
            ops.append(MemOp(LOAD, warm + 8 * rng.randrange(8), 8))
    return ops


@cocotb.test()
async def top_byte_access_faults(dut):
    """Loads and stores with VA[63:56] not zero take an access fault, with sv48 off and then in M mode."""
    name = "top_byte_access_faults"
    rng = random.Random(32)
    program = top_byte_ops(rng)
    harness = make(dut, 32, program, xlate=Xlate(sv48=False, asid=1, priv=PRIV_S), tables=PageTables())
    causes = sorted({outcome.cause for outcome in harness.outcomes if outcome.faults})
    assert causes == [5, 7], f"the model gives causes {causes}"
    await start(dut, harness)
    for mode in ("sv48 off", "M mode"):
        if mode == "M mode":
            program = top_byte_ops(rng)
            harness.new_phase(program, streams.plain_stream(program), xlate=Xlate(sv48=True, asid=1, priv=PRIV_M))
        await drain(harness)
        expected = sum(1 for outcome in harness.outcomes if outcome.faults)
        causes = harness.core.trap_causes
        harness.log.info("%s: %s, %d traps with causes %s, %d expected", name, mode, len(causes), sorted(set(causes)), expected)
        assert len(causes) == expected, f"{mode}: {len(causes)} traps, {expected} expected"
    finish(harness, name)


@cocotb.test()
async def sv48_noncanonical_faults(dut):
    """Under Sv48 in S mode, addresses whose bits 63 to 47 differ take a page fault, split accesses included."""
    name = "sv48_noncanonical_faults"
    rng = random.Random(33)
    tables = PageTables()
    flags = PTE_R | PTE_W | PTE_A | PTE_D
    low_top = (1 << 47) - 0x1000
    high_bottom = 0xFFFF_8000_0000_0000
    tables.map(1, low_top, streams.DATA_BASE + 0x7_C000, PAGE_4K, flags)
    tables.map(1, high_bottom, streams.DATA_BASE + 0x7_D000, PAGE_4K, flags)
    addresses = [HIGH_LOAD, 0xFFFF_0000_0000_1000, 0x0100_0000_0000_0040, 0x8000_7FFF_FFFF_F000, (1 << 47) - 4]
    program = []
    for va in addresses:
        for size in (8, 4):
            program.append(MemOp(LOAD, va + 8 - size if va % 8 == 0 else va, size))
            program.append(MemOp(LOAD, low_top + 8 * rng.randrange(512), 8))
            program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
            program.append(MemOp(LOAD, high_bottom + 8 * rng.randrange(512), 8))
    harness = make(dut, 33, program, xlate=Xlate(sv48=True, asid=1, priv=PRIV_S), tables=tables)
    outcomes = [(program[seq].va, outcome.cause, outcome.tvals) for seq, outcome in enumerate(harness.outcomes) if outcome.faults]
    assert {cause for _, cause, _ in outcomes} == {13, 15}, f"the model gives {outcomes}"
    assert any(tvals == (1 << 47,) for _, _, tvals in outcomes), "no split access faults in its second part"
    await run_program(dut, harness, name)
    assert harness.core.stats["traps"] == len(outcomes), f"{harness.core.stats['traps']} traps, {len(outcomes)} expected"


# L2 errors, probes and backpressure


@cocotb.test()
async def fill_error(dut):
    rng = random.Random(20)
    lines = streams.line_pool(rng, 12, span_pages=2)
    bad = [line // 64 for line in lines[:3]]
    program = streams.random_ops(rng, 800, lines)
    harness = make(dut, 20, program, error_lines=bad)
    assert any(o.cause == 5 for o in harness.outcomes)
    await run_program(dut, harness, "fill_error")
    assert harness.l2.stats["fill_errors"] > 0

    # Count the loads of error lines that older stores wrote whole, which may skip the fault
    optional = [seq for seq, outcome in enumerate(harness.outcomes) if outcome.fault_optional]
    forwarded = sum(1 for seq in optional if seq in harness.core.retired_loads)
    harness.log.info(
        "fill error: %d loads of error lines written whole by older stores, %d completed from STB1 and %d faulted",
        len(optional),
        forwarded,
        len(optional) - forwarded,
    )


@cocotb.test()
async def write_ack_error(dut):
    rng = random.Random(21)
    lines = streams.line_pool(rng, 8)
    program = streams.random_ops(rng, 300, lines, store_fraction=0.7)
    harness = make(dut, 21, program)
    await start(dut, harness)
    error = await register(harness, ERROR)
    assert error.rdata & 1 == 0, f"ERROR reads {error.rdata:#x} after reset"
    harness.l2.ack_error_next = 1
    await drain(harness)
    assert harness.l2.stats["ack_errors"] == 1
    error = await register(harness, ERROR)
    assert error.rdata & 1 == 1, f"ERROR reads {error.rdata:#x} after a WRITE_ACK error"
    await register(harness, ERROR, 1)
    error = await register(harness, ERROR)
    assert error.rdata & 1 == 0, f"ERROR reads {error.rdata:#x} after clearing"
    finish(harness, "write_ack_error")


@cocotb.test()
async def remote_writes_and_probes(dut):
    rng = random.Random(22)
    lines = streams.line_pool(rng, 10, span_pages=2)
    program = streams.random_ops(rng, 2000, lines, misaligned=0.2, limit=48)
    harness = make(dut, 22, program, l2=L2Config(fill_jitter=4))
    agent = RemoteAgent(harness, lines, list(range(56, 64)), 0.05)
    await start(dut, harness)
    await until(harness, harness.core.done, 400000, "retirement of the program")
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)
    harness.log.info("remote writes: %d", agent.done)
    assert agent.done > 20
    finish(harness, "remote_writes_and_probes")


@cocotb.test()
async def alias_probe(dut):
    """Two virtual pages with different alias bits share one physical page."""
    rng = random.Random(23)
    tables = PageTables()
    flags = PTE_R | PTE_W | PTE_A | PTE_D
    tables.map(1, 0x0001_0000, 0x8030_0000, PAGE_4K, flags)
    tables.map(1, 0x0001_3000, 0x8030_0000, PAGE_4K, flags)
    tables.map(1, 0x0001_5000, 0x8030_0000, PAGE_4K, flags)
    program = sv48_ops(rng, 1200, [(0x0001_0000, 0x200), (0x0001_3000, 0x200), (0x0001_5000, 0x200)])
    harness = make(dut, 23, program, xlate=Xlate(sv48=True, asid=1, priv=PRIV_S), tables=tables)
    await run_program(dut, harness, "alias_probe")
    harness.log.info("alias probes: %d", harness.l2.stats["alias_probes"])
    assert harness.l2.stats["alias_probes"] > 0


@cocotb.test()
async def drain_under_backpressure(dut):
    rng = random.Random(24)
    lines = streams.line_pool(rng, 40, span_pages=8)
    program = streams.random_ops(rng, 2000, lines, store_fraction=0.75)
    l2 = L2Config(request_ready=0.3, stall_start=0.02, stall_length=(50, 300))
    harness = make(dut, 24, program, l2=l2, watchdog=6000)
    await run_program(dut, harness, "drain_under_backpressure")
    harness.log.info("L2 request stall cycles: %d", harness.l2.stats["request_stall_cycles"])


@cocotb.test()
async def reset_in_mid_traffic(dut):
    rng = random.Random(25)
    lines = streams.line_pool(rng, 24, span_pages=4)
    program = streams.random_ops(rng, 3000, lines, limit=48)
    harness = make(dut, 25, program, l2=L2Config(latency=30))
    agent = RemoteAgent(harness, lines, list(range(56, 64)), 0.08)
    await start(dut, harness)
    for round_index in range(3):
        await cycles(harness, rng.randint(300, 700))
        await until(
            harness,
            lambda: any(harness.l2.unsent_fills.values()) and probes_pending(harness.l2),
            4000,
            "misses and probes outstanding",
        )
        length = rng.randint(1, 6)
        harness.log.info("round %d: reset for %d cycles with misses and probes outstanding", round_index, length)
        agent.active = False
        next_program = streams.random_ops(rng, 1500, lines, limit=48)
        first = {}

        def restart(next_program=next_program, first=first):
            core = harness.new_phase(next_program, streams.plain_stream(next_program), after_reset=True)
            core.config.dispatch_rate = 1.0
            first["release"] = harness.env.cycle
            first["register"] = harness.registers.read(ID_ADDRESS)
            agent.active = True

        def offered(first=first):
            if first.get("release") == harness.env.cycle:
                bus = harness.env.bus
                first["offered"] = (bus.get("dispatch_valid_i"), bus.get("reg_req_valid_i"))

        harness.env.release_hooks[:] = [restart]
        harness.env.cycle_hooks.append(offered)
        harness.env.start_reset(length)
        await until(harness, lambda: "release" in first, 100, "reset release")
        await until(harness, lambda: harness.core.stats["dispatched"] > 0, 10, "first dispatch")
        dispatched_at = harness.env.cycle
        await until(harness, lambda: first["register"].done, 10, "first register access")
        harness.env.cycle_hooks.remove(offered)
        assert first.get("offered") == (1, 1), f"dispatch and register valids in the first cycle after reset: {first.get('offered')}"
        assert first["register"].issued - first["release"] <= 3, "register access in the first cycle after reset waited past the fourth cycle"
        assert first["register"].rdata == ID_VALUE
        harness.log.info("first dispatch accepted %d cycles after release", dispatched_at - first["release"])
    await until(harness, harness.core.done, 400000, "retirement of the program")
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)
    assert harness.reset_checker.cycles_checked > 10
    finish(harness, "reset_in_mid_traffic")


# Registers


@cocotb.test()
async def register_bus(dut):
    rng = random.Random(26)
    lines = streams.line_pool(rng, 16)
    program = streams.random_ops(rng, 600, lines)
    harness = make(dut, 26, program, core=CoreConfig(mispredict=0.2))
    await start(dut, harness)
    checks = [(ID_ADDRESS, ID_VALUE), (VERSION, 0x100), (CONFIG, CONFIG_VALUE)]
    for address, value in checks:
        access = await register(harness, address)
        assert not access.error and access.rdata == value, f"register {address:#x} reads {access.rdata:#x}"
    for address in (0x800, 0x002, 0x0FC):
        access = await register(harness, address)
        assert access.error, f"access to {address:#x} answered without an error"
    access = await register(harness, ID_ADDRESS, 0)
    assert access.error, "write to ID answered without an error"
    access = await register(harness, ID_ADDRESS)
    assert access.rdata == ID_VALUE

    await drain(harness)
    counters = []
    for index in range(8):
        low = await register(harness, COUNTER_BASE + 8 * index)
        high = await register(harness, COUNTER_BASE + 8 * index + 4)
        counters.append(low.rdata | high.rdata << 32)
    harness.log.info("counters: %s", counters)
    stats = harness.core.stats
    load_parts = sum(1 + (op.va >> 3 != (op.va + op.size - 1) >> 3) for op in program if not op.is_store)
    store_parts = sum(1 + (op.va >> 3 != (op.va + op.size - 1) >> 3) for op in program if op.is_store)
    assert counters[0] >= load_parts, f"loads counter {counters[0]} below {load_parts} load parts"
    assert counters[1] >= store_parts, f"stores counter {counters[1]} below {store_parts} store parts"
    assert counters[4] == stats["redispatches"], f"redispatch counter {counters[4]}, core accepted {stats['redispatches']}"
    assert counters[7] >= 1, "no miss counted on a cold cache"
    await register(harness, COUNTER_CTRL, 1)
    for index in range(8):
        low = await register(harness, COUNTER_BASE + 8 * index)
        assert low.rdata == 0, f"counter {index} reads {low.rdata} after clearing on an idle block"
    finish(harness, "register_bus")


# Measurements


async def warm(harness, lines):
    """Load every line once and wait until the loads retire."""
    program = [MemOp(LOAD, line, 8) for line in lines]
    core = harness.new_phase(program, streams.plain_stream(program))
    await until(harness, core.done, 20000, "warm-up")


@cocotb.test()
async def load_to_use_latency(dut):
    lines = [streams.DATA_BASE + 0x4_0000 + 64 * index for index in range(16)]
    harness = make(dut, 27, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    program = [MemOp(LOAD, line + 8 * (index % 8), 8) for index, line in enumerate(lines * 4)]
    core = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(mispredict=0.0, dispatch_rate=0.2, issue_rate=1.0))
    await until(harness, core.done, 20000)
    latencies = core.load_latencies
    if not latencies:
        raise AssertionError("no load returned data")
    low, high = min(latencies), max(latencies)
    harness.log.info("load-to-use latency of an L1 hit: %d loads, min %d, max %d cycles (target 4)", len(latencies), low, high)
    if (low, high) != (4, 4):
        harness.env.soft_error(f"load-to-use latency {low} to {high} cycles, target 4")
    finish(harness, "load_to_use_latency")


@cocotb.test()
async def sustained_loads(dut):
    lines = [streams.DATA_BASE + 0x5_0000 + 64 * index for index in range(32)]
    harness = make(dut, 28, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    program = streams.conflict_free_loads(3200, base=streams.DATA_BASE + 0x5_0000)
    config = CoreConfig(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        group_sizes=(4,),
        load_commit_limits=(4,),
        offset_mode="zero",
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    await until(harness, core.done, 40000)
    issues = sorted(core.issue_cycles)
    middle = issues[len(issues) // 4 : 3 * len(issues) // 4]
    window = middle[-1] - middle[0] + 1
    rate = len(middle) / window
    harness.log.info("sustained loads: %d loads issued in %d cycles, %.3f loads per cycle (target 4)", len(middle), window, rate)
    if rate < 4.0:
        harness.env.soft_error(f"sustained {rate:.3f} loads per cycle, target 4")
    finish(harness, "sustained_loads")


@cocotb.test()
async def check_latency(dut):
    lines = [streams.DATA_BASE + 0x6_0000 + 64 * index for index in range(16)]
    harness = make(dut, 29, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    rng = random.Random(29)
    program = [MemOp(LOAD, rng.choice(lines) + 8 * rng.randrange(8), 8) for _ in range(400)]
    core = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(mispredict=0.0, offset_mode="zero"))
    await until(harness, core.done, 20000)
    after_bank = [latency - 2 for latency in core.check_latencies]
    if not after_bank:
        raise AssertionError("no load hit")
    worst = max(after_bank)
    harness.log.info(
        "check result after bank access: %d hit loads, min %d, max %d cycles (target at most 4)",
        len(after_bank),
        min(after_bank),
        worst,
    )
    histogram = {value: after_bank.count(value) for value in sorted(set(after_bank))}
    harness.log.info("check result after bank access, cycles: loads %s", histogram)
    if worst > 4:
        harness.env.soft_error(f"completion {worst} cycles after the bank access, target at most 4")
    finish(harness, "check_latency")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "single_loads_and_stores",
    "load_after_store",
    "load_from_two_stores_and_cache",
    "crossing_accesses",
    "line_reuse",
    "random_stream_seed1",
    "random_stream_seed2",
    "wrong_path_and_mispredictions",
    "order_violation_redispatch",
    "tlb_misses_page_sizes",
    "tlb_faults",
    "fill_error",
    "write_ack_error",
    "remote_writes_and_probes",
    "alias_probe",
    "drain_under_backpressure",
    "reset_in_mid_traffic",
    "register_bus",
    "load_to_use_latency",
    "sustained_loads",
    "check_latency",
    "bare_high_addresses",
    "m_mode_high_addresses",
    "top_byte_access_faults",
    "sv48_noncanonical_faults",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}

# Tests that fail on variant B only
KNOWN_FAILURES_B = {}

