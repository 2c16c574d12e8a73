# Forwarding monitor and issue discipline

from dataclasses import dataclass, field

from .core import COMPLETED, DISPATCHED, PENDING, bank_of

# Cycles from a load's issue to its data slot
DATA_CYCLE = 4

# Reuse distance of the STB1 coverage figure, in cycles from store issue to load issue
REUSE_CYCLES = 24

# Stores that one STB1 holds
STB1_ENTRIES = 16


def overlaps(first, second):
    return first.va < second.va + second.size and second.va < first.va + first.size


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

    def on_core(self, event, uop, detail):
        if event == "issue" and uop.op.is_store:
            self.store_issues.append((uop.issue_cycle, bank_of(uop.op.va, 4), uop.nfs, uop))
        elif event == "flush":
            self.on_flush(uop, detail)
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
            if uop.op.is_store and uop.issue_cycle is not None and now - uop.issue_cycle <= 3 and uop.port != bank_of(uop.op.va, 4):
                self.reroutes_at_flush.append((now, kind, uop.wrong_path))
                for listener in self.listeners:
                    listener("reroute_at_flush", kind, uop)

    def classify(self, uop):
        core = self.core
        outcome = core.outcomes[uop.seq]
        first_cycle, first_port, _ = uop.issues[0]
        bank = bank_of(uop.op.va, 4)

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
        redispatched = [event for event in uop.history if event[0] == "redispatch"]
        one_issue = len(uop.issues) == 1
        if redispatched:
            result = "redispatch_skip_stb1" if redispatched[0][2] else "redispatch_other"
        elif not one_issue:
            result = "flushed"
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
        )
        if in_flight:
            self.explain(record, uop, issued_cycles)
        return record

    def explain(self, record, uop, issued_cycles):
        """Name the cause of a miss from what the ports showed."""
        start = min(cycle for cycle in issued_cycles if cycle is not None) if any(c is not None for c in issued_cycles) else None
        if start is not None:
            record.bank_stores = sum(
                1
                for cycle, bank, nfs, store in self.store_issues
                if start < cycle < record.issue_cycle and bank == record.bank and not nfs
            )
        for cycle, _, _, store in self.store_issues:
            if cycle < record.issue_cycle and store.seq is not None and store.seq > record.seq and overlaps(store.op, uop.op):
                record.younger_store = True
        if record.served:
            return
        causes = {
            "redispatch_skip_stb1": "redispatched with skip_stb1 (STB2 check failed)",
            "redispatch_other": "redispatched without skip_stb1",
            "flushed": "flushed by an older µop and issued again",
            "cycle4_replaced": "cycle-4 data replaced by a later return",
            "cancelled": "cancelled in cycle 4",
            "no_return": "no return in cycle 4",
        }
        parts = [causes[record.outcome]]
        if None in issued_cycles:
            parts.append("a source store issued after the load")
        if record.port != record.bank:
            parts.append(f"issued on port {record.port} for bank {record.bank}, rerouted")
        if record.bank_stores >= STB1_ENTRIES:
            parts.append(f"{record.bank_stores} stores into bank {record.bank} since the source store")
        if record.younger_store:
            parts.append("a younger store to the bytes issued first")
        if record.crossing != "inside":
            parts.append(f"split across a {record.crossing}")
        if record.distance is not None and record.distance < 3:
            parts.append(f"issued {record.distance} cycles after its store")
        record.cause = ", ".join(parts)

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
