"""Reset while GC copies units."""

import cocotb
from cocotb.triggers import Event

from model.encodings import HOP_WRITE, POOL_GC
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import gc_traffic, relocation_program, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
USED_AT_START = 8
PER_SEGMENT = 48
RELOCATED_AT_RESET = 200
WRITES_AFTER_RESET = 6_000


def relocation_in_flight(env):
    return any(slot.pool == POOL_GC for op in env.nand.in_flight.values()
               for beat in op.beats for slot in beat.slots)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_reset(dut):
    """Reset with GC reads and relocation programs outstanding, then GC again from scratch."""
    env = gc_env(dut, test_seed("gc_reset"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        settings = early_gc(env.geometry, USED_AT_START)
        await env.configure(**settings)
        lbas = spread_lbas(env, PER_SEGMENT)

        # Run GC traffic until relocations have begun, then reset as a relocation program
        # goes out
        issued = Event()

        def on_descriptor(op):
            if env.nand.counts["gc"] >= RELOCATED_AT_RESET and relocation_program(op):
                issued.set()
        env.nand.on_descriptor.append(on_descriptor)
        traffic = cocotb.start_soon(gc_traffic(env, lbas, 40_000))
        await issued.wait()
        env.nand.on_descriptor.remove(on_descriptor)
        await wait_cycles(env.rng.randint(0, 3))
        if not relocation_in_flight(env):
            env.log.info("cycle %d: the relocation program finished before the reset",
                         env.cycle)
        env.log.info("cycle %d: reset with %d commands in flight, %d flash operations outstanding "
                     "and %d units relocated", env.cycle, len(env.in_flight),
                     env.nand.outstanding(), env.nand.counts["gc"])
        touched = sorted(env.model.data)
        traffic.cancel()
        first = await env.reset(hold_idle=400, first=(HOP_WRITE, lbas[0], 1))
        if first.accepted != env.intake_cycle:
            env.fail("the command offered through reset was not taken in the first ready cycle")

        # The map is formatted, registers are back at reset values, and GC starts over
        await env.verify_all(touched)
        await env.configure(**settings)
        await gc_traffic(env, lbas, WRITES_AFTER_RESET)
        if env.nand.counts["summary_reads"] == 0:
            env.fail("GC never ran after the reset")
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise
