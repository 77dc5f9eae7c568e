"""Map unit: sweep, never-written fills and dropped metadata beats."""

import cocotb

from map_directed import Sequencer, bench_for, push_out
from map_ports import (LOST, MREQ_LOOKUP, MREQ_WRITE, UNMAPPED, buffered, entry_kind, make_ppa,
                       mapped, show_entry)
from model.encodings import L2P_MAPPED
from tb.traffic import timeout_ns

MAX_CYCLES = 80_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def sweep_first_request(dut):
    bench = bench_for(dut, "sweep_first_request", MAX_CYCLES)

    # Offer a write from reset on, so the unit takes it in its first ready cycle
    first = await bench.start(first=(MREQ_WRITE, 7))
    await bench.wait_for(first.done.is_set, "answer to the first request")
    bench.log.info("sweep took %d cycles, first request taken %d cycles after it",
                   bench.sweep_cycle - bench.release_cycle, first.taken - bench.sweep_cycle)

    # Read it back, and read never-written segments, which need no map read
    unit = await bench.lookup(7)
    entry = bench.incarnations[first.wbi][-1]
    if unit.entry not in (buffered(first.wbi), mapped(entry.ppa)):
        bench.fail(f"LBA 7 reads {show_entry(unit.entry)} after its WRITE")
    for lba in (0, 1023, 1024, bench.user_lbas - 1):
        unit = await bench.lookup(lba)
        if unit.entry != UNMAPPED:
            bench.fail(f"never-written LBA {lba} reads {show_entry(unit.entry)}")
    await bench.quiesce()

    # Reset again with a lookup offered, then check the write is gone
    first = await bench.reset(first=(MREQ_LOOKUP, 7))
    await bench.wait_for(first.done.is_set, "answer to the first request")
    if first.entry != UNMAPPED:
        bench.fail(f"LBA 7 reads {show_entry(first.entry)} in the first request after reset")
    if bench.map_read_log:
        bench.fail(f"map reads issued for never-written segments: {bench.map_read_log}")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def never_written_fill(dut):
    bench = bench_for(dut, "never_written_fill", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False
    sequence = Sequencer(bench)

    # Fill all 16 slots and eight more with never-written segments, all clean
    for segment in range(bench.segments):
        await sequence.lookup(segment * bench.seg_entries + segment, expect=UNMAPPED)

    # Every one of them misses again without a writeback or a map read
    for segment in range(bench.segments):
        await sequence.lookup(segment * bench.seg_entries + 1000, expect=UNMAPPED)
    if bench.map_read_log or bench.writeback_log:
        bench.fail("clean never-written segments caused flash traffic")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def metadata_beats_dropped(dut):
    bench = bench_for(dut, "metadata_beats_dropped", MAX_CYCLES)

    # Beats that arrive before the flash side is live are taken and dropped
    await bench.start(flash_live_delay=3000)
    for slot in (0, 3, 7, 8, 19):
        bench.stray_beats(slot, 256)
    await bench.wait_for(lambda: bench.min.idle, "stale beats taken before flash live",
                         limit=2500)
    if bench.flash_live:
        bench.fail("testbench made the flash live too early")
    bench.log.info("cycle %d: 1,280 stale beats taken before flash live", bench.cycle)
    await bench.wait_for(lambda: bench.flash_live, "flash live", limit=4000)

    # Write a page worth of entries in segment 2, write it back and read it again
    sequence = Sequencer(bench)
    lbas = [2 * bench.seg_entries + index * 37 for index in range(20)]
    for lba in lbas:
        await sequence.write(lba)
    await sequence.evict(2)
    for lba in lbas:
        await sequence.lookup(lba)
    slot = bench.map_read_log[-1][2]
    bench.log.info("segment 2 filled through metadata slot %d", slot)

    # Beats for slots without a map read must not reach any bank
    for stray in sorted({slot, (slot + 1) % 8, 12}):
        bench.stray_beats(stray, 256)
    await bench.wait_for(lambda: bench.min.idle, "stray beats taken")
    for index in range(0, bench.seg_entries, 4):
        bench.export_read(2 * bench.seg_entries + index)
    await bench.quiesce()

    # Stray beats between the beats of a real fill
    await sequence.evict(2)
    bench.hold_reads = True
    unit = bench.lookup_nowait(lbas[0])
    await bench.wait_for(lambda: bench.map_reads, "map read of segment 2")
    read = next(iter(bench.map_reads.values()))
    bench.stray_beats((read.mslot + 3) % 8, 40)
    bench.interleave_strays = (128, (read.mslot + 5) % 8, 40)
    bench.release_reads()
    await bench.wait_for(unit.done.is_set, "answer after the fill")
    for index in range(bench.seg_entries):
        bench.export_read(2 * bench.seg_entries + index)
        if index % 64 == 63:
            await bench.wait_for(lambda: len(bench.xrd.queue) < 8, "export reads taken")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def fill_from_made_page(dut):
    bench = bench_for(dut, "fill_from_made_page", MAX_CYCLES)
    rng = bench.rng
    await bench.start()
    segment = 10
    base = segment * bench.seg_entries

    # Give the segment a page, then put a page of the testbench's own in its place
    await bench.write_wait(base + 1)
    await push_out(bench, segment)
    content = []
    for index in range(bench.seg_entries):
        point = rng.random()
        if point < 0.4:
            content.append(UNMAPPED)
        elif point < 0.85:
            content.append(mapped(make_ppa(rng.randrange(40), rng.randrange(32), rng.randrange(2),
                                           rng.randrange(2), rng.randrange(4))))
        elif point < 0.95:
            content.append(LOST)
        else:
            content.append(buffered(rng.randrange(256)))
    bench.model.replace_page(segment, content)
    bench.log.info("segment %d page replaced: %d MAPPED, %d LOST entries", segment,
                   sum(entry_kind(entry) == L2P_MAPPED for entry in content),
                   content.count(LOST))

    # Every entry comes back from the beats, in its own place
    for index in range(bench.seg_entries):
        if len(bench.xrd.queue) > 8:
            await bench.wait_for(lambda: len(bench.xrd.queue) < 4, "export reads taken")
        bench.export_read(base + index)
    await bench.quiesce()
    if len(bench.map_read_log) != 1:
        bench.fail(f"expected one map read of segment {segment}, saw {bench.map_read_log}")

    # Count changes of entries read from flash follow their contents
    mapped_lbas = [base + index for index, entry in enumerate(content)
                   if entry_kind(entry) == L2P_MAPPED]
    for lba in mapped_lbas[:4]:
        await bench.write_wait(lba)
    for lba in mapped_lbas[4:8]:
        await bench.unmap(lba)
    lba = mapped_lbas[8]
    record = bench.gc_cas(lba, content[lba - base], mapped(bench.next_gc_ppa()))
    await bench.done(record)
    if not record.ok:
        bench.fail(f"GC CAS of LBA {lba} expecting {show_entry(content[lba - base])} "
                   f"from the page failed")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def map_read_after_flash_live(dut):
    bench = bench_for(dut, "map_read_after_flash_live", MAX_CYCLES)
    await bench.start(flash_live_delay=60_000)

    # Give a segment a page while the flash side is not yet live
    lba = 4 * bench.seg_entries + 44
    await bench.write_wait(lba)
    await push_out(bench, 4)
    if bench.flash_live:
        bench.fail("testbench made the flash live too early")

    # A miss to it must not read the page until flash live
    unit = bench.lookup_nowait(lba, "before flash live")
    await bench.cycles(500)
    if unit.done.is_set() or bench.map_read_log:
        bench.fail("a miss was served from flash before flash live (Map pipeline)")
    bench.go_live()
    await bench.wait_for(unit.done.is_set, "answer after flash live")
    await bench.quiesce()
    bench.log.info(bench.summary())
