"""Entries exported before GC moves their data."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_WRITE, L2P, L2P_MAPPED
from model.hmap_model import DIRTY, PASS, split_entry
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import GcObserver, gc_traffic, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 3_000_000
USED_AT_START = 8
PER_SEGMENT = 48
COLD_SUBREGION = 5
COLD_UNITS = 2048
WRITE_UNITS = 6_000
THRESHOLD_MAX = 8191
KEY = bytes(range(90, 122))
NONCE = 0x5000_0001


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_gc_move(dut):
    """Data exported, then moved by GC: its entries fall back DIRTY and read right."""
    env = gc_env(dut, test_seed("hmap_gc_move"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=80_000)
    await env.start()
    try:
        settings = early_gc(env.geometry, USED_AT_START)
        await env.configure(**settings)
        await env.load_key(KEY, NONCE)
        await env.set_hint_threshold(THRESHOLD_MAX)
        observer = GcObserver(env)

        # Interleave cold data of one subregion with hot data, so victims hold both
        cold_base = COLD_SUBREGION * 4096
        hot = [lba for lba in spread_lbas(env, PER_SEGMENT) if lba < cold_base]
        for offset in range(0, COLD_UNITS, 64):
            await env.submit(HOP_WRITE, cold_base + offset, 64)
            start = env.rng.randrange(len(hot) - 64)
            await env.submit(HOP_WRITE, hot[start], 32 if hot[start + 31] == hot[start] + 31
                             else 1)
        await env.drain()
        await env.run(HOP_FLUSH)

        # Export with GC idle, so that no relocation CAS is pending at the clear
        thresholds = await env.stop_gc()
        export = await env.export(cold_base)
        exported_at = export.answered
        await env.configure(**thresholds)
        entries = env.exported_entries(export)
        cold = [lba for lba, entry in entries.items()
                if L2P.unpack(split_entry(entry)["l2p"])["kind"] == L2P_MAPPED]
        env.log.info("%d cold entries exported at cycle %d", len(cold), exported_at)

        # Host-mapped reads of cold data run while GC moves it
        running = True
        racing = []

        async def reader():
            while running:
                if len(env.in_flight) + len(env.queue) < 28:
                    lba = env.rng.choice(cold)
                    racing.append(await env.hmread(lba, entries[lba], note="during GC"))
                await wait_cycles(env.rng.randrange(50, 400))

        task = cocotb.start_soon(reader())
        await gc_traffic(env, hot, WRITE_UNITS, read_share=0.2, max_length=8, tags=24)
        running = False
        await task
        for command in racing:
            await command.wait()
        env.check()

        # Once GC has answered every move, moved entries are dirty and the rest pass
        thresholds = await env.stop_gc()
        moved = {content[1] for content, _, done in env.nand.relocations
                 if done > exported_at and content and cold_base <= content[1] < cold_base + 4096}
        env.log.info("cycle %d: %d victims, %d cold LBAs moved after the export, %d HMREADs "
                     "raced GC", env.cycle, env.nand.counts["summary_reads"], len(moved),
                     len(racing))
        if len(moved) < 16:
            env.fail(f"only {len(moved)} exported LBAs were moved by GC")
        pending = [await env.hmread(lba, entries[lba]) for lba in cold]
        for command in pending:
            await command.wait()
        env.check()
        for command in pending:
            want = DIRTY if command.cmd.lba in moved else PASS
            if command.expectation.hm_read.outcomes != {want}:
                env.fail(f"model gives {command.expectation.hm_read.outcomes} for {command}, "
                         f"the test meant {want}")
        await env.check_fallbacks()
        await env.configure(**thresholds)
        if observer.gc_read_units == 0:
            env.fail("no GC read reached the flash side")
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
