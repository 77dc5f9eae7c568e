"""Host-mapped reads with stale entries racing exports, deactivates and slot reuse."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_DEACTIVATE, HOP_FLUSH, HOP_WRITE, L2P, L2P_MAPPED
from model.hmap_model import PASS, split_entry
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_600_000
KEY = bytes(range(50, 82))
NONCE = 0x4000_0001
ROUNDS = 4
REUSE_ROUNDS = 3


def mapped(entries):
    return [lba for lba, entry in entries.items()
            if L2P.unpack(split_entry(entry)["l2p"])["kind"] == L2P_MAPPED]


async def wait_cycles(cycles):
    if cycles:
        await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


async def stale_entries(env, subregion, count):
    """Export a written subregion, then overwrite count of its LBAs and flush.

    The returned entries point at the old data, which stays in flash, so a read that
    wrongly passes returns it and the slot check catches it.
    """
    entries = env.exported_entries(await env.export(subregion * 4096))
    lbas = env.rng.sample(mapped(entries), count)
    for lba in lbas:
        await env.submit(HOP_WRITE, lba, 1)
    await env.drain()
    await env.run(HOP_FLUSH)
    return {lba: entries[lba] for lba in lbas}, entries


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_race_export(dut):
    """R1: stale entries read while an export of their subregion clears the dirty bits."""
    env = CflEnv(dut, test_seed("hmap_race_export"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    for start in range(0, 8192, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)

    open_cases = 0
    for round_number in range(ROUNDS):
        subregion = round_number % 2
        stale, entries = await stale_entries(env, subregion, 48)
        clean = [lba for lba in mapped(entries) if lba not in stale]

        # Stale and clean reads around an export of the same subregion
        pending = []
        lead = env.rng.randrange(0, 12)
        lbas = list(stale)
        env.rng.shuffle(lbas)
        for index, lba in enumerate(lbas):
            if index == lead:
                pending.append(await env.export(subregion * 4096, wait=False))
            pending.append(await env.hmread(lba, stale[lba]))
            if env.rng.random() < 0.3:
                other = env.rng.choice(clean)
                pending.append(await env.hmread(other, entries[other]))
            await wait_cycles(env.rng.randrange(0, 40))
        for command in pending:
            await command.wait()
        env.check()
        for command in pending:
            read = command.expectation.hm_read
            if read is None:
                continue
            if read.lba in stale and PASS in read.outcomes:
                env.fail(f"the model lets stale {command} pass")
            open_cases += len(read.outcomes) > 1
        await env.check_fallbacks()
    env.log.info("%d HMREADs had more than one allowed outcome", open_cases)
    if not open_cases:
        env.fail("no HMREAD overlapped an export")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_race_deactivate_reuse(dut):
    """R1: stale entries read while their slot is freed and taken by other subregions."""
    env = CflEnv(dut, test_seed("hmap_race_deactivate_reuse"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    for start in range(0, 6 * 4096, 1024):
        await env.submit(HOP_WRITE, start + env.rng.randrange(768), 256)
    await env.drain()
    await env.run(HOP_FLUSH)

    for round_number in range(REUSE_ROUNDS):
        subregion = env.rng.randrange(6)
        others = [item for item in range(6) if item != subregion]
        stale, entries = await stale_entries(env, subregion, 16)
        fresh_lbas = [lba for lba in mapped(entries) if lba not in stale]

        # Deactivate, reuse the slot for another subregion and export the first again
        pending = []
        lbas = list(stale) + env.rng.sample(fresh_lbas, min(8, len(fresh_lbas)))
        env.rng.shuffle(lbas)
        steps = [(HOP_DEACTIVATE, subregion), ("export", env.rng.choice(others)),
                 ("export", subregion)]
        points = sorted(env.rng.sample(range(len(lbas)), len(steps)))
        for index, lba in enumerate(lbas):
            while points and points[0] == index:
                points.pop(0)
                op, target = steps.pop(0)
                if op == HOP_DEACTIVATE:
                    pending.append(await env.submit(HOP_DEACTIVATE, target * 4096))
                else:
                    pending.append(await env.export(target * 4096, wait=False))
            pending.append(await env.hmread(lba, entries[lba]))
            await wait_cycles(env.rng.randrange(0, 60))
        for command in pending:
            await command.wait()
        env.check()
        for command in pending:
            read = command.expectation.hm_read
            if read is not None and read.lba in stale and PASS in read.outcomes:
                env.fail(f"the model lets stale {command} pass")
        await env.check_fallbacks()
    await env.finish()
