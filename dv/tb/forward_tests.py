# Top-level tests of STB1 forwarding and its STB2 check

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from . import streams
from .core import COMPLETED, ISSUED, PENDING, CoreConfig, home_port
from .forwarding import DATA_CYCLE, REUSE_CYCLES, STB1_ENTRIES, Discipline, HoldStores, RoundWindow, crossing_of, overlaps
from .top_tests import drain, finish, make, start, until, warm

# Offset of every stream seed, so that CSL_SEED=N gives another run
SEED_OFFSET = int(os.environ.get("CSL_SEED", "1")) - 1

# Share of forwarding loads that STB1 must serve
COVERAGE_TARGET = 0.98

REGION = streams.DATA_BASE + 0x7_0000

TESTS = [
    "load_from_two_stores_in_stb1",
    "stb1_overwritten_store",
    "reroute_during_stb1_purge",
    "split_forwarding",
    "forward_latency",
    "older_store_after_forwarded_load",
    "stb1_coverage",
    "predicted_stream",
    "predicted_loop",
    "predicted_fixed_bank",
    "stb1_coverage_nfs",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}


def phase_monitor(harness):
    """The forwarding monitor, cleared of the loads of earlier phases."""
    monitor = harness.forward
    monitor.restart()
    return monitor


def seeded(base):
    return base + SEED_OFFSET


def lines_of(count, base=REGION):
    return [base + streams.LINE * index for index in range(count)]


def report_misses(harness, records):
    """Print every load that needed forwarding and was not served from STB1, and a count per cause."""
    misses = [record for record in records if record.needs_forwarding and not record.served]
    causes = {}
    for record in misses:
        harness.log.info(
            "STB1 miss: load #%d issued in cycle %d on port %d, %s, store %s cycles earlier: %s",
            record.seq,
            record.issue_cycle,
            record.port,
            record.sources,
            record.distance,
            record.cause,
        )
        head = record.cause.split(",")[0]
        causes[head] = causes.get(head, 0) + 1
    for head, count in sorted(causes.items(), key=lambda item: -item[1]):
        harness.log.info("STB1 misses %s: %d", head, count)
    return misses


def within_stb1(program, core, size, rounds):
    """Issue discipline for rounds of size µops, with at most rounds rounds open at a time.

    The stores that reach a bank between a store and its load then come from
    the rounds around its own, which keeps them within the 16 entries of STB1.
    """
    discipline = Discipline(program, core.outcomes, gap=DATA_CYCLE, hold_younger_stores=True)

    # Halve the open rounds in variant B, where the stores of two banks share the STB1s of a pair
    if core.config.variant == "b":
        rounds = max(1, rounds // 2)
    window = RoundWindow(program, size, rounds)
    return lambda core, uop: window(core, uop) and discipline(core, uop)


def check_capacity(harness, monitor):
    """Fail if a load of an in-flight store found STB1 beyond its capacity, as the stimulus must prevent."""
    records = [r for r in monitor.records if r.needs_forwarding]
    peak = max((r.bank_stores for r in records), default=0)
    for record in records:
        if record.bank_stores >= STB1_ENTRIES:
            harness.log.info(
                "over capacity: load #%d issued in cycle %d, stores %s, %d allocations in bank %d",
                record.seq, record.issue_cycle, record.in_flight, record.bank_stores, record.bank,
            )
    harness.log.info("most STB1 allocations in a load's bank since its store: %d (capacity %d with the store)", peak, STB1_ENTRIES)
    assert peak < STB1_ENTRIES, f"the stimulus put {peak} stores into one STB1 between a store and its load"


async def settle(harness, core, name):
    await until(harness, core.done, 100000, f"retirement of {name}")
    await drain(harness)


# Directed tests


@cocotb.test()
async def load_from_two_stores_in_stb1(dut):
    """Two byte stores and cache bytes in one load, with both stores still in STB1."""
    seed = seeded(31)
    rng = random.Random(seed)
    lines = lines_of(24)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)

    # Build the rounds
    # Give each round a granule of its own, so a load reads only its round's stores and the cache
    offsets = {line: rng.sample(range(8), 4) for line in lines}
    program = []
    for index in range(96):
        line = lines[index % len(lines)]
        granule = line + 8 * offsets[line][index // len(lines)]
        first, second = sorted(rng.sample(range(8), 2))
        program.append(MemOp(STORE, granule + first, 1, rng.getrandbits(8)))
        program.append(MemOp(STORE, granule + second, 1, rng.getrandbits(8)))
        program.append(MemOp(LOAD, granule, 8, is_unsigned=True))
    core = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(mispredict=0.0))
    core.issue_filter = within_stb1(program, core, 3, 16)
    core.commit_filter = HoldStores(program, core.outcomes)
    monitor = phase_monitor(harness)
    await settle(harness, core, "the rounds")
    check_capacity(harness, monitor)

    # Every load must return in cycle 4 from STB1
    mixed = [r for r in monitor.records if r.sources == "stores_and_cache"]
    harness.log.info("%d loads from two in-flight stores and cache bytes", len(mixed))
    assert len(mixed) >= 90, f"only {len(mixed)} loads read two in-flight stores and cache bytes"
    misses = report_misses(harness, mixed)
    harness.log.info("load of two stores in STB1 and cache bytes: %d of %d in cycle 4", len(mixed) - len(misses), len(mixed))
    if misses:
        harness.env.soft_error(f"{len(misses)} of {len(mixed)} loads of two stores in STB1 missed cycle 4: {misses[0].cause}")
    finish(harness, "load_from_two_stores_in_stb1")


