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
from .core import PENDING, CoreConfig
from .env import Component
from .harness import Harness
from .l2 import L2Config
from .registers import COUNTER_BASE, ID_ADDRESS, ID_VALUE
from .signals import CocotbBus
from .structs import INPUTS, L2_FILL, L2_PROBE, PORT_WIDTHS, REDISPATCH, unpack_complete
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


# Failed checks that meet a fault of the same load

# Cycles after the issue of the load under test in which the core holds
# redispatch_ready_i low and commits nothing, so that a second outcome has
# time to show before a flush removes the load
OUTCOME_HOLD = 24

VARIANT = os.environ.get("CSL_VARIANT", "a")
SEED = int(os.environ.get("CSL_SEED", "1"))


class OutcomeWatch(Component):
    """Redispatch requests and load completions that name the followed loads, by dispatch.

    It samples ahead of the core model, so it sees each flush in its own
    cycle and leaves out the outputs that the flush makes void.
    """

    def __init__(self, harness):
        super().__init__(harness.env)
        self.harness = harness
        self.epochs = {}
        harness.env.components.insert(0, self)

    def follow(self, seqs):
        self.epochs = {seq: {} for seq in seqs}

    def first(self, seq):
        """The requests and completions of the first dispatch of seq."""
        epochs = self.epochs.get(seq) or {}
        return epochs[min(epochs)] if epochs else {"requests": [], "completions": []}

    def doubled(self, seq):
        """Dispatches of seq that were both named in a request and completed."""
        return [cycle for cycle, epoch in sorted(self.epochs.get(seq, {}).items()) if epoch["requests"] and epoch["completions"]]

    def sample(self):
        if self.env.in_reset or not self.epochs:
            return
        core = self.harness.core
        bus = self.bus
        request = REDISPATCH.unpack(bus.get("redispatch_o")) if bus.get("redispatch_valid_o") else None
        word = bus.get("complete_o")
        slots = [slot for slot in unpack_complete(word)[0] if slot.valid] if word else []
        for index, uop in enumerate(core.window):
            if uop.seq not in self.epochs or uop.state == PENDING:
                continue

            # Skip the outputs that this cycle's flush makes void
            if core.flush_now is not None and core.flush_index is not None and index >= core.flush_index:
                continue
            epoch = self.epochs[uop.seq].setdefault(uop.dispatch_cycle, {"requests": [], "completions": []})
            if request is not None and request.rob_id == uop.rob_id:
                epoch["requests"].append((self.env.cycle, request.skip_stb1))
            for slot in slots:
                if slot.rob_id == uop.rob_id:
                    epoch["completions"].append((self.env.cycle, slot.exception, slot.cause, slot.tval))


async def outcome_round(harness, watch, program, ports, order, gates=None, error_lines=(), xlate=None, hold=OUTCOME_HOLD):
    """Run one program whose first µop is the load under test, and return what its first dispatch showed.

    The µops of order issue in that order, each on its port of ports, one
    cycle or more after the one before it and once its gate holds. From the
    issue of the load the core holds redispatch_ready_i low and commits
    nothing for hold cycles.
    """
    config = CoreConfig(
        mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, redispatch_ready=0.0, offset_mode="zero", group_sizes=(4,)
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config, xlate=xlate, error_lines=error_lines)
    harness.l2.fill_error_lines |= set(error_lines)
    watch.follow([seq for seq, op in enumerate(program) if not op.is_store])
    gates = gates or {}
    issued = {}
    plan = {}
    traps = []

    def opened():
        return "open" in plan and harness.env.cycle >= plan["open"]

    def port_of(core, uop, port):
        return ports.get(uop.seq, port)

    def in_order(core, uop):
        if opened() or uop.seq not in order:
            return True
        earlier = order[: order.index(uop.seq)]
        if any(seq not in issued or issued[seq] >= harness.env.cycle for seq in earlier):
            return False
        gate = gates.get(uop.seq)
        return gate is None or gate()

    def held(core, uop):
        return opened()

    def on_core(event, uop, detail):
        if event == "issue" and uop.seq in order and uop.seq not in issued:
            issued[uop.seq] = harness.env.cycle
            if uop.seq == 0:
                plan["open"] = harness.env.cycle + hold
                plan["port"] = detail
        elif event == "flush" and detail == "trap" and uop.seq == 0:
            traps.append((harness.env.cycle, uop.cause, uop.tval))

    # Let the core take a request and commit once the hold ends
    def release():
        if opened():
            core.config.redispatch_ready = 1.0

    core.port_filter = port_of
    core.issue_filter = in_order
    core.commit_filter = held
    core.listeners.append(on_core)
    harness.env.cycle_hooks.append(release)
    await until(harness, core.done, 5000, "retirement of the round")
    core.listeners.remove(on_core)
    harness.env.cycle_hooks.remove(release)
    await drain(harness)
    return {
        "issue": issued[0],
        "port": plan["port"],
        "issues": issued,
        "load": watch.first(0),
        "first": {seq: watch.first(seq) for seq in watch.epochs},
        "doubled": watch.doubled(0),
        "traps": traps,
        "expected": harness.outcomes[0],
    }


