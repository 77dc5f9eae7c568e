"""Program failures in the GC and map streams."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, OOB_MAP, POOL_HOST
from tb.env import Backpressure
from tb.gc_cases import gc_env
from tb.gc_traffic import GcObserver, gc_traffic, program_has, relocation_program, spread_lbas
from tb.program_fails import FailedProgram, check_failed, wait_retired
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
WRITE_LIMIT = 4_096
HOST_FAIL_PAGE = 4
RELOCATION_FAIL_PAGE = 1
AFTER_UNITS = 500

# Working set in every segment, so that evictions write back map pages early
MAP_PER_SEGMENT = 16
MAP_UNIT_LIMIT = 6_000
MAP_FAIL_PAGE = 1


async def finish(env):
    await env.finish()
    await env.check_superblock_counts()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_stream_program_fail(dut):
    """A relocation program of a retirement walk fails, so a GC superblock is retired too."""
    env = gc_env(dut, test_seed("gc_stream_program_fail"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        observer = GcObserver(env)
        host = FailedProgram(env, lambda op: program_has(op, pool=POOL_HOST) and
                             op.beats[0].page >= HOST_FAIL_PAGE, "host program")
        relocation = FailedProgram(env, lambda op: relocation_program(op) and
                                   op.beats[0].page >= RELOCATION_FAIL_PAGE,
                                   "relocation program")

        # Write until a host program fails, whose walk relocates into the GC stream
        lba = 0
        while host.op is None and lba < WRITE_LIMIT:
            await env.run(HOP_WRITE, lba, 64)
            lba += 64
        if host.op is None:
            env.fail(f"no host program of page {HOST_FAIL_PAGE} or above in {lba} units "
                     f"written")
        await env.run(HOP_FLUSH)
        env.log.info("cycle %d: %d units written", env.cycle, lba)

        # Wait for both superblocks to be walked and retired
        await wait_retired(env, 1)
        if relocation.op is None:
            env.fail(f"the walk of the failed host superblock issued no relocation program "
                     f"of page {RELOCATION_FAIL_PAGE} or above")
        await wait_retired(env, 2)
        check_failed(env, [host.sb, relocation.sb])
        unwalked = [sb for sb in (host.sb, relocation.sb) if sb not in observer.walked]
        if unwalked:
            env.fail(f"superblocks {unwalked} retired without a GC read of their units")

        # Overwrite part of the data and check everything
        await gc_traffic(env, list(range(lba)), AFTER_UNITS)
        await finish(env)
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def map_stream_program_fail(dut):
    """A map page program fails, and its superblock is retired under traffic."""
    env = gc_env(dut, test_seed("map_stream_program_fail"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        map_page = FailedProgram(env, lambda op: program_has(op, oob_kind=OOB_MAP) and
                                 op.beats[0].page >= MAP_FAIL_PAGE, "map page program")
        lbas = spread_lbas(env, MAP_PER_SEGMENT)

        # Run traffic over every segment until a map page program fails
        written = 0
        while map_page.op is None and written < MAP_UNIT_LIMIT:
            written += await gc_traffic(env, lbas, 200, report_every=0)
        if map_page.op is None:
            env.fail(f"no map page program of page {MAP_FAIL_PAGE} or above in {written} "
                     f"units written")
        env.log.info("cycle %d: %d units written, %d map pages programmed", env.cycle,
                     written, env.nand.counts["map"])

        # Wait for the retirement under traffic, then check everything
        await wait_retired(env, 1, lbas)
        check_failed(env, [map_page.sb])
        kept = env.nand.map_page_counts()[map_page.sb]
        env.log.info("cycle %d: %d directory entries point into superblock %d after its walk",
                     env.cycle, kept, map_page.sb)
        await gc_traffic(env, lbas, AFTER_UNITS)
        await finish(env)
    except Exception:
        await env.diagnose()
        raise
