"""Register file, counters and reset of the register state."""

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from model.cfl_model import (COUNTER_INDEX, COUNTERS, ID_VALUE, READ_ONLY_REGISTERS, REG_CTRL,
                             REG_EPOCH, REG_GC_RESERVE, REG_GC_START, REG_GC_STOP, REG_GENERATION,
                             REG_GEOMETRY, REG_ID, REG_KEY0, REG_KEY_NONCE, REG_POOL,
                             REG_STATUS, WRITE_ONLY_REGISTERS, counter_address,
                             is_read_only, open_streams, read_only_retirements,
                             read_write_registers)
from model.encodings import (FOP_PROGRAM, FOP_READ, HOP_FLUSH, HOP_ILLEGAL, HOP_READ,
                             HOP_UNMAP, HOP_WRITE, MSLOT_GC_SUMMARY_BASE, POOL_GC, POOL_HOST,
                             POOL_META, STATUS_NAMES, ST_INTEGRITY, ST_MEDIA_ERROR,
                             ST_READ_ONLY)
from model.hmap_model import key_words
from model.nand_model import Timing
from tb.env import CLOCK_PERIOD_PS, Backpressure, CflEnv
from tb.gc_traffic import program_has
from tb.traffic import Mix, random_traffic, test_seed, timeout_ns

MAX_CYCLES = 150_000
ADDRESS_SPACE = range(0, 1 << 12, 4)
IDLE_HOLD = 3_000
CLEAR_POLLS = 20
SCALE = 1 / 5000

# STATUS, CTRL and POOL fields
STATUS_SWEEP_DONE = 1 << 0
STATUS_FLASH_LIVE = 1 << 1
STATUS_READ_ONLY = 1 << 2
STATUS_GC_ACTIVE = 1 << 3
STATUS_MAP_LOSS = 1 << 4
STATUS_KEY_SHIFT = 5
STATUS_KEY_MASK = 0x3 << STATUS_KEY_SHIFT
KEY_LOADED = 1
CTRL_ROTATE = 1 << 0
CTRL_CLEAR_MAP_LOSS = 1 << 1
POOL_FIELD_MASK = 0x7FF
GC_SUMMARY_MSLOTS = (MSLOT_GC_SUMMARY_BASE, MSLOT_GC_SUMMARY_BASE + 1)

# Counters whose pairs are read while traffic runs, with the testbench figure
# that bounds each from above
LIVE_COUNTERS = ["HOST_WRITE_UNITS", "HOST_READ_UNITS", "PROG_HOST_UNITS", "ERASES"]


async def wait_cycles(cycles):
    await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")


class Transfer:
    """One APB transfer as the ports showed it."""

    def __init__(self, setup, cycle, address, write, wdata, strobe, rdata, error, waits):
        self.setup = setup
        self.cycle = cycle
        self.address = address
        self.write = write
        self.wdata = wdata
        self.strobe = strobe
        self.rdata = rdata
        self.error = error
        self.waits = waits

    def __str__(self):
        if self.write:
            return f"write {self.address:#05x} = {self.wdata:#010x} strobe {self.strobe:#x}"
        return f"read {self.address:#05x}"


class ApbWatch:
    """Records every APB transfer that the testbench's master completes.

    It samples at the falling edge, where the master also samples, and counts the
    access-phase cycles with o_pready low as wait states.
    """

    def __init__(self, env):
        self.env = env
        self.transfers = []
        self.changed = Event()
        self.paused = False
        self.task = cocotb.start_soon(self._run())

    def _word(self, name):
        word = self.env._sample_word(name)
        return -1 if word is None else word

    async def _run(self):
        env = self.env
        edge = FallingEdge(env.h["i_clk"])
        setup = None
        waits = 0
        while True:
            await edge
            if self.paused or env.in_reset:
                setup = None
                waits = 0
                continue
            select = env._sample_bit("i_psel")
            enable = env._sample_bit("i_penable")
            if not select:
                setup = None
                continue
            if not enable:
                setup = env.cycle
                waits = 0
                continue
            if not env._sample_bit("o_pready"):
                waits += 1
                continue
            write = env._sample_bit("i_pwrite")
            transfer = Transfer(setup, env.cycle, self._word("i_paddr"), write,
                                self._word("i_pwdata"), self._word("i_pstrb"),
                                None if write else env._sample_word("o_prdata"),
                                env._sample_bit("o_pslverr"), waits)
            self.transfers.append(transfer)
            setup = None
            waits = 0
            self.changed.set()

    async def after(self, start):
        """The first transfer whose setup phase began at or after cycle start."""
        while True:
            found = None
            for transfer in reversed(self.transfers):
                if transfer.setup is None or transfer.setup < start:
                    break
                found = transfer
            if found is not None:
                return found
            self.changed.clear()
            await self.changed.wait()


class Findings:
    """Mismatches collected as stimulus, expected value and seen value."""

    def __init__(self, env):
        self.env = env
        self.items = []

    def add(self, stimulus, expected, seen):
        text = f"{stimulus}: expected {expected}, seen {seen}"
        self.env.log.error(text)
        self.items.append(text)

    def check(self, stimulus, expected, seen):
        if expected != seen:
            self.add(stimulus, expected, seen)

    def close(self, label):
        if self.items:
            self.env.fail(f"{label}: {len(self.items)} mismatches: " + "; ".join(self.items[:12]))
        self.env.log.info("%s: no mismatch", label)


async def access(env, watch, address, value=None, strobe=0xF, prot=0):
    """One transfer through the testbench's APB master, as the watch saw it.

    The master's own PSLVERR check is switched off for the transfer, so that each test
    can compare the error flag itself and go on.
    """
    async with env.apb_lock:
        apb = env._apb()
        start = env.cycle
        apb.pslverr_present = False
        try:
            if value is None:
                await apb.read(address, prot=prot)
            else:
                await apb.write(address, value, strb=strobe, prot=prot)
        finally:
            apb.pslverr_present = True
        transfer = await watch.after(start)
    if transfer.address != address or bool(transfer.write) != (value is not None):
        env.fail(f"APB watch saw {transfer} for an access to {address:#05x}")
    if transfer.waits:
        env.fail(f"{transfer} took {transfer.waits} wait states, every access takes two "
                 f"cycles")
    return transfer


