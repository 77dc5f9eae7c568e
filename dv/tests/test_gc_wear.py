"""Wear-leveling migration of cold data."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, OOB_DATA, POOL_HOST
from tb.env import Backpressure
from tb.gc_cases import gc_env, reset_thresholds
from tb.gc_traffic import GcObserver, program_has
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
    """Victims in the order their summaries are read, each marked cold or not.

    A cold superblock counts as cold only until it is erased again, because it is then
    reused for other data and can come back as an ordinary victim.
    """

    def __init__(self, env, cold, base):
        self.env = env
        self.cold = set(cold)
        self.base = base
        self.order = []
        self.visit = {}
        self.gc_reads = {}
        self.host_programs = []
        observer = GcObserver(env)
        observer.on_summary_read.append(self._summary)
        observer.on_gc_read.append(self._gc_read)
        env.nand.on_descriptor.append(self._descriptor)

    def _summary(self, sb):
        cold = sb in self.cold and self.env.nand.erase_counts[sb] == self.base[sb]
        self.visit[sb] = len(self.order)
        self.order.append((self.env.cycle, sb, cold))

    def _gc_read(self, sb, lbas):
        """Last GC read of each victim, by its place in the order."""
        if sb in self.visit:
            self.gc_reads[self.visit[sb]] = self.env.cycle

    def _descriptor(self, op):
        if program_has(op, pool=POOL_HOST):
            self.host_programs.append(self.env.cycle)

    def greedy_since(self, start):
        return sum(1 for cycle, _, cold in self.order if cycle >= start and not cold)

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
        victims = VictimLog(env, cold, base)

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


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_wear_pool_low(dut):
    """Wear leveling waits while the pool is at GC_LOW, then keeps its interval."""
    env = gc_env(dut, test_seed("gc_wear_pool_low"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        interval = 2
        start = 10
        stop = start + 2

        # GC_LOW at the number of superblocks keeps the pool at or below it whatever GC does
        held_low = env.geometry.superblocks
        await env.configure(wl_limit=WL_LIMIT, wl_interval=interval, gc_start=start,
                            gc_stop=stop, gc_low=held_low)
        cold = await write_cold(env)
        base = {sb: env.nand.erase_counts[sb] for sb in cold}
        victims = VictimLog(env, cold, base)

        # Hot rounds with every ready high until the spread is above the limit for certain
        env.backpressure = Backpressure()
        rounds = 0
        while not spread_exceeds(env, cold, base):
            if rounds == ROUNDS:
                env.fail(f"erase-count spread still at most {WL_LIMIT} after {ROUNDS} rounds")
            await hot_round(env)
            rounds += 1
        env.backpressure = Backpressure.random(0.6)
        counts = env.nand.erase_counts
        low_from = env.cycle
        env.log.info("cycle %d: spread above %d after %d rounds (erase counts %d to %d), pool "
                     "held at or below GC_LOW %d", env.cycle, WL_LIMIT, rounds, min(counts),
                     max(counts), held_low)

        # Pool at GC_LOW: greedy victims go on, and no wear-leveling move may start
        while victims.greedy_since(low_from) < 2 * interval + 2:
            await hot_round(env)
        moves = victims.moves()
        if moves:
            env.fail(f"wear-leveling move of superblock {moves[0][1]} at cycle {moves[0][0]} "
                     f"with the pool held at or below GC_LOW")
        env.log.info("cycle %d: %d greedy victims and no wear-leveling move with the pool at "
                     "GC_LOW", env.cycle, victims.greedy_since(low_from))

        # Pool above GC_LOW: moves start, each after WL_INTERVAL greedy victims
        low = reset_thresholds(env.geometry)["gc_low"]
        await env.configure(gc_low=low)
        high_from = env.cycle
        wanted = min(3, len(cold))
        while len([move for move in victims.moves() if move[0] >= high_from]) < wanted:
            if victims.greedy_since(high_from) > (wanted + 1) * (interval + 1):
                env.fail(f"only {len(victims.moves())} wear-leveling moves in "
                         f"{victims.greedy_since(high_from)} greedy victims with the pool "
                         f"above GC_LOW {low}")
            await hot_round(env)
        await hot_round(env)

        # Each move after at least WL_INTERVAL greedy victims, and host data programmed
        # throughout it
        order = [(index, entry) for index, entry in enumerate(victims.order)
                 if entry[0] >= high_from]
        greedy = interval
        for index, (cycle, sb, is_cold) in order:
            if not is_cold:
                greedy += 1
                continue
            if greedy < interval:
                env.fail(f"wear-leveling move of superblock {sb} at cycle {cycle} after only "
                         f"{greedy} greedy victims, WL_INTERVAL is {interval}")
            greedy = 0
            end = victims.gc_reads.get(index)
            if end is None or end <= cycle:
                env.fail(f"wear-leveling move of superblock {sb} read no unit")
            times = [time for time in victims.host_programs if cycle <= time <= end]
            edges = [cycle] + times + [end]
            gap = max(later - earlier for earlier, later in zip(edges, edges[1:]))
            env.log.info("move of superblock %d from cycle %d to %d: %d host programs, longest "
                         "gap %d cycles", sb, cycle, end, len(times), gap)
            if not times or 2 * gap > end - cycle:
                env.fail(f"host data held for {gap} of the {end - cycle} cycles of the "
                         f"wear-leveling move of superblock {sb}, with the pool above GC_LOW")
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
