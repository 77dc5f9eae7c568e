"""Garbage collection under random writes."""

import cocotb

from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import GcObserver, PoolWatch, gc_traffic, spread_lbas
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 3_000_000
USED_AT_START = 8
PER_SEGMENT = 48
WRITE_UNITS = 13_000
VICTIMS = 20
HANG_CYCLES = 100_000


async def steady(dut, name):
    """Random writes over a working set in every segment, with GC running most of the test."""
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.8), stall_cycles=HANG_CYCLES)
    await env.start()
    try:
        # Start GC once the small working set has been written about three times over, so
        # that victims hold little live data and GC runs many of them in a short test
        settings = early_gc(env.geometry, USED_AT_START)
        await env.configure(**settings)
        observer = GcObserver(env)
        watch = PoolWatch(env, settings["gc_reserve"], HANG_CYCLES)
        lbas = spread_lbas(env, PER_SEGMENT)
        env.log.info("working set of %d LBAs, %d in each of %d segments", len(lbas),
                     PER_SEGMENT, env.geometry.segments)

        written = await gc_traffic(env, lbas, WRITE_UNITS, max_length=16)
        watch.stop()
        counts = env.nand.counts
        env.log.info("cycle %d: %d units written, %d summary reads, %d units relocated, %d "
                     "victims erased, lowest pool sample %s of %d, longest WRITE %d cycles, "
                     "longest gap between host programs %d cycles", env.cycle, written,
                     counts["summary_reads"], counts["gc"], counts["victim_erases"], watch.low,
                     watch.count, env.write_latency_max, watch.longest_gap)
        if counts["summary_reads"] < VICTIMS:
            env.fail(f"only {counts['summary_reads']} victims walked, expected GC to run at "
                     f"least {VICTIMS}")
        if counts["gc"] == 0:
            env.fail("GC relocated nothing")
        if observer.gc_read_units == 0:
            env.fail("no GC read reached the flash side")
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_steady(dut):
    """Random writes with GC running, over a working set in every segment."""
    await steady(dut, "gc_steady")
