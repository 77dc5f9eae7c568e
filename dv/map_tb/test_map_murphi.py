"""Map unit: the protocol models' counterexamples."""

import cocotb

from map_directed import Sequencer, bench_for
from map_ports import UNMAPPED, buffered, mapped, show_entry
from test_map_cache import hold_writeback_of
from tb.traffic import timeout_ns

MAX_CYCLES = 150_000


def segment_lba(bench, segment, offset):
    return segment * bench.seg_entries + offset


async def paged_outside(bench, sequence, segment):
    """Give segment a page and leave it outside the cache."""
    await sequence.write(segment_lba(bench, segment, 1))
    await sequence.evict(segment)
    await bench.quiesce()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def commit_reported_when_applied(dut):
    """Messages model: a commit CAS that overtakes its WRITE frees a live entry."""
    bench = bench_for(dut, "commit_reported_when_applied", MAX_CYCLES)
    await bench.start()
    bench.cas_delay = (0, 0)
    sequence = Sequencer(bench)
    await paged_outside(bench, sequence, 6)

    # Two writes wait in one MSHR while their programs are already done
    bench.hold_reads = True
    writes = [bench.write(segment_lba(bench, 6, offset), "waits in the MSHR")
              for offset in (40, 41)]
    await bench.wait_for(lambda: all(unit.taken for unit in writes), "writes taken")
    await bench.cycles(300)
    early = [unit for unit in writes if unit.committed is not None]
    if early:
        bench.fail(f"commit of {early[0]} reported while it waited for its fill (Write path "
                   f"between units)")

    # Once applied, each commit comes before its CAS, and both CASes succeed
    bench.release_reads()
    for unit in writes:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.quiesce()
    for unit in writes:
        entry = bench.incarnations[unit.wbi][-1]
        if not entry.cas.ok:
            bench.fail(f"commit CAS of entry {unit.wbi} failed although it followed the commit")
        if bench.model.value(unit.lba) != mapped(entry.ppa):
            bench.fail(f"LBA {unit.lba} holds {show_entry(bench.model.value(unit.lba))}")
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def wake_after_parking_answer(dut):
    """Messages model: a wake delivered before its read parks leaves the read parked."""
    bench = bench_for(dut, "wake_after_parking_answer", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False
    sequence = Sequencer(bench)
    await paged_outside(bench, sequence, 7)

    parked = 0
    for round_number, held in enumerate((True, False, False)):
        lba = segment_lba(bench, 7, 100 + round_number)
        write = await bench.write_wait(lba)
        entry = bench.wb_entries[write.wbi]
        if held:
            await push_segment_out(bench, 7)
            await bench.quiesce()
            bench.hold_reads = True

        # The lookup reads BUFFERED just ahead of the CAS that wakes it
        lookup = bench.lookup_nowait(lba, "parks")
        lookup.park = True
        if round_number < 2:
            await bench.wait_for(lambda: lookup.taken is not None, "lookup taken")
        cas = bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa), entry.wbi, entry)
        if held:
            await bench.wait_for(lambda: cas.taken is not None, "CAS taken")
            bench.release_reads()
        await bench.done(cas)
        await bench.wait_for(lookup.done.is_set, "answer to the parking lookup")
        if lookup.entry != buffered(entry.wbi):
            bench.log.info("round %d: lookup came after the CAS and read %s", round_number,
                           show_entry(lookup.entry))
            continue
        await bench.wait_for(lambda: lookup.relookup is not None, "wake of the parked lookup")
        bench.log.info("round %d: lookup answered at cycle %d, wake at cycle %d", round_number,
                       lookup.seen, cas.woken)
        await bench.wait_for(lookup.relookup.done.is_set, "lookup after the wake")
        if lookup.relookup.entry != mapped(entry.ppa):
            bench.fail(f"lookup after the wake read {show_entry(lookup.relookup.entry)}")
        parked += 1
    if parked < 2:
        bench.fail(f"only {parked} of three lookups parked ahead of their CAS")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def victim_not_in_use(dut):
    """Pipeline model: a miss takes the slot a replayed GC CAS is about to write."""
    bench = bench_for(dut, "victim_not_in_use", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 5
    await paged_outside(bench, sequence, segment)
    lba = segment_lba(bench, segment, 1)

    # Offer a miss to a never-written segment at each cycle around the replay
    for offset in range(8):
        await push_segment_out(bench, segment)
        await bench.quiesce(report=False)
        others = [other for other in range(bench.segments) if other != segment]
        fresh = next(other for other in others[:-16]
                     if bench.model.directory_entry(other) is None)
        value = bench.model.value(lba)
        bench.hold_reads = True
        cas = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "only waiter")
        await bench.wait_for(lambda: len(bench.map_reads) == 1, "held map read")
        read = next(iter(bench.map_reads.values()))
        bench.release_reads()
        await bench.wait_for(lambda: read.done is not None, "fill completed")
        await bench.cycles(offset)
        other = bench.lookup_nowait(segment_lba(bench, fresh, 3), f"miss {offset} after fill")
        await bench.done(cas)
        await bench.wait_for(other.done.is_set, "answer to the miss")
        if not cas.ok:
            bench.fail(f"GC CAS expecting {show_entry(value)} failed")
        check = await bench.lookup(lba)
        if check.entry != cas.new:
            bench.fail(f"relocation of LBA {lba} lost: reads {show_entry(check.entry)} "
                       f"after a miss {offset} cycles after its fill (Map pipeline, stage A)")
    await bench.quiesce()
    bench.log.info(bench.summary())


