"""HMAC pipe testbench: one cycle loop that offers jobs and rekeys and checks every result."""

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge
from cryptography.hazmat.primitives import hashes, hmac

from tb.traffic import test_seed, timeout_ns

CLOCK_PERIOD_PS = 2778
PIPES = 4
ID_W = 8
KEY_BYTES = 32
MESSAGE_BYTES = 16
MAC_BYTES = 8

# Each pipe runs an inner and an outer block of 64 rounds and one feed-forward
# cycle each, so it takes a job every PIPE_CYCLES cycles. A job or key is
# registered for one cycle before its first block starts, and results and the
# rekey's done pulse leave from a register one cycle after the last block.
BLOCK_CYCLES = 64 + 1
PIPE_CYCLES = 2 * BLOCK_CYCLES
MAC_LATENCY = PIPE_CYCLES + 2
REKEY_LATENCY = PIPE_CYCLES + 2

INPUTS = ["i_rst_n", "i_job_valid", "i_job_message", "i_job_id", "i_rekey_valid", "i_rekey_key"]

__all__ = ["MAC_LATENCY", "PIPES", "PIPE_CYCLES", "REKEY_LATENCY", "Job", "Rekey", "ShaBench",
           "expected_mac", "timeout_ns"]


class BenchError(Exception):
    """A check of the cycle loop failed."""


def expected_mac(key, message):
    """First eight bytes of HMAC-SHA-256, from the cryptography package."""
    mac = hmac.HMAC(key, hashes.SHA256())
    mac.update(message)
    return mac.finalize()[:MAC_BYTES]


class Job:
    """One job on the job port and its result."""

    def __init__(self, message, job_id, note=""):
        self.message = message
        self.job_id = job_id
        self.note = note
        self.taken = None
        self.key = None
        self.result_cycle = None
        self.mac = None
        self.lost = False
        self.done = Event()

    def __repr__(self):
        return f"job {self.job_id} ({self.message.hex()}{', ' + self.note if self.note else ''})"


class Rekey:
    """One rekey on the rekey port."""

    def __init__(self, key, note=""):
        self.key = key
        self.note = note
        self.taken = None
        self.done_cycle = None
        self.lost = False
        self.done = Event()


