# Bank fences at the top level

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from . import coverage, streams
from .core import CoreConfig
from .l2 import L2Config
from .reconfig import BANKS_ADDRESS, BANKS_FENCED, FENCE_TARGET, STATUS_FENCING, Reconfigurer, check_write_log
from .structs import L2_FILL, L2_WRITE_ACK
from .top_tests import STATUS, RemoteAgent, cycles, drain, finish, make, register, start, until

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")
MSHRS = 16

FENCE_TESTS = [
    "fence_with_fill_in_flight",
    "fence_time",
    "fence_write_refused",
    "fence_under_traffic",
]
TESTS = FENCE_TESTS + ["switch_while_pending"]

KNOWN_FAILURES = {}


def reads_in_flight(harness):
    return sum(len(fills) for fills in harness.l2.unsent_fills.values())


def miss_burst(rng, count, base):
    """Loads of count fresh lines spread over the four banks, then a store and a load of some of them."""
    lines = [base + 64 * index for index in range(count)]
    ops = [MemOp(LOAD, line + 8 * rng.randrange(8), 8, is_unsigned=True) for line in lines]
    for line in rng.sample(lines, count // 4):
        va = line + 8 * rng.randrange(8)
        ops.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        ops.append(MemOp(LOAD, va + 4 * rng.randrange(2), 4, is_unsigned=rng.random() < 0.5))
    return ops


async def judge(harness, reconf, name):
    """Drain, compare memory and the write log with the model, then judge every fence and switch."""
    await drain(harness)
    failures = check_write_log(harness)
    if failures:
        raise AssertionError(f"{len(failures)} write log failures: " + "; ".join(failures[:4]))
    reconf.finish()
    finish(harness, name)


@cocotb.test()
async def fence_with_fill_in_flight(dut):
    """Fences in both directions while the L2 holds back FILLs that the fence must wait for."""
    name = "fence_with_fill_in_flight"
    rng = random.Random(SEED * 7919 + 1)
    lines = streams.line_pool(rng, 48, span_pages=8)
    program = streams.random_ops(rng, 1600, lines, misaligned=0.2)
    harness = make(dut, rng.getrandbits(32), program, l2=L2Config(latency=20, fill_jitter=4))
    reconf = Reconfigurer(harness, VARIANT)
    hold = {"on": False}
    harness.l2.hold_response = lambda response: hold["on"] and response.op == L2_FILL
    await start(dut, harness)
    await reconf.read_state()

    for index in range(6):
        await cycles(harness, rng.randint(60, 200))
        if harness.core.done():
            break

        # Hold the next FILLs, then fence while they wait
        hold["on"] = True
        await until(harness, lambda: any(r.blocked for r in harness.l2.responses) or harness.core.done(), 4000, "a held FILL")
        if harness.core.done():
            hold["on"] = False
            harness.l2.release_responses()
            break
        count = len(reconf.fences)
        task = cocotb.start_soon(reconf.fence(not reconf.fenced))
        await until(harness, lambda: len(reconf.fences) > count or task.done(), 4000, "BANKS write")
        if task.done():
            task.result()
        record = reconf.fences[-1]

        # Note when each FILL held at the write is taken
        taken = []
        held = [response for response in harness.l2.responses if response.blocked]
        for response in held:
            response.on_sent = lambda response: taken.append(harness.env.cycle)
        await cycles(harness, rng.randint(20, 60))
        hold["on"] = False
        released = harness.env.cycle
        harness.l2.release_responses()
        await task
        await until(harness, lambda: len(taken) == len(held), 4000, "the held FILLs")
        harness.log.info(
            "fence %d: %d FILLs held at the write at cycle %d, released at %d, the last taken at %d, FENCING clear at %d",
            index,
            len(held),
            record.accepted,
            released,
            max(taken),
            record.done,
        )
        if record.done <= max(taken):
            reconf.failures.append(
                f"fence at cycle {record.accepted} ended (STATUS at cycle {record.done}) before the held FILL taken at cycle {max(taken)}"
            )
    if len(reconf.fences) < 4:
        raise AssertionError(f"only {len(reconf.fences)} fences with a held FILL before the program retired")
    await judge(harness, reconf, name)


@cocotb.test()
async def fence_time(dut):
    """Fences in both directions with all 16 MSHRs busy against a 20-cycle L2; prints the worst case."""
    name = "fence_time"
    rng = random.Random(SEED * 7919 + 2)
    bursts = 8
    base = streams.DATA_BASE + 0x60_0000
    program = []
    spans = []
    for burst in range(bursts):
        first = len(program)
        program += miss_burst(rng, 48, base + 0x1_0000 * burst)
        spans.append((first, len(program)))
    l2 = L2Config(latency=20, request_ready=1.0, fill_jitter=0)
    core = CoreConfig(dispatch_rate=1.0, issue_rate=0.9, mispredict=0.0, commit_rate=0.9)
    harness = make(dut, rng.getrandbits(32), program, core=core, l2=l2)
    entries = harness.core.stream
    harness.core.stream = []
    reconf = Reconfigurer(harness, VARIANT)
    await start(dut, harness)
    await reconf.read_state()

    for first, end in spans:
        harness.core.stream.extend(entries[first:end])
        await reconf.fence(not reconf.fenced, trigger=lambda: reads_in_flight(harness) >= MSHRS)
        await until(harness, lambda: harness.core.retired >= end, 20000, "retirement of the burst")
    busy = {True: 0, False: 0}
    for record in reconf.fences:
        if record.reads_in_flight >= MSHRS:
            busy[record.fenced] += 1
    times = {fenced: [r.time() for r in reconf.fences if r.fenced == fenced and r.reads_in_flight >= MSHRS] for fenced in busy}
    for fenced, values in times.items():
        if values:
            harness.log.info(
                "fence to %s banks with %d READs in flight: worst %d cycles over %d fences, target %d",
                "two" if fenced else "four",
                MSHRS,
                max(values),
                len(values),
                FENCE_TARGET,
            )
    if not busy[True] or not busy[False]:
        raise AssertionError(f"fences with all {MSHRS} MSHRs busy: {busy[True]} to two banks, {busy[False]} to four")
    worst = max(times[True] + times[False])
    harness.log.info("fence time with all %d MSHRs busy against a 20-cycle L2: worst %d cycles, target %d", MSHRS, worst, FENCE_TARGET)
    await judge(harness, reconf, name)


@cocotb.test()
async def fence_write_refused(dut):
    """A second BANKS write while STATUS.FENCING is set is refused, and a write of the map in force starts nothing."""
    name = "fence_write_refused"
    rng = random.Random(SEED * 7919 + 3)
    base = streams.DATA_BASE + 0x70_0000
    program = []
    spans = []
    for burst in range(4):
        first = len(program)
        program += miss_burst(rng, 40, base + 0x1_0000 * burst)
        spans.append((first, len(program)))
    harness = make(dut, rng.getrandbits(32), program, l2=L2Config(latency=20, request_ready=1.0))
    entries = harness.core.stream
    harness.core.stream = []
    reconf = Reconfigurer(harness, VARIANT)
    await start(dut, harness)
    await reconf.read_state()
    for first, end in spans:
        harness.core.stream.extend(entries[first:end])

        # Write the map already requested, which must start nothing
        same = await register(harness, BANKS_ADDRESS, BANKS_FENCED if reconf.fenced else 0)
        status = await register(harness, STATUS)
        if same.error or status.rdata & STATUS_FENCING:
            raise AssertionError(
                f"a BANKS write of the map in force at cycle {same.issued} answered error {int(same.error)} "
                f"and STATUS {status.rdata:#x} after it"
            )
        record = await reconf.fence(not reconf.fenced, write_again=True, trigger=lambda: reads_in_flight(harness) >= 8)
        if record.refused_write is None:
            raise AssertionError(f"no second BANKS write was made during the fence at cycle {record.accepted}")
        await until(harness, lambda: harness.core.retired >= end, 20000, "retirement of the burst")
    refused = sum(1 for r in reconf.fences if r.refused_write is not None and r.refused_write.error)
    harness.log.info("%d of %d second BANKS writes during a fence were refused", refused, len(reconf.fences))
    await judge(harness, reconf, name)


@cocotb.test()
async def fence_under_traffic(dut):
    """Random fences and mode switches during a random stream with remote writes."""
    name = "fence_under_traffic"
    rng = random.Random(SEED * 7919 + 4)
    lines = streams.line_pool(rng, 40, span_pages=8)
    program = streams.random_ops(rng, 2500, lines, misaligned=0.2, limit=48)
    harness = make(dut, rng.getrandbits(32), program, l2=L2Config(latency=20, request_ready=0.8, fill_jitter=6))
    agent = RemoteAgent(harness, lines, list(range(56, 64)), 0.04)
    reconf = Reconfigurer(harness, VARIANT)
    await start(dut, harness)
    reconf.start(rng, harness.core.done, gaps=(40, 300), fences=True)
    await until(harness, lambda: harness.core.done() or not reconf.running(), 400000, "retirement of the program")
    await reconf.stop()
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    directions = {record.fenced for record in reconf.fences}
    harness.log.info("%d fences, %d mode switches, %d remote writes", len(reconf.fences), len(reconf.switches), agent.done)
    if directions != {True, False}:
        raise AssertionError(f"the stream saw {len(reconf.fences)} fences, not one in each direction")
    coverage.sample_stats(harness)
    await judge(harness, reconf, name)


@cocotb.test()
async def switch_while_pending(dut):
    """A second MODE write while the L2 holds the WRITE_ACKs that the first switch waits for."""
    name = "switch_while_pending"
    rng = random.Random(SEED * 7919 + 5)
    lines = streams.line_pool(rng, 24, span_pages=4)
    program = streams.random_ops(rng, 2000, lines, full_length=True, store_fraction=0.5, misaligned=0.2)
    harness = make(dut, rng.getrandbits(32), program, l2=L2Config(latency=20, request_ready=0.8))
    reconf = Reconfigurer(harness, VARIANT)
    hold = {"on": False}
    harness.l2.hold_response = lambda response: hold["on"] and response.op == L2_WRITE_ACK
    await start(dut, harness)
    await reconf.read_state()
    pairs = 0
    while pairs < 8 and not harness.core.done():
        await cycles(harness, rng.randint(20, 150))

        # Hold the acknowledgements so that the first switch stays pending
        hold["on"] = True
        await until(harness, lambda: any(r.blocked for r in harness.l2.responses) or harness.core.done(), 4000, "a held WRITE_ACK")
        if harness.core.done():
            break
        first = await reconf.write_mode(not reconf.tso, reconf.ssbd)
        await reconf.follow(first, reads=rng.randint(1, 10))
        if first.shown is not None:
            raise AssertionError(f"the switch at cycle {first.accepted} ended while the L2 held its WRITE_ACKs")
        if rng.random() < 0.5:
            second = await reconf.write_mode(reconf.tso, not reconf.ssbd)
        else:
            second = await reconf.write_mode(not reconf.tso, reconf.ssbd)
        await reconf.follow(second, reads=rng.randint(1, 10))
        hold["on"] = False
        harness.l2.release_responses()
        await reconf.follow(second)
        pairs += 1
    harness.log.info("%s: %d MODE writes while a switch was pending", name, pairs)
    if pairs < 8:
        raise AssertionError(f"only {pairs} MODE writes while a switch was pending before the program retired")
    await judge(harness, reconf, name)
