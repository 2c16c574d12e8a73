# Directed tests of the release faults

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp, ReferenceModel
from ..model.sv48 import PAGE_4K, PRIV_S, PTE_A, PTE_D, PTE_R, PTE_W, PageTables, Xlate
from . import streams
from .core import CoreConfig
from .directed_tests import Trace, completed, gated, line_of, value_bytes
from .l2 import L2Config
from .structs import L2_FILL, L2_PROBE
from .top_tests import drain, finish, make, start, until

SEED = int(os.environ.get("CSL_SEED", "1"))
FLAGS = PTE_R | PTE_W | PTE_A | PTE_D
VARIANT = os.environ.get("CSL_VARIANT", "a")

# Two virtual pages of one physical page, alias 0 and alias 1 under every map
PHYSICAL = streams.DATA_BASE + 0xB0_0000
ALIAS_PAGES = (0x0001_0000, 0x0001_1000)


def seed_for(number):
    return 1000 * SEED + number


def alias_tables(pages=ALIAS_PAGES, physical=PHYSICAL):
    tables = PageTables()
    for page in pages:
        tables.map(1, page, physical, PAGE_4K, FLAGS)
    return tables


def expect_with_remotes(harness, program, writes):
    """Expected outcomes with remote writes placed in program order.

    writes maps an index of the program to the bytes ({pa: value}) of a
    remote write that the test performs before that operation issues and
    after every older operation has completed.
    """
    model = ReferenceModel(harness.memory, harness.tables, harness.xlate)
    outcomes = []
    start_index = 0
    for index in sorted(writes):
        outcomes += model.run(program[start_index:index])
        for pa, value in writes[index].items():
            model.memory.write_byte(pa, value)
        start_index = index
    outcomes += model.run(program[start_index:])
    harness.model = model
    harness.outcomes[:] = outcomes


