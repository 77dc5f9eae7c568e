"""Map unit: long random traffic on every port."""

import cocotb

from map_env import MapBench
from map_ports import MREQ_LOOKUP, UNMAPPED, show_entry
from map_traffic import RandomTraffic
from tb.traffic import test_seed, timeout_ns

RANDOM_CYCLES = 400_000
PHASE_CYCLES = 20_000
RESET_CYCLES = 200_000


async def export_everything(bench):
    """Read every entry through the export port and let the model check it."""
    for lba in range(bench.user_lbas):
        if len(bench.xrd.queue) >= 8:
            await bench.wait_for(lambda: len(bench.xrd.queue) < 4, "export reads taken")
        bench.export_read(lba)
        if lba % 4096 == 4095:
            bench.log.info("cycle %d: exported entries up to LBA %d", bench.cycle, lba)
    await bench.quiesce()


@cocotb.test(timeout_time=timeout_ns(RANDOM_CYCLES), timeout_unit="ns")
async def random_all_ports(dut):
    bench = MapBench(dut, test_seed("random_all_ports"), max_cycles=RANDOM_CYCLES,
                     stall_cycles=20_000)
    bench.hold_for_pad = 0.2
    bench.replace_rate = 0.1
    await bench.start()
    traffic = RandomTraffic(bench)
    bench.traffic = traffic

    # Run in phases, each ending in a quiet point that checks counts and totals
    phases = 5
    for phase in range(phases):
        await bench.cycles(PHASE_CYCLES)
        traffic.enabled = False
        await bench.quiesce()
        bench.log.info("phase %d of %d: %d units started; %s", phase + 1, phases,
                       traffic.issued, bench.summary())
        traffic.enabled = True

    # Compare every entry at the end
    traffic.enabled = False
    await bench.quiesce()
    await export_everything(bench)
    bench.log.info("every entry compared; %s", bench.summary())


@cocotb.test(timeout_time=timeout_ns(RESET_CYCLES), timeout_unit="ns")
async def reset_under_traffic(dut):
    bench = MapBench(dut, test_seed("reset_under_traffic"), max_cycles=RESET_CYCLES,
                     stall_cycles=20_000)
    rng = bench.rng
    await bench.start()
    traffic = RandomTraffic(bench)
    bench.traffic = traffic

    # Reset at a random point of random traffic, with a lookup offered throughout
    await bench.cycles(rng.randint(12_000, 20_000))
    written = [lba for lba, state in bench.model.lbas.items()
               if state.values != frozenset([UNMAPPED])]
    if not written:
        bench.fail("no entry was written before the reset")
    target = rng.choice(written)
    bench.log.info("cycle %d: reset under traffic with %d units, %d writebacks and %d map reads "
                   "in flight", bench.cycle, len(bench.units), len(bench.writebacks),
                   len(bench.map_reads))
    traffic.reset()
    traffic.enabled = False
    first = await bench.reset(cycles=5, flash_live_delay=600, first=(MREQ_LOOKUP, target))

    # Late beats of reads from before the reset arrive before the flash is live
    for slot in range(8):
        bench.stray_beats(slot, rng.randint(1, 64))
    await bench.wait_for(first.done.is_set, "answer to the first lookup")
    if first.entry != UNMAPPED:
        bench.fail(f"LBA {target} reads {show_entry(first.entry)} in the first lookup after reset")
    await bench.wait_for(lambda: bench.flash_live and bench.min.idle, "stale beats dropped")

    # Every entry is formatted, and no segment has a page
    await export_everything(bench)
    if bench.map_read_log or bench.writeback_log:
        bench.fail("flash traffic while reading a formatted map")

    # Traffic again, then compare a few segments
    traffic.enabled = True
    await bench.cycles(15_000)
    traffic.enabled = False
    await bench.quiesce()
    for lba in range(0, bench.user_lbas, 7):
        if len(bench.xrd.queue) >= 8:
            await bench.wait_for(lambda: len(bench.xrd.queue) < 4, "export reads taken")
        bench.export_read(lba)
    await bench.quiesce()
    bench.log.info(bench.summary())
