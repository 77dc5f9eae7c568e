"""Victims retired with a unit their walk could not read."""

import cocotb

from model.cfl_model import COUNTER_INDEX
from model.encodings import (FOP_PROGRAM, FOP_READ, HOP_FLUSH, HOP_READ, HOP_WRITE, OOB_DATA,
                             POOL_GC, POOL_HOST, POOL_META, ST_OK, STATUS_NAMES)
from model.nand_model import SUMMARY_READ_SLOTS
from tb.env import Backpressure
from tb.gc_cases import gc_env
from tb.gc_traffic import GcObserver, live_lbas_in
from tb.program_fails import FailedProgram, wait_retired
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 400_000
VICTIM = 0
UNREADABLE_LBA = 5
SUMMARY_CASE_LIVE = 20
SUMMARY_CASE_REWRITE = 100
RETIRE_CASE_LBAS = 200
LATE_WRITE_LBA = 1000
LATE_WRITE_UNITS = 64


def location_of(env, lba):
    """(die, plane, sb, page, unit) of the one flash unit that holds the LBA's latest data."""
    places = env.nand.locate(env.model.data[lba])
    if len(places) != 1:
        env.fail(f"LBA {lba} is held by {len(places)} flash units, expected one")
    return places[0]


def fail_gc_read_of(env, place):
    """Fail the unit at place in the first GC read that covers it, and only there."""
    def predicate(op, beat, unit):
        return op.op == FOP_READ and beat.slots[unit].pool == POOL_GC and \
            (beat.die, beat.plane, beat.sb, beat.page, unit) == place
    return env.nand.fail_read_when(predicate)


async def read_locations(env, lbas):
    """Read the LBAs back and return the flash unit that each one was read from."""
    slot_lbas = {}
    located = {}

    def record(op):
        if op.op != FOP_READ:
            return
        for beat in op.beats:
            for unit in range(4):
                slot = beat.slots[unit]
                if beat.unit_mask >> unit & 1 and slot.pool == POOL_HOST and \
                        slot.index in slot_lbas:
                    located[slot_lbas[slot.index]] = (beat.die, beat.plane, beat.sb, beat.page,
                                                      unit)

    env.nand.on_descriptor.append(record)
    try:
        pending = []
        for lba in lbas:
            command = await env.submit(HOP_READ, lba, 1, note="location")
            slot_lbas[command.cmd.slot] = lba
            pending.append(command)
        for command in pending:
            await command.wait()
            if command.status != ST_OK:
                env.fail(f"{command} answered {STATUS_NAMES[command.status]}")
    finally:
        env.nand.on_descriptor.remove(record)
    return located


def kept_units(env, sb):
    """Records of the data units that programs of the superblock left readable."""
    for (_, _, block_sb), block in env.nand.blocks.items():
        if block_sb != sb:
            continue
        for records in block.pages.values():
            if isinstance(records, list):
                yield from (record for record in records if record.oob.kind == OOB_DATA)


