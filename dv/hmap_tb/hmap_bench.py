"""Host-held map unit testbench: every neighbour of cfl_hmap around one cycle loop."""

import hashlib
import hmac
import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge

from tb.traffic import test_seed

CLOCK_PERIOD_PS = 2778
SUBREGION_LBAS = 4096
HM_SLOTS = 64

# Encodings of cfl_pkg
L2P_UNMAPPED, L2P_MAPPED, L2P_BUFFERED, L2P_LOST = range(4)
HFB_NONE, HFB_TAG, HFB_TYPE, HFB_SUBREGION, HFB_DIRTY = range(5)
REASONS = {HFB_NONE: "pass", HFB_TAG: "TAG", HFB_TYPE: "TYPE", HFB_SUBREGION: "SUBREGION",
           HFB_DIRTY: "DIRTY"}
HMC_EXPORT, HMC_DEACTIVATE = 0, 1
ST_OK, ST_NO_SLOT, ST_ROTATE_KEY = 0, 5, 6
STATUS_NAMES = {ST_OK: "OK", ST_NO_SLOT: "NO_SLOT", ST_ROTATE_KEY: "ROTATE_KEY"}
KEY_UNSET, KEY_LOADED, KEY_ROTATING = range(3)


class BenchError(AssertionError):
    """A check of the host-map testbench failed."""


def l2p(kind, value=0):
    return (kind << 30) | value


def mac_of(key, nonce, lba, epoch, generation, entry):
    """First 8 bytes of HMAC-SHA-256 over the big-endian message."""
    message = (nonce.to_bytes(4, "big") + lba.to_bytes(4, "big") + epoch.to_bytes(2, "big")
               + generation.to_bytes(2, "big") + entry.to_bytes(4, "big"))
    return int.from_bytes(hmac.new(key, message, hashlib.sha256).digest()[:8], "big")


def pack_entry(mac, epoch, generation, entry):
    return (mac << 64) | (epoch << 48) | (generation << 32) | entry


def unpack_entry(word):
    return word >> 64, (word >> 48) & 0xFFFF, (word >> 32) & 0xFFFF, word & 0xFFFFFFFF


class Verify:
    """One verify request and its answer."""

    def __init__(self, uid, lba, entry, note):
        self.uid = uid
        self.lba = lba
        self.entry = entry
        self.note = note
        self.taken = None
        self.answered = None
        self.passed = None
        self.reason = None
        self.epoch = None
        self.done = Event()


class Command:
    """One EXPORT or DEACTIVATE and its response."""

    def __init__(self, op, tag, subregion):
        self.op = op
        self.tag = tag
        self.subregion = subregion
        self.taken = None
        self.status = None
        self.answered = None
        self.beats = []
        self.done = Event()


