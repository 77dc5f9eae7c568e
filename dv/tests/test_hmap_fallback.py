"""Every fallback reason of a host-mapped read, and a failing host-mapped read."""

import cocotb

from model.encodings import (HOP_DEACTIVATE, HOP_FLUSH, HOP_HMREAD, HOP_UNMAP, HOP_WRITE, L2P,
                             L2P_BUFFERED, L2P_MAPPED, L2P_UNMAPPED, PPA, ST_INTEGRITY,
                             ST_MEDIA_ERROR, l2p_entry)
from model.hmap_model import DIRTY, OOB, PASS, SUBREGION, TAG, TYPE, sign, split_entry
from tb.env import Backpressure, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_200_000
KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f")
NEXT_KEY = bytes.fromhex("f0e0d0c0b0a090807060504030201000ffeeddccbbaa99887766554433221100")
NONCE = 0x1000_0001


def kind_of(entry):
    return L2P.unpack(split_entry(entry)["l2p"])["kind"]


async def expect(env, lba, entry, outcome, status=None):
    """One HMREAD whose outcome the test names, checked against the model and the counters."""
    command = await env.run(HOP_HMREAD, lba, 1, entry=entry)
    outcomes = command.expectation.hm_read.outcomes
    if outcomes != {outcome}:
        env.fail(f"model gives {sorted(outcomes)} for {command}, the test meant {outcome}")
    if status is not None and command.status != status:
        env.fail(f"{command} answered {command.status}, expected {status}")
    await env.check_fallbacks()
    env.log.info("HMREAD of LBA %d: %s as expected", lba, outcome)
    return command


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_fallback_reasons(dut):
    """TAG, TYPE, SUBREGION, DIRTY and OOB, each counted under its own reason."""
    env = CflEnv(dut, test_seed("hmap_fallback_reasons"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()

    # Tag with no key loaded
    await env.run(HOP_WRITE, 0, 64)
    await env.run(HOP_FLUSH)
    await expect(env, 3, sign(KEY, NONCE, 3, 1, 1, l2p_entry(L2P_MAPPED, 0)), TAG)

    # LBA 0 written, flushed and unmapped before the export: its signed entry is UNMAPPED
    await env.load_key(KEY, NONCE)
    await env.run(HOP_UNMAP, 0, 1)
    export = await env.export(0)
    entries = env.exported_entries(export)
    if kind_of(entries[0]) != L2P_UNMAPPED:
        env.fail(f"LBA 0 exported as {L2P.unpack(entries[0] & 0xFFFFFFFF)} after its unmap")
    await expect(env, 0, entries[0], TYPE)
    await expect(env, 1, entries[1], PASS)

    # Bad MAC, LBA not covered by the MAC
    await expect(env, 2, entries[2] ^ (1 << 64), TAG)
    await expect(env, 4, entries[2], TAG)

    # Buffered entries: writes not yet programmed when the export reads them
    await env.run(HOP_WRITE, 5000, 3)
    buffered = await env.export(5000)
    entry = env.exported_entries(buffered)[5001]
    if kind_of(entry) == L2P_BUFFERED:
        await expect(env, 5001, entry, TYPE)
    else:
        env.log.info("LBA 5001 exported as %s, so no BUFFERED entry was seen",
                     L2P.unpack(entry & 0xFFFFFFFF))

    # Subregion: a deactivated slot, an older generation, a never exported subregion
    await env.run(HOP_FLUSH)
    mapped = env.exported_entries(await env.export(5000))
    await expect(env, 5002, mapped[5002], PASS)
    await env.run(HOP_DEACTIVATE, 5000)
    await expect(env, 5002, mapped[5002], SUBREGION)
    old = entries[10]
    again = await env.export(0)
    await expect(env, 10, old, SUBREGION)
    entries = env.exported_entries(again)
    state = env.model.hmap.current
    await expect(env, 9000, sign(KEY, NONCE, 9000, state.epoch, 1, l2p_entry(L2P_MAPPED, 1)),
                 SUBREGION)

    # Dirty: a write and an unmap after the export
    await env.run(HOP_WRITE, 20, 1)
    await expect(env, 20, entries[20], DIRTY)
    await env.run(HOP_UNMAP, 21, 1)
    await expect(env, 21, entries[21], DIRTY)

    # OOB: a correctly signed entry whose PPA holds another LBA. Only a forged entry or a
    # flash that returns a wrong OOB can get here, because every legal change of L2P sets
    # the dirty bit. The testbench knows the key, so it signs the entry itself.
    other = split_entry(entries[30])["l2p"]
    forged = sign(KEY, NONCE, 31, state.epoch, split_entry(entries[31])["generation"], other)
    await expect(env, 31, forged, OOB)

    # OOB from the flash: the unit's OOB comes back wrong, and the plain read then ends
    # with INTEGRITY
    env.inject_read_error(40, ST_INTEGRITY)
    await expect(env, 40, entries[40], OOB, ST_INTEGRITY)

    # A host-mapped read that fails completes with MEDIA_ERROR and no fallback
    env.inject_read_error(41, ST_MEDIA_ERROR)
    await expect(env, 41, entries[41], PASS, ST_MEDIA_ERROR)

    # Old epoch: a new key makes every earlier entry fail the tag
    await env.load_key(NEXT_KEY, NONCE + 1)
    await expect(env, 42, entries[42], TAG)
    fresh = env.exported_entries(await env.export(0))
    await expect(env, 42, fresh[42], PASS)
    ppa = PPA.unpack(split_entry(fresh[42])["l2p"] & 0xFFFFFFF)
    env.log.info("LBA 42 at %s", ppa)
    await env.run(HOP_WRITE, 40, 2)
    await env.finish()
