"""Collector cases aimed at faults that the other GC tests let through."""

import cocotb

from model.encodings import FOP_READ, OOB_DATA, POOL_GC, POOL_META, UNITS_PER_PAGE
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import GcObserver, gc_traffic, relocation_program, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
USED_AT_START = 8
PER_SEGMENT = 48
GC_SLOTS = 16
UNITS_PER_TEST_SB = 512
SUMMARY_WORDS = 1024
SUMMARY_READ_SLOTS = (20, 21)
QUIET_CYCLES = 2_000
STALL_LIMIT = 40_000
FAILED_GROUPS = 2
WARM_UNITS = 2_500
TRAFFIC_UNITS = 60_000
ATTEMPTS = 20


class GcSlotWatch:
    """Follows the GC slots at the flash ports.

    A slot is taken by the GC READ that names it and given back when a program that
    carries it reports its data taken. Each slot remembers the unit it was last read from,
    so that the units of a failed relocation program can be traced to their old PPAs.
    """

    def __init__(self, env):
        self.env = env
        self.busy = set()
        self.origin = {}
        self.reads = []
        self.last_read = env.cycle
        env.nand.on_descriptor.append(self._descriptor)
        taken = env.nand._program_taken

        def program_taken(op):
            taken(op)
            self._taken(op)
        env.nand._program_taken = program_taken

    def _descriptor(self, op):
        if op.op != FOP_READ:
            return
        units = [(beat, unit) for beat in op.beats for unit in range(UNITS_PER_PAGE)
                 if beat.unit_mask >> unit & 1]
        if not units or any(beat.slots[unit].pool != POOL_GC for beat, unit in units):
            return
        self.last_read = self.env.cycle
        for beat, unit in units:
            index = beat.slots[unit].index
            where = (beat.die, beat.plane, beat.sb, beat.page, unit)
            self.busy.add(index)
            self.origin[index] = where
            self.reads.append((self.env.cycle, where, len(self.busy)))

    def _taken(self, op):
        if op.epoch != self.env.nand.epoch:
            return
        for beat in op.beats:
            for unit in range(UNITS_PER_PAGE):
                if beat.slots[unit].pool == POOL_GC and beat.oobs[unit].kind == OOB_DATA:
                    self.busy.discard(beat.slots[unit].index)

    def sources(self, op):
        """Old PPA and LBA of every relocated unit that a program carries."""
        found = []
        for beat in op.beats:
            for unit in range(UNITS_PER_PAGE):
                if beat.slots[unit].pool == POOL_GC and beat.oobs[unit].kind == OOB_DATA:
                    found.append((self.origin[beat.slots[unit].index], beat.oobs[unit].lba))
        return found


class SummaryWatch:
    """Records every summary READ at the flash ports.

    With more than one summary group in a superblock, a victim reads one summary per
    group, so the testbench's bound on GC_VICTIMS, which takes one summary read for
    each victim, is replaced by one from the reads of first and last groups. Every
    victim reads its first group's summary and, once done, its last group's.
    """

    def __init__(self, env):
        self.env = env
        self.reads = []
        env.nand.on_descriptor.append(self._descriptor)
        if env.geometry.units_per_sb > SUMMARY_WORDS:
            expected_counters = env.expected_counters

            def expected(pool=None):
                counters = expected_counters(pool)
                counters["GC_VICTIMS"] = self.victim_bounds()
                return counters
            env.expected_counters = expected

    def _descriptor(self, op):
        where = summary_read_unit(op)
        if where is not None:
            self.reads.append((self.env.cycle, where))

    def offsets(self):
        geometry = self.env.geometry
        for cycle, (die, plane, sb, page, unit) in self.reads:
            yield geometry.offset(page, die, plane, unit)

    def victim_bounds(self):
        env = self.env
        offsets = list(self.offsets())
        walked = len(env.nand.failed_program_sbs)
        low = offsets.count(env.geometry.units_per_sb - 1) + walked
        high = offsets.count(SUMMARY_WORDS - 1) + walked
        env.log.info("GC_VICTIMS expected from %d to %d, by the summary reads of first and "
                     "last groups", low, max(low, high))
        return low, max(low, high)


def queued_relocations(env):
    """Relocation programs issued to the flash side and not yet started, oldest first."""
    found = []
    for queue in env.nand.die_queues:
        found.extend(op for op in queue if relocation_program(op) and op.started is None)
    return sorted(found, key=lambda op: op.issued)


