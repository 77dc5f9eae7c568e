"""Reads that resolved into a victim and wait in full die queues across its erase."""

from collections import deque

import cocotb

from model.encodings import HOP_READ, HOP_WRITE
from model.nand_model import Timing
from tb.env import Backpressure
from tb.gc_cases import gc_env, reset_thresholds
from tb.gc_traffic import (GcObserver, gc_traffic, live_lbas_in, runs_of, spread_lbas,
                           wait_cycles)
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 2_500_000
SCALE = 1 / 1000
VICTIMS = 6
READS_PER_LBA = 3
PER_SEGMENT = 832


async def fill_until(env, lbas, free_target):
    """Write the working set once in order, then at random until the pool is that low."""
    ordered = sorted(lbas)
    index = 0
    while index < len(ordered):
        lba, length = runs_of(ordered, index, 256)
        await env.submit(HOP_WRITE, lba, length)
        index += length
    await env.drain()
    rounds = 0
    while True:
        free, _ = await env.read_pool()
        if free <= free_target:
            return rounds
        rounds += 1
        await gc_traffic(env, lbas, 2_000, read_share=0, unmap_share=0, flush_share=0,
                         report_every=0)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_read_erase(dut):
    """Reads of a victim's live LBAs queue behind full die queues while it is collected."""
    backpressure = Backpressure.random(0.7)
    env = gc_env(dut, test_seed("gc_read_erase"), max_cycles=MAX_CYCLES,
                 backpressure=backpressure, stall_cycles=100_000)
    await env.start()
    try:
        # A pool held at the reserve erases each released victim at once, and an aging limit
        # of one lets erases and GC reads pass waiting host reads
        reserve = reset_thresholds(env.geometry)["gc_reserve"]
        await env.configure(gc_reserve=reserve, gc_low=reserve, gc_start=reserve,
                            gc_stop=reserve + 1, aging_limit=1)
        observer = GcObserver(env)
        lbas = spread_lbas(env, PER_SEGMENT)

        # Fill with every ready high, because only the pool level matters until the victims
        env.backpressure = Backpressure()
        rounds = await fill_until(env, lbas, reserve)
        env.backpressure = backpressure
        env.log.info("cycle %d: pool down to the reserve after %d rounds of random writes over "
                     "%d LBAs", env.cycle, rounds, len(lbas))

        # Flash times on, scaled so that die queues fill
        env.nand.timing = Timing(SCALE)
        env.log.info("flash times scaled by %g from here on", SCALE)
        targets = deque()

        def on_summary(sb):
            live = live_lbas_in(env, sb)
            env.log.info("cycle %d: summary read of superblock %d with %d live LBAs", env.cycle,
                         sb, len(live))
            for _ in range(READS_PER_LBA):
                targets.extend(live)
        observer.on_summary_read.append(on_summary)

        # Units that GC reads now are read by the host too, before their copies commit
        def on_gc_read(sb, read_lbas):
            targets.extend(lba for lba in read_lbas if env.model.data.get(lba))
        observer.on_gc_read.append(on_gc_read)

        erased_before = observer.erased_after_reads
        pending = deque()
        while observer.erased_after_reads - erased_before < VICTIMS:
            if targets:
                lba = targets.popleft()
                pending.append(await env.submit(HOP_READ, lba, 1, note="victim read"))
            else:
                lba = env.rng.choice(lbas)
                pending.append(await env.submit(HOP_WRITE, lba, env.rng.randint(1, 4)))
                await wait_cycles(20)
            while pending and pending[0].done.is_set():
                pending.popleft()
        for command in pending:
            await command.wait()
        env.check()

        env.log.info("cycle %d: %d victims with live units erased, %d host read operations "
                     "issued into a victim "
                     "between its first GC read and its erase, closest read completion %s cycles "
                     "before an erase of its superblock", env.cycle,
                     observer.erased_after_reads - erased_before,
                     observer.host_reads_in_victim, observer.closest_gap)
        if observer.host_reads_in_victim == 0:
            env.fail("no host read reached a victim while it was collected")
        env.nand.timing = Timing()
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
