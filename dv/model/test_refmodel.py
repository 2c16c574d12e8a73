# Reference model checks

import random

import pytest

from dv.model.memory import Memory, background_byte
from dv.model.refmodel import (
    AMO,
    AMO_ADD,
    AMO_AND,
    AMO_MAX,
    AMO_MAXU,
    AMO_MIN,
    AMO_MINU,
    AMO_OR,
    AMO_SWAP,
    AMO_XOR,
    LOAD,
    LR,
    SC,
    STORE,
    MemOp,
    ReferenceModel,
    extend,
    fence,
)
from dv.model.sv48 import (
    CAUSE_LOAD_ACCESS,
    CAUSE_LOAD_PAGE,
    CAUSE_STORE_ACCESS,
    CAUSE_STORE_PAGE,
    PAGE_1G,
    PAGE_2M,
    PRIV_M,
    PRIV_S,
    PRIV_U,
    PTE_A,
    PTE_D,
    PTE_G,
    PTE_R,
    PTE_U,
    PTE_W,
    PTE_X,
    PageTables,
    Xlate,
    translate,
)

BASE = 0x8000_0000


def test_background_is_stable_and_varied():
    values = {background_byte(BASE + i) for i in range(256)}
    assert len(values) > 100
    assert background_byte(BASE + 5) == background_byte(BASE + 5)
    assert Memory(3).read_byte(BASE) != Memory(4).read_byte(BASE) or Memory(3).read_byte(BASE + 1) != Memory(4).read_byte(BASE + 1)


def test_extend():
    assert extend(0x80, 1, False) == 0xFFFF_FFFF_FFFF_FF80
    assert extend(0x80, 1, True) == 0x80
    assert extend(0x7FFF, 2, False) == 0x7FFF
    assert extend(0x8000_0000, 4, False) == 0xFFFF_FFFF_8000_0000
    assert extend(0x8000_0000_0000_0000, 8, False) == 0x8000_0000_0000_0000


def test_load_after_store_same_bytes():
    model = ReferenceModel()
    model.step(MemOp(STORE, BASE, 8, 0x1122_3344_5566_7788))
    assert model.step(MemOp(LOAD, BASE, 8)).value == 0x1122_3344_5566_7788
    assert model.step(MemOp(LOAD, BASE + 2, 2, is_unsigned=True)).value == 0x5566


def test_load_from_two_stores_and_memory():
    memory = Memory(7)
    model = ReferenceModel(memory)
    model.step(MemOp(STORE, BASE + 0, 2, 0xAAAA))
    model.step(MemOp(STORE, BASE + 4, 1, 0xBB))
    model.step(MemOp(STORE, BASE + 1, 1, 0xCC))
    outcome = model.step(MemOp(LOAD, BASE, 8, is_unsigned=True))
    expected = bytearray(memory.read(BASE, 8).to_bytes(8, "little"))
    expected[0] = 0xAA
    expected[1] = 0xCC
    expected[4] = 0xBB
    assert outcome.value == int.from_bytes(expected, "little")
    assert outcome.store_sources == {0, 1, 2}
    assert outcome.memory_bytes == 5


def test_younger_store_not_seen():
    memory = Memory(1)
    model = ReferenceModel(memory)
    before = model.step(MemOp(LOAD, BASE, 4, is_unsigned=True)).value
    model.step(MemOp(STORE, BASE, 4, 0xDEADBEEF))
    assert before == memory.read(BASE, 4)


