# Pure-Python cycle loop for testbench self-tests

from .behavioural import BehaviouralLsu
from .harness import Harness
from .signals import SignalBus
from .structs import PORT_WIDTHS


def build(seed, stream, program, lsu_class=BehaviouralLsu, **options):
    bus = SignalBus(PORT_WIDTHS)
    harness = Harness(bus, seed, stream, program, **options)
    lsu = lsu_class(bus, harness.memory, harness.env.rng)
    return harness, lsu


def run(harness, lsu, max_cycles=200000, reset_cycles=5):
    env = harness.env
    env.start_reset(reset_cycles)
    while not harness.drained():
        if env.cycle > max_cycles:
            env.error("cycle limit reached")
        env.drive_all()
        lsu.outputs()
        harness.core.settle()
        env.sample_all()
        lsu.clock(env.cycle)
    harness.check_memory()
    return harness
