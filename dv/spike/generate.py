# Generated streams with heavy reuse of a few lines

import random
from dataclasses import dataclass

from ..model.refmodel import LOAD, STORE, MemOp

LINE = 64
PAGE = 4096
BASE = 0x8004_0000
REUSE_LIMIT = 24

SEEDS = (11, 12, 13)


@dataclass
class GeneratorConfig:
    count: int = 1500
    lines: int = 6
    store_fraction: float = 0.4
    reuse_fraction: float = 0.6
    misaligned: float = 0.3
    page_crossing: float = 0.03
    sizes: tuple = (1, 2, 4, 8)


def hot_lines(rng, count):
    """A line pair across a page boundary, then lines spread over the banks of two pages."""
    lines = [BASE + PAGE - LINE, BASE + PAGE]
    while len(lines) < count:
        line = BASE + LINE * rng.randrange(2 * PAGE // LINE)
        if line not in lines:
            lines.append(line)
    return lines


def random_address(rng, lines, size, misaligned, page_crossing):
    if size > 1 and rng.random() < page_crossing:
        return BASE + PAGE - rng.randrange(1, size)
    line = rng.choice(lines)
    if rng.random() < misaligned:
        return line + rng.randrange(LINE)
    return line + size * rng.randrange(LINE // size)


def overlapping_address(rng, store, size):
    """An address whose access of size bytes shares at least one byte with store."""
    low = store.va - size + 1
    high = store.va + store.size - 1
    return rng.randint(low, high)


def reuse_stream(seed, config=None):
    """Loads and stores over a few hot lines, most loads reading a store of the last 24 operations."""
    config = config or GeneratorConfig()
    rng = random.Random(seed)
    lines = hot_lines(rng, config.lines)
    ops = []
    for index in range(config.count):
        size = rng.choice(config.sizes)
        if rng.random() < config.store_fraction:
            va = random_address(rng, lines, size, config.misaligned, config.page_crossing)
            ops.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
            continue
        recent = [op for op in ops[-REUSE_LIMIT:] if op.is_store]
        if recent and rng.random() < config.reuse_fraction:
            store = rng.choice(recent)
            if rng.random() < 0.5:
                va, size = store.va, store.size
            else:
                va = overlapping_address(rng, store, size)
        else:
            va = random_address(rng, lines, size, config.misaligned, config.page_crossing)
        ops.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
    return ops


def reuse_distances(ops):
    """For each load, the distance in operations to the youngest older store it overlaps, or None."""
    distances = []
    for index, op in enumerate(ops):
        if op.is_store:
            continue
        found = None
        for back in range(1, index + 1):
            older = ops[index - back]
            if older.is_store and older.va < op.va + op.size and op.va < older.va + older.size:
                found = back
                break
        distances.append(found)
    return distances


def crossings(ops):
    """Counts of accesses that cross a granule, a line and a page."""
    counts = {"granule": 0, "line": 0, "page": 0}
    for op in ops:
        last = op.va + op.size - 1
        for name, span in (("granule", 8), ("line", LINE), ("page", PAGE)):
            if op.va // span != last // span:
                counts[name] += 1
    return counts
