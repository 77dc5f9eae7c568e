"""Long random test."""

import cocotb

from tb.env import Backpressure, CflEnv
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

MAX_CYCLES = 300_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def random_long(dut):
    """A long random mix over the whole LBA range and a hot set, with backpressure."""
    env = CflEnv(dut, test_seed("random_long"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()
    hot = [env.rng.randrange(env.geometry.user_lbas - 8) for _ in range(24)]
    mix = Mix(write=5, read=4, unmap=1, flush=0.2, long_share=0.04, short_max=24)
    await random_traffic(env, 1_500, mix, hot=hot, write_budget=18_000, report_every=250)
    await env.finish()