@cocotb.test()
async def stb1_overwritten_store(dut):
    """Seventeen stores to one bank between a store and its load replace the store in STB1."""
    seed = seeded(32)
    rng = random.Random(seed)
    rounds = 8
    between = 17
    lines = [REGION + 0x2000 + 256 * step + 64 * bank for step in range(between + 1) for bank in range(4)]
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)

    # Build the rounds: the store, the seventeen, then the load
    program = []
    targets = []
    for index in range(rounds):
        bank = index % 4
        granule = REGION + 0x2000 + 64 * bank + 8 * rng.randrange(8)
        program.append(MemOp(STORE, granule, 8, rng.getrandbits(64)))
        for step in range(1, between + 1):
            program.append(MemOp(STORE, REGION + 0x2000 + 256 * step + 64 * bank + 8 * rng.randrange(8), 8, rng.getrandbits(64)))
        targets.append(len(program))
        program.append(MemOp(LOAD, granule + rng.choice((0, 4)), 4))
    config = CoreConfig(mispredict=0.0, issue_window=1, issue_rate=1.0)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.issue_filter = Discipline(program, core.outcomes, gap=DATA_CYCLE)
    round_of = {}
    for index, target in enumerate(targets):
        for seq in range(target - between - 1, target):
            round_of[seq] = target

    # Hold the round's stores until its load is redispatched, or for 120 cycles after its first issue
    def hold(core, uop):
        target = round_of.get(uop.seq)
        if target is None:
            return True
        load = core._find_seq(target)
        if load is None or not load.issues:
            return False
        if load.redispatches:
            return True
        return core.env.cycle - load.issues[0][0] > 120

    core.commit_filter = hold
    monitor = phase_monitor(harness)
    await settle(harness, core, "the rounds")

    # Each load must be redispatched with skip_stb1 and retried with it set
    failures = []
    for record in monitor.records:
        if record.seq not in targets:
            continue
        load = core.retired_loads.get(record.seq)
        skips = [event for event in load.history if event[0] == "redispatch" and event[2]]
        retried = load.issues[-1][2]
        harness.log.info(
            "round load #%d: %d stores into bank %d after its store, %d issues, redispatch with skip_stb1 %d, last issue skip_stb1 %d",
            record.seq,
            record.bank_stores,
            record.bank,
            len(load.issues),
            len(skips),
            retried,
        )
        if not skips or not retried:
            failures.append(f"load #{record.seq} seen {record.outcome}, {len(skips)} redispatches with skip_stb1")
    assert len([r for r in monitor.records if r.seq in targets]) == rounds
    if failures:
        harness.env.soft_error(f"{len(failures)} of {rounds} loads whose store left STB1 were not retried with skip_stb1: {failures[0]}")
    finish(harness, "stb1_overwritten_store")


