# Mode switches and bank fences

import cocotb

from . import coverage
from .core import PENDING
from .structs import LINE_BYTES
from .top_tests import STATUS, register, until

MODE_ADDRESS = 0x018
MODE_TSO = 1 << 0
MODE_SSBD = 1 << 1

BANKS_ADDRESS = 0x01C
BANKS_FENCED = 1 << 0

STATUS_TSO = 1 << 0
STATUS_SSBD = 1 << 1
STATUS_SWITCHING = 1 << 5
STATUS_FENCING = 1 << 6
STATUS_BANKS_SHIFT = 8
FULL_BANKS = 0xF
FENCED_BANKS = {"a": 0x3, "b": 0x5}

SWITCH_TARGET = 32
FENCE_TARGET = 3000


class StoreAcks:
    """Dispatch cycles of the committed stores, the cycles of the WRITE_ACKs in order, and the flushes of stores."""

    def __init__(self, harness):
        self.harness = harness
        self.dispatched = {}
        self.first_dispatched = {}
        self.ack_cycles = []
        self.carried = None
        self.failures = []
        self.flushes = []
        harness.core.listeners.append(self.on_core)
        harness.l2.listeners.append(self.on_l2)

    def on_core(self, event, uop, detail):
        if event == "commit" and uop.seq is not None and not uop.is_fence and uop.op.is_store:
            self.dispatched[uop.seq] = uop.dispatch_cycle
            self.first_dispatched[uop.seq] = min(event[1] for event in uop.history if event[0] == "dispatch")
        elif event == "flush":
            # Note the oldest dispatch among the stores that the flush removes, wrong-path ones included
            core = self.harness.core
            index = core.index_of(uop)
            removed = [
                each.dispatch_cycle
                for each in core.window[index:]
                if not each.is_fence and each.op.is_store and each.state != PENDING and each.dispatch_cycle is not None
            ]
            if removed:
                self.flushes.append((self.harness.env.cycle, min(removed), detail))

    def point_moves(self, accepted, shown):
        """Flushes after a MODE write accepted in cycle accepted that remove a store dispatched by then."""
        return [
            (cycle, kind)
            for cycle, first, kind in self.flushes
            if first <= accepted < cycle and (shown is None or cycle <= shown)
        ]

    def on_l2(self, event, *args):
        if event == "write_ack":
            self.ack_cycles.append(self.harness.env.cycle)

    def ack_of(self, write):
        """Cycle of the WRITE_ACK of the n-th WRITE, which the L2 returns in order."""
        if write is None or write > len(self.ack_cycles):
            return None
        return self.ack_cycles[write - 1]

    def older_than(self, cycle):
        """Committed stores whose last dispatch was in the cycle given or earlier."""
        return [seq for seq, dispatched in self.dispatched.items() if dispatched <= cycle]

    def carrying(self, seq):
        """The first WRITE that may carry a store and the first that certainly does, counted from 1."""
        if self.carried is None:
            self.failures, self.carried = match_write_log(self.harness)
        return self.carried.get(seq, (None, None))


class Switch:
    """One MODE write and what the ports showed of it."""

    def __init__(self, tso, ssbd):
        self.tso = tso
        self.ssbd = ssbd
        self.accepted = None
        self.shown = None
        self.last_old = None
        self.earliest = None
        self.latest = None
        self.stores = 0
        self.superseded = False
        self.moved = None
        self.acked = None

    def time(self):
        return self.shown - self.latest


class Fence:
    """One BANKS write and what the ports showed of it."""

    def __init__(self, fenced):
        self.fenced = fenced
        self.accepted = None
        self.done = None
        self.last_fencing = None
        self.reads_in_flight = 0
        self.offers_pending = 0
        self.refused_write = None

    def time(self):
        return self.done - self.accepted


