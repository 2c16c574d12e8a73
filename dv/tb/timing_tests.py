# Directed tests of the STB2 write-out stage and dispatch timing

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from . import streams
from .core import PENDING, CoreConfig
from .l2 import L2Config
from .top_tests import drain, finish, make, start, until, warm

SEED = int(os.environ.get("CSL_SEED", "1"))
BASE = streams.DATA_BASE + 0x90_0000
SQ_DEPTH = 112
LQ_DEPTH = 160
BANKS = 4


def seed_for(number):
    return 1000 * SEED + number


def bank_lines(bank, count, base):
    """Lines of one bank in distinct sets."""
    return [base + 0x100 * index + 0x40 * bank for index in range(count)]


def internal(dut, path):
    """Handle of a signal inside the design; a missing one fails the test."""
    handle = dut
    for name in path.split("."):
        try:
            handle = getattr(handle, name)
        except AttributeError as error:
            raise AssertionError(f"cannot read {path} in the design") from error
    return handle


def value_of(handle):
    """Integer value of a handle, with unknown bits read as zero."""
    text = str(handle.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2) if text else 0


# Review finding 12


@cocotb.test()
async def wb_credit_near_full(dut):
    """Stores of one bank commit faster than its write buffer drains, and younger loads read their bytes.

    Sixteen stores to distinct lines of bank 1 commit back to back, so the
    write buffer of the bank fills while STB2 still holds stores for it.
    Each store is followed by a load of the same bytes, which the reference
    model answers with the store's value.
    """
    rng = random.Random(seed_for(1))
    lines = bank_lines(1, 32, BASE)
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, commit_rate=1.0, group_sizes=(4,))
    harness = make(dut, seed_for(1), [], core=config)
    await start(dut, harness)
    await warm(harness, lines)

    # Build rounds of sixteen stores, each load after all stores of its round
    program = []
    for _ in range(12):
        stores = [MemOp(STORE, line + 8 * rng.randrange(8), 8, rng.getrandbits(64)) for line in rng.sample(lines, 16)]
        program += stores
        program += [MemOp(LOAD, op.va, 8) for op in reversed(stores)]
    harness.log.info("wb_credit_near_full: %d stores and %d loads to %d lines of bank 1", len(program) // 2, len(program) // 2, len(lines))

    # Count the cycles in which a committed store at the STB2 head waits for credit
    credit_ok = internal(dut, "u_dut.u_stb2.u_out.credit_ok")
    out_ready = internal(dut, "u_dut.u_stb2.u_out.out_ready")
    out_targets = internal(dut, "u_dut.u_stb2.u_out.out_targets")
    counts = {"held": 0, "on": True}

    def watch():
        if not counts["on"]:
            return
        targets = value_of(out_targets) & ((1 << BANKS) - 1)
        if value_of(out_ready) & 1 and targets and targets & ~value_of(credit_ok):
            counts["held"] += 1

    harness.env.cycle_hooks.append(watch)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    await until(harness, core.done, 100000, "retirement of the rounds")
    counts["on"] = False
    await drain(harness)

    harness.log.info("cycles with a committed store at the STB2 head waiting for write-buffer credit: %d", counts["held"])
    assert counts["held"] >= 20, f"only {counts['held']} cycles of a store waiting for credit; the write buffer never filled"
    finish(harness, "wb_credit_near_full")


# Review findings 15 and 16


@cocotb.test()
async def dispatch_near_full(dut):
    """Back-to-back dispatch groups into a nearly full STB2 and LQ.

    Each block starts with a load that misses with a long L2 latency, so
    nothing commits while the rest of the block fills STB2 (store blocks) or
    the LQ (load blocks). The core model checks every identifier of every
    slot. Every accepted group is also checked against the entries that the
    dispatched, uncommitted stores and loads hold.
    """
    rng = random.Random(seed_for(2))
    pool = streams.line_pool(rng, 24, base=BASE + 0x4_0000, span_pages=4)
    fresh = [BASE + 0x10_0000 + 0x1000 * index for index in range(8)]
    config = CoreConfig(dispatch_rate=1.0, commit_rate=1.0, issue_rate=0.9, group_sizes=(4,))
    harness = make(dut, seed_for(2), [], core=config, l2=L2Config(latency=300, request_ready=1.0), watchdog=4000)
    await start(dut, harness)
    await warm(harness, pool)

    # Build store blocks and load blocks behind one slow miss each
    program = []
    for block, line in enumerate(fresh):
        program.append(MemOp(LOAD, line, 8))
        if block % 2 == 0:
            program += streams.random_ops(rng, 80, pool, full_length=True, store_fraction=0.6, misaligned=0.0)
            program += [MemOp(STORE, rng.choice(pool) + 8 * rng.randrange(8), 8, rng.getrandbits(64)) for _ in range(72)]
        else:
            program += streams.random_ops(rng, 80, pool, full_length=True, store_fraction=0.4, misaligned=0.0)
            program += [MemOp(LOAD, rng.choice(pool) + 8 * rng.randrange(8), 8) for _ in range(130)]
    harness.log.info("dispatch_near_full: %d µops in %d blocks", len(program), len(fresh))

    # Check every accepted group against the entries held by uncommitted µops
    bus = harness.env.bus
    stats = {"groups": 0, "sq_near": 0, "lq_near": 0, "sq_peak": 0, "lq_peak": 0, "back_to_back": 0, "last": -2, "on": True}

    def watch():
        if not stats["on"] or not (bus.get("dispatch_valid_i") and bus.get("dispatch_ready_o")):
            return
        live = [uop for uop in harness.core.window[: harness.core.dispatch_ptr] if uop.state != PENDING and not uop.is_fence]
        stores = sum(1 for uop in live if uop.is_sq)
        loads = sum(1 for uop in live if uop.is_lq)
        cycle = harness.env.cycle
        stats["groups"] += 1
        stats["sq_peak"] = max(stats["sq_peak"], stores)
        stats["lq_peak"] = max(stats["lq_peak"], loads)
        near = stores > SQ_DEPTH - 8 or loads > LQ_DEPTH - 8
        stats["sq_near"] += stores > SQ_DEPTH - 8
        stats["lq_near"] += loads > LQ_DEPTH - 8
        if near and stats["last"] == cycle - 1:
            stats["back_to_back"] += 1
        stats["last"] = cycle
        harness.env.check(stores <= SQ_DEPTH, f"group accepted with {stores} uncommitted stores, STB2 holds {SQ_DEPTH}")
        harness.env.check(loads <= LQ_DEPTH, f"group accepted with {loads} uncommitted loads, the LQ holds {LQ_DEPTH}")

    harness.env.cycle_hooks.append(watch)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    await until(harness, core.done, 200000, "retirement of the blocks")
    stats["on"] = False
    await drain(harness)

    harness.log.info(
        "%d groups accepted, peaks of %d stores and %d loads, %d groups within 8 of a full STB2 and %d of a full LQ, %d of them back to back",
        stats["groups"], stats["sq_peak"], stats["lq_peak"], stats["sq_near"], stats["lq_near"], stats["back_to_back"],
    )
    assert stats["sq_near"] >= 8 and stats["lq_near"] >= 8, "the blocks did not bring STB2 and the LQ near full"
    assert stats["back_to_back"] >= 4, "no back-to-back groups near full"
    finish(harness, "dispatch_near_full")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "wb_credit_near_full",
    "dispatch_near_full",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
