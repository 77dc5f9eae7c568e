"""Host-mapped read rate and export time against the targets."""

import cocotb
from cocotb.triggers import Timer

from model.encodings import FOP_READ, HOP_FLUSH, HOP_READ, HOP_WRITE, POOL_HOST, ST_OK, TAGS
from model.hmap_model import PASS
from tb.env import CLOCK_PERIOD_PS, CflEnv
from tb.traffic import test_seed, timeout_ns

MAX_CYCLES = 1_200_000
KEY = bytes(range(60, 92))
NONCE = 0x8000_0001
READ_TARGET_CYCLES = 150
EXPORT_TARGET_CYCLES = 160_000
WARMUP_READS = 64
MEASURED_READS = 1024
CACHE_SLOTS = 16


class ReadIssue:
    """Cycles at which host READ descriptors leave."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        env.nand.on_descriptor.append(self._descriptor)

    def _descriptor(self, op):
        if op.op == FOP_READ and any(slot.pool == POOL_HOST for beat in op.beats
                                     for slot in beat.slots):
            units = sum(1 for beat in op.beats for unit in range(4)
                        if beat.unit_mask >> unit & 1)
            self.cycles.extend([self.env.cycle] * units)


async def prepare(env):
    """Write and export subregions 0 and 1, then make their segments cold."""
    await env.load_key(KEY, NONCE)
    for start in range(0, 8192, 256):
        await env.submit(HOP_WRITE, start, 256)
    await env.drain()
    await env.run(HOP_FLUSH)
    entries = {}
    for subregion in (0, 1):
        entries.update(env.exported_entries(await env.export(subregion * 4096)))

    # Touch as many other segments as the cache holds, so that none of these is resident
    seg = env.geometry.seg_entries
    first = 8192 // seg
    for segment in range(first, first + CACHE_SLOTS):
        await env.submit(HOP_READ, segment * seg, 1)
    await env.drain()
    await env.quiesce()
    return entries


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_read_rate(dut):
    """HMREADs on every tag over cold segments: one read issued per 150 cycles, no fallback."""
    env = CflEnv(dut, test_seed("hmap_read_rate"), max_cycles=MAX_CYCLES)
    await env.start()
    entries = await prepare(env)
    issue = ReadIssue(env)
    map_reads = env.nand.counts["map_reads"]
    lbas = sorted(entries)
    reads = []
    for _ in range(WARMUP_READS + MEASURED_READS):
        lba = env.rng.choice(lbas)
        reads.append(await env.hmread(lba, entries[lba]))
    for command in reads:
        await command.wait()
    env.check()

    # Rate over the measured reads, each with all tags busy while it was issued
    window = issue.cycles[WARMUP_READS:]
    rate = (window[-1] - window[0]) / (len(window) - 1)
    env.log.info("TARGET host-mapped reads: %d reads issued, %.1f cycles per read over the "
                 "last %d (target %d), %d map reads during the run, tags %d", len(issue.cycles),
                 rate, len(window), READ_TARGET_CYCLES,
                 env.nand.counts["map_reads"] - map_reads, TAGS)
    if any(command.expectation.hm_read.outcomes != {PASS} for command in reads):
        env.fail("the model does not let every fresh entry pass")
    seen = await env.check_fallbacks()
    if any(seen.values()):
        env.fail(f"fresh entries fell back: {seen}")
    if env.nand.counts["map_reads"] != map_reads:
        env.fail(f"{env.nand.counts['map_reads'] - map_reads} map reads on the host-mapped path")
    if rate > READ_TARGET_CYCLES:
        env.fail(f"host-mapped read rate {rate:.1f} cycles per read, target "
                 f"{READ_TARGET_CYCLES}")
    await env.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def hmap_export_time(dut):
    """A 4,096-entry export while HMREADs arrive at half the target rate."""
    env = CflEnv(dut, test_seed("hmap_export_time"), max_cycles=MAX_CYCLES)
    await env.start()
    entries = await prepare(env)
    reading = True
    reads = []

    async def reader():
        lbas = [lba for lba in entries if lba < 4096]
        while reading:
            lba = env.rng.choice(lbas)
            reads.append(await env.hmread(lba, entries[lba]))
            await Timer(2 * READ_TARGET_CYCLES * CLOCK_PERIOD_PS, unit="ps")

    task = cocotb.start_soon(reader())
    await Timer(5_000 * CLOCK_PERIOD_PS, unit="ps")
    export = await env.export(4096)
    reading = False
    await task
    for command in reads:
        await command.wait()
    env.check()
    took = export.answered - export.accepted
    env.log.info("TARGET export: 4,096 entries in %d cycles from acceptance to response "
                 "(target %d), %d HMREADs at one per %d cycles alongside", took,
                 EXPORT_TARGET_CYCLES, len(reads), 2 * READ_TARGET_CYCLES)
    if export.status != ST_OK:
        env.fail(f"{export} answered {export.status}")
    await env.check_fallbacks()
    if took > EXPORT_TARGET_CYCLES:
        env.fail(f"export took {took} cycles, target {EXPORT_TARGET_CYCLES}")
    await env.finish()
