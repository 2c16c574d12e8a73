# Top-level smoke tests of LR, SC and AMO

import os
import random
from dataclasses import dataclass, field

import cocotb

from ..model.memory import MASK64
from ..model.refmodel import extend
from . import streams
from .env import Component
from .structs import (
    COMMIT,
    DISPATCH_IDS,
    DISPATCH_SLOT,
    DISPATCH_WIDTH,
    FLUSH,
    ISSUE,
    L2_AMO,
    L2_READ,
    L2_REQ,
    LOAD_DATA,
    MEM_AMO,
    MEM_FENCE,
    MEM_LOAD,
    MEM_LR,
    MEM_SC,
    MEM_STORE,
    REDISPATCH,
    SIZE_CODE,
    SLICES,
    pack_array,
    unpack_array,
    unpack_complete,
)
from .top_tests import STATUS, STATUS_DRAINED, cycles, make, register, start, until

SEED = int(os.environ.get("CSL_SEED", "1"))
BASE = streams.DATA_BASE + 0x40_0000

AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU = range(9)
OP_CODE = {"load": MEM_LOAD, "store": MEM_STORE, "lr": MEM_LR, "sc": MEM_SC, "amo": MEM_AMO, "fence": MEM_FENCE}
ATOMIC = ("lr", "sc", "amo", "fence")
CAUSE_LOAD_MISALIGNED = 4
CAUSE_STORE_MISALIGNED = 6


@dataclass
class Op:
    """One µop of a smoke program."""

    kind: str
    va: int = 0
    size: int = 8
    data: int = 0
    amo_op: int = AMO_SWAP
    aq: bool = False
    rl: bool = False
    is_unsigned: bool = False

    @property
    def is_store(self):
        return self.kind in ("store", "sc", "amo")

    @property
    def in_lq(self):
        return self.kind in ("load", "lr", "amo")


@dataclass
class Expect:
    value: int = 0
    cause: int | None = None
    writes: dict = field(default_factory=dict)


def amo_result(op, old, operand, size):
    bits = 8 * size
    mask = (1 << bits) - 1
    operand &= mask

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    return {
        AMO_SWAP: operand,
        AMO_ADD: (old + operand) & mask,
        AMO_XOR: old ^ operand,
        AMO_AND: old & operand,
        AMO_OR: old | operand,
        AMO_MIN: old if signed(old) < signed(operand) else operand,
        AMO_MAX: old if signed(old) > signed(operand) else operand,
        AMO_MINU: min(old, operand),
        AMO_MAXU: max(old, operand),
    }[op]


def expect_program(memory, program, sc_outcome=None):
    """Run the program in order on a copy of memory; sc_outcome forces chosen SC results."""
    memory = memory.copy()
    sc_outcome = sc_outcome or {}
    reservation = None
    results = []
    for index, op in enumerate(program):
        line = op.va // 64
        misaligned = op.va % op.size != 0
        if op.kind == "fence":
            results.append(Expect())
        elif op.kind == "load":
            results.append(Expect(value=extend(memory.read(op.va, op.size), op.size, op.is_unsigned)))
        elif op.kind == "store":
            memory.write(op.va, op.size, op.data)
            results.append(Expect(writes={op.va: (op.size, op.data)}))
        elif misaligned:
            cause = CAUSE_LOAD_MISALIGNED if op.kind == "lr" else CAUSE_STORE_MISALIGNED
            results.append(Expect(cause=cause))
        elif op.kind == "lr":
            reservation = line
            results.append(Expect(value=extend(memory.read(op.va, op.size), op.size, False)))
        elif op.kind == "sc":
            success = sc_outcome.get(index, reservation == line)
            reservation = None
            if success:
                memory.write(op.va, op.size, op.data)
            results.append(Expect(value=0 if success else 1, writes={op.va: (op.size, op.data)} if success else {}))
        else:
            old = memory.read(op.va, op.size)
            memory.write(op.va, op.size, amo_result(op.amo_op, old, op.data, op.size))
            results.append(Expect(value=extend(old, op.size, False)))
    return results, memory