def register_map(geometry):
    """Access type of every mapped word address, and the read-write table."""
    read_write = read_write_registers(geometry.map_page_units)
    kinds = dict.fromkeys(read_write, "RW")
    kinds.update(dict.fromkeys(READ_ONLY_REGISTERS, "RO"))
    kinds.update(dict.fromkeys(WRITE_ONLY_REGISTERS, "WO"))
    for index in range(len(COUNTERS)):
        kinds[counter_address(index)] = "CNT"
        kinds[counter_address(index) + 4] = "CNT"
    return read_write, kinds


def keeps_writable(geometry, reserve):
    """Whether a GC_RESERVE value leaves every superblock usable without read-only mode."""
    return not is_read_only(geometry, geometry.superblocks, reserve & 0xF)


def fixed_values(geometry):
    """Read-only registers whose value nothing in these tests changes."""
    return {REG_ID: ID_VALUE, REG_GEOMETRY: geometry.geometry_register(), REG_EPOCH: 0,
            REG_GENERATION: 0}


def counter_name(address):
    index = (address - counter_address(0)) // 8
    return COUNTERS[index] + (" high" if address % 8 else " low")


def error_text(flag):
    return "PSLVERR" if flag else "no PSLVERR"


async def read_status(env, watch):
    transfer = await access(env, watch, REG_STATUS)
    if transfer.error:
        env.fail("STATUS read ended in PSLVERR")
    return transfer.rdata


async def read_pool(env, watch):
    transfer = await access(env, watch, REG_POOL)
    return transfer.rdata & POOL_FIELD_MASK, transfer.rdata >> 16 & POOL_FIELD_MASK


