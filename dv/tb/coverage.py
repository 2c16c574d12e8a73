# Functional cover points

import os
import pathlib

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from ..model import litmus
from ..model.refmodel import AMO_NAMES
from .forwarding import STB1_ENTRIES, ForwardMonitor

SOURCE_BINS = ["memory", "one_store", "one_store_and_memory", "stores", "two_stores_and_memory"]
CROSSING_BINS = ["inside", "granule", "line", "page"]
CAUSE_BINS = [5, 7, 13, 15]
PAGE_BINS = [0, 1, 2]
L2_EVENTS = [
    "fill",
    "fill_error",
    "write",
    "write_ack_error",
    "probe",
    "alias_probe",
    "fill_then_probe",
    "remote_write",
    "link_down",
    "reset_with_misses_and_probes",
]
CORE_EVENTS = ["redispatch", "wrong_path_flush", "trap", "mispredicted_issue", "redispatch_of_completed_load"]
FORWARD_SOURCE_BINS = ["none", "one_store", "stores", "one_store_and_cache", "stores_and_cache"]
# Replaced cycle-4 data and a flush of the judged issue are left out, as the test plan explains
CHECK_BINS = ["cycle4", "cancelled", "no_return", "redispatch_skip_stb1", "redispatch_other"]
FORWARD_CASES = [
    "two_stores_and_cache_in_cycle4",
    "store_left_stb1",
    "store_left_stb1_retried",
    "reroute_at_wrong_path_flush",
    "reroute_at_redispatch_flush",
    "split_granule",
    "split_line",
    "split_page",
]



def sources_of(outcome):
    stores = len(outcome.store_sources)
    memory = outcome.memory_bytes
    if stores == 0:
        return "memory"
    if stores == 1:
        return "one_store_and_memory" if memory else "one_store"
    return "two_stores_and_memory" if memory else "stores"


def crossing_of(op):
    first = op.va
    last = op.va + op.size - 1
    if first >> 12 != last >> 12:
        return "page"
    if first >> 6 != last >> 6:
        return "line"
    if first >> 3 != last >> 3:
        return "granule"
    return "inside"


@CoverPoint("top.load.size", xf=lambda op, outcome: op.size, bins=[1, 2, 4, 8])
@CoverPoint("top.load.sources", xf=lambda op, outcome: sources_of(outcome), bins=SOURCE_BINS)
@CoverPoint("top.load.crossing", xf=lambda op, outcome: crossing_of(op), bins=CROSSING_BINS)
@CoverPoint("top.load.offset", xf=lambda op, outcome: op.va & 7, bins=list(range(8)))
@CoverCross("top.load.size_x_crossing", items=["top.load.size", "top.load.crossing"], ign_bins=[(1, "granule"), (1, "line"), (1, "page")])
def sample_load(op, outcome):
    pass


@CoverPoint("top.store.size", xf=lambda op: op.size, bins=[1, 2, 4, 8])
@CoverPoint("top.store.crossing", xf=lambda op: crossing_of(op), bins=CROSSING_BINS)
def sample_store(op):
    pass


@CoverPoint("top.fault.cause", xf=lambda cause: cause, bins=CAUSE_BINS)
def sample_fault(cause):
    pass


@CoverPoint("top.walk.page_size", xf=lambda leaf: leaf.page_size if not leaf.page_fault and not leaf.access_fault else None, bins=PAGE_BINS)
@CoverPoint("top.walk.result", xf=lambda leaf: "access_fault" if leaf.access_fault else "page_fault" if leaf.page_fault else "leaf", bins=["leaf", "page_fault", "access_fault"])
def sample_walk(leaf):
    pass


@CoverPoint("top.l2.event", xf=lambda name: name, bins=L2_EVENTS)
def sample_l2(name):
    pass


@CoverPoint("top.core.event", xf=lambda name: name, bins=CORE_EVENTS)
def sample_core(name):
    pass