async def check_release(env, observer, lbas, place, rules):
    """Superblock 0 is walked, retired with only the unreadable unit still mapped into it."""
    await wait_retired(env, 1)
    if VICTIM not in observer.walked:
        env.fail(f"superblock {VICTIM} retired without a GC read of its units")
    unused = [name for name, left in rules.items() if left[0]]
    if unused:
        env.fail(f"no read to fail for: {', '.join(unused)}")

    # Expect one victim, retired and never erased
    victims = await env.read_counter(COUNTER_INDEX["GC_VICTIMS"])
    retired = await env.read_counter(COUNTER_INDEX["RETIRED"])
    erases_of_victim = [entry for entry in env.nand.history_of(env.model.data[UNREADABLE_LBA])
                        if entry[1] == "erased"]
    env.log.info("cycle %d: GC_VICTIMS %d, RETIRED %d, %d relocations programmed", env.cycle,
                 victims, retired, len(env.nand.relocations))
    if (victims, retired) != (1, 1):
        env.fail(f"GC_VICTIMS {victims} and RETIRED {retired}, expected 1 and 1")
    if erases_of_victim:
        env.fail(f"retired superblock {VICTIM} was erased: {erases_of_victim}")

    # Check that every other live unit is relocated once and the unreadable one never
    moved = sorted(content[1] for content, _, _ in env.nand.relocations)
    expected = sorted(lba for lba in lbas if lba != UNREADABLE_LBA)
    if moved != expected:
        env.fail(f"relocated LBAs {moved}, expected {expected}")

    # Read the unreadable LBA back from its unit and every other one from its copy
    located = await read_locations(env, lbas)
    if located.get(UNREADABLE_LBA) != place:
        env.fail(f"LBA {UNREADABLE_LBA} read from {located.get(UNREADABLE_LBA)}, expected its "
                 f"unit {place} in the retired superblock")
    stayed = [lba for lba, where in located.items() if where[2] == VICTIM and
              lba != UNREADABLE_LBA]
    if stayed or len(located) != len(lbas):
        env.fail(f"{len(located)} of {len(lbas)} LBAs read from flash, LBAs {stayed} still "
                 f"read from superblock {VICTIM}")
    env.log.info("LBA %d read back from %s, %d other LBAs from their copies", UNREADABLE_LBA,
                 place, len(located) - 1)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_unreadable_summary_walk(dut):
    """A greedy victim walked by OOB after its summary read fails is retired with a unit left."""
    env = gc_env(dut, test_seed("gc_unreadable_summary_walk"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6))
    await env.start()
    try:
        # Fill superblock 0, then rewrite all but its first 20 LBAs elsewhere
        data_units = env.geometry.data_units_per_sb
        await env.submit(HOP_WRITE, 0, 256)
        await env.submit(HOP_WRITE, 256, data_units - 256)
        for lba in range(SUMMARY_CASE_LIVE, data_units, SUMMARY_CASE_REWRITE):
            await env.submit(HOP_WRITE, lba, min(SUMMARY_CASE_REWRITE, data_units - lba))
        await env.drain()
        await env.run(HOP_FLUSH)
        live = live_lbas_in(env, VICTIM)
        if live != list(range(SUMMARY_CASE_LIVE)):
            env.fail(f"superblock {VICTIM} holds live LBAs {live}, expected 0 to "
                     f"{SUMMARY_CASE_LIVE - 1}")
        place = location_of(env, UNREADABLE_LBA)
        env.log.info("cycle %d: superblock %d full with LBAs 0 to %d live, LBA %d at %s",
                     env.cycle, VICTIM, SUMMARY_CASE_LIVE - 1, UNREADABLE_LBA, place)

        # Fail the summary read of superblock 0 and, in its walk by OOB, the unit of LBA 5
        def summary_read(op, beat, unit):
            slot = beat.slots[unit]
            return op.op == FOP_READ and beat.sb == VICTIM and slot.pool == POOL_META and \
                slot.index // 4 in SUMMARY_READ_SLOTS
        rules = {"summary read": env.nand.fail_read_when(summary_read),
                 f"GC read of LBA {UNREADABLE_LBA}": fail_gc_read_of(env, place)}
        observer = GcObserver(env)

        # Start GC just above the pool level, so that superblock 0 is the only candidate
        free, _ = await env.read_pool()
        await env.configure(gc_start=free + 1, gc_stop=free + 2)
        await check_release(env, observer, live, place, rules)
        if observer.summary_read_sbs != [VICTIM]:
            env.fail(f"summary reads of superblocks {observer.summary_read_sbs}, expected one "
                     f"of superblock {VICTIM}")

        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_unreadable_retirement_walk(dut):
    """A superblock marked for retirement keeps a unit that its walk could not read."""
    env = gc_env(dut, test_seed("gc_unreadable_retirement_walk"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6))
    await env.start()
    try:
        await env.run(HOP_WRITE, 0, RETIRE_CASE_LBAS)
        await env.run(HOP_FLUSH)
        place = location_of(env, UNREADABLE_LBA)
        env.log.info("cycle %d: LBAs 0 to %d written and flushed, LBA %d at %s", env.cycle,
                     RETIRE_CASE_LBAS - 1, UNREADABLE_LBA, place)

        # Fail the program of superblock 0 that carries the next WRITE
        late = range(LATE_WRITE_LBA, LATE_WRITE_LBA + LATE_WRITE_UNITS)

        def late_program(op):
            return op.op == FOP_PROGRAM and op.beats[0].sb == VICTIM and any(
                oob.kind == OOB_DATA and oob.lba in late for beat in op.beats
                for oob in beat.oobs)
        failed = FailedProgram(env, late_program, f"PROGRAM of LBAs from {LATE_WRITE_LBA}")
        rules = {f"GC read of LBA {UNREADABLE_LBA}": fail_gc_read_of(env, place)}
        observer = GcObserver(env)
        await env.run(HOP_WRITE, LATE_WRITE_LBA, LATE_WRITE_UNITS)
        await env.run(HOP_FLUSH)
        if failed.sb != VICTIM:
            env.fail(f"no program of superblock {VICTIM} failed")

        # Expect the walk to move the units of die groups that completed as well
        lbas = list(range(RETIRE_CASE_LBAS)) + \
            [lba for lba in late if env.model.data[lba] in
             {record.content for record in kept_units(env, VICTIM)}]
        await check_release(env, observer, lbas, place, rules)

        await env.finish()
        await env.check_superblock_counts()
    except Exception:
        await env.diagnose()
        raise

