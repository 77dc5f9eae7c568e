"""Program failures aimed at one stream, and the retirement that follows."""

from .gc_traffic import gc_traffic, wait_cycles

RETIRE_POLLS = 200
POLL_CYCLES = 1_000


class FailedProgram:
    """Fails the first program that predicate picks, and remembers it."""

    def __init__(self, env, predicate, label):
        self.env = env
        self.label = label
        self.predicate = predicate
        self.op = None
        self.cycle = None
        env.nand.fail_program_when(self._match)

    def _match(self, op):
        if self.op is not None or not self.predicate(op):
            return False
        self.op = op
        self.cycle = self.env.cycle
        first = op.beats[0]
        self.env.log.info("cycle %d: failing %s %s (superblock %d, page %d, die %d)",
                          self.env.cycle, self.label, op.name(), first.sb, first.page, op.die)
        return True

    @property
    def sb(self):
        return None if self.op is None else self.op.beats[0].sb


async def wait_retired(env, count, lbas=None):
    """Poll POOL until count superblocks are retired, with traffic over lbas if given."""
    retired = 0
    for _ in range(RETIRE_POLLS):
        free, retired = await env.read_pool()
        if retired >= count:
            env.log.info("cycle %d: POOL shows %d free, %d retired", env.cycle, free, retired)
            return retired
        if lbas:
            await gc_traffic(env, lbas, 100, report_every=0)
        else:
            await wait_cycles(POLL_CYCLES)
    env.fail(f"POOL shows {retired} retired superblocks, expected {count}")
    return retired


def check_failed(env, expected):
    """The flash saw programs fail in exactly the expected superblocks."""
    failed = sorted(env.nand.failed_program_sbs)
    if failed != sorted(expected):
        env.fail(f"superblocks {failed} failed a program, expected {sorted(expected)}")
    env.log.info("failed superblocks %s", failed)
