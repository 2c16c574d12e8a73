# Directed tests of the review findings and the model counterexamples

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp, ReferenceModel
from ..model.sv48 import PAGE_4K, PRIV_S, PTE_A, PTE_D, PTE_R, PTE_W, PageTables, Xlate
from . import streams
from .core import COMPLETED, DISPATCHED, CoreConfig
from .l2 import L2Config
from .registers import COUNTER_BASE
from .structs import L2_FILL, L2_READ, L2_REQ, L2_WRITE_ACK, LINE_BYTES
from .top_tests import cycles, drain, finish, make, register, start, until, warm
from .walker import WalkerConfig

SEED = int(os.environ.get("CSL_SEED", "1"))
BASE = streams.DATA_BASE + 0x80_0000
FLAGS = PTE_R | PTE_W | PTE_A | PTE_D
REROUTE_COUNTER = COUNTER_BASE + 8 * 5
# Reroute queue entries of each variant (reroute_depth on the Interface page)
REROUTE_DEPTH = {"a": 6, "b": 3}


def seed_for(number):
    return 1000 * SEED + number


def line_of(address):
    return address // LINE_BYTES


def value_bytes(pa, size, value):
    return {pa + index: (value >> (8 * index)) & 0xFF for index in range(size)}


class Trace:
    """Every L2 model event with its cycle."""

    def __init__(self, harness):
        self.env = harness.env
        self.events = []
        self.by_event = {}
        harness.l2.listeners.append(self.record)

    def record(self, event, *args):
        entry = (self.env.cycle, event) + args
        self.events.append(entry)
        self.by_event.setdefault(event, []).append(entry)

    # Read one kind from its own list, because checks ask at every completion
    def of(self, event, line=None):
        entries = self.by_event.get(event, ())
        if line is None:
            return list(entries)
        return [entry for entry in entries if entry[2] == line]

    def first_cycle(self, event, line=None, alias=None):
        for entry in self.of(event, line):
            if alias is None or entry[3] == alias:
                return entry[0]
        return None


def expect_with_remote(harness, program, split, values):
    """Expected outcomes with another agent's write placed after program[:split].

    The test orders the write this way at the L2 (after the WRITEs of the
    older stores and before the younger loads issue), so the program-order
    model with the write applied at that point gives every expected value.
    """
    model = ReferenceModel(harness.memory, harness.tables, harness.xlate)
    outcomes = model.run(program[:split])
    for pa, value in values.items():
        model.memory.write_byte(pa, value)
    outcomes += model.run(program[split:])
    harness.model = model
    harness.outcomes[:] = outcomes


def gated(rules, background=None):
    """Issue filter: rules[seq]() must hold before that µop issues.

    Other µops issue when background(core) holds, and only while no gated
    µop that is free to go waits, so the gated µops are not crowded out.
    """

    def allow(core, uop):
        rule = rules.get(uop.seq)
        if rule is not None:
            return rule()
        if background is None:
            return True
        for seq, ready in rules.items():
            waiting = core._find_seq(seq)
            if waiting is not None and waiting.state == DISPATCHED and ready():
                return False
        return background(core)

    return allow


def completed(core, seq):
    uop = core._find_seq(seq)
    return uop is None or uop.state == COMPLETED


def busy_counter(harness, port):
    """Count the cycles in which one issue port accepted a µop."""
    counts = {"busy": 0, "cycles": 0, "on": False}

    def tick():
        if not counts["on"]:
            return
        bus = harness.env.bus
        counts["cycles"] += 1
        if (bus.get("issue_valid_i") & bus.get("issue_ready_o")) >> port & 1:
            counts["busy"] += 1

    harness.env.cycle_hooks.append(tick)
    return counts


def bank_lines(bank, count, base):
    """Lines of one bank in distinct sets."""
    return [base + 0x100 * index + 0x40 * bank for index in range(count)]


# Design-review finding 1