@dataclass
class Uop:
    op: Op
    index: int
    state: str = "pending"
    rob_id: int = 0
    lq_id: int = 0
    sq_id: int = 0
    amo_id: int = 0
    port: int = 0
    dispatch_cycle: int = 0
    data: int | None = None
    value: int | None = None
    exception: bool = False
    cause: int = 0
    tval: int = 0
    go_seen: bool = False
    redispatches: int = 0
    issue_cycle: int | None = None
    issue_word: int = 0


class AtomicCore(Component):
    """An in-order core for short programs with LR, SC, AMO and fences.

    It dispatches one µop a cycle, issues each when its test's rule allows,
    gives go to the atomic µop at the head, commits one µop a cycle in order,
    and answers every redispatch request with a flush to the named µop.
    """

    def __init__(self, env, program, expects, scoreboard, window=8, issue_rule=None, dispatch_rule=None):
        super().__init__(env)
        self.program = program
        self.expects = expects
        self.scoreboard = scoreboard
        self.window_limit = window
        self.issue_rule = issue_rule or (lambda core, uop: True)
        self.dispatch_rule = dispatch_rule or (lambda core, uop: True)
        self.uops = [Uop(op=op, index=index) for index, op in enumerate(program)]
        self.window = []
        self.next_pos = 0
        self.next_rob = 0
        self.ports = [None] * SLICES
        self.flush_at = None
        self.flush_now = None
        self.offer = None
        self.commit_now = None
        self.trap_now = None
        self.retired = 0
        self.completions = {}
        self.redispatched = []
        self.listeners = []
        self.stats = {"redispatches": 0, "traps": 0, "committed": 0}

    def done(self):
        return self.retired == len(self.uops)

    def busy(self):
        return not self.done()

    def find(self, rob_id):
        for uop in self.window:
            if uop.state != "pending" and uop.rob_id == rob_id:
                return uop
        return None

    # Drive
    def drive(self):
        bus = self.bus
        if self.env.in_reset:
            for name in ("dispatch_valid_i", "dispatch_i", "issue_valid_i", "issue_i", "flush_valid_i", "flush_i", "commit_i"):
                bus.set(name, 0)
            bus.set("redispatch_ready_i", 0)
            return

        # Flush first, and dispatch nothing in its cycle
        self.flush_now = None
        if self.flush_at is not None and self.flush_at[1] <= self.env.cycle:
            self.flush_now = self.flush_at[0]
            self.flush_at = None
            bus.set("flush_valid_i", 1)
            target = self.flush_now
            bus.set("flush_i", FLUSH.pack(lq_id=target.lq_id, sq_id=target.sq_id, amo_id=target.amo_id))
        else:
            bus.set("flush_valid_i", 0)
            bus.set("flush_i", 0)

        # Dispatch the next µop alone
        self.offer = None
        dispatched = [uop for uop in self.window if uop.state != "pending"]
        if self.flush_now is None and self.flush_at is None:
            pending = [uop for uop in self.window if uop.state == "pending"]
            if not pending and self.next_pos < len(self.uops) and len(self.window) < self.window_limit:
                self.window.append(self.uops[self.next_pos])
                self.next_pos += 1
                pending = [self.window[-1]]
            if pending and self.dispatch_rule(self, pending[0]):
                self.offer = pending[0]
        if self.offer is not None:
            uop = self.offer
            live = {each.rob_id for each in dispatched}
            while self.next_rob in live:
                self.next_rob = (self.next_rob + 1) % 512
            uop.rob_id = self.next_rob
            op = uop.op
            slot = DISPATCH_SLOT.pack(
                valid=1,
                op=OP_CODE[op.kind],
                size=SIZE_CODE[op.size],
                is_unsigned=int(op.is_unsigned),
                aq=int(op.aq),
                rl=int(op.rl),
                amo_op=op.amo_op,
                fence_pred=0xF if op.kind == "fence" else 0,
                fence_succ=0xF if op.kind == "fence" else 0,
                rob_id=uop.rob_id,
                pc=0x8000_0000 + 4 * uop.index,
            )
            bus.set("dispatch_valid_i", 1)
            bus.set("dispatch_i", pack_array([slot] + [0] * (DISPATCH_WIDTH - 1), DISPATCH_SLOT.width))
        else:
            bus.set("dispatch_valid_i", 0)
            bus.set("dispatch_i", 0)

        self._drive_issue()
        self._drive_commit()
        bus.set("redispatch_ready_i", 1)

    def _drive_issue(self):
        valid = 0
        words = [0] * SLICES
        for uop in self.window:
            if uop.state != "dispatched" or uop.op.kind == "fence" or uop in self.ports:
                continue
            if self.env.cycle < uop.dispatch_cycle + 2 or self.flush_now is not None or not self.issue_rule(self, uop):
                continue
            if uop.op.kind in ("sc", "amo"):
                free = [port for port in range(SLICES) if self.ports[port] is None]
                if not free:
                    continue
                uop.port = self.rng.choice(free)
            else:
                uop.port = (uop.op.va >> 6) & 3
                if self.ports[uop.port] is not None:
                    continue
            self.ports[uop.port] = uop
            uop.issue_word = self._issue_word(uop, uop.port)
        for port, uop in enumerate(self.ports):
            if uop is not None:
                valid |= 1 << port
                words[port] = uop.issue_word
        self.bus.set("issue_valid_i", valid)
        self.bus.set("issue_i", pack_array(words, ISSUE.width))

    def _issue_word(self, uop, port):
        op = uop.op
        offset = self.rng.randint(-2048, 2047)
        return ISSUE.pack(
            is_store=int(op.is_store),
            size=SIZE_CODE[op.size],
            is_unsigned=int(op.is_unsigned),
            lq_id=uop.lq_id,
            sq_id=uop.sq_id,
            base=(op.va - offset) & MASK64,
            offset=offset & 0xFFF,
            store_data=op.data if op.is_store else 0,
            pred_bank=port,
        )

    def _drive_commit(self):
        self.commit_now = None
        self.trap_now = None
        loads = stores = go = 0
        go_rob = 0
        if self.window and self.flush_now is None and self.flush_at is None:
            head = self.window[0]
            if head.state == "completed" and head.exception:
                self.trap_now = head
            elif head.state == "completed":
                self.commit_now = head
                loads = int(head.op.in_lq)
                stores = int(head.op.kind in ("store", "sc"))
            elif head.state in ("dispatched", "issued") and head.op.kind in ATOMIC:
                go, go_rob = 1, head.rob_id
        self.bus.set("commit_i", COMMIT.pack(loads=loads, stores=stores, go=go, go_rob_id=go_rob))
        self.go_uop = self.window[0] if go else None

    def settle(self):
        """Withdraw a load commit in a cycle in which a redispatch request is presented."""
        if self.commit_now is not None and self.commit_now.op.in_lq and self.bus.get("redispatch_valid_o"):
            self.commit_now = None
            self.bus.set("commit_i", 0)

    # Sample
    def sample(self):
        bus = self.bus
        if self.env.in_reset:
            return
        cycle = self.env.cycle

        if self.offer is not None and bus.get("dispatch_ready_o"):
            uop = self.offer
            ids = DISPATCH_IDS.unpack(unpack_array(bus.get("dispatch_rsp_o"), DISPATCH_IDS.width, DISPATCH_WIDTH)[0])
            uop.lq_id, uop.sq_id, uop.amo_id = ids.lq_id, ids.sq_id, ids.amo_id
            uop.state = "dispatched"
            uop.dispatch_cycle = cycle
            uop.data = None
            self.next_rob = (self.next_rob + 1) % 512
            self.env.progress()

        fired = bus.get("issue_valid_i") & bus.get("issue_ready_o")
        for port in range(SLICES):
            uop = self.ports[port]
            if uop is not None and (fired >> port) & 1:
                uop.state = "issued"
                uop.issue_cycle = cycle
                self.ports[port] = None
                self.env.progress()

        if self.go_uop is not None and not self.go_uop.go_seen:
            self.go_uop.go_seen = True
            for listener in self.listeners:
                listener("go", self.go_uop)

        self._sample_load_data()
        self._sample_complete()
        self._sample_redispatch()

        if self.commit_now is not None:
            self._retire(self.commit_now)
        if self.trap_now is not None:
            self._trap(self.trap_now)
        if self.flush_now is not None:
            self._flush(self.flush_now)

    def _sample_load_data(self):
        valid = self.bus.get("load_data_valid_o")
        words = unpack_array(self.bus.get("load_data_o"), LOAD_DATA.width, SLICES)
        for port in range(SLICES):
            if not (valid >> port) & 1:
                continue
            data = LOAD_DATA.unpack(words[port])
            if data.cancel:
                continue
            for uop in self.window:
                if uop.op.kind == "load" and uop.state == "issued" and uop.lq_id == data.lq_id:
                    uop.data = data.data

    def _sample_complete(self):
        loads, others = unpack_complete(self.bus.get("complete_o"))
        for kind, slots in (("load", loads), ("other", others)):
            for slot in slots:
                if not slot.valid:
                    continue
                uop = self.find(slot.rob_id)
                if uop is None:
                    self.env.error(f"complete_o.{kind} names rob id {slot.rob_id}, which is not in flight")
                if (kind == "load") != (uop.op.kind == "load"):
                    self.env.error(f"complete_o.{kind} names {uop.op.kind} #{uop.index}")
                if uop.state == "completed":
                    self.env.error(f"{uop.op.kind} #{uop.index} completed twice")
                if uop.op.kind in ("lr", "sc", "amo") and not slot.exception and not uop.go_seen:
                    self.env.error(f"{uop.op.kind} #{uop.index} completed before its go")
                uop.state = "completed"
                uop.exception = bool(slot.exception)
                uop.cause = slot.cause
                uop.tval = slot.tval
                uop.value = uop.data if kind == "load" else slot.value
                self.completions[uop.index] = self.env.cycle
                for listener in self.listeners:
                    listener("complete", uop)
                self.env.progress()

    def _sample_redispatch(self):
        bus = self.bus
        if not (bus.get("redispatch_valid_o") and bus.get("redispatch_ready_i")):
            return
        request = REDISPATCH.unpack(bus.get("redispatch_o"))
        uop = self.find(request.rob_id)
        if uop is None:
            self.env.error(f"redispatch for rob id {request.rob_id}, which is not in flight")
        if (uop.lq_id, uop.sq_id) != (request.lq_id, request.sq_id):
            self.env.error(f"redispatch ids do not match {uop.op.kind} #{uop.index}")
        if not uop.op.in_lq:
            self.env.error(f"redispatch names {uop.op.kind} #{uop.index}")
        uop.redispatches += 1
        self.stats["redispatches"] += 1
        self.redispatched.append((self.env.cycle, uop.op.kind, uop.index))
        if self.flush_at is None or self.window.index(uop) < self.window.index(self.flush_at[0]):
            self.flush_at = (uop, self.env.cycle + 1)

    def _retire(self, uop):
        expect = self.expects[uop.index]
        op = uop.op
        if expect.cause is not None:
            self.env.error(f"{op.kind} #{uop.index} at {op.va:#x} committed, the model expects cause {expect.cause}")
        if op.kind in ("load", "lr", "sc", "amo") and uop.value != expect.value:
            seen = "nothing" if uop.value is None else f"{uop.value:#x}"
            self.env.error(f"{op.kind} #{uop.index} at {op.va:#x} returned {seen}, the model expects {expect.value:#x}")
        if op.kind == "store":
            self._score(op)
        self.window.remove(uop)
        self.retired += 1
        self.stats["committed"] += 1
        self.env.progress()

    def _score(self, op):
        pas = tuple(op.va + index for index in range(op.size))
        self.scoreboard.store_committed(type("Uop", (), {"op": op})(), type("Outcome", (), {"pas": pas})())

    def _trap(self, uop):
        expect = self.expects[uop.index]
        if expect.cause is None or uop.cause != expect.cause or uop.tval != uop.op.va:
            self.env.error(
                f"{uop.op.kind} #{uop.index} at {uop.op.va:#x} faulted with cause {uop.cause} tval {uop.tval:#x}, "
                f"the model expects cause {expect.cause}"
            )
        self.stats["traps"] += 1
        self.flush_at = (uop, self.env.cycle + 1)
        uop.state = "trapped"

    def _flush(self, target):
        index = self.window.index(target)
        for uop in self.window[index:]:
            uop.state = "pending"
            uop.data = None
            uop.value = None
            uop.issue_cycle = None
        self.ports = [None if uop is None or uop.state == "pending" else uop for uop in self.ports]
        if target.exception and self.expects[target.index].cause is not None and target is self.window[0]:
            # The trapped µop leaves the program
            self.window.pop(0)
            self.retired += 1
            target.exception = False
        self.env.progress()


