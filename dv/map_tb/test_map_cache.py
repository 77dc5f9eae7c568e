"""Map unit: hits, misses, merges, replacement and writebacks."""

import cocotb

from map_directed import Sequencer, bench_for
from map_env import UnitRequest
from map_ports import MSLOT_MSHR_BASE, UNMAPPED, buffered, entry_value, mapped, show_entry
from tb.traffic import timeout_ns

MAX_CYCLES = 200_000


def segment_lba(bench, segment, offset):
    return segment * bench.seg_entries + offset


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hit_miss_merge(dut):
    bench = bench_for(dut, "hit_miss_merge", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)

    # Write three entries of segment 5 and push the segment out
    lbas = [segment_lba(bench, 5, offset) for offset in (3, 500, 1023)]
    for lba in lbas:
        await sequence.write(lba)
    await sequence.evict(5)
    resident = sequence.lru.order[-1]

    # Hold the map read while requests from every port merge into one miss
    bench.hold_reads = True
    reads_before = len(bench.map_read_log)
    first = bench.lookup_nowait(lbas[0], "merged")
    second = bench.lookup_nowait(lbas[1], "merged")
    third = bench.lookup_nowait(lbas[0], "merged")
    write = bench.write(lbas[2], "merged")
    fourth = bench.lookup_nowait(lbas[2], "merged, after the write")
    check = bench.gc_check(lbas[1], 0x123)
    export = bench.export_read(lbas[1])
    hit = bench.lookup_nowait(segment_lba(bench, resident, 9), "hit under the miss")
    await bench.wait_for(hit.done.is_set, "hit answered under the miss")
    await bench.cycles(300)
    waiting = [first, second, third, write, fourth]
    if any(unit.done.is_set() for unit in waiting) or check["done"].is_set() \
            or export["done"].is_set():
        bench.fail("a request to segment 5 was answered before its fill")
    reads = bench.map_read_log[reads_before:]
    if [item[1] for item in reads] != [5]:
        bench.fail(f"merged misses issued map reads {reads}, expected one of segment 5 "
                   f"(Map pipeline, stage A)")

    # Release the page, then every waiter replays in list order
    bench.release_reads()
    for unit in waiting:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.done(check)
    await bench.done(export)
    lookups = [first, second, third, fourth]
    seen = [unit.seen for unit in lookups]
    if seen != sorted(seen):
        bench.fail(f"merged lookups answered at cycles {seen}, out of their list order "
                   f"(Map pipeline, fill)")
    if len(bench.map_read_log) != reads_before + 1:
        bench.fail("segment 5 was read twice")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def lru_order(dut):
    bench = bench_for(dut, "lru_order", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False
    sequence = Sequencer(bench)
    rng = bench.rng

    # Dirty all 16 slots, then touch them in a shuffled order
    for segment in range(16):
        await sequence.write(segment_lba(bench, segment, segment))
    order = list(range(16))
    rng.shuffle(order)
    for segment in order:
        await sequence.lookup(segment_lba(bench, segment, 100))
    bench.log.info("recency order set to %s", order)

    # Eight misses evict the eight least recent, in order
    start = len(bench.writeback_log)
    for segment in range(16, 24):
        await sequence.lookup(segment_lba(bench, segment, 0))
    victims = [item[1] for item in bench.writeback_log[start:]]
    if victims != order[:8]:
        bench.fail(f"victims {victims}, expected {order[:8]} (Map cache, replacement)")

    # Mix clean and dirty slots, then bring the written-back segments home
    for segment in (17, 19, 23):
        await sequence.write(segment_lba(bench, segment, 5))
    for segment in order[8:12]:
        await sequence.lookup(segment_lba(bench, segment, 7))
    for segment in order[:8]:
        await sequence.lookup(segment_lba(bench, segment, segment))

    # Evict a clean segment that has a page, then miss on it again
    clean = order[0]
    await sequence.evict(clean)
    await sequence.lookup(segment_lba(bench, clean, 1))

    # While fills wait, the next misses take the next least recent slots
    await bench.quiesce()
    outside = [segment for segment in range(bench.segments) if segment not in sequence.lru.order]
    paged = [segment for segment in outside if bench.model.directory_entry(segment) is not None]
    fresh = [segment for segment in outside if bench.model.directory_entry(segment) is None]
    if len(paged) < 2:
        bench.fail(f"testbench found too few written-back segments outside the cache: {paged}")
    misses = paged[:2] + fresh[:1]
    expected = sequence.lru.order[:len(misses)]
    dirty = [segment for segment in expected if segment in sequence.lru.dirty]
    bench.log.info("misses on %s with fills held, victims expected %s, dirty %s", misses,
                   expected, dirty)
    bench.hold_reads = True
    bench.read_delay = (2, 2)
    start = len(bench.writeback_log)
    held = [bench.lookup_nowait(segment_lba(bench, segment, 2)) for segment in paged[:2]]
    await bench.wait_for(lambda: len(bench.map_reads) == 2, "two held map reads")
    for segment in fresh[:1]:
        await bench.lookup(segment_lba(bench, segment, 2))
    bench.release_reads()
    for unit in held:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.quiesce()
    victims = [item[1] for item in bench.writeback_log[start:]]
    if victims != dirty:
        bench.fail(f"with fills in progress the victims written back were {victims}, "
                   f"expected {dirty} (Map cache, replacement)")

    # The replayed waiters set the recency order, which more misses show
    for segment in expected:
        sequence.lru.order.remove(segment)
        sequence.lru.dirty.discard(segment)
    sequence.lru.order += fresh[:1] + paged[:2]
    for segment in expected:
        await sequence.lookup(segment_lba(bench, segment, 3))

    # An UNMAP of an entry that is already unmapped still dirties its slot
    target = next(segment for segment in reversed(sequence.lru.order)
                  if segment not in sequence.lru.dirty)
    await sequence.unmap(segment_lba(bench, target, 1000))
    await sequence.evict(target)
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def evict_round_trip(dut):
    bench = bench_for(dut, "evict_round_trip", MAX_CYCLES)
    await bench.start()
    bench.hold_for_pad = 0.3
    bench.pad_release = 3000
    rng = bench.rng

    # Write 32 entries in every segment, segment by segment in random order
    segments = list(range(bench.segments))
    rng.shuffle(segments)
    lbas = []
    for segment in segments:
        offsets = rng.sample(range(bench.seg_entries), 32)
        lbas += [segment_lba(bench, segment, offset) for offset in offsets]
    units = []
    for lba in lbas:
        while len(bench.units) >= 24 or bench.wb_free() == 0:
            await bench.cycles(1)
        unit = bench.write(lba, "round trip")
        units.append(unit)
    await bench.quiesce()
    bench.log.info("cycle %d: %d writes done, %d writebacks", bench.cycle, len(units),
                   len(bench.writeback_log))

    # Read every one back, segment by segment in another order
    rng.shuffle(segments)
    lbas.sort(key=lambda lba: segments.index(lba // bench.seg_entries))
    for lba in lbas:
        while len(bench.units) >= 16:
            await bench.cycles(1)
        bench.lookup_nowait(lba, "read back")
    await bench.quiesce()

    # Compare two whole segments through the export port
    for segment in (0, bench.segments - 1):
        for offset in range(bench.seg_entries):
            if len(bench.xrd.queue) > 8:
                await bench.wait_for(lambda: len(bench.xrd.queue) < 4, "export reads taken")
            bench.export_read(segment_lba(bench, segment, offset))
    await bench.quiesce()
    if not bench.slot_read_log:
        bench.fail("no miss found its segment's writeback in flight, so no slot read was made")
    bench.log.info(bench.summary())


def filled_after_writeback(bench, segment, writeback, since):
    """True if a request answered now came after the writeback's program or its slot read."""
    if writeback.done not in (None, -1) and bench.cycle > writeback.done:
        return True
    return any(item[1] == segment and item[3] == writeback.mslot and item[0] < bench.cycle
               for item in bench.slot_read_log[since:])


async def hold_writeback_of(bench, sequence, segment, place):
    """Make segment the least recent dirty slot and evict it with the writeback held."""
    others = [other for other in range(bench.segments) if other != segment]
    while len(sequence.lru.order) < 16:
        other = next(other for other in others if other not in sequence.lru.order)
        await sequence.lookup(segment_lba(bench, other, 1))
    await sequence.write(segment_lba(bench, segment, 11))
    for other in range(bench.segments):
        if other != segment and other in sequence.lru.order:
            await sequence.lookup(segment_lba(bench, other, 1))
    bench.hold_done = True
    bench.auto_place = place
    spare = next(other for other in range(bench.segments) if other not in sequence.lru.order
                 and other != segment)
    sequence.lru.access(spare, False)
    trigger = bench.lookup_nowait(segment_lba(bench, spare, 1), "evicts the held segment")
    await bench.wait_for(lambda: segment in bench.wb_by_segment
                         and bench.wb_by_segment[segment].last is not None,
                         f"writeback of segment {segment} out", limit=4000)
    await bench.wait_for(trigger.done.is_set, "answer to the evicting lookup")
    return bench.wb_by_segment[segment]


async def miss_reads_writeback_slot(bench, sequence, segment, place_first):
    """A miss to a segment whose program is held back fills from the writeback's slot."""
    writeback = await hold_writeback_of(bench, sequence, segment, place_first)
    if place_first:
        await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")

    pads_before = len(bench.pads)
    reads_before = len(bench.map_read_log)
    slot_reads_before = len(bench.slot_read_log)
    lookup = bench.lookup_nowait(segment_lba(bench, segment, 11), "miss behind writeback")
    write = bench.write(segment_lba(bench, segment, 12), "miss behind writeback")
    check = bench.gc_check(segment_lba(bench, segment, 11), 0)

    # Before placement the page may not have reached its slot, so nothing is read
    if not place_first:
        await bench.cycles(400)
        if lookup.done.is_set() or write.done.is_set() or check["done"].is_set():
            bench.fail(f"a request to segment {segment} was answered before its writeback was "
                       f"placed (Map cache, slot reads)")
        if len(bench.slot_read_log) != slot_reads_before:
            bench.fail("slot read issued before the writeback was placed")
        bench.place_writeback(writeback)
        await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")

    # One slot read of the writeback's own slot answers every request
    await bench.wait_for(lambda: len(bench.slot_read_log) > slot_reads_before,
                         f"slot read of segment {segment}", limit=2000)
    _, read_segment, _, source = bench.slot_read_log[slot_reads_before]
    if read_segment != segment or source != writeback.mslot:
        bench.fail(f"slot read of segment {read_segment} from slot {source}, expected segment "
                   f"{segment} from slot {writeback.mslot}")
    for unit in (lookup, write):
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.done(check)
    bench.log.info("cycle %d: lookup behind the held program answered %s", bench.cycle,
                   show_entry(lookup.entry))
    if writeback.done is not None:
        bench.fail("the held program finished before the answers")
    if len(bench.map_read_log) != reads_before or len(bench.slot_read_log) != \
            slot_reads_before + 1:
        bench.fail(f"fills of segment {segment}: map reads {bench.map_read_log[reads_before:]}, "
                   f"slot reads {bench.slot_read_log[slot_reads_before:]}, expected one slot read")
    if any(ppa == writeback.ppa for _, ppa in bench.pads[pads_before:]):
        bench.fail(f"pad by PPA {writeback.ppa:#x} for a miss that reads the writeback's slot "
                   f"(Map cache, slot reads)")

    bench.release_writebacks()
    await bench.quiesce()
    sequence.lru.access(segment, True)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def miss_during_writeback(dut):
    """A miss to a segment whose writeback is in flight, with the program held back."""
    bench = bench_for(dut, "miss_during_writeback", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)

    # A segment written back for the first time, missed after its placement
    await miss_reads_writeback_slot(bench, sequence, 3, place_first=True)

    # The same segment again, now with an old page, missed before placement
    await miss_reads_writeback_slot(bench, sequence, 3, place_first=False)

    # Another segment, first writeback, missed before placement
    await miss_reads_writeback_slot(bench, sequence, 20, place_first=False)
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def second_miss_during_slot_read(dut):
    """Requests to a segment whose slot read is outstanding join its MSHR."""
    bench = bench_for(dut, "second_miss_during_slot_read", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 9
    writeback = await hold_writeback_of(bench, sequence, segment, True)
    await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")

    # The first miss makes a slot read, held on the flash side
    bench.hold_reads = True
    reads_before = len(bench.map_read_log)
    slot_reads_before = len(bench.slot_read_log)
    first = bench.lookup_nowait(segment_lba(bench, segment, 11), "first miss")
    await bench.wait_for(lambda: len(bench.slot_read_log) > slot_reads_before,
                         "slot read taken", limit=3000)

    # More requests to the segment wait in the same MSHR, and the program completes
    write = bench.write(segment_lba(bench, segment, 12), "second miss")
    again = bench.lookup_nowait(segment_lba(bench, segment, 11), "third miss")
    check = bench.gc_check(segment_lba(bench, segment, 11), 0)
    await bench.cycles(200)
    bench.finish_writeback(writeback)
    await bench.wait_for(lambda: writeback.done is not None and writeback.done >= 0,
                         "program done")
    await bench.cycles(100)
    if any(unit.done.is_set() for unit in (first, write, again)) or check["done"].is_set():
        bench.fail("a request was answered while the slot read was held")
    bench.release_reads()
    for unit in (first, write, again):
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.done(check)
    if len(bench.slot_read_log) != slot_reads_before + 1 or \
            len(bench.map_read_log) != reads_before:
        bench.fail(f"fills of segment {segment}: slot reads "
                   f"{bench.slot_read_log[slot_reads_before:]}, map reads "
                   f"{bench.map_read_log[reads_before:]}, expected one slot read")
    bench.release_writebacks()
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def mshrs_and_waiters_full(dut):
    bench = bench_for(dut, "mshrs_and_waiters_full", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)

    # Give every segment a page, leaving eight of them outside the cache
    for segment in range(bench.segments):
        await sequence.write(segment_lba(bench, segment, 5))
    for segment in range(bench.segments):
        if segment not in sequence.lru.order:
            await sequence.lookup(segment_lba(bench, segment, 5))
    outside = [segment for segment in range(bench.segments) if segment not in sequence.lru.order]
    victims = sequence.lru.order[:len(outside)]
    bench.log.info("misses on %s will evict %s", outside, victims)

    # Eight held misses take every MSHR, and a ninth on a fresh victim must wait
    bench.hold_reads = True
    held = [bench.lookup_nowait(segment_lba(bench, segment, 5)) for segment in outside]
    await bench.wait_for(lambda: len(bench.map_reads) == len(outside), "eight held map reads")

    # Every MSHR was free, so the misses took them lowest first (Map pipeline)
    slots = [mslot for _, _, mslot in bench.map_read_log[-len(outside):]]
    if slots != list(range(MSLOT_MSHR_BASE, MSLOT_MSHR_BASE + len(outside))):
        bench.fail(f"held misses went to metadata slots {slots}, not to the MSHRs lowest first")
    ninth = bench.lookup_nowait(segment_lba(bench, victims[0], 5), "ninth miss")
    await bench.cycles(600)
    if ninth.done.is_set():
        bench.fail("a ninth miss was answered while eight fills were held")

    # Many waiters on one segment, more than a small waiter list holds
    crowd = [bench.export_read(segment_lba(bench, outside[0], offset)) for offset in range(160)]
    crowd += [bench.gc_check(segment_lba(bench, outside[0], offset), 0) for offset in range(96)]
    await bench.cycles(300)
    bench.release_reads()
    await bench.wait_for(ninth.done.is_set, "answer to the ninth miss")
    for unit in held:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    for record in crowd:
        await bench.done(record, "crowded waiter")
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def writeback_table_full(dut):
    bench = bench_for(dut, "writeback_table_full", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)

    # Sixteen dirty slots, then eight misses leave eight writebacks held
    for segment in range(16):
        await sequence.write(segment_lba(bench, segment, 9))
    bench.hold_done = True
    for segment in range(16, 24):
        await bench.lookup(segment_lba(bench, segment, 9))
    await bench.wait_for(lambda: len(bench.writebacks) == 8 and all(
        writeback.placed is not None for writeback in bench.writebacks.values()),
        "eight writebacks placed and held")
    held = sorted(writeback.ppa for writeback in bench.writebacks.values())

    # A ninth dirty victim finds the table full, and every held writeback is padded once
    pads_before = len(bench.pads)
    ninth = bench.lookup_nowait(segment_lba(bench, 0, 10), "ninth dirty eviction")
    await bench.wait_for(lambda: {ppa for _, ppa in bench.pads[pads_before:]} >= set(held),
                         "pads of every held writeback (Map pipeline, stage A)", limit=3000)
    await bench.cycles(300)
    padded = sorted(ppa for _, ppa in bench.pads[pads_before:])
    if padded != held:
        bench.fail(f"with the writeback table full the pads were {[hex(p) for p in padded]}, "
                   f"expected each of {[hex(p) for p in held]} once (Map pipeline, stage A)")
    if ninth.done.is_set():
        bench.fail("the ninth miss was answered with the writeback table full")

    # One program finishes, the ninth miss takes its victim, and a request to the victim waits
    victim = sequence.lru.order[len(held)]
    lba = segment_lba(bench, victim, 9)
    value = bench.model.value(lba)
    bench.wbk.rate = 0.1
    bench.finish_writeback(next(iter(bench.writebacks.values())))
    await bench.wait_for(lambda: victim in bench.wb_by_segment
                         and len(bench.wb_by_segment[victim].beats) >= 8,
                         f"writeback of the ninth miss's victim, segment {victim}", limit=4000)
    cas = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "to the ninth miss's victim")
    check = bench.gc_check(lba, entry_value(value))
    await bench.cycles(200)
    if cas.done.is_set() or check["done"].is_set():
        bench.fail(f"a request to segment {victim} was answered while the segment was being "
                   f"written back as the victim of a miss that had waited for a full writeback "
                   f"table (Map pipeline, stage A)")

    # Programs finish, and everything goes on
    bench.wbk.rate = 1.0
    bench.release_writebacks()
    for writeback in list(bench.writebacks.values()):
        bench.finish_writeback(writeback)
    await bench.wait_for(ninth.done.is_set, "answer to the ninth miss")
    await bench.done(cas)
    await bench.done(check)
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def writeback_placed_again(dut):
    bench = bench_for(dut, "writeback_placed_again", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 7
    writeback = await hold_writeback_of(bench, sequence, segment, True)
    await bench.wait_for(lambda: writeback.placed is not None, "writeback placed")
    first_ppa = writeback.ppa

    # A miss fills from the slot, and then the page is placed again as after a failed
    # program, with no pad asked for either placement
    lookup = bench.lookup_nowait(segment_lba(bench, segment, 11), "behind a moved writeback")
    await bench.wait_for(lookup.done.is_set, "answer from the writeback's slot", limit=4000)
    bench.place_writeback(writeback)
    await bench.wait_for(lambda: len(writeback.placements) == 2, "writeback placed again")
    await bench.cycles(100)
    if any(ppa in (first_ppa, writeback.ppa) for _, ppa in bench.pads):
        bench.fail("pad asked for by a miss that reads the writeback's slot")
    if bench.map_reads:
        bench.fail("map read issued before the program of the new placement was done")

    # The latest placement becomes the segment's page
    bench.finish_writeback(writeback)
    await bench.wait_for(lambda: writeback.done is not None and writeback.done >= 0,
                         "program of the new placement done")
    await bench.cycles(50)
    for ppa, live in ((first_ppa, 0), (writeback.ppa, 1)):
        record = bench.gc_map_check(segment, ppa)
        await bench.done(record, "map check")
        if record["live"] != live:
            bench.fail(f"map check at {ppa:#x} answered live={record['live']}, expected {live} "
                       f"(Garbage collection between units)")
    bench.release_writebacks()
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def requests_during_eviction(dut):
    bench = bench_for(dut, "requests_during_eviction", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 10
    kinds = ["lookup", "write", "unmap", "gc_cas", "gc_check", "export"]
    while len(sequence.lru.order) < 16:
        other = next(other for other in range(bench.segments)
                     if other not in sequence.lru.order and other != segment)
        await sequence.lookup(segment_lba(bench, other, 1))

    # First a miss that needs no map read, then misses that read a page
    rounds = [("gc_cas", False)] + [(kind, True) for kind in kinds]
    for number, (kind, paged) in enumerate(rounds):
        if number == 1:
            for other in range(bench.segments):
                if other != segment:
                    await sequence.write(segment_lba(bench, other, 1))
        # Map an entry of the segment, make the segment least recent and dirty
        lba = segment_lba(bench, segment, 600 + number)
        await sequence.write(lba)
        await bench.quiesce(report=False)
        for other in list(sequence.lru.order):
            if other != segment:
                await sequence.lookup(segment_lba(bench, other, 1))
        value = bench.model.value(lba)

        # Evict it with a slow stream, and send one request to it mid-stream
        bench.wbk.rate = 0.15
        spare = next(other for other in range(bench.segments)
                     if other not in sequence.lru.order and other != segment
                     and (bench.model.directory_entry(other) is not None) == paged)
        sequence.lru.access(spare, False)
        bench.lookup_nowait(segment_lba(bench, spare, 1), "evicts the segment")
        await bench.wait_for(lambda: segment in bench.wb_by_segment
                             and len(bench.wb_by_segment[segment].beats) >= 40,
                             f"writeback of segment {segment} under way", limit=4000)
        writeback = bench.wb_by_segment[segment]
        slot_reads_before = len(bench.slot_read_log)
        if kind == "lookup":
            request = bench.lookup_nowait(lba, "during eviction")
        elif kind == "write":
            request = bench.write(lba, "during eviction")
        elif kind == "unmap":
            request = bench.submit_unit(UnitRequest(2, lba, note="during eviction"))
        elif kind == "gc_cas":
            request = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "during eviction")
        elif kind == "gc_check":
            request = bench.gc_check(lba, 0, "during eviction")
        else:
            request = bench.export_read(lba)
        await bench.done(request, f"answer to the {kind} during eviction")
        answered = bench.cycle
        if not filled_after_writeback(bench, segment, writeback, slot_reads_before):
            bench.fail(f"{kind} of LBA {lba} answered at cycle {answered}, while segment "
                       f"{segment} was being written back (done at {writeback.done}) for a "
                       f"miss on {'a written-back' if paged else 'a never-written'} segment, "
                       f"so it hit an evicted slot (Map pipeline, stage A)")
        bench.wbk.rate = 1.0
        await bench.quiesce()
        sequence.lru.access(segment, kind in ("write", "unmap", "gc_cas"))
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def requests_to_queued_victim(dut):
    bench = bench_for(dut, "requests_to_queued_victim", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    kinds = ["gc_cas", "lookup", "write", "gc_check", "export", "unmap"]

    # Pages for every segment, so that misses read them
    for segment in range(bench.segments):
        await sequence.write(segment_lba(bench, segment, 1))
    for number, kind in enumerate(kinds):
        await bench.quiesce(report=False)

        # Two dirty slots become the least recent, and two misses evict both
        first, second = [segment for segment in sequence.lru.order][-2:]
        await sequence.write(segment_lba(bench, first, 2))
        lba = segment_lba(bench, second, 700 + number)
        await sequence.write(lba)
        await bench.quiesce(report=False)
        for other in list(sequence.lru.order):
            if other not in (first, second):
                await sequence.lookup(segment_lba(bench, other, 4))
        if sequence.lru.order[:2] != [first, second]:
            bench.fail("testbench lost the recency order")
        value = bench.model.value(lba)
        outside = [segment for segment in range(bench.segments)
                   if segment not in sequence.lru.order][:2]
        bench.wbk.rate = 0.1
        for segment in outside:
            sequence.lru.access(segment, False)
            bench.lookup_nowait(segment_lba(bench, segment, 3), "evicts")
        await bench.wait_for(lambda: first in bench.wb_by_segment, "first victim streams",
                             limit=4000)
        await bench.cycles(20)
        if second in bench.wb_by_segment:
            bench.fail("testbench expected the second victim to wait for the stream")

        # A request to the second victim while its stream waits behind the first
        slot_reads_before = len(bench.slot_read_log)
        if kind == "lookup":
            request = bench.lookup_nowait(lba, "victim waiting to stream")
        elif kind == "write":
            request = bench.write(lba, "victim waiting to stream")
        elif kind == "unmap":
            request = bench.submit_unit(UnitRequest(2, lba, note="victim waiting to stream"))
        elif kind == "gc_cas":
            request = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()),
                                   "victim waiting to stream")
        elif kind == "gc_check":
            request = bench.gc_check(lba, 0, "victim waiting to stream")
        else:
            request = bench.export_read(lba)
        await bench.wait_for(lambda: second in bench.wb_by_segment, "second victim streams",
                             limit=8000)
        writeback = bench.wb_by_segment[second]
        await bench.done(request, f"answer to the {kind}")
        if not filled_after_writeback(bench, second, writeback, slot_reads_before):
            bench.fail(f"{kind} of LBA {lba} answered at cycle {bench.cycle} while segment "
                       f"{second}, chosen as a victim, waited to be written back (done at "
                       f"{writeback.done}) (Map pipeline, stage A)")
        bench.wbk.rate = 1.0
        await bench.quiesce()
        sequence.lru.access(second, kind in ("write", "unmap", "gc_cas"))
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def requests_to_victim_of_waiting_miss(dut):
    bench = bench_for(dut, "requests_to_victim_of_waiting_miss", MAX_CYCLES)
    await bench.start()
    kinds = ["gc_cas", "lookup", "write", "gc_check", "export"]

    for number, kind in enumerate(kinds):
        waiting, victim, spare = 20, 21, 22 + number % 2
        others = [segment for segment in range(20) if segment != number][:14]

        # Recency order: waiting, victim, then fourteen others, with both dirty
        await bench.write_wait(segment_lba(bench, waiting, 1 + number))
        await bench.quiesce(report=False)
        lba = segment_lba(bench, victim, 800 + number)
        await bench.write_wait(lba)
        await bench.quiesce(report=False)
        for segment in others:
            await bench.lookup(segment_lba(bench, segment, 4))
        await bench.quiesce(report=False)
        value = bench.model.value(lba)

        # Evict the first with its program held, then miss on it so the second is its victim
        bench.hold_segments = {waiting}
        bench.lookup_nowait(segment_lba(bench, spare, 3), "evicts the waiting segment")
        await bench.wait_for(lambda: waiting in bench.wb_by_segment
                             and bench.wb_by_segment[waiting].placed is not None,
                             "writeback of the waiting segment placed", limit=4000)
        miss = bench.lookup_nowait(segment_lba(bench, waiting, 11), "waits on its writeback")
        await bench.cycles(300)

        # A request to the victim must miss and wait for the victim's own writeback
        if kind == "lookup":
            request = bench.lookup_nowait(lba, "to a chosen victim")
        elif kind == "write":
            request = bench.write(lba, "to a chosen victim")
        elif kind == "gc_cas":
            request = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "to a chosen victim")
        elif kind == "gc_check":
            request = bench.gc_check(lba, 0, "to a chosen victim")
        else:
            request = bench.export_read(lba)
        await bench.cycles(300)
        streaming = victim in bench.wb_by_segment
        answered = request.done.is_set() if hasattr(request, "done") else \
            request["done"].is_set()
        bench.log.info("round %d: victim %s, %s %s while the miss waits", number,
                       "streaming" if streaming else "not streaming", kind,
                       "answered" if answered else "waiting")
        if answered and victim not in [item[1] for item in bench.writeback_log]:
            bench.fail(f"{kind} to segment {victim} answered as a hit although segment "
                       f"{victim} was the victim of the miss waiting on segment {waiting} "
                       f"(Map pipeline, stage A)")
        bench.release_writebacks()
        await bench.wait_for(miss.done.is_set, "answer to the waiting miss")
        await bench.done(request, f"answer to the {kind}")
        await bench.quiesce()
    bench.log.info(bench.summary())


async def queued_victim_case(bench, sequence, miss_port, base):
    """Two queued writebacks, then a miss on the second victim from miss_port takes a third."""
    first, second, third = sequence.lru.order[:3]
    lba = segment_lba(bench, third, 9)
    value = bench.model.value(lba)
    spares = [segment for segment in range(bench.segments) if segment not in sequence.lru.order]
    bench.wbk.rate = 0.12
    misses = [bench.lookup_nowait(segment_lba(bench, spares[0], 1), "evicts the first"),
              bench.lookup_nowait(segment_lba(bench, spares[1], 1), "evicts the second")]
    await bench.wait_for(lambda: first in bench.wb_by_segment, "first writeback streams",
                         limit=4000)
    target = segment_lba(bench, second, 9)
    if miss_port == "ureq":
        misses.append(bench.lookup_nowait(target, "misses on a victim"))
    elif miss_port == "acas":
        bench.commit_cas(target, buffered(base), mapped(bench.next_host_ppa()), base,
                         note="misses on a victim")
    elif miss_port == "gcas":
        bench.gc_cas(target, UNMAPPED, mapped(bench.next_gc_ppa()), "misses on a victim")
    else:
        bench.export_read(target)
    await bench.cycles(100)

    # Requests to the third victim must wait for its writeback
    cas = bench.gc_cas(lba, value, mapped(bench.next_gc_ppa()), "to a queued victim")
    lookup = bench.lookup_nowait(segment_lba(bench, third, 9), "to a queued victim")
    await bench.cycles(300)
    if cas.done.is_set() or lookup.done.is_set():
        bench.fail(f"a request to segment {third} was answered while the segment waited, as a "
                   f"victim, behind the writebacks of segments {first} and {second}, after a "
                   f"miss from the {miss_port} port (Map pipeline, stage A)")

    # And once it streams, behind the finished writebacks of the other two
    await bench.wait_for(lambda: third in bench.wb_by_segment
                         and len(bench.wb_by_segment[third].beats) >= 8,
                         f"writeback of segment {third} under way", limit=30_000)
    writeback = bench.wb_by_segment[third]
    slot_reads_before = len(bench.slot_read_log)
    later = bench.gc_check(lba, 0, "to a streaming victim")
    again = bench.lookup_nowait(segment_lba(bench, third, 10), "to a streaming victim")
    await bench.wait_for(lambda: later["done"].is_set() and again.done.is_set(),
                         "answers to the requests to the streaming victim", limit=30_000)
    if not filled_after_writeback(bench, third, writeback, slot_reads_before):
        bench.fail(f"a request to segment {third} was answered while its writeback streamed, "
                   f"after a miss from the {miss_port} port (Map pipeline, stage A)")
    bench.wbk.rate = 1.0
    for unit in misses + [lookup]:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
    await bench.done(cas)
    await bench.quiesce()
    bench.log.info("miss from %s: victims in order %s", miss_port,
                   [item[1] for item in bench.writeback_log[-3:]])


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def victim_behind_queued_writebacks(dut):
    bench = bench_for(dut, "victim_behind_queued_writebacks", MAX_CYCLES)
    await bench.start()
    for number, port in enumerate(("ureq", "acas", "gcas", "xrd")):
        # Sixteen dirty slots in a known order
        sequence = Sequencer(bench)
        segments = [(number * 5 + index) % bench.segments for index in range(16)]
        for segment in segments:
            await bench.write_wait(segment_lba(bench, segment, 9))
            await bench.quiesce(report=False)
        sequence.lru.order = list(segments)
        sequence.lru.dirty = set(segments)
        await queued_victim_case(bench, sequence, port, 200 + number)
    bench.log.info(bench.summary())