@cocotb.test()
async def reroute_during_stb1_purge(dut):
    """Flushes and redispatches purge STB1 while mispredicted stores are on their way to another bank."""
    seed = seeded(33)
    rng = random.Random(seed)
    lines = lines_of(16, REGION + 0x4000)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)

    # Build rounds of a store, a wrong-path block of stores to its bytes, and a load of them
    program = []
    stream = []
    for index in range(160):
        granule = rng.choice(lines) + 8 * rng.randrange(8)
        if index % 3 == 2:
            # A load ahead of an older store to its bytes, for an ordering redispatch
            program.append(MemOp(STORE, granule, 8, rng.getrandbits(64)))
            stream.append((program[-1], len(program) - 1, None))
            program.append(MemOp(LOAD, granule, 8))
            stream.append((program[-1], len(program) - 1, None))
            continue
        program.append(MemOp(STORE, granule, 8, rng.getrandbits(64)))
        stream.append((program[-1], len(program) - 1, None))
        for _ in range(rng.randint(1, 3)):
            stream.append((MemOp(STORE, granule + rng.randrange(8), 1, rng.getrandbits(8)), None, index))
        program.append(MemOp(LOAD, granule, 8))
        stream.append((program[-1], len(program) - 1, None))
    config = CoreConfig(mispredict=0.0, wrong_path_flush_delay=(0, 3), issue_rate=0.9)
    core = harness.new_phase(program, stream, core=config)

    # Send wrong-path stores and half of the others to a wrong port
    def wrong_port(core, uop, port):
        bank = home_port(uop.op.va, core.config.variant)
        if uop.op.is_store and (uop.wrong_path or core.rng.random() < 0.5):
            if core.config.variant == "b":
                return 2 - bank
            return (bank + core.rng.randint(1, 3)) % 4
        return port

    core.port_filter = wrong_port

    # Hold the older store of an ordering round until its load has returned data
    order_rounds = {2 * index for index in range(0, 160) if index % 3 == 2}

    def hold_store(core, uop):
        if uop.seq is None or uop.seq not in order_rounds or uop.redispatches:
            return True
        load = core._find_seq(uop.seq + 1)
        if load is None or load.state == PENDING:
            return True
        waited = core.env.cycle - uop.dispatch_cycle
        return load.first_data_cycle is not None or load.state == COMPLETED or waited > 40

    discipline = Discipline(program, core.outcomes, gap=DATA_CYCLE)

    def issue(core, uop):
        if uop.seq is not None and uop.seq - 1 in order_rounds:
            return True
        return hold_store(core, uop) and discipline(core, uop)

    core.issue_filter = issue
    monitor = phase_monitor(harness)

    # Watch for cycle-4 data of a store that a flush had already removed
    stale = []

    def on_data(event, uop, detail):
        if event != "data" or uop.seq is None or core.env.cycle != uop.issue_cycle + DATA_CYCLE:
            return
        expected = core.outcomes[uop.seq].value
        if uop.data == expected:
            return
        wrong = [i for i in range(uop.op.size) if (uop.data ^ expected) >> (8 * i) & 0xFF]
        for removed_cycle, store in monitor.removed_stores:
            if removed_cycle >= uop.issue_cycle or not overlaps(store.op, uop.op):
                continue
            explained = True
            for i in wrong:
                offset = uop.op.va + i - store.op.va
                if not 0 <= offset < store.op.size or (store.op.data >> (8 * offset)) & 0xFF != (uop.data >> (8 * i)) & 0xFF:
                    explained = False
                    break
            if explained:
                stale.append(f"load #{uop.seq} in cycle {core.env.cycle} returned {uop.data:#x} with bytes of a store removed in cycle {removed_cycle}")
                return

    core.listeners.append(on_data)
    await settle(harness, core, "the rounds")

    # Report the purges that met a reroute, and any stale forward
    kinds = {}
    for _, kind, _ in monitor.reroutes_at_flush:
        kinds[kind] = kinds.get(kind, 0) + 1
    harness.log.info("flushes with a mispredicted store in its first 3 cycles after issue: %s", kinds or "none")
    harness.log.info("%d loads returned bytes of a removed store in cycle 4", len(stale))
    for line in stale[:10]:
        harness.log.info("stale forward: %s", line)
    assert kinds.get("wrong_path", 0) >= 20, f"only {kinds.get('wrong_path', 0)} wrong-path flushes met a reroute"
    assert kinds.get("redispatch", 0) >= 5, f"only {kinds.get('redispatch', 0)} redispatch flushes met a reroute"
    if stale:
        harness.env.soft_error(f"{len(stale)} loads forwarded from a store removed before they issued: {stale[0]}")
    finish(harness, "reroute_during_stb1_purge")


