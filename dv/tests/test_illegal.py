"""Illegal commands, busy tags, stray completions and register errors."""

import cocotb
from cocotb.triggers import Timer

from model.cfl_model import (READ_ONLY_REGISTERS, read_write_registers, REG_EPOCH,
                             REG_CTRL, REG_GC_START, REG_GENERATION, WRITE_ONLY_REGISTERS, counter_address)
from model.encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_ILLEGAL,
                             HOP_READ, HOP_UNMAP, HOP_WRITE, OP_NAMES, ST_INVALID)
from tb.env import CLOCK_PERIOD_PS, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 60_000


def invalid_cases(user_lbas):
    """Every illegal form the specification lists, as (op, lba, len)."""
    cases = [(HOP_ILLEGAL, 0, 1), (HOP_ILLEGAL, 5, 0)]
    for op in (HOP_READ, HOP_WRITE, HOP_UNMAP):
        cases += [
            (op, 0, 0),
            (op, 100, 257),
            (op, 100, 511),
            (op, user_lbas - 1, 2),
            (op, user_lbas - 256, 257),
            (op, user_lbas, 1),
            (op, (1 << 27) - 1, 1),
        ]
    cases += [(HOP_HMREAD, 0, 0), (HOP_HMREAD, 0, 2), (HOP_HMREAD, 0, 256),
              (HOP_HMREAD, user_lbas, 1), (HOP_HMREAD, (1 << 27) - 1, 1)]
    for op in (HOP_EXPORT, HOP_DEACTIVATE):
        cases += [(op, user_lbas, 0), (op, (1 << 27) - 1, 1)]
    return cases


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def illegal_commands(dut):
    """Every INVALID case answers INVALID and changes nothing."""
    env = CflEnv(dut, test_seed("illegal_commands"), max_cycles=MAX_CYCLES)
    await env.start()
    user_lbas = env.geometry.user_lbas

    # Put data at the ends, so an illegal write or unmap that acts would show
    await env.run(HOP_WRITE, 0, 4)
    await env.run(HOP_WRITE, user_lbas - 4, 4)
    await env.run(HOP_WRITE, 100, 8)

    cases = invalid_cases(user_lbas)
    env.log.info("%d illegal commands", len(cases))
    for op, lba, length in cases:
        command = await env.run(op, lba, length)
        if command.status != ST_INVALID:
            env.fail(f"{OP_NAMES[op]} lba={lba} len={length} not INVALID")

    # The same cases back to back on many tags
    pending = [await env.submit(op, lba, length) for op, lba, length in cases]
    for command in pending:
        await command.wait()
    env.check()

    # An illegal command holds its tag until its response is taken
    env.hold_rsp = True
    illegal = await env.submit(HOP_READ, 0, 0)
    await Timer(200 * CLOCK_PERIOD_PS, unit="ps")
    dropped = await env.submit(HOP_WRITE, 100, 1, tag=illegal.cmd.tag, busy_tag=True)
    await Timer(200 * CLOCK_PERIOD_PS, unit="ps")
    env.hold_rsp = False
    await illegal.wait()
    await dropped.wait()
    if not dropped.expectation.dropped:
        env.fail("command on the tag of an unanswered INVALID was not dropped")

    await env.verify_all(list(range(0, 4)) + list(range(96, 112))
                         + list(range(user_lbas - 8, user_lbas)))
    await env.finish(verify=False)


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def busy_tag_drop(dut):
    """A command on a tag in flight is dropped without a response and counted."""
    env = CflEnv(dut, test_seed("busy_tag_drop"), max_cycles=MAX_CYCLES)
    await env.start()
    await env.run(HOP_WRITE, 40, 4)

    for op, lba, length in [(HOP_WRITE, 40, 4), (HOP_READ, 40, 1), (HOP_UNMAP, 40, 4),
                            (HOP_FLUSH, 0, 0), (HOP_ILLEGAL, 0, 1), (HOP_READ, 0, 0)]:
        env.hold_rsp = True
        holder = await env.submit(HOP_READ, 40, 4)
        await Timer(100 * CLOCK_PERIOD_PS, unit="ps")
        if holder.accepted is None:
            env.fail("holder command not accepted")
        dropped = await env.submit(op, lba, length, tag=holder.cmd.tag, busy_tag=True)
        await Timer(100 * CLOCK_PERIOD_PS, unit="ps")
        if dropped.accepted is None:
            env.fail(f"busy-tag {OP_NAMES[op]} was not taken by the intake")
        env.hold_rsp = False
        await holder.wait()
        env.check()
        env.log.info("busy-tag %s dropped", OP_NAMES[op])

    # A dropped write or unmap must not have changed LBAs 40 to 43
    await env.run(HOP_READ, 40, 4)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def unknown_completion(dut):
    """A completion with an operation ID that is not outstanding is dropped and counted."""
    env = CflEnv(dut, test_seed("unknown_completion"), max_cycles=MAX_CYCLES)
    await env.start()
    await env.run(HOP_WRITE, 7, 16)
    await env.run(HOP_FLUSH)
    await env.quiesce()
    for _ in range(3):
        number = env.inject_unknown_completion()
        env.log.info("stray completion with ID %d", number)
        await Timer(20 * CLOCK_PERIOD_PS, unit="ps")
    await env.run(HOP_READ, 0, 32)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def register_errors(dut):
    """Reset values, read-write registers, and accesses that end in PSLVERR."""
    env = CflEnv(dut, test_seed("register_errors"), max_cycles=MAX_CYCLES)
    await env.start()
    await env.check_identity()
    for address in (REG_EPOCH, REG_GENERATION):
        seen = await env.read_register(address)
        if seen != 0:
            env.fail(f"register {address:#05x} is {seen:#x} with no key loaded")

    # Reset values and a write-read of each read-write register
    registers = read_write_registers(env.geometry.map_page_units)
    for address, (reset_value, mask) in registers.items():
        seen = await env.read_register(address)
        if seen != reset_value:
            env.fail(f"register {address:#05x} resets to {seen:#x}, expected {reset_value:#x}")
        await env.write_register(address, 0xFFFFFFFF)
        seen = await env.read_register(address)
        if seen != mask:
            env.fail(f"register {address:#05x} reads {seen:#x} after all ones, expected {mask:#x}")
        await env.write_register(address, reset_value)

    # Writes to the write-only registers complete without an error. CTRL gets
    # only CLEAR_MAP_LOSS, because a rotate request would stay pending.
    env.log.info("writes to the write-only registers")
    for address in WRITE_ONLY_REGISTERS:
        await env.write_register(address, 0x2 if address == REG_CTRL else 0xA5A5A5A5)

    # Accesses that must fail and change nothing
    env.log.info("register accesses that end in PSLVERR")
    for address in READ_ONLY_REGISTERS + [counter_address(0), counter_address(28) + 4]:
        await env.write_register(address, 0x5A5A5A5A, error=True)
    for address in WRITE_ONLY_REGISTERS:
        await env.read_register(address, error=True)
    for address in [0x03C, 0x064, 0x0FC, counter_address(29), 0xFFC]:
        await env.read_register(address, error=True)
        await env.write_register(address, 1, error=True)
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await env.write_register(REG_GC_START, 9, strobe=strobe, error=True)
    seen = await env.read_register(REG_GC_START)
    if seen != registers[REG_GC_START][0]:
        env.fail(f"GC_START is {seen} after failed writes")
    await env.check_identity()

    # The block still works
    await env.run(HOP_WRITE, 3, 2)
    await env.run(HOP_READ, 2, 4)
    await env.finish()
