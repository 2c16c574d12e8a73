# Litmus tests against other harts

import collections
import os
import random
import zlib
from dataclasses import dataclass, field

import cocotb

from ..model import litmus
from ..model.litmus import READ, RVWMO, TSO, WRITE
from ..model.refmodel import LOAD, STORE, MemOp
from . import coverage, streams
from .core import PENDING, CoreConfig
from .l2 import L2Config, RemoteStep, RemoteThread
from .structs import L2_READ, L2_REQ
from .reconfig import MODE_ADDRESS, MODE_TSO, STATUS_TSO, Reconfigurer, check_write_log
from .top_tests import STATUS, STATUS_DRAINED, cycles, make, register, start, until

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")

# Shapes, and the threads of each that this hart may run
SHAPES = {
    "mp": (litmus.mp(), (0, 1)),
    "sb": (litmus.sb(), (0,)),
    "lb": (litmus.lb(), (0,)),
    "corr": (litmus.corr(), (1, 1, 0)),
    "two_plus_two_w": (litmus.two_plus_two_w(), (0,)),
    "iriw": (litmus.iriw(), (2, 0)),
    "mp_fences": (litmus.mp(fenced=True), (0, 1)),
    "sb_fences": (litmus.sb(fenced=True), (0,)),
    "lb_fences": (litmus.lb(fenced=True), (0,)),
    "two_plus_two_w_fences": (litmus.two_plus_two_w(fenced=True), (0,)),
    "iriw_fences": (litmus.iriw(fenced=True), (2,)),
    "corr_two_writes": (litmus.corr(writes=2), (0,)),
}

TESTS = [
    "mp_rvwmo",
    "mp_tso",
    "sb_rvwmo",
    "sb_tso",
    "lb_rvwmo",
    "lb_tso",
    "corr_rvwmo",
    "corr_tso",
    "two_plus_two_w_rvwmo",
    "two_plus_two_w_tso",
    "iriw_rvwmo",
    "iriw_tso",
    "corr_hammer_rvwmo",
    "corr_hammer_tso",
    "mp_fences_rvwmo",
    "sb_fences_rvwmo",
    "sb_fences_tso",
    "lb_fences_rvwmo",
    "two_plus_two_w_fences_rvwmo",
    "iriw_fences_rvwmo",
    "mode_switch_during_litmus",
    "tso_switch_invalidation",
    "switch_time",
    "bank_fence_during_litmus",
    "rvwmo_switch_keeps_tso",
]

KNOWN_FAILURES = {}

VERDICTS = {name: litmus.Verdicts(test) for name, (test, _) in SHAPES.items()}


def seed_of(name):
    return SEED * 1_000_003 + zlib.crc32(name.encode())


def pattern(value, size):
    """Repeat a small value in every byte, so a torn access shows."""
    return sum(value << (8 * index) for index in range(size))


def decode(raw, size):
    for value in range(256):
        if raw == pattern(value, size):
            return value
    return None


@dataclass
class FenceOp:
    """A FENCE in the hart's program; it has no address."""

    pred: int
    succ: int
    kind: str = "fence"
    va: int = 0
    size: int = 8
    data: int = 0
    is_unsigned: bool = True
    is_store: bool = False


@dataclass
class Instance:
    number: int
    shape: str
    role: int
    pas: dict
    sizes: dict
    registers: dict = field(default_factory=dict)
    seqs: dict = field(default_factory=dict)
    first_seq: int | None = None
    trigger: int = 0
    at_commit: bool = False
    delay: int = 0
    gap: tuple = (0, 10)
    started: int | None = None
    threads: list = field(default_factory=list)
    finals: dict = field(default_factory=dict)
    mode: str = RVWMO

    @property
    def test(self):
        return SHAPES[self.shape][0]

    def outcome(self):
        return self.test.outcome(self.registers, self.finals)

    def describe(self):
        places = " ".join(f"{loc}={pa:#x}/{self.sizes[loc]}" for loc, pa in self.pas.items())
        return f"{self.test.name} #{self.number} hart thread {self.role} ({places})"


