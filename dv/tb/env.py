"""Curitiba-FTL top-level testbench environment."""

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge, Timer
from cocotb_bus.bus import Bus
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from model.cfl_model import (COUNTER_INDEX, COUNTERS, ID_VALUE, REG_AGING_LIMIT, REG_CTRL,
                             REG_EPOCH, REG_GC_LOW, REG_GC_RESERVE, REG_GC_START, REG_GC_STOP,
                             REG_GENERATION, REG_GEOMETRY, REG_HINT_THRESHOLD, REG_ID, REG_KEY0,
                             REG_KEY_NONCE, REG_POOL, REG_STATUS, REG_WL_INTERVAL, REG_WL_LIMIT,
                             FtlModel, counter_address, open_streams)
from model.encodings import (FCK_DONE, FOP_PROGRAM, FOP_READ, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD,
                             HOP_READ, HOP_WRITE, L2P, L2P_BUFFERED, L2P_LOST, L2P_MAPPED,
                             L2P_UNMAPPED, MSLOT_SUMMARY_BASE, MSLOT_WBT_BASE, OOB_DATA,
                             POOL_HOST, POOL_META, PPA, ST_INTEGRITY, ST_OK, ST_ROTATE_KEY,
                             STATUS_NAMES, SUBREGION_LBAS, SUMMARY_MSLOTS, TAGS, TEST_GEOMETRY,
                             WB_ENTRIES, Completion, Descriptor, HostCommand, HostResponse,
                             l2p_entry)
from model.hmap_model import KEY_LOADED, KEY_ROTATING, entry_mac, key_words, split_entry
from model.nand_model import NandModel, Timing
from model.slots import ZERO, HostSlotAllocator, SlotStore, data_signature, describe

from . import probes

CLOCK_PERIOD_PS = 2778
STATUS_GC_ACTIVE = 1 << 3
STATUS_MAP_LOSS = 1 << 4
STATUS_KEY_SHIFT = 5
STATUS_KEY_MASK = 0x3 << STATUS_KEY_SHIFT
STATUS_EXHAUSTED = 1 << 7
CTRL_ROTATE = 1 << 0
CTRL_CLEAR_MAP_LOSS = 1 << 1
CLEAR_POLLS = 20
ROTATION_LIMIT = 20_000
GC_SETTLE_LIMIT = 2_000_000

REGISTER_NAMES = {"gc_start": REG_GC_START, "gc_stop": REG_GC_STOP,
                  "gc_reserve": REG_GC_RESERVE, "wl_limit": REG_WL_LIMIT,
                  "gc_low": REG_GC_LOW, "wl_interval": REG_WL_INTERVAL,
                  "aging_limit": REG_AGING_LIMIT}


class TestbenchError(AssertionError):
    """A check of the testbench failed."""


class Command:
    """One host command as the testbench issues it."""

    serial_count = 0

    def __init__(self, cmd, signatures=None, note=""):
        Command.serial_count += 1
        self.serial = Command.serial_count
        self.cmd = cmd
        self.signatures = signatures
        self.note = note
        self.accepted = None
        self.answered = None
        self.expectation = None
        self.response = None
        self.reset_lost = False
        self.done = Event()

    @property
    def status(self):
        return None if self.response is None else self.response.status

    async def wait(self):
        await self.done.wait()
        return self

    def __str__(self):
        return f"#{self.serial} {self.cmd}"


class Backpressure:
    """Probability that a ready or valid controlled by the testbench is high in a cycle."""

    def __init__(self, rsp=1.0, fdesc=1.0, mout=1.0, exp=1.0, cmd=1.0, fcomp=1.0):
        self.rsp = rsp
        self.fdesc = fdesc
        self.mout = mout
        self.exp = exp
        self.cmd = cmd
        self.fcomp = fcomp

    @classmethod
    def random(cls, ready=0.3):
        """Readies high with probability ready, commands and completions offered 70%."""
        return cls(rsp=ready, fdesc=ready, mout=ready, exp=ready, cmd=0.7, fcomp=0.7)


class StreamPorts(AxiStreamBus):
    """An AXI4-Stream whose port names carry i_ and o_ prefixes."""

    def __init__(self, entity, prefix, outputs, inputs):
        names = {}
        for signal in outputs:
            names[signal] = f"o_{prefix}_{signal}"
        for signal in inputs:
            names[signal] = f"i_{prefix}_{signal}"
        optional = {signal: name for signal, name in names.items() if signal != "tdata"}
        Bus.__init__(self, entity, None, {"tdata": names["tdata"]}, optional_signals=optional)


