# Top-level cocotb test modules and their tests

import importlib
import pathlib

HERE = pathlib.Path(__file__).resolve().parent


def modules():
    """Every cocotb test module of the top level, named *_tests.py."""
    return sorted(path.stem for path in HERE.glob("*_tests.py"))


def tests_of(module):
    """(test, known-failure reason or None) for each test of one module."""
    loaded = importlib.import_module(f"dv.tb.{module}")
    known = getattr(loaded, "KNOWN_FAILURES", {})
    return [(test, known.get(test)) for test in loaded.TESTS]


def cases():
    """(module, test, known-failure reason or None) for every top-level test."""
    return [(module, test, reason) for module in modules() for test, reason in tests_of(module)]


def seed_of(module, test):
    """The simulator seed of a test: its place in its module's list, from 1."""
    names = [name for name, _ in tests_of(module)]
    return 1 + names.index(test)
