"""Flush tests."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import HOP_FLUSH, HOP_READ, HOP_WRITE, ST_OK
from model.slots import describe
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

MAX_CYCLES = 150_000
HOLD_CYCLES = 3_000


async def wait_cycles(cycles):
    await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


async def acknowledged_writes(env, units):
    """Write units in short commands and wait for every response."""
    pending = []
    while units > 0:
        length = min(units, env.rng.randint(1, 12))
        lba = env.rng.randrange(env.geometry.user_lbas - length)
        pending.append(await env.submit(HOP_WRITE, lba, length))
        units -= length
    for command in pending:
        await command.wait()
    env.check()
    return pending


async def held_flush(env, release):
    """Flush acknowledged writes while placement is held, then release the hold."""
    writes = await acknowledged_writes(env, 200)
    flush = await env.submit(HOP_FLUSH)
    await wait_cycles(HOLD_CYCLES)
    if flush.response is not None:
        env.fail(f"FLUSH answered while {len(flush.expectation.durable)} acknowledged units "
                 f"could not be programmed")
    env.log.info("cycle %d: FLUSH waits with %d acknowledged units pending", env.cycle,
                 len(flush.expectation.durable))
    release()
    await flush.wait()
    env.check()
    if flush.status != ST_OK:
        env.fail("held FLUSH not OK")
    covered = sum(len(command.signatures) for command in writes)
    if len(flush.expectation.durable) < covered:
        env.fail(f"FLUSH covered {len(flush.expectation.durable)} units, expected at least "
                 f"{covered}")
    env.log.info("cycle %d: FLUSH answered with all %d units programmed", env.cycle, covered)
    return flush


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def flush_descriptors_held(dut):
    """Flush while descriptor backpressure holds host placement, then reset."""
    env = CflEnv(dut, test_seed("flush_descriptors_held"), max_cycles=MAX_CYCLES,
                 stall_cycles=HOLD_CYCLES * 4)
    await env.start()
    await env.run(HOP_FLUSH)

    env.hold_fdesc = True

    def release():
        env.hold_fdesc = False

    flush = await held_flush(env, release)

    # Reset under traffic once the flushed units are in flash
    await env.submit(HOP_WRITE, 10, 8)
    await env.submit(HOP_READ, 10, 8)
    await wait_cycles(20)

    # Judge the flash as the reset starts, because the formatted block may
    # erase the old superblocks ahead as soon as the reset has ended
    lost = [signature for signature in flush.expectation.durable
            if not env.nand.is_durable(signature)]
    reset_cycle = env.cycle
    await env.reset()
    if lost:
        env.fail(f"{len(lost)} flushed units not in flash at the reset of cycle {reset_cycle}, "
                 f"first {describe(lost[0])}, flash history {env.nand.history_of(lost[0])}")
    await env.run(HOP_READ, 0, 64)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def flush_programs_stalled(dut):
    """Flush while the flash side holds every program before data taken."""
    env = CflEnv(dut, test_seed("flush_programs_stalled"), max_cycles=MAX_CYCLES,
                 stall_cycles=HOLD_CYCLES * 4)
    await env.start()
    await env.run(HOP_FLUSH)
    env.nand.stall_programs = True

    def release():
        env.nand.stall_programs = False

    await held_flush(env, release)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def flush_racing_writes(dut):
    """Flushes among writes in flight, with backpressure; acknowledged writes are durable."""
    env = CflEnv(dut, test_seed("flush_racing_writes"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.5))
    await env.start()

    # A flush with nothing written completes at once
    empty = await env.run(HOP_FLUSH)
    if empty.answered - empty.accepted > 200:
        env.fail(f"empty FLUSH took {empty.answered - empty.accepted} cycles")
    await random_traffic(env, 250, Mix(write=6, read=2, unmap=1, flush=1.5), write_budget=6_000)
    await env.finish()