class Reconfigurer:
    """Writes MODE and BANKS through the register bus and checks each change at the ports.

    Every change is awaited, polling STATUS as fast as the bus allows (every
    other cycle), so at most one switch or fence is under way at a time.
    """

    def __init__(self, harness, variant="a"):
        self.harness = harness
        self.variant = variant
        self.acks = StoreAcks(harness)
        self.switches = []
        self.fences = []
        self.tso = None
        self.ssbd = None
        self.fenced = None
        self.initial_tso = None
        self.failures = []
        self.issue_seen = {}
        self.watch_issue = False
        self.task = None
        self.stopping = False
        self.reported = False
        harness.env.cycle_hooks.append(self.tick)

    def tick(self):
        if self.watch_issue:
            bus = self.harness.env.bus
            self.issue_seen[self.harness.env.cycle] = (bus.get("issue_ready_o"), bus.get("issue_valid_i"))

    async def read_state(self):
        """Take the values in force from STATUS before the first change."""
        status = await register(self.harness, STATUS)
        self.tso = bool(status.rdata & STATUS_TSO)
        self.ssbd = bool(status.rdata & STATUS_SSBD)
        self.fenced = (status.rdata >> STATUS_BANKS_SHIFT) & 0xF != FULL_BANKS
        if self.initial_tso is None:
            self.initial_tso = self.tso
        return status.rdata

    def mode_at(self, cycle):
        """Whether TSO was selected for a µop dispatched in the cycle given."""
        tso = self.initial_tso
        for record in self.switches:
            if record.accepted < cycle:
                tso = record.tso
        return tso

    # Mode switches
    async def switch(self, tso, ssbd):
        """Write MODE and follow the switch to its end."""
        record = await self.write_mode(tso, ssbd)
        await self.follow(record)
        return record

    async def write_mode(self, tso, ssbd):
        """Write MODE; a switch still pending is taken over by this one."""
        harness = self.harness
        if self.tso is None:
            await self.read_state()
        record = Switch(tso, ssbd)
        access = harness.registers.write(MODE_ADDRESS, (MODE_TSO if tso else 0) | (MODE_SSBD if ssbd else 0))
        await until(harness, lambda: access.done, 4000, "MODE write")
        if access.error:
            raise AssertionError(f"the MODE write at cycle {access.issued} was refused")
        record.accepted = access.issued
        if self.switches and self.switches[-1].shown is None:
            self.switches[-1].superseded = True
            coverage.sample_switch("write_while_pending")
        self.switches.append(record)
        if tso != self.tso:
            coverage.sample_switch("to_tso" if tso else "to_rvwmo")
        if ssbd != self.ssbd:
            coverage.sample_switch("ssbd_on" if ssbd else "ssbd_off")
        if harness.scoreboard.unwritten() or any(u.op.is_store and not u.is_fence for u in harness.core.live()):
            coverage.sample_switch("switch_with_stores_pending")
        if self.fenced:
            coverage.sample_switch("switch_in_fenced_map")
        self.tso, self.ssbd = tso, ssbd
        return record

    async def follow(self, record, reads=None):
        """Poll STATUS until it shows the switch's values with SWITCHING clear, or for reads reads."""
        harness = self.harness
        tso, ssbd = record.tso, record.ssbd
        want = (STATUS_TSO if tso else 0) | (STATUS_SSBD if ssbd else 0)
        while record.shown is None and (reads is None or reads > 0):
            if reads is not None:
                reads -= 1
            status = await register(harness, STATUS)
            self.observe_switch(status)
            if harness.env.cycle - record.accepted > 40000:
                raise AssertionError(f"STATUS shows {status.rdata:#x} 40000 cycles after the MODE write, {want:#x} expected")
        if record.shown is not None:
            harness.log.info("MODE write at cycle %d: TSO %d SSBD %d shown at cycle %d", record.accepted, int(tso), int(ssbd), record.shown)
        return record

    def observe_switch(self, status):
        """Note what a STATUS read shows of the switch under way, if any."""
        if not self.switches or self.switches[-1].shown is not None:
            return
        record = self.switches[-1]
        want = (STATUS_TSO if record.tso else 0) | (STATUS_SSBD if record.ssbd else 0)
        shown = status.rdata & (STATUS_TSO | STATUS_SSBD)
        switching = bool(status.rdata & STATUS_SWITCHING)
        if not switching and shown == want:
            record.shown = status.issued
            return
        record.last_old = status.issued
        if not switching:
            self.failures.append(
                f"STATUS {status.rdata:#x} at cycle {status.issued} shows neither the new mode nor SWITCHING "
                f"after the MODE write at cycle {record.accepted}"
            )

    def judge_switches(self):
        """Place each switch against the WRITE_ACK of its last older store, once every store has committed.

        A flush that removes stores older than the point moves the point back,
        and the switch cannot end before it, so its cycle counts like a WRITE_ACK.
        """
        acks = self.acks
        for record in self.switches:
            if record.superseded:
                continue
            older = acks.older_than(record.accepted)
            record.stores = len(older)
            if any(acks.first_dispatched[seq] <= record.accepted < cycle for seq, cycle in acks.dispatched.items()):
                coverage.sample_switch("point_moved_by_flush")
            carried = [acks.carrying(seq) for seq in older]
            earliest = [acks.ack_of(first) for first, _ in carried]
            latest = [acks.ack_of(last) for _, last in carried]
            if any(cycle is None for cycle in latest):
                missing = [seq for seq, cycle in zip(older, latest) if cycle is None]
                self.failures.append(f"switch at cycle {record.accepted}: older stores {missing[:6]} have no WRITE_ACK")
                continue
            moves = acks.point_moves(record.accepted, record.shown)
            if moves:
                record.moved = moves[-1]
            record.earliest = max([record.accepted] + earliest)
            record.acked = max([record.accepted] + latest)
            record.latest = max([record.acked] + [cycle for cycle, _ in moves])
            if record.shown <= record.earliest and record.earliest > record.accepted:
                self.failures.append(
                    f"switch at cycle {record.accepted} shown in STATUS at cycle {record.shown}, before the WRITE_ACK "
                    f"of its last older store at cycle {record.earliest}"
                )
            if record.last_old is not None and record.last_old >= record.latest + SWITCH_TARGET:
                self.failures.append(
                    f"switch at cycle {record.accepted}: STATUS had not shown its end at cycle {record.last_old}, "
                    f"{record.last_old - record.latest} cycles after the last older WRITE_ACK, flush moving the point "
                    f"or the write (cycle {record.latest})"
                )
        if self.switches:
            self.failures += acks.failures

    def report_switches(self):
        if not self.switches:
            return
        self.judge_switches()
        log = self.harness.log
        for record in self.switches:
            if record.latest is None or record.superseded:
                continue
            note = "" if record.earliest == record.acked else f", WRITE_ACK between cycles {record.earliest} and {record.acked}"
            if record.moved is not None:
                note += f", point moved back by a {record.moved[1].replace('_', '-')} flush in cycle {record.moved[0]}"
            log.info(
                "switch to %s, SSBD %s: written at %d, %d older stores, last older WRITE_ACK at %d%s, STATUS at %d, %d cycles",
                "TSO" if record.tso else "RVWMO",
                "on" if record.ssbd else "off",
                record.accepted,
                record.stores,
                record.acked,
                note,
                record.shown,
                record.time(),
            )
        times = [record.time() for record in self.switches if record.latest is not None and not record.superseded]
        if times:
            log.info(
                "switch time over %d switches: max %d, mean %.1f cycles after the last older WRITE_ACK or flush, target %d",
                len(times),
                max(times),
                sum(times) / len(times),
                SWITCH_TARGET,
            )

    # Bank fences
    async def fence(self, fenced, write_again=False, trigger=None):
        """Write BANKS, once trigger() holds if given, and follow the fence to its end."""
        harness = self.harness
        if self.fenced is None:
            await self.read_state()
        record = Fence(fenced)
        l2 = harness.l2
        if trigger is not None:
            await until(harness, lambda: trigger() or harness.core.done(), 20000, "the fence's trigger")
        self.issue_seen = {}
        self.watch_issue = True
        access = harness.registers.write(BANKS_ADDRESS, BANKS_FENCED if fenced else 0)
        await until(harness, lambda: access.done, 4000, "BANKS write")
        if access.error:
            self.watch_issue = False
            raise AssertionError(
                f"the BANKS write at cycle {access.issued} was refused "
                f"({sum(len(fills) for fills in l2.unsent_fills.values())} READs in flight)"
            )
        record.accepted = access.issued
        record.reads_in_flight = sum(len(fills) for fills in l2.unsent_fills.values())
        record.offers_pending = sum(1 for uop in harness.core.ports if uop is not None)
        self.fences.append(record)
        coverage.sample_fence("to_two_banks" if fenced else "to_four_banks")
        if record.reads_in_flight:
            coverage.sample_fence("fill_in_flight")
        if record.reads_in_flight >= 16:
            coverage.sample_fence("all_mshrs_busy")
        if record.offers_pending:
            coverage.sample_fence("issue_offered_at_fence")
        if self.switches and self.switches[-1].shown is None:
            coverage.sample_fence("fence_during_switch")

        # Issue on the new map's ports; issue is closed until the fence ends
        harness.core.set_banks(2 if fenced else 4)
        self.fenced = fenced
        probes_before = l2.stats["probes"]
        fills_before = l2.stats["fills"]
        while True:
            if write_again and record.refused_write is None:
                again = await register(harness, BANKS_ADDRESS, 0 if fenced else BANKS_FENCED)
                record.refused_write = again
                coverage.sample_fence("write_while_fencing")
            status = await register(harness, STATUS)
            self.observe_switch(status)
            if not status.rdata & STATUS_FENCING:
                record.done = status.issued
                break
            record.last_fencing = status.issued
            if harness.env.cycle - record.accepted > 40000:
                self.watch_issue = False
                raise AssertionError(f"STATUS.FENCING still set 40000 cycles after the BANKS write at cycle {record.accepted}")
        self.watch_issue = False
        if l2.stats["probes"] > probes_before:
            coverage.sample_fence("probe_during_fence")
        if l2.stats["fills"] > fills_before:
            coverage.sample_fence("fill_during_fence")

        # Check the status, the refused write and the closed issue ports
        active = (status.rdata >> STATUS_BANKS_SHIFT) & 0xF
        want = FENCED_BANKS[self.variant] if fenced else FULL_BANKS
        if active != want:
            self.failures.append(f"fence at cycle {record.accepted}: STATUS shows active banks {active:#x}, {want:#x} expected")
        if record.last_fencing is None and record.done > record.accepted + 2:
            self.failures.append(f"fence at cycle {record.accepted}: no STATUS read showed FENCING")
        if record.refused_write is not None:
            again = record.refused_write
            if record.last_fencing is not None and again.issued < record.last_fencing and not again.error:
                self.failures.append(f"BANKS write at cycle {again.issued}, during the fence, was not refused")
            if again.issued < record.last_fencing:
                coverage.sample_fence("write_while_fencing_refused")
        banks = await register(harness, BANKS_ADDRESS)
        if banks.rdata != (BANKS_FENCED if fenced else 0):
            self.failures.append(f"BANKS reads {banks.rdata:#x} after the fence at cycle {record.accepted}")
        last = record.last_fencing if record.last_fencing is not None else record.accepted
        offered = 0
        for cycle in range(record.accepted + 1, last + 1):
            if cycle not in self.issue_seen:
                self.failures.append(f"issue ports not sampled in cycle {cycle}, during the fence written at cycle {record.accepted}")
                break
            ready, valid = self.issue_seen[cycle]
            offered += bool(valid)
            if ready:
                self.failures.append(
                    f"issue_ready_o is {ready:#x} in cycle {cycle}, during the fence written at cycle {record.accepted}"
                    + (" and a µop was accepted" if ready & valid else "")
                )
                break
        harness.log.info(
            "BANKS write at cycle %d to the %s map: %d READs in flight, FENCING clear at cycle %d, %d cycles; "
            "issue_ready_o low in cycles %d to %d, with µops offered in %d of them",
            record.accepted,
            "two-bank" if fenced else "four-bank",
            record.reads_in_flight,
            record.done,
            record.time(),
            record.accepted + 1,
            last,
            offered,
        )
        return record

    def report_fences(self):
        if not self.fences:
            return
        for record in self.fences:
            if record.last_fencing is not None and record.last_fencing >= record.accepted + FENCE_TARGET:
                self.failures.append(
                    f"fence at cycle {record.accepted}: STATUS.FENCING still set at cycle {record.last_fencing}, "
                    f"{record.last_fencing - record.accepted} cycles after the write"
                )
        times = [record.time() for record in self.fences]
        self.harness.log.info(
            "fence time over %d fences: max %d, mean %.1f cycles from the BANKS write, target %d",
            len(times),
            max(times),
            sum(times) / len(times),
            FENCE_TARGET,
        )

    # Random changes under traffic
    def start(self, rng, until_done, gaps=(40, 400), fences=False, modes=True):
        """Change MODE (and BANKS) at random points until until_done() holds."""

        async def run():
            await self.read_state()
            while not until_done() and not self.stopping:
                target = self.harness.env.cycle + rng.randint(*gaps)
                await until(self.harness, lambda: self.harness.env.cycle >= target or until_done(), gaps[1] + 10, "gap")
                if until_done() or self.stopping:
                    break
                if fences and (not modes or rng.random() < 0.35):
                    if modes and rng.random() < 0.3:
                        # Fence while a switch is pending
                        record = await self.write_mode(not self.tso, self.ssbd)
                        await self.fence(not self.fenced)
                        await self.follow(record)
                    else:
                        await self.fence(not self.fenced)
                elif rng.random() < 0.6:
                    await self.switch(not self.tso, self.ssbd)
                else:
                    await self.switch(self.tso, not self.ssbd)

        self.task = cocotb.start_soon(run())
        return self.task

    def running(self):
        """False once the random changes have ended; raises what ended them."""
        if self.task is not None and self.task.done():
            self.task.result()
            return False
        return True

    async def stop(self):
        self.stopping = True
        if self.task is not None:
            await self.task

    def report(self):
        """Judge and print every switch and fence once; call when every store has been acknowledged."""
        if self.reported:
            return
        self.reported = True
        self.report_switches()
        self.report_fences()

    def finish(self):
        """Report, then fail on any reconfiguration failure."""
        self.report()
        for text in self.failures[:8]:
            self.harness.log.error(text)
        if self.failures:
            raise AssertionError(f"{len(self.failures)} reconfiguration failures: " + "; ".join(self.failures[:4]))


