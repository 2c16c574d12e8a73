# Stream generators

from ..model.refmodel import LOAD, STORE, MemOp

DATA_BASE = 0x8000_0000
LINE = 64
PAGE = 4096


def line_pool(rng, count, base=DATA_BASE, span_pages=16):
    """Pick count distinct line addresses within span_pages pages of base."""
    lines = set()
    while len(lines) < count:
        lines.add(base + LINE * rng.randrange(span_pages * PAGE // LINE))
    return sorted(lines)


def random_op(rng, lines, store_fraction=0.4, sizes=(1, 2, 4, 8), misaligned=0.2, limit=LINE):
    """One access inside the first limit bytes of a line from the pool."""
    line = rng.choice(lines)
    size = rng.choice(sizes)
    if rng.random() < misaligned:
        offset = rng.randrange(0, limit - size + 1) if limit < LINE else rng.randrange(0, LINE)
    else:
        offset = size * rng.randrange(0, limit // size)
    va = line + offset
    if rng.random() < store_fraction:
        return MemOp(STORE, va, size, rng.getrandbits(8 * size))
    return MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5)


def random_ops(rng, count, lines, **options):
    return [random_op(rng, lines, **options) for _ in range(count)]


def crossing_ops(rng, count, base=DATA_BASE):
    """Accesses that cross a granule, a line or a page."""
    ops = []
    for index in range(count):
        kind = index % 3
        size = rng.choice((2, 4, 8))
        if kind == 0:
            granule = base + 8 * rng.randrange(512)
            va = granule + 8 - rng.randrange(1, size)
        elif kind == 1:
            line = base + LINE * rng.randrange(64)
            va = line + LINE - rng.randrange(1, size)
        else:
            page = base + PAGE * rng.randrange(1, 8)
            va = page - rng.randrange(1, size)
        if rng.random() < 0.5:
            ops.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        else:
            ops.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
    return ops


def plain_stream(ops):
    """Stream entries (op, seq, block) with no wrong path."""
    return [(op, seq, None) for seq, op in enumerate(ops)]


def with_wrong_path(rng, ops, rate, lines, block_length=(1, 6)):
    """Insert blocks of wrong-path µops after random ops."""
    stream = []
    block = 0
    for seq, op in enumerate(ops):
        stream.append((op, seq, None))
        if rng.random() < rate:
            for _ in range(rng.randint(*block_length)):
                stream.append((random_op(rng, lines), None, block))
            block += 1
    return stream


def conflict_free_loads(count, lines_per_bank=8, base=DATA_BASE):
    """Loads that rotate over the four banks, within a few lines each."""
    ops = []
    for index in range(count):
        bank = index % 4
        line = (index // 4) % lines_per_bank
        va = base + LINE * (4 * line + bank) + 8 * ((index // 32) % 8)
        ops.append(MemOp(LOAD, va, 8))
    return ops
