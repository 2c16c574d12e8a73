# Atomics, fences and the store/load race

import collections
import os
import random
import zlib
from dataclasses import dataclass, field

import cocotb

from ..model import litmus
from ..model.litmus import RVWMO, TSO
from ..model.refmodel import (
    AMO,
    AMO_ADD,
    AMO_NAMES,
    AMO_SWAP,
    LOAD,
    LR,
    SC,
    STORE,
    MemOp,
    ReferenceModel,
    fence,
    fence_tso,
)
from ..model.sv48 import (
    CAUSE_LOAD_ACCESS,
    CAUSE_LOAD_PAGE,
    CAUSE_STORE_ACCESS,
    CAUSE_STORE_PAGE,
    PAGE_4K,
    PRIV_S,
    PTE_A,
    PTE_D,
    PTE_R,
    PTE_V,
    PTE_W,
    PageTables,
    Xlate,
)
from . import coverage, streams
from .core import COMPLETED, ISSUED, PENDING, CoreConfig
from .directed_tests import Trace, expect_with_remote, gated, value_bytes
from .env import Component
from .l2 import OP_NAMES, L2Config, RemoteStep, RemoteThread
from .litmus_tests import (
    MODE_ADDRESS,
    LitmusRun,
    Observer,
    decode,
    drained,
    enter_mode,
    judge,
    pattern,
)
from .reconfig import MODE_SSBD, STATUS_SSBD, Reconfigurer
from .structs import (
    L2_FILL,
    L2_PROBE,
    L2_READ,
    L2_REQ,
    L2_RSP,
    L2_WRITE,
    L2_WRITE_ACK,
    LINE_BYTES,
    LOAD_DATA,
    REDISPATCH,
    SLICES,
    unpack_array,
)
from .top_tests import STATUS, cycles, finish, make, register, run_program, start, until
from .walker import WalkerConfig

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")
BASE = streams.DATA_BASE + 0x60_0000
FLAGS = PTE_R | PTE_W | PTE_A | PTE_D