def smoke(dut, seed, program, sc_outcome=None, **options):
    """Build the harness with the atomic core in place of the stream core."""
    harness = make(dut, seed, [], stream=[])
    expects, final = expect_program(harness.memory, program, sc_outcome)
    core = AtomicCore(harness.env, program, expects, harness.scoreboard, **options)
    components = harness.env.components
    components[components.index(harness.core)] = core
    harness.core = core
    harness.final = final

    # Score a successful SC at its go, because its WRITE reaches the L2 before its commit
    def score_sc(event, uop):
        if event == "go" and uop.op.kind == "sc" and expects[uop.index].value == 0 and expects[uop.index].cause is None:
            core._score(uop.op)

    core.listeners.append(score_sc)
    return harness


async def finish_smoke(dut, harness, name):
    await start(dut, harness)
    await until(harness, harness.core.done, 200000, "retirement of the program")
    while True:
        access = await register(harness, STATUS)
        if (access.rdata & STATUS_DRAINED) == STATUS_DRAINED:
            break
        await cycles(harness, 40)
    await until(harness, harness.l2.idle, 4000, "L2 idle")

    # Compare every byte the program touched with the model's memory
    touched = set()
    for op in harness.core.program:
        touched.update(op.va + index for index in range(op.size))
    wrong = [
        (pa, harness.final.read_byte(pa), harness.memory.read_byte(pa))
        for pa in sorted(touched)
        if harness.final.read_byte(pa) != harness.memory.read_byte(pa)
    ]
    if wrong:
        text = ", ".join(f"{pa:#x}: expected {want:#04x} seen {got:#04x}" for pa, want, got in wrong[:6])
        raise AssertionError(f"final memory differs at {len(wrong)} bytes: {text}")
    unwritten = harness.scoreboard.unwritten()
    if unwritten:
        raise AssertionError(f"{len(unwritten)} committed bytes never reached the L2")
    core = harness.core
    harness.log.info(
        "%s: %d µops retired by cycle %d, %d traps, %d redispatches %s, %d AMOs at the L2, %d writes",
        name,
        core.retired,
        harness.env.cycle,
        core.stats["traps"],
        core.stats["redispatches"],
        core.redispatched[:6],
        harness.l2.stats["amos"],
        harness.l2.stats["writes"],
    )
    if harness.env.soft_errors:
        raise AssertionError("; ".join(harness.env.soft_errors[:5]))


