# Test order and CPU time of the pytest runs

import pathlib
import resource

import pytest

ROOT = pathlib.Path(__file__).resolve().parent
DURATIONS = ROOT / "dv" / "durations.csv"
MEASURED = ROOT / "build" / "durations.csv"
HEADER = (
    "# CPU seconds of each test (node id, seconds), written to build/durations.csv by conftest.py "
    "after every pytest run and copied here by make durations. The runner starts the longest tests first.\n"
)


def read_durations(path):
    table = {}
    if not path.exists():
        return table
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        name, _, seconds = line.rpartition(",")
        table[name] = float(seconds)
    return table


def expected_seconds(table, nodeid):
    """The recorded time of a test, or of the same test on variant A; None if unknown."""
    if nodeid in table:
        return table[nodeid]
    return table.get(nodeid.replace("[b-", "[a-", 1))


def cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


# Start the longest tests first, and tests never timed before them all
def pytest_collection_modifyitems(session, config, items):
    table = read_durations(DURATIONS)

    def key(item):
        seconds = expected_seconds(table, item.nodeid)
        return float("inf") if seconds is None else seconds

    items.sort(key=key, reverse=True)


# Record the CPU time of each test, simulator and build processes included
@pytest.hookimpl(wrapper=True)
def pytest_runtest_call(item):
    start = cpu_seconds()
    try:
        return (yield)
    finally:
        item.user_properties.append(("cpu_seconds", round(cpu_seconds() - start, 1)))


class CpuTimes:
    """Collects the CPU time of every test that ran and merges it into the table in build/."""

    def __init__(self):
        self.measured = {}

    def pytest_runtest_logreport(self, report):
        if report.when != "call":
            return
        for name, value in report.user_properties:
            if name == "cpu_seconds":
                self.measured[report.nodeid] = float(value)

    def pytest_sessionfinish(self, session):
        if not self.measured:
            return
        table = read_durations(MEASURED) or read_durations(DURATIONS)
        table.update(self.measured)
        MEASURED.parent.mkdir(parents=True, exist_ok=True)
        rows = sorted(table.items(), key=lambda row: -row[1])
        MEASURED.write_text(HEADER + "".join(f"{name},{seconds:.1f}\n" for name, seconds in rows))

    def pytest_terminal_summary(self, terminalreporter):
        if not self.measured:
            return
        total = sum(self.measured.values())
        longest = max(self.measured.values())
        terminalreporter.write_line(
            f"cpu: {len(self.measured)} tests, {total:.0f} CPU seconds in all, longest {longest:.0f} s, "
            f"two-core estimate {total / 2 + longest:.0f} s (sum / 2 + longest)"
        )


# Only the controlling process of a parallel run collects the times
def pytest_configure(config):
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(CpuTimes(), "cpu_times")