@cocotb.test()
async def split_forwarding(dut):
    """Split stores forward to split and whole loads across a granule, a line and bank, and a page."""
    seed = seeded(34)
    rng = random.Random(seed)
    base = REGION + 0x8000
    program = streams.split_pairs(rng, 120, base=base)
    lines = sorted({op.va & ~63 for op in program} | {(op.va + op.size - 1) & ~63 for op in program})
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    core = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(mispredict=0.0))
    core.issue_filter = within_stb1(program, core, 4, 4)
    core.commit_filter = HoldStores(program, core.outcomes)
    monitor = phase_monitor(harness)
    await settle(harness, core, "the split pairs")
    check_capacity(harness, monitor)

    # Every load of an in-flight split store passes without a skip_stb1 redispatch
    counts = {}
    failed = []
    for record in monitor.records:
        if not record.needs_forwarding:
            continue
        store = program[record.in_flight[-1]]
        kind = crossing_of(store)
        counts[kind] = counts.get(kind, 0) + 1
        if record.outcome == "redispatch_skip_stb1":
            failed.append(record)
    harness.log.info("loads of in-flight split stores by store crossing: %s", counts)
    report_misses(harness, failed)
    for kind in ("granule", "line", "page"):
        assert counts.get(kind, 0) >= 30, f"only {counts.get(kind, 0)} loads of in-flight stores across a {kind}"
    if failed:
        harness.env.soft_error(f"{len(failed)} loads of split stores in STB1 failed their check: {failed[0].cause}")
    finish(harness, "split_forwarding")


@cocotb.test()
async def forward_latency(dut):
    """Cycles from issue to data for an STB1 forward and for an L1 hit."""
    seed = seeded(35)
    rng = random.Random(seed)
    lines = lines_of(32, REGION + 0xA000)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)
    program = []
    for index in range(48):
        granule = lines[index % 16] + 8 * rng.randrange(8)
        program.append(MemOp(STORE, granule, 8, rng.getrandbits(64)))
        program.append(MemOp(LOAD, granule + rng.choice((0, 4)), 4))
        program.append(MemOp(LOAD, lines[16 + index % 16] + 8 * rng.randrange(8), 8))
    config = CoreConfig(mispredict=0.0, dispatch_rate=0.3, issue_rate=1.0, offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.issue_filter = Discipline(program, core.outcomes, gap=DATA_CYCLE)
    core.commit_filter = HoldStores(program, core.outcomes)
    monitor = phase_monitor(harness)
    latency = {}

    def on_commit(event, record, uop):
        if event != "load" or record.outcome.startswith("redispatch") or len(uop.issues) != 1:
            return
        kind = "forward" if record.needs_forwarding else "hit"
        latency.setdefault(kind, []).append(uop.first_data_cycle - uop.issues[0][0])

    monitor.listeners.append(on_commit)
    await settle(harness, core, "the pairs")

    # Print both figures and hold them to 4 cycles
    for kind, name in (("forward", "STB1 forward"), ("hit", "L1 hit")):
        values = latency.get(kind, [])
        assert values, f"no {name} load was measured"
        harness.log.info(
            "load-to-use latency of an %s: %d loads, min %d, max %d cycles (target 4)", name, len(values), min(values), max(values)
        )
        if (min(values), max(values)) != (DATA_CYCLE, DATA_CYCLE):
            harness.env.soft_error(f"{name} latency {min(values)} to {max(values)} cycles, target 4")
    finish(harness, "forward_latency")


@cocotb.test()
async def older_store_after_forwarded_load(dut):
    """Store pipeline counterexample M5 with STB1: a load forwards, then an older store to its bytes issues."""
    seed = seeded(36)
    rng = random.Random(seed)
    lines = lines_of(16, REGION + 0xC000)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)

    # Build rounds of two stores to X and a load of X
    program = []
    for index in range(60):
        granule = lines[index % 16] + 8 * rng.randrange(8)
        program.append(MemOp(STORE, granule, 8, rng.getrandbits(64)))
        program.append(MemOp(STORE, granule + rng.randrange(8), 1, rng.getrandbits(8)))
        program.append(MemOp(LOAD, granule, 8))
    config = CoreConfig(mispredict=0.0, commit_rate=1.0, issue_rate=1.0)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    # Issue the first store, then the load, and the second store once the load has returned
    def order(core, uop):
        position = uop.seq % 3
        if position == 0:
            return True
        first = core._find_seq(uop.seq - position)
        if position == 2:
            return first is None or first.state != PENDING and first.issue_cycle is not None and core.env.cycle - first.issue_cycle >= DATA_CYCLE
        load = core._find_seq(uop.seq + 1)
        if uop.redispatches or load is None or load.state == PENDING:
            return True
        return load.first_data_cycle is not None or core.env.cycle - uop.dispatch_cycle > 60

    core.issue_filter = order
    await settle(harness, core, "the rounds")
    loads = [core.retired_loads[seq] for seq in range(2, len(program), 3)]
    redispatched = sum(1 for load in loads if load.redispatches)
    harness.log.info("%d of %d loads redispatched by the older store's search", redispatched, len(loads))
    assert redispatched >= len(loads) // 2, f"only {redispatched} of {len(loads)} loads met the older store"
    finish(harness, "older_store_after_forwarded_load")


