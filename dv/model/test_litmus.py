# Litmus model against the textbook verdicts

import pytest

from dv.model import litmus
from dv.model.litmus import FENCE_R, FENCE_RW, FENCE_W, RVWMO, TSO, F, Litmus, R, W

ALLOWED = "allowed"
FORBIDDEN = "forbidden"

# Published verdicts of the relaxed outcome of each shape (RISC-V ISA manual, RVWMO
# litmus tests, and the x86-TSO model of Owens, Sarkar and Sewell)
TEXTBOOK = [
    (litmus.mp(), {"r0": 1, "r1": 0}, ALLOWED, FORBIDDEN),
    (litmus.mp(fenced=True), {"r0": 1, "r1": 0}, FORBIDDEN, FORBIDDEN),
    (litmus.sb(), {"r0": 0, "r1": 0}, ALLOWED, ALLOWED),
    (litmus.sb(fenced=True), {"r0": 0, "r1": 0}, FORBIDDEN, FORBIDDEN),
    (litmus.lb(), {"r0": 1, "r1": 1}, ALLOWED, FORBIDDEN),
    (litmus.lb(fenced=True), {"r0": 1, "r1": 1}, FORBIDDEN, FORBIDDEN),
    (litmus.corr(), {"r0": 1, "r1": 0}, FORBIDDEN, FORBIDDEN),
    (litmus.two_plus_two_w(), {"[x]": 1, "[y]": 1}, ALLOWED, FORBIDDEN),
    (litmus.two_plus_two_w(fenced=True), {"[x]": 1, "[y]": 1}, FORBIDDEN, FORBIDDEN),
    (litmus.iriw(), {"r0": 1, "r1": 0, "r2": 1, "r3": 0}, ALLOWED, FORBIDDEN),
    (litmus.iriw(fenced=True), {"r0": 1, "r1": 0, "r2": 1, "r3": 0}, FORBIDDEN, FORBIDDEN),
]

# Shapes with partial fences, whose verdicts follow from the same rules
PARTIAL = [
    (Litmus("MP+fence.w.w", [[W("x", 1), F(FENCE_W, FENCE_W), W("y", 1)], [R("y", "r0"), R("x", "r1")]]), {"r0": 1, "r1": 0}, ALLOWED, FORBIDDEN),
    (Litmus("MP+fence.r.r", [[W("x", 1), W("y", 1)], [R("y", "r0"), F(FENCE_R, FENCE_R), R("x", "r1")]]), {"r0": 1, "r1": 0}, ALLOWED, FORBIDDEN),
    (
        Litmus("SB+fence.w.w", [[W("x", 1), F(FENCE_W, FENCE_W), R("y", "r0")], [W("y", 1), F(FENCE_W, FENCE_W), R("x", "r1")]]),
        {"r0": 0, "r1": 0},
        ALLOWED,
        ALLOWED,
    ),
    (Litmus("SB+one.fence", [[W("x", 1), F(), R("y", "r0")], [W("y", 1), R("x", "r1")]]), {"r0": 0, "r1": 0}, ALLOWED, ALLOWED),
    (litmus.corr(writes=2), {"r0": 2, "r1": 1}, FORBIDDEN, FORBIDDEN),
    (litmus.corr(writes=2), {"r0": 1, "r1": 2}, ALLOWED, ALLOWED),
]

SHAPES = [case[0] for case in TEXTBOOK] + [litmus.corr(writes=3)]


def key(test, values):
    return test.outcome({reg: values[reg] for reg in test.registers}, {loc: values[f"[{loc}]"] for loc in test.finals})


def verdict(test, outcome, model):
    return ALLOWED if outcome in litmus.allowed(test, model) else FORBIDDEN


@pytest.mark.parametrize("test, values, rvwmo, tso", TEXTBOOK + PARTIAL, ids=lambda item: getattr(item, "name", None))
def test_textbook_verdict(test, values, rvwmo, tso):
    outcome = key(test, values)
    assert outcome in litmus.candidates(test)
    assert verdict(test, outcome, RVWMO) == rvwmo
    assert verdict(test, outcome, TSO) == tso


@pytest.mark.parametrize("test", SHAPES, ids=lambda test: test.name)
def test_sequential_outcomes_allowed(test):
    sequential = litmus.sequential(test)
    assert sequential
    assert sequential <= litmus.allowed(test, TSO) <= litmus.allowed(test, RVWMO)


@pytest.mark.parametrize("test", SHAPES + [case[0] for case in PARTIAL], ids=lambda test: test.name)
def test_tso_matches_store_buffer_machine(test):
    assert litmus.store_buffered(test) == litmus.allowed(test, TSO)


