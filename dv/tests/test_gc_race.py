"""Host overwrites racing GC copies of the same LBAs."""

from collections import deque

import cocotb

from model.encodings import HOP_READ, HOP_WRITE
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import GcObserver, gc_traffic, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 2_500_000
USED_AT_START = 8
PER_SEGMENT = 96
WRITE_UNITS = 7_000
RACE_SHARE = 0.5
RACES = 100


async def race(dut, name):
    """Every LBA that GC reads may be rewritten and read at once, while its copy is in flight."""
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        await env.configure(**early_gc(env.geometry, USED_AT_START))
        observer = GcObserver(env)
        lbas = spread_lbas(env, PER_SEGMENT)
        hot = set(env.rng.sample(lbas, 256))

        # Queue a race for LBAs that GC reads, most of all for the hot ones
        races = deque()
        launched = []

        def on_gc_read(sb, read_lbas):
            for lba in read_lbas:
                if lba in hot or env.rng.random() < RACE_SHARE:
                    races.append(lba)
        observer.on_gc_read.append(on_gc_read)

        async def racer():
            while True:
                if not races:
                    await wait_cycles(4)
                    continue
                lba = races.popleft()
                launched.append(lba)
                await env.submit(HOP_WRITE, lba, 1, note="race")
                await env.submit(HOP_READ, lba, 1, note="race read")
                if env.rng.random() < 0.3:
                    await env.submit(HOP_WRITE, lba, 1, note="race again")

        task = cocotb.start_soon(racer())
        await gc_traffic(env, lbas, WRITE_UNITS, read_share=0.2, max_length=12, tags=20)
        task.cancel()
        await env.drain()

        succeeded, failed, unknown = env.classify_relocations()
        env.log.info("cycle %d: %d races launched, relocation CASes: %d succeeded, %d failed, "
                     "%d open", env.cycle, len(launched), succeeded, failed, unknown)
        if len(launched) < RACES:
            env.fail(f"only {len(launched)} overwrites raced a GC copy")
        await env.finish()
        failures = await env.read_counter(16)
        if failures == 0:
            env.fail("no relocation CAS failed, so no overwrite won a race against its copy")
        env.log.info("GC_CAS_FAILS %d", failures)
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_race(dut):
    """Every LBA that GC reads may be rewritten and read at once, while its copy is in flight."""
    await race(dut, "gc_race")
