# Forwarding monitor and issue discipline

import os
from dataclasses import dataclass, field

from .core import COMPLETED, DISPATCHED, PENDING, home_port, port_home

# The STB1 that a store fills is that of its bank, or of both banks of its pair in variant B
VARIANT = os.environ.get("CSL_VARIANT", "a")

# Cycles from a load's issue to its data slot
DATA_CYCLE = 4

# Reuse distance of the STB1 coverage figure, in cycles from store issue to load issue
REUSE_CYCLES = 24

# Stores that one STB1 holds
STB1_ENTRIES = 16


def overlaps(first, second):
    return first.va < second.va + second.size and second.va < first.va + first.size


def banks_of(op):
    """STB1 bank of each part of an access, one part per granule it touches."""
    return tuple(home_port(granule << 3, VARIANT) for granule in sorted({op.va >> 3, (op.va + op.size - 1) >> 3}))


def crossing_of(op):
    first = op.va
    last = op.va + op.size - 1
    if first >> 12 != last >> 12:
        return "page"
    if first >> 6 != last >> 6:
        return "line"
    if first >> 3 != last >> 3:
        return "granule"
    return "inside"


@dataclass
class LoadRecord:
    """One committed load as seen at the ports, classified against the reference model."""

    seq: int
    issue_cycle: int
    port: int
    bank: int
    sources: str
    in_flight: tuple
    needs_forwarding: bool
    outcome: str
    distance: int | None
    served: bool
    cause: str = ""
    bank_stores: int = 0
    younger_store: bool = False
    flushed: int = 0
    crossing: str = "inside"
    notes: list = field(default_factory=list)


