"""Program failures with GC running."""

import cocotb

from model.encodings import FOP_PROGRAM, OOB_DATA, POOL_HOST
from model.nand_model import Timing
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import (GcObserver, gc_traffic, program_has, relocation_program, spread_lbas,
                           summary_program, wait_cycles)
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
USED_AT_START = 8
PER_SEGMENT = 48
ARM_UNITS = 500
ARM_LIMIT = 6_000
RUNNING_SCALE = 1 / 2000
HELD_MAP_READ_CYCLES = 1_000
RETIRE_FAILS = 4
QUEUED_HOST_UNITS = 160
QUEUE_LIMIT = 6_000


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
        env.log.info("flash times scaled by %g, map page reads take %d cycles", timing.scale,
                     timing.map_read_cycles)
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


class HeldCommitWatch:
    """Picks a host program to fail while a map read holds a commit CAS of its superblock.

    The CAS of a host unit follows the DONE of its program. If a map read of the unit's
    segment was issued before that DONE and is still outstanding, the segment has an MSHR
    throughout, so the CAS waits behind the miss. The watch fails the first host program
    whose superblock has such a unit in a die group already done.
    """

    def __init__(self, env):
        self.env = env
        self.map_reads = {}
        self.done_groups = {}
        self.found = None
        env.nand.on_descriptor.append(self._descriptor)
        env.nand.on_final.append(self._final)

    def _descriptor(self, op):
        nand = self.env.nand
        if not op.map_read or op.epoch != nand.epoch:
            return
        beat = op.beats[0]
        unit = min(unit for unit in range(4) if beat.unit_mask >> unit & 1)
        record = nand.unit_at(beat.die, beat.plane, beat.sb, beat.page, unit)
        if record is not None:
            self.map_reads[op.id] = (op, record.oob.lba, self.env.cycle)

    def _final(self, op):
        env = self.env
        self.map_reads.pop(op.id, None)
        if not host_program(op) or op.fail or op.epoch != env.nand.epoch:
            return
        first = op.beats[0]
        segments = {beat.oobs[unit].lba // env.geometry.seg_entries for beat in op.beats
                    for unit in range(4) if beat.slots[unit].pool == POOL_HOST and
                    beat.oobs[unit].kind == OOB_DATA}
        group = first.page * env.geometry.dies + op.die
        self.done_groups.setdefault(first.sb, []).append((group, env.cycle, segments))

    def predicate(self, op):
        if self.found is not None or not host_program(op):
            return False
        sb = op.beats[0].sb
        for group, done, segments in self.done_groups.get(sb, []):
            for read, segment, issued in self.map_reads.values():
                if segment in segments and issued < done and not read.finished:
                    self.found = (sb, group, done, read, segment, issued)
                    return True
        return False

    def describe(self):
        sb, group, done, read, segment, issued = self.found
        return (f"superblock {sb}: die group {group} done at cycle {done} holds units of "
                f"segment {segment}, whose map read {read.name()} was issued at cycle {issued} "
                f"and was still running when the failing program finished")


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


class SuperblockFailures:
    """Fails every program of one host superblock from the first that finishes once armed.

    It follows the die groups of every superblock that got a PROGRAM descriptor, and the
    failed die groups of the chosen one in the order their failures were reported.
    """

    def __init__(self, env):
        self.env = env
        self.target = None
        self.issued = {}
        self.reported = []
        self.host_units = 0
        env.nand.on_descriptor.append(self._descriptor)
        env.nand.on_final.append(self._final)

    def group(self, beat):
        return beat.page * self.env.geometry.dies + beat.die

    def _descriptor(self, op):
        if op.op != FOP_PROGRAM or op.epoch != self.env.nand.epoch:
            return
        first = op.beats[0]
        self.issued.setdefault(first.sb, set()).add(self.group(first))
        self.host_units += sum(1 for beat in op.beats for unit in range(4)
                               if beat.slots[unit].pool == POOL_HOST and
                               beat.oobs[unit].kind == OOB_DATA)

    def _final(self, op):
        if op.op == FOP_PROGRAM and op.fail and op.beats[0].sb == self.target:
            self.reported.append(self.group(op.beats[0]))

    def predicate(self, op):
        if self.target is None:
            if not host_program(op):
                return False
            self.target = op.beats[0].sb
        return op.beats[0].sb == self.target

    def unlisted(self, beat):
        """A read of a failed die group that a retire report cannot list is allowed."""
        return beat.sb == self.target and self.group(beat) in self.reported[RETIRE_FAILS:]

    def end(self):
        """Die group index of the first die group of the target never issued."""
        issued = self.issued.get(self.target, set())
        group = 0
        while group in issued:
            group += 1
        return group