def word(line, index):
    return BASE + 64 * line + index


# Tests


@cocotb.test()
async def amo_each_op(dut):
    rng = random.Random(SEED * 100 + 1)
    program = []
    for line, size in ((0, 8), (1, 4)):
        for amo_op in range(9):
            va = word(line, 8 * (amo_op % 8)) if size == 8 else word(line, 4 * amo_op)
            program.append(Op("amo", va, size, rng.getrandbits(8 * size), amo_op=amo_op, aq=amo_op % 3 == 1, rl=amo_op % 3 == 2))
            program.append(Op("load", va, size))
    program.append(Op("fence"))
    for op in list(program):
        if op.kind == "amo":
            program.append(Op("load", op.va, op.size, is_unsigned=True))
    harness = smoke(dut, SEED * 100 + 1, program)
    await finish_smoke(dut, harness, "amo_each_op")
    assert harness.l2.stats["amos"] == 18, f"{harness.l2.stats['amos']} AMOs reached the L2, 18 expected"


@cocotb.test()
async def lr_sc_pairs(dut):
    program = [
        Op("lr", word(4, 0), 8),
        Op("sc", word(4, 0), 8, 0x1111_2222_3333_4444),
        Op("sc", word(4, 0), 8, 0x5555),
        Op("lr", word(5, 8), 4, aq=True),
        Op("store", word(6, 0), 8, 0xABCD),
        Op("sc", word(5, 8), 4, 0x7777_8888, rl=True),
        Op("lr", word(5, 16), 8),
        Op("lr", word(4, 24), 8),
        Op("sc", word(5, 16), 8, 0x99),
        Op("sc", word(4, 24), 8, 0x98),
        Op("lr", word(4, 32), 8),
        Op("sc", word(7, 32), 8, 0x97),
        Op("load", word(4, 0), 8),
        Op("load", word(5, 8), 4),
        Op("load", word(5, 16), 8),
        Op("lr", word(6, 4), 8),
        Op("sc", word(6, 2), 4, 0x96),
        Op("amo", word(6, 12), 8, 1, amo_op=AMO_ADD),
        Op("amo", word(6, 16), 4, 5, amo_op=AMO_ADD),
        Op("load", word(6, 16), 8),
    ]
    harness = smoke(dut, SEED * 100 + 2, program)
    expects = [e.value if e.cause is None else f"cause {e.cause}" for e in harness.core.expects]
    harness.log.info("lr_sc_pairs: expected results %s", expects)
    await finish_smoke(dut, harness, "lr_sc_pairs")
    assert harness.core.stats["traps"] == 3, f"{harness.core.stats['traps']} traps, 3 misaligned µops expected"


