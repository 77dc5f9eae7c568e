"""Host-held map commands on the configuration without the host-held map."""

import cocotb

from model.encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_HMREAD, HOP_READ, HOP_UNMAP,
                             HOP_WRITE, L2P_MAPPED, ST_UNSUPPORTED, l2p_entry)
from model.hmap_model import sign
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.gc_cases import bench_geometry
from tb.traffic import test_seed, timeout_ns
from cocotb.triggers import Timer

MAX_CYCLES = 150_000
KEY = bytes(range(7, 39))
NONCE = 0x5EED0001


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def nohm_plain_path(dut):
    """HMREAD reads like READ and counts as disabled, EXPORT and DEACTIVATE are unsupported."""
    env = CflEnv(dut, test_seed("nohm_plain_path"), geometry=bench_geometry(),
                 max_cycles=MAX_CYCLES, backpressure=Backpressure.random(0.5))
    await env.start()
    if env.geometry.host_map_en:
        env.fail("this bench must be built without the host-held map")
    await env.check_identity()

    # Data in two subregions, an unmapped hole, then HMREADs with any entry
    await env.run(HOP_WRITE, 100, 64)
    await env.run(HOP_WRITE, 4090, 12)
    await env.run(HOP_UNMAP, 120, 8)
    entries = [0, (1 << 128) - 1, sign(KEY, NONCE, 100, 1, 1, l2p_entry(L2P_MAPPED, 5))]
    pending = []
    for number in range(96):
        lba = env.rng.choice([100 + number % 64, 4090 + number % 12, 120 + number % 8,
                              env.rng.randrange(env.geometry.user_lbas)])
        pending.append(await env.hmread(lba, env.rng.choice(entries)))
    for command in pending:
        await command.wait()
    env.check()

    # EXPORT and DEACTIVATE answer UNSUPPORTED and send nothing on the export stream
    for op in (HOP_EXPORT, HOP_DEACTIVATE, HOP_EXPORT):
        command = await env.run(op, env.rng.randrange(env.geometry.user_lbas))
        if command.status != ST_UNSUPPORTED:
            env.fail(f"{command} not answered UNSUPPORTED")

    # HMREAD behind a write of its LBA returns the new data
    for lba in (100, 4095, 4096):
        await env.submit(HOP_WRITE, lba, 1)
        await env.hmread(lba, entries[2])
    await env.drain()
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def nohm_reset_hmread_first(dut):
    """Reset with HMREADs in flight, and an HMREAD in the first cycle after the sweep."""
    env = CflEnv(dut, test_seed("nohm_reset_hmread_first"), geometry=bench_geometry(),
                 max_cycles=MAX_CYCLES, backpressure=Backpressure.random(0.5))
    await env.start()
    await env.run(HOP_WRITE, 0, 32)
    for lba in range(32):
        await env.hmread(lba, lba)
        await env.submit(HOP_EXPORT, lba * 700)
    await Timer(40 * CLOCK_PERIOD_PS, unit="ps")
    env.log.info("cycle %d: reset with %d commands in flight", env.cycle, len(env.in_flight))
    command = await env.reset(hold_idle=300, first=(HOP_HMREAD, 5, 1))
    if command.accepted != env.intake_cycle:
        env.fail("the HMREAD offered through reset was not taken in the first ready cycle")
    await command.wait()
    await env.run(HOP_READ, 0, 32)
    await env.run(HOP_WRITE, 5, 1)
    await env.run(HOP_HMREAD, 5, 1)
    await env.finish()
