"""Random-write throughput and write amplification against the model."""

import time

import cocotb

from model.drive_model import (ModelStall, Settings, format_result, predict_write_target,
                               write_target_workload)
from model.encodings import HOP_WRITE
from model.nand_model import PROGRAM_CYCLES, TRANSFER_CYCLES_PER_PLANE, Timing
from tb.env import CflEnv
from tb.gc_traffic import wait_cycles
from tb.traffic import test_seed, timeout_ns

# Every flash time is multiplied by SCALE in the measured part. At this scale a program
# still takes longer than the metadata streams need for the map traffic of its units,
# so the window measures the flash and not the streams.
SCALE = 1 / 250
WARMUP = 25_000
SETTLE = 200
WINDOW = 2_000
MAX_CYCLES = 14_000_000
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


async def write_units(env, workload, units=None, phase=None, report_every=4_000):
    """Submit writes from the workload, keeping every tag busy, for units or a whole phase."""
    written = 0
    next_report = report_every
    pending = None
    while units is None or written < units:
        item = pending or next(workload)
        pending = None
        if phase is not None and item[2] != phase:
            return written, item
        await env.submit(HOP_WRITE, item[0], item[1])
        written += item[1]
        if written >= next_report:
            next_report += report_every
            env.log.info("cycle %d: %d units written in this part, %d relocated so far",
                         env.cycle, written, env.nand.counts["gc"])
    return written, None


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def write_target(dut):
    """Two fills at zero latency, then uniform random 4 KiB writes with flash timing on."""
    seed = test_seed("write_target")
    started = time.time()
    env = CflEnv(dut, seed, max_cycles=MAX_CYCLES, stall_cycles=200_000)
    await env.start()
    try:
        # The model's figures for exactly this workload and window
        problems = []
        try:
            predicted = predict_write_target(seed=seed, steady_units=WINDOW, warmup_units=WARMUP,
                                             settle_units=SETTLE, scale=SCALE,
                                             settings=Settings())
            env.log.info("model prediction for the window:\n%s", format_result(predicted))
        except ModelStall as stall:
            predicted = None
            problems.append(f"the model reaches no steady state: {stall}")
            env.log.error("model: %s", stall)

        # Fills and warm-up at zero latency
        workload = write_target_workload(env.geometry, seed)
        _, carry = await write_units(env, workload, phase=0)
        await env.drain()
        env.log.info("cycle %d: sequential fill done", env.cycle)
        workload = _prepend(carry, workload)
        _, carry = await write_units(env, workload, phase=1)
        await env.drain()
        env.log.info("cycle %d: random fill done, %d relocated", env.cycle, env.nand.counts["gc"])
        workload = _prepend(carry, workload)
        await write_units(env, workload, WARMUP)
        await env.drain()
        env.log.info("cycle %d: warm-up done, %d relocated", env.cycle, env.nand.counts["gc"])

        # Timing on, let the queues fill, then measure
        env.nand.timing = Timing(SCALE)
        env.log.info("flash times scaled by %g from cycle %d", SCALE, env.cycle)
        await write_units(env, workload, SETTLE)
        first_host = env.nand.counts["host"]
        start = snapshot(env)
        writer = cocotb.start_soon(write_units(env, workload, None, report_every=1_000))
        while env.nand.counts["host"] - first_host < WINDOW:
            await wait_cycles(1_000)
        end = snapshot(env)
        writer.cancel()
        await env.drain()

        measured = window_figures(env, start, end)
        bandwidth = env.geometry.dies * env.geometry.units_per_die_group / (
            Timing(SCALE).cycles(PROGRAM_CYCLES)
            + env.geometry.planes * Timing(SCALE).cycles(TRANSFER_CYCLES_PER_PLANE))
        env.log.info("measured window:\n%s", format_result(dict(measured, bandwidth=bandwidth)))
        env.log.info("die program bandwidth %.4e units a cycle at scale %g", bandwidth, SCALE)
        if predicted is not None:
            target = THROUGHPUT_SHARE * bandwidth / predicted["wa"]
            share = measured["host_per_cycle"] / (bandwidth / predicted["wa"])
            env.log.info("host throughput %.4e units a cycle, %.1f%% of program bandwidth over the "
                         "model's write amplification, target %.4e", measured["host_per_cycle"],
                         100 * share, target)
            if measured["host_per_cycle"] < target:
                problems.append(f"host throughput {measured['host_per_cycle']:.4e} below "
                                f"{target:.4e} ({100 * share:.1f}% of bandwidth / model WA)")
            error = measured["wa"] / predicted["wa"] - 1
            env.log.info("write amplification %.4f against the model's %.4f (%+.1f%%)",
                         measured["wa"], predicted["wa"], 100 * error)
            if abs(error) > WA_TOLERANCE:
                problems.append(f"write amplification {measured['wa']:.4f} is {100 * error:+.1f}% "
                                f"off the model's {predicted['wa']:.4f}")

        # Back to zero latency for the final read-back
        env.nand.timing = Timing()
        await env.finish()
        env.log.info("run time %.0f s, %d cycles", time.time() - started, env.cycle)
        if problems:
            env.fail("; ".join(problems))
    except Exception:
        await env.diagnose()
        raise


def _prepend(item, workload):
    if item is not None:
        yield item
    yield from workload
