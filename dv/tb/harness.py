# Testbench assembly

from ..model.memory import Memory
from ..model.refmodel import ReferenceModel
from ..model.sv48 import PageTables, Xlate
from .core import CoreConfig, CoreModel
from .env import Component, Env
from .l2 import L2Config, L2Model
from .registers import RegisterDriver, ResetChecker
from .scoreboard import StoreScoreboard
from .structs import SFENCE, XLATE
from .walker import WalkerConfig, WalkerModel


class TranslationDriver(Component):
    """Drives xlate_i and requests SFENCE.VMA."""

    def __init__(self, env, xlate):
        super().__init__(env)
        self.xlate = xlate
        self.sfences = []
        self.current = None
        self.done = 0

    def sfence(self, va=None, asid=None):
        self.sfences.append((va, asid))

    def busy(self):
        return bool(self.sfences or self.current)

    def drive(self):
        bus = self.bus
        x = self.xlate
        bus.set("xlate_i", XLATE.pack(sv48=int(x.sv48), asid=x.asid, priv=x.priv, sum=int(x.sum), mxr=int(x.mxr)))
        if self.current is None and self.sfences and not self.env.in_reset:
            self.current = self.sfences.pop(0)
        if self.current is None:
            bus.set("sfence_valid_i", 0)
            bus.set("sfence_i", 0)
            return
        va, asid = self.current
        bus.set("sfence_valid_i", 1)
        bus.set(
            "sfence_i",
            SFENCE.pack(by_va=int(va is not None), by_asid=int(asid is not None), va=va or 0, asid=asid or 0),
        )

    def sample(self):
        if self.current is not None and self.bus.get("sfence_valid_i") and self.bus.get("sfence_ready_o"):
            self.current = None
            self.done += 1


class Harness:
    """Every model on the ports of csl_lsu, with the reference model's expectations."""

    def __init__(
        self,
        bus,
        seed,
        stream,
        program,
        core=None,
        l2=None,
        walker=None,
        xlate=None,
        tables=None,
        memory_seed=None,
        watchdog=4000,
        log=None,
        error_lines=(),
    ):
        self.env = Env(bus, seed=seed, watchdog=watchdog, log=log)
        self.memory = Memory(seed if memory_seed is None else memory_seed)
        self.tables = tables or PageTables()
        self.xlate = xlate or Xlate()
        self.model = ReferenceModel(self.memory, self.tables, self.xlate, error_lines)
        self.program = program
        self.outcomes = self.model.run(program)
        self.scoreboard = StoreScoreboard(self.env)
        self.core = self.env.add(CoreModel(self.env, stream, self.outcomes, core or CoreConfig(), self.scoreboard))
        self.l2 = self.env.add(L2Model(self.env, self.memory, l2 or L2Config(), self.scoreboard))
        self.walker = self.env.add(WalkerModel(self.env, self.tables, walker or WalkerConfig()))
        self.registers = self.env.add(RegisterDriver(self.env))
        self.translation = self.env.add(TranslationDriver(self.env, self.xlate))
        self.reset_checker = self.env.add(ResetChecker(self.env))
        self.l2.fill_error_lines = {line for line in error_lines}
        self.phases = []

    def new_phase(self, program, stream, core=None, xlate=None, after_reset=False, error_lines=()):
        """Replace the core with one running a new program on the current memory."""
        old = self.core
        if xlate is not None:
            self.xlate = xlate
            self.translation.xlate = xlate
        self.model = ReferenceModel(self.memory, self.tables, self.xlate, error_lines)
        self.program = program
        self.outcomes = self.model.run(program)
        if after_reset:
            self.scoreboard.clear()
        config = core or old.config
        config.commit_delay = old.config.commit_delay
        new = CoreModel(self.env, stream, self.outcomes, config, self.scoreboard)
        if not after_reset:
            new.next_lq = old.next_lq
            new.next_sq = old.next_sq
            new.next_amo = old.next_amo
        new.next_rob = old.next_rob
        new.listeners = old.listeners
        self.env.components[self.env.components.index(old)] = new
        self.core = new
        self.phases.append(old)
        return new

    @property
    def log(self):
        return self.env.log

    def drained(self):
        return self.core.done() and not self.scoreboard.unwritten() and self.l2.idle()

    def check_memory(self):
        """Compare the L2 memory with the reference model's final memory."""
        self.model.check_remote_disjoint()
        mismatches = self.model.compare_memory(self.memory)
        if mismatches:
            lines = ", ".join(f"{pa:#x}: expected {want:#04x} seen {got:#04x}" for pa, want, got in mismatches[:8])
            self.env.error(f"final memory differs at {len(mismatches)} bytes or more: {lines}")
        self.log.info("final memory matches the reference model (%d bytes written)", len(self.memory.touched()))

    def summary(self):
        core = self.core.stats
        l2 = self.l2.stats
        return (
            f"{self.env.cycle} cycles, {core['loads_committed']} loads and {core['stores_committed']} stores "
            f"committed, {core['redispatches']} redispatches, {core['commits_withdrawn']} load commits withdrawn, {core['wrong_path_flushes']} wrong-path flushes, "
            f"{core['traps']} traps, {core['mispredicts']} mispredicted issues, {l2['reads']} reads, "
            f"{l2['writes']} writes, {l2['probes']} probes"
        )
