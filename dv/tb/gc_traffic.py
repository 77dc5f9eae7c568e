"""Traffic and observers for the garbage collection tests."""

from collections import deque

import cocotb
from cocotb.triggers import Timer

from model.cfl_model import REG_STATUS
from model.encodings import (FOP_ERASE, FOP_PROGRAM, FOP_READ, HOP_FLUSH, HOP_READ, HOP_UNMAP,
                             HOP_WRITE, OOB_DATA, OOB_PAD, OOB_SUMMARY, POOL_GC, POOL_HOST,
                             POOL_META)

from .env import CLOCK_PERIOD_PS

STATUS_GC = 1 << 3


async def wait_cycles(cycles):
    """Wait whole clock cycles, where zero means no wait at all."""
    if cycles > 0:
        await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


def spread_lbas(env, per_segment, rng=None):
    """A working set with per_segment LBAs in every map segment, so GC touches them all."""
    rng = rng or env.rng
    seg = env.geometry.seg_entries
    lbas = []
    for segment in range(env.geometry.segments):
        start = rng.randrange(seg - per_segment + 1)
        lbas.extend(range(segment * seg + start, segment * seg + start + per_segment))
    return lbas


def runs_of(lbas, start, length):
    """Up to length consecutive members of a sorted working set from index start."""
    first = lbas[start]
    count = 1
    while count < length and start + count < len(lbas) and lbas[start + count] == first + count:
        count += 1
    return first, count


async def gc_traffic(env, lbas, write_units, read_share=0.3, unmap_share=0.03,
                     flush_share=0.01, max_length=8, report_every=2_000, tags=32):
    """Random commands over a working set until write_units units have been written.

    With tags below 32 the traffic leaves the other tags to a concurrent task.
    """
    rng = env.rng
    ordered = sorted(lbas)
    written = 0
    issued = deque()
    next_report = report_every
    while written < write_units:
        while len(env.in_flight) + len(env.queue) >= tags:
            await wait_cycles(2)
            env.check()
        point = rng.random()
        index = rng.randrange(len(ordered))
        lba, length = runs_of(ordered, index, rng.randint(1, max_length))
        if point < flush_share:
            command = await env.submit(HOP_FLUSH)
        elif point < flush_share + unmap_share:
            command = await env.submit(HOP_UNMAP, lba, length)
        elif point < flush_share + unmap_share + read_share:
            command = await env.submit(HOP_READ, lba, length)
        else:
            command = await env.submit(HOP_WRITE, lba, length)
            written += length
        issued.append(command)
        while len(issued) > 64 and issued[0].done.is_set():
            issued.popleft()
        if report_every and written >= next_report:
            next_report += report_every
            counts = env.nand.counts
            env.log.info("cycle %d: %d of %d units written, %d relocated, %d summary reads, "
                         "%d map pages programmed, %d erases", env.cycle, written, write_units,
                         counts["gc"], counts["summary_reads"], counts["map"], counts["erases"])
    for command in issued:
        await command.wait()
    env.check()
    return written


class PoolWatch:
    """Samples POOL over APB and fails if host placement stops while the pool holds more.

    The ports do not show why host placement waits. Pacing may hold it for as long as a
    victim takes, but every victim lets host units through, so the watch fails only if
    WRITEs are pending, no PROGRAM of host data is issued for limit cycles, and every
    POOL sample in that time showed more than reserve free superblocks.
    """

    def __init__(self, env, reserve, limit, period=1_000):
        self.env = env
        self.reserve = reserve
        self.limit = limit
        self.period = period
        self.samples = deque()
        self.low = None
        self.count = 0
        self.last_host_program = env.cycle
        self.longest_gap = 0
        self.running = True
        env.nand.on_descriptor.append(self._descriptor)
        self.task = cocotb.start_soon(self._run())

    def _descriptor(self, op):
        if program_has(op, pool=POOL_HOST):
            self.longest_gap = max(self.longest_gap, self.env.cycle - self.last_host_program)
            self.last_host_program = self.env.cycle

    async def _run(self):
        env = self.env
        while self.running:
            free, _ = await env.read_pool()
            self.count += 1
            self.samples.append((env.cycle, free))
            self.low = free if self.low is None else min(self.low, free)
            while len(self.samples) > 2 and self.samples[1][0] < env.cycle - 2 * self.limit:
                self.samples.popleft()
            self._check()
            await wait_cycles(self.period)

    def _check(self):
        env = self.env
        writes = [command for command in env.in_flight.values()
                  if command.cmd.op == HOP_WRITE and command.accepted is not None]
        if not writes:
            self.last_host_program = max(self.last_host_program, env.cycle - self.period)
            return
        since = max(self.last_host_program, min(command.accepted for command in writes))
        if env.cycle - since < self.limit:
            return
        pool = [free for cycle, free in self.samples if cycle >= since]
        if pool and min(pool) > self.reserve:
            env.fail(f"no host data programmed for {env.cycle - since} cycles with "
                     f"{len(writes)} WRITEs pending while the pool held {min(pool)} or more "
                     f"free superblocks, above the reserve of {self.reserve}")

    def stop(self):
        self.running = False


