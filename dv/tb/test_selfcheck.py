# Testbench self-tests against the behavioural LSU

import random

import pytest

from dv.model import litmus
from dv.model.refmodel import LOAD, STORE, MemOp
from dv.tb import coverage, streams
from dv.tb.behavioural import BehaviouralLsu
from dv.tb.core import CoreConfig
from dv.tb.env import BenchError
from dv.tb.l2 import L2Config, L2Model
from dv.tb.selfcheck import build, run
from dv.tb.signals import SignalBus
from dv.tb.structs import (
    ISSUE,
    L2_FILL,
    L2_PROBE,
    L2_READ,
    L2_REQ,
    L2_RSP,
    L2_WRITE,
    L2_WRITE_ACK,
    PORT_WIDTHS,
    lq_inc,
    pack_array,
    sq_inc,
    unpack_array,
)
from dv.tb.env import Env
from dv.model.memory import Memory


def test_struct_round_trip():
    word = ISSUE.pack(is_store=1, size=3, lq_id=0x1AB, sq_id=0x7F, base=(1 << 64) - 1, offset=0x800, pred_bank=2)
    fields = ISSUE.unpack(word)
    assert (fields.is_store, fields.size, fields.lq_id, fields.sq_id, fields.offset, fields.pred_bank) == (
        1, 3, 0x1AB, 0x7F, 0x800, 2)
    assert fields.base == (1 << 64) - 1
    assert ISSUE.width == 166
    assert unpack_array(pack_array([1, 2, 3, 4], 9), 9, 4) == [1, 2, 3, 4]
    with pytest.raises(ValueError):
        ISSUE.pack(size=4)


def test_identifier_wrap():
    assert lq_inc(159, 160) == 0x100
    assert lq_inc(0x100 | 159, 160) == 0
    assert sq_inc(111, 112) == 0x80
    assert sq_inc(5, 112) == 6


class L2Bench:
    """Drives the L2 model's ports by hand."""

    def __init__(self, **config):
        self.bus = SignalBus(PORT_WIDTHS)
        self.env = Env(self.bus, seed=3)
        self.memory = Memory(3)
        self.l2 = self.env.add(L2Model(self.env, self.memory, L2Config(request_ready=1.0, **config)))
        self.seen = []
        self.bus.set("link_active_o", 0)
        self.step()
        self.bus.set("link_active_o", 1)
        self.bus.set("l2_rsp_ready_o", 1)
        for _ in range(12):
            self.step()

    def step(self, request=None, ack=False):
        self.env.drive_all()
        self.bus.set("l2_req_valid_o", int(request is not None))
        self.bus.set("l2_req_o", request or 0)
        self.bus.set("probe_ack_o", int(ack))
        if self.bus.get("l2_rsp_valid_i"):
            self.seen.append((self.env.cycle, L2_RSP.unpack(self.bus.get("l2_rsp_i"))))
        accepted = request is not None and self.bus.get("l2_req_ready_i")
        self.env.sample_all()
        return accepted

    def send(self, request):
        while not self.step(request):
            pass


def test_l2_read_fill_latency_and_write_order():
    bench = L2Bench(latency=20)
    line = 0x8000_0000 // 64
    start = bench.env.cycle + 1
    bench.send(L2_REQ.pack(op=L2_READ, line=line, alias_bits=0, mshr_id=5))
    data = bytearray(64)
    data[3] = 0x77
    bench.send(L2_REQ.pack(op=L2_WRITE, line=line + 1, data=int.from_bytes(data, "little"), mask=1 << 3))
    bench.send(L2_REQ.pack(op=L2_WRITE, line=line, data=0, mask=1))
    for _ in range(30):
        bench.step()
    ops = [(cycle, rsp.op, rsp.line if rsp.op != L2_FILL else rsp.mshr_id) for cycle, rsp in bench.seen]
    assert ops[0][1] == L2_FILL and ops[0][2] == 5 and ops[0][0] - start >= 20
    assert [op for _, op, _ in ops[1:]] == [L2_WRITE_ACK, L2_WRITE_ACK]
    assert bench.memory.read_byte((line + 1) * 64 + 3) == 0x77
    assert bench.memory.read_byte(line * 64) == 0


def test_l2_remote_write_waits_for_probe_ack():
    bench = L2Bench()
    line = 0x8000_1000 // 64
    done = []
    bench.l2.remote_write({line * 64 + 9: 0x42}, on_done=done.append)
    for _ in range(5):
        bench.step()
    probes = [rsp for _, rsp in bench.seen if rsp.op == L2_PROBE]
    assert len(probes) == 1 and probes[0].line == line and probes[0].alias_bits == 0
    assert not done and bench.memory.read_byte(line * 64 + 9) != 0x42 or bench.memory.read_byte(line * 64 + 9) == 0x42 and not done
    bench.step(ack=True)
    assert done and bench.memory.read_byte(line * 64 + 9) == 0x42


