"""Random-write throughput and write amplification against the model."""

import time

import cocotb

from model.cfl_model import COUNTERS, REG_GC_RESERVE, read_write_registers
from model.drive_model import (WRITE_TARGET_MODEL_UNSCALED, WRITE_TARGET_MODEL_WINDOW,
                               WRITE_TARGET_SCALE, WRITE_TARGET_SETTLE, WRITE_TARGET_WARMUP,
                               WRITE_TARGET_WINDOW, ModelStall, Settings, erase_factor_for,
                               format_result, predict_write_target, write_target_workload)
from model.encodings import HOP_WRITE
from model.nand_model import PROGRAM_CYCLES, TRANSFER_CYCLES_PER_PLANE, Timing
from tb.env import CflEnv
from tb.gc_traffic import wait_cycles
from tb.traffic import ReserveWatch, test_seed, timeout_ns

# The datasheet times are all multiplied by SCALE, so that the window fits a simulation,
# and the block erase time also by pages per block over 1,152. At this scale a program
# still takes longer than the metadata streams need for the map traffic of its units, so
# the window measures the flash and not the streams.
SCALE = WRITE_TARGET_SCALE
WARMUP = WRITE_TARGET_WARMUP
SETTLE = WRITE_TARGET_SETTLE
WINDOW = WRITE_TARGET_WINDOW
UNSCALED_WINDOW = 1_000
MAX_CYCLES = 24_000_000
THROUGHPUT_SHARE = 0.95
WA_TOLERANCE = 0.03
KINDS = ("host", "gc", "map", "summary", "pad")


def snapshot(env):
    counts = env.nand.counts
    return {"cycle": env.cycle, "programmed": {kind: counts[kind] for kind in KINDS},
            "die": env.nand.die_time()}


def window_figures(env, start, end):
    cycles = end["cycle"] - start["cycle"]
    programmed = {kind: end["programmed"][kind] - start["programmed"][kind] for kind in KINDS}
    host = programmed["host"]
    dies = env.geometry.dies
    split = {kind: (end["die"][kind] - start["die"][kind]) / (cycles * dies)
             for kind in end["die"]}
    split["idle"] = 1 - sum(split.values())
    return {"cycles": cycles, "host_units": host, "programmed": programmed,
            "wa": sum(programmed.values()) / host if host else float("inf"),
            "host_per_cycle": host / cycles, "die_split": split}


async def report_progress(env, written):
    counts = env.nand.counts
    victims, moved, cas_fails = [await env.read_counter(COUNTERS.index(name)) for name in
                                 ("GC_VICTIMS", "GC_RELOCATIONS", "GC_CAS_FAILS")]
    free, _ = await env.read_pool()
    env.log.info("cycle %d: %d units written in this part, %d relocated so far",
                 env.cycle, written, counts["gc"])
    env.log.info("cycle %d: totals: programmed host %d, gc %d, map %d, summary %d, pad %d; "
                 "map reads %d, slot reads %d, writebacks %d, summary reads %d, gc reads %d, "
                 "erases %d; write buffer %d; GC_VICTIMS %d, GC_RELOCATIONS %d, "
                 "GC_CAS_FAILS %d, POOL %d", env.cycle, counts["host"], counts["gc"],
                 counts["map"], counts["summary"], counts["pad"], counts["map_reads"],
                 counts["slot_reads"],
                 env.writeback_frames, counts["summary_reads"], counts["gc_reads"],
                 counts["erases"], env.model.counters["HOST_WRITE_UNITS"] - counts["host"],
                 victims, moved, cas_fails, free)


async def write_units(env, workload, units=None, phase=None, report_every=4_000):
    """Submit writes from the workload, keeping every tag busy, for units or a whole phase."""
    written = 0
    next_report = report_every
    while units is None or written < units:
        item = next(workload)
        if phase is not None and item[2] != phase:
            return written, item
        await env.submit(HOP_WRITE, item[0], item[1])
        written += item[1]
        if written >= next_report:
            next_report += report_every
            await report_progress(env, written)
    return written, None


async def measure(env, workload, timing, units, label):
    """Switch the flash timing on, let the queues fill, then measure a window of host units."""
    env.nand.timing = timing
    env.log.info("%s: flash times scaled by %g, erases by a further %.4f, from cycle %d",
                 label, timing.scale, timing.erase_factor, env.cycle)
    await write_units(env, workload, SETTLE)
    first_host = env.nand.counts["host"]
    start = snapshot(env)
    writer = cocotb.start_soon(write_units(env, workload, None, report_every=500))
    while env.nand.counts["host"] - first_host < units:
        await wait_cycles(1_000)
        env.check()
    end = snapshot(env)
    writer.cancel()
    await env.drain()
    measured = window_figures(env, start, end)
    bandwidth = env.geometry.dies * env.geometry.units_per_die_group / (
        timing.cycles(PROGRAM_CYCLES) + env.geometry.planes * timing.cycles(
            TRANSFER_CYCLES_PER_PLANE))
    measured["bandwidth"] = bandwidth
    return measured