TESTS = [
    "amo_ops",
    "lr_sc_pairs",
    "sc_failure_no_write",
    "amo_after_miss",
    "amo_younger_load_first",
    "probe_between_lr_and_sc",
    "lr_sc_across_mode_switch",
    "sb_fences_delayed_acks_rvwmo",
    "sb_fences_delayed_acks_tso",
    "amo_litmus_rvwmo",
    "amo_litmus_tso",
    "store_load_race",
    "ssbd_latency",
    "amo_after_squash_flush",
    "amo_litmus_early_rvwmo",
    "amo_in_flight_flush",
    "m2_lr_sc_in_probe_window",
    "m4_sc_holds_alias_probe",
    "amo_go_pending_flush",
    "amo_walk_fault",
    "lr_sc_walk_fault",
    "sc_write_backpressure",
    "probe_and_sc_search_same_cycle",
    "probe_back_to_back",
    "withheld_ack_probe",
    "probe_beside_pending_sc",
    "no_search_no_squash",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {
    "probe_beside_pending_sc": "a successful SC without aq holds probe searches like an acquire until it completes, "
    "so a probe squashes younger performed loads that the rules of the Interface page spare",
}


def seed_of(name):
    return (SEED * 1_000_003 + zlib.crc32(name.encode())) & 0xFFFF_FFFF


def remodel(harness, program, **options):
    """Rerun the reference model on the L2 memory with extra options."""
    harness.model = ReferenceModel(harness.memory, harness.tables, harness.xlate, **options)
    harness.outcomes = harness.model.run(program)
    harness.core.outcomes = harness.outcomes


def uop_of(harness, seq):
    return harness.core._find_seq(seq)


def completed(harness, seq):
    uop = uop_of(harness, seq)
    return uop is not None and (uop.state == COMPLETED or uop.commit_cycle is not None or seq < harness.core.retired)


def dump_head(harness, count=4):
    """Log the oldest µops of the core with their histories, to explain a hang."""
    for uop in harness.core.window[:count]:
        harness.log.error("  head: %s %s go %s [%s]", uop.describe(), uop.state, uop.go_cycle, " ".join(str(e) for e in uop.history[-10:]))
    l2 = harness.l2
    harness.log.error(
        "  L2: AMOs outstanding %s, READs without FILL %s, responses queued %s, probes unacknowledged %d, remote writes %s, %s",
        [hex(line) for line in l2.amos_out],
        [hex(line) for line, fills in l2.unsent_fills.items() if fills],
        [(OP_NAMES.get(r.op), hex(r.line), r.blocked) for r in l2.responses[:6]],
        len(l2.probes_out),
        [hex(line) for line in l2.remote_active],
        l2.stats,
    )


def watch(harness):
    """Log the ROB head and the last flushes one cycle before the watchdog fires."""
    flushes = []

    def on_core(event, uop, detail):
        if event == "flush":
            flushes.append(f"cycle {harness.env.cycle} {detail} flush from {uop.describe()}")
            core = harness.core
            index = core.index_of(uop)
            for each in core.window[index or 0 :]:
                if each.go_cycle is not None and each.state != COMPLETED:
                    harness.log.info(
                        "cycle %d: %s flush from %s removes %s, which has had its go since cycle %d [%s]",
                        harness.env.cycle, detail, uop.describe(), each.describe(), each.go_cycle,
                        " ".join(str(e) for e in each.history[-8:]),
                    )

    harness.core.listeners.append(on_core)

    def hook():
        env = harness.env
        if env.cycle - env.last_progress == env.watchdog:
            harness.log.error("no progress since cycle %d, the oldest µops are:", env.last_progress)
            dump_head(harness)
            for line in flushes[-4:]:
                harness.log.error("  %s", line)

    harness.env.cycle_hooks.insert(0, hook)
    return harness


async def run_atomics(dut, harness, name):
    """Run a program to the end and compare memory, logging the ROB head if it fails."""
    try:
        await run_program(dut, harness, name)
    except AssertionError:
        dump_head(harness)
        raise


def word_op(rng, kind, va, size, **fields):
    return MemOp(kind, va, size, rng.getrandbits(8 * size), **fields)


# Every AMO operation, LR/SC pairs and misaligned atomics


@cocotb.test()
async def amo_ops(dut):
    """Every AMO op in both sizes with aq and rl, around stores and loads of the same word."""
    name = "amo_ops"
    rng = random.Random(seed_of(name))
    program = []
    error_lines = set()
    for index in range(180):
        line = BASE + 64 * index
        size = rng.choice((4, 8))
        va = line + size * rng.randrange(64 // size)
        if rng.random() < 0.3:
            program.append(MemOp(LOAD, va, size))
        if rng.random() < 0.3:
            program.append(word_op(rng, STORE, va, size))
        choice = rng.random()
        if choice < 0.06:
            kind = rng.choice((AMO, LR, SC))
            program.append(word_op(rng, kind, va + rng.choice([o for o in (1, 2, 4) if o < size]), size, amo_op=rng.randrange(9)))
        elif choice < 0.09:
            error_lines.add(line // 64)
            program.append(word_op(rng, AMO, va, size, amo_op=rng.randrange(9)))
        else:
            op = word_op(rng, AMO, va, size, amo_op=index % 9, aq=rng.random() < 0.4, rl=rng.random() < 0.4)
            program.append(op)
        if rng.random() < 0.6:
            program.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
        if rng.random() < 0.1:
            program.append(rng.choice((fence(), fence_tso())))
    harness = watch(make(dut, seed_of(name), program, core=CoreConfig(go_delay=(0, 6))))
    harness.l2.amo_error_lines = error_lines
    remodel(harness, program, amo_error_lines=error_lines)
    counts = collections.Counter(AMO_NAMES[op.amo_op] for op in program if op.kind == AMO and not op.misaligned)
    harness.log.info("%s: %d operations, AMOs %s, %d misaligned, %d AMO error lines", name, len(program),
                     dict(counts), sum(op.misaligned for op in program), len(error_lines))
    await run_atomics(dut, harness, name)


@cocotb.test()
async def lr_sc_pairs(dut):
    """LR/SC pairs, some broken by another LR or an SC, among loads and stores of the same words."""
    name = "lr_sc_pairs"
    rng = random.Random(seed_of(name))
    program = []
    for index in range(160):
        line = BASE + 0x4000 + 64 * index
        size = rng.choice((4, 8))
        va = line + size * rng.randrange(64 // size)
        program.append(word_op(rng, LR, va, size, aq=rng.random() < 0.3, rl=rng.random() < 0.2))
        roll = rng.random()
        if roll < 0.15:
            program.append(word_op(rng, LR, BASE + 0x8000 + 64 * index, 8))
        elif roll < 0.25:
            program.append(word_op(rng, SC, va, size))
        elif roll < 0.35:
            program.append(word_op(rng, STORE, line + (va + size) % 64 // 8 * 8, 8))
        program.append(word_op(rng, SC, va, size, aq=rng.random() < 0.2, rl=rng.random() < 0.3))
        program.append(MemOp(LOAD, va, size))
    harness = watch(make(dut, seed_of(name), program, core=CoreConfig(hold_behind_sc=True, go_delay=(0, 4))))
    results = collections.Counter(harness.outcomes[seq].value for seq, op in enumerate(program) if op.kind == SC)
    harness.log.info("%s: %d SCs, the model expects %d to succeed and %d to fail", name, sum(results.values()), results[0], results[1])
    await run_atomics(dut, harness, name)


@cocotb.test()
async def sc_failure_no_write(dut):
    """Failed SCs of every kind leave no byte at the L2, and younger loads see the older value."""
    name = "sc_failure_no_write"
    rng = random.Random(seed_of(name))
    program = []
    kinds = ["no_lr", "other_line", "second_sc", "later_lr", "success"]
    for index in range(150):
        line = BASE + 0xC000 + 128 * index
        va = line + 8 * rng.randrange(8)
        kind = kinds[index % len(kinds)]
        if kind == "other_line":
            program.append(word_op(rng, LR, line + 64, 8))
        elif kind in ("second_sc", "later_lr", "success"):
            program.append(word_op(rng, LR, va, 8))
        if kind == "second_sc":
            program.append(word_op(rng, SC, va, 8))
        if kind == "later_lr":
            program.append(word_op(rng, LR, line + 64, 8))
        program.append(word_op(rng, SC, va, 8))
        program.append(MemOp(LOAD, va, 8))
    harness = watch(make(dut, seed_of(name), program, core=CoreConfig(hold_behind_sc=True)))

    # Collect the bytes of failed SCs that no successful SC writes, which no WRITE may carry
    failed = set()
    succeeded = set()
    for seq, op in enumerate(program):
        if op.kind == SC:
            (failed if harness.outcomes[seq].value == 1 else succeeded).update(range(op.va, op.va + op.size))
    failed -= succeeded
    written = []

    def on_l2(event, *args):
        if event == "write":
            line, mask = args
            hits = [line * 64 + offset for offset in range(64) if (mask >> offset) & 1 and line * 64 + offset in failed]
            if hits:
                written.append((harness.env.cycle, line, hits[0]))

    harness.l2.listeners.append(on_l2)
    harness.log.info("%s: %d SCs expected to fail, %d bytes that no WRITE may carry", name, len(failed) // 8, len(failed))
    await run_atomics(dut, harness, name)
    if written:
        cycle, line, pa = written[0]
        raise AssertionError(f"{len(written)} WRITEs carry bytes of failed SCs, first at cycle {cycle} line {line:#x} byte {pa:#x}")


# Design-review finding 5 and second-review case 6


@cocotb.test()
async def amo_after_miss(dut):
    """A younger miss on the line of an AMO sends its READ before the AMO's go; the AMO's word is then loaded."""
    name = "amo_after_miss"
    rng = random.Random(seed_of(name))
    program = []
    rounds = []
    misses = {}
    late = {}
    for index in range(60):
        line = BASE + 0x2_0000 + 0x1000 * index + 64 * rng.randrange(64)
        word, other = rng.sample(range(8), 2)
        amo = len(program)
        program.append(word_op(rng, AMO, line + 8 * word, 8, amo_op=rng.choice((AMO_ADD, AMO_SWAP))))
        program.append(MemOp(LOAD, line + 8 * other, 8))
        early = rng.random() < 0.5
        same = len(program)
        program.append(MemOp(LOAD, line + 8 * word, 8))
        rounds.append((line // 64, amo, same, early))
        misses[amo + 1] = amo
        if early:
            misses[same] = amo
        for _ in range(rng.randint(2, 6)):
            program.append(MemOp(LOAD, streams.DATA_BASE + 0x70_0000 + 8 * rng.randrange(512), 8))
        late[len(program)] = amo
        program.append(MemOp(LOAD, line + 8 * word, 4))
    harness = watch(make(dut, seed_of(name), program, l2=L2Config(latency=40, request_ready=0.8)))
    by_amo = {amo: (line, same, early) for line, amo, same, early in rounds}
    reads = {}
    harness.l2.listeners.append(lambda event, *args: reads.__setitem__(args[0], harness.env.cycle) if event == "read" else None)
    overlapped = set()
    waited = {}

    def go_filter(core, uop):
        # Hold the AMO's go until the READ of its line is out, or 300 cycles have passed
        entry = by_amo.get(uop.seq)
        if entry is None:
            return True
        line = entry[0]
        waited.setdefault(uop.seq, core.env.cycle)
        read = reads.get(line, -1) >= waited[uop.seq]
        if read or core.env.cycle - waited[uop.seq] > 300:
            if read and harness.l2.unsent_fills.get(line):
                overlapped.add(uop.seq)
            return True
        return False

    def issue_filter(core, uop):
        # The miss and an early load of the AMO's word wait until the AMO is at the head, later loads until it completes
        if uop.seq in misses:
            amo = uop_of(harness, misses[uop.seq])
            return amo is None or amo is core.window[0] or amo.state == COMPLETED
        if uop.seq in late:
            return completed(harness, late[uop.seq])
        for line, amo, same, early in rounds:
            if uop.seq == same and not early:
                return completed(harness, amo)
        return True

    harness.core.go_filter = go_filter
    harness.core.issue_filter = issue_filter
    await run_atomics(dut, harness, name)
    harness.log.info("%s: %d of %d AMOs had the go while a READ of their line was outstanding", name, len(overlapped), len(rounds))
    if len(overlapped) < len(rounds) // 3:
        raise AssertionError(f"only {len(overlapped)} AMOs met an outstanding READ of their line, {len(rounds) // 3} needed")


@cocotb.test()
async def amo_younger_load_first(dut):
    """amoadd and a younger load of the same word that performs before the AMO's go."""
    name = "amo_younger_load_first"
    rng = random.Random(seed_of(name))
    program = []
    rounds = {}
    for index in range(80):
        line = BASE + 0x6_0000 + 0x1000 * (index % 32) + 64 * (index // 32) + 192 * rng.randrange(4)
        va = line + 8 * rng.randrange(8)
        size = rng.choice((4, 8))
        program.append(MemOp(LOAD, va, size))
        amo = len(program)
        program.append(word_op(rng, AMO, va, size, amo_op=AMO_ADD, aq=rng.random() < 0.3, rl=rng.random() < 0.3))
        rounds[amo] = len(program)
        program.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
        program.append(MemOp(LOAD, va, size))
    harness = watch(make(dut, seed_of(name), program))
    performed_first = []
    waited = {}

    def go_filter(core, uop):
        younger = rounds.get(uop.seq)
        if younger is None:
            return True
        waited.setdefault(uop.seq, core.env.cycle)
        load = uop_of(harness, younger)
        if load is not None and load.data is not None and load.state in (ISSUED, COMPLETED):
            performed_first.append(younger)
            return True
        return core.env.cycle - waited[uop.seq] > 200

    harness.core.go_filter = go_filter
    redispatched = collections.Counter()
    harness.core.listeners.append(lambda event, uop, detail: redispatched.update([uop.seq]) if event == "redispatch" else None)
    await run_atomics(dut, harness, name)
    squashed = sum(1 for seq in set(performed_first) if redispatched[seq])
    harness.log.info("%s: %d of %d younger loads had data before the AMO's go, %d of them were redispatched",
                     name, len(set(performed_first)), len(rounds), squashed)
    if len(set(performed_first)) < len(rounds) // 2:
        raise AssertionError(f"only {len(set(performed_first))} younger loads performed before the AMO's go")


@cocotb.test()
async def amo_after_squash_flush(dut):
    """A probe squashes a younger load while an AMO waits for its go, and the AMO then executes."""
    name = "amo_after_squash_flush"
    rng = random.Random(seed_of(name))
    program = []
    rounds = {}
    for index in range(40):
        line_a = BASE + 0x3_0000 + 0x1000 * index
        line_b = line_a + 0x400 + 64 * rng.randrange(8)
        word, other = rng.sample(range(8), 2)
        program.append(MemOp(LOAD, line_b + 8 * word, 8))
        amo = len(program)
        program.append(word_op(rng, AMO, line_a + 8 * rng.randrange(8), 8, amo_op=rng.choice((AMO_ADD, AMO_SWAP))))
        program.append(MemOp(LOAD, line_b + 8 * word, 8))
        rounds[amo] = (amo + 1, line_b + 8 * other)
    harness = watch(make(dut, seed_of(name), program))
    writes = {}
    waited = {}

    def go_filter(core, uop):
        # Write the younger load's line from another agent once the load has data, and give the go after the write
        entry = rounds.get(uop.seq)
        if entry is None:
            return True
        younger, pa = entry
        waited.setdefault(uop.seq, core.env.cycle)
        load = uop_of(harness, younger)
        if uop.seq not in writes and load is not None and load.data is not None:
            values = {pa + index: rng.getrandbits(8) for index in range(8)}
            writes[uop.seq] = harness.l2.remote_write(values, on_done=lambda write: None)
            for address, value in values.items():
                harness.model.remote_write(address, value)
        write = writes.get(uop.seq)
        performed = write is not None and write.line not in harness.l2.remote_active
        return performed or core.env.cycle - waited[uop.seq] > 400

    harness.core.go_filter = go_filter
    squashed = collections.Counter()
    harness.core.listeners.append(lambda event, uop, detail: squashed.update([uop.seq]) if event == "redispatch" else None)
    await run_atomics(dut, harness, name)
    hits = sum(1 for amo, (younger, _) in rounds.items() if squashed[younger])
    harness.log.info("%s: %d remote writes before an AMO's go, %d younger loads squashed", name, len(writes), hits)


@cocotb.test()
async def amo_in_flight_flush(dut):
    """A wrong-path load right behind an AMO is flushed while the AMO is still in the slices.

    The flush carries the AMO's store boundary, so the slices discard the AMO
    although it stays. The AMO must be redispatched from the head and still
    return the model's old value.
    """
    name = "amo_in_flight_flush"
    rng = random.Random(seed_of(name))
    rounds = 48
    pages = [BASE + 0x3_0000 + 0x1000 * page for page in range(rounds * 0x200 // 0x1000)]
    warm = [MemOp(LOAD, page, 8) for page in pages]
    harness = watch(make(dut, seed_of(name), warm, core=CoreConfig(mispredict=0.0)))
    await start(dut, harness)
    await until(harness, harness.core.done, 20000, "warm-up loads")
    state = {}
    reached = []
    redispatched = set()

    # Flush the wrong-path load one or two cycles after the AMO is accepted, while the AMO is in E1 or E2
    def on_core(event, uop, detail):
        core = harness.core
        now = harness.env.cycle
        if event == "issue" and uop.kind == "amo" and len(core.window) > 1 and core.window[1].wrong_path:
            following = core.window[1]
            for position, entry in enumerate(core.pending_flushes):
                if entry[0] is following and entry[2] == "wrong_path":
                    core.pending_flushes[position] = entry[:3] + (now + state["distance"],)
                    state["issued"] = now
        elif event == "flush" and detail == "wrong_path" and "issued" in state:
            if now - state["issued"] in (1, 2):
                reached.append(state["round"])
        elif event == "redispatch" and uop.kind == "amo":
            redispatched.add(state["round"])

    # Issue the AMO only once the wrong-path load behind it is dispatched
    def issue_filter(core, uop):
        if uop.kind != "amo" or len(core.window) < 2:
            return True
        return not core.window[1].wrong_path or core.window[1].state != PENDING

    harness.core.listeners.append(on_core)
    for index in range(rounds):
        # Run each round as a phase of its own, so that no older flush removes the AMO after the one behind it
        line = BASE + 0x3_0000 + 0x200 * index
        amo = word_op(rng, AMO, line + 8 * rng.randrange(8), 8, amo_op=rng.choice((AMO_ADD, AMO_SWAP)))
        load = MemOp(LOAD, line + 8 * rng.randrange(8), 8)
        wrong = MemOp(LOAD, line + 0x100 + 8 * rng.randrange(8), 8)
        await drained(harness)
        config = CoreConfig(issue_rate=1.0, mispredict=0.0, wrong_path_flush_delay=(400, 400), go_delay=(0, 8))
        phase = harness.new_phase([amo, load], [(amo, 0, None), (wrong, None, index), (load, 1, None)], core=config)
        phase.issue_filter = issue_filter
        state.clear()
        state.update(round=index, distance=rng.choice((1, 2)))
        await until(harness, phase.done, 20000, f"round {index}")
        if index % 12 == 11:
            counts = (index + 1, len(reached), len(redispatched))
            harness.log.info("%s: %d rounds done, %d flushes in E1 or E2, %d AMOs redispatched", name, *counts)
    await drained(harness)
    harness.check_memory()
    finish(harness, name)

    missed = sorted(set(reached) - redispatched)
    harness.log.info(
        "%s: %d of %d AMOs had the wrong-path load behind them flushed 1 or 2 cycles after their issue, "
        "%d of those AMOs redispatched, %d AMOs redispatched in all",
        name, len(reached), rounds, len(reached) - len(missed), len(redispatched),
    )
    assert len(reached) >= rounds // 2, f"only {len(reached)} AMOs were in the slices when the load behind them was flushed"
    assert not missed, f"{len(missed)} AMOs discarded in the slices by a flush were never redispatched, first in round {missed[0]}"


# Reservation rules at the top level


@cocotb.test()
async def probe_between_lr_and_sc(dut):
    """Remote writes to another word of the line around an LR/SC pair.

    A write performed between the LR's completion and the SC's go makes the
    SC fail. A write performed after the LR has read a warm line but before
    its go leaves the SC to succeed, because the LR then reads again and its
    reservation starts after the write.
    """
    name = "probe_between_lr_and_sc"
    rng = random.Random(seed_of(name))
    program = []
    rounds = {}
    kinds = collections.Counter()
    for index in range(90):
        line = BASE + 0xA_0000 + 64 * index * 3
        word, other = rng.sample(range(8), 2)
        kind = ("between", "none", "before_go")[index % 3]
        kinds[kind] += 1
        if kind == "before_go":
            program.append(MemOp(LOAD, line + 8 * word, 8))
        lr = len(program)
        program.append(word_op(rng, LR, line + 8 * word, 8))
        program.append(word_op(rng, SC, line + 8 * word, 8, reservation_lost=kind == "between"))
        program.append(MemOp(LOAD, line + 8 * word, 8))
        rounds[lr if kind == "before_go" else lr + 1] = (lr, line + 8 * other, kind)
    harness = watch(make(dut, seed_of(name), program, core=CoreConfig(hold_behind_sc=True)))
    writes = {}

    def remote(seq, pa):
        values = {pa + index: rng.getrandbits(8) for index in range(8)}
        writes[seq] = harness.l2.remote_write(values, on_done=lambda write: None)
        for address, value in values.items():
            harness.model.remote_write(address, value)

    def go_filter(core, uop):
        entry = rounds.get(uop.seq)
        if entry is None or entry[2] == "none":
            return True
        lr, pa, kind = entry

        # Start the write after the LR completed, or 10 cycles after it issued; give the go once it is performed
        if uop.seq not in writes:
            if kind == "between" and completed(harness, lr):
                remote(uop.seq, pa)
                coverage.sample_atomic("probe_between_lr_and_sc")
            elif kind == "before_go" and uop.issue_cycle is not None and core.env.cycle - uop.issue_cycle >= 10:
                remote(uop.seq, pa)
        write = writes.get(uop.seq)
        return write is not None and write.line not in harness.l2.remote_active

    harness.core.go_filter = go_filter
    redispatched = collections.Counter()
    harness.core.listeners.append(lambda event, uop, detail: redispatched.update([uop.seq]) if event == "redispatch" else None)
    await run_atomics(dut, harness, name)
    again = sum(1 for seq, entry in rounds.items() if entry[2] == "before_go" and redispatched[seq])
    harness.log.info(
        "%s: %d SCs after a remote write between LR and SC, %d LRs written to before their go (%d of them "
        "redispatched), %d pairs without a write",
        name,
        kinds["between"],
        kinds["before_go"],
        again,
        kinds["none"],
    )


@cocotb.test()
async def lr_sc_across_mode_switch(dut):
    """A MODE write between LR and SC, with older stores pending, keeps the reservation."""
    name = "lr_sc_across_mode_switch"
    rng = random.Random(seed_of(name))
    warm = [MemOp(LOAD, BASE + 0xE_0000 + 0x1000 * index, 8) for index in range(24)]
    harness = watch(make(dut, seed_of(name), warm, core=CoreConfig(hold_behind_sc=True)))
    switcher = Reconfigurer(harness)
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    await until(harness, harness.core.done, 20000, "warm-up loads")
    tso = False
    results = collections.Counter()
    for index in range(24):
        # Run each round as a phase of its own, so that no younger store is dispatched ahead of the switch
        line = BASE + 0xE_0000 + 0x1000 * index
        program = [word_op(rng, STORE, line + 0x800 + 8 * rng.randrange(64), 8) for _ in range(rng.randint(1, 4))]
        lr = len(program)
        va = line + 8 * rng.randrange(8)
        program += [word_op(rng, LR, va, 8), word_op(rng, SC, va, 8), MemOp(LOAD, va, 8)]
        await drained(harness)
        allowed = set()
        phase = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(hold_behind_sc=True))
        phase.go_filter = lambda core, uop, allowed=allowed: uop.kind != "sc" or uop.seq in allowed

        # Switch while the LR waits for its go in odd rounds, after it completed in even ones
        def lr_state(lr=lr, phase=phase):
            uop = phase._find_seq(lr)
            return uop.state if uop is not None else None

        try:
            if index % 2:
                await until(harness, lambda: lr_state() not in (None, PENDING), 20000, "LR dispatch")
            else:
                await until(harness, lambda: lr_state() == COMPLETED or phase.retired > lr, 20000, "LR completion")
            tso = not tso
            count = len(switcher.switches)
            task = cocotb.start_soon(switcher.switch(tso, False))
            await until(harness, lambda: len(switcher.switches) > count or task.done(), 2000, "mode write")
            if task.done():
                task.result()
            coverage.sample_atomic("lr_sc_across_mode_switch")
            allowed.add(lr + 1)
            await until(harness, phase.done, 20000, "retirement of the round")
            await task
        except AssertionError:
            dump_head(harness)
            raise
        results[phase.retired_stores[lr + 1].value] += 1
    await drained(harness)
    harness.check_memory()
    finish(harness, name)
    harness.log.info("%s: %d SCs across a mode switch, results %s", name, sum(results.values()), dict(results))


# Model counterexamples M2 and M4 with an LR/SC pair


@cocotb.test()
async def m2_lr_sc_in_probe_window(dut):
    """An LR hits a line filled inside a remote write's probe window, and the PROBE after the FILL fails its SC."""
    name = "m2_lr_sc_in_probe_window"
    rng = random.Random(seed_of(name))
    line = BASE + 0x1_0000 + 64 * rng.randrange(64)
    theirs = rng.getrandbits(64)
    program = [
        MemOp(LOAD, line, 8),
        MemOp(LR, line + 32, 8),
        word_op(rng, SC, line + 32, 8, reservation_lost=True),
        MemOp(LOAD, line + 32, 8),
        MemOp(LOAD, line + 36, 4),
    ]
    l2_config = L2Config(latency=1, request_ready=1.0)
    harness = watch(make(dut, seed_of(name), program, l2=l2_config, core=CoreConfig(mispredict=0.0)))
    remote = value_bytes(line + 32, 8, theirs)
    assert harness.memory.read(line + 32, 8) != theirs

    # The LR reads the filled copy before the remote write is performed, the SC and the loads after it
    expect_with_remote(harness, program, 2, remote)
    trace = Trace(harness)
    l2 = harness.l2
    target = line // 64
    l2.hold_requests = True
    state = {"done": False}

    def finished(write):
        state["done"] = True
        harness.log.info("cycle %d: remote write performed", harness.env.cycle)

    # Start the remote write while the READ waits on the port, and hold the PROBE that follows the FILL
    def watch_port():
        bus = harness.env.bus
        if "started" in state or not bus.get("l2_req_valid_o"):
            return
        request = L2_REQ.unpack(bus.get("l2_req_o"))
        if request.op == L2_READ and request.line == target:
            state["started"] = harness.env.cycle
            harness.log.info("cycle %d: READ waits on the port, remote write starts and requests open", harness.env.cycle)
            l2.remote_write(remote, on_done=finished)
            l2.hold_response = lambda response: response.op == L2_PROBE and response.line == target
            l2.hold_requests = False

    # Release that PROBE once the LR has completed
    def release():
        if "released" in state or not completed(harness, 1):
            return
        state["released"] = harness.env.cycle
        harness.log.info("cycle %d: LR completed, the PROBE after the FILL is released", harness.env.cycle)
        l2.hold_response = None
        l2.release_responses()

    harness.env.cycle_hooks += [watch_port, release]
    first_acked = lambda: len(trace.of("probe_ack", target)) >= 1 and trace.first_cycle("fill", target) is not None
    done = lambda: state["done"]
    harness.core.issue_filter = gated({1: first_acked, 2: done, 3: done, 4: done})
    harness.core.go_filter = lambda core, uop: uop.seq != 2 or len(trace.of("probe_ack", target)) >= 2
    await run_atomics(dut, harness, name)

    probes = [entry[0] for entry in trace.of("probe", target)]
    acks = [entry[0] for entry in trace.of("probe_ack", target)]
    fill = trace.first_cycle("fill", target)
    performed = trace.first_cycle("remote_write", target)
    lr_done = uop_of(harness, 1).complete_cycle
    harness.log.info(
        "%s: probes of the line at %s, FILL at %s, acknowledgements at %s, LR completed at %s, remote write at %s, "
        "SC result %s, %d WRITEs of the line",
        name, probes, fill, acks, lr_done, performed, uop_of(harness, 2).value, len(trace.of("write", target)),
    )
    assert l2.stats["fills_in_probe_window"] >= 1, "no FILL was sent inside the probe window"
    assert len(probes) >= 2 and probes[0] <= fill < probes[1], "no second PROBE followed the FILL"
    assert fill < lr_done < acks[1], f"the LR completed in cycle {lr_done}, not between the FILL and the second acknowledgement"
    assert performed >= acks[1], "the remote write was performed before both acknowledgements"
    assert not trace.of("write", target), "the failed SC sent a WRITE"


@cocotb.test()
async def m4_sc_holds_alias_probe(dut):
    """An SC decides while a younger READ through a second alias waits ahead of its WRITE, and a remote write follows."""
    name = "m4_sc_holds_alias_probe"
    rng = random.Random(seed_of(name))
    physical = streams.DATA_BASE + 0xB0_0000 + 64 * rng.randrange(64)
    first_alias = 0x0003_1000
    second_alias = 0x0003_2000
    alias_mask = 1 if VARIANT == "b" else 3
    first_bits = (first_alias >> 12) & alias_mask
    second_bits = (second_alias >> 12) & alias_mask
    tables = PageTables()
    tables.map(1, first_alias, physical & ~0xFFF, PAGE_4K, FLAGS)
    tables.map(1, second_alias, physical & ~0xFFF, PAGE_4K, FLAGS)
    offset = physical & 0xFFF
    mine, younger, theirs_at, warm_at = (8 * each for each in rng.sample(range(8), 4))
    theirs = rng.getrandbits(64)
    program = [
        MemOp(LOAD, first_alias + offset + warm_at, 8),
        MemOp(LR, first_alias + offset + mine, 8),
        word_op(rng, SC, first_alias + offset + mine, 8),
        MemOp(LOAD, second_alias + offset + younger, 8),
        MemOp(LOAD, first_alias + offset + theirs_at, 8),
        MemOp(LOAD, second_alias + offset + theirs_at, 4),
        MemOp(LOAD, second_alias + offset + mine, 8),
        MemOp(LOAD, first_alias + offset + mine, 4),
    ]
    harness = watch(
        make(
            dut,
            seed_of(name),
            program,
            xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
            tables=tables,
            l2=L2Config(latency=6, request_ready=1.0, remote_probe_takes_alias=True),
            core=CoreConfig(mispredict=0.0),
        )
    )
    remote = value_bytes(physical + theirs_at, 8, theirs)
    assert harness.memory.read(physical + theirs_at, 8) != theirs

    # The remote write is performed after the SC, before the loads that wait for it
    expect_with_remote(harness, program, 4, remote)
    trace = Trace(harness)
    l2 = harness.l2
    target = physical // 64
    state = {"done": False}

    def finished(write):
        state["done"] = True
        harness.log.info("cycle %d: remote write performed", harness.env.cycle)

    # Start the remote write when the READ is accepted, and hold the SC's WRITE behind it
    def on_l2(event, *args):
        now = harness.env.cycle
        if event == "read" and args[0] == target and args[1] == second_bits and "read" not in state:
            state["read"] = now
            l2.hold_requests = True
            l2.remote_write(remote, on_done=finished)
            harness.log.info("cycle %d: READ through the second alias accepted, requests held, remote write starts", now)
        if event == "probe" and args[0] == target and "read" in state and "probe" not in state:
            state["probe"] = now

    # Hold requests once the LR has completed, so that the younger miss's READ waits on the port
    def hold_after_lr():
        if "held" not in state and completed(harness, 1):
            state["held"] = harness.env.cycle
            l2.hold_requests = True

    # Give the SC its go while the READ waits, let the READ in after the SC has decided, and the WRITE 40 cycles
    # after the LSU has taken the first PROBE
    def steps():
        bus = harness.env.bus
        now = harness.env.cycle
        if "waits" not in state and bus.get("l2_req_valid_o"):
            request = L2_REQ.unpack(bus.get("l2_req_o"))
            if request.op == L2_READ and request.line == target and request.alias_bits == second_bits:
                state["waits"] = now
                harness.log.info("cycle %d: READ through the second alias waits on the port", now)
        sc = uop_of(harness, 2)
        if "open" not in state and sc is not None and sc.go_cycle is not None and now >= sc.go_cycle + 16:
            state["open"] = now
            l2.hold_requests = False
            harness.log.info("cycle %d: SC had its go at %d, requests open for the READ", now, sc.go_cycle)
        due = "probe" in state and now >= state["probe"] + 40
        if "read" in state and "release" not in state and (due or now >= state["read"] + 300):
            state["release"] = now
            l2.hold_requests = False
            harness.log.info("cycle %d: requests open for the SC's WRITE", now)

    l2.listeners.append(on_l2)
    harness.env.cycle_hooks += [hold_after_lr, steps]
    done = lambda: state["done"]
    rules = {1: lambda: completed(harness, 0), 3: lambda: "held" in state, 4: done, 5: done, 6: done, 7: done}
    harness.core.issue_filter = gated(rules)
    harness.core.go_filter = lambda core, uop: uop.seq != 2 or "waits" in state
    await run_atomics(dut, harness, name)

    # Judge the order from the L2 model's log
    start_cycle = state.get("open", 0)
    accepted = [entry[1] for entry in trace.events if entry[1] in ("read", "write", "amo") and entry[0] >= start_cycle]
    read = trace.first_cycle("read", target, alias=second_bits)
    writes = [entry[0] for entry in trace.of("write", target)]
    after = read or 0
    responses = [
        (entry[0], entry[1], entry[3]) for entry in trace.events if entry[1] in ("probe", "fill") and entry[2] == target and entry[0] >= after
    ]
    acks = [entry[0] for entry in trace.of("probe_ack", target) if entry[0] >= after]
    performed = trace.first_cycle("remote_write", target)
    harness.log.info(
        "%s: READ accepted at %s, WRITE of the line at %s, PROBEs and FILLs after the READ %s, acknowledgements at %s, "
        "remote write at %s, SC result %s",
        name, read, writes, responses, acks, performed, uop_of(harness, 2).value,
    )
    assert read is not None and writes, "the READ or the SC's WRITE never reached the L2"
    assert accepted[:2] == ["read", "write"], f"the L2 accepted {accepted[:2]} after the SC's go, not the READ and then the WRITE"
    shape = [(kind, alias) for _, kind, alias in responses[:3]]
    expected = [("probe", first_bits), ("fill", second_bits), ("probe", second_bits)]
    assert shape == expected, f"the READ was answered with {shape}, not the alias PROBE, the FILL and a second PROBE"
    write = writes[0]
    held = [cycle for cycle, kind, _ in responses if kind == "probe" and cycle < write]
    assert held, "no PROBE of the line reached the LSU before the SC's WRITE was accepted"
    assert acks[: len(held)] == [write] * len(held), (
        f"acknowledgements at {acks} for the {len(held)} PROBEs taken before the WRITE, all expected in cycle {write}"
    )
    assert len(acks) >= 2 and performed is not None and performed > write and performed >= acks[1], (
        f"the remote write was performed at {performed}, not after the WRITE at {write} and the acknowledgements {acks[:2]}"
    )


# Store buffering with fences against a slow drain


async def sb_fences_delayed_acks(dut, name, mode):
    """SB with fence rw,rw while the L2 takes few requests and holds WRITE_ACKs back."""
    rng = random.Random(seed_of(name))
    run = LitmusRun(rng, ["sb_fences"], 90)
    l2 = L2Config(latency=rng.choice((6, 20, 30)), request_ready=0.35, stall_start=0.01, stall_length=(20, 150))
    core = CoreConfig(dispatch_rate=0.8, issue_rate=0.6, commit_rate=0.8, check_values=False)
    harness = watch(make(dut, seed_of(name), run.program, core=core, l2=l2, watchdog=4000))
    for instance in run.instances:
        for loc, pa in instance.pas.items():
            harness.memory.write(pa, instance.sizes[loc], 0)

    # Hold every WRITE_ACK and let the held ones go together at random times
    held = {"since": None, "count": 0, "fences": 0}
    harness.l2.hold_response = lambda response: response.op == L2_WRITE_ACK

    def release():
        env = harness.env
        waiting = any(response.blocked for response in harness.l2.responses)
        if not waiting:
            held["since"] = None
            return
        held["since"] = held["since"] or env.cycle
        if rng.random() < 0.03 or env.cycle - held["since"] > 250:
            harness.l2.release_responses()
            held["since"] = None
            held["count"] += 1

    harness.env.cycle_hooks.append(release)

    # A FENCE with W before and R after completes only once every older store is acknowledged
    fences = []
    early = []

    def on_core(event, uop, detail):
        if event == "complete" and uop.kind == "fence" and uop.op.pred & 1 and uop.op.succ & 2:
            fences.append(uop)

    def check_fences():
        l2 = harness.l2
        held["fences"] += len(fences)
        for uop in fences:
            if harness.scoreboard.unwritten() or l2.stats["write_acks"] < l2.stats["writes"]:
                early.append(f"{uop.describe()} completed at cycle {harness.env.cycle} with an older store unacknowledged")
        fences.clear()

    harness.core.listeners.append(on_core)
    harness.env.cycle_hooks.append(check_fences)
    observer = Observer(harness, run)
    await start(dut, harness)
    await enter_mode(harness, mode)
    await until(harness, observer.done, 400000, "end of the litmus run")
    await drained(harness)
    failures = observer.unreadable + early + judge(harness, run, lambda instance: mode, name)
    harness.log.info(
        "%s: %s, WRITE_ACKs released in %d bursts, %d fences completed after every older WRITE_ACK",
        name,
        harness.summary(),
        held["count"],
        held["fences"] - len(early),
    )
    if held["fences"] < run.fences:
        raise AssertionError(f"only {held['fences']} of {run.fences} fences were seen completing")
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} forbidden outcomes: " + "; ".join(failures[:6]))


@cocotb.test()
async def sb_fences_delayed_acks_rvwmo(dut):
    await sb_fences_delayed_acks(dut, "sb_fences_delayed_acks_rvwmo", RVWMO)


@cocotb.test()
async def sb_fences_delayed_acks_tso(dut):
    await sb_fences_delayed_acks(dut, "sb_fences_delayed_acks_tso", TSO)


# Litmus shapes with AMOs, the hart running the thread with the AMO

AMO_SHAPES = {
    "mp_release": (litmus.mp_release(), 0),
    "mp_acquire": (litmus.mp_acquire(), 1),
    "sb_amo": (litmus.sb_amo(), 0),
    "sb_amo_aqrl": (litmus.sb_amo(aq=True, rl=True), 0),
    "amo_atomic": (litmus.amo_atomic(), 0),
}
AMO_VERDICTS = {name: litmus.Verdicts(test) for name, (test, _) in AMO_SHAPES.items()}


class AmoInstance:
    def __init__(self, number, shape, pas, sizes):
        self.number = number
        self.shape = shape
        self.test, self.role = AMO_SHAPES[shape]
        self.pas = pas
        self.sizes = sizes
        self.registers = {}
        self.seqs = {}
        self.first_seq = None
        self.delay = 0
        self.threads = []

    def describe(self):
        places = " ".join(f"{loc}={pa:#x}/{self.sizes[loc]}" for loc, pa in self.pas.items())
        return f"{self.test.name} #{self.number} ({places})"


async def amo_litmus(dut, name, mode, count=120, start_at="head", stream_name=None):
    """Run AMO litmus instances of the stream drawn for stream_name (name by default).

    The other threads start once the instance's first op reaches the head of
    the ROB (start_at="head"), or up to 300 cycles after it is dispatched
    (start_at="dispatch").
    """
    rng = random.Random(seed_of(stream_name or name))
    instances = []
    program = []
    owner = {}
    next_line = BASE + 0x10_0000
    for number in range(count):
        shape = rng.choice(sorted(AMO_SHAPES))
        test, role = AMO_SHAPES[shape]
        pas, sizes = {}, {}
        for loc in test.locations:
            next_line += 64 * rng.randint(1, 4)
            sizes[loc] = rng.choice((4, 8))
            pas[loc] = next_line + sizes[loc] * rng.randrange(64 // sizes[loc])
        instance = AmoInstance(number, shape, pas, sizes)
        instance.delay = rng.randint(0, rng.choice((10, 40, 120) if start_at == "head" else (20, 100, 300)))
        instances.append(instance)

    # Interleave the hart threads of four instances at a time
    for first in range(0, count, 4):
        queues = [[(instance, op) for op in instance.test.threads[instance.role]] for instance in instances[first : first + 4]]
        while any(queues):
            queue = rng.choice([q for q in queues if q])
            instance, op = queue.pop(0)
            seq = len(program)
            instance.first_seq = seq if instance.first_seq is None else instance.first_seq
            owner[seq] = instance
            size = instance.sizes.get(op.loc, 8)
            pa = instance.pas.get(op.loc, 0)
            if op.kind == litmus.READ:
                program.append(MemOp(LOAD, pa, size, is_unsigned=True))
                instance.seqs[seq] = (op.reg, op.loc)
            elif op.kind == litmus.WRITE:
                program.append(MemOp(STORE, pa, size, pattern(op.value, size)))
            elif op.kind == litmus.AMO:
                program.append(MemOp(AMO, pa, size, pattern(op.value, size), amo_op=AMO_SWAP, aq=op.aq, rl=op.rl))
                instance.seqs[seq] = (op.reg, op.loc)
            else:
                program.append(fence(op.pred, op.succ))
    l2 = L2Config(latency=rng.choice((6, 20, 30)), fill_jitter=rng.randint(0, 8), request_ready=rng.uniform(0.5, 0.95))
    core = CoreConfig(dispatch_rate=0.7, issue_rate=0.6, commit_rate=0.7, check_values=False, go_delay=(0, 8))
    harness = watch(make(dut, seed_of(stream_name or name), program, core=core, l2=l2, watchdog=4000))
    for instance in instances:
        for loc, pa in instance.pas.items():
            harness.memory.write(pa, instance.sizes[loc], 0)
    remodel(harness, program)

    # Start the other threads a while after the instance's first op reaches the head of the ROB
    waiting = list(instances)
    started = {}

    def tick():
        env = harness.env
        if env.in_reset:
            return
        core = harness.core
        head = core.window[0].seq if core.window else None
        for instance in list(waiting):
            if start_at == "head" and instance.first_seq >= core.retired and head != instance.first_seq:
                continue
            uop = uop_of(harness, instance.first_seq)
            dispatched = instance.first_seq < core.retired or (uop is not None and uop.state != PENDING)
            if start_at == "dispatch" and not dispatched:
                continue
            started.setdefault(instance.number, env.cycle)
            if env.cycle < started[instance.number] + instance.delay:
                continue
            waiting.remove(instance)
            for thread in range(len(instance.test.threads)):
                if thread == instance.role:
                    continue
                steps = []
                for op in instance.test.threads[thread]:
                    size = instance.sizes.get(op.loc, 8)
                    if op.kind == litmus.WRITE:
                        steps.append(RemoteStep("W", instance.pas[op.loc], size, pattern(op.value, size)))
                    elif op.kind == litmus.READ:
                        steps.append(RemoteStep("R", instance.pas[op.loc], size, name=op.reg))
                if steps:
                    instance.threads.append(harness.l2.add_thread(RemoteThread(steps, env.cycle)))

    def on_core(event, uop, detail):
        if event != "commit" or uop.seq not in owner:
            return
        instance = owner[uop.seq]
        if uop.seq not in instance.seqs:
            return
        reg, loc = instance.seqs[uop.seq]
        size = instance.sizes[loc]
        raw = (uop.value if uop.is_atomic else uop.data) & ((1 << (8 * size)) - 1)
        value = decode(raw, size)
        instance.registers[reg] = -1 if value is None else value

    harness.env.cycle_hooks.append(tick)
    harness.core.listeners.append(on_core)

    # Put TSO in force before the first dispatch, so that the switch waits for no AMO
    harness.core.enabled = mode != TSO
    await start(dut, harness)
    await enter_mode(harness, mode)
    harness.core.enabled = True
    try:
        await until(harness, lambda: not waiting and harness.core.done() and not harness.l2.threads, 400000, "end of the litmus run")
    except AssertionError:
        dump_head(harness)
        raise
    await drained(harness)

    # Judge every instance against the model
    histogram = collections.defaultdict(collections.Counter)
    failures = []
    for instance in instances:
        registers = dict(instance.registers)
        for thread in instance.threads:
            for reg, raw in thread.values.items():
                loc = next(op.loc for t in instance.test.threads for op in t if op.kind == litmus.READ and op.reg == reg)
                value = decode(raw, instance.sizes[loc])
                registers[reg] = -1 if value is None else value
        finals = {}
        for loc in instance.test.finals:
            value = decode(harness.memory.read(instance.pas[loc], instance.sizes[loc]), instance.sizes[loc])
            finals[loc] = -1 if value is None else value
        outcome = instance.test.outcome(registers, finals)
        histogram[instance.shape][outcome] += 1
        coverage.sample_amo_litmus(instance.test, mode, outcome)
        verdict = AMO_VERDICTS[instance.shape].check(outcome, mode)
        if verdict is not None:
            failures.append(f"{instance.describe()} under {mode.upper()}: {outcome} is {verdict}")
    for shape, counts in sorted(histogram.items()):
        harness.log.info("%s: %s, %s, %d runs", name, AMO_SHAPES[shape][0].name, mode.upper(), sum(counts.values()))
        allowed = AMO_VERDICTS[shape].allowed[mode]
        for outcome, number in sorted(counts.items()):
            mark = "" if outcome in allowed else "   FORBIDDEN"
            harness.log.info("    %-48s %5d%s", " ".join(f"{k}={v}" for k, v in outcome), number, mark)
    harness.log.info("%s: %s", name, harness.summary())
    coverage.export(name)
    if failures:
        raise AssertionError(f"{len(failures)} forbidden outcomes: " + "; ".join(failures[:6]))


@cocotb.test()
async def amo_litmus_rvwmo(dut):
    await amo_litmus(dut, "amo_litmus_rvwmo", RVWMO)


@cocotb.test()
async def amo_litmus_tso(dut):
    await amo_litmus(dut, "amo_litmus_tso", TSO)


@cocotb.test()
async def amo_litmus_early_rvwmo(dut):
    await amo_litmus(dut, "amo_litmus_early_rvwmo", RVWMO, start_at="dispatch", stream_name="amo_litmus_rvwmo")


# Store and younger load to the same bytes in one cycle on two slices


@cocotb.test()
async def store_load_race(dut):
    """A store predicted not to forward and a younger load of its bytes reach E3 together on different slices."""
    name = "store_load_race"
    rng = random.Random(seed_of(name))
    rounds = []
    program = []
    lines = [streams.DATA_BASE + 0x7_0000 + 64 * index for index in range(64)]
    for line in lines:
        program.append(MemOp(LOAD, line, 8))
    for index in range(160):
        line = rng.choice(lines)
        size = rng.choice((1, 2, 4, 8))
        va = line + size * rng.randrange(64 // size)
        store = len(program)
        program.append(word_op(rng, STORE, va, size))
        load_size = rng.choice([s for s in (1, 2, 4, 8) if s <= size])
        program.append(MemOp(LOAD, va + load_size * rng.randrange(size // load_size), load_size, is_unsigned=rng.random() < 0.5))
        skew = rng.choice((0, 0, 0, 0, 0, 0, -1, 1, -2, 2))
        rounds.append((store, store + 1, skew))
    core = CoreConfig(issue_rate=1.0, mispredict=0.0, dispatch_rate=0.9, commit_rate=0.8)
    harness = watch(make(dut, seed_of(name), program, core=core))
    plan = {store: (load, skew) for store, load, skew in rounds}
    load_of = {load: (store, skew) for store, load, skew in rounds}
    warm = len(lines)
    timing = {}

    def port_filter(core, uop, port):
        # Send each store of a round to a port other than its bank's, with nfs set. A store with nfs set is never
        # pair-issued in variant B.
        if uop.seq in plan:
            uop.nfs = True
            uop.pair = False
            uop.pred_bank = port
            return rng.choice([p for p in range(4) if p != port])
        return port

    def issue_filter(core, uop):
        # Pair each store and its load at a target cycle, set once both are dispatched
        if uop.seq is None or uop.seq < warm:
            return True
        if core.retired < warm:
            return False
        now = core.env.cycle
        if uop.seq in plan:
            key = (uop.seq, uop.dispatch_cycle)
            if key not in timing:
                load = uop_of(harness, plan[uop.seq][0])
                if load is None or load.state == PENDING or now - load.dispatch_cycle < 2:
                    return False
                timing[key] = now + 2 + max(0, -plan[uop.seq][1])
            return now >= timing[key]
        if uop.seq in load_of:
            store_seq, skew = load_of[uop.seq]
            store = uop_of(harness, store_seq)
            if store is None or store.state == PENDING:
                return store is None
            key = (store_seq, store.dispatch_cycle)
            return key in timing and now >= timing[key] + skew
        return True

    harness.core.port_filter = port_filter
    harness.core.issue_filter = issue_filter
    same_cycle = []
    redispatched = set()

    def on_core(event, uop, detail):
        if event == "redispatch" and uop.seq in load_of:
            redispatched.add(uop.seq)
        if event == "commit" and uop.seq in load_of:
            store = uop_of(harness, load_of[uop.seq][0])
            first_load = uop.issues[0][0] if uop.issues else None
            first_store = store.issues[0][0] if store is not None and store.issues else None
            if first_load is not None and first_load == first_store:
                same_cycle.append(uop.seq)

    harness.core.listeners.append(on_core)
    await run_atomics(dut, harness, name)
    caught = len(set(same_cycle) & redispatched)
    harness.log.info(
        "%s: %d of %d store and load pairs issued in the same cycle on different ports, %d of those loads redispatched, "
        "the others returned the store's value",
        name,
        len(same_cycle),
        len(rounds),
        caught,
    )
    if len(same_cycle) < len(rounds) // 5:
        raise AssertionError(f"only {len(same_cycle)} pairs issued in the same cycle, {len(rounds) // 5} needed")


# Load-to-use latency with SSBD off and on


@cocotb.test()
async def ssbd_latency(dut):
    """Isolated loads of cached lines, then loads behind a store with no address yet, with SSBD off and on."""
    name = "ssbd_latency"
    rng = random.Random(seed_of(name))
    lines = [streams.DATA_BASE + 0x7_8000 + 64 * index for index in range(32)]
    warm = [MemOp(LOAD, line, 8) for line in lines]
    core = CoreConfig(dispatch_rate=1.0, issue_rate=1.0, mispredict=0.0, commit_rate=1.0)
    harness = watch(make(dut, seed_of(name), warm, core=core))
    await start(dut, harness)
    await until(harness, harness.core.done, 20000, "warm-up loads")
    results = []
    for ssbd in (False, True):
        await register(harness, MODE_ADDRESS, MODE_SSBD if ssbd else 0)
        for _ in range(200):
            status = await register(harness, STATUS)
            if bool(status.rdata & STATUS_SSBD) == ssbd:
                break
        else:
            raise AssertionError(f"STATUS does not show SSBD {'on' if ssbd else 'off'}")
        for kind in ("isolated", "behind_unknown_store"):
            program = []
            for _ in range(48):
                if kind == "behind_unknown_store":
                    program.append(word_op(rng, STORE, streams.DATA_BASE + 0x7_C000 + 8 * rng.randrange(256), 8))
                program.append(MemOp(LOAD, rng.choice(lines) + 8 * rng.randrange(8), 8))
            await drained(harness)
            phase = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(**vars(core)))

            # Keep one load in flight, and issue the store before a load 10 cycles after the load
            def issue_filter(core, uop):
                index = core.index_of(uop)
                if uop.op.kind == STORE:
                    load = core.window[index + 1] if index + 1 < len(core.window) else None
                    return load is not None and load.issue_cycle is not None and core.env.cycle - load.issue_cycle >= 10
                return all(each.op.kind == STORE for each in core.window[:index])

            phase.issue_filter = issue_filter
            await until(harness, phase.done, 40000, f"{kind} loads with SSBD {'on' if ssbd else 'off'}")
            latencies = [uop.first_data_cycle - uop.issues[-1][0] for uop in phase.retired_loads.values()]
            counts = collections.Counter(latencies)
            results.append((ssbd, kind, latencies))
            harness.log.info(
                "%s: SSBD %s, %s: load-to-use %s cycles (min %d, max %d, mean %.2f)",
                name,
                "on" if ssbd else "off",
                kind.replace("_", " "),
                dict(sorted(counts.items())),
                min(latencies),
                max(latencies),
                sum(latencies) / len(latencies),
            )
    await drained(harness)
    harness.check_memory()
    finish(harness, name)

    # An isolated hit keeps the cycle-4 slot under SSBD, and a load behind a store without an address does not
    late = [latency for ssbd, kind, latencies in results if kind == "isolated" for latency in latencies if latency != 4]
    if late:
        raise AssertionError(f"{len(late)} isolated hits did not return in cycle 4 (latencies {sorted(set(late))})")
    held = [latencies for ssbd, kind, latencies in results if ssbd and kind == "behind_unknown_store"][0]
    if min(held) <= 4:
        raise AssertionError("a load behind a store with no address returned in cycle 4 with SSBD on")


@cocotb.test()
async def amo_go_pending_flush(dut):
    """A flush removes the head AMO while its go is pending and the AMO has not started.

    Each AMO is the first access to its page, so it misses the DTLB after its
    go and the unit asks for a redispatch that names it. The flush that
    answers removes its record with the go still held. The AMO is dispatched
    again with the same record id and issued, and its second go comes at
    least 30 cycles after that issue, so an AMO request or a completion
    before that go shows a go that outlived its record.
    """
    name = "amo_go_pending_flush"
    rng = random.Random(seed_of(name))
    rounds = 24
    tables = PageTables()
    program = []
    lines = {}
    go_first = {}
    for index in range(rounds):
        page = 0x0010_0000 + 0x1000 * index
        physical = streams.DATA_BASE + 0xC0_0000 + 0x1000 * index
        tables.map(1, page, physical, PAGE_4K, FLAGS)
        offset = 64 * rng.randrange(64) + 8 * rng.randrange(8)
        amo = len(program)
        program.append(word_op(rng, AMO, page + offset, 8, amo_op=rng.choice((AMO_ADD, AMO_SWAP))))
        program.append(MemOp(LOAD, page + offset, 8))
        lines[amo] = (physical + offset) // 64
        go_first[amo] = index % 2 == 0
    harness = watch(
        make(
            dut,
            seed_of(name),
            program,
            xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
            tables=tables,
            core=CoreConfig(mispredict=0.0),
        )
    )
    by_line = {line: seq for seq, line in lines.items()}
    delays = {seq: rng.randint(0, 3) for seq in lines}
    reached = set()
    sent = set()

    # Keep each load off its page until its AMO completes, so that no walk fills the DTLB first.
    # Issue the AMO at the head, after its go or before it by round, and hold the second go 30
    # cycles past the new issue.
    def issue_filter(core, uop):
        if uop.seq is None:
            return True
        if uop.seq - 1 in lines:
            return completed(harness, uop.seq - 1)
        if uop.seq not in lines or uop.redispatches:
            return True
        if not go_first[uop.seq]:
            return uop is core.window[0]
        return uop.go_cycle is not None and core.env.cycle >= uop.go_cycle + delays[uop.seq]

    def go_filter(core, uop):
        if uop.seq not in lines:
            return True
        if uop.redispatches:
            return uop.issue_cycle is not None and core.env.cycle >= uop.issue_cycle + 30
        if go_first[uop.seq]:
            return True
        return uop.issue_cycle is not None and core.env.cycle >= uop.issue_cycle + delays[uop.seq]

    # Count the flushes that remove an AMO with its go held and no AMO request sent
    def on_core(event, uop, detail):
        if event == "flush" and detail == "redispatch" and uop.seq in lines:
            if uop.go_cycle is not None and uop.state != COMPLETED and uop.seq not in sent:
                reached.add(uop.seq)
                harness.log.info("cycle %d: flush removes %s, go since cycle %d", harness.env.cycle, uop.describe(), uop.go_cycle)

    # An AMO request needs the go of the current dispatch
    def on_l2(event, *args):
        if event != "amo" or args[0] not in by_line:
            return
        seq = by_line[args[0]]
        uop = uop_of(harness, seq)
        sent.add(seq)
        if uop is None or uop.go_cycle is None:
            harness.env.error(f"cycle {harness.env.cycle}: AMO request for line {args[0]:#x} before the go of its dispatch")

    harness.core.issue_filter = issue_filter
    harness.core.go_filter = go_filter
    harness.core.listeners.append(on_core)
    harness.l2.listeners.append(on_l2)
    await run_atomics(dut, harness, name)
    redispatched = sum(1 for seq in lines if uop_of(harness, seq) is not None and uop_of(harness, seq).redispatches)
    harness.log.info("%s: %d of %d AMOs flushed with their go pending, %d redispatched", name, len(reached), rounds, redispatched)
    assert len(reached) >= rounds // 2, f"only {len(reached)} AMOs were flushed with their go pending, {rounds // 2} needed"


# Walks that end in a fault for LR, SC and AMO

# Cycles from reaching the ROB head to the completion of an LR, SC or AMO whose walk faults, and
# cycles from its issue to its go when it is issued first, which cover a walk of the slowest walker
WALK_FAULT_BOUND = 300
WALK_FAULT_GO_HOLD = 80
WALK_FAULT_CAUSES = {
    ("lr", "page"): CAUSE_LOAD_PAGE,
    ("lr", "access"): CAUSE_LOAD_ACCESS,
    ("sc", "page"): CAUSE_STORE_PAGE,
    ("sc", "access"): CAUSE_STORE_ACCESS,
    ("amo", "page"): CAUSE_STORE_PAGE,
    ("amo", "access"): CAUSE_STORE_ACCESS,
}


async def walk_fault_rounds(dut, name, kinds, rounds=24):
    """Rounds of an LR, SC or AMO under Sv48 whose walk returns page_fault or access_fault.

    Each faulting page has a 2 MiB region of its own, so a poisoned level-1
    table entry touches no other page. A page fault comes from an invalid
    leaf or a leaf with W and not R, an access fault from a table read that
    the walker fails. Each µop is issued at the ROB head, after its go in
    half of the rounds of each kind and fault, and before it in the others,
    where the go is held WALK_FAULT_GO_HOLD cycles past the issue. A load of
    a warm page follows it. Every such µop must complete with the model's
    cause and tval within WALK_FAULT_BOUND cycles of reaching the head, and
    before its go when it was issued first. No redispatch request may name
    it, and no AMO request or WRITE may leave for it.
    """
    rng = random.Random(seed_of(name))
    tables = PageTables()
    warm_page = 0x0020_0000
    warm_physical = streams.DATA_BASE + 0xD0_0000
    tables.map(1, warm_page, warm_physical, PAGE_4K, FLAGS)
    program = [MemOp(LOAD, warm_page, 8)]
    faulting = {}
    go_first = {}
    for index in range(rounds):
        kind = kinds[index % len(kinds)]
        fault = ("page", "access")[index // (2 * len(kinds)) % 2]
        page = 0x4000_0000 + 0x20_0000 * index
        tables.map(1, page, streams.DATA_BASE + 0xD1_0000 + 0x1000 * index, PAGE_4K, FLAGS)
        if fault == "access":
            tables.poison(1, page, rng.choice((0, 1)))
        else:
            tables.set_raw(1, page, 0, rng.choice((0, PTE_W | PTE_V)))
        size = rng.choice((4, 8))
        va = page + size * rng.randrange(0x1000 // size)
        seq = len(program)
        program.append(word_op(rng, {"lr": LR, "sc": SC, "amo": AMO}[kind], va, size, amo_op=rng.randrange(9),
                               aq=rng.random() < 0.3, rl=rng.random() < 0.3))
        program.append(MemOp(LOAD, warm_page + 8 * rng.randrange(512), 8))
        faulting[seq] = (kind, fault)
        go_first[seq] = index // len(kinds) % 2 == 0
    harness = watch(
        make(
            dut,
            seed_of(name),
            program,
            xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
            tables=tables,
            walker=WalkerConfig(delay=(10, 30)),
            core=CoreConfig(mispredict=0.0),
        )
    )
    for seq, (kind, fault) in faulting.items():
        expected = harness.outcomes[seq]
        want = WALK_FAULT_CAUSES[(kind, fault)]
        assert expected.cause == want and expected.tvals == (program[seq].va,), (
            f"the model gives {program[seq]} cause {expected.cause}, {want} expected"
        )
    core = harness.core
    head_since = {}
    named = collections.Counter()
    sent = []

    # Issue each faulting µop at the head, before or after its go, and hold the load behind it until it is done
    def issue_filter(core, uop):
        if uop.seq is None:
            return True
        if uop.seq - 1 in faulting:
            return uop.seq - 1 < core.retired or completed(harness, uop.seq - 1)
        if uop.seq not in faulting:
            return True
        if not go_first[uop.seq]:
            return uop is core.window[0]
        return uop.go_cycle is not None

    def go_filter(core, uop):
        if uop.seq not in faulting or go_first[uop.seq]:
            return True
        return uop.issue_cycle is not None and core.env.cycle >= uop.issue_cycle + WALK_FAULT_GO_HOLD

    # Name the µop in any request offered, and bound its time at the head
    def hook():
        env = harness.env
        if env.in_reset:
            return
        bus = env.bus
        if bus.get("redispatch_valid_o"):
            request = REDISPATCH.unpack(bus.get("redispatch_o"))
            uop = core.find_rob(request.rob_id)
            if uop is not None and uop.seq in faulting and uop.state != COMPLETED:
                if not named[uop.seq]:
                    kind, fault = faulting[uop.seq]
                    env.soft_error(
                        f"redispatch request names {uop.describe()}, whose walk returned {fault}_fault; "
                        f"it must complete with cause {WALK_FAULT_CAUSES[(kind, fault)]}"
                    )
                named[uop.seq] += 1
        head = core.window[0] if core.window else None
        if head is None or head.seq not in faulting:
            return
        since = head_since.setdefault(head.seq, env.cycle)
        if head.state != COMPLETED and env.cycle - since > WALK_FAULT_BOUND:
            kind, fault = faulting[head.seq]
            env.error(
                f"{head.describe()}, whose walk returned {fault}_fault, has not completed {WALK_FAULT_BOUND} cycles "
                f"after reaching the head ({head.redispatches} redispatches taken, {named[head.seq]} cycles named "
                f"in a request) [{' '.join(str(e) for e in head.history[-6:])}]"
            )

    def on_l2(event, *args):
        if event in ("amo", "write"):
            sent.append((harness.env.cycle, event, args[0]))

    # A µop issued before its go must complete before the go, which is held for WALK_FAULT_GO_HOLD cycles
    early = []

    def on_core(event, uop, detail):
        if event != "complete" or uop.seq not in faulting:
            return
        if uop.go_cycle is None:
            early.append(uop.seq)
        elif not go_first[uop.seq]:
            harness.env.soft_error(
                f"{uop.describe()}, issued in cycle {uop.issue_cycle}, completed in cycle {uop.complete_cycle} "
                f"after its go in cycle {uop.go_cycle}, not without waiting for it"
            )

    core.issue_filter = issue_filter
    core.go_filter = go_filter
    harness.env.cycle_hooks.append(hook)
    harness.l2.listeners.append(on_l2)
    core.listeners.append(on_core)
    harness.log.info("%s: %d rounds, %s", name, rounds,
                     dict(collections.Counter(f"{kind} {fault}_fault" for kind, fault in faulting.values())))
    await run_atomics(dut, harness, name)
    causes = collections.Counter(core.trap_causes)
    harness.log.info("%s: %d traps, causes %s, %d completed before a go, %d walks", name, core.stats["traps"],
                     dict(causes), len(early), len(harness.walker.walks))
    assert core.stats["traps"] == len(faulting), f"{core.stats['traps']} traps, {len(faulting)} expected"
    assert not sent, f"{len(sent)} AMO requests or WRITEs left, first {sent[0]}"


@cocotb.test()
async def amo_walk_fault(dut):
    """AMOs of both sizes whose walk returns page_fault or access_fault complete with cause 15 or 7."""
    await walk_fault_rounds(dut, "amo_walk_fault", ("amo",))


@cocotb.test()
async def lr_sc_walk_fault(dut):
    """LRs and SCs whose walk returns page_fault or access_fault complete with causes 13 and 5, or 15 and 7."""
    await walk_fault_rounds(dut, "lr_sc_walk_fault", ("lr", "sc"))


# Probe and SC searches of the LQ under L2 back-pressure

MUST = "must"
MAY = "may"
NEVER = "never"
HELD = float("inf")

# Lines from SEARCH_BASE on, each in a set of its own in both variants
SEARCH_BASE = BASE + 0x20_0000
SEARCH_LINES = 128

# The word of a line that only another agent writes
REMOTE_WORD = 7


def search_line(index):
    return SEARCH_BASE + LINE_BYTES * index


def all_of(statuses):
    """Three-valued AND."""
    statuses = list(statuses)
    if NEVER in statuses:
        return NEVER
    return MUST if all(status == MUST for status in statuses) else MAY


def any_of(statuses):
    """Three-valued OR."""
    statuses = list(statuses)
    if MUST in statuses:
        return MUST
    return NEVER if all(status == NEVER for status in statuses) else MAY


def in_every(statuses):
    """The status of a search whose judge cycle lies somewhere in a window."""
    statuses = list(statuses)
    for status in (MUST, NEVER):
        if all(each == status for each in statuses):
            return status
    return MAY


@dataclass
class LoadEpoch:
    """One dispatch of an LQ operation as the ports showed it."""

    seq: int
    kind: str
    line: int
    dispatch: int
    issue: int | None = None
    returns: list = field(default_factory=list)
    complete: int | None = None
    commit: int | None = None
    end: int | None = None
    flushed_by: int | None = None
    named: list = field(default_factory=list)

    def describe(self):
        return f"{self.kind} #{self.seq} of line {self.line:#x} dispatched in cycle {self.dispatch}"

    def performed_by(self, cycle):
        return any(at <= cycle and not cancel for at, cancel in self.returns)

    def presence(self, cycle):
        """Whether the LQ holds the entry in a cycle; MAY one cycle either side of a dispatch, flush or retirement."""
        gone = [each for each in (self.end, self.commit) if each is not None]
        if self.dispatch >= cycle + 1 or any(each <= cycle - 2 for each in gone):
            return NEVER
        if self.dispatch <= cycle - 2 and all(each >= cycle + 1 for each in gone):
            return MUST
        return MAY

    def openness(self, judge):
        """Whether a part is open in the judge cycle: closed once the check passed by judge - 1.

        The check comes two cycles after the return, so a load with no return
        by judge - 3 is open, and one that completed by judge - 1 is closed.
        """
        done = [each for each in (self.complete, self.commit) if each is not None]
        if any(each <= judge - 1 for each in done):
            return NEVER
        if not any(at <= judge - 3 and not cancel for at, cancel in self.returns):
            return MUST
        return MAY

    def relevance(self, line, judge):
        """Whether an open part counts for a probe of line under RVWMO: its line, or a line not yet known."""
        if self.line == line or self.issue is None or self.issue >= judge - 1:
            return MUST
        reached = any(at == self.issue + 4 for at, _ in self.returns)
        if self.issue <= judge - 5 and (reached or self.issue <= judge - 30):
            return NEVER
        return MAY


@dataclass
class Search:
    """A search of the LQ for loads of line, judged in one cycle of first to last."""

    kind: str
    line: int
    first: int
    last: int
    sc_seq: int | None = None
    timed: bool = True
    holds: tuple = ()

    def describe(self):
        when = f"cycle {self.first}" if self.first == self.last else f"cycles {self.first} to {self.last}"
        return f"{self.kind} search of line {self.line:#x} judged in {when}"


class SearchWatch(Component):
    """Returns, redispatch requests, probes and WRITEs of one round, judged by the squash rules.

    It samples ahead of the core model, so it sees each flush in its own cycle
    and leaves out the outputs that the flush makes void.
    """

    def __init__(self, harness):
        super().__init__(harness.env)
        self.harness = harness
        harness.env.components.insert(0, self)
        harness.core.listeners.append(self.on_core)
        harness.l2.listeners.append(self.on_l2)
        self.begin()

    def begin(self):
        self.current = {}
        self.epochs = []
        self.cycles = {}
        self.strays = []
        self.taken = collections.deque()
        self.probes = []
        self.writes = []
        self.active = True

    def sample(self):
        env = self.env
        if env.in_reset or not self.active:
            return
        core = self.harness.core
        bus = self.bus
        now = env.cycle

        # Open an epoch for each dispatch of an LQ operation
        for uop in core.window:
            if uop.state == PENDING or not uop.is_lq or uop.seq is None:
                continue
            epoch = self.current.get(id(uop))
            if epoch is None or epoch.dispatch != uop.dispatch_cycle:
                epoch = LoadEpoch(uop.seq, uop.kind, uop.op.va // LINE_BYTES, uop.dispatch_cycle)
                self.current[id(uop)] = epoch
                self.epochs.append(epoch)
        removed = set()
        if core.flush_now is not None and core.flush_index is not None:
            removed = {id(uop) for uop in core.window[core.flush_index :]}

        # Record the returns
        valid = bus.get("load_data_valid_o")
        if valid:
            words = unpack_array(bus.get("load_data_o"), LOAD_DATA.width, SLICES)
            for slice_index in range(SLICES):
                if not (valid >> slice_index) & 1:
                    continue
                data = LOAD_DATA.unpack(words[slice_index])
                uop = core.find_load(data.lq_id)
                if uop is not None and id(uop) not in removed and id(uop) in self.current:
                    self.current[id(uop)].returns.append((now, bool(data.cancel)))

        # Record the request and whether the core owes a flush
        owed = any(entry[2] == "redispatch" for entry in core.pending_flushes)
        owed = owed or (core.flush_now is not None and core.flush_now[2] == "redispatch")
        shown = bool(bus.get("redispatch_valid_o"))
        self.cycles[now] = (shown, owed)
        if not shown:
            return
        request = REDISPATCH.unpack(bus.get("redispatch_o"))
        uop = core.find_rob(request.rob_id)
        if uop is not None and id(uop) in removed:
            return
        epoch = self.current.get(id(uop)) if uop is not None else None
        if epoch is None:
            self.strays.append(f"cycle {now}: redispatch request names rob id {request.rob_id}, no dispatched load")
            return
        epoch.named.append((now, request.skip_stb1))

    def on_core(self, event, uop, detail):
        if not self.active:
            return
        now = self.env.cycle
        epoch = self.current.get(id(uop))
        if event == "issue" and epoch is not None:
            epoch.issue = now
        elif event == "complete" and epoch is not None:
            epoch.complete = now
        elif event == "commit" and epoch is not None:
            epoch.commit = now
        elif event == "flush":
            core = self.harness.core
            index = core.index_of(uop)
            for each in core.window[index or 0 :]:
                removed = self.current.get(id(each))
                if each.state != PENDING and removed is not None and removed.end is None:
                    removed.end = now
                    removed.flushed_by = uop.seq

    def on_l2(self, event, *args):
        if not self.active:
            return
        now = self.env.cycle
        if event == "probe":
            self.taken.append((now, args[0]))
        elif event == "probe_ack" and self.taken:
            taken, line = self.taken.popleft()
            self.probes.append((line, taken, now))
        elif event == "write":
            self.writes.append((now, args[0]))

    # Rules
    def status_at(self, search, load, judge):
        """MUST, MAY or NEVER: the search judged in cycle judge squashes the load."""
        if load.line != search.line or load.kind != "load":
            return NEVER
        performed = MUST if load.performed_by(judge - 1) else NEVER
        retired = NEVER if load.commit is not None and load.commit <= judge + 1 else MUST
        candidate = all_of((load.presence(judge), performed, retired))
        if search.kind == "sc":
            return all_of((candidate, MUST if load.seq > search.sc_seq else NEVER))
        older = [each for each in self.epochs if each.seq < load.seq]
        reasons = [all_of((each.presence(judge), each.openness(judge), each.relevance(search.line, judge))) for each in older]

        # Count an older acquire until it completes, and leave the cycle of its completion open
        for seq, complete in search.holds:
            if seq < load.seq:
                reasons.append(MUST if complete is None or complete >= judge + 1 else NEVER if complete <= judge - 1 else MAY)
        return all_of((candidate, any_of(reasons)))

    def status(self, search, load):
        return in_every(self.status_at(search, load, judge) for judge in range(search.first, search.last + 1))

    def judge(self, searches, label):
        """Failures of the round: loads named without a rule, and squashes that never showed."""
        self.active = False
        failures = list(self.strays)
        table = {id(load): [self.status(search, load) for search in searches] for load in self.epochs}
        for load in self.epochs:
            statuses = table[id(load)]
            for cycle, skip in load.named:
                if skip:
                    failures.append(f"{label}: cycle {cycle}: request with skip_stb1 set names {load.describe()}")
                    break
                causes = [search for search, status in zip(searches, statuses) if status != NEVER and cycle >= search.first + 2]
                if not causes:
                    failures.append(
                        f"{label}: cycle {cycle}: request names {load.describe()}, returns {load.returns}, which no search "
                        f"squashes by then ({'; '.join(search.describe() for search in searches) or 'no search'})"
                    )
                    break
        counts = collections.Counter()
        for position, search in enumerate(searches):
            squashed = [load for load in self.epochs if table[id(load)][position] == MUST]
            counts["may"] += sum(1 for load in self.epochs if table[id(load)][position] == MAY)
            if not squashed:
                continue
            oldest = min(squashed, key=lambda load: load.seq)
            named = [cycle for cycle, _ in oldest.named if cycle >= search.first + 2]
            removed = oldest.end is not None and oldest.flushed_by is not None
            removed = removed and (oldest.flushed_by < oldest.seq or oldest.flushed_by == oldest.seq and oldest.named)
            if named:
                counts["named"] += 1
            elif removed:
                counts["removed"] += 1
            else:
                failures.append(
                    f"{label}: the {search.describe()} squashes {oldest.describe()} (returns {oldest.returns}), "
                    f"but no request named it and no older flush removed it"
                )
                continue

            # From a + 1 the request must be up unless the core owes a flush
            check = search.last + 2
            present = oldest.end is None or oldest.end >= check
            shown, owed = self.cycles.get(check, (False, False))
            if search.timed and present and not owed and not shown:
                failures.append(
                    f"{label}: the {search.describe()} squashes {oldest.describe()}, but no request is up in cycle {check}"
                )
        return failures, counts

    def squashed(self, search):
        return sorted(load.seq for load in self.epochs if self.status(search, load) == MUST)


ROUND_CORE = dict(
    mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, redispatch_ready=1.0, group_sizes=(4,), go_delay=(0, 0)
)


def planned(plan):
    """Issue filter: a µop with a planned cycle issues from that cycle on, the others at once."""

    def allow(core, uop):
        rule = plan.get(uop.seq)
        if rule is None:
            return True
        if callable(rule):
            return rule()
        return core.env.cycle >= rule

    return allow


async def warm_lines(harness, lines):
    """Load every line once in a phase of its own and wait until the drain is empty."""
    program = [MemOp(LOAD, line, 8) for line in lines]
    phase = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(**ROUND_CORE))
    await until(harness, phase.done, 20000, "warm-up loads")
    await drained(harness)


def round_phase(harness, program, **options):
    for op in program:
        assert op.kind in (LOAD, LR, SC) and not op.aq and not op.rl, "a search round holds no fence, AMO or acquire"
    return harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(**dict(ROUND_CORE, **options)))


def remote_word(harness, line, rng):
    """Another agent writes the remote word of a line; its PROBE is queued at once."""
    pa = line + 8 * REMOTE_WORD
    values = value_bytes(pa, 8, rng.getrandbits(64))
    for address, value in values.items():
        harness.model.remote_write(address, value)
    return harness.l2.remote_write(values)


def offered_write(harness, line):
    """The L2 request port offers a WRITE of line."""
    bus = harness.env.bus
    if not bus.get("l2_req_valid_o"):
        return False
    request = L2_REQ.unpack(bus.get("l2_req_o"))
    return request.op == L2_WRITE and request.line == line // LINE_BYTES


async def settle_round(harness, phase, what, hook=None):
    """Run a round to its end and check memory, with hook called every cycle until then."""
    if hook:
        harness.env.cycle_hooks.append(hook)
    try:
        try:
            await until(harness, phase.done, 20000, what)
        except AssertionError:
            dump_head(harness)
            raise
        await drained(harness)
        harness.check_memory()
    finally:
        if hook:
            harness.env.cycle_hooks.remove(hook)


async def start_rounds(dut, name):
    """A harness with no program yet, out of reset with RVWMO in force."""
    harness = watch(make(dut, seed_of(name), [], l2=L2Config(latency=8, request_ready=1.0)))
    await start(dut, harness)
    await enter_mode(harness, RVWMO)
    return harness, SearchWatch(harness)


@cocotb.test()
async def sc_write_backpressure(dut):
    """A successful SC whose WRITE the L2 holds for 0 to 10 cycles while younger loads perform.

    Each round has an LR and SC of line X, loads of three other lines and four
    loads of other words of X, which issue in reverse program order around
    the cycle W in which the L2 accepts the WRITE. The SC searches the LQ in
    cycle W or W + 1, so a load of X whose return came by W - 1 must be
    squashed, one whose return came in W may be, and a later one or a load of
    another line must not be. The oldest load that must be squashed must be
    named in a redispatch request from W + 2, unless the flush of an older one
    removes it, no other load may be named, and the request must be up in
    cycle W + 3. Loads of X must return in W - 1 and in W + 1 in at least a
    third of the rounds each, and the WRITE must be accepted exactly the held
    number of cycles after its offer.
    """
    name = "sc_write_backpressure"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    l2 = harness.l2
    rounds = 22
    holds = [index % 11 for index in range(rounds)]
    rng.shuffle(holds)
    delay = 3
    failures = []
    edges = collections.Counter()
    for index, hold in enumerate(holds):
        x, *others = (search_line(each) for each in rng.sample(range(SEARCH_LINES), 4))
        words = rng.sample(range(REMOTE_WORD), 5)
        program = [word_op(rng, LR, x + 8 * words[0], 8), word_op(rng, SC, x + 8 * words[0], 8)]
        x_loads = []
        y_loads = []
        for position in range(4):
            if position < 3:
                y_loads.append(len(program))
                program.append(MemOp(LOAD, others[position] + 8 * rng.randrange(8), 8))
            x_loads.append(len(program))
            program.append(MemOp(LOAD, x + 8 * words[position + 1], rng.choice((4, 8))))
        await warm_lines(harness, [x] + others)
        phase = round_phase(harness, program)
        plan = {seq: HELD for seq in x_loads + y_loads}
        state = {}
        phase.issue_filter = planned(plan)
        phase.go_filter = lambda core, uop: uop.seq != 1 or core.env.cycle >= state.get("go", HELD)
        l2.hold_requests = hold > 0
        searches.begin()

        # Plan the go once the SC is at the head, and the loads of X around the expected W
        def arm():
            core = harness.core
            now = harness.env.cycle
            if "go" not in state and core.window and core.window[0].seq == 1 and core.window[0].state == ISSUED:
                state["go"] = now + 10
                expected = state["go"] + delay + hold
                first = expected - 4 - rng.choice((1, 2, 2, 3))
                for position, seq in enumerate(reversed(x_loads)):
                    plan[seq] = first + position
                for seq in y_loads:
                    plan[seq] = rng.randint(now + 3, expected + 6)
            if "offer" not in state and offered_write(harness, x):
                state["offer"] = now
            if "offer" in state and now >= state["offer"] + hold - 1:
                l2.hold_requests = False

        harness.env.cycle_hooks.append(arm)
        await settle_round(harness, phase, f"round {index}")
        harness.env.cycle_hooks.remove(arm)
        l2.hold_requests = False

        accepted = [cycle for cycle, line in searches.writes if line == x // LINE_BYTES]
        label = f"round {index} (hold {hold})"
        if not accepted or "offer" not in state:
            failures.append(f"{label}: the SC's WRITE was not seen offered and accepted")
            continue
        write = accepted[0]
        delay = state["offer"] - state["go"]
        if write - state["offer"] != hold:
            failures.append(f"{label}: WRITE offered in cycle {state['offer']} and accepted in {write}, {hold} cycles expected")
        search = Search("sc", x // LINE_BYTES, write, write + 1, sc_seq=1)
        found, counts = searches.judge([search], label)
        failures += found
        firsts = [min((e for e in searches.epochs if e.seq == seq), key=lambda e: e.dispatch) for seq in x_loads]
        returned = [next((at for at, cancel in load.returns if not cancel), None) for load in firsts]
        offsets = sorted(at - write for at in returned if at is not None)
        edges.update({"W-1": -1 in offsets, "W": 0 in offsets, "W+1": 1 in offsets})
        named = sorted({load.seq for load in searches.epochs if load.named})
        harness.log.info(
            "%s: go %d, WRITE offered %d and accepted %d, returns of X at W%s, must squash %s, named %s, %s",
            label, state["go"], state["offer"], write, offsets, searches.squashed(search), named, dict(counts),
        )
    finish(harness, name)
    harness.log.info("%s: rounds with a return of X at W - 1, W and W + 1: %d, %d, %d of %d",
                     name, edges["W-1"], edges["W"], edges["W+1"], rounds)
    for edge in ("W-1", "W+1"):
        if edges[edge] < rounds // 3:
            failures.append(f"only {edges[edge]} rounds had a return of X in cycle {edge}, {rounds // 3} needed")
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def probe_and_sc_search_same_cycle(dut):
    """A PROBE of line Y judged in or near the cycle W in which the L2 accepts a successful SC's WRITE of line X.

    While the WRITE waits on the request port, another agent writes a word of
    Y that the hart never reads, and W is set from the cycle in which the
    LSU takes the PROBE, so that the probe's judge cycle falls in W in most
    rounds and up to two cycles either side in the others. Younger than the
    SC are a load of another line held until the end of the round, and
    behind it loads of X and of Y, all performed long before W, and one more
    load of X that issues so that it returns in W, W + 1 or W + 2. The group
    whose search comes first is the younger one, so that the flush of its
    request leaves the other. The probe must squash the loads of Y, and the
    SC's search, judged in W or W + 1, the loads of X that returned by W - 1.
    The oldest load of each search must be named from two cycles after its
    judge cycle, no other load may be named, and the probe's judge cycle
    must equal W in at least a third of the rounds.
    """
    name = "probe_and_sc_search_same_cycle"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    l2 = harness.l2
    rounds = 24
    skews = [(0, 0, 0, 1, -1, 2, -2)[index % 7] for index in range(rounds)]
    rng.shuffle(skews)
    lead = 4
    failures = []
    met = 0
    for index, skew in enumerate(skews):
        x, y, z = (search_line(each) for each in rng.sample(range(SEARCH_LINES), 3))
        words = rng.sample(range(REMOTE_WORD), 4)
        program = [
            word_op(rng, LR, x + 8 * words[0], 8),
            word_op(rng, SC, x + 8 * words[0], 8),
            MemOp(LOAD, z + 8 * rng.randrange(8), 8),
        ]
        x_group = [MemOp(LOAD, x + 8 * word, 8) for word in words[1:]]
        y_group = [MemOp(LOAD, y + 8 * rng.randrange(REMOTE_WORD), 8) for _ in range(2)]

        # Put the group whose search comes first behind the other, so that the flush of its request spares the other
        program += x_group + y_group if skew >= 0 else y_group + x_group
        late = 3 + (0 if skew >= 0 else len(y_group))
        await warm_lines(harness, [x, y, z])
        phase = round_phase(harness, program)
        plan = {2: HELD, late: HELD}
        state = {}
        phase.issue_filter = planned(plan)
        l2.hold_requests = True
        searches.begin()

        # Start the remote write two cycles after the WRITE is offered, and plan W and the late load of X from it
        def steps():
            now = harness.env.cycle
            if "offer" not in state and offered_write(harness, x):
                state["offer"] = now
                state["start"] = now + 2
                state["write"] = state["start"] + lead + skew
                plan[late] = state["write"] - 4 + rng.randrange(3)
            if now == state.get("start"):
                remote_word(harness, y, rng)
            if "write" in state and now >= state["write"] - 1:
                l2.hold_requests = False
            if "write" in state and now >= state["write"] + 12 and plan[2] == HELD:
                plan[2] = now

        await settle_round(harness, phase, f"round {index}", steps)
        l2.hold_requests = False

        label = f"round {index} (skew {skew})"
        accepted = [cycle for cycle, line in searches.writes if line == x // LINE_BYTES]
        acks = [ack for line, _, ack in searches.probes if line == y // LINE_BYTES]
        if not accepted or not acks:
            failures.append(f"{label}: WRITEs {searches.writes}, probes {searches.probes}: the WRITE or the probe is missing")
            continue
        write = accepted[0]
        judge = acks[0] - 1
        lead = judge - state["start"]
        met += judge == write
        both = [Search("probe", y // LINE_BYTES, judge, judge), Search("sc", x // LINE_BYTES, write, write + 1, sc_seq=1)]
        found, counts = searches.judge(both, label)
        failures += found
        late_load = min((e for e in searches.epochs if e.seq == late), key=lambda e: e.dispatch)
        returned = next((at for at, cancel in late_load.returns if not cancel), None)
        harness.log.info(
            "%s: WRITE accepted %d, SC completed %s, probe judged %d, late load of X returned at W%+d (named %s), "
            "probe squashes %s, SC squashes %s, named %s, %s",
            label, write, uop_of(harness, 1).complete_cycle, judge, (returned or write) - write, bool(late_load.named),
            searches.squashed(both[0]), searches.squashed(both[1]), sorted({e.seq for e in searches.epochs if e.named}),
            dict(counts),
        )
    finish(harness, name)
    harness.log.info("%s: the probe was judged in the cycle of the WRITE's acceptance in %d of %d rounds", name, met, rounds)
    if met < rounds // 3:
        failures.append(f"the probe was judged in the cycle of the WRITE's acceptance in only {met} rounds, {rounds // 3} needed")
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def probe_back_to_back(dut):
    """PROBEs of three lines queued together, so that their searches follow each other as closely as the LSU allows.

    Each round loads each probed line once, then a load of another line, and
    behind it a load of an unprobed line and two loads of each probed line,
    the loads of the line probed last being the oldest. Commits are held until
    the last acknowledgement, so every load but the one behind which the
    others wait has performed and none has retired when the probes are
    judged. In half of the rounds that load is held at the issue port, so it
    is untranslated and every probe must squash the loads of its own line
    behind it. In the others it is issued first and misses, and its FILL is
    held, so its line is known and no probe may squash anything. The loads in
    front of it and the loads of the unprobed line must never be named. The
    oldest load that a probe squashes must be named from a + 1, unless the
    flush of an older one removes it. A PROBE must wait on the response
    channel in every cycle from the first take to the last, so that the
    probes follow each other as closely as the LSU takes them, and the gaps
    between acknowledgements are printed.
    """
    name = "probe_back_to_back"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    l2 = harness.l2
    rounds = 20
    failures = []
    gaps = collections.Counter()
    for index in range(rounds):
        untranslated = index % 2 == 0
        probed = [search_line(each) for each in rng.sample(range(SEARCH_LINES), 5)]
        spare, other = probed.pop(), probed.pop()
        program = [MemOp(LOAD, line + 8 * rng.randrange(REMOTE_WORD), 8) for line in probed]
        waiting = len(program)
        program.append(MemOp(LOAD, other + 8 * rng.randrange(8), 8))
        for _ in range(2):
            program.append(MemOp(LOAD, spare + 8 * rng.randrange(8), 8))
            for line in reversed(probed):
                program.append(MemOp(LOAD, line + 8 * rng.randrange(REMOTE_WORD), 8))
        await warm_lines(harness, probed + [spare] + ([other] if untranslated else []))
        phase = round_phase(harness, program)
        plan = {waiting: HELD if untranslated else None}
        if not untranslated:
            first = lambda: harness.core._find_seq(waiting).issue_cycle is not None
            plan.update({seq: first for seq in range(waiting + 1, len(program))})
        state = {}
        phase.issue_filter = planned(plan)
        phase.commit_filter = lambda core, uop: "release" in state and core.env.cycle >= state["release"]
        if not untranslated:
            l2.hold_response = lambda response: response.op == L2_FILL and response.line == other // LINE_BYTES
        searches.begin()

        # Write the probed lines once every load but the waiting one has data, and release the round after the last ack
        state["offered"] = set()

        def steps():
            core = harness.core
            now = harness.env.cycle
            bus = harness.env.bus
            if bus.get("l2_rsp_valid_i") and L2_RSP.unpack(bus.get("l2_rsp_i")).op == L2_PROBE:
                state["offered"].add(now)
            if "start" not in state:
                loads = [core._find_seq(seq) for seq in range(len(program)) if seq != waiting]
                if all(uop is not None and uop.data is not None for uop in loads):
                    state["start"] = now
                    for line in probed:
                        remote_word(harness, line, rng)
            acks = [ack for line, _, ack in searches.probes if line * LINE_BYTES in probed]
            if "release" not in state and len(acks) == len(probed):
                state["release"] = now + 12
            if "release" in state and now >= state["release"]:
                plan[waiting] = None
                l2.hold_response = None
                l2.release_responses()

        await settle_round(harness, phase, f"round {index}", steps)
        l2.hold_response = None

        label = f"round {index} ({'untranslated' if untranslated else 'known'} load in front)"
        probes = [(line, ack) for line, _, ack in searches.probes if line * LINE_BYTES in probed]
        if len(probes) != len(probed):
            failures.append(f"{label}: {len(probes)} of {len(probed)} probes acknowledged")
            continue
        checks = [Search("probe", line, ack - 1, ack - 1) for line, ack in probes]
        found, counts = searches.judge(checks, label)
        failures += found
        gaps.update(later[1] - earlier[1] for earlier, later in zip(probes, probes[1:]))
        takes = [taken for line, taken, _ in searches.probes if line * LINE_BYTES in probed]
        idle = [cycle for cycle in range(takes[0], takes[-1]) if cycle not in state["offered"]]
        if idle:
            failures.append(f"{label}: no PROBE on the response channel in cycles {idle[:4]} between the takes {takes}")
        must = [searches.squashed(check) for check in checks]
        if not untranslated and any(must):
            failures.append(f"{label}: the rules squash {must} behind a load of a known line")
        harness.log.info(
            "%s: PROBEs taken %s and acknowledged %s, squashed %s, named %s, %s",
            label, takes, [ack for _, ack in probes], must, sorted({e.seq for e in searches.epochs if e.named}), dict(counts),
        )
    finish(harness, name)
    harness.log.info("%s: gaps between acknowledgements %s", name, dict(sorted(gaps.items())))
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def withheld_ack_probe(dut):
    """A PROBE of line X while a successful SC of X waits for the L2 to accept its WRITE, and a PROBE of Y behind it.

    Once the WRITE is offered, another agent writes a word of X that the hart
    never reads, and when the LSU has taken that PROBE, a word of Y. The L2
    accepts the WRITE 4 to 30 cycles after the PROBE of X was taken. Until
    then no acknowledgement may be given, and l2_rsp_ready_o must be low
    while the PROBE of Y waits, which the LSU may take only from the cycle of
    the held acknowledgement on. Younger than the SC are a load of Y, a load
    of another line held until the end of the round, and behind it two loads
    of Y and two of X, which perform before the PROBE of X, and a third load
    of X issued after it. The SC's search, judged in W or W + 1, must squash
    the loads of X that returned by W - 1, the PROBE of Y the loads of Y
    behind the held load, and nothing may squash the load of Y in front of
    it. The oldest load of each search must be named, and no other load.
    """
    name = "withheld_ack_probe"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    l2 = harness.l2
    rounds = 20
    waits = [4 + (26 * index) // (rounds - 1) for index in range(rounds)]
    rng.shuffle(waits)
    failures = []
    for index, wait in enumerate(waits):
        x, y, z = (search_line(each) for each in rng.sample(range(SEARCH_LINES), 3))
        words = rng.sample(range(REMOTE_WORD), 4)
        program = [
            word_op(rng, LR, x + 8 * words[0], 8),
            word_op(rng, SC, x + 8 * words[0], 8),
            MemOp(LOAD, y + 8 * rng.randrange(REMOTE_WORD), 8),
            MemOp(LOAD, z + 8 * rng.randrange(8), 8),
            MemOp(LOAD, y + 8 * rng.randrange(REMOTE_WORD), 8),
            MemOp(LOAD, y + 8 * rng.randrange(REMOTE_WORD), 8),
            MemOp(LOAD, x + 8 * words[1], 8),
            MemOp(LOAD, x + 8 * words[2], 8),
            MemOp(LOAD, x + 8 * words[3], 8),
        ]
        await warm_lines(harness, [x, y, z])
        phase = round_phase(harness, program)
        state = {"presented": set(), "ready": set(), "acks": []}
        plan = {3: HELD, 8: HELD}
        phase.issue_filter = planned(plan)
        l2.hold_requests = True
        searches.begin()

        # Write X once the WRITE is offered and Y once the LSU has taken the PROBE of X
        def steps():
            bus = harness.env.bus
            now = harness.env.cycle
            if "offer" not in state and offered_write(harness, x):
                state["offer"] = now
                remote_word(harness, x, rng)
            taken = [cycle for cycle, line in searches.taken if line == x // LINE_BYTES]
            taken += [cycle for line, cycle, _ in searches.probes if line == x // LINE_BYTES]
            if "taken" not in state and taken:
                state["taken"] = taken[0]
                state["write"] = taken[0] + wait
                plan[8] = now + 2
                remote_word(harness, y, rng)
            if bus.get("l2_rsp_valid_i") and L2_RSP.unpack(bus.get("l2_rsp_i")).op == L2_PROBE:
                state["presented"].add(now)
                if bus.get("l2_rsp_ready_o"):
                    state["ready"].add(now)
            if bus.get("probe_ack_o"):
                state["acks"].append(now)
            if "write" in state and now >= state["write"] - 1:
                l2.hold_requests = False
            if "write" in state and now >= state["write"] + 20 and plan[3] == HELD:
                plan[3] = now

        await settle_round(harness, phase, f"round {index}", steps)
        l2.hold_requests = False

        label = f"round {index} (wait {wait})"
        accepted = [cycle for cycle, line in searches.writes if line == x // LINE_BYTES]
        probes = {line: (taken, ack) for line, taken, ack in searches.probes}
        if not accepted or x // LINE_BYTES not in probes or y // LINE_BYTES not in probes:
            failures.append(f"{label}: WRITEs {searches.writes}, probes {searches.probes}: the WRITE or a probe is missing")
            continue
        write = accepted[0]
        x_taken, x_ack = probes[x // LINE_BYTES]
        y_taken, y_ack = probes[y // LINE_BYTES]

        # No acknowledgement and no take of the next PROBE while the WRITE waits
        early = [cycle for cycle in state["acks"] if x_taken < cycle < write]
        if early:
            failures.append(f"{label}: probe_ack_o in cycles {early}, before the WRITE was accepted in {write}")
        if x_ack < write or y_taken < x_ack:
            failures.append(
                f"{label}: PROBE of X taken {x_taken} and acknowledged {x_ack}, PROBE of Y taken {y_taken}, WRITE {write}"
            )
        taken_early = sorted(cycle for cycle in state["ready"] if x_taken < cycle < x_ack)
        if taken_early:
            failures.append(
                f"{label}: l2_rsp_ready_o high for a waiting PROBE in cycles {taken_early}, "
                f"before the acknowledgement in {x_ack}"
            )
        waited = len([cycle for cycle in state["presented"] if x_taken < cycle < x_ack])

        # The held probe of X is judged somewhere between its take and its acknowledgement
        checks = [
            Search("sc", x // LINE_BYTES, write, write + 1, sc_seq=1),
            Search("probe", x // LINE_BYTES, x_taken + 3, x_ack - 1, timed=False),
            Search("probe", y // LINE_BYTES, y_ack - 1, y_ack - 1),
        ]
        found, counts = searches.judge(checks, label)
        failures += found
        harness.log.info(
            "%s: WRITE offered %d and accepted %d, PROBE of X taken %d and acknowledged %d, PROBE of Y waited %d cycles, "
            "taken %d and acknowledged %d, SC squashes %s, probe of Y squashes %s, named %s, %s",
            label, state["offer"], write, x_taken, x_ack, waited, y_taken, y_ack, searches.squashed(checks[0]),
            searches.squashed(checks[2]), sorted({e.seq for e in searches.epochs if e.named}), dict(counts),
        )
    finish(harness, name)
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def probe_beside_pending_sc(dut):
    """A PROBE judged while a successful SC waits for its WRITE or just after, with nothing else to hold the loads.

    Each round has an LR and SC of line X and, younger than the SC, two loads
    of one line that perform long before the PROBE and no load in front of
    them. In the rounds of another line, another agent writes a word of line
    Y, and the PROBE of Y is judged from six cycles before the cycle W in
    which the L2 accepts the WRITE to two cycles after it. An SC with aq set
    counts as an acquire until it completes, so the loads of Y must be
    squashed while it is incomplete. An SC without it is no FENCE, AMO or
    acquire, so no load of Y may be named. In the rounds of the SC's own
    line, another agent writes a word of X while the WRITE waits, the PROBE of
    X is held until W, and the loads are of X. The probe has no cause to
    squash them, and the SC's search, judged in W or W + 1, must, so they may
    be named only from W + 2.
    """
    name = "probe_beside_pending_sc"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    l2 = harness.l2
    kinds = [("other", False, skew) for skew in (6, 4, 2, 1, 0, 0, -1, -2)]
    kinds += [("other", True, skew) for skew in (4, 1, 0, -2)]
    kinds += [("own", False, wait) for wait in (6, 9, 12, 15, 18, 21)]
    rng.shuffle(kinds)
    lead = 4
    failures = []
    for index, (kind, acquire, skew) in enumerate(kinds):
        x, y = (search_line(each) for each in rng.sample(range(SEARCH_LINES), 2))
        probed = y if kind == "other" else x
        word = rng.randrange(REMOTE_WORD)
        program = [word_op(rng, LR, x + 8 * word, 8), word_op(rng, SC, x + 8 * word, 8, aq=acquire)]
        for other in rng.sample([each for each in range(REMOTE_WORD) if each != word], 2):
            program.append(MemOp(LOAD, probed + 8 * other, 8))
        await warm_lines(harness, [x, y])
        phase = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig(**ROUND_CORE))
        state = {}
        l2.hold_requests = True
        searches.begin()

        # Start the remote write two cycles after the WRITE is offered, and set W from the start or from the take
        def steps():
            now = harness.env.cycle
            if "offer" not in state and offered_write(harness, x):
                state["offer"] = now
                state["start"] = now + 2
                if kind == "other":
                    state["write"] = state["start"] + lead + skew
            if now == state.get("start"):
                remote_word(harness, probed, rng)
            if kind == "own" and "write" not in state:
                taken = [cycle for cycle, line in searches.taken if line == x // LINE_BYTES]
                if taken:
                    state["write"] = taken[0] + skew
            if "write" in state and now >= state["write"] - 1:
                l2.hold_requests = False

        await settle_round(harness, phase, f"round {index}", steps)
        l2.hold_requests = False

        label = f"round {index} ({kind} line, {'aq' if acquire else 'no aq'}, {'skew' if kind == 'other' else 'wait'} {skew})"
        accepted = [cycle for cycle, line in searches.writes if line == x // LINE_BYTES]
        probes = {line: (taken, ack) for line, taken, ack in searches.probes}
        if not accepted or probed // LINE_BYTES not in probes:
            failures.append(f"{label}: WRITEs {searches.writes}, probes {searches.probes}: the WRITE or the probe is missing")
            continue
        write = accepted[0]
        taken, ack = probes[probed // LINE_BYTES]
        completed_at = uop_of(harness, 1).complete_cycle
        holds = ((1, completed_at),) if acquire else ()
        checks = [Search("sc", x // LINE_BYTES, write, write + 1, sc_seq=1)]
        if kind == "other":
            lead = ack - 1 - state["start"]
            checks.append(Search("probe", y // LINE_BYTES, ack - 1, ack - 1, holds=holds))
        else:
            checks.append(Search("probe", x // LINE_BYTES, taken + 3, ack - 1, timed=False, holds=holds))
        found, counts = searches.judge(checks, label)
        failures += found
        harness.log.info(
            "%s: WRITE accepted %d, SC completed %d, probe taken %d and judged by %d, probe squashes %s, SC squashes %s, "
            "named %s",
            label, write, completed_at, taken, ack - 1, searches.squashed(checks[1]), searches.squashed(checks[0]),
            [(e.seq, e.named[0][0]) for e in searches.epochs if e.named],
        )
    finish(harness, name)
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def no_search_no_squash(dut):
    """Stretches of loads and stores with no PROBE, AMO or SC, while l2_req_ready_i toggles at random.

    Each stretch follows one search of a warm line P, a successful SC in even
    stretches and a PROBE in odd ones, made while no load is in flight, so
    that the search state names P. In the stretch, loads of P and of other
    warm lines hit behind older loads that miss on cold lines or are held at
    the issue port for 20 to 60 cycles, and stores to lines that no load
    reads send WRITEs, while the L2 takes a request in about half of the
    cycles and stalls for up to 30 cycles at a time. No redispatch request
    may be made in the whole run, every value must match the reference
    model, and memory must match at the end of each stretch. At least 300
    cycles must hold a performed load of P behind an open older load, and
    l2_req_ready_i must change at least 300 times while a request waits.
    """
    name = "no_search_no_squash"
    rng = random.Random(seed_of(name))
    harness, searches = await start_rounds(dut, name)
    searches.active = False
    l2 = harness.l2
    stretches = 5
    counts = collections.Counter()
    previous = {"ready": None}

    # Fail on any request, and count exposed loads of P and the toggles of the L2's readiness
    def hook():
        env = harness.env
        bus = env.bus
        if env.in_reset:
            return
        if bus.get("redispatch_valid_o"):
            request = REDISPATCH.unpack(bus.get("redispatch_o"))
            uop = harness.core.find_rob(request.rob_id)
            named = uop.describe() if uop is not None else f"rob id {request.rob_id}"
            env.error(f"redispatch request for {named} (skip_stb1 {request.skip_stb1}) with no probe, AMO or SC in flight")
        ready = bus.get("l2_req_ready_i")
        if bus.get("l2_req_valid_o") and previous["ready"] is not None and ready != previous["ready"]:
            counts["toggles"] += 1
        previous["ready"] = ready
        target = previous.get("line")
        if target is None:
            return
        open_before = False
        for uop in harness.core.window:
            if uop.state == PENDING:
                break
            if uop.kind == "load" and uop.op.va // LINE_BYTES == target and uop.data is not None and open_before:
                counts["exposed"] += 1
                break
            if uop.is_lq and uop.state != COMPLETED:
                open_before = True

    harness.env.cycle_hooks.append(hook)
    for index in range(stretches):
        home = rng.randrange(SEARCH_LINES)
        line = search_line(home)
        warm = [search_line(each) for each in rng.sample([each for each in range(SEARCH_LINES) if each != home], 6)]
        await warm_lines(harness, [line] + warm)

        # Search P once, with nothing in flight
        l2.config.request_ready = 1.0
        l2.config.stall_start = 0.0
        previous["line"] = None
        if index % 2 == 0:
            word = rng.randrange(REMOTE_WORD)
            prime = [word_op(rng, LR, line + 8 * word, 8), word_op(rng, SC, line + 8 * word, 8)]
            phase = round_phase(harness, prime)
            await settle_round(harness, phase, f"SC before stretch {index}")
        else:
            write = remote_word(harness, line, rng)
            await until(harness, lambda: write.line not in l2.remote_active, 2000, f"probe before stretch {index}")
            await drained(harness)

        # Run the stretch behind back-pressure
        cold = SEARCH_BASE + 0x20_0000 + 0x2000 * index
        cold_lines = [cold + LINE_BYTES * each for each in range(SEARCH_LINES) if each != home]
        store_lines = [cold + 0x10_0000 + LINE_BYTES * each for each in range(SEARCH_LINES) if each != home]
        program = []
        for _ in range(200):
            roll = rng.random()
            if roll < 0.4:
                program.append(MemOp(LOAD, line + 8 * rng.randrange(REMOTE_WORD), rng.choice((4, 8))))
            elif roll < 0.6:
                program.append(MemOp(LOAD, rng.choice(warm) + 8 * rng.randrange(8), 8))
            elif roll < 0.75:
                program.append(MemOp(LOAD, rng.choice(cold_lines) + 8 * rng.randrange(8), 8))
            else:
                size = rng.choice((1, 2, 4, 8))
                program.append(word_op(rng, STORE, rng.choice(store_lines) + size * rng.randrange(64 // size), size))
        held = {seq: rng.randint(20, 60) for seq, op in enumerate(program) if op.kind == LOAD and rng.random() < 0.1}
        l2.config.request_ready = 0.5
        l2.config.stall_start = 0.02
        l2.config.stall_length = (4, 30)
        previous["line"] = line // LINE_BYTES
        phase = harness.new_phase(program, streams.plain_stream(program), core=CoreConfig())
        phase.issue_filter = lambda core, uop: uop.seq not in held or core.env.cycle >= uop.dispatch_cycle + held[uop.seq]
        await settle_round(harness, phase, f"stretch {index}")
        harness.log.info(
            "%s: stretch %d after %s of line %#x done at cycle %d, %d cycles with an exposed load of the line so far, "
            "%d readiness changes under a waiting request",
            name, index, "an SC" if index % 2 == 0 else "a probe", line, harness.env.cycle, counts["exposed"], counts["toggles"],
        )
    finish(harness, name)
    if counts["exposed"] < 300 or counts["toggles"] < 300:
        raise AssertionError(
            f"{counts['exposed']} exposed cycles (300 needed) and {counts['toggles']} readiness changes (300 needed)"
        )
