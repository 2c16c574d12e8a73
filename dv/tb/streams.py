# Stream generators

import math
import os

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


# CI runs the random streams at a fraction of their length, and make regress
# (CSL_LENGTH=regress) at their full length
LENGTH = os.environ.get("CSL_LENGTH", "ci")
CI_FRACTION = float(os.environ.get("CSL_CI_FRACTION", "0.3"))


def scaled(count):
    """The length of a random stream in this run."""
    return count if LENGTH == "regress" else max(1, math.ceil(count * CI_FRACTION))


def random_ops(rng, count, lines, full_length=False, **options):
    """count random accesses, scaled for CI unless a measured figure needs them all."""
    return [random_op(rng, lines, **options) for _ in range(count if full_length else scaled(count))]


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


def _granule_store(rng, granule, taken=()):
    """A store inside one granule that avoids the bytes in taken."""
    for _ in range(16):
        size = rng.choice((1, 2, 4, 8))
        offset = rng.randrange(0, 9 - size)
        if rng.random() < 0.6:
            offset -= offset % size
        span = set(range(offset, offset + size))
        if not span & set(taken):
            return MemOp(STORE, granule + offset, size, rng.getrandbits(8 * size)), span
    return None, set()


def forwarding_stream(rng, count, lines, store_fraction=0.3, reuse=0.75, reach=24, quiet=48, bank_cap=12, bank_window=64):
    """Granule-contained loads and stores in which most loads read a store of the last reach ops.

    A new store goes to a granule that no op touched in the last quiet ops, so
    a younger store rarely meets a load that is still waiting. At most
    bank_cap stores go to one bank in any bank_window consecutive ops.
    """
    ops = []
    granules = [line + 8 * index for line in lines for index in range(8)]
    last_touch = {}
    recent_stores = []
    bank_history = []
    while len(ops) < count:
        index = len(ops)
        if rng.random() < store_fraction:
            recent_banks = [bank for position, bank in bank_history if position > index - bank_window]
            for _ in range(32):
                granule = rng.choice(granules)
                bank = (granule >> 6) & 3
                if index - last_touch.get(granule, -quiet) < quiet or recent_banks.count(bank) >= bank_cap:
                    continue
                first, span = _granule_store(rng, granule)
                group = [first]
                if rng.random() < 0.35 and recent_banks.count(bank) + 1 < bank_cap:
                    second, _ = _granule_store(rng, granule, span)
                    if second is not None:
                        group.append(second)
                for store in group:
                    last_touch[granule] = len(ops)
                    recent_stores.append((len(ops), granule))
                    bank_history.append((len(ops), bank))
                    ops.append(store)
                break
            continue
        candidates = [(position, granule) for position, granule in recent_stores if position >= index - reach]
        recent_stores = candidates
        if candidates and rng.random() < reuse:
            position, granule = rng.choice(candidates)
            store = ops[position]
            shape = rng.random()
            if shape < 0.4:
                va, size = store.va, store.size
            elif shape < 0.7:
                size = rng.choice([s for s in (1, 2, 4, 8) if s <= store.size])
                va = store.va + rng.randrange(store.size - size + 1)
            else:
                size = rng.choice([s for s in (2, 4, 8) if s >= store.size] or [8])
                low = max(granule, store.va + store.size - size)
                high = min(store.va, granule + 8 - size)
                va = rng.randint(low, high)
            last_touch[granule] = index
            ops.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
            continue
        granule = rng.choice(granules)
        size = rng.choice((1, 2, 4, 8))
        ops.append(MemOp(LOAD, granule + size * rng.randrange(8 // size), size, is_unsigned=rng.random() < 0.5))
    return ops[:count]


def loop_stream(rng, iterations, base, loop_pc=0x8000_2000):
    """A loop body of six memory instructions with fixed PCs over four arrays.

    Each iteration loads A[i] and B[i], stores C[i], loads C[i - 1] back,
    loads a random element of D and stores E[i]. A, B, C and E advance by 8
    bytes an iteration, so their banks change every 8 iterations, while D's
    bank is random.
    """
    arrays = [base + index * 0x4000 + index * 64 for index in range(5)]
    body = []
    for i in range(iterations):
        element = 8 * i
        body.append(MemOp(LOAD, arrays[0] + element, 8))
        body.append(MemOp(LOAD, arrays[1] + element, 8))
        body.append(MemOp(STORE, arrays[2] + element, 8, rng.getrandbits(64)))
        body.append(MemOp(LOAD, arrays[2] + max(element - 8, 0), 8))
        body.append(MemOp(LOAD, arrays[3] + 8 * rng.randrange(512), 8))
        body.append(MemOp(STORE, arrays[4] + element, 8, rng.getrandbits(64)))
        for slot, op in enumerate(body[-6:]):
            op.pc = loop_pc + 4 * slot
    return body


def split_pairs(rng, count, base=DATA_BASE):
    """Split stores each read back by loads across a granule, a line (and bank) or a page.

    No two pairs touch one granule, so every load reads only its own store and the cache.
    """
    ops = []
    taken = set()
    for index in range(count):
        kind = index % 3
        while True:
            size = rng.choice((2, 4, 8))
            if kind == 0:
                granule = rng.choice([g for g in range(8, 512) if g % 8 != 7])
                va = base + 8 * granule + 8 - rng.randrange(1, size)
            elif kind == 1:
                va = base + LINE * rng.randrange(1, 256) - rng.randrange(1, size)
            else:
                va = base + PAGE * rng.randrange(1, 64) - rng.randrange(1, size)
            wide = (va - 8) & ~7 if kind == 2 else va & ~7
            granules = {va >> 3, (va + size - 1) >> 3, wide >> 3}
            if not granules & taken:
                break
        taken |= granules
        ops.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        ops.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
        first = rng.randrange(va, va + size)
        ops.append(MemOp(LOAD, first, 1, is_unsigned=True))
        ops.append(MemOp(LOAD, wide, 8))
    return ops
