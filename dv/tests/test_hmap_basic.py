"""Key load, export, host-mapped reads and deactivate."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_UNMAP,
                             HOP_WRITE, L2P, L2P_MAPPED, ST_OK, ST_ROTATE_KEY, TAGS)
from model.hmap_model import DIRTY, PASS, SUBREGION, TAG, TYPE
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 500_000
STALL_CYCLES = 60_000
KEY = bytes.fromhex("603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4")
NONCE = 0x0000_0001


def l2p_kind(entry):
    return L2P.unpack(entry & 0xFFFF_FFFF)["kind"]


async def write_subregion(env, subregion, runs=12):
    """Write runs of a subregion, unmap part of them and flush."""
    base = subregion * 4096
    for _ in range(runs):
        start = base + env.rng.randrange(4096 - 64)
        await env.submit(HOP_WRITE, start, env.rng.randint(1, 64))
    await env.submit(HOP_UNMAP, base + env.rng.randrange(4096 - 8), 8)
    await env.drain()
    await env.run(HOP_FLUSH)


async def hmread_all(env, lbas, entries, expected):
    """HMREAD each LBA with its exported entry and check the outcome the model gives."""
    pending = []
    for lba in lbas:
        pending.append(await env.hmread(lba, entries[lba]))
    for command in pending:
        await command.wait()
    env.check()
    for command in pending:
        outcomes = command.expectation.hm_read.outcomes
        if expected is not None and outcomes != {expected}:
            env.fail(f"model gives {sorted(outcomes)} for {command}, the test meant {expected}")
    return pending


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_basic(dut):
    """Export a written subregion, read it host-mapped, then deactivate it."""
    env = CflEnv(dut, test_seed("hmap_basic"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.check_key_registers()

    # Without a key every HMREAD falls back and EXPORT answers ROTATE_KEY
    await env.run(HOP_WRITE, 4100, 4)
    command = await env.run(HOP_EXPORT, 4100)
    if command.status != ST_ROTATE_KEY:
        env.fail("EXPORT before the first key load not answered ROTATE_KEY")
    await env.run(HOP_HMREAD, 4101, 1, entry=0)
    await env.check_fallbacks()

    # The first key load makes the epoch 1 and the next generation 1
    await env.load_key(KEY, NONCE)
    await write_subregion(env, 1)
    export = await env.export(4096 + 17)
    if export.status != ST_OK or len(export.beats) != 4096:
        env.fail(f"{export} answered {export.status} after {len(export.beats)} beats")
    env.log.info("export of subregion 1: last beat at cycle %d, response at cycle %d",
                 export.last_beat, export.answered)
    await env.check_key_registers()

    # Fresh entries pass, entries of unmapped LBAs fall back as TYPE, data is right
    entries = env.exported_entries(export)
    mapped = [lba for lba, entry in entries.items() if l2p_kind(entry) == L2P_MAPPED]
    unmapped = [lba for lba, entry in entries.items() if l2p_kind(entry) != L2P_MAPPED]
    env.log.info("%d mapped and %d other entries exported", len(mapped), len(unmapped))
    if len(mapped) < 64:
        env.fail(f"only {len(mapped)} mapped entries in the export")
    await hmread_all(env, mapped, entries, PASS)
    await hmread_all(env, env.rng.sample(unmapped, 64), entries, TYPE)
    await env.check_fallbacks()

    # A wrong LBA or a flipped bit fails the tag
    for lba in env.rng.sample(mapped, 16):
        await env.hmread(lba + 1 if lba + 1 < 8192 else lba - 1, entries[lba])
        await env.hmread(lba, entries[lba] ^ (1 << env.rng.randrange(128)))
    await env.drain()

    # A write after the export sets the dirty bit
    dirty = env.rng.sample(mapped, 8)
    for lba in dirty:
        await env.submit(HOP_WRITE, lba, 1)
    await env.drain()
    await hmread_all(env, dirty, entries, DIRTY)

    # DEACTIVATE frees the slot, so the same entries now fail the subregion check
    await env.run(HOP_DEACTIVATE, 4096)
    await env.check_key_registers()
    clean = [lba for lba in mapped if lba not in dirty]
    await hmread_all(env, env.rng.sample(clean, 32), entries, SUBREGION)
    seen = await env.check_fallbacks()
    if seen["FALLBACK_TAG"] != 33 or seen["FALLBACK_SUBREGION"] != 32:
        env.fail(f"fallback counters {seen}")
    if TAG not in {outcome for read in env.model.hm_reads for outcome in read.outcomes}:
        env.fail("no HMREAD failed its tag")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_export_stalled(dut):
    """HMREADs go on while the export stream is held for 60,000 cycles in mid-export."""
    env = CflEnv(dut, test_seed("hmap_export_stalled"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await write_subregion(env, 0, runs=24)
    entries = env.exported_entries(await env.export(0))
    mapped = [lba for lba, entry in entries.items() if l2p_kind(entry) == L2P_MAPPED]

    # Hold the export stream once the export of subregion 1 has sent some beats
    export = await env.export(4096, wait=False)
    while len(getattr(export, "beats", [])) < 100:
        await Timer(20 * CLOCK_PERIOD_PS, unit="ps")
    env.backpressure.exp = 0.0
    held_at = env.cycle
    env.log.info("cycle %d: export stream held after %d beats", env.cycle, len(export.beats))
    pending = []
    while env.cycle - held_at < STALL_CYCLES:
        lba = env.rng.choice(mapped)
        pending.append(await env.hmread(lba, entries[lba]))
        await Timer(env.rng.randrange(100, 400) * CLOCK_PERIOD_PS, unit="ps")
    answered = [command for command in pending if command.done.is_set()]
    env.log.info("cycle %d: %d of %d HMREADs answered while the export stream was held",
                 env.cycle, len(answered), len(pending))
    if len(answered) < len(pending) - TAGS:
        env.fail(f"only {len(answered)} of {len(pending)} HMREADs answered while the export "
                 f"stream was held")
    env.backpressure.exp = 0.5
    await export.wait()
    for command in pending:
        await command.wait()
    env.check()
    if any(command.expectation.hm_read.outcomes != {PASS} for command in pending):
        env.fail("the model does not let every fresh entry pass")
    await env.check_fallbacks()
    await env.finish()
