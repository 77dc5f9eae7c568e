"""Random host traffic."""

import zlib

import cocotb
from cocotb.triggers import Timer

from model.encodings import FOP_PROGRAM, HOP_FLUSH, HOP_READ, HOP_UNMAP, HOP_WRITE, POOL_HOST

# Keep the host data path tests' writes, overwrites included, below the point where GC
# starts at its reset thresholds, so that they stay short
WRITE_BUDGET = 20_000


def test_seed(name):
    """Seed of one test, fixed by the run's seed and the test's name."""
    return (cocotb.RANDOM_SEED ^ zlib.crc32(name.encode())) & 0xFFFFFFFF


def timeout_ns(cycles):
    """Simulated time of a cycle budget, with margin, for cocotb's own timeout."""
    return int(cycles * 2.778 * 1.5) + 100_000


class Mix:
    """Weights of the operations and the length distribution of random commands."""

    def __init__(self, write=4, read=4, unmap=1, flush=0.2, long_share=0.05, short_max=16):
        self.weights = [(HOP_WRITE, write), (HOP_READ, read), (HOP_UNMAP, unmap),
                        (HOP_FLUSH, flush)]
        self.long_share = long_share
        self.short_max = short_max

    def pick(self, rng):
        total = sum(weight for _, weight in self.weights)
        point = rng.random() * total
        for op, weight in self.weights:
            point -= weight
            if point < 0:
                return op
        return self.weights[-1][0]

    def length(self, rng):
        if rng.random() < self.long_share:
            return rng.choice([256, rng.randint(17, 256)])
        return rng.randint(1, self.short_max)


async def random_traffic(env, commands, mix=None, lba_low=0, lba_high=None, hot=None,
                         write_budget=WRITE_BUDGET, report_every=200):
    """Issue random commands back to back and wait for all of them.

    hot, if given, is a list of LBAs that about half of the commands start at, so that
    reads, writes and unmaps meet on the same LBAs while in flight.
    """
    rng = env.rng
    mix = mix or Mix()
    if lba_high is None:
        lba_high = env.geometry.user_lbas
    issued = []
    written = 0
    for number in range(commands):
        op = mix.pick(rng)
        length = mix.length(rng)
        if hot and rng.random() < 0.5:
            lba = rng.choice(hot)
        else:
            lba = rng.randrange(lba_low, lba_high)
        length = max(1, min(length, lba_high - lba))
        if op == HOP_WRITE:
            if env.model.write_id + length > write_budget:
                op = HOP_READ
            else:
                written += length
        if op == HOP_FLUSH:
            command = await env.submit(HOP_FLUSH)
        else:
            command = await env.submit(op, lba, length)
        issued.append(command)
        if report_every and (number + 1) % report_every == 0:
            env.log.info("cycle %d: %d of %d random commands issued, %d units written",
                         env.cycle, number + 1, commands, written)
    for command in issued:
        await command.wait()
    env.check()
    return written


class ReserveWatch:
    """Fails if the host stream waits for a free superblock while the reserve holds.

    The ports show it as host data accepted but not yet in any program, at least a
    die group of it, no host PROGRAM issued for limit cycles, and a POOL sample in that
    time at or below GC_RESERVE, where the host stream may not take a superblock.
    """

    def __init__(self, env, reserve, limit, period=1_000, stop_at_first=True):
        self.env = env
        self.reserve = reserve
        self.limit = limit
        self.period = period
        self.stop_at_first = stop_at_first
        self.violations = []
        self.issued = 0
        self.last_program = env.cycle
        self.host_groups = {}
        self.host_sb = None
        self.low = None
        self.samples = 0
        self.at_reserve = []
        self.running = True
        env.nand.on_descriptor.append(self._descriptor)
        self.task = cocotb.start_soon(self._run())

    def _descriptor(self, op):
        if op.op != FOP_PROGRAM:
            return
        host = sum(1 for beat in op.beats for slot in beat.slots if slot.pool == POOL_HOST)
        if host:
            self.issued += host
            self.last_program = self.env.cycle
            self.host_sb = op.beats[0].sb
            self.host_groups[self.host_sb] = self.host_groups.get(self.host_sb, 0) + 1

    def host_sb_full(self):
        """The latest host superblock has had a program issued for every die group."""
        geometry = self.env.geometry
        return self.host_groups.get(self.host_sb, 0) >= geometry.dies * geometry.pages

    async def _run(self):
        env = self.env
        group = env.geometry.units_per_die_group
        while self.running:
            free, _ = await env.read_pool()
            self.samples += 1
            self.low = free if self.low is None else min(self.low, free)
            accepted = env.model.counters["HOST_WRITE_UNITS"]
            waiting = accepted - self.issued >= group and \
                env.cycle - self.last_program >= self.limit
            if free <= self.reserve:
                self.at_reserve.append(env.cycle)
                if waiting:
                    message = (f"host stream waits for a free superblock: "
                               f"{accepted - self.issued} accepted host units in "
                               f"no program, none issued for {env.cycle - self.last_program} "
                               f"cycles, POOL {free} at or below the reserve of "
                               f"{self.reserve}, latest host superblock "
                               f"{'full' if self.host_sb_full() else 'not full'}")
                    if self.stop_at_first:
                        env.fail(message)
                    if not self.violations:
                        env.log.error("cycle %d: %s", env.cycle, message)
                    self.violations.append((env.cycle, self.host_sb_full()))
            await Timer(self.period * 2778, unit="ps")

    def stop(self):
        self.running = False