def test_l2_alias_probe_precedes_fill_and_fill_then_probe():
    bench = L2Bench(latency=4)
    line = 0x8000_2000 // 64
    bench.send(L2_REQ.pack(op=L2_READ, line=line, alias_bits=1, mshr_id=1))
    for _ in range(6):
        bench.step()
    bench.send(L2_REQ.pack(op=L2_READ, line=line, alias_bits=2, mshr_id=2))
    for _ in range(8):
        bench.step()
    ops = [(rsp.op, rsp.alias_bits) for _, rsp in bench.seen]
    assert ops == [(L2_FILL, 1), (L2_PROBE, 1), (L2_FILL, 2)]
    bench.step(ack=True)

    # A read accepted before the remote write's ack gets old data and a probe after its fill
    bench.seen.clear()
    bench.l2.remote_write({line * 64: 0x99})
    bench.send(L2_REQ.pack(op=L2_READ, line=line, alias_bits=2, mshr_id=3))
    bench.step()
    bench.step(ack=True)
    for _ in range(8):
        bench.step()
    ops = [rsp.op for _, rsp in bench.seen]
    assert ops == [L2_PROBE, L2_FILL, L2_PROBE]
    fill = [rsp for _, rsp in bench.seen if rsp.op == L2_FILL][0]
    assert fill.data & 0xFF != 0x99


def test_l2_link_reset_drops_owed_work():
    bench = L2Bench(latency=10)
    line = 0x8000_3000 // 64
    done = []
    bench.send(L2_REQ.pack(op=L2_READ, line=line, mshr_id=1))
    bench.l2.remote_write({line * 64: 1}, on_done=done.append)
    bench.step()
    bench.bus.set("link_active_o", 0)
    bench.seen.clear()
    for _ in range(3):
        bench.step()
    assert done and bench.bus.get("link_ready_i") == 0
    bench.bus.set("link_active_o", 1)
    for _ in range(30):
        bench.step()
    assert bench.seen == [] and bench.bus.get("link_ready_i") == 1


def random_program(seed, count, lines=12):
    rng = random.Random(seed)
    pool = streams.line_pool(rng, lines, span_pages=2)
    program = streams.random_ops(rng, count, pool, full_length=True, misaligned=0.3)
    return rng, pool, program


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_end_to_end_with_behavioural_lsu(seed):
    rng, pool, program = random_program(seed, 1500)
    stream = streams.with_wrong_path(rng, program, 0.05, pool)
    harness, lsu = build(seed, stream, program, core=CoreConfig(mispredict=0.1))
    run(harness, lsu)
    stats = harness.core.stats
    assert stats["loads_committed"] + stats["stores_committed"] == len(program)
    assert stats["redispatches"] > 0
    assert stats["wrong_path_flushes"] > 0
    assert harness.l2.stats["writes"] >= stats["stores_committed"]


class NoForwardLsu(BehaviouralLsu):
    """Returns memory only, ignoring older stores."""

    def _older_store_bytes(self, load):
        value = 0
        for index in range(load["size"]):
            value |= self.memory.read_byte(load["va"] + index) << (8 * index)
        size = load["size"]
        if not load["unsigned"] and size < 8 and value >> (8 * size - 1):
            value |= ((1 << 64) - 1) ^ ((1 << (8 * size)) - 1)
        return value


class LostStoreLsu(BehaviouralLsu):
    """Drops every tenth committed store."""

    count = 0

    def clock(self, cycle):
        before = len(self.drain)
        super().clock(cycle)
        if len(self.drain) > before:
            LostStoreLsu.count += 1
            if LostStoreLsu.count % 10 == 0:
                self.drain.pop()


class SwappedWriteLsu(BehaviouralLsu):
    """Sends the two oldest drain entries in the wrong order."""

    def outputs(self):
        if self.write_pending is None and len(self.drain) >= 2:
            self.drain[0], self.drain[1] = self.drain[1], self.drain[0]
        super().outputs()


@pytest.mark.parametrize("broken", [NoForwardLsu, LostStoreLsu, SwappedWriteLsu])
def test_checks_catch_a_broken_lsu(broken):
    rng, pool, program = random_program(4, 800, lines=3)
    harness, lsu = build(4, streams.plain_stream(program), program, lsu_class=broken)
    with pytest.raises(BenchError):
        run(harness, lsu)


def test_fault_and_trap_flow():
    program = [MemOp(STORE, 0x8000_0000, 8, 1), MemOp(LOAD, 1 << 60, 8), MemOp(LOAD, 0x8000_0000, 8)]
    harness, lsu = build(5, streams.plain_stream(program), program)
    assert harness.outcomes[1].faults
    with pytest.raises(BenchError, match="committed without the fault"):
        run(harness, lsu)


def test_left_out_litmus_outcomes_fail():
    lb = litmus.lb()
    sb_amo = litmus.sb_amo()
    coverage.sample_litmus(lb, litmus.RVWMO, 0, lb.outcome({"r0": 1, "r1": 0}))
    coverage.sample_amo_litmus(sb_amo, litmus.RVWMO, sb_amo.outcome({"r2": 0, "r0": 1, "r1": 0}))
    with pytest.raises(AssertionError, match="LB r0=1 r1=1"):
        coverage.sample_litmus(lb, litmus.RVWMO, 0, lb.outcome({"r0": 1, "r1": 1}))
    with pytest.raises(AssertionError, match="SB\\+amo r2=0 r0=0 r1=0"):
        coverage.sample_amo_litmus(sb_amo, litmus.RVWMO, sb_amo.outcome({"r2": 0, "r0": 0, "r1": 0}))