@cocotb.test()
async def amo_younger_loads(dut):
    """Younger loads of an AMO's line read before the AMO and must end with the value after it."""
    target = word(8, 8)
    program = [
        Op("load", word(9, 0), 8),
        Op("amo", target, 8, 0x10, amo_op=AMO_ADD),
        Op("load", target, 8),
        Op("load", word(8, 0), 8),
        Op("amo", word(10, 0), 4, 0x3, amo_op=AMO_OR),
        Op("load", word(10, 0), 4),
    ]
    requests = []

    def rule(core, uop):
        # The first AMO issues long after its younger loads have performed. The younger load of
        # the second waits for that AMO's go, and the AMO issues three cycles after it, so the
        # AMO finds the load's READ outstanding.
        uops = core.uops
        if uop.index == 1:
            younger = [uops[2], uops[3]]
            return all(each.issue_cycle is not None for each in younger) and core.env.cycle > max(
                each.issue_cycle for each in younger
            ) + 40
        if uop.index == 5:
            return uops[4].go_seen
        if uop.index == 4:
            return uops[5].issue_cycle is not None and core.env.cycle >= uops[5].issue_cycle + 3
        return True

    def watch():
        bus = harness.env.bus
        if not harness.env.in_reset and bus.get("l2_req_valid_o") and bus.get("l2_req_ready_i"):
            request = L2_REQ.unpack(bus.get("l2_req_o"))
            requests.append((harness.env.cycle, request.op, request.line))

    harness = smoke(dut, SEED * 100 + 3, program, issue_rule=rule)
    harness.env.cycle_hooks.append(watch)
    await finish_smoke(dut, harness, "amo_younger_loads")
    squashed = [entry for entry in harness.core.redispatched if entry[1] == "load"]
    assert squashed, "no younger load was squashed by an AMO"

    # The READ of the second AMO's line went out before the AMO, whose line waited for the fill
    line = word(10, 0) // 64
    reads = [cycle for cycle, op, each in requests if op == L2_READ and each == line]
    amos = [cycle for cycle, op, each in requests if op == L2_AMO and each == line]
    harness.log.info("amo_younger_loads: READs of line %#x in cycles %s, AMO in cycle %s", line, reads, amos)
    assert reads and amos and reads[0] < amos[0], "the second AMO did not meet an outstanding READ of its line"


