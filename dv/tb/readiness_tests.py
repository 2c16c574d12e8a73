# Issue readiness, bank slots and the commit path

import os
import random

import cocotb
from cocotb.triggers import Timer

from ..model.refmodel import LOAD, STORE, MemOp
from . import streams
from .core import DISPATCHED, ISSUED, PENDING, CoreConfig
from .l2 import L2Config
from .reconfig import BANKS_ADDRESS, Reconfigurer, check_write_log, match_write_log
from .registers import COUNTER_BASE
from .structs import L2_PROBE, L2_RSP, LOAD_DATA, REG_REQ, SLICES, unpack_array, unpack_complete
from .top_tests import STATUS, RemoteAgent, cycles, drain, finish, make, register, start, until, warm

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")
BASE = streams.DATA_BASE + 0xC0_0000

# Reroute queue entries per slice (reroute_depth of the variant)
REROUTE_DEPTH = 6 if VARIANT == "a" else 3
FENCE_BOUND = 3000
FLUSH_OFFSETS = 8
STATUS_DRAINED = (1 << 3) | (1 << 4)

LOADS_COUNTER = COUNTER_BASE
STORES_COUNTER = COUNTER_BASE + 8
REROUTES_COUNTER = COUNTER_BASE + 8 * 5
MISSES_COUNTER = COUNTER_BASE + 8 * 7

# Inputs held at zero for a moment in every cycle, and the outputs that must not follow them
QUIET_INPUTS = (
    "issue_valid_i",
    "issue_i",
    "dispatch_valid_i",
    "flush_valid_i",
    "commit_i",
    "l2_rsp_valid_i",
    "l2_req_ready_i",
    "redispatch_ready_i",
    "reg_req_valid_i",
    "sfence_valid_i",
    "ptw_rsp_valid_i",
)
REGISTERED_READY = ("issue_ready_o", "sfence_ready_o", "reg_req_ready_o")


def seed_for(number):
    return 1000 * SEED + number


def full_rate(**options):
    settings = dict(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        group_sizes=(4,),
        load_commit_limits=(4,),
        issue_window=48,
    )
    settings.update(options)
    return CoreConfig(**settings)


def home_bank(va, port):
    """The bank that serves an access issued on a port: its own bank, or in variant B the bank of its pair with the port's low bit."""
    if VARIANT == "b":
        return 2 * ((va >> 6) & 1) + (port & 1)
    return (va >> 6) & 3


def target_lines(count, base):
    """Lines of bank 2 (pair 1 in variant B), each in a set of its own."""
    if VARIANT == "b":
        return [base + 0x80 * index + 0x40 for index in range(count)]
    return [base + 0x100 * index + 0x80 for index in range(count)]


def wrong_port(core, uop, port):
    """Issue slot seq % 4, so that most µops reach their bank through a reroute queue."""
    return uop.seq % SLICES


async def counter(harness, address):
    access = await register(harness, address)
    if access.error:
        raise AssertionError(f"counter read at {address:#x} answered with an error")
    return access.rdata


def delta(after, before):
    return (after - before) & 0xFFFF_FFFF


class Handshake:
    """Checks the issue handshake in every cycle.

    Readiness must come from registered state, so the test drives every
    input to zero for a moment after the inputs of the cycle have settled,
    reads the ready outputs, and restores the inputs before the edge.
    """

    def __init__(self, harness):
        self.harness = harness
        self.env = harness.env
        self.active = True
        self.checked = 0
        self.failures = []
        self.ready = {}
        self.valid = {}
        self.fired = {}
        self.offers = [None] * SLICES
        harness.env.cycle_hooks.append(self.tick)

    async def probe(self):
        env = self.env
        bus = env.bus
        if not self.active or env.in_reset:
            return
        self.offers = list(self.harness.core.ports)
        before = {name: bus.get(name) for name in REGISTERED_READY}
        for name in QUIET_INPUTS:
            bus.handles[name].value = 0
        await Timer(1, unit="ns")
        quiet = {name: bus.get(name) for name in REGISTERED_READY}
        applied = all(bus.get(name) == 0 for name in QUIET_INPUTS)
        for name in QUIET_INPUTS:
            bus.handles[name].value = bus.written[name]
        await Timer(1, unit="ns")
        if not applied:
            env.error("the inputs could not be held at zero inside the cycle, so readiness cannot be checked")
        self.checked += 1
        for name in REGISTERED_READY:
            if quiet[name] != before[name]:
                self.fail(
                    f"{name} is {before[name]:#x} under the inputs of the cycle and {quiet[name]:#x} with every "
                    "input at zero, so it does not come from registered state alone"
                )

    def fail(self, text):
        text = f"cycle {self.env.cycle}: {text}"
        if len(self.failures) < 20:
            self.harness.log.error(text)
        self.failures.append(text)

    def tick(self):
        if self.env.in_reset:
            return
        bus = self.env.bus
        cycle = self.env.cycle
        ready = bus.get("issue_ready_o")
        valid = bus.get("issue_valid_i")
        self.ready[cycle] = ready
        self.valid[cycle] = valid
        self.fired[cycle] = ready & valid

        # Check that both halves of a pair-issued store go together
        offers = self.offers
        for port in range(0, SLICES, 2):
            uop = offers[port]
            if uop is None or not uop.pair or offers[port + 1] is not uop or (valid >> port) & 3 != 3:
                continue
            halves = (self.fired[cycle] >> port) & 3
            if halves in (1, 2):
                self.fail(f"{uop.describe()}: only one half of the pair-issued store accepted on ports {port} and {port + 1}")

    def check(self):
        if self.checked == 0:
            raise AssertionError("the handshake was never checked")
        self.harness.log.info("issue handshake checked in %d cycles, %d failures", self.checked, len(self.failures))
        if self.failures:
            raise AssertionError(f"{len(self.failures)} handshake failures: " + "; ".join(self.failures[:3]))