class LitmusRun:
    """Instances of litmus shapes on fresh lines, a few at a time in the hart's program."""

    def __init__(self, rng, shapes, count, wave=4, base=streams.DATA_BASE + 0x10_0000, roles=None):
        self.rng = rng
        self.instances = []
        self.program = []
        self.owner = {}
        self.fences = 0
        next_line = base
        for number in range(count):
            shape = rng.choice(shapes)
            test, choices = SHAPES[shape]
            choices = (roles or {}).get(shape, choices)
            pas = {}
            sizes = {}
            shared = rng.random() < 0.3
            for index, loc in enumerate(test.locations):
                size = rng.choice((1, 2, 4, 8))
                if index == 0 or not shared:
                    next_line += 64 * rng.randint(1, 5)
                    word = rng.randrange(8)
                else:
                    word = (first_word + index) % 8
                if index == 0:
                    first_word = word
                pas[loc] = next_line + 8 * word + size * rng.randrange(8 // size)
                sizes[loc] = size
            instance = Instance(number, shape, rng.choice(choices), pas, sizes)
            instance.trigger = rng.randint(max(0, number - 2 * wave), number)
            instance.at_commit = rng.random() < 0.5
            instance.delay = rng.randint(0, rng.choice((40, 150, 300, 600)))
            instance.gap = (0, rng.choice((4, 20, 60)))
            self.instances.append(instance)

        # Interleave the hart threads of each wave, with warm-up loads of the next wave
        for first in range(0, count, wave):
            batch = self.instances[first : first + wave]
            following = self.instances[first + wave : first + 2 * wave]
            queues = [[(instance, op) for op in instance.test.threads[instance.role]] for instance in batch]
            for instance in following:
                for loc, pa in instance.pas.items():
                    if rng.random() < 0.5:
                        queues.append([(None, MemOp(LOAD, pa, instance.sizes[loc], is_unsigned=True))])
            while any(queues):
                queue = rng.choice([q for q in queues if q])
                instance, op = queue.pop(0)
                self._append(instance, op)

    def _append(self, instance, op):
        seq = len(self.program)
        if instance is None:
            self.program.append(op)
            return
        if instance.first_seq is None:
            instance.first_seq = seq
        self.owner[seq] = instance
        if op.kind == READ:
            size = instance.sizes[op.loc]
            self.program.append(MemOp(LOAD, instance.pas[op.loc], size, is_unsigned=True))
            instance.seqs[seq] = op.reg
        elif op.kind == WRITE:
            size = instance.sizes[op.loc]
            self.program.append(MemOp(STORE, instance.pas[op.loc], size, pattern(op.value, size)))
        else:
            self.fences += 1
            self.program.append(FenceOp(op.pred, op.succ))

    def remote_steps(self, instance, thread):
        steps = []
        for op in instance.test.threads[thread]:
            if op.kind == WRITE:
                size = instance.sizes[op.loc]
                steps.append(RemoteStep("W", instance.pas[op.loc], size, pattern(op.value, size)))
            elif op.kind == READ:
                steps.append(RemoteStep("R", instance.pas[op.loc], instance.sizes[op.loc], name=op.reg))
        return steps


def bench_configs(rng):
    l2 = L2Config(
        latency=rng.choice((6, 12, 20, 30)),
        fill_jitter=rng.randint(0, 8),
        request_ready=rng.uniform(0.5, 0.95),
        stall_start=0.004,
        stall_length=(10, 80),
    )
    core = CoreConfig(
        dispatch_rate=rng.uniform(0.5, 0.9),
        issue_rate=rng.uniform(0.3, 0.8),
        mispredict=0.05,
        commit_rate=rng.uniform(0.4, 0.9),
        check_values=False,
    )
    return l2, core


class Observer:
    """Starts the other threads of each instance and collects the hart's values."""

    def __init__(self, harness, run):
        self.harness = harness
        self.run = run
        self.waiting = list(run.instances)
        self.unreadable = []
        harness.core.listeners.append(self.on_core)
        harness.env.cycle_hooks.append(self.tick)

    def on_core(self, event, uop, detail):
        if event != "commit" or uop.seq is None or uop.op.is_store:
            return
        instance = self.run.owner.get(uop.seq)
        if instance is None or uop.seq not in instance.seqs:
            return
        loc = next(op.loc for op in instance.test.threads[instance.role] if op.kind == READ and op.reg == instance.seqs[uop.seq])
        value = decode(uop.data, instance.sizes[loc])
        if value is None:
            self.unreadable.append(f"{instance.describe()}: {instance.seqs[uop.seq]} read {uop.data:#x}")
            value = -1
        instance.registers[instance.seqs[uop.seq]] = value

    def tick(self):
        env = self.harness.env
        core = self.harness.core
        if env.in_reset or not self.waiting:
            return
        for instance in list(self.waiting):
            if instance.started is None:
                # Start the other threads a while after the trigger op is dispatched or retired
                trigger = self.run.instances[instance.trigger]
                retired = trigger.first_seq < core.retired
                if instance.at_commit and not retired:
                    continue
                uop = core._find_seq(trigger.first_seq)
                if not retired and (uop is None or uop.state == PENDING):
                    continue
                instance.started = env.cycle
            if env.cycle < instance.started + instance.delay:
                continue
            self.waiting.remove(instance)
            for thread in range(len(instance.test.threads)):
                if thread == instance.role:
                    continue
                steps = self.run.remote_steps(instance, thread)
                if steps:
                    instance.threads.append(self.harness.l2.add_thread(RemoteThread(steps, env.cycle, gap=instance.gap)))

    def done(self):
        return not self.waiting and self.harness.core.done() and not self.harness.l2.threads


async def drained(harness):
    while True:
        access = await register(harness, STATUS)
        if (access.rdata & STATUS_DRAINED) == STATUS_DRAINED:
            break
        await cycles(harness, 20)
    await until(harness, harness.l2.idle, 4000, "L2 idle")


async def enter_mode(harness, mode):
    """Check or select the ordering mode before the run."""
    access = await register(harness, STATUS)
    in_force = TSO if access.rdata & STATUS_TSO else RVWMO
    if in_force == mode:
        harness.log.info("%s in force (STATUS %#x)", mode.upper(), access.rdata)
        return
    await register(harness, MODE_ADDRESS, MODE_TSO if mode == TSO else 0)
    for _ in range(100):
        access = await register(harness, STATUS)
        if bool(access.rdata & STATUS_TSO) == (mode == TSO):
            return
    raise AssertionError(f"STATUS does not show {mode.upper()} after the mode write")


def judge(harness, run, mode_of, title):
    """Print the outcome histograms and fail on any outcome the model forbids."""
    histogram = collections.defaultdict(collections.Counter)
    failures = []
    for instance in run.instances:
        for thread in instance.threads:
            instance.registers.update(thread.values)
        for thread in instance.threads:
            for reg, raw in thread.values.items():
                loc = next(op.loc for t in instance.test.threads for op in t if op.kind == READ and op.reg == reg)
                value = decode(raw, instance.sizes[loc])
                instance.registers[reg] = -1 if value is None else value
        for loc in instance.test.finals:
            raw = harness.memory.read(instance.pas[loc], instance.sizes[loc])
            value = decode(raw, instance.sizes[loc])
            instance.finals[loc] = -1 if value is None else value
        instance.mode = mode_of(instance)
        outcome = instance.outcome()
        verdict = VERDICTS[instance.shape].check(outcome, instance.mode)
        histogram[(instance.shape, instance.role, instance.mode)][outcome] += 1
        coverage.sample_litmus(instance.test, instance.mode, instance.role, outcome)
        if verdict is not None:
            failures.append(f"{instance.describe()} under {instance.mode.upper()}: {format_outcome(outcome)} is {verdict}")

    for (shape, role, mode), counts in sorted(histogram.items()):
        harness.log.info("%s: %s, hart thread %d, %s, %d runs", title, SHAPES[shape][0].name, role, mode.upper(), sum(counts.values()))
        allowed = VERDICTS[shape].allowed[mode]
        for outcome, count in sorted(counts.items()):
            mark = "" if outcome in allowed else "   FORBIDDEN"
            harness.log.info("    %-40s %5d%s", format_outcome(outcome), count, mark)
    return failures


def format_outcome(outcome):
    return " ".join(f"{name}={value}" for name, value in outcome)


async def litmus_test(dut, name, shapes, mode, count=160, roles=None):
    rng = random.Random(seed_of(name))
    run = LitmusRun(rng, shapes, count, roles=roles)
    l2, core = bench_configs(rng)
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, run.program, core=core, l2=l2, watchdog=3000)
    for instance in run.instances:
        for loc, pa in instance.pas.items():
            harness.memory.write(pa, instance.sizes[loc], 0)
    harness.log.info(
        "%s: %d instances of %s, %d hart ops, L2 latency %d, seed %d",
        name,
        count,
        ", ".join(sorted(set(shapes))),
        len(run.program),
        l2.latency,
        SEED,
    )
    observer = Observer(harness, run)
    await start(dut, harness)
    await enter_mode(harness, mode)
    await until(harness, observer.done, 400000, "end of the litmus run")
    await drained(harness)
    failures = judge(harness, run, lambda instance: mode, name)
    failures = observer.unreadable + failures
    harness.log.info("%s: %s", name, harness.summary())
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} forbidden outcomes: " + "; ".join(failures[:6]))
    if harness.env.soft_errors:
        raise AssertionError("; ".join(harness.env.soft_errors[:5]))