def test_misaligned_and_line_crossing_against_byte_model():
    rng = random.Random(5)
    memory = Memory(2)
    model = ReferenceModel(memory)
    shadow = {}
    for _ in range(2000):
        size = rng.choice((1, 2, 4, 8))
        va = BASE + rng.randrange(0, 200)
        if rng.random() < 0.5:
            data = rng.getrandbits(8 * size)
            model.step(MemOp(STORE, va, size, data))
            for i in range(size):
                shadow[va + i] = (data >> (8 * i)) & 0xFF
        else:
            outcome = model.step(MemOp(LOAD, va, size, is_unsigned=True))
            raw = sum(shadow.get(va + i, memory.read_byte(va + i)) << (8 * i) for i in range(size))
            assert outcome.value == raw
    final = Memory(2)
    for pa, value in shadow.items():
        final.write_byte(pa, value)
    assert model.compare_memory(final) == []


def test_compare_memory_finds_difference():
    model = ReferenceModel(Memory(0))
    model.step(MemOp(STORE, BASE, 1, 0x5A))
    actual = Memory(0)
    actual.write_byte(BASE, 0x5B)
    assert model.compare_memory(actual) == [(BASE, 0x5A, 0x5B)]


def test_bare_mode_access_fault():
    model = ReferenceModel()
    outcome = model.step(MemOp(LOAD, 1 << 56, 4))
    assert outcome.cause == CAUSE_LOAD_ACCESS
    assert outcome.tvals == (1 << 56,)


@pytest.mark.parametrize("xlate", [Xlate(sv48=False, priv=PRIV_S), Xlate(sv48=True, asid=1, priv=PRIV_M)])
def test_translation_off_reaches_every_pa_below_2_56(xlate):
    model = ReferenceModel(tables=PageTables(), xlate=xlate)
    outcome = model.step(MemOp(LOAD, 0x0000_8000_0012_3470, 8))
    assert outcome.cause is None
    assert outcome.pas == tuple(range(0x8000_0012_3470, 0x8000_0012_3478))
    assert model.step(MemOp(STORE, (1 << 47) - 4, 8, 0x1122_3344_5566_7788)).cause is None
    assert model.step(MemOp(LOAD, (1 << 47) - 4, 8, is_unsigned=True)).value == 0x1122_3344_5566_7788
    assert model.memory.read(1 << 47, 4) == 0x1122_3344
    outcome = model.step(MemOp(STORE, 0xFFFF_FFFF_FFFF_F008, 4, 1))
    assert (outcome.cause, outcome.tvals) == (CAUSE_STORE_ACCESS, (0xFFFF_FFFF_FFFF_F008,))


def test_sv48_non_canonical_page_fault():
    tables = PageTables()
    tables.map(1, (1 << 47) - 0x1000, 0x8000_1000)
    model = ReferenceModel(tables=tables, xlate=Xlate(sv48=True, asid=1, priv=PRIV_S))
    for va in (0x0000_8000_0012_3470, 0xFFFF_0000_0000_1000, 0x0100_0000_0000_0040):
        assert model.step(MemOp(LOAD, va, 8)).cause == CAUSE_LOAD_PAGE
        assert model.step(MemOp(STORE, va, 8, 1)).cause == CAUSE_STORE_PAGE
    outcome = model.step(MemOp(LOAD, (1 << 47) - 4, 8))
    assert (outcome.cause, outcome.tvals) == (CAUSE_LOAD_PAGE, (1 << 47,))


def page_tables():
    tables = PageTables()
    tables.map(1, 0x0000_1000, 0x8000_5000)
    tables.map(1, 0x0000_2000, 0x8000_3000, flags=PTE_R | PTE_A)
    tables.map(1, 0x0020_0000, 0x8040_0000, PAGE_2M)
    tables.map(1, 0x4000_0000, 0x1_0000_0000, PAGE_1G)
    tables.map(2, 0x0000_1000, 0x8000_9000)
    tables.map(1, 0x0000_3000, 0x8000_7000, flags=PTE_R | PTE_W | PTE_A | PTE_D | PTE_U)
    tables.map(1, 0x0000_4000, 0x8000_8000, flags=PTE_X | PTE_A)
    return tables


