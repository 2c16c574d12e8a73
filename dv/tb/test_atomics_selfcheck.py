# Self-tests of the atomics flow of the core model

import random

import pytest

from ..model.refmodel import AMO, LOAD, LR, SC, STORE, MemOp, extend, fence, fence_tso
from . import streams
from .behavioural import BehaviouralLsu, age
from .core import CoreConfig
from .env import BenchError
from .selfcheck import build, run
from .structs import (
    COMMIT,
    L2_AMO,
    L2_AMO_RESP,
    L2_REQ,
    L2_RSP,
    L2_WRITE_ACK,
    LINE_BYTES,
    MEM_AMO,
    MEM_FENCE,
    MEM_FENCE_TSO,
    MEM_LR,
    MEM_SC,
    int_to_bytes,
)

ATOMIC_OPS = (MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO)


class AtomicLsu(BehaviouralLsu):
    """The behavioural LSU with LR, SC, AMO and fences executed at the go.

    Every atomic waits for the drain to empty, an AMO is performed by the L2,
    and the reservation names a line.
    """

    def reset(self):
        super().reset()
        self.records = {}
        self.reservation = None
        self.amo_request = None
        self.amo_shown = False
        self.amo_record = None
        self.writes_out = 0

    def dispatched(self, slot, identifiers, entry):
        if slot.op in ATOMIC_OPS:
            self.records[slot.rob_id] = {"op": slot.op, "entry": entry, "size": 1 << slot.size, "amo_op": slot.amo_op, "va": None}

    def robs_without_entry(self):
        return {rob for rob, record in self.records.items() if record["op"] in (MEM_FENCE, MEM_FENCE_TSO) and not record.get("done")}

    def execute(self, item, cycle):
        uop = item["uop"]
        # Match an LR by its LQ id and kind, an SC or AMO by both identifiers
        for rob, record in self.records.items():
            entry = record["entry"]
            ids = entry["lq_id"] == uop.lq_id and entry["sq_id"] == uop.sq_id
            if record["op"] == MEM_LR and entry is self.loads.get(uop.lq_id) and not uop.is_store:
                break
            if record["op"] == MEM_AMO and entry is self.loads.get(uop.lq_id) and ids and uop.is_store:
                break
            if record["op"] == MEM_SC and entry is self.stores.get(uop.sq_id) and ids and uop.is_store:
                break
        else:
            return False
        record["va"] = item["va"]
        record["data"] = uop.store_data
        if item["va"] % record["size"]:
            cause = 4 if record["op"] == MEM_LR else 6
            self.finish(rob, exception=1, cause=cause, tval=item["va"])
        return True

    def finish(self, rob, **fields):
        self.records[rob]["done"] = True
        self.completions.append(("other", rob, fields))

    def squash_younger(self, record):
        """Redispatch the oldest younger load that read the line before the AMO or SC wrote it."""
        line = record["va"] // LINE_BYTES
        boundary = age(record["entry"]["lq_id"], 9, self.lq_head)
        victims = [
            load
            for load in self.loads.values()
            if load["executed"] and age(load["lq_id"], 9, self.lq_head) > boundary
            and load["va"] // LINE_BYTES <= line <= (load["va"] + load["size"] - 1) // LINE_BYTES
        ]
        if victims:
            oldest = min(victims, key=lambda load: age(load["lq_id"], 9, self.lq_head))
            if self.redispatch is None or age(oldest["lq_id"], 9, self.lq_head) < age(self.redispatch["lq_id"], 9, self.lq_head):
                self.redispatch = oldest

    def idle_drain(self):
        quiet = not self.drain and self.write_pending is None and self.writes_out == 0
        return quiet and self.amo_request is None and self.amo_record is None

    def old_value(self, record):
        load = {"va": record["va"], "size": record["size"], "unsigned": False, "sq_id": record["entry"]["sq_id"]}
        return self._older_store_bytes(load)

    def decide(self, rob, record):
        op = record["op"]
        if op in (MEM_FENCE, MEM_FENCE_TSO):
            if self.idle_drain():
                self.finish(rob)
            return
        if record["va"] is None or not self.idle_drain():
            return
        line = record["va"] // LINE_BYTES
        if op == MEM_LR:
            self.reservation = line
            self.finish(rob, value=self.old_value(record))
        elif op == MEM_SC:
            success = self.reservation == line
            self.reservation = None
            entry = record["entry"]
            if success:
                entry.update(va=record["va"], size=record["size"], data=record["data"], executed=True)
                self.squash_younger(record)
            else:
                entry["no_write"] = True
            self.finish(rob, value=0 if success else 1)
        else:
            size_code = 2 if record["size"] == 4 else 3
            self.amo_request = L2_REQ.pack(
                op=L2_AMO,
                line=line,
                amo_op=record["amo_op"],
                amo_size=size_code,
                amo_offset=record["va"] % LINE_BYTES,
                amo_operand=record["data"] & ((1 << (8 * record["size"])) - 1),
            )
            record["started"] = True
            self.amo_record = rob

    def outputs(self):
        super().outputs()
        bus = self.bus
        self.amo_shown = False
        if bus.get("rst_ni") and bus.get("link_ready_i") and self.write_pending is None and self.amo_request is not None:
            bus.set("l2_req_valid_o", 1)
            bus.set("l2_req_o", self.amo_request)
            self.amo_shown = True

    def clock(self, cycle):
        bus = self.bus
        if bus.get("rst_ni") and self.write_pending is not None and bus.get("l2_req_ready_i"):
            self.writes_out += 1
        super().clock(cycle)
        if not bus.get("rst_ni"):
            return
        if bus.get("l2_rsp_valid_i") and L2_RSP.unpack(bus.get("l2_rsp_i")).op == L2_WRITE_ACK:
            self.writes_out -= 1
        if self.amo_shown and bus.get("l2_req_ready_i"):
            self.amo_request = None
        if bus.get("l2_rsp_valid_i"):
            response = L2_RSP.unpack(bus.get("l2_rsp_i"))
            if response.op == L2_AMO_RESP and self.amo_record is not None:
                rob = self.amo_record
                record = self.records[rob]
                offset = record["va"] % LINE_BYTES
                data = int_to_bytes(response.data)[offset : offset + record["size"]]
                self.amo_record = None
                if response.error:
                    self.finish(rob, exception=1, cause=7, tval=record["va"])
                else:
                    self.squash_younger(record)
                    self.finish(rob, value=extend(int.from_bytes(data, "little"), record["size"], False))
        commit = COMMIT.unpack(bus.get("commit_i"))
        record = self.records.get(commit.go_rob_id) if commit.go else None
        if record is not None and not record.get("done") and not record.get("started"):
            self.decide(commit.go_rob_id, record)


