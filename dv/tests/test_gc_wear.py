"""Wear-leveling migration of cold data."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, OOB_DATA
from tb.env import Backpressure
from tb.gc_cases import gc_env
from tb.gc_traffic import GcObserver
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
COLD_LBAS = 2_044
HOT_FIRST = 8_192
HOT_LBAS = 2_048
ROUNDS = 80
WL_LIMIT = 0
VICTIMS_AFTER_SPREAD = 16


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


async def write_cold(env):
    """Cold data fills a few superblocks and is never written again."""
    for lba in range(0, COLD_LBAS, 256):
        await env.submit(HOP_WRITE, lba, min(256, COLD_LBAS - lba))
    await env.drain()
    await env.run(HOP_FLUSH)
    cold = cold_superblocks(env)
    env.log.info("cycle %d: cold data in superblocks %s", env.cycle, cold)
    return cold


async def hot_round(env):
    """Rewrite the hot range once, so that hot superblocks wear fast."""
    for lba in range(HOT_FIRST, HOT_FIRST + HOT_LBAS, 256):
        await env.submit(HOP_WRITE, lba, 256)
    await env.drain()


def spread_exceeds(env, cold, base):
    """The erase-count spread is above WL_LIMIT for certain while the cold data stays put.

    The cold superblocks are CLOSED, so the least erase count of any CLOSED superblock is
    at most theirs.
    """
    counts = env.nand.erase_counts
    unmoved = [counts[sb] for sb in cold if counts[sb] == base[sb]]
    return bool(unmoved) and max(counts) - min(unmoved) > WL_LIMIT


class VictimLog:
    """Victims in the order their summaries are read, each marked cold or not."""

    def __init__(self, env, cold):
        self.env = env
        self.cold = set(cold)
        self.order = []
        observer = GcObserver(env)
        observer.on_summary_read.append(self._summary)

    def _summary(self, sb):
        self.order.append((self.env.cycle, sb, sb in self.cold))

    def moves(self):
        return [(cycle, sb) for cycle, sb, cold in self.order if cold]


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_wear(dut):
    """Cold data written once must leave its superblocks once the erase-count spread grows."""
    env = gc_env(dut, test_seed("gc_wear"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        await env.configure(wl_limit=WL_LIMIT, wl_interval=1, gc_start=50, gc_stop=52)
        cold = await write_cold(env)
        base = {sb: env.nand.erase_counts[sb] for sb in cold}
        victims = VictimLog(env, cold)

        # Once the spread is above the limit for certain, each victim in turn can be a
        # wear-leveling move, so every cold superblock must move within a few victims. Until
        # then only the erase counts matter, so every ready is high.
        spread_at = None
        env.backpressure = Backpressure()
        for round_number in range(ROUNDS):
            await hot_round(env)
            counts = env.nand.erase_counts
            moved = sum(counts[sb] > base[sb] for sb in cold)
            if moved == len(cold):
                break
            if spread_at is None and spread_exceeds(env, cold, base):
                spread_at = len(victims.order)
                env.backpressure = Backpressure.random(0.6)
                env.log.info("cycle %d: round %d, erase counts %d to %d, spread above %d with "
                             "%d victims taken", env.cycle, round_number + 1, min(counts),
                             max(counts), WL_LIMIT, spread_at)
            if spread_at is not None and len(victims.order) - spread_at > VICTIMS_AFTER_SPREAD:
                break
            if round_number % 10 == 9:
                env.log.info("cycle %d: round %d, erase counts %d to %d, %d of %d cold superblocks "
                             "erased again", env.cycle, round_number + 1, min(counts), max(counts),
                             moved, len(cold))
        counts = env.nand.erase_counts
        still = [sb for sb in cold if counts[sb] == base[sb]]
        spread = max(counts) - min(counts)
        env.log.info("cycle %d: erase counts %d to %d, %d units relocated, %d victims, %d of them "
                     "cold", env.cycle, min(counts), max(counts), env.nand.counts["gc"],
                     len(victims.order), len(victims.moves()))
        if still:
            after = "never" if spread_at is None else \
                f"{len(victims.order) - spread_at} victims after the spread passed WL_LIMIT, or"
            env.fail(f"cold superblocks {still} not erased again {after} with erase counts up "
                     f"to {max(counts)} and WL_LIMIT {WL_LIMIT}")
        env.log.info("erase-count spread at the end %d", spread)
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