def plain_test(shape, mode):
    async def body(dut):
        await litmus_test(dut, f"{shape}_{mode}", [shape], mode)

    body.__name__ = f"{shape}_{mode}"
    body.__qualname__ = body.__name__
    return cocotb.test()(body)


for _shape in ("mp", "sb", "lb", "corr", "two_plus_two_w", "iriw"):
    for _mode in (RVWMO, TSO):
        globals()[f"{_shape}_{_mode}"] = plain_test(_shape, _mode)
for _shape, _mode in (
    ("mp_fences", RVWMO),
    ("sb_fences", RVWMO),
    ("sb_fences", TSO),
    ("lb_fences", RVWMO),
    ("two_plus_two_w_fences", RVWMO),
    ("iriw_fences", RVWMO),
):
    globals()[f"{_shape}_{_mode}"] = plain_test(_shape, _mode)


# Remote writer hammering one line


async def corr_hammer(dut, name, mode, loads=300, writes=240):
    rng = random.Random(seed_of(name))
    line = streams.DATA_BASE + 0x20_0000 + 64 * rng.randrange(64)
    target = line + 8 * rng.randrange(8)
    others = streams.line_pool(rng, 8, base=streams.DATA_BASE + 0x30_0000, span_pages=2)
    program = []
    for _ in range(loads):
        if rng.random() < 0.7:
            program.append(MemOp(LOAD, target, 8, is_unsigned=True))
        else:
            program.append(MemOp(LOAD, rng.choice(others) + 8 * rng.randrange(8), 8, is_unsigned=True))
    l2, core = bench_configs(rng)
    l2.latency = 20
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program, core=core, l2=l2, watchdog=3000)
    harness.memory.write(target, 8, 0)
    harness.log.info("%s: %d loads, remote writer on line %#x every 20 to 45 cycles", name, loads, line // 64 * 64)

    # Start one remote write at a time with a random gap, values 1 and up
    state = {"value": 0, "next": 0, "busy": False}

    def written(write):
        state["busy"] = False

    def hammer():
        env = harness.env
        if env.in_reset or harness.core.done() or state["busy"] or env.cycle < state["next"] or state["value"] == writes:
            return
        state["value"] += 1
        state["busy"] = True
        state["next"] = env.cycle + rng.randint(20, 45)
        values = {target + index: state["value"] for index in range(8)}
        harness.l2.remote_write(values, on_done=written)

    harness.env.cycle_hooks.append(hammer)
    seen = []

    def on_core(event, uop, detail):
        if event == "commit" and uop.is_load and uop.op.va == target:
            seen.append((uop.seq, decode(uop.data, 8), uop.data, uop.complete_cycle - uop.issue_cycle))

    harness.core.listeners.append(on_core)
    await start(dut, harness)
    await enter_mode(harness, mode)
    await until(harness, harness.core.done, 200000, "retirement of the loads")
    if state["value"] == writes:
        raise AssertionError(f"the remote writer ran out of its {writes} values before the loads retired")

    # Check every pair of loads in program order against CoRR with two writes
    corr = litmus.Verdicts(litmus.corr(writes=2))
    failures = []
    for (seq_a, a, raw_a, _), (seq_b, b, raw_b, _) in zip(seen, seen[1:]):
        if a is None or b is None:
            failures.append(f"load #{seq_a if a is None else seq_b} read {raw_a if a is None else raw_b:#x}, no write of the test")
            continue
        ranks = sorted({value for value in (a, b) if value})
        code = {0: 0, **{value: rank + 1 for rank, value in enumerate(ranks)}}
        outcome = corr.test.outcome({"r0": code[a], "r1": code[b]})
        coverage.sample_litmus(corr.test, mode, 1, outcome)
        verdict = corr.check(outcome, mode)
        if verdict is not None:
            failures.append(f"load #{seq_a} read {a} and the younger load #{seq_b} read {b}, {verdict}")
    latencies = [entry[3] for entry in seen]
    values = collections.Counter(entry[1] for entry in seen)
    harness.log.info(
        "%s: %d loads of the hammered word saw %d values, remote writes %d, issue to completion max %d cycles, mean %.1f",
        name,
        len(seen),
        len(values),
        state["value"],
        max(latencies),
        sum(latencies) / len(latencies),
    )
    harness.log.info("%s: %s", name, harness.summary())
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} coherence violations: " + "; ".join(failures[:6]))


