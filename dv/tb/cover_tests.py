# Tests for the cover points that the other tests leave open

import collections
import itertools
import random

import cocotb

from ..model import litmus
from ..model.litmus import RVWMO, TSO
from ..model.refmodel import AMO, LOAD, LR, SC, STORE, MemOp
from . import coverage, streams
from .l2 import RemoteStep, RemoteThread
from .litmus_tests import bench_configs, decode, drained, enter_mode, format_outcome, litmus_test, pattern, seed_of
from .structs import L2_READ, L2_REQ
from .top_tests import make, run_program, start, until

LINE = 64

TESTS = [
    "mp_fences_tso",
    "lb_fences_tso",
    "two_plus_two_w_fences_tso",
    "iriw_fences_tso",
    "litmus_other_threads",
    "mp_relaxed_rvwmo",
    "iriw_relaxed_rvwmo",
    "two_plus_two_w_relaxed_rvwmo",
    "iriw_orders_rvwmo",
    "iriw_orders_tso",
    "misaligned_atomics",
    "sequential_orders_rvwmo",
    "sequential_orders_tso",
]

KNOWN_FAILURES = {}


# Fenced shapes under TSO, the hart on any thread


def fenced_tso_test(shape, threads, count):
    async def body(dut):
        await litmus_test(dut, f"{shape}_tso", [shape], TSO, count=count, roles={shape: threads})

    body.__name__ = f"{shape}_tso"
    body.__qualname__ = body.__name__
    return cocotb.test()(body)


mp_fences_tso = fenced_tso_test("mp_fences", (0, 1), 64)
lb_fences_tso = fenced_tso_test("lb_fences", (0, 1), 64)
two_plus_two_w_fences_tso = fenced_tso_test("two_plus_two_w_fences", (0, 1), 64)
iriw_fences_tso = fenced_tso_test("iriw_fences", (0, 1, 2, 3), 240)


@cocotb.test()
async def litmus_other_threads(dut):
    """The threads of the litmus shapes that the litmus tests never give the hart."""
    roles = {
        "sb": (1,),
        "lb": (1,),
        "two_plus_two_w": (1,),
        "iriw": (1, 3),
        "corr_two_writes": (0,),
        "sb_fences": (1,),
    }
    await litmus_test(dut, "litmus_other_threads", list(roles), RVWMO, count=96, roles=roles)


# Relaxed outcomes that RVWMO allows, forced at the ports


class Rounds:
    """A program fed to the core one round at a time, and the values its loads commit."""

    def __init__(self, dut, name, program, plan, locations, latency=20):
        self.name = name
        self.rng = random.Random(seed_of(name))
        l2, core = bench_configs(self.rng)
        l2.latency = latency
        self.harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program, core=core, l2=l2)
        self.entries = self.harness.core.stream
        self.harness.core.stream = []
        self.plan = plan
        for pa in locations:
            self.harness.memory.write(pa, 8, 0)
        self.held = set()
        self.released = set()
        self.harness.core.issue_filter = lambda core, uop: uop.seq not in self.held or uop.seq in self.released
        self.values = {}
        self.harness.core.listeners.append(self.on_core)
        self.histogram = collections.Counter()
        self.failures = []
        self.reached = 0

    def on_core(self, event, uop, detail):
        if event == "commit" and uop.is_load:
            self.values[uop.seq] = decode(uop.data, 8)
        elif event == "commit" and uop.kind == "amo":
            self.values[uop.seq] = decode(uop.value, 8)

    def find(self, seq):
        return self.harness.core._find_seq(seq)

    def feed(self, first, end):
        self.harness.core.stream.extend(self.entries[first:end])

    async def remote(self, steps):
        """Run steps as another hart, in order at the L2, and return its values."""
        thread = self.harness.l2.add_thread(RemoteThread(steps, self.harness.env.cycle))
        await until(self.harness, lambda: thread.done, 20000, "remote steps")
        return {name: decode(raw, 8) for name, raw in thread.values.items()}

    def judge(self, test, role, outcome, relaxed):
        self.histogram[outcome] += 1
        coverage.sample_litmus(test, RVWMO, role, outcome)
        verdict = litmus.Verdicts(test).check(outcome, RVWMO)
        if verdict is not None:
            self.failures.append(f"{format_outcome(outcome)} is {verdict}")
        if outcome == relaxed:
            self.reached += 1

    async def finish(self, rounds, what):
        harness = self.harness
        for outcome, count in sorted(self.histogram.items()):
            harness.log.info("    %-40s %5d", format_outcome(outcome), count)
        harness.log.info("%s: %d of %d rounds gave %s", self.name, self.reached, rounds, what)
        await drained(harness)
        harness.log.info("%s: %s", self.name, harness.summary())
        coverage.export(self.name)
        if self.failures:
            raise AssertionError(f"{len(self.failures)} forbidden outcomes: " + "; ".join(self.failures[:6]))
        if harness.env.soft_errors:
            raise AssertionError("; ".join(harness.env.soft_errors[:5]))
        if self.reached < rounds // 2:
            raise AssertionError(f"only {self.reached} of {rounds} rounds gave {what}")


