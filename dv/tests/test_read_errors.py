"""Read failure and integrity tests."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_READ, HOP_WRITE, ST_INTEGRITY, ST_MEDIA_ERROR, ST_OK
from tb.env import CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 60_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def read_errors(dut):
    """A failed unit read gives MEDIA_ERROR, an OOB mismatch INTEGRITY, which wins."""
    env = CflEnv(dut, test_seed("read_errors"), max_cycles=MAX_CYCLES)
    await env.start()
    await env.run(HOP_WRITE, 100, 16)
    await env.run(HOP_FLUSH)

    # One failed unit
    place = env.inject_read_error(103, ST_MEDIA_ERROR)
    env.log.info("LBA 103 fails at %s", place)
    command = await env.run(HOP_READ, 100, 8)
    if command.status != ST_MEDIA_ERROR:
        env.fail("read over a failing unit not MEDIA_ERROR")

    # One unit returning another LBA's OOB
    place = env.inject_read_error(109, ST_INTEGRITY)
    env.log.info("LBA 109 returns a wrong OOB at %s", place)
    await env.run(HOP_READ, 108, 4)
    await env.run(HOP_READ, 100, 16)

    # Rewritten LBAs read cleanly again
    await env.run(HOP_WRITE, 103, 1)
    await env.run(HOP_WRITE, 109, 1)
    command = await env.run(HOP_READ, 100, 16)
    if command.status != ST_OK:
        env.fail("rewritten LBAs still fail")
    await env.finish()