def test_sv48_page_sizes_and_asids():
    tables = page_tables()
    s_mode = Xlate(sv48=True, asid=1, priv=PRIV_S)
    assert translate(tables, s_mode, 0x1234, False) == (0x8000_5234, None)
    assert translate(tables, s_mode, 0x0021_2345, False) == (0x8041_2345, None)
    assert translate(tables, s_mode, 0x4123_4567, True) == (0x1_0123_4567, None)
    other = Xlate(sv48=True, asid=2, priv=PRIV_S)
    assert translate(tables, other, 0x1234, False) == (0x8000_9234, None)
    assert translate(tables, other, 0x0021_2345, False) == (None, CAUSE_LOAD_PAGE)


def test_sv48_walk_result():
    tables = page_tables()
    leaf = tables.walk(0x0020_0000 >> 12, 1)
    assert leaf.page_size == PAGE_2M and not leaf.page_fault
    assert leaf.ppn == 0x8040_0000 >> 12
    assert tables.walk(0x4000_0000 >> 12, 1).page_size == PAGE_1G
    assert tables.walk(0x9999, 1).page_fault


def test_sv48_permissions():
    tables = page_tables()
    s_mode = Xlate(sv48=True, asid=1, priv=PRIV_S)
    assert translate(tables, s_mode, 0x2000, True) == (None, CAUSE_STORE_PAGE)
    assert translate(tables, s_mode, 0x2000, False)[1] is None
    assert translate(tables, s_mode, 0x3000, False) == (None, CAUSE_LOAD_PAGE)
    with_sum = Xlate(sv48=True, asid=1, priv=PRIV_S, sum=True)
    assert translate(tables, with_sum, 0x3000, False)[1] is None
    user = Xlate(sv48=True, asid=1, priv=PRIV_U)
    assert translate(tables, user, 0x3000, True)[1] is None
    assert translate(tables, user, 0x1000, False) == (None, CAUSE_LOAD_PAGE)
    assert translate(tables, s_mode, 0x4000, False) == (None, CAUSE_LOAD_PAGE)
    with_mxr = Xlate(sv48=True, asid=1, priv=PRIV_S, mxr=True)
    assert translate(tables, with_mxr, 0x4000, False)[1] is None
    assert translate(tables, s_mode, 0x0000_8000_0000_0000, False) == (None, CAUSE_LOAD_PAGE)
    assert translate(tables, s_mode, 0xFFFF_8000_0000_0000, False) == (None, CAUSE_LOAD_PAGE)


def test_sv48_global_mapping_reaches_every_asid():
    tables = PageTables()
    tables.map(1, 0x5000, 0x8000_1000)
    tables.map(0, 0x6000, 0x8000_2000, flags=PTE_R | PTE_W | PTE_A | PTE_D | PTE_G)
    tables.map(3, 0x7000, 0x8000_3000)
    for asid in (1, 3, 9):
        assert translate(tables, Xlate(sv48=True, asid=asid, priv=PRIV_S), 0x6008, False) == (0x8000_2008, None)
        assert tables.walk(0x6, asid).flag(PTE_G)


def test_sv48_injected_faults():
    tables = page_tables()
    tables.poison(1, 0x0000_1000, 1)
    s_mode = Xlate(sv48=True, asid=1, priv=PRIV_S)
    assert translate(tables, s_mode, 0x1000, False) == (None, CAUSE_LOAD_ACCESS)
    tables.set_raw(1, 0x0020_0000, 1, ((0x8040_1000 >> 12) << 10) | PTE_R | PTE_A | 1)
    assert tables.walk(0x0020_0000 >> 12, 1).page_fault


