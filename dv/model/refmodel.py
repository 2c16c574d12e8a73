# Program-order reference model of one hart

from dataclasses import dataclass

from .memory import MASK64, Memory
from .sv48 import CAUSE_LOAD_ACCESS, CAUSE_STORE_ACCESS, PageTables, Xlate, translate

LOAD = "load"
STORE = "store"
LR = "lr"
SC = "sc"
AMO = "amo"
FENCE = "fence"
FENCE_TSO = "fence.tso"
KINDS = (LOAD, STORE, LR, SC, AMO, FENCE, FENCE_TSO)
SIZES = (1, 2, 4, 8)

# Atomic operations, numbered as amo_op_e
AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU = range(9)
AMO_NAMES = ("swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu")

# Fence set bits, as FENCE_W to FENCE_I of csl_pkg
FENCE_W = 1 << 0
FENCE_R = 1 << 1
FENCE_O = 1 << 2
FENCE_I = 1 << 3
FENCE_RW = FENCE_R | FENCE_W

CAUSE_LOAD_MISALIGNED = 4
CAUSE_STORE_MISALIGNED = 6
LINE_BYTES = 64


@dataclass
class MemOp:
    """One memory operation of the program, in program order.

    data is the store data, the SC data or the AMO operand. A fence has no
    address and carries its predecessor and successor sets. reservation_lost
    marks an SC before which the test makes another agent clear the
    reservation.
    """

    kind: str
    va: int
    size: int
    data: int = 0
    is_unsigned: bool = False
    amo_op: int = AMO_SWAP
    aq: bool = False
    rl: bool = False
    pred: int = 0
    succ: int = 0
    reservation_lost: bool = False

    def __post_init__(self):
        assert self.kind in KINDS
        assert self.size in SIZES
        self.va &= MASK64
        self.data &= (1 << (8 * self.size)) - 1

    @property
    def is_store(self):
        """The operation takes an STB2 entry (store or SC)."""
        return self.kind in (STORE, SC)

    @property
    def writes(self):
        """The operation is checked with store permissions."""
        return self.kind in (STORE, SC, AMO)

    @property
    def is_atomic(self):
        return self.kind in (LR, SC, AMO)

    @property
    def is_fence(self):
        return self.kind in (FENCE, FENCE_TSO)

    @property
    def misaligned(self):
        return self.is_atomic and self.va % self.size != 0


def amo_result(op, old, operand, size):
    """New memory value of an AMO of size bytes."""
    bits = 8 * size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    results = {
        AMO_SWAP: operand,
        AMO_ADD: (old + operand) & mask,
        AMO_XOR: old ^ operand,
        AMO_AND: old & operand,
        AMO_OR: old | operand,
        AMO_MIN: old if signed(old) < signed(operand) else operand,
        AMO_MAX: old if signed(old) > signed(operand) else operand,
        AMO_MINU: min(old, operand),
        AMO_MAXU: max(old, operand),
    }
    return results[op]


def fence(pred=FENCE_RW, succ=FENCE_RW):
    return MemOp(FENCE, 0, 8, pred=pred, succ=succ)


def fence_tso():
    return MemOp(FENCE_TSO, 0, 8, pred=FENCE_RW, succ=FENCE_RW)


@dataclass
class Outcome:
    """Expected result of one operation."""

    value: int = 0
    cause: int | None = None
    tvals: tuple = ()
    pas: tuple = ()
    sources: tuple = ()
    # A load of an error line whose bytes all come from older stores may
    # complete instead with value, when it took every byte from STB1
    fault_optional: bool = False

    @property
    def faults(self):
        return self.cause is not None

    @property
    def store_sources(self):
        return {source for source in self.sources if source is not None}

    @property
    def memory_bytes(self):
        return sum(1 for source in self.sources if source is None)


def extend(value, size, is_unsigned):
    """Sign- or zero-extend a little-endian value of size bytes to 64 bits."""
    bits = 8 * size
    value &= (1 << bits) - 1
    if not is_unsigned and bits < 64 and value >> (bits - 1):
        value |= MASK64 ^ ((1 << bits) - 1)
    return value


