"""Release of superblocks that hold counts of LOST entries."""

import cocotb

from model.cfl_model import COUNTER_INDEX, REG_STATUS, RELEASE_CLEAR
from model.encodings import (FOP_ERASE, FOP_PROGRAM, HOP_FLUSH, HOP_READ, HOP_WRITE,
                             ST_MEDIA_ERROR, STATUS_NAMES)
from tb.env import STATUS_MAP_LOSS, Backpressure
from tb.gc_cases import gc_env, reset_thresholds
from tb.gc_traffic import GcObserver, wait_cycles
from tb.traffic import test_seed, timeout_ns
from test_gc_retire import map_page_location

MAX_CYCLES = 1_500_000
LOST_SEGMENT = 0
LOST_UNITS = 10
VICTIM = 0
OVERWRITES = 3
ROUNDS = 4
CHOICE_LIMIT = 300_000
REUSE_LIMIT = 60_000
REUSE_LBAS = range(2_048, 8_192)


class ReuseWatch:
    """Records the erase of a superblock on every die and the programs that follow it."""

    def __init__(self, env, sb):
        self.env = env
        self.sb = sb
        self.erased_dies = set()
        self.erased = None
        self.programmed = None
        env.nand.on_descriptor.append(self._descriptor)

    def _descriptor(self, op):
        if op.epoch != self.env.nand.epoch or op.beats[0].sb != self.sb:
            return
        if op.op == FOP_ERASE:
            self.erased_dies.add(op.die)
            if len(self.erased_dies) == self.env.geometry.dies and self.erased is None:
                self.erased = self.env.cycle
        elif op.op == FOP_PROGRAM and self.erased is not None and self.programmed is None:
            self.programmed = self.env.cycle


def release_victims(env, observer, released):
    """Give the model every victim chosen since the last call, in the order they were chosen."""
    decisions = {}
    for sb in observer.summary_read_sbs[len(released):]:
        released.append(sb)
        decisions[sb] = env.model.release(sb)
    return decisions