class HmapBench:
    """Drives cfl_hmap and keeps what came back."""

    def __init__(self, dut, name, max_cycles, mac_latency=None):
        self.dut = dut
        self.name = name
        self.max_cycles = max_cycles
        self.mac_latency = mac_latency
        self.rng = random.Random(test_seed(name))
        self.log = logging.getLogger(f"cocotb.hmap.{name}")
        self.cycle = 0
        self.errors = []
        self.running = False

        # Rates of the unit's outputs that the testbench takes
        self.hmr_rate = 0.7
        self.beat_rate = 0.8
        self.xrd_rate = 0.8
        self.hint_rate = 0.3

        # L2P as the export reads it, and the read latency per segment
        self.table = {}
        self.resident = set()
        self.answers = {}
        self.segment_free = {}

        # Ports the testbench drives
        self.verifies = deque()
        self.verify_current = None
        self.verify_waiting = {}
        self.commands = deque()
        self.command_current = None
        self.command_active = deque()
        self.dirty = deque()
        self.dirty_current = None
        self.rotates = deque()
        self.rotate_current = None

        # What came back
        self.hints = []
        self.joins = 0
        self.join_epoch = None
        self.read_epoch = 0
        self.beats = []
        self.beats_total = 0
        self.exported_entries = {}
        self.export_reads = 0
        self.uid_next = 0

        # A reference model that follows the transfers, if a test keeps one
        self.observer = None

        # Key as software staged it and as the unit uses it
        self.key = None
        self.nonce = None
        self.epoch = 0

    # Signals

    def word(self, name):
        try:
            return int(getattr(self.dut, name).value)
        except ValueError:
            self.fail(f"{name} is unknown")

    def drive(self, name, value):
        getattr(self.dut, name).value = value

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        if not self.errors:
            self.log.error(text)
        self.errors.append(text)
        raise BenchError(text)

    def check(self):
        if self.errors:
            raise BenchError(self.errors[0])

    # Start and wait

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_PERIOD_PS, unit="ps").start())
        for name in ("i_hvr_valid", "i_hmc_valid", "i_hmr_ready", "i_hint_ready",
                     "i_dirty_valid", "i_xrd_ready", "i_xrd_rsp_valid", "i_epoch",
                     "i_exp_tready", "i_rotate_valid"):
            self.drive(name, 0)
        for name in ("i_hvr", "i_hmc", "i_dirty_lba", "i_xrd_rsp_lba", "i_xrd_rsp_entry",
                     "i_stage_key", "i_stage_nonce"):
            self.drive(name, 0)
        self.drive("i_hint_threshold", 1024)
        # Only the behavioral pipes take a latency
        if self.mac_latency is not None and hasattr(self.dut.u_mac, "latency"):
            self.dut.u_mac.latency.value = self.mac_latency
        self.drive("i_rst_n", 0)
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        self.drive("i_rst_n", 1)
        await RisingEdge(self.dut.i_clk)
        self.running = True
        cocotb.start_soon(self._engine())
        self.log.info("reset released")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)
            self.check()

    async def wait_for(self, condition, what, limit=200_000):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.i_clk)
            self.check()
            if self.cycle - start > limit:
                self.fail(f"no {what} within {limit} cycles")

    # Requests

    def verify(self, lba, entry, note=""):
        request = Verify(self.uid_next, lba, entry, note)
        self.uid_next = (self.uid_next + 1) % 64
        self.verifies.append(request)
        return request

    def signed_entry(self, lba, kind_entry, generation, epoch=None, key=None, nonce=None):
        epoch = self.epoch if epoch is None else epoch
        key = self.key if key is None else key
        nonce = self.nonce if nonce is None else nonce
        mac = mac_of(key, nonce, lba, epoch, generation, kind_entry)
        return pack_entry(mac, epoch, generation, kind_entry)

    def command(self, op, tag, subregion):
        command = Command(op, tag, subregion)
        self.commands.append(command)
        return command

    def set_dirty(self, lba):
        done = Event()
        self.dirty.append((lba, done))
        return done

    def rotate(self, key, nonce):
        done = Event()
        self.rotates.append((key, nonce, done))
        return done

    async def export(self, subregion, tag=1):
        command = self.command(HMC_EXPORT, tag, subregion)
        await self.wait_for(command.done.is_set, f"response to EXPORT of {subregion}")
        return command

    async def deactivate(self, subregion, tag=2):
        command = self.command(HMC_DEACTIVATE, tag, subregion)
        await self.wait_for(command.done.is_set, f"response to DEACTIVATE of {subregion}")
        return command

    async def load_key(self, key, nonce):
        done = self.rotate(key, nonce)
        await self.wait_for(done.is_set, "end of the rotation")
        return done

    # The cycle loop

    async def _engine(self):
        edge = RisingEdge(self.dut.i_clk)
        while True:
            await edge
            self.cycle += 1
            try:
                self._edge()
            except BenchError:
                return

    def _edge(self):
        cycle = self.cycle
        if cycle > self.max_cycles:
            self.fail(f"cycle budget of {self.max_cycles} spent")
        self._sample(cycle)
        self._drive(cycle)

    def _sample(self, cycle):
        # The end of a rotation, ahead of a command taken in its first cycle
        busy = getattr(self, "rotate_busy", None)
        if busy and cycle > self.rotate_taken + 1 and self.word("o_key_state") == KEY_LOADED:
            self.key, self.nonce, done = busy
            self.epoch = self.word("o_epoch")
            self.rotate_busy = None
            done.set()
            if self.observer:
                self.observer.rotation_done()

        # Verify requests and answers
        if self.verify_current and self.word("o_hvr_ready"):
            request = self.verify_current
            request.taken = cycle
            if request.uid in self.verify_waiting:
                self.fail(f"unit {request.uid} sent twice")
            self.verify_waiting[request.uid] = request
            self.verify_current = None
        if self.word("o_hvr_rsp_valid"):
            answer = self.word("o_hvr_rsp")
            uid, passed, reason, epoch = answer >> 5, (answer >> 4) & 1, (answer >> 1) & 7, \
                answer & 1
            request = self.verify_waiting.pop(uid, None)
            if request is None:
                self.fail(f"answer for unit {uid}, which waits for none")
            if passed != (reason == HFB_NONE):
                self.fail(f"answer for unit {uid} has pass {passed} with reason {reason}")
            if passed:
                if self.join_epoch is None:
                    self.fail(f"unit {uid} passed without an epoch join")
                if epoch != self.join_epoch:
                    self.fail(f"unit {uid} joined epoch {self.join_epoch}, answer says {epoch}")
            request.answered = cycle
            request.passed = bool(passed)
            request.reason = reason
            request.epoch = epoch
            request.done.set()
            if self.observer:
                self.observer.answered(request)
        self.join_epoch = None
        if self.word("o_hjoin_valid"):
            self.joins += 1
            self.join_epoch = self.read_epoch

        # Commands, responses and beats
        if self.command_current and self.word("o_hmc_ready"):
            self.command_current.taken = cycle
            self.command_active.append(self.command_current)
            if self.observer:
                self.observer.command_taken(self.command_current)
            self.command_current = None
        if self.word("o_exp_tvalid") and self.beat_ready:
            if not self.command_active or self.command_active[0].op != HMC_EXPORT:
                self.fail("export beat without an export")
            export = self.command_active[0]
            export.beats.append((self.word("o_exp_tdata"), self.word("o_exp_tlast"), cycle))
            lba = export.subregion * SUBREGION_LBAS + len(export.beats) - 1
            self.exported_entries.setdefault(lba, []).append(export.beats[-1][0])
            self.beats_total += 1
        if self.word("o_hmr_valid") and self.hmr_ready:
            response = self.word("o_hmr")
            if not self.command_active:
                self.fail("response without a command")
            command = self.command_active.popleft()
            command.status = response & 0xF
            command.answered = cycle
            if response >> 4 != command.tag:
                self.fail(f"response tag {response >> 4}, command tag {command.tag}")
            command.done.set()
            if self.observer:
                self.observer.responded(command)
        if self.word("o_hint_valid") and self.hint_ready:
            self.hints.append((self.word("o_hint_subregion"), cycle))
            if self.observer:
                self.observer.hint(self.hints[-1][0])

        # Dirty-bit sets
        if self.dirty_current and self.word("o_dirty_ready"):
            self.dirty_current[1].set()
            if self.observer:
                self.observer.dirty_set(self.dirty_current[0])
            self.dirty_current = None

        # Export reads
        if self.word("o_xrd_valid") and self.xrd_ready:
            lba = self.word("o_xrd_lba")
            self._schedule_read(lba, cycle)

        # Rotation
        if self.rotate_current and self.word("o_rotate_ready"):
            self.rotate_taken = cycle
            self.rotate_busy = self.rotate_current
            self.rotate_current = None
            if self.observer:
                self.observer.rotation_started()

    def _schedule_read(self, lba, cycle):
        # Answers of one segment keep their order; a cold segment waits for a fill
        segment = lba // 1024
        delay = 3 + self.rng.randrange(3)
        if segment not in self.resident:
            delay += 100 + self.rng.randrange(200)
            self.resident.add(segment)
        due = max(cycle + delay, self.segment_free.get(segment, 0) + 1)
        self.segment_free[segment] = due
        self.answers.setdefault(segment, deque()).append((due, lba))
        self.export_reads += 1

    def _drive(self, cycle):
        rng = self.rng

        # Sources
        if self.verify_current is None and self.verifies:
            self.verify_current = self.verifies.popleft()
            request = self.verify_current
            self.drive("i_hvr", (request.uid << 155) | (request.lba << 128) | request.entry)
        self.drive("i_hvr_valid", 1 if self.verify_current else 0)
        if self.command_current is None and self.commands:
            self.command_current = self.commands.popleft()
            command = self.command_current
            self.drive("i_hmc", (command.op << 20) | (command.tag << 15) | command.subregion)
        self.drive("i_hmc_valid", 1 if self.command_current else 0)
        if self.dirty_current is None and self.dirty:
            self.dirty_current = self.dirty.popleft()
            self.drive("i_dirty_lba", self.dirty_current[0])
        self.drive("i_dirty_valid", 1 if self.dirty_current else 0)
        if self.rotate_current is None and self.rotates:
            self.rotate_current = self.rotates.popleft()
            key, nonce, _ = self.rotate_current
            self.drive("i_stage_key", int.from_bytes(key, "big"))
            self.drive("i_stage_nonce", nonce)
        self.drive("i_rotate_valid", 1 if self.rotate_current else 0)

        # Random readies
        self.hmr_ready = rng.random() < self.hmr_rate
        self.beat_ready = rng.random() < self.beat_rate
        self.xrd_ready = rng.random() < self.xrd_rate
        self.hint_ready = rng.random() < self.hint_rate
        self.drive("i_hmr_ready", int(self.hmr_ready))
        self.drive("i_exp_tready", int(self.beat_ready))
        self.drive("i_xrd_ready", int(self.xrd_ready))
        self.drive("i_hint_ready", int(self.hint_ready))

        # One export read answer per cycle, any segment whose head is due
        due = [segment for segment, queue in self.answers.items() if queue and queue[0][0] <= cycle]
        if due:
            segment = rng.choice(due)
            _, lba = self.answers[segment].popleft()
            self.drive("i_xrd_rsp_valid", 1)
            self.drive("i_xrd_rsp_lba", lba)
            self.drive("i_xrd_rsp_entry", self.table.get(lba, 0))
        else:
            self.drive("i_xrd_rsp_valid", 0)

        # The map's read epoch flips now and then
        if rng.random() < 0.01:
            self.read_epoch ^= 1
        self.drive("i_epoch", self.read_epoch)

    # Checks

    def check_export(self, command, generation, complete=True, keys=None):
        """Every beat signed under the current key, in LBA order, tlast on the last."""
        key, nonce, key_epoch = keys or (self.key, self.nonce, self.epoch)
        base = command.subregion * SUBREGION_LBAS
        if complete and len(command.beats) != SUBREGION_LBAS:
            self.fail(f"export of {command.subregion} sent {len(command.beats)} beats")
        for index, (word, last, cycle) in enumerate(command.beats):
            lba = base + index
            mac, epoch, beat_generation, entry = unpack_entry(word)
            expect_entry = self.table.get(lba, 0)
            if entry != expect_entry:
                self.fail(f"beat {index} carries L2P {entry:#x}, table holds {expect_entry:#x}")
            if epoch != key_epoch or beat_generation != generation:
                self.fail(f"beat {index} has epoch {epoch} generation {beat_generation}, "
                          f"expected {key_epoch} and {generation}")
            expect_mac = mac_of(key, nonce, lba, epoch, generation, entry)
            if mac != expect_mac:
                self.fail(f"beat {index} MAC {mac:#018x}, expected {expect_mac:#018x}")
            if bool(last) != (index == len(command.beats) - 1):
                self.fail(f"beat {index} of {len(command.beats)} has tlast {last}")
        if command.beats and command.answered <= command.beats[-1][2]:
            self.fail("export response before its last beat was taken")

    def fill_subregion(self, subregion, mapped_share=0.8):
        base = subregion * SUBREGION_LBAS
        for lba in range(base, base + SUBREGION_LBAS):
            if self.rng.random() < mapped_share:
                self.table[lba] = l2p(L2P_MAPPED, self.rng.randrange(1 << 28))
            else:
                kind = self.rng.choice((L2P_UNMAPPED, L2P_BUFFERED, L2P_LOST))
                self.table[lba] = l2p(kind, 0 if kind != L2P_BUFFERED else self.rng.randrange(256))


