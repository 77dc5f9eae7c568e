"""Host overwrites racing GC copies of the same LBAs."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from model.encodings import HOP_READ, HOP_WRITE, OOB
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import GcObserver, gc_traffic, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 2_500_000
USED_AT_START = 8
PER_SEGMENT = 96
WRITE_UNITS = 7_000
RACE_SHARE = 0.5
RACES = 100
REPORT_EVERY = 100_000
LBA_BITS = next(width for field, _, width in OOB.fields if field == "lba")

# A relocation CAS followed the GC read of its unit by about 7,000 cycles at the median
# and 13,000 at the 90th percentile in this bench. A race older than RACE_WINDOW cycles
# is dropped, because its copy has often been committed by the time it is launched.
RACE_WINDOW = 4_000


async def watch_relocation_cas(dut, env, cas_cycles):
    """Note the cycle of every relocation CAS by LBA, for the race report."""
    edge = RisingEdge(dut.i_clk)
    while True:
        await edge
        if str(dut.gcas_valid.value) == "1" and str(dut.gcas_ready.value) == "1":
            value = dut.gcas.value
            lba = value.to_unsigned() >> (len(value) - LBA_BITS)
            cas_cycles.setdefault(lba, []).append(env.cycle)


def raced_in_flight(launched, cas_cycles):
    """Races whose WRITE was accepted before the next relocation CAS of its LBA."""
    count = 0
    for lba, read_cycle, command in launched:
        later = [cycle for cycle in cas_cycles.get(lba, ()) if cycle >= read_cycle]
        if later and command.accepted is not None and command.accepted < later[0]:
            count += 1
    return count


async def race(dut, name):
    """Every LBA that GC reads may be rewritten and read at once, while its copy is in flight."""
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        await env.configure(**early_gc(env.geometry, USED_AT_START))
        observer = GcObserver(env)
        lbas = spread_lbas(env, PER_SEGMENT)
        hot = set(env.rng.sample(lbas, 256))

        # Queue a race for LBAs that GC reads, most of all for the hot ones
        races = deque()
        launched = []
        counts = {"queued": 0, "stale": 0}

        def on_gc_read(sb, read_lbas):
            for lba in read_lbas:
                if lba in hot or env.rng.random() < RACE_SHARE:
                    races.append((lba, env.cycle))
                    counts["queued"] += 1
        observer.on_gc_read.append(on_gc_read)

        cas_cycles = {}
        watch = cocotb.start_soon(watch_relocation_cas(dut, env, cas_cycles))

        async def racer():
            while True:
                if not races:
                    await wait_cycles(4)
                    continue
                lba, read_cycle = races.popleft()
                if env.cycle - read_cycle > RACE_WINDOW:
                    counts["stale"] += 1
                    continue
                command = await env.submit(HOP_WRITE, lba, 1, note="race")
                launched.append((lba, read_cycle, command))
                await env.submit(HOP_READ, lba, 1, note="race read")
                if env.rng.random() < 0.3:
                    await env.submit(HOP_WRITE, lba, 1, note="race again")

        async def report():
            while True:
                await wait_cycles(REPORT_EVERY)
                ages = [command.accepted - read_cycle for _, read_cycle, command in launched
                        if command.accepted is not None]
                env.log.info("cycle %d: %d races queued, %d launched, %d dropped as stale, "
                             "%d waiting, mean age at acceptance %d cycles", env.cycle,
                             counts["queued"], len(launched), counts["stale"], len(races),
                             sum(ages) // len(ages) if ages else 0)

        task = cocotb.start_soon(racer())
        reporter = cocotb.start_soon(report())
        await gc_traffic(env, lbas, WRITE_UNITS, read_share=0.2, max_length=12, tags=20)
        task.cancel()
        await env.drain()
        reporter.cancel()
        watch.cancel()

        succeeded, failed, unknown = env.classify_relocations()
        in_flight = raced_in_flight(launched, cas_cycles)
        env.log.info("cycle %d: %d races launched (%d accepted ahead of their copy's CAS), "
                     "%d dropped as stale, relocation CASes: %d succeeded, %d failed, %d open",
                     env.cycle, len(launched), in_flight, counts["stale"], succeeded, failed,
                     unknown)
        if in_flight < RACES:
            env.fail(f"only {in_flight} overwrites were accepted ahead of their GC copy's CAS")
        await env.finish()
        failures = await env.read_counter(16)
        if failures == 0:
            env.fail("no relocation CAS failed, so no overwrite won a race against its copy")
        env.log.info("GC_CAS_FAILS %d", failures)
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_race(dut):
    """Every LBA that GC reads may be rewritten and read at once, while its copy is in flight."""
    await race(dut, "gc_race")
