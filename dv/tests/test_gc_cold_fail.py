"""A program failure in the cold stream."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, OOB_DATA, POOL_GC
from tb.env import Backpressure
from tb.gc_cases import gc_env
from tb.gc_traffic import GcObserver, gc_traffic, relocation_program
from tb.program_fails import FailedProgram, check_failed, wait_retired
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
AFTER_UNITS = 500

# Cold data fills the first four superblocks exactly, hot data lies far above it
COLD_LBAS = 2_044
HOT_FIRST = 8_192
HOT_LBAS = 2_048
HOT_ROUNDS = 40
WL_LIMIT = 0
WL_INTERVAL = 1
GC_START = 50
FAIL_PAGE = 1


def cold_relocation(op):
    """A relocation of cold data past the first page, which only a wear-leveling move makes."""
    if not relocation_program(op) or op.beats[0].page < FAIL_PAGE:
        return False
    return any(beat.slots[unit].pool == POOL_GC and beat.oobs[unit].kind == OOB_DATA and
               beat.oobs[unit].lba < COLD_LBAS
               for beat in op.beats for unit in range(4) if beat.unit_mask >> unit & 1)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def cold_stream_program_fail(dut):
    """A program of a wear-leveling move fails, and the cold data survives it."""
    env = gc_env(dut, test_seed("cold_stream_program_fail"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        if not env.geometry.cold_stream_en:
            env.fail("the bench has no cold stream")
        await env.configure(wl_limit=WL_LIMIT, wl_interval=WL_INTERVAL, gc_start=GC_START,
                            gc_stop=GC_START + 2)
        observer = GcObserver(env)
        cold_reads = []

        def note_cold_read(sb, lbas):
            if any(lba < COLD_LBAS for lba in lbas):
                cold_reads.append(sb)
        observer.on_gc_read.append(note_cold_read)
        move = FailedProgram(env, cold_relocation, "cold relocation program")

        # Write the cold data once
        for lba in range(0, COLD_LBAS, 256):
            await env.submit(HOP_WRITE, lba, min(256, COLD_LBAS - lba))
        await env.drain()
        await env.run(HOP_FLUSH)

        # Rewrite the hot range until a wear-leveling move has failed a program
        rounds = 0
        while move.op is None and rounds < HOT_ROUNDS:
            for lba in range(HOT_FIRST, HOT_FIRST + HOT_LBAS, 256):
                await env.submit(HOP_WRITE, lba, 256)
            await env.drain()
            rounds += 1
            counts = env.nand.erase_counts
            env.log.info("cycle %d: hot round %d, erase counts %d to %d, %d summary reads",
                         env.cycle, rounds, min(counts), max(counts),
                         env.nand.counts["summary_reads"])
        if move.op is None:
            env.fail(f"no wear-leveling move programmed cold data in {rounds} hot rounds")
        moved_from = sorted(set(cold_reads))
        env.log.info("cold data read by GC from superblocks %s", moved_from)
        if not moved_from:
            env.fail("cold data was relocated without a GC read of it")

        # Let the move end and the failed superblock retire under hot traffic
        hot = list(range(HOT_FIRST, HOT_FIRST + HOT_LBAS))
        await wait_retired(env, 1, hot)
        check_failed(env, [move.sb])
        if move.sb not in observer.walked:
            env.fail(f"superblock {move.sb} retired without a GC read of its units")
        await gc_traffic(env, hot, AFTER_UNITS, max_length=16)
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