async def poll_retired(env, watch, count, limit=200):
    for _ in range(limit):
        free, retired = await read_pool(env, watch)
        if retired >= count:
            return free, retired
        await wait_cycles(200)
    env.fail(f"POOL shows {retired} retired superblocks, expected {count}")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_address_space(dut):
    """Reset value and access type of every word address, RW fields, strobes and PPROT."""
    env = CflEnv(dut, test_seed("regs_address_space"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    rng = env.rng
    geometry = env.geometry
    read_write, kinds = register_map(geometry)
    fixed = fixed_values(geometry)
    usable = geometry.superblocks
    streams = open_streams(geometry)

    # Read every word address from reset
    env.log.info("reading all %d word addresses", len(ADDRESS_SPACE))
    for address in ADDRESS_SPACE:
        kind = kinds.get(address)
        transfer = await access(env, watch, address)
        stimulus = f"read {address:#05x} ({kind or 'unmapped'})"
        findings.check(stimulus, error_text(kind in (None, "WO")), error_text(transfer.error))
        if transfer.error:
            continue
        if kind == "RW":
            findings.check(stimulus, hex(read_write[address][0]), hex(transfer.rdata))
        elif address in fixed:
            findings.check(stimulus, hex(fixed[address]), hex(transfer.rdata))
        elif address == REG_STATUS:
            findings.check(stimulus, hex(STATUS_SWEEP_DONE | STATUS_FLASH_LIVE),
                           hex(transfer.rdata))
        elif address == REG_POOL:
            free, retired = transfer.rdata & POOL_FIELD_MASK, transfer.rdata >> 16
            if retired or not usable - streams <= free <= usable:
                findings.add(stimulus, f"{usable - streams} to {usable} free, 0 retired",
                             f"{free} free, {retired} retired")
        elif kind == "CNT" and address % 8:
            findings.check(stimulus, 0, transfer.rdata)
        elif kind == "CNT" and counter_name(address) != "ERASES low":
            findings.check(stimulus, 0, transfer.rdata)

    # Give every read-write register a random value of its own, with GC_START below the
    # pool so that GC stays idle, then write every other address
    values = {address: rng.getrandbits(32) for address in read_write}
    values[REG_GC_START] = rng.randrange(usable - streams - 8) | rng.getrandbits(22) << 10
    while not keeps_writable(geometry, values[REG_GC_RESERVE]):
        values[REG_GC_RESERVE] = rng.getrandbits(32)
    for address, value in values.items():
        transfer = await access(env, watch, address, value)
        findings.check(f"write {address:#05x} = {value:#x}", "no PSLVERR",
                       error_text(transfer.error))
    env.log.info("writing every other word address")
    for address in ADDRESS_SPACE:
        kind = kinds.get(address)
        if kind == "RW":
            continue
        value = CTRL_CLEAR_MAP_LOSS if address == REG_CTRL else 0xFFFFFFFF
        transfer = await access(env, watch, address, value)
        findings.check(f"write {address:#05x} ({kind or 'unmapped'}) = {value:#x}",
                       error_text(kind != "WO"), error_text(transfer.error))

    # Nothing but the read-write registers changed
    for address in ADDRESS_SPACE:
        kind = kinds.get(address)
        if kind in ("RW", "RO") or (kind == "CNT" and address % 8):
            transfer = await access(env, watch, address)
            stimulus = f"read {address:#05x} after writes to every address"
            if kind == "RW":
                mask = read_write[address][1]
                findings.check(stimulus, hex(values[address] & mask), hex(transfer.rdata))
            elif address in fixed:
                findings.check(stimulus, hex(fixed[address]), hex(transfer.rdata))
            elif address == REG_STATUS:
                findings.check(stimulus, hex(STATUS_SWEEP_DONE | STATUS_FLASH_LIVE),
                               hex(transfer.rdata))
            elif kind == "CNT":
                findings.check(stimulus, 0, transfer.rdata)
    seen = await env.check_counters()
    env.log.info("counters unchanged by writes: %s", {name: value for name, value in
                                                     seen.items() if value})

    # Field patterns, bits outside the fields included. A large GC_RESERVE turns the block
    # read-only, so its top field bit is left clear here and set at the end
    patterns = [0xFFFFFFFF, 0x00000000, 0xAAAAAAAA, 0x55555555, rng.getrandbits(32),
                rng.getrandbits(32)]
    for address, (_, mask) in read_write.items():
        for pattern in patterns:
            if address == REG_GC_RESERVE and not keeps_writable(geometry, pattern):
                pattern &= ~0x8
            await access(env, watch, address, pattern)
            transfer = await access(env, watch, address)
            findings.check(f"write {address:#05x} = {pattern:#010x}, read back",
                           hex(pattern & mask), hex(transfer.rdata))

    # Partial strobes end in PSLVERR and write nothing
    env.log.info("partial strobes")
    for address, (_, mask) in read_write.items():
        current = values[address] & mask
        await access(env, watch, address, current)
        for strobe in range(0xF):
            transfer = await access(env, watch, address, ~current & 0xFFFFFFFF, strobe)
            findings.check(f"write {address:#05x} strobe {strobe:#x}", "PSLVERR",
                           error_text(transfer.error))
            transfer = await access(env, watch, address)
            findings.check(f"read {address:#05x} after strobe {strobe:#x}", hex(current),
                           hex(transfer.rdata))
    for address in WRITE_ONLY_REGISTERS + [REG_ID, REG_STATUS, counter_address(3), 0x03C]:
        for strobe in range(0xF):
            value = CTRL_CLEAR_MAP_LOSS if address == REG_CTRL else rng.getrandbits(32)
            transfer = await access(env, watch, address, value, strobe)
            findings.check(f"write {address:#05x} strobe {strobe:#x}", "PSLVERR",
                           error_text(transfer.error))

    # PPROT is ignored
    for prot in range(8):
        value = rng.getrandbits(32)
        transfer = await access(env, watch, REG_GC_STOP, value, prot=prot)
        findings.check(f"write GC_STOP with PPROT {prot}", "no PSLVERR",
                       error_text(transfer.error))
        transfer = await access(env, watch, REG_GC_STOP, prot=prot)
        findings.check(f"read GC_STOP with PPROT {prot}", hex(value & 0x3FF),
                       hex(transfer.rdata))
        transfer = await access(env, watch, REG_KEY0, prot=prot)
        findings.check(f"read KEY0 with PPROT {prot}", "PSLVERR", error_text(transfer.error))

    # Restore the reset values and run a little traffic
    for address, (reset_value, _) in read_write.items():
        await access(env, watch, address, reset_value)
    env.log.info("%d APB transfers checked, none with a wait state", len(watch.transfers))
    findings.close("register table")
    await random_traffic(env, 60, Mix(flush=0.3), write_budget=1_000)
    await env.finish()

    # GC_RESERVE at all ones, which the read-only rule must follow
    await access(env, watch, REG_GC_RESERVE, 0xFFFFFFFF)
    transfer = await access(env, watch, REG_GC_RESERVE)
    findings.check("write GC_RESERVE = 0xffffffff, read back", hex(0xF), hex(transfer.rdata))
    _, retired = await read_pool(env, watch)
    expected = is_read_only(geometry, usable - retired, 0xF)
    status = await read_status(env, watch)
    findings.check("STATUS read-only bit with GC_RESERVE 15", expected,
                   bool(status & STATUS_READ_ONLY))
    findings.close("GC_RESERVE at all ones")


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_counter_pairs_under_traffic(dut):
    """Low-high counter pairs read while traffic changes the counters."""
    env = CflEnv(dut, test_seed("regs_counter_pairs_under_traffic"), max_cycles=MAX_CYCLES,
                 backpressure=Backpressure.random(0.6))
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    rng = env.rng

    # Units answered, from the responses the testbench has taken
    answered = {HOP_WRITE: 0, HOP_READ: 0}
    original = env._response

    def tally(response):
        command = env.in_flight.get(response.tag)
        original(response)
        if command is not None and command.cmd.op in answered:
            answered[command.cmd.op] += command.cmd.len
    env._response = tally

    def lower(name):
        return {"HOST_WRITE_UNITS": answered[HOP_WRITE],
                "HOST_READ_UNITS": answered[HOP_READ]}.get(name, 0)

    def upper(name):
        counts = env.nand.counts
        return {"HOST_WRITE_UNITS": env.model.counters["HOST_WRITE_UNITS"],
                "HOST_READ_UNITS": env.model.counters["HOST_READ_UNITS"],
                "PROG_HOST_UNITS": counts["host"], "ERASES": counts["erases"]}[name]

    traffic = cocotb.start_soon(random_traffic(env, 350, Mix(flush=0.3), write_budget=4_000,
                                               report_every=100))
    last = dict.fromkeys(LIVE_COUNTERS, 0)
    pairs = 0
    moved = 0
    while not traffic.done():
        name = rng.choice(LIVE_COUNTERS)
        index = COUNTER_INDEX[name]
        async with env.apb_lock:
            floor = lower(name)
            apb = env._apb()
            start = env.cycle
            low = await apb.read(counter_address(index))
            await wait_cycles(1)
            ceiling = upper(name)

            # Let traffic change the counter before the high word is read
            await wait_cycles(rng.randint(1, 40))
            later = lower(name)
            high = await apb.read(counter_address(index) + 4)
        transfer = await watch.after(start)
        if transfer.waits:
            env.fail(f"{transfer} took {transfer.waits} wait states")
        stimulus = f"pair {pairs} of {name}"
        if not floor <= low <= ceiling:
            findings.add(f"{stimulus}, low word", f"{floor} to {ceiling}", low)
        if low < last[name]:
            findings.add(f"{stimulus}, low word", f"at least the last capture {last[name]}",
                         low)
        findings.check(f"{stimulus}, high word after the low word captured {low}", 0, high)
        last[name] = low
        pairs += 1
        if later > low:
            moved += 1
    await traffic
    env._response = original
    env.log.info("%d counter pairs read, %d with the counter moving between the low and the "
                 "high word", pairs, moved)
    if moved < 10:
        env.fail(f"only {moved} of {pairs} pairs saw the counter move between their reads")
    findings.close("counter pairs")
    await env.finish()


async def access_at_first_ready_cycle(env, sweep, address):
    """Drive one read whose access phase falls in the first cycle after the next sweep.

    It holds the APB lock from the start, before the reset is asserted, and drives the
    read itself, because the access must land in an exact cycle. Returns the edge at
    which the access phase was sampled and what the ports showed there.
    """
    clock = env.h["i_clk"]
    async with env.apb_lock:
        released = env.reset_release_cycle
        while env.reset_release_cycle == released or env.in_reset:
            await FallingEdge(clock)
        target = env.reset_release_cycle + sweep
        while env.cycle < target - 2:
            await FallingEdge(clock)
        if env.cycle != target - 2:
            env.fail(f"sweep of {sweep} cycles is too short to place a setup phase")
        ready, error, data = await env.read_in_this_cycle(address)
        return target, ready, error, data


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_reset_under_traffic(dut):
    """Every register and counter returns to reset in mid-traffic, and the first cycle works."""
    env = CflEnv(dut, test_seed("regs_reset_under_traffic"), max_cycles=MAX_CYCLES,
                 timing=Timing(SCALE), backpressure=Backpressure.random(0.6))
    await env.start()
    sweep = env.sweep_cycles
    watch = ApbWatch(env)
    findings = Findings(env)
    rng = env.rng
    geometry = env.geometry
    read_write, _ = register_map(geometry)
    env.log.info("flash times scaled by %g, sweep of %d cycles", SCALE, sweep)

    # Values other than the reset values in every read-write register, kept within the
    # range where traffic still runs
    settings = {}
    for address, (reset_value, mask) in read_write.items():
        value = reset_value
        while value == reset_value:
            value = rng.randrange(mask + 1)
        settings[address] = value
    settings[REG_GC_START] = rng.randrange(1, 20)
    while not keeps_writable(geometry, settings[REG_GC_RESERVE]) or \
            settings[REG_GC_RESERVE] == read_write[REG_GC_RESERVE][0]:
        settings[REG_GC_RESERVE] = rng.randrange(16)
    for address, value in settings.items():
        await access(env, watch, address, value)
    for index in range(8):
        await access(env, watch, REG_KEY0 + 4 * index, rng.getrandbits(32))
    await access(env, watch, REG_KEY_NONCE, rng.getrandbits(32))
    for address, value in settings.items():
        transfer = await access(env, watch, address)
        findings.check(f"read {address:#05x} before the reset", hex(value), hex(transfer.rdata))
    findings.close("values before the reset")

    # Traffic, an illegal command and a stray completion, until the counters move
    traffic = cocotb.start_soon(random_traffic(env, 400, Mix(flush=0.3), write_budget=6_000,
                                               report_every=100))
    await env.submit(HOP_ILLEGAL, 0, 1)
    env.inject_unknown_completion()
    await wait_cycles(rng.randint(3_000, 8_000))
    before = {name: await env.read_counter(COUNTER_INDEX[name])
              for name in ("HOST_WRITE_UNITS", "INVALID_COMMANDS", "ERASES", "PROG_HOST_UNITS")}
    env.log.info("counters before the reset: %s", before)
    if not all(before.values()):
        env.fail(f"traffic left a counter at zero before the reset: {before}")

    # Hold the flash side, so that nothing is counted until the registers have been read
    env.nand.paused = True
    touched = sorted(env.model.data)
    traffic.cancel()
    outstanding = env.nand.outstanding()
    env.log.info("cycle %d: reset with %d commands in flight and %d flash operations "
                 "outstanding", env.cycle, len(env.in_flight), outstanding)
    if not outstanding:
        env.fail("no flash operation outstanding at the reset")
    watch.paused = True
    probe = cocotb.start_soon(access_at_first_ready_cycle(env, sweep, REG_GC_STOP))
    first = await env.reset(hold_idle=IDLE_HOLD, first=(HOP_WRITE, 77, 4))
    target, ready, error, data = await probe
    watch.paused = False

    # A command and an APB read both in the first cycle after the sweep
    if env.intake_cycle != target:
        env.fail(f"sweep took {env.intake_cycle - env.reset_release_cycle} cycles this time, "
                 f"{sweep} before, so the APB access missed the first ready cycle")
    if first.accepted != env.intake_cycle:
        env.fail(f"WRITE offered through the reset accepted at cycle {first.accepted}, the "
                 f"intake opened at {env.intake_cycle}")
    stimulus = "read GC_STOP with its access phase in the first cycle after the sweep"
    findings.check(stimulus, "o_pready 1", f"o_pready {ready}")
    findings.check(stimulus, error_text(0), error_text(error))
    findings.check(stimulus, hex(read_write[REG_GC_STOP][0]), None if data is None else hex(data))

    # Every register and counter at its reset value while the flash side is held
    for address, (reset_value, _) in read_write.items():
        transfer = await access(env, watch, address)
        findings.check(f"read {address:#05x} after the reset", hex(reset_value),
                       hex(transfer.rdata))
    for address, value in fixed_values(geometry).items():
        transfer = await access(env, watch, address)
        findings.check(f"read {address:#05x} after the reset", hex(value), hex(transfer.rdata))
    status = await read_status(env, watch)
    findings.check("STATUS after the reset, flash idle held low", hex(STATUS_SWEEP_DONE),
                   hex(status))
    free, retired = await read_pool(env, watch)
    findings.check("POOL after the reset, before any erase", (geometry.superblocks, 0),
                   (free, retired))
    # The first WRITE may complete while the counters are read, and metadata beats of a
    # frame cut by the reset may still arrive and be counted as stale
    answered = first.response is not None
    for name in COUNTERS:
        index = COUNTER_INDEX[name]
        async with env.apb_lock:
            low_bound = {"HOST_WRITE_UNITS": first.cmd.len if first.response else 0,
                         "STALE_DROPS": env.stale_drops}.get(name, 0)
            low = await env._apb().read(counter_address(index))
            high = await env._apb().read(counter_address(index) + 4)
            high_bound = {"HOST_WRITE_UNITS": first.cmd.len,
                          "STALE_DROPS": env.stale_drops}.get(name, 0)
        value = low | high << 32
        if not low_bound <= value <= high_bound:
            findings.add(f"{name} after the reset", f"{low_bound} to {high_bound}", value)
    if env.flash_live:
        env.fail("the flash side went live while the reset values were read")
    env.log.info("registers and counters read at their reset values, first WRITE answered "
                 "%s", "before the reads" if answered else "during or after the reads")
    findings.close("reset values")

    # Release the flash side, whose late completions must be dropped and counted
    env.nand.paused = False
    for _ in range(IDLE_HOLD // 10 + 200):
        await wait_cycles(10)
        if env.flash_live:
            break
    if not env.flash_live:
        env.fail("flash never seen idle after the reset")
    await wait_cycles(20)
    status = await read_status(env, watch)
    if status & ~STATUS_GC_ACTIVE != STATUS_SWEEP_DONE | STATUS_FLASH_LIVE:
        env.fail(f"STATUS {status:#x} once the flash side is live, expected "
                 f"{STATUS_SWEEP_DONE | STATUS_FLASH_LIVE:#x}")
    if env.stale_drops == 0:
        env.fail("no stale completion or metadata beat reached the block")
    env.log.info("cycle %d: %d stale beats dropped", env.cycle, env.stale_drops)
    await first.wait()
    await env.verify_all(touched)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_ready_low_in_reset(dut):
    """An APB read held through reset completes within two cycles of the reset release."""
    env = CflEnv(dut, test_seed("regs_ready_low_in_reset"), max_cycles=MAX_CYCLES)
    await env.start()
    await env.run(HOP_WRITE, 10, 8)
    handles = env.h
    clock = handles["i_clk"]
    early = []
    async with env.apb_lock:
        resetting = cocotb.start_soon(env.reset())
        while not env.in_reset:
            await FallingEdge(clock)
        handles["i_paddr"].value = REG_ID
        handles["i_pwrite"].value = 0
        handles["i_pstrb"].value = 0
        handles["i_psel"].value = 1
        await FallingEdge(clock)
        handles["i_penable"].value = 1
        limit = env.cycle + 20 * env.sweep_cycles
        while True:
            await RisingEdge(clock)
            ready = env._sample_bit("o_pready")
            error = env._sample_bit("o_pslverr")
            data = env._sample_word("o_prdata")
            await FallingEdge(clock)
            edge = env.cycle
            if ready:
                break
            if edge > limit:
                env.fail("APB read never completed after the reset")
        handles["i_psel"].value = 0
        handles["i_penable"].value = 0
        if env.in_reset:
            early.append(f"o_pready high at cycle {edge}, in reset")
    await resetting
    env.log.info("reset released at cycle %d, intake open at %d, held APB read completed at "
                 "%d", env.reset_release_cycle, env.intake_cycle, edge)
    findings = Findings(env)
    stimulus = "read of ID held in its access phase from reset on"
    for text in early:
        findings.add(stimulus, "o_pready low in reset", text)
    # The register file answers during the sweep, within two cycles of the reset release
    completed = edge - env.reset_release_cycle
    findings.check(stimulus, "completion 1 to 2 cycles after the reset release",
                   "completion 1 to 2 cycles after the reset release" if 1 <= completed <= 2
                   else f"completion {completed} cycles after the reset release")
    findings.check(stimulus, error_text(0), error_text(error))
    findings.check(stimulus, hex(ID_VALUE), None if data is None else hex(data))
    findings.close("APB across reset")
    await env.run(HOP_READ, 8, 4)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_status_read_only(dut):
    """Erase failures retire superblocks until STATUS and POOL show read-only."""
    env = CflEnv(dut, test_seed("regs_status_read_only"), max_cycles=MAX_CYCLES)
    geometry = env.geometry
    reserve = read_write_registers(geometry.map_page_units)[REG_GC_RESERVE][0]
    retirements = read_only_retirements(geometry, reserve)
    failed = set()

    def new_superblock(op):
        sb = op.beats[0].sb
        if sb in failed:
            return False
        failed.add(sb)
        return True

    env.nand.fail_erase_when(new_superblock, count=retirements - 1)
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    await poll_retired(env, watch, retirements - 1)
    usable = geometry.superblocks - (retirements - 1)
    status = await read_status(env, watch)
    expected = STATUS_READ_ONLY if is_read_only(geometry, usable, reserve) else 0
    findings.check(f"STATUS with {retirements - 1} retired", hex(expected),
                   hex(status & STATUS_READ_ONLY))

    # One more retirement turns the block read-only. Write until a stream takes a
    # superblock and the erase ahead of it fails; writes around it may see either status
    env.nand.fail_erase_when(new_superblock)
    env.model.transition = True
    lba = 0
    retired = retirements - 1
    while retired < retirements and lba < geometry.user_lbas:
        await env.run(HOP_WRITE, lba, 256)
        lba += 256
        await env.run(HOP_FLUSH)
        free, retired = await read_pool(env, watch)
    free, retired = await poll_retired(env, watch, retirements)
    await env.drain()
    env.model.transition = False
    findings.check("POOL retired field", retirements, retired)
    status = await read_status(env, watch)
    usable = geometry.superblocks - retired
    expected = STATUS_READ_ONLY if is_read_only(geometry, usable, reserve) else 0
    findings.check(f"STATUS with {retired} retired", hex(expected),
                   hex(status & STATUS_READ_ONLY))
    env.log.info("cycle %d: STATUS %#x, POOL %d free %d retired", env.cycle, status, free,
                 retired)
    findings.close("read-only state")

    env.model.read_only = True
    for op in (HOP_WRITE, HOP_UNMAP):
        command = await env.run(op, 100, 4)
        if command.status != ST_READ_ONLY:
            env.fail(f"{command} answered {command.status} while read-only")
    await env.run(HOP_READ, 0, 8)
    env.expect_status_bits = STATUS_READ_ONLY
    seen = await env.check_counters()
    for name in ("ERASE_FAILS", "RETIRED"):
        if seen[name] == 0:
            env.fail(f"{name} stayed zero")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_status_gc_active(dut):
    """STATUS shows GC active from the pool falling to GC_START until it reaches GC_STOP."""
    env = CflEnv(dut, test_seed("regs_status_gc_active"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    superblocks = env.geometry.superblocks
    status = await read_status(env, watch)
    findings.check("STATUS with the pool above GC_START", 0, status & STATUS_GC_ACTIVE)

    # The streams take superblocks, so the pool falls to GC_START and never reaches GC_STOP
    await access(env, watch, REG_GC_START, superblocks - 1)
    await access(env, watch, REG_GC_STOP, superblocks)
    await env.run(HOP_WRITE, 0, 64)
    await env.run(HOP_FLUSH)
    free, _ = await read_pool(env, watch)
    if free > superblocks - 1:
        env.fail(f"pool of {free} never fell to GC_START {superblocks - 1}")
    status = await read_status(env, watch)
    findings.check(f"STATUS with {free} free, GC_START {superblocks - 1}, GC_STOP "
                   f"{superblocks}", hex(STATUS_GC_ACTIVE), hex(status & STATUS_GC_ACTIVE))

    # GC keeps running with GC_START below the pool, until the pool reaches GC_STOP
    await access(env, watch, REG_GC_START, 0)
    status = await read_status(env, watch)
    findings.check(f"STATUS with {free} free after GC_START = 0, GC_STOP {superblocks}",
                   hex(STATUS_GC_ACTIVE), hex(status & STATUS_GC_ACTIVE))

    # GC_STOP at the pool level stops it. No victim is in progress, as nothing is closed
    await access(env, watch, REG_GC_STOP, free)
    written = env.cycle
    for polls in range(CLEAR_POLLS):
        status = await read_status(env, watch)
        if not status & STATUS_GC_ACTIVE:
            break
    env.log.info("GC active cleared after %d STATUS reads, %d cycles", polls + 1,
                 env.cycle - written)
    findings.check(f"STATUS after GC_STOP = {free}, the pool level", 0,
                   status & STATUS_GC_ACTIVE)
    findings.close("GC active")
    for address, (reset_value, _) in read_write_registers(env.geometry.map_page_units).items():
        await access(env, watch, address, reset_value)
    await env.finish()


def newest_map_page(env, segment):
    """Flash unit of the segment's newest map page programmed since the reset."""
    newest = None
    for (die, plane, sb), block in env.nand.blocks.items():
        for page, records in block.pages.items():
            if not isinstance(records, list):
                continue
            for unit, record in enumerate(records):
                if record.oob.kind == 1 and record.oob.lba == segment and \
                        record.epoch == env.nand.epoch and \
                        (newest is None or record.seq > newest[0]):
                    newest = (record.seq, (die, plane, sb, page, unit))
    return None if newest is None else newest[1]


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_status_map_loss(dut):
    """A failed map page read sets map loss, and only a full CTRL write clears it."""
    env = CflEnv(dut, test_seed("regs_status_map_loss"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    seg = env.geometry.seg_entries
    segments = env.geometry.segments
    lost_segment = 5

    # Write every segment, then cycle through them so that each is written back
    for segment in range(segments):
        await env.run(HOP_WRITE, segment * seg, 8)
    await env.run(HOP_FLUSH)
    for _ in range(2):
        for segment in range(segments):
            await env.run(HOP_READ, segment * seg + env.rng.randrange(8), 1)
    for segment in range(segments):
        if segment != lost_segment:
            await env.run(HOP_READ, segment * seg + 1, 1)
    await env.quiesce()
    location = newest_map_page(env, lost_segment)
    if location is None:
        env.fail(f"segment {lost_segment} has no map page in flash")
    env.nand.fail_read(*location)
    env.log.info("cycle %d: map page of segment %d at %s fails its reads", env.cycle,
                 lost_segment, location)

    # The miss finds the page unreadable, and every entry of the segment is LOST
    env.model.mark_lost(range(lost_segment * seg, (lost_segment + 1) * seg))
    command = await env.run(HOP_READ, lost_segment * seg, 4)
    findings.check("READ of the lost segment", "MEDIA_ERROR", STATUS_NAMES[command.status])
    status = await read_status(env, watch)
    findings.check("STATUS after a failed map page read",
                   hex(STATUS_SWEEP_DONE | STATUS_FLASH_LIVE | STATUS_MAP_LOSS), hex(status))

    # A CTRL write with a partial strobe or without the bit leaves the flag set
    transfer = await access(env, watch, REG_CTRL, CTRL_CLEAR_MAP_LOSS, strobe=0x1)
    findings.check("CTRL.CLEAR_MAP_LOSS with strobe 0x1", "PSLVERR", error_text(transfer.error))
    status = await read_status(env, watch)
    findings.check("STATUS after the partial CTRL write", hex(STATUS_MAP_LOSS),
                   hex(status & STATUS_MAP_LOSS))
    await access(env, watch, REG_CTRL, 0)
    status = await read_status(env, watch)
    findings.check("STATUS after CTRL = 0", hex(STATUS_MAP_LOSS), hex(status & STATUS_MAP_LOSS))

    # A full write clears it. The specification gives no latency for the clear, so a few
    # reads are allowed and the latency is logged
    transfer = await access(env, watch, REG_CTRL, CTRL_CLEAR_MAP_LOSS)
    written = transfer.cycle
    for reads in range(1, CLEAR_POLLS + 1):
        status = await read_status(env, watch)
        if not status & STATUS_MAP_LOSS:
            break
    env.log.info("map loss read clear on STATUS read %d, %d cycles after the CTRL write",
                 reads, env.cycle - written)
    findings.check(f"STATUS within {CLEAR_POLLS} reads of CTRL.CLEAR_MAP_LOSS", 0,
                   status & STATUS_MAP_LOSS)

    # Entries stay LOST until rewritten, without raising map loss again
    command = await env.run(HOP_READ, lost_segment * seg + 2, 4)
    findings.check("READ of lost LBAs after the clear", "MEDIA_ERROR",
                   STATUS_NAMES[command.status])
    await env.run(HOP_WRITE, lost_segment * seg, 8)
    command = await env.run(HOP_READ, lost_segment * seg, 8)
    findings.check("READ of rewritten lost LBAs", "OK", STATUS_NAMES[command.status])
    status = await read_status(env, watch)
    findings.check("STATUS at the end", hex(STATUS_SWEEP_DONE | STATUS_FLASH_LIVE),
                   hex(status & ~STATUS_GC_ACTIVE))
    seen = await env.check_counters()
    findings.check("READ_FAILS after a failed map page read", 0, seen["READ_FAILS"])
    findings.close("map loss")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_status_key_loaded(dut):
    """A key load through CTRL.ROTATE ends with the key loaded, EPOCH 1 and GENERATION 1."""
    env = CflEnv(dut, test_seed("regs_status_key_loaded"), max_cycles=MAX_CYCLES)
    await env.start()
    watch = ApbWatch(env)
    findings = Findings(env)
    status = await read_status(env, watch)
    findings.check("key state after reset", 0, (status & STATUS_KEY_MASK) >> STATUS_KEY_SHIFT)
    key = env.rng.randbytes(32)
    nonce = env.rng.getrandbits(32)
    for index, word in enumerate(key_words(key)):
        await access(env, watch, REG_KEY0 + 4 * index, word)
    await access(env, watch, REG_KEY_NONCE, nonce)
    await access(env, watch, REG_CTRL, CTRL_ROTATE)
    rotation = env.model.rotate(key, nonce)
    written = env.cycle
    states = set()
    while env.cycle - written < 5_000:
        status = await read_status(env, watch)
        state = (status & STATUS_KEY_MASK) >> STATUS_KEY_SHIFT
        states.add(state)
        if state == KEY_LOADED:
            break
    env.log.info("key states seen after CTRL.ROTATE: %s", sorted(states))
    findings.check("key state within 5,000 cycles of CTRL.ROTATE", KEY_LOADED, state)
    transfer = await access(env, watch, REG_EPOCH)
    findings.check("EPOCH after the first key load", 1, transfer.rdata)
    transfer = await access(env, watch, REG_GENERATION)
    findings.check("GENERATION after the first key load", 1, transfer.rdata)
    findings.close("key load")
    env.model.rotation_done(rotation)
    env.expect_status_bits = KEY_LOADED << STATUS_KEY_SHIFT
    await env.run(HOP_WRITE, 0, 4)
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def regs_counter_events(dut):
    """Error counters driven above zero and compared with what the testbench caused."""
    env = CflEnv(dut, test_seed("regs_counter_events"), max_cycles=MAX_CYCLES)
    await env.start()
    seg = env.geometry.seg_entries

    # Seventeen dirty segments evict segment 0, whose writeback then waits unprogrammed in
    # the map stream's open die group, so the miss to it fills by SLOT_READ
    for segment in range(17):
        await env.run(HOP_WRITE, segment * seg + 1, 1)
    await env.run(HOP_READ, 0, 2)

    # Illegal commands and a busy tag
    for op, lba, length in ((HOP_ILLEGAL, 0, 1), (HOP_READ, 0, 0),
                            (HOP_WRITE, env.geometry.user_lbas, 1)):
        await env.run(op, lba, length)
    env.hold_rsp = True
    holder = await env.submit(HOP_READ, 40, 4)
    await wait_cycles(100)
    dropped = await env.submit(HOP_WRITE, 40, 1, tag=holder.cmd.tag, busy_tag=True)
    await wait_cycles(100)
    env.hold_rsp = False
    await holder.wait()
    await dropped.wait()

    # Stray completions
    for _ in range(2):
        env.inject_unknown_completion()
        await wait_cycles(20)

    # A failed unit read and a unit with another LBA's OOB
    # Thirteen units leave the second die group short, so the FLUSH pads it
    await env.run(HOP_WRITE, 200, 13)
    await env.run(HOP_FLUSH)
    env.inject_read_error(203, ST_MEDIA_ERROR)
    env.inject_read_error(209, ST_INTEGRITY)
    await env.run(HOP_READ, 200, 8)
    await env.run(HOP_READ, 208, 4)

    seen = await env.check_counters()
    zero = [name for name in ("INVALID_COMMANDS", "BUSY_TAG_DROPS", "UNKNOWN_COMPLETIONS",
                              "READ_FAILS", "INTEGRITY_ERRORS", "PROG_PAD_UNITS",
                              "MAP_WRITEBACKS") if not seen[name]]
    if zero:
        env.fail(f"counters the test drove stayed zero: {zero}")

    # The register table counts map page READs without SLOT_READs, and writebacks as they
    # are streamed out, which the counts taken so far tell apart
    counts = env.nand.counts
    programmed = counts["map"] // env.geometry.map_page_units
    env.log.info("%d map page READs, %d SLOT_READs, %d writebacks streamed, %d programmed",
                 counts["map_reads"], counts["slot_reads"], env.writeback_frames, programmed)
    if not counts["slot_reads"] or env.writeback_frames == programmed:
        env.fail("no SLOT_READ, or every streamed writeback programmed, so the map counters "
                 "are not told apart")
    findings = Findings(env)
    findings.check("MAP_READS after a fill by SLOT_READ", counts["map_reads"],
                   seen["MAP_READS"])
    findings.check("MAP_WRITEBACKS with a writeback streamed but not programmed",
                   env.writeback_frames, seen["MAP_WRITEBACKS"])
    findings.close("map counters")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 2), timeout_unit="ns")
async def regs_counter_program_fail(dut):
    """A host program failure, its retirement walk, and a CAS lost to a host overwrite."""
    env = CflEnv(dut, test_seed("regs_counter_program_fail"), max_cycles=MAX_CYCLES * 2)
    await env.start()
    watch = ApbWatch(env)
    left = env.nand.fail_program_when(lambda op: program_has(op, pool=POOL_HOST) and
                                      op.beats[0].page >= 2)

    # Hold the flash side at the first relocation program, so that host writes of its
    # LBAs are answered before its program is done and its CASes must fail
    relocated = []

    def hold_relocation(op):
        if relocated or op.op != FOP_PROGRAM or not program_has(op, pool=POOL_GC):
            return
        env.nand.paused = True
        for beat in op.beats:
            for unit in range(4):
                if beat.unit_mask >> unit & 1 and beat.slots[unit].pool == POOL_GC:
                    relocated.append(beat.oobs[unit].lba)

    async def overwrite_relocated():
        while not relocated:
            await wait_cycles(10)
        targets = sorted(set(relocated))[:4]
        env.log.info("cycle %d: relocation program of LBAs %s held, overwriting %s",
                     env.cycle, sorted(set(relocated)), targets)
        commands = [await env.submit(HOP_WRITE, lba, 1) for lba in targets]
        for _ in range(500):
            if all(command.response is not None for command in commands):
                break
            await wait_cycles(10)
        answered = all(command.response is not None for command in commands)
        env.nand.paused = False
        return answered

    env.nand.on_descriptor.append(hold_relocation)
    overwrite = cocotb.start_soon(overwrite_relocated())
    lba = 0
    while left[0] and lba < 4_096:
        await env.run(HOP_WRITE, lba, 64)
        lba += 64
    if left[0]:
        env.fail("no host program of page 2 or above was offered")
    await env.run(HOP_FLUSH)
    await poll_retired(env, watch, 1)
    answered = await overwrite
    if not answered:
        env.fail("host overwrites of held relocations were not answered with the flash held")
    await env.quiesce()
    seen = await env.check_counters()
    zero = [name for name in ("PROGRAM_FAILS", "RETIRED", "GC_VICTIMS", "GC_RELOCATIONS",
                              "GC_CAS_FAILS", "PROG_GC_UNITS") if not seen[name]]
    if zero:
        env.fail(f"counters the program failure should raise stayed zero: {zero}")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 4), timeout_unit="ns")
async def regs_counter_map_loss_cleared(dut):
    """Victims that hold counts of LOST entries are cleared, erased and counted."""
    env = CflEnv(dut, test_seed("regs_counter_map_loss_cleared"), max_cycles=MAX_CYCLES * 4,
                 stall_cycles=100_000)
    await env.start()
    watch = ApbWatch(env)
    seg = env.geometry.seg_entries
    segments = env.geometry.segments
    superblocks = env.geometry.superblocks

    # Two superblocks of data in segment 0, then dirty every other segment so that
    # segment 0 is written back, and read them so that it stays evicted
    for lba in range(0, seg, 256):
        await env.run(HOP_WRITE, lba, 256)
    await env.run(HOP_FLUSH)
    for segment in range(1, segments):
        await env.run(HOP_WRITE, segment * seg, 1)
    await env.run(HOP_FLUSH)
    for segment in range(1, segments):
        await env.run(HOP_READ, segment * seg, 1)
    await env.quiesce()
    location = newest_map_page(env, 0)
    if location is None:
        env.fail("segment 0 has no map page in flash")

    # Superblocks whose valid counts hold segment 0's entries
    where = {}
    for (_, _, sb), block in env.nand.blocks.items():
        for records in block.pages.values():
            if isinstance(records, list):
                for record in records:
                    where[record.content] = sb
    leftover = {where[env.model.data[lba]] for lba in range(seg) if lba in env.model.data}
    env.log.info("segment 0 data lies in superblocks %s", sorted(leftover))

    # The map page of segment 0 fails, so its entries are LOST and map loss is set
    env.nand.fail_read(*location)
    env.model.mark_lost(range(seg))
    command = await env.run(HOP_READ, 0, 1)
    if command.status != ST_MEDIA_ERROR:
        env.fail(f"READ of a LOST entry answered {STATUS_NAMES[command.status]}")
    status = await read_status(env, watch)
    if not status & STATUS_MAP_LOSS:
        env.fail(f"STATUS {status:#x} without map loss after a failed map page read")

    # Record the victims walked from here on by their summary reads. A victim is
    # released into the pool unerased, so its erase can come much later
    walked = set()

    def summary_read(op):
        if op.op == FOP_READ and any(
                slot.pool == POOL_META and slot.index // 4 in GC_SUMMARY_MSLOTS
                for beat in op.beats for slot in beat.slots):
            walked.add(op.beats[0].sb)
    env.nand.on_descriptor.append(summary_read)

    # Start GC by taking more superblocks, and run until a victim has been cleared
    await access(env, watch, REG_GC_START, superblocks - 1)
    await access(env, watch, REG_GC_STOP, superblocks)
    lba = seg
    cleared = 0
    while not cleared and lba + 256 <= 4 * seg:
        await env.run(HOP_WRITE, lba, 256)
        lba += 256
        cleared = await env.read_counter(COUNTER_INDEX["MAP_LOSS_CLEARED"])
    for _ in range(200):
        if cleared:
            break
        await wait_cycles(500)
        cleared = await env.read_counter(COUNTER_INDEX["MAP_LOSS_CLEARED"])
    env.log.info("cycle %d: MAP_LOSS_CLEARED %d", env.cycle, cleared)
    if not cleared:
        env.fail("GC cleared no leftover count under map loss")

    # Every walked victim is released by the time the final checks have stopped GC, and
    # each that held counts of LOST entries is cleared
    def walked_leftover(seen):
        victims = leftover & walked
        walked_leftover.__doc__ = (f"{len(victims)}, the victims {sorted(victims)} that "
                                   f"held counts of LOST entries")
        return seen == len(victims)
    env.counter_overrides["MAP_LOSS_CLEARED"] = walked_leftover
    env.expect_status_bits = STATUS_MAP_LOSS
    await env.finish()