class ShaBench:
    """Drives cfl_hmap_mac each cycle and checks it against HMAC from the cryptography package.

    Every cycle the bench compares o_job_ready, o_rekey_ready and o_idle with a
    model of the four pipes: a pipe is busy for PIPE_CYCLES cycles from the job
    it takes, a job is in flight until its result has left, and a rekey is in
    flight until its done pulse.
    """

    def __init__(self, dut, name, max_cycles):
        self.dut = dut
        self.name = name
        self.seed = test_seed(name)
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger(f"cocotb.sha.{name}")
        self.max_cycles = max_cycles
        self.handles = {}
        self.driven = {}
        self.cycle = 0
        self.errors = []
        self.cycle_event = Event()

        # Ports
        self.offer = deque()
        self.offer_rate = 1.0
        self.job_on_port = None
        self.rekey_on_port = None

        # Pipe model
        self.in_flight = deque()
        self.take_cycles = deque()
        self.rekey_in_flight = None
        self.key = None

        # Reset
        self.reset_plan = None
        self.in_reset = False
        self.reset_edges = 0
        self.reset_left = 0
        self.release_cycle = None

        # Results
        self.finished = []
        self.unchecked = 0
        self.rekeys_done = 0
        self.most_in_flight = 0
        self.ready_mismatch_shown = 0

    # Signals

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = getattr(self.dut, name)
            self.handles[name] = handle
        return handle

    def read(self, name):
        try:
            return int(self.handle(name).value)
        except ValueError:
            self.fail(f"{name} is unknown")

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.handle(name).value = value
            self.driven[name] = value

    def fail(self, message):
        raise BenchError(message)

    # Start, reset and waiting

    async def start(self, reset_cycles=4):
        """Start the clock and reset the unit."""
        self.log.info("HMAC testbench seed %d", self.seed)
        for name in INPUTS:
            self.drive(name, 0)
        cocotb.start_soon(Clock(self.handle("i_clk"), CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._engine())
        await self.reset(reset_cycles)

    async def reset(self, cycles=4, first_job=None, first_rekey=None):
        """Reset for some cycles, offering first_job and first_rekey from the release on.

        Jobs and a rekey in flight are lost. The stored midstates count as
        unknown until the next rekey.
        """
        self.reset_plan = (cycles, first_job, first_rekey)
        while self.reset_plan is not None or self.in_reset:
            await self.next_cycle()

    async def next_cycle(self):
        """Wait for the cycle loop to finish one edge."""
        await self.cycle_event.wait()
        if self.errors:
            raise AssertionError(self.errors[0])

    async def cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def wait_for(self, condition, what, limit=None):
        limit = self.max_cycles if limit is None else limit
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"cycle {self.cycle}: no {what} within {limit} cycles")
            await self.next_cycle()

    async def drain(self):
        """Wait until every offered job and rekey has finished."""
        await self.wait_for(lambda: not self.offer and self.job_on_port is None
                            and self.rekey_on_port is None and not self.in_flight
                            and self.rekey_in_flight is None, "drain")
        await self.cycles(2)

    # Traffic

    def random_message(self):
        return self.rng.randbytes(MESSAGE_BYTES)

    def random_key(self):
        return self.rng.randbytes(KEY_BYTES)

    def queue_job(self, message=None, job_id=None, note=""):
        """Queue one job for the job port, returning it."""
        if message is None:
            message = self.random_message()
        if job_id is None:
            job_id = self.rng.getrandbits(ID_W)
        job = Job(message, job_id, note)
        self.offer.append(job)
        return job

    def queue_jobs(self, count):
        return [self.queue_job() for _ in range(count)]

    def request_rekey(self, key=None, note=""):
        """Put a rekey on the rekey port, where it stays until taken."""
        if self.rekey_on_port is not None:
            raise AssertionError("a rekey is already offered")
        rekey = Rekey(self.random_key() if key is None else key, note)
        self.rekey_on_port = rekey
        return rekey

    async def rekey(self, key=None, note=""):
        rekey = self.request_rekey(key, note)
        await self.wait_for(rekey.done.is_set, "rekey done")
        return rekey

    async def run_jobs(self, jobs):
        for job in jobs:
            await self.wait_for(job.done.is_set, f"result of {job}")

    # The cycle loop

    async def _engine(self):
        edge = RisingEdge(self.handle("i_clk"))
        while True:
            await edge
            self.cycle += 1
            try:
                self._edge()
            except (BenchError, ValueError, AttributeError) as error:
                self.errors.append(f"cycle {self.cycle}: {error}")
                self.log.error("cycle %d: %s", self.cycle, error)
                event, self.cycle_event = self.cycle_event, Event()
                event.set()
                return
            event, self.cycle_event = self.cycle_event, Event()
            event.set()

    def _edge(self):
        if self.cycle > self.max_cycles:
            self.fail(f"cycle budget of {self.max_cycles} spent")
        if self.reset_plan is not None:
            self._assert_reset()
            return
        if self.in_reset:
            self._reset_cycle()
            return
        if self.release_cycle is None:
            return
        self._sample()
        self._drive_ports()

    def _assert_reset(self):
        cycles, first_job, first_rekey = self.reset_plan
        self.reset_plan = None
        lost = len(self.in_flight) + (self.rekey_in_flight is not None)
        for job in self.in_flight:
            job.lost = True
            job.done.set()
        if self.rekey_in_flight is not None:
            self.rekey_in_flight.lost = True
            self.rekey_in_flight.done.set()
        self.in_flight.clear()
        self.take_cycles.clear()
        self.rekey_in_flight = None
        self.key = None
        if self.job_on_port is not None:
            self.offer.appendleft(self.job_on_port)
            self.job_on_port = None
        self.rekey_on_port = first_rekey
        if first_job is not None:
            self.offer.appendleft(first_job)
            self.job_on_port = self.offer.popleft()
        self.in_reset = True
        self.reset_edges = 0
        self.reset_left = cycles
        self.drive("i_rst_n", 0)
        self._drive_ports()
        self.log.info("cycle %d: reset asserted for %d cycles, %d jobs or rekeys lost",
                      self.cycle, cycles, lost)

    def _reset_cycle(self):
        # Readies stay low in every reset cycle, and the registered outputs
        # are clear from the second cycle on
        self.reset_edges += 1
        for name in ("o_job_ready", "o_rekey_ready"):
            if self.read(name):
                self.fail(f"{name} high in reset")
        if self.reset_edges >= 2:
            for name in ("o_mac_valid", "o_rekey_done"):
                if self.read(name):
                    self.fail(f"{name} high in reset")
        self.reset_left -= 1
        if self.reset_left <= 0:
            self.in_reset = False
            self.release_cycle = self.cycle
            self.drive("i_rst_n", 1)
            self.log.info("cycle %d: reset released", self.cycle)

    def _sample(self):
        cycle = self.cycle
        job_valid = self.driven["i_job_valid"]
        rekey_valid = self.driven["i_rekey_valid"]
        job_ready = self.read("o_job_ready")
        rekey_ready = self.read("o_rekey_ready")
        idle = self.read("o_idle")
        mac_valid = self.read("o_mac_valid")
        rekey_done = self.read("o_rekey_done")

        # Rekey done pulse
        rekey = self.rekey_in_flight
        if rekey_done:
            if rekey is None:
                self.fail("rekey done without a rekey in flight")
            if cycle != rekey.taken + REKEY_LATENCY:
                self.fail(f"rekey done {cycle - rekey.taken} cycles after the rekey, "
                          f"not {REKEY_LATENCY}")
            rekey.done_cycle = cycle
            self.rekey_in_flight = None
            self.key = rekey.key
            self.rekeys_done += 1
            self.log.info("cycle %d: rekey done%s", cycle, f" ({rekey.note})" if rekey.note else "")
            rekey.done.set()
        elif rekey is not None and cycle >= rekey.taken + REKEY_LATENCY:
            self.fail(f"no rekey done {REKEY_LATENCY} cycles after the rekey")

        # Readies and idle against the pipe model
        while self.take_cycles and self.take_cycles[0] < cycle - MAC_LATENCY:
            self.take_cycles.popleft()
        busy_pipes = sum(1 for taken in self.take_cycles if taken > cycle - PIPE_CYCLES)
        rekey_busy = self.rekey_in_flight is not None
        expect_idle = not rekey_busy and not self.take_cycles
        expect_job_ready = not rekey_valid and not rekey_busy and busy_pipes < PIPES
        for name, seen, expect in (("o_idle", idle, expect_idle),
                                   ("o_rekey_ready", rekey_ready, expect_idle),
                                   ("o_job_ready", job_ready, expect_job_ready)):
            if seen != int(expect):
                self.fail(f"{name} is {seen} with {busy_pipes} pipes busy, "
                          f"{len(self.take_cycles)} jobs in the last {MAC_LATENCY} cycles, "
                          f"rekey {'in flight' if rekey_busy else 'offered' if rekey_valid else 'none'}")

        # Results leave in job order, a fixed latency after the job
        if mac_valid:
            if not self.in_flight:
                self.fail("result without a job in flight")
            job = self.in_flight.popleft()
            self._check_result(job, cycle)
        elif self.in_flight and cycle >= self.in_flight[0].taken + MAC_LATENCY:
            self.fail(f"no result for {self.in_flight[0]} {MAC_LATENCY} cycles after it was taken")

        # Handshakes
        if job_valid and job_ready:
            job = self.job_on_port
            job.taken = cycle
            job.key = self.key
            self.in_flight.append(job)
            self.take_cycles.append(cycle)
            self.job_on_port = None
            self.most_in_flight = max(self.most_in_flight, busy_pipes + 1)
        if rekey_valid and rekey_ready:
            rekey = self.rekey_on_port
            rekey.taken = cycle
            self.rekey_in_flight = rekey
            self.rekey_on_port = None
            self.log.info("cycle %d: rekey taken%s", cycle, f" ({rekey.note})" if rekey.note else "")

    def _check_result(self, job, cycle):
        result_id = self.read("o_mac_id")
        mac = self.read("o_mac").to_bytes(MAC_BYTES, "big")
        if cycle != job.taken + MAC_LATENCY:
            self.fail(f"result of {job} {cycle - job.taken} cycles after it, not {MAC_LATENCY}")
        if result_id != job.job_id:
            self.fail(f"result ID {result_id}, expected {job}")
        if job.key is None:
            self.unchecked += 1
            self.log.info("cycle %d: %s taken with no key loaded since reset, MAC %s not checked",
                          cycle, job, mac.hex())
        else:
            expected = expected_mac(job.key, job.message)
            if mac != expected:
                self.fail(f"MAC of {job} under key {job.key.hex()} is {mac.hex()}, "
                          f"expected {expected.hex()}")
        job.result_cycle = cycle
        job.mac = mac
        self.finished.append(job)
        job.done.set()

    def _drive_ports(self):
        # Offer the next job, holding it until taken
        if self.job_on_port is None and self.offer and self.rng.random() < self.offer_rate:
            self.job_on_port = self.offer.popleft()
        job = self.job_on_port
        if job is None:
            self.drive("i_job_valid", 0)
            self.drive("i_job_message", self.rng.getrandbits(8 * MESSAGE_BYTES))
            self.drive("i_job_id", self.rng.getrandbits(ID_W))
        else:
            self.drive("i_job_valid", 1)
            self.drive("i_job_message", int.from_bytes(job.message, "big"))
            self.drive("i_job_id", job.job_id)

        rekey = self.rekey_on_port
        if rekey is None:
            self.drive("i_rekey_valid", 0)
            self.drive("i_rekey_key", self.rng.getrandbits(8 * KEY_BYTES))
        else:
            self.drive("i_rekey_valid", 1)
            self.drive("i_rekey_key", int.from_bytes(rekey.key, "big"))

    # Summary

    def finish(self):
        if self.errors:
            raise AssertionError(self.errors[0])
        checked = len(self.finished) - self.unchecked
        self.log.info("%d results checked, %d not checked, %d rekeys, at most %d jobs in flight, "
                      "%d cycles", checked, self.unchecked, self.rekeys_done, self.most_in_flight,
                      self.cycle)