# Litmus outcomes, one point per shape and mode with a bin per allowed outcome
LITMUS_SHAPES = [
    litmus.mp(),
    litmus.sb(),
    litmus.lb(),
    litmus.corr(),
    litmus.corr(writes=2),
    litmus.two_plus_two_w(),
    litmus.iriw(),
    litmus.mp(fenced=True),
    litmus.sb(fenced=True),
    litmus.lb(fenced=True),
    litmus.two_plus_two_w(fenced=True),
    litmus.iriw(fenced=True),
]
SWITCH_EVENTS = [
    "to_tso",
    "to_rvwmo",
    "ssbd_on",
    "ssbd_off",
    "switch_with_stores_pending",
    "invalidation_during_switch_to_tso",
    "switch_in_fenced_map",
    "write_while_pending",
    "point_moved_by_flush",
    "probe_after_switch_to_rvwmo",
]
FENCE_EVENTS = [
    "to_two_banks",
    "to_four_banks",
    "fill_in_flight",
    "all_mshrs_busy",
    "issue_offered_at_fence",
    "fill_during_fence",
    "probe_during_fence",
    "fence_during_switch",
    "write_while_fencing",
    "write_while_fencing_refused",
]


# Allowed outcomes that this design cannot produce, as the test plan explains
NEVER_PRODUCED = {
    ("LB", litmus.RVWMO): ["r0=1 r1=1"],
    # A load that read y before the remote write is squashed by its probe, because the older AMO is incomplete
    ("SB+amo", litmus.RVWMO): ["r2=0 r0=0 r1=0"],
}


def outcome_text(outcome):
    return " ".join(f"{name}={value}" for name, value in outcome)


def _litmus_point(test, mode):
    never = NEVER_PRODUCED.get((test.name, mode), [])
    bins = sorted(outcome_text(outcome) for outcome in litmus.allowed(test, mode) if outcome_text(outcome) not in never)

    @CoverPoint(f"top.litmus.{test.name}.{mode}", xf=lambda outcome: outcome_text(outcome), bins=bins)
    def sample(outcome):
        pass

    return sample


LITMUS_POINTS = {(test.name, mode): _litmus_point(test, mode) for test in LITMUS_SHAPES for mode in litmus.MODELS}
ROLE_BINS = [f"{test.name}/{role}" for test in LITMUS_SHAPES for role in range(len(test.threads))]


@CoverPoint("top.litmus.hart_thread", xf=lambda name, role: f"{name}/{role}", bins=ROLE_BINS)
def sample_litmus_role(name, role):
    pass


def check_produced(test, mode, outcome):
    """Fail on an outcome that the test plan leaves out because this design never produces it."""
    text = outcome_text(outcome)
    if text in NEVER_PRODUCED.get((test.name, mode), []):
        raise AssertionError(f"{test.name} {text} under {mode.upper()}, which the interface rules keep this design from producing")


def sample_litmus(test, mode, role, outcome):
    check_produced(test, mode, outcome)
    LITMUS_POINTS[(test.name, mode)](outcome)
    sample_litmus_role(test.name, role)


@CoverPoint("top.switch.event", xf=lambda name: name, bins=SWITCH_EVENTS)
def sample_switch(name):
    pass


@CoverPoint("top.fence.event", xf=lambda name: name, bins=FENCE_EVENTS)
def sample_fence(name):
    pass


# Atomics and fences
ATOMIC_BINS = (
    ["lr", "sc_success", "sc_failure", "fence", "fence_tso"]
    + [f"amo_{name}_{size}" for name in ("swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu") for size in ("w", "d")]
    + ["aq", "rl", "aqrl", "misaligned_lr", "misaligned_sc", "misaligned_amo", "amo_error", "lr_redispatch", "amo_redispatch"]
    + ["probe_between_lr_and_sc", "lr_sc_across_mode_switch"]
)
AMO_LITMUS_SHAPES = [litmus.mp_release(), litmus.mp_acquire(), litmus.sb_amo(), litmus.sb_amo(aq=True, rl=True), litmus.amo_atomic()]


@CoverPoint("top.atomic.outcome", xf=lambda name: name, bins=ATOMIC_BINS)
def sample_atomic(name):
    pass


def atomic_bins(uop):
    """Name the atomics bins of a committed LR, SC or AMO."""
    op = uop.op
    names = []
    if uop.kind == "lr":
        names.append("lr")
    elif uop.kind == "sc":
        names.append("sc_success" if uop.value == 0 else "sc_failure")
    else:
        names.append(f"amo_{AMO_NAMES[op.amo_op]}_{'w' if op.size == 4 else 'd'}")
    if op.aq and op.rl:
        names.append("aqrl")
    elif op.aq:
        names.append("aq")
    elif op.rl:
        names.append("rl")
    return names