def reader_plan(rng, base, rounds):
    """Rounds of a cold and a warm location on lines of their own page.

    Each round loads the warm location, then the cold one and the warm one
    again, which are the two loads of a litmus reader.
    """
    program = []
    plan = []
    locations = []
    for number in range(rounds):
        page = base + 0x1000 * number
        warm = page + 8 * rng.randrange(8)
        cold = warm + LINE * rng.randint(1, 8)
        start_seq = len(program)
        program.append(MemOp(LOAD, warm, 8, is_unsigned=True))
        program.append(MemOp(LOAD, cold, 8, is_unsigned=True))
        program.append(MemOp(LOAD, warm, 8, is_unsigned=True))
        plan.append((cold, warm, start_seq, len(program)))
        locations += [cold, warm]
    return program, plan, locations


def read_waiting(harness, line):
    bus = harness.env.bus
    if not bus.get("l2_req_valid_o"):
        return False
    request = L2_REQ.unpack(bus.get("l2_req_o"))
    return request.op == L2_READ and request.line == line


@cocotb.test()
async def mp_relaxed_rvwmo(dut):
    """MP reader r0=y; r1=x with the load of x performed early.

    The line of x is warm and that of y is not. The L2 holds its requests, so
    the load of y waits for its READ while the younger load of x hits. The
    remote writer writes x and then y, and only then does the L2 take the
    READ. A probe of x spares the performed load in RVWMO, because no older
    load of x is open, so r0=1 r1=0 can be observed.
    """
    name = "mp_relaxed_rvwmo"
    test = litmus.mp()
    rounds = 8
    rng = random.Random(seed_of(name) + 1)
    program, plan, locations = reader_plan(rng, streams.DATA_BASE + 0x50_0000, rounds)
    run = Rounds(dut, name, program, plan, locations)
    run.held = {start_seq + 1 for *_, start_seq, _ in plan} | {start_seq + 2 for *_, start_seq, _ in plan}
    harness = run.harness
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    relaxed = test.outcome({"r0": 1, "r1": 0})
    for y, x, start_seq, end in plan:
        older, younger = start_seq + 1, start_seq + 2
        run.feed(start_seq, end)
        await until(harness, lambda: start_seq in run.values, 20000, "the warm-up load")

        # Hold the L2 requests and let both loads go
        harness.l2.hold_requests = True
        run.released.update((older, younger))
        await until(harness, lambda: read_waiting(harness, y // LINE) and run.find(younger).data is not None, 20000, "the READ of y and the data of x")

        # Write x, then y, before the L2 takes the READ
        await run.remote([RemoteStep("W", x, 8, pattern(1, 8)), RemoteStep("W", y, 8, pattern(1, 8))])
        harness.l2.hold_requests = False
        await until(harness, lambda: younger in run.values, 20000, "retirement of both loads")
        run.judge(test, 1, test.outcome({"r0": run.values[older], "r1": run.values[younger]}), relaxed)
    await run.finish(rounds, format_outcome(relaxed))


@cocotb.test()
async def iriw_relaxed_rvwmo(dut):
    """IRIW with the hart as the reader r0=x; r1=y, its load of y performed early.

    The line of y is warm and that of x is not. The L2 holds its requests, so
    the load of x waits for its READ while the younger load of y hits. Another
    hart then writes y, a third reads y and then x, and a fourth writes x.
    Only then does the L2 take the READ, so r0=1 r1=0 r2=1 r3=0 can be
    observed.
    """
    name = "iriw_relaxed_rvwmo"
    test = litmus.iriw()
    rounds = 8
    rng = random.Random(seed_of(name) + 1)
    program, plan, locations = reader_plan(rng, streams.DATA_BASE + 0x58_0000, rounds)
    run = Rounds(dut, name, program, plan, locations)
    run.held = {start_seq + 1 for *_, start_seq, _ in plan} | {start_seq + 2 for *_, start_seq, _ in plan}
    harness = run.harness
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    relaxed = test.outcome({"r0": 1, "r1": 0, "r2": 1, "r3": 0})
    for x, y, start_seq, end in plan:
        older, younger = start_seq + 1, start_seq + 2
        run.feed(start_seq, end)
        await until(harness, lambda: start_seq in run.values, 20000, "the warm-up load")

        # Hold the L2 requests and let both loads go
        harness.l2.hold_requests = True
        run.released.update((older, younger))
        await until(harness, lambda: read_waiting(harness, x // LINE) and run.find(younger).data is not None, 20000, "the READ of x and the data of y")

        # Write y, read y and x, write x, then let the L2 take the READ
        await run.remote([RemoteStep("W", y, 8, pattern(1, 8))])
        registers = await run.remote([RemoteStep("R", y, 8, name="r2"), RemoteStep("R", x, 8, name="r3")])
        await run.remote([RemoteStep("W", x, 8, pattern(1, 8))])
        harness.l2.hold_requests = False
        await until(harness, lambda: younger in run.values, 20000, "retirement of both loads")
        registers.update(r0=run.values[older], r1=run.values[younger])
        run.judge(test, 2, test.outcome(registers), relaxed)
    await run.finish(rounds, format_outcome(relaxed))


@cocotb.test()
async def two_plus_two_w_relaxed_rvwmo(dut):
    """2+2W with the hart writing x=1; y=2 after a store to another word of y's line.

    In RVWMO the store of y merges into the older unsent drain entry of its
    line, which is written before the entry of x. The L2 stops taking
    requests once the WRITE of y's line is in, another hart writes y=1 and
    x=2, and then the WRITE of x's line goes. Final x=1 y=1 can be observed.
    """
    name = "two_plus_two_w_relaxed_rvwmo"
    test = litmus.two_plus_two_w()
    rounds = 8
    rng = random.Random(seed_of(name) + 1)
    base = streams.DATA_BASE + 0x5C_0000
    program = []
    plan = []
    locations = []
    for number in range(rounds):
        page = base + 0x1000 * number
        x = page + 8 * rng.randrange(8)
        y = x + LINE * rng.randint(1, 8)
        neighbour = y // LINE * LINE + (y + 8 * rng.randint(1, 7)) % LINE
        start_seq = len(program)
        program.append(MemOp(STORE, neighbour, 8, rng.getrandbits(64)))
        program.append(MemOp(STORE, x, 8, pattern(1, 8)))
        program.append(MemOp(STORE, y, 8, pattern(2, 8)))
        plan.append((x, y, start_seq, len(program)))
        locations += [x, y]
    run = Rounds(dut, name, program, plan, locations)
    harness = run.harness
    writes = []

    # Stop taking requests once the WRITE of the watched line is in
    watched = {"line": None}

    def on_l2(event, *args):
        if event == "write":
            writes.append(args[0])
            if args[0] == watched["line"]:
                harness.l2.hold_requests = True

    harness.l2.listeners.append(on_l2)
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    relaxed = test.outcome({}, {"x": 1, "y": 1})
    for x, y, start_seq, end in plan:
        writes.clear()
        watched["line"] = y // LINE
        run.feed(start_seq, end)
        await until(harness, lambda: harness.l2.hold_requests, 20000, "the WRITE of y's line")
        watched["line"] = None
        ahead = x // LINE in writes
        await run.remote([RemoteStep("W", y, 8, pattern(1, 8)), RemoteStep("W", x, 8, pattern(2, 8))])
        harness.l2.hold_requests = False
        await until(harness, lambda: harness.core.retired >= end and x // LINE in writes, 20000, "the WRITE of x's line")
        await drained(harness)
        finals = {"x": decode(harness.memory.read(x, 8), 8), "y": decode(harness.memory.read(y, 8), 8)}
        if ahead:
            harness.log.info("round x=%#x: the WRITE of x's line went first", x)
        run.judge(test, 0, test.outcome({}, finals), relaxed)
    await run.finish(rounds, format_outcome(relaxed))


# Every sequentially consistent order of IRIW around the hart's write


def orders(test, role):
    """One order of the other threads' steps around the hart's single write, for each outcome it gives.

    Returns {outcome: (steps before, steps after)}, each step an (op, thread)
    pair, found by trying every interleaving that keeps each thread's order.
    """
    threads = [[(op, number) for op in thread if op.kind != litmus.FENCE] for number, thread in enumerate(test.threads)]
    assert len(threads[role]) == 1 and threads[role][0][0].kind == litmus.WRITE
    others = [thread for number, thread in enumerate(threads) if number != role]
    found = {}
    slots = [index for index, thread in enumerate(others) for _ in thread]
    for arrangement in sorted(set(itertools.permutations(slots))):
        positions = [0] * len(others)
        sequence = []
        for index in arrangement:
            sequence.append(others[index][positions[index]])
            positions[index] += 1
        for split in range(len(sequence) + 1):
            order = sequence[:split] + threads[role] + sequence[split:]
            memory = collections.defaultdict(int)
            registers = {}
            for op, _ in order:
                if op.kind == litmus.WRITE:
                    memory[op.loc] = op.value
                else:
                    registers[op.reg] = memory[op.loc]
            outcome = test.outcome(registers, dict(memory))
            found.setdefault(outcome, (sequence[:split], sequence[split:]))
    return found


async def iriw_orders(dut, name, mode):
    """IRIW and fenced IRIW with the hart as the writer of x, in every order of the other harts.

    For each outcome of each shape, the other harts' steps that come before
    the hart's write run at the L2 while it holds its requests, after the
    hart's store has committed. The L2 then takes the WRITE of x, and the
    remaining steps follow. Every outcome is judged with the litmus model,
    and the outcome of every order must be seen.
    """
    rng = random.Random(seed_of(name))
    base = streams.DATA_BASE + 0x68_0000
    rounds = []
    program = []
    locations = []
    for shape in (litmus.iriw(), litmus.iriw(fenced=True)):
        for outcome, (before, after) in sorted(orders(shape, 0).items()):
            page = base + 0x1000 * len(rounds)
            x = page + 8 * rng.randrange(8)
            pas = {"x": x, "y": x + LINE * rng.randint(1, 8)}
            start_seq = len(program)
            program.append(MemOp(STORE, x, 8, pattern(1, 8)))
            rounds.append((shape, outcome, before, after, pas, start_seq, len(program)))
            locations += list(pas.values())
    run = Rounds(dut, name, program, rounds, locations)
    harness = run.harness
    writes = []
    harness.l2.listeners.append(lambda event, *args: writes.append(args[0]) if event == "write" else None)

    def steps(ops, pas):
        result = []
        for op, _ in ops:
            if op.kind == litmus.WRITE:
                result.append(RemoteStep("W", pas[op.loc], 8, pattern(op.value, 8)))
            else:
                result.append(RemoteStep("R", pas[op.loc], 8, name=op.reg))
        return result

    await start(dut, harness)
    await enter_mode(harness, mode)
    seen = collections.defaultdict(set)
    for shape, planned, before, after, pas, start_seq, end in rounds:
        registers = {}

        # Hold the hart's WRITE until the earlier steps are done
        harness.l2.hold_requests = True
        run.feed(start_seq, end)
        await until(harness, lambda: harness.core.retired >= end, 20000, "commit of the store of x")
        if before:
            registers.update(await run.remote(steps(before, pas)))
        writes.clear()
        harness.l2.hold_requests = False
        await until(harness, lambda: pas["x"] // LINE in writes, 20000, "the WRITE of x")
        if after:
            registers.update(await run.remote(steps(after, pas)))
        outcome = shape.outcome(registers)
        seen[shape.name].add(outcome)
        run.histogram[(shape.name, outcome)] += 1
        coverage.sample_litmus(shape, mode, 0, outcome)
        verdict = litmus.Verdicts(shape).check(outcome, mode)
        if verdict is not None:
            run.failures.append(f"{shape.name} {format_outcome(outcome)} is {verdict}")
        if outcome != planned:
            harness.log.info("%s: order for %s gave %s", shape.name, format_outcome(planned), format_outcome(outcome))

    # Every planned outcome must have been seen
    await drained(harness)
    missing = []
    for shape in (litmus.iriw(), litmus.iriw(fenced=True)):
        planned = {entry[1] for entry in rounds if entry[0].name == shape.name}
        harness.log.info("%s: %s, %d of %d planned outcomes seen", name, shape.name, len(seen[shape.name] & planned), len(planned))
        missing += [f"{shape.name} {format_outcome(outcome)}" for outcome in sorted(planned - seen[shape.name])]
    harness.log.info("%s: %s", name, harness.summary())
    coverage.export(name)
    if run.failures:
        raise AssertionError(f"{len(run.failures)} forbidden outcomes: " + "; ".join(run.failures[:6]))
    if harness.env.soft_errors:
        raise AssertionError("; ".join(harness.env.soft_errors[:5]))
    if missing:
        raise AssertionError(f"{len(missing)} planned outcomes not seen: " + "; ".join(missing[:6]))


@cocotb.test()
async def iriw_orders_rvwmo(dut):
    await iriw_orders(dut, "iriw_orders_rvwmo", RVWMO)


@cocotb.test()
async def iriw_orders_tso(dut):
    await iriw_orders(dut, "iriw_orders_tso", TSO)


@cocotb.test()
async def misaligned_atomics(dut):
    """Misaligned LR, SC and AMOs of both sizes between aligned loads and stores of their words.

    Each misaligned atomic must trap with the cause of the reference model,
    write nothing and leave the loads after it their values.
    """
    name = "misaligned_atomics"
    rng = random.Random(seed_of(name))
    base = streams.DATA_BASE + 0x6C_0000
    program = []
    for index in range(48):
        size = rng.choice((4, 8))
        va = base + LINE * index + size * rng.randrange(LINE // size)
        kind = (AMO, AMO, LR, SC)[index % 4]
        program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        program.append(MemOp(kind, va + rng.choice([offset for offset in (1, 2, 4) if offset < size]), size, rng.getrandbits(8 * size), amo_op=rng.randrange(9)))
        program.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program)
    harness.log.info("%s: %d µops, %d misaligned atomics", name, len(program), len(program) // 3)
    await run_program(dut, harness, name)
    if harness.core.stats["traps"] != len(program) // 3:
        raise AssertionError(f"{harness.core.stats['traps']} traps, {len(program) // 3} misaligned atomics")


# Every sequentially consistent outcome, one step at a time


def sequential_orders(test):
    """One interleaving of all threads for each outcome that some interleaving gives.

    Returns {outcome: [(thread, op), ...]} with the fences left out, because
    the steps run one at a time.
    """
    threads = [[op for op in thread if op.kind != litmus.FENCE] for thread in test.threads]
    slots = [index for index, thread in enumerate(threads) for _ in thread]
    found = {}
    for arrangement in sorted(set(itertools.permutations(slots))):
        positions = [0] * len(threads)
        memory = collections.defaultdict(int)
        registers = {}
        order = []
        for index in arrangement:
            op = threads[index][positions[index]]
            positions[index] += 1
            order.append((index, op))
            if op.kind in (litmus.READ, litmus.AMO):
                registers[op.reg] = memory[op.loc]
            if op.kind in (litmus.WRITE, litmus.AMO):
                memory[op.loc] = op.value
        found.setdefault(test.outcome(registers, dict(memory)), order)
    return found


# Shapes and the hart's thread in each mode
SEQUENTIAL_SHAPES = {
    RVWMO: [(litmus.corr(writes=2), 1), (litmus.sb(), 0)],
    TSO: [(litmus.corr(writes=2), 1), (litmus.sb_amo(aq=True, rl=True), 0)],
}


async def sequential_rounds(dut, name, mode):
    """Every sequentially consistent outcome of the mode's shapes, each in a round of its own.

    The hart's accesses issue one at a time in program order, each only once
    the step before it in the chosen interleaving has ended: a load or AMO
    once it has retired, a store once STATUS shows it acknowledged, and the
    other harts' steps once the L2 has performed them. Every round is judged
    with the litmus model, and each planned outcome must be seen. Under
    RVWMO, two SB+amo rounds then let the load of y perform ahead of the
    AMO, and the probe of the other hart's write of y must squash it, so
    r0=1 is needed.
    """
    rng = random.Random(seed_of(name))
    base = streams.DATA_BASE + 0x70_0000
    program = []
    rounds = []
    locations = []
    for test, role in SEQUENTIAL_SHAPES[mode]:
        for outcome, order in sorted(sequential_orders(test).items()):
            page = base + 0x1000 * len(rounds)
            x = page + 8 * rng.randrange(8)
            pas = {"x": x, "y": x + LINE * rng.randint(1, 8)}
            pas = {loc: pas[loc] for loc in test.locations}
            first = len(program)

            # Warm the hart's lines, so that the probes find them cached
            for loc in test.locations:
                program.append(MemOp(LOAD, pas[loc], 8, is_unsigned=True))
            seqs = []
            for op in test.threads[role]:
                seqs.append(len(program))
                if op.kind == litmus.READ:
                    program.append(MemOp(LOAD, pas[op.loc], 8, is_unsigned=True))
                elif op.kind == litmus.WRITE:
                    program.append(MemOp(STORE, pas[op.loc], 8, pattern(op.value, 8)))
                elif op.kind == litmus.AMO:
                    program.append(MemOp(AMO, pas[op.loc], 8, pattern(op.value, 8), aq=op.aq, rl=op.rl))
            rounds.append((test, role, outcome, order, pas, first, seqs, len(program)))
            locations += list(pas.values())

    # Add SB+amo rounds whose load of y performs ahead of the AMO
    early = []
    for _ in range(2 if mode == RVWMO else 0):
        page = base + 0x1000 * (len(rounds) + len(early))
        x = page + 8 * rng.randrange(8)
        pas = {"x": x, "y": x + LINE * rng.randint(1, 8)}
        first = len(program)
        program.append(MemOp(LOAD, pas["x"], 8, is_unsigned=True))
        program.append(MemOp(LOAD, pas["y"], 8, is_unsigned=True))
        program.append(MemOp(AMO, pas["x"], 8, pattern(1, 8)))
        program.append(MemOp(LOAD, pas["y"], 8, is_unsigned=True))
        early.append((pas, first, first + 2, first + 3, len(program)))
        locations += list(pas.values())
    run = Rounds(dut, name, program, rounds, locations, latency=rng.choice((6, 12)))
    run.held = {seq for *_, seqs, _ in rounds for seq in seqs} | {seq for _, _, amo, load, _ in early for seq in (amo, load)}
    harness = run.harness
    await start(dut, harness)
    await enter_mode(harness, mode)
    harness.log.info("%s: %d rounds under %s, L2 latency %d", name, len(rounds), mode.upper(), harness.l2.config.latency)
    missing = []
    for test, role, planned, order, pas, first, seqs, end in rounds:
        run.feed(first, end)
        await until(harness, lambda: harness.core.retired >= seqs[0], 20000, "the warm-up loads")
        registers = {}
        hart_ops = iter(seqs)
        index = 0
        while index < len(order):
            thread, op = order[index]

            # Run the other harts' steps up to the next hart access
            if thread != role:
                steps = []
                while index < len(order) and order[index][0] != role:
                    _, step = order[index]
                    if step.kind == litmus.WRITE:
                        steps.append(RemoteStep("W", pas[step.loc], 8, pattern(step.value, 8)))
                    else:
                        steps.append(RemoteStep("R", pas[step.loc], 8, name=step.reg))
                    index += 1
                registers.update(await run.remote(steps))
                continue

            # Release the hart's next access and wait for it to end
            seq = next(hart_ops)
            run.released.add(seq)
            await until(harness, lambda: harness.core.retired > seq, 20000, f"retirement of {op.kind} {op.loc}")
            if op.kind == litmus.WRITE:
                await drained(harness)
            else:
                registers[op.reg] = run.values[seq]
            index += 1
        outcome = test.outcome(registers)
        run.histogram[(test.name, outcome)] += 1
        if (test.name, mode) in coverage.AMO_LITMUS_POINTS:
            coverage.sample_amo_litmus(test, mode, outcome)
        else:
            coverage.sample_litmus(test, mode, role, outcome)
        verdict = litmus.Verdicts(test).check(outcome, mode)
        if verdict is not None:
            run.failures.append(f"{test.name} {format_outcome(outcome)} is {verdict}")
        if outcome != planned:
            missing.append(f"{test.name} {format_outcome(planned)} gave {format_outcome(outcome)}")
        harness.log.info("%s: %s, order for %s gave %s", name, test.name, format_outcome(planned), format_outcome(outcome))

    # Write y while the load of y holds its old value behind the incomplete AMO, then let the AMO go
    test = litmus.sb_amo()
    kept = []
    for pas, first, amo, load, end in early:
        run.feed(first, end)
        await until(harness, lambda: harness.core.retired >= amo, 20000, "the warm-up loads")
        run.released.add(load)
        await until(harness, lambda: run.find(load) is not None and run.find(load).data is not None, 20000, "the data of y")
        registers = await run.remote([RemoteStep("W", pas["y"], 8, pattern(1, 8)), RemoteStep("R", pas["x"], 8, name="r1")])
        run.released.add(amo)
        await until(harness, lambda: harness.core.retired >= end, 20000, "retirement of the AMO and the load")
        registers.update(r2=run.values[amo], r0=run.values[load])
        outcome = test.outcome(registers)
        run.histogram[(test.name, outcome)] += 1
        coverage.sample_amo_litmus(test, mode, outcome)
        verdict = litmus.Verdicts(test).check(outcome, mode)
        if verdict is not None:
            run.failures.append(f"{test.name} {format_outcome(outcome)} is {verdict}")
        redispatched = any(event[0] == "redispatch" for event in run.find(load).history)
        harness.log.info("%s: %s with the load of y first gave %s, load redispatched %s", name, test.name, format_outcome(outcome), redispatched)
        if registers["r0"] != 1:
            kept.append(f"x={pas['x']:#x} y={pas['y']:#x}: {format_outcome(outcome)}")

    await drained(harness)
    for (shape, outcome), count in sorted(run.histogram.items()):
        harness.log.info("    %-14s %-24s %3d", shape, format_outcome(outcome), count)
    harness.log.info("%s: %d of %d planned outcomes seen, %s", name, len(rounds) - len(missing), len(rounds), harness.summary())
    coverage.export(name)
    if run.failures:
        raise AssertionError(f"{len(run.failures)} forbidden outcomes: " + "; ".join(run.failures[:6]))
    if harness.env.soft_errors:
        raise AssertionError("; ".join(harness.env.soft_errors[:5]))
    if missing:
        raise AssertionError(f"{len(missing)} planned outcomes not seen: " + "; ".join(missing[:6]))
    if kept:
        raise AssertionError(f"{len(kept)} loads of y behind an incomplete AMO kept the value from before the remote write: " + "; ".join(kept))


@cocotb.test()
async def sequential_orders_rvwmo(dut):
    await sequential_rounds(dut, "sequential_orders_rvwmo", RVWMO)


@cocotb.test()
async def sequential_orders_tso(dut):
    await sequential_rounds(dut, "sequential_orders_tso", TSO)