class SlotModel:
    """Slots, generations and dirty bits as the specification gives them.

    A command's effect is applied when the unit takes it, and until its response a
    verify of its subregion may see the state before or after it. A verify may
    end with the outcome of any state it was pending across.
    """

    def __init__(self, bench, threshold):
        self.bench = bench
        self.threshold = threshold
        self.slot_of = {}
        self.generation = {}
        self.dirty = {}
        self.next_generation = 1
        self.exhausted = False
        self.flux = {}
        self.pending = []
        self.hints_pending = set()
        self.expected_status = {}
        self.exports = {}
        self.outcomes = {}
        self.recent_dirty = deque(maxlen=64)
        self.cut = set()

    # Outcome of one verify in the state now, or in a subregion's state before
    # the command in flight
    def outcome(self, lba, word, before=False):
        bench = self.bench
        mac, epoch, generation, entry = unpack_entry(word)
        if (bench.key is None or epoch != bench.epoch
                or mac != mac_of(bench.key, bench.nonce, lba, epoch, generation, entry)):
            return HFB_TAG
        if entry >> 30 != L2P_MAPPED:
            return HFB_TYPE
        subregion = lba // SUBREGION_LBAS
        if before and subregion in self.flux:
            held, dirty = self.flux[subregion]
        else:
            held, dirty = self.generation.get(subregion), self.dirty.get(subregion, set())
        if held != generation:
            return HFB_SUBREGION
        if lba % SUBREGION_LBAS in dirty:
            return HFB_DIRTY
        return HFB_NONE

    @staticmethod
    def _widen(allowed):
        # A slot that changes after the subregion check passed fails the recheck
        # at the dirty-bit read, so the reason is DIRTY
        if HFB_SUBREGION in allowed and allowed & {HFB_NONE, HFB_DIRTY}:
            allowed.add(HFB_DIRTY)

    def verify(self, lba, word, note):
        request = self.bench.verify(lba, word, note)
        allowed = {self.outcome(lba, word), self.outcome(lba, word, before=True)}
        self._widen(allowed)
        self.pending.append((request, allowed))
        return request

    def _changed(self):
        for request, allowed in self.pending:
            allowed.add(self.outcome(request.lba, request.entry))
            self._widen(allowed)

    def answered(self, request):
        for index, (pending, allowed) in enumerate(self.pending):
            if pending is request:
                del self.pending[index]
                self.outcomes[request.reason] = self.outcomes.get(request.reason, 0) + 1
                if request.reason not in allowed:
                    self.bench.fail(f"verify of LBA {request.lba} ({request.note}) answered "
                                    f"{REASONS[request.reason]}, model allows "
                                    + ", ".join(REASONS[reason] for reason in sorted(allowed)))
                return

    def rotation_started(self):
        self.cut.update(self.expected_status)

    def rotation_done(self):
        self.slot_of.clear()
        self.generation.clear()
        self.dirty.clear()
        self.hints_pending.clear()
        self.next_generation = 1
        self.exhausted = False
        self._changed()

    def command_taken(self, command):
        command.keys = (self.bench.key, self.bench.nonce, self.bench.epoch)
        subregion = command.subregion
        self.flux[subregion] = (self.generation.get(subregion),
                                set(self.dirty.get(subregion, set())))
        if command.op == HMC_DEACTIVATE:
            self.expected_status[command] = ST_OK
            slot = self.slot_of.pop(subregion, None)
            self.generation.pop(subregion, None)
            self.dirty.pop(subregion, None)
            self.hints_pending.discard(slot)
        elif self.bench.key is None or self.exhausted:
            self.expected_status[command] = ST_ROTATE_KEY
        else:
            slot = self.slot_of.get(subregion)
            if slot is None:
                free = sorted(set(range(HM_SLOTS)) - set(self.slot_of.values()))
                slot = free[0] if free else None
            if slot is None:
                self.expected_status[command] = ST_NO_SLOT
            else:
                self.expected_status[command] = ST_OK
                self.slot_of[subregion] = slot
                self.generation[subregion] = self.next_generation
                self.exports[command] = self.next_generation
                self.dirty[subregion] = set()
                self.hints_pending.discard(slot)
                self.exhausted = self.next_generation == 0xFFFF
                self.next_generation = (self.next_generation + 1) & 0xFFFF
        self._changed()

    def responded(self, command):
        self.flux.pop(command.subregion, None)
        expected = self.expected_status.pop(command)
        allowed = {expected}
        if command in self.cut:
            self.cut.discard(command)
            if command.op == HMC_EXPORT:
                allowed.add(ST_ROTATE_KEY)
        if command.status not in allowed:
            self.bench.fail(f"command on subregion {command.subregion} answered "
                            f"{STATUS_NAMES.get(command.status, command.status)}, model gives "
                            f"{STATUS_NAMES[expected]}")
        generation = self.exports.pop(command, None)
        if generation is not None:
            self.bench.check_export(command, generation, complete=command.status == ST_OK,
                                    keys=command.keys)
            if command.beats and not command.beats[-1][1]:
                self.bench.fail("export ended without tlast")
        elif command.beats:
            self.bench.fail(f"{STATUS_NAMES[command.status]} export sent beats")

    def dirty_set(self, lba):
        self.recent_dirty.append(lba)
        subregion = lba // SUBREGION_LBAS
        if subregion in self.flux:
            self.bench.fail("testbench set a dirty bit of a subregion in flux")
        if subregion not in self.generation:
            return
        dirty = self.dirty[subregion]
        if lba % SUBREGION_LBAS not in dirty:
            if len(dirty) == self.threshold:
                self.hints_pending.add(self.slot_of[subregion])
            dirty.add(lba % SUBREGION_LBAS)
        self._changed()

    def hint(self, subregion):
        slot = self.slot_of.get(subregion)
        if slot in self.hints_pending:
            self.hints_pending.discard(slot)
        elif subregion not in self.flux:
            self.bench.fail(f"hint for subregion {subregion}, which has none pending")
