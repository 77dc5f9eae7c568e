"""Write, read and unmap tests."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_READ, HOP_UNMAP, HOP_WRITE, TAGS
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

EDGE_CYCLES = 150_000
MIX_CYCLES = 250_000


@cocotb.test(timeout_time=timeout_ns(EDGE_CYCLES), timeout_unit="ns")
async def rw_edges(dut):
    """Both ends of the LBA range, full-length commands and every subregion."""
    env = CflEnv(dut, test_seed("rw_edges"), max_cycles=EDGE_CYCLES)
    await env.start()
    last = env.geometry.user_lbas - 1

    # Write and read at both ends
    env.log.info("ends of the LBA range")
    await env.run(HOP_WRITE, 0, 1)
    await env.run(HOP_WRITE, last, 1)
    await env.run(HOP_WRITE, last - 255, 256)
    await env.run(HOP_READ, last - 255, 256)
    await env.run(HOP_READ, 0, 256)
    await env.run(HOP_UNMAP, last - 3, 4)
    await env.run(HOP_READ, last - 7, 8)

    # One full-length write in every subregion and a read spanning each boundary
    env.log.info("every subregion")
    for start in range(256, env.geometry.user_lbas - 256, 4096):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    for boundary in range(4096, env.geometry.user_lbas, 4096):
        await env.submit(HOP_READ, boundary - 128, 256)
    await env.drain()

    # Unmap full-length ranges and read them back
    env.log.info("full-length unmaps")
    for start in range(256, env.geometry.user_lbas - 256, 8192):
        await env.submit(HOP_UNMAP, start, 256)
    await env.drain()
    await env.verify_all(range(0, env.geometry.user_lbas, 37))
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(EDGE_CYCLES), timeout_unit="ns")
async def rw_read_after_write(dut):
    """Reads accepted right behind writes of the same LBAs park on buffered entries."""
    env = CflEnv(dut, test_seed("rw_read_after_write"), max_cycles=EDGE_CYCLES)
    await env.start()

    # Read right behind the write, before its response
    for round_number in range(40):
        lba = env.rng.randrange(env.geometry.user_lbas - 8)
        length = env.rng.randint(1, 8)
        await env.submit(HOP_WRITE, lba, length)
        await env.submit(HOP_READ, lba, length)
        if round_number % 8 == 7:
            await env.drain()
    await env.drain()

    # Overwrite an LBA again and again while its programs are in flight
    env.log.info("overwrites in flight")
    hot = [17, 18, 4095, 4096, 9000]
    for round_number in range(60):
        lba = env.rng.choice(hot)
        await env.submit(HOP_WRITE, lba, env.rng.randint(1, 3))
        if env.rng.random() < 0.5:
            await env.submit(HOP_READ, lba, 2)
        if env.rng.random() < 0.1:
            await env.submit(HOP_UNMAP, lba, 1)
    await env.drain()

    # Unmap behind a write, then read
    for lba in hot:
        await env.submit(HOP_WRITE, lba, 1)
        await env.submit(HOP_UNMAP, lba, 1)
        await env.submit(HOP_READ, lba, 1)
    await env.drain()
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MIX_CYCLES), timeout_unit="ns")
async def rw_all_tags_busy(dut):
    """Every tag busy at once, with random backpressure on every output."""
    env = CflEnv(dut, test_seed("rw_all_tags_busy"), max_cycles=MIX_CYCLES,
                 backpressure=Backpressure.random(0.4))
    await env.start()

    # Hold responses until all 32 tags are taken
    env.hold_rsp = True
    for tag in range(TAGS):
        op = HOP_WRITE if tag % 2 else HOP_READ
        await env.submit(op, tag * 300, 4, tag=tag)
    for _ in range(400):
        await Timer(10 * CLOCK_PERIOD_PS, unit="ps")
        if len(env.in_flight) == TAGS:
            break
    if len(env.in_flight) != TAGS:
        env.fail(f"only {len(env.in_flight)} of {TAGS} commands accepted with responses held")
    env.log.info("cycle %d: all %d tags in flight", env.cycle, TAGS)
    env.hold_rsp = False
    await env.drain()

    # Random mix over a few hot LBAs and the whole range
    hot = [env.rng.randrange(env.geometry.user_lbas - 16) for _ in range(12)]
    await random_traffic(env, 400, Mix(write=4, read=4, unmap=1, flush=0.3), hot=hot,
                         write_budget=12_000)
    await env.finish()
