"""Map cache eviction tests."""

import cocotb

from model.encodings import HOP_READ, HOP_UNMAP, HOP_WRITE
from tb.env import Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 200_000
CACHE_SLOTS = 16


def segment_lba(env, segment, offset=0):
    return segment * env.geometry.seg_entries + offset


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_dirty_miss_waits(dut):
    """A miss to a segment whose writeback sits alone in the idle map stream's die group."""
    env = CflEnv(dut, test_seed("evict_dirty_miss_waits"), max_cycles=MAX_CYCLES,
                 stall_cycles=20_000)
    await env.start()

    # Dirty 16 segments, then a seventeenth evicts segment 0
    for segment in range(CACHE_SLOTS + 1):
        await env.run(HOP_WRITE, segment_lba(env, segment, 5), 2)
    frames = env.writeback_frames
    env.log.info("cycle %d: %d writebacks streamed after %d dirty segments", env.cycle, frames,
                 CACHE_SLOTS + 1)
    if frames < 1:
        env.fail("no writeback streamed when a seventeenth dirty segment was loaded")

    # The writeback waits in an open die group, so the miss must be served
    # from its metadata slot, without a pad or a map read. The writeback that
    # the miss itself causes may fill that die group when a map page is four
    # units, so map programs are not counted.
    counts_before = dict(env.nand.counts)
    await env.run(HOP_READ, segment_lba(env, 0, 4), 4)
    for kind, name in (("map_reads", "map page read"), ("pad", "pad unit")):
        if env.nand.counts[kind] != counts_before[kind]:
            env.fail(f"the miss to segment 0 caused {env.nand.counts[kind] - counts_before[kind]} "
                     f"{name}s, expected none")
    if env.nand.counts["slot_reads"] <= counts_before["slot_reads"]:
        env.fail("segment 0 came back without a slot read of its writeback")
    env.log.info("cycle %d: miss to segment 0 served by %d slot reads, with no pad or map read",
                 env.cycle, env.nand.counts["slot_reads"] - counts_before["slot_reads"])
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_all_segments(dut):
    """All 24 segments compete for 16 slots while misses wait on writebacks."""
    env = CflEnv(dut, test_seed("evict_all_segments"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    segments = env.geometry.segments

    for round_number in range(4):
        order = list(range(segments))
        env.rng.shuffle(order)
        for segment in order:
            lba = segment_lba(env, segment, env.rng.randrange(env.geometry.seg_entries - 8))
            await env.submit(HOP_WRITE, lba, env.rng.randint(1, 8))

            # Read a segment that was probably evicted a moment ago
            other = order[env.rng.randrange(len(order))]
            await env.submit(HOP_READ, segment_lba(env, other, env.rng.randrange(1016)), 8)
            if env.rng.random() < 0.1:
                await env.submit(HOP_UNMAP, lba, 1)
        await env.drain()
        env.log.info("cycle %d: round %d done, %d writebacks streamed, %d map reads", env.cycle,
                     round_number, env.writeback_frames, env.nand.counts["map_reads"])
    if env.nand.counts["map_reads"] == 0:
        env.fail("no map page was read back")
    await env.finish()
