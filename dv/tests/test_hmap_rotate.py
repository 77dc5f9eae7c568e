"""Key rotation with verifies and an export in flight."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_FLUSH, HOP_WRITE, L2P, L2P_MAPPED, ST_OK, ST_ROTATE_KEY
from model.hmap_model import PASS, TAG, split_entry
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
KEYS = [bytes([index * 7 + byte for byte in range(32)]) for index in range(1, 5)]
NONCE = 0x2000_0001


def mapped_lbas(entries):
    return [lba for lba, entry in entries.items()
            if L2P.unpack(split_entry(entry)["l2p"])["kind"] == L2P_MAPPED]


async def settle(env, commands):
    for command in commands:
        await command.wait()
    env.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_rotate_verifies_in_flight(dut):
    """Rotate the key while 32 HMREADs are in flight, then read with the old entries."""
    env = CflEnv(dut, test_seed("hmap_rotate_verifies_in_flight"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEYS[0], NONCE)
    await env.run(HOP_WRITE, 8192, 256)
    await env.run(HOP_WRITE, 8192 + 1024, 256)
    await env.run(HOP_FLUSH)
    entries = env.exported_entries(await env.export(8192))
    mapped = mapped_lbas(entries)

    for round_number in range(3):
        # Fill every tag with HMREADs, then rotate at a random point among them
        pending = []
        rotate_at = env.rng.randrange(8, 32)
        rotation = None
        for index in range(32):
            lba = env.rng.choice(mapped)
            pending.append(await env.hmread(lba, entries[lba]))
            if index == rotate_at:
                rotation = await env.load_key(KEYS[1 + round_number % 3],
                                              NONCE + 1 + round_number, wait=False)
        await env.end_rotation(rotation)
        await settle(env, pending)
        outcomes = [command.expectation.hm_read.outcomes for command in pending]
        env.log.info("round %d: %d reads could still pass, %d had to fail the tag",
                     round_number, sum(1 for item in outcomes if PASS in item),
                     sum(1 for item in outcomes if item == {TAG}))
        await env.check_fallbacks()

        # Every entry from before the rotation now fails the tag
        after = [await env.hmread(lba, entries[lba]) for lba in env.rng.sample(mapped, 16)]
        await settle(env, after)
        if any(command.expectation.hm_read.outcomes != {TAG} for command in after):
            env.fail("an old entry may still pass after the rotation ended")
        await env.check_fallbacks()
        entries = env.exported_entries(await env.export(8192))
        if env.model.hmap.current.slots[0].generation != 1:
            env.fail("the generation did not restart at 1 after the rotation")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_rotate_during_export(dut):
    """Rotate in mid-export, then export again: old entries fail, the generation restarts."""
    env = CflEnv(dut, test_seed("hmap_rotate_during_export"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEYS[0], NONCE)
    for start in range(0, 4096, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)
    first = env.exported_entries(await env.export(0))
    second = first

    for round_number, beats_before in enumerate((1, 300, 2000)):
        # Slow the export stream down, start the export and rotate after some beats
        env.backpressure.exp = 0.2
        export = await env.export(0, wait=False)
        while len(getattr(export, "beats", [])) < beats_before and not export.done.is_set():
            await Timer(20 * CLOCK_PERIOD_PS, unit="ps")
        sent = len(export.beats)
        rotation = await env.load_key(KEYS[1 + round_number], NONCE + 10 + round_number,
                                      wait=False)
        await export.wait()
        await env.end_rotation(rotation)
        env.backpressure.exp = 0.5
        env.log.info("export answered %s after %d beats, %d of them sent after the rotation "
                     "was written", export.status, len(export.beats), len(export.beats) - sent)
        if export.status not in (ST_OK, ST_ROTATE_KEY):
            env.fail(f"{export} answered {export.status}")
        if export.status == ST_ROTATE_KEY and round_number == 0 and len(export.beats) == 4096:
            env.log.info("the whole export left before the rotation took effect")

        # Every entry of the cut export and of the earlier ones fails the tag
        cut = env.exported_entries(export)
        stale = [cut, first] if cut else [first]
        pending = []
        for entries in stale:
            for lba in env.rng.sample(sorted(entries), min(8, len(entries))):
                pending.append(await env.hmread(lba, entries[lba]))
        await settle(env, pending)
        if any(command.expectation.hm_read.outcomes != {TAG} for command in pending):
            env.fail("an entry from before the rotation may still pass")

        # A re-export takes generation 1 under the new epoch, and its entries pass
        again = await env.export(0)
        entry = split_entry(again.beats[0])
        if entry["generation"] != 1 or entry["epoch"] != env.model.hmap.current.epoch:
            env.fail(f"re-export carries generation {entry['generation']} epoch "
                     f"{entry['epoch']}")
        fresh = env.exported_entries(again)
        pending = [await env.hmread(lba, fresh[lba])
                   for lba in env.rng.sample(mapped_lbas(fresh), 16)]
        await settle(env, pending)
        if any(command.expectation.hm_read.outcomes != {PASS} for command in pending):
            env.fail("the model does not let fresh entries pass")
        await env.check_fallbacks()
        first = second = fresh
    await env.finish()
