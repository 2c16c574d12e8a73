# Program-order reference model of one hart

from dataclasses import dataclass

from .memory import MASK64, Memory
from .sv48 import CAUSE_LOAD_ACCESS, PageTables, Xlate, translate

LOAD = "load"
STORE = "store"
SIZES = (1, 2, 4, 8)


@dataclass
class MemOp:
    """One load or store of the program, in program order."""

    kind: str
    va: int
    size: int
    data: int = 0
    is_unsigned: bool = False

    def __post_init__(self):
        assert self.kind in (LOAD, STORE)
        assert self.size in SIZES
        self.va &= MASK64
        self.data &= (1 << (8 * self.size)) - 1

    @property
    def is_store(self):
        return self.kind == STORE


@dataclass
class Outcome:
    """Expected result of one operation."""

    value: int = 0
    cause: int | None = None
    tvals: tuple = ()
    pas: tuple = ()
    sources: tuple = ()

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

    def __init__(self, memory=None, tables=None, xlate=None, error_lines=()):
        self.error_lines = set(error_lines)
        self.memory = memory.copy() if memory is not None else Memory()
        self.tables = tables if tables is not None else PageTables()
        self.xlate = xlate if xlate is not None else Xlate()
        self.writer = {}
        self.hart_bytes = set()
        self.remote_bytes = set()
        self.outcomes = []

    def translate_access(self, op):
        """Return the physical address of every byte, or the fault.

        An access that crosses an aligned 8-byte granule is two parts, and
        the fault of the first faulting part is reported with the address of
        that part's first byte.
        """
        pas = []
        granule_end = (op.va | 7) + 1
        for index in range(op.size):
            va = (op.va + index) & MASK64
            pa, cause = translate(self.tables, self.xlate, va, op.is_store)
            if cause is not None:
                part_start = op.va if va < granule_end else granule_end & MASK64
                return None, cause, (part_start,)
            pas.append(pa)
        if not op.is_store:
            for index, pa in enumerate(pas):
                if pa // 64 in self.error_lines:
                    va = (op.va + index) & MASK64
                    part_start = op.va if va < granule_end else granule_end & MASK64
                    return None, CAUSE_LOAD_ACCESS, (part_start,)
        return pas, None, ()

    def step(self, op):
        """Perform one operation and return its outcome."""
        pas, cause, tvals = self.translate_access(op)
        if cause is not None:
            outcome = Outcome(cause=cause, tvals=tvals)
            self.outcomes.append(outcome)
            return outcome

        self.hart_bytes.update(pas)
        sources = tuple(self.writer.get(pa) for pa in pas)
        if op.is_store:
            for index, pa in enumerate(pas):
                self.memory.write_byte(pa, op.data >> (8 * index))
                self.writer[pa] = len(self.outcomes)
            outcome = Outcome(value=op.data, pas=tuple(pas), sources=sources)
        else:
            raw = 0
            for index, pa in enumerate(pas):
                raw |= self.memory.read_byte(pa) << (8 * index)
            value = extend(raw, op.size, op.is_unsigned)
            outcome = Outcome(value=value, pas=tuple(pas), sources=sources)
        self.outcomes.append(outcome)
        return outcome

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