@cocotb.test()
async def corr_hammer_rvwmo(dut):
    await corr_hammer(dut, "corr_hammer_rvwmo", RVWMO)


@cocotb.test()
async def corr_hammer_tso(dut):
    await corr_hammer(dut, "corr_hammer_tso", TSO)


# Mode switches and bank fences under litmus traffic


async def reconfigured_litmus(dut, name, fences):
    """Mixed litmus instances while MODE, and BANKS if asked, are written at random points."""
    rng = random.Random(seed_of(name))
    run = LitmusRun(rng, ["mp", "sb", "lb", "corr", "two_plus_two_w", "iriw"], 200)
    l2, core = bench_configs(rng)
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, run.program, core=core, l2=l2, watchdog=6000)
    for instance in run.instances:
        for loc, pa in instance.pas.items():
            harness.memory.write(pa, instance.sizes[loc], 0)
    observer = Observer(harness, run)
    dispatched = {}

    def on_core(event, uop, detail):
        if event == "commit" and uop.seq is not None:
            dispatched[uop.seq] = uop.dispatch_cycle

    harness.core.listeners.append(on_core)
    reconf = Reconfigurer(harness, VARIANT)
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    harness.log.info("%s: %d instances, %d hart ops, L2 latency %d, seed %d", name, len(run.instances), len(run.program), l2.latency, SEED)
    reconf.start(rng, observer.done, gaps=(30, 300), fences=fences)
    await until(harness, lambda: observer.done() or not reconf.running(), 400000, "end of the litmus run")
    await reconf.stop()
    await drained(harness)

    # An instance is held to TSO only when every hart access was dispatched after a TSO write
    def mode_of(instance):
        seqs = [seq for seq, owner in run.owner.items() if owner is instance]
        return TSO if all(reconf.mode_at(dispatched[seq]) for seq in seqs) else RVWMO

    failures = observer.unreadable + judge(harness, run, mode_of, name)
    failures += check_write_log(harness)
    harness.log.info("%s: %d MODE writes, %d BANKS writes, %s", name, len(reconf.switches), len(reconf.fences), harness.summary())
    reconf.report()
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))
    reconf.finish()


