# Top-level cocotb test modules and their tests

import functools
import hashlib
import importlib
import os
import pathlib

HERE = pathlib.Path(__file__).resolve().parent

# Tests that always run in the four-state simulator on both variants: reset
# from X, a reset alone in mid-traffic with an access in the first cycle after
# it, and a short link reset with a WRITE outstanding
FOUR_STATE_ALWAYS = {
    "top_tests.single_loads_and_stores",
    "top_tests.reset_in_mid_traffic",
    "directed_tests.m1_short_link_reset",
}


def modules():
    """Every cocotb test module of the top level, named *_tests.py."""
    return sorted(path.stem for path in HERE.glob("*_tests.py"))


def tests_of(module, variant=None):
    """(test, known-failure reason or None) for each test of one module.

    KNOWN_FAILURES applies to every variant, and KNOWN_FAILURES_A or
    KNOWN_FAILURES_B to that variant only.
    """
    loaded = importlib.import_module(f"dv.tb.{module}")
    known = dict(getattr(loaded, "KNOWN_FAILURES", {}))
    if variant:
        known.update(getattr(loaded, f"KNOWN_FAILURES_{variant.upper()}", {}))
    return [(test, known.get(test)) for test in loaded.TESTS]


def variants_of(module):
    """The variants a module applies to; a module without VARIANTS applies to both."""
    return getattr(importlib.import_module(f"dv.tb.{module}"), "VARIANTS", ("a", "b"))


def cases(variant=None):
    """(module, test, known-failure reason or None) for every top-level test of a variant."""
    variant = variant or os.environ.get("CSL_VARIANT", "a")
    return [
        (module, test, reason)
        for module in modules()
        if variant in variants_of(module)
        for test, reason in tests_of(module, variant)
    ]


def seed_of(module, test):
    """The simulator seed of a test: its place in its module's list, from 1."""
    names = [name for name, _ in tests_of(module)]
    return 1 + names.index(test)


# Tests that CI runs on both variants besides those above: each measures a
# figure of each variant, or samples cover points of both, or builds the case
# of a mended fault
BOTH_VARIANTS = FOUR_STATE_ALWAYS | {
    "top_tests.load_to_use_latency",
    "top_tests.sustained_loads",
    "top_tests.check_latency",
    "forward_tests.forward_latency",
    "forward_tests.stb1_coverage",
    "forward_tests.stb1_coverage_nfs",
    "forward_tests.predicted_stream",
    "litmus_tests.switch_time",
    "litmus_tests.tso_switch_invalidation",
    "reconf_tests.fence_time",
    "atomic_tests.ssbd_latency",
    "timing_tests.wb_credit_near_full",
    "timing_tests.dispatch_near_full",
    "directed_tests.reroute_one_bank",
    "readiness_tests.reroute_full_rate",
    "readiness_tests.reroute_under_backpressure",
    "readiness_tests.reroute_bound",
    "atomic_tests.amo_walk_fault",
    "top_tests.bare_high_addresses",
    "top_tests.m_mode_high_addresses",
    "replay_tests.miss_check_request",
    "replay_tests.split_check_walk_fault",
    "replay_tests.split_check_walk_fault_second",
    "top_tests.split_check_fill_error",
    "top_tests.miss_check_fill_error",
    "top_tests.split_check_e3_fault",
    "replay_tests.result_fanout",
    "replay_tests.result_after_flush_reuse",
    "replay_tests.lq_wrap_pressure",
    "atomic_tests.sc_write_backpressure",
    "atomic_tests.no_search_no_squash",
}
BOTH_MODULES = {"cover_tests", "release_tests"}

# make regress, or CSL_ALL_VARIANTS=1, runs every test on every variant it applies to
ALL_VARIANTS = os.environ.get("CSL_LENGTH", "ci") == "regress" or os.environ.get("CSL_ALL_VARIANTS") == "1"


def name_hash(name):
    """A hash of a test name that stays the same from run to run."""
    return int(hashlib.sha1(name.encode()).hexdigest()[:8], 16)


def ci_variant(module, test):
    """The one variant on which CI runs a test that applies to both.

    The choice hashes the name, so that adding a test moves no other.
    """
    return "ab"[name_hash(f"{module}.{test}") % 2]


def runs(variant):
    """(module, test, known-failure reason or None) for every top-level run of a variant.

    A test of a module that applies to both variants runs on both in make
    regress, and in CI only on the variant that ci_variant picks, unless it is
    named in BOTH_VARIANTS or its module in BOTH_MODULES. A test of a module
    of one variant always runs there.
    """
    chosen = []
    for module, test, reason in cases(variant):
        shared = len(variants_of(module)) > 1
        if (
            ALL_VARIANTS
            or not shared
            or module in BOTH_MODULES
            or f"{module}.{test}" in BOTH_VARIANTS
            or ci_variant(module, test) == variant
        ):
            chosen.append((module, test, reason))
    return chosen


@functools.lru_cache(maxsize=None)
def four_state_set(variant):
    """The tests of a variant that CI runs in the four-state simulator.

    Besides the named set, each variant takes about one run in twelve, chosen
    by a hash of the variant and the test name, so that the four-state
    simulator sees a part of each variant, adding a test moves no other, and
    Verilator, which counts line and branch coverage, runs the rest.
    """
    chosen = set(FOUR_STATE_ALWAYS)
    for module, test, _ in runs(variant):
        name = f"{module}.{test}"
        if name_hash(f"{variant}:{name}") % FOUR_STATE_STRIDE == 0:
            chosen.add(name)
    return chosen


# About one test in FOUR_STATE_STRIDE of each variant runs in the four-state simulator
FOUR_STATE_STRIDE = int(os.environ.get("CSL_FOUR_STATE_STRIDE", "12"))


def simulator_of(variant, module, test):
    """The simulator of one top-level run: "sim" (four states) or "verilator".

    CSL_SIM sets the simulator of every run, and CSL_SIM_A or CSL_SIM_B that of
    one variant; otherwise the split above applies.
    """
    forced = os.environ.get(f"CSL_SIM_{variant.upper()}") or os.environ.get("CSL_SIM")
    if forced:
        return forced
    return "sim" if f"{module}.{test}" in four_state_set(variant) else "verilator"
