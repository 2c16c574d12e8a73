# Mutants of the units that run in CI

import pytest

from . import mutants

ROWS = mutants.read_table()
MAX_WAIVERS = 2

# Known failures, run as expected failures
KNOWN_FAILURES = {}


def ci_units():
    units = set()
    for line in mutants.CI_UNITS.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


CI_ROWS = [row for row in ROWS if row["unit"] in ci_units()]


@pytest.fixture(scope="session")
def baselines():
    """Each named test on an unmutated copy, run once when first needed."""
    cache = {}

    class Lookup(dict):
        def get(self, test):
            if test not in cache:
                passes, seconds, _ = mutants.baseline(test)
                cache[test] = (passes, seconds)
            return cache[test]

    return Lookup()


def test_table():
    assert ROWS, "no mutant table"
    ids = [row["id"] for row in ROWS]
    assert len(ids) == len(set(ids)), "duplicate mutant ids"
    assert len(ROWS) >= mutants.TOTAL, f"{len(ROWS)} rows, expected at least {mutants.TOTAL}"
    control = sum(1 for row in ROWS if row["class"] == "control")
    assert 2 * control == len(ROWS), f"{control} control rows of {len(ROWS)}"
    for row in ROWS:
        assert row["unit"] == "top" or (mutants.ROOT / "dv" / "unit" / row["unit"] / "tb.f").exists(), row["unit"]
        assert row["operator"] in mutants.OPERATORS, row["operator"]
        assert row["old"] != row["new"], row["id"]
    for row in ROWS:
        if mutants.is_proof(row["test"]):
            config = row["test"].split()[-1]
            assert (mutants.ROOT / config).exists(), f"mutant {row['id']}: no {config}"
            assert row["waiver"].strip(), f"mutant {row['id']}: a proof row needs its justification"
    units = ci_units()
    print(f"{len(ROWS)} mutants, {len(CI_ROWS)} in CI for units {sorted(units) or 'none'}")


@pytest.mark.xfail("test_waivers" in KNOWN_FAILURES, reason=KNOWN_FAILURES.get("test_waivers", ""), strict=True)
def test_waivers():
    waived = [row for row in ROWS if mutants.is_waived(row)]
    for row in waived:
        print(f"mutant {row['id']} waived: {row['waiver']}")
    assert len(waived) <= MAX_WAIVERS, f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed"


def mutant_params():
    found = []
    for row in CI_ROWS:
        name = f"m{row['id']}-{row['unit']}"
        reason = KNOWN_FAILURES.get(name)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        found.append(pytest.param(row, id=name, marks=marks))
    return found


@pytest.mark.parametrize("row", mutant_params())
def test_mutant(row, baselines, record_property):
    print(f"mutant {row['id']}: {row['file']}:{row['line']} {row['operator']}: {row['old']} -> {row['new']}")
    outcome, seconds, cpu, note = mutants.run_mutant(row, baselines)
    print(f"mutant {row['id']}: {outcome} after {seconds:.0f} s ({cpu:.0f} CPU s) {note}")
    record_property("mutant_verdict", mutants.verdict(row, outcome))
    if outcome == mutants.LINE_GONE:
        pytest.fail(note, pytrace=False)
    if outcome == mutants.SURVIVED and mutants.is_waived(row):
        print(f"mutant {row['id']} survives, waived: {row['waiver']}")
    assert mutants.accepted(row, outcome), f"mutant {row['id']} ({row['test']}): {outcome} {note}"