@cocotb.test()
async def mode_switch_during_litmus(dut):
    await reconfigured_litmus(dut, "mode_switch_during_litmus", fences=False)


@cocotb.test()
async def bank_fence_during_litmus(dut):
    await reconfigured_litmus(dut, "bank_fence_during_litmus", fences=True)


@cocotb.test()
async def switch_time(dut):
    """Twelve switches of mode and SSBD while a load and store stream runs."""
    name = "switch_time"
    rng = random.Random(seed_of(name))
    lines = streams.line_pool(rng, 24, span_pages=4)
    program = streams.random_ops(rng, 2400, lines, full_length=True, store_fraction=0.6, misaligned=0.0)
    l2, core = bench_configs(rng)
    core.check_values = True
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program, core=core, l2=l2)
    reconf = Reconfigurer(harness, VARIANT)
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    settings = [(True, False), (False, False), (True, True), (True, False), (False, True), (False, False)]
    for tso, ssbd in settings * 2:
        await cycles(harness, rng.randint(20, 100))
        await reconf.switch(tso, ssbd)
    if harness.core.done():
        raise AssertionError("the stream retired before the last switch, so that switch ran without traffic")
    await until(harness, harness.core.done, 200000, "retirement of the program")
    await drained(harness)
    harness.check_memory()
    reconf.report()
    coverage.export(name)
    reconf.finish()


