"""Map misses to segments whose writebacks are still in flight."""

import cocotb

from model.encodings import (FOP_PROGRAM, FOP_READ, FOP_SLOT_READ, HOP_FLUSH, HOP_READ, HOP_WRITE,
                             MSLOT_MSHR_BASE, MSLOT_WBT_BASE, OOB_PAD, POOL_META, UNITS_PER_PAGE,
                             split_beat)
from tb.gc_cases import gc_env
from tb.gc_traffic import wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 200_000
CACHE_SLOTS = 16
WBT_ENTRIES = 8
MSHRS = 8
FILL_LIMIT = 20_000
FRAME_POLLS = 50
UNMAPPED_OFFSET = 512
UNMAPPED_UNITS = 4


def mapped_lba(env, segment):
    """The one LBA of a dirty segment that the test writes, at a distinct offset."""
    return segment * env.geometry.seg_entries + 1 + segment


def page_segment(env, mslot):
    """Segment of the map page last streamed into a writeback slot, by its one MAPPED entry."""
    found = []
    for unit in range(UNITS_PER_PAGE):
        content = env.slots.meta[mslot][unit]
        if content is None:
            continue
        for beat_index, beat in enumerate(content[1]):
            for word_index, word in enumerate(split_beat(beat)):
                if word:
                    found.append(unit * 1024 + beat_index * 4 + word_index)
    if len(found) != 1:
        env.fail(f"writeback in metadata slot {mslot} holds {len(found)} entries that are "
                 f"not UNMAPPED, expected one")
    offset = found[0]
    return offset - 1


class DescriptorLog:
    """Descriptors offered from the moment it is armed."""

    def __init__(self, env):
        self.ops = []
        self.armed = False
        env.nand.on_descriptor.append(self._descriptor)

    def _descriptor(self, op):
        if self.armed:
            self.ops.append(op)