class WrongAmoLsu(AtomicLsu):
    """Returns the new value of an AMO instead of the old one."""

    def finish(self, rob, **fields):
        if self.records[rob]["op"] == MEM_AMO and "value" in fields:
            fields["value"] ^= 1
        super().finish(rob, **fields)


class AlwaysScLsu(AtomicLsu):
    """Lets every SC succeed."""

    def decide(self, rob, record):
        if record["op"] == MEM_SC and record["va"] is not None:
            self.reservation = record["va"] // LINE_BYTES
        super().decide(rob, record)


def atomic_program(seed, count=400):
    rng = random.Random(seed)
    lines = streams.line_pool(rng, 8, span_pages=2)
    program = []
    for _ in range(count):
        line = rng.choice(lines)
        size = rng.choice((4, 8))
        va = line + size * rng.randrange(LINE_BYTES // size)
        roll = rng.random()
        if roll < 0.3:
            program.append(MemOp(LOAD, va, size, is_unsigned=rng.random() < 0.5))
        elif roll < 0.5:
            program.append(MemOp(STORE, va, size, rng.getrandbits(8 * size)))
        elif roll < 0.7:
            program.append(MemOp(AMO, va, size, rng.getrandbits(8 * size), amo_op=rng.randrange(9), aq=rng.random() < 0.3))
        elif roll < 0.9:
            program.append(MemOp(LR, va, size))
            if rng.random() < 0.2:
                program.append(MemOp(LR, rng.choice(lines), 8))
            program.append(MemOp(SC, va if rng.random() < 0.8 else va ^ 64, size, rng.getrandbits(8 * size)))
        elif roll < 0.95:
            program.append(rng.choice((fence(), fence_tso())))
        else:
            program.append(MemOp(rng.choice((LR, SC, AMO)), va + 2, size, 1))
    return program


@pytest.mark.parametrize("seed", [1, 2])
def test_atomics_with_behavioural_lsu(seed):
    program = atomic_program(seed)
    harness, lsu = build(seed, streams.plain_stream(program), program, lsu_class=AtomicLsu, core=CoreConfig(hold_behind_sc=True, go_delay=(0, 3)))
    run(harness, lsu)
    stats = harness.core.stats
    sc_results = [harness.outcomes[seq].value for seq, op in enumerate(program) if op.kind == SC and not harness.outcomes[seq].faults]
    print(f"seed {seed}: {stats['atomics_committed']} atomics committed, {stats['traps']} traps, SC results {sc_results.count(0)} pass {sc_results.count(1)} fail")
    assert stats["atomics_committed"] > 100
    assert stats["traps"] > 5
    assert 0 < sc_results.count(1) < len(sc_results)
    assert harness.l2.stats["amos"] > 50


@pytest.mark.parametrize("broken, message", [(WrongAmoLsu, "AMO old value"), (AlwaysScLsu, "SC result|L2 WRITE|final memory")])
def test_checks_catch_a_broken_atomic(broken, message):
    program = atomic_program(3, 200)
    harness, lsu = build(3, streams.plain_stream(program), program, lsu_class=broken, core=CoreConfig(hold_behind_sc=True))
    with pytest.raises(BenchError, match=message):
        run(harness, lsu)
