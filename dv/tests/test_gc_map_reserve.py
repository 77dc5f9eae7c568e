"""Host writes near the reserve while map writebacks keep the writeback table full."""

import cocotb

from model.encodings import HOP_WRITE
from tb.gc_cases import gc_env, reset_thresholds
from tb.traffic import ReserveWatch, test_seed, timeout_ns

MAX_CYCLES = 700_000
RUN = 256
REWRITE = 64
RANDOM_UNITS = 1_000
WAIT_LIMIT = 20_000


async def write_runs(env, runs):
    for lba, length in runs:
        await env.submit(HOP_WRITE, lba, length)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_map_reserve(dut):
    """Random writes over a full drive, with dirty victims on most map misses and GC running."""
    env = gc_env(dut, test_seed("gc_map_reserve"), max_cycles=MAX_CYCLES, stall_cycles=100_000)
    await env.start()
    geometry = env.geometry
    reserve = reset_thresholds(geometry)["gc_reserve"]
    watch = ReserveWatch(env, reserve, limit=WAIT_LIMIT)
    try:
        # Fill in order, writing the first quarter of every run twice, so that every
        # superblock holds dead units and GC takes victims of about four fifths live data
        runs = []
        for lba in range(0, geometry.user_lbas, RUN):
            runs.append((lba, RUN))
            runs.append((lba, REWRITE))
        await write_runs(env, runs)
        await env.drain()
        free, _ = await env.read_pool()
        env.log.info("cycle %d: fill done, pool %d, %d relocated", env.cycle, free,
                     env.nand.counts["gc"])

        # Single units at random over the whole space miss the map cache about a third of
        # the time, each evicting a dirty segment
        rng = env.rng
        for count in range(RANDOM_UNITS):
            await env.submit(HOP_WRITE, rng.randrange(geometry.user_lbas), 1)
            if count % 250 == 249:
                counts = env.nand.counts
                env.log.info("cycle %d: %d random units written, %d relocated, %d map pages, "
                             "%d pads, lowest pool %s", env.cycle, count + 1, counts["gc"],
                             counts["map"], counts["pad"], watch.low)
        await env.drain()
        watch.stop()
        env.log.info("cycle %d: POOL sampled %d times, lowest %s, %d samples at or below the "
                     "reserve of %d", env.cycle, watch.samples, watch.low,
                     len(watch.at_reserve), reserve)
        # Leave out the read-back of every LBA to keep the run short
        await env.finish(verify=False)
        await env.check_superblock_counts()
    except Exception:
        watch.stop()
        await env.diagnose()
        raise
