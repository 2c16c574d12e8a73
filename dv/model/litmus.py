# Litmus outcome model for RVWMO and TSO

import itertools
from dataclasses import dataclass, field

RVWMO = "rvwmo"
TSO = "tso"
MODELS = (RVWMO, TSO)

READ = "R"
WRITE = "W"
FENCE = "F"
AMO = "A"

# Fence sets as on the dispatch port
FENCE_W = 1
FENCE_R = 2
FENCE_RW = FENCE_R | FENCE_W


@dataclass(frozen=True)
class Op:
    kind: str
    loc: str = ""
    value: int = 0
    reg: str = ""
    pred: int = 0
    succ: int = 0
    aq: bool = False
    rl: bool = False
    amo: bool = False


def W(loc, value):
    return Op(WRITE, loc=loc, value=value)


def R(loc, reg):
    return Op(READ, loc=loc, reg=reg)


def F(pred=FENCE_RW, succ=FENCE_RW):
    return Op(FENCE, pred=pred, succ=succ)


def A(loc, value, reg, aq=False, rl=False):
    """An AMO swap: reads loc into reg and writes value, atomically."""
    return Op(AMO, loc=loc, value=value, reg=reg, aq=aq, rl=rl)


@dataclass
class Litmus:
    """Threads of loads, stores, AMO swaps and fences over locations that start at 0.

    Every write of one location must store its own nonzero value, so that a
    read value names the write it came from. An AMO counts as a read and a
    write. The outcome of an execution is
    the value of every register and the final value of each location in
    finals.
    """

    name: str
    threads: list
    finals: tuple = ()
    locations: tuple = field(init=False)

    def __post_init__(self):
        locations = []
        seen = {}
        registers = set()
        for thread in self.threads:
            for op in thread:
                if op.kind in (READ, WRITE, AMO) and op.loc not in locations:
                    locations.append(op.loc)
                if op.kind in (WRITE, AMO):
                    assert op.value != 0, f"{self.name}: a write of {op.loc} stores the initial value"
                    assert (op.loc, op.value) not in seen, f"{self.name}: two writes of {op.value} to {op.loc}"
                    seen[(op.loc, op.value)] = op
                if op.kind in (READ, AMO):
                    assert op.reg not in registers, f"{self.name}: register {op.reg} read twice"
                    registers.add(op.reg)
        self.locations = tuple(locations)

    @property
    def registers(self):
        return [op.reg for thread in self.threads for op in thread if op.kind in (READ, AMO)]

    def outcome(self, registers, finals=None):
        """Make an outcome key from register values and final values."""
        finals = finals or {}
        items = [(reg, registers[reg]) for reg in self.registers]
        items += [(f"[{loc}]", finals[loc]) for loc in self.finals]
        return tuple(items)


@dataclass(frozen=True)
class Event:
    index: int
    thread: int
    position: int
    op: Op

    @property
    def is_memory(self):
        return self.op.kind in (READ, WRITE)


def _events(test):
    """Events in program order; an AMO becomes a read and a write at adjacent positions."""
    events = []
    for loc in test.locations:
        events.append(Event(len(events), -1, 0, Op(WRITE, loc=loc, value=0)))
    for thread_index, thread in enumerate(test.threads):
        for position, op in enumerate(thread):
            if op.kind == AMO:
                read = Op(READ, loc=op.loc, reg=op.reg, aq=op.aq, rl=op.rl, amo=True)
                write = Op(WRITE, loc=op.loc, value=op.value, aq=op.aq, rl=op.rl, amo=True)
                events.append(Event(len(events), thread_index, 2 * position, read))
                events.append(Event(len(events), thread_index, 2 * position + 1, write))
            else:
                events.append(Event(len(events), thread_index, 2 * position, op))
    return events


def _amo_pairs(events):
    """(read, write) of every AMO."""
    return [
        (a, b)
        for a in events
        for b in events
        if a.op.amo and b.op.amo and a.thread == b.thread and b.position == a.position + 1 and a.op.kind == READ
    ]