def line_runs(harness):
    """For each line, the bytes of the committed stores that write it in program order, as (seq, mask, bytes).

    A store is one item per line, so the bytes of a store that crosses an
    aligned 8-byte granule inside one line must leave in one WRITE, and a
    store that crosses a line is one item in each of its two lines.
    """
    core = harness.core
    parts = {}
    for seq in sorted(core.retired_stores):
        uop = core.retired_stores[seq]
        for index, pa in enumerate(core.outcomes[seq].pas):
            line, offset = divmod(pa, LINE_BYTES)
            mask, data = parts.setdefault(line, {}).get(seq, (0, {}))
            data[offset] = (uop.op.data >> (8 * index)) & 0xFF
            parts[line][seq] = (mask | 1 << offset, data)
    return {line: [(seq, *parts[line][seq]) for seq in sorted(parts[line])] for line in parts}


def run_ends(stores, start, mask, data):
    """Ends of the runs of stores from start whose merged bytes are exactly one WRITE."""
    ends = set()
    merged_mask = 0
    merged = {}
    for end in range(start, len(stores)):
        _, part_mask, part_data = stores[end]
        merged_mask |= part_mask
        merged.update(part_data)
        if merged_mask & ~mask:
            break
        if merged_mask == mask and all(data[offset] == value for offset, value in merged.items()):
            ends.add(end + 1)
    return ends


