"""Map cache eviction tests."""

import cocotb

from model.cfl_model import REG_STATUS
from model.encodings import (FOP_PROGRAM, FOP_SLOT_READ, HOP_READ, HOP_UNMAP, HOP_WRITE, L2P,
                             L2P_MAPPED, MSLOT_WBT_BASE, OOB_MAP, OOB_PAD, POOL_META, PPA,
                             ST_MEDIA_ERROR, ST_OK, UNITS_PER_PAGE, split_beat)
from tb.env import Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 200_000
CACHE_SLOTS = 16
WBT_ENTRIES = 8
READ_LENGTH = 8
STATUS_GC_ACTIVE = 1 << 3
STATUS_MAP_LOSS = 1 << 4
UNWRITTEN_OFFSET = 700


def segment_lba(env, segment, offset=0):
    return segment * env.geometry.seg_entries + offset


class MapStreamLog:
    """Programs that carry metadata units, and slot reads, from the start of the test."""

    def __init__(self, env):
        self.map_programs = []
        self.pad_programs = []
        self.slot_reads = []
        env.nand.on_descriptor.append(self._descriptor)

    def _descriptor(self, op):
        if op.op == FOP_SLOT_READ:
            self.slot_reads.append(op)
        if op.op != FOP_PROGRAM:
            return
        kinds = {oob.kind for beat in op.beats for oob in beat.oobs}
        if OOB_MAP in kinds:
            self.map_programs.append(op)
        if OOB_PAD in kinds:
            self.pad_programs.append(op)


def writeback_slots(env):
    """Writeback metadata slots that have streamed a page since the reset."""
    return [mslot for mslot in range(MSLOT_WBT_BASE, MSLOT_WBT_BASE + WBT_ENTRIES)
            if env.slots.meta_frames[mslot]]