async def start_checked(dut, harness, reset_cycles=8):
    """Reset and run the cycle loop with the handshake checked in every cycle."""
    handshake = Handshake(harness)
    await start(dut, harness, reset_cycles, probe=handshake.probe)
    return handshake


def reroute_stats(handshake, first, last):
    """Cycles in a range with every port offered, with all four accepted, and readiness withheld from an offer."""
    offered_all = full = withheld = returns = 0
    previous = 0xF
    for cycle in range(first, last + 1):
        valid = handshake.valid.get(cycle, 0)
        ready = handshake.ready.get(cycle, 0)
        offered_all += valid == 0xF
        full += handshake.fired.get(cycle, 0) == 0xF
        withheld += bin(valid & ~ready & 0xF).count("1")
        returns += bin(ready & ~previous & 0xF).count("1")
        previous = ready
    return offered_all, full, withheld, returns


# Full-rate issue into one bank's reroute queues


async def one_bank_loads(dut, name, seed):
    """Warm 16 lines of bank 2 (pair 1 in variant B), then issue 480 loads of them four a cycle on every port.

    Returns the harness, the handshake checker, the core of the load phase,
    its first and last cycles, and the counter deltas of the phase.
    """
    rng = random.Random(seed)
    lines = target_lines(16, BASE)
    harness = make(dut, seed, [], core=CoreConfig(mispredict=0.0))
    handshake = await start_checked(dut, harness)
    await warm(harness, lines)

    # Loads only, so that no other source takes a slot of the bank
    program = [MemOp(LOAD, rng.choice(lines) + 8 * rng.randrange(8), 8, is_unsigned=rng.random() < 0.5) for _ in range(480)]
    before = [await counter(harness, address) for address in (LOADS_COUNTER, REROUTES_COUNTER, MISSES_COUNTER)]
    core = harness.new_phase(program, streams.plain_stream(program), core=full_rate(offset_mode="signed"))
    core.port_filter = wrong_port
    first = harness.env.cycle
    harness.log.info("%s: %d loads of %d lines of one bank issued on every port", name, len(program), len(lines))
    await until(harness, core.done, 40000, "retirement of the loads")
    last = harness.env.cycle
    after = [await counter(harness, address) for address in (LOADS_COUNTER, REROUTES_COUNTER, MISSES_COUNTER)]
    counts = [delta(late, early) for late, early in zip(after, before)]
    offered_all, full, withheld, _ = reroute_stats(handshake, first, last)
    rerouted = sum(1 for uop in core.retired_loads.values() if home_bank(uop.op.va, uop.issues[-1][1]) != uop.issues[-1][1])
    harness.log.info(
        "%d loads in %d cycles, %d rerouted, counters: %d loads, %d reroutes, %d misses; %d cycles with all ports "
        "offered, %d with all four accepted, %d offers held by readiness",
        len(program), last - first, rerouted, *counts, offered_all, full, withheld,
    )
    if full < 1 or withheld < 50:
        raise AssertionError(f"the stream did not fill the reroute queues ({full} cycles with four accepted, {withheld} offers held)")
    return harness, handshake, core, rng, lines, counts