def judge_outcome(record):
    """The outcome of the first dispatch of the load ("request" or "fault"), or None with the reason."""
    first = record["load"]
    issue = record["issue"]
    expected = record["expected"]
    requests = first["requests"]
    completions = first["completions"]
    if record["doubled"]:
        seen = f"a request from its cycle {requests[0][0] - issue}" if requests else "a request"
        done = f"a completion in its cycle {completions[0][0] - issue} with cause {completions[0][2]}" if completions else "a completion"
        return None, f"both outcomes, {seen} and {done}"
    if requests:
        if requests[0][1] != 1:
            return None, f"a request from its cycle {requests[0][0] - issue} without skip_stb1"
        return "request", None
    if completions:
        _, exception, cause, tval = completions[0]
        if not exception or cause != expected.cause or tval not in expected.tvals:
            return None, f"a completion with exception {exception}, cause {cause} and tval {tval:#x} against cause {expected.cause}"
        return "fault", None
    return None, "neither a request nor a completion"


def describe_round(record):
    issue = record["issue"]
    first = record["load"]
    final = record["traps"][-1] if record["traps"] else None
    return (
        f"load issued on port {record['port']} in cycle {issue}, first dispatch named from its cycle "
        f"{first['requests'][0][0] - issue if first['requests'] else None} and completed in its cycles "
        f"{[(entry[0] - issue, entry[2]) for entry in first['completions']]}, {record['outcome'] or record['wrong']}, "
        f"{f'trapped with cause {final[1]} and tval {final[2]:#x}' if final else 'no trap'}"
    )


