# Core model: dispatch, issue, commit and recovery

import os
from dataclasses import dataclass, field

from .env import Component
from .structs import (
    COMMIT,
    DISPATCH_IDS,
    DISPATCH_SLOT,
    DISPATCH_WIDTH,
    FLUSH,
    ISSUE,
    LOAD_DATA,
    MEM_AMO,
    MEM_FENCE,
    MEM_FENCE_TSO,
    MEM_LOAD,
    MEM_LR,
    MEM_SC,
    MEM_STORE,
    PREDICT_SLOT,
    REDISPATCH,
    SIZE_CODE,
    SLICES,
    amo_inc,
    lq_inc,
    pack_array,
    sq_inc,
    unpack_array,
    unpack_complete,
)

PENDING = "pending"
DISPATCHED = "dispatched"
ISSUED = "issued"
COMPLETED = "completed"

MASK64 = (1 << 64) - 1

# Dispatch op codes of the operation kinds
OP_CODES = {
    "load": MEM_LOAD,
    "store": MEM_STORE,
    "lr": MEM_LR,
    "sc": MEM_SC,
    "amo": MEM_AMO,
    "fence": MEM_FENCE,
    "fence.tso": MEM_FENCE_TSO,
}


@dataclass
class CoreConfig:
    """Timing knobs of the core model; probabilities are per cycle."""

    lq_depth: int = 160
    sq_depth: int = 112
    banks: int = 4
    dispatch_rate: float = 0.8
    issue_rate: float = 0.7
    issue_window: int = 24
    mispredict: float = 0.05
    commit_rate: float = 0.8
    redispatch_ready: float = 0.8
    flush_delay: tuple = (1, 3)
    wrong_path_flush_delay: tuple = (0, 12)
    window_limit: int = 400
    offset_mode: str = "signed"
    check_ids: bool = True
    group_sizes: tuple = (1, 2, 3, 4)
    load_commit_limits: tuple = (1, 2, 3, 4, 4, 4)
    store_commit_limits: tuple = (1, 2, 2)
    commit_delay: int = 0
    check_values: bool = True
    await_prediction: bool = True
    # Follow predict_o on issue; otherwise the core keeps its own bank choice
    # and the predictions are only counted
    use_predictions: bool = False
    # With use_predictions, issue on the predicted bank; otherwise only the
    # NFS and store-set predictions are followed
    follow_bank_predictions: bool = True
    # Hold every µop younger than an SC until the SC completes, so that no
    # fill into the reserved set can make the SC fail in a program test
    hold_behind_sc: bool = False
    # Cycles the core waits after an LR, SC, AMO or fence reaches the head before the go
    go_delay: tuple = (0, 0)
    # Variant B: issue each store that may forward on both ports of its pair
    variant: str = field(default_factory=lambda: os.environ.get("CSL_VARIANT", "a"))
    pair_issue: bool = True
    # Offer a pair-issued store on the lower port of its pair only
    pair_lone: bool = False


@dataclass
class CoreUop:
    """One µop as the core tracks it."""

    op: object
    seq: int | None
    wrong_path: bool = False
    block: int | None = None
    state: str = PENDING
    rob_id: int = 0
    lq_id: int = 0
    sq_id: int = 0
    amo_id: int = 0
    skip_stb1: bool = False
    port: int = 0
    pred_bank: int = 0
    issue_cycle: int | None = None
    data: int | None = None
    data_cycle: int | None = None
    first_data_cycle: int | None = None
    complete_cycle: int | None = None
    exception: bool = False
    cause: int = 0
    tval: int = 0
    redispatches: int = 0
    dispatch_cycle: int | None = None
    commit_cycle: int | None = None
    prediction: object = None
    nfs: bool = False
    any_port: bool = False
    either_bank: bool = False
    pair: bool = False
    issue_words: dict = field(default_factory=dict)
    issues: list = field(default_factory=list)
    cycle4: str | None = None
    cycle4_data: int | None = None
    value: int | None = None
    head_cycle: int | None = None
    go_cycle: int | None = None
    history: list = field(default_factory=list)
    kind: str = field(init=False, repr=False, compare=False)

    # Name the kind once, because the commit and issue loops ask for it every cycle
    def __post_init__(self):
        self.kind = getattr(self.op, "kind", "store" if self.op.is_store else "load")

    @property
    def is_fence(self):
        return self.kind in ("fence", "fence.tso")

    @property
    def is_atomic(self):
        return self.kind in ("lr", "sc", "amo")

    @property
    def needs_go(self):
        return self.is_fence or self.is_atomic

    @property
    def is_load(self):
        """A plain load, which completes on complete_o.load."""
        return self.kind == "load"

    @property
    def is_lq(self):
        """An LQ operation, retired with commit_i.loads."""
        return self.kind in ("load", "lr", "amo")

    @property
    def is_sq(self):
        """An STB2 operation, committed with commit_i.stores."""
        return self.kind in ("store", "sc")

    @property
    def issues_as_store(self):
        return self.kind in ("store", "sc", "amo")

    def describe(self):
        kind = self.kind
        tag = "wrong-path " if self.wrong_path else ""
        return (
            f"{tag}{kind} #{self.seq} va={self.op.va:#x} size={self.op.size} "
            f"rob={self.rob_id} lq={self.lq_id:#x} sq={self.sq_id:#x}"
        )


def bank_of(va, banks):
    if banks == 4:
        return (va >> 6) & 3
    return (va >> 6) & 1