@cocotb.test()
async def sc_after_remote_write(dut):
    """A remote write to the reserved line between LR and SC makes the SC fail."""
    line = word(12, 0)
    program = [
        Op("lr", line, 8),
        Op("sc", line, 8, 0x1234),
        Op("lr", word(13, 0), 8),
        Op("sc", word(13, 0), 8, 0x5678),
        Op("load", line, 8),
    ]
    state = {"remote_done": False, "started": False}

    def dispatch_rule(core, uop):
        if uop.index != 1:
            return True
        if not state["started"] and core.uops[0].state == "completed":
            state["started"] = True
            harness.l2.remote_write({line + 40: 0x5A}, on_done=lambda write: state.update(remote_done=True))
        return state["remote_done"]

    harness = smoke(dut, SEED * 100 + 4, program, sc_outcome={1: False}, dispatch_rule=dispatch_rule)
    harness.final.write_byte(line + 40, 0x5A)
    await finish_smoke(dut, harness, "sc_after_remote_write")


@cocotb.test()
async def lr_probe_before_go(dut):
    """An LR that read before its go and then lost its line to a probe is redispatched."""
    line = word(14, 0)
    program = [
        Op("load", word(15, 0), 8),
        Op("lr", line, 8),
        Op("sc", line, 8, 0x4321),
    ]
    state = {"remote_done": False, "started": False}

    def issue_rule(core, uop):
        if uop.index == 0:
            # Hold the older load until the LR has read and a remote write has probed its line
            lr = core.uops[1]
            if not state["started"] and lr.state == "issued" and core.env.cycle > lr.dispatch_cycle + 30:
                state["started"] = True
                harness.l2.remote_write({line + 48: 0xA5}, on_done=lambda write: state.update(remote_done=True))
            return state["remote_done"]
        return True

    harness = smoke(dut, SEED * 100 + 5, program, issue_rule=issue_rule)
    harness.final.write_byte(line + 48, 0xA5)
    await finish_smoke(dut, harness, "lr_probe_before_go")
    lr_redispatches = [entry for entry in harness.core.redispatched if entry[1] == "lr"]
    assert lr_redispatches, "the LR was not redispatched after the probe of its line"


