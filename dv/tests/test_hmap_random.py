"""Random traffic with host-mapped reads, exports, deactivates and a key rotation."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import (HOP_DEACTIVATE, HOP_FLUSH, HOP_READ, HOP_UNMAP, HOP_WRITE,
                             L2P, L2P_MAPPED)
from model.hmap_model import split_entry
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_200_000
KEYS = [bytes(range(start, start + 32)) for start in (3, 77)]
NONCE = 0x9000_0001
THRESHOLD = 40
COMMANDS = 2_000
HOT_SUBREGIONS = 3
EXPORTED = 2
PACE = 120


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_random(dut):
    """Every command kind over three subregions, two of them exported, with a low hint threshold."""
    env = CflEnv(dut, test_seed("hmap_random"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEYS[0], NONCE)
    await env.set_hint_threshold(THRESHOLD)
    rng = env.rng
    span = HOT_SUBREGIONS * 4096
    for start in range(0, span, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)

    # Entries of every export so far, fresh or stale, newest last, by LBA
    entries = {}

    def harvest(export):
        for lba, entry in env.exported_entries(export).items():
            if L2P.unpack(split_entry(entry)["l2p"])["kind"] == L2P_MAPPED:
                entries.setdefault(lba, []).append(entry)

    for subregion in range(EXPORTED):
        harvest(await env.export(subregion * 4096))
    exports = []
    rotate_at = rng.randrange(3 * COMMANDS // 4, COMMANDS - 100)
    rotation = None
    for number in range(COMMANDS):
        for export in [item for item in exports if item.done.is_set()]:
            exports.remove(export)
            harvest(export)
        point = rng.random()
        lba = rng.randrange(span)
        if number == rotate_at:
            # Exports in flight are ended by a rotation in their own test, so wait for them
            for export in exports:
                await export.wait()
            rotation = await env.load_key(KEYS[1], NONCE + 1, wait=False)
        elif rotation is not None and number == rotate_at + 40:
            await env.end_rotation(rotation)
            rotation = None
        elif point < 0.01 and not exports and rotation is None:
            exports.append(await env.export(rng.randrange(EXPORTED * 4096), wait=False))
        elif point < 0.013:
            await env.submit(HOP_DEACTIVATE, rng.randrange(EXPORTED * 4096))
        elif point < 0.55:
            target = rng.choice(sorted(entries))
            choices = entries[target]
            entry = choices[-1] if rng.random() < 0.8 else rng.choice(choices)
            await env.hmread(target, entry)
        elif point < 0.75:
            await env.submit(HOP_WRITE, lba, rng.randint(1, min(16, span - lba)))
        elif point < 0.8:
            await env.submit(HOP_UNMAP, lba, rng.randint(1, min(8, span - lba)))
        elif point < 0.81:
            await env.submit(HOP_FLUSH)
        else:
            await env.submit(HOP_READ, lba, rng.randint(1, min(8, span - lba)))
        await Timer(rng.randrange(1, 2 * PACE) * CLOCK_PERIOD_PS, unit="ps")
        if (number + 1) % 200 == 0:
            env.log.info("cycle %d: %d of %d random commands, %d HMREADs, hints %s", env.cycle,
                         number + 1, COMMANDS, len(env.model.hm_reads),
                         env.model.hmap.hints_sent)
    await env.drain()
    if rotation is not None:
        await env.end_rotation(rotation)
    open_reads = sum(1 for read in env.model.hm_reads if len(read.outcomes) > 1)
    env.log.info("%d HMREADs, %d with more than one allowed outcome, %d hints",
                 len(env.model.hm_reads), open_reads, len(env.model.hmap.hints_sent))
    await env.check_fallbacks()
    await env.finish()
