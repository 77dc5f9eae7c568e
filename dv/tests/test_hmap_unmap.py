"""Unmap of a whole active subregion and its reload hint."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_FLUSH, HOP_READ, HOP_UNMAP, HOP_WRITE, L2P, L2P_UNMAPPED
from model.hmap_model import DIRTY, TYPE, split_entry
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 900_000
KEY = bytes(range(200, 232))
NONCE = 0x3000_0001
THRESHOLD = 1000


async def hmread_sample(env, entries, lbas, expected):
    pending = [await env.hmread(lba, entries[lba]) for lba in lbas]
    for command in pending:
        await command.wait()
    env.check()
    for command in pending:
        if command.expectation.hm_read.outcomes != {expected}:
            env.fail(f"model gives {command.expectation.hm_read.outcomes} for {command}, the "
                     f"test meant {expected}")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_unmap_subregion(dut):
    """Unmap all 4,096 LBAs of an exported subregion: one hint, DIRTY, then TYPE."""
    env = CflEnv(dut, test_seed("hmap_unmap_subregion"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await env.set_hint_threshold(THRESHOLD)
    base = 3 * 4096
    for start in range(base, base + 4096, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)
    entries = env.exported_entries(await env.export(base))

    # Unmap the whole subregion with reads of other LBAs in between
    for start in range(base, base + 4096, 256):
        await env.submit(HOP_UNMAP, start, 256)
        await env.submit(HOP_READ, env.rng.randrange(base), 4)
    await env.drain()
    await env.run(HOP_READ, 0, 1)
    hints = env.model.hmap.hints_sent
    if hints.count(3) != 1:
        env.fail(f"hints sent {hints}, expected exactly one for subregion 3")

    # Old entries are dirty and read zeros, a re-export signs UNMAPPED entries
    await hmread_sample(env, entries, env.rng.sample(sorted(entries), 64), DIRTY)
    fresh = env.exported_entries(await env.export(base))
    kinds = {L2P.unpack(split_entry(entry)["l2p"])["kind"] for entry in fresh.values()}
    if kinds != {L2P_UNMAPPED}:
        env.fail(f"re-export of an unmapped subregion has entry kinds {kinds}")
    await hmread_sample(env, fresh, env.rng.sample(sorted(fresh), 64), TYPE)
    await env.check_fallbacks()

    # The count restarts with the export: a second crossing raises a second hint
    await env.set_hint_threshold(10)
    await env.run(HOP_WRITE, base + 100, 11)
    await env.run(HOP_READ, 0, 1)
    if env.model.hmap.hints_sent.count(3) != 2:
        env.fail(f"hints sent {env.model.hmap.hints_sent}, expected a second one for 3")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_hint_dropped_by_export(dut):
    """A crossing while responses are held, then an export of the same subregion."""
    env = CflEnv(dut, test_seed("hmap_hint_dropped_by_export"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await env.set_hint_threshold(4)
    await env.export(4096)
    for round_number in range(3):
        env.hold_rsp = True
        holder = await env.submit(HOP_READ, 100, 1)
        while env.rsp_offered is None:
            await Timer(10 * CLOCK_PERIOD_PS, unit="ps")
        crossing = await env.submit(HOP_WRITE, 4096 + 16 * round_number, 5 + round_number)
        export = await env.export(4096, wait=False)
        await Timer(env.rng.randrange(50, 3000) * CLOCK_PERIOD_PS, unit="ps")
        env.hold_rsp = False
        for command in (holder, crossing, export):
            await command.wait()
        env.check()
        env.log.info("round %d: hints sent so far %s", round_number, env.model.hmap.hints_sent)
    await env.run(HOP_READ, 0, 1)
    await env.finish()
