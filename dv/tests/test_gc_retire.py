"""Retirement at the reserve, erase failures to read-only mode and map read failures."""

import cocotb

from model.cfl_model import REG_STATUS
from model.encodings import (HOP_FLUSH, HOP_READ, HOP_UNMAP, HOP_WRITE, OOB_MAP, ST_MEDIA_ERROR,
                             ST_OK, ST_READ_ONLY)
from tb.env import STATUS_MAP_LOSS, Backpressure
from tb.gc_cases import early_gc, gc_env, read_only_retirements, reset_thresholds
from tb.gc_traffic import (GcObserver, PacingWatch, PoolWatch, gc_traffic, runs_of, spread_lbas,
                           wait_cycles)
from tb.traffic import test_seed, timeout_ns
from test_gc_failures import ARM_LIMIT, ARM_UNITS, MAX_CYCLES, host_program

STATUS_READ_ONLY = 1 << 2
RESERVE_SET_PER_SEGMENT = 640
MAP_LOSS_USED_AT_START = 16
RESERVE_HANG_CYCLES = 100_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 2), timeout_unit="ns")
async def gc_retire_at_reserve(dut):
    """A retirement victim taken with the pool near the reserve holds no write for a superblock."""
    backpressure = Backpressure.random(0.6)
    env = gc_env(dut, test_seed("gc_retire_at_reserve"), max_cycles=MAX_CYCLES * 2,
                 backpressure=backpressure, stall_cycles=RESERVE_HANG_CYCLES)
    await env.start()
    try:
        settings = reset_thresholds(env.geometry)
        await env.configure(**settings)
        observer = GcObserver(env)
        lbas = spread_lbas(env, RESERVE_SET_PER_SEGMENT)

        # Fill with every ready high, then overwrite until GC runs at its reset thresholds
        env.backpressure = Backpressure()
        index = 0
        while index < len(lbas):
            lba, length = runs_of(lbas, index, 256)
            await env.submit(HOP_WRITE, lba, length)
            index += length
        await env.drain()
        while True:
            free, _ = await env.read_pool()
            if free <= settings["gc_start"]:
                break
            await gc_traffic(env, lbas, 1_000, read_share=0, unmap_share=0, flush_share=0,
                             report_every=0)
        env.backpressure = backpressure
        env.log.info("cycle %d: pool at %d with %d LBAs written, GC_LOW %d, GC_RESERVE %d",
                     env.cycle, free, len(lbas), settings["gc_low"], settings["gc_reserve"])

        # A host program fails, and its superblock becomes the next victim while the pool
        # is at GC_LOW or below. Neither pacing nor the reserve may let a write wait for a
        # superblock, so host data must not be placed with the pool at the reserve.
        pool_watch = PoolWatch(env, settings["gc_reserve"], RESERVE_HANG_CYCLES)
        pacing = PacingWatch(env, settings["gc_reserve"])
        left = env.nand.fail_program_when(host_program)
        written = 0
        while left[0] and written < ARM_LIMIT:
            written += await gc_traffic(env, lbas, ARM_UNITS, read_share=0, unmap_share=0,
                                        flush_share=0, report_every=0)
        if left[0]:
            env.fail(f"no host program was issued to fail in {written} units written")
        failed = sorted(env.nand.failed_program_sbs)
        env.log.info("cycle %d: superblock %s failed a host program", env.cycle, failed)
        retired = 0
        for _ in range(40):
            await gc_traffic(env, lbas, ARM_UNITS, read_share=0, unmap_share=0, flush_share=0,
                             report_every=0)
            free, retired = await env.read_pool()
            if retired == len(failed):
                break
        await gc_traffic(env, lbas, 2 * ARM_UNITS, read_share=0, unmap_share=0, flush_share=0,
                         report_every=0)
        pool_watch.stop()
        pacing.stop()
        env.log.info("cycle %d: %d retired, lowest pool sample %s, longest WRITE %d cycles, "
                     "longest gap between host programs %d cycles", env.cycle, retired,
                     pool_watch.low, env.write_latency_max, pool_watch.longest_gap)
        if retired != len(failed):
            env.fail(f"superblocks {failed} failed a program but POOL shows {retired} retired")
        unwalked = [sb for sb in failed if sb not in observer.walked]
        if unwalked:
            env.fail(f"superblocks {unwalked} retired without a GC read of their units")
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 2), timeout_unit="ns")
async def gc_erase_fail_read_only(dut):
    """Erase failures retire superblocks one by one, writes go on, then the block turns read-only."""
    env = gc_env(dut, test_seed("gc_erase_fail_read_only"), max_cycles=MAX_CYCLES * 2,
                 backpressure=Backpressure.random(0.6), stall_cycles=80_000)
    failed = set()
    reserve = reset_thresholds(env.geometry)["gc_reserve"]
    retirements = read_only_retirements(env.geometry, reserve)

    def new_superblock(op):
        sb = op.beats[0].sb
        if sb in failed:
            return False
        failed.add(sb)
        return True

    # Retire one superblock fewer than the read-only rule allows, through the erases that
    # follow reset
    left = env.nand.fail_erase_when(new_superblock, count=retirements - 1)
    await env.start()
    try:
        for _ in range(100):
            free, retired = await env.read_pool()
            if retired == retirements - 1:
                break
            await wait_cycles(500)
        env.log.info("cycle %d: %d retired, %d free, %d erase failures left, read-only from %d "
                     "retired", env.cycle, retired, free, left[0], retirements)
        if retired != retirements - 1:
            env.fail(f"POOL shows {retired} retired after {retirements - 1} erase failures")

        # One short of the rule the block is still writable, and no write may hang
        watch = PoolWatch(env, reserve, 30_000)
        for lba in range(0, 22_016, 256):
            await env.submit(HOP_WRITE, lba, 256)
        await env.drain()
        await gc_traffic(env, list(range(22_016)), 3_000, read_share=0.1, unmap_share=0,
                         flush_share=0.002)
        status = await env.read_register(REG_STATUS)
        if status & STATUS_READ_ONLY:
            env.fail(f"read-only with {retirements - 1} superblocks retired")

        # The next retirement turns the block read-only; writes in flight may see either
        env.nand.fail_erase_when(new_superblock)
        env.model.transition = True
        while not status & STATUS_READ_ONLY:
            await gc_traffic(env, list(range(22_016)), 256, read_share=0.1, unmap_share=0,
                             flush_share=0, report_every=0)
            status = await env.read_register(REG_STATUS)
        await env.drain()
        watch.stop()
        env.model.transition = False
        env.model.read_only = True
        env.log.info("cycle %d: read-only, longest WRITE %d cycles, lowest pool sample %s",
                     env.cycle, env.write_latency_max, watch.low)

        # Writes and unmaps are refused, reads and flushes go on
        for op in (HOP_WRITE, HOP_UNMAP):
            command = await env.run(op, 100, 4)
            if command.status != ST_READ_ONLY:
                env.fail(f"{command} answered {command.status} while read-only")
        command = await env.run(HOP_FLUSH)
        if command.status != ST_OK:
            env.fail("FLUSH not OK while read-only")
        env.expect_status_bits = STATUS_READ_ONLY
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


