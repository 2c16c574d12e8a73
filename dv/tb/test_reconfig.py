# Self-tests of the switch and write-log checks

import logging
from types import SimpleNamespace

from dv.model.refmodel import STORE, MemOp
from dv.tb.reconfig import SWITCH_TARGET, Reconfigurer, Switch, check_write_log, match_write_log

LINE = 0x2000_0000


def bench():
    env = SimpleNamespace(cycle=0, cycle_hooks=[], bus=None)
    core = SimpleNamespace(listeners=[], retired_stores={}, outcomes={})
    l2 = SimpleNamespace(listeners=[], write_log=[])
    scoreboard = SimpleNamespace(values={}, position={})
    return SimpleNamespace(env=env, core=core, l2=l2, scoreboard=scoreboard, log=logging.getLogger("test_reconfig"))


def switch(accepted, shown, last_old):
    record = Switch(True, False)
    record.accepted = accepted
    record.shown = shown
    record.last_old = last_old
    return record


def judged(stores, acks, switches, flushes=()):
    """stores maps a store to its dispatch cycle and the number of the WRITE that carried it.

    flushes are (cycle, oldest dispatch cycle of the stores removed, kind).
    """
    harness = bench()
    reconf = Reconfigurer(harness)
    reconf.acks.flushes = list(flushes)
    reconf.acks.dispatched = {seq: cycle for seq, (cycle, _) in stores.items()}
    reconf.acks.first_dispatched = dict(reconf.acks.dispatched)
    reconf.acks.carried = {seq: (write, write) for seq, (_, write) in stores.items()}
    reconf.acks.ack_cycles = acks
    reconf.switches = switches
    reconf.judge_switches()
    return reconf.failures


def test_switch_in_time_passes():
    assert judged({1: (10, 1)}, [50], [switch(20, 52, 50)]) == []


def test_switch_before_the_ack_fails():
    failures = judged({1: (10, 1)}, [50], [switch(20, 46, 44)])
    assert len(failures) == 1 and "before the WRITE_ACK" in failures[0]


def test_late_switch_fails():
    failures = judged({1: (10, 1)}, [50], [switch(20, 52 + SWITCH_TARGET, 50 + SWITCH_TARGET)])
    assert len(failures) == 1 and "had not shown its end" in failures[0]


def test_younger_store_does_not_count():
    # Dispatched again after the write, as after a flush, so it is younger
    assert judged({1: (10, 1), 2: (30, 2)}, [50, 200], [switch(20, 52, 50)]) == []


def test_store_dispatched_with_the_write_counts():
    failures = judged({1: (20, 1)}, [90], [switch(20, 52, 50)])
    assert len(failures) == 1


def test_flush_moving_the_point_counts():
    # Older stores flushed in cycle 120 held the switch until then
    assert judged({1: (10, 1)}, [50], [switch(20, 124, 122)], [(120, 15, "redispatch")]) == []


def test_late_switch_after_a_flush_fails():
    failures = judged({1: (10, 1)}, [50], [switch(20, 124 + SWITCH_TARGET, 122 + SWITCH_TARGET)], [(120, 15, "wrong_path")])
    assert len(failures) == 1 and "had not shown its end" in failures[0]


def test_flush_of_younger_stores_does_not_count():
    failures = judged({1: (10, 1)}, [50], [switch(20, 124, 122)], [(120, 30, "redispatch")])
    assert len(failures) == 1 and "had not shown its end" in failures[0]


