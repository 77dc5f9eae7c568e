"""Map unit: forced writebacks and summary beats for garbage collection."""

import cocotb

from map_directed import Sequencer, bench_for, push_out
from tb.traffic import timeout_ns

MAX_CYCLES = 150_000


def segment_lba(bench, segment, offset):
    return segment * bench.seg_entries + offset


async def map_check(bench, segment, ppa, live, why):
    record = bench.gc_map_check(segment, ppa)
    await bench.done(record, "map check")
    if record["live"] != live:
        bench.fail(f"map check of segment {segment} at {ppa:#x} ({why}) answered "
                   f"live={record['live']}, expected {live}")


async def forced_move(bench, segment, why):
    """Force a writeback of segment and wait until its page has moved."""
    old = bench.model.directory_entry(segment)
    reads = len(bench.map_read_log)
    bench.force_writeback(segment)
    await bench.wait_for(lambda: bench.model.directory_entry(segment) != old,
                         f"forced writeback of segment {segment} done ({why})")
    new = bench.model.directory_entry(segment)
    moved_by = bench.placed_writebacks[new]["writeback"]
    if moved_by.forced_bit != 1:
        bench.fail(f"forced writeback of segment {segment} streamed with forced="
                   f"{moved_by.forced_bit} (Encodings, writeback beats)")
    await bench.cycles(4)
    await map_check(bench, segment, old, 0, "page before the forced writeback")
    await map_check(bench, segment, new, 1, "page after the forced writeback")
    loaded = [item[1] for item in bench.map_read_log[reads:]].count(segment)
    bench.log.info("segment %d (%s) moved from %#x to %#x, %d map reads", segment, why, old,
                   new, loaded)
    return loaded


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def forced_writeback(dut):
    bench = bench_for(dut, "forced_writeback", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)

    # Pages for four segments, then three states: dirty, clean and outside the cache
    dirty, clean, outside, busy = 3, 4, 5, 6
    for segment in (dirty, clean, outside, busy):
        await sequence.write(segment_lba(bench, segment, 1))
        await sequence.evict(segment)
    await sequence.write(segment_lba(bench, dirty, 2))
    await sequence.lookup(segment_lba(bench, clean, 2))
    await bench.quiesce()

    # Each is written as a new page, loading the one outside first
    if await forced_move(bench, dirty, "resident and dirty"):
        bench.fail("forced writeback of a resident segment read its page")
    if await forced_move(bench, clean, "resident and clean"):
        bench.fail("forced writeback of a resident segment read its page")
    if await forced_move(bench, outside, "outside the cache") != 1:
        bench.fail("forced writeback of a segment outside the cache did not read it once")

    # Traffic on the segment around its forced writeback
    rng = bench.rng
    for _ in range(3):
        for offset in rng.sample(range(bench.seg_entries), 12):
            point = rng.random()
            if point < 0.4:
                bench.write(segment_lba(bench, dirty, offset), "around the force")
            elif point < 0.8:
                bench.lookup_nowait(segment_lba(bench, dirty, offset), "around the force")
            else:
                bench.export_read(segment_lba(bench, dirty, offset))
            if offset % 3 == 0:
                await bench.cycles(1)
        bench.force_writeback(dirty)
        await bench.quiesce()

    # A force while the segment's own writeback is in flight
    await bench.write_wait(segment_lba(bench, busy, 3))
    bench.hold_segments = {busy}
    original = bench.model.directory_entry(busy)
    for other in range(bench.segments):
        if other != busy:
            bench.lookup_nowait(segment_lba(bench, other, 4))
    await bench.wait_for(lambda: busy in bench.wb_by_segment
                         and bench.wb_by_segment[busy].placed is not None,
                         "eviction writeback placed")
    bench.force_writeback(busy)
    await bench.cycles(400)
    bench.release_writebacks()
    await bench.quiesce()
    if bench.model.directory_entry(busy) == original:
        bench.fail("segment still points at its old page after an eviction and a force")
    await map_check(bench, busy, original, 0, "page before the eviction")
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def summary_beats_forwarded(dut):
    bench = bench_for(dut, "summary_beats_forwarded", MAX_CYCLES)

    # Summary beats before flash live are stale and dropped
    await bench.start(flash_live_delay=3000)
    bench.summary_beats(20, 256)
    bench.summary_beats(21, 100)
    await bench.wait_for(lambda: bench.min.idle, "stale summary beats taken", limit=2500)
    if bench.flash_live or bench.events["gsum"]:
        bench.fail("summary beats forwarded before flash live (Flash idle and reset)")
    await bench.wait_for(lambda: bench.flash_live, "flash live", limit=4000)

    # Whole summary units on both slots, with backpressure from GC
    for mslot in (20, 21, 20):
        bench.summary_beats(mslot)
    await bench.quiesce()

    # A held GC side holds the stream
    bench.gsum.force = 0
    bench.summary_beats(21, 64)
    await bench.cycles(300)
    taken = bench.events["summary_beat"] - bench.events["gsum"] - 356
    if taken > 2:
        bench.fail(f"{taken} summary beats taken while GC was not ready (Garbage collection "
                   f"between units)")
    bench.gsum.force = None
    await bench.quiesce()

    # Summary beats between the beats of a map page
    sequence = Sequencer(bench)
    await sequence.write(segment_lba(bench, 8, 1))
    await sequence.evict(8)
    bench.interleave_strays = (100, 21, 40)
    await sequence.lookup(segment_lba(bench, 8, 1))
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def write_during_forced_writeback(dut):
    bench = bench_for(dut, "write_during_forced_writeback", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 9
    await sequence.write(segment_lba(bench, segment, 1))
    await sequence.evict(segment)
    await sequence.write(segment_lba(bench, segment, 2))
    await bench.quiesce()

    # Writes land on entries the forced writeback has already streamed and on later ones
    bench.wbk.rate = 0.3
    bench.force_writeback(segment)
    await bench.wait_for(lambda: segment in bench.wb_by_segment
                         and len(bench.wb_by_segment[segment].beats) >= 16,
                         "forced writeback under way")
    early = [segment_lba(bench, segment, offset) for offset in (0, 5, 40)]
    late = [segment_lba(bench, segment, offset) for offset in (900, 1023)]
    units = [bench.write(lba, "during the forced writeback") for lba in early + late]
    for unit in units:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    bench.wbk.rate = 1.0
    await bench.quiesce()

    # Nothing written during the stream may be lost when the segment is evicted
    await push_out(bench, segment)
    for lba in early + late:
        await bench.lookup(lba)
    await bench.quiesce()
    bench.log.info(bench.summary())
