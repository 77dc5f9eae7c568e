"""Eviction and flush cases on the configuration with 4-unit map pages."""

import cocotb

import test_evict
import test_flush
from tb.env import CflEnv
from tb.gc_cases import MapPageWatch, bench_geometry
from tb.traffic import timeout_ns

# A map page here streams four times the beats, and the sweep clears four times the
# cache, so the cases get larger cycle budgets and watchdogs
CYCLE_FACTOR = 4


class BenchEnv(CflEnv):
    """The testbench on this bench's geometry, watching where map pages are placed."""

    def __init__(self, dut, seed, **kwargs):
        kwargs.setdefault("geometry", bench_geometry())
        kwargs["max_cycles"] = kwargs.get("max_cycles", 200_000) * CYCLE_FACTOR
        if kwargs.get("stall_cycles") is not None:
            kwargs["stall_cycles"] *= CYCLE_FACTOR
        super().__init__(dut, seed, **kwargs)
        self.map_watch = MapPageWatch(self)


# The cases build their testbench from the name CflEnv in their own modules, so point that
# name at the bench's geometry before any of them runs
test_evict.CflEnv = BenchEnv
test_flush.CflEnv = BenchEnv


@cocotb.test(timeout_time=timeout_ns(test_evict.MAX_CYCLES * CYCLE_FACTOR), timeout_unit="ns")
async def map4_evict_dirty_miss_waits(dut):
    """A miss to a segment whose 4-unit map page waits in a partial die group."""
    await test_evict.evict_dirty_miss_waits.func(dut)


@cocotb.test(timeout_time=timeout_ns(test_evict.MAX_CYCLES * CYCLE_FACTOR), timeout_unit="ns")
async def map4_evict_all_segments(dut):
    """All segments compete for the cache slots with 4-unit map pages."""
    await test_evict.evict_all_segments.func(dut)


@cocotb.test(timeout_time=timeout_ns(test_flush.MAX_CYCLES * CYCLE_FACTOR), timeout_unit="ns")
async def map4_flush_descriptors_held(dut):
    """FLUSH while descriptor backpressure holds placement, then reset."""
    await test_flush.flush_descriptors_held.func(dut)


@cocotb.test(timeout_time=timeout_ns(test_flush.MAX_CYCLES * CYCLE_FACTOR), timeout_unit="ns")
async def map4_flush_programs_stalled(dut):
    """FLUSH while the flash side holds every program."""
    await test_flush.flush_programs_stalled.func(dut)


@cocotb.test(timeout_time=timeout_ns(test_flush.MAX_CYCLES * CYCLE_FACTOR), timeout_unit="ns")
async def map4_flush_racing_writes(dut):
    """Flushes among writes in flight with backpressure."""
    await test_flush.flush_racing_writes.func(dut)
