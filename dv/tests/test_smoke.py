"""Smoke test."""

import cocotb

from model.encodings import HOP_FLUSH, HOP_READ, HOP_UNMAP, HOP_WRITE, ST_OK
from tb.env import CflEnv
from tb.gc_cases import bench_geometry
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 60_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def smoke(dut):
    env = CflEnv(dut, test_seed("smoke"), geometry=bench_geometry(), max_cycles=MAX_CYCLES)

    # Offer a write from reset on, so it lands in the first cycle after the sweep
    first = await env.start(first=(HOP_WRITE, 5, 3))
    if first.accepted != env.intake_cycle:
        env.fail(f"first command accepted at cycle {first.accepted}, intake opened at "
                 f"{env.intake_cycle}")
    env.log.info("sweep took %d cycles, first command accepted in the first ready cycle",
                 env.sweep_cycles)
    await first.wait()

    # Read around it, unmap one unit, read again
    await env.run(HOP_READ, 4, 5)
    await env.run(HOP_WRITE, 0, 1)
    await env.run(HOP_WRITE, env.geometry.user_lbas - 1, 1)
    await env.run(HOP_UNMAP, 6, 1)
    await env.run(HOP_READ, 0, 8)
    flush = await env.run(HOP_FLUSH)
    if flush.status != ST_OK:
        env.fail("FLUSH not OK")
    await env.run(HOP_READ, env.geometry.user_lbas - 2, 2)

    await env.check_identity()
    await env.finish()
