"""Map unit: read epochs, flips and drains."""

import cocotb

from map_directed import bench_for
from map_ports import L2P_MAPPED, entry_kind, show_entry
from tb.traffic import timeout_ns

MAX_CYCLES = 60_000


async def settle(bench, cycles=6):
    await bench.cycles(cycles)


def expect_empty(bench, empty, why):
    seen = bench.bit("o_old_epoch_empty")
    if seen != empty:
        bench.fail(f"o_old_epoch_empty is {seen} {why}, expected {empty} (Read epoch)")


async def mapped_lookup(bench, lba, epoch):
    unit = await bench.lookup(lba)
    if entry_kind(unit.entry) != L2P_MAPPED or not unit.joined or unit.epoch != epoch:
        bench.fail(f"LOOKUP of LBA {lba} answered {show_entry(unit.entry)} joined={unit.joined} "
                   f"epoch={unit.epoch}, expected a MAPPED entry joining epoch {epoch} "
                   f"(Read epoch)")
    return unit


async def written(bench, count, segment=0):
    lbas = [segment * bench.seg_entries + 3 * index for index in range(count)]
    for lba in lbas:
        bench.write(lba, "to be read")
    await bench.quiesce()
    return lbas


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def epoch_flip_drain(dut):
    bench = bench_for(dut, "epoch_flip_drain", MAX_CYCLES)
    await bench.start()
    bench.auto_leave = False
    lbas = await written(bench, 8)
    await settle(bench)
    expect_empty(bench, 1, "after reset")

    # Two reads and a host-mapped read join epoch 0
    first = await mapped_lookup(bench, lbas[0], 0)
    second = await mapped_lookup(bench, lbas[1], 0)
    join = bench.host_join()
    await bench.wait_for(lambda: join["epoch"] is not None, "host-mapped join taken")
    if join["epoch"] != 0:
        bench.fail(f"host-mapped read joined epoch {join['epoch']} before any flip")
    await settle(bench)
    expect_empty(bench, 1, "with reads only in the current epoch")

    # Flip: the old epoch holds three reads
    flip = bench.flip()
    await bench.done(flip, "flip")
    await settle(bench)
    expect_empty(bench, 0, "after a flip with three reads in the old epoch")
    third = await mapped_lookup(bench, lbas[2], 1)
    later = bench.host_join()
    await bench.wait_for(lambda: later["epoch"] is not None, "host-mapped join taken")
    if later["epoch"] != 1:
        bench.fail(f"host-mapped read joined epoch {later['epoch']} after one flip")

    # Reads that resolve nothing into flash never join
    for lba in (lbas[0] + 1, 23 * bench.seg_entries + 7):
        unit = await bench.lookup(lba)
        if unit.joined:
            bench.fail(f"LOOKUP of LBA {lba} returning {show_entry(unit.entry)} joined")

    # The old epoch drains as its reads leave, whatever the new one holds
    for unit in (first, second):
        bench.leave(unit.epoch)
        await settle(bench)
        expect_empty(bench, 0, "with old reads still in flight")
    bench.leave(join["epoch"])
    await settle(bench)
    expect_empty(bench, 1, "after the last old read left")

    # Flip back: the reads of epoch 1 are now the old ones
    await bench.done(bench.flip(), "flip")
    await settle(bench)
    expect_empty(bench, 0, "after a flip with two reads in the old epoch")
    await mapped_lookup(bench, lbas[3], 0)
    bench.leave(third.epoch)
    await settle(bench)
    expect_empty(bench, 0, "with one old read in flight")
    bench.leave(later["epoch"])
    await settle(bench)
    expect_empty(bench, 1, "after the last old read left")
    bench.leave(0)
    await bench.quiesce()
    bench.log.info(bench.summary())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def epoch_flip_under_reads(dut):
    bench = bench_for(dut, "epoch_flip_under_reads", MAX_CYCLES)
    await bench.start()
    rng = bench.rng
    lbas = await written(bench, 64, segment=2)

    # Many reads in flight, flips as soon as the old epoch drains
    bench.leave_delay = (0, 400)
    flips = 0
    for round_number in range(12):
        for _ in range(rng.randint(10, 40)):
            bench.lookup_nowait(rng.choice(lbas))
            if rng.random() < 0.3:
                bench.host_join(leave_after=rng.randint(0, 300))
            await bench.cycles(rng.randint(0, 3))
        await bench.wait_for(lambda: bench.model.old_epoch_count == 0
                             and bench.bit("o_old_epoch_empty"), "old epoch empty")
        await bench.done(bench.flip(), "flip")
        flips += 1
    await bench.quiesce()
    await settle(bench)
    expect_empty(bench, 1, "after every read left")
    bench.log.info("%d flips with reads in flight; %s", flips, bench.summary())
