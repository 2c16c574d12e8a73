# Spike programs and generated streams on the top level

import os
import pathlib
import random

import cocotb

from ..model.refmodel import ReferenceModel
from ..spike import flow, generate
from . import streams
from .core import CoreConfig
from .l2 import L2Config
from .reconfig import Reconfigurer
from .top_tests import drain, finish, make, run_program, start, until

ROOT = pathlib.Path(__file__).resolve().parents[2]
PROGRAMS = flow.program_names()
VARIANT = os.environ.get("CSL_VARIANT", "a")

# Programs that also run with MODE writes, and with MODE and BANKS writes, at random points
RECONFIGURED = ["list", "misaligned"]
WRONG_PATH_RATE = 0.02

# Loads of in-flight stores that a program with store-to-load reuse must produce
FORWARDING_MINIMUM = {"forward": 100}


def timing(seed):
    """Random core and L2 timing with backpressure."""
    core = CoreConfig(dispatch_rate=0.8, issue_rate=0.7, mispredict=0.05, commit_rate=0.8, redispatch_ready=0.8)
    l2 = L2Config(latency=20, request_ready=0.8, stall_start=0.002)
    return core, l2


def load_image(harness, ops, image):
    """Start the L2 memory from the program's image and rerun the reference model on it."""
    for address, value in image:
        harness.memory.write_byte(address, value)
    harness.model = ReferenceModel(harness.memory, harness.tables, harness.xlate)
    harness.outcomes = harness.model.run(ops)
    harness.core.outcomes = harness.outcomes


def without_wrong_path_in_reservations(entries):
    """Drop wrong-path blocks that lie between an LR and the next SC."""
    kept = []
    reserved = False
    for op, seq, block in entries:
        if seq is not None and op.kind in ("lr", "sc"):
            reserved = op.kind == "lr"
        if seq is None and reserved:
            continue
        kept.append((op, seq, block))
    return kept


def report_forwarding(harness, name, minimum):
    """Print how many loads read an in-flight store, and fail below the program's minimum."""
    records = harness.forward.records
    needed = [record for record in records if record.needs_forwarding]
    served = [record for record in needed if record.served]
    harness.log.info(
        "%s: %d of %d loads read an in-flight store, %d of them in cycle 4", name, len(needed), len(records), len(served)
    )
    if len(needed) < minimum:
        raise AssertionError(f"{name}: only {len(needed)} loads read an in-flight store, at least {minimum} expected")


async def program_case(dut, name, changes=None):
    """Run one Spike program and compare its loads and the final memory with Spike.

    changes is None, "modes" for MODE writes at random points, or "fences" for
    MODE and BANKS writes.
    """
    stream = flow.load_stream(name)
    seed = 100 + PROGRAMS.index(name) + (0 if changes is None else 50 if changes == "modes" else 90)
    rng = random.Random(seed)
    ops = stream.ops
    lines = sorted({op.va & ~(streams.LINE - 1) for op in ops})
    core, l2 = timing(seed)
    stream_entries = streams.with_wrong_path(rng, ops, WRONG_PATH_RATE, lines)

    # Keep the reserved set free of other fills between an LR and its SC, so that every SC succeeds as in Spike
    if any(op.kind in ("lr", "sc") for op in ops):
        core.hold_behind_sc = True
        stream_entries = without_wrong_path_in_reservations(stream_entries)
    harness = make(dut, seed, ops, stream=stream_entries, core=core, l2=l2)
    load_image(harness, ops, stream.image_bytes())
    atomics = sum(1 for op in ops if op.kind not in ("load", "store"))
    harness.log.info("%s: %d loads, %d stores and %d atomics and fences from Spike, seed %d", name, stream.loads, stream.stores, atomics, seed)

    # Check the reference model against Spike before trusting it
    for index, op in enumerate(ops):
        if stream.values[index] is not None and harness.outcomes[index].value != stream.values[index]:
            raise AssertionError(
                f"{name} op {index}: the reference model gives {harness.outcomes[index].value:#x}, "
                f"Spike {stream.values[index]:#x}"
            )

    title = f"spike_{name}" if changes is None else f"spike_{name}_{'switching' if changes == 'modes' else 'fencing'}"
    if changes is None:
        await run_program(dut, harness, title)
        report_forwarding(harness, name, FORWARDING_MINIMUM.get(name, 0))
    else:
        reconf = Reconfigurer(harness, VARIANT)
        await start(dut, harness)
        reconf.start(rng, harness.core.done, gaps=(30, 250), fences=changes == "fences")
        await until(harness, lambda: harness.core.done() or not reconf.running(), 400000, "retirement of the program")
        await reconf.stop()
        harness.log.info("%s: %d MODE writes and %d BANKS writes", title, len(reconf.switches), len(reconf.fences))
        if not reconf.switches or changes == "fences" and len({record.fenced for record in reconf.fences}) < 2:
            raise AssertionError(f"{title}: the program retired before a change of each kind")
        await drain(harness)
        reconf.finish()
        finish(harness, title)

    # Compare the L2 memory with Spike's final memory
    wrong = [(a, v, harness.memory.read_byte(a)) for a, v in stream.final_bytes() if harness.memory.read_byte(a) != v]
    if wrong:
        shown = ", ".join(f"{a:#x}: Spike {v:#04x} seen {s:#04x}" for a, v, s in wrong[:8])
        raise AssertionError(f"{name}: final memory differs from Spike at {len(wrong)} bytes: {shown}")
    harness.log.info("%s: every load returned Spike's value and the memory matches Spike", name)


async def generated_case(dut, seed):
    """Run one generated stream, with every expected value from the reference model."""
    ops = generate.reuse_stream(seed)
    core, l2 = timing(seed)
    harness = make(dut, seed, ops, core=core, l2=l2)
    harness.log.info("generated seed %d: %d operations over %d lines", seed, len(ops), len({op.va // 64 for op in ops}))
    await run_program(dut, harness, f"generated_{seed}")
    report_forwarding(harness, f"generated seed {seed}", 50)


def named_test(name, body, argument):
    async def case(dut):
        await body(dut, argument)

    case.__name__ = case.__qualname__ = name
    return cocotb.test()(case)


def changed_test(name, program, changes):
    async def case(dut):
        await program_case(dut, program, changes)

    case.__name__ = case.__qualname__ = name
    return cocotb.test()(case)


# Register one cocotb test per program and per generated seed
CASES = [f"spike_{name}" for name in PROGRAMS] + [f"generated_{seed}" for seed in generate.SEEDS]
for _name in PROGRAMS:
    globals()[f"spike_{_name}"] = named_test(f"spike_{_name}", program_case, _name)
for _seed in generate.SEEDS:
    globals()[f"generated_{_seed}"] = named_test(f"generated_{_seed}", generated_case, _seed)
for _name in RECONFIGURED:
    globals()[f"spike_{_name}_switching"] = changed_test(f"spike_{_name}_switching", _name, "modes")
    globals()[f"spike_{_name}_fencing"] = changed_test(f"spike_{_name}_fencing", _name, "fences")

SWITCHING = [f"spike_{name}_switching" for name in RECONFIGURED]
FENCING = [f"spike_{name}_fencing" for name in RECONFIGURED]
TESTS = CASES + SWITCHING + FENCING

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