@cocotb.test()
async def wb_fill_same_set(dut):
    """Write-buffer updates and fills meeting on one set of one bank."""
    rng = random.Random(seed_for(1))
    lines = [BASE + 0x1_0000 + 0x4000 * index + 0x100 * 5 + 0x40 * 2 for index in range(7)]
    program = streams.random_ops(rng, 700, lines, full_length=True, store_fraction=0.5, misaligned=0.1)
    harness = make(dut, seed_for(1), program, l2=L2Config(latency=12, fill_jitter=8))
    set_lines = {line_of(line) for line in lines}
    commits = []
    meetings = []

    def on_core(event, uop, detail):
        if event == "commit" and uop.op.is_store:
            commits.append(harness.env.cycle)

    def on_l2(event, *args):
        if event == "fill" and args[0] in set_lines and commits and harness.env.cycle - commits[-1] <= 3:
            meetings.append(harness.env.cycle)

    harness.core.listeners.append(on_core)
    harness.l2.listeners.append(on_l2)
    harness.log.info("wb_fill_same_set: %d accesses to %d lines of one set in bank 2", len(program), len(lines))
    await start(dut, harness)
    await drain(harness)
    harness.log.info("fills to the set within 3 cycles after a store commit: %d", len(meetings))
    assert len(meetings) >= 10, f"only {len(meetings)} fills met a store commit to the set"
    finish(harness, "wb_fill_same_set")


# Design-review finding 4


@cocotb.test()
async def miss_remote_write(dut):
    """Committed store, miss on its line, remote write between the WRITE and the READ."""
    rng = random.Random(seed_for(4))
    line = BASE + 0x2_0000
    mine = rng.getrandbits(64)
    theirs = mine ^ (1 << 63 | rng.getrandbits(62) | 1)
    program = [
        MemOp(STORE, line, 8, mine),
        MemOp(LOAD, line + 32, 8),
        MemOp(LOAD, line, 8),
        MemOp(LOAD, line + 32, 8),
        MemOp(LOAD, line + 4, 4, is_unsigned=True),
    ]
    harness = make(dut, seed_for(4), program, core=CoreConfig(mispredict=0.0))
    remote = value_bytes(line, 8, theirs)
    expect_with_remote(harness, program, 2, remote)
    trace = Trace(harness)
    state = {"done": False}
    l2 = harness.l2

    def finished(write):
        state["done"] = True
        l2.hold_requests = False
        harness.log.info("cycle %d: remote write performed, requests open again", harness.env.cycle)

    def on_write(event, *args):
        if event == "write" and args[0] == line_of(line) and "started" not in state:
            state["started"] = harness.env.cycle
            harness.log.info("cycle %d: WRITE of the line accepted, holding requests for a remote write", harness.env.cycle)
            l2.hold_requests = True
            l2.remote_write(remote, on_done=finished)

    l2.listeners.append(on_write)
    core = harness.core
    core.issue_filter = gated({1: lambda: 0 in core.retired_stores, 2: lambda: state["done"], 3: lambda: state["done"], 4: lambda: state["done"]})
    await start(dut, harness)
    await drain(harness)

    write = trace.first_cycle("write", line_of(line))
    performed = trace.first_cycle("remote_write", line_of(line))
    read = trace.first_cycle("read", line_of(line))
    harness.log.info("WRITE at %s, remote write at %s, READ at %s", write, performed, read)
    assert write is not None and performed is not None and read is not None, "the stimulus did not take place"
    assert write < performed < read, "the remote write did not fall between the WRITE and the READ"
    finish(harness, "miss_remote_write")


# Design-review finding 9


