"""Program failures with GC running."""

import cocotb

from model.encodings import FOP_PROGRAM, POOL_HOST
from model.nand_model import Timing
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import (GcObserver, gc_traffic, program_has, relocation_program, spread_lbas,
                           summary_program)
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
USED_AT_START = 8
PER_SEGMENT = 48
ARM_UNITS = 500
ARM_LIMIT = 6_000
RUNNING_SCALE = 1 / 2000


def host_program(op):
    return program_has(op, pool=POOL_HOST)


async def failure_during_gc(env, predicate, label, before=5_000, after=ARM_LIMIT, timing=None):
    """Run GC traffic, arm one program failure, and run on until GC has walked its superblock.

    timing, if given, holds from the arming until shortly after the failure.
    """
    await env.configure(**early_gc(env.geometry, USED_AT_START))
    observer = GcObserver(env)
    lbas = spread_lbas(env, PER_SEGMENT)
    await gc_traffic(env, lbas, before)
    left = env.nand.fail_program_when(predicate)
    if timing is not None:
        env.nand.timing = timing
        env.log.info("flash times scaled by %g", timing.scale)
    env.log.info("cycle %d: next %s fails", env.cycle, label)
    written = 0
    while left[0] and written < after:
        written += await gc_traffic(env, lbas, ARM_UNITS, report_every=0)
    if left[0]:
        env.fail(f"no {label} was issued to fail in {written} units written")
    if timing is not None:
        await gc_traffic(env, lbas, ARM_UNITS, report_every=0)
        env.nand.timing = Timing()
        env.log.info("cycle %d: flash back at zero latency", env.cycle)
    failed = sorted(env.nand.failed_program_sbs)
    env.log.info("cycle %d: superblock %s failed a %s", env.cycle, failed, label)

    # Give GC time to walk the retired superblock before the final checks
    for _ in range(200):
        free, retired = await env.read_pool()
        if retired == len(failed):
            break
        await gc_traffic(env, lbas, 500, report_every=0)
    if retired != len(failed):
        env.fail(f"superblocks {failed} failed a program but POOL shows {retired} retired")
    unwalked = [sb for sb in failed if sb not in observer.walked]
    if unwalked:
        env.fail(f"superblocks {unwalked} retired without a GC read of their units")
    return failed


def later_group_running(env):
    """A predicate for a failing host program while a later die group of its superblock runs.

    The later group must be host data on another die, already started, so that it
    finishes without failure after the failure has been reported.
    """
    nand = env.nand
    dies = env.geometry.dies
    found = []

    def predicate(op):
        if not host_program(op):
            return False
        first = op.beats[0]
        group = first.page * dies + op.die
        for other in nand.in_flight.values():
            head = other.beats[0]
            if other is op or other.op != FOP_PROGRAM or other.epoch != nand.epoch or \
                    other.started is None or other.finished or other.die == op.die:
                continue
            if head.sb == first.sb and head.page * dies + other.die > group and \
                    host_program(other):
                found.append(other)
                return True
        return False
    return predicate, found


async def program_fail_case(dut, name, case):
    """One program failure while GC runs, chosen by case."""
    readiness = 0.4 if case == "host" else 0.6
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(readiness), stall_cycles=60_000)
    await env.start()
    try:
        if case == "relocation":
            await failure_during_gc(env, lambda op: relocation_program(op) and op.die == 1,
                                    "relocation program on die 1")
        elif case == "summary":
            await failure_during_gc(env, summary_program, "summary program")
        elif case == "host":
            await failure_during_gc(env, lambda op: host_program(op) and op.beats[0].page > 2,
                                    "host program")
        else:
            await later_group_case(env)
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


async def later_group_case(env):
    """Fail a host program while the next die group of its superblock programs on the other die."""
    predicate, found = later_group_running(env)

    # Scale flash times so that die groups of one page overlap on the two dies, yet the
    # programs queued behind a failure still leave within the flash model's drain allowance
    await failure_during_gc(env, predicate, "host program with a later die group running",
                            timing=Timing(RUNNING_SCALE))
    later = found[0]
    head = later.beats[0]
    env.log.info("die group of die %d page %d in superblock %d ran across the failure and "
                 "finished with fail %d", later.die, head.page, head.sb, later.fail)
    if not later.finished or later.fail:
        env.fail(f"{later.name()} did not finish cleanly")
    watch = env.placement_watch
    slots = {beat.slots[unit].index for beat in later.beats for unit in range(4)
             if beat.slots[unit].pool == POOL_HOST}
    done = {index for _, index in watch.done}
    if not slots <= done:
        env.fail(f"host slots {sorted(slots - done)} of {later.name()} never reported done")
    env.log.info("%d host slots refilled after their programs were done, none placed again",
                 watch.refilled)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_program_fail_mid_stripe(dut):
    """A relocation program on the second die of a page fails while GC copies units."""
    await program_fail_case(dut, "gc_program_fail_mid_stripe", "relocation")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_summary_program_fail(dut):
    """The die group that carries a superblock's summary fails its program."""
    await program_fail_case(dut, "gc_summary_program_fail", "summary")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_host_program_fail_with_misses(dut):
    """Host programs fail while their CASes wait behind map misses in every segment."""
    await program_fail_case(dut, "gc_host_program_fail_with_misses", "host")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_program_fail_later_group_running(dut):
    """A program failure re-places units whose programs are still running."""
    await program_fail_case(dut, "gc_program_fail_later_group_running", "later")