@cocotb.test()
async def reroute_bound(dut):
    """Loads of one bank issued four a cycle on every port, each judged against the reroute bound."""
    name = "reroute_bound"
    harness, handshake, core, _, _, _ = await one_bank_loads(dut, name, seed_for(6))

    # No fill, probe, write-buffer update or replay takes a slot of the bank (h = 0)
    late = []
    home_late = []
    delays = []
    for uop in core.retired_loads.values():
        issue, port, _ = uop.issues[-1]
        data = uop.first_data_cycle - issue
        done = uop.complete_cycle - issue
        if home_bank(uop.op.va, port) == port:
            if uop.cycle4 != "data" or data != 4:
                home_late.append(f"{uop.describe()} on port {port}: cycle 4 shows {uop.cycle4}, data after {data} cycles")
            continue
        delays.append(data)
        if data > 4 + (REROUTE_DEPTH - 1) + 2 or done > 4 + (REROUTE_DEPTH - 1) + 4:
            late.append(f"{uop.describe()} on port {port} in cycle {issue}: data after {data}, completion after {done} cycles")
    histogram = {delay: delays.count(delay) for delay in sorted(set(delays))}
    harness.log.info("rerouted loads, cycles from issue to first data: %s (bound %d)", histogram, 4 + (REROUTE_DEPTH - 1) + 2)
    failures = []
    if late:
        failures.append(f"{len(late)} rerouted loads past the bound of 4 + {REROUTE_DEPTH - 1} cycles to E2: " + "; ".join(late[:3]))
    if home_late:
        failures.append(f"{len(home_late)} loads on their bank's port without data in cycle 4: " + "; ".join(home_late[:3]))
    handshake.check()
    if failures:
        raise AssertionError("; ".join(failures))
    finish(harness, name)