def _acyclic(nodes, edges):
    successors = {node: [] for node in nodes}
    for a, b in edges:
        successors[a].append(b)
    state = {}

    # Iterative depth-first search with grey and black marks
    for root in nodes:
        if root in state:
            continue
        stack = [(root, iter(successors[root]))]
        state[root] = 1
        while stack:
            node, children = stack[-1]
            advanced = False
            for child in children:
                mark = state.get(child)
                if mark == 1:
                    return False
                if mark is None:
                    state[child] = 1
                    stack.append((child, iter(successors[child])))
                    advanced = True
                    break
            if not advanced:
                state[node] = 2
                stack.pop()
    return True


def _program_order(events):
    pairs = []
    for a in events:
        for b in events:
            if a.thread >= 0 and a.thread == b.thread and a.position < b.position:
                pairs.append((a, b))
    return pairs


def _fenced(a, b, fences):
    """a and b are ordered by a fence between them whose sets name their kinds."""
    kind_a = FENCE_W if a.op.kind == WRITE else FENCE_R
    kind_b = FENCE_W if b.op.kind == WRITE else FENCE_R
    for fence in fences:
        if fence.thread == a.thread and a.position < fence.position < b.position:
            if fence.op.pred & kind_a and fence.op.succ & kind_b:
                return True
    return False


def _preserved(events, model, rf):
    """Preserved program order of plain accesses and fences under a model."""
    memory = [e for e in events if e.is_memory and e.thread >= 0]
    fences = [e for e in events if e.op.kind == FENCE]
    pairs = []
    for a, b in _program_order(memory):
        kinds = (a.op.kind, b.op.kind)
        if _fenced(a, b, fences):
            pairs.append((a, b))
            continue

        # Annotations and AMOs: acquire orders what follows, release what precedes,
        # and an AMO keeps its read before its write; TSO treats every AMO as aq and rl
        if a.op.aq or b.op.rl or (a.op.amo and b.op.amo and b.position == a.position + 1):
            pairs.append((a, b))
            continue
        if (a.op.aq or a.op.rl) and (b.op.aq or b.op.rl):
            pairs.append((a, b))
            continue
        if model == TSO and (a.op.amo or b.op.amo):
            pairs.append((a, b))
            continue
        if a.op.amo and kinds == (WRITE, READ) and rf[b] is a:
            pairs.append((a, b))
            continue
        if model == TSO:
            # Every pair but a store followed by a load keeps its order
            if kinds != (WRITE, READ):
                pairs.append((a, b))
            continue
        same = a.op.loc == b.op.loc
        if same and b.op.kind == WRITE:
            pairs.append((a, b))
        elif same and kinds == (READ, READ):
            between = any(
                e.thread == a.thread and a.position < e.position < b.position and e.op.kind == WRITE and e.op.loc == a.op.loc
                for e in memory
            )
            if not between and rf[a] is not rf[b]:
                pairs.append((a, b))
    return pairs


def _executions(test):
    """Yield (events, rf, co) for every reads-from map and coherence order."""
    events = _events(test)
    reads = [e for e in events if e.op.kind == READ]
    writes_of = {loc: [e for e in events if e.op.kind == WRITE and e.op.loc == loc] for loc in test.locations}
    sources = [writes_of[read.op.loc] for read in reads]
    orders = []
    for loc in test.locations:
        init, *rest = writes_of[loc]
        orders.append([[init, *perm] for perm in itertools.permutations(rest)])
    for choice in itertools.product(*sources):
        rf = dict(zip(reads, choice))
        for co_choice in itertools.product(*orders):
            yield events, rf, dict(zip(test.locations, co_choice))