class CflEnv:
    def __init__(self, dut, seed, geometry=TEST_GEOMETRY, timing=None, backpressure=None,
                 max_cycles=200_000, stall_cycles=None, allow_erased_reads=False):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.seed = seed
        self.rng = random.Random(seed)
        self.geometry = geometry
        self.timing = timing or Timing()
        self.backpressure = backpressure or Backpressure()
        self.max_cycles = max_cycles
        if stall_cycles is None:
            stall_cycles = 20_000 + self.timing.cycles(2_000_000)
        self.stall_cycles = stall_cycles

        self.slots = SlotStore()
        self.nand = NandModel(geometry, self.slots, self.timing,
                              allow_erased_reads=allow_erased_reads)
        self.nand.on_descriptor.append(self._pin_slots)
        self.nand.on_final.append(self._unpin_slots)
        self.model = FtlModel(geometry)
        self.allocator = HostSlotAllocator()

        self.cycle = 0
        self.in_reset = False
        self.reset_edges = 0
        self.queue = deque()
        self.in_flight = {}
        self.tag_free_cycle = [-1] * TAGS
        self.reserved_tags = set()
        self.freed = Event()
        self.driven = {}
        self.cmd_driving = None
        self.fcomp_driving = None
        self.min_sent = False
        self.flash_live = False
        self.idle_hold_until = 0
        self.fcomp_ready_seen = False
        self.stale_drops = 0
        self.stale_beats = {"completion": 0, "metadata": 0}
        self.first_stale = {}
        self.unknown_completions = 0
        self.last_progress = 0
        self.last_report = 0
        self.responses = 0
        self.accepted = 0
        self.descriptor_count = 0
        self.writeback_frames = 0
        self.summary_frames = 0
        self.hold_fdesc = False
        self.hold_rsp = False
        self.write_latency_max = 0
        self.apb_lock = Lock()
        self.failed_page_error = None
        self.fdesc_offered = None
        self.diagnosed = None
        self.counter_overrides = {}
        self.expect_status_bits = 0
        self.errors = []
        self.held = {}
        self.apb = None
        self.sweep_cycles = None
        self.reset_release_cycle = None
        self.reset_plan = None
        self.reset_requested = False
        self.reset_event = None
        self.reset_left = 0
        self.intake_seen = False
        self.intake_cycle = None
        self.first_command = None
        self.rsp_offered = None
        self.exports = deque()
        self.export_beats = 0
        self.export_beat_cycle = None
        self.export_log = []
        self.relocations_seen = 0

        self._handles()
        self._streams()
        self.model.oob_check = self._hmread_oob_ok
        self.nand.on_final.append(self._relocated)

    # Set-up

    def _handles(self):
        dut = self.dut
        names = ["i_clk", "i_rst_n", "i_cmd_valid", "o_cmd_ready", "i_cmd", "o_rsp_valid",
                 "i_rsp_ready", "o_rsp", "o_fdesc_valid", "i_fdesc_ready", "o_fdesc",
                 "i_fcomp_valid", "o_fcomp_ready", "i_fcomp", "i_flash_idle", "o_exp_tvalid",
                 "i_exp_tready", "o_exp_tdata", "o_exp_tlast", "o_mout_tvalid",
                 "i_mout_tready", "o_mout_tdata", "o_mout_tlast", "o_mout_tdest",
                 "i_min_tvalid", "o_min_tready", "i_min_tdata", "i_min_tlast", "i_min_tid",
                 "i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot",
                 "o_pready", "o_prdata", "o_pslverr"]
        self.h = {name: getattr(dut, name) for name in names}

        # Read single bits as text through the simulator object where cocotb exposes it,
        # because building a Logic value each time costs most of a cycle's Python time
        self.read_bit = {}
        for name, handle in self.h.items():
            raw = getattr(getattr(handle, "_handle", None), "get_signal_val_binstr", None)
            self.read_bit[name] = raw if raw is not None else \
                (lambda handle=handle: str(handle.value))

    def _streams(self):
        dut = self.dut
        clock = self.h["i_clk"]
        mout_bus = StreamPorts(dut, "mout", ["tvalid", "tdata", "tlast", "tdest"], ["tready"])
        min_bus = StreamPorts(dut, "min", ["tready"], ["tvalid", "tdata", "tlast", "tid"])
        # Take whole 128-bit beats, so each beat is one signal access
        self.mout = AxiStreamSink(mout_bus, clock, byte_size=128)
        self.min = AxiStreamSource(min_bus, clock, byte_size=128)
        for stream in (self.mout, self.min):
            stream.log.setLevel(logging.WARNING)

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.h[name].value = value
            self.driven[name] = value

    async def start(self, reset_cycles=8, first=None):
        """Start the clock, reset the block and return once it takes commands."""
        self.log.info("seed %d, flash timing scale %g", self.seed, self.timing.scale)
        for name in ["i_cmd_valid", "i_rsp_ready", "i_fdesc_ready", "i_fcomp_valid",
                     "i_psel", "i_penable", "i_pwrite",
                     "i_pstrb", "i_pprot", "i_paddr", "i_pwdata", "i_cmd", "i_fcomp",
                     "i_exp_tready"]:
            self._drive(name, 0)
        self._drive("i_flash_idle", 1)
        self._drive("i_rst_n", 0)
        self.mout.pause = True

        # Hold both streams in reset until the first release, because their
        # drivers sample tready and tvalid at every edge and a netlist run
        # from unknown values leaves them unknown until reset is sampled
        self.mout.assert_reset(True)
        self.min.assert_reset(True)
        Clock(self.h["i_clk"], CLOCK_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
        cocotb.start_soon(self._engine())
        return await self.reset(reset_cycles, first=first)

    # Reset

    async def reset(self, cycles=8, hold_idle=0, first=None):
        """Reset the block and return once it takes commands.

        first is an optional (op, lba, length) offered from reset on, so that it is
        accepted in the first cycle after the sweep; it is returned once accepted.
        hold_idle keeps i_flash_idle low for that many cycles after the release.
        """
        self.check()
        self.reset_plan = {"cycles": cycles, "hold_idle": hold_idle, "first": first}
        self.reset_requested = True
        self.reset_event = Event()
        await self.reset_event.wait()
        self.check()
        return self.first_command

    def _assert_reset(self):
        plan = self.reset_plan
        self.reset_requested = False
        self.log.info("cycle %d: reset asserted for %d cycles", self.cycle, plan["cycles"])
        self._drive("i_rst_n", 0)
        self.reset_left = plan["cycles"]
        self.reset_edges = 0
        self.in_reset = True
        self._drive("i_cmd_valid", 0)
        self._drive("i_fcomp_valid", 0)
        self._drive("i_rsp_ready", 0)
        self._drive("i_fdesc_ready", 0)
        self.cmd_driving = None
        self.fcomp_driving = None
        self.fdesc_offered = None
        self.held = {}
        self.mout.pause = True
        self._drive("i_exp_tready", 0)
        self.mout.assert_reset(True)
        self.exports.clear()
        self.export_beats = 0
        self.rsp_offered = None
        self.relocations_seen = 0

        # Forget every command from before the reset
        for command in list(self.in_flight.values()) + list(self.queue):
            command.reset_lost = True
            command.done.set()
        self.in_flight.clear()
        self.queue.clear()
        self.reserved_tags.clear()
        self.model.reset()
        self.nand.reset()
        self.allocator.release_all()
        self.flash_live = False
        self.fcomp_ready_seen = False
        self.intake_seen = False
        self.stale_drops = 0
        self.stale_beats = {"completion": 0, "metadata": 0}
        self.first_stale = {}
        self.unknown_completions = 0
        self.writeback_frames = 0
        self.summary_frames = 0
        self.tag_free_cycle = [-1] * TAGS
        self.freed.set()

        self.first_command = None
        if plan["first"] is not None:
            op, lba, length = plan["first"]
            tag = self.rng.randrange(TAGS)
            self.first_command = self._build(op, lba, length, tag, 0, "first after reset",
                                             slots=True)
            self.reserved_tags.add(tag)
            self.queue.append(self.first_command)

    def _release_reset(self):
        self.mout.assert_reset(False)
        self.min.assert_reset(False)
        self.idle_hold_until = self.cycle + self.reset_plan["hold_idle"]
        self._drive("i_rst_n", 1)
        self.in_reset = False
        self.reset_release_cycle = self.cycle
        self.last_progress = self.cycle
        self.log.info("cycle %d: reset released", self.cycle)

    def _intake_open(self):
        """Called at the first edge after a reset where the intake is ready."""
        self.intake_seen = True
        self.intake_cycle = self.cycle
        self.sweep_cycles = self.cycle - self.reset_release_cycle
        self.log.info("cycle %d: intake ready %d cycles after reset", self.cycle,
                      self.sweep_cycles)
        self.reset_plan = None
        self.reset_event.set()

    # Host side

    def _free_tag(self, tag):
        return (tag not in self.in_flight and tag not in self.reserved_tags
                and self.tag_free_cycle[tag] < self.cycle)

    def free_tags(self):
        return [tag for tag in range(TAGS) if self._free_tag(tag)]

    async def submit(self, op, lba=0, length=1, tag=None, busy_tag=False, entry=0, note=""):
        """Queue one command and return it without waiting for its response.

        With busy_tag the command reuses a tag that is in flight, so the block must drop it.
        """
        self.check()
        if busy_tag:
            if tag not in self.in_flight:
                self.fail(f"tag {tag} is not in flight, so it cannot be sent as busy")
            command = self._build(op, lba, length, tag, entry, note, slots=False)
            self.queue.append(command)
            return command
        while True:
            if tag is None:
                choices = self.free_tags()
                chosen = self.rng.choice(choices) if choices else None
            else:
                chosen = tag if self._free_tag(tag) else None
            if chosen is not None:
                break
            self.freed.clear()
            await self.freed.wait()
            self.check()
        self.reserved_tags.add(chosen)
        units = self._slot_units(op, lba, length)
        base = None
        while units:
            base = self.allocator.allocate(units, ("cmd", chosen))
            if base is not None:
                break
            self.freed.clear()
            await self.freed.wait()
            self.check()
        command = self._build(op, lba, length, chosen, entry, note, slots=True, base=base)
        self.queue.append(command)
        return command

    def _slot_units(self, op, lba, length):
        if op not in (HOP_READ, HOP_WRITE, HOP_HMREAD):
            return 0
        if not self.model.legal(HostCommand(op, 0, lba, length)):
            return 0
        return length

    def _build(self, op, lba, length, tag, entry, note, slots, base=None):
        """Make a command, taking its host slots if it has none yet, and fill them."""
        if not 0 <= length < 512:
            raise ValueError(f"length {length} does not fit the len field")
        units = self._slot_units(op, lba, length) if slots else 0
        if units and base is None:
            base = self.allocator.allocate(units, ("cmd", tag))
            if base is None:
                self.fail(f"no run of {units} host slots for a command")
        base = base or 0
        cmd = HostCommand(op=op, tag=tag, lba=lba, len=length, slot=base, entry=entry)
        signatures = None
        if op == HOP_WRITE and units:
            signatures = [data_signature(lba + index, write_id)
                          for index, write_id in enumerate(self.model.next_write_ids(length))]
            for index, signature in enumerate(signatures):
                self.slots.host[(base + index) % 4096] = signature
        elif op == HOP_WRITE:
            signatures = [data_signature(lba + index, 0) for index in range(length)]
        elif units:
            for index in range(units):
                self.slots.host[(base + index) % 4096] = self.slots.new_garbage()
        command = Command(cmd, signatures, note)
        command.slot_units = units
        return command

    async def run(self, op, lba=0, length=1, **kwargs):
        """Issue one command and wait for its response."""
        command = await self.submit(op, lba, length, **kwargs)
        await command.wait()
        self.check()
        return command

    async def drain(self):
        """Wait until every queued and accepted command has its response."""
        while self.queue or self.in_flight or self.reserved_tags:
            self.freed.clear()
            await self.freed.wait()
            self.check()

    def check(self):
        if self.errors:
            raise TestbenchError(self.errors[0])

    def _flushed_safely(self, signature):
        """A unit a FLUSH covered is in flash, or was programmed and has since died.

        Data that a later WRITE or UNMAP replaced is dead, and GC may erase it
        once L2P points elsewhere, so only the programming of such data is
        checked.
        """
        if self.nand.is_durable(signature):
            return True
        if self.model.successor(signature) is None:
            return False
        return any(event[1] == "programmed" for event in self.nand.history_of(signature))

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.log.error(text)
        self.errors.append(text)
        raise TestbenchError(text)

    # Slot ownership

    def _pin_slots(self, op):
        for beat in op.beats:
            for unit in range(4):
                if beat.unit_mask >> unit & 1 and beat.slots[unit].pool == POOL_HOST:
                    self.allocator.pin(beat.slots[unit].index)

    def _unpin_slots(self, op):
        for beat in op.beats:
            for unit in range(4):
                if beat.unit_mask >> unit & 1 and beat.slots[unit].pool == POOL_HOST:
                    self.allocator.unpin(beat.slots[unit].index)
        if op.op == FOP_PROGRAM and not op.fail and op.epoch == self.nand.epoch:
            for beat in op.beats:
                for slot in beat.slots:
                    if slot.pool == POOL_HOST:
                        owner = self.allocator.owner[slot.index]
                        if owner is not None and owner[0] == "write":
                            self.allocator.release(slot.index)
        self.freed.set()

    # Engine

    def _sample_bit(self, name):
        text = self.read_bit[name]()
        if text == "1":
            return 1
        if text == "0":
            return 0
        return None

    def _sample_word(self, name):
        value = self.h[name].value
        try:
            return value.to_unsigned()
        except ValueError:
            return None

    async def _engine(self):
        edge = RisingEdge(self.h["i_clk"])
        try:
            while True:
                await edge
                self.cycle += 1
                self.nand.cycle = self.cycle
                if self.driven.get("i_rst_n") == 0:
                    if self.reset_requested and not self.in_reset:
                        self._assert_reset()
                    self._check_reset_outputs()
                    self.reset_left -= 1
                    if self.reset_left <= 0 and self.in_reset:
                        self._release_reset()
                else:
                    self._edge()
                    if self.reset_requested:
                        self._assert_reset()
                self._next_drive()
        except Exception as error:
            if not self.errors:
                self.errors.append(f"cycle {self.cycle}: {error}")
            self.log.error("testbench stopped: %s", error)
            self.freed.set()
            await self.diagnose()
            raise

    def _check_reset_outputs(self):
        self.reset_edges += 1
        if self.reset_edges < 2:
            return
        for name in ["o_cmd_ready", "o_rsp_valid", "o_fdesc_valid", "o_fcomp_ready",
                     "o_exp_tvalid", "o_mout_tvalid", "o_min_tready"]:
            value = self._sample_bit(name)
            if value != 0:
                self.fail(f"{name} is {value} in reset")

    def _stable(self, name, valid, payload, handshake):
        """A valid, once asserted, holds with the same payload until the transfer."""
        previous = self.held.get(name)
        if previous is not None and (not valid or payload != previous):
            self.fail(f"{name} dropped or changed before its transfer")
        self.held[name] = payload if valid and not handshake else None

    def _edge(self):
        # Sample the outputs this cycle needs
        rsp_valid = self._sample_bit("o_rsp_valid")
        fdesc_valid = self._sample_bit("o_fdesc_valid")
        mout_valid = self._sample_bit("o_mout_tvalid")
        cmd_ready = 0
        if self.cmd_driving is not None or not self.intake_seen:
            cmd_ready = self._sample_bit("o_cmd_ready")
        fcomp_ready = 0
        if self.fcomp_driving is not None or self.cycle % 16 == 0:
            fcomp_ready = self._sample_bit("o_fcomp_ready")
        for name, value in (("o_cmd_ready", cmd_ready), ("o_rsp_valid", rsp_valid),
                            ("o_fdesc_valid", fdesc_valid), ("o_fcomp_ready", fcomp_ready),
                            ("o_mout_tvalid", mout_valid)):
            if value is None:
                self.fail(f"{name} is unknown out of reset")

        # Completion intake stays open once the sweep is over
        if self.fcomp_driving is not None or self.cycle % 16 == 0:
            if fcomp_ready:
                self.fcomp_ready_seen = True
            elif self.fcomp_ready_seen:
                self.fail("o_fcomp_ready fell after the sweep")
        if self.driven.get("i_flash_idle") and not self.flash_live:
            self.flash_live = True
            self.log.info("cycle %d: flash idle seen after %d stale completion beats and %d "
                          "stale metadata beats", self.cycle, self.stale_beats["completion"],
                          self.stale_beats["metadata"])

        # Metadata in beats taken before the flash is live are stale
        if not self.flash_live and self._sample_bit("o_min_tready") and \
                self._sample_bit("i_min_tvalid"):
            self.stale_drops += 1
            self.stale_beats["metadata"] += 1
            self.first_stale.setdefault("metadata", self.cycle)

        # Command intake
        if cmd_ready and not self.intake_seen and self.reset_plan is not None:
            self._intake_open()
        elif cmd_ready and not self.intake_seen:
            self.intake_seen = True
        if self.cmd_driving is not None and cmd_ready:
            self._accept(self.cmd_driving)
            self.cmd_driving = None
            self._drive("i_cmd_valid", 0)

        # Responses
        rsp_word = self._sample_word("o_rsp") if rsp_valid else None
        rsp_taken = bool(rsp_valid and self.driven.get("i_rsp_ready"))
        if rsp_valid and self.rsp_offered is None:
            self.rsp_offered = self.cycle
        if rsp_valid and rsp_word is None:
            self.fail("o_rsp is unknown while o_rsp_valid is high")
        self._stable("o_rsp", rsp_valid, rsp_word, rsp_taken)
        if rsp_taken:
            self._response(HostResponse.unpack(rsp_word))
            self.rsp_offered = None

        # Descriptors
        fdesc_word = self._sample_word("o_fdesc") if fdesc_valid else None
        fdesc_taken = bool(fdesc_valid and self.driven.get("i_fdesc_ready"))
        if fdesc_valid and fdesc_word is None:
            self.fail("o_fdesc is unknown while o_fdesc_valid is high")
        if fdesc_valid and self.fdesc_offered is None:
            self.fdesc_offered = self.cycle
        self._stable("o_fdesc", fdesc_valid, fdesc_word, fdesc_taken)
        if fdesc_valid and not self.flash_live:
            self.fail("descriptor offered before the flash side was seen idle after reset")
        if fdesc_taken:
            self.descriptor_count += 1
            self.nand.descriptor(Descriptor.unpack(fdesc_word), self.cycle,
                                 self.fdesc_offered)
            self.fdesc_offered = None

        # Completions
        if self.fcomp_driving is not None and fcomp_ready:
            if not self.flash_live:
                self.stale_drops += 1
                self.stale_beats["completion"] += 1
                self.first_stale.setdefault("completion", self.cycle)
            self.nand.delivered(self.cycle)
            self.fcomp_driving = None
            self._drive("i_fcomp_valid", 0)

        # Output streams
        mout_word = self._sample_word("o_mout_tdata") if mout_valid else None
        self._stable("o_mout", mout_valid, mout_word,
                     bool(mout_valid and self._sample_bit("i_mout_tready")))
        while not self.mout.empty():
            self._metadata_frame(self.mout.recv_nowait())
        exp_valid = self._sample_bit("o_exp_tvalid")
        if exp_valid is None:
            self.fail("o_exp_tvalid is unknown out of reset")
        exp_beat = None
        if exp_valid:
            exp_beat = (self._sample_word("o_exp_tdata"), self._sample_bit("o_exp_tlast"))
            if exp_beat[0] is None or exp_beat[1] is None:
                self.fail("export beat with unknown bits")
        exp_taken = bool(exp_valid and self.driven.get("i_exp_tready"))
        self._stable("o_exp", exp_valid, exp_beat, exp_taken)
        if exp_taken:
            self._export_beat(*exp_beat)

        # Flash model and watchdogs
        self.nand.tick(self.cycle)
        if self.cycle > self.max_cycles:
            self.fail(f"watchdog: test ran past {self.max_cycles} cycles")
        if not self.in_flight and not self.queue:
            self.last_progress = self.cycle
        elif self.cycle - self.last_progress > self.stall_cycles:
            oldest = min(self.in_flight.values(), key=lambda command: command.serial,
                         default=None)
            self.fail(f"watchdog: no response for {self.stall_cycles} cycles, "
                      f"{len(self.in_flight)} in flight (oldest {oldest}), "
                      f"{len(self.queue)} queued, flash outstanding {self.nand.outstanding()}")
        if self.cycle - self.last_report >= 20_000:
            self.last_report = self.cycle
            self.log.info("cycle %d: %d accepted, %d answered, %d descriptors, "
                          "flash outstanding %d", self.cycle, self.accepted, self.responses,
                          self.descriptor_count, self.nand.outstanding())

    def _accept(self, command):
        self.accepted += 1
        command.accepted = self.cycle
        self.reserved_tags.discard(command.cmd.tag)
        expectation = self.model.accept(command.cmd, self.cycle, command.signatures)
        command.expectation = expectation
        if expectation.dropped:
            command.done.set()
            return
        if command.cmd.op == HOP_WRITE and command.slot_units:
            for index in range(command.slot_units):
                self.allocator.owner[(command.cmd.slot + index) % 4096] = ("write",
                                                                            command.serial)
        self.in_flight[command.cmd.tag] = command
        self.last_progress = self.cycle
        if command.cmd.op == HOP_EXPORT and expectation.export is not None:
            command.beats = []
            command.last_beat = None
            self.exports.append(command)

    def _response(self, response):
        command = self.in_flight.get(response.tag)
        if command is None:
            self.fail(f"response {response} for a tag with no command in flight")
        self._check_hint(command, response)
        cmd, expectation = self.model.respond(response.tag, self.cycle, response.status)
        command.response = response
        command.answered = self.cycle
        self.responses += 1
        self.last_progress = self.cycle
        allowed = (expectation.status,) + expectation.alternatives
        if response.status not in allowed:
            self.fail(f"{command}: status {STATUS_NAMES[response.status]}, expected "
                      f"{' or '.join(STATUS_NAMES[status] for status in allowed)}")
        if cmd.op == HOP_WRITE:
            self.write_latency_max = max(self.write_latency_max, self.cycle - command.accepted)
        if cmd.op == HOP_EXPORT:
            self._export_response(command, response)
        if cmd.op in (HOP_READ, HOP_HMREAD) and expectation.reads is not None:
            for index, expected in enumerate(expectation.reads):
                if expected is None:
                    continue
                seen = self.slots.host[(cmd.slot + index) % 4096]
                if isinstance(expected, frozenset):
                    if seen not in expected:
                        self.fail(f"{command}: unit {index} (LBA {cmd.lba + index}) holds "
                                  f"{describe(seen)}, expected one of "
                                  + ", ".join(describe(item) for item in expected))
                elif seen != expected:
                    self.fail(f"{command}: unit {index} (LBA {cmd.lba + index}) holds "
                              f"{describe(seen)}, expected {describe(expected)}")
        if cmd.op == HOP_FLUSH:
            missing = [signature for signature in expectation.durable
                       if not self._flushed_safely(signature)]
            if missing:
                self.fail(f"{command}: FLUSH answered with {len(missing)} of "
                          f"{len(expectation.durable)} acknowledged units not programmed, "
                          f"first {describe(missing[0])}, acknowledged at cycle "
                          f"{self.model.unflushed.get(missing[0])}, flash history "
                          f"{self.nand.history_of(missing[0])}")
            self.model.flushed(expectation.durable, self.cycle)

        # Return read slots now, write slots once programmed
        if command.slot_units and (cmd.op != HOP_WRITE or response.status != ST_OK):
            for index in range(command.slot_units):
                self.allocator.release((cmd.slot + index) % 4096)
        del self.in_flight[response.tag]
        self.tag_free_cycle[response.tag] = self.cycle
        command.done.set()
        self.freed.set()

    # Host-held map

    def _check_hint(self, command, response):
        hmap = self.model.hmap
        if hmap is None:
            if response.hint_valid:
                self.fail(f"{command}: reload hint for subregion {response.hint_subregion} "
                          f"without the host-held map")
            return
        offered = self.rsp_offered if self.rsp_offered is not None else self.cycle
        error = hmap.response_hint(response.hint_valid, response.hint_subregion, offered)
        if error:
            self.fail(f"{command}: {error}")
        if response.hint_valid:
            self.log.info("cycle %d: reload hint for subregion %d on the response of %s",
                          self.cycle, response.hint_subregion, command)

    def _allowed_l2p(self, lba, export, word):
        """Whether an exported L2P entry can hold at the time the export read it.

        The read falls between the export's acceptance and now, so the entry may show
        the newest write or unmap answered before the acceptance or any later one
        accepted since. A written unit shows as BUFFERED until a FLUSH answered before
        the acceptance covered it, and as MAPPED at any place it was programmed.
        """
        accepted = export["accepted"]
        records = self.model.history.get(lba, [])
        start = 0
        for index, record in enumerate(records):
            if record[2] is not None and record[2] < accepted:
                start = index + 1
        contents = [records[start - 1][0] if start else None]
        contents += [record[0] for record in records[start:] if record[1] <= self.cycle]
        entry = L2P.unpack(word)
        for content in contents:
            if content is None or content == ZERO:
                if word == l2p_entry(L2P_UNMAPPED):
                    return True
                continue
            flushed = self.model.flushed_at.get(content)
            if entry["kind"] == L2P_BUFFERED and entry["value"] < WB_ENTRIES and \
                    (flushed is None or flushed >= accepted):
                return True
            if entry["kind"] == L2P_MAPPED and entry["reserved"] == 0:
                ppa = PPA.unpack(entry["value"])
                place = (ppa["die"], ppa["plane"], ppa["sb"], ppa["page"], ppa["unit"])
                if any(event[1] == "programmed" and tuple(event[2:]) == place
                       for event in self.nand.history_of(content)):
                    return True
        return lba in self.model.lost and word == l2p_entry(L2P_LOST)

    def _export_beat(self, word, last):
        if not self.exports:
            self.fail("export stream beat with no export in flight")
        command = self.exports[0]
        export = command.expectation.export
        index = len(command.beats)
        lba = export["subregion"] * SUBREGION_LBAS + index
        entry = split_entry(word)
        where = f"{command}: export beat {index + 1} (LBA {lba})"
        self.export_beats += 1
        self.export_beat_cycle = self.cycle
        self.last_progress = self.cycle
        if entry["epoch"] != export["epoch"] or entry["generation"] != export["generation"]:
            self.fail(f"{where} carries epoch {entry['epoch']} generation "
                      f"{entry['generation']}, expected {export['epoch']} and "
                      f"{export['generation']}")
        mac = entry_mac(export["key"], export["nonce"], lba, entry["epoch"],
                        entry["generation"], entry["l2p"])
        if entry["mac"] != mac:
            self.fail(f"{where} MAC {entry['mac']:#018x}, expected {mac:#018x}")
        if not self._allowed_l2p(lba, export, entry["l2p"]):
            self.fail(f"{where} L2P entry {entry['l2p']:#010x} ({L2P.unpack(entry['l2p'])}), "
                      f"but the LBA holds {describe(self.model.expected_read(lba))}, flash "
                      f"history {self.nand.history_of(self.model.expected_read(lba))}")
        command.beats.append(word)
        if index == SUBREGION_LBAS - 1 and not last:
            self.fail(f"{where} is the last entry but has no tlast")
        if last:
            if index < SUBREGION_LBAS - 1 and \
                    ST_ROTATE_KEY not in command.expectation.alternatives:
                self.fail(f"{where} has tlast with no key rotation to end the export")
            command.last_beat = self.cycle
            self.exports.popleft()
            self.export_log.append((command, len(command.beats), self.cycle))

    def _export_response(self, command, response):
        if command.expectation.export is None:
            if getattr(command, "beats", None):
                self.fail(f"{command}: answered {STATUS_NAMES[response.status]} after beats")
            return
        beats = len(command.beats)
        if response.status == ST_OK and (beats != SUBREGION_LBAS or command.last_beat is None):
            self.fail(f"{command}: answered OK after {beats} beats")
        if beats and command.last_beat is None:
            self.fail(f"{command}: answered {STATUS_NAMES[response.status]} after {beats} "
                      f"beats without tlast")
        if command.last_beat is not None and command.last_beat >= self.cycle:
            self.fail(f"{command}: response in the cycle of its last beat")
        if not beats and command in self.exports:
            self.exports.remove(command)
        self.log.info("cycle %d: %s answered %s after %d beats", self.cycle, command,
                      STATUS_NAMES[response.status], beats)

    def _hmread_oob_ok(self, ppa_word, lba):
        """Whether a read at the PPA returns DATA of the LBA or fails, by the flash model."""
        ppa = PPA.unpack(ppa_word)
        place = (ppa["die"], ppa["plane"], ppa["sb"], ppa["page"], ppa["unit"])
        if place in self.nand.fail_read_units:
            return True
        record = self.nand.unit_at(*place[:3], ppa["page"], ppa["unit"])
        if record is None or place in self.nand.corrupt_read_units:
            return False
        return record.oob.kind == OOB_DATA and record.oob.lba == lba

    def _relocated(self, op):
        relocations = self.nand.relocations
        while self.relocations_seen < len(relocations):
            content = relocations[self.relocations_seen][0]
            self.relocations_seen += 1
            if content and content[0] == "D":
                lba = content[1]
                self.model.gc_move(lba, self.model.data.get(lba) == content)

    async def hmread(self, lba, entry, note=""):
        """Queue one HMREAD with an entry."""
        return await self.submit(HOP_HMREAD, lba, 1, entry=entry, note=note)

    async def set_hint_threshold(self, value):
        await self.write_register(REG_HINT_THRESHOLD, value)
        if self.model.hmap is not None:
            self.model.hmap.threshold = value
        self.log.info("register HINT_THRESHOLD = %d", value)

    async def load_key(self, key, nonce, wait=True):
        """Stage a key and nonce and rotate to them. Returns the rotation's model ID.

        With wait the call returns once STATUS shows the key loaded, and checks EPOCH and
        GENERATION. Otherwise end_rotation must be awaited.
        """
        for index, word in enumerate(key_words(key)):
            await self.write_register(REG_KEY0 + 4 * index, word)
        await self.write_register(REG_KEY_NONCE, nonce)
        await self.write_register(REG_CTRL, CTRL_ROTATE)
        number = self.model.rotate(key, nonce)
        self.rotation_start = self.cycle
        self.log.info("cycle %d: key rotation to nonce %#010x, epoch %d", self.cycle, nonce,
                      self.model.hmap.current.epoch)
        if wait:
            await self.end_rotation(number)
        return number

    async def end_rotation(self, number):
        start = self.cycle
        while True:
            status = await self.read_register(REG_STATUS)
            state = (status & STATUS_KEY_MASK) >> STATUS_KEY_SHIFT
            if state == KEY_LOADED:
                break
            if state != KEY_ROTATING:
                self.fail(f"STATUS key state {state} during a rotation")
            if self.cycle - start > ROTATION_LIMIT:
                self.fail(f"key rotation not done after {ROTATION_LIMIT} cycles")
        self.model.rotation_done(number)
        self.log.info("cycle %d: key loaded %d cycles after the rotation was polled",
                      self.cycle, self.cycle - start)
        await self.check_key_registers()

    async def export(self, lba, wait=True, note=""):
        """EXPORT the subregion of the LBA. Waits for the response unless wait is False."""
        command = await self.submit(HOP_EXPORT, lba, note=note)
        if wait:
            await command.wait()
            self.check()
        return command

    def exported_entries(self, command):
        """{LBA: entry} of an export's beats."""
        base = command.expectation.export["subregion"] * SUBREGION_LBAS
        return {base + index: word for index, word in enumerate(command.beats)}

    async def check_fallbacks(self):
        """Read the fallback counters and check them against every HMREAD so far."""
        seen = {name: await self.read_counter(COUNTER_INDEX[name])
                for name in COUNTERS if name.startswith("FALLBACK_")}
        if not self.model.fallbacks_feasible(seen):
            bounds = self.model.fallback_bounds()
            self.fail("fallback counters " + ", ".join(
                f"{name[9:]} {value} (expected {bounds[name][0]} to {bounds[name][1]})"
                for name, value in seen.items()) + " fit no choice of outcomes")
        self.log.info("cycle %d: fallback counters %s after %d HMREADs", self.cycle,
                      {name[9:]: value for name, value in seen.items()},
                      len(self.model.hm_reads))
        return seen

    async def check_key_registers(self):
        """EPOCH, GENERATION and the key bits of STATUS against the model."""
        hmap = self.model.hmap
        if hmap is None:
            return
        state = hmap.current
        status = await self.read_register(REG_STATUS)
        epoch = await self.read_register(REG_EPOCH)
        generation = await self.read_register(REG_GENERATION)
        key_state = (status & STATUS_KEY_MASK) >> STATUS_KEY_SHIFT
        exhausted = bool(status & STATUS_EXHAUSTED)
        problems = []
        if key_state != hmap.key_state():
            problems.append(f"key state {key_state}, expected {hmap.key_state()}")
        if exhausted != state.exhausted:
            problems.append(f"generation exhausted bit {int(exhausted)}, expected "
                            f"{int(state.exhausted)}")
        if epoch != state.epoch:
            problems.append(f"EPOCH {epoch}, expected {state.epoch}")

        # The specification gives no next generation once the counter is exhausted
        if not state.exhausted and generation != state.next_generation:
            problems.append(f"GENERATION {generation}, expected {state.next_generation}")
        if problems:
            self.fail("key registers: " + "; ".join(problems))

    def _metadata_frame(self, frame):
        dest = frame.tdest
        if isinstance(dest, list):
            self.fail(f"metadata out frame with mixed tdest {sorted(set(dest))}")
        beats = list(frame.tdata)
        if MSLOT_WBT_BASE <= dest < MSLOT_SUMMARY_BASE:
            expected = self.geometry.seg_entries // 4
            self.writeback_frames += 1
        elif dest in SUMMARY_MSLOTS:
            expected = 256
            self.summary_frames += 1
        else:
            self.fail(f"metadata out frame for slot {dest}")
        if len(beats) != expected:
            self.fail(f"metadata out frame for slot {dest} has {len(beats)} beats, "
                      f"expected {expected}")
        for program in self.nand.in_flight.values():
            if program.op == FOP_PROGRAM and not program.taken_sent and \
                    program.epoch == self.nand.epoch and any(
                        slot.pool == POOL_META and slot.index // 4 == dest
                        for beat in program.beats for slot in beat.slots):
                self.fail(f"metadata slot {dest} rewritten before {program.name()} took it")
        self.nand.metadata_frame(dest, beats)

    def _next_drive(self):
        rng = self.rng
        backpressure = self.backpressure
        if self.driven.get("i_rst_n") == 0:
            held = self.reset_plan is not None and self.reset_plan["hold_idle"] > 0
            self._drive("i_flash_idle", int(self.nand.idle() and self.min.idle() and not held))
            if self.queue and self.reset_edges >= 2 and self.cmd_driving is None:
                self._offer_command()
            return

        # Host command
        if self.cmd_driving is None and self.queue and rng.random() < backpressure.cmd:
            self._offer_command()
        self._drive("i_rsp_ready", int(not self.hold_rsp and rng.random() < backpressure.rsp))
        self._drive("i_fdesc_ready",
                    int(not self.hold_fdesc and rng.random() < backpressure.fdesc))
        self.mout.pause = rng.random() >= backpressure.mout
        self._drive("i_exp_tready", int(rng.random() < backpressure.exp))

        # Flash side
        if self.fcomp_driving is None and not self.nand.paused:
            item = self.nand.peek()
            if item is not None and item[0] == "min":
                if not self.min_sent:
                    _, mslot, beats, _ = item
                    self.min.send_nowait(AxiStreamFrame(list(beats), tid=mslot))
                    self.min_sent = True
                elif self.min.idle():
                    self.nand.delivered(self.cycle)
                    self.min_sent = False
            elif item is not None and item[0] in ("fcomp", "stray") and \
                    rng.random() < backpressure.fcomp:
                self.fcomp_driving = item[1]
                self._drive("i_fcomp", item[1].pack())
                self._drive("i_fcomp_valid", 1)
        idle = (self.nand.idle() and self.min.idle() and self.fcomp_driving is None
                and self.cycle >= self.idle_hold_until)
        self._drive("i_flash_idle", int(idle))

    def _offer_command(self):
        command = self.queue.popleft()
        self.cmd_driving = command
        self._drive("i_cmd", command.cmd.pack())
        self._drive("i_cmd_valid", 1)

    # Flash-side injection

    def inject_unknown_completion(self):
        """Send a completion whose operation ID is not outstanding."""
        free = [number for number in range(256) if number not in self.nand.in_flight]
        number = self.rng.choice(free)
        completion = Completion(id=number, kind=FCK_DONE, last=1)
        self.nand.outbox.append(("stray", completion, None, False))
        self.unknown_completions += 1
        return number

    def inject_read_error(self, lba, status):
        """Make the flash unit holding the LBA's current data fail every read."""
        content = self.model.data.get(lba)
        places = self.nand.locate(content) if content else []
        if len(places) != 1:
            self.fail(f"LBA {lba} data {describe(content)} found at {len(places)} flash units")
        if status == ST_INTEGRITY:
            self.nand.corrupt_read(*places[0])
        else:
            self.nand.fail_read(*places[0])
        self.model.inject(lba, status)
        return places[0]

    def lose_segment(self, segment):
        """Tell the model that every entry of the segment becomes LOST by a failed map read.

        Returns {LBA: superblock} of the segment's programmed data, whose valid counts
        stay behind in those superblocks.
        """
        seg = self.geometry.seg_entries
        lbas = range(segment * seg, (segment + 1) * seg)
        superblocks = {}
        for lba in lbas:
            content = self.model.data.get(lba)
            places = self.nand.locate(content) if content else []
            if len(places) > 1:
                self.fail(f"LBA {lba} data {describe(content)} found at {len(places)} flash "
                          f"units, so its valid count cannot be placed")
            if places:
                superblocks[lba] = places[0][2]
        self.model.mark_lost(lbas, superblocks)
        return superblocks

    # Quiescence and registers

    async def quiesce(self, quiet_cycles=400, limit=200_000):
        """Wait until no command is in flight and the flash side stays idle."""
        await self.drain()
        start = self.cycle
        quiet_since = None
        last_descriptors = self.descriptor_count
        while True:
            await Timer(50 * CLOCK_PERIOD_PS, unit="ps")
            self.check()
            busy = (not self.nand.idle() or not self.min.idle() or
                    self.descriptor_count != last_descriptors or not self.mout.idle())
            last_descriptors = self.descriptor_count
            if busy:
                quiet_since = None
            elif quiet_since is None:
                quiet_since = self.cycle
            elif self.cycle - quiet_since >= quiet_cycles:
                return
            if self.cycle - start > limit:
                self.fail(f"flash side still busy {limit} cycles after the last response")

    def _apb(self):
        if self.apb is None:
            bus = Apb4Bus(self.dut, None,
                          signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                                   "pwdata": "i_pwdata", "pready": "o_pready",
                                   "prdata": "o_prdata"},
                          optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                                            "pprot": "i_pprot", "pslverr": "o_pslverr"})
            self.apb = ApbMaster(bus, self.h["i_clk"], seednum=self.seed)
            self.apb.return_int = True
            self.apb.log.setLevel(logging.WARNING)
        return self.apb

    # The APB master drops results of overlapping reads, so accesses take turns
    async def read_register(self, address, error=False):
        async with self.apb_lock:
            return await self._apb().read(address, error_expected=error)

    async def clear_map_loss(self):
        """Write CTRL.CLEAR_MAP_LOSS and wait for STATUS to show the map loss bit clear.

        The specification gives no latency for the clear, so a few reads are allowed.
        Returns the last STATUS read.
        """
        await self.write_register(REG_CTRL, CTRL_CLEAR_MAP_LOSS)
        self.model.clear_map_loss()
        written = self.cycle
        for _ in range(CLEAR_POLLS):
            status = await self.read_register(REG_STATUS)
            if not status & STATUS_MAP_LOSS:
                break
        self.log.info("map loss reads clear %d cycles after the CTRL write", self.cycle - written)
        if status & STATUS_MAP_LOSS:
            self.fail(f"STATUS {status:#x} keeps map loss {self.cycle - written} cycles after "
                      f"CTRL.CLEAR_MAP_LOSS")
        return status

    async def read_in_this_cycle(self, address):
        """Drive one APB read whose setup phase is the current cycle.

        The caller holds the APB lock and calls this at a falling edge, because the
        access must land in an exact cycle. Returns o_pready, o_pslverr and o_prdata as
        the access phase showed them.
        """
        handles = self.h
        clock = handles["i_clk"]
        handles["i_paddr"].value = address
        handles["i_pwrite"].value = 0
        handles["i_pstrb"].value = 0
        handles["i_psel"].value = 1
        await FallingEdge(clock)
        handles["i_penable"].value = 1
        await RisingEdge(clock)
        ready = self._sample_bit("o_pready")
        error = self._sample_bit("o_pslverr")
        data = self._sample_word("o_prdata")
        await FallingEdge(clock)
        handles["i_psel"].value = 0
        handles["i_penable"].value = 0
        return ready, error, data

    async def write_register(self, address, value, strobe=-1, error=False):
        async with self.apb_lock:
            await self._apb().write(address, value, strb=strobe, error_expected=error)

    async def read_counter(self, index):
        async with self.apb_lock:
            low = await self._apb().read(counter_address(index))
            high = await self._apb().read(counter_address(index) + 4)
        if high >> 16:
            self.fail(f"counter {COUNTERS[index]} high word {high:#x} uses bits past 48")
        return low | (high << 32)

    def classify_relocations(self):
        """Bound the relocation CASes that succeeded and failed from what the ports showed.

        A copy's CAS failed for certain if the write or unmap that replaced its data was
        answered before the copy's program was done, and succeeded for certain if nothing
        replaced the data or a host read found the copy. Anything else is open.
        """
        succeeded = failed = unknown = 0
        for content, location, done in self.nand.relocations:
            after = self.model.successor(content)
            if after is None or (location, content) in self.nand.host_read_records:
                succeeded += 1
            elif after[1] is not None and after[1] < done:
                failed += 1
            else:
                unknown += 1
        return succeeded, failed, unknown

    def expected_counters(self, pool=None):
        counts = self.nand.counts
        expected = dict(self.model.counters)
        expected.update({
            "PROG_HOST_UNITS": counts["host"],
            "PROG_GC_UNITS": counts["gc"],
            "PROG_MAP_UNITS": counts["map"],
            "PROG_SUMMARY_UNITS": counts["summary"],
            "PROG_PAD_UNITS": counts["pad"],
            "ERASES": counts["erases"],
            "PROGRAM_FAILS": counts["program_fails"],
            "ERASE_FAILS": counts["erase_fails"],
            "READ_FAILS": counts["read_fails"],
            "UNKNOWN_COMPLETIONS": self.unknown_completions,
            "STALE_DROPS": self.stale_drops,
            "MAP_READS": counts["map_reads"],
            "RETIRED": len(self.retired_sbs()),
        })
        # A slot read is no map read, and a writeback counts once its page has streamed out
        expected["MAP_WRITEBACKS"] = self.writeback_frames

        # Relocations, each answered by exactly one CAS
        succeeded, failed, unknown = self.classify_relocations()
        expected["GC_RELOCATIONS"] = (succeeded, succeeded + unknown)
        expected["GC_CAS_FAILS"] = (failed, failed + unknown)

        # Victims: every summary read and every superblock walked after a failed program
        # has one, and every victim is released, so it is erased again, retired or left
        # unerased in the pool
        retired_sbs = self.retired_sbs()
        written = len(self.nand.programmed_sbs - retired_sbs)
        walked = len(self.nand.failed_program_sbs)
        low = counts["summary_reads"] + walked
        high = counts["victim_erases"] + len(retired_sbs)
        if pool is not None:
            free, retired = pool
            streams = open_streams(self.geometry)
            in_use = self.geometry.superblocks - free - retired
            high += max(0, written - in_use + streams)
        else:
            high += written
        expected["GC_VICTIMS"] = (low, max(low, high))
        expected.update(self.model.fallback_bounds())
        expected.update(self.counter_overrides)
        return expected

    def retired_sbs(self):
        """Superblocks that must be retired since reset.

        These failed a program or an erase, or were victims whose walk by OOB could not
        read a unit that still holds its LBA's latest data, so V stayed above zero. The
        data is judged now, so a test must not rewrite such an LBA before the release.
        """
        retired = self.nand.retired_sbs()
        for sb, records in self.nand.unreadable_in_walks.items():
            if any(self.model.data.get(record.oob.lba) == record.content for record in records):
                retired.add(sb)
        return retired

    async def read_pool(self):
        pool = await self.read_register(REG_POOL)
        return pool & 0x7FF, (pool >> 16) & 0x7FF

    async def check_counters(self):
        """Read every counter over APB and compare it with the model."""
        expected = self.expected_counters(await self.read_pool())
        mismatches = []
        seen_values = {}
        for name in COUNTERS:
            seen = await self.read_counter(COUNTER_INDEX[name])
            seen_values[name] = seen
            want = expected[name]
            if isinstance(want, tuple):
                good = want[0] <= seen <= want[1]
                text = f"{want[0]} to {want[1]}"
            elif callable(want):
                good = want(seen)
                text = want.__doc__ or "a value the test accepts"
            else:
                good = seen == want
                text = str(want)
            self.log.info("counter %-20s %8d  expected %s", name, seen, text)
            if not good:
                mismatches.append(f"{name} is {seen}, expected {text}")
        copies = len(self.nand.relocations)
        pairs = seen_values["GC_RELOCATIONS"] + seen_values["GC_CAS_FAILS"]
        if pairs != copies:
            mismatches.append(f"GC_RELOCATIONS + GC_CAS_FAILS is {pairs}, but {copies} "
                              f"relocated units were programmed")
        if not self.model.fallbacks_feasible(seen_values):
            mismatches.append("the fallback counters fit no choice of outcome for the "
                              f"{len(self.model.hm_reads)} HMREADs")
        if mismatches:
            self.fail("counter mismatch: " + "; ".join(mismatches))
        return seen_values

    async def check_identity(self):
        ident = await self.read_register(REG_ID)
        if ident != ID_VALUE:
            self.fail(f"ID register is {ident:#x}, expected {ID_VALUE:#x}")
        geometry = await self.read_register(REG_GEOMETRY)
        if geometry != self.geometry.geometry_register():
            self.fail(f"GEOMETRY register is {geometry:#x}, expected "
                      f"{self.geometry.geometry_register():#x}")

    async def check_status(self):
        """STATUS and POOL of an idle block.

        expect_status_bits adds read-only (bit 2) or map loss (bit 4) where a test caused
        them. GC may still be active while the pool is below GC_STOP, so bit 3 is free.
        """
        status = await self.read_register(REG_STATUS)
        expected = 0x3 | self.expect_status_bits
        if self.model.hmap is not None:
            expected |= self.model.hmap.key_state() << STATUS_KEY_SHIFT
            if self.model.hmap.current.exhausted:
                expected |= STATUS_EXHAUSTED
        if status & ~0x8 != expected:
            self.fail(f"STATUS is {status:#x}, expected {expected:#x} (GC active free)")
        free, retired = await self.read_pool()
        retired_sbs = self.retired_sbs()
        written = len(self.nand.programmed_sbs - retired_sbs)
        streams = open_streams(self.geometry)
        retired_expected = len(retired_sbs)
        usable = self.geometry.superblocks - retired_expected
        low = usable - written - streams
        collected = self.nand.counts["victim_erases"] or self.nand.counts["summary_reads"]
        high = usable if collected else usable - written
        self.log.info("POOL: %d free, %d retired, %d superblocks written since their last "
                      "erase, STATUS %#x", free, retired, written, status)
        if retired != retired_expected or not low <= free <= high:
            self.fail(f"POOL is {free} free and {retired} retired, expected {low} to {high} "
                      f"free and {retired_expected} retired")

    async def configure(self, **registers):
        """Write GC and scheduler registers by name, for example gc_start=40."""
        for name, value in registers.items():
            address = REGISTER_NAMES[name]
            await self.write_register(address, value)
            self.log.info("register %s = %d", name.upper(), value)

    async def finish(self, verify=True):
        """Flush, check durability, read back every touched LBA and compare the counters."""
        flush = await self.run(HOP_FLUSH)
        if flush.status != ST_OK:
            self.fail(f"final FLUSH answered {STATUS_NAMES[flush.status]}")
        for lba, signature in self.model.data.items():
            if not self.nand.is_durable(signature):
                self.fail(f"LBA {lba}: latest write {describe(signature)} is not in flash "
                          f"after the final FLUSH, flash history "
                          f"{self.nand.history_of(signature)}")
        if verify:
            await self.verify_all()

        # Let GC finish its victim first, because a summary group's relocations
        # commit only once every one of them is programmed
        thresholds = await self.stop_gc()
        if self.nand.failed_page_reads:
            self.failed_page_error = (
                f"{len(self.nand.failed_page_reads)} reads of pages whose program failed, "
                f"first {self.nand.failed_page_reads[0]}")
        summaries = self.nand.check_summaries()
        programs = self.nand.check_sequence()
        self.log.info("%d summaries checked against the units they list, %d program sequence "
                      "numbers without a gap", summaries, programs)
        await self.check_counters()
        await self.check_status()
        await self.check_key_registers()
        if self.model.hmap is not None and self.model.hmap.undelivered():
            self.fail(f"reload hints for subregions {self.model.hmap.undelivered()} never "
                      f"left on a response")
        if self.exports:
            self.fail(f"{len(self.exports)} exports still in flight at the end")
        await self.configure(**thresholds)
        self.log.info("cycle %d: %d commands, %d descriptors, %d map writebacks streamed",
                      self.cycle, self.responses, self.descriptor_count, self.writeback_frames)
        if self.failed_page_error:
            self.fail(self.failed_page_error)

    async def diagnose(self):
        """Log STATUS, POOL and the GC counters, for a test that has failed."""
        if self.in_reset:
            return
        if self.diagnosed is not None:
            await self.diagnosed.wait()
            return
        self.diagnosed = Event()
        try:
            status = await self.read_register(REG_STATUS)
            free, retired = await self.read_pool()
            values = {}
            for name in ("GC_VICTIMS", "GC_RELOCATIONS", "GC_CAS_FAILS", "PROG_HOST_UNITS",
                         "PROG_GC_UNITS", "PROG_MAP_UNITS", "PROG_PAD_UNITS", "ERASES",
                         "RETIRED"):
                values[name] = await self.read_counter(COUNTER_INDEX[name])
            head = self.nand.peek()
            head_text = "nothing" if head is None else \
                f"{head[0]} of {head[2].name() if head[2] is not None else 'no operation'}" \
                if head[0] != "min" else f"map page beats for slot {head[1]}"
            self.log.info("at the failure: STATUS %#x, POOL %d free %d retired, %s, NAND "
                          "model: %d operations in flight, %d items to deliver (first %s), "
                          "o_min_tready %s, o_fcomp_ready %s, counts %s", status, free,
                          retired, values, self.nand.outstanding(), len(self.nand.outbox),
                          head_text, self._sample_bit("o_min_tready"),
                          self._sample_bit("o_fcomp_ready"), self.nand.counts)
            if self.exports:
                self.log.info("export %s has %d beats, the last at cycle %s, o_exp_tvalid %s, "
                              "%d export beats since reset", self.exports[0],
                              len(self.exports[0].beats), self.export_beat_cycle,
                              self._sample_bit("o_exp_tvalid"), self.export_beats)
        except Exception as error:
            self.log.info("no diagnosis: %s", error)
        self.diagnosed.set()

    async def stop_gc(self):
        """Let GC finish its victim and start no other, and return its thresholds."""
        thresholds = {name: await self.read_register(REGISTER_NAMES[name])
                      for name in ("gc_start", "gc_stop")}
        await self.configure(gc_start=0, gc_stop=0)
        start = self.cycle
        while True:
            await self.quiesce()
            if not await self.read_register(REG_STATUS) & STATUS_GC_ACTIVE:
                await self.quiesce()
                self.model.gc_settled(self.cycle)
                return thresholds
            if self.cycle - start > GC_SETTLE_LIMIT:
                self.fail(f"GC still active {GC_SETTLE_LIMIT} cycles after it was told to stop")

    async def check_superblock_counts(self, map_loss=False):
        """Compare both counts of every superblock with the L2P and directory seen at the ports.

        Every user LBA is read back, and the PPA of each read descriptor counts for its
        superblock. The newest programmed page of each segment counts as its directory
        entry. With map_loss a valid count may exceed the L2P's, by the leftover counts
        that LOST entries leave until their superblock is collected.
        """
        # Stop GC, so that nothing moves data while the counts are taken
        thresholds = await self.stop_gc()
        valid, pages = probes.superblock_counts(self.dut, self.geometry.superblocks)
        expected_pages = self.nand.map_page_counts()
        lbas_of_slot = {}
        located = {}
        strays = []

        # Map reads, slot reads, erases ahead and the writebacks of the segments
        # that the read-back evicts may go on, but nothing that moves data
        def record(op):
            if op.op == FOP_PROGRAM and any(
                    oob.kind == OOB_DATA for beat in op.beats for oob in beat.oobs):
                strays.append(op.name())
            if op.op != FOP_READ:
                return
            for beat in op.beats:
                for unit in range(4):
                    slot = beat.slots[unit]
                    if not beat.unit_mask >> unit & 1 or slot.pool == POOL_META and \
                            slot.index // 4 < MSLOT_WBT_BASE:
                        continue
                    lba = lbas_of_slot.get(slot.index) if slot.pool == POOL_HOST else None
                    if lba is None:
                        strays.append(op.name())
                        continue
                    place = (beat.sb, beat.page, beat.die, beat.plane, unit)
                    if located.setdefault(lba, place) != place:
                        self.fail(f"LBA {lba} read at {place} and at {located[lba]}")

        self.nand.on_descriptor.append(record)
        try:
            user = self.geometry.user_lbas
            self.log.info("reading back all %d LBAs to count the L2P entries of each "
                          "superblock", user)
            pending = []
            for lba in range(0, user, 256):
                length = min(256, user - lba)
                command = await self.submit(HOP_READ, lba, length, note="count readback")
                for index in range(length):
                    lbas_of_slot[(command.cmd.slot + index) % 4096] = lba + index
                pending.append(command)
            for command in pending:
                await command.wait()
            self.check()
            await self.quiesce()
        finally:
            self.nand.on_descriptor.remove(record)
        if strays:
            self.fail(f"{len(strays)} descriptors other than the read-back left while the "
                      f"counts were taken, first {strays[0]}")

        expected_valid = [0] * self.geometry.superblocks
        for sb, _, _, _, _ in located.values():
            expected_valid[sb] += 1
        mismatches = []
        leftover = 0
        for sb in range(self.geometry.superblocks):
            if map_loss and valid[sb] > expected_valid[sb]:
                leftover += valid[sb] - expected_valid[sb]
            elif valid[sb] != expected_valid[sb]:
                mismatches.append(f"sb {sb} valid count {valid[sb]}, L2P entries "
                                  f"{expected_valid[sb]}")
            if pages[sb] != expected_pages[sb]:
                mismatches.append(f"sb {sb} map page count {pages[sb]}, directory entries "
                                  f"{expected_pages[sb]}")
        self.log.info("superblock counts: %d L2P entries and %d directory entries over %d "
                      "superblocks, %d leftover under map loss, %d mismatches", len(located),
                      sum(expected_pages), self.geometry.superblocks, leftover,
                      len(mismatches))
        if mismatches:
            self.fail(f"{len(mismatches)} superblock counts differ from the map: "
                      + "; ".join(mismatches[:8]))
        await self.configure(**thresholds)

    async def verify_all(self, lbas=None):
        """Read back LBAs in runs of 256 and compare them with the model."""
        if lbas is None:
            lbas = sorted(self.model.data)
        runs = []
        for lba in lbas:
            if runs and runs[-1][0] + runs[-1][1] == lba and runs[-1][1] < 256:
                runs[-1][1] += 1
            else:
                runs.append([lba, 1])
        self.log.info("reading back %d LBAs in %d commands", len(lbas), len(runs))
        pending = []
        for lba, length in runs:
            pending.append(await self.submit(HOP_READ, lba, length, note="readback"))
        for command in pending:
            await command.wait()
        self.check()