def test_split_access_fault_reports_faulting_part():
    tables = PageTables()
    tables.map(1, 0x1000, 0x8000_1000)
    model = ReferenceModel(tables=tables, xlate=Xlate(sv48=True, asid=1, priv=PRIV_S))
    outcome = model.step(MemOp(LOAD, 0x1FFD, 8))
    assert outcome.cause == CAUSE_LOAD_PAGE
    assert outcome.tvals == (0x2000,)
    outcome = model.step(MemOp(STORE, 0xFFE, 4, 1))
    assert outcome.cause == CAUSE_STORE_PAGE
    assert outcome.tvals == (0xFFE,)
    assert model.step(MemOp(LOAD, 0x1FF8, 8)).cause is None


def test_faulting_store_changes_nothing():
    tables = PageTables()
    tables.map(1, 0x1000, 0x8000_1000, flags=PTE_R | PTE_A)
    memory = Memory(9)
    model = ReferenceModel(memory, tables, Xlate(sv48=True, asid=1, priv=PRIV_S))
    assert model.step(MemOp(STORE, 0x1000, 8, 0x55)).faults
    assert model.step(MemOp(LOAD, 0x1000, 8, is_unsigned=True)).value == memory.read(0x8000_1000, 8)


def test_remote_bytes_must_be_disjoint():
    model = ReferenceModel()
    model.step(MemOp(STORE, BASE, 4, 1))
    model.remote_write(BASE + 8, 3)
    with pytest.raises(ValueError):
        model.remote_write(BASE + 2, 3)