def page_segments(env, mslot):
    """Segments of the units that the MAPPED entries of a streamed map page point at."""
    found = set()
    for unit in range(UNITS_PER_PAGE):
        content = env.slots.meta[mslot][unit]
        if content is None:
            continue
        for beat in content[1]:
            for word in split_beat(beat):
                entry = L2P.unpack(word)
                if entry["kind"] != L2P_MAPPED:
                    continue
                ppa = PPA.unpack(entry["value"])
                record = env.nand.unit_at(ppa["die"], ppa["plane"], ppa["sb"], ppa["page"],
                                          ppa["unit"])
                if record is None:
                    env.fail(f"map page in metadata slot {mslot} points at {ppa}, which holds "
                             f"nothing")
                found.add(record.oob.lba // env.geometry.seg_entries)
    return found


async def dirty_and_evict(env):
    """Dirty one segment more than the cache holds, so segment 0 is written back.

    Returns the metadata slot of segment 0's writeback.
    """
    for segment in range(CACHE_SLOTS + 1):
        await env.run(HOP_WRITE, segment_lba(env, segment, 5), 2)
    slots = writeback_slots(env)
    env.log.info("cycle %d: %d writebacks streamed after %d dirty segments, slots %s",
                 env.cycle, env.writeback_frames, CACHE_SLOTS + 1, slots)
    if env.writeback_frames != 1 or len(slots) != 1:
        env.fail(f"{env.writeback_frames} writebacks streamed into slots {slots} after "
                 f"{CACHE_SLOTS + 1} dirty segments, expected exactly one, of segment 0")
    segments = page_segments(env, slots[0])
    if segments - {0}:
        env.fail(f"the writeback in metadata slot {slots[0]} maps LBAs of segments "
                 f"{sorted(segments)}, expected segment 0, the least recently used")
    return slots[0]


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_dirty_miss_waits(dut):
    """A miss to a segment whose writeback sits alone in the idle map stream's die group."""
    env = CflEnv(dut, test_seed("evict_dirty_miss_waits"), max_cycles=MAX_CYCLES,
                 stall_cycles=20_000)
    log = MapStreamLog(env)
    await env.start()
    source = await dirty_and_evict(env)

    # The writeback must wait alone in the map stream's open die group, with GC idle
    status = await env.read_register(REG_STATUS)
    counts = env.nand.counts
    if status & STATUS_GC_ACTIVE or counts["summary_reads"] or counts["gc_reads"]:
        env.fail(f"GC is not idle before the miss: STATUS {status:#x}, "
                 f"{counts['summary_reads']} summary reads, {counts['gc_reads']} GC reads")
    if log.map_programs or log.pad_programs:
        first = (log.map_programs + log.pad_programs)[0]
        env.fail(f"{first.name()} carries map or pad units before the miss, so segment 0's "
                 f"writeback does not wait alone in a partial die group")
    env.log.info("cycle %d: segment 0's writeback waits alone in metadata slot %d, GC idle",
                 env.cycle, source)

    # The miss must be served from the writeback's metadata slot, without a pad or a map
    # read. The writeback that the miss itself causes may fill that die group when a map
    # page is four units, so map programs are not counted.
    counts_before = dict(env.nand.counts)
    slot_reads_before = len(log.slot_reads)
    await env.run(HOP_READ, segment_lba(env, 0, 4), 4)
    for kind, name in (("map_reads", "map page read"), ("pad", "pad unit")):
        if env.nand.counts[kind] != counts_before[kind]:
            env.fail(f"the miss to segment 0 caused {env.nand.counts[kind] - counts_before[kind]} "
                     f"{name}s, expected none")
    slot_reads = log.slot_reads[slot_reads_before:]
    if not slot_reads:
        env.fail("segment 0 came back without a slot read of its writeback")
    sources = [op.beats[0].slots[1] for op in slot_reads]
    if any(slot.pool != POOL_META or slot.index != source * UNITS_PER_PAGE
           for slot in sources):
        env.fail(f"slot reads from {sources}, expected metadata slot {source} only")
    env.log.info("cycle %d: miss to segment 0 served by %d slot reads from slot %d, with no "
                 "pad or map read", env.cycle, len(slot_reads), source)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_all_segments(dut):
    """All 24 segments compete for 16 slots while misses wait on writebacks."""
    env = CflEnv(dut, test_seed("evict_all_segments"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    segments = env.geometry.segments
    entries = env.geometry.seg_entries

    for round_number in range(4):
        order = list(range(segments))
        env.rng.shuffle(order)
        for segment in order:
            length = env.rng.randint(1, 8)
            lba = segment_lba(env, segment, env.rng.randrange(entries - length + 1))
            await env.submit(HOP_WRITE, lba, length)

            # Read a segment that was probably evicted a moment ago
            other = order[env.rng.randrange(len(order))]
            offset = env.rng.randrange(entries - READ_LENGTH + 1)
            await env.submit(HOP_READ, segment_lba(env, other, offset), READ_LENGTH)
            if env.rng.random() < 0.1:
                await env.submit(HOP_UNMAP, lba, 1)
        await env.drain()
        env.log.info("cycle %d: round %d done, %d writebacks streamed, %d map reads", env.cycle,
                     round_number, env.writeback_frames, env.nand.counts["map_reads"])
    if env.nand.counts["map_reads"] == 0:
        env.fail("no map page was read back")
    await env.finish()


async def faulty_slot_read(env, log, segment, mode):
    """Miss on a segment whose writeback is in flight, with its slot read answered faulty."""
    seg = env.geometry.seg_entries
    left = env.nand.fault_slot_read_when(lambda op: True, mode)
    slot_reads_before = len(log.slot_reads)
    map_reads_before = env.nand.counts["map_reads"]
    env.model.mark_lost(range(segment_lba(env, segment), segment_lba(env, segment) + seg))
    command = await env.run(HOP_READ, segment_lba(env, segment, 4), 4,
                            note=f"miss with slot read {mode}")
    if left[0]:
        env.fail(f"the miss to segment {segment} was served without a slot read")
    if len(log.slot_reads) - slot_reads_before != 1 or \
            env.nand.counts["map_reads"] != map_reads_before:
        env.fail(f"the miss to segment {segment} issued "
                 f"{len(log.slot_reads) - slot_reads_before} slot reads and "
                 f"{env.nand.counts['map_reads'] - map_reads_before} map reads, expected one "
                 f"slot read")
    if command.status != ST_MEDIA_ERROR:
        env.fail(f"read of segment {segment} after a faulty slot read answered "
                 f"{command.status}")

    # Every entry of the segment is LOST, written or not
    await env.run(HOP_READ, segment_lba(env, segment, UNWRITTEN_OFFSET), 2)
    status = await env.read_register(REG_STATUS)
    if not status & STATUS_MAP_LOSS:
        env.fail(f"STATUS {status:#x} without map loss after a slot read with {mode}")
    env.log.info("cycle %d: slot read of segment %d with %s, segment reads MEDIA_ERROR, "
                 "STATUS %#x", env.cycle, segment, mode, status)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_slot_read_fail(dut):
    """Slot reads that fail or miss a beat are failed map reads."""
    env = CflEnv(dut, test_seed("evict_slot_read_fail"), max_cycles=MAX_CYCLES,
                 stall_cycles=20_000)
    log = MapStreamLog(env)
    await env.start()
    await dirty_and_evict(env)

    # Hold programs, so each writeback stays in flight however few map pages a die group
    # holds. Each miss evicts the next dirty segment, whose writeback serves the next case.
    env.nand.stall_programs = True
    await faulty_slot_read(env, log, 0, "fail")
    await faulty_slot_read(env, log, 1, "missing")
    env.nand.stall_programs = False
    env.log.info("cycle %d: %d faulty slot reads, programs released", env.cycle,
                 len(env.nand.failed_slot_reads))

    # Rewritten LBAs read cleanly, the rest of the segments stay lost
    for segment in (0, 1):
        await env.run(HOP_WRITE, segment_lba(env, segment, 4), 4)
        command = await env.run(HOP_READ, segment_lba(env, segment, 4), 4)
        if command.status != ST_OK:
            env.fail(f"rewritten LBAs of segment {segment} answered {command.status}")
        command = await env.run(HOP_READ, segment_lba(env, segment, 2), 8)
        if command.status != ST_MEDIA_ERROR:
            env.fail(f"LBAs of segment {segment} around the rewritten ones answered "
                     f"{command.status}")
    env.expect_status_bits = STATUS_MAP_LOSS
    await env.finish()