def map_page_location(env, segment):
    """Flash unit of the segment's newest map page."""
    newest = None
    for (die, plane, sb), block in env.nand.blocks.items():
        for page, records in block.pages.items():
            if not isinstance(records, list):
                continue
            for unit, record in enumerate(records):
                if record.oob.kind == OOB_MAP and record.oob.lba == segment and \
                        record.epoch == env.nand.epoch and \
                        (newest is None or record.seq > newest[0]):
                    newest = (record.seq, (die, plane, sb, page, unit))
    return None if newest is None else newest[1]


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_map_loss(dut):
    """A map page read fails, its segment is LOST, and GC then collects its superblocks."""
    env = gc_env(dut, test_seed("gc_map_loss"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        seg = env.geometry.seg_entries
        segments = env.geometry.segments
        lost_segment = 5
        lbas = spread_lbas(env, 256)
        mine = [lba for lba in lbas if lba // seg == lost_segment]
        others = [lba for lba in lbas if lba // seg != lost_segment]

        # Write every segment in runs of 64, which the working set holds, then cycle through them so each is written back and read again
        for start in range(0, len(lbas), 64):
            await env.submit(HOP_WRITE, lbas[start], min(64, len(lbas) - start))
        await env.drain()
        await env.run(HOP_FLUSH)
        for _ in range(2):
            for segment in range(segments):
                await env.run(HOP_READ, segment * seg + env.rng.randrange(seg), 1)
        for segment in range(segments):
            if segment != lost_segment:
                await env.run(HOP_READ, segment * seg + 1, 1)
        location = map_page_location(env, lost_segment)
        if location is None:
            env.fail(f"segment {lost_segment} has no map page in flash")
        env.nand.fail_read(*location)
        env.log.info("cycle %d: map page of segment %d at %s fails its reads", env.cycle,
                     lost_segment, location)

        # The read that misses finds every entry of the segment LOST
        env.model.mark_lost(range(lost_segment * seg, (lost_segment + 1) * seg))
        command = await env.run(HOP_READ, mine[0], 2)
        if command.status != ST_MEDIA_ERROR:
            env.fail(f"read of the lost segment answered {command.status}")
        status = await env.read_register(REG_STATUS)
        if not status & STATUS_MAP_LOSS:
            env.fail(f"STATUS {status:#x} without map loss after a failed map page read")

        # Rewrite everything else, so the old superblocks hold only unreachable units, and let
        # GC collect them
        # The whole working set is live, so GC starts where the pool can still rise to
        await env.configure(**early_gc(env.geometry, MAP_LOSS_USED_AT_START))
        for start in range(0, len(others), 64):
            await env.submit(HOP_WRITE, others[start], 64)
        await env.drain()
        cleared = 0
        for _ in range(12):
            await gc_traffic(env, others, 2_000, read_share=0.2)
            cleared = await env.read_counter(25)
            if cleared:
                break
        env.log.info("cycle %d: MAP_LOSS_CLEARED %d", env.cycle, cleared)
        if cleared == 0:
            env.fail("GC cleared no leftover valid count under map loss")

        # Lost LBAs fail until rewritten
        command = await env.run(HOP_READ, mine[10], 4)
        if command.status != ST_MEDIA_ERROR:
            env.fail("lost LBAs read without MEDIA_ERROR")
        await env.run(HOP_WRITE, mine[10], 4)
        command = await env.run(HOP_READ, mine[10], 4)
        if command.status != ST_OK:
            env.fail("rewritten lost LBAs still fail")

        # Clear the map loss flag
        await env.clear_map_loss()

        def positive(value):
            """more than zero"""
            return value > 0
        env.counter_overrides["MAP_LOSS_CLEARED"] = positive
        await env.finish()

        # Superblocks not yet collected keep the counts of the entries that became LOST
        await env.check_superblock_counts(map_loss=True)
    except Exception:
        await env.diagnose()
        raise
