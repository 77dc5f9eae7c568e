"""Short reset pulses."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from model.cfl_model import COUNTER_INDEX, COUNTERS, REG_EPOCH, REG_STATUS, counter_address
from model.encodings import (HOP_EXPORT, HOP_ILLEGAL, HOP_READ, HOP_WRITE, ST_INVALID, ST_OK,
                             ST_ROTATE_KEY, STATUS_NAMES)
from model.nand_model import Timing
from tb.env import CLOCK_PERIOD_PS, STATUS_KEY_MASK, Backpressure, CflEnv
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

MAX_CYCLES = 400_000
IDLE_HOLD = 3_000
KEY = bytes(range(50, 82))
NONCE = 0x5000_0001

# Scale the flash times far down, so that programs keep pace with the unit split and
# units are placed in most cycles of a long WRITE
SCALE = 1 / 50000
PULSES = [1, 2, 1, 3, 1, 4, 1, 5, 1]
LONG_WRITE = 256


async def wait_cycles(cycles):
    await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


class PulseWatch:
    """Length of every reset pulse at i_rst_n, in rising edges that sample it low."""

    def __init__(self, env):
        self.env = env
        self.pulses = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.env.h["i_clk"]
        low = 0
        while True:
            await FallingEdge(clock)
            if str(self.env.h["i_rst_n"].value) == "0":
                low += 1
            elif low:
                self.pulses.append(low)
                low = 0

    def check(self, cycles):
        if not self.pulses or self.pulses[-1] != cycles:
            seen = self.pulses[-1] if self.pulses else "no"
            self.env.fail(f"reset pulse of {seen} edges seen, {cycles} intended")


async def read_after_release(env, address):
    """Read one register with its setup phase in the first cycle after the next reset.

    It takes the APB lock before the reset is asserted and drives the read itself,
    because the access must start in an exact cycle. Returns what the access phase showed.
    """
    clock = env.h["i_clk"]
    async with env.apb_lock:
        released = env.reset_release_cycle
        while env.reset_release_cycle == released or env.in_reset:
            await FallingEdge(clock)
        if env.cycle != env.reset_release_cycle:
            env.fail(f"APB setup phase missed the first cycle after the reset released at "
                     f"cycle {env.reset_release_cycle}")
        ready, error, data = await env.read_in_this_cycle(address)
    env.log.info("cycle %d: read of %#05x right after the reset: o_pready %s, o_pslverr %s, "
                 "data %s", env.cycle, address, ready, error, data)
    return ready, error, data


def check_first_access(env, name, access, expected):
    ready, error, data = access
    if ready != 1 or error != 0:
        env.fail(f"{name} read in the first cycle after the reset did not complete in two "
                 f"cycles without error (o_pready {ready}, o_pslverr {error})")
    if data != expected:
        env.fail(f"{name} read {data} in the first cycle after the reset, expected {expected}")


async def pulse(env, watch, cycles, first, address, hold_idle=0):
    """Reset for exactly cycles edges with a register read and a command offered after it."""
    probe = cocotb.start_soon(read_after_release(env, address))
    command = await env.reset(cycles, hold_idle=hold_idle, first=first)
    access = await probe
    watch.check(cycles)
    if command is None:
        return None, access
    if command.accepted != env.intake_cycle:
        env.fail(f"{command} offered through the reset was accepted at cycle "
                 f"{command.accepted}, the intake opened at {env.intake_cycle}")
    env.log.info("cycle %d: %s accepted in the first cycle after a sweep of %d cycles",
                 env.cycle, command, env.sweep_cycles)
    return command, access


async def check_counters_zero(env):
    """Every counter reads zero."""
    moved = {}
    for name in COUNTERS:
        value = await env.read_counter(COUNTER_INDEX[name])
        if value:
            moved[name] = value
    if moved:
        env.fail(f"counters not zero after the reset: {moved}")
    env.log.info("cycle %d: all %d counters read zero", env.cycle, len(COUNTERS))


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_pulse_counters(dut):
    """One-cycle reset after an INVALID and a WRITE: counters zero, first READ normal."""
    env = CflEnv(dut, test_seed("reset_pulse_counters"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = PulseWatch(env)

    # Move INVALID_COMMANDS and the write counters
    illegal = await env.run(HOP_ILLEGAL, 0, 1)
    if illegal.status != ST_INVALID:
        env.fail(f"op 7 answered {STATUS_NAMES[illegal.status]}")
    await env.run(HOP_WRITE, 5, 3)
    invalid = await env.read_counter(COUNTER_INDEX["INVALID_COMMANDS"])
    written = await env.read_counter(COUNTER_INDEX["HOST_WRITE_UNITS"])
    if (invalid, written) != (1, 3):
        env.fail(f"INVALID_COMMANDS {invalid} and HOST_WRITE_UNITS {written} before the "
                 f"reset, expected 1 and 3")
    env.log.info("cycle %d: INVALID_COMMANDS 1 and HOST_WRITE_UNITS 3, one-cycle reset "
                 "follows", env.cycle)

    # Reset for one edge, then READ the written LBAs in the first ready cycle
    address = counter_address(COUNTER_INDEX["INVALID_COMMANDS"])
    command, access = await pulse(env, watch, 1, (HOP_READ, 4, 5), address)
    check_first_access(env, "INVALID_COMMANDS", access, 0)
    await command.wait()
    env.check()
    if command.status != ST_OK:
        env.fail(f"{command} answered {STATUS_NAMES[command.status]}")

    # Compare every counter with the model
    await env.check_counters()

    # Reset for one edge again with no command after it, and read every counter while
    # i_flash_idle is held low, because the block erases ahead once the flash is live
    await env.quiesce()
    _, access = await pulse(env, watch, 1, None, address, hold_idle=IDLE_HOLD)
    check_first_access(env, "INVALID_COMMANDS", access, 0)
    await check_counters_zero(env)
    if env.flash_live:
        env.fail("the flash side went live while the counters were read")
    await env.run(HOP_WRITE, 5, 3)
    await env.run(HOP_READ, 0, 16)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_pulse_epoch(dut):
    """One-cycle reset after a key load: EPOCH 0, no key, EXPORT answered ROTATE_KEY."""
    env = CflEnv(dut, test_seed("reset_pulse_epoch"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = PulseWatch(env)
    if env.model.hmap is None:
        env.fail("this configuration has no host-held map")

    # Load a key, so that EPOCH reads 1
    await env.load_key(KEY, NONCE)
    await env.run(HOP_WRITE, 0, 16)
    epoch = await env.read_register(REG_EPOCH)
    if epoch != 1:
        env.fail(f"EPOCH {epoch} after the first key load, expected 1")
    env.log.info("cycle %d: EPOCH 1, one-cycle reset follows", env.cycle)

    # Reset for one edge, then EXPORT in the first ready cycle
    command, access = await pulse(env, watch, 1, (HOP_EXPORT, 0, 0), REG_EPOCH)
    check_first_access(env, "EPOCH", access, 0)
    if command.expectation.status != ST_ROTATE_KEY:
        env.fail("the model does not answer an EXPORT without a key with ROTATE_KEY")
    await command.wait()
    env.check()

    # Check epoch zero and no key, then load a new key
    status = await env.read_register(REG_STATUS)
    epoch = await env.read_register(REG_EPOCH)
    if status & STATUS_KEY_MASK or epoch:
        env.fail(f"STATUS {status:#x} and EPOCH {epoch} after the reset, expected no key "
                 f"and epoch 0")
    await env.check_key_registers()
    await env.verify_all(range(16))
    await env.load_key(KEY, NONCE + 1)
    epoch = await env.read_register(REG_EPOCH)
    if epoch != 1:
        env.fail(f"EPOCH {epoch} after the first key load since the reset, expected 1")
    await env.run(HOP_WRITE, 0, 8)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_pulse_under_writes(dut):
    """Resets of one to five edges while a long WRITE is placed, among random traffic."""
    env = CflEnv(dut, test_seed("reset_pulse_under_writes"), max_cycles=MAX_CYCLES,
                 timing=Timing(SCALE), backpressure=Backpressure.random(0.6))
    await env.start()
    watch = PulseWatch(env)
    rng = env.rng
    user = env.geometry.user_lbas
    mix = Mix(write=5, read=3, unmap=1, flush=0, long_share=0.1)
    address = counter_address(COUNTER_INDEX["HOST_WRITE_UNITS"])
    env.log.info("flash times scaled by %g, pulses of %s edges", SCALE, PULSES)

    for number, cycles in enumerate(PULSES):
        # Run random traffic, then a long WRITE whose units are being placed at the reset
        await random_traffic(env, 30, mix, write_budget=env.model.write_id + 1_500,
                             report_every=0)
        background = cocotb.start_soon(random_traffic(
            env, 20, mix, write_budget=env.model.write_id + 1_500, report_every=0))
        start = rng.randrange(0, user - LONG_WRITE)
        long_write = await env.submit(HOP_WRITE, start, LONG_WRITE, note="placed at reset")
        while long_write.accepted is None:
            await wait_cycles(1)
            env.check()
        await wait_cycles(rng.randrange(8, LONG_WRITE // 2))
        touched = sorted(env.model.data)
        env.log.info("cycle %d: reset %d of %d edges, %d cycles after a %d-unit WRITE was "
                     "accepted, %d commands in flight, %d flash operations outstanding",
                     env.cycle, number + 1, cycles, env.cycle - long_write.accepted,
                     LONG_WRITE, len(env.in_flight), env.nand.outstanding())
        background.cancel()

        # Reset with a command and a counter read right after it
        op = rng.choice([HOP_WRITE, HOP_READ])
        first = (op, rng.randrange(0, user - 16), rng.randint(1, 16))
        command, access = await pulse(env, watch, cycles, first, address)
        check_first_access(env, "HOST_WRITE_UNITS", access, 0)
        await command.wait()
        env.check()

        # Read back what was written before the reset, the whole range once
        await env.verify_all(range(user) if number == 0 else touched)
        env.log.info("cycle %d: %d LBAs written before the reset read as the model expects",
                     env.cycle, len(touched))

    # Run traffic after the last reset and check it against the model
    await random_traffic(env, 100, mix, write_budget=env.model.write_id + 2_000,
                         report_every=0)
    await env.finish()