async def push_segment_out(bench, segment):
    for other in range(bench.segments):
        if other != segment:
            await bench.lookup(segment_lba(bench, other, 2))


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def waiter_list_full_replay(dut):
    """Pipeline model: a request waiting for a waiter entry blocks the replay."""
    bench = bench_for(dut, "waiter_list_full_replay", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 11
    await paged_outside(bench, sequence, segment)

    # More waiters than any waiter list holds, still offered when the fill lands
    bench.hold_reads = True
    crowd = [bench.export_read(segment_lba(bench, segment, offset)) for offset in range(600)]
    crowd += [bench.gc_check(segment_lba(bench, segment, offset), 0) for offset in range(200)]
    units = [bench.lookup_nowait(segment_lba(bench, segment, offset)) for offset in range(48)]
    await bench.wait_for(lambda: bench.map_reads, "held map read")
    await bench.cycles(400)
    bench.log.info("cycle %d: %d export reads still offered at the fill", bench.cycle,
                   len(bench.xrd.queue) + (0 if bench.xrd.current is None else 1))
    bench.release_reads()
    for record in crowd:
        await bench.done(record, "waiter")
    for unit in units:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_wait_on_writeback_pads(dut):
    """Messages model: a wait on a placed, unprogrammed page must pad its die group."""
    bench = bench_for(dut, "gc_wait_on_writeback_pads", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    writeback = await hold_writeback_of(bench, sequence, 2, True)
    await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")

    # GC requests to the segment fill from the writeback's slot and wait on nothing
    lba = segment_lba(bench, 2, 11)
    pads_before = len(bench.pads)
    check = bench.gc_check(lba, 0)
    cas = bench.gc_cas(lba, UNMAPPED, mapped(bench.next_gc_ppa()))
    await bench.done(check)
    await bench.done(cas)
    if writeback.done is not None:
        bench.fail("the held program finished before the GC requests were answered")
    if any(ppa == writeback.ppa for _, ppa in bench.pads[pads_before:]):
        bench.fail("pad by PPA for GC requests that read the writeback's slot")

    # A force finds the writeback in flight and waits on it, so the map pads it
    bench.force_writeback(2)
    await bench.wait_for(lambda: any(ppa == writeback.ppa for _, ppa in bench.pads[pads_before:]),
                         "pad by PPA for a force that waits on the writeback (Map cache)",
                         limit=2000)
    bench.finish_writeback(writeback)
    bench.release_writebacks()
    await bench.quiesce()
    bench.log.info(bench.summary())


async def dirty_in_order(bench, sequence, segments):
    """Write one entry in each segment, so that the first is least recent."""
    for segment in segments:
        await sequence.write(segment_lba(bench, segment, 3))


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def slot_held_for_slot_read(dut):
    """Messages model: a writeback's slot freed at its program under an outstanding slot read."""
    bench = bench_for(dut, "slot_held_for_slot_read", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    await dirty_in_order(bench, sequence, range(16))

    # Segment 0 is evicted first, so its writeback takes the lowest table entry
    bench.hold_done = True
    await sequence.lookup(segment_lba(bench, 16, 1))
    first = bench.wb_by_segment[0]
    await bench.wait_for(lambda: first.placed is not None, "writeback of segment 0 placed")

    # A miss to segment 0 reads the slot, and its answer is held back
    bench.hold_reads = True
    reads_before = len(bench.slot_read_log)
    lba = segment_lba(bench, 0, 3)
    lookup = bench.lookup_nowait(lba, "fills by slot read")
    await bench.wait_for(lambda: len(bench.slot_read_log) > reads_before, "slot read taken",
                         limit=3000)

    # The program completes while the slot read is outstanding
    bench.finish_writeback(first)
    await bench.wait_for(lambda: first.done is not None and first.done >= 0,
                         "program of segment 0 done")
    bench.release_writebacks()

    # Later writebacks take the lowest free entry, which must not be the held one
    writebacks_before = len(bench.writeback_log)
    misses = [bench.lookup_nowait(segment_lba(bench, segment, 1), "evicts a dirty segment")
              for segment in range(17, 23)]
    for unit in misses:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.wait_for(lambda: len(bench.writeback_log) >= writebacks_before + 6
                         and not bench.writebacks, "writebacks of the evicted segments done",
                         limit=20_000)
    if lookup.done.is_set():
        bench.fail("the lookup was answered while its slot read was held")
    bench.log.info("cycle %d: %d writebacks done under the held slot read", bench.cycle,
                   len(bench.writeback_log) - writebacks_before)

    # The slot read now finds the page it asked for
    bench.release_reads()
    await bench.wait_for(lookup.done.is_set, "answer to the lookup")
    if lookup.entry != bench.model.value(lba):
        bench.fail(f"lookup of LBA {lba} read {show_entry(lookup.entry)}")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def refilled_segment_kept_dirty(dut):
    """Messages model: a segment refilled by slot read and dirtied is evicted a second time."""
    bench = bench_for(dut, "refilled_segment_kept_dirty", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    await dirty_in_order(bench, sequence, range(16))

    # Evict segment 0 with its program held, then refill it by slot read and dirty it
    bench.hold_segments = {0}
    await sequence.lookup(segment_lba(bench, 16, 1))
    first = bench.wb_by_segment[0]
    await bench.wait_for(lambda: first.placed is not None, "writeback of segment 0 placed")
    await sequence.write(segment_lba(bench, 0, 4), "refills segment 0")

    # Segment 0 becomes least recent, and misses pass over it while its program is held
    for segment in list(sequence.lru.order):
        if segment != 0:
            await sequence.lookup(segment_lba(bench, segment, 3))
    if sequence.lru.order[0] != 0 or 0 not in sequence.lru.dirty:
        bench.fail("testbench lost the recency order")
    for segment in (17, 18):
        await sequence.lookup(segment_lba(bench, segment, 1))
    if first.done is not None:
        bench.fail("the held program of segment 0 finished")
    if [item[1] for item in bench.writeback_log].count(0) != 1:
        bench.fail("segment 0 written back again while its first writeback was in flight")

    # Once the program is done, segment 0 is the victim again
    bench.hold_segments = set()
    bench.release_writebacks()
    await bench.wait_for(lambda: first.done is not None and first.done >= 0,
                         "program of segment 0 done")
    await bench.quiesce()
    await sequence.lookup(segment_lba(bench, 19, 1))
    if bench.writeback_log[-1][1] != 0:
        bench.fail(f"segment {bench.writeback_log[-1][1]} written back, expected segment 0")
    await bench.quiesce()
    bench.log.info(bench.summary())