def _consistent(test, events, rf, co, model):
    co_pairs = []
    rank = {}
    for order in co.values():
        for position, write in enumerate(order):
            rank[write] = position
        co_pairs += [(order[i], order[j]) for i in range(len(order)) for j in range(i + 1, len(order))]
    rf_pairs = [(write, read) for read, write in rf.items()]
    fr_pairs = [
        (read, later) for read, write in rf.items() for later in co[read.op.loc] if rank[later] > rank[write]
    ]
    memory = [e for e in events if e.is_memory]
    program = _program_order(memory)
    same_location = [(a, b) for a, b in program if a.op.loc == b.op.loc]

    # Coherence per location
    if not _acyclic(memory, same_location + rf_pairs + co_pairs + fr_pairs):
        return False

    # Atomicity: no write of the location comes between an AMO's source and its write
    for read, write in _amo_pairs(events):
        if rank[write] != rank[rf[read]] + 1:
            return False

    # Global order of preserved program order, external reads-from, coherence and from-reads
    external = [(w, r) for w, r in rf_pairs if w.thread != r.thread]
    ppo = _preserved(events, model, rf)
    return _acyclic(memory, ppo + external + co_pairs + fr_pairs)


def _outcome_of(test, rf, co):
    registers = {read.op.reg: write.op.value for read, write in rf.items()}
    finals = {loc: order[-1].op.value for loc, order in co.items()}
    return test.outcome(registers, finals)


def candidates(test):
    """Every outcome of some reads-from map and coherence order, allowed or not."""
    return {_outcome_of(test, rf, co) for _, rf, co in _executions(test)}


def allowed(test, model):
    """Outcomes that the memory model allows."""
    assert model in MODELS
    result = set()
    for events, rf, co in _executions(test):
        if _consistent(test, events, rf, co, model):
            result.add(_outcome_of(test, rf, co))
    return result


def forbidden(test, model):
    return candidates(test) - allowed(test, model)


class Verdicts:
    """Allowed outcome sets of one test under both models, enumerated once."""

    def __init__(self, test):
        self.test = test
        self.candidates = candidates(test)
        self.allowed = {model: allowed(test, model) for model in MODELS}

    def check(self, outcome, model):
        """Return None when allowed, or why the outcome is forbidden."""
        if outcome in self.allowed[model]:
            return None
        if outcome not in self.candidates:
            return "no write of the test produces these values"
        return f"forbidden under {model.upper()}"


# Operational models for cross-checks


def sequential(test):
    """Outcomes of every interleaving against one memory (sequential consistency)."""
    return _operational(test, buffered=False)


def store_buffered(test):
    """Outcomes of the TSO machine: a FIFO store buffer per thread in front of one memory."""
    return _operational(test, buffered=True)


def _operational(test, buffered):
    threads = test.threads
    results = set()
    seen = set()
    start = (tuple(0 for _ in threads), tuple(() for _ in threads), tuple((loc, 0) for loc in test.locations), ())
    stack = [start]
    while stack:
        state = stack.pop()
        if state in seen:
            continue
        seen.add(state)
        positions, buffers, memory_items, registers = state
        memory = dict(memory_items)
        done = True

        # Step each thread
        for index, thread in enumerate(threads):
            if positions[index] == len(thread):
                continue
            done = False
            op = thread[positions[index]]
            new_positions = positions[:index] + (positions[index] + 1,) + positions[index + 1 :]
            new_buffers = buffers
            new_memory = memory
            new_registers = registers
            if op.kind == WRITE:
                if buffered:
                    new_buffers = buffers[:index] + (buffers[index] + ((op.loc, op.value),),) + buffers[index + 1 :]
                else:
                    new_memory = dict(memory)
                    new_memory[op.loc] = op.value
            elif op.kind == READ:
                value = memory[op.loc]
                for loc, buffered_value in buffers[index]:
                    if loc == op.loc:
                        value = buffered_value
                new_registers = registers + ((op.reg, value),)
            elif op.kind == FENCE:
                # Only a fence ordering stores before loads waits for the buffer
                if buffered and op.pred & FENCE_W and op.succ & FENCE_R and buffers[index]:
                    continue
            elif op.kind == AMO:
                # An AMO drains the buffer, then reads and writes memory in one step
                if buffered and buffers[index]:
                    continue
                new_registers = registers + ((op.reg, memory[op.loc]),)
                new_memory = dict(memory)
                new_memory[op.loc] = op.value
            stack.append((new_positions, new_buffers, tuple(sorted(new_memory.items())), new_registers))

        # Drain the oldest buffered store of a thread
        for index, buffer in enumerate(buffers):
            if not buffer:
                continue
            done = False
            (loc, value), rest = buffer[0], buffer[1:]
            new_memory = dict(memory)
            new_memory[loc] = value
            new_buffers = buffers[:index] + (rest,) + buffers[index + 1 :]
            stack.append((positions, new_buffers, tuple(sorted(new_memory.items())), registers))

        if done:
            results.add(test.outcome(dict(registers), memory))
    return results