def home_port(va, variant):
    """The port of an access's bank, or the lower port of its pair in variant B."""
    if variant == "b":
        return 2 * ((va >> 6) & 1)
    return (va >> 6) & 3


def port_home(port, variant):
    """The bank a port serves, or the lower port of its pair in variant B."""
    return port & 2 if variant == "b" else port


class CoreModel(Component):
    """Dispatches a stream in order, issues out of order, commits in order.

    The stream is a list of (op, seq, block) entries: seq is the index of the
    op in the reference program, or None for a wrong-path op of block number
    block, which the core flushes after dispatching the block.
    """

    def __init__(self, env, stream, outcomes, config=None, scoreboard=None):
        super().__init__(env)
        self.config = config or CoreConfig()
        self.stream = list(stream)
        self.outcomes = outcomes
        self.scoreboard = scoreboard
        self.stream_pos = 0
        self.window = []
        self.dispatch_ptr = 0
        self.group = None
        self.ports = [None] * SLICES
        self.next_rob = 0
        self.next_lq = 0
        self.next_sq = 0
        self.next_amo = 0
        self.ids_known = True
        self.wrong_path_fetched = False
        self.pending_flushes = []
        self.flush_now = None
        self.flush_index = None
        self.commit_now = ([], [])
        self.commit_go = None
        self.retired = 0
        self.program_length = sum(1 for _, seq, _ in self.stream if seq is not None)
        self.issue_filter = None
        self.port_filter = None
        self.go_filter = None
        self.stats = {
            "dispatched": 0,
            "issued": 0,
            "loads_committed": 0,
            "stores_committed": 0,
            "redispatches": 0,
            "wrong_path_flushes": 0,
            "traps": 0,
            "mispredicts": 0,
            "commits_withdrawn": 0,
            "redispatch_skip_stb1": 0,
            "predictions": 0,
            "bank_predictions": 0,
            "bank_predictions_right": 0,
            "nfs_predictions": 0,
            "store_set_waits": 0,
            "store_set_held_cycles": 0,
            "atomics_committed": 0,
        }
        self.load_latencies = []
        self.issue_cycles = []
        self.trap_causes = []
        self.retired_stores = {}
        self.retired_loads = {}
        self.rob_history = {}
        self.check_latencies = []
        self.listeners = []
        self.enabled = True
        self.commit_filter = None
        self.predict_group = None
        self.offered = None
        self.issue_valid = 0

    # State queries
    def done(self):
        return self.retired == self.program_length

    def busy(self):
        return not self.done()

    def live(self):
        return [uop for uop in self.window if uop.state != PENDING]

    def find_rob(self, rob_id):
        for uop in self.window:
            if uop.state != PENDING and uop.rob_id == rob_id:
                return uop
        return None

    def find_load(self, lq_id):
        for uop in self.window:
            if uop.state != PENDING and uop.is_lq and uop.lq_id == lq_id:
                return uop
        return None

    def _owner_note(self, rob_id):
        owners = self.rob_history.get(rob_id, [])[-3:]
        notes = [f"from cycle {cycle} {uop.describe()} [{' '.join(str(e) for e in uop.history[-6:])}]" for cycle, uop in owners]
        return "; rob id given " + ", ".join(notes) if notes else ""

    def _find_seq(self, seq):
        for uop in self.window:
            if uop.seq == seq:
                return uop
        return self.retired_stores.get(seq) or self.retired_loads.get(seq)

    def index_of(self, uop):
        for index, each in enumerate(self.window):
            if each is uop:
                return index
        return None

    def prediction_summary(self):
        """Bank prediction accuracy and loads issued per cycle, as one line."""
        stats = self.stats
        issues = sorted(self.issue_cycles)
        span = issues[-1] - issues[0] + 1 if issues else 0
        rate = len(issues) / span if span else 0.0
        right = stats["bank_predictions_right"]
        total = stats["bank_predictions"]
        accuracy = f"{100.0 * right / total:.1f}% ({right} of {total})" if total else "no valid prediction"
        return (
            f"bank prediction accuracy {accuracy}, {stats['nfs_predictions']} NFS stores, "
            f"{stats['store_set_waits']} store-set waits, {len(issues)} loads issued in {span} cycles "
            f"({rate:.3f} loads per cycle)"
        )

    def set_banks(self, banks):
        """Issue on the ports of another bank map from now on.

        A µop already offered on a port stays there until it is accepted,
        because a valid/ready sender may not withdraw an offer.
        """
        self.config.banks = banks
        offered = {id(uop) for uop in self.ports if uop is not None}
        for uop in self.window[: self.dispatch_ptr]:
            if uop.state == DISPATCHED and not uop.any_port and id(uop) not in offered:
                if self.config.variant == "b":
                    uop.pair = uop.pair and banks == 4
                    uop.port = home_port(uop.op.va, "b")
                else:
                    uop.port = bank_of(uop.op.va, banks)
                uop.pred_bank = uop.port

    # Reset
    def reset(self):
        """Drop every µop in flight; the stream restarts at the oldest unretired op."""
        survivors = []
        for uop in self.window:
            if uop.wrong_path:
                continue
            self._clear(uop)
            survivors.append(uop)
        self.window = survivors
        self.dispatch_ptr = 0
        self.group = None
        self.predict_group = None
        self.offered = None
        self.ports = [None] * SLICES
        self.pending_flushes = []
        self.flush_now = None
        self.commit_now = ([], [])
        self.next_lq = 0
        self.next_sq = 0
        self.next_amo = 0

    def _clear(self, uop):
        uop.state = PENDING
        uop.issue_cycle = None
        uop.data = None
        uop.data_cycle = None
        uop.first_data_cycle = None
        uop.complete_cycle = None
        uop.exception = False
        uop.prediction = None
        uop.nfs = False
        uop.any_port = False
        uop.cycle4 = None
        uop.cycle4_data = None
        uop.value = None
        uop.head_cycle = None
        uop.go_cycle = None

    # Drive
    def drive(self):
        bus = self.bus
        if self.env.in_reset or not self.enabled:
            self._drive_idle_or_noise()
            return

        self._fill_window()
        self.flush_now = self._choose_flush()
        self.flush_index = None
        if self.flush_now is not None:
            self.flush_index = self.index_of(self.flush_now[0])
            target, _, _ = self.flush_now
            bus.set("flush_valid_i", 1)
            bus.set("flush_i", FLUSH.pack(lq_id=target.lq_id, sq_id=target.sq_id, amo_id=target.amo_id))
        else:
            bus.set("flush_valid_i", 0)

        self._drive_dispatch()
        self._drive_issue()
        self._drive_commit()
        bus.set("redispatch_ready_i", int(self.rng.random() < self.config.redispatch_ready))

    def _drive_idle_or_noise(self):
        """Drive random valids in reset, which the design must not accept."""
        bus = self.bus
        noise = self.env.in_reset
        bus.set("dispatch_valid_i", int(noise and self.rng.random() < 0.5))
        bus.set("dispatch_i", self.rng.getrandbits(DISPATCH_WIDTH * DISPATCH_SLOT.width) if noise else 0)
        bus.set("issue_valid_i", self.rng.getrandbits(SLICES) if noise else 0)
        bus.set("issue_i", 0)
        bus.set("flush_valid_i", 0)
        bus.set("flush_i", 0)
        bus.set("commit_i", 0)
        bus.set("redispatch_ready_i", int(noise))

    def _fill_window(self):
        while self.stream_pos < len(self.stream) and len(self.window) < self.config.window_limit:
            op, seq, block = self.stream[self.stream_pos]
            self.stream_pos += 1
            self.window.append(CoreUop(op=op, seq=seq, wrong_path=seq is None, block=block))
            if seq is None:
                self.wrong_path_fetched = True

    def _choose_flush(self):
        """Pick the oldest due flush; return (target, skip_stb1, kind)."""
        now = self.env.cycle
        due = [entry for entry in self.pending_flushes if entry[3] <= now]
        if not due:
            return None
        best = None
        best_index = None
        for entry in due:
            index = self.index_of(entry[0])
            if index is None or entry[0].state == PENDING:
                continue
            if best is None or index < best_index:
                best, best_index = entry, index
        self.pending_flushes = [e for e in self.pending_flushes if e is not best and self.index_of(e[0]) is not None]
        if best is None:
            return None
        return best[0], best[1], best[2]

    def _drive_dispatch(self):
        bus = self.bus
        if self.flush_now is not None:
            self.group = None
            bus.set("dispatch_valid_i", 0)
            return
        if self.group is None and self.dispatch_ptr < len(self.window) and self.rng.random() < self.config.dispatch_rate:
            size = self.rng.choice(self.config.group_sizes)
            self.group = self.window[self.dispatch_ptr : self.dispatch_ptr + size]
            live = {uop.rob_id for uop in self.window if uop.state != PENDING}
            for uop in self.group:
                while self.next_rob in live:
                    self.next_rob = (self.next_rob + 1) % 512
                self.rob_history.setdefault(self.next_rob, []).append((self.env.cycle, uop))
                uop.rob_id = self.next_rob
                self.next_rob = (self.next_rob + 1) % 512
        if self.group is None:
            bus.set("dispatch_valid_i", 0)
            return
        slots = []
        for uop in self.group:
            slots.append(
                DISPATCH_SLOT.pack(
                    valid=1,
                    op=OP_CODES[uop.kind],
                    aq=int(getattr(uop.op, "aq", False)),
                    rl=int(getattr(uop.op, "rl", False)),
                    amo_op=getattr(uop.op, "amo_op", 0) if uop.kind == "amo" else 0,
                    fence_pred=getattr(uop.op, "pred", 0) if uop.kind == "fence" else 0,
                    fence_succ=getattr(uop.op, "succ", 0) if uop.kind == "fence" else 0,
                    size=SIZE_CODE[uop.op.size],
                    is_unsigned=int(uop.op.is_unsigned),
                    rob_id=uop.rob_id,
                    pc=self._pc_of(uop),
                )
            )
        bus.set("dispatch_valid_i", 1)
        bus.set("dispatch_i", pack_array(slots, DISPATCH_SLOT.width))

    @staticmethod
    def _pc_of(uop):
        """The op's own PC where the stream gives one, else one PC a program position."""
        pc = getattr(uop.op, "pc", None)
        if pc is None:
            pc = 0x8000_0000 + 4 * (uop.seq if uop.seq is not None else 0x10000 + uop.block)
        return pc & MASK64

    def _issue_fields(self, uop, ports):
        """The issue word of each port that carries the µop."""
        va = uop.op.va
        offset = 0
        if self.config.offset_mode == "signed":
            offset = self.rng.randint(-2048, 2047)
        elif self.config.offset_mode == "unsigned":
            offset = self.rng.randint(0, 4095)
        base = (va - offset) & MASK64
        words = {}
        for port in ports:
            words[port] = ISSUE.pack(
                is_store=int(uop.issues_as_store),
                size=SIZE_CODE[uop.op.size],
                is_unsigned=int(uop.op.is_unsigned),
                lq_id=uop.lq_id,
                sq_id=uop.sq_id,
                base=base,
                offset=offset & 0xFFF,
                store_data=uop.op.data if uop.issues_as_store else 0,
                pred_bank=port if uop.pair else uop.pred_bank,
                skip_stb1=int(uop.skip_stb1 and uop.kind in ("load", "lr")),
                pair_issue=int(uop.pair),
                nfs=int(uop.nfs),
            )
        return words

    def _flushed_by_now(self, uop, index=None):
        if self.flush_now is None:
            return False
        if index is None:
            index = self.index_of(uop)
        return index >= self.flush_index

    def _drive_issue(self):
        bus = self.bus
        candidates = None
        valid = 0
        words = []
        for port in range(SLICES):
            uop = self.ports[port]
            if uop is None and self.rng.random() < self.config.issue_rate:
                if candidates is None:
                    candidates = self._issue_candidates()
                pair_free = self.config.pair_lone or port % 2 == 0 and port + 1 < SLICES and self.ports[port + 1] is None
                mine = [c for c in candidates if self._port_fits(c, port, pair_free)]
                if mine:
                    uop = self.rng.choice(mine)
                    candidates.remove(uop)
                    if uop.any_port or uop.either_bank:
                        uop.port = port
                    if uop.either_bank:
                        uop.pred_bank = port
                    held = [port, port + 1] if uop.pair and not self.config.pair_lone else [port]
                    for each in held:
                        self.ports[each] = uop
                    uop.issue_words = self._issue_fields(uop, held)
            if uop is not None:
                valid |= 1 << port
                words.append(uop.issue_words[port])
            else:
                words.append(0)
        self.issue_valid = valid
        bus.set("issue_valid_i", valid)
        bus.set("issue_i", pack_array(words, ISSUE.width))

    def _settle_pairs(self):
        """Offer a pair-issued store only in a cycle in which both of its ports are ready."""
        if self.env.in_reset or not self.enabled:
            return
        ready = self.bus.get("issue_ready_o")
        valid = self.issue_valid
        for port in range(0, SLICES, 2):
            uop = self.ports[port]
            if uop is None or not uop.pair or self.ports[port + 1] is not uop:
                continue
            if not ((ready >> port) & 1 and (ready >> (port + 1)) & 1):
                valid &= ~(3 << port)
        if valid != self.issue_valid:
            self.issue_valid = valid
            self.bus.set("issue_valid_i", valid)

    def _issue_candidates(self):
        on_port = {id(uop) for uop in self.ports if uop is not None}
        eligible = []
        sc_index = self._open_sc() if self.config.hold_behind_sc else None
        for index, uop in enumerate(self.window[: self.dispatch_ptr]):
            if uop.state != DISPATCHED or id(uop) in on_port or self._flushed_by_now(uop, index):
                continue
            if self.config.await_prediction and self.env.cycle - uop.dispatch_cycle < 2:
                continue
            if self._store_set_holds(uop):
                self.stats["store_set_held_cycles"] += 1
                continue
            if sc_index is not None and index > sc_index:
                break
            if self.issue_filter is not None and not self.issue_filter(self, uop):
                continue
            eligible.append(uop)
            if len(eligible) >= self.config.issue_window:
                break
        return eligible

    def _store_set_holds(self, uop):
        """Hold a load until the store that its prediction names has issued."""
        prediction = uop.prediction
        if not uop.is_load or prediction is None or not prediction.wait_valid:
            return False
        index = self.index_of(uop)
        for older in self.window[:index]:
            if older.op.is_store and older.state != PENDING and older.sq_id == prediction.wait_sq_id:
                return older.state == DISPATCHED
        return False

    def _open_sc(self):
        """Index of the oldest SC that has not completed, or None."""
        for index, uop in enumerate(self.window[: self.dispatch_ptr]):
            if uop.kind == "sc" and uop.state in (DISPATCHED, ISSUED):
                return index
        return None

    def _go_candidate(self, blocked):
        """The LR, SC, AMO or fence at the head that may have the go in this cycle."""
        if not self.window or self.dispatch_ptr == 0:
            return None
        uop = self.window[0]
        if not uop.needs_go or uop.wrong_path or uop.state not in (DISPATCHED, ISSUED) or id(uop) in blocked:
            return None
        if uop.head_cycle is None:
            uop.head_cycle = self.env.cycle + self.rng.randint(*self.config.go_delay)
        if self.env.cycle < uop.head_cycle:
            return None
        if self.go_filter is not None and not self.go_filter(self, uop):
            return None
        return uop

    def _drive_commit(self):
        loads = []
        stores = []
        fences = []
        go = None
        blocked = {id(entry[0]) for entry in self.pending_flushes}
        if self.flush_now is not None:
            blocked.add(id(self.flush_now[0]))
        if self.rng.random() < self.config.commit_rate:
            load_limit = self.rng.choice(self.config.load_commit_limits)
            store_limit = self.rng.choice(self.config.store_commit_limits)
            go = self._go_candidate(blocked)
            for index, uop in enumerate(self.window[: self.dispatch_ptr] if go is None else ()):
                if uop.wrong_path or uop.state != COMPLETED or id(uop) in blocked:
                    break
                if uop.is_fence:
                    if loads or stores:
                        break
                    fences.append(uop)
                    break
                if self.env.cycle - uop.complete_cycle <= self.config.commit_delay:
                    break
                if self.commit_filter is not None and not self.commit_filter(self, uop):
                    break
                if uop.exception:
                    self._trap(uop)
                    break
                if uop.is_lq:
                    if len(loads) == load_limit:
                        break
                    loads.append(uop)
                else:
                    if len(stores) == store_limit:
                        break
                    stores.append(uop)
                # An LR, SC or AMO leaves the ROB alone, because the next µop may need the go
                if uop.is_atomic:
                    break
        self.commit_now = (loads, stores + fences)
        self.commit_go = go
        if go is not None and go.go_cycle is None:
            go.go_cycle = self.env.cycle
            go.history.append(("go", self.env.cycle))

            # A successful SC sends its WRITE before it completes, so its bytes count as committed at the go
            if go.kind == "sc" and go.seq is not None and self.scoreboard is not None:
                expected = self.outcomes[go.seq]
                if not expected.faults and expected.value == 0:
                    self.scoreboard.store_committed(go, expected)
        word = COMMIT.pack(loads=len(loads), stores=len(stores), go=int(go is not None), go_rob_id=go.rob_id if go else 0)
        self.bus.set("commit_i", word)

    def settle(self):
        """Withdraw the loads of this cycle's commit while a redispatch request is up.

        Called once the outputs of this cycle have settled, because a request
        that rises in this cycle forbids load commits in this same cycle.
        """
        self._settle_pairs()
        loads, stores = self.commit_now
        if not loads or self.env.in_reset or not self.enabled or not self.bus.get("redispatch_valid_o"):
            return

        # Keep only the stores older than the first load, as commit is in program order
        first = min(self.index_of(uop) for uop in loads)
        kept = [uop for uop in stores if self.index_of(uop) < first]
        self.commit_now = ([], kept)
        go = self.commit_go
        real = [uop for uop in kept if uop.is_sq]
        word = COMMIT.pack(loads=0, stores=len(real), go=int(go is not None), go_rob_id=go.rob_id if go else 0)
        self.bus.set("commit_i", word)
        self.stats["commits_withdrawn"] += 1

    def _trap(self, uop):
        """Check the fault against the model and flush from the faulting µop."""
        if uop.seq is None:
            return
        expected = self.outcomes[uop.seq]
        if not expected.faults:
            self.env.error(f"{uop.describe()} completed with cause {uop.cause}, the model expects no fault")
        if uop.cause != expected.cause:
            self.env.error(f"{uop.describe()} cause {uop.cause}, the model expects {expected.cause}")
        if uop.tval not in expected.tvals:
            self.env.error(f"{uop.describe()} tval {uop.tval:#x}, the model expects one of {[hex(t) for t in expected.tvals]}")
        if not any(entry[0] is uop for entry in self.pending_flushes):
            self.trap_causes.append(uop.cause)
            self.pending_flushes.append((uop, False, "trap", self.env.cycle + 1))

    # Sample
    def sample(self):
        bus = self.bus
        if self.env.in_reset:
            return
        self._sample_predict()
        self._sample_dispatch()
        self._sample_issue()
        self._sample_load_data()
        self._sample_complete()
        self._sample_redispatch()
        self._apply_commit()
        if self.flush_now is not None:
            self._apply_flush(*self.flush_now)
            self.flush_now = None

    def _sample_predict(self):
        """Apply predict_o to the group accepted in the previous cycle."""
        group = self.predict_group
        self.predict_group = None
        if group is None:
            return
        words = unpack_array(self.bus.get("predict_o"), PREDICT_SLOT.width, DISPATCH_WIDTH)
        for slot, uop in enumerate(group):
            prediction = PREDICT_SLOT.unpack(words[slot])
            if not prediction.valid or uop.state == PENDING:
                continue
            self.stats["predictions"] += 1
            nfs_store = uop.op.is_store and prediction.nfs
            if not nfs_store:
                self.stats["bank_predictions"] += 1
                if prediction.bank == home_port(uop.op.va, self.config.variant):
                    self.stats["bank_predictions_right"] += 1
            if not self.config.use_predictions:
                continue
            uop.prediction = prediction
            uop.history.append(("predict", self.env.cycle, prediction.bank, prediction.nfs, prediction.wait_valid))
            if prediction.wait_valid and uop.is_load:
                self.stats["store_set_waits"] += 1
            if nfs_store:
                self.stats["nfs_predictions"] += 1
                uop.nfs = True
                uop.pair = False
                uop.any_port = uop.state == DISPATCHED
                uop.pred_bank = prediction.bank
                continue
            if not self.config.follow_bank_predictions:
                continue
            self._choose_port(uop, prediction.bank)

    def _sample_dispatch(self):
        bus = self.bus
        if not (bus.get("dispatch_valid_i") and bus.get("dispatch_ready_o")) or self.group is None:
            return
        words = unpack_array(bus.get("dispatch_rsp_o"), DISPATCH_IDS.width, DISPATCH_WIDTH)
        for slot, uop in enumerate(self.group):
            ids = DISPATCH_IDS.unpack(words[slot])
            uop.lq_id = ids.lq_id
            uop.sq_id = ids.sq_id
            uop.amo_id = ids.amo_id
            if self.config.check_ids:
                self._check_ids(uop)
            uop.state = DISPATCHED
            uop.dispatch_cycle = self.env.cycle
            uop.history.append(("dispatch", self.env.cycle))
            if uop.is_fence:
                # A fence is never issued and waits for the go at the head
                uop.state = ISSUED
                continue
            if self.config.variant == "b":
                bank = home_port(uop.op.va, self.config.variant)
            else:
                bank = bank_of(uop.op.va, self.config.banks)

            # An SC or AMO may take any port, and half of them do
            if uop.kind in ("sc", "amo") and self.rng.random() < 0.5:
                uop.any_port = True
            elif self.rng.random() < self.config.mispredict:
                if self.config.variant == "b":
                    bank = 2 - bank
                else:
                    bank = self.rng.choice([p for p in range(self.config.banks) if p != bank])
                self.stats["mispredicts"] += 1
            self._choose_port(uop, bank)
        self.dispatch_ptr += len(self.group)
        self.stats["dispatched"] += len(self.group)
        self.predict_group = self.group
        self.group = None
        self.env.progress()
        self._schedule_wrong_path()

    def _choose_port(self, uop, bank):
        """Issue on the port of the bank, or in variant B on the pair that holds it."""
        uop.either_bank = False
        if self.config.variant == "b":
            uop.pair = uop.kind == "store" and self.config.pair_issue and not uop.nfs and self.config.banks == 4
            uop.port = bank if uop.pair else bank + self.rng.randrange(2)
            uop.either_bank = not uop.pair and uop.kind in ("load", "lr")
        else:
            uop.port = bank
        if self.port_filter is not None:
            uop.port = self.port_filter(self, uop, uop.port)
            uop.either_bank = False
            if uop.pair:
                uop.port &= 2
        uop.pred_bank = uop.port

    def _port_fits(self, uop, port, pair_free):
        """Whether a free port may take the µop.

        In the full map of variant B a load goes to whichever port of its pair
        is free in this cycle, as the issue logic of a core fills both ports of
        a pair before it holds a load back.
        """
        if uop.any_port:
            return True
        if uop.either_bank and self.config.banks == 4:
            return port_home(port, "b") == port_home(uop.port, "b")
        return uop.port == port and (not uop.pair or pair_free)

    def _check_ids(self, uop):
        # Every LR, SC, AMO and fence takes the next atomics record id, and others carry it
        self.env.check(
            uop.amo_id == self.next_amo,
            f"{uop.describe()}: dispatch atomics id {uop.amo_id:#x}, expected {self.next_amo:#x}",
        )
        if uop.needs_go:
            self.next_amo = amo_inc(self.next_amo)
        if uop.is_fence:
            self.env.check(
                uop.sq_id == self.next_sq and uop.lq_id == self.next_lq,
                f"{uop.describe()}: dispatch ids lq {uop.lq_id:#x} sq {uop.sq_id:#x}, "
                f"expected boundaries lq {self.next_lq:#x} and sq {self.next_sq:#x}",
            )
        elif uop.is_sq:
            self.env.check(
                uop.sq_id == self.next_sq and uop.lq_id == self.next_lq,
                f"{uop.describe()}: dispatch ids lq {uop.lq_id:#x} sq {uop.sq_id:#x}, "
                f"expected lq boundary {self.next_lq:#x} and sq {self.next_sq:#x}",
            )
            self.next_sq = sq_inc(self.next_sq, self.config.sq_depth)
        else:
            self.env.check(
                uop.lq_id == self.next_lq and uop.sq_id == self.next_sq,
                f"{uop.describe()}: dispatch ids lq {uop.lq_id:#x} sq {uop.sq_id:#x}, "
                f"expected lq {self.next_lq:#x} and sq boundary {self.next_sq:#x}",
            )
            self.next_lq = lq_inc(self.next_lq, self.config.lq_depth)

    def _sample_issue(self):
        bus = self.bus
        fired = bus.get("issue_valid_i") & bus.get("issue_ready_o")
        for port in range(SLICES):
            uop = self.ports[port]
            if uop is None or not (fired >> port) & 1:
                continue
            if uop.pair and not self.config.pair_lone:
                if port % 2:
                    continue
                if not (fired >> (port + 1)) & 1:
                    self.env.error(f"{uop.describe()} accepted on port {port} without port {port + 1} of its pair")
                self.ports[port + 1] = None
            uop.state = ISSUED
            uop.issue_cycle = self.env.cycle
            uop.data = None
            uop.first_data_cycle = None
            uop.cycle4 = None
            uop.cycle4_data = None
            uop.issues.append((self.env.cycle, port, uop.skip_stb1 and uop.is_load))
            uop.history.append(("issue", self.env.cycle, port))
            self.ports[port] = None
            self.stats["issued"] += 1
            if uop.is_load:
                self.issue_cycles.append(self.env.cycle)
            for listener in self.listeners:
                listener("issue", uop, port)
            self.env.progress()

    def _sample_load_data(self):
        bus = self.bus
        valid = bus.get("load_data_valid_o")
        if not valid:
            return
        words = unpack_array(bus.get("load_data_o"), LOAD_DATA.width, SLICES)
        for slice_index in range(SLICES):
            if not (valid >> slice_index) & 1:
                continue
            data = LOAD_DATA.unpack(words[slice_index])
            if data.cancel:
                uop = self.find_load(data.lq_id)
                if uop is not None and uop.state == ISSUED and self._cycle4(uop, slice_index) and uop.cycle4 is None:
                    uop.cycle4 = "cancel"
                continue
            uop = self.find_load(data.lq_id)
            # Returns that name an LR or AMO carry no meaning
            if uop is not None and uop.is_atomic:
                continue
            if uop is None or uop.state not in (ISSUED, COMPLETED):
                state = "not dispatched" if uop is None else uop.state
                self.env.error(f"load data on slice {slice_index} for lq {data.lq_id:#x}, which is {state}")
            if uop.state == COMPLETED:
                self.env.error(f"load data on slice {slice_index} after completion of {uop.describe()}")
            uop.data = data.data
            uop.data_cycle = self.env.cycle
            if self._cycle4(uop, slice_index):
                uop.cycle4 = "data"
                uop.cycle4_data = data.data
            if uop.first_data_cycle is None:
                uop.first_data_cycle = self.env.cycle
            uop.history.append(("data", self.env.cycle, slice_index, data.data))
            for listener in self.listeners:
                listener("data", uop, slice_index)

    def _cycle4(self, uop, slice_index):
        return self.env.cycle == uop.issue_cycle + 4 and slice_index == uop.port

    def _sample_complete(self):
        word = self.bus.get("complete_o")
        if not word:
            return
        loads, others = unpack_complete(word)
        for kind, slots in (("load", loads), ("other", others)):
            for slot_index, slot in enumerate(slots):
                if not slot.valid:
                    continue
                uop = self.find_rob(slot.rob_id)
                if uop is None:
                    self.env.error(f"complete_o.{kind}[{slot_index}] for unknown rob id {slot.rob_id}")
                if kind == "load" and not uop.is_load or kind == "other" and uop.is_load:
                    self.env.error(f"complete_o.{kind}[{slot_index}] names {uop.describe()}{self._owner_note(slot.rob_id)}")
                if uop.needs_go and not slot.exception and uop.go_cycle is None:
                    self.env.error(f"{uop.describe()} completed without an exception before the go")
                if uop.state != ISSUED:
                    self.env.error(
                        f"complete_o.{kind}[{slot_index}] for {uop.describe()} in state {uop.state}{self._owner_note(slot.rob_id)}"
                    )
                uop.state = COMPLETED
                uop.complete_cycle = self.env.cycle
                uop.exception = bool(slot.exception)
                uop.cause = slot.cause
                uop.tval = slot.tval
                uop.value = slot.value
                uop.history.append(("complete", self.env.cycle, slot.exception, slot.cause))
                if not uop.is_load and not uop.is_atomic and slot.value and not slot.exception:
                    self.env.error(f"{uop.describe()} completed with value {slot.value:#x}, 0 expected")
                if uop.is_load and not uop.exception and uop.data is None:
                    self.env.error(f"{uop.describe()} completed without load data")
                if uop.is_load and not uop.exception:
                    self.check_latencies.append(self.env.cycle - uop.issue_cycle)
                    self.load_latencies.append(uop.first_data_cycle - uop.issue_cycle)
                for listener in self.listeners:
                    listener("complete", uop, slot_index)
                self.env.progress()

    def _sample_redispatch(self):
        bus = self.bus
        previous = self.offered
        self.offered = None
        if not bus.get("redispatch_valid_o"):
            return
        request = REDISPATCH.unpack(bus.get("redispatch_o"))
        uop = self.find_rob(request.rob_id)

        # Check a request left waiting: it may only move to an older load, and falls once its load is flushed
        if previous is not None and self.index_of(previous) is not None and previous.state != PENDING:
            if uop is None or self.index_of(uop) > self.index_of(previous):
                named = "an unknown rob id" if uop is None else uop.describe()
                self.env.error(f"redispatch request for {previous.describe()} replaced by one for {named}, which is not older")
        elif previous is not None and uop is None:
            self.env.error(f"redispatch request for rob id {request.rob_id} still presented after a flush removed {previous.describe()}")
        if not bus.get("redispatch_ready_i"):
            if uop is not None:
                uop.history.append(("redispatch_offered", self.env.cycle))
                self.offered = uop
            return

        if uop is None:
            self.env.error(f"redispatch for unknown rob id {request.rob_id}")
        self.env.check(
            uop.lq_id == request.lq_id and uop.sq_id == request.sq_id,
            f"redispatch ids lq {request.lq_id:#x} sq {request.sq_id:#x} do not match {uop.describe()}",
        )
        self.env.check(uop.kind in ("load", "lr", "amo"), f"redispatch names {uop.describe()}, which is not a load, LR or AMO")
        # An LR may be redispatched as a load before its go, an AMO only after it
        if uop.kind == "amo" and uop.go_cycle is None:
            self.env.error(f"redispatch names {uop.describe()} before its go")

        # A load issued with skip_stb1 never fails for forwarding again
        if request.skip_stb1 and uop.issues and uop.issues[-1][2] and uop.state != PENDING:
            self.env.soft_error(f"redispatch with skip_stb1 for {uop.describe()}, which was issued with skip_stb1 set")
        uop.history.append(("redispatch", self.env.cycle, request.skip_stb1))
        uop.redispatches += 1
        self.stats["redispatches"] += 1
        if request.skip_stb1:
            self.stats["redispatch_skip_stb1"] += 1
        low, high = self.config.flush_delay
        due = self.env.cycle + self.rng.randint(low, high)
        self.pending_flushes.append((uop, bool(request.skip_stb1), "redispatch", due))
        for listener in self.listeners:
            listener("redispatch", uop, request.skip_stb1)

    def _apply_commit(self):
        loads, stores = self.commit_now
        self.commit_now = ([], [])
        if not loads and not stores:
            return
        committed = {id(uop) for uop in loads + stores}
        for uop in loads:
            uop.commit_cycle = self.env.cycle
            expected = self.outcomes[uop.seq]
            if expected.faults and not expected.fault_optional:
                self.env.error(f"{uop.describe()} committed without the fault (cause {expected.cause}) the model expects")
            if uop.is_atomic:
                self._check_atomic(uop, expected)
                self.retired_loads[uop.seq] = uop
                self.stats["atomics_committed"] += 1
                for listener in self.listeners:
                    listener("commit", uop, 0)
                continue
            # Litmus loads have no single expected value and are judged by their test
            if uop.data is None or self.config.check_values and uop.data != expected.value:
                seen = "no data" if uop.data is None else f"{uop.data:#018x}"
                trace = " ".join(str(event) for event in uop.history[-8:])
                writers = sorted(expected.store_sources)
                older = ""
                if writers:
                    store = self._find_seq(writers[-1])
                    if store is not None:
                        older = f"; youngest older store {store.describe()} [{' '.join(str(e) for e in store.history[-8:])}]"
                self.env.error(
                    f"{uop.describe()} returned {seen}, the model expects {expected.value:#018x} [{trace}]{older}"
                )
            self.stats["loads_committed"] += 1
            self.retired_loads[uop.seq] = uop
            for listener in self.listeners:
                listener("commit", uop, 0)
        for uop in stores:
            if uop.is_fence:
                continue
            uop.commit_cycle = self.env.cycle
            expected = self.outcomes[uop.seq]
            if expected.faults:
                self.env.error(f"{uop.describe()} committed without the fault (cause {expected.cause}) the model expects")
            if uop.is_atomic:
                self._check_atomic(uop, expected)
                self.stats["atomics_committed"] += 1
            if self.scoreboard is not None and uop.kind != "sc":
                self.scoreboard.store_committed(uop, expected)
            self.retired_stores[uop.seq] = uop
            self.stats["stores_committed"] += 1
            for listener in self.listeners:
                listener("commit", uop, 0)
        # Commit takes the oldest µops, so drop them as a prefix when they are one
        count = len(committed)
        if all(id(uop) in committed for uop in self.window[:count]):
            self.window = self.window[count:]
        else:
            self.window = [uop for uop in self.window if id(uop) not in committed]
        self.dispatch_ptr -= len(committed)
        self.retired += len(committed)
        self.env.progress()

    def _check_atomic(self, uop, expected):
        """Compare the completion value of an LR, SC or AMO with the model."""
        if not self.config.check_values:
            return
        if uop.value != expected.value:
            trace = " ".join(str(event) for event in uop.history[-8:])
            what = {"sc": "SC result", "lr": "LR value", "amo": "AMO old value"}[uop.kind]
            self.env.error(f"{uop.describe()}: {what} {uop.value:#x}, the model expects {expected.value:#x} [{trace}]")

    def _apply_flush(self, target, skip_stb1, kind):
        index = self.index_of(target)
        if index is None:
            return
        for listener in self.listeners:
            listener("flush", target, kind)
        if kind == "redispatch":
            target.skip_stb1 = target.skip_stb1 or skip_stb1
        elif kind == "wrong_path":
            self.stats["wrong_path_flushes"] += 1
        kept = self.window[:index]
        for uop in self.window[index:]:
            if uop.wrong_path and uop.state != PENDING:
                continue
            if kind == "trap" and uop is target:
                self.retired += 1
                self.stats["traps"] += 1
                continue
            self._clear(uop)
            kept.append(uop)
        removed = {id(uop) for uop in self.window} - {id(uop) for uop in kept}
        self.window = kept
        self.dispatch_ptr = index
        self.ports = [None if uop is None or self.index_of(uop) is None or uop.state == PENDING else uop for uop in self.ports]
        self.pending_flushes = [
            entry for entry in self.pending_flushes if id(entry[0]) not in removed and entry[0].state != PENDING
        ]
        self.group = None
        self.next_lq = target.lq_id
        self.next_sq = target.sq_id
        self.next_amo = target.amo_id
        target.history.append(("flush", self.env.cycle, kind))
        self.env.progress()
        self._schedule_wrong_path()

    def _schedule_wrong_path(self):
        """Flush every dispatched wrong-path block once it is whole in the window."""
        if not self.wrong_path_fetched:
            return
        seen = set()
        for index, uop in enumerate(self.window):
            if not uop.wrong_path or uop.state == PENDING or uop.block in seen:
                continue
            seen.add(uop.block)
            if any(entry[0] is uop for entry in self.pending_flushes):
                continue
            rest = [u for u in self.window[index:] if u.wrong_path and u.block == uop.block]
            if all(u.state != PENDING for u in rest):
                low, high = self.config.wrong_path_flush_delay
                self.pending_flushes.append((uop, False, "wrong_path", self.env.cycle + self.rng.randint(low, high)))