@cocotb.test()
async def reroute_one_bank(dut):
    """Every port issues with a wrong bank, three of them into bank 2."""
    rng = random.Random(seed_for(9))
    target = bank_lines(2, 16, BASE + 0x3_0000)
    other = bank_lines(3, 4, BASE + 0x3_0000)
    harness = make(dut, seed_for(9), [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, target + other)
    before = await register(harness, REROUTE_COUNTER)

    program = []
    for _ in range(400):
        line = rng.choice(target) if rng.random() < 0.75 else rng.choice(other)
        program.append(MemOp(LOAD, line + 8 * rng.randrange(8), 8, is_unsigned=rng.random() < 0.5))
    config = CoreConfig(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        group_sizes=(4,),
        issue_window=48,
        load_commit_limits=(4,),
        offset_mode="zero",
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    # Variant B keeps the low port bit on a reroute, so there a load goes to a port of the other pair
    def wrong_port(core, uop, port):
        if core.config.variant == "b":
            pair = (uop.op.va >> 6) & 1
            return 2 * (1 - pair) + core.rng.randrange(2)
        bank = (uop.op.va >> 6) & 3
        return core.rng.choice([0, 1, 3]) if bank == 2 else 2

    core.port_filter = wrong_port
    ports_per_cycle = {}

    def count_issues():
        bus = harness.env.bus
        fired = bus.get("issue_valid_i") & bus.get("issue_ready_o")
        if fired:
            ports_per_cycle[harness.env.cycle] = bin(fired).count("1")

    harness.env.cycle_hooks.append(count_issues)
    harness.log.info("reroute_one_bank: %d loads, every one issued on a wrong port", len(program))
    await until(harness, core.done, 40000, "retirement of the reroute stream")
    harness.env.cycle_hooks.remove(count_issues)

    after = await register(harness, REROUTE_COUNTER)
    reroutes = (after.rdata - before.rdata) & 0xFFFF_FFFF
    latencies = core.load_latencies
    worst = max(latencies)
    three_or_more = sum(1 for count in ports_per_cycle.values() if count >= 3)
    # Allow 4 cycles to E2, a full queue of reroutes ahead and 2 cycles to the data port
    bound = 4 + (REROUTE_DEPTH[core.config.variant] - 1) + 2
    harness.log.info(
        "first data %d to %d cycles after issue (bound %d), %d reroutes counted, %d cycles with three or four issues",
        min(latencies),
        worst,
        bound,
        reroutes,
        three_or_more,
    )
    assert len(latencies) == len(program), f"{len(latencies)} of {len(program)} loads completed with data"
    assert reroutes >= len(program), f"reroute counter advanced by {reroutes} for {len(program)} rerouted loads"
    assert three_or_more > 0, "no cycle issued on three or more ports"

    if worst > bound:
        harness.env.soft_error(f"a rerouted load returned data {worst} cycles after issue, bound {bound}")
    finish(harness, "reroute_one_bank")


# Second-review case 5: SFENCE.VMA and a walk in flight


@cocotb.test()
async def sfence_stale_walk(dut):
    """The walker answers with the old entry after an SFENCE.VMA of its page."""
    rng = random.Random(seed_for(16))
    page = 0x0005_0000
    old_pa = streams.DATA_BASE + 0x90_0000
    new_pa = streams.DATA_BASE + 0x94_0000
    old_tables = PageTables()
    old_tables.map(1, page, old_pa, PAGE_4K, FLAGS)
    new_tables = PageTables()
    new_tables.map(1, page, new_pa, PAGE_4K, FLAGS)

    offsets = [8 * rng.randrange(64) for _ in range(6)]
    program = [MemOp(LOAD, page + offsets[0], 8)]
    program += [MemOp(LOAD, page + offset, 8) for offset in offsets[1:4]]
    program += [MemOp(STORE, page + offsets[4], 8, rng.getrandbits(64)), MemOp(LOAD, page + offsets[4], 8)]
    xlate = Xlate(sv48=True, asid=1, priv=PRIV_S)
    harness = make(
        dut, seed_for(16), program, xlate=xlate, tables=new_tables, walker=WalkerConfig(delay=(40, 60), request_ready=1.0)
    )
    for offset in offsets[:4]:
        assert harness.memory.read(old_pa + offset, 8) != harness.memory.read(new_pa + offset, 8), "old and new pages hold equal data"

    walker = harness.walker
    walker.tables = old_tables
    state = {}

    def on_walk(event, request, leaf):
        if "stale_due" in state:
            return
        state["stale_due"] = walker.pending[-1][0]
        walker.tables = new_tables
        harness.translation.sfence(va=page)
        harness.log.info("cycle %d: walk of the old table outstanding, SFENCE.VMA of the page requested", harness.env.cycle)

    def sfence_seen():
        if "sfence" not in state and harness.translation.done:
            state["sfence"] = harness.env.cycle

    walker.listeners.append(on_walk)
    harness.env.cycle_hooks.append(sfence_seen)
    core = harness.core
    after = lambda: "sfence" in state
    core.issue_filter = gated({seq: after for seq in range(1, len(program))})
    await start(dut, harness)
    await drain(harness)

    walks = [walk for walk in walker.walks if walk[1] == page >> 12]
    harness.log.info("SFENCE.VMA accepted at %s, stale response due at %s, %d walks of the page", state.get("sfence"), state.get("stale_due"), len(walks))
    assert state.get("sfence") is not None and state["sfence"] < state["stale_due"], "SFENCE.VMA was not accepted while the walk was outstanding"
    assert len(walks) >= 2, "the load did not walk again after its walk went stale"
    finish(harness, "sfence_stale_walk")


# Counterexamples of the protocol models


@cocotb.test()
async def m1_short_link_reset(dut):
    """A one-cycle reset with a WRITE accepted and unacknowledged, and a slow L2."""
    rng = random.Random(seed_for(21))
    line = BASE + 0x4_0000
    program = [MemOp(STORE, line, 8, rng.getrandbits(64)), MemOp(STORE, line + 8, 8, rng.getrandbits(64))]
    harness = make(dut, seed_for(21), program, l2=L2Config(link_notice_delay=30, request_ready=1.0))
    trace = Trace(harness)
    l2 = harness.l2
    l2.hold_response = lambda response: response.op == L2_WRITE_ACK
    state = {"stale": 0}

    def on_write(event, *args):
        if event == "write" and "write" not in state:
            state["write"] = harness.env.cycle
            l2.hold_requests = True

    def stale_ack():
        bus = harness.env.bus
        if harness.env.in_reset and l2.hold_response is not None:
            l2.hold_response = None
            l2.release_responses()
        if not harness.env.in_reset and not bus.get("link_active_o") and bus.get("l2_rsp_valid_i"):
            state["stale"] += 1

    l2.listeners.append(on_write)
    harness.env.cycle_hooks.append(stale_ack)
    await start(dut, harness)
    await until(harness, lambda: harness.core.stats["stores_committed"] == 2 and "write" in state, 4000, "first WRITE accepted")
    await cycles(harness, 5)
    harness.log.info("cycle %d: first WRITE accepted at %d and unacknowledged, one-cycle reset", harness.env.cycle, state["write"])

    after = [
        MemOp(LOAD, line, 8),
        MemOp(LOAD, line + 8, 8),
        MemOp(STORE, line + 16, 8, rng.getrandbits(64)),
        MemOp(LOAD, line + 16, 8),
        MemOp(LOAD, line + 8, 4),
    ]

    def restart():
        harness.new_phase(after, streams.plain_stream(after), after_reset=True)
        state["release"] = harness.env.cycle

    # Release the held acknowledgement in reset, so that it is offered while link-active is low
    l2.hold_requests = False
    resets_before = l2.stats["link_resets"]
    reset_cycle = harness.env.cycle
    harness.env.release_hooks[:] = [restart]
    harness.env.start_reset(1)
    await until(harness, lambda: "release" in state, 100, "reset release")
    await drain(harness)

    down = min([entry[0] for entry in trace.of("link_down") if entry[0] > reset_cycle], default=None)
    up = min([entry[0] for entry in trace.of("link_active") if entry[0] > reset_cycle], default=None)
    first_request = min([entry[0] for entry in trace.events if entry[1] in ("read", "write") and entry[0] > state["release"]], default=None)
    harness.log.info(
        "reset released at %d, L2 link down at %s, link-active at %s, first request after reset at %s, %d cycles with a stale response offered",
        state["release"],
        down,
        up,
        first_request,
        state["stale"],
    )
    assert down is not None and up is not None and up > down, "the link did not go down and up"
    assert state["stale"] > 0, "no response from before the reset was offered while link-active was low"
    assert l2.stats["link_resets"] == resets_before + 1, "the L2 saw more than one link reset"
    finish(harness, "m1_short_link_reset")


@cocotb.test()
async def m2_fill_in_probe_window(dut):
    """A FILL sent after a remote write's PROBE and before its acknowledgement."""
    rng = random.Random(seed_for(22))
    line = BASE + 0x5_0000 + 0x40
    theirs = rng.getrandbits(64)
    program = [
        MemOp(LOAD, line, 8),
        MemOp(LOAD, line + 32, 8),
        MemOp(LOAD, line, 8),
        MemOp(LOAD, line + 36, 4),
    ]
    harness = make(dut, seed_for(22), program, l2=L2Config(latency=1, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    remote = value_bytes(line + 32, 8, theirs)
    assert harness.memory.read(line + 32, 8) != theirs
    expect_with_remote(harness, program, 1, remote)
    trace = Trace(harness)
    l2 = harness.l2
    l2.hold_requests = True
    state = {"done": False}

    def finished(write):
        state["done"] = True

    def watch_port():
        bus = harness.env.bus
        if "started" in state or not bus.get("l2_req_valid_o"):
            return
        request = L2_REQ.unpack(bus.get("l2_req_o"))
        if request.op == L2_READ and request.line == line_of(line):
            state["started"] = harness.env.cycle
            harness.log.info("cycle %d: READ waits on the port, remote write starts and requests open", harness.env.cycle)
            l2.remote_write(remote, on_done=finished)
            l2.hold_requests = False

    harness.env.cycle_hooks.append(watch_port)
    done = lambda: state["done"]
    harness.core.issue_filter = gated({1: done, 2: done, 3: done})
    await start(dut, harness)
    await drain(harness)

    probes = trace.of("probe", line_of(line))
    acks = trace.of("probe_ack", line_of(line))
    fill = trace.first_cycle("fill", line_of(line))
    performed = trace.first_cycle("remote_write", line_of(line))
    harness.log.info(
        "probes of the line at %s, FILL at %s, acknowledgements at %s, remote write at %s",
        [entry[0] for entry in probes],
        fill,
        [entry[0] for entry in acks],
        performed,
    )
    assert l2.stats["fills_in_probe_window"] >= 1, "no FILL was sent inside the probe window"
    assert len(probes) >= 2 and probes[0][0] <= fill < probes[1][0], "no second PROBE followed the FILL"
    assert len(acks) >= 2 and performed >= acks[1][0], "the remote write was performed before both acknowledgements"
    finish(harness, "m2_fill_in_probe_window")


@cocotb.test()
async def m3_alias_read(dut):
    """A READ through a second alias while the first alias holds the line and the update waits."""
    rng = random.Random(seed_for(23))
    physical = streams.DATA_BASE + 0xA0_0000
    first_alias = 0x0001_0000
    second_alias = 0x0001_1000
    filler_page = 0x0002_0000
    tables = PageTables()
    tables.map(1, first_alias, physical, PAGE_4K, FLAGS)
    tables.map(1, second_alias, physical, PAGE_4K, FLAGS)
    for index in range(4):
        tables.map(1, filler_page + 0x1000 * index, streams.DATA_BASE + 0xA4_0000 + 0x1000 * index, PAGE_4K, FLAGS)
    offset = 0x80
    fillers = [filler_page + 0x1000 * (index // 16) + 0x100 * (index % 16) + offset for index in range(32)]
    harness = make(dut, seed_for(23), [], xlate=Xlate(sv48=True, asid=1, priv=PRIV_S), tables=tables, core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, fillers + [first_alias + 0xC00, second_alias + 0xC00])

    program = [
        MemOp(STORE, first_alias + offset + 8, 8, rng.getrandbits(64)),
        MemOp(LOAD, first_alias + offset, 8),
        MemOp(LOAD, second_alias + offset, 8),
        MemOp(LOAD, first_alias + offset + 8, 8),
    ]
    program += [MemOp(LOAD, rng.choice(fillers) + 8 * rng.randrange(8), 8) for _ in range(120)]
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, issue_window=32)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    trace = Trace(harness)
    l2 = harness.l2
    target = line_of(physical + offset)
    l2.hold_response = lambda response: response.op == L2_FILL and response.line == target
    state = {"stage": 0}
    busy = busy_counter(harness, 2)

    # Hold the first FILL until the drain has written the store, so that the second READ can leave at once
    def steps():
        now = harness.env.cycle
        if state["stage"] == 0 and 0 in core.retired_stores:
            state["stage"] = 1
            harness.log.info("cycle %d: store committed while the first READ is outstanding", now)
        elif state["stage"] == 1 and trace.first_cycle("write", target) is not None:
            state.update(stage=2, fillers=now)
            busy["on"] = True
            harness.log.info("cycle %d: the drain has written the store, fillers start", now)
        elif state["stage"] == 2 and now >= state["fillers"] + 4:
            state["stage"] = 3
            l2.release_responses(lambda response: response.alias == 0)
            harness.log.info("cycle %d: first FILL released", now)
        elif state["stage"] == 3 and trace.first_cycle("read", target, alias=1) is not None:
            state.update(stage=4, second_read=now)
            harness.log.info("cycle %d: READ through the second alias accepted", now)
        elif state["stage"] == 4 and now >= state["second_read"] + 40:
            state["stage"] = 5
            busy["on"] = False
            l2.hold_response = None
            l2.release_responses()

    # Record how the last load got its data
    last = {}

    def on_last(event, uop, detail):
        if uop.seq == 3 and event == "data" and "data" not in last:
            last.update(data=harness.env.cycle, issue=uop.issue_cycle)

    core.listeners.append(on_last)
    harness.env.cycle_hooks.append(steps)

    # Issue the store once the first READ is out, so that it commits while the READ is outstanding.
    # Issue the load through the second alias only after the first fill, and away from the store's bytes, so
    # that it misses in its own set whatever the write buffer holds.
    read_sent = lambda: trace.first_cycle("read", target, alias=0) is not None
    fill_sent = lambda: trace.first_cycle("fill", target, alias=0) is not None
    core.issue_filter = gated(
        {0: read_sent, 1: lambda: True, 2: fill_sent, 3: lambda: state["stage"] >= 4},
        background=lambda core: state["stage"] >= 2,
    )
    await until(harness, core.done, 20000, "retirement of the alias program")
    await drain(harness)
    harness.log.info("port 2 accepted a µop in %d of %d cycles between the store's commit and the release", busy["busy"], busy["cycles"])
    second_fill = trace.first_cycle("fill", target, alias=1)
    harness.log.info(
        "last load issued at %s, first data at %s, FILL through the second alias at %s (%s)",
        last.get("issue"),
        last.get("data"),
        second_fill,
        "it hit, so the update was applied before the READ" if last.get("data", 0) - last.get("issue", 0) <= 4 else "it missed on the copy under A0",
    )
    assert trace.first_cycle("read", target, alias=1) is not None, "no READ through the second alias"
    finish(harness, "m3_alias_read")


@cocotb.test()
async def m6_probe_over_write_buffer(dut):
    """A PROBE of a line whose committed store waits in the write buffer."""
    rng = random.Random(seed_for(26))
    line = BASE + 0x6_0000 + 0x40
    fillers = bank_lines(1, 32, BASE + 0x7_0000)
    harness = make(dut, seed_for(26), [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, fillers + [line])

    mine = rng.getrandbits(64)
    theirs = rng.getrandbits(64)
    program = [MemOp(STORE, line + 16, 8, mine), MemOp(LOAD, line + 16, 8), MemOp(LOAD, line + 20, 2)]
    program += [MemOp(LOAD, rng.choice(fillers) + 8 * rng.randrange(8), 8) for _ in range(240)]
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, issue_window=32)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    remote = value_bytes(line + 16, 8, theirs)
    expect_with_remote(harness, program, 1, remote)
    trace = Trace(harness)
    l2 = harness.l2
    state = {"done": False}
    busy = busy_counter(harness, 1)
    busy["on"] = True

    def finished(write):
        state["done"] = True
        busy["on"] = False
        harness.log.info("cycle %d: remote write performed, the younger loads may issue", harness.env.cycle)

    def on_write(event, *args):
        if event == "write" and args[0] == line_of(line) and "started" not in state:
            state["started"] = harness.env.cycle
            harness.log.info("cycle %d: WRITE of the store accepted, remote write to its bytes starts", harness.env.cycle)
            l2.remote_write(remote, on_done=finished)

    l2.listeners.append(on_write)
    done = lambda: state["done"]
    core.issue_filter = gated({0: lambda: True, 1: done, 2: done}, background=lambda core: completed(core, 0))
    await until(harness, core.done, 20000, "retirement of the probe program")
    await drain(harness)
    harness.log.info("port 1 accepted a µop in %d of %d cycles before the remote write", busy["busy"], busy["cycles"])
    assert trace.first_cycle("probe", line_of(line)) is not None, "no PROBE of the line"
    finish(harness, "m6_probe_over_write_buffer")


@cocotb.test()
async def m7_writes_behind_read(dut):
    """Two stores commit while the READ of their line waits on the port."""
    rng = random.Random(seed_for(27))
    line = BASE + 0x8_0000 + 0xC0
    program = [
        MemOp(STORE, line + 8, 8, rng.getrandbits(64)),
        MemOp(STORE, line + 12, 4, rng.getrandbits(32)),
        MemOp(LOAD, line, 8),
        MemOp(LOAD, line + 8, 8),
        MemOp(LOAD, line, 8),
    ]
    harness = make(dut, seed_for(27), program, l2=L2Config(request_ready=1.0), core=CoreConfig(mispredict=0.0))
    trace = Trace(harness)
    l2 = harness.l2
    l2.hold_requests = True
    state = {}

    def steps():
        bus = harness.env.bus
        now = harness.env.cycle
        if "read_waits" not in state and bus.get("l2_req_valid_o"):
            request = L2_REQ.unpack(bus.get("l2_req_o"))
            if request.op == L2_READ and request.line == line_of(line):
                state["read_waits"] = now
                harness.log.info("cycle %d: READ waits on the port", now)
        if "committed" not in state and harness.core.stats["stores_committed"] == 2:
            state["committed"] = now
            harness.log.info("cycle %d: both stores committed", now)
        if "committed" in state and "open" not in state and now >= state["committed"] + 100:
            state["open"] = now
            l2.hold_requests = False
            harness.log.info("cycle %d: requests open", now)

    harness.env.cycle_hooks.append(steps)
    core = harness.core
    waits = lambda: "read_waits" in state
    core.issue_filter = gated({0: waits, 1: waits, 3: lambda: trace.first_cycle("fill", line_of(line)) is not None})
    await start(dut, harness)
    await drain(harness)

    read = trace.first_cycle("read", line_of(line))
    write = trace.first_cycle("write", line_of(line))
    harness.log.info("READ accepted at %s, WRITE accepted at %s", read, write)
    assert read is not None and write is not None and read < write, "the WRITE did not follow the READ"
    finish(harness, "m7_writes_behind_read")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "wb_fill_same_set",
    "miss_remote_write",
    "reroute_one_bank",
    "sfence_stale_walk",
    "m1_short_link_reset",
    "m2_fill_in_probe_window",
    "m3_alias_read",
    "m6_probe_over_write_buffer",
    "m7_writes_behind_read",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}

# Tests that fail on variant B only, each listed in the README's known issues
KNOWN_FAILURES_B = {}
