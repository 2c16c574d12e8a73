# Cycle loop, reset and watchdog

import logging
import random


class BenchError(AssertionError):
    pass


class Component:
    """Base of every model on the ports: drive after the edge, sample before the next."""

    def __init__(self, env):
        self.env = env
        self.bus = env.bus
        self.rng = env.rng

    def reset(self):
        pass

    def drive(self):
        pass

    def sample(self):
        pass

    def busy(self):
        return False


class Env:
    """Runs every component once a cycle and keeps the watchdog."""

    def __init__(self, bus, seed=1, watchdog=4000, log=None):
        self.bus = bus
        self.rng = random.Random(seed)
        self.seed = seed
        self.cycle = 0
        self.components = []
        self.in_reset = True
        self.reset_cycles_left = 0
        self.release_cycle = None
        self.watchdog = watchdog
        self.last_progress = 0
        self.errors = []
        self.soft_errors = []
        self.log = log or logging.getLogger("tb")
        self.cycle_hooks = []
        self.release_hooks = []

    def add(self, component):
        self.components.append(component)
        return component

    def progress(self):
        self.last_progress = self.cycle

    def error(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.log.error(text)
        raise BenchError(text)

    def soft_error(self, message):
        """Record a failure that does not stop the test; the test fails when it ends."""
        text = f"cycle {self.cycle}: {message}"
        if text not in self.soft_errors:
            self.soft_errors.append(text)
            self.log.error(text)

    def check(self, condition, message):
        if not condition:
            self.error(message)

    # Reset control
    def start_reset(self, cycles):
        self.reset_cycles_left = cycles

    def drive_all(self):
        self.bus.hold()
        try:
            self._drive_all()
        finally:
            self.bus.release()

    def sample_all(self):
        self.bus.hold()
        try:
            self._sample_all()
        finally:
            self.bus.release()

    def _drive_all(self):
        self.cycle += 1
        if self.reset_cycles_left > 0:
            self.reset_cycles_left -= 1
            if not self.in_reset:
                self.log.info("cycle %d: reset asserted", self.cycle)
                self.in_reset = True
                for component in self.components:
                    component.reset()
            self.bus.set("rst_ni", 0)
            self.last_progress = self.cycle
        elif self.in_reset:
            self.log.info("cycle %d: reset released", self.cycle)
            self.in_reset = False
            self.bus.set("rst_ni", 1)
            self.last_progress = self.cycle
            self.release_cycle = self.cycle
            for hook in self.release_hooks:
                hook()
        for component in self.components:
            component.drive()

    def _sample_all(self):
        for component in self.components:
            component.sample()
        for hook in self.cycle_hooks:
            hook()
        if self.cycle - self.last_progress > self.watchdog:
            busy = [type(c).__name__ for c in self.components if c.busy()]
            self.error(f"no progress for {self.watchdog} cycles (busy: {', '.join(busy) or 'none'})")