async def reread_into_last_slots(dut, name):
    """Two relocation die groups of one superblock fail together.

    Relocation programs are held back from a GC read on until GC stops reading, and until
    two relocation programs of one superblock wait for the flash side. Both then fail, and
    their DONEs come together once both have finished, so more units must be read again
    from their old PPAs than half the GC slots. GC reads the victim into the slots that
    the failed programs gave back meanwhile, so the last units read again take the last
    free slot. The retirement walk of the superblock is left to the program failure
    cases.
    """
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        await env.configure(**early_gc(env.geometry, USED_AT_START))
        observer = GcObserver(env)
        watch = GcSlotWatch(env)
        SummaryWatch(env)

        # Keep about as many superblocks of live data as the test geometry does, so
        # that victims hold more live units than GC slots
        lbas = spread_lbas(env, PER_SEGMENT * env.geometry.units_per_sb // UNITS_PER_TEST_SB)

        # Hold relocation programs from a GC read on until GC stops reading. If GC
        # stops with slots to spare, the programs are let go and the hold starts again
        # at the next GC read. Host and map programs are not held, because a die
        # runs its operations in order and takes at most two at a time, so held ones
        # would keep the second relocation program from being issued.
        hold = {"armed": False, "since": None}

        def on_gc_read(sb, read_lbas):
            if hold["armed"] and hold["since"] is None:
                env.nand.stall_program_when = relocation_program
                hold["since"] = env.cycle
        observer.on_gc_read.append(on_gc_read)
        written = await gc_traffic(env, lbas, WARM_UNITS)
        traffic = cocotb.start_soon(gc_traffic(env, lbas, TRAFFIC_UNITS, report_every=0,
                                               tags=16))
        queued = []
        for attempt in range(ATTEMPTS):
            hold["since"] = None
            hold["armed"] = True
            while hold["since"] is None:
                if traffic.done():
                    env.fail(f"no GC read after {written} units written")
                await wait_cycles(100)
            watch.last_read = env.cycle
            while env.cycle - watch.last_read < QUIET_CYCLES and \
                    env.cycle - hold["since"] < STALL_LIMIT:
                await wait_cycles(100)
            queued = queued_relocations(env)
            by_sb = {}
            for op in queued:
                by_sb.setdefault(op.beats[0].sb, []).append(op)
            in_target = max(by_sb.values(), key=len, default=[])
            env.log.info("cycle %d: relocation programs held for %d cycles from a GC read, "
                         "%d of %d GC slots taken by the flash-side count, %d relocation "
                         "programs waiting, %d of them in one superblock", env.cycle,
                         env.cycle - hold["since"], len(watch.busy), GC_SLOTS, len(queued),
                         len(in_target))
            if len(in_target) >= FAILED_GROUPS:
                break
            hold["armed"] = False
            env.nand.stall_program_when = None
        else:
            env.fail(f"never {FAILED_GROUPS} relocation programs of one superblock waiting in "
                     f"{ATTEMPTS} holds")
        target = in_target[0].beats[0].sb

        # Fail the waiting relocation programs of one superblock and let them go
        failed_ops = []

        def fails(op):
            if relocation_program(op) and op.beats[0].sb == target:
                failed_ops.append(op)
                return True
            return False
        left = env.nand.fail_program_when(fails, count=len(in_target))
        env.nand.stall_program_when = None
        failed_at = env.cycle
        while left[0] and env.cycle - failed_at < STALL_LIMIT:
            await wait_cycles(100)
        if left[0]:
            env.fail(f"{left[0]} of the {len(in_target)} relocation programs of superblock "
                     f"{target} never finished")
        sources = [source for op in failed_ops for source in watch.sources(op)]
        expected = {where: lba for where, lba in sources}
        env.log.info("cycle %d: %s of superblock %d failed with %d relocated units", env.cycle,
                     ", ".join(op.name() for op in failed_ops), target, len(expected))
        if len(expected) <= GC_SLOTS // 2:
            env.fail(f"the failed programs carried {len(expected)} relocated units, expected "
                     f"more than half of the {GC_SLOTS} GC slots")
        traffic.cancel()
        await env.drain()

        # Every unit of the failed programs is read again from its old PPA
        def missing():
            reread = {where for cycle, where, _ in watch.reads if cycle >= failed_at}
            return sorted(set(expected) - reread)
        for _ in range(200):
            if not missing():
                break
            await gc_traffic(env, lbas, 500, report_every=0)
        left_out = missing()
        if left_out:
            env.fail(f"{len(left_out)} units of the failed programs were never read again "
                     f"from their old PPAs, first (die, plane, sb, page, unit) {left_out[0]} "
                     f"of LBA {expected[left_out[0]]}")
        fullest = max((busy for cycle, where, busy in watch.reads
                       if cycle >= failed_at and where in expected), default=0)
        env.log.info("cycle %d: %d units read again, the fullest such read left %d of %d GC "
                     "slots taken by the flash-side count", env.cycle, len(expected), fullest,
                     GC_SLOTS)
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


def summary_read_unit(op):
    """(die, plane, sb, page, unit) that a summary READ reads, or None for another READ."""
    if op.op != FOP_READ or len(op.beats) != 1:
        return None
    beat = op.beats[0]
    units = [unit for unit in range(UNITS_PER_PAGE) if beat.unit_mask >> unit & 1]
    if len(units) != 1:
        return None
    slot = beat.slots[units[0]]
    if slot.pool != POOL_META or slot.index // UNITS_PER_PAGE not in SUMMARY_READ_SLOTS:
        return None
    return beat.die, beat.plane, beat.sb, beat.page, units[0]


async def summary_fail_first_group(dut, name):
    """The summary read of a victim's first group fails and the next group is its last.

    The first group is walked by OOB instead. Its traversal turn must pass on to the
    bank that holds the last group, or the victim never finishes. A victim is released
    to the free pool unerased, so the case waits for GC to read another superblock.
    """
    env = gc_env(dut, test_seed(name), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    geometry = env.geometry
    groups = -(-geometry.units_per_sb // SUMMARY_WORDS)
    await env.start()
    try:
        if groups != 2:
            env.fail(f"the case needs two summary groups per superblock, the bench's "
                     f"geometry has {groups}")
        await env.configure(**early_gc(geometry, USED_AT_START))
        observer = GcObserver(env)
        watch = GcSlotWatch(env)
        lbas = spread_lbas(env, PER_SEGMENT)

        # Fail the first summary read of a first group, once
        first_summary = geometry.location(SUMMARY_WORDS - 1)
        failed = {}
        summaries = SummaryWatch(env)

        def on_descriptor(op):
            where = summary_read_unit(op)
            if failed or where is None:
                return
            die, plane, sb, page, unit = where
            if (page, die, plane, unit) == first_summary:
                env.nand.fail_read(*where)
                failed.update(where=where, sb=sb, cycle=env.cycle, op=op.id)
                env.log.info("cycle %d: summary read of group 0 of superblock %d fails",
                             env.cycle, sb)

        def on_final(op):
            if failed and op.id == failed["op"] and "done" not in failed:
                env.nand.fail_read_units.discard(failed["where"])
                failed["done"] = env.cycle
        env.nand.on_descriptor.append(on_descriptor)
        env.nand.on_final.append(on_final)

        written = 0
        while not failed.get("done"):
            if written > 20_000:
                env.fail(f"no summary read of a first group in {written} units written")
            written += await gc_traffic(env, lbas, 500, report_every=1_000)
        victim = failed["sb"]

        # Write on until GC reads another superblock, which it does only once the
        # victim has been released
        def moved_on():
            return any(cycle > failed["cycle"] and where[2] != victim
                       for cycle, where in summaries.reads) or \
                any(cycle > failed["cycle"] and where[2] != victim
                    for cycle, where, _ in watch.reads)
        for _ in range(200):
            if moved_on():
                break
            await gc_traffic(env, lbas, 500, report_every=0)
        if not moved_on():
            env.fail(f"GC never took a victim after {victim}, whose first summary read failed")
        env.log.info("cycle %d: GC took the next victim after %d", env.cycle, victim)

        # The first group is walked by whole plane pages, the last by its summary
        walked = {(where[0], where[1], where[3]) for cycle, where, _ in watch.reads
                  if cycle >= failed["cycle"] and where[2] == victim}
        group = {(die, plane, page)
                 for page, die, plane, unit in map(geometry.location, range(SUMMARY_WORDS))}
        missing = sorted(group - walked)
        if missing:
            env.fail(f"{len(missing)} plane pages of group 0 of victim {victim} were not read "
                     f"by the walk, first (die, plane, page) {missing[0]}")
        page, die, plane, unit = geometry.location(geometry.units_per_sb - 1)
        last = (die, plane, victim, page, unit)
        if not any(where == last for cycle, where in summaries.reads if cycle >= failed["cycle"]):
            env.fail(f"the summary of the last group of victim {victim} was never read")
        env.log.info("group 0 of victim %d walked in %d plane pages, the last group read by "
                     "its summary", victim, len(group))
        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_reread_last_slot(dut):
    """Units of failed relocation die groups are read again into the last free GC slots."""
    await reread_into_last_slots(dut, "gc_reread_last_slot")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_summary_fail_first_group(dut):
    """The summary of a victim's first group cannot be read and the next group is its last."""
    await summary_fail_first_group(dut, "gc_summary_fail_first_group")
