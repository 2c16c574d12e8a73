# Litmus tests against other harts

import collections
import os
import random
import zlib
from dataclasses import dataclass, field

import cocotb

from ..model import litmus
from ..model.litmus import FENCE, READ, RVWMO, TSO, WRITE
from ..model.refmodel import LOAD, STORE, MemOp
from . import coverage, streams
from .core import PENDING, CoreConfig
from .l2 import L2Config, RemoteStep, RemoteThread
from .top_tests import STATUS, STATUS_DRAINED, cycles, make, register, start, until

SEED = int(os.environ.get("CSL_SEED", "1"))

STATUS_TSO = 1 << 0
STATUS_SSBD = 1 << 1

# Ordering-mode and SSBD register: no address is assigned in this release
MODE_ADDRESS = None
MODE_TSO = 1 << 0
MODE_SSBD = 1 << 1

SWITCH_TARGET = 32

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
]

NO_TSO = "TSO is chosen only by the reset configuration, and this release has no ordering-mode register to select it"
NO_FENCE = "FENCE is not in this release (only loads and stores may be dispatched)"
NO_MODE_REGISTER = "the ordering-mode and SSBD register is not in this release"

KNOWN_FAILURES = {
    "mp_tso": NO_TSO,
    "sb_tso": NO_TSO,
    "lb_tso": NO_TSO,
    "corr_tso": NO_TSO,
    "two_plus_two_w_tso": NO_TSO,
    "iriw_tso": NO_TSO,
    "corr_hammer_tso": NO_TSO,
    "mp_fences_rvwmo": NO_FENCE,
    "sb_fences_rvwmo": NO_FENCE,
    "sb_fences_tso": NO_TSO,
    "lb_fences_rvwmo": NO_FENCE,
    "two_plus_two_w_fences_rvwmo": NO_FENCE,
    "iriw_fences_rvwmo": NO_FENCE,
    "mode_switch_during_litmus": NO_MODE_REGISTER,
    "tso_switch_invalidation": NO_MODE_REGISTER,
    "switch_time": NO_MODE_REGISTER,
}

VERDICTS = {name: litmus.Verdicts(test) for name, (test, _) in SHAPES.items()}


def seed_of(name):
    return SEED * 1_000_003 + zlib.crc32(name.encode())


def pattern(value, size):
    """Repeat a small value in every byte, so a torn access shows."""
    return sum(value << (8 * index) for index in range(size))


def decode(raw, size):
    for value in range(16):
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

    def __init__(self, rng, shapes, count, wave=4, base=streams.DATA_BASE + 0x10_0000):
        self.rng = rng
        self.instances = []
        self.program = []
        self.owner = {}
        self.fences = 0
        next_line = base
        for number in range(count):
            shape = rng.choice(shapes)
            test, roles = SHAPES[shape]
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
            instance = Instance(number, shape, rng.choice(roles), pas, sizes)
            instance.trigger = rng.randint(max(0, number - 2 * wave), number)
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
                trigger = self.run.instances[instance.trigger]
                uop = core._find_seq(trigger.first_seq)
                if uop is None or uop.state == PENDING:
                    if trigger.first_seq >= core.retired:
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
    if MODE_ADDRESS is None:
        raise AssertionError(f"{in_force.upper()} is in force and {NO_MODE_REGISTER}, so {mode.upper()} cannot be selected")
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


async def litmus_test(dut, name, shapes, mode, count=160):
    rng = random.Random(seed_of(name))
    run = LitmusRun(rng, shapes, count)
    l2, core = bench_configs(rng)
    harness = make(dut, seed_of(name) & 0xFFFF_FFFF, run.program, core=core, l2=l2, watchdog=6000)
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
    if run.fences:
        raise AssertionError(f"{name}: the hart's threads hold {run.fences} fences and {NO_FENCE}")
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