async def map_loss_release(dut, name, clear, reuse_victim):
    backpressure = Backpressure.random(0.6)
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES, backpressure=backpressure,
                 stall_cycles=60_000)
    await env.start()
    try:
        seg = env.geometry.seg_entries
        segments = env.geometry.segments
        superblocks = env.geometry.superblocks
        observer = GcObserver(env)
        reuse = ReuseWatch(env, VICTIM)
        released = []

        # Fill with every ready high, because only placement matters until the loss
        env.backpressure = Backpressure()

        # Put LBAs 0 to 9 at the head of superblock 0, among data that later dies
        await env.run(HOP_WRITE, 0, LOST_UNITS)
        for _ in range(OVERWRITES):
            for lba in range(seg, 2 * seg, 256):
                await env.submit(HOP_WRITE, lba, 256)
        await env.drain()

        # Dirty every other segment, so that segment 0 is written back and evicted
        for round_number in range(ROUNDS):
            for segment in range(2, segments):
                await env.submit(HOP_WRITE, segment * seg + round_number, 1)
            await env.drain()
            await env.run(HOP_FLUSH)
        await env.quiesce()
        env.log.info("cycle %d: %d map pages streamed out, %d superblocks programmed",
                     env.cycle, env.writeback_frames, len(env.nand.programmed_sbs))
        location = map_page_location(env, LOST_SEGMENT)
        if location is None:
            env.fail(f"segment {LOST_SEGMENT} has no programmed map page")

        # Fail the map page, so that the next miss finds every entry of segment 0 LOST
        env.backpressure = backpressure
        env.nand.fail_read(*location)
        leftover = env.lose_segment(LOST_SEGMENT)
        places = sorted(set(leftover.values()))
        env.log.info("cycle %d: map page of segment %d at %s fails its reads, its %d "
                     "programmed units lie in superblocks %s", env.cycle, LOST_SEGMENT,
                     location, len(leftover), places)
        if len(leftover) != LOST_UNITS or places != [VICTIM]:
            env.fail(f"LBAs 0 to {LOST_UNITS - 1} lie in superblocks {places}, expected "
                     f"{LOST_UNITS} units in superblock {VICTIM}")
        map_reads = env.nand.counts["map_reads"]
        slot_reads = env.nand.counts["slot_reads"]
        command = await env.run(HOP_READ, 0, LOST_UNITS)
        if command.status != ST_MEDIA_ERROR:
            env.fail(f"READ of the lost LBAs answered {STATUS_NAMES[command.status]}")
        if env.nand.counts["map_reads"] == map_reads or \
                env.nand.counts["slot_reads"] != slot_reads:
            env.fail(f"the miss to segment {LOST_SEGMENT} issued "
                     f"{env.nand.counts['map_reads'] - map_reads} map reads and "
                     f"{env.nand.counts['slot_reads'] - slot_reads} slot reads, expected a "
                     f"map read")
        status = await env.read_register(REG_STATUS)
        env.log.info("cycle %d: READ of LBAs 0 to %d answered MEDIA_ERROR, STATUS %#x",
                     env.cycle, LOST_UNITS - 1, status)
        if not status & STATUS_MAP_LOSS:
            env.fail(f"STATUS {status:#x} without map loss after a failed map page read")

        # Acknowledge the loss, or leave the flag set
        if clear:
            status = await env.clear_map_loss()
            env.log.info("cycle %d: map loss cleared, STATUS %#x", env.cycle, status)
        else:
            env.expect_status_bits = STATUS_MAP_LOSS

        # Run GC from above the pool level until superblock 0 has been chosen
        free, retired = await env.read_pool()
        env.log.info("cycle %d: POOL %d free, %d retired, GC starts", env.cycle, free, retired)
        await env.configure(gc_start=superblocks - 1, gc_stop=superblocks - 1)
        start = env.cycle
        while VICTIM not in observer.summary_read_sbs:
            if env.cycle - start > CHOICE_LIMIT:
                env.fail(f"GC chose victims {observer.summary_read_sbs} in {CHOICE_LIMIT} "
                         f"cycles, but not superblock {VICTIM}")
            await wait_cycles(500)
            env.check()

        # Stop GC once that victim has been released
        await env.stop_gc()
        decisions = release_victims(env, observer, released)
        cleared = await env.read_counter(COUNTER_INDEX["MAP_LOSS_CLEARED"])
        retired_count = await env.read_counter(COUNTER_INDEX["RETIRED"])
        free_after, retired = await env.read_pool()
        env.log.info("cycle %d: victims %s, MAP_LOSS_CLEARED %d (model %d), RETIRED %d, "
                     "POOL %d free %d retired", env.cycle, released, cleared,
                     env.model.counters["MAP_LOSS_CLEARED"], retired_count, free_after,
                     retired)
        if decisions.get(VICTIM) != RELEASE_CLEAR:
            env.fail(f"the model does not clear superblock {VICTIM}'s leftover count")
        if retired_count or retired:
            env.fail(f"RETIRED is {retired_count} and POOL shows {retired} retired after "
                     f"victims {released}, none of which holds a live or unreadable unit")
        if cleared != env.model.counters["MAP_LOSS_CLEARED"]:
            env.fail(f"MAP_LOSS_CLEARED is {cleared}, expected "
                     f"{env.model.counters['MAP_LOSS_CLEARED']} for victims {released}")

        # Take superblocks until superblock 0 comes round in the pool again
        env.backpressure = Backpressure()
        await env.configure(**reset_thresholds(env.geometry))
        lba = REUSE_LBAS.start
        while reuse_victim and reuse.programmed is None:
            if env.nand.counts["host"] > REUSE_LIMIT:
                env.fail(f"superblock {VICTIM} was not erased and programmed again within "
                         f"{REUSE_LIMIT} host units, erase at cycle {reuse.erased}")
            await env.submit(HOP_WRITE, lba, 256)
            lba = lba + 256 if lba + 512 <= REUSE_LBAS.stop else REUSE_LBAS.start
        await env.drain()
        release_victims(env, observer, released)
        if reuse_victim:
            env.log.info("cycle %d: superblock %d erased at cycle %d and programmed at cycle "
                         "%d", env.cycle, VICTIM, reuse.erased, reuse.programmed)

        # Segment 0 stays LOST until rewritten
        for lba in range(0, seg, 256):
            command = await env.run(HOP_READ, lba, 256)
            if command.status != ST_MEDIA_ERROR:
                env.fail(f"READ of lost LBAs {lba} to {lba + 255} answered "
                         f"{STATUS_NAMES[command.status]}")

        # The count read-back checks the data of every LBA as well
        await env.finish(verify=False)
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_map_loss_cleared(dut):
    """Superblock 0 keeps the count of LBAs 0 to 9 after their map page fails and software
    clears the flag, and GC clears the count and erases it."""
    await map_loss_release(dut, "gc_map_loss_cleared", clear=True, reuse_victim=True)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_map_loss_kept(dut):
    """The same with the map loss flag left set."""
    await map_loss_release(dut, "gc_map_loss_kept", clear=False, reuse_victim=False)