@cocotb.test()
async def tso_switch_invalidation(dut):
    """A probe hits a performed, unretired load while a switch to TSO waits for older stores.

    Each round runs the MP reader r0=y; r1=x with the load of y held back and
    a few stores between the two loads, which therefore cannot commit. A
    squash of the younger load leaves them in place. Once the younger
    load of x has data, TSO is selected, and its switch waits for those
    stores. The remote writer then writes x and y, and only then is the load
    of y released. Outcome r0=1 r1=0 is forbidden under TSO. The core gets
    each round's µops only once the previous round has switched back to
    RVWMO, so no switch waits for stores behind a later round's held load.
    """
    name = "tso_switch_invalidation"
    rng = random.Random(seed_of(name))
    rounds = 24
    test = litmus.mp()
    verdicts = VERDICTS["mp"]
    base = streams.DATA_BASE + 0x40_0000
    program = []
    plan = []
    for round_index in range(rounds):
        page = base + 0x1000 * round_index
        x = page + 8 * rng.randrange(8)
        y = x + 64 * rng.randint(1, 8)
        first = len(program)
        program.append(MemOp(LOAD, x, 8, is_unsigned=True))
        older = len(program)
        program.append(MemOp(LOAD, y, 8, is_unsigned=True))
        stores = []
        for _ in range(rng.randint(2, 6)):
            stores.append(len(program))
            program.append(MemOp(STORE, page + 0x800 + 64 * rng.randrange(8), 8, rng.getrandbits(64)))
        younger = len(program)
        program.append(MemOp(LOAD, x, 8, is_unsigned=True))
        plan.append((x, y, first, older, younger, stores, len(program)))
    l2, core = bench_configs(rng)
    l2.latency = 30
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program, core=core, l2=l2)
    entries = harness.core.stream
    harness.core.stream = []
    for x, y, *_ in plan:
        harness.memory.write(x, 8, 0)
        harness.memory.write(y, 8, 0)
    held = {entry[3] for entry in plan}
    released = set()
    harness.core.issue_filter = lambda core, uop: uop.seq not in held or uop.seq in released
    reconf = Reconfigurer(harness, VARIANT)
    values = {}
    harness.core.listeners.append(
        lambda event, uop, detail: values.__setitem__(uop.seq, decode(uop.data, 8)) if event == "commit" and uop.is_load else None
    )

    def find(seq):
        return harness.core._find_seq(seq)

    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    histogram = collections.Counter()
    failures = []
    reached = 0
    squashed = 0
    for x, y, first, older, younger, stores, end in plan:
        harness.core.stream.extend(entries[first:end])

        # Start the switch once the younger load has data and the round's stores are dispatched
        def ready():
            load = find(younger)
            return load is not None and load.data is not None and all(find(seq) is not None and find(seq).state != PENDING for seq in stores)

        await until(harness, ready, 20000, "younger load data")
        count = len(reconf.switches)
        task = cocotb.start_soon(reconf.switch(True, False))
        await until(harness, lambda: len(reconf.switches) > count or task.done(), 4000, "MODE write")
        if task.done():
            task.result()
        record = reconf.switches[-1]

        # Write x, then y, while the switch waits for the stores behind the held load
        steps = [RemoteStep("W", x, 8, pattern(1, 8)), RemoteStep("W", y, 8, pattern(1, 8))]
        writer = harness.l2.add_thread(RemoteThread(steps, harness.env.cycle))
        await until(harness, lambda: writer.done, 20000, "remote writes")
        probed = writer.performed[0][0]
        load = find(younger)
        had_data = any(event[0] == "data" and event[1] < probed for event in load.history)
        pending = record.shown is None or record.last_old is not None and record.last_old >= probed
        pending = pending and load.commit_cycle is None
        if had_data and pending:
            reached += 1
            coverage.sample_switch("invalidation_during_switch_to_tso")
        harness.log.info(
            "round x=%#x: MODE write at cycle %d, x probed at cycle %d, STATUS shows TSO at %s, younger load data at %s",
            x,
            record.accepted,
            probed,
            record.shown,
            [event[1] for event in load.history if event[0] == "data"],
        )
        if any(event[0] == "redispatch" and event[1] >= probed - 8 for event in load.history):
            squashed += 1
        released.add(older)
        await task
        await until(harness, lambda: younger in values, 20000, "retirement of both loads")
        outcome = test.outcome({"r0": values[older], "r1": values[younger]})
        histogram[outcome] += 1
        verdict = verdicts.check(outcome, TSO)
        if verdict is not None:
            failures.append(f"round with x={x:#x} y={y:#x}: {format_outcome(outcome)} is {verdict}")
        await reconf.switch(False, False)
    for outcome, count in sorted(histogram.items()):
        harness.log.info("    %-20s %5d", format_outcome(outcome), count)
    harness.log.info(
        "%s: %d of %d rounds probed x while the younger load had data and the switch to TSO was pending, "
        "%d of them redispatched the younger load",
        name,
        reached,
        rounds,
        squashed,
    )
    await drained(harness)
    reconf.report()
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} forbidden outcomes: " + "; ".join(failures[:6]))
    reconf.finish()
    if reached < rounds // 2:
        raise AssertionError(f"only {reached} of {rounds} rounds probed a performed load during a switch to TSO")


