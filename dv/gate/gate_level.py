# Gate-level tests of the synthesized block

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ..model.refmodel import LOAD, STORE, MemOp
from ..tb import streams
from ..tb.core import CoreConfig
from ..tb.structs import COMPLETE_SLOT, DISPATCH_WIDTH, INPUTS, PREDICT_SLOT, SLICES
from ..tb.top_tests import make, run_program

# Queue depths of each configuration of the netlist, as csl_pkg sets them
DEPTHS = {"full": (160, 112), "layout": (32, 32)}
CONFIG = os.environ.get("CSL_GATE_CONFIG", "full")

RESET_CYCLES = 8
IDLE_CYCLES = 32

# Single-bit control outputs
CONTROL_PORTS = [
    "dispatch_ready_o",
    "redispatch_valid_o",
    "sfence_ready_o",
    "ptw_req_valid_o",
    "l2_req_valid_o",
    "l2_rsp_ready_o",
    "probe_ack_o",
    "link_active_o",
    "reg_req_ready_o",
    "reg_rsp_valid_o",
]

# Control bits inside wider outputs, as (port, bit, label)
CONTROL_BITS = (
    [("issue_ready_o", slice_, f"issue_ready_o[{slice_}]") for slice_ in range(SLICES)]
    + [("load_data_valid_o", slice_, f"load_data_valid_o[{slice_}]") for slice_ in range(SLICES)]
    + [
        ("complete_o", slot * COMPLETE_SLOT.width + COMPLETE_SLOT.width - 1, f"complete_o.other[{slot}].valid")
        for slot in range(SLICES)
    ]
    + [
        (
            "complete_o",
            (SLICES + slot) * COMPLETE_SLOT.width + COMPLETE_SLOT.width - 1,
            f"complete_o.load[{slot}].valid",
        )
        for slot in range(SLICES)
    ]
    + [
        ("predict_o", slot * PREDICT_SLOT.width + PREDICT_SLOT.width - 1, f"predict_o[{slot}].valid")
        for slot in range(DISPATCH_WIDTH)
    ]
)


def unknown_controls(dut):
    """Labels of the control outputs that are not 0 or 1."""
    unknown = []
    for port in CONTROL_PORTS:
        if str(getattr(dut, port).value) not in ("0", "1"):
            unknown.append(port)
    for port, bit, label in CONTROL_BITS:
        text = str(getattr(dut, port).value)
        if text[len(text) - 1 - bit] not in "01":
            unknown.append(label)
    return unknown


@cocotb.test()
async def reset_from_x(dut):
    """Every control output is known in the last reset cycle and while idle after it."""
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.link_ready_i.value = 1
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

    # Hold reset, then release it and idle
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    failures = []
    unknown = unknown_controls(dut)
    dut._log.info("last reset cycle: %d unknown control outputs", len(unknown))
    if unknown:
        failures.append(f"in reset: {', '.join(unknown)}")
    dut.rst_ni.value = 1
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.clk_i)
        unknown = unknown_controls(dut)
        if unknown:
            failures.append(f"cycle {cycle} after reset: {', '.join(unknown)}")
    dut._log.info("%d idle cycles after reset checked", IDLE_CYCLES)
    if failures:
        raise AssertionError("; ".join(failures[:4]))


@cocotb.test()
async def single_loads_and_stores(dut):
    """The program of the top-level test of the same name, on the netlist's queue depths."""
    lq_depth, sq_depth = DEPTHS[CONFIG]
    rng = random.Random(11)
    program = []
    base = streams.DATA_BASE + 0x3000
    for index, size in enumerate((1, 2, 4, 8) * 4):
        va = base + 64 * index + size * rng.randrange(8 // size)
        program.append(MemOp(LOAD, va, size, is_unsigned=index % 2 == 0))
        program.append(MemOp(STORE, va + 64 * 32, size, rng.getrandbits(8 * size)))
    for op in list(program):
        if op.is_store:
            program.append(MemOp(LOAD, op.va, op.size, is_unsigned=False))
    core = CoreConfig(dispatch_rate=0.3, issue_rate=0.5, lq_depth=lq_depth, sq_depth=sq_depth)
    dut._log.info("configuration %s: LQ depth %d, SQ depth %d", CONFIG, lq_depth, sq_depth)
    harness = make(dut, 11, program, core=core)
    await run_program(dut, harness, "gate_single_loads_and_stores")