@cocotb.test()
async def reroute_full_rate(dut):
    """Four µops a cycle, all for bank 2 (pair 1 in variant B), issued on every port, loads first and then stores as well."""
    name = "reroute_full_rate"
    harness, handshake, core, rng, lines, counts = await one_bank_loads(dut, name, seed_for(1))
    loads, reroutes, misses = counts
    rerouted = sum(1 for uop in core.retired_loads.values() if home_bank(uop.op.va, uop.issues[-1][1]) != uop.issues[-1][1])
    failures = []
    if loads != len(core.retired_loads) or reroutes != rerouted or misses != 0:
        failures.append(
            f"counters show {loads} loads, {reroutes} reroutes and {misses} misses for {len(core.retired_loads)} loads, "
            f"{rerouted} rerouted, all hits"
        )
    if core.stats["redispatches"]:
        failures.append(f"{core.stats['redispatches']} redispatch requests in a stream of loads with no store")

    # Mix stores into the same bank, issued on every port as well
    program = []
    for _ in range(360):
        line = rng.choice(lines)
        if rng.random() < 0.4:
            size = rng.choice((1, 2, 4, 8))
            program.append(MemOp(STORE, line + size * rng.randrange(8 // size) + 8 * rng.randrange(6), size, rng.getrandbits(8 * size)))
        else:
            program.append(MemOp(LOAD, line + 8 * rng.randrange(6), 8, is_unsigned=rng.random() < 0.5))
    stores = sum(1 for op in program if op.is_store)
    stores_before = await counter(harness, STORES_COUNTER)
    core = harness.new_phase(program, streams.plain_stream(program), core=full_rate(offset_mode="signed"))
    core.port_filter = wrong_port
    store_issues = {"count": 0}
    core.listeners.append(lambda event, uop, detail: store_issues.__setitem__("count", store_issues["count"] + 1) if event == "issue" and uop.op.is_store else None)
    first = harness.env.cycle
    harness.log.info("%s: phase 2, %d loads and %d stores of the same lines on every port", name, len(program) - stores, stores)
    await until(harness, core.done, 40000, "retirement of the loads and stores")
    await drain(harness)
    last = harness.env.cycle
    store_parts = delta(await counter(harness, STORES_COUNTER), stores_before)
    offered_all, full, withheld, returns = reroute_stats(handshake, first, last)
    harness.log.info(
        "phase 2: %d store issues, %d store parts counted, %d redispatches, %d cycles with all four accepted, %d offers held",
        store_issues["count"], store_parts, core.stats["redispatches"], full, withheld,
    )

    # A pair-issued store counts once, and no store executes twice for one issue
    if not stores <= store_parts <= store_issues["count"]:
        failures.append(f"{store_parts} store parts counted for {stores} stores issued {store_issues['count']} times")
    failures += check_write_log(harness)
    handshake.check()
    if failures:
        raise AssertionError("; ".join(failures[:4]))
    finish(harness, name)


@cocotb.test()
async def reroute_under_backpressure(dut):
    """One-bank reroute traffic while fills, probes, write-buffer updates and replays take the bank's slots."""
    name = "reroute_under_backpressure"
    rng = random.Random(seed_for(2))
    warm_lines = target_lines(8, BASE + 0x1_0000)
    cold_lines = [line for page in range(4) for line in target_lines(8, BASE + 0x2_0000 + 0x1_0000 * page)]
    lines = warm_lines + cold_lines
    l2 = L2Config(latency=20, fill_jitter=6, request_ready=0.8)
    harness = make(dut, seed_for(2), [], core=CoreConfig(mispredict=0.0), l2=l2)
    handshake = await start_checked(dut, harness)
    await warm(harness, warm_lines)

    program = streams.random_ops(rng, 700, lines, full_length=True, store_fraction=0.35, misaligned=0.1, limit=48)
    core = harness.new_phase(program, streams.plain_stream(program), core=full_rate(offset_mode="signed", commit_rate=0.9))
    core.port_filter = wrong_port
    agent = RemoteAgent(harness, lines, list(range(56, 64)), 0.04)
    l2_before = dict(harness.l2.stats)
    first = harness.env.cycle
    harness.log.info("%s: %d loads and stores of %d lines of one bank issued on every port", name, len(program), len(lines))
    await until(harness, core.done, 100000, "retirement of the stream")
    last = harness.env.cycle
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)

    offered_all, full, withheld, returns = reroute_stats(handshake, first, last)
    fills = harness.l2.stats["fills"] - l2_before["fills"]
    probes = harness.l2.stats["probes"] - l2_before["probes"]
    stats = core.stats
    harness.log.info(
        "%d cycles: %d fills, %d probes, %d remote writes, %d redispatches, %d cycles with all four accepted, "
        "%d offers held by readiness, readiness returned %d times",
        last - first, fills, probes, agent.done, stats["redispatches"], full, withheld, returns,
    )
    failures = check_write_log(harness)
    if fills < 10 or probes < 10 or withheld < 100 or returns < 20:
        failures.append(f"the bank was not kept busy ({fills} fills, {probes} probes, {withheld} offers held, {returns} returns)")
    handshake.check()
    if failures:
        raise AssertionError("; ".join(failures[:4]))
    finish(harness, name)


# Throughput after readiness returns


@cocotb.test()
async def readiness_return_rate(dut):
    """A conflict-free load stream while probes take a bank slot every few cycles."""
    name = "readiness_return_rate"
    rng = random.Random(seed_for(3))
    base = BASE + 0x4_0000
    if VARIANT == "b":
        lines = [base + 64 * index for index in range(32)]
        program = []
        for index in range(4000):
            port = index % 4
            line = lines[2 * ((index // 4) % 16) + port // 2]
            program.append(MemOp(LOAD, line + 8 * (index % 8), 8))
    else:
        program = streams.conflict_free_loads(4000, base=base)
        lines = sorted({op.va & ~0x3F for op in program})
    harness = make(dut, seed_for(3), [], core=CoreConfig(mispredict=0.0))
    handshake = await start_checked(dut, harness)
    await warm(harness, lines)

    # Probe lines of every bank that the loads never touch
    probe_lines = [base + 0x1_0000 + 0x100 * index + 0x40 * bank for index in range(8) for bank in range(4)]
    bus = harness.env.bus
    probes = []

    def probe_taken():
        if bus.get("l2_rsp_valid_i") and bus.get("l2_rsp_ready_o"):
            response = L2_RSP.unpack(bus.get("l2_rsp_i"))
            if response.op == L2_PROBE:
                probes.append((harness.env.cycle, response.line))

    state = {"next": 0, "on": False, "sent": 0}

    def inject():
        now = harness.env.cycle
        if not state["on"] or now < state["next"] or harness.l2.remote_active:
            return
        line = probe_lines[state["sent"] % len(probe_lines)]
        pa = line + rng.randrange(64)
        value = rng.getrandbits(8)
        harness.l2.remote_write({pa: value}, on_done=lambda write, pa=pa, value=value: harness.model.remote_write(pa, value))
        state["sent"] += 1
        state["next"] = now + rng.randint(5, 10)

    harness.env.cycle_hooks += [probe_taken, inject]
    config = full_rate(offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.port_filter = lambda core, uop, port: uop.seq % SLICES
    await until(harness, lambda: len(core.issue_cycles) >= 200, 2000, "the stream at full rate")
    state["on"] = True
    first = harness.env.cycle
    await until(harness, lambda: len(core.issue_cycles) >= len(program) - 200, 40000, "the probed stream")
    last = harness.env.cycle
    state["on"] = False
    await until(harness, core.done, 40000, "retirement of the stream")
    await until(harness, lambda: not harness.l2.remote_active, 5000, "remote writes")

    # Judge only cycles in which the core offered on every port
    taken = sorted(cycle for cycle, _ in probes if first <= cycle <= last)
    judged = [cycle for cycle in range(first, last + 1) if handshake.valid.get(cycle) == 0xF]
    withheld = {port: 0 for port in range(SLICES)}
    stretches = {port: 0 for port in range(SLICES)}
    runs = []
    run = None
    for cycle in judged:
        ready = handshake.ready[cycle]
        previous = handshake.ready.get(cycle - 1, 0xF)
        for port in range(SLICES):
            withheld[port] += not (ready >> port) & 1
            stretches[port] += (previous >> port) & 1 and not (ready >> port) & 1
        if ready == 0xF and previous != 0xF:
            run = [cycle, 0, 0]
            runs.append(run)
        elif ready != 0xF:
            run = None
        if run is not None:
            run[1] += 1
            run[2] += bin(handshake.fired[cycle]).count("1")
    issued = sum(bin(handshake.fired[cycle]).count("1") for cycle in judged)
    rates = [loads / length for _, length, loads in runs]

    # A probe of line L takes a slot of bank L[1:0], or of both banks of pair L[0] in variant B
    probed = {port: 0 for port in range(SLICES)}
    for cycle, line in probes:
        if first <= cycle <= last:
            for port in range(SLICES):
                probed[port] += (port >> 1 == line & 1) if VARIANT == "b" else port == line & 3
    harness.log.info(
        "%s: %d probes taken in %d cycles, %d cycles judged with every port offered, %d loads issued in them (%.3f a cycle)",
        name, len(taken), last - first, len(judged), issued, issued / max(1, len(judged)),
    )
    harness.log.info(
        "readiness returned %d times; loads a cycle from each return until readiness was next withheld: min %.3f, mean %.3f",
        len(runs), min(rates, default=0.0), sum(rates) / max(1, len(rates)),
    )
    harness.log.info("each port: probes of its bank %s, stretches of withheld readiness %s, cycles withheld %s", probed, stretches, withheld)
    failures = []
    if len(taken) < 100 or len(judged) < (last - first) * 0.8 or len(runs) < 50:
        failures.append(f"the stream was not probed at full rate ({len(taken)} probes, {len(judged)} of {last - first} cycles judged, {len(runs)} returns)")
    slow = [run for run, rate in zip(runs, rates) if rate < 4.0]
    if slow:
        failures.append(f"{len(slow)} runs after readiness returned issued fewer than 4 loads a cycle, first at cycle {slow[0][0]}")

    # A probe of a variant B pair takes the same slot of both banks, so both ports of the pair lose it together
    if VARIANT == "b":
        split = [cycle for cycle in judged if (handshake.ready[cycle] ^ handshake.ready[cycle] >> 1) & 0x5]
        harness.log.info("cycles in which the two ports of a pair differ in readiness: %d", len(split))
        if split:
            failures.append(f"the ports of a pair differ in readiness in {len(split)} cycles, first {split[:4]}")

    # Readiness is withheld only for slots that another source takes, and nothing but the probes takes one here
    extra = [port for port in range(SLICES) if stretches[port] > probed[port]]
    if extra:
        failures.append(f"ports {extra} withheld readiness {[stretches[port] for port in extra]} times for {[probed[port] for port in extra]} probes of their bank")
    handshake.check()
    if failures:
        raise AssertionError("; ".join(failures))
    finish(harness, name)


# Flushes at every offset from issue, with a bank fence


class FlushInjector:
    """Flushes from a µop issued a chosen number of cycles earlier, the number rotating over the offsets.

    Every removed µop must stay silent from the cycle after its flush: no
    load return and no completion names it.
    """

    def __init__(self, harness, rng, gap=(6, 10)):
        self.harness = harness
        self.rng = rng
        self.gap = gap
        self.active = False
        self.offset = 0
        self.next_cycle = 0
        self.tries = 0
        self.flushes = 0
        self.hits = {offset: 0 for offset in range(FLUSH_OFFSETS)}
        self.rerouted_hits = {offset: 0 for offset in range(FLUSH_OFFSETS)}
        self.banks = set()
        self.fence_writes = 0
        self.fence_due = None
        self.fence_flushes = []
        self.dead_rob = {}
        self.dead_lq = {}
        self.failures = []
        harness.env.cycle_hooks.append(self.tick)
        harness.core.listeners.append(self.on_core)

    def on_core(self, event, uop, detail):
        if event != "flush":
            return
        core = self.harness.core
        now = self.harness.env.cycle
        index = core.index_of(uop)
        self.flushes += 1
        for removed in core.window[index:]:
            if removed.state == PENDING:
                continue
            self.dead_rob[removed.rob_id] = now
            if removed.is_lq:
                self.dead_lq[removed.lq_id] = now
            if removed.state != ISSUED or removed.issue_cycle is None:
                continue
            offset = now - removed.issue_cycle
            if offset < FLUSH_OFFSETS:
                port = removed.issues[-1][1]
                self.hits[offset] += 1
                self.banks.add(home_bank(removed.op.va, port))
                if home_bank(removed.op.va, port) != port:
                    self.rerouted_hits[offset] += 1

    def fail(self, text):
        text = f"cycle {self.harness.env.cycle}: {text}"
        if len(self.failures) < 20:
            self.harness.log.error(text)
        self.failures.append(text)

    def check_outputs(self):
        env = self.harness.env
        bus = env.bus
        core = self.harness.core
        now = env.cycle

        # Returns and completions that name a removed µop
        valid = bus.get("load_data_valid_o")
        if valid:
            words = unpack_array(bus.get("load_data_o"), LOAD_DATA.width, SLICES)
            for port in range(SLICES):
                data = LOAD_DATA.unpack(words[port])
                if not (valid >> port) & 1:
                    continue

                # A return, cancelled or not, comes no earlier than cycle 4 after the issue of the load it names
                removed = self.dead_lq.get(data.lq_id)
                live = core.find_load(data.lq_id)
                fresh = live is not None and live.issue_cycle is not None and now >= live.issue_cycle + 4
                if removed is not None and removed < now and not fresh:
                    kind = "cancelled return" if data.cancel else "load data"
                    self.fail(f"{kind} on port {port} names lq {data.lq_id:#x}, whose load a flush removed in cycle {removed}")
        word = bus.get("complete_o")
        if word:
            loads, others = unpack_complete(word)
            for slot in loads + others:
                if not slot.valid:
                    continue
                removed = self.dead_rob.get(slot.rob_id)
                live = core.find_rob(slot.rob_id)
                if removed is not None and removed < now and (live is None or live.dispatch_cycle is None or live.dispatch_cycle <= removed):
                    self.fail(f"completion names rob {slot.rob_id}, whose µop a flush removed in cycle {removed}")

    def tick(self):
        env = self.harness.env
        if env.in_reset:
            return
        self.check_outputs()
        if not self.active:
            return
        core = self.harness.core
        flush_cycle = env.cycle + 1

        # Flush from the oldest issued µop 1 to 8 cycles after each BANKS write, the delay rotating from fence to fence
        bus = env.bus
        if bus.get("reg_req_valid_i") and bus.get("reg_req_ready_o"):
            request = REG_REQ.unpack(bus.get("reg_req_i"))
            if request.write and request.addr == BANKS_ADDRESS:
                self.fence_due = env.cycle + 1 + self.fence_writes % FLUSH_OFFSETS
                self.fence_writes += 1
        if self.fence_due == flush_cycle:
            self.fence_due = None
            issued = [uop for uop in core.window[: core.dispatch_ptr] if uop.state == ISSUED and not uop.wrong_path and not uop.is_fence]
            if issued:
                core.pending_flushes.append((issued[0], False, "fence_offset", flush_cycle))
                self.fence_flushes.append(flush_cycle)
                return
        if env.cycle < self.next_cycle:
            return
        pending = {id(entry[0]) for entry in core.pending_flushes}
        if self.offset == 0:
            candidates = [uop for uop in core.ports if uop is not None and uop.state == DISPATCHED and not uop.wrong_path]
        else:
            candidates = [
                uop
                for uop in core.window[: core.dispatch_ptr]
                if uop.state == ISSUED and uop.issue_cycle == flush_cycle - self.offset and not uop.wrong_path
            ]
        candidates = [uop for uop in candidates if id(uop) not in pending and core.index_of(uop) is not None]
        self.tries += 1
        if candidates:
            target = self.rng.choice(candidates)
            core.pending_flushes.append((target, False, "offset", flush_cycle))
        if candidates or self.tries >= 4:
            self.offset = (self.offset + 1) % FLUSH_OFFSETS
            self.tries = 0
            self.next_cycle = env.cycle + self.rng.randint(*self.gap)


@cocotb.test()
async def flush_offsets_with_fence(dut):
    """Flushes land at every offset from issue on rerouted µops of every bank while the map goes to two banks and back."""
    name = "flush_offsets_with_fence"
    rng = random.Random(seed_for(4))
    lines = streams.line_pool(rng, 32, base=BASE + 0x5_0000, span_pages=8)
    program = streams.random_ops(rng, 900, lines, full_length=True, store_fraction=0.4, misaligned=0.1)
    l2 = L2Config(latency=20, fill_jitter=4, request_ready=0.9)
    harness = make(dut, seed_for(4), program, core=full_rate(issue_rate=0.9, commit_rate=0.8, offset_mode="signed"), l2=l2)

    # Send four µops in ten to a port other than their bank's
    def scatter(core, uop, port):
        if core.rng.random() >= 0.4:
            return port
        if core.config.variant == "b":
            return 2 * (1 - ((uop.op.va >> 6) & 1)) + core.rng.randrange(2)
        return core.rng.choice([other for other in range(SLICES) if other != port])

    harness.core.port_filter = scatter
    reconf = Reconfigurer(harness, VARIANT)
    injector = FlushInjector(harness, rng)
    handshake = await start_checked(dut, harness)
    await reconf.read_state()
    injector.active = True
    harness.log.info("%s: %d µops of %d lines, flushes every 6 to 10 cycles", name, len(program), len(lines))
    for index in range(FLUSH_OFFSETS):
        fenced = index % 2 == 0
        await cycles(harness, rng.randint(30, 80))
        if harness.core.done():
            raise AssertionError(f"the stream retired before fence {index}")
        record = await reconf.fence(fenced)
        harness.log.info("fence to %s banks: %d cycles, %d flushes so far", "two" if fenced else "four", record.time(), injector.flushes)
    await until(harness, harness.core.done, 200000, "retirement of the stream")
    injector.active = False
    await drain(harness)

    harness.log.info(
        "%d flushes; removed µops issued 0 to %d cycles before their flush: %s, rerouted ones: %s, banks %s",
        injector.flushes, FLUSH_OFFSETS - 1, injector.hits, injector.rerouted_hits, sorted(injector.banks),
    )
    failures = list(injector.failures)
    failures += check_write_log(harness)
    missed = [offset for offset in range(FLUSH_OFFSETS) if injector.hits[offset] < 3 or injector.rerouted_hits[offset] < 1]
    if missed:
        failures.append(f"flushes did not land on rerouted µops at offsets {missed}")
    if len(injector.banks) < 4:
        failures.append(f"flushed µops reached banks {sorted(injector.banks)} only")
    during = [cycle for cycle in injector.fence_flushes if any(record.accepted < cycle <= record.done for record in reconf.fences)]
    harness.log.info("flushes 1 to %d cycles after a BANKS write: %d, %d of them before STATUS showed the fence ended", FLUSH_OFFSETS, len(injector.fence_flushes), len(during))
    if len(injector.fence_flushes) < FLUSH_OFFSETS - 1 or not during:
        failures.append(f"only {len(injector.fence_flushes)} flushes followed a BANKS write, {len(during)} during the fence")
    late = [record.time() for record in reconf.fences if record.time() > FENCE_BOUND]
    if late:
        failures.append(f"fences took {late} cycles, bound {FENCE_BOUND}")
    handshake.check()
    if failures:
        raise AssertionError("; ".join(failures[:4]))
    reconf.finish()
    finish(harness, name)


# Store visibility across the commit path


def visibility_segment(rng, lines, many):
    """Back-to-back stores to one line, then to many lines, each followed by loads of their bytes."""
    ops = []
    line = rng.choice(lines)
    for _ in range(8):
        size = rng.choice((1, 2, 4, 8))
        ops.append(MemOp(STORE, line + size * rng.randrange(48 // size), size, rng.getrandbits(8 * size)))
    for _ in range(6):
        ops.append(MemOp(LOAD, line + 8 * rng.randrange(6), 8, is_unsigned=rng.random() < 0.5))
    targets = rng.sample(many, 8)
    for target in targets:
        ops.append(MemOp(STORE, target + 8 * rng.randrange(6), 8, rng.getrandbits(64)))
    for target in targets:
        ops.append(MemOp(LOAD, target + 8 * rng.randrange(6), 8, is_unsigned=rng.random() < 0.5))
    ops += streams.random_ops(rng, 16, lines + many, full_length=True, store_fraction=0.5, misaligned=0.0, limit=48)
    return ops


def order_failures(harness, carried, switches):
    """Stores dispatched while TSO applied must reach the L2 in program order, and no store passes a switch point."""
    core = harness.core
    stores = [(seq, core.retired_stores[seq]) for seq in sorted(core.retired_stores)]
    failures = []
    points = [(record.accepted, record.tso) for record in switches if not record.superseded]
    intervals = []
    for index, (accepted, tso) in enumerate(points):
        if tso:
            end = points[index + 1][0] if index + 1 < len(points) else None
            intervals.append((accepted, end))
    checked = 0
    for start, end in intervals:
        members = [(seq, carried.get(seq)) for seq, uop in stores if uop.dispatch_cycle > start and (end is None or uop.dispatch_cycle <= end)]
        highest = None
        for seq, span in members:
            if span is None:
                failures.append(f"store #{seq} was committed under TSO and carried by no WRITE")
                continue
            first, last = span
            if highest is not None and highest[1] > last:
                failures.append(f"under TSO, store #{seq} reached the L2 in WRITE {last} or earlier, before the older store #{highest[0]} (WRITE {highest[1]} or later)")
            if highest is None or first > highest[1]:
                highest = (seq, first)
            checked += 1
    for accepted, _ in points:
        older = [carried.get(seq) for seq, uop in stores if uop.dispatch_cycle <= accepted and carried.get(seq)]
        younger = [carried.get(seq) for seq, uop in stores if uop.dispatch_cycle > accepted and carried.get(seq)]
        if older and younger:
            latest_older = max(first for first, _ in older)
            earliest_younger = min(last for _, last in younger)
            if latest_older > earliest_younger:
                failures.append(
                    f"a store older than the switch at cycle {accepted} reached the L2 in WRITE {latest_older} or later, "
                    f"after a younger store in WRITE {earliest_younger} or earlier"
                )
    return failures, checked


def dispatched(core, seq):
    uop = core._find_seq(seq)
    return uop is not None and (uop.state != PENDING or uop.commit_cycle is not None)


@cocotb.test()
async def commit_path_visibility(dut):
    """Committed stores reach the L2 once and in order under RVWMO, TSO and across switches, with loads right behind them."""
    name = "commit_path_visibility"
    rng = random.Random(seed_for(5))
    lines = streams.line_pool(rng, 6, base=BASE + 0x6_0000, span_pages=2)
    many = streams.line_pool(rng, 24, base=BASE + 0x7_0000, span_pages=4)
    modes = [False, True, True, False, False, True, True, False]
    program = []
    spans = []
    for index, _ in enumerate(modes):
        first = len(program)
        program += visibility_segment(rng, lines, many)
        spans.append((first, len(program)))
    l2 = L2Config(latency=20, fill_jitter=4, request_ready=0.8)
    core = CoreConfig(mispredict=0.1, dispatch_rate=1.0, issue_rate=0.9, commit_rate=1.0, store_commit_limits=(2,))
    harness = make(dut, seed_for(5), program, core=core, l2=l2)
    entries = harness.core.stream
    harness.core.stream = []
    outcomes = harness.outcomes

    # Hold half the loads that read a store until 0 to 5 cycles after the store commits
    def timed(core, uop):
        if uop.op.is_store or uop.seq is None or uop.seq % 2:
            return True
        sources = outcomes[uop.seq].store_sources
        if not sources:
            return True
        store = core.retired_stores.get(max(sources))
        return store is not None and harness.env.cycle >= store.commit_cycle + (uop.seq // 2) % 6

    harness.core.issue_filter = timed
    reconf = Reconfigurer(harness, VARIANT)
    handshake = await start_checked(dut, harness)
    await reconf.read_state()
    if reconf.tso:
        await reconf.switch(False, reconf.ssbd)
    agent = RemoteAgent(harness, lines + many, list(range(56, 64)), 0.05)
    drained_reads = []
    for index, ((first, end), tso) in enumerate(zip(spans, modes)):
        harness.core.stream.extend(entries[first:end])
        if tso != reconf.tso:
            await until(harness, lambda first=first: dispatched(harness.core, first + 8), 4000, "dispatch of the segment")
            harness.log.info("segment %d: switch to %s with the older stores in flight", index, "TSO" if tso else "RVWMO")
            await reconf.switch(tso, reconf.ssbd)

        # Poll STATUS as fast as the bus allows until the segment has retired and its stores have drained
        begun = harness.env.cycle
        while True:
            status = await register(harness, STATUS)
            drained_reads.append((status.issued, status.rdata))
            if harness.core.retired >= end and status.rdata & STATUS_DRAINED == STATUS_DRAINED:
                break
            if harness.env.cycle - begun > 40000:
                raise AssertionError(f"segment {index} did not retire and drain in 40000 cycles")
        harness.log.info("segment %d retired and drained at cycle %d", index, harness.env.cycle)
    agent.active = False
    await until(harness, lambda: agent.outstanding == 0, 5000, "remote writes")
    await drain(harness)

    # Judge exactly-once and per-line order, global order under TSO and the switch points
    failures = check_write_log(harness)
    _, carried = match_write_log(harness)
    order, checked = order_failures(harness, carried, reconf.switches)
    failures += order

    # STATUS may show the stores drained only once every committed store has its WRITE_ACK
    acks = reconf.acks.ack_cycles
    early = []
    for issued, rdata in drained_reads:
        if rdata & STATUS_DRAINED != STATUS_DRAINED:
            continue
        acked = sum(1 for cycle in acks if cycle <= issued + 1)
        for seq, uop in harness.core.retired_stores.items():
            span = carried.get(seq)
            if uop.commit_cycle <= issued and span is not None and span[0] > acked:
                early.append(f"STATUS read at cycle {issued} shows every store drained, but store #{seq} committed at {uop.commit_cycle} has no WRITE_ACK")
                break
    failures += early
    switches = [record for record in reconf.switches if not record.superseded]
    harness.log.info(
        "%d WRITEs, %d stores judged for TSO order, %d switches, %d STATUS reads, %d remote writes",
        len(harness.l2.write_log), checked, len(switches), len(drained_reads), agent.done,
    )
    drained = sum(1 for _, rdata in drained_reads if rdata & STATUS_DRAINED == STATUS_DRAINED)
    harness.log.info("%d STATUS reads showed every store drained", drained)
    if checked < 60 or len(switches) < 4 or agent.done < 10 or drained < len(modes):
        failures.append(f"too little was judged ({checked} TSO stores, {len(switches)} switches, {agent.done} remote writes)")
    handshake.check()
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:4]))
    reconf.finish()
    finish(harness, name)


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "reroute_full_rate",
    "reroute_under_backpressure",
    "readiness_return_rate",
    "flush_offsets_with_fence",
    "commit_path_visibility",
    "reroute_bound",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {
    "reroute_bound": "the bank's own port is made ready between two reroutes, so a reroute behind others reaches E2 up to one slot per reroute ahead past 4 + q",
}
