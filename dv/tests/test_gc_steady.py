"""Garbage collection under random writes."""

import cocotb

from tb.env import Backpressure, CflEnv
from tb.gc_traffic import GcObserver, PoolWatch, gc_traffic, spread_lbas
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 2_000_000
GC_START = 40
GC_STOP = 42
RESERVE = 2
WRITE_UNITS = 30_000
HANG_CYCLES = 100_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_steady(dut):
    """Random writes past the drive's capacity over a working set in every segment."""
    env = CflEnv(dut, test_seed("gc_steady"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.8), stall_cycles=HANG_CYCLES)
    await env.start()
    try:
        # Start GC with a third of the pool used, so it runs many victims in a short test
        await env.configure(gc_start=GC_START, gc_stop=GC_STOP, gc_reserve=RESERVE)
        observer = GcObserver(env)
        watch = PoolWatch(env, RESERVE, HANG_CYCLES)
        lbas = spread_lbas(env, 256)
        env.log.info("working set of %d LBAs, 256 in each of %d segments", len(lbas),
                     env.geometry.segments)

        written = await gc_traffic(env, lbas, WRITE_UNITS, max_length=16)
        watch.stop()
        counts = env.nand.counts
        env.log.info("cycle %d: %d units written, %d summary reads, %d units relocated, %d "
                     "victims erased, lowest pool sample %s of %d, longest WRITE %d cycles, "
                     "longest gap between host programs %d cycles", env.cycle, written,
                     counts["summary_reads"], counts["gc"], counts["victim_erases"], watch.low,
                     watch.count, env.write_latency_max, watch.longest_gap)
        if counts["summary_reads"] < 20:
            env.fail(f"only {counts['summary_reads']} victims walked, expected GC to run many")
        if counts["gc"] == 0:
            env.fail("GC relocated nothing")
        if observer.gc_read_units == 0:
            env.fail("no GC read reached the flash side")
        await env.finish()
    except Exception:
        await env.diagnose()
        raise