@cocotb.test()
async def sc_holds_probe_ack(dut):
    """A probe of the line of a successful SC is acknowledged only after the L2 takes the SC's WRITE."""
    line = word(16, 0)
    program = [Op("lr", line, 8), Op("sc", line, 8, 0x0BAD_F00D)]
    events = []
    state = {"go": None}

    def on_core(event, uop):
        if event == "go" and uop.op.kind == "sc":
            state["go"] = harness.env.cycle
            harness.l2.hold_requests = True

    def on_l2(event, *args):
        events.append((harness.env.cycle, event) + args)

    def tick():
        # Send the remote write once the SC has decided, and release the L2 well after its probe
        go = state["go"]
        if go is not None and harness.env.cycle == go + 12:
            harness.l2.remote_write({line + 56: 0x3C})
        if go is not None and harness.env.cycle == go + 80:
            harness.l2.hold_requests = False

    harness = smoke(dut, SEED * 100 + 6, program)
    harness.core.listeners.append(on_core)
    harness.l2.listeners.append(on_l2)
    harness.env.cycle_hooks.append(tick)
    harness.final.write_byte(line + 56, 0x3C)
    await finish_smoke(dut, harness, "sc_holds_probe_ack")
    target = line // 64
    probes = [cycle for cycle, event, *rest in events if event == "probe" and rest[0] == target]
    acks = [cycle for cycle, event, *rest in events if event == "probe_ack" and rest[0] == target]
    writes = [cycle for cycle, event, *rest in events if event == "write" and rest[0] == target]
    assert probes and acks and writes, f"probe {probes}, ack {acks}, write {writes} of the SC's line"
    assert probes[0] < state["go"] + 80, "the probe did not arrive while the L2 held requests"
    assert writes[0] <= acks[0], f"probe acknowledged in cycle {acks[0]} before the SC's WRITE in cycle {writes[0]}"
    assert acks[0] > state["go"] + 80, f"probe acknowledged in cycle {acks[0]} while the L2 held the SC's WRITE"


# Tests of this module, in the order that gives each its simulator seed
TESTS = [
    "amo_each_op",
    "lr_sc_pairs",
    "amo_younger_loads",
    "sc_after_remote_write",
    "lr_probe_before_go",
    "sc_holds_probe_ack",
]

# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {}