@cocotb.test()
async def probe_meets_fill_write(dut):
    """A remote write's PROBE under another alias meets a fill in its write slot.

    A load through alias 1 misses and its READ goes out. A store to the line
    commits while the READ is outstanding, so its write-buffer entry waits for
    the FILL. The L2 holds the FILL until then, starts a remote write to other
    bytes of the line as it lets the FILL go, and places that write's PROBE
    right behind the FILL. The L2 records no copy of the line, so the PROBE
    names alias 0. It reaches the bank while the fill is written, and the
    write-buffer update released by the fill runs while the PROBE waits.
    The store goes through alias 1 on the first line and through alias 0, the
    PROBE's alias, on the second.
    """
    rng = random.Random(seed_for(1))
    offsets = (0x080, 0x1C0)
    store_alias = (1, 0)
    ops_per_line = 6
    program = []
    stores = {}
    writes = {}
    for number, offset in enumerate(offsets):
        line_va = [page + offset for page in ALIAS_PAGES]
        base = len(program)
        stores[number] = rng.getrandbits(64)
        program += [
            MemOp(STORE, line_va[store_alias[number]] + 8, 8, stores[number]),
            MemOp(LOAD, line_va[1], 8),
            MemOp(LOAD, line_va[1] + 8, 8),
            MemOp(LOAD, line_va[0] + 8, 8),
            MemOp(LOAD, line_va[1] + 16, 8),
            MemOp(LOAD, line_va[0] + 16, 8),
        ]
        writes[base + 4] = value_bytes(PHYSICAL + offset + 16, 8, rng.getrandbits(64))

    lines = [line_of(PHYSICAL + offset) for offset in offsets]
    harness = make(
        dut,
        seed_for(1),
        program,
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=alias_tables(),
        l2=L2Config(latency=40, request_ready=1.0),
        core=CoreConfig(mispredict=0.0, commit_rate=1.0),
    )
    expect_with_remotes(harness, program, writes)
    trace = Trace(harness)
    l2 = harness.l2
    core = harness.core
    state = {number: {} for number in range(len(offsets))}

    # Hold the first FILL of each line, and let later ones go
    def held(response):
        return response.op == L2_FILL and response.line in lines and "released" not in state[lines.index(response.line)]

    l2.hold_response = held

    def remote_done(number):
        def done(write):
            state[number]["remote_done"] = harness.env.cycle
            harness.log.info("line %d: cycle %d: remote write performed", number, harness.env.cycle)

        return done

    # Let the FILL go once the store has left STB2, with the remote write's PROBE right behind it
    def release_fill():
        now = harness.env.cycle
        for number, line in enumerate(lines):
            seen = state[number]
            store_seq = number * ops_per_line
            if "released" in seen:
                continue
            if "committed" not in seen and store_seq in core.retired_stores:
                seen["committed"] = now
                harness.log.info("line %d: cycle %d: store committed while the READ is outstanding", number, now)
            if "committed" not in seen or now < seen["committed"] + 8:
                continue
            fills = [r for r in l2.responses if r.op == L2_FILL and r.line == line and r.blocked and r.ready_cycle <= now]
            if not fills:
                continue
            fill = fills[0]
            before = {id(r) for r in l2.responses}
            l2.remote_write(writes[number * ops_per_line + 4], on_done=remote_done(number))
            probes = [r for r in l2.responses if id(r) not in before and r.op == L2_PROBE]
            assert len(probes) == 1 and probes[0].alias == 0, "the remote write did not queue one PROBE of alias 0"
            probes[0].ready_cycle = fill.ready_cycle
            probes[0].order = fill.order + 0.5
            fill.blocked = False
            seen["released"] = now
            harness.log.info("line %d: cycle %d: FILL released with the PROBE of alias 0 behind it", number, now)

    harness.env.cycle_hooks.append(release_fill)

    rules = {}
    for number, line in enumerate(lines):
        base = number * ops_per_line
        read_sent = lambda line=line: trace.first_cycle("read", line) is not None
        fill_sent = lambda line=line: trace.first_cycle("fill", line) is not None
        remote = lambda number=number: "remote_done" in state[number]
        first = (lambda: True) if number == 0 else (lambda last=base - 1: completed(core, last))
        rules.update({base: read_sent, base + 1: first, base + 2: fill_sent, base + 3: fill_sent, base + 4: remote, base + 5: remote})
    core.issue_filter = gated(rules)
    harness.log.info("probe_meets_fill_write: %d lines, stores through alias %s", len(lines), store_alias)
    await start(dut, harness)
    await until(harness, core.done, 20000, "retirement of the program")
    await drain(harness)

    for number, line in enumerate(lines):
        read = trace.first_cycle("read", line)
        fill = trace.first_cycle("fill", line)
        probe = trace.first_cycle("probe", line, alias=0)
        committed = state[number].get("committed")
        harness.log.info(
            "line %d: READ at %s, store committed at %s, FILL taken at %s, PROBE of alias 0 taken at %s",
            number,
            read,
            committed,
            fill,
            probe,
        )
        assert None not in (read, fill, probe, committed), f"line {number}: the stimulus did not take place"
        assert read < committed < fill, f"line {number}: the store did not commit while the READ was outstanding"
        assert 1 <= probe - fill <= 2, f"line {number}: the PROBE was taken {probe - fill} cycles after the FILL"
    finish(harness, "probe_meets_fill_write")


