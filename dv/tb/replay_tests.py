# Replay, flush and completion tests

import os
import random

import cocotb

from ..model.refmodel import LOAD, STORE, MemOp
from ..model.sv48 import PAGE_4K, PRIV_S, PTE_A, PTE_D, PTE_R, PTE_W, PageTables, Xlate
from . import streams
from .core import COMPLETED, DISPATCHED, ISSUED, PENDING, CoreConfig
from .directed_tests import Trace, gated, line_of
from .env import Component
from .l2 import L2Config
from .reconfig import Reconfigurer, check_write_log
from .structs import COMMIT, L2_FILL, L2_PROBE, L2_RSP, LOAD_DATA, PTW_REQ, PTW_RSP, REDISPATCH, SLICES, unpack_array, unpack_complete
from .top_tests import RemoteAgent, drain, finish, make, start, until, warm
from .walker import WalkerConfig

SEED = int(os.environ.get("CSL_SEED", "1"))
VARIANT = os.environ.get("CSL_VARIANT", "a")
REGION = streams.DATA_BASE + 0xC0_0000
FLAGS = PTE_R | PTE_W | PTE_A | PTE_D
TEST_FLUSH = "test"
LQ_ENTRIES = 160
SQ_ENTRIES = 112

# Cycles of the replay bound outside n: FILL on the channel to its write, event to E2, E2 to completion
FILL_TO_WRITE = 3
EVENT_TO_E2 = 7
E2_TO_COMPLETE = 4
# A withdrawn offer idles the port for a cycle and restarts its aging
WITHDRAWN_OFFER = 5


def seed_for(number):
    return 1000 * SEED + number


