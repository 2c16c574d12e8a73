"""Unit testbenches, run under Verilator through dv/unit/run_unit.sh."""

import os
import pathlib
import subprocess

import pytest

ROOT = pathlib.Path(__file__).resolve().parent.parent
# The largest testbenches take longest to build, so they start first
SLOW_FIRST = ("lq", "stb2", "dbank", "dbank_pair", "mshr", "amo", "pred")
UNITS = sorted(
    (p.parent.name for p in (ROOT / "dv" / "unit").glob("*/top")),
    key=lambda name: (SLOW_FIRST.index(name) if name in SLOW_FIRST else len(SLOW_FIRST), name),
)

# CI runs seeds 1 and 2 with each testbench's default stimulus, and make
# regress runs eight seeds with the long form in dv/unit/UNIT/regress.args,
# where a unit has one
REGRESS = os.environ.get("CSL_LENGTH", "ci") == "regress"
SEEDS = tuple(range(1, 9)) if REGRESS else (1, 2)


# Unit testbenches that stop on a known disagreement, each in the README's
# known issues. A testbench that stops writes no coverage points.
KNOWN_FAILURES = {}

# CI runs these testbenches in the four-state simulator, which builds them in
# seconds where a Verilator build of the LQ or STB2 testbench takes 400 to
# 1,100 CPU seconds, more than a fifth of the two-core limit. They write no
# line or branch points there; the top-level runs cover both units. make
# regress runs them on Verilator like every other testbench.
FOUR_STATE_UNITS = ("lq", "stb2")


def plusargs(unit):
    path = ROOT / "dv" / "unit" / unit / "regress.args"
    if not REGRESS or not path.exists():
        return []
    return [word for line in path.read_text().splitlines() for word in line.split("#")[0].split()]


def unit_params():
    found = []
    for unit in UNITS:
        reason = KNOWN_FAILURES.get(unit)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        found.append(pytest.param(unit, id=unit, marks=marks))
    return found


def runner(unit):
    """The script that builds and runs a unit testbench in this run."""
    if unit in FOUR_STATE_UNITS and not REGRESS:
        return ROOT / "tools" / "sim_unit.sh"
    return ROOT / "dv" / "unit" / "run_unit.sh"


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("unit", unit_params())
def test_unit(unit, seed):
    run = subprocess.run(
        [str(runner(unit)), unit, str(seed), *plusargs(unit)],
        cwd=ROOT,
        capture_output=True,
        text=True,
        timeout=3600,
    )
    print(run.stdout[-4000:])
    assert run.returncode == 0, run.stdout[-2000:] + run.stderr[-2000:]