def compare(env, label, measured, predicted):
    """Log the window against the model and return the targets it misses."""
    env.log.info("%s, measured:\n%s", label, format_result(measured))
    if predicted is None:
        return ["the model has no prediction"]
    bandwidth = measured["bandwidth"]
    target = THROUGHPUT_SHARE * bandwidth / predicted["wa"]
    share = measured["host_per_cycle"] / (bandwidth / predicted["wa"])
    error = measured["wa"] / predicted["wa"] - 1
    env.log.info("%s: host throughput %.4e units a cycle, %.1f%% of die program bandwidth "
                 "%.4e over the model's write amplification (target 95%%)", label,
                 measured["host_per_cycle"], 100 * share, bandwidth)
    env.log.info("%s: write amplification %.4f against the model's %.4f (%+.1f%%, target "
                 "within 3%%)", label, measured["wa"], predicted["wa"], 100 * error)
    env.log.info("%s: die time program %.1f%%, read %.1f%%, erase %.1f%%, idle %.1f%%", label,
                 *(100 * measured["die_split"][kind]
                   for kind in ("program", "read", "erase", "idle")))
    problems = []
    if measured["host_per_cycle"] < target:
        problems.append(f"host throughput {measured['host_per_cycle']:.4e} below {target:.4e} "
                        f"({100 * share:.1f}% of bandwidth / model WA)")
    if abs(error) > WA_TOLERANCE:
        problems.append(f"write amplification {measured['wa']:.4f} is {100 * error:+.1f}% off "
                        f"the model's {predicted['wa']:.4f}")
    return problems


def predict(env, seed, erase_factor, label):
    try:
        predicted = predict_write_target(seed=seed, steady_units=WRITE_TARGET_MODEL_WINDOW,
                                         warmup_units=WARMUP, settle_units=SETTLE,
                                         scale=SCALE, settings=Settings(),
                                         erase_factor=erase_factor,
                                         unscaled_units=WRITE_TARGET_MODEL_UNSCALED)
    except ModelStall as stall:
        env.log.error("model, %s: no steady state: %s", label, stall)
        return None
    env.log.info("model prediction, %s:\n%s", label, format_result(predicted))
    env.log.info("model prediction, unscaled tBERS, after that window:\n%s",
                 format_result(predicted["unscaled"]))
    return predicted


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def write_target(dut):
    """Two fills at zero latency, then uniform random 4 KiB writes with flash timing on."""
    seed = test_seed("write_target")
    started = time.time()
    env = CflEnv(dut, seed, max_cycles=MAX_CYCLES, stall_cycles=400_000)
    await env.start()
    geometry = env.geometry
    scaled = Timing(SCALE, erase_factor=erase_factor_for(geometry))
    unscaled = Timing(SCALE)
    reserve = read_write_registers(geometry.map_page_units)[REG_GC_RESERVE][0]
    watch = None
    try:
        problems = []
        predicted = predict(env, seed, scaled.erase_factor,
                            f"tBERS scaled by {geometry.pages}/1152")
        if predicted is None:
            problems.append("the model reaches no steady state")

        # Watch the reserve throughout, and judge it at the end so that a failure still
        # leaves the window figures
        watch = ReserveWatch(env, reserve, limit=20_000, stop_at_first=False)

        # Fills and warm-up at zero latency
        workload = write_target_workload(geometry, seed)
        _, carry = await write_units(env, workload, phase=0)
        await env.drain()
        env.log.info("cycle %d: sequential fill done", env.cycle)
        workload = _prepend(carry, workload)
        _, carry = await write_units(env, workload, phase=1)
        await env.drain()
        env.log.info("cycle %d: random fill done, %d relocated", env.cycle,
                     env.nand.counts["gc"])
        workload = _prepend(carry, workload)
        await write_units(env, workload, WARMUP)
        await env.drain()
        env.log.info("cycle %d: warm-up done, %d relocated", env.cycle, env.nand.counts["gc"])

        # Window with the erase time scaled to the test block, which the targets judge
        watch.limit = 8 * scaled.cycles(PROGRAM_CYCLES)
        measured = await measure(env, workload, scaled, WINDOW, "scaled tBERS")
        problems += compare(env, f"tBERS scaled by {geometry.pages}/1152", measured,
                            predicted)

        # Window with the datasheet erase time, reported only
        measured = await measure(env, workload, unscaled, UNSCALED_WINDOW, "unscaled tBERS")
        compare(env, "unscaled tBERS (for information, not a target)", measured,
                predicted["unscaled"] if predicted is not None else None)
        watch.stop()
        env.log.info("POOL sampled %d times, lowest %s, %d samples at or below the reserve "
                     "of %d", watch.samples, watch.low, len(watch.at_reserve), reserve)
        if watch.violations:
            full = sum(1 for _, sb_full in watch.violations if sb_full)
            problems.append(f"host stream waited at or below the reserve in "
                            f"{len(watch.violations)} POOL samples from cycle "
                            f"{watch.violations[0][0]}, {full} of them with its latest "
                            f"superblock full")

        # Back to zero latency for the final read-back and the count check
        env.nand.timing = Timing()
        await env.finish()
        env.log.info("run time %.0f s, %d cycles", time.time() - started, env.cycle)
        if problems:
            env.fail("; ".join(problems))
        await env.check_superblock_counts()
    except Exception:
        if watch is not None:
            watch.stop()
        await env.diagnose()
        raise


def _prepend(item, workload):
    if item is not None:
        yield item
    yield from workload
