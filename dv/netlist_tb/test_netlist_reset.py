"""Known outputs after reset."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb.env import CLOCK_PERIOD_PS

# Every valid, ready, last and status output, which must be known in every cycle
CONTROL_OUTPUTS = ["o_cmd_ready", "o_rsp_valid", "o_fdesc_valid", "o_fcomp_ready",
                   "o_exp_tvalid", "o_exp_tlast", "o_mout_tvalid", "o_mout_tlast",
                   "o_min_tready", "o_pready", "o_pslverr"]

# Payloads, which must be known while the output that qualifies them is high
PAYLOADS = {"o_rsp": "o_rsp_valid", "o_fdesc": "o_fdesc_valid", "o_exp_tdata": "o_exp_tvalid",
            "o_mout_tdata": "o_mout_tvalid", "o_mout_tdest": "o_mout_tvalid",
            "o_prdata": "o_pready"}

IDLE_INPUTS = {"i_cmd_valid": 0, "i_cmd": 0, "i_rsp_ready": 1, "i_fdesc_ready": 1,
               "i_fcomp_valid": 0, "i_fcomp": 0, "i_flash_idle": 1, "i_exp_tready": 1,
               "i_mout_tready": 1, "i_min_tvalid": 0, "i_min_tdata": 0, "i_min_tlast": 0,
               "i_min_tid": 0, "i_psel": 0, "i_penable": 0, "i_pwrite": 0, "i_paddr": 0,
               "i_pwdata": 0, "i_pstrb": 0, "i_pprot": 0}

# The sweep ends about a thousand cycles after reset at the test geometry, so
# this bound only catches a block that never leaves it
SWEEP_LIMIT = 4_000
CYCLES_AFTER_SWEEP = 500
REPORT_LIMIT = 20


def known(handle):
    return set(str(handle.value)) <= {"0", "1"}


@cocotb.test(timeout_time=(SWEEP_LIMIT + CYCLES_AFTER_SWEEP + 100) * CLOCK_PERIOD_PS,
             timeout_unit="ps")
async def netlist_reset_known(dut):
    log = dut._log
    reset_edges = int(os.environ.get("RESET_EDGES", "1"))
    log.info("reset sampled at %d clock edges, inputs idle", reset_edges)

    # Drive idle inputs and check that the block starts from unknown values
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    dut.i_rst_n.value = 0 if reset_edges > 0 else 1
    await Timer(1, unit="ps")
    unknown_at_start = [name for name in CONTROL_OUTPUTS if not known(getattr(dut, name))]
    log.info("before the first clock edge %d of %d control outputs are unknown: %s",
             len(unknown_at_start), len(CONTROL_OUTPUTS), " ".join(unknown_at_start))
    assert unknown_at_start, "every control output is known before the first clock edge, " \
        "so the run did not start from unknown values"

    # Hold reset for its edges, then release it
    Clock(dut.i_clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
    for _ in range(reset_edges):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    log.info("reset released")

    # Check every cycle until the sweep has ended and for a while after
    failures = []
    first_unknown = {}
    sweep_end = None
    cycle = 0
    while sweep_end is None or cycle < sweep_end + CYCLES_AFTER_SWEEP:
        await FallingEdge(dut.i_clk)
        cycle += 1
        for name in CONTROL_OUTPUTS:
            if not known(getattr(dut, name)):
                first_unknown.setdefault(name, cycle)
                failures.append(f"cycle {cycle}: {name} is {getattr(dut, name).value}")
        for name, qualifier in PAYLOADS.items():
            if str(getattr(dut, qualifier).value) == "1" and not known(getattr(dut, name)):
                first_unknown.setdefault(name, cycle)
                failures.append(f"cycle {cycle}: {name} has unknown bits while {qualifier} "
                                f"is high")
        if sweep_end is None and str(dut.o_cmd_ready.value) == "1":
            sweep_end = cycle
            log.info("cycle %d: o_cmd_ready high, the sweep has ended", cycle)
        if sweep_end is None and cycle >= SWEEP_LIMIT:
            failures.append(f"o_cmd_ready still low {SWEEP_LIMIT} cycles after reset")
            break
        if cycle % 500 == 0:
            log.info("cycle %d: %d unknown samples so far", cycle, len(failures))

    # Report the outputs that were unknown and the first samples
    log.info("checked %d cycles after reset, %d after the sweep", cycle,
             cycle - (sweep_end or cycle))
    for name, at in sorted(first_unknown.items(), key=lambda item: item[1]):
        log.error("%s first unknown at cycle %d after reset", name, at)
    for failure in failures[:REPORT_LIMIT]:
        log.error("%s", failure)
    assert not failures, f"{len(failures)} unknown samples after reset, first: {failures[0]}"
    values = " ".join(f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS)
    log.info("every control output known after reset: %s", values)
