# Mutant counts of a pytest run

from . import mutants


class MutantCounts:
    """Collects the verdict of every mutant that ran and prints their counts at the end."""

    def __init__(self):
        self.verdicts = {}

    def pytest_runtest_logreport(self, report):
        for name, value in report.user_properties:
            if name == "mutant_verdict":
                self.verdicts[report.nodeid] = value

    def pytest_terminal_summary(self, terminalreporter):
        if self.verdicts:
            terminalreporter.write_line(mutants.tally(list(self.verdicts.values()), len(mutants.read_table())))


# Only the controlling process of a parallel run prints the counts
def pytest_configure(config):
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(MutantCounts(), "mutant_counts")