@cocotb.test()
async def alias_progress(dut):
    """Loads of a few lines through two aliases, with older loads of the lines held back.

    Every line is used through both aliases, so each miss under one alias
    makes the L2 probe the other, and the probe squashes younger performed
    loads of the line while an older load of it is still open. Every 25th
    load is held at issue for 150 to 300 cycles, so younger loads of its line
    through both aliases run ahead of it. Each load must complete with the
    reference model's value, and each completion must come within the replay
    bound after the latest event that the load could have waited for.
    """
    rng = random.Random(seed_for(2))
    pages = (0x0002_0000, 0x0002_1000)
    physical = streams.DATA_BASE + 0xB4_0000
    offsets = (0x000, 0x040, 0x080, 0x0C0, 0x140, 0x1C0)
    program = []
    for _ in range(1600):
        va = rng.choice(pages) + rng.choice(offsets) + 8 * rng.randrange(8)
        size = rng.choice((1, 2, 4, 8))
        va -= va % size
        if rng.random() < 0.15:
            program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        else:
            program.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
    laggards = {seq: 150 + rng.randrange(150) for seq, op in enumerate(program) if not op.is_store and seq % 25 == 10}
    harness = make(
        dut,
        seed_for(2),
        program,
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=alias_tables(pages, physical),
        l2=L2Config(latency=20, fill_jitter=6),
        core=CoreConfig(mispredict=0.02, issue_window=48),
    )
    trace = Trace(harness)
    core = harness.core
    env = harness.env

    # Hold each laggard for its cycles from its first dispatch
    first_dispatch = {}

    def allow(core, uop):
        hold = laggards.get(uop.seq)
        if hold is None:
            return True
        first_dispatch.setdefault(uop.seq, env.cycle)
        return env.cycle >= first_dispatch[uop.seq] + hold

    core.issue_filter = allow

    # Record the events that can end a wait, and the bank accesses of loads
    commits = []
    walks = []
    beats = []
    squashes = {}

    def on_core(event, uop, detail):
        if event == "commit" and uop.op.is_store:
            commits.append(env.cycle)
        elif event == "redispatch" and uop.seq is not None:
            squashes[uop.seq] = squashes.get(uop.seq, 0) + 1

    def on_cycle():
        bus = env.bus
        if bus.get("ptw_rsp_valid_i"):
            walks.append(env.cycle)
        valid = bus.get("load_data_valid_o")
        if valid:
            beats.extend([env.cycle] * bin(valid).count("1"))

    core.listeners.append(on_core)
    env.cycle_hooks.append(on_cycle)

    # Judge each completion against the bound from its latest possible event
    judged = {"loads": 0, "late": 0, "worst": 0, "worst_bound": 0}
    over = []

    def count_between(cycles, low, high):
        return sum(1 for cycle in cycles if low < cycle <= high)

    def on_complete(event, uop, detail):
        if event != "complete" or not uop.is_load or uop.exception:
            return
        now = env.cycle
        fills = [entry[0] for entry in trace.of("fill")]
        probes = [entry[0] for entry in trace.of("probe")]
        event_cycle = max([uop.issue_cycle] + [cycle for cycle in fills + probes + commits + walks if cycle <= now])
        if event_cycle > uop.issue_cycle:
            judged["late"] += 1

        # Every slot that the bound lets other work take: fills, probes, store updates and load accesses
        slots = 2 * count_between(fills, event_cycle, now) + count_between(probes, event_cycle, now)
        slots += count_between(beats, event_cycle, now) + 2 * count_between(commits, event_cycle, now)

        # Three cycles from a FILL on the channel to its write, 7 to E2 and 4 to completion
        bound = 3 + 7 + 4 + slots
        latency = now - event_cycle
        judged["loads"] += 1
        if judged["loads"] == 1 or latency - bound > judged["worst"] - judged["worst_bound"]:
            judged["worst"], judged["worst_bound"] = latency, bound
        if latency > bound:
            over.append((uop.describe(), event_cycle, now, bound))

    core.listeners.append(on_complete)
    harness.log.info(
        "alias_progress: %d operations on %d lines through two aliases, %d loads held back",
        len(program),
        len(offsets),
        len(laggards),
    )
    await start(dut, harness)
    await until(harness, core.done, 200000, "retirement of the program")
    await drain(harness)

    held = sorted(squashes.items(), key=lambda item: -item[1])[:3]
    harness.log.info(
        "%d completions judged, %d after a later event than their issue, closest %d cycles against a bound of %d",
        judged["loads"],
        judged["late"],
        judged["worst"],
        judged["worst_bound"],
    )
    harness.log.info(
        "%d alias probes, %d redispatches, most redispatched loads %s",
        harness.l2.stats["alias_probes"],
        core.stats["redispatches"],
        held,
    )
    for item in over[:5]:
        harness.log.info("over the bound: %s, event at %d, completed at %d, bound %d cycles", *item)
    assert harness.l2.stats["alias_probes"] >= 20, "too few alias probes to hammer the two aliases"
    assert not over, f"{len(over)} loads completed past the replay bound"
    finish(harness, "alias_progress")


