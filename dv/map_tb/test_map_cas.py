"""Map unit: compare-and-swap, GC checks and directory checks."""

import cocotb

from map_directed import Sequencer, bench_for
from map_env import UnitRequest
from map_ports import LOST, MREQ_WRITE, UNMAPPED, buffered, make_ppa, mapped, show_entry
from tb.traffic import timeout_ns

MAX_CYCLES = 120_000


def segment_lba(bench, segment, offset):
    return segment * bench.seg_entries + offset


async def expect_cas(bench, record, ok, why):
    await bench.done(record, f"answer to CAS {why}")
    if record.ok != ok:
        bench.fail(f"CAS of LBA {record.lba} expecting {show_entry(record.expect)} with "
                   f"{why} answered ok={record.ok}, expected {ok} (Map pipeline, stage C)")


async def expect_check(bench, record, live, why):
    await bench.done(record, f"answer to GC check {why}")
    if record["live"] != live:
        bench.fail(f"GC check of LBA {record['lba']} at PPA {record['ppa']:#x} ({why}) answered "
                   f"live={record['live']}, expected {live}")


async def expect_lookup(bench, lba, entry):
    unit = await bench.lookup(lba)
    if unit.entry != entry:
        bench.fail(f"LBA {lba} reads {show_entry(unit.entry)}, expected {show_entry(entry)}")
    return unit


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def cas_whole_entry(dut):
    bench = bench_for(dut, "cas_whole_entry", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False
    lba = segment_lba(bench, 1, 10)

    # Commit CAS expectations that differ from BUFFERED(entry) anywhere must fail
    write = await bench.write_wait(lba)
    entry = bench.wb_entries[write.wbi]
    wbi = entry.wbi
    ppa = entry.ppa
    for expect, why in ((mapped(wbi), "MAPPED kind, same value"),
                        (buffered(wbi) | (1 << 28), "a reserved bit set"),
                        (buffered(wbi) | (2 << 28), "the other reserved bit set"),
                        (LOST | wbi, "LOST kind, same value"),
                        (wbi, "UNMAPPED kind, same value"),
                        (buffered(wbi ^ 1), "another entry index"),
                        (buffered(wbi | 1 << 8), "a value bit above the index")):
        await expect_cas(bench, bench.commit_cas(lba, expect, mapped(ppa), wbi), 0, why)
    await expect_lookup(bench, lba, buffered(wbi))

    # The real commit succeeds and wakes its entry
    await expect_cas(bench, bench.commit_cas(lba, buffered(wbi), mapped(ppa), wbi, entry), 1,
                     "the exact entry")
    await expect_lookup(bench, lba, mapped(ppa))

    # GC CAS expectations that differ from MAPPED(ppa) anywhere must fail
    moved = bench.next_gc_ppa()
    for expect, why in ((mapped(ppa) | (1 << 28), "a reserved bit set"),
                        (mapped(ppa ^ (1 << 18)), "another superblock"),
                        (mapped(ppa ^ 1), "another unit"),
                        (mapped(ppa ^ (1 << 7)), "another page"),
                        (buffered(0) | ppa, "BUFFERED kind, same value"),
                        (LOST | ppa, "LOST kind, same value"),
                        (ppa, "UNMAPPED kind, same value")):
        await expect_cas(bench, bench.gc_cas(lba, expect, mapped(moved)), 0, why)
    await expect_check(bench, bench.gc_check(lba, ppa), 1, "the current PPA")
    await expect_check(bench, bench.gc_check(lba, moved), 0, "a PPA it does not hold")

    # A relocation commits, then the old PPA is dead and a stale GC CAS fails
    await expect_cas(bench, bench.gc_cas(lba, mapped(ppa), mapped(moved)), 1, "the exact entry")
    await expect_check(bench, bench.gc_check(lba, ppa), 0, "the old PPA")
    await expect_check(bench, bench.gc_check(lba, moved), 1, "the new PPA")
    await expect_cas(bench, bench.gc_cas(lba, mapped(ppa), mapped(bench.next_gc_ppa())), 0,
                     "the old PPA")

    # A failed GC read makes the entry LOST, which never joins an epoch
    await expect_cas(bench, bench.gc_cas(lba, mapped(moved), LOST), 1, "a GC read failure")
    unit = await expect_lookup(bench, lba, LOST)
    if unit.joined:
        bench.fail("LOOKUP of a LOST entry joined the read epoch")
    await expect_check(bench, bench.gc_check(lba, 0), 0, "a LOST entry")

    # Overwrite the LOST entry, unmap it before the commit, then the commit fails
    write = await bench.write_wait(lba)
    entry = bench.wb_entries[write.wbi]
    await bench.unmap(lba)
    await expect_cas(bench, bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa),
                                             entry.wbi, entry), 0, "a superseded write")
    await expect_lookup(bench, lba, UNMAPPED)
    await expect_check(bench, bench.gc_check(lba, 0), 0, "an UNMAPPED entry")

    # An UNMAPPED expectation is a whole entry like any other
    target = make_ppa(30, 3, 1, 1, 2)
    await expect_cas(bench, bench.gc_cas(lba, UNMAPPED, mapped(target)), 1, "UNMAPPED")
    await expect_check(bench, bench.gc_check(lba, target), 1, "the swapped-in PPA")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def commit_cas_overtaking(dut):
    bench = bench_for(dut, "commit_cas_overtaking", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False
    sequence = Sequencer(bench)

    # Resident segment: the CAS is answered before the WRITE is sent
    lba = segment_lba(bench, 4, 77)
    await sequence.lookup(lba)
    entry = bench.allocate(lba)
    early = bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa), entry.wbi,
                             note="before its WRITE")
    await expect_cas(bench, early, 0, "its WRITE not yet sent")
    entry.unit = bench.submit_unit(UnitRequest(MREQ_WRITE, lba, entry.wbi))
    await bench.wait_for(entry.unit.done.is_set, "answer to the WRITE")
    await expect_lookup(bench, lba, buffered(entry.wbi))
    await expect_cas(bench, bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa),
                                             entry.wbi, entry), 1, "after its commit")
    sequence.lru.access(4, True)

    # Missing segment: CAS and WRITE wait in one MSHR, the CAS first
    lba = segment_lba(bench, 6, 300)
    other = segment_lba(bench, 6, 301)
    await sequence.write(lba + 5)
    await sequence.evict(6)
    await bench.quiesce()
    bench.hold_reads = True
    entry = bench.allocate(lba)
    early = bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa), entry.wbi,
                             note="ahead of its WRITE in the MSHR")
    await bench.wait_for(lambda: early.taken is not None, "CAS taken")
    entry.unit = bench.submit_unit(UnitRequest(MREQ_WRITE, lba, entry.wbi))
    await bench.wait_for(lambda: entry.unit.taken is not None, "WRITE taken")

    # The opposite order in the same MSHR: WRITE first, then its CAS succeeds
    second = bench.allocate(other)
    second.unit = bench.submit_unit(UnitRequest(MREQ_WRITE, other, second.wbi))
    await bench.wait_for(lambda: second.unit.taken is not None, "second WRITE taken")
    late = bench.commit_cas(other, buffered(second.wbi), mapped(second.ppa), second.wbi,
                            second, note="behind its WRITE in the MSHR")
    await bench.wait_for(lambda: late.taken is not None, "second CAS taken")
    after = bench.lookup_nowait(lba, "behind both")
    await bench.wait_for(lambda: len(bench.map_reads) == 1, "one held map read of segment 6")
    await bench.cycles(50)
    if len(bench.map_reads) != 1 or early.done.is_set():
        bench.fail("requests to segment 6 went on before its held fill")
    bench.release_reads()
    await expect_cas(bench, early, 0, "its WRITE still waiting behind it")
    await expect_cas(bench, late, 1, "its WRITE ahead of it in one MSHR")
    await bench.wait_for(after.done.is_set, "lookup behind both")
    if after.entry != buffered(entry.wbi):
        bench.fail(f"LBA {lba} reads {show_entry(after.entry)} after the overtaken CAS, "
                   f"expected BUFFERED({entry.wbi})")
    await expect_cas(bench, bench.commit_cas(lba, buffered(entry.wbi), mapped(entry.ppa),
                                             entry.wbi, entry), 1, "after its commit")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def directory_checks(dut):
    bench = bench_for(dut, "directory_checks", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 8

    async def map_check(ppa, live, why):
        record = bench.gc_map_check(segment, ppa)
        await bench.done(record, "map check")
        if record["live"] != live:
            bench.fail(f"map check of segment {segment} at {ppa:#x} ({why}) answered "
                       f"live={record['live']}, expected {live}")

    # A never-written segment points nowhere, not even at PPA 0
    await map_check(0, 0, "never written")
    await map_check(make_ppa(48), 0, "never written")

    # First writeback: the directory moves only when the program is done
    await sequence.write(segment_lba(bench, segment, 1))
    bench.hold_done = True
    await sequence_evict_held(bench, sequence, segment)
    writeback = bench.wb_by_segment[segment]
    await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")
    await map_check(writeback.ppa, 0, "placed, not yet done")
    bench.finish_writeback(writeback)
    await bench.wait_for(lambda: writeback.done not in (None, -1), "writeback done")
    await bench.cycles(4)
    first = writeback.ppa
    await map_check(first, 1, "done")
    await map_check(first ^ 1, 0, "another unit")

    # Second writeback: the old page stays live until the new one is done
    await sequence_refill_dirty(bench, sequence, segment)
    await sequence_evict_held(bench, sequence, segment)
    writeback = bench.wb_by_segment[segment]
    await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")
    await map_check(first, 1, "old page while the new one is in flight")
    await map_check(writeback.ppa, 0, "new page not yet done")
    bench.finish_writeback(writeback)
    await bench.wait_for(lambda: writeback.done not in (None, -1), "writeback done")
    await bench.cycles(4)
    await map_check(first, 0, "old page after the new one is done")
    await map_check(writeback.ppa, 1, "new page")
    record = bench.gc_map_check(segment + 1, writeback.ppa)
    await bench.done(record, "map check of another segment")
    if record["live"]:
        bench.fail("map check of another segment at this page answered live")
    bench.release_writebacks()
    await bench.quiesce()
    bench.log.info(bench.summary())


async def sequence_evict_held(bench, sequence, segment):
    """Evict segment with writebacks held, without waiting for them."""
    others = [other for other in range(bench.segments) if other != segment]
    while len(sequence.lru.order) < 16:
        other = next(other for other in others if other not in sequence.lru.order)
        await sequence.lookup(segment_lba(bench, other, 1))
    for other in list(sequence.lru.order):
        if other != segment:
            await sequence.lookup(segment_lba(bench, other, 2))
    spare = next(other for other in others if other not in sequence.lru.order)
    sequence.lru.access(spare, False)
    unit = bench.lookup_nowait(segment_lba(bench, spare, 1))
    await bench.wait_for(lambda: segment in bench.wb_by_segment, "writeback starts",
                         limit=4000)
    await bench.wait_for(unit.done.is_set, "evicting lookup answered")


async def sequence_refill_dirty(bench, sequence, segment):
    bench.hold_done = False
    await sequence.write(segment_lba(bench, segment, 2))
    bench.hold_done = True


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def dirty_set_holds_responses(dut):
    bench = bench_for(dut, "dirty_set_holds_responses", MAX_CYCLES)
    await bench.start()
    lbas = [segment_lba(bench, 0, offset) for offset in (1, 2, 3, 4)]
    for lba in lbas:
        await bench.write_wait(lba)
    await bench.quiesce()

    # With the dirty-bit set held, WRITE and UNMAP answers wait behind it
    bench.dirty.force = 0
    write = bench.write(lbas[0], "dirty set held")
    unmap = bench.submit_unit(UnitRequest(2, lbas[1], note="dirty set held"))
    value = bench.model.value(lbas[2])
    cas = bench.gc_cas(lbas[2], value, mapped(bench.next_gc_ppa()), "dirty set held")
    lookup = bench.lookup_nowait(lbas[3], "dirty set held")
    await bench.cycles(400)
    if write.done.is_set() or unmap.done.is_set():
        bench.fail("WRITE or UNMAP answered while its dirty-bit set was held (Map pipeline, "
                   "stage C)")
    held_cas = cas.done.is_set()
    held_lookup = lookup.done.is_set()
    bench.dirty.force = None
    for unit in (write, unmap, lookup):
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.done(cas)
    if not cas.ok:
        bench.fail("GC CAS of a settled MAPPED entry failed")
    dirty_cycle = next(cycle for cycle, lba in bench.dirty_log if lba == lbas[2]
                       and cycle > cas.taken)
    bench.log.info("with the dirty-bit set held: GC CAS answered %s its dirty-bit set "
                   "(answer cycle %d, dirty cycle %d), LOOKUP %s",
                   "before" if cas.answered < dirty_cycle else "after", cas.answered,
                   dirty_cycle, "answered" if held_lookup else "held")
    if held_cas and cas.answered >= dirty_cycle:
        bench.fail("testbench saw a CAS answer before a dirty set it counts as later")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def back_to_back_same_word(dut):
    bench = bench_for(dut, "back_to_back_same_word", MAX_CYCLES)
    await bench.start()
    rng = bench.rng
    base = segment_lba(bench, 12, 64)
    for offset in range(8):
        await bench.write_wait(base + offset)
    await bench.quiesce()

    # Bursts on the eight entries of one bank word, from several ports in the same cycles
    for burst in range(40):
        for _ in range(rng.randint(4, 12)):
            lba = base + rng.randrange(8)
            point = rng.random()
            if point < 0.35:
                bench.lookup_nowait(lba, "burst")
            elif point < 0.6:
                if bench.wb_free() > 0:
                    bench.write(lba, "burst")
            elif point < 0.7:
                bench.submit_unit(UnitRequest(2, lba, note="burst"))
            elif point < 0.8:
                value = bench.model.value(lba)
                if value is not None and bench.load(lba) < 3:
                    bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "burst")
            elif point < 0.9:
                if lba not in bench.xrd_pending and bench.load(lba) < 3:
                    bench.export_read(lba)
            else:
                bench.gc_check(lba, rng.getrandbits(28))
        await bench.quiesce(quiet=4, report=False)
    await bench.quiesce()
    bench.log.info(bench.summary())
