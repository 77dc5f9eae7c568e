"""Wear-leveling migration of cold data."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, OOB_DATA
from tb.env import Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
WL_LIMIT = 2
COLD_LBAS = 2_044
HOT_FIRST = 8_192
HOT_LBAS = 2_048
ROUNDS = 80


def cold_superblocks(env):
    """Superblocks that hold cold host data."""
    found = set()
    for (_, _, sb), block in env.nand.blocks.items():
        for records in block.pages.values():
            if isinstance(records, list) and any(
                    record.oob.kind == OOB_DATA and record.oob.lba < COLD_LBAS
                    for record in records):
                found.add(sb)
    return sorted(found)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_wear(dut):
    """Cold data written once must leave its superblocks once the erase-count spread grows."""
    env = CflEnv(dut, test_seed("gc_wear"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        await env.configure(wl_limit=WL_LIMIT, wl_interval=1, gc_start=50, gc_stop=52)

        # Cold data fills four superblocks and is never written again
        for lba in range(0, COLD_LBAS, 256):
            await env.submit(HOP_WRITE, lba, min(256, COLD_LBAS - lba))
        await env.drain()
        await env.run(HOP_FLUSH)
        cold = cold_superblocks(env)
        base = {sb: env.nand.erase_counts[sb] for sb in cold}
        env.log.info("cycle %d: cold data in superblocks %s", env.cycle, cold)

        # Rewrite the hot range again and again, so that hot superblocks wear fast
        for round_number in range(ROUNDS):
            for lba in range(HOT_FIRST, HOT_FIRST + HOT_LBAS, 256):
                await env.submit(HOP_WRITE, lba, 256)
            await env.drain()
            counts = env.nand.erase_counts
            moved = sum(counts[sb] > base[sb] for sb in cold)
            if moved == len(cold):
                break
            if round_number % 10 == 9:
                env.log.info("cycle %d: round %d, erase counts %d to %d, %d of %d cold superblocks "
                             "erased again", env.cycle, round_number + 1, min(counts), max(counts),
                             moved, len(cold))
        counts = env.nand.erase_counts
        still = [sb for sb in cold if counts[sb] == base[sb]]
        spread = max(counts) - min(counts)
        env.log.info("cycle %d: erase counts %d to %d, %d units relocated", env.cycle, min(counts),
                     max(counts), env.nand.counts["gc"])
        if still:
            env.fail(f"cold superblocks {still} never erased again with erase counts up to "
                     f"{max(counts)} and WL_LIMIT {WL_LIMIT}")
        env.log.info("erase-count spread at the end %d", spread)
        await env.finish()
    except Exception:
        await env.diagnose()
        raise