class ForwardMonitor:
    """Classifies every committed load by where its bytes come from and how it was served.

    A load needs forwarding when one of its bytes comes from a store that the
    core had not committed when the load first issued. STB1 serves it when
    that first issue returns non-cancelled data on the load's port in cycle 4,
    the data is the committed value, and no redispatch follows.
    """

    def __init__(self, harness):
        self.harness = harness
        self.records = []
        self.store_issues = []
        self.removed_stores = []
        self.reroutes_at_flush = []
        self.redispatches = []
        self.listeners = []
        harness.core.listeners.append(self.on_core)

    @property
    def core(self):
        return self.harness.core

    def restart(self):
        """Forget the loads of an earlier phase."""
        self.records = []
        self.store_issues = []
        self.removed_stores = []
        self.reroutes_at_flush = []
        self.redispatches = []

    def on_core(self, event, uop, detail):
        if event == "issue" and uop.op.is_store:
            self.store_issues.append((uop.issue_cycle, banks_of(uop.op), uop.nfs, uop))
        elif event == "flush":
            self.on_flush(uop, detail)
        elif event == "redispatch" and uop.seq is not None:
            self.redispatches.append((self.harness.env.cycle, uop.seq, bool(detail), self.redispatch_cause(uop, bool(detail))))
        elif event == "commit" and uop.is_load and uop.seq is not None:
            record = self.classify(uop)
            self.records.append(record)
            for listener in self.listeners:
                listener("load", record, uop)

    def on_flush(self, target, kind):
        """Note the wrong-path stores a flush removes and the mispredicted stores it meets."""
        core = self.core
        now = self.harness.env.cycle
        index = core.index_of(target)
        for uop in core.window[index:]:
            if uop.op.is_store and uop.wrong_path and uop.state != PENDING and uop.issues:
                self.removed_stores.append((now, uop))
        for uop in core.window:
            if uop.op.is_store and uop.issue_cycle is not None and now - uop.issue_cycle <= 3 and port_home(uop.port, VARIANT) != home_port(uop.op.va, VARIANT):
                self.reroutes_at_flush.append((now, kind, uop.wrong_path))
                for listener in self.listeners:
                    listener("reroute_at_flush", kind, uop)

    def redispatch_cause(self, load, skip_stb1):
        """Name what the ports showed before a redispatch request for load."""
        core = self.core
        issue_cycle, port, _ = load.issues[-1]
        bank = home_port(load.op.va, VARIANT)
        parts = ["STB2 check failed" if skip_stb1 else "no skip_stb1"]
        outcome = core.outcomes[load.seq]
        for store in core.window:
            if not store.op.is_store or store.seq is None or not overlaps(store.op, load.op):
                continue
            issued = [cycle for cycle, _, _ in store.issues if cycle <= issue_cycle]
            if store.seq < load.seq and store.issue_cycle is not None and not issued:
                parts.append(f"older store #{store.seq} to its bytes issued in cycle {store.issue_cycle}, after the load")
            elif store.seq < load.seq and store.issue_cycle is None:
                parts.append(f"older store #{store.seq} to its bytes not yet issued")
            elif store.seq > load.seq and issued:
                parts.append(f"younger store #{store.seq} to its bytes issued first")
        sources = [core._find_seq(seq) for seq in sorted(outcome.store_sources)]
        starts = [
            store.issues[-1][0]
            for store in sources
            if store is not None and store.issues and (store.commit_cycle is None or store.commit_cycle >= issue_cycle)
        ]
        if starts:
            for each in sorted(set(banks_of(load.op))):
                count = sum(banks.count(each) for cycle, banks, nfs, _ in self.store_issues if min(starts) < cycle < issue_cycle and not nfs)
                if count >= STB1_ENTRIES:
                    parts.append(f"{count} STB1 allocations in bank {each} since the source store")
        if port != bank:
            parts.append(f"issued on port {port} for bank {bank}")
        if len(parts) == 1:
            for store in sources:
                if store is None:
                    continue
                state = "uncommitted" if store.commit_cycle is None else f"committed in cycle {store.commit_cycle}"
                issues = " and ".join(f"cycle {cycle} on port {each}" for cycle, each, _ in store.issues) or "never"
                parts.append(f"source store #{store.seq} va {store.op.va:#x} size {store.op.size} issued in {issues}, nfs {int(store.nfs)}, {state}")
            parts.append(f"load va {load.op.va:#x} size {load.op.size}, cycle-4 {load.cycle4} {load.cycle4_data}, expected {outcome.value:#x}")
        return f"load #{load.seq} issued in cycle {issue_cycle}: " + ", ".join(parts)

    @staticmethod
    def judged_issue(load):
        """Index of the issue that judges load, and how often an older µop's flush removed it.

        A flush for an older µop removes the load, and the core dispatches it
        again as a new µop. The load is judged by the first issue after its
        last such dispatch, which its own redispatches follow.
        """
        judged = 0
        flushed = 0
        own_flush = False
        issues = 0
        for event in load.history:
            if event[0] == "flush":
                own_flush = True
            elif event[0] == "dispatch":
                if issues and not own_flush:
                    judged = issues
                    flushed += 1
                own_flush = False
            elif event[0] == "issue":
                issues += 1
        return judged, flushed

    def classify(self, uop):
        core = self.core
        outcome = core.outcomes[uop.seq]
        judged, flushed = self.judged_issue(uop)
        first_cycle, first_port, _ = uop.issues[judged]
        bank = home_port(uop.op.va, VARIANT)

        # Find the source stores and whether they were in flight at the first issue
        in_flight = []
        issued_cycles = []
        for seq in sorted(outcome.store_sources):
            store = core._find_seq(seq)
            if store is None:
                continue
            if store.commit_cycle is None or store.commit_cycle >= first_cycle:
                in_flight.append(seq)
                before = [cycle for cycle, _, _ in store.issues if cycle < first_cycle]
                issued_cycles.append(before[-1] if before else None)
        memory = outcome.memory_bytes + sum(
            1 for seq in outcome.sources if seq is not None and seq not in in_flight
        )
        if not in_flight:
            sources = "none"
        elif memory:
            sources = "one_store_and_cache" if len(in_flight) == 1 else "stores_and_cache"
        else:
            sources = "one_store" if len(in_flight) == 1 else "stores"

        # Classify the first issue at the ports
        redispatched = [event for event in uop.history if event[0] == "redispatch" and event[1] > first_cycle]
        if redispatched:
            result = "redispatch_skip_stb1" if redispatched[0][2] else "redispatch_other"
        elif judged != len(uop.issues) - 1:
            result = "reissued"
        elif uop.cycle4 == "data" and uop.cycle4_data == uop.data:
            result = "cycle4"
        elif uop.cycle4 == "data":
            result = "cycle4_replaced"
        elif uop.cycle4 == "cancel":
            result = "cancelled"
        else:
            result = "no_return"

        distance = None
        if in_flight and None not in issued_cycles:
            distance = first_cycle - min(issued_cycles)
        record = LoadRecord(
            seq=uop.seq,
            issue_cycle=first_cycle,
            port=first_port,
            bank=bank,
            sources=sources,
            in_flight=tuple(in_flight),
            needs_forwarding=bool(in_flight),
            outcome=result,
            distance=distance,
            served=bool(in_flight) and result == "cycle4",
            crossing=crossing_of(uop.op),
            flushed=flushed,
        )
        if in_flight:
            self.explain(record, uop, issued_cycles)
        return record

    def explain(self, record, uop, issued_cycles):
        """Name the cause of a miss from what the ports showed."""
        start = min(cycle for cycle in issued_cycles if cycle is not None) if any(c is not None for c in issued_cycles) else None
        if start is not None:
            for bank in set(banks_of(uop.op)):
                count = sum(
                    banks.count(bank) for cycle, banks, nfs, _ in self.store_issues if start < cycle < record.issue_cycle and not nfs
                )
                if count > record.bank_stores:
                    record.bank_stores = count
                    record.bank = bank
        for cycle, _, _, store in self.store_issues:
            if cycle < record.issue_cycle and store.seq is not None and store.seq > record.seq and overlaps(store.op, uop.op):
                record.younger_store = True
        if record.served:
            return
        causes = {
            "redispatch_skip_stb1": "redispatched with skip_stb1 (STB2 check failed)",
            "redispatch_other": "redispatched without skip_stb1",
            "reissued": "issued again without a redispatch or flush of its own",
            "cycle4_replaced": "cycle-4 data replaced by a later return",
            "cancelled": "cancelled in cycle 4",
            "no_return": "no return in cycle 4",
        }
        parts = [causes[record.outcome]]
        if uop.issues[self.judged_issue(uop)[0]][2]:
            parts.append("issued with skip_stb1 set after an earlier redispatch")
        if None in issued_cycles:
            parts.append("a source store issued after the load")
        if port_home(record.port, VARIANT) != record.bank:
            parts.append(f"issued on port {record.port} for bank {record.bank}, rerouted")
        if record.bank_stores >= STB1_ENTRIES:
            parts.append(f"{record.bank_stores} STB1 allocations in bank {record.bank} since the source store")
        if record.younger_store:
            parts.append("a younger store to the bytes issued first")
        if record.crossing != "inside":
            parts.append(f"split across a {record.crossing}")
        if record.distance is not None and record.distance < 3:
            parts.append(f"issued {record.distance} cycles after its store")
        record.cause = ", ".join(parts)

    def bank_rate(self, window=REUSE_CYCLES):
        """Most STB1 allocations of one bank in any window cycles, and the windows above STB1_ENTRIES."""
        peak = 0
        over = 0
        for bank in range(4):
            cycles = sorted(cycle for cycle, banks, nfs, _ in self.store_issues if not nfs for _ in range(banks.count(bank)))
            first = 0
            for last, cycle in enumerate(cycles):
                while cycles[first] <= cycle - window:
                    first += 1
                count = last - first + 1
                peak = max(peak, count)
                if count > STB1_ENTRIES:
                    over += 1
        return peak, over

    def coverage(self, limit=REUSE_CYCLES):
        """Loads that need forwarding within the reuse distance, and those STB1 served."""
        counted = [r for r in self.records if r.needs_forwarding and (r.distance is None or r.distance <= limit)]
        served = [r for r in counted if r.served]
        beyond = [r for r in self.records if r.needs_forwarding and r.distance is not None and r.distance > limit]
        return counted, served, beyond