# Generated streams


async def coverage_run(dut, seed, name, config, use_discipline=True, count=3000):
    rng = random.Random(seed)
    lines = lines_of(64, REGION + 0x1_0000)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0), watchdog=6000)
    await start(dut, harness)
    await warm(harness, lines)
    program = streams.forwarding_stream(rng, count, lines)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    if use_discipline:
        core.issue_filter = Discipline(program, core.outcomes, gap=3)
    monitor = phase_monitor(harness)
    await settle(harness, core, "the stream")
    return harness, core, monitor


@cocotb.test()
async def stb1_coverage(dut):
    """Share of the loads that need forwarding that STB1 serves, on the generated stream."""
    seed = seeded(41)
    config = CoreConfig(mispredict=0.0, dispatch_rate=0.8, issue_rate=0.8, commit_rate=0.6)
    harness, core, monitor = await coverage_run(dut, seed, "stb1_coverage", config)

    # Check the stream's rates at the ports
    peak, over = monitor.bank_rate()
    harness.log.info(
        "stream rate: at most %d STB1 allocations of one bank in %d cycles, %d allocations beyond the 16th",
        peak,
        REUSE_CYCLES,
        over,
    )
    crowded = [r for r in monitor.records if r.needs_forwarding and r.bank_stores >= 16]
    harness.log.info("loads whose STB1 took 16 or more stores since their store: %d", len(crowded))
    flushed = [r for r in monitor.records if r.flushed]
    harness.log.info(
        "loads removed by the flush of an older µop and judged by their next issue: %d, %d of them needing forwarding then",
        len(flushed),
        sum(1 for r in flushed if r.needs_forwarding),
    )

    # Print every redispatch and what the ports showed before it
    harness.log.info("redispatch requests: %d", len(monitor.redispatches))
    for cycle, _, skip, cause in monitor.redispatches:
        harness.log.info("redispatch in cycle %d, skip_stb1 %d: %s", cycle, skip, cause)

    # Count and print the figure
    counted, served, beyond = monitor.coverage()
    harness.log.info("loads needing forwarding beyond %d cycles, not counted: %d", REUSE_CYCLES, len(beyond))
    report_misses(harness, counted)
    assert len(counted) >= 1000, f"only {len(counted)} loads needed forwarding"
    share = len(served) / len(counted)
    harness.log.info(
        "STB1 coverage: %.1f%% of %d loads needing forwarding served from STB1 in cycle 4 "
        "(target 98%%, reuse distance up to %d cycles, seed %d)",
        100.0 * share,
        len(counted),
        REUSE_CYCLES,
        seed,
    )
    if share < COVERAGE_TARGET:
        harness.env.soft_error(f"STB1 served {100.0 * share:.1f}% of the loads that need forwarding, target 98%")
    finish(harness, "stb1_coverage")