def port_of_bank(va, index, store=False):
    """The issue port of an access's bank, or a port of its pair in variant B (the lower one for a store)."""
    if VARIANT == "b":
        return 2 * ((va >> 6) & 1) + (0 if store else index // 2 % 2)
    return (va >> 6) & 3


class FillRelease:
    """Holds the FILLs of planned lines at the L2 and lets each reach the channel in its planned cycle."""

    def __init__(self, harness):
        self.harness = harness
        self.due = {}
        harness.l2.hold_response = self.holds
        harness.env.cycle_hooks.append(self.tick)

    def holds(self, response):
        return response.op == L2_FILL and response.line in self.due

    def tick(self):
        now = self.harness.env.cycle
        for line, cycle in list(self.due.items()):
            if cycle is not None and now >= cycle - 1:
                del self.due[line]
                self.harness.l2.release_responses(lambda response, line=line: response.op == L2_FILL and response.line == line)

    def close(self):
        self.due = {}
        self.harness.l2.hold_response = None
        self.harness.l2.release_responses()
        self.harness.env.cycle_hooks.remove(self.tick)


async def fill_error_round(harness, watch, trace, shape, offset, index, rng, control=False):
    """One round of the load L (seq 0), a younger load M on L's error line (seq 1) and a younger store S (seq 2).

    M issues first and its READ waits at the L2, so L's access to the error
    line merges into M's MSHR. In the miss shape L is not split, S covers
    some of its bytes and issues before it, and the FILL of the error line
    comes offset cycles after L's issue. In a control round S writes
    another granule, so L passes its check and waits. In the low and high
    shapes L is split, one part on the error line and the other on an
    uncached line, and S covers that other part but issues after L. That
    part's first access waits for its own FILL, and its replay after that
    FILL takes S's bytes from STB1 and fails. The FILL of the error line
    comes offset cycles after that FILL.
    """
    base = streams.DATA_BASE + 0x180_0000
    bank = index % 4 if VARIANT == "a" else 2 * (index % 2)
    first = base + 0x1000 * index + 0x40 * bank
    second = first + 0x40
    granules = rng.sample(range(8), 3)
    if shape == "miss":
        error, other = first, None
        load = MemOp(LOAD, error + 8 * granules[0], 8)
        written = error + (8 * granules[2] if control else 8 * granules[0] + 4 * rng.randrange(2))
        lead = MemOp(LOAD, error + 8 * granules[1], 8)
    elif shape == "low":
        error, other = first, second
        load = MemOp(LOAD, error + 60, 8)
        written = other
        lead = MemOp(LOAD, error + 8 * rng.randrange(7), 8)
    else:
        other, error = first, second
        load = MemOp(LOAD, other + 60, 8)
        written = other + 60
        lead = MemOp(LOAD, error + 8 * rng.randrange(1, 8), 8)
    store = MemOp(STORE, written, 4, rng.getrandbits(32))
    program = [load, lead, store]
    ports = {0: port_of_bank(load.va, index), 1: port_of_bank(lead.va, index), 2: port_of_bank(store.va, index, store=True)}
    lines = [error // 64] + ([other // 64] if other is not None else [])
    start_cycle = harness.env.cycle
    release = FillRelease(harness)
    release.due = {line: None for line in lines}
    plan = {}

    def lead_read():
        return any(entry[0] > start_cycle for entry in trace.of("read", lines[0]))

    # Offer L from a planned cycle, far enough ahead for a FILL planned before it
    def load_gate():
        if not lead_read():
            return False
        if "go" not in plan:
            plan["go"] = harness.env.cycle + 12
            if shape == "miss":
                release.due[lines[0]] = plan["go"] + offset
            else:
                release.due[lines[1]] = plan["go"] + 12
                release.due[lines[0]] = plan["go"] + 12 + offset
        return harness.env.cycle >= plan["go"]

    def store_gate():
        return harness.env.cycle >= plan["go"] + 3

    if shape == "miss":
        order, gates = [1, 2, 0], {2: lead_read, 0: load_gate}
    else:
        order, gates = [1, 0, 2], {0: load_gate, 2: store_gate}

    # Hold the request past the lead's fault in every round
    hold = OUTCOME_HOLD + (0 if shape == "miss" else 12 + offset)
    record = await outcome_round(harness, watch, program, ports, order, gates=gates, error_lines=[lines[0]], hold=hold)
    release.close()

    # Place the FILLs, the lead's fault and the load's outcome against the load's issue
    issue = record["issue"]
    fills = {line: [entry[0] - issue for entry in trace.of("fill", line) if entry[0] > start_cycle] for line in lines}
    reads = [entry[0] - issue for entry in trace.of("read", lines[0]) if entry[0] > issue]
    faults = [entry[0] - issue for entry in record["first"][1]["completions"] if entry[1]]
    load_faults = [entry[0] - issue for entry in record["load"]["completions"] if entry[1]]
    requests = record["load"]["requests"]
    record.update(
        shape=shape,
        control=control,
        error_fill=fills[lines[0]][0] if fills[lines[0]] else None,
        other_fill=fills[lines[1]][0] if len(lines) > 1 and fills[lines[1]] else None,
        lead_fault=faults[0] if faults else None,
        load_fault=load_faults[0] if load_faults else None,
        answer=requests[0][0] - 1 - issue if requests else None,
    )

    # Count L as merged when it sent no READ of the error line before the error FILL
    record["own_read"] = bool(record["error_fill"] is None or [cycle for cycle in reads if cycle < record["error_fill"]])
    outcome, wrong = judge_outcome(record)
    if wrong is None and not record["traps"]:
        wrong = "the load did not end with the fault of the model"
    record.update(outcome=outcome, wrong=wrong)
    harness.log.info(
        "round %d, %s shape%s: FILL of the error line in cycle %s of the load, of its other line in cycle %s, lead load "
        "faulted in cycle %s, READs of the error line in its cycles %s; %s",
        index, shape, " (control)" if control else "", record["error_fill"], record["other_fill"], record["lead_fault"],
        reads[:2], describe_round(record),
    )
    return record


def split_misses(name, harness, records):
    """Why the sweep did not make the FILL error and the failed check answer of a split load meet, or None.

    The lead load completes with its fault one cycle or more after the
    error reaches the loads of its MSHR, so the error reaches them d cycles
    after the FILL, for some d from 0 to that distance less one. The failed
    check of the replay is answered one cycle before the request, a fixed
    number of cycles after the FILL of the other line. For every such d a
    round in which L merged must place the FILL of the error line d cycles
    before the answer.
    """
    answers = sorted({record["answer"] - record["other_fill"] for record in records if record["answer"] is not None})
    distances = [record["lead_fault"] - record["error_fill"] for record in records if record["lead_fault"] is not None]
    if len(answers) != 1 or not distances:
        return f"check answers {answers} cycles after the other FILL, lead faults {distances} cycles after the error FILL"
    placed = sorted({record["error_fill"] - record["other_fill"] - answers[0] for record in records if not record["own_read"]})
    needed = list(range(1 - min(distances), 1))
    harness.log.info(
        "%s: check answer %d cycles after the other FILL, error FILLs placed %s cycles from the answer with L merged, %s needed",
        name, answers[0], placed, needed,
    )
    missing = sorted(set(needed) - set(placed))
    return f"no round with L merged placed the error FILL {missing} cycles from the answer" if missing else None


def merged_misses(name, harness, cases, controls):
    """Why the sweep did not reach the failed answer of an unsplit load while it waits on the lead's MSHR, or None.

    L waits on the lead's MSHR only when its miss merges into it, which the
    control rounds show at the ports: L then faults in the same cycle as the
    lead. The error can reach L only in such a round, so the sweep must
    place the FILL in every cycle from the first one that lets L merge up
    to the cycle of the failed answer, that cycle included.
    """
    answers = sorted({record["answer"] for record in cases if record["answer"] is not None})
    merged = sorted(
        record["error_fill"] for record in controls if record["load_fault"] is not None and record["load_fault"] == record["lead_fault"]
    )
    if len(answers) != 1 or not merged:
        return f"check answers in cycles {answers}, L merged with FILLs in cycles {merged}"
    placed = {record["error_fill"] for record in cases}
    needed = set(range(merged[0], answers[0] + 1))
    harness.log.info(
        "%s: check answer in cycle %d of the load, L merged with the FILL in cycles %s, FILLs placed in cycles %s, %s needed",
        name, answers[0], merged, sorted(placed), sorted(needed),
    )
    missing = sorted(needed - (placed & set(merged)))
    return f"no round with L merged placed the FILL in cycles {missing}" if missing else None


async def fill_error_sweep(dut, name, number, shapes, offsets):
    harness = make(dut, 1000 * SEED + number, [], l2=L2Config(latency=2, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    rng = random.Random(1000 * SEED + number)
    watch = OutcomeWatch(harness)

    # Import here, because the directed tests import this module
    from .directed_tests import Trace

    trace = Trace(harness)
    await start(dut, harness)
    wrong = []
    missed = []
    index = 0
    for shape in shapes:
        cases = []
        controls = []
        for offset in offsets:
            for control in (False, True) if shape == "miss" else (False,):
                record = await fill_error_round(harness, watch, trace, shape, offset, index, rng, control)
                (controls if control else cases).append(record)
                if record["wrong"]:
                    wrong.append(f"{shape} shape, error FILL in cycle {record['error_fill']} of the load: {record['wrong']}")
                index += 1
        outcomes = {}
        for record in cases:
            outcomes.setdefault(record["outcome"] or "wrong", []).append(record["error_fill"])
        harness.log.info("%s: %s shape, error FILL cycles of each outcome %s", name, shape, outcomes)
        reason = merged_misses(name, harness, cases, controls) if shape == "miss" else split_misses(name, harness, cases)
        if reason:
            missed.append(f"{shape} shape: {reason}")
    finish(harness, name)
    if wrong:
        raise AssertionError(f"{len(wrong)} rounds without exactly one outcome: " + "; ".join(wrong[:3]))
    if missed:
        raise AssertionError("stimulus missed the case: " + "; ".join(missed))


@cocotb.test()
async def split_check_fill_error(dut):
    """A split load whose one part waits on an error FILL while its other part fails its check shows one outcome."""
    await fill_error_sweep(dut, "split_check_fill_error", 26, ("low", "high"), range(3, 17))


@cocotb.test()
async def miss_check_fill_error(dut):
    """A load that misses on an error line and fails its check as the error arrives shows one outcome."""
    await fill_error_sweep(dut, "miss_check_fill_error", 27, ("miss",), range(-2, 9))


# Pages of the split loads that fault in E3, mapped in ASID 1 below 2^47
E3_PAGES = 0x0071_0000
E3_TOP = (1 << 47) - 0x1000
E3_BARE = 0x00FF_FFFF_FFFF_F000


def e3_shapes():
    """Split loads with one part faulting in E3 and the other on a cached line.

    Each shape gives the load, the store of the case (over the bytes of the
    part that does not fault), a spare store in the same bank that covers
    none of the load's bytes, a load and store of the same form whose parts
    both translate, and the lines to load first.
    """
    good = E3_PAGES
    sv48 = Xlate(sv48=True, asid=1, priv=PRIV_S)
    bare = Xlate(sv48=False, asid=1, priv=PRIV_S)
    return [
        {
            "name": "permission fault of part 1",
            "xlate": sv48,
            "load": good + 0x3FFC,
            "store": good + 0x3FFC,
            "spare": good + 0x3FC0,
            "check": good + 0x0FFC,
            "check_store": good + 0x0FFC,
            "warm": [good + 0x3FC0, good + 0x4000, good + 0x0FC0, good + 0x1000],
        },
        {
            "name": "permission fault of part 0",
            "xlate": sv48,
            "load": good + 0x6FFC,
            "store": good + 0x7000,
            "spare": good + 0x7100,
            "check": good + 0x0FFC,
            "check_store": good + 0x1000,
            "warm": [good + 0x6FC0, good + 0x7000, good + 0x0FC0, good + 0x1000],
        },
        {
            "name": "non-canonical part 1",
            "xlate": sv48,
            "load": E3_TOP + 0xFFC,
            "store": E3_TOP + 0xFFC,
            "spare": E3_TOP + 0xFC0,
            "check": E3_TOP - 0x4,
            "check_store": E3_TOP - 0x4,
            "warm": [E3_TOP + 0xFC0, E3_TOP - 0x40, E3_TOP],
        },
        {
            "name": "top-byte access fault of part 1",
            "xlate": bare,
            "load": E3_BARE + 0xFFC,
            "store": E3_BARE + 0xFFC,
            "spare": E3_BARE + 0xFC0,
            "check": E3_BARE - 0x4,
            "check_store": E3_BARE - 0x4,
            "warm": [E3_BARE + 0xFC0, E3_BARE - 0x40, E3_BARE],
        },
    ]


def e3_tables():
    """Pages 0, 1, 3 and 7 of E3_PAGES, user pages 4 and 6, and the two pages below 2^47."""
    tables = PageTables()
    flags = PTE_R | PTE_W | PTE_A | PTE_D
    physical = streams.DATA_BASE + 0xE0_0000
    for page in (0, 1, 3, 4, 6, 7):
        user = PTE_U if page in (4, 6) else 0
        tables.map(1, E3_PAGES + 0x1000 * page, physical + 0x1000 * page, PAGE_4K, flags | user)
    tables.map(1, E3_TOP - 0x1000, physical + 0x8000, PAGE_4K, flags)
    tables.map(1, E3_TOP, physical + 0x9000, PAGE_4K, flags)
    return tables


async def e3_round(harness, watch, shape, kind, crossed, index, rng):
    """One round of a split load and a younger store issued one cycle or more before it.

    In the case round the load faults in one part and takes the store's
    bytes in the other. The fault control keeps the fault and moves the
    store off the load's bytes, and the check control keeps the store and
    moves the load to pages that translate. The load is issued on the port
    of its part 0, or crossed on the port of its part 1.
    """
    load_va = shape["check"] if kind == "check" else shape["load"]
    store_va = {"case": shape["store"], "fault": shape["spare"], "check": shape["check_store"]}[kind]
    load = MemOp(LOAD, load_va, 8)
    store = MemOp(STORE, store_va, 4, rng.getrandbits(32))
    program = [load, store]
    ports = {0: port_of_bank(load_va + (4 if crossed else 0), index), 1: port_of_bank(store_va, index, store=True)}
    walks = len(harness.walker.walks)
    record = await outcome_round(harness, watch, program, ports, [1, 0], xlate=shape["xlate"])
    issue = record["issue"]
    walked = [entry[0] - issue for entry in harness.walker.walks[walks:] if entry[0] <= issue + OUTCOME_HOLD]
    requests = record["load"]["requests"]
    completions = record["load"]["completions"]
    outcome, wrong = judge_outcome(record)
    record.update(
        shape=shape["name"],
        kind=kind,
        crossed=crossed,
        walked=walked,
        outcome=outcome,
        wrong=wrong,
        answer=requests[0][0] - 1 - issue if requests else None,
        completion=completions[0][0] - issue if completions else None,
        store_issue=record["issues"][1] - issue,
    )
    harness.log.info(
        "round %d, %s, %s%s: store issued in cycle %d of the load, walks in its cycles %s; %s",
        index, shape["name"], kind, ", crossed" if crossed else "", record["store_issue"], walked, describe_round(record),
    )
    return record


@cocotb.test()
async def split_check_e3_fault(dut):
    """A split load whose one part faults in E3 while its other part fails its check shows one outcome."""
    name = "split_check_e3_fault"
    harness = make(
        dut,
        1000 * SEED + 28,
        [],
        tables=e3_tables(),
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S, sum=True),
        walker=WalkerConfig(delay=(5, 10), request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    rng = random.Random(1000 * SEED + 28)
    watch = OutcomeWatch(harness)
    await start(dut, harness)
    shapes = e3_shapes()

    # Load every line of the shapes once, the user pages with SUM set, so that the rounds hit the DTLB and the L1
    for xlate in (harness.xlate, shapes[3]["xlate"]):
        program = [MemOp(LOAD, va, 8) for shape in shapes if shape["xlate"].sv48 == xlate.sv48 for va in shape["warm"]]
        core = harness.new_phase(program, streams.plain_stream(program), xlate=xlate)
        await until(harness, core.done, 20000, "warm-up")
        harness.log.info("%s: %d lines loaded with sv48 %d, %d walks so far", name, len(program), xlate.sv48, len(harness.walker.walks))

    # Measure each outcome alone in the controls, then run the case
    wrong = []
    met = []
    index = 0
    for shape in shapes:
        for crossed in (False, True):
            rounds = {}
            for kind in ("fault", "check", "case"):
                record = await e3_round(harness, watch, shape, kind, crossed, index, rng)
                rounds[kind] = record
                index += 1
                where = f"{shape['name']}{', crossed' if crossed else ''}, {kind}"
                if record["wrong"]:
                    wrong.append(f"{where}: {record['wrong']}")
                elif record["walked"]:
                    wrong.append(f"{where}: stimulus missed the case, walks in cycles {record['walked']} of the load")
                elif kind != "case" and record["outcome"] != ("fault" if kind == "fault" else "request"):
                    wrong.append(f"{where}: stimulus missed the case, the control gave a {record['outcome']}")
                elif kind != "check" and not record["traps"]:
                    wrong.append(f"{where}: the load did not end with the fault of the model")
            fault, check = rounds["fault"]["completion"], rounds["check"]["answer"]
            if fault is not None and check is not None:
                harness.log.info(
                    "%s: %s%s, fault completed alone in cycle %d of the load, request alone from cycle %d, case gave a %s",
                    name, shape["name"], ", crossed" if crossed else "", fault, check + 1, rounds["case"]["outcome"] or rounds["case"]["wrong"],
                )
                if fault == check + 1:
                    met.append(f"{shape['name']}{', crossed' if crossed else ''}")
    finish(harness, name)
    if wrong:
        raise AssertionError(f"{len(wrong)} rounds failed: " + "; ".join(wrong[:3]))
    if not met:
        raise AssertionError("stimulus missed the case: in no shape did the fault alone and the request alone come in one cycle")
    harness.log.info("%s: fault and request alone in one cycle for %s", name, ", ".join(met))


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
    "split_check_fill_error",
    "miss_check_fill_error",
    "split_check_e3_fault",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}

# Tests that fail on variant B only
KNOWN_FAILURES_B = {}