def log_bench(stores, writes):
    harness = bench()
    for seq, (offset, size, data) in enumerate(stores):
        op = MemOp(STORE, LINE + offset, size, data)
        harness.core.retired_stores[seq] = SimpleNamespace(op=op)
        harness.core.outcomes[seq] = SimpleNamespace(pas=[LINE + offset + index for index in range(size)])
    for cycle, parts in enumerate(writes):
        mask = 0
        data = bytearray(64)
        for seq in parts:
            offset, size, value = stores[seq]
            for index in range(size):
                mask |= 1 << (offset + index)
                data[offset + index] = (value >> (8 * index)) & 0xFF
        harness.l2.write_log.append((cycle, LINE // 64, mask, bytes(data)))
    return check_write_log(harness)


STORES = [(0, 8, 0x1111111111111111), (0, 4, 0x22222222), (16, 2, 0x3333)]


def test_write_log_in_order_passes():
    assert log_bench(STORES, [[0, 1], [2]]) == []
    assert log_bench(STORES, [[0], [1], [2]]) == []


def test_write_log_lost_store_fails():
    assert log_bench(STORES, [[0, 1]])


def test_write_log_repeated_store_fails():
    assert log_bench(STORES, [[0], [0], [1], [2]])


def test_write_log_reordered_stores_fail():
    assert log_bench(STORES, [[1], [0], [2]])
    assert log_bench(STORES, [[2], [0, 1]])


def test_equal_stores_leave_the_carrying_write_open():
    stores = [(0, 8, 0x1111111111111111), (0, 8, 0x1111111111111111)]
    assert log_bench(stores, [[0], [1]]) == []
    assert log_bench(stores, [[0, 1]]) == []


def test_carrying_write_of_each_store():
    harness = bench()
    stores = [(0, 8, 0x1111111111111111), (0, 4, 0x22222222), (16, 2, 0x3333)]
    for seq, (offset, size, data) in enumerate(stores):
        harness.core.retired_stores[seq] = SimpleNamespace(op=MemOp(STORE, LINE + offset, size, data))
        harness.core.outcomes[seq] = SimpleNamespace(pas=[LINE + offset + index for index in range(size)])
    harness.l2.write_log = [(0, LINE // 64, 0xFF, bytes([0x22] * 4 + [0x11] * 4) + bytes(56)), (1, LINE // 64, 0x3 << 16, bytes(16) + b"\x33\x33" + bytes(46))]
    failures, carried = match_write_log(harness)
    assert failures == []
    assert carried == {0: (1, 1), 1: (1, 1), 2: (2, 2)}


def split_bench(stores, writes):
    """stores are (address, size, data); writes are (line, mask, bytes) in acceptance order."""
    harness = bench()
    for seq, (address, size, data) in enumerate(stores):
        harness.core.retired_stores[seq] = SimpleNamespace(op=MemOp(STORE, address, size, data))
        harness.core.outcomes[seq] = SimpleNamespace(pas=[address + index for index in range(size)])
    harness.l2.write_log = [(cycle, line, mask, data) for cycle, (line, mask, data) in enumerate(writes)]
    return match_write_log(harness)


def test_split_store_inside_a_line_in_one_write_passes():
    stores = [(LINE, 2, 0x4444), (LINE + 5, 4, 0x55555555), (LINE + 16, 4, 0x66666666)]
    first = bytes([0x44, 0x44, 0, 0, 0, 0x55, 0x55, 0x55, 0x55]) + bytes(55)
    second = bytes(16) + bytes([0x66] * 4) + bytes(44)
    failures, carried = split_bench(stores, [(LINE // 64, 0x1E3, first), (LINE // 64, 0xF0000, second)])
    assert failures == []
    assert carried == {0: (1, 1), 1: (1, 1), 2: (2, 2)}


def test_split_store_inside_a_line_in_two_writes_fails():
    stores = [(LINE, 2, 0x4444), (LINE + 5, 4, 0x55555555), (LINE + 16, 4, 0x66666666)]
    first = bytes([0x44, 0x44, 0, 0, 0, 0x55, 0x55, 0x55]) + bytes(56)
    second = bytes(8) + bytes([0x55]) + bytes(7) + bytes([0x66] * 4) + bytes(44)
    failures, _ = split_bench(stores, [(LINE // 64, 0xE3, first), (LINE // 64, 0xF0100, second)])
    assert len(failures) == 1 and "carries no run" in failures[0]


def test_line_crossing_store_in_two_writes_passes():
    stores = [(LINE + 62, 4, 0x77777777)]
    first = bytes(62) + bytes([0x77, 0x77])
    second = bytes([0x77, 0x77]) + bytes(62)
    failures, carried = split_bench(stores, [(LINE // 64, 0x3 << 62, first), (LINE // 64 + 1, 0x3, second)])
    assert failures == []
    assert carried == {0: (2, 2)}