class Discipline:
    """Issue filter that keeps a stream inside the conditions STB1 forwarding assumes.

    A load waits until every in-flight store it reads has issued at least gap
    cycles earlier, as a perfect store-set prediction would make it. Stores
    that overlap issue in program order, and a store optionally waits for
    the older loads that overlap it.
    """

    def __init__(self, program, outcomes, gap=3, order_stores=True, hold_younger_stores=False, reach=64):
        self.gap = gap
        self.sources = {}
        self.older_stores = {}
        self.older_loads = {}
        last_stores = []
        last_loads = []
        for seq, op in enumerate(program):
            if op.is_store:
                self.older_stores[seq] = [s for s in last_stores if overlaps(program[s], op)]
                self.older_loads[seq] = [s for s in last_loads if overlaps(program[s], op)] if hold_younger_stores else []
                last_stores = (last_stores + [seq])[-reach:]
            else:
                self.sources[seq] = sorted(outcomes[seq].store_sources)
                last_loads = (last_loads + [seq])[-reach:]
        if not order_stores:
            self.older_stores = {}
        self.cache_cycle = None
        self.by_seq = {}

    def __call__(self, core, uop):
        if uop.seq is None:
            return True
        if self.cache_cycle != core.env.cycle:
            self.by_seq = {each.seq: each for each in core.window if each.seq is not None}
            self.cache_cycle = core.env.cycle
        now = core.env.cycle
        if uop.is_load:
            for seq in self.sources.get(uop.seq, ()):
                store = self.by_seq.get(seq)
                if store is None or store.state == COMPLETED and store.commit_cycle is not None:
                    continue
                if store.state in (PENDING, DISPATCHED) or store.issue_cycle is None or now - store.issue_cycle < self.gap:
                    return False
            return True
        for seq in self.older_stores.get(uop.seq, ()) + self.older_loads.get(uop.seq, ()):
            older = self.by_seq.get(seq)
            if older is not None and older.state in (PENDING, DISPATCHED):
                return False
        return True