@cocotb.test()
async def woken_load_before_probe(dut):
    """A remote write's PROBE of a line follows its FILL at once, and the woken load reads first.

    Each line has one load, which misses. The L2 holds the FILL until the
    READ has waited 30 cycles, then starts a remote write to the load's bytes
    and places its PROBE right behind the FILL. The PROBE reaches the bank
    while the fill is written and must wait until the woken load has taken
    its slot. The load therefore returns the value from before the remote
    write, and its line is read once. Later loads return the remote value.
    The first line has three loads and the second two, so the woken loads
    have an even and an odd LQ id, and on variant B they replay through both
    banks of the pair.
    """
    rng = random.Random(seed_for(3))
    base = streams.DATA_BASE + 0xB8_0000
    lines_va = [base + 0x080, base + 0x1C0]
    program = []
    writes = {}
    firsts = []
    for number, line_va in enumerate(lines_va):
        firsts.append(len(program))
        program += [MemOp(LOAD, line_va, 8), MemOp(LOAD, line_va, 8)]
        if number == 0:
            program.append(MemOp(LOAD, line_va + 4, 4))
        writes[firsts[-1] + 1] = value_bytes(line_va, 8, rng.getrandbits(64))
    lines = [line_of(line_va) for line_va in lines_va]
    harness = make(
        dut,
        seed_for(3),
        program,
        l2=L2Config(latency=20, request_ready=1.0),
        core=CoreConfig(mispredict=0.0, commit_rate=1.0),
    )
    for number, line_va in enumerate(lines_va):
        remote = writes[firsts[number] + 1]
        assert harness.memory.read(line_va, 8) != int.from_bytes(bytes(remote[line_va + i] for i in range(8)), "little")
    expect_with_remotes(harness, program, writes)
    trace = Trace(harness)
    l2 = harness.l2
    core = harness.core
    state = {number: {} for number in range(len(lines))}

    def held(response):
        return response.op == L2_FILL and response.line in lines and "released" not in state[lines.index(response.line)]

    l2.hold_response = held

    def remote_done(number):
        def done(write):
            state[number]["remote_done"] = harness.env.cycle

        return done

    def release_fill():
        now = harness.env.cycle
        for number, line in enumerate(lines):
            seen = state[number]
            if "released" in seen:
                continue
            read = trace.first_cycle("read", line)
            if read is None or now < read + 30:
                continue
            fills = [r for r in l2.responses if r.op == L2_FILL and r.line == line and r.blocked]
            if not fills:
                continue
            fill = fills[0]
            before = {id(r) for r in l2.responses}
            l2.remote_write(writes[firsts[number] + 1], on_done=remote_done(number))
            probes = [r for r in l2.responses if id(r) not in before and r.op == L2_PROBE]
            assert len(probes) == 1, "the remote write did not queue one PROBE"
            probes[0].ready_cycle = fill.ready_cycle
            probes[0].order = fill.order + 0.5
            fill.blocked = False
            seen["released"] = now
            harness.log.info("line %d: cycle %d: FILL released with a PROBE of the line behind it", number, now)

    harness.env.cycle_hooks.append(release_fill)
    rules = {}
    for number in range(len(lines)):
        first = (lambda: True) if number == 0 else (lambda last=firsts[number] - 1: completed(core, last))
        rules[firsts[number]] = first
        end = firsts[number + 1] if number + 1 < len(lines) else len(program)
        for seq in range(firsts[number] + 1, end):
            rules[seq] = lambda number=number: "remote_done" in state[number]
    core.issue_filter = gated(rules)
    await start(dut, harness)
    await until(harness, core.done, 20000, "retirement of the program")
    await drain(harness)

    for number, line in enumerate(lines):
        reads = trace.of("read", line)
        fill = trace.first_cycle("fill", line)
        probe = trace.first_cycle("probe", line)
        load = core.retired_loads[firsts[number]]
        harness.log.info(
            "line %d: load lq %d, READs at %s, FILL taken at %s, PROBE taken at %s, data at %s",
            number,
            load.lq_id,
            [entry[0] for entry in reads],
            fill,
            probe,
            load.first_data_cycle,
        )
        assert fill is not None and probe is not None and 1 <= probe - fill <= 2, f"line {number}: the PROBE did not follow the FILL"
        assert reads and reads[0][0] < fill, f"line {number}: no READ before the FILL"
        assert len([entry for entry in reads if entry[0] < state[number]["remote_done"]]) == 1, (
            f"line {number}: the woken load missed again, so the PROBE went ahead of it"
        )
    parities = {core.retired_loads[first].lq_id % 2 for first in firsts}
    assert parities == {0, 1}, f"the woken loads have LQ ids of one parity only: {parities}"
    finish(harness, "woken_load_before_probe")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "probe_meets_fill_write",
    "alias_progress",
    "woken_load_before_probe",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