async def many_fails_case(env):
    """More die groups of one superblock fail than a retire report lists."""
    await env.configure(**early_gc(env.geometry, USED_AT_START))
    observer = GcObserver(env)
    failures = SuperblockFailures(env)
    lbas = spread_lbas(env, PER_SEGMENT)
    await gc_traffic(env, lbas, 5_000)

    # Hold every program while host die groups queue up behind the flash
    env.nand.stall_programs = True
    start = env.cycle
    traffic = cocotb.start_soon(gc_traffic(env, lbas, 2 * QUEUED_HOST_UNITS, read_share=0,
                                           unmap_share=0, flush_share=0, report_every=0))
    queued = 0
    while queued < QUEUED_HOST_UNITS and env.cycle - start < QUEUE_LIMIT:
        await wait_cycles(100)
        env.check()
        queued = env.model.counters["HOST_WRITE_UNITS"] - failures.host_units
    env.log.info("cycle %d: programs held for %d cycles, %d acknowledged host units in no "
                 "program, %d operations at the flash", env.cycle, env.cycle - start, queued,
                 env.nand.outstanding())

    # Fail every program of the superblock of the first host program to finish
    env.nand.fail_program_when(failures.predicate, count=env.geometry.pages * env.geometry.dies)
    env.nand.failed_read_allowed = failures.unlisted
    env.nand.stall_programs = False
    await traffic
    for _ in range(200):
        free, retired = await env.read_pool()
        if retired:
            break
        await gc_traffic(env, lbas, 500, report_every=0)
    sb = failures.target
    reported = failures.reported
    end = failures.end()
    read = sorted({failures.group(beat) for _, beat in env.nand.allowed_failed_reads})
    env.log.info("cycle %d: superblock %s failed die groups %s in this order, first never "
                 "issued die group %d, unlisted failed die groups read: %s, %d retired",
                 env.cycle, sb, reported, end, read, retired)
    if len(set(reported)) <= RETIRE_FAILS:
        env.fail(f"only {len(set(reported))} die groups of superblock {sb} failed, so the case "
                 f"does not exceed the {RETIRE_FAILS} that a retire report lists")
    if retired != 1:
        env.fail(f"superblock {sb} failed its programs but POOL shows {retired} retired")
    if sb not in observer.walked:
        env.fail(f"superblock {sb} retired without a GC read of its units")

    # The walk skips the listed die groups and reads every other one before the end
    if env.nand.failed_page_reads:
        env.fail(f"{len(env.nand.failed_page_reads)} reads of failed pages that a retire "
                 f"report lists, first {env.nand.failed_page_reads[0]}")
    unread = [group for group in reported[RETIRE_FAILS:] if group < end and group not in read]
    if unread:
        env.fail(f"the walk of superblock {sb} did not read failed die groups {unread}, which "
                 f"lie before the end and are not listed")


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
            # Slow map page reads, so that misses are pending when a host program fails
            watch = HeldCommitWatch(env)
            await failure_during_gc(env, watch.predicate,
                                    "host program with a commit CAS held behind a map read",
                                    timing=Timing(map_read_cycles=HELD_MAP_READ_CYCLES))
            env.log.info("failed with a commit CAS held: %s", watch.describe())
        elif case == "many":
            await many_fails_case(env)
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


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_retire_many_fails(dut):
    """A superblock with more failed die groups than a retire report lists is walked safely."""
    await program_fail_case(dut, "gc_retire_many_fails", "many")
