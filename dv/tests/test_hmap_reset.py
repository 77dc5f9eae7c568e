"""Reset in mid-export and in mid-verify, and entries signed before a reset."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_WRITE, ST_ROTATE_KEY
from model.hmap_model import TAG
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 900_000
KEY = bytes(range(10, 42))
NONCE = 0x7000_0001


async def written_and_keyed(env, nonce):
    await env.load_key(KEY, nonce)
    for start in range(0, 4096, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)


async def after_reset(env, command, old_entries, nonce):
    """The command offered through reset, the key registers, then the old entries."""
    if command.accepted != env.intake_cycle:
        env.fail(f"{command} offered through reset was not taken in the first ready cycle")
    await command.wait()
    await env.check_key_registers()

    # The same key under a new nonce makes every entry signed before the reset fail
    await env.load_key(KEY, nonce)
    pending = [await env.hmread(lba, entry) for lba, entry in old_entries.items()]
    for command in pending:
        await command.wait()
    env.check()
    if any(command.expectation.hm_read.outcomes != {TAG} for command in pending):
        env.fail("the model lets an entry from before the reset pass")
    await env.check_fallbacks()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_reset_mid_export(dut):
    """Reset while an export streams, with an EXPORT in the first cycle after the sweep."""
    env = CflEnv(dut, test_seed("hmap_reset_mid_export"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await written_and_keyed(env, NONCE)
    env.backpressure.exp = 0.3
    export = await env.export(0, wait=False)
    while len(getattr(export, "beats", [])) < env.rng.randrange(100, 2000):
        await Timer(20 * CLOCK_PERIOD_PS, unit="ps")
    old_entries = dict(list(env.exported_entries(export).items())[:64])
    env.log.info("cycle %d: reset after %d export beats", env.cycle, len(export.beats))
    command = await env.reset(first=(HOP_EXPORT, 0, 0))
    if command.expectation.status != ST_ROTATE_KEY:
        env.fail("model does not answer an EXPORT without a key with ROTATE_KEY")
    await after_reset(env, command, old_entries, NONCE + 1)
    again = await env.export(0)
    env.log.info("re-export after the reset answered %s", again.status)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_reset_mid_verify(dut):
    """Reset with HMREADs in flight, with an HMREAD in the first cycle after the sweep."""
    env = CflEnv(dut, test_seed("hmap_reset_mid_verify"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await written_and_keyed(env, NONCE)
    entries = env.exported_entries(await env.export(0))
    for round_number in range(3):
        for lba in env.rng.sample(sorted(entries), 32):
            await env.hmread(lba, entries[lba])
        await Timer(env.rng.randrange(20, 400) * CLOCK_PERIOD_PS, unit="ps")
        env.log.info("cycle %d: reset with %d commands in flight", env.cycle,
                     len(env.in_flight))
        lba = env.rng.randrange(4096)
        command = await env.reset(first=(HOP_HMREAD, lba, 1))
        await after_reset(env, command, dict(list(entries.items())[:32]), NONCE + 10 + round_number)
        await written_and_keyed(env, NONCE + 20 + round_number)
        entries = env.exported_entries(await env.export(0))
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_reset_mid_rotation(dut):
    """Reset while a key rotation runs among HMREADs: the key is unset after the sweep."""
    env = CflEnv(dut, test_seed("hmap_reset_mid_rotation"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await env.run(HOP_WRITE, 0, 64)
    await env.run(HOP_FLUSH)
    for lba in range(0, 64, 2):
        await env.hmread(lba, lba)
    await env.load_key(bytes(reversed(KEY)), NONCE + 1, wait=False)
    env.log.info("cycle %d: reset in mid-rotation with %d commands in flight", env.cycle,
                 len(env.in_flight))
    command = await env.reset(first=(HOP_EXPORT, 0, 0))
    if command.accepted != env.intake_cycle:
        env.fail(f"{command} offered through reset was not taken in the first ready cycle")
    await command.wait()
    if command.status != ST_ROTATE_KEY:
        env.fail(f"{command} answered {command.status} after a reset in mid-rotation")
    await env.check_key_registers()
    await env.load_key(KEY, NONCE + 2)
    await env.run(HOP_WRITE, 0, 8)
    await env.run(HOP_FLUSH)
    export = await env.export(0)
    if export.expectation.export["epoch"] != 1:
        env.fail("model epoch after the reset is not 1")
    await env.finish()
