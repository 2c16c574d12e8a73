# Top-level cocotb test modules and their tests

import importlib
import os
import pathlib

HERE = pathlib.Path(__file__).resolve().parent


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