@cocotb.test()
async def rvwmo_switch_keeps_tso(dut):
    """A switch to RVWMO leaves TSO on the loads dispatched before it.

    Each round runs the MP reader r0=y; r1=x under TSO. The load of y misses
    and its READ is held at the L2 port, so it is translated but not
    performed, while the younger load of x hits. RVWMO is then selected and
    its switch ends. The remote writer writes x and then y, and only then
    does the L2 take the READ. Under RVWMO alone a probe of x would spare the
    younger load, because the older one waits on another line, but both
    loads were dispatched under TSO, so outcome r0=1 r1=0 stays forbidden.
    """
    name = "rvwmo_switch_keeps_tso"
    rng = random.Random(seed_of(name))
    rounds = 16
    test = litmus.mp()
    verdicts = VERDICTS["mp"]
    base = streams.DATA_BASE + 0x48_0000
    program = []
    plan = []
    for round_index in range(rounds):
        page = base + 0x1000 * round_index
        x = page + 8 * rng.randrange(8)
        y = x + 64 * rng.randint(1, 8)
        first = len(program)
        program.append(MemOp(LOAD, x, 8, is_unsigned=True))
        older = len(program)
        program.append(MemOp(LOAD, y, 8, is_unsigned=True))
        younger = len(program)
        program.append(MemOp(LOAD, x, 8, is_unsigned=True))
        plan.append((x, y, first, older, younger, len(program)))
    l2, core = bench_configs(rng)
    l2.latency = 20
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, program, core=core, l2=l2)
    entries = harness.core.stream
    harness.core.stream = []
    for x, y, *_ in plan:
        harness.memory.write(x, 8, 0)
        harness.memory.write(y, 8, 0)
    held = {entry[3] for entry in plan} | {entry[4] for entry in plan}
    released = set()
    harness.core.issue_filter = lambda core, uop: uop.seq not in held or uop.seq in released
    reconf = Reconfigurer(harness, VARIANT)
    values = {}
    harness.core.listeners.append(
        lambda event, uop, detail: values.__setitem__(uop.seq, decode(uop.data, 8)) if event == "commit" and uop.is_load else None
    )

    def find(seq):
        return harness.core._find_seq(seq)

    def read_waiting(line):
        bus = harness.env.bus
        if not bus.get("l2_req_valid_o"):
            return False
        request = L2_REQ.unpack(bus.get("l2_req_o"))
        return request.op == L2_READ and request.line == line

    await start(dut, harness)
    await enter_mode(harness, TSO)
    await reconf.read_state()
    histogram = collections.Counter()
    failures = []
    reached = 0
    for x, y, first, older, younger, end in plan:
        harness.core.stream.extend(entries[first:end])
        await until(harness, lambda: first in values, 20000, "the warm-up load")

        # Hold the L2 requests, let both loads go and wait for the READ of y
        harness.l2.hold_requests = True
        released.update((older, younger))
        await until(harness, lambda: read_waiting(y // 64) and find(younger).data is not None, 20000, "the READ of y and the data of x")
        record = await reconf.switch(False, False)

        # Write x, then y, before the L2 takes the READ
        steps = [RemoteStep("W", x, 8, pattern(1, 8)), RemoteStep("W", y, 8, pattern(1, 8))]
        writer = harness.l2.add_thread(RemoteThread(steps, harness.env.cycle))
        await until(harness, lambda: writer.done, 20000, "remote writes")
        probed = writer.performed[0][0]
        load = find(younger)
        older_load = find(older)
        had_data = any(event[0] == "data" and event[1] < probed for event in load.history)
        older_open = not any(event[0] == "data" and event[1] < probed for event in older_load.history)
        if had_data and older_open and record.shown < probed:
            reached += 1
            coverage.sample_switch("probe_after_switch_to_rvwmo")
        harness.l2.hold_requests = False
        await until(harness, lambda: younger in values, 20000, "retirement of both loads")
        outcome = test.outcome({"r0": values[older], "r1": values[younger]})
        histogram[outcome] += 1
        verdict = verdicts.check(outcome, TSO)
        if verdict is not None:
            failures.append(f"round with x={x:#x} y={y:#x}: {format_outcome(outcome)} is {verdict}")
        await reconf.switch(True, False)
    for outcome, count in sorted(histogram.items()):
        harness.log.info("    %-20s %5d", format_outcome(outcome), count)
    harness.log.info(
        "%s: %d of %d rounds probed x after the switch to RVWMO ended, with the younger load performed and the older one not",
        name,
        reached,
        rounds,
    )
    await drained(harness)
    reconf.report()
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} forbidden outcomes: " + "; ".join(failures[:6]))
    reconf.finish()
    if reached < rounds // 2:
        raise AssertionError(f"only {reached} of {rounds} rounds probed a performed load after a switch to RVWMO")
