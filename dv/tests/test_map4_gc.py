"""Garbage collection cases on the configuration with 4-unit map pages."""

import cocotb

import test_gc_race
import test_gc_slot_read
import test_gc_steady
from tb.gc_cases import gc_env
from tb.traffic import test_seed, timeout_ns


@cocotb.test(timeout_time=timeout_ns(test_gc_steady.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_steady(dut):
    """Random writes with GC running, each map page in one whole plane page."""
    await test_gc_steady.steady(dut, "map4_gc_steady")


@cocotb.test(timeout_time=timeout_ns(test_gc_race.MAX_CYCLES), timeout_unit="ns")
async def map4_gc_race(dut):
    """Host overwrites racing GC copies, with forced writebacks of 4-unit map pages."""
    await test_gc_race.race(dut, "map4_gc_race")


@cocotb.test(timeout_time=timeout_ns(test_gc_slot_read.MAX_CYCLES), timeout_unit="ns")
async def map4_slot_read_program_held(dut):
    """A miss fills by slot read from a 4-unit map page whose program is held."""
    env = gc_env(dut, test_seed("map4_slot_read_program_held"),
                 max_cycles=test_gc_slot_read.MAX_CYCLES, stall_cycles=60_000)
    await env.start()
    try:
        evictions = env.geometry.units_per_die_group // env.geometry.map_page_units
        await test_gc_slot_read.slot_read_case(env, evictions, group_full=True)
    except Exception:
        await env.diagnose()
        raise
