"""Reset while GC copies units."""

import cocotb
from cocotb.triggers import Event, First

from model.encodings import FCK_DONE, FOP_READ, FOP_SLOT_READ, HOP_WRITE, POOL_META
from tb.env import Backpressure
from tb.gc_cases import early_gc, gc_env
from tb.gc_traffic import gc_traffic, relocation_program, spread_lbas, wait_cycles
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_500_000
USED_AT_START = 8
PER_SEGMENT = 48
RELOCATED_AT_RESET = 200
WRITES_AFTER_RESET = 6_000
IDLE_HOLD = 2_000
RELEASE_AFTER = 200
TRAFFIC_LIMIT = 40_000


def metadata_read(op):
    if op.op == FOP_SLOT_READ:
        return True
    return op.op == FOP_READ and any(beat.slots[unit].pool == POOL_META for beat in op.beats
                                     for unit in range(4) if beat.unit_mask >> unit & 1)


def pending_metadata(env):
    """Map page, slot or summary reads whose page has not started on the metadata in stream."""
    nand = env.nand
    streaming = nand.outbox[0][3] if nand.outbox and env.min_sent else None
    found = []
    for op in nand.in_flight.values():
        if op.epoch != nand.epoch or not metadata_read(op) or op is streaming:
            continue
        if not op.finished or any(item[0] == "min" and item[3] is op for item in nand.outbox):
            found.append(op)
    return found


def running_relocations(env):
    """Relocation programs outstanding whose DONE is not on the completion port already."""
    driving = env.fcomp_driving
    return [op for op in env.nand.in_flight.values()
            if op.epoch == env.nand.epoch and relocation_program(op) and
            not (driving is not None and driving.id == op.id and driving.kind == FCK_DONE)]


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def gc_reset(dut):
    """Reset with a relocation program and a metadata read outstanding, then GC from scratch."""
    env = gc_env(dut, test_seed("gc_reset"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6), stall_cycles=60_000)
    await env.start()
    try:
        settings = early_gc(env.geometry, USED_AT_START)
        await env.configure(**settings)
        lbas = spread_lbas(env, PER_SEGMENT)

        # Freeze the flash side once relocations have begun, at a descriptor taken while a
        # relocation program and a metadata read are both outstanding
        frozen = Event()
        held = {}

        def on_descriptor(op):
            if frozen.is_set() or env.nand.counts["gc"] < RELOCATED_AT_RESET:
                return
            relocations = running_relocations(env)
            metadata = pending_metadata(env)
            if relocations and metadata:
                env.nand.paused = True
                held["relocations"] = relocations
                held["metadata"] = metadata
                frozen.set()
        env.nand.on_descriptor.append(on_descriptor)
        traffic = cocotb.start_soon(gc_traffic(env, lbas, TRAFFIC_LIMIT))
        await First(frozen.wait(), traffic.complete)
        env.nand.on_descriptor.remove(on_descriptor)
        if not frozen.is_set():
            env.fail(f"no descriptor was taken with a relocation program and a metadata read "
                     f"outstanding in {TRAFFIC_LIMIT} units written")
        await wait_cycles(env.rng.randint(0, 3))

        # The frozen flash side cannot finish them, so both must still be outstanding
        relocations = [op for op in held["relocations"] if op in running_relocations(env)]
        metadata = [op for op in held["metadata"] if op in pending_metadata(env)]
        if not relocations or not metadata:
            env.fail(f"at the reset {len(relocations)} relocation programs and {len(metadata)} "
                     f"metadata reads are outstanding, expected at least one of each")
        env.log.info("cycle %d: reset with %d commands in flight, %d flash operations "
                     "outstanding (%s and %s), %d units relocated", env.cycle,
                     len(env.in_flight), env.nand.outstanding(), relocations[0].name(),
                     metadata[0].name(), env.nand.counts["gc"])
        touched = sorted(env.model.data)
        traffic.cancel()

        # Let the flash side go on during the sweep, so that what it sends reaches the block
        # after the sweep, while i_flash_idle is still held low
        async def release():
            await wait_cycles(RELEASE_AFTER)
            env.nand.paused = False
        cocotb.start_soon(release())
        first = await env.reset(hold_idle=IDLE_HOLD, first=(HOP_WRITE, lbas[0], 1))
        if first.accepted != env.intake_cycle:
            env.fail("the command offered through reset was not taken in the first ready cycle")
        for _ in range(IDLE_HOLD // 10 + 100):
            if env.flash_live:
                break
            await wait_cycles(10)
        if not env.flash_live:
            env.fail("flash never seen idle after the reset")

        # Every completion and metadata beat from before the reset was taken and dropped
        left = [op.name() for op in relocations + metadata if op.id in env.nand.in_flight and
                env.nand.in_flight[op.id] is op]
        env.log.info("cycle %d: flash live after %d stale completion beats and %d stale "
                     "metadata beats, the first of each taken at cycles %s, intake open at "
                     "cycle %d", env.cycle, env.stale_beats["completion"],
                     env.stale_beats["metadata"], env.first_stale, env.intake_cycle)
        if left:
            env.fail(f"{left} from before the reset still outstanding once the flash is live")
        if not env.stale_beats["completion"] or not env.stale_beats["metadata"]:
            env.fail(f"{env.stale_beats['completion']} completion beats and "
                     f"{env.stale_beats['metadata']} metadata beats dropped as stale, expected "
                     f"the held relocation program's DONE and a page")
        # Check the first beat's cycle last, so that a port opened early does not hide
        # what follows
        first_stale = min(env.first_stale.values())
        release = env.reset_release_cycle

        # The map is formatted, registers are back at reset values, and GC starts over
        await env.verify_all(touched)
        await env.configure(**settings)
        await gc_traffic(env, lbas, WRITES_AFTER_RESET)
        if env.nand.counts["summary_reads"] == 0:
            env.fail("GC never ran after the reset")
        await env.finish()
        await env.check_superblock_counts()
        if first_stale <= release:
            env.fail(f"the first beat from before the reset was taken at cycle {first_stale}, "
                     f"before the reset was released at cycle {release}")
    except Exception:
        await env.diagnose()
        raise
