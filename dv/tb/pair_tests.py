# Replicated bank pairs of variant B

import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from ..model.sv48 import PAGE_4K, PRIV_S, PTE_A, PTE_D, PTE_R, PTE_W, PageTables, Xlate
from . import streams
from .core import COMPLETED, CoreConfig
from .directed_tests import line_of, value_bytes
from .l2 import L2Config
from .structs import sq_inc
from .top_tests import drain, finish, make, start, until, warm
from .walker import WalkerConfig

# Both banks of pair p sit on ports 2p and 2p + 1
PAIR_SET_STRIDE = 0x2000
SQ_ENTRIES = 112
# Byte that a store with nfs set writes over a late STB1 entry's byte
NEW_BYTE = 0x5A
REGION = streams.DATA_BASE + 0x7_0000


def pair_line(pair, index, set_index=5):
    """A line of one pair and set, with a tag of its own."""
    return REGION + PAIR_SET_STRIDE * index + 128 * set_index + 64 * pair


def both_ports(pair):
    """Port filter that sends the first load of each two to the lower bank of the pair."""

    def choose(core, uop, port):
        return 2 * pair + (uop.seq % 2)

    return choose


async def load_on_both(harness, va, pair, what):
    """Load va on both ports of its pair in one cycle; return the cycle-4 outcome of each."""
    program = [MemOp(LOAD, va, 8), MemOp(LOAD, va, 8)]
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, group_sizes=(2,), offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.port_filter = both_ports(pair)
    await until(harness, core.done, 5000, what)
    lower, upper = core.retired_loads[0], core.retired_loads[1]
    if lower.issues[0][1] != 2 * pair or upper.issues[0][1] != 2 * pair + 1:
        raise AssertionError(f"{what}: loads issued on ports {lower.issues[0][1]} and {upper.issues[0][1]}, not on pair {pair}")
    if lower.issue_cycle != upper.issue_cycle:
        raise AssertionError(f"{what}: the two loads issued in cycles {lower.issue_cycle} and {upper.issue_cycle}, not together")
    outcome = (lower.cycle4 or "rerouted", upper.cycle4 or "rerouted")
    harness.log.info("%s: lower bank %s, upper bank %s in cycle 4", what, *outcome)
    return outcome


