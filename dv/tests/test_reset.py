"""Reset tests."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import FOP_READ, HOP_READ, HOP_WRITE, POOL_META
from model.nand_model import Timing
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

MAX_CYCLES = 250_000
IDLE_HOLD = 2_000
CACHE_SLOTS = 16


async def wait_cycles(cycles):
    await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


async def check_formatted(env):
    """Every LBA reads zeros after a reset."""
    env.log.info("cycle %d: reading all %d LBAs of the formatted map", env.cycle,
                 env.geometry.user_lbas)
    pending = [await env.submit(HOP_READ, lba, 256)
               for lba in range(0, env.geometry.user_lbas, 256)]
    for command in pending:
        await command.wait()
    env.check()


def map_read_outstanding(env):
    return any(op.op == FOP_READ and any(slot.pool == POOL_META for beat in op.beats
                                         for slot in beat.slots)
               for op in env.nand.in_flight.values())


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_late_completions(dut):
    """Completions and map beats from before a reset arrive after it and are dropped."""
    env = CflEnv(dut, test_seed("reset_late_completions"), max_cycles=MAX_CYCLES)
    await env.start()
    seg = env.geometry.seg_entries

    # Write segment 0 back to flash: dirty 17 segments, then read 0 to force the writeback
    for segment in range(CACHE_SLOTS + 1):
        await env.run(HOP_WRITE, segment * seg + 1, 3)
    await env.run(HOP_READ, 0, 4)

    # Evict segment 0 again with reads only, so the next miss reads its page from flash
    for segment in range(1, CACHE_SLOTS + 2):
        await env.run(HOP_READ, segment * seg, 2)

    # Freeze the flash side, start traffic and the map read, then reset under it
    env.nand.paused = True
    pending = [await env.submit(HOP_READ, 0, 4)]
    for index in range(12):
        pending.append(await env.submit(HOP_WRITE, 2000 + 40 * index, 8))
    for _ in range(200):
        await wait_cycles(10)
        if map_read_outstanding(env):
            break
    if not map_read_outstanding(env):
        env.fail("no map read reached the flash side before the reset")
    env.log.info("cycle %d: %d operations outstanding at the reset", env.cycle,
                 env.nand.outstanding())
    first = env.reset(hold_idle=IDLE_HOLD, first=(HOP_WRITE, 77, 2))
    reset_task = cocotb.start_soon(first)
    await wait_cycles(300)
    env.nand.paused = False
    command = await reset_task
    if command.accepted != env.intake_cycle:
        env.fail("the command offered through reset was not taken in the first ready cycle")
    await command.wait()

    # Late beats must all have been taken and dropped before the flash is live
    for _ in range(IDLE_HOLD // 10 + 100):
        await wait_cycles(10)
        if env.flash_live:
            break
    if not env.flash_live:
        env.fail("flash never seen idle after the reset")
    if env.stale_drops == 0:
        env.fail("no stale completion or metadata beat reached the block")
    env.log.info("cycle %d: %d stale beats dropped", env.cycle, env.stale_drops)
    if env.cycle - env.reset_release_cycle < IDLE_HOLD:
        env.fail("flash seen live before the idle hold ended")

    await check_formatted(env)
    await env.run(HOP_READ, 76, 4)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_random_traffic(dut):
    """Reset at a random point of random traffic against the flash model's timing."""
    scale = 1 / 5000
    env = CflEnv(dut, test_seed("reset_random_traffic"), max_cycles=MAX_CYCLES,
                 timing=Timing(scale), backpressure=Backpressure.random(0.6))
    await env.start()
    env.log.info("flash times scaled by %g", scale)

    traffic = cocotb.start_soon(random_traffic(env, 400, Mix(flush=0.3), write_budget=6_000,
                                               report_every=100))
    await wait_cycles(env.rng.randint(3_000, 12_000))
    env.log.info("cycle %d: reset with %d commands in flight and %d flash operations "
                 "outstanding", env.cycle, len(env.in_flight), env.nand.outstanding())
    touched = sorted(env.model.data)
    traffic.cancel()
    await env.reset(hold_idle=500, first=(HOP_READ, 0, 16))

    # Every LBA written before the reset reads zeros
    await env.verify_all(touched)
    await random_traffic(env, 150, Mix(flush=0.3), write_budget=3_000)
    await env.finish()