class GcObserver:
    """Follows GC at the flash ports: summary reads, GC reads, host reads and erases.

    A superblock counts as a victim from its first summary or GC read until the first
    erase of it that follows.
    """

    def __init__(self, env):
        self.env = env
        self.summary_read_sbs = []
        self.gc_read_units = 0
        self.victims = {}
        self.walked = set()
        self.erased = 0
        self.erased_after_reads = 0
        self.read_victims = set()
        self.host_reads_in_victim = 0
        self.last_host_read_done = {}
        self.closest_gap = None
        self.on_gc_read = []
        self.on_summary_read = []
        env.nand.on_descriptor.append(self._descriptor)
        env.nand.on_final.append(self._final)

    @staticmethod
    def _units(op):
        for beat in op.beats:
            for unit in range(4):
                if beat.unit_mask >> unit & 1:
                    yield beat, unit

    def _descriptor(self, op):
        env = self.env
        first = op.beats[0]
        if op.op == FOP_READ:
            pools = {beat.slots[unit].pool for beat, unit in self._units(op)}
            if pools == {POOL_META} and all(beat.slots[unit].index // 4 in (20, 21)
                                            for beat, unit in self._units(op)):
                self.summary_read_sbs.append(first.sb)
                self.victims.setdefault(first.sb, env.cycle)
                for callback in self.on_summary_read:
                    callback(first.sb)
            elif pools == {POOL_GC}:
                self.victims.setdefault(first.sb, env.cycle)
                self.walked.add(first.sb)
                self.read_victims.add(first.sb)
                lbas = []
                for beat, unit in self._units(op):
                    self.gc_read_units += 1
                    record = env.nand.unit_at(beat.die, beat.plane, beat.sb, beat.page, unit)
                    if record is not None and record.oob.kind == OOB_DATA:
                        lbas.append(record.oob.lba)
                for callback in self.on_gc_read:
                    callback(first.sb, lbas)
            elif pools == {POOL_HOST} and first.sb in self.victims:
                self.host_reads_in_victim += 1
        elif op.op == FOP_ERASE and first.sb in self.victims:
            del self.victims[first.sb]
            self.erased += 1
            if first.sb in self.read_victims:
                self.read_victims.discard(first.sb)
                self.erased_after_reads += 1
            done = self.last_host_read_done.pop(first.sb, None)
            if done is not None:
                gap = env.cycle - done
                self.closest_gap = gap if self.closest_gap is None else min(self.closest_gap,
                                                                            gap)

    def _final(self, op):
        if op.op != FOP_READ:
            return
        first = op.beats[0]
        if first.sb in self.victims and all(beat.slots[unit].pool == POOL_HOST
                                            for beat, unit in self._units(op)):
            self.last_host_read_done[first.sb] = self.env.cycle


def live_lbas_in(env, sb):
    """LBAs whose latest data sits in superblock sb, by the flash contents."""
    found = []
    for (die, plane, block_sb), block in env.nand.blocks.items():
        if block_sb != sb:
            continue
        for records in block.pages.values():
            if not isinstance(records, list):
                continue
            for record in records:
                if record.oob.kind == OOB_DATA and record.epoch == env.nand.epoch and \
                        env.model.data.get(record.oob.lba) == record.content:
                    found.append(record.oob.lba)
    return sorted(set(found))


def program_has(op, pool=None, oob_kind=None):
    """A PROGRAM with a unit from the given slot pool or with the given OOB kind."""
    if op.op != FOP_PROGRAM:
        return False
    for beat in op.beats:
        for unit in range(4):
            if pool is not None and beat.slots[unit].pool == pool:
                return True
            if oob_kind is not None and beat.oobs[unit].kind == oob_kind:
                return True
    return False


def summary_program(op):
    return program_has(op, oob_kind=OOB_SUMMARY)


def relocation_program(op):
    return program_has(op, pool=POOL_GC)


class PacingWatch:
    """Fails if new host data is placed while the pool sits at the reserve with GC active.

    Host placement waits whenever GC has work and the pool is at or below GC_LOW, and
    GC_LOW lies above GC_RESERVE, so a full die group of host data issued after the pool
    has shown GC_RESERVE or fewer free superblocks, with GC active, in every sample for
    window cycles was placed against that rule. Die groups with pad units and units placed
    again after a failed program are not counted, because a pad completes a group placed
    earlier and a unit placed again is not held.
    """

    def __init__(self, env, reserve, window=3_000, period=100):
        self.env = env
        self.reserve = reserve
        self.window = window
        self.period = period
        self.samples = deque()
        self.failed_units = set()
        self.held_programs = 0
        self.running = True
        env.nand.on_descriptor.append(self._descriptor)
        env.nand.on_final.append(self._final)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            status = await env.read_register(REG_STATUS)
            free, _ = await env.read_pool()
            self.samples.append((env.cycle, free <= self.reserve and bool(status & STATUS_GC)))
            while len(self.samples) > 2 and self.samples[1][0] < env.cycle - 2 * self.window:
                self.samples.popleft()
            await wait_cycles(self.period)

    @staticmethod
    def _host_units(op):
        return [(beat.slots[unit].index, beat.oobs[unit].lba) for beat in op.beats
                for unit in range(4) if beat.slots[unit].pool == POOL_HOST and
                beat.oobs[unit].kind == OOB_DATA]

    def _final(self, op):
        if op.op == FOP_PROGRAM and op.fail:
            self.failed_units.update(self._host_units(op))

    def _descriptor(self, op):
        env = self.env
        if op.op != FOP_PROGRAM or op.epoch != env.nand.epoch or not self.running:
            return
        if any(oob.kind == OOB_PAD for beat in op.beats for oob in beat.oobs):
            return
        units = [unit for unit in self._host_units(op) if unit not in self.failed_units]
        if not units:
            return
        since = op.issued - self.window
        recent = [held for cycle, held in self.samples if cycle >= since]
        covered = self.samples and self.samples[0][0] <= since
        if covered and recent and all(recent):
            self.held_programs += 1
            env.fail(f"{op.name()} of superblock {op.beats[0].sb} issued at cycle {op.issued} "
                     f"carries {len(units)} new host units, while for {self.window} cycles "
                     f"before it GC was active and the pool held {self.reserve} or fewer free "
                     f"superblocks")

    def stop(self):
        self.running = False