@cocotb.test()
async def pair_replacement(dut):
    """A line is filled into both banks of its pair and later evicted from both."""
    harness = make(dut, 61, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    lines = [pair_line(0, index) for index in range(5)]

    # Fill the first line and hit it in both banks
    first = await load_on_both(harness, lines[0], 0, "first load of line 0")
    again = await load_on_both(harness, lines[0], 0, "second load of line 0")
    if first != ("cancel", "cancel"):
        raise AssertionError(f"a cold line returned {first} in cycle 4, expected a miss in both banks")
    if again != ("data", "data"):
        raise AssertionError(f"a line filled once returned {again}, expected a hit in both banks")

    # Fill four more lines of the set, so one of the five is evicted
    for index in range(1, 5):
        outcome = await load_on_both(harness, lines[index], 0, f"fill of line {index}")
        if outcome != ("cancel", "cancel"):
            raise AssertionError(f"cold line {index} returned {outcome}, expected a miss in both banks")

    # Both banks must agree on every line, and at least one line must be gone from both
    missed = []
    for index, line in enumerate(lines):
        outcome = await load_on_both(harness, line, 0, f"sweep of line {index}")
        if outcome[0] != outcome[1]:
            raise AssertionError(f"line {index} is {outcome[0]} in the lower bank and {outcome[1]} in the upper bank")
        if outcome == ("cancel", "cancel"):
            missed.append(index)
    harness.log.info("pair replacement: lines %s were evicted from both banks of the pair", missed)
    if not missed:
        raise AssertionError("five lines of one set all hit in four ways")
    await drain(harness)
    finish(harness, "pair_replacement")


@cocotb.test()
async def pair_issued_stores(dut):
    """A pair-issued store forwards from the STB1 of either bank of its pair."""
    rng = random.Random(62)
    harness = make(dut, 62, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)

    # Store to a line that is not cached, then load it on both ports of the pair
    program = []
    for index in range(12):
        pair = index % 2
        va = pair_line(pair, 8 + index, set_index=index % 8) + 8 * rng.randrange(8)
        program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        program.append(MemOp(LOAD, va, 8))
        program.append(MemOp(LOAD, va, 8))
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, group_sizes=(3,), offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    def port_of(core, uop, port):
        pair = (uop.op.va >> 6) & 1
        return 2 * pair + (0 if uop.op.is_store else (uop.seq % 3) - 1)

    def after_store(core, uop):
        if uop.op.is_store:
            return True
        store = core._find_seq(uop.seq - uop.seq % 3)
        return store.issue_cycle is not None and harness.env.cycle > store.issue_cycle

    def hold_store(core, uop):
        if not uop.op.is_store:
            return True
        index = core.index_of(uop)
        return all(load.state == "completed" for load in core.window[index + 1 : index + 3])

    core.port_filter = port_of
    core.issue_filter = after_store
    core.commit_filter = hold_store
    await until(harness, core.done, 20000, "retirement of the stores and loads")

    # Every load must take the store's bytes from the STB1 of the bank it used
    stores = [core.retired_stores[seq] for seq in range(0, len(program), 3)]
    loads = [core.retired_loads[seq] for seq in range(len(program)) if seq % 3]
    unpaired = [store.describe() for store in stores if not store.pair]
    if unpaired:
        raise AssertionError(f"stores not pair-issued: {unpaired[:3]}")
    served = {0: 0, 1: 0}
    for load in loads:
        port = load.issues[0][1]
        if load.redispatches or load.cycle4 != "data":
            raise AssertionError(
                f"{load.describe()} on port {port}: cycle 4 {load.cycle4}, {load.redispatches} redispatches; "
                "expected its store's bytes from the STB1 of its bank"
            )
        served[port % 2] += 1
    harness.log.info(
        "pair-issued stores: %d stores, %d loads from the lower STB1 and %d from the upper STB1 in cycle 4",
        len(stores), served[0], served[1],
    )
    await drain(harness)
    finish(harness, "pair_issued_stores")


@cocotb.test()
async def pair_store_alone(dut):
    """A pair-issued store offered on one port only is a store of that bank alone."""
    rng = random.Random(65)
    harness = make(dut, 65, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)

    # Offer each store on the lower port of its pair, then load it on both ports
    program = []
    for index in range(8):
        pair = index % 2
        va = pair_line(pair, 40 + index, set_index=index % 8) + 8 * rng.randrange(8)
        program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        program.append(MemOp(LOAD, va, 8))
        program.append(MemOp(LOAD, va, 8))
    config = CoreConfig(
        mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, group_sizes=(3,), offset_mode="zero", pair_lone=True
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    def port_of(core, uop, port):
        pair = (uop.op.va >> 6) & 1
        return 2 * pair + (0 if uop.op.is_store else (uop.seq % 3) - 1)

    def after_store(core, uop):
        if uop.op.is_store:
            return True
        store = core._find_seq(uop.seq - uop.seq % 3)
        return store.issue_cycle is not None and harness.env.cycle > store.issue_cycle

    # Hold a store until the load of its own bank completes; the other load waits for the store
    def hold_store(core, uop):
        if not uop.op.is_store:
            return True
        lower = core._find_seq(uop.seq + 1)
        return lower is not None and lower.state == "completed"

    core.port_filter = port_of
    core.issue_filter = after_store
    core.commit_filter = hold_store
    await until(harness, core.done, 20000, "retirement of the stores and loads")

    # The lower load forwards in cycle 4, the upper load finds no entry in its STB1
    lower = [core.retired_loads[seq] for seq in range(1, len(program), 3)]
    upper = [core.retired_loads[seq] for seq in range(2, len(program), 3)]
    for load in lower:
        if load.redispatches or load.cycle4 != "data":
            raise AssertionError(f"{load.describe()}: cycle 4 {load.cycle4}, {load.redispatches} redispatches, expected an STB1 forward")
    forwarded = [load.describe() for load in upper if load.cycle4 == "data" and not load.redispatches]
    if forwarded:
        raise AssertionError(f"loads of the other bank forwarded from a store issued alone: {forwarded[:3]}")
    harness.log.info(
        "pair store alone: %d loads forwarded in the store's bank, %d loads of the other bank redispatched or cancelled",
        len(lower), len(upper),
    )
    await drain(harness)
    finish(harness, "pair_store_alone")


@cocotb.test()
async def pair_probe(dut):
    """A probe invalidates the line in both banks of its pair and is acknowledged once."""
    rng = random.Random(63)
    harness = make(dut, 63, [], core=CoreConfig(mispredict=0.0))
    acks = []
    harness.l2.listeners.append(lambda event, *args: acks.append(args[0]) if event == "probe_ack" else None)
    await start(dut, harness)
    line = pair_line(1, 20, set_index=9)

    # Cache the line in both banks
    await load_on_both(harness, line, 1, "fill of the line")
    cached = await load_on_both(harness, line, 1, "hit on the line")
    if cached != ("data", "data"):
        raise AssertionError(f"the filled line returned {cached}, expected a hit in both banks")

    # Write other bytes of the line from another agent
    remote = value_bytes(line + 32, 8, rng.getrandbits(64))
    probes_before = harness.l2.stats["probes"]
    acks_before = len(acks)
    state = {"done": False}

    def performed(write):
        for pa, value in write.values.items():
            harness.model.remote_write(pa, value)
        state["done"] = True

    harness.l2.remote_write(remote, on_done=performed)
    await until(harness, lambda: state["done"], 2000, "the remote write")
    probes = harness.l2.stats["probes"] - probes_before
    acked = [entry for entry in acks[acks_before:]]
    harness.log.info("pair probe: %d probes sent, %d acknowledged", probes, len(acked))
    if probes != 1 or acked != [line_of(line)]:
        raise AssertionError(f"{probes} probes and acknowledgements {acked} for one remote write")

    # Both banks must miss and return the remote bytes
    after = await load_on_both(harness, line + 32, 1, "load after the probe")
    if after != ("cancel", "cancel"):
        raise AssertionError(f"the probed line returned {after}, expected a miss in both banks")
    await drain(harness)
    finish(harness, "pair_probe")


@cocotb.test()
async def pair_sustained_loads(dut):
    """Loads per cycle on a conflict-free stream, two loads a pair a cycle."""
    lines = [REGION + 0x4_0000 + 64 * index for index in range(32)]
    harness = make(dut, 64, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, lines)

    # Put the loads of ports 0 and 1 in pair 0 and those of ports 2 and 3 in pair 1
    program = []
    for index in range(3200):
        port = index % 4
        line = lines[2 * ((index // 4) % 16) + port // 2]
        program.append(MemOp(LOAD, line + 8 * (index % 8), 8))
    config = CoreConfig(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        group_sizes=(4,),
        load_commit_limits=(4,),
        offset_mode="zero",
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.port_filter = lambda core, uop, port: uop.seq % 4
    await until(harness, core.done, 40000, "retirement of the stream")
    issues = sorted(core.issue_cycles)
    middle = issues[len(issues) // 4 : 3 * len(issues) // 4]
    window = middle[-1] - middle[0] + 1
    rate = len(middle) / window
    harness.log.info("pair sustained loads: %d loads issued in %d cycles, %.3f loads per cycle (target 4)", len(middle), window, rate)
    if rate < 4.0:
        harness.env.soft_error(f"sustained {rate:.3f} loads per cycle in variant B, target 4")
    finish(harness, "pair_sustained_loads")


@cocotb.test()
async def pair_replays(dut):
    """Loads that miss on the lower port replay through both banks of their pair."""
    harness = make(dut, 66, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)

    # Load four words of each of eight cold lines of pair 0, all on port 0
    lines = [pair_line(0, 60 + index, set_index=index) for index in range(8)]
    program = [MemOp(LOAD, line + 8 * word, 8) for word in range(4) for line in lines]
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, group_sizes=(4,), offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.port_filter = lambda core, uop, port: 0

    # Count the later returns, which come from the bank that took the replay
    returns = {port: 0 for port in range(4)}

    def count_return(event, uop, port):
        if event == "data" and harness.env.cycle != uop.issue_cycle + 4:
            returns[port] += 1

    core.listeners.append(count_return)
    await until(harness, core.done, 20000, "retirement of the loads")
    core.listeners.remove(count_return)
    harness.log.info(
        "pair replays: %d replayed returns on port 0 and %d on port 1 for %d loads issued on port 0",
        returns[0], returns[1], len(program),
    )
    if returns[2] or returns[3]:
        raise AssertionError(f"replays of pair 0 returned on the ports of pair 1: {returns}")
    if not returns[0] or not returns[1]:
        raise AssertionError(f"replays of pair 0 used one bank only: {returns}")
    await drain(harness)
    finish(harness, "pair_replays")


@cocotb.test()
async def pair_store_tlb_miss(dut):
    """A pair-issued store that misses the DTLB forwards from both STB1s of its pair after its replay."""
    rng = random.Random(67)
    rounds = 8
    pages = [0x0006_0000 + 0x1000 * index for index in range(rounds)]
    tables = PageTables()
    for index, page in enumerate(pages):
        tables.map(1, page, REGION + 0x5_0000 + 0x1000 * index, PAGE_4K, PTE_R | PTE_W | PTE_A | PTE_D)
    harness = make(
        dut,
        67,
        [],
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(10, 20), request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    await start(dut, harness)

    # Store to a page that the DTLB has never seen, then load its bytes on both ports of the pair
    program = []
    for index, page in enumerate(pages):
        va = page + 128 * rng.randrange(32) + 64 * (index % 2) + 8 * rng.randrange(8)
        program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        program.append(MemOp(LOAD, va, 8))
        program.append(MemOp(LOAD, va, 8))
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, group_sizes=(3,), offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    def port_of(core, uop, port):
        pair = (uop.op.va >> 6) & 1
        return 2 * pair + (0 if uop.op.is_store else (uop.seq % 3) - 1)

    # Issue the loads once their store has completed, which it does only after its replay, and each
    # store once the loads before it have completed, so that no redispatch moves a store past its walk
    def after_store(core, uop):
        if uop.op.is_store:
            earlier = [core._find_seq(seq) for seq in (uop.seq - 2, uop.seq - 1) if seq > 0]
            return all(load.state == COMPLETED for load in earlier)
        store = core._find_seq(uop.seq - uop.seq % 3)
        return store.state == COMPLETED

    # Keep each store out of the cache until both of its loads have completed. A load that was
    # redispatched waits for the store to reach the cache, so it releases the store.
    def hold_store(core, uop):
        if not uop.op.is_store:
            return True
        loads = core.window[core.index_of(uop) + 1 : core.index_of(uop) + 3]
        return all(load.state == COMPLETED or load.redispatches for load in loads)

    core.port_filter = port_of
    core.issue_filter = after_store
    core.commit_filter = hold_store
    await until(harness, core.done, 20000, "retirement of the stores and loads")

    # Both loads of each store must take its bytes from the STB1 of their own bank in cycle 4
    failed = []
    served = {0: 0, 1: 0}
    for seq in range(len(program)):
        if seq % 3 == 0:
            continue
        load = core.retired_loads[seq]
        port = load.issues[0][1]
        if load.redispatches or load.cycle4 != "data":
            failed.append(f"{load.describe()} on port {port}: cycle 4 {load.cycle4}, {load.redispatches} redispatches")
        else:
            served[port % 2] += 1
    harness.log.info("pair store TLB miss: %d loads served from the lower STB1 and %d from the upper STB1 in cycle 4", served[0], served[1])
    if failed:
        raise AssertionError(f"{len(failed)} loads missed the replayed store in STB1: " + "; ".join(failed[:4]))

    # Every store must have been pair-issued and have waited for a walk of its page
    stores = [core.retired_stores[seq] for seq in range(0, len(program), 3)]
    for store, page in zip(stores, pages):
        walks = [walk[0] for walk in harness.walker.walks if walk[1] == page >> 12]
        if not store.pair:
            raise AssertionError(f"{store.describe()} was not pair-issued")
        if not walks or not store.issue_cycle <= walks[0] < store.complete_cycle:
            raise AssertionError(f"{store.describe()}: issued at {store.issue_cycle}, completed at {store.complete_cycle}, walks {walks}; expected a DTLB miss")
    harness.log.info(
        "pair store TLB miss: %d pair-issued stores walked and replayed, completing %d to %d cycles after issue",
        len(stores),
        min(store.complete_cycle - store.issue_cycle for store in stores),
        max(store.complete_cycle - store.issue_cycle for store in stores),
    )
    await drain(harness)
    finish(harness, "pair_store_tlb_miss")



class WokenReturns:
    """Returns of replayed loads on each port, by cycle, with the load each names."""

    def __init__(self, harness):
        self.harness = harness
        self.by_port = {port: {} for port in range(4)}
        harness.core.listeners.append(self.on_core)

    def on_core(self, event, uop, port):
        now = self.harness.env.cycle
        if event == "data" and uop.issue_cycle is not None and now != uop.issue_cycle + 4:
            self.by_port[port][now] = uop

    def cycles(self, port, line, low, high):
        """Cycles from low to high in which port returned a replayed load of line."""
        returns = sorted(self.by_port[port].items())
        return [cycle for cycle, uop in returns if low <= cycle <= high and line_of(uop.op.va) == line_of(line)]


async def woken_round(harness, woken, index, waiting_line, hit_line, store_va, data, delay):
    """Loads at odd LQ indices wait for the FILL of one line of pair 0, and a split store is offered on
    ports 0 and 1 delay cycles after that FILL.

    The round has reached the case when bank 1's slot of the store's cycle 3, which the upper half's
    second part asks for, went to a woken load (a replay return on port 1 in cycle 5) and the woken
    loads went on taking the bank for at least 16 of the next 24 slots.
    """
    # Put the store ahead of the loads, so that it commits once it completes
    base = harness.core.next_lq & 0xFF
    program = [MemOp(STORE, store_va, 4, data)]
    for position in range(48):
        line = waiting_line if (base + position) % 2 else hit_line
        program.append(MemOp(LOAD, line + 8 * (position // 2 % 8), 8))
    config = CoreConfig(
        mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, group_sizes=(4,), offset_mode="zero", issue_window=48
    )
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    fill = {}

    def on_l2(event, *args):
        if event == "fill" and args[0] == line_of(waiting_line) and "cycle" not in fill:
            fill["cycle"] = harness.env.cycle

    # Offer the store a set number of cycles after the FILL of the waiting line
    def store_after_fill(core, uop):
        if not uop.op.is_store:
            return True
        return "cycle" in fill and harness.env.cycle >= fill["cycle"] + delay

    harness.l2.listeners.append(on_l2)
    core.issue_filter = store_after_fill
    await until(harness, core.done, 5000, f"retirement of round {index}")
    harness.l2.listeners.remove(on_l2)

    # Judge from the ports whether the woken loads took bank 1's slot of the store's cycle 3
    store = core.retired_stores[0]
    issue = store.issue_cycle
    ports = sorted(port for cycle, port, _ in store.issues if cycle == issue)
    returns = woken.cycles(1, waiting_line, fill["cycle"], harness.env.cycle)
    run = woken.cycles(1, waiting_line, issue + 5, issue + 28)
    reached = store.pair and ports == [0] and issue + 5 in run and len(run) >= 16
    harness.log.info(
        "round %d: FILL in cycle %d; %s issued in cycle %d (FILL + %d), completed in %d, committed in %d; "
        "%d woken returns on port 1 from cycle %d to %d; bank 1's slot of cycle %d to a woken load: %s",
        index, fill["cycle"], store.describe(), issue, issue - fill["cycle"], store.complete_cycle, store.commit_cycle,
        len(returns), returns[0] if returns else -1, returns[-1] if returns else -1, issue + 3, "yes" if reached else "no",
    )
    return {
        "store": store,
        "reached": reached,
        "fill": fill["cycle"],
        "first_return": returns[0] if returns else None,
        "line": store_va & ~0x3F,
        "byte": data >> 24,
    }


@cocotb.test()
async def pair_late_upper_half(dut):
    """A split store pair-issued just before woken loads take the upper bank leaves no STB1 entry behind it."""
    name = "pair_late_upper_half"
    rng = random.Random(68)
    harness = make(dut, 68, [], l2=L2Config(latency=30, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    woken = WokenReturns(harness)
    sweep = 6
    store_lines = [pair_line(0, 80 + index, set_index=10 + index) for index in range(sweep + 1)]
    hit_line = pair_line(1, 99, set_index=20)
    filler_lines = [pair_line(1, 110 + index, set_index=40 + index) for index in range(8)]
    await warm(harness, store_lines + [hit_line])
    rounds = []

    async def round_at(index, delay):
        data = rng.getrandbits(32)
        if data >> 24 == NEW_BYTE:
            data ^= 0xFF << 24
        waiting_line = pair_line(0, 100 + index, set_index=30 + index)
        rounds.append(await woken_round(harness, woken, index, waiting_line, hit_line, store_lines[index] + 0x25, data, delay))
        await drain(harness)

    # Find the first woken return on port 1 after the FILL, with the store offered at the FILL
    await round_at(0, 0)
    if rounds[0]["first_return"] is None:
        raise AssertionError("no load woken by the FILL returned on port 1")
    gap = rounds[0]["first_return"] - rounds[0]["fill"]
    harness.log.info("%s: first woken return on port 1 %d cycles after the FILL", name, gap)

    # Sweep the store's offer around the cycle 4 cycles before the first woken return, which puts
    # the first woken load in bank 1's slot of the store's cycle 3
    for index in range(1, sweep + 1):
        await round_at(index, max(0, gap - 4 - sweep // 2 + index - 1))
    reached = [entry for entry in rounds if entry["reached"]]
    harness.log.info("%s: %d of %d rounds gave bank 1's slot of the store's cycle 3 to a woken load", name, len(reached), len(rounds))
    if not reached:
        raise AssertionError("no round gave bank 1's slot of the store's cycle 3 to a woken load, so the stimulus missed the case")
    failures = []

    # Load granule 0x28 of each store line on port 1, with no store in flight and the line cached
    program = [MemOp(LOAD, entry["line"] + 0x28, 8) for entry in rounds]
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, group_sizes=(1,), offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    core.port_filter = lambda core, uop, port: 1
    await until(harness, core.done, 5000, "retirement of the granule loads")
    for seq, entry in enumerate(rounds):
        load = core.retired_loads[seq]
        issue = load.issues[0][0]
        offered = [event[1] - issue for event in load.history if event[0] in ("redispatch", "redispatch_offered")]
        skips = [event[2] for event in load.history if event[0] == "redispatch"]
        harness.log.info(
            "round %d: 8-byte load of granule 0x28 on port 1 issued in cycle %d, cycle 4 %s, redispatch request in its cycles %s, skip_stb1 %s",
            seq, issue, load.cycle4, offered, skips,
        )
        if offered or load.cycle4 != "data":
            failures.append(
                f"round {seq}: {load.describe()} of a cached line with no store in flight returned {load.cycle4} in cycle 4 "
                f"and was named in a redispatch request from its cycle {offered[0] if offered else None} with skip_stb1 {skips}"
            )
    await drain(harness)

    # Give out the SQ id of each store of a round that reached the case again, wrap bit included, to
    # a byte store with nfs set on port 2, followed by a younger load of that byte on port 1. Every
    # other store goes to pair 1. The rounds that missed the case are left out, because the flush
    # of a redispatch after the SQ ids wrap removes the STB1 entries of younger SQ ids.
    targets = {entry["store"].sq_id: entry for entry in reached}
    program = []
    seqs = {}
    sq_id = harness.core.next_sq
    while len(seqs) < len(targets):
        entry = targets.get(sq_id)
        if entry is not None:
            seqs[sq_id] = len(program)
            program.append(MemOp(STORE, entry["line"] + 0x28, 1, NEW_BYTE))
            program.append(MemOp(LOAD, entry["line"] + 0x28, 1, is_unsigned=True))
        else:
            program.append(MemOp(STORE, rng.choice(filler_lines) + 8 * rng.randrange(8), 8, rng.getrandbits(64)))
        sq_id = sq_inc(sq_id, SQ_ENTRIES)
    new_stores = set(seqs.values())
    harness.log.info("%s: %d stores until the last store's SQ id comes round again", name, sum(1 for op in program if op.is_store))
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, offset_mode="zero", check_values=False)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    def port_of(core, uop, port):
        if uop.seq in new_stores:
            uop.nfs = True
            uop.pair = False
            return 2
        return 1 if not uop.op.is_store else port

    # Issue each byte load once its store has completed, and hold that store until the load has
    # completed or been redispatched
    def after_store(core, uop):
        if uop.op.is_store:
            return True
        store = core._find_seq(uop.seq - 1)
        return store.state == COMPLETED

    def hold_store(core, uop):
        if uop.seq not in new_stores:
            return True
        load = core._find_seq(uop.seq + 1)
        return load.state == COMPLETED or load.redispatches > 0

    core.port_filter = port_of
    core.issue_filter = after_store
    core.commit_filter = hold_store
    await until(harness, core.done, 20000, "retirement of the stores that reuse the SQ ids")
    for sq_id, seq in seqs.items():
        entry = targets[sq_id]
        store = core.retired_stores[seq]
        load = core.retired_loads[seq + 1]
        expected = core.outcomes[seq + 1].value
        harness.log.info(
            "SQ id %#x again: %s issued on port %d with nfs, completed in cycle %d; %s on port %d returned %#04x in cycle %d, "
            "expected %#04x (the first store's byte was %#04x), %d redispatches",
            sq_id, store.describe(), store.issues[-1][1], store.complete_cycle, load.describe(), load.issues[-1][1],
            load.data, load.data_cycle, expected, entry["byte"], load.redispatches,
        )
        if load.data != expected:
            stale = " (the byte of the earlier store with that SQ id)" if load.data == entry["byte"] else ""
            failures.append(
                f"{load.describe()} returned {load.data:#04x}{stale}, the model expects {expected:#04x} from the "
                f"uncommitted byte store {store.describe()} ahead of it"
            )
    await drain(harness)
    for text in failures:
        harness.log.error("%s: %s", name, text)
    finish(harness, name)
    if failures:
        raise AssertionError(f"{len(failures)} failures: " + "; ".join(failures[:3]))


@cocotb.test()
async def pair_tlb_miss_stream(dut):
    """Random traffic with pair-issued split stores, DTLB misses on 96 pages behind a slow walker and busy banks."""
    name = "pair_tlb_miss_stream"
    rng = random.Random(69)
    pages = [0x0020_0000 + 0x1000 * index for index in range(96)]
    tables = PageTables()
    for page, frame in zip(pages, rng.sample(range(96), 96)):
        tables.map(1, page, REGION + 0x10_0000 + 0x1000 * frame, PAGE_4K, PTE_R | PTE_W | PTE_A | PTE_D)

    # Visit a page for one to four accesses at a time, nearly all in pair 0, so that walks stay
    # outstanding while the banks of pair 0 take reroutes and replays
    count = streams.scaled(6000)
    program = []
    while len(program) < count:
        page = rng.choice(pages)
        lines = [page + 128 * rng.randrange(32) + 64 * (rng.random() < 0.05) for _ in range(4)]
        for _ in range(rng.randint(1, 4)):
            line = rng.choice(lines)
            if rng.random() >= 0.3:
                program.append(streams.random_op(rng, [line], store_fraction=0.0, misaligned=0.2))
                continue

            # Make half of the stores cross a granule inside their line
            if rng.random() < 0.5:
                size = rng.choice((2, 4, 8))
                va = line + 8 * rng.randrange(7) + 8 - rng.randrange(1, size)
            else:
                size = rng.choice((1, 2, 4, 8))
                va = line + size * rng.randrange(64 // size)
            program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
    program = program[:count]

    # Send half of the accesses to the ports of the other pair, so that both halves of a store reroute
    harness = make(
        dut,
        69,
        program,
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(20, 60), request_ready=0.7),
        l2=L2Config(latency=20, fill_jitter=6, request_ready=0.8),
        core=CoreConfig(mispredict=0.5, dispatch_rate=1.0, issue_rate=1.0, issue_window=32),
        watchdog=6000,
    )
    stores = [op for op in program if op.is_store]
    split = sum(1 for op in stores if op.va >> 3 != (op.va + op.size - 1) >> 3)
    harness.log.info("%s: %d accesses, %d stores (%d split) in %d pages", name, len(program), len(stores), split, len(pages))
    await start(dut, harness)
    await drain(harness)
    core = harness.core
    paired = sum(1 for uop in core.retired_stores.values() if uop.pair)
    harness.log.info(
        "%s: %d walks, %d stores pair-issued, %d redispatches with skip_stb1",
        name, len(harness.walker.walks), paired, core.stats["redispatch_skip_stb1"],
    )
    finish(harness, name)
@cocotb.test()
async def pair_late_copy(dut):
    """The upper half of a split pair-issued store that reaches its bank late leaves no STB1 entry behind its store."""
    rng = random.Random(68)
    harness = make(dut, 68, [], core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    rounds = 2
    stores_per_round = 8
    hits = [pair_line(0, 80 + index, set_index=2) for index in range(2)]
    stored = [pair_line(0, 82 + index % 4, set_index=10 + index // 4) for index in range(rounds * stores_per_round)]
    missed = [pair_line(0, 90 + round_index, set_index=3) for round_index in range(rounds)]
    await warm(harness, hits + stored)

    # In each round, split stores of cached lines are offered one every other cycle from the FILL
    # of a cold line on. Younger loads of that line, issued first, wait for the FILL at odd LQ
    # indices, so that their wake-ups take the upper bank's slots while the stores complete and
    # commit. The two rounds offer the stores in cycles of opposite parity, so that one store is
    # accepted in the cycle in which the wake-ups start. The loads between the waiting ones hit.
    program = []
    round_of = {}
    offset_of = {}
    next_lq = harness.core.next_lq
    for round_index in range(rounds):
        for index in range(stores_per_round):
            line = stored[round_index * stores_per_round + index]
            round_of[len(program)] = round_index
            offset_of[len(program)] = 2 * index + round_index
            program.append(MemOp(STORE, line + 0x25, 4, rng.getrandbits(32)))
        if next_lq % 2:
            round_of[len(program)] = round_index
            program.append(MemOp(LOAD, hits[0], 8))
            next_lq += 1
        for index in range(24):
            round_of[len(program)] = round_index
            program.append(MemOp(LOAD, hits[index % 2] + 8 * (index % 8), 8))
            round_of[len(program)] = round_index
            program.append(MemOp(LOAD, missed[round_index] + 8 * (index % 8), 8))
            next_lq += 2
    first_load = len(program)
    for line in stored:
        program.append(MemOp(LOAD, line + 0x28, 8))
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, issue_window=160, offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    fills = {}

    def on_fill(event, *args):
        for round_index, line in enumerate(missed):
            if event == "fill" and args[0] == line // 64 and round_index not in fills:
                fills[round_index] = harness.env.cycle

    harness.l2.listeners.append(on_fill)

    # The hits and the final loads go to the upper port
    def port_of(core, uop, port):
        if uop.seq >= first_load or (uop.op.va & ~63) in hits:
            return 1
        return 0

    def issue_when(core, uop):
        if uop.seq >= first_load:
            stores = [core._find_seq(seq) for seq in offset_of]
            if any(store is None or store.commit_cycle is None for store in stores):
                return False
            return harness.env.cycle >= max(store.commit_cycle for store in stores) + 60
        round_index = round_of[uop.seq]
        if uop.op.is_store:
            return round_index in fills and harness.env.cycle >= fills[round_index] + offset_of[uop.seq]
        return round_index == 0 or harness.env.cycle >= fills.get(round_index - 1, harness.env.cycle + 1) + 60

    core.port_filter = port_of
    core.issue_filter = issue_when
    await until(harness, core.done, 40000, "retirement of the stores and loads")
    harness.l2.listeners.remove(on_fill)

    # No store is in STB2 when the final loads issue, and their lines are cached, so each hits
    stores = [core.retired_stores[seq] for seq in sorted(offset_of)]
    unpaired = [store.describe() for store in stores if not store.pair]
    if unpaired:
        raise AssertionError(f"stores not pair-issued: {unpaired[:3]}")
    failed = []
    for seq in range(first_load, len(program)):
        load = core.retired_loads[seq]
        if load.redispatches or load.cycle4 != "data":
            failed.append(f"{load.describe()} on port {load.issues[0][1]}: cycle 4 {load.cycle4}, {load.redispatches} redispatches")
    for round_index in range(rounds):
        harness.log.info(
            "pair late copy: round %d FILL in cycle %d, stores issued in cycles %s",
            round_index,
            fills.get(round_index, -1),
            [store.issue_cycle for store in stores[round_index * stores_per_round : (round_index + 1) * stores_per_round]],
        )
    harness.log.info("pair late copy: %d of %d loads of the stored lines hit", len(stores) - len(failed), len(stores))
    if failed:
        raise AssertionError(f"{len(failed)} loads took bytes of a store no longer in STB2: " + "; ".join(failed[:4]))
    await drain(harness)
    finish(harness, "pair_late_copy")


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "pair_replacement",
    "pair_issued_stores",
    "pair_probe",
    "pair_store_alone",
    "pair_sustained_loads",
    "pair_replays",
    "pair_store_tlb_miss",
    "pair_late_upper_half",
    "pair_tlb_miss_stream",
    "pair_late_copy",
]

KNOWN_FAILURES = {}

# The pairs exist only in variant B
VARIANTS = ("b",)
