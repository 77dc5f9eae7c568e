"""Map unit: map page read failures."""

import cocotb

from map_directed import Sequencer, bench_for, push_out
from map_ports import LOST, buffered, mapped, show_entry
from tb.traffic import timeout_ns

MAX_CYCLES = 150_000


def expect_loss(bench, loss, why):
    seen = bench.bit("o_map_loss")
    if seen != loss:
        bench.fail(f"o_map_loss is {seen} {why}, expected {loss} (Failures)")


async def export_segment(bench, segment):
    records = []
    for offset in range(bench.seg_entries):
        if len(bench.xrd.queue) > 8:
            await bench.wait_for(lambda: len(bench.xrd.queue) < 4, "export reads taken")
        records.append(bench.export_read(segment * bench.seg_entries + offset))
    for record in records:
        await bench.done(record, "export read")
    return records


async def expect_lost(bench, lba, why):
    unit = await bench.lookup(lba)
    if unit.entry != LOST or unit.joined:
        bench.fail(f"LBA {lba} reads {show_entry(unit.entry)} joined={unit.joined} {why}, "
                   f"expected LOST (Failures)")


async def written_back(bench, segment, count):
    """Map count entries of segment and push its page out."""
    base = segment * bench.seg_entries
    lbas = [base + 25 * index for index in range(count)]
    for lba in lbas:
        bench.write(lba, "before the loss")
    await bench.quiesce()
    await push_out(bench, segment)
    return lbas


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def map_read_failure(dut):
    bench = bench_for(dut, "map_read_failure", MAX_CYCLES)
    await bench.start()
    sequence = Sequencer(bench)
    segment = 9
    base = segment * bench.seg_entries

    # Map 40 entries of the segment and write it back
    lbas = [base + 25 * index for index in range(40)]
    for lba in lbas:
        await sequence.write(lba)
    await sequence.evict(segment)
    await bench.quiesce()
    expect_loss(bench, 0, "before any failure")
    old = bench.model.value(lbas[0])

    # The page read fails with its beats sent, while requests of several kinds wait
    bench.fail_segments[segment] = bench.seg_entries // 4
    bench.hold_reads = True
    waiting = [bench.lookup_nowait(lbas[0]), bench.lookup_nowait(lbas[1]),
               bench.lookup_nowait(base + 1)]
    cas = bench.gc_cas(lbas[2], bench.model.value(lbas[2]), mapped(bench.next_gc_ppa()))
    check = bench.gc_check(lbas[3], 0)
    export = bench.export_read(lbas[4])
    await bench.wait_for(lambda: bench.map_reads, "map read of the segment")
    bench.release_reads()
    for unit in waiting:
        await bench.wait_for(unit.done.is_set, f"answer to {unit}")
        if unit.entry != LOST or unit.joined:
            bench.fail(f"LBA {unit.lba} reads {show_entry(unit.entry)} joined={unit.joined} "
                       f"after its page read failed, expected LOST (Failures)")
    await bench.done(cas)
    if cas.ok:
        bench.fail(f"GC CAS expecting {show_entry(old)} succeeded on a LOST entry")
    await bench.done(check)
    if check["live"]:
        bench.fail("GC check answered live on a LOST entry")
    await bench.done(export)
    if export["entry"] != LOST:
        bench.fail(f"export read answered {show_entry(export['entry'])} on a lost segment")
    await bench.quiesce()

    # The flag stays until software clears it
    await bench.cycles(300)
    expect_loss(bench, 1, "300 cycles after the failure")
    records = await export_segment(bench, segment)
    if any(record["entry"] != LOST for record in records):
        bench.fail("an entry of the lost segment is not LOST")
    bench.clear_map_loss()
    await bench.cycles(6)
    expect_loss(bench, 0, "after the clear")

    # The LOST slot is dirty, so eviction writes its entries back
    writebacks = len(bench.writeback_log)
    await push_out(bench, segment)
    if segment not in [item[1] for item in bench.writeback_log[writebacks:]]:
        bench.fail(f"segment {segment}, filled with LOST entries by a failed read, was evicted "
                   f"without a writeback (Map cache)")

    # A write behind a failed read lands after the loss
    bench.fail_segments[segment] = 0
    unit = bench.write(lbas[5], "behind the failed read")
    await bench.wait_for(unit.done.is_set, "answer to the write")
    check = await bench.lookup(lbas[5])
    if check.entry not in (buffered(unit.wbi), mapped(bench.incarnations[unit.wbi][-1].ppa)):
        bench.fail(f"write behind the failed read left {show_entry(check.entry)}")
    bench.clear_map_loss()
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def map_read_missing_beats(dut):
    bench = bench_for(dut, "map_read_missing_beats", MAX_CYCLES)
    await bench.start()
    segment = 14
    lbas = await written_back(bench, segment, 30)

    # A read that completes without failure but short of beats is a failed read
    bench.short_segments[segment] = bench.seg_entries // 4 - 1
    await expect_lost(bench, lbas[3], "after a page read one beat short")
    await bench.cycles(20)
    expect_loss(bench, 1, "after a page read one beat short")
    bench.clear_map_loss()
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def map_loss_clear_races(dut):
    bench = bench_for(dut, "map_loss_clear_races", MAX_CYCLES)
    await bench.start()
    bench.auto_cas = False

    # A write waits for its commit while its page is lost, so the commit fails
    segment = 17
    lbas = await written_back(bench, segment, 4)
    entry = None
    for _ in range(2):
        pending = await bench.write_wait(lbas[0])
        entry = bench.wb_entries[pending.wbi]
        await push_out(bench, segment)
        if bench.model.directory_entry(segment) is not None:
            break
    bench.fail_segments[segment] = 0
    await expect_lost(bench, lbas[0], "after a failed read with no beats")
    commit = bench.commit_cas(lbas[0], buffered(entry.wbi), mapped(entry.ppa), entry.wbi, entry)
    await bench.done(commit)
    if commit.ok:
        bench.fail("commit CAS succeeded on an entry lost with its page")
    bench.auto_cas = True

    # A clear in the cycle a failure is reported leaves the flag set
    await bench.cycles(20)
    bench.clear_map_loss()
    await bench.cycles(6)
    expect_loss(bench, 0, "after the clear")
    await push_out(bench, segment)
    bench.fail_segments[segment] = 0
    bench.clear_with_failure = True
    await expect_lost(bench, lbas[1], "after another failed read")
    await bench.cycles(20)
    expect_loss(bench, 1, "after a clear in the cycle of the failure (Map pipeline)")
    bench.clear_map_loss()
    await bench.cycles(6)
    expect_loss(bench, 0, "after a later clear")

    # Reads of healthy segments go on as before
    for lba in (lbas[2] + 1, 3 * bench.seg_entries + 5):
        await bench.lookup(lba)
    await bench.quiesce()
    bench.log.info(bench.summary())
