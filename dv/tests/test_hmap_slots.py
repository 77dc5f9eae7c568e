"""Slot choice and generation exhaustion."""

import cocotb

from model.encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_READ, HOP_WRITE, ST_OK,
                             ST_ROTATE_KEY)
from model.hmap_model import GENERATION_LAST, SLOTS, split_entry
from tb.env import Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_100_000
KEY = bytes(range(140, 172))
NONCE = 0x6000_0001
THRESHOLD = 3
NEXT_GENERATION_PATH = "g_host_map.u_hmap.next_generation_r"


def slot_of(env, subregion):
    return env.model.hmap.current.slot_of(subregion)


async def cross_boundary(env, low, round_number):
    """Bring subregions low and low + 1 to the threshold, then cross both with one WRITE.

    Both hints are pending before the WRITE's response is offered, so they must leave
    on that response and the next one, lowest slot first.
    """
    boundary = (low + 1) * 4096
    await env.run(HOP_WRITE, boundary - 64 - THRESHOLD * (round_number + 2), THRESHOLD)
    await env.run(HOP_WRITE, boundary + 64 + THRESHOLD * (round_number + 2), THRESHOLD)
    before = len(env.model.hmap.hints_sent)
    await env.run(HOP_WRITE, boundary - 2, 4)
    await env.run(HOP_READ, 0, 1)
    await env.run(HOP_READ, 0, 1)
    sent = env.model.hmap.hints_sent[before:]
    expected = sorted([low, low + 1], key=lambda subregion: slot_of(env, subregion))
    env.log.info("hints %s, slots %s", sent, [slot_of(env, item) for item in expected])
    if sent != expected:
        env.fail(f"hints for subregions {sent}, expected {expected} in slot order")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_slot_order(dut):
    """EXPORT takes the subregion's own slot or the lowest free one, seen in hint order."""
    env = CflEnv(dut, test_seed("hmap_slot_order"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await env.set_hint_threshold(THRESHOLD)

    # The user space has six subregions against 64 slots, so NO_SLOT cannot be reached here
    subregions = env.geometry.user_lbas // 4096
    env.log.info("%d subregions for %d slots: NO_SLOT is out of reach at this geometry",
                 subregions, SLOTS)

    # Slot 0 to subregion 1 and slot 1 to subregion 0, so slot order differs from LBA order
    await env.export(4096)
    await env.export(0)
    await cross_boundary(env, 0, 0)

    # Free slot 0, then subregion 2 takes it and subregion 1 comes back in slot 2
    await env.run(HOP_DEACTIVATE, 4096)
    await env.export(2 * 4096)
    await env.export(4096)
    if (slot_of(env, 0), slot_of(env, 1), slot_of(env, 2)) != (1, 2, 0):
        env.fail("model slots differ from the test's plan")
    await cross_boundary(env, 1, 1)

    # A re-export keeps the subregion's slot and clears its count. Taking the lowest free
    # slot instead would put subregion 1 ahead of subregion 0.
    await env.export(4096)
    await env.export(0)
    await cross_boundary(env, 0, 2)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_generation_exhausted(dut):
    """Generation 65,535 taken: STATUS bit 7, ROTATE_KEY, and a rotation clears it."""
    env = CflEnv(dut, test_seed("hmap_generation_exhausted"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    await env.load_key(KEY, NONCE)
    await env.run(HOP_WRITE, 0, 16)
    await env.run(HOP_FLUSH)
    await env.export(0)

    # Move the counter near its end through the simulator
    handle = dut
    for name in NEXT_GENERATION_PATH.split("."):
        handle = getattr(handle, name)
    handle.value = GENERATION_LAST - 1
    env.model.hmap.current.next_generation = GENERATION_LAST - 1
    env.log.info("next generation set to %d", GENERATION_LAST - 1)
    await env.check_key_registers()

    for generation in (GENERATION_LAST - 1, GENERATION_LAST):
        export = await env.export(4096 * (generation % 2))
        entry = split_entry(export.beats[0])
        if export.status != ST_OK or entry["generation"] != generation:
            env.fail(f"{export} answered {export.status} with generation "
                     f"{entry['generation']}, expected {generation}")
    await env.check_key_registers()
    if not env.model.hmap.current.exhausted:
        env.fail("model counter not exhausted")
    for lba in (0, 4096, 8192):
        command = await env.run(HOP_EXPORT, lba)
        if command.status != ST_ROTATE_KEY:
            env.fail(f"{command} answered {command.status} with the counter exhausted")
    await env.run(HOP_READ, 0, 16)

    # A rotation restarts the counter at 1
    await env.load_key(bytes(reversed(KEY)), NONCE + 1)
    export = await env.export(8192)
    if split_entry(export.beats[0])["generation"] != 1:
        env.fail("first export after the rotation does not take generation 1")
    await env.finish()
