"""Program failures with GC running on the configuration with 4-unit map pages."""

import cocotb

import test_gc_failures
from tb.traffic import timeout_ns


@cocotb.test(timeout_time=timeout_ns(test_gc_failures.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_program_fail_mid_stripe(dut):
    """A relocation program fails while GC copies units."""
    await test_gc_failures.program_fail_case(dut, "map4_gc_program_fail_mid_stripe",
                                             "relocation")


@cocotb.test(timeout_time=timeout_ns(test_gc_failures.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_summary_program_fail(dut):
    """The die group that carries a summary fails its program."""
    await test_gc_failures.program_fail_case(dut, "map4_gc_summary_program_fail", "summary")


@cocotb.test(timeout_time=timeout_ns(test_gc_failures.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_host_program_fail_with_misses(dut):
    """Host programs fail while their CASes wait behind map misses."""
    await test_gc_failures.program_fail_case(dut, "map4_gc_host_program_fail_with_misses",
                                             "host")


@cocotb.test(timeout_time=timeout_ns(test_gc_failures.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_program_fail_later_group_running(dut):
    """A program failure re-places units whose programs are still running."""
    await test_gc_failures.program_fail_case(dut, "map4_gc_program_fail_later_group_running",
                                             "later")