@cocotb.test()
async def predicted_stream(dut):
    """The generated stream issued by the core's use of predict_o."""
    seed = seeded(42)
    config = CoreConfig(mispredict=0.0, dispatch_rate=0.9, issue_rate=0.9, commit_rate=0.8, use_predictions=True)
    harness, core, monitor = await coverage_run(dut, seed, "predicted_stream", config, use_discipline=False, count=2000)
    harness.log.info("predictors: %s", core.prediction_summary())
    stats = core.stats
    counted, served, _ = monitor.coverage()
    harness.log.info("loads needing forwarding served from STB1 under predictions: %d of %d", len(served), len(counted))
    if stats["predictions"] == 0:
        harness.env.soft_error("predict_o was never valid, so no prediction was used")
    finish(harness, "predicted_stream")


@cocotb.test()
async def predicted_loop(dut):
    """A loop with fixed PCs issued by the core's use of predict_o."""
    seed = seeded(43)
    rng = random.Random(seed)
    program = streams.loop_stream(rng, 320, REGION + 0x4_0000)
    lines = sorted({op.va & ~(streams.LINE - 1) for op in program})
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0), watchdog=8000)
    await start(dut, harness)
    await warm(harness, lines)
    config = CoreConfig(mispredict=0.0, dispatch_rate=0.9, issue_rate=0.9, commit_rate=0.8, use_predictions=True)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    await settle(harness, core, "the loop")
    harness.log.info("predictors on the loop: %s", core.prediction_summary())
    if core.stats["predictions"] == 0:
        harness.env.soft_error("predict_o was never valid, so no prediction was used")
    finish(harness, "predicted_loop")


@cocotb.test()
async def predicted_fixed_bank(dut):
    """One load PC whose bank never changes, issued by the core's use of predict_o."""
    seed = seeded(44)
    program = []
    for index in range(200):
        op = MemOp(LOAD, REGION + 0xC0 + 8 * (index % 8), 8)
        op.pc = 0x8000_3000
        program.append(op)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0), watchdog=4000)
    await start(dut, harness)
    await warm(harness, [REGION + 0xC0])
    config = CoreConfig(mispredict=0.0, dispatch_rate=0.5, issue_rate=0.9, commit_rate=0.8, use_predictions=True)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    await settle(harness, core, "the repeated load")
    harness.log.info("predictors on one PC: %s", core.prediction_summary())
    if core.stats["predictions"] == 0:
        harness.env.soft_error("predict_o was never valid, so no prediction was used")
    finish(harness, "predicted_fixed_bank")


@cocotb.test()
async def stb1_coverage_nfs(dut):
    """STB1 service on the generated stream with the NFS and store-set predictions followed."""
    seed = seeded(41)
    config = CoreConfig(
        mispredict=0.0,
        dispatch_rate=0.8,
        issue_rate=0.8,
        commit_rate=0.6,
        use_predictions=True,
        follow_bank_predictions=False,
    )
    harness, core, monitor = await coverage_run(dut, seed, "stb1_coverage_nfs", config)
    harness.log.info("predictors: %s", core.prediction_summary())
    counted, served, _ = monitor.coverage()
    report_misses(harness, counted)
    share = len(served) / len(counted) if counted else 0.0
    harness.log.info(
        "STB1 coverage with NFS predictions followed: %.1f%% of %d loads needing forwarding (seed %d)",
        100.0 * share,
        len(counted),
        seed,
    )
    if core.stats["predictions"] == 0:
        harness.env.soft_error("predict_o was never valid, so no prediction was used")
    finish(harness, "stb1_coverage_nfs")