AMO_LITMUS_POINTS = {(test.name, mode): _litmus_point(test, mode) for test in AMO_LITMUS_SHAPES for mode in litmus.MODELS}


def sample_amo_litmus(test, mode, outcome):
    check_produced(test, mode, outcome)
    AMO_LITMUS_POINTS[(test.name, mode)](outcome)


@CoverPoint("top.forward.sources", xf=lambda record: record.sources, bins=FORWARD_SOURCE_BINS)
@CoverPoint("top.forward.check", xf=lambda record: record.outcome, bins=CHECK_BINS)
@CoverCross("top.forward.sources_x_check", items=["top.forward.sources", "top.forward.check"])
def sample_forward(record):
    pass


@CoverPoint("top.forward.case", xf=lambda name: name, bins=FORWARD_CASES)
def sample_forward_case(name):
    pass


def forward_cases(record, uop):
    """Name the test plan's forwarding cases that a committed load reached."""
    cases = []
    if not record.needs_forwarding:
        return cases
    if record.sources == "stores_and_cache" and record.outcome == "cycle4":
        cases.append("two_stores_and_cache_in_cycle4")
    if record.bank_stores >= STB1_ENTRIES:
        cases.append("store_left_stb1")
        if uop.issues[-1][2]:
            cases.append("store_left_stb1_retried")
    if record.crossing != "inside":
        cases.append(f"split_{record.crossing}")
    return cases


def attach(harness):
    """Sample the cover points from the models' events."""
    def on_core(event, uop, detail):
        if event == "commit" and uop.seq is not None and uop.is_atomic:
            for name in atomic_bins(uop):
                sample_atomic(name)
        elif event == "complete" and uop.is_fence and not uop.exception:
            sample_atomic("fence" if uop.kind == "fence" else "fence_tso")
        elif event == "flush" and detail == "trap" and uop.is_atomic:
            sample_atomic("amo_error" if uop.cause == 7 else f"misaligned_{uop.kind}")
        elif event == "redispatch" and uop.kind in ("lr", "amo"):
            sample_atomic(f"{uop.kind}_redispatch")
        elif event == "commit" and uop.seq is not None:
            outcome = harness.core.outcomes[uop.seq]
            if uop.op.is_store:
                sample_store(uop.op)
            else:
                sample_load(uop.op, outcome)
        elif event == "redispatch":
            sample_core("redispatch")
            if uop.state == "completed":
                sample_core("redispatch_of_completed_load")

    harness.core.listeners.append(on_core)

    def on_forward(event, record, uop):
        if event == "load":
            sample_forward(record)
            for name in forward_cases(record, uop):
                sample_forward_case(name)
        elif event == "reroute_at_flush":
            sample_forward_case("reroute_at_wrong_path_flush" if record == "wrong_path" else "reroute_at_redispatch_flush")

    harness.forward = ForwardMonitor(harness)
    harness.forward.listeners.append(on_forward)

    def on_l2(event, *args):
        if event == "fill":
            sample_l2("fill_error" if args[2] else "fill")
        elif event in ("write", "probe", "alias_probe", "remote_write"):
            sample_l2(event)
        elif event == "link_down":
            sample_l2("link_down")
            if harness.l2.unsent_fills and harness.l2.probes_out:
                sample_l2("reset_with_misses_and_probes")

    harness.l2.listeners.append(on_l2)
    harness.walker.listeners.append(lambda event, request, leaf: sample_walk(leaf))


def sample_stats(harness):
    """Sample events that the models count rather than report."""
    stats = harness.core.stats
    if stats["wrong_path_flushes"]:
        sample_core("wrong_path_flush")
    if stats["traps"]:
        sample_core("trap")
    if stats["mispredicts"]:
        sample_core("mispredicted_issue")
    for uop_cause in harness.core.trap_causes:
        sample_fault(uop_cause)
    if harness.l2.stats["fill_then_probes"]:
        sample_l2("fill_then_probe")
    if harness.l2.stats["ack_errors"]:
        sample_l2("write_ack_error")


def export(name):
    directory = os.environ.get("CSL_COVERAGE_DIR")
    if not directory:
        return None
    path = pathlib.Path(directory)
    path.mkdir(parents=True, exist_ok=True)
    target = path / f"{name}.yml"
    coverage_db.export_to_yaml(filename=str(target))
    return target