class HoldStores:
    """Commit filter that keeps a store in STB2 until the loads that read it have issued."""

    def __init__(self, program, outcomes, settle=8, limit=400):
        self.readers = {}
        for seq, op in enumerate(program):
            if not op.is_store:
                for source in outcomes[seq].store_sources:
                    self.readers.setdefault(source, []).append(seq)
        self.settle = settle
        self.limit = limit
        self.released = set()
        self.extra = None

    def __call__(self, core, uop):
        if uop.seq is None or not uop.op.is_store or uop.seq in self.released:
            return True
        now = core.env.cycle
        if now - uop.complete_cycle > self.limit:
            self.released.add(uop.seq)
            return True
        if self.extra is not None and not self.extra(core, uop):
            return False
        for seq in self.readers.get(uop.seq, ()):
            load = core._find_seq(seq)
            if load is None or load.state == PENDING and not load.issues:
                return False
            if load.issues and now - load.issues[0][0] < self.settle:
                return False
        self.released.add(uop.seq)
        return True


class RoundWindow:
    """Issue filter that keeps the stores of a round-based test within STB1's capacity.

    A round is size consecutive µops whose loads read its stores. A store may
    issue only while its round is within rounds of the oldest round with a
    load not yet issued, so the stores that reach a bank between a store and
    its load all come from the rounds around its own.
    """

    def __init__(self, program, size, rounds):
        self.size = size
        self.rounds = rounds
        self.loads = {}
        for seq, op in enumerate(program):
            if not op.is_store:
                self.loads.setdefault(seq // size, []).append(seq)
        self.oldest = 0
        self.cache_cycle = None

    def _issued(self, core, seq):
        uop = core._find_seq(seq)
        return uop is not None and uop.state not in (PENDING, DISPATCHED)

    def oldest_open(self, core):
        if self.cache_cycle != core.env.cycle:
            self.cache_cycle = core.env.cycle
            while self.oldest in self.loads and all(seq in core.retired_loads for seq in self.loads[self.oldest]):
                self.oldest += 1
            current = self.oldest
            while current in self.loads and all(self._issued(core, seq) for seq in self.loads[current]):
                current += 1
            self.open = current
        return self.open

    def __call__(self, core, uop):
        if uop.seq is None or not uop.op.is_store:
            return True
        return uop.seq // self.size < self.oldest_open(core) + self.rounds