async def slot_read_case(env, evictions, group_full):
    """Evict dirty segments into the map stream, then miss on one of them.

    The flash model holds every program from the evictions on. With group_full the
    writebacks fill the die group, so its program is issued and held. Otherwise the
    writeback waits in a partial die group, and a pad for it would be held too. Either way
    the miss must fill from the writeback's metadata slot by a slot read, with no map read
    and no pad, while the writeback has not been programmed.
    """
    segments = env.geometry.segments
    if CACHE_SLOTS + evictions > segments or evictions > WBT_ENTRIES:
        env.fail(f"{segments} segments cannot hold {evictions} evictions of dirty segments")

    # Dirty segments that will be evicted, each with one mapped LBA
    dirty = list(range(evictions))
    for segment in dirty:
        await env.submit(HOP_WRITE, mapped_lba(env, segment), 1)
    await env.drain()
    await env.run(HOP_FLUSH)
    await env.quiesce()

    # Clean segments fill the other cache slots, never written, so they need no flash read
    clean = list(range(evictions, CACHE_SLOTS))
    for segment in clean:
        await env.run(HOP_READ, segment * env.geometry.seg_entries, 1)
    env.log.info("cycle %d: %d dirty and %d clean segments resident", env.cycle, len(dirty),
                 len(clean))

    # New segments evict the dirty ones, whose writebacks then stay in flight
    env.nand.stall_programs = True
    writebacks = {}
    newcomers = list(range(CACHE_SLOTS, CACHE_SLOTS + evictions))
    for segment in newcomers:
        frames = list(env.slots.meta_frames)
        await env.run(HOP_READ, segment * env.geometry.seg_entries, 1)
        changed = []
        for _ in range(FRAME_POLLS):
            changed = [mslot for mslot in range(MSLOT_WBT_BASE, MSLOT_WBT_BASE + WBT_ENTRIES)
                       if env.slots.meta_frames[mslot] != frames[mslot]]
            if changed:
                break
            await wait_cycles(100)
        for mslot in changed:
            writebacks[page_segment(env, mslot)] = mslot
    env.log.info("cycle %d: writebacks in flight by segment and metadata slot: %s", env.cycle,
                 writebacks)
    if sorted(writebacks) != dirty:
        env.fail(f"evictions wrote back segments {sorted(writebacks)}, expected {dirty}")

    target = dirty[len(dirty) // 2]
    source = writebacks[target]
    map_programs = []
    for _ in range(FRAME_POLLS if group_full else 1):
        map_programs = [op for op in env.nand.in_flight.values() if op.op == FOP_PROGRAM and any(
            slot.pool == POOL_META and slot.index // UNITS_PER_PAGE == source
            for beat in op.beats for slot in beat.slots)]
        if map_programs:
            break
        await wait_cycles(100)
    env.log.info("cycle %d: writeback of segment %d in metadata slot %d, %s", env.cycle, target,
                 source, f"its program {map_programs[0].name()} held by the flash model"
                 if map_programs else "its die group not yet full")
    if group_full and not map_programs:
        env.fail(f"the die group of segment {target}'s writeback was not issued, so no "
                 f"program is held")

    # Miss on the segment: unmapped units read zeros, so they need no die at all
    log = DescriptorLog(env)
    log.armed = True
    base = target * env.geometry.seg_entries
    unmapped = await env.submit(HOP_READ, base + UNMAPPED_OFFSET, UNMAPPED_UNITS,
                                note="miss during writeback")
    mapped = await env.submit(HOP_READ, mapped_lba(env, target), 1, note="mapped in writeback")
    start = env.cycle
    while not unmapped.done.is_set() and env.cycle - start < FILL_LIMIT:
        await wait_cycles(50)
        env.check()
    log.armed = False

    # One slot read from the writeback's metadata slot into an MSHR's, and nothing else
    slot_reads = [op for op in log.ops if op.op == FOP_SLOT_READ]
    map_reads = [op for op in log.ops if op.op == FOP_READ and any(
        beat.slots[unit].pool == POOL_META for beat in op.beats for unit in range(4)
        if beat.unit_mask >> unit & 1)]
    pads = [op for op in log.ops if op.op == FOP_PROGRAM and any(
        oob.kind == OOB_PAD for beat in op.beats for oob in beat.oobs)]
    seen = (f"{len(slot_reads)} slot reads, {len(map_reads)} map reads and {len(pads)} "
            f"programs with pad units offered")
    if not unmapped.done.is_set():
        env.fail(f"the miss to segment {target} was not served within {FILL_LIMIT} cycles "
                 f"while its writeback's program was outstanding, with {seen}")
    if any(op.finished for op in map_programs):
        env.fail("the held writeback program finished before the miss was served")
    env.log.info("cycle %d: miss served after %d cycles with %s", env.cycle,
                 unmapped.answered - start, seen)
    if map_reads:
        env.fail(f"the miss issued a map read ({map_reads[0].name()}) for a segment whose "
                 f"writeback is in flight")
    if pads:
        env.fail(f"a pad was programmed ({pads[0].name()}) while a miss waited on a writeback "
                 f"in flight")
    if len(slot_reads) != 1:
        env.fail(f"{len(slot_reads)} slot reads for one miss, expected one")
    beat = slot_reads[0].beats[0]
    dest, src = beat.slots[0], beat.slots[1]
    if len(slot_reads[0].beats) != 1 or not beat.last:
        env.fail(f"slot read {slot_reads[0].name()} is not one beat with last set")
    if dest.pool != POOL_META or dest.index % UNITS_PER_PAGE or \
            not MSLOT_MSHR_BASE <= dest.index // UNITS_PER_PAGE < MSLOT_MSHR_BASE + MSHRS:
        env.fail(f"slot read destination {dest} is not an MSHR's metadata slot")
    if src.pool != POOL_META or src.index != source * UNITS_PER_PAGE:
        env.fail(f"slot read source {src}, expected metadata slot {source} of the writeback")
    if beat.die or beat.plane or beat.sb or beat.page or beat.unit_mask or beat.seq or any(
            oob.kind or oob.lba for oob in beat.oobs):
        env.fail(f"slot read beat with address, mask, sequence or OOB fields set: {beat}")

    # Let the programs go, and the mapped unit reads its data from flash
    env.nand.stall_programs = False
    await mapped.wait()
    env.check()
    env.log.info("cycle %d: mapped unit of segment %d read back after the programs went on",
                 env.cycle, target)
    await env.finish()
    await env.check_superblock_counts()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def slot_read_program_held(dut):
    """A miss to a segment whose writeback program the flash model holds fills by slot read."""
    env = gc_env(dut, test_seed("slot_read_program_held"), max_cycles=MAX_CYCLES,
                 stall_cycles=60_000)
    await env.start()
    try:
        evictions = env.geometry.units_per_die_group // env.geometry.map_page_units
        await slot_read_case(env, evictions, group_full=True)
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def slot_read_partial_group(dut):
    """A miss to a segment whose writeback waits alone in a partial die group fills by slot read."""
    env = gc_env(dut, test_seed("slot_read_partial_group"), max_cycles=MAX_CYCLES,
                 stall_cycles=60_000)
    await env.start()
    try:
        await slot_read_case(env, 1, group_full=False)
    except Exception:
        await env.diagnose()
        raise