def describe_line(harness, line, stores, items):
    """The stores and WRITEs of one line, for a failure message."""
    core = harness.core
    parts = []
    for seq, mask, data in stores:
        uop = core.retired_stores[seq]
        parts.append(f"store #{seq} mask {mask:#x} committed at {getattr(uop, 'commit_cycle', None)}")
    writes = [f"WRITE at {cycle} mask {mask:#x}" for _, cycle, mask, _ in items]
    return ", ".join(parts) + "; " + ", ".join(writes)


def match_write_log(harness):
    """Match the L2's WRITEs of each line with the committed stores of that line.

    Each WRITE of a line must carry a run of the line's committed store parts
    that follows the run of the previous WRITE, in program order, with the
    merged bytes of that run, and every part must be carried exactly once. A
    lost, repeated or reordered store therefore fails. Equal stores can leave the
    split open, so every split that fits and ends with every store carried is
    kept. Returns the failures and, for each store, the first WRITE (counted
    from 1 in acceptance order) that may carry it and the first that
    certainly does.
    """
    runs = line_runs(harness)
    writes = {}
    for number, (cycle, line, mask, data) in enumerate(harness.l2.write_log, start=1):
        writes.setdefault(line, []).append((number, cycle, mask, data))
    failures = []
    carried = {}
    for line, items in writes.items():
        stores = runs.get(line, [])

        # Walk forward over every split that fits
        states = [{0}]
        for number, cycle, mask, data in items:
            after = set()
            for start in states[-1]:
                after |= run_ends(stores, start, mask, data)
            if not after:
                failures.append(
                    f"WRITE of line {line:#x} at cycle {cycle} (mask {mask:#018x}) carries no run of its committed stores "
                    f"after {sorted(states[-1])} of them; "
                    + describe_line(harness, line, stores, items)
                )
                break
            states.append(after)
        else:
            if len(stores) not in states[-1]:
                failures.append(f"line {line:#x}: {len(stores)} committed stores, the WRITEs carried {sorted(states[-1])}")
                continue

            # Keep only the splits that end with every store carried
            kept = [set() for _ in states]
            kept[-1] = {len(stores)}
            for index in range(len(items), 0, -1):
                number, cycle, mask, data = items[index - 1]
                kept[index - 1] = {start for start in states[index - 1] if run_ends(stores, start, mask, data) & kept[index]}
            for position, (seq, _, _) in enumerate(stores):
                possible = next(items[index - 1][0] for index in range(1, len(kept)) if max(kept[index]) > position)
                certain = next(items[index - 1][0] for index in range(1, len(kept)) if min(kept[index]) > position)
                first, last = carried.get(seq, (0, 0))
                carried[seq] = (max(first, possible), max(last, certain))
    for line, stores in runs.items():
        if line not in writes and stores:
            failures.append(f"line {line:#x}: {len(stores)} committed stores and no WRITE")
    return failures, carried


def check_write_log(harness):
    """Failures of the write log against the committed stores, with a summary line."""
    failures, _ = match_write_log(harness)
    runs = line_runs(harness)
    harness.log.info(
        "write log: %d WRITEs against the %d committed stores of %d lines%s",
        len(harness.l2.write_log),
        len({seq for stores in runs.values() for seq, _, _ in stores}),
        len(runs),
        ", every store carried once and in program order" if not failures else f", {len(failures)} failures",
    )
    return failures