# Tests run on the top level


def mp(fenced=False):
    writer = [W("x", 1), F(FENCE_W, FENCE_W), W("y", 1)] if fenced else [W("x", 1), W("y", 1)]
    reader = [R("y", "r0"), F(FENCE_R, FENCE_R), R("x", "r1")] if fenced else [R("y", "r0"), R("x", "r1")]
    return Litmus("MP+fences" if fenced else "MP", [writer, reader])


def sb(fenced=False):
    def side(store, load, reg):
        return [W(store, 1), F(), R(load, reg)] if fenced else [W(store, 1), R(load, reg)]

    return Litmus("SB+fences" if fenced else "SB", [side("x", "y", "r0"), side("y", "x", "r1")])


def lb(fenced=False):
    def side(load, store, reg):
        return [R(load, reg), F(FENCE_R, FENCE_W), W(store, 1)] if fenced else [R(load, reg), W(store, 1)]

    return Litmus("LB+fences" if fenced else "LB", [side("x", "y", "r0"), side("y", "x", "r1")])


def corr(writes=1):
    writer = [W("x", value) for value in range(1, writes + 1)]
    return Litmus(f"CoRR{writes}" if writes > 1 else "CoRR", [writer, [R("x", "r0"), R("x", "r1")]])


def two_plus_two_w(fenced=False):
    def side(first, second):
        return [W(first, 1), F(FENCE_W, FENCE_W), W(second, 2)] if fenced else [W(first, 1), W(second, 2)]

    return Litmus("2+2W+fences" if fenced else "2+2W", [side("x", "y"), side("y", "x")], finals=("x", "y"))


def iriw(fenced=False):
    def reader(first, second, reg0, reg1):
        if fenced:
            return [R(first, reg0), F(FENCE_R, FENCE_R), R(second, reg1)]
        return [R(first, reg0), R(second, reg1)]

    threads = [[W("x", 1)], [W("y", 1)], reader("x", "y", "r0", "r1"), reader("y", "x", "r2", "r3")]
    return Litmus("IRIW+fences" if fenced else "IRIW", threads)


# AMO shapes; the hart runs the thread that holds the AMO


def mp_release():
    writer = [W("x", 1), A("y", 1, "r2", rl=True)]
    reader = [R("y", "r0"), F(FENCE_R, FENCE_R), R("x", "r1")]
    return Litmus("MP+amo.rl", [writer, reader])


def mp_acquire():
    writer = [W("x", 1), F(FENCE_W, FENCE_W), W("y", 1)]
    reader = [A("y", 2, "r0", aq=True), R("x", "r1")]
    return Litmus("MP+amo.aq", [writer, reader])


def sb_amo(aq=False, rl=False):
    suffix = ".aq" * aq + ".rl" * rl
    first = [A("x", 1, "r2", aq=aq, rl=rl), R("y", "r0")]
    second = [W("y", 1), F(), R("x", "r1")]
    return Litmus(f"SB+amo{suffix}", [first, second])


def amo_atomic():
    return Litmus("AMO+W", [[A("x", 1, "r0")], [W("x", 2)]], finals=("x",))