def test_fill_error_line_faults_loads_only():
    model = ReferenceModel(error_lines={BASE // 64 + 1})
    assert model.step(MemOp(STORE, BASE + 64, 8, 5)).cause is None
    outcome = model.step(MemOp(LOAD, BASE + 60, 8))
    assert outcome.cause == CAUSE_LOAD_ACCESS and outcome.tvals == (BASE + 64,)
    assert model.step(MemOp(LOAD, BASE, 8)).cause is None


def test_fill_error_fault_optional_behind_stores():
    model = ReferenceModel(error_lines={BASE // 64 + 1})
    model.step(MemOp(STORE, BASE + 64, 4, 0x11223344))
    model.step(MemOp(STORE, BASE + 68, 4, 0x55667788))
    outcome = model.step(MemOp(LOAD, BASE + 66, 4))
    assert outcome.cause == CAUSE_LOAD_ACCESS and outcome.fault_optional
    assert outcome.value == 0x77881122 and outcome.tvals == (BASE + 66,)
    model.step(MemOp(AMO, BASE + 72, 8, 7))
    assert not model.step(MemOp(LOAD, BASE + 72, 8)).fault_optional
    assert not model.step(MemOp(LR, BASE + 64, 8)).fault_optional


# Atomics and fences


def test_lr_sc_success_and_failure():
    model = ReferenceModel(Memory(1))
    old = model.memory.read(BASE, 8)
    assert model.step(MemOp(LR, BASE, 8)).value == old
    assert model.step(MemOp(SC, BASE, 8, 0x55)).value == 0
    assert model.step(MemOp(LOAD, BASE, 8)).value == 0x55
    assert model.step(MemOp(SC, BASE, 8, 0x66)).value == 1
    assert model.step(MemOp(LOAD, BASE, 8)).value == 0x55


def test_reservation_names_a_line():
    model = ReferenceModel()
    model.step(MemOp(LR, BASE, 8))
    assert model.step(MemOp(SC, BASE + 8, 8, 1)).value == 0
    model.step(MemOp(LR, BASE, 8))
    assert model.step(MemOp(SC, BASE + 64, 8, 1)).value == 1
    model.step(MemOp(LR, BASE, 8))
    model.step(MemOp(LR, BASE + 128, 4))
    assert model.step(MemOp(SC, BASE, 8, 1)).value == 1
    model.step(MemOp(LR, BASE, 8))
    model.step(MemOp(STORE, BASE + 16, 8, 7))
    assert model.step(MemOp(SC, BASE, 8, 2)).value == 0
    model.step(MemOp(LR, BASE, 8))
    assert model.step(MemOp(SC, BASE, 8, 3, reservation_lost=True)).value == 1
    assert model.step(MemOp(LOAD, BASE, 8)).value == 2


def test_failed_sc_writes_nothing():
    model = ReferenceModel(Memory(2))
    before = model.memory.read(BASE, 4)
    outcome = model.step(MemOp(SC, BASE, 4, 0x1234))
    assert outcome.value == 1 and outcome.pas == ()
    assert model.step(MemOp(LOAD, BASE, 4, is_unsigned=True)).value == before


@pytest.mark.parametrize(
    "op, old, operand, new",
    [
        (AMO_SWAP, 5, 9, 9),
        (AMO_ADD, 0xFFFF_FFFF, 2, 1),
        (AMO_XOR, 0xF0, 0xFF, 0x0F),
        (AMO_AND, 0xF0, 0x3C, 0x30),
        (AMO_OR, 0xF0, 0x0F, 0xFF),
        (AMO_MIN, 0xFFFF_FFFF, 1, 0xFFFF_FFFF),
        (AMO_MAX, 0xFFFF_FFFF, 1, 1),
        (AMO_MINU, 0xFFFF_FFFF, 1, 1),
        (AMO_MAXU, 0xFFFF_FFFF, 1, 0xFFFF_FFFF),
    ],
)
def test_amo_word_ops(op, old, operand, new):
    model = ReferenceModel()
    model.step(MemOp(STORE, BASE, 4, old))
    outcome = model.step(MemOp(AMO, BASE, 4, operand, amo_op=op))
    assert outcome.value == extend(old, 4, False)
    assert model.step(MemOp(LOAD, BASE, 4, is_unsigned=True)).value == new


def test_amo_doubleword_signed_compare():
    model = ReferenceModel()
    model.step(MemOp(STORE, BASE, 8, 1 << 63))
    assert model.step(MemOp(AMO, BASE, 8, 3, amo_op=AMO_MIN)).value == 1 << 63
    assert model.step(MemOp(LOAD, BASE, 8)).value == 1 << 63
    model.step(MemOp(AMO, BASE, 8, 3, amo_op=AMO_MAX))
    assert model.step(MemOp(LOAD, BASE, 8)).value == 3


def test_misaligned_atomics_fault_before_translation():
    model = ReferenceModel()
    assert (model.step(MemOp(LR, BASE + 4, 8)).cause, model.outcomes[-1].tvals) == (4, (BASE + 4,))
    assert model.step(MemOp(SC, BASE + 2, 4, 1)).cause == 6
    assert model.step(MemOp(AMO, 1 << 60 | 1, 4, 1)).cause == 6
    assert model.step(MemOp(AMO, 1 << 60, 4, 1)).cause == 7


def test_amo_error_line_changes_nothing():
    model = ReferenceModel(Memory(3), amo_error_lines={BASE // 64})
    before = model.memory.read(BASE, 8)
    assert model.step(MemOp(AMO, BASE, 8, 1, amo_op=AMO_ADD)).cause == 7
    assert model.step(MemOp(LOAD, BASE, 8)).value == before


def test_atomics_use_their_permissions():
    tables = PageTables()
    tables.map(1, 0x0000_2000, 0x8000_3000, flags=PTE_R | PTE_A)
    xlate = Xlate(sv48=True, asid=1, priv=PRIV_S)
    model = ReferenceModel(Memory(4), tables, xlate)
    assert not model.step(MemOp(LR, 0x2000, 8)).faults
    assert model.step(MemOp(SC, 0x2000, 8, 1)).cause == CAUSE_STORE_PAGE
    assert model.step(MemOp(AMO, 0x2008, 8, 1)).cause == CAUSE_STORE_PAGE


def test_fence_has_no_effect():
    model = ReferenceModel()
    model.step(MemOp(STORE, BASE, 8, 9))
    assert model.step(fence()).value == 0
    assert model.step(MemOp(LOAD, BASE, 8)).value == 9