class ReferenceModel:
    """Runs a hart's loads and stores in program order.

    Each load returns the bytes of the youngest older store that overlaps it,
    and memory otherwise, which is sequential execution byte by byte. Remote
    agents may write only bytes that the hart never touches, so the final
    memory does not depend on their timing.
    """

    def __init__(self, memory=None, tables=None, xlate=None, error_lines=(), amo_error_lines=()):
        self.error_lines = set(error_lines)
        self.amo_error_lines = set(amo_error_lines)
        self.reservation = None
        self.memory = memory.copy() if memory is not None else Memory()
        self.tables = tables if tables is not None else PageTables()
        self.xlate = xlate if xlate is not None else Xlate()
        self.writer = {}
        self.plain_stores = set()
        self.hart_bytes = set()
        self.remote_bytes = set()
        self.outcomes = []

    def translate_access(self, op):
        """Return the physical address of every byte, or the fault.

        An access that crosses an aligned 8-byte granule is two parts, and
        the fault of the first faulting part is reported with the address of
        that part's first byte.
        """
        if op.misaligned:
            cause = CAUSE_LOAD_MISALIGNED if op.kind == LR else CAUSE_STORE_MISALIGNED
            return None, cause, (op.va,)
        pas = []
        granule_end = (op.va | 7) + 1
        for index in range(op.size):
            va = (op.va + index) & MASK64
            pa, cause = translate(self.tables, self.xlate, va, op.writes)
            if cause is not None:
                part_start = op.va if va < granule_end else granule_end & MASK64
                return None, cause, (part_start,)
            pas.append(pa)
        return pas, None, ()

    def error_line_fault(self, op, pas):
        """The start of the first part that reads an error line, or nothing."""
        granule_end = (op.va | 7) + 1
        for index, pa in enumerate(pas):
            if pa // 64 in self.error_lines:
                va = (op.va + index) & MASK64
                return (op.va if va < granule_end else granule_end & MASK64,)
        return ()

    def step(self, op):
        """Perform one operation and return its outcome."""
        if op.kind in (FENCE, FENCE_TSO):
            outcome = Outcome()
            self.outcomes.append(outcome)
            return outcome
        pas, cause, tvals = self.translate_access(op)
        if cause is None and op.kind in (LOAD, LR):
            tvals = self.error_line_fault(op, pas)
            if tvals:
                outcome = self._error_line_load(op, pas, tvals)
                self.outcomes.append(outcome)
                return outcome
        if cause is not None:
            outcome = Outcome(cause=cause, tvals=tvals)
            self.outcomes.append(outcome)
            return outcome
        if op.kind == AMO and pas[0] // LINE_BYTES in self.amo_error_lines:
            outcome = Outcome(cause=CAUSE_STORE_ACCESS, tvals=(op.va,))
            self.outcomes.append(outcome)
            return outcome

        self.hart_bytes.update(pas)
        sources = tuple(self.writer.get(pa) for pa in pas)
        if op.is_atomic:
            outcome = self._atomic(op, pas, sources)
        elif op.is_store:
            for index, pa in enumerate(pas):
                self.memory.write_byte(pa, op.data >> (8 * index))
                self.writer[pa] = len(self.outcomes)
            if op.kind == STORE:
                self.plain_stores.add(len(self.outcomes))
            outcome = Outcome(value=op.data, pas=tuple(pas), sources=sources)
        else:
            raw = 0
            for index, pa in enumerate(pas):
                raw |= self.memory.read_byte(pa) << (8 * index)
            value = extend(raw, op.size, op.is_unsigned)
            outcome = Outcome(value=value, pas=tuple(pas), sources=sources)
        self.outcomes.append(outcome)
        return outcome

    def _error_line_load(self, op, pas, tvals):
        """Fault a load of an error line, optionally when older stores wrote every byte.

        Such a load can take every byte from STB1, send no READ and complete
        with the stores' bytes, so either outcome is allowed. Only plain stores
        enter STB1, and a load with any other byte source always faults.
        """
        outcome = Outcome(cause=CAUSE_LOAD_ACCESS, tvals=tvals)
        sources = tuple(self.writer.get(pa) for pa in pas)
        if op.kind != LOAD or any(source not in self.plain_stores for source in sources):
            return outcome
        raw = 0
        for index, pa in enumerate(pas):
            raw |= self.memory.read_byte(pa) << (8 * index)
        outcome.value = extend(raw, op.size, op.is_unsigned)
        outcome.pas = tuple(pas)
        outcome.sources = sources
        outcome.fault_optional = True
        return outcome

    def _atomic(self, op, pas, sources):
        """LR, SC and AMO on one naturally aligned word; the reservation names a line."""
        line = pas[0] // LINE_BYTES
        raw = 0
        for index, pa in enumerate(pas):
            raw |= self.memory.read_byte(pa) << (8 * index)
        if op.kind == LR:
            self.reservation = line
            return Outcome(value=extend(raw, op.size, False), pas=tuple(pas), sources=sources)
        if op.kind == SC:
            success = self.reservation == line and not op.reservation_lost
            self.reservation = None
            if not success:
                return Outcome(value=1, pas=(), sources=())
            new = op.data
        else:
            new = amo_result(op.amo_op, raw, op.data, op.size)
        for index, pa in enumerate(pas):
            self.memory.write_byte(pa, new >> (8 * index))
            self.writer[pa] = len(self.outcomes)
        value = 0 if op.kind == SC else extend(raw, op.size, False)
        return Outcome(value=value, pas=tuple(pas), sources=sources)

    def run(self, ops):
        return [self.step(op) for op in ops]

    def remote_write(self, pa, value):
        """Apply another agent's byte write to the final memory."""
        if pa in self.hart_bytes:
            raise ValueError(f"remote write to hart byte {pa:#x}")
        self.remote_bytes.add(pa)
        self.memory.write_byte(pa, value)

    def check_remote_disjoint(self):
        clash = self.hart_bytes & self.remote_bytes
        if clash:
            raise ValueError(f"hart and remote agent share bytes {sorted(clash)[:4]}")

    def compare_memory(self, actual, limit=16):
        """List the bytes where actual memory differs from the final memory."""
        mismatches = []
        addresses = self.memory.touched() | actual.touched()
        for pa in sorted(addresses):
            expected = self.memory.read_byte(pa)
            seen = actual.read_byte(pa)
            if expected != seen:
                mismatches.append((pa, expected, seen))
                if len(mismatches) >= limit:
                    break
        return mismatches