def bank_line(bank, index, base=REGION):
    """Line address of one bank (variant A) or pair (variant B), each index in a set of its own."""
    if VARIANT == "b":
        return base + 0x80 * index + 0x40 * (bank // 2)
    return base + 0x100 * index + 0x40 * bank


def ports_of(bank):
    """Issue ports that carry the returns of a bank, or of its pair in variant B."""
    if VARIANT == "b":
        return (bank & 2, (bank & 2) + 1)
    return (bank,)


def schedule_flush(core, target, cycle):
    """Ask the core model to flush from target in the cycle given, as the core may for its own reasons."""
    core.pending_flushes.append((target, False, TEST_FLUSH, cycle))


def flush_pending(core):
    return any(entry[2] == TEST_FLUSH for entry in core.pending_flushes)


class PortWatch(Component):
    """Judges every load return and completion against the loads in flight.

    It samples ahead of the core model, so it sees each cycle's flush before
    it is applied. Outputs of the flush cycle that name removed µops are void.
    From the next cycle on, a removed load may be named again only by its new
    dispatch, and no earlier than the cycle-4 return of its new issue. A load
    that has completed takes no further return, as load data after completion
    is a stale output.
    """

    def __init__(self, harness, pair_spread=True):
        super().__init__(harness.env)
        self.harness = harness
        self.pair_spread = pair_spread and VARIANT == "b"
        self.removed_lq = {}
        self.removed_rob = {}
        self.failures = []
        self.stats = {"returns": 0, "completions": 0, "void_returns": 0, "void_completions": 0, "kept_completions": 0, "checks_met": 0}
        self.flushes = []
        harness.env.components.insert(0, self)
        harness.core.listeners.append(self.on_core)

    def fail(self, text):
        text = f"cycle {self.env.cycle}: {text}"
        self.failures.append(text)
        self.harness.log.error(text)

    def on_core(self, event, uop, detail):
        if event != "flush":
            return
        core = self.harness.core
        index = core.index_of(uop)
        removed = [each for each in core.window[index:] if each.state != PENDING]
        now = self.env.cycle
        for each in removed:
            self.removed_rob[each.rob_id] = now
            if each.is_lq:
                self.removed_lq[each.lq_id] = now
        self.flushes.append((now, detail, len(removed), sum(1 for each in removed if each.state == ISSUED and each.is_load)))

        # Count removed hits whose check answers in this cycle, six cycles after their issue, whether or not
        # their void completion is shown
        self.stats["checks_met"] += sum(
            1
            for each in removed
            if each.is_load and each.issue_cycle == now - 6 and each.cycle4 == "data" and (each.state == ISSUED or each.complete_cycle == now)
        )

    def _flushed_now(self, core):
        if core.flush_now is None or core.flush_index is None:
            return set()
        return {id(uop) for uop in core.window[core.flush_index :] if uop.state != PENDING}

    def sample(self):
        if self.env.in_reset:
            return
        core = self.harness.core
        bus = self.bus
        now = self.env.cycle
        flushed = self._flushed_now(core)

        # Judge the returns of this cycle
        valid = bus.get("load_data_valid_o")
        if valid:
            words = unpack_array(bus.get("load_data_o"), LOAD_DATA.width, SLICES)
            for port in range(SLICES):
                if not (valid >> port) & 1:
                    continue
                data = LOAD_DATA.unpack(words[port])
                self.stats["returns"] += 1
                uop = core.find_load(data.lq_id)
                if uop is not None and id(uop) in flushed:
                    self.stats["void_returns"] += 1
                    continue
                removed = self.removed_lq.get(data.lq_id)
                if removed is not None:
                    fresh = uop is not None and uop.issue_cycle is not None and uop.issue_cycle > removed
                    if not fresh or now < uop.issue_cycle + 4:
                        kind = "cancelled return" if data.cancel else "return"
                        self.fail(f"{kind} on port {port} for lq {data.lq_id:#x}, removed by the flush of cycle {removed}")
                        continue
                    del self.removed_lq[data.lq_id]
                if uop is not None and uop.issue_cycle is not None and now < uop.issue_cycle + 4 and uop.state == ISSUED:
                    self.fail(f"return on port {port} for {uop.describe()} {now - uop.issue_cycle} cycles after its issue")

                # In variant B a replay of a load that was not rerouted returns on the bank of its pair given by the
                # parity of its LQ index
                if self.pair_spread and uop is not None and uop.state == ISSUED and uop.is_load and uop.issues:
                    va, size = uop.op.va, uop.op.size
                    pair = (va >> 6) & 1
                    own = uop.issues[-1][1] >> 1 == pair and va >> 3 == (va + size - 1) >> 3
                    if own and not (now == uop.issue_cycle + 4 and port == uop.port) and port != 2 * pair + (data.lq_id & 0xFF) % 2:
                        self.fail(f"replay return on port {port} for {uop.describe()}, whose pair and LQ index parity give port {2 * pair + (data.lq_id & 0xFF) % 2}")

                # A completed load takes no further return, so a halted load is not replayed. A load that faulted
                # may still see cancelled returns of parts already in the pipeline, by cycle 10 of its issue
                # (cycle 4 behind two reroutes and four lost slots) or 4 cycles after a replay granted at the fault.
                late = uop is not None and uop.state == COMPLETED and uop.complete_cycle < now
                in_flight = now <= max(uop.issue_cycle + 10, uop.complete_cycle + 4) if late else False
                if late and not (uop.exception and data.cancel and in_flight):
                    kind = "cancelled return" if data.cancel else "return"
                    after = "its fault" if uop.exception else "its completion"
                    self.fail(f"{kind} on port {port} for {uop.describe()} {now - uop.complete_cycle} cycles after {after}")

        # Judge the completions of this cycle
        word = bus.get("complete_o")
        if not word:
            return
        loads, _ = unpack_complete(word)
        for slot in loads:
            if not slot.valid:
                continue
            self.stats["completions"] += 1
            uop = core.find_rob(slot.rob_id)
            if uop is not None and id(uop) in flushed:
                self.stats["void_completions"] += 1
                continue
            if core.flush_now is not None and uop is not None:
                self.stats["kept_completions"] += 1
            removed = self.removed_rob.get(slot.rob_id)
            if removed is not None and (uop is None or uop.dispatch_cycle is None or uop.dispatch_cycle <= removed):
                self.fail(f"completion for rob id {slot.rob_id}, removed by the flush of cycle {removed}")
                continue
            # A fault completes without a check, so only a passed check is held to cycle 6
            if uop is not None and uop.is_load and not slot.exception and uop.issue_cycle is not None and now < uop.issue_cycle + 6:
                self.fail(f"completion of {uop.describe()} {now - uop.issue_cycle} cycles after its issue, before its check")

    def judge(self, name):
        self.harness.log.info(
            "%s: %d returns and %d load completions seen, %d returns and %d completions voided by a flush in their "
            "cycle, %d completions kept in a flush cycle, %d flushes",
            name,
            self.stats["returns"],
            self.stats["completions"],
            self.stats["void_returns"],
            self.stats["void_completions"],
            self.stats["kept_completions"],
            len(self.flushes),
        )
        if self.failures:
            raise AssertionError(f"{len(self.failures)} outputs named removed or unissued loads: " + "; ".join(self.failures[:4]))


class ReplayBound:
    """Holds every load completion to the replay bound from its latest possible event.

    The event is the issue, or the latest FILL, PROBE, walk answer or store
    commit before the completion. The bound is 3 cycles from a FILL to its
    write, 7 to E2 and 4 to completion, plus n. n counts two slots a fill or
    store commit (a forced write-buffer update), one a probe and one for every
    return on the ports of the load's bank, which covers every older replay
    and woken load. A flush or a halted load adds five cycles for the offer
    it may withdraw, and a bank fence adds its cycles and one more.
    """

    def __init__(self, harness, judged=None, all_ports=False):
        self.harness = harness
        self.env = harness.env
        self.judged = judged or (lambda uop: True)
        self.all_ports = all_ports
        self.fills = []
        self.probes = []
        self.walks = []
        self.commits = []
        self.flushes = []
        self.halts = []
        self.fences = []
        self.beats = {port: [] for port in range(SLICES)}
        self.over = []
        self.count = 0
        self.late = 0
        self.closest = None
        harness.env.cycle_hooks.append(self.tick)
        harness.core.listeners.append(self.on_core)

    def tick(self):
        bus = self.env.bus
        now = self.env.cycle
        if self.env.in_reset:
            return
        if bus.get("l2_rsp_valid_i") and bus.get("l2_rsp_ready_o"):
            op = L2_RSP.unpack(bus.get("l2_rsp_i")).op
            if op == L2_FILL:
                self.fills.append(now)
            elif op == L2_PROBE:
                self.probes.append(now)
        if bus.get("ptw_rsp_valid_i"):
            self.walks.append(now)
        if COMMIT.unpack(bus.get("commit_i")).stores:
            self.commits.append(now)
        valid = bus.get("load_data_valid_o")
        for port in range(SLICES):
            if (valid >> port) & 1:
                self.beats[port].append(now)

    def on_core(self, event, uop, detail):
        if event == "flush":
            self.flushes.append(self.env.cycle)
        elif event == "complete" and uop.exception:
            self.halts.append(self.env.cycle)
        elif event == "complete" and uop.is_load and self.judged(uop):
            self.judge(uop)

    def fence(self, start, end):
        self.fences.append((start, end))

    @staticmethod
    def between(cycles, low, high):
        return sum(1 for cycle in cycles if low < cycle <= high)

    def ports(self, uop):
        if self.all_ports:
            return range(SLICES)
        va = uop.op.va
        banks = {((va >> 6) & 3), (((va + uop.op.size - 1) >> 6) & 3)}
        return sorted({port for bank in banks for port in ports_of(bank)})

    def judge(self, uop):
        now = self.env.cycle
        events = [cycle for cycle in self.fills + self.probes + self.walks + self.commits if cycle <= now]
        event = max([uop.issue_cycle] + events)
        slots = 2 * self.between(self.fills, event, now) + self.between(self.probes, event, now)
        slots += 2 * self.between(self.commits, event, now)
        slots += sum(self.between(self.beats[port], event, now) for port in self.ports(uop))
        slots += WITHDRAWN_OFFER * (self.between(self.flushes, event, now) + self.between(self.halts, event, now))
        for start, end in self.fences:
            if end > event and start <= now:
                slots += min(end, now) - max(start, event) + 1
        bound = FILL_TO_WRITE + EVENT_TO_E2 + E2_TO_COMPLETE + slots
        latency = now - event
        self.count += 1
        self.late += event > uop.issue_cycle
        if self.closest is None or bound - latency < self.closest[1] - self.closest[0]:
            self.closest = (latency, bound)
        if latency > bound:
            self.over.append(f"{uop.describe()}: event at cycle {event}, completed at {now}, {latency} cycles against {bound}")

    def report(self, name):
        closest = self.closest or (0, 0)
        self.harness.log.info(
            "%s: %d completions held to the replay bound, %d after an event later than their issue, closest %d cycles against %d",
            name,
            self.count,
            self.late,
            closest[0],
            closest[1],
        )
        for text in self.over[:5]:
            self.harness.log.error("over the replay bound: %s", text)
        if self.over:
            raise AssertionError(f"{len(self.over)} loads completed past the replay bound: " + "; ".join(self.over[:3]))


def force_nfs(seqs):
    """Port filter that issues the stores named with nfs set on their own bank's port."""

    def choose(core, uop, port):
        if uop.seq in seqs:
            uop.nfs = True
            uop.pair = False
            if core.config.variant == "b":
                return port & 2
        return port

    return choose


# Flushes swept over the cycles around the replays of one bank


@cocotb.test()
async def flush_between_pick_and_offer(dut):
    """Loads of one bank miss and replay, and flushes land at every cycle offset around each fill."""
    name = "flush_between_pick_and_offer"
    rng = random.Random(seed_for(1))
    bank = 1
    warm_line = bank_line(bank, 63)
    program = []
    cold = []
    rounds = 100
    for round_index in range(rounds):
        lines = [bank_line(bank, (3 * round_index + index) % 60, REGION + 0x1_0000 * (1 + round_index)) for index in range(3)]
        cold += lines
        words = rng.sample(range(8), 2)
        for word in words:
            for line in lines:
                program.append(MemOp(LOAD, line + 8 * word, 8, is_unsigned=rng.random() < 0.5))
            program.append(MemOp(LOAD, warm_line + 8 * rng.randrange(8), 8))
    cold_lines = {line_of(line) for line in cold}
    harness = make(dut, seed_for(1), [], l2=L2Config(latency=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    watch = PortWatch(harness)
    await start(dut, harness)
    await warm(harness, [warm_line])

    # Add wrong-path blocks whose loads miss in the same bank and leave their LQ entries to other loads
    wrong_lines = [bank_line(bank, index, REGION + 0x200_0000) for index in range(32)]
    stream = streams.with_wrong_path(rng, program, 0.05, wrong_lines)
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=0.9, commit_rate=0.9, issue_window=32)
    core = harness.new_phase(program, stream, core=config)
    bound = ReplayBound(harness)

    # Sweep the flush over the 20 cycles after each FILL, from the fill's write through the woken loads' completions
    window = list(range(1, 21))
    state = {"count": 0, "planned": {}}
    offsets = []

    def on_l2(event, *args):
        if event != "fill" or args[0] not in cold_lines or flush_pending(core):
            return
        line = args[0]
        waiting = [uop for uop in core.window if uop.state == ISSUED and uop.is_load and not uop.wrong_path and line_of(uop.op.va) == line]
        if not waiting:
            return
        number = state["count"]
        state["count"] += 1
        offset = window[number % len(window)]
        choice = (number // len(window)) % 3
        first = waiting[0]
        if choice == 0:
            target = first
        else:
            later = [uop for uop in core.window[core.index_of(first) + 1 :] if uop.state != PENDING and not uop.wrong_path]
            same = [uop for uop in later if line_of(uop.op.va) == line]
            target = (same or later or [first])[0] if choice == 1 else (later or [first])[0]
        state["planned"][id(target)] = (harness.env.cycle, offset)
        schedule_flush(core, target, harness.env.cycle + offset)

    def on_flush(event, uop, detail):
        if event == "flush" and detail == TEST_FLUSH and id(uop) in state["planned"]:
            fill, offset = state["planned"].pop(id(uop))
            offsets.append((offset, harness.env.cycle - fill))

    trace = Trace(harness)
    stalls = {"run": 0, "longest": 0, "cycles": 0}

    def channel():
        bus = harness.env.bus
        if bus.get("l2_rsp_valid_i") and not bus.get("l2_rsp_ready_o"):
            stalls["run"] += 1
            stalls["cycles"] += 1
            stalls["longest"] = max(stalls["longest"], stalls["run"])
        else:
            stalls["run"] = 0

    harness.env.cycle_hooks.append(channel)
    harness.l2.listeners.append(on_l2)
    core.listeners.append(on_flush)
    harness.log.info("%s: %d loads of bank %d in %d rounds, flushes swept over offsets %d to %d after a FILL", name, len(program), bank, rounds, window[0], window[-1])
    await until(harness, core.done, 60000, "retirement of the program")
    await drain(harness)

    # Every offset of the window must have been flushed at with loads of the bank in flight
    fired = sorted({actual for _, actual in offsets})
    live_removed = sum(1 for _, kind, _, issued in watch.flushes if kind == TEST_FLUSH and issued)
    latencies = [trace.first_cycle("fill", line) - trace.first_cycle("read", line) for line in cold_lines if trace.first_cycle("fill", line)]
    harness.log.info("%d flushes fired at offsets %s from the FILL of their line; %d removed issued loads", len(offsets), fired, live_removed)
    harness.log.info(
        "READ to FILL %d to %d cycles over %d lines, responses held on the channel in %d cycles, %d in a row at most",
        min(latencies), max(latencies), len(latencies), stalls["cycles"], stalls["longest"],
    )
    watch.judge(name)
    bound.report(name)
    missing = [offset for offset in window if offset not in fired]
    assert not missing, f"no flush fired at offsets {missing}"
    assert live_removed >= 2 * len(window), f"only {live_removed} flushes removed issued loads"
    finish(harness, name)



# Halted loads and undone events while replays wait


@cocotb.test()
async def halted_replays(dut):
    """Loads that fault, fail their check or see their line probed while other loads of the bank wait to replay."""
    name = "halted_replays"
    rng = random.Random(seed_for(2))
    bank = 2
    rounds = 24
    pages = [0x0040_0000 + 0x1000 * index for index in range(8)]
    split_pages = [0x0048_0000 + 0x2000 * index for index in range(rounds // 2)]
    physical = REGION + 0x20_0000
    tables = PageTables()
    for index, page in enumerate(pages + split_pages):
        tables.map(1, page, physical + 0x1000 * index, PAGE_4K, FLAGS)

    # Lines of the bank in each page, as VA offsets
    def offset_of(index):
        return bank_line(bank, index, 0) % 0x1000

    def pa_of(va):
        page = va & ~0xFFF
        return physical + 0x1000 * (pages + split_pages).index(page) + (va & 0xFFF)

    program = []
    used = []
    splits = []
    error_vas = []
    for round_index in range(rounds):
        page = pages[round_index % len(pages)]
        lines = [page + offset_of((3 * (round_index // len(pages)) + index) % 16) for index in range(3)]
        used += lines
        for line in lines:
            program.append(MemOp(LOAD, line + 8 * rng.randrange(7), 8, is_unsigned=rng.random() < 0.5))

        # A split load whose first part lies in an unmapped page and whose second part misses
        if round_index % 2 == 0:
            splits.append(len(program))
            program.append(MemOp(LOAD, split_pages[round_index // 2] - 4, 8))

        # A load of a line whose FILL carries the error flag
        if round_index % 3 == 1:
            error_va = page + offset_of(15 - round_index // len(pages))
            error_vas.append(error_va)
            program.append(MemOp(LOAD, error_va + 8 * rng.randrange(7), 4))

        # A store with nfs set and a load of its bytes, which fails its check and waits for the store
        if round_index % 2 == 1:
            va = lines[rng.randrange(3)] + 8 * rng.randrange(7)
            program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
            program.append(MemOp(LOAD, va + 4 * rng.randrange(2), 4, is_unsigned=rng.random() < 0.5))
        for line in lines:
            program.append(MemOp(LOAD, line + 8 * rng.randrange(7), 8))
    nfs = {seq for seq, op in enumerate(program) if op.is_store}
    error_lines = sorted({line_of(pa_of(va)) for va in error_vas})
    harness = make(
        dut,
        seed_for(2),
        [],
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(12, 36), request_ready=1.0),
        l2=L2Config(latency=20, fill_jitter=6),
        core=CoreConfig(mispredict=0.0),
        error_lines=error_lines,
    )
    await start(dut, harness)

    # Put every mapped page in the DTLB, so that only the unmapped first parts walk
    await warm(harness, [page + 0x800 for page in pages + split_pages])
    config = CoreConfig(mispredict=0.0, issue_window=32)
    core = harness.new_phase(program, streams.plain_stream(program), core=config, error_lines=error_lines)
    core.port_filter = force_nfs(nfs)
    watch = PortWatch(harness)
    bound = ReplayBound(harness)
    trace = Trace(harness)

    # Write the last eight bytes of the lines in use from another agent, which the hart never touches
    remote_lines = sorted({pa_of(line) for line in used if line_of(pa_of(line)) not in error_lines})
    agent = RemoteAgent(harness, remote_lines, list(range(56, 64)), 0.02)

    # Note the split loads that fault while the READ of their second part is outstanding or its fill is recent
    halted = []

    def on_core(event, uop, detail):
        if event == "complete" and uop.exception and uop.seq in splits:
            line = line_of(pa_of(uop.op.va + 4))
            reads = [entry[0] for entry in trace.of("read", line)]
            fills = [entry[0] for entry in trace.of("fill", line)]
            if reads and reads[-1] >= uop.issue_cycle and (not fills or fills[-1] < reads[-1] or fills[-1] >= harness.env.cycle - 12):
                halted.append(uop.seq)

    core.listeners.append(on_core)
    harness.log.info(
        "%s: %d operations, %d split loads from an unmapped page, %d loads of %d error lines, %d stores with nfs set",
        name, len(program), len(splits), len(error_vas), len(error_lines), len(nfs),
    )
    await until(harness, core.done, 60000, "retirement of the program")
    agent.active = False
    await drain(harness)

    causes = sorted(set(core.trap_causes))
    harness.log.info(
        "%d traps with causes %s, %d split loads faulted near the fill of their second part, %d redispatches with skip_stb1, %d probes, %d remote writes",
        core.stats["traps"], causes, len(halted), core.stats["redispatch_skip_stb1"], harness.l2.stats["probes"], agent.done,
    )
    watch.judge(name)
    bound.report(name)
    assert 13 in causes and 5 in causes, f"trap causes {causes}, expected page faults (13) and access faults (5)"
    assert len(halted) >= 3, f"only {len(halted)} split loads faulted while their second part waited for its line"
    assert core.stats["redispatch_skip_stb1"] >= 4, "too few loads failed their check behind a store with nfs set"
    assert harness.l2.stats["probes"] >= 10, "too few probes of the lines in use"
    finish(harness, name)


# Bank fences while loads and stores wait to replay


@cocotb.test()
async def fence_with_waiting_replays(dut):
    """Bank fences in both directions while stores wait for walks and loads wait for walks and fills."""
    name = "fence_with_waiting_replays"
    rng = random.Random(seed_for(3))
    rounds = 8
    pages = [0x0060_0000 + 0x1000 * index for index in range(2 * rounds)]
    physical = REGION + 0x40_0000
    tables = PageTables()
    for index, page in enumerate(pages):
        tables.map(1, page, physical + 0x1000 * index, PAGE_4K, FLAGS)
    program = []
    spans = []
    for round_index in range(rounds):
        first = len(program)
        fresh = pages[2 * round_index : 2 * round_index + 2]
        stored = []
        for _ in range(6):
            va = rng.choice(fresh) + 64 * rng.randrange(64) + 8 * rng.randrange(8)
            stored.append(va)
            program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        for _ in range(10):
            va = rng.choice(fresh) + 64 * rng.randrange(64) + 4 * rng.randrange(16)
            program.append(MemOp(LOAD, va, 4, is_unsigned=rng.random() < 0.5))
        for va in stored:
            program.append(MemOp(LOAD, va + 4 * rng.randrange(2), 4))
        spans.append((first, len(program)))
    harness = make(
        dut,
        seed_for(3),
        program,
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(30, 60), request_ready=1.0),
        l2=L2Config(latency=20, fill_jitter=4),
        core=CoreConfig(mispredict=0.05, dispatch_rate=1.0, issue_rate=0.9),
    )
    entries = harness.core.stream
    harness.core.stream = []
    watch = PortWatch(harness, pair_spread=False)
    bound = ReplayBound(harness, all_ports=True)
    reconf = Reconfigurer(harness, VARIANT)
    core = harness.core
    await start(dut, harness)
    await reconf.read_state()

    # Fence once stores and loads have waited eight cycles or more since their issue and READs are out
    def waiting(kind):
        now = harness.env.cycle
        return [uop for uop in core.window if uop.state == ISSUED and uop.kind == kind and now - uop.issue_cycle >= 8]

    seen = {"stores": 0, "loads": 0}

    def trigger():
        stores, loads = waiting("store"), waiting("load")
        if stores and loads and sum(len(fills) for fills in harness.l2.unsent_fills.values()) >= 2:
            seen["stores"] += len(stores)
            seen["loads"] += len(loads)
            return True
        return False

    for first, end in spans:
        core.stream.extend(entries[first:end])
        record = await reconf.fence(not reconf.fenced, trigger=trigger)
        bound.fence(record.accepted, record.done)
        await until(harness, lambda: core.retired >= end, 20000, "retirement of the round")
    await drain(harness)
    failures = check_write_log(harness)
    if failures:
        raise AssertionError(f"{len(failures)} write log failures: " + "; ".join(failures[:4]))
    times = [record.time() for record in reconf.fences]
    harness.log.info(
        "%d fences, %d to %d cycles, with %d stores and %d loads waiting at the writes",
        len(times), min(times), max(times), seen["stores"], seen["loads"],
    )
    watch.judge(name)
    bound.report(name)
    reconf.finish()
    late = [time for time in times if time >= 3000]
    assert not late, f"fences took {late} cycles, limit 3000"
    assert seen["stores"] >= rounds // 2 and seen["loads"] >= rounds // 2, f"too few replays waiting at the fences: {seen}"
    finish(harness, name)


# A woken load ahead of older replays


@cocotb.test()
async def woken_ahead_of_older_replays(dut):
    """Loads woken by fills replay ahead of older loads that wait for a free MSHR."""
    name = "woken_ahead_of_older_replays"
    bank = 1
    base = REGION + 0x60_0000
    owners = [bank_line(bank, index, base) for index in range(16)]
    refused = [bank_line(bank, 16 + index, base) for index in range(20)]
    program = [MemOp(LOAD, line, 8) for line in owners]
    program += [MemOp(LOAD, line, 8) for line in refused]
    program += [MemOp(LOAD, line + 8, 8) for line in owners]
    first_refused, first_merged = len(owners), len(owners) + len(refused)
    owner_lines = [line_of(line) for line in owners]
    refused_lines = {line_of(line) for line in refused}
    harness = make(dut, seed_for(4), [], l2=L2Config(latency=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    await start(dut, harness)

    # Retire 140 loads first, so that the LQ ids of the loads below wrap in their middle
    filler_line = bank_line(bank, 63, base)
    await warm(harness, [filler_line])
    filler = [MemOp(LOAD, filler_line + 8 * (index % 8), 8) for index in range(LQ_ENTRIES - 20)]
    await until(harness, harness.new_phase(filler, streams.plain_stream(filler)).done, 20000, "retirement of the filler loads")
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, issue_window=48, offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    watch = PortWatch(harness)
    trace = Trace(harness)
    l2 = harness.l2
    env = harness.env
    l2.hold_response = lambda response: response.op == L2_FILL and response.line in owner_lines

    # Issue the owners, then the loads that find every MSHR busy, then the loads that merge into the owners
    def issued(seqs):
        return [core._find_seq(seq) for seq in seqs]

    def refused_ready():
        return len([entry for entry in trace.of("read") if entry[2] in owner_lines]) >= len(owners)

    def merged_ready():
        uops = issued(range(first_refused, first_merged))
        return all(uop is not None and uop.issue_cycle is not None and env.cycle >= uop.issue_cycle + 8 for uop in uops)

    rules = {seq: refused_ready for seq in range(first_refused, first_merged)}
    rules.update({seq: merged_ready for seq in range(first_merged, len(program))})
    core.issue_filter = gated(rules)

    # Release the held FILLs one every six cycles once the merged loads wait
    state = {"next": 0, "due": None}

    def release():
        if state["next"] >= len(owners):
            return
        if state["due"] is None:
            uops = issued(range(first_merged, len(program)))
            if all(uop is not None and uop.issue_cycle is not None for uop in uops):
                state["due"] = max(uop.issue_cycle for uop in uops) + 10
            return
        if env.cycle >= state["due"]:
            line = owner_lines[state["next"]]
            l2.release_responses(lambda response: response.line == line)
            state["next"] += 1
            state["due"] = env.cycle + 6

    # Record every return of the bank with the line of its load
    beats = []

    def record():
        valid = env.bus.get("load_data_valid_o")
        if not valid:
            return
        words = unpack_array(env.bus.get("load_data_o"), LOAD_DATA.width, SLICES)
        for port in range(SLICES):
            if (valid >> port) & 1:
                data = LOAD_DATA.unpack(words[port])
                uop = core.find_load(data.lq_id)
                if uop is not None:
                    beats.append((env.cycle, port, uop.seq, line_of(uop.op.va), data.cancel))

    env.cycle_hooks += [release, record]
    await until(harness, core.done, 20000, "retirement of the program")
    await drain(harness)
    if harness.l2.stats["reads"] < len(owners) + len(refused):
        raise AssertionError(f"only {harness.l2.stats['reads']} READs for {len(owners) + len(refused)} lines")

    # A woken load completes within the bound from its FILL, with n counting fills and woken loads only
    fills = {}
    for entry in trace.of("fill"):
        fills.setdefault(entry[2], []).append(entry[0])
    ports = ports_of(bank)

    def woken(beat):
        cycle, port, seq, line, cancel = beat
        return any(cycle - 40 <= fill < cycle for fill in fills.get(line, ()))

    over = []
    order = []
    passed_over = []
    worst = None
    for index, line in enumerate(owner_lines):
        fill = fills[line][0]
        owner = core.retired_loads[index]
        merged = core.retired_loads[first_merged + index]
        for uop in (owner, merged):
            done = uop.complete_cycle
            other = [b for b in beats if fill < b[0] < done and b[1] in ports and b[2] != uop.seq and woken(b)]
            slots = 2 * sum(1 for cycles in fills.values() for cycle in cycles if fill < cycle <= done) + len(other)
            limit = FILL_TO_WRITE + EVENT_TO_E2 + E2_TO_COMPLETE + slots
            if worst is None or done - fill - limit > worst[0] - worst[1]:
                worst = (done - fill, limit)
            if done - fill > limit:
                over.append(f"{uop.describe()}: FILL at {fill}, completed at {done}, {done - fill} cycles against {limit}")

        # The older of two loads woken by one fill in one bank goes first
        hit = {uop.seq: [b for b in beats if b[2] == uop.seq and not b[4] and b[0] > fill] for uop in (owner, merged)}
        if hit[owner.seq] and hit[merged.seq] and hit[owner.seq][0][0] > hit[merged.seq][0][0]:
            order.append(
                f"line {index}: woken {owner.describe()} returned at {hit[owner.seq][0][0]}, after the younger "
                f"{merged.describe()} at {hit[merged.seq][0][0]}"
            )

        # Count the refused replays that the merged load's bank served after the fill's write and before it
        if hit[merged.seq]:
            cycle, port = hit[merged.seq][0][:2]
            passed_over.append(
                sum(1 for b in beats if fill + FILL_TO_WRITE < b[0] < cycle and b[1] == port and b[3] in refused_lines and not woken(b))
            )
    # The LQ ids of the scenario must wrap, so that the age order above is taken across the wrap
    ids = [core.retired_loads[seq].lq_id for seq in range(len(program))]
    if len({lq_id >> 8 for lq_id in ids}) != 2:
        raise AssertionError(f"the LQ ids {ids[0]:#x} to {ids[-1]:#x} do not wrap")
    harness.log.info("LQ ids %#x to %#x", ids[0], ids[-1])
    harness.log.info(
        "%s: 16 fills released 6 cycles apart, %d returns of loads refused an MSHR, closest woken completion %d cycles after its FILL against %d, "
        "older refused replays returned between a fill's write and its merged load's data: %s",
        name, sum(1 for b in beats if b[3] in refused_lines and b[4]), worst[0], worst[1], passed_over,
    )
    watch.judge(name)
    if order:
        raise AssertionError(f"{len(order)} woken loads out of age order: " + "; ".join(order[:3]))
    if over:
        raise AssertionError(f"{len(over)} woken loads completed past the bound: " + "; ".join(over[:3]))
    finish(harness, name)


# Store replays after a DTLB miss, and loads that forward from them


@cocotb.test()
async def store_replay_forwarding(dut):
    """Stores that may forward replay after a walk, and loads on every port of their bank or pair forward from them."""
    name = "store_replay_forwarding"
    rng = random.Random(seed_for(5))
    bank = 2
    ports = ports_of(bank)
    groups = 8
    per_group = 10
    pages = [0x0070_0000 + 0x1000 * index for index in range(2 * groups)]
    physical = REGION + 0x70_0000
    tables = PageTables()
    for index, page in enumerate(pages):
        tables.map(1, page, physical + 0x1000 * index, PAGE_4K, FLAGS)
    filler_page = 0x006F_0000
    tables.map(1, filler_page, physical - 0x1000, PAGE_4K, FLAGS)

    # Put stores of another bank ahead of the first and the fifth group, so that the SQ ids wrap inside them
    fillers = {0: SQ_ENTRIES - 4, groups // 2: SQ_ENTRIES - 4 * per_group}
    program = []
    stores = []
    nfs = set()
    for group in range(groups):
        for index in range(fillers.get(group, 0)):
            program.append(MemOp(STORE, bank_line(0, index % 16, filler_page), 8, rng.getrandbits(64)))
        start_of = len(program)
        for index in range(per_group):
            page = pages[2 * group + index % 2]
            va = page + bank_line(bank, (5 * group + index) % 16, 0) % 0x1000 + 8 * rng.randrange(8)
            if index in (1, 4, 7):
                nfs.add(len(program))
            program.append(MemOp(STORE, va, 8, rng.getrandbits(64)))
        for index in range(per_group):
            store = program[start_of + index]
            program.append(MemOp(LOAD, store.va, 8))
            program.append(MemOp(LOAD, store.va + 4 * rng.randrange(2), 4, is_unsigned=rng.random() < 0.5))
        stores.append(list(range(start_of, start_of + per_group)))
    group_of = {}
    store_of = {}
    for group, seqs in enumerate(stores):
        for index, seq in enumerate(seqs):
            group_of[seq] = group
            loads = seqs[-1] + 1 + 2 * index
            for load in (loads, loads + 1):
                group_of[load] = group
                store_of[load] = seq
    harness = make(
        dut,
        seed_for(5),
        [],
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(20, 30), request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    await start(dut, harness)
    await warm(harness, [filler_page + 0x800])
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, issue_window=32, offset_mode="zero")
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    watch = PortWatch(harness)
    env = harness.env
    walker = harness.walker

    # Send each load to one port of the bank, both ports of the pair in variant B
    nfs_filter = force_nfs(nfs)

    def port_of(core, uop, port):
        if uop.op.is_store:
            return nfs_filter(core, uop, port)
        return ports[(uop.seq - 1) % len(ports)]

    # Issue a group once the one before has completed, and its loads once every store of the group has completed
    def allow(core, uop):
        group = group_of.get(uop.seq)
        if group is None:
            return True
        if uop.op.is_store:
            return group == 0 or all(core._find_seq(seq).state == COMPLETED for seq in range(stores[group][0]) if core._find_seq(seq) is not None)
        return all(core._find_seq(seq).state == COMPLETED for seq in stores[group])

    # Hold the stores of a group from commit until no flush is due, every load of a store that may forward has
    # completed and every load of a store with nfs set waits with skip_stb1, so that no load runs again after
    # its store has left STB2
    def hold(core, uop):
        if not uop.op.is_store or uop.seq not in group_of:
            return True
        if core.pending_flushes:
            return False
        for seq, store in store_of.items():
            if group_of[seq] != group_of[uop.seq]:
                continue
            load = core._find_seq(seq)
            if load is None:
                return False
            if store in nfs and not (load.skip_stb1 and load.state in (ISSUED, COMPLETED)):
                return False
            if store not in nfs and load.state != COMPLETED:
                return False
        return True

    core.port_filter = port_of
    core.issue_filter = allow
    core.commit_filter = hold

    # Flush from the eighth store of every group but the first at a swept offset from the answer of its first walk
    flushed = []

    def on_walk(event, request, leaf):
        walk_pages[request.id] = request.vpn << 12
        page = request.vpn << 12
        if page not in pages or pages.index(page) % 2 or pages.index(page) == 0:
            return
        group = pages.index(page) // 2
        target = core._find_seq(stores[group][per_group - 3])
        if target is None or target.state == PENDING:
            return
        offset = len(flushed) % 8
        due = walker.pending[-1][0] + offset
        flushed.append((group, offset, due))
        schedule_flush(core, target, due)

    walker.listeners.append(on_walk)

    # Hold every store completion after a walk to the store replay bound
    walks = []
    walk_pages = {}
    answers = []
    events = {"fills": [], "commits": [], "flushes": [], "beats": []}
    over = []
    replayed = []
    closest = [None, None]
    pair = VARIANT == "b"

    def tick():
        bus = env.bus
        if bus.get("ptw_rsp_valid_i"):
            walks.append(env.cycle)
            answers.append((env.cycle, walk_pages.get(PTW_RSP.unpack(bus.get("ptw_rsp_i")).id)))
        if bus.get("l2_rsp_valid_i") and bus.get("l2_rsp_ready_o") and L2_RSP.unpack(bus.get("l2_rsp_i")).op in (L2_FILL, L2_PROBE):
            events["fills"].append(env.cycle)
        if COMMIT.unpack(bus.get("commit_i")).stores:
            events["commits"].append(env.cycle)
        valid = bus.get("load_data_valid_o")
        events["beats"] += [env.cycle for port in ports if (valid >> port) & 1]

    def on_core(event, uop, detail):
        if event == "flush":
            events["flushes"].append(env.cycle)
        if event != "complete" or not uop.op.is_store or uop.seq not in group_of:
            return
        now = env.cycle
        walk = max([cycle for cycle in walks if cycle <= now], default=None)
        if walk is None or walk < uop.issue_cycle:
            return
        replayed.append(uop.seq)
        group = stores[group_of[uop.seq]]
        ahead = sum(1 for seq in group if seq != uop.seq and (other := core._find_seq(seq)) is not None and other.complete_cycle is not None and walk < other.complete_cycle < now)

        def count(name):
            return sum(1 for cycle in events[name] if walk < cycle <= now)

        slots = 2 * count("fills") + 2 * count("commits") + count("beats") + (6 if pair else 5) * count("flushes")
        limit = (EVENT_TO_E2 + 1 + 5 * ahead if pair else EVENT_TO_E2 + 4 * ahead) + slots + E2_TO_COMPLETE
        if closest[0] is None or limit - (now - walk) < closest[1] - closest[0]:
            closest[:] = [now - walk, limit]
        if now - walk > limit:
            over.append(f"{uop.describe()}: walk answered at {walk}, completed at {now}, {now - walk} cycles against {limit}")

    env.cycle_hooks.append(tick)
    core.listeners.append(on_core)
    harness.log.info("%s: %d groups of %d stores to two pages the DTLB has not seen, %d with nfs set, loads on ports %s", name, groups, per_group, len(nfs), list(ports))
    await until(harness, core.done, 40000, "retirement of the program")
    await drain(harness)

    # Every load of a store that may forward must take its bytes from STB1 in cycle 4
    missed = []
    served = {port: 0 for port in ports}
    for load, store in store_of.items():
        if store in nfs:
            continue
        uop = core.retired_loads[load]
        port = uop.issues[-1][1]
        if uop.redispatches or uop.cycle4 != "data":
            source = core.retired_stores[store]
            missed.append(
                f"{uop.describe()} on port {port} at cycle {uop.issue_cycle}: cycle 4 {uop.cycle4}, {uop.redispatches} "
                f"redispatches; store #{store} issued at {source.issue_cycle}, completed at {source.complete_cycle}"
            )
        else:
            served[port] += 1
    # Stores that waited for one walk and replay through one bank complete oldest first
    inversions = []
    straddled = 0
    for group, seqs in enumerate(stores):
        straddled += len({core.retired_stores[seq].sq_id >> 7 for seq in seqs}) == 2
    for answer, page in answers:
        waited = {}
        for seqs in stores:
            for seq in seqs:
                uop = core.retired_stores[seq]
                if uop.op.va & ~0xFFF != page or not uop.issue_cycle < answer - 1 < answer < uop.complete_cycle:
                    continue
                upper = pair and seq in nfs and uop.sq_id % 2
                waited.setdefault(upper, []).append(uop)
        for members in waited.values():
            done = [uop.complete_cycle for uop in members]
            if done != sorted(done) or len(set(done)) != len(done):
                inversions.append(", ".join(f"sq {uop.sq_id:#x} at {uop.complete_cycle}" for uop in members))
    harness.log.info("%d groups straddle an SQ id wrap, %d walk answers checked for replay order", straddled, len(answers))
    if inversions:
        raise AssertionError(f"{len(inversions)} store replay runs out of age order: " + "; ".join(inversions[:2]))
    assert straddled >= 2, f"only {straddled} groups straddle an SQ id wrap"
    walked = [group for group in range(groups) if all(any(walk[1] == page >> 12 for walk in walker.walks) for page in pages[2 * group : 2 * group + 2])]
    harness.log.info(
        "%d store completions after a walk, closest %s cycles after the walk answer against %s, %d flushes at offsets %s "
        "from a walk answer, loads served from STB1 in cycle 4 by port %s",
        len(replayed), closest[0], closest[1], len(flushed), sorted({offset for _, offset, _ in flushed}), served,
    )
    unpaired = [core.retired_stores[seq].describe() for group in stores for seq in group if seq not in nfs and not core.retired_stores[seq].pair]
    if pair and unpaired:
        raise AssertionError(f"stores not pair-issued: {unpaired[:3]}")
    watch.judge(name)
    if missed:
        for text in missed:
            harness.log.error("missed forward: %s", text)
        raise AssertionError(f"{len(missed)} loads missed a replayed store in STB1: " + "; ".join(missed[:4]))
    if over:
        raise AssertionError(f"{len(over)} store replays completed past the bound: " + "; ".join(over[:3]))
    assert len(walked) == groups, f"only groups {walked} walked"
    assert len(replayed) >= 5 * groups, f"only {len(replayed)} stores completed after a walk"
    assert all(served[port] for port in ports), f"some port of the bank served no forward: {served}"
    finish(harness, name)


# Completions under flushes while the LQ ids wrap


@cocotb.test()
async def completion_flush_wrap(dut):
    """A long load stream wraps the LQ ids while flushes land in the cycles the checks answer."""
    name = "completion_flush_wrap"
    rng = random.Random(seed_for(6))
    warm_lines = [REGION + 0x90_0000 + 64 * index for index in range(24)]
    cold_base = REGION + 0x98_0000
    program = []
    for index in range(1300):
        draw = rng.random()
        if draw < 0.08:
            line = cold_base + 64 * index
            program.append(MemOp(LOAD, line + 8 * rng.randrange(8), 8))
        elif draw < 0.095:
            # A load with VA[63:56] set takes an access fault and completes from its LQ entry
            program.append(MemOp(LOAD, 1 << 60 | rng.choice(warm_lines) + 8 * rng.randrange(8), 8))
        elif draw < 0.2:
            line = rng.choice(warm_lines)
            size = rng.choice((4, 8))
            program.append(MemOp(STORE, line + size * rng.randrange(64 // size), size, rng.getrandbits(8 * size)))
        else:
            line = rng.choice(warm_lines)
            size = rng.choice((1, 2, 4, 8))
            offset = rng.randrange(64 - size + 1) if rng.random() < 0.15 else size * rng.randrange(64 // size)
            program.append(MemOp(LOAD, line + offset, size, is_unsigned=rng.random() < 0.5))
    harness = make(dut, seed_for(6), [], l2=L2Config(latency=20, fill_jitter=4), core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, warm_lines)
    stream = streams.with_wrong_path(rng, program, 0.04, warm_lines + [cold_base + 0x4_0000 + 64 * index for index in range(16)])
    config = CoreConfig(mispredict=0.05, dispatch_rate=1.0, issue_rate=0.9, commit_rate=0.9, issue_window=32)
    core = harness.new_phase(program, stream, core=config)
    watch = PortWatch(harness)
    env = harness.env

    # Flush from the load, the µop before it or the one after it, in the cycle its check may answer
    offsets = (6, 6, 5, 7, 6, 8)
    plan = {"count": 0}
    wraps = {"last": None, "count": 0}

    def on_core(event, uop, detail):
        if event == "issue" and uop.is_load and not uop.wrong_path and not flush_pending(core) and rng.random() < 0.2:
            number = plan["count"]
            plan["count"] += 1
            index = core.index_of(uop)
            choice = number % 3
            neighbour = index - 1 if choice == 1 else index + 1 if choice == 2 else index
            fits = 0 <= neighbour < len(core.window) and core.window[neighbour].state != PENDING and not core.window[neighbour].wrong_path
            target = core.window[neighbour] if fits else uop
            schedule_flush(core, target, env.cycle + offsets[number % len(offsets)])
        elif event == "complete" and uop.is_load:
            index = uop.lq_id & 0xFF
            if wraps["last"] is not None and index < wraps["last"] - 80:
                wraps["count"] += 1
            wraps["last"] = index

    core.listeners.append(on_core)
    harness.log.info("%s: %d operations, flushes after about one load issue in five", name, len(program))
    await until(harness, core.done, 60000, "retirement of the stream")
    await drain(harness)
    tests = sum(1 for _, kind, _, _ in watch.flushes if kind == TEST_FLUSH)
    harness.log.info(
        "%d flushes of the test, %d LQ id wraps seen in completions, %d loads committed, %d traps",
        tests, wraps["count"], core.stats["loads_committed"], core.stats["traps"],
    )
    watch.judge(name)
    assert wraps["count"] >= 4, f"the LQ ids wrapped only {wraps['count']} times"
    assert core.stats["traps"] >= 5, f"only {core.stats['traps']} loads faulted"
    harness.log.info("%d removed hits had their check answer in the flush cycle", watch.stats["checks_met"])
    assert watch.stats["checks_met"] >= 10, "too few flushes removed a load in the cycle of its check answer"
    assert watch.stats["kept_completions"] >= 5, "too few completions met a flush that kept their load"
    finish(harness, name)



# Fault address of a split load whose second part faults


@cocotb.test()
async def split_fault_tval(dut):
    """Split loads whose second part page-faults or reads an error line report that part's first byte."""
    name = "split_fault_tval"
    mapped = [0x0050_0000, 0x0050_2000]
    physical = REGION + 0xA0_0000
    tables = PageTables()
    for index, page in enumerate(mapped):
        tables.map(1, page, physical + 0x1000 * index, PAGE_4K, FLAGS)
    error_line = line_of(physical + 0x1000 + 0x40)
    program = [
        MemOp(LOAD, mapped[0] + 0x1000 - 4, 8),
        MemOp(LOAD, mapped[0] + 0x1000 - 2, 4),
        MemOp(LOAD, mapped[1] + 0x40 - 4, 8),
        MemOp(LOAD, mapped[1] - 4, 8),
        MemOp(LOAD, mapped[1] + 0x80, 8),
    ]
    harness = make(
        dut,
        seed_for(7),
        program,
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(10, 20), request_ready=1.0),
        core=CoreConfig(mispredict=0.0, dispatch_rate=0.2),
        error_lines=[error_line],
    )
    core = harness.core

    # Record every fault against the model, then take the trap as the core model does
    seen = []
    wrong = []

    def trap(uop):
        expected = harness.outcomes[uop.seq]
        if not any(entry[0] is uop for entry in core.pending_flushes):
            seen.append((uop.seq, uop.cause, uop.tval))
            if uop.cause != expected.cause or uop.tval not in expected.tvals:
                wrong.append(
                    f"{uop.describe()}: cause {uop.cause} tval {uop.tval:#x}, the model expects cause {expected.cause} "
                    f"tval {', '.join(hex(tval) for tval in expected.tvals)}"
                )
            core.trap_causes.append(uop.cause)
            core.pending_flushes.append((uop, False, "trap", harness.env.cycle + 1))

    core._trap = trap
    await start(dut, harness)
    await drain(harness)
    for seq, cause, tval in seen:
        harness.log.info("load #%d faulted with cause %d, tval %#x", seq, cause, tval)
    if len(seen) != 4:
        raise AssertionError(f"{len(seen)} faults for the four faulting loads")
    if wrong:
        raise AssertionError(f"{len(wrong)} faults with another cause or tval: " + "; ".join(wrong))
    finish(harness, name)


# Failed checks of loads that miss


class RequestWatch:
    """Every cycle in which redispatch_o is presented, with the ROB id and skip_stb1 it carries."""

    def __init__(self, harness):
        self.env = harness.env
        self.requests = []
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        bus = self.env.bus
        if not self.env.in_reset and bus.get("redispatch_valid_o"):
            request = REDISPATCH.unpack(bus.get("redispatch_o"))
            self.requests.append((self.env.cycle, request.rob_id, request.skip_stb1))

    def between(self, low, high):
        return [entry for entry in self.requests if low <= entry[0] <= high]


async def check_request_round(harness, watch, trace, shape, cached, index, base, rng):
    """One load L whose 8-byte granule a store it must not take covers; return the judgement of L's request.

    In the younger shape a store younger than L is issued on L's bank one cycle before L, and L takes its
    bytes from STB1. In the older shape a store older than L covers the granule and has been replaced in
    STB1 by 16 later stores of the bank. Either way L's check fails, and the request must come from L's
    cycle 7 whether or not L's line is in the L1.
    """
    bank = index % 4 if VARIANT == "a" else 2 * (index % 2)
    store_port = bank
    load_port = bank if VARIANT == "a" else bank + index // 2 % 2
    line = bank_line(bank, index, base + (0 if cached else 0x10_0000))
    granule = line + 8 * rng.randrange(8)
    store = MemOp(STORE, granule + 4 * rng.randrange(2), 4, rng.getrandbits(32))
    load = MemOp(LOAD, granule, 8)
    if cached:
        await warm(harness, [line])
    if shape == "younger":
        program = [load, store]
        load_seq, store_seq = 0, 1
    else:
        others = [bank_line(bank, 20 + step, base + 0x20_0000) + 8 * rng.randrange(8) for step in range(16)]
        program = [store] + [MemOp(STORE, va, 8, rng.getrandbits(64)) for va in others] + [load]
        load_seq, store_seq = len(program) - 1, 0
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, redispatch_ready=1.0, offset_mode="zero", group_sizes=(4,))
    core = harness.new_phase(program, streams.plain_stream(program), core=config)

    def port_of(core, uop, port):
        return store_port if uop.op.is_store else load_port

    # Issue the stores in program order, and the load one cycle after the last of them
    def in_order(core, uop):
        last = uop.seq if uop.op.is_store else len(program)
        earlier = [core._find_seq(seq) for seq in range(last) if program[seq].is_store]
        return all(each.issue_cycle is not None and harness.env.cycle > each.issue_cycle for each in earlier)

    # Keep the older store in STB2 until the load has been redispatched or has completed
    def hold_store(core, uop):
        if shape == "younger" or uop.seq != store_seq:
            return True
        waiting = core._find_seq(load_seq)
        return waiting.state == COMPLETED or waiting.redispatches > 0

    # Note the ROB id of the load's first issue, because the load takes another one when it is dispatched again
    first_issue = {}

    def on_issue(event, uop, port):
        if event == "issue" and uop.seq == load_seq and not first_issue:
            first_issue.update(cycle=harness.env.cycle, rob_id=uop.rob_id, uop=uop)

    # Note the cycle-4 return of that issue
    def on_cycle():
        if first_issue and harness.env.cycle == first_issue["cycle"] + 4:
            first_issue["cycle4"] = first_issue["uop"].cycle4 or "no return"

    core.port_filter = port_of
    core.issue_filter = in_order
    core.commit_filter = hold_store
    core.listeners.append(on_issue)
    harness.env.cycle_hooks.append(on_cycle)
    await until(harness, core.done, 5000, f"retirement of {shape} round {index}")
    core.listeners.remove(on_issue)
    harness.env.cycle_hooks.remove(on_cycle)
    await drain(harness)

    # Judge the first request that names L after its first issue
    uop = core.retired_loads[load_seq]
    issue, port, _ = uop.issues[0]
    ahead = core.retired_stores[store_seq]
    first = [entry for entry in watch.between(issue, harness.env.cycle) if entry[1] == first_issue["rob_id"]]
    others = [entry for entry in watch.between(issue, issue + 7) if entry[1] != first_issue["rob_id"]]
    reads = [entry[0] - issue for entry in trace.of("read", line_of(line)) if entry[0] >= issue]
    cycle = first[0][0] - issue if first else None
    skip = first[0][2] if first else None
    text = (
        f"{shape} store, line {'cached' if cached else 'not cached'}: {uop.describe()} issued on port {port} in cycle {issue}, "
        f"{ahead.kind} #{ahead.seq} issued on port {ahead.issues[0][1]} in cycle {ahead.issues[0][0]}; cycle 4 {first_issue['cycle4']}, "
        f"READ of its line in its cycles {reads[:1]}, first request naming it in its cycle {cycle} with skip_stb1 {skip}"
    )
    harness.log.info("round %d: %s", index, text)
    wrong = None
    if ahead.issues[0][1] != store_port or port != load_port or (shape == "younger" and issue != ahead.issues[0][0] + 1):
        wrong = f"the stimulus missed the case: {text}"
    elif cached == bool(reads):
        wrong = f"the line was {'missed' if reads else 'hit'} against the stimulus: {text}"
    elif cycle is None or skip != 1:
        wrong = f"no request with skip_stb1 = 1: {text}"
    elif cycle != 7 and not (cycle > 7 and others):
        wrong = f"request from cycle {cycle}, expected cycle 7: {text}"
    return wrong


@cocotb.test()
async def miss_check_request(dut):
    """Loads that miss and fail their STB2 check are named in a redispatch request from their cycle 7."""
    name = "miss_check_request"
    rng = random.Random(seed_for(8))
    harness = make(dut, seed_for(8), [], l2=L2Config(latency=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    watch = RequestWatch(harness)
    trace = Trace(harness)
    await start(dut, harness)
    base = REGION + 0x80_0000
    failures = {}
    index = 0
    for shape in ("younger", "older"):
        for cached in (True, False):
            for _ in range(4):
                wrong = await check_request_round(harness, watch, trace, shape, cached, index, base, rng)
                if wrong:
                    failures.setdefault((shape, cached), []).append(wrong)
                index += 1
    for (shape, cached), texts in failures.items():
        harness.log.error("%s store, line %s: %d of 4 rounds failed", shape, "cached" if cached else "not cached", len(texts))
    finish(harness, name)
    if failures:
        raise AssertionError("; ".join(texts[0] for texts in failures.values()))


# Failed checks meeting the walk fault of the other part

WALK_BASE = 0x30_0000_0000
# Cycle after the load's issue in which the forwarding part's check answers, by the part on the unmapped page.
# A check answers four cycles after its bank access, which is cycle 2 for a first part on the issue port's
# bank and cycle 3 for a second part there, because the first part's E1 forms it.
CHECK_ANSWER = {"first": 7, "second": 6}
# Cycles after the load's issue for which the core keeps redispatch_ready_i low
READY_HELD = 24


class WalkWatch:
    """Walk requests, walk answers and load completions at the ports, with their cycles."""

    def __init__(self, harness):
        self.env = harness.env
        self.pages = {}
        self.accepts = []
        self.answers = []
        self.completions = []
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        bus = self.env.bus
        if self.env.in_reset:
            return
        if bus.get("ptw_rsp_valid_i"):
            answer = PTW_RSP.unpack(bus.get("ptw_rsp_i"))
            self.answers.append((self.env.cycle, self.pages.get(answer.id), answer.page_fault, answer.access_fault))
        if bus.get("ptw_req_valid_o") and bus.get("ptw_req_ready_i"):
            request = PTW_REQ.unpack(bus.get("ptw_req_o"))
            self.pages[request.id] = request.vpn
            self.accepts.append((self.env.cycle, request.vpn))
        word = bus.get("complete_o")
        if word:
            loads, _ = unpack_complete(word)
            for slot in loads:
                if slot.valid:
                    self.completions.append((self.env.cycle, slot.rob_id, slot.exception, slot.cause, slot.tval))


def walk_pages(index):
    """The mapped page below, the unmapped page and the mapped page above of one round."""
    base = WALK_BASE + 0x1_0000 * index
    return base + 0x1000, base + 0x2000, base + 0x3000


def walk_ports(va, index):
    """Issue port of a load of its own bank, either port of its pair in turn in variant B, and the port of a store."""
    if VARIANT == "b":
        pair = (va >> 6) & 1
        return 2 * pair + index % 2, 2 * pair
    bank = (va >> 6) & 3
    return bank, bank


async def walk_fault_round(harness, requests, watch, plan, index, rng):
    """One split load L whose part on the unmapped page walks while its other part takes a younger store S from STB1.

    In the first shape part 0 lies on the unmapped page, in the second part 1 does. S is issued on the bank
    of the forwarding part one cycle before L, and L on the same bank. With a lead, a younger load of the
    unmapped page is issued that many cycles before L, so that L's part merges into a walk that started earlier.
    The walker answers delay cycles after it accepts a walk. Returns the cycles after L's issue in which the
    unmapped page's walk answered while L was in flight, and the failure, if any.
    """
    shape, fault, delay, lead = plan
    below, unmapped, above = walk_pages(index)
    if shape == "first":
        load = MemOp(LOAD, unmapped + 0xFFC, 8)
        store = MemOp(STORE, above, 4, rng.getrandbits(32))
    else:
        load = MemOp(LOAD, below + 0xFFC, 8)
        store = MemOp(STORE, below + 0xFFC, 4, rng.getrandbits(32))
    load_port, store_port = walk_ports(store.va, index)
    # Put the younger load in the pair that S does not use, so that variant B can issue it beside the pair issue of S
    younger = unmapped + (0x80 if (store.va >> 6) & 1 else 0x40)
    program = [load, store]
    offsets = {0: 0, 1: -1}
    if lead is not None:
        program.append(MemOp(LOAD, younger, 8))
        offsets[2] = -lead
    ports = {0: load_port, 1: store_port, 2: walk_ports(younger, index)[0]}
    anchor = min(offsets, key=lambda seq: (offsets[seq], seq != 1))
    await warm(harness, [below + 0xFC0, above])

    harness.walker.config.delay = (delay, delay)
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, redispatch_ready=0.0, offset_mode="zero", group_sizes=(4,))
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    env = harness.env
    issued = {}
    final = []

    def port_of(core, uop, port):
        return ports[uop.seq]

    # Issue each µop at its offset from the first, until L has issued
    def on_time(core, uop):
        if 0 in issued or offsets[uop.seq] == offsets[anchor]:
            return True
        return anchor in issued and env.cycle >= issued[anchor][0] + offsets[uop.seq] - offsets[anchor]

    # Note the first issues, L's completions and the first flush that removes L
    def on_core(event, uop, detail):
        if event == "issue" and uop.seq not in issued:
            issued[uop.seq] = (env.cycle, detail, uop.rob_id)
        elif event == "complete" and uop.seq == 0:
            final.append((env.cycle, uop.exception, uop.cause, uop.tval))
        elif event == "flush" and 0 in issued and "removed" not in issued:
            if core.index_of(uop) <= core.index_of(core._find_seq(0)):
                issued["removed"] = (env.cycle, detail)

    # Raise redispatch_ready_i once L has waited
    def on_cycle():
        if 0 in issued and env.cycle >= issued[0][0] + READY_HELD:
            core.config.redispatch_ready = 1.0

    core.port_filter = port_of
    core.issue_filter = on_time
    core.listeners.append(on_core)
    env.cycle_hooks.append(on_cycle)
    await until(harness, core.done, 5000, f"retirement of round {index}")
    core.listeners.remove(on_core)
    env.cycle_hooks.remove(on_cycle)
    await drain(harness)

    # Take L's requests and completions from its first issue until the flush that removed it, which voids its own cycle
    issue, port, rob_id = issued[0]
    removed, kind = issued["removed"]
    named = [entry for entry in requests.between(issue, removed - 1) if entry[1] == rob_id]
    done = [entry for entry in watch.completions if issue <= entry[0] < removed and entry[1] == rob_id]
    vpn = (unmapped >> 12) & ((1 << 36) - 1)
    flag = 2 if fault == "page" else 3
    first = issue - (lead or 0)
    accepts = [entry[0] - issue for entry in watch.accepts if first <= entry[0] < removed and entry[1] == vpn]
    answers = [entry[0] - issue for entry in watch.answers if first < entry[0] < removed and entry[1] == vpn and entry[flag]]
    expected = harness.outcomes[0]
    timing = {seq: issued[seq][0] - issue for seq in offsets}
    text = (
        f"{shape} part on the unmapped page, {fault} fault, walker delay {delay}, "
        f"{'no younger load' if lead is None else f'younger load of the page {lead} cycles ahead'}: "
        f"L issued on port {port} in cycle {issue}, S on port {issued[1][1]} in L's cycle {timing[1]}"
        f"{'' if lead is None else f', the younger load on port {issued[2][1]} in cycle {timing[2]}'}; "
        f"walks of the page accepted in L's cycles {accepts} and answered with the fault in {answers}; "
        f"requests naming L in cycles {sorted({entry[0] - issue for entry in named})}, "
        f"completions in cycles {[(entry[0] - issue, entry[3]) for entry in done]}; removed in cycle {removed - issue} by {kind}"
    )
    harness.log.info("round %d: %s", index, text)

    # Judge the stimulus, then the outcomes of L's first dispatch, then L's end
    wrong = None
    last = final[-1] if final else None
    if timing != offsets or any(issued[seq][1] != ports[seq] for seq in offsets) or not answers:
        wrong = f"the stimulus missed the case: {text}"
    elif named and done:
        wrong = f"L was named in a redispatch request and completed: {text}"
    elif not named and not done:
        wrong = f"L neither was named in a request nor completed before its flush: {text}"
    elif named and named[0][0] - issue != CHECK_ANSWER[shape] + 1:
        wrong = f"the first request naming L came in its cycle {named[0][0] - issue}, not in cycle {CHECK_ANSWER[shape] + 1}: {text}"
    elif any(not entry[2] for entry in named):
        wrong = f"a request naming L has skip_stb1 = 0: {text}"
    elif done and (not done[0][2] or done[0][3] != expected.cause or done[0][4] not in expected.tvals):
        wrong = f"L completed with cause {done[0][3]} and tval {done[0][4]:#x}, the model expects cause {expected.cause}: {text}"
    elif last is None or not last[1] or last[2] != expected.cause or last[3] not in expected.tvals:
        wrong = f"L ended with {last}, the model expects cause {expected.cause} and tval {expected.tvals[0]:#x}: {text}"
    return answers, wrong


async def walk_fault_sweep(dut, name, number, plans):
    """Run the rounds of plans and require that a walk fault met the failed check in some round of each fault kind."""
    rng = random.Random(seed_for(number))
    tables = PageTables()
    physical = REGION + 0xE0_0000
    for index, (_, fault, _, _) in enumerate(plans):
        below, unmapped, above = walk_pages(index)
        tables.map(1, below, physical + 0x4000 * index, PAGE_4K, FLAGS)
        tables.map(1, above, physical + 0x4000 * index + 0x1000, PAGE_4K, FLAGS)
        if fault == "access":
            tables.poison(1, unmapped, 0)
    harness = make(
        dut,
        seed_for(number),
        [],
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=tables,
        walker=WalkerConfig(delay=(1, 1), request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    requests = RequestWatch(harness)
    watch = WalkWatch(harness)
    ports = PortWatch(harness)
    await start(dut, harness)
    harness.log.info("%s: %d rounds, the core holds redispatch_ready_i low for %d cycles after each load's issue", name, len(plans), READY_HELD)
    failures = []
    met = {}
    for index, plan in enumerate(plans):
        answers, wrong = await walk_fault_round(harness, requests, watch, plan, index, rng)
        shape, fault = plan[:2]
        if CHECK_ANSWER[shape] in answers:
            met.setdefault(fault, []).append(index)
        if wrong:
            failures.append(wrong)
    ports.judge(name)
    finish(harness, name)
    harness.log.info("%s: the walk fault met the failed check answer in rounds %s", name, met)
    for text in failures:
        harness.log.error(text)
    missed = sorted({plan[1] for plan in plans} - set(met))
    if missed:
        failures.append(f"stimulus missed the case: no walk with a {' or '.join(missed)} fault answered in the cycle of the failed check")
    if failures:
        raise AssertionError(f"{len(failures)} failures in {len(plans)} rounds: " + "; ".join(failures[:2]))


@cocotb.test()
async def split_check_walk_fault(dut):
    """Split loads whose part 0 walks to a fault while part 1 takes a younger store from STB1 and fails its check."""
    timings = [(1, None), (2, None), (3, None), (4, None), (1, 1), (1, 0)]
    plans = [("first", fault, delay, lead) for fault in ("page", "access") for delay, lead in timings]
    await walk_fault_sweep(dut, "split_check_walk_fault", 9, plans)


@cocotb.test()
async def split_check_walk_fault_second(dut):
    """The mirror case, with part 1 on the unmapped page and part 0 failing its check."""
    # Part 1 reaches its bank after part 0, so its own walk answers after part 0's check. A younger load of
    # the page starts the walk earlier, and part 1 merges into it.
    timings = [(1, None), (1, 1), (1, 0), (2, 0), (3, 0), (4, 0)]
    plans = [("second", fault, delay, lead) for fault in ("page", "access") for delay, lead in timings]
    await walk_fault_sweep(dut, "split_check_walk_fault_second", 10, plans)


# Load results reaching their loads


class LoadLedger(Component):
    """Returns, completions and redispatch requests of every LQ operation, kept by dispatch.

    It samples ahead of the core model, so it sees each flush in its own cycle
    and leaves out the outputs that the flush makes void. Two rules of the
    Interface page fail at once: two non-cancelled returns that name one LQ id
    in one cycle, and a request that names no µop in flight or carries other
    identifiers than the µop it names.
    """

    def __init__(self, harness):
        super().__init__(harness.env)
        self.harness = harness
        self.records = []
        self.current = {}
        self.failures = []
        self.issues_by_cycle = {}
        harness.env.components.insert(0, self)
        harness.core.listeners.append(self.on_core)

    def fail(self, text):
        text = f"cycle {self.env.cycle}: {text}"
        self.failures.append(text)
        self.harness.log.error(text)

    def record(self, uop):
        entry = self.current.get(id(uop))
        if entry is None or entry["uop"] is not uop or entry["dispatch"] != uop.dispatch_cycle:
            entry = {
                "uop": uop,
                "seq": uop.seq,
                "dispatch": uop.dispatch_cycle,
                "lq_id": uop.lq_id,
                "issues": [],
                "returns": [],
                "completions": [],
                "requests": [],
                "removed": None,
            }
            self.current[id(uop)] = entry
            self.records.append(entry)
        return entry

    def on_core(self, event, uop, detail):
        now = self.env.cycle
        if event == "issue":
            self.record(uop)["issues"].append((now, detail))
            if uop.is_load:
                self.issues_by_cycle[now] = self.issues_by_cycle.get(now, 0) + 1
        elif event == "flush":
            core = self.harness.core
            for each in core.window[core.index_of(uop) :]:
                if each.state != PENDING:
                    self.record(each)["removed"] = now

    def sample(self):
        if self.env.in_reset:
            return
        bus = self.bus
        valid = bus.get("load_data_valid_o")
        word = bus.get("complete_o")
        asked = bus.get("redispatch_valid_o")
        if not (valid or word or asked):
            return
        core = self.harness.core
        by_lq = {}
        by_rob = {}
        for uop in core.window:
            if uop.state != PENDING:
                by_rob[uop.rob_id] = uop
                if uop.is_lq:
                    by_lq[uop.lq_id] = uop
        flushed = set()
        if core.flush_now is not None and core.flush_index is not None:
            flushed = {id(uop) for uop in core.window[core.flush_index :]}
        now = self.env.cycle

        # Record returns, and allow one non-cancelled return an LQ id a cycle
        if valid:
            words = unpack_array(bus.get("load_data_o"), LOAD_DATA.width, SLICES)
            named = {}
            for port in range(SLICES):
                if not (valid >> port) & 1:
                    continue
                data = LOAD_DATA.unpack(words[port])
                uop = by_lq.get(data.lq_id)
                if uop is None or id(uop) in flushed:
                    continue
                self.record(uop)["returns"].append((now, port, data.cancel, data.data))
                if not data.cancel:
                    named.setdefault(data.lq_id, []).append(port)
            for lq_id, ports in named.items():
                if len(ports) > 1:
                    self.fail(f"non-cancelled returns on ports {ports} all name lq {lq_id:#x}")

        # Record load completions
        if word:
            loads, _ = unpack_complete(word)
            for slot in loads:
                uop = by_rob.get(slot.rob_id) if slot.valid else None
                if uop is not None and id(uop) not in flushed:
                    self.record(uop)["completions"].append((now, slot.exception, slot.cause, slot.tval))

        # Check that a request names a µop in flight by all its identifiers
        if asked:
            request = REDISPATCH.unpack(bus.get("redispatch_o"))
            uop = by_rob.get(request.rob_id)
            if uop is None:
                self.fail(f"request for rob id {request.rob_id}, lq {request.lq_id:#x}, which no µop in flight holds")
            elif id(uop) in flushed:
                pass
            elif not uop.is_lq or uop.lq_id != request.lq_id or uop.sq_id != request.sq_id:
                self.fail(f"request with lq {request.lq_id:#x} sq {request.sq_id:#x} names {uop.describe()}")
            else:
                ready = bool(bus.get("redispatch_ready_i"))
                self.record(uop)["requests"].append((now, ready, request.skip_stb1))

    def of_seq(self, seq):
        return [entry for entry in self.records if entry["seq"] == seq]

    def judge(self, name):
        self.harness.log.info("%s: %d dispatches of LQ operations followed", name, len(self.records))
        if self.failures:
            raise AssertionError(f"{len(self.failures)} failures at the load ports: " + "; ".join(self.failures[:4]))


def whole_on_own_bank(uop, port):
    """A load that lies in one granule and was issued on a port of its own bank or pair."""
    va, size = uop.op.va, uop.op.size
    if va >> 3 != (va + size - 1) >> 3:
        return False
    if VARIANT == "b":
        return port >> 1 == (va >> 6) & 1
    return port == (va >> 6) & 3


def hit_timing(entries, stores=False):
    """Hold every whole load whose cycle-4 return carried data to its completion in cycle 6.

    Only plain loads count, and a load removed by a flush in cycle 6 or earlier
    is left out. With stores in flight, the data may have come from STB1 and
    the check may fail, so a load may instead never complete in that
    dispatch, and must then be named in a request with skip_stb1 set or be
    removed by a flush. Returns (loads held, failures).
    """
    held = 0
    wrong = []
    for entry in entries:
        uop = entry["uop"]
        if not uop.is_load or len(entry["issues"]) != 1:
            continue
        issue, port = entry["issues"][0]
        if not whole_on_own_bank(uop, port):
            continue
        first = [item for item in entry["returns"] if item[0] == issue + 4 and item[1] == port and not item[2]]
        if not first or entry["removed"] is not None and entry["removed"] <= issue + 6:
            continue
        held += 1
        done = [(cycle - issue, exception) for cycle, exception, _, _ in entry["completions"]]
        failed = not done and (any(item[2] for item in entry["requests"]) or entry["removed"] is not None)
        if done != [(6, 0)] and not (stores and failed):
            wrong.append(f"{uop.describe()} issued on port {port} in cycle {issue} returned data in its cycle 4 and completed in its cycles {done}")
    return held, wrong


def longest_run(cycles):
    """The longest run of consecutive cycles in a sorted list."""
    best = run = 0
    last = None
    for cycle in cycles:
        run = run + 1 if last is not None and cycle == last + 1 else 1
        best = max(best, run)
        last = cycle
    return best


RESULT_VA = 0x0000_0020_0000_0000
RESULT_PA = REGION + 0x100_0000
AREA = 0x4000


class ResultSpace:
    """Pages and lines under Sv48 for the result tests, one 16 KiB area a role.

    Area 0 holds the warm lines, in sets 0 to 15 of each bank. Cold lines and
    lines of fresh pages use sets 16 to 63 only, so no miss evicts a warm line.
    Keys are banks in variant A and pairs in variant B, and a slot s (an issue
    port) draws the lines of its own key.
    """

    def __init__(self, rng, cold_areas=4, walk_areas=8):
        self.rng = rng
        self.tables = PageTables()
        self.cold_bases = [RESULT_VA + AREA * (1 + index) for index in range(cold_areas)]
        self.walk_bases = [RESULT_VA + AREA * (1 + cold_areas + index) for index in range(walk_areas)]
        self.unmapped_base = RESULT_VA + AREA * (1 + cold_areas + walk_areas)
        self.poisoned_base = self.unmapped_base + AREA
        for base in [RESULT_VA] + self.cold_bases + self.walk_bases:
            for page in range(AREA // 0x1000):
                va = base + 0x1000 * page
                self.tables.map(1, va, RESULT_PA + va - RESULT_VA, PAGE_4K, FLAGS)
        for page in range(AREA // 0x1000):
            self.tables.poison(1, self.poisoned_base + 0x1000 * page, 0)
        keys = range(4) if VARIANT == "a" else range(0, 4, 2)
        self.warm_lines = [bank_line(key, index, RESULT_VA) for key in keys for index in range(16)]

        # Pool cold lines by key, and give one line of each cold page to the DTLB warm-up
        self.cold = {}
        touched = {}
        for key in keys:
            lines = [bank_line(key, index, base) for base in self.cold_bases for index in range(16, 64)]
            rng.shuffle(lines)
            self.cold[key] = lines
        for key in keys:
            for line in list(self.cold[key]):
                if line & ~0xFFF not in touched:
                    touched[line & ~0xFFF] = line
                    self.cold[key].remove(line)
        self.warm_lines += sorted(touched.values())
        self.recent = {key: [] for key in keys}

        # Group the lines of each fresh page by key
        self.fresh = []
        for base in self.walk_bases:
            for page in range(AREA // 0x1000):
                va = base + 0x1000 * page
                lines = {key: [bank_line(key, index, base) for index in range(16, 64) if bank_line(key, index, base) & ~0xFFF == va] for key in keys}
                if all(lines.values()):
                    self.fresh.append(lines)

    @staticmethod
    def key(slot):
        return slot if VARIANT == "a" else slot & 2

    def load(self, va, size=None):
        size = size or self.rng.choice((1, 2, 4, 8))
        return MemOp(LOAD, va, size, is_unsigned=self.rng.random() < 0.5)

    def hit(self, slot):
        size = self.rng.choice((1, 2, 4, 8))
        line = bank_line(self.key(slot), self.rng.randrange(16), RESULT_VA)
        return self.load(line + 8 * self.rng.randrange(8) + size * self.rng.randrange(8 // size), size)

    def miss(self, slot):
        key = self.key(slot)
        line = self.cold[key].pop()
        self.recent[key] = (self.recent[key] + [line])[-6:]
        return self.load(line + 8 * self.rng.randrange(8), 8), line

    def merge(self, slot):
        key = self.key(slot)
        if not self.recent[key]:
            return self.miss(slot)[0]
        line = self.rng.choice(self.recent[key])
        return self.load(line + 8 * self.rng.randrange(8), 8)

    def walk(self, slot):
        lines = self.fresh.pop(0)[self.key(slot)]
        return self.load(self.rng.choice(lines) + 8 * self.rng.randrange(8), 8)

    def fault(self, slot, number):
        """A load that faults: an unmapped page, a walk access fault, or an address that is not canonical."""
        key = self.key(slot)
        index = self.rng.randrange(16, 64)
        choice = number % 3
        if choice == 0:
            return self.load(bank_line(key, index, self.unmapped_base) + 8 * self.rng.randrange(8), 8)
        if choice == 1:
            return self.load(bank_line(key, index, self.poisoned_base) + 8 * self.rng.randrange(8), 8)
        return self.load(bank_line(key, self.rng.randrange(16), RESULT_VA) + 8 * self.rng.randrange(8) | 1 << 47, 8)

    def split(self, slot):
        """A load that crosses into the next line, so its parts lie in two banks (two pairs in variant B)."""
        line = bank_line(self.key(slot), self.rng.randrange(16), RESULT_VA)
        size = self.rng.choice((2, 4, 8))
        return self.load(line + 64 - self.rng.randrange(1, size), size)


def result_harness(dut, number, space, **options):
    return make(
        dut,
        seed_for(number),
        [],
        xlate=Xlate(sv48=True, asid=1, priv=PRIV_S),
        tables=space.tables,
        **options,
    )


def outstanding_reads(trace):
    """The cycles in which 16 READs were outstanding, from the READs and FILLs on the L2 channels."""
    events = sorted([(entry[0], 1) for entry in trace.of("read")] + [(entry[0], -1) for entry in trace.of("fill")])
    full = set()
    count = 0
    last = None
    for cycle, step in events:
        if last is not None and count >= 16:
            full.update(range(last, cycle))
        count += step
        last = cycle
    return full


@cocotb.test()
async def result_fanout(dut):
    """Four slices report loads of four LQ entries in the same cycle, in long runs.

    Groups of four loads, one a bank (two a pair in variant B), mix hits, new
    misses, misses that merge into an open MSHR, walks of fresh pages and
    faults, with bursts of new misses that find every MSHR busy. Values and
    faults must match the model and every load must complete once. A whole
    load that returned data in cycle 4 must complete in cycle 6, and every
    completion must keep the replay bound.
    """
    name = "result_fanout"
    rng = random.Random(seed_for(11))
    space = ResultSpace(rng, walk_areas=12)
    program = []
    kinds = []
    groups = 300
    for group in range(groups):
        burst = group % 50 in range(20, 28)
        for slot in range(SLICES):
            kind = "miss" if burst else rng.choices(("hit", "miss", "merge", "walk", "fault"), (70, 10, 10, 3, 1.5))[0]
            if kind == "walk" and not space.fresh:
                kind = "hit"
            if kind == "hit":
                op = space.hit(slot)
            elif kind == "miss":
                op = space.miss(slot)[0]
            elif kind == "merge":
                op = space.merge(slot)
            elif kind == "walk":
                op = space.walk(slot)
            else:
                op = space.fault(slot, len(kinds))
            program.append(op)
            kinds.append(kind)
    harness = result_harness(
        dut,
        11,
        space,
        walker=WalkerConfig(delay=(8, 24), request_ready=1.0),
        l2=L2Config(latency=24, fill_jitter=8, request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    await start(dut, harness)
    await warm(harness, space.warm_lines)
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, commit_rate=1.0, issue_window=48, group_sizes=(4,), load_commit_limits=(4,))
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    ledger = LoadLedger(harness)
    watch = PortWatch(harness)
    bound = ReplayBound(harness)
    trace = Trace(harness)
    counts = {kind: kinds.count(kind) for kind in sorted(set(kinds))}
    harness.log.info("%s: %d loads in groups of four, by kind %s", name, len(program), counts)
    await until(harness, core.done, 40000, "retirement of the loads")
    await drain(harness)

    # Judge the ports, then the cycle-6 rule of whole loads that returned data in cycle 4
    ledger.judge(name)
    watch.judge(name)
    bound.report(name)
    held, wrong = hit_timing(ledger.records)
    harness.log.info("%d whole loads returned data in cycle 4 and were held to completion in cycle 6", held)
    for text in wrong[:5]:
        harness.log.error(text)
    if wrong:
        raise AssertionError(f"{len(wrong)} loads with data in cycle 4 did not complete in cycle 6: " + "; ".join(wrong[:3]))

    # Require long runs of four load results a cycle from the stimulus, with every kind among them
    four = sorted(cycle for cycle, count in ledger.issues_by_cycle.items() if count == SLICES)
    full = outstanding_reads(trace)
    among = {}
    refused = 0
    for entry in ledger.records:
        if entry["seq"] is None or not entry["issues"]:
            continue
        cycle = entry["issues"][0][0]
        kind = kinds[entry["seq"]]
        if cycle in ledger.issues_by_cycle and ledger.issues_by_cycle[cycle] == SLICES:
            among[kind] = among.get(kind, 0) + 1
        refused += kind == "miss" and cycle in full
    causes = sorted(set(core.trap_causes))
    harness.log.info(
        "%d cycles with four load issues, %d in a row at most; loads of those cycles by kind %s; %d new misses issued while 16 READs "
        "were outstanding; %d READs, %d walks, trap causes %s",
        len(four), longest_run(four), among, refused, harness.l2.stats["reads"], len(harness.walker.walks), causes,
    )
    assert len(four) >= 200 and longest_run(four) >= 12, "too few runs of four load issues in one cycle"
    missing = [kind for kind in ("hit", "miss", "merge", "walk", "fault") if among.get(kind, 0) < 8]
    assert not missing, f"too few loads of kinds {missing} in cycles with four load issues"
    assert refused >= 8, f"only {refused} new misses were issued while every MSHR was busy"
    assert 5 in causes and 13 in causes, f"trap causes {causes}, expected load access faults (5) and load page faults (13)"
    finish(harness, name)


# Kinds of the four wrong-path loads of a round, one a slot, rotated from round to round
REUSE_QUADS = (
    ("hit", "miss", "fault", "fwdfail"),
    ("merge", "walk", "split", "hit"),
    ("fwdfail", "split", "miss", "fault"),
)
# Cycles from the issue of the wrong-path loads to the flush that removes them
REUSE_OFFSETS = tuple(range(1, 9))


def build_reuse_rounds(rng, space, start):
    """The stream of the reuse test: a round is an optional anchor, a wrong-path block, four loads and filler hits.

    start is the number of LQ ids allocated before the stream. Whenever the
    wrap of the LQ index is in reach, the filler is sized so that the next
    block takes indices 157 to 159 and 0, or 158, 159, 0 and 1.
    """
    program = []
    stream = []
    rounds = []
    roles = {}

    def add(op, role, number, slot=None):
        seq = len(program)
        program.append(op)
        stream.append((op, seq, None))
        roles[id(op)] = (number, role, slot)
        return seq

    plans = [(offset, quad) for offset in REUSE_OFFSETS for quad in REUSE_QUADS]
    turns = [quad[number % SLICES :] + quad[: number % SLICES] for number, (_, quad) in enumerate(plans)]
    position = start
    for number, (offset, quad) in enumerate(plans):
        begin = len(stream)
        kinds = turns[number]
        info = {"offset": offset, "kinds": kinds, "anchor": None, "loads": [], "wrong": [None] * SLICES, "store": None}

        # Open the MSHR that the merging load will join with an older load of the same line
        merged = None
        if "merge" in kinds:
            op, line = space.miss(kinds.index("merge"))
            info["anchor"] = add(op, "anchor", number)
            merged = MemOp(LOAD, line + 8 * ((op.va // 8 + 1 + rng.randrange(7)) % 8), 8)

        # Place four wrong-path loads on the four ports, and a younger store for the load that must fail its check
        block = []
        store = None
        for slot, kind in enumerate(kinds):
            if kind == "hit":
                op = space.hit(slot)
            elif kind == "miss":
                op = space.miss(slot)[0]
            elif kind == "merge":
                op = merged
            elif kind == "walk":
                op = space.walk(slot)
            elif kind == "fault":
                op = space.fault(slot, number)
            elif kind == "split":
                op = space.split(slot)
            else:
                op = space.hit(slot)
                op = MemOp(LOAD, op.va & ~7, 8)
                store = MemOp(STORE, op.va + 4 * rng.randrange(2), 4, rng.getrandbits(32))
            block.append(op)
            roles[id(op)] = (number, "wrong", slot)
        if store is not None:
            block.append(store)
            roles[id(store)] = (number, "store", kinds.index("fwdfail"))
        stream += [(op, None, number) for op in block]

        # Add the loads that take the LQ ids of the block, one a miss, and filler hits
        for slot in range(SLICES):
            op = space.miss(slot)[0] if slot == number % SLICES else space.hit(slot)
            info["loads"].append(add(op, "load", number, slot))
        position += SLICES + ("merge" in kinds)
        filler = rng.randrange(0, 25)
        if number + 1 < len(plans):
            ahead = (LQ_ENTRIES - 3 + number % 2 - position - ("merge" in turns[number + 1])) % LQ_ENTRIES
            filler = ahead if ahead <= 40 else filler
        for _ in range(filler):
            add(space.hit(rng.randrange(SLICES)), "filler", number)
        position += filler
        info["entries"] = stream[begin:]
        rounds.append(info)
    return program, stream, rounds, roles


@cocotb.test()
async def result_after_flush_reuse(dut):
    """Loads flushed while their accesses are in flight, and new loads that take their LQ ids at once.

    In each round four wrong-path loads are issued together on the four
    ports: hits, new misses, a miss that merges into an open MSHR, a walk, a
    fault, a split load and a load that takes a younger store's bytes from
    STB1 and fails its check. The core flushes them 1 to 8 cycles after
    their issue and dispatches four loads in the next cycle, which receive the
    same LQ ids and issue from the cycle after. No load of the correct path
    has a cause for a redispatch, so the core never takes a request. The old
    results must not reach the new loads: each new load must complete once,
    with the model's value and no exception, never be named in a redispatch
    request, and complete in cycle 6 if it returned data in cycle 4.
    """
    name = "result_after_flush_reuse"
    rng = random.Random(seed_for(12))
    space = ResultSpace(rng, walk_areas=4)
    program, stream, rounds, roles = build_reuse_rounds(rng, space, len(space.warm_lines))
    harness = result_harness(
        dut,
        12,
        space,
        walker=WalkerConfig(delay=(6, 16), request_ready=1.0),
        l2=L2Config(latency=24, fill_jitter=6, request_ready=1.0),
        core=CoreConfig(mispredict=0.0),
    )
    await start(dut, harness)
    await warm(harness, space.warm_lines)
    config = CoreConfig(
        mispredict=0.0,
        dispatch_rate=1.0,
        issue_rate=1.0,
        commit_rate=1.0,
        issue_window=48,
        group_sizes=(4,),
        await_prediction=False,
        redispatch_ready=0.0,
        wrong_path_flush_delay=(10**6, 10**6),
    )
    # Give the core each round once the round before has been flushed, because the core drops a wrong-path
    # block that an older flush removes, and would then never issue it
    core = harness.new_phase(program, stream, core=config)
    core.stream = list(rounds[0]["entries"])
    ledger = LoadLedger(harness)
    watch = PortWatch(harness)
    env = harness.env
    for info in rounds:
        info.update(issued=[None] * SLICES, store_issue=None, flushed=None, first=None)
    cache = {"cycle": None, "uops": {}}

    def uop_of(op):
        if cache["cycle"] != env.cycle:
            cache["cycle"] = env.cycle
            cache["uops"] = {id(uop.op): uop for uop in core.window}
        return cache["uops"].get(id(op))

    def completed(seq):
        uop = core._find_seq(seq)
        return uop is not None and uop.state == COMPLETED

    blocks = {}
    for op, seq, block in stream:
        if seq is None:
            blocks.setdefault(block, []).append(op)

    # Hold each round behind the flush of the round before, and its block until it can go as planned
    def allow(core, uop):
        number, role, _ = roles[id(uop.op)]
        info = rounds[number]
        if role in ("load", "filler"):
            return info["flushed"] is not None
        if number and not all(completed(seq) for seq in rounds[number - 1]["loads"]):
            return False
        if role == "anchor":
            return True
        if any(each is not None and not each.wrong_path for each in core.ports):
            return False
        if any(each.state == DISPATCHED and not each.wrong_path and roles[id(each.op)][0] < number for each in core.window[: core.dispatch_ptr]):
            return False
        if info["anchor"] is not None:
            anchor = core._find_seq(info["anchor"])
            if anchor.issue_cycle is None or env.cycle < anchor.issue_cycle + 6:
                return False
        members = [uop_of(op) for op in blocks[number]]
        if any(member is None or member.state == PENDING for member in members):
            return False
        if role == "store":
            return True
        return info["store_issue"] is not None or all(roles[id(member.op)][1] != "store" for member in members)

    def port_of(core, uop, port):
        number, role, slot = roles[id(uop.op)]
        return port if slot is None else slot

    # Flush the block a planned number of cycles after its first load issues
    def on_core(event, uop, detail):
        role = roles.get(id(uop.op))
        if role is None:
            return
        number, kind, slot = role
        info = rounds[number]
        if event == "issue" and kind == "wrong":
            if all(cycle is None for cycle in info["issued"]):
                first = uop_of(blocks[number][0])
                core.pending_flushes.append((first, False, "wrong_path", env.cycle + info["offset"]))
                info["first"] = env.cycle
            info["issued"][slot] = (env.cycle, detail, uop.lq_id)
        elif event == "issue" and kind == "store":
            info["store_issue"] = env.cycle
        elif event == "flush" and kind == "wrong" and slot == 0:
            info["flushed"] = env.cycle
            if number + 1 < len(rounds):
                core.stream += rounds[number + 1]["entries"]

    core.issue_filter = allow
    core.port_filter = port_of
    core.listeners.append(on_core)
    harness.log.info("%s: %d rounds of four flushed loads, %d operations on the correct path", name, len(rounds), len(program))
    await until(harness, core.done, 40000, "retirement of the rounds")
    await drain(harness)
    ledger.judge(name)
    watch.judge(name)

    # Judge the new loads of every round, also of a round in which a port held a wrong-path load back
    wrong = []
    missed = []
    planned = []
    straddled = 0
    for number, info in enumerate(rounds):
        issued = info["issued"]
        text = f"round {number}, kinds {info['kinds']}, flush {info['offset']} cycles after the issue"
        if None in issued or info["flushed"] is None:
            wrong.append(f"{text}: the wrong-path loads issued as {issued} and were flushed in cycle {info['flushed']}")
            continue
        if len({entry[0] for entry in issued}) != 1 or [entry[1] for entry in issued] != list(range(SLICES)):
            missed.append(f"{text}: the wrong-path loads issued as {issued}")
        elif info["flushed"] - info["first"] != info["offset"]:
            missed.append(f"{text}: flushed in cycle {info['flushed']}, issued in {info['first']}")
        else:
            planned.append(info["offset"])
        straddled += len({entry[2] >> 8 for entry in issued}) == 2
        for slot, seq in enumerate(info["loads"]):
            entries = [entry for entry in ledger.of_seq(seq) if entry["dispatch"] > info["flushed"]]
            entry = entries[0] if entries else None
            if entry is None or entry["lq_id"] != issued[slot][2]:
                wrong.append(f"{text}: load #{seq} did not take lq {issued[slot][2]:#x}")
                continue
            uop = entry["uop"]
            if entry["requests"]:
                wrong.append(f"{text}: {uop.describe()} was named in redispatch requests in cycles {[item[0] for item in entry['requests']][:4]}")
            done = [(cycle, exception) for cycle, exception, _, _ in entry["completions"]]
            if len(done) != 1 or done[0][1]:
                wrong.append(f"{text}: {uop.describe()} completed as {done}")
    held, late = hit_timing([entry for entry in ledger.records if entry["seq"] is not None and roles[id(entry["uop"].op)][1] == "load"])
    wrong += late

    # Count what the wrong-path loads showed before their flush
    shown = {"data": 0, "completed": 0, "faulted": 0, "named": 0}
    for entry in ledger.records:
        if entry["seq"] is not None or not entry["uop"].is_load:
            continue
        shown["data"] += any(not item[2] for item in entry["returns"])
        shown["completed"] += any(not item[1] for item in entry["completions"])
        shown["faulted"] += any(item[1] for item in entry["completions"])
        shown["named"] += bool(entry["requests"])
    harness.log.info("wrong-path loads before their flush: %s", shown)
    harness.log.info(
        "%d rounds as planned, offsets %s, %d with LQ ids across the wrap; %d new loads with data in cycle 4 held to completion in cycle 6",
        len(planned), sorted(planned), straddled, held,
    )
    for text in missed[:4]:
        harness.log.warning(text)
    for text in wrong[:6]:
        harness.log.error(text)
    if wrong:
        raise AssertionError(f"{len(wrong)} failures of the new loads: " + "; ".join(wrong[:3]))
    thin = [offset for offset in REUSE_OFFSETS if planned.count(offset) < 2]
    assert len(planned) >= 0.9 * len(rounds) and not thin, f"{len(missed)} rounds missed the plan, offsets {thin} have fewer than two"
    assert straddled >= 2, f"only {straddled} rounds had LQ ids across the wrap"
    assert min(shown.values()) >= 2, f"the wrong-path loads showed too few results before their flush: {shown}"
    assert held >= 2 * len(rounds), f"only {held} new loads returned data in cycle 4"
    finish(harness, name)


# Halted loads and the results of their other parts and replays

HALT_BASE = REGION + 0x180_0000
# Cycles after the load's issue for which the core keeps redispatch_ready_i low
HALT_HOLD = 30
# Cycle after the issue in which the request for the failed check is first presented, by shape
HALT_REQUEST = {"first_fails": (7,), "whole_fails": (7,), "granule_fails": (8,), "second_fails": tuple(range(7, 12))}


def halt_plans():
    """(shape, the other part's line, L2 latency, cycles of younger loads on the other part's port)."""
    plans = [("first_fails", "warm", 20, busy) for busy in (0, 2, 4, 6)]
    plans += [("first_fails", "cold", latency, 0) for latency in (1, 4, 10, 40)]
    plans += [("second_fails", "cold", latency, 0) for latency in (1, 4, 10, 40)]
    plans += [("whole_fails", "cold", latency, 0) for latency in (1, 2, 4, 10, 40)]
    plans += [("granule_fails", "cold", latency, 0) for latency in (1, 10)]
    return plans


def bank_port(va, index):
    """The issue port of an access's bank, a port of its pair in variant B chosen by index."""
    if VARIANT == "b":
        return 2 * ((va >> 6) & 1) + index % 2
    return (va >> 6) & 3


async def halt_round(harness, ledger, trace, plan, index, rng):
    """One load L whose check fails while its other part or its replay waits for a result.

    A store S younger than L covers bytes of the failing part and is issued on
    that part's bank one cycle or more before L, so the part takes them from
    STB1. The core holds redispatch_ready_i low for HALT_HOLD cycles after
    L's issue. Returns the failure, if any, and the cycles of the FILL of the
    missed line after L's issue.
    """
    shape, other, latency, busy = plan
    key = index % 4 if VARIANT == "a" else 2 * (index % 2)
    first = bank_line(key, 2 * index % 64, HALT_BASE + 0x10_0000 * (index // 32))
    second = first + 64
    if shape == "first_fails":
        load = MemOp(LOAD, first + 60, 8)
        store = MemOp(STORE, first + 60, 4, rng.getrandbits(32))
        cold = second if other == "cold" else None
        warm_lines = [first] + ([] if cold else [second])
    elif shape == "second_fails":
        load = MemOp(LOAD, first + 60, 8)
        store = MemOp(STORE, second, 4, rng.getrandbits(32))
        cold = first
        warm_lines = [second]
    elif shape == "whole_fails":
        granule = first + 8 * rng.randrange(8)
        load = MemOp(LOAD, granule, 8, is_unsigned=rng.random() < 0.5)
        store = MemOp(STORE, granule + 4 * rng.randrange(2), 4, rng.getrandbits(32))
        cold = first
        warm_lines = []
    else:
        granule = first + 8 * rng.randrange(7)
        load = MemOp(LOAD, granule + 4, 8)
        store = MemOp(STORE, granule + 8, 4, rng.getrandbits(32))
        cold = first
        warm_lines = []
    program = [load, store]
    ports = {0: bank_port(load.va, index), 1: bank_port(store.va, index)}

    # Add younger loads on the port of the other part's bank, which in variant B has the low bit of L's port
    other_port = bank_port(second, index)
    fillers = [MemOp(LOAD, bank_line(other_port if VARIANT == "a" else other_port & 2, 20 + step, HALT_BASE + 0x80_0000) + 8 * step, 8) for step in range(busy)]
    for step, op in enumerate(fillers):
        ports[2 + step] = other_port
    program += fillers
    if warm_lines or fillers:
        await warm(harness, warm_lines + sorted({op.va & ~63 for op in fillers}))

    harness.l2.config.latency = latency
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, redispatch_ready=0.0, offset_mode="zero", group_sizes=(4,), await_prediction=False)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    env = harness.env
    issued = {}

    def port_of(core, uop, port):
        return ports.get(uop.seq, port)

    # Issue S, then L a cycle later or more, and the younger loads one a cycle from L's issue on
    def in_order(core, uop):
        if uop.seq == 1:
            return True
        if uop.seq <= 2:
            return 1 in issued
        return uop.seq - 1 in issued

    def on_core(event, uop, detail):
        if event == "issue" and uop.seq not in issued:
            issued[uop.seq] = (env.cycle, detail)

    def release():
        if 0 in issued and env.cycle >= issued[0][0] + HALT_HOLD:
            core.config.redispatch_ready = 1.0

    core.port_filter = port_of
    core.issue_filter = in_order
    core.listeners.append(on_core)
    env.cycle_hooks.append(release)
    await until(harness, core.done, 5000, f"retirement of halted round {index}")
    core.listeners.remove(on_core)
    env.cycle_hooks.remove(release)
    await drain(harness)

    # Judge L's first dispatch: no completion, and one request presented from its cycle until it was taken
    issue, port = issued[0]
    entry = next(item for item in ledger.of_seq(0) if item["issues"] and item["issues"][0][0] == issue)
    requests = entry["requests"]
    taken = [cycle - issue for cycle, ready, _ in requests if ready]
    shown = [cycle - issue for cycle, _, _ in requests]
    fills = [item[0] - issue for item in trace.of("fill", line_of(cold)) if item[0] >= issue] if cold else []
    text = (
        f"{shape} with the other part's line {other}, L2 latency {latency}, {busy} younger loads on port {other_port}: "
        f"L issued on port {port} in cycle {issue}, S on port {issued[1][1]} in L's cycle {issued[1][0] - issue}; "
        f"requests naming L in its cycles {shown[:1]} to {shown[-1:]}, taken in {taken}; completions {[(item[0] - issue, item[1]) for item in entry['completions']]}; "
        f"FILLs of the missed line in its cycles {fills}; removed in its cycle {None if entry['removed'] is None else entry['removed'] - issue}"
    )
    harness.log.info("halted round %d: %s", index, text)
    store_port = ports[1] & 2 if VARIANT == "b" else ports[1]
    if port != ports[0] or issued[1][1] != store_port or issued[1][0] >= issue:
        return f"the stimulus missed the case: {text}", fills
    if entry["completions"]:
        return f"L completed after its check failed: {text}", fills
    if not requests or any(not skip for _, _, skip in requests):
        return f"L was not named in a request with skip_stb1 = 1: {text}", fills
    if shown[0] not in HALT_REQUEST[shape]:
        return f"the first request naming L came in its cycle {shown[0]}, expected {HALT_REQUEST[shape]}: {text}", fills
    if len(taken) != 1 or shown != list(range(shown[0], taken[0] + 1)):
        return f"L was not named in one request held until it was taken: {text}", fills
    return None, fills


@cocotb.test()
async def result_of_halted_load(dut):
    """Loads whose check fails while another part or a replay reports a result.

    A split load's part takes a younger store's bytes from STB1 and fails its
    check, while the other part hits behind younger loads of its bank or
    misses with L2 latencies of 1 to 40 cycles. A whole load fails its check
    and misses, so its fill comes while it is halted. The core holds
    redispatch_ready_i low for 30 cycles after the load's issue. The load must
    never complete in that dispatch and must be named in exactly one request,
    with skip_stb1 set, presented from its cycle 7 (cycle 8 when the failing
    part follows the first in one bank) until the core takes it. Dispatched
    again, it must complete with the model's value.
    """
    name = "result_of_halted_load"
    rng = random.Random(seed_for(13))
    harness = make(dut, seed_for(13), [], l2=L2Config(latency=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    ledger = LoadLedger(harness)
    watch = PortWatch(harness)
    trace = Trace(harness)
    await start(dut, harness)
    plans = halt_plans()
    failures = []
    early = 0
    for index, plan in enumerate(plans):
        wrong, fills = await halt_round(harness, ledger, trace, plan, index, rng)
        early += bool(fills) and fills[0] <= HALT_HOLD
        if wrong:
            failures.append(wrong)
    ledger.judge(name)
    watch.judge(name)
    finish(harness, name)
    harness.log.info("%s: %d rounds, %d with the missed line filled while the request waited", name, len(plans), early)
    for text in failures:
        harness.log.error(text)
    if failures:
        raise AssertionError(f"{len(failures)} failures in {len(plans)} rounds: " + "; ".join(failures[:2]))
    assert early >= 10, f"only {early} rounds filled the missed line while the request waited"


# Parts of split loads on two slices in one cycle

SPLIT_BASE = REGION + 0x200_0000


def split_roles(pattern):
    """The role of each issue port in one wave: a load that crosses into the next bank or pair, one that
    crosses a granule inside its line, a whole load, or none."""
    crossing = (0, 2) if VARIANT == "a" else (0, 1)
    others = [port for port in range(SLICES) if port not in crossing]
    if pattern == "crossing_idle":
        return {port: "line" for port in crossing}
    if pattern == "crossing_busy":
        return {**{port: "line" for port in crossing}, **{port: "whole" for port in others}}
    if pattern == "granule":
        return {port: "granule" for port in range(SLICES)}
    return {port: "line" for port in range(SLICES)}


def split_plans():
    """(pattern, waves, option) for every round; the option adds older stores or cold second lines."""
    plans = []
    for option in ("plain", "stores", "cold"):
        for pattern in ("crossing_idle", "crossing_busy", "granule", "chain"):
            plans.append((pattern, 1, option))
        plans.append(("chain", 6, option))
    return plans


async def split_round(harness, plan, index, rng):
    """One round of waves of loads issued together; returns the stimulus failure, if any."""
    pattern, waves, option = plan
    base = SPLIT_BASE + 0x4000 * index
    roles = split_roles(pattern)
    loads = []
    warm_lines = set()
    stores = []
    for wave in range(waves):
        for port, role in sorted(roles.items()):
            key = port if VARIANT == "a" else port & 2
            line = bank_line(key, 8 * wave + port + 4 * (role == "whole"), base)
            size = rng.choice((2, 4, 8))
            if role == "line":
                va = line + 64 - rng.randrange(1, size)
                lines = (line, line + 64)
            elif role == "granule":
                va = line + 8 * rng.randrange(7) + 8 - rng.randrange(1, size)
                lines = (line,)
            else:
                va = line + size * rng.randrange(64 // size)
                lines = (line,)
            loads.append((wave, port, MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5)))
            warm_lines.add(lines[0])
            if len(lines) == 2 and option != "cold":
                warm_lines.add(lines[1])

            # Older stores to one byte or more of each part
            if option == "stores" and role != "whole":
                cut = (va | 7) + 1
                for start, end in ((va, cut), (cut, va + size)):
                    width = min(end - start, rng.choice((1, 2)))
                    at = start if rng.random() < 0.5 else end - width
                    stores.append(MemOp(STORE, at, width, rng.getrandbits(8 * width)))
    await warm(harness, sorted(warm_lines))

    program = stores + [op for _, _, op in loads]
    first = len(stores)
    ports = {first + number: port for number, (_, port, _) in enumerate(loads)}
    for seq, op in enumerate(stores):
        ports[seq] = bank_port(op.va, 0) & (2 if VARIANT == "b" else 3)
    wave_of = {first + number: wave for number, (wave, _, _) in enumerate(loads)}
    config = CoreConfig(mispredict=0.0, dispatch_rate=1.0, issue_rate=1.0, offset_mode="zero", group_sizes=(4,), await_prediction=False)
    core = harness.new_phase(program, streams.plain_stream(program), core=config)
    env = harness.env
    issued = {}

    def port_of(core, uop, port):
        return ports.get(uop.seq, port)

    # Issue the stores, then each wave in one cycle, two cycles after the last store and one after the wave before
    def allow(core, uop):
        if uop.seq < first:
            return True
        wave = wave_of[uop.seq]
        if any(seq not in issued or issued[seq][0] > env.cycle - 2 for seq in range(first)):
            return False
        members = [seq for seq, number in wave_of.items() if number == wave]
        earlier = [seq for seq, number in wave_of.items() if number == wave - 1]
        if any(seq not in issued for seq in earlier):
            return False
        return all((each := core._find_seq(seq)) is not None and each.state != PENDING for seq in members)

    def on_core(event, uop, detail):
        if event == "issue" and uop.seq not in issued:
            issued[uop.seq] = (env.cycle, detail)

    core.port_filter = port_of
    core.issue_filter = allow
    core.listeners.append(on_core)
    await until(harness, core.done, 5000, f"retirement of split round {index}")
    core.listeners.remove(on_core)
    await drain(harness)

    # Require a lone wave to issue in one cycle on its ports. Back-to-back waves send eight parts a cycle into
    # four banks, so the ports hold parts of waves back, and two waves must go whole or all within six cycles each.
    whole = []
    for wave in range(waves):
        members = [seq for seq, number in wave_of.items() if number == wave]
        seen = sorted({issued[seq][0] for seq in members})
        if any(issued[seq][1] != ports[seq] for seq in members):
            return f"round {index} {plan}: wave {wave} issued as {[issued[seq] for seq in members]}"
        if len(seen) == 1:
            whole.append(seen[0])
    cycles = [issued[seq][0] for seq in wave_of]
    harness.log.info(
        "split round %d %s: %d loads issued in cycles %d to %d, %d of %d waves whole, %d older stores",
        index, plan, len(loads), min(cycles), max(cycles), len(whole), waves, len(stores),
    )
    if waves == 1 and not whole or waves > 1 and len(whole) < 2 and max(cycles) - min(cycles) >= 6 * waves:
        return f"round {index} {plan}: loads issued in cycles {min(cycles)} to {max(cycles)}, {len(whole)} waves whole"
    return None


@cocotb.test()
async def split_parts_same_cycle(dut):
    """The two parts of split loads reach two slices in one cycle, or in adjacent cycles.

    Loads that cross into the next bank (pair in variant B) are issued
    together on two ports with the other two idle, so that their second parts
    take the idle banks in the same cycle, or with whole loads on those ports,
    so that the second parts follow a cycle later. Loads that cross a granule
    inside a line keep both parts in one bank on adjacent cycles, and a chain
    of four crossing loads, alone or six cycles in a row, sends a first and a
    second part into every bank. Each round runs once plainly, once with older
    stores to bytes of both parts in STB1 and once with the second lines cold.
    Every value must match the model, every load must complete once, and no
    cycle may carry two non-cancelled returns for one LQ id.
    """
    name = "split_parts_same_cycle"
    rng = random.Random(seed_for(14))
    harness = make(dut, seed_for(14), [], l2=L2Config(latency=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    ledger = LoadLedger(harness)
    watch = PortWatch(harness)
    await start(dut, harness)
    plans = split_plans()
    missed = []
    for index, plan in enumerate(plans):
        wrong = await split_round(harness, plan, index, rng)
        if wrong:
            missed.append(wrong)
    ledger.judge(name)
    watch.judge(name)

    # Require every split load to complete once in its last dispatch, without an exception
    wrong = []
    splits = 0
    for entry in ledger.records:
        uop = entry["uop"]
        if not uop.is_load or not entry["issues"] or uop.op.va >> 3 == (uop.op.va + uop.op.size - 1) >> 3:
            continue
        splits += 1
        if entry["removed"] is None and [item[1] for item in entry["completions"]] != [0]:
            wrong.append(f"{uop.describe()} completed as {entry['completions']}")
    redispatches = sum(core.stats["redispatches"] for core in harness.phases + [harness.core])
    harness.log.info("%s: %d rounds, %d split load dispatches, %d redispatches", name, len(plans), splits, redispatches)
    finish(harness, name)
    if wrong:
        raise AssertionError(f"{len(wrong)} split loads did not complete once: " + "; ".join(wrong[:3]))
    assert not missed, f"{len(missed)} rounds missed the plan: " + "; ".join(missed[:2])


# A nearly full LQ across many wraps of its ids

WRAP_WARM = [REGION + 0x280_0000 + 64 * index for index in range(32)]
WRAP_COLD = REGION + 0x290_0000
# Lines that only wrong-path µops read, and the cycles for which the L2 holds their FILLs
WRAP_SLOW = [REGION + 0x2A0_0000 + 64 * index for index in range(4)]
WRAP_SLOW_FILL = 400
# Live LQ entries below which the core stops committing while it has more to dispatch
WRAP_FILL = 150


class LapCount:
    """Laps of the LQ ids allocated by dispatch, and the live LQ entries in each cycle."""

    def __init__(self, harness):
        self.harness = harness
        self.position = 0
        self.furthest = 0
        self.last = None
        self.occupancy = []
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        core = self.harness.core
        if self.harness.env.in_reset:
            return
        current = (core.next_lq >> 8) * LQ_ENTRIES + (core.next_lq & 0xFF)
        if self.last is not None:
            step = (current - self.last) % (2 * LQ_ENTRIES)
            self.position += step if step < LQ_ENTRIES else step - 2 * LQ_ENTRIES
            self.furthest = max(self.furthest, self.position)
        self.last = current
        self.occupancy.append(sum(1 for uop in core.window if uop.state != PENDING and uop.is_lq))

    @property
    def laps(self):
        return self.furthest // LQ_ENTRIES


@cocotb.test()
async def lq_wrap_pressure(dut):
    """The LQ stays nearly full across many wraps of its ids while flushes land at random points.

    The core commits only while 150 or more LQ entries are live, until its
    stream is dispatched, so the LQ refills at once behind every commit and
    every flush. Loads hit, miss with a long latency, split, fault and read
    the bytes of stores in flight, wrong-path blocks come and go, and the
    core flushes from one of the 32 youngest µops in flight about once in 30
    cycles. The L2 holds the FILLs of the lines that only wrong-path loads
    read for 400 cycles, so that the LQ ids of those loads come round with
    the other wrap while their READ is outstanding, and this must happen to
    four of them or more. Every committed value and every fault must match
    the model, every output must name a µop in flight, and a whole load that
    returned data in cycle 4 must complete in cycle 6, unless it took bytes
    from STB1 and failed its check, and is then named in a request with
    skip_stb1 set or flushed without completing.
    """
    name = "lq_wrap_pressure"
    rng = random.Random(seed_for(15))
    program = []
    for index in range(1500):
        draw = rng.random()
        if draw < 0.06:
            program.append(MemOp(LOAD, WRAP_COLD + 64 * index + 8 * rng.randrange(8), 8))
        elif draw < 0.064:
            program.append(MemOp(LOAD, 1 << 60 | rng.choice(WRAP_WARM) + 8 * rng.randrange(8), 8))
        elif draw < 0.15:
            size = rng.choice((4, 8))
            program.append(MemOp(STORE, rng.choice(WRAP_WARM) + size * rng.randrange(64 // size), size, rng.getrandbits(8 * size)))
        else:
            size = rng.choice((1, 2, 4, 8))
            offset = rng.randrange(64 - size + 1) if rng.random() < 0.1 else size * rng.randrange(64 // size)
            program.append(MemOp(LOAD, rng.choice(WRAP_WARM) + offset, size, is_unsigned=rng.random() < 0.5))
    harness = make(dut, seed_for(15), [], l2=L2Config(latency=40, fill_jitter=20, request_ready=1.0), core=CoreConfig(mispredict=0.0))
    await start(dut, harness)
    await warm(harness, WRAP_WARM)
    stream = streams.with_wrong_path(rng, program, 0.05, WRAP_WARM[:4] + WRAP_SLOW)
    config = CoreConfig(mispredict=0.03, dispatch_rate=1.0, issue_rate=0.9, commit_rate=1.0, issue_window=48, group_sizes=(4,), window_limit=220)
    core = harness.new_phase(program, stream, core=config)
    ledger = LoadLedger(harness)
    watch = PortWatch(harness)
    laps = LapCount(harness)
    env = harness.env

    # Commit only while the LQ is nearly full, unless a trap waits or the stream is dispatched
    def hold(core, uop):
        if uop.exception or core.stream_pos == len(core.stream) and core.dispatch_ptr == len(core.window):
            return True
        return laps.occupancy[-1] >= WRAP_FILL if laps.occupancy else False

    # Flush from one of the 32 youngest µops in flight about once in 30 cycles
    def flush_now():
        if env.in_reset or flush_pending(core) or rng.random() >= 1 / 30:
            return
        live = [uop for uop in core.window[: core.dispatch_ptr] if uop.state != PENDING and not uop.wrong_path]
        if live:
            schedule_flush(core, rng.choice(live[-32:]), env.cycle + rng.randint(0, 2))

    # Hold each FILL of a wrong-path line for 400 cycles, so that the LQ ids of its flushed loads come round
    # with the other wrap while their READ is still outstanding
    slow = {line_of(line) for line in WRAP_SLOW}
    due = {}
    harness.l2.hold_response = lambda response: response.op == L2_FILL and response.line in slow
    trace = Trace(harness)

    def on_read(event, *args):
        if event == "read" and args[0] in slow:
            due.setdefault(args[0], env.cycle + WRAP_SLOW_FILL)

    def release():
        for line, cycle in list(due.items()):
            if env.cycle >= cycle:
                del due[line]
                harness.l2.release_responses(lambda response, line=line: response.line == line)

    harness.l2.listeners.append(on_read)
    core.commit_filter = hold
    env.cycle_hooks += [flush_now, release]
    harness.log.info("%s: %d operations, commits held until %d LQ entries are live", name, len(program), WRAP_FILL)
    await until(harness, core.done, 60000, "retirement of the stream")
    env.cycle_hooks.remove(flush_now)
    await drain(harness)
    ledger.judge(name)
    watch.judge(name)
    held, wrong = hit_timing(ledger.records, stores=True)

    # Count the flushed loads of a held line whose LQ index was issued again with the other wrap before the FILL
    fills = {}
    for entry in trace.of("fill"):
        fills.setdefault(entry[2], []).append(entry[0])
    issues = {}
    for entry in ledger.records:
        for cycle, _ in entry["issues"]:
            issues.setdefault(entry["lq_id"], []).append(cycle)
    lapped = 0
    for entry in ledger.records:
        line = line_of(entry["uop"].op.va)
        if entry["seq"] is not None or line not in slow or not entry["issues"] or entry["removed"] is None:
            continue
        fill = min([cycle for cycle in fills.get(line, []) if cycle > entry["issues"][0][0]], default=None)
        again = [cycle for cycle in issues.get(entry["lq_id"] ^ 0x100, []) if entry["removed"] < cycle < (fill or env.cycle)]
        lapped += bool(again)
    busy = laps.occupancy[len(laps.occupancy) // 10 : -len(laps.occupancy) // 10]
    near = sum(1 for count in busy if count >= WRAP_FILL - 10)
    flushes = sum(1 for _, kind, _, _ in watch.flushes if kind == TEST_FLUSH)
    harness.log.info(
        "%d laps of the LQ ids, %d of %d cycles in the middle of the run with %d or more live LQ entries (mean %.1f), "
        "%d test flushes, %d flushes in all, %d loads with data in cycle 4 held to completion in cycle 6, %d traps, "
        "%d flushed loads of held lines whose LQ index came round with the other wrap before their FILL",
        laps.laps, near, len(busy), WRAP_FILL - 10, sum(busy) / max(1, len(busy)), flushes, len(watch.flushes), held, core.stats["traps"], lapped,
    )
    for text in wrong[:5]:
        harness.log.error(text)
    if wrong:
        raise AssertionError(f"{len(wrong)} loads with data in cycle 4 did not complete in cycle 6: " + "; ".join(wrong[:3]))
    assert laps.laps >= 7, f"the LQ ids lapped only {laps.laps} times"
    assert lapped >= 4, f"only {lapped} flushed loads of held lines saw their LQ index come round before their FILL"
    assert near >= 0.4 * len(busy), f"the LQ was nearly full in only {near} of {len(busy)} cycles"
    assert flushes >= 30, f"only {flushes} flushes of the test"
    finish(harness, name)


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "flush_between_pick_and_offer",
    "halted_replays",
    "fence_with_waiting_replays",
    "woken_ahead_of_older_replays",
    "store_replay_forwarding",
    "completion_flush_wrap",
    "split_fault_tval",
    "miss_check_request",
    "split_check_walk_fault",
    "split_check_walk_fault_second",
    "result_fanout",
    "result_after_flush_reuse",
    "result_of_halted_load",
    "split_parts_same_cycle",
    "lq_wrap_pressure",
]

KNOWN_FAILURES = {}