@pytest.mark.parametrize("test", SHAPES, ids=lambda test: test.name)
def test_one_forbidden_outcome_at_most(test):
    # CoRR with several writes forbids every pair that reads backwards
    forbidden = litmus.forbidden(test, TSO)
    assert len(forbidden) <= 1 or test.name.startswith("CoRR")


def test_corr_order_of_three_writes():
    test = litmus.corr(writes=3)
    allowed = litmus.allowed(test, RVWMO)
    for first in range(4):
        for second in range(4):
            outcome = key(test, {"r0": first, "r1": second})
            assert (outcome in allowed) == (first <= second), (first, second)


def test_candidates_include_values_never_written():
    verdicts = litmus.Verdicts(litmus.mp())
    assert verdicts.check(key(litmus.mp(), {"r0": 1, "r1": 1}), TSO) is None
    assert verdicts.check(key(litmus.mp(), {"r0": 1, "r1": 0}), TSO) == "forbidden under TSO"
    assert verdicts.check((("r0", 7), ("r1", 0)), RVWMO) == "no write of the test produces these values"


def test_write_values_must_differ():
    with pytest.raises(AssertionError):
        Litmus("bad", [[W("x", 1)], [W("x", 1)]])
    with pytest.raises(AssertionError):
        Litmus("bad", [[W("x", 0)]])


def test_full_fence_restores_store_load_order_under_tso():
    plain = Litmus("SB", [[W("x", 1), R("y", "r0")], [W("y", 1), R("x", "r1")]])
    fenced = Litmus("SB", [[W("x", 1), F(FENCE_RW, FENCE_RW), R("y", "r0")], [W("y", 1), F(FENCE_RW, FENCE_RW), R("x", "r1")]])
    relaxed = key(plain, {"r0": 0, "r1": 0})
    assert relaxed in litmus.allowed(plain, TSO)
    assert relaxed not in litmus.allowed(fenced, TSO)


# AMO shapes against the published verdicts

AMO_SHAPES = [litmus.mp_release(), litmus.mp_acquire(), litmus.sb_amo(), litmus.sb_amo(aq=True, rl=True), litmus.amo_atomic()]

AMO_VERDICTS = [
    # shape, registers and finals of the relaxed outcome, allowed under RVWMO, allowed under TSO
    (litmus.mp_release(), {"r2": 0, "r0": 1, "r1": 0}, False, False),
    (litmus.mp(), {"r0": 1, "r1": 0}, True, False),
    (litmus.mp_acquire(), {"r0": 1, "r1": 0}, False, False),
    (litmus.sb_amo(), {"r2": 0, "r0": 0, "r1": 0}, True, False),
    (litmus.sb_amo(aq=True), {"r2": 0, "r0": 0, "r1": 0}, False, False),
    (litmus.sb_amo(rl=True), {"r2": 0, "r0": 0, "r1": 0}, True, False),
    (litmus.sb_amo(aq=True, rl=True), {"r2": 0, "r0": 0, "r1": 0}, False, False),
]


@pytest.mark.parametrize("case", AMO_VERDICTS, ids=lambda case: case[0].name)
def test_amo_relaxed_outcome(case):
    test, values, rvwmo, tso = case
    outcome = key(test, values)
    assert outcome in litmus.candidates(test)
    assert (outcome in litmus.allowed(test, RVWMO)) == rvwmo
    assert (outcome in litmus.allowed(test, TSO)) == tso


def test_amo_is_atomic():
    test = litmus.amo_atomic()
    allowed = litmus.allowed(test, RVWMO)
    assert test.outcome({"r0": 0}, {"x": 2}) in allowed
    assert test.outcome({"r0": 2}, {"x": 1}) in allowed
    assert test.outcome({"r0": 0}, {"x": 1}) not in allowed


def test_two_amos_never_read_the_same_write():
    test = Litmus("2AMO", [[litmus.A("x", 1, "r0")], [litmus.A("x", 2, "r1")]], finals=("x",))
    allowed = litmus.allowed(test, RVWMO)
    assert allowed == litmus.sequential(test)
    assert all(not (dict(outcome)["r0"] == 0 and dict(outcome)["r1"] == 0) for outcome in allowed)


@pytest.mark.parametrize("test", AMO_SHAPES, ids=lambda test: test.name)
def test_amo_shapes_against_operational_models(test):
    sequential = litmus.sequential(test)
    assert sequential <= litmus.allowed(test, TSO) <= litmus.allowed(test, RVWMO)
    assert litmus.store_buffered(test) == litmus.allowed(test, TSO)
