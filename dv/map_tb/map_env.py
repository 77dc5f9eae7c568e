"""Map unit testbench: every neighbour of cfl_map around one cycle loop."""

import heapq
import logging
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge

from map_handshake import BenchError, Sink, Source, Transfer
from map_model import (CAS, GCHK, LOOKUP, LOSE, SNAP, UNMAP, WRITE, XRD, MapMismatch, MapModel)
from map_ports import (CAS_REQ, CAS_RSP, L2P_BUFFERED, L2P_MAPPED, MRD_DONE, MRD_REQ,
                       MREQ, MREQ_LOOKUP, MREQ_NAMES, MREQ_UNMAP, MREQ_WRITE, MRSP,
                       MSHRS, MSLOT_MSHR_BASE, MSLOT_WBT_BASE, VDELTA, WB_ENTRIES, WBK_BEAT,
                       WBK_DONE, WBK_PLACE, WBT_ENTRIES, beat_entries, buffered, entry_kind,
                       entry_value, make_ppa, mapped, page_beats, show_entry)
from model.encodings import TEST_GEOMETRY

CLOCK_PERIOD_PS = 2778
UIDS = 64
GC_IDS = 256
SUMMARY_SLOTS = (20, 21)


# Cycles within which the map frees a writeback entry after its program or its last
# slot read, bounded by the directory port's turns
ENTRY_SETTLE = 64


class UnitRequest:
    """One unit request on the cmd port and what came back for it."""

    serial_count = 0

    def __init__(self, op, lba, wbi=0, note=""):
        UnitRequest.serial_count += 1
        self.serial = UnitRequest.serial_count
        self.op = op
        self.lba = lba
        self.wbi = wbi
        self.note = note
        self.uid = None
        self.taken = None
        self.seen = None
        self.entry = None
        self.joined = None
        self.epoch = None
        self.model_op = None
        self.done = Event()
        self.lost = False
        self.park = False
        self.relookup = None
        self.committed = None

    def __str__(self):
        text = f"{MREQ_NAMES[self.op]} lba={self.lba}"
        if self.op == MREQ_WRITE:
            text += f" wbi={self.wbi}"
        return text


class WbEntry:
    """A write-buffer entry held by the testbench's allocator."""

    def __init__(self, wbi, lba, ppa, cycle):
        self.wbi = wbi
        self.lba = lba
        self.ppa = ppa
        self.allocated = cycle
        self.write_taken = None
        self.committed = None
        self.programmed = None
        self.cas = None
        self.answered = None
        self.woken = None
        self.freed = False
        self.unit = None


class CasRecord:
    def __init__(self, port, lba, expect, new, cas_id, entry=None, note=""):
        self.port = port
        self.lba = lba
        self.expect = expect
        self.new = new
        self.id = cas_id
        self.entry = entry
        self.note = note
        self.taken = None
        self.answered = None
        self.ok = None
        self.woken = None
        self.model_op = None
        self.done = Event()


class Writeback:
    def __init__(self, segment, mslot, cycle):
        self.segment = segment
        self.mslot = mslot
        self.first = cycle
        self.beats = []
        self.snaps = []
        self.last = None
        self.placed = None
        self.ppa = None
        self.done = None
        self.hold_until_pad = False
        self.release_at = None
        self.padded = None
        self.placements = []
        self.forced = False
        self.forced_bit = None


class MapRead:
    def __init__(self, ppa, mslot, segment, cycle, source=None):
        self.ppa = ppa
        self.mslot = mslot
        self.segment = segment
        self.source = source
        self.taken = cycle
        self.fail = False
        self.fail_beats = 0
        self.start_at = None
        self.beats_sent = 0
        self.beats_queued = False
        self.done_at = None
        self.done = None
        self.held = False
        self.short = None


class MapBench:
    """Drives and checks cfl_map, playing cfl_cmd, cfl_alloc, cfl_fsch, cfl_gc and cfl_hmap."""

    OUTPUT_VALIDS = ["o_ursp_valid", "o_wake_valid", "o_acas_rsp_valid", "o_commit_valid",
                     "o_vdelta_valid", "o_wbk_valid", "o_padp_valid", "o_mrd_valid",
                     "o_gcas_rsp_valid", "o_gchk_rsp_valid", "o_gmchk_rsp_valid",
                     "o_dirty_valid", "o_xrd_rsp_valid", "o_gsum_valid"]
    READIES = ["o_ureq_ready", "o_acas_ready", "o_gcas_ready", "o_gchk_ready", "o_gmchk_ready",
               "o_eflip_ready", "o_xrd_ready", "o_min_tready", "o_gforce_ready"]
    INPUTS = ["i_rst_n", "i_flash_live", "i_ureq_valid", "i_ureq", "i_eleave_valid",
              "i_eleave_epoch", "i_acas_valid", "i_acas", "i_vdelta_ready", "i_wbk_ready",
              "i_wbk_place_valid", "i_wbk_place", "i_wbk_done_valid", "i_wbk_done",
              "i_padp_ready", "i_mrd_ready", "i_mrd_done_valid", "i_mrd_done", "i_min_tvalid",
              "i_min_tdata", "i_min_tlast", "i_min_tid", "i_gcas_valid", "i_gcas",
              "i_gchk_valid", "i_gchk_lba", "i_gchk_ppa", "i_gchk_id", "i_gmchk_valid",
              "i_gmchk_segment", "i_gmchk_ppa", "i_eflip_valid", "i_dirty_ready",
              "i_xrd_valid", "i_xrd_lba", "i_hjoin_valid", "i_clear_map_loss", "i_gforce_valid",
              "i_gforce_segment", "i_gsum_ready"]

    def __init__(self, dut, seed, max_cycles=200_000, stall_cycles=20_000, backpressure=0.6):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.map_tb")
        self.log.setLevel(logging.DEBUG if os.environ.get("MAP_TB_TRACE") else logging.INFO)
        self.geometry = TEST_GEOMETRY
        self.seg_entries = self.geometry.seg_entries
        self.segments = self.geometry.segments
        self.user_lbas = self.geometry.user_lbas
        watched = os.environ.get("MAP_TB_WATCH_SEGMENT")
        self.model = MapModel(self.geometry, self.geometry.map_page_units,
                              self._watcher(int(watched)) if watched else None)
        self.max_cycles = max_cycles
        self.stall_cycles = stall_cycles
        self.handles = {}
        self.driven = {}
        self.cycle = 0
        self.errors = []
        self.error_event = Event()
        self.waiters = []
        self.traffic = None
        self.reset_request = False

        # Behaviour of the neighbours, kept across resets
        self.auto_cas = True
        self.cas_delay = (20, 300)
        self.auto_place = True
        self.place_delay = (0, 40)
        self.done_delay = (20, 600)
        self.hold_done = False
        self.hold_segments = set()
        self.hold_for_pad = 0.0
        self.replace_rate = 0.0
        self.pad_release = 4000
        self.read_delay = (2, 80)
        self.hold_reads = False
        self.auto_leave = True
        self.leave_delay = (0, 200)

        # Sources the testbench drives
        self.ureq = Source(self, "i_ureq_valid", "o_ureq_ready", rate=1.0)
        self.eleave = Source(self, "i_eleave_valid", None)
        self.acas = Source(self, "i_acas_valid", "o_acas_ready")
        self.place = Source(self, "i_wbk_place_valid", None)
        self.wdone = Source(self, "i_wbk_done_valid", None)
        self.mrd_done = Source(self, "i_mrd_done_valid", None)
        self.min = Source(self, "i_min_tvalid", "o_min_tready", rate=0.8)
        self.gcas = Source(self, "i_gcas_valid", "o_gcas_ready")
        self.gchk = Source(self, "i_gchk_valid", "o_gchk_ready")
        self.gmchk = Source(self, "i_gmchk_valid", "o_gmchk_ready")
        self.eflip = Source(self, "i_eflip_valid", "o_eflip_ready")
        self.xrd = Source(self, "i_xrd_valid", "o_xrd_ready")
        self.hjoin = Source(self, "i_hjoin_valid", None)
        self.clear_loss = Source(self, "i_clear_map_loss", None)
        self.gforce = Source(self, "i_gforce_valid", "o_gforce_ready")
        self.sources = [self.ureq, self.eleave, self.acas, self.place, self.wdone, self.mrd_done,
                        self.min, self.gcas, self.gchk, self.gmchk, self.eflip, self.xrd,
                        self.hjoin, self.clear_loss, self.gforce]

        # Sinks the unit drives
        self.vdelta = Sink(self, "o_vdelta", "o_vdelta_valid", "i_vdelta_ready", ["o_vdelta"],
                           self._vdelta, backpressure)
        self.wbk = Sink(self, "o_wbk", "o_wbk_valid", "i_wbk_ready", ["o_wbk"], self._wbk_beat,
                        backpressure)
        self.padp = Sink(self, "o_padp", "o_padp_valid", "i_padp_ready", ["o_padp"], self._padp,
                         backpressure)
        self.mrd = Sink(self, "o_mrd", "o_mrd_valid", "i_mrd_ready", ["o_mrd"], self._mrd,
                        backpressure)
        self.dirty = Sink(self, "o_dirty", "o_dirty_valid", "i_dirty_ready", ["o_dirty_lba"],
                          self._dirty, backpressure)
        self.gsum = Sink(self, "o_gsum", "o_gsum_valid", "i_gsum_ready",
                         ["o_gsum_data", "o_gsum_last", "o_gsum_mslot"], self._gsum, backpressure)
        self.sinks = [self.dirty, self.vdelta, self.wbk, self.padp, self.mrd, self.gsum]

        self._reset_state()

    def _watcher(self, segment):
        """Trace every access to one segment, for debugging."""
        def watch(lba, text=None):
            if text is None:
                return lba // self.seg_entries == segment
            self.log.info("watch: %s", text)
            return None
        return watch

    # Signals

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = getattr(self.dut, name)
            self.handles[name] = handle
        return handle

    def bit(self, name):
        try:
            return int(self.handle(name).value)
        except ValueError:
            self.fail(f"{name} is unknown")

    def word(self, name):
        try:
            return int(self.handle(name).value)
        except ValueError:
            self.fail(f"{name} is unknown")

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.handle(name).value = value
            self.driven[name] = value

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        if not self.errors:
            self.log.error(text)
        self.errors.append(text)
        self.error_event.set()
        raise BenchError(text)

    def check(self):
        if self.errors:
            raise BenchError(self.errors[0])

    def progress(self, cycle):
        self.last_progress = cycle

    # State

    def _reset_state(self):
        self.model.reset()
        self.in_reset = False
        self.reset_edges = 0
        self.sweep_done = False
        self.sweep_cycle = None
        self.release_cycle = None
        self.flash_live = False
        self.last_progress = self.cycle
        self.flash_live_at = None
        self.timers = []
        self.pending_wakes = {}
        for port in self.sources:
            port.clear()
        for sink in self.sinks:
            sink.clear()

        # Requests offered but not yet taken, per LBA
        self.queued = Counter()

        # cfl_cmd
        self.free_uids = deque(range(UIDS))
        self.units = {}
        self.parked = {}
        self.leaves_due = []
        self.unit_stats = Counter()

        # cfl_alloc write buffer
        self.wb_head = 0
        self.wb_tail = 0
        self.wb_entries = {}
        self.incarnations = {}
        self.acas_outstanding = {}
        self.cas_due = []
        self.host_offset = 0
        self.host_sb = 0
        self.host_sbs = list(range(0, 40))

        # cfl_alloc writebacks
        self.writebacks = {}
        self.wb_by_segment = {}
        self.writeback_log = []
        self.map_sb = 48
        self.map_offset = 0
        self.pads = []
        self.placed_writebacks = {}

        # cfl_fsch map reads, and slot reads answered from the metadata buffer
        self.map_reads = {}
        self.map_read_log = []
        self.slot_read_log = []
        self.meta_buffer = {}
        self.entry_settle = {}
        self.fail_segments = {}
        self.short_segments = {}
        self.interleave_strays = None
        self.clear_with_failure = False
        self.gsum_expected = deque()
        self.forces_pending = set()
        self.forces_seen = set()

        # cfl_gc
        self.gc_offset = 0
        self.gcas_outstanding = {}
        self.gchk_outstanding = {}
        self.gmchk_outstanding = deque()
        self.gc_ids = deque(range(GC_IDS))
        self.gchk_ids = deque(range(GC_IDS))
        self.last_flip = -1000
        self.flips = 0

        # cfl_hmap
        self.xrd_outstanding = {}
        self.xrd_pending = set()
        self.dirty_seen = Counter()
        self.dirty_queue = deque()
        self.queued_answers = []
        self.vdelta_log = deque(maxlen=256)
        self.dirty_allowed = Counter()
        self.dirty_expected = Counter()
        self.dirty_log = []

        # Epoch watch
        self.empty_history = deque(maxlen=16)
        self.loss_set_cycle = None
        self.loss_clear_cycle = None
        self.last_loss_cycle = None
        self.events = Counter()

    # Start and reset

    async def start(self, reset_cycles=6, flash_live_delay=4, first=None):
        """Start the clock and reset the unit, returning once the sweep has ended."""
        self.log.info("map testbench seed %d", self.seed)
        for name in self.INPUTS:
            self.drive(name, 0)
        cocotb.start_soon(Clock(self.handle("i_clk"), CLOCK_PERIOD_PS, unit="ps").start())
        self.engine = cocotb.start_soon(self._engine())
        return await self.reset(reset_cycles, flash_live_delay, first)

    async def reset(self, cycles=6, flash_live_delay=4, first=None):
        """Assert reset, release it and wait for the sweep.

        first is an (op, lba) unit request offered from the release on, so
        that it is the first transfer the unit takes after its sweep. It is
        returned.
        """
        self.reset_plan = (cycles, flash_live_delay)
        self.reset_request = True
        self.reset_done = Event()
        self.first_request = first
        self.first_unit = None
        await self.reset_done.wait()
        self.check()
        return self.first_unit

    def _assert_reset(self):
        cycles, _ = self.reset_plan
        self.reset_request = False
        for unit in list(self.units.values()):
            unit.lost = True
            unit.done.set()
        for record in list(self.acas_outstanding.values()) + list(self.gcas_outstanding.values()):
            record.done.set()
        self._reset_state()
        self.in_reset = True
        self.reset_left = cycles
        for name in self.INPUTS:
            self.drive(name, 0)
        self.log.info("cycle %d: reset asserted for %d cycles", self.cycle, cycles)
        if self.first_request is not None:
            op, lba = self.first_request
            if op == MREQ_WRITE:
                self.first_unit = self.write(lba, "first after reset")
            else:
                self.first_unit = self.submit_unit(UnitRequest(op, lba, note="first after reset"))
            self.first_request = None

    def _release_reset(self):
        self.in_reset = False
        self.release_cycle = self.cycle
        self.drive("i_rst_n", 1)
        self.last_progress = self.cycle
        self.log.info("cycle %d: reset released", self.cycle)

    # The cycle loop

    async def _engine(self):
        edge = RisingEdge(self.handle("i_clk"))
        while True:
            await edge
            self.cycle += 1
            try:
                self._edge()
            except (BenchError, MapMismatch) as error:
                self.log.info("at the failure: %s; min stream %s, o_min_tready %s",
                              self.describe_busy(),
                              "idle" if self.min.idle else f"{len(self.min.queue)} beats queued",
                              self.handle("o_min_tready").value)
                if not self.errors:
                    self.errors.append(f"cycle {self.cycle}: {error}")
                    self.log.error("cycle %d: %s", self.cycle, error)
                self.error_event.set()
                for waiter in self.waiters:
                    waiter[1].set()
                return

    def _edge(self):
        cycle = self.cycle
        if cycle > self.max_cycles:
            self.fail(f"cycle budget of {self.max_cycles} spent")
        if self.reset_request:
            self._assert_reset()
            return
        if self.release_cycle is None and not self.in_reset:
            return
        if self.in_reset:
            self.reset_edges += 1
            if self.reset_edges >= 2:
                self._check_idle("in reset")
            self.reset_left -= 1
            if self.reset_left <= 0:
                self._release_reset()
            self._drive_all()
            return

        # Sweep
        if not self.sweep_done:
            if self.bit("o_sweep_done"):
                self.sweep_done = True
                self.sweep_cycle = cycle
                self.log.info("cycle %d: sweep done %d cycles after reset", cycle,
                              cycle - self.release_cycle)
                self.flash_live_at = cycle + self.reset_plan[1]
                self.reset_done.set()
            else:
                self._check_idle("during the sweep")
                if cycle - self.release_cycle > 50_000:
                    self.fail("sweep did not end within 50,000 cycles")
                self._drive_all()
                return
        elif not self.bit("o_sweep_done"):
            self.fail("o_sweep_done fell after the sweep")
        if not self.flash_live:
            if self.flash_live_at is not None and cycle >= self.flash_live_at:
                self.flash_live = True
                self.drive("i_flash_live", 1)
            elif self.bit("o_mrd_valid"):
                self.fail("map read offered before flash live (Map pipeline)")

        # Transfers the testbench offered
        for source in self.sources:
            source.sample(cycle)

        # Outputs of the unit
        for sink in self.sinks:
            sink.sample(cycle)
        self._monitor_outputs(cycle)
        self._match_queued_answers()

        # Checks over time
        self._check_epoch(cycle)
        self._check_map_loss(cycle)
        self.model.settle()

        # Neighbours act
        self._scheduled(cycle)
        if self.traffic is not None:
            self.traffic.step(cycle)
        if cycle - self.last_progress > self.stall_cycles and self.busy():
            self.fail(f"no transfer for {self.stall_cycles} cycles with work outstanding: "
                      f"{self.describe_busy()}")
        self._wake_waiters()
        self._drive_all()

    def _drive_all(self):
        for source in self.sources:
            source.drive()
        for sink in self.sinks:
            sink.drive()

    def _check_idle(self, when):
        for name in self.OUTPUT_VALIDS:
            if self.bit(name):
                self.fail(f"{name} is high {when}")
        for name in self.READIES:
            if self.bit(name):
                self.fail(f"{name} is high {when}")

    # Waiting

    def _wake_waiters(self):
        keep = []
        for condition, event in self.waiters:
            if condition():
                event.set()
            else:
                keep.append((condition, event))
        self.waiters = keep

    async def wait_for(self, condition, what="condition", limit=None):
        limit = limit or self.stall_cycles
        start = self.cycle
        event = Event()
        self.waiters.append((lambda: condition() or self.cycle - start > limit, event))
        await event.wait()
        self.check()
        if not condition():
            self.fail(f"{what} not reached within {limit} cycles: {self.describe_busy()}")

    async def cycles(self, count):
        target = self.cycle + count
        await self.wait_for(lambda: self.cycle >= target, "cycle count", limit=count + 1)

    # Outputs without ready

    def _monitor_outputs(self, cycle):
        if self.bit("o_commit_valid"):
            self._commit(self.word("o_commit_wbi"), cycle)
        if self.bit("o_ursp_valid"):
            self._unit_response(MRSP.unpack(self.word("o_ursp")), cycle)
        if self.bit("o_wake_valid"):
            self._wake(self.word("o_wake_wbi"), cycle)
        if self.bit("o_acas_rsp_valid"):
            self._acas_answer(CAS_RSP.unpack(self.word("o_acas_rsp")), cycle)
        if self.bit("o_gcas_rsp_valid"):
            self._gcas_answer(CAS_RSP.unpack(self.word("o_gcas_rsp")), cycle)
        if self.bit("o_gchk_rsp_valid"):
            self._gchk_answer(self.word("o_gchk_rsp_id"), self.bit("o_gchk_rsp_live"), cycle)
        if self.bit("o_gmchk_rsp_valid"):
            self._gmchk_answer(self.bit("o_gmchk_rsp_live"), cycle)
        if self.bit("o_xrd_rsp_valid"):
            self._xrd_answer(self.word("o_xrd_rsp_lba"), self.word("o_xrd_rsp_entry"), cycle)
        if self.bit("o_evt_map_read"):
            self.events["map_read"] += 1
        if self.bit("o_evt_map_writeback"):
            self.events["map_writeback"] += 1

    def _match_queued_answers(self):
        """WRITE and UNMAP answers and successful GC CAS answers leave in dirty-bit order."""
        if not self.queued_answers:
            return
        count = len(self.queued_answers)
        oldest = list(self.dirty_queue)[:count]
        answered = sorted(lba for lba, _ in self.queued_answers)
        if len(oldest) < count or sorted(oldest) != answered:
            what = ", ".join(text for _, text in self.queued_answers)
            self.fail(f"{what} answered while the oldest dirty-bit sets not yet matched by an "
                      f"answer are for LBAs {oldest or 'none'} (Map pipeline, stage C)")
        for _ in range(count):
            self.dirty_queue.popleft()
        self.queued_answers = []

    # cfl_cmd: unit requests

    def submit_unit(self, unit):
        if not self.free_uids:
            self.fail("testbench ran out of unit IDs")
        unit.uid = self.free_uids.popleft()
        self.units[unit.uid] = unit
        self.queued[unit.lba] += 1
        self.ureq.push(Transfer({"i_ureq": MREQ.pack(op=unit.op, uid=unit.uid, lba=unit.lba,
                                                     wbi=unit.wbi)},
                                lambda transfer, cycle: self._unit_taken(unit, cycle)))
        return unit

    def _unit_taken(self, unit, cycle):
        unit.taken = cycle
        self.queued[unit.lba] -= 1
        kind = {MREQ_LOOKUP: LOOKUP, MREQ_WRITE: WRITE, MREQ_UNMAP: UNMAP}[unit.op]
        args = {"wbi": unit.wbi} if unit.op == MREQ_WRITE else {}
        unit.model_op = self.model.begin(kind, "ureq", unit.lba, cycle, note=unit.note, **args)
        if unit.op != MREQ_LOOKUP:
            self.dirty_allowed[unit.lba] += 1
            self.dirty_expected[unit.lba] += 1
        if unit.op == MREQ_WRITE:
            entry = self.wb_entries.get(unit.wbi)
            if entry is not None and entry.lba == unit.lba:
                entry.write_taken = cycle

    def _unit_response(self, fields, cycle):
        unit = self.units.pop(fields["uid"], None)
        if unit is None or unit.taken is None:
            self.fail(f"unit response for uid {fields['uid']} with no request outstanding")
        self.free_uids.append(unit.uid)
        unit.seen = cycle
        unit.entry = fields["entry"]
        unit.joined = fields["joined"]
        unit.epoch = fields["epoch"]
        self.unit_stats[MREQ_NAMES[unit.op]] += 1
        lba = unit.lba
        if unit.op == MREQ_LOOKUP:
            should_join = entry_kind(unit.entry) == L2P_MAPPED
            if unit.joined != should_join:
                self.fail(f"LOOKUP lba {lba} returned {show_entry(unit.entry)} with joined "
                          f"{unit.joined} (Read epoch)")
            self.model.finish(unit.model_op, cycle, unit.entry)
            if unit.joined:
                self.log.debug("cycle %d: LBA %d joins epoch %d", cycle, lba, unit.epoch)
                self.model.join(unit.epoch)
                self.unit_stats["joined"] += 1
                if self.auto_leave:
                    self.schedule_leave(unit.epoch)
            if entry_kind(unit.entry) == L2P_BUFFERED:
                self._park(unit, cycle)
        else:
            if unit.joined:
                self.fail(f"{MREQ_NAMES[unit.op]} lba {lba} answered with joined set "
                          f"(Read epoch)")
            self.queued_answers.append((lba, str(unit)))
            unit.model_op.keys["dirty queue"] = cycle
            if unit.op == MREQ_WRITE:
                if unit.committed is None:
                    self.fail(f"{unit} answered before its commit was reported "
                              f"(Write path between units)")
            self.model.finish(unit.model_op, cycle)
        unit.done.set()

    def _park(self, unit, cycle):
        wbi = entry_value(unit.entry)
        incarnation = self._incarnation(wbi, unit.lba)
        if incarnation is not None and incarnation.woken is not None:
            self.fail(f"LOOKUP lba {unit.lba} returned BUFFERED({wbi}) at cycle {cycle}, but the "
                      f"wake for entry {wbi} came at cycle {incarnation.woken} (Write path "
                      f"between units, parked reads)")
        self.unit_stats["parked"] += 1
        if unit.park:
            self.parked.setdefault(wbi, []).append(unit)

    def _incarnation(self, wbi, lba):
        for entry in reversed(self.incarnations.get(wbi, [])):
            if entry.lba == lba:
                return entry
        return None

    def schedule_leave(self, epoch, delay=None):
        if delay is None:
            delay = self.rng.randint(*self.leave_delay)
        self.leaves_due.append((self.cycle + delay, epoch))

    def leave(self, epoch):
        def taken(transfer, cycle):
            self.log.debug("cycle %d: leave epoch %d, counts %s", cycle, epoch,
                           self.model.epoch_count)
            self.model.leave(epoch)

        self.eleave.push(Transfer({"i_eleave_epoch": epoch}, taken))

    # cfl_alloc: write buffer, commits and commit CAS

    def wb_free(self):
        return WB_ENTRIES - (self.wb_head - self.wb_tail)

    def next_host_ppa(self):
        geometry = self.geometry
        if self.host_offset >= geometry.units_per_sb - 1:
            self.host_offset = 0
            self.host_sb = (self.host_sb + 1) % len(self.host_sbs)
        page, die, plane, unit = geometry.location(self.host_offset)
        self.host_offset += 1
        return make_ppa(self.host_sbs[self.host_sb], page, die, plane, unit)

    def next_gc_ppa(self):
        geometry = self.geometry
        offset = self.gc_offset % (geometry.units_per_sb - 1)
        sb = 40 + (self.gc_offset // (geometry.units_per_sb - 1)) % 8
        self.gc_offset += 1
        page, die, plane, unit = geometry.location(offset)
        return make_ppa(sb, page, die, plane, unit)

    def next_map_ppa(self):
        geometry = self.geometry
        if self.map_offset >= geometry.units_per_sb - 1:
            self.map_offset = 0
            self.map_sb += 1
            if self.map_sb >= geometry.superblocks:
                self.fail("testbench ran out of map page locations")
        page, die, plane, unit = geometry.location(self.map_offset)
        self.map_offset += 1
        return make_ppa(self.map_sb, page, die, plane, unit)

    def allocate(self, lba):
        """Take the write-buffer entry at the head, or None if the buffer is full."""
        if self.wb_free() <= 0:
            return None
        wbi = self.wb_head % WB_ENTRIES
        self.wb_head += 1
        entry = WbEntry(wbi, lba, self.next_host_ppa(), self.cycle)
        low, high = self.cas_delay
        entry.programmed = self.cycle + self.rng.randint(low, high)
        self.wb_entries[wbi] = entry
        self.incarnations.setdefault(wbi, []).append(entry)
        if len(self.incarnations[wbi]) > 4:
            self.incarnations[wbi].pop(0)
        return entry

    def _free_entry(self, entry):
        entry.freed = True
        while self.wb_tail < self.wb_head:
            head = self.wb_entries.get(self.wb_tail % WB_ENTRIES)
            if head is None or not head.freed:
                break
            del self.wb_entries[self.wb_tail % WB_ENTRIES]
            self.wb_tail += 1

    def write(self, lba, note=""):
        """A WRITE unit with a fresh write-buffer entry, or None if the buffer is full."""
        entry = self.allocate(lba)
        if entry is None:
            return None
        entry.unit = self.submit_unit(UnitRequest(MREQ_WRITE, lba, entry.wbi, note))
        return entry.unit

    def _commit(self, wbi, cycle):
        entry = self.wb_entries.get(wbi)
        if entry is None or entry.write_taken is None:
            self.fail(f"commit of write-buffer entry {wbi} with no WRITE taken for it")
        if entry.committed is not None:
            self.fail(f"second commit of write-buffer entry {wbi}")
        entry.committed = cycle
        entry.unit.committed = cycle
        entry.unit.model_op.keys["stage C"] = cycle
        heapq.heappush(self.cas_due, (entry.programmed, entry.unit.serial, entry))
        self.events["commit"] += 1

    def commit_cas(self, lba, expect, new, cas_id, entry=None, note=""):
        record = CasRecord("acas", lba, expect, new, cas_id, entry, note)
        if entry is not None:
            entry.cas = record
        self.queued[lba] += 1
        self.acas.push(Transfer({"i_acas": CAS_REQ.pack(lba=lba, expect_entry=expect,
                                                        new_entry=new, id=cas_id)},
                                lambda transfer, cycle: self._cas_taken(record, cycle)))
        return record

    def _cas_taken(self, record, cycle):
        record.taken = cycle
        self.queued[record.lba] -= 1
        record.model_op = self.model.begin(CAS, record.port, record.lba, cycle, note=record.note,
                                           expect=record.expect, new=record.new)
        table = self.acas_outstanding if record.port == "acas" else self.gcas_outstanding
        if record.id in table:
            self.fail(f"testbench reused {record.port} ID {record.id} while outstanding")
        table[record.id] = record
        if record.port == "acas":
            self.pending_wakes.setdefault(record.id, deque()).append(record)
        if record.port == "gcas":
            self.dirty_allowed[record.lba] += 1

    def _acas_answer(self, fields, cycle):
        record = self.acas_outstanding.pop(fields["id"], None)
        if record is None:
            self.fail(f"commit CAS answer for ID {fields['id']} with none outstanding")
        record.answered = cycle
        record.ok = fields["ok"]
        record.model_op.keys["stage C"] = cycle
        self.model.finish(record.model_op, cycle, record.ok)
        self.events["acas_ok" if record.ok else "acas_fail"] += 1
        if record.ok:
            self._claim_vdelta(record, cycle)
        if record.entry is not None:
            record.entry.answered = cycle
            self._free_entry(record.entry)
        if record.ok and entry_kind(record.new) == L2P_MAPPED:
            self.note_mapped(record.lba)
        record.done.set()

    def _wake(self, wbi, cycle):
        queue = self.pending_wakes.get(wbi)
        if not queue:
            self.fail(f"wake for write-buffer entry {wbi} with no commit CAS taken for it")
        record = queue.popleft()
        record.woken = cycle
        if record.entry is not None:
            record.entry.woken = cycle
        self.events["wake"] += 1
        for unit in self.parked.pop(wbi, []):
            again = UnitRequest(MREQ_LOOKUP, unit.lba, note="after wake")
            again.park = True
            unit.relookup = again
            self.submit_unit(again)

    def note_mapped(self, lba):
        if self.traffic is not None:
            self.traffic.note_mapped(lba)

    # cfl_alloc: valid counts

    def _vdelta(self, word, cycle):
        fields = VDELTA.unpack(word)
        self.model.vdelta(fields)
        self.vdelta_log.append([cycle, fields, False])
        self.events["vdelta"] += 1

    def _claim_vdelta(self, record, cycle):
        """A successful CAS that moves a count has its change taken before its answer."""
        dec = entry_kind(record.expect) == L2P_MAPPED
        inc = entry_kind(record.new) == L2P_MAPPED
        dec_sb = entry_value(record.expect) >> 18
        inc_sb = entry_value(record.new) >> 18
        if not (dec or inc) or (dec and inc and dec_sb == inc_sb):
            return
        for item in self.vdelta_log:
            taken, fields, claimed = item
            if claimed or taken >= cycle:
                continue
            if fields["dec_valid"] == dec and fields["inc_valid"] == inc and \
                    (not dec or fields["dec_sb"] == dec_sb) and \
                    (not inc or fields["inc_sb"] == inc_sb) and fields["amount"] == 1:
                item[2] = True
                return
        self.fail(f"{record.port} CAS of LBA {record.lba} ({show_entry(record.expect)} to "
                  f"{show_entry(record.new)}) answered before its valid-count change was taken "
                  f"(Map pipeline, stage C)")

    # cfl_alloc: writebacks and pads

    def _wbk_beat(self, word, cycle):
        fields = WBK_BEAT.unpack(word)
        mslot = fields["mslot"]
        segment = fields["segment"]
        writeback = self.writebacks.get(mslot)
        if writeback is None or writeback.last is not None:
            self._writeback_start(segment, mslot, cycle)
            writeback = self.writebacks[mslot]
        elif writeback.segment != segment:
            self.fail(f"writeback beat for segment {segment} inside the writeback of segment "
                      f"{writeback.segment} (metadata slot {mslot})")
        index = len(writeback.beats)
        if index == 0:
            writeback.forced_bit = fields["forced"]
            if fields["forced"] and not writeback.forced:
                self.fail(f"writeback of segment {segment} marked forced, and no force of it "
                          f"was taken")
        elif fields["forced"] != writeback.forced_bit:
            self.fail(f"writeback of segment {segment}: beat {index} has forced="
                      f"{fields['forced']} after forced={writeback.forced_bit}")
        writeback.beats.append(fields["data"])
        expected_last = index == self.seg_entries // 4 - 1
        if fields["last"] != expected_last:
            self.fail(f"writeback of segment {segment}: beat {index} has last={fields['last']}")
        for offset, entry in enumerate(beat_entries(fields["data"])):
            self.model.finish(writeback.snaps[index * 4 + offset], cycle, entry)
        if expected_last:
            writeback.last = cycle
            self.log.debug("cycle %d: writeback of segment %d out", cycle, segment)
            if self.auto_place:
                low, high = self.place_delay
                self.at(cycle + self.rng.randint(low, high),
                        lambda: self.place_writeback(writeback))

    def _writeback_start(self, segment, mslot, cycle):
        if not MSLOT_WBT_BASE <= mslot < MSLOT_WBT_BASE + WBT_ENTRIES:
            self.fail(f"writeback of segment {segment} names metadata slot {mslot}, outside the "
                      f"writeback slots 8 to 15 (Encodings, metadata slots)")
        if mslot in self.writebacks:
            self.fail(f"writeback of segment {segment} reuses metadata slot {mslot} before the "
                      f"writeback of segment {self.writebacks[mslot].segment} is done")
        for read in self.map_reads.values():
            if read.source is not None and read.source.mslot == mslot:
                self.fail(f"writeback of segment {segment} reuses metadata slot {mslot} while a "
                          f"slot read of it for segment {read.segment} is outstanding (Map "
                          f"cache, slot reads)")
        if not 0 <= segment < self.segments:
            self.fail(f"writeback of segment {segment}, past the last segment")
        if segment in self.wb_by_segment:
            self.fail(f"second writeback of segment {segment} while one is in flight "
                      f"(Map cache)")
        for read in self.map_reads.values():
            if read.segment == segment:
                self.fail(f"writeback of segment {segment} while a map read of it is "
                          f"outstanding (Map cache)")
        writeback = Writeback(segment, mslot, cycle)
        writeback.forced = segment in self.forces_seen
        self.forces_seen.discard(segment)
        self.forces_pending.discard(segment)

        # An evicted slot is copied as it stood when it was chosen, before the first beat.
        # A forced writeback streams a slot that stays in use, so each entry may take any
        # value it had between the first beat and its own beat.
        base = segment * self.seg_entries
        for index in range(self.seg_entries):
            op = self.model.begin(SNAP, None, base + index, cycle,
                                  note="forced" if writeback.forced else "")
            if not writeback.forced:
                op.resp = cycle
            writeback.snaps.append(op)
        self.writebacks[mslot] = writeback
        self.wb_by_segment[segment] = writeback
        self.meta_buffer[mslot] = writeback
        self.writeback_log.append((cycle, segment))
        self.events["writeback"] += 1
        self.log.debug("cycle %d: writeback of segment %d starts", cycle, segment)

    def place_writeback(self, writeback, ppa=None):
        writeback.ppa = ppa if ppa is not None else self.next_map_ppa()
        fields = {"i_wbk_place": WBK_PLACE.pack(segment=writeback.segment, ppa=writeback.ppa)}

        def placed(transfer, cycle):
            writeback.placed = cycle
            writeback.placements.append(writeback.ppa)
            self.placed_writebacks[writeback.ppa] = {"writeback": writeback, "placed": cycle,
                                                     "ended": None}
            self.log.debug("cycle %d: writeback of segment %d placed at %#x", cycle,
                           writeback.segment, writeback.ppa)
            if writeback.release_at is None:
                self._plan_done(writeback, cycle)

        self.place.push(Transfer(fields, placed))

    def _plan_done(self, writeback, cycle):
        if self.hold_done or writeback.segment in self.hold_segments:
            return
        if self.rng.random() < self.hold_for_pad:
            writeback.hold_until_pad = True
            writeback.release_at = cycle + self.pad_release
        else:
            low, high = self.done_delay
            writeback.release_at = cycle + self.rng.randint(low, high)
        if self.rng.random() < self.replace_rate:
            middle = (cycle + writeback.release_at) // 2
            self.at(middle, lambda: self._place_again(writeback))
        self.at(writeback.release_at, lambda: self.finish_writeback(writeback))

    def _place_again(self, writeback):
        """Place a page again, as after a failed program, while it is still in flight."""
        if writeback.done is None:
            self.events["placed_again"] += 1
            self.place_writeback(writeback)

    def release_writebacks(self):
        """Stop holding writebacks, and place and finish every one held so far."""
        self.hold_done = False
        self.hold_segments = set()
        self.auto_place = True
        for writeback in list(self.writebacks.values()):
            if writeback.last is None:
                continue
            if writeback.ppa is None:
                self.place_writeback(writeback)
            elif writeback.placed is not None and writeback.release_at is None:
                self._plan_done(writeback, self.cycle)

    def finish_writeback(self, writeback):
        if writeback.done is not None or writeback.placed is None:
            return
        writeback.done = -1
        fields = {"i_wbk_done": WBK_DONE.pack(segment=writeback.segment, ppa=writeback.ppa,
                                              fail=0)}

        def done(transfer, cycle):
            for ppa in writeback.placements:
                self.placed_writebacks[ppa]["ended"] = cycle
            writeback.done = cycle
            del self.writebacks[writeback.mslot]
            del self.wb_by_segment[writeback.segment]
            self.entry_settle[writeback.segment] = cycle + ENTRY_SETTLE
            content = []
            for beat in writeback.beats:
                content.extend(beat_entries(beat))
            self.model.writeback_done(writeback.segment, writeback.ppa, content, cycle)
            self.log.debug("cycle %d: writeback of segment %d done at %#x", cycle,
                           writeback.segment, writeback.ppa)

        self.wdone.push(Transfer(fields, done))

    def _padp(self, ppa, cycle):
        self.pads.append((cycle, ppa))
        self.log.debug("cycle %d: pad by PPA %#x", cycle, ppa)
        self.events["pad"] += 1
        offered = self.padp.offered_at
        placement = self.placed_writebacks.get(ppa)
        if placement is None or placement["placed"] > offered or \
                (placement["ended"] is not None and placement["ended"] < offered - 16):
            self.fail(f"pad by PPA {ppa:#x} offered at cycle {offered}, when no writeback "
                      f"placed there was in flight (Map cache)")
        writeback = placement["writeback"]
        writeback.padded = cycle
        if writeback.hold_until_pad and writeback.done is None and writeback.ppa == ppa:
            self.at(cycle + self.rng.randint(5, 60), lambda: self.finish_writeback(writeback))

    # cfl_fsch: map reads and the metadata in stream

    def _mrd(self, word, cycle):
        fields = MRD_REQ.unpack(word)
        ppa = fields["ppa"]
        mslot = fields["mslot"]
        if not MSLOT_MSHR_BASE <= mslot < MSLOT_MSHR_BASE + MSHRS:
            self.fail(f"map read into metadata slot {mslot}, outside the fill slots 0 to 7")
        if not self.flash_live:
            self.fail("map read issued before flash live (Map pipeline)")
        if mslot in self.map_reads:
            self.fail(f"map read into metadata slot {mslot} while its last read is outstanding")
        if fields["slot_read"]:
            self._slot_read(fields, cycle)
            return
        if fields["src_mslot"]:
            self.fail(f"map read of PPA {ppa:#x} names source slot {fields['src_mslot']}")
        segment = self.model.segment_of_page(ppa)
        if segment is None:
            self.fail(f"map read of PPA {ppa:#x}, which is no segment's directory entry")
        if segment in self.wb_by_segment:
            self.fail(f"map read of segment {segment} while its writeback is in flight "
                      f"(Map cache)")
        for read in self.map_reads.values():
            if read.segment == segment:
                self.fail(f"second map read of segment {segment} while one is outstanding "
                          f"(Map pipeline, MSHR merge)")
        read = MapRead(ppa, mslot, segment, cycle)
        plan = self.fail_segments.pop(segment, None)
        if plan is not None:
            read.fail = True
            read.fail_beats = plan
        read.short = self.short_segments.pop(segment, None)
        self.map_reads[mslot] = read
        self.map_read_log.append((cycle, segment, mslot))
        self.log.debug("cycle %d: map read of segment %d at %#x into slot %d", cycle, segment,
                       ppa, mslot)
        self.events["map_read_taken"] += 1
        if self.hold_reads:
            read.held = True
        else:
            self._plan_read(read)

    def _slot_read(self, fields, cycle):
        """A fill from the metadata slot of the segment's writeback in flight."""
        mslot = fields["mslot"]
        source_slot = fields["src_mslot"]
        if fields["ppa"]:
            self.fail(f"slot read names PPA {fields['ppa']:#x}, expected zero (Encodings, "
                      f"descriptors)")
        source = self.meta_buffer.get(source_slot)
        if not MSLOT_WBT_BASE <= source_slot < MSLOT_WBT_BASE + WBT_ENTRIES or source is None:
            self.fail(f"slot read from metadata slot {source_slot}, which holds no map page")
        segment = source.segment
        if source.placed is None:
            self.fail(f"slot read of the writeback of segment {segment} before its page was "
                      f"placed (Map cache, slot reads)")
        if source.done is not None and source.done >= 0 and \
                self.wb_by_segment.get(segment) is not None:
            self.fail(f"slot read of an old writeback of segment {segment}")
        for read in self.map_reads.values():
            if read.segment == segment:
                self.fail(f"second fill of segment {segment} while one is outstanding "
                          f"(Map pipeline, MSHR merge)")
        read = MapRead(0, mslot, segment, cycle, source=source)
        self.map_reads[mslot] = read
        self.slot_read_log.append((cycle, segment, mslot, source_slot))
        self.log.debug("cycle %d: slot read of segment %d from slot %d into slot %d", cycle,
                       segment, source_slot, mslot)
        self.events["slot_read_taken"] += 1
        if self.hold_reads:
            read.held = True
        else:
            self._plan_read(read)

    def _plan_read(self, read):
        low, high = self.read_delay
        read.start_at = self.cycle + self.rng.randint(low, high)
        self.at(read.start_at, lambda: self._send_page(read))

    def go_live(self):
        self.flash_live_at = self.cycle + 1

    def release_reads(self):
        self.hold_reads = False
        for read in list(self.map_reads.values()):
            if read.held:
                read.held = False
                self._plan_read(read)

    def _send_page(self, read):
        if read.fail:
            beats = [self.rng.getrandbits(128) for _ in range(read.fail_beats)]
        elif read.source is not None:
            # The buffer answers with whatever the slot holds now
            holder = self.meta_buffer[read.source.mslot]
            if holder is not read.source:
                self.fail(f"slot read of segment {read.segment} finds metadata slot "
                          f"{read.source.mslot} rewritten by segment {holder.segment}")
            beats = list(read.source.beats)
        else:
            page = self.model.flash_pages[read.ppa]
            beats = page_beats(page)
            if read.short is not None:
                beats = beats[:read.short]
        count = len(beats)
        stray = self.interleave_strays
        self.interleave_strays = None
        for index, beat in enumerate(beats):
            if stray is not None and index == stray[0]:
                if stray[1] in SUMMARY_SLOTS:
                    self.summary_beats(stray[1], stray[2])
                else:
                    self.stray_beats(stray[1], stray[2])
            last = int(index == self.seg_entries // 4 - 1)
            fields = {"i_min_tdata": beat, "i_min_tlast": last, "i_min_tid": read.mslot}
            taken = None
            if index == count - 1:
                taken = lambda transfer, cycle, read=read: self._page_sent(read, cycle)
            self.min.push(Transfer(fields, taken))
        if count == 0:
            self._page_sent(read, self.cycle)

    def _page_sent(self, read, cycle):
        self.log.debug("cycle %d: page for slot %d sent", cycle, read.mslot)
        self.at(cycle + self.rng.randint(0, 8), lambda: self._read_done(read))

    def _read_done(self, read):
        fields = {"i_mrd_done": MRD_DONE.pack(mslot=read.mslot, fail=int(read.fail))}
        if read.fail and self.clear_with_failure:
            self.clear_with_failure = False
            self.clear_map_loss()

        def done(transfer, cycle):
            read.done = cycle
            self.log.debug("cycle %d: map read into slot %d done", cycle, read.mslot)
            del self.map_reads[read.mslot]
            if read.source is not None:
                self.entry_settle[read.segment] = max(self.entry_settle.get(read.segment, 0),
                                                      cycle + ENTRY_SETTLE)
            if read.fail or read.short is not None:
                base = read.segment * self.seg_entries
                for index in range(self.seg_entries):
                    op = self.model.begin(LOSE, None, base + index, read.taken)
                    self.model.finish(op, cycle)
                self.model.lose_segment(read.segment)
                self.last_loss_cycle = cycle
                if self.loss_set_cycle is None:
                    self.loss_set_cycle = cycle
                self.log.info("cycle %d: map read of segment %d failed", cycle, read.segment)

        self.mrd_done.push(Transfer(fields, done))

    def stray_beats(self, mslot, count):
        """Metadata beats for a slot with no map read, which the unit must drop."""
        if mslot in SUMMARY_SLOTS:
            self.fail("testbench sent stray beats to a summary slot")
        for index in range(count):
            fields = {"i_min_tdata": self.rng.getrandbits(128),
                      "i_min_tlast": int(index == count - 1), "i_min_tid": mslot}
            self.min.push(Transfer(fields, None))

    def summary_beats(self, mslot, count=256):
        """A summary unit read by GC, which the unit forwards once the flash is live."""
        for index in range(count):
            beat = (self.rng.getrandbits(128), int(index == count - 1), mslot)
            fields = {"i_min_tdata": beat[0], "i_min_tlast": beat[1], "i_min_tid": mslot}
            self.min.push(Transfer(fields, lambda transfer, cycle, beat=beat:
                                   self._summary_taken(beat)))

    def _summary_taken(self, beat):
        self.events["summary_beat"] += 1
        if self.flash_live:
            self.gsum_expected.append(beat)

    def _gsum(self, data, last, mslot, cycle):
        self.events["gsum"] += 1
        if not self.gsum_expected:
            self.fail(f"summary beat for slot {mslot} forwarded with none taken for GC "
                      f"(Garbage collection between units)")
        expected = self.gsum_expected.popleft()
        if (data, last, mslot) != expected:
            self.fail(f"summary beat forwarded as slot {mslot} last {last} data {data:#x}, "
                      f"expected slot {expected[2]} last {expected[1]} data {expected[0]:#x}")

    # cfl_gc: forced writebacks

    def _entry_may_live(self, segment, cycle):
        """True while the map may still hold a finished writeback's table entry.

        The entry lives on for the directory update after the program, and for as
        long as a slot read of its page is outstanding, and a force is dropped then.
        """
        if any(read.source is not None and read.segment == segment
               for read in self.map_reads.values()):
            return True
        return cycle < self.entry_settle.get(segment, 0)

    def force_writeback(self, segment):
        """Forces taken before the segment's next writeback starts are met by that one."""
        record = {"segment": segment, "taken": None}

        def taken(transfer, cycle):
            record["taken"] = cycle
            self.events["forced"] += 1
            self.forces_seen.add(segment)
            if segment not in self.wb_by_segment and not self._entry_may_live(segment, cycle):
                self.forces_pending.add(segment)
            self.log.debug("cycle %d: forced writeback of segment %d taken", cycle, segment)

        self.gforce.push(Transfer({"i_gforce_segment": segment}, taken))
        return record

    # cfl_gc: CAS, checks and epoch flips

    def gc_cas(self, lba, expect, new, note=""):
        if not self.gc_ids:
            return None
        cas_id = self.gc_ids.popleft()
        record = CasRecord("gcas", lba, expect, new, cas_id, note=note)
        self.queued[lba] += 1
        self.gcas.push(Transfer({"i_gcas": CAS_REQ.pack(lba=lba, expect_entry=expect,
                                                        new_entry=new, id=cas_id)},
                                lambda transfer, cycle: self._cas_taken(record, cycle)))
        return record

    def _gcas_answer(self, fields, cycle):
        record = self.gcas_outstanding.pop(fields["id"], None)
        if record is None:
            self.fail(f"GC CAS answer for ID {fields['id']} with none outstanding")
        self.gc_ids.append(record.id)
        record.answered = cycle
        record.ok = fields["ok"]
        self.model.finish(record.model_op, cycle, record.ok)
        self.events["gcas_ok" if record.ok else "gcas_fail"] += 1
        if record.ok:
            record.model_op.keys["dirty queue"] = cycle
            self.queued_answers.append((record.lba, f"GC CAS of LBA {record.lba}"))
            self._claim_vdelta(record, cycle)
        if record.ok:
            self.dirty_expected[record.lba] += 1
        else:
            self.dirty_allowed[record.lba] -= 1
        record.done.set()

    def gc_check(self, lba, ppa, note=""):
        if not self.gchk_ids:
            return None
        check_id = self.gchk_ids.popleft()
        record = {"lba": lba, "ppa": ppa, "id": check_id, "live": None, "done": Event(),
                  "op": None}
        self.queued[lba] += 1

        def taken(transfer, cycle):
            self.queued[lba] -= 1
            record["op"] = self.model.begin(GCHK, "gchk", lba, cycle, note=note, ppa=ppa)
            self.gchk_outstanding[check_id] = record

        self.gchk.push(Transfer({"i_gchk_lba": lba, "i_gchk_ppa": ppa, "i_gchk_id": check_id},
                                taken))
        return record

    def _gchk_answer(self, check_id, live, cycle):
        record = self.gchk_outstanding.pop(check_id, None)
        if record is None:
            self.fail(f"GC check answer for ID {check_id} with none outstanding")
        self.gchk_ids.append(check_id)
        record["live"] = live
        self.model.finish(record["op"], cycle, live)
        self.events["gchk"] += 1
        record["done"].set()

    def gc_map_check(self, segment, ppa):
        record = {"segment": segment, "ppa": ppa, "live": None, "done": Event(), "taken": None}

        def taken(transfer, cycle):
            record["taken"] = cycle
            self.gmchk_outstanding.append(record)

        self.gmchk.push(Transfer({"i_gmchk_segment": segment, "i_gmchk_ppa": ppa}, taken))
        return record

    def _gmchk_answer(self, live, cycle):
        if not self.gmchk_outstanding:
            self.fail("GC map check answer with none outstanding")
        record = self.gmchk_outstanding.popleft()
        record["live"] = live
        segment = record["segment"]
        expected = int(self.model.directory_entry(segment) == record["ppa"])
        if live != expected and not self.model.directory_changed_since(segment, record["taken"]):
            self.fail(f"GC map check of segment {segment} at PPA {record['ppa']:#x} answered "
                      f"live={live}, directory holds "
                      f"{self.model.directory_entry(segment)} (Units and their interfaces)")
        self.events["gmchk"] += 1
        record["done"].set()

    def flip(self):
        record = {"done": Event(), "taken": None}

        def taken(transfer, cycle):
            record["taken"] = cycle
            self.model.flip()
            self.log.debug("cycle %d: flip to epoch %d, counts %s", cycle, self.model.epoch,
                           self.model.epoch_count)
            self.last_flip = cycle
            self.flips += 1
            self.empty_history.clear()
            record["done"].set()

        self.eflip.push(Transfer({}, taken))
        return record

    def _check_epoch(self, cycle):
        empty = self.bit("o_old_epoch_empty")
        current = self.bit("o_epoch")
        old_count = self.model.old_epoch_count
        self.empty_history.append((empty, old_count))
        if cycle - self.last_flip > 4 and current != self.model.epoch:
            self.fail(f"o_epoch is {current}, {self.flips} flips taken make it "
                      f"{self.model.epoch} (Read epoch)")
        window = 4
        if len(self.empty_history) > window:
            recent = list(self.empty_history)[-window - 1:]
            if empty and all(count > 0 for _, count in recent):
                self.fail(f"o_old_epoch_empty is high with {old_count} reads of epoch "
                          f"{self.model.epoch ^ 1} not yet left (Read epoch)")
            if not empty and all(count == 0 for _, count in recent) and \
                    all(not value for value, _ in recent):
                self.fail(f"o_old_epoch_empty stays low although every read of epoch "
                          f"{self.model.epoch ^ 1} has left (Read epoch)")

    # cfl_hmap: dirty bits, export reads and joins

    def _dirty(self, lba, cycle):
        self.dirty_seen[lba] += 1
        self.dirty_log.append((cycle, lba))
        self.dirty_queue.append(lba)
        self.events["dirty"] += 1
        if self.dirty_seen[lba] > self.dirty_allowed[lba]:
            self.fail(f"dirty-bit set for LBA {lba} with no WRITE, UNMAP or GC CAS to answer it")

    def export_read(self, lba):
        record = {"lba": lba, "entry": None, "done": Event(), "op": None}
        self.queued[lba] += 1
        self.xrd_pending.add(lba)

        def taken(transfer, cycle):
            self.queued[lba] -= 1
            if lba in self.xrd_outstanding:
                self.fail(f"testbench sent a second export read of LBA {lba}")
            record["op"] = self.model.begin(XRD, "xrd", lba, cycle)
            self.xrd_outstanding[lba] = record

        self.xrd.push(Transfer({"i_xrd_lba": lba}, taken))
        return record

    def _xrd_answer(self, lba, entry, cycle):
        record = self.xrd_outstanding.pop(lba, None)
        if record is None:
            self.fail(f"export read answer for LBA {lba} with none outstanding")
        self.xrd_pending.discard(lba)
        record["entry"] = entry
        self.model.finish(record["op"], cycle, entry)
        self.events["xrd"] += 1
        record["done"].set()

    def host_join(self, leave_after=None):
        record = {"epoch": None}

        def taken(transfer, cycle):
            epoch = self.bit("o_epoch")
            self.log.debug("cycle %d: host-mapped read joins epoch %d", cycle, epoch)
            record["epoch"] = epoch
            self.model.join(epoch)
            self.events["hjoin"] += 1
            if leave_after is not None:
                self.schedule_leave(epoch, leave_after)

        self.hjoin.push(Transfer({}, taken))
        return record

    def clear_map_loss(self):
        def taken(transfer, cycle):
            self.loss_clear_cycle = cycle
            if self.last_loss_cycle == cycle:
                self.log.info("cycle %d: map loss set and cleared in one cycle", cycle)
                return
            self.model.map_loss = False
            self.loss_set_cycle = None

        self.clear_loss.push(Transfer({}, taken))

    def _check_map_loss(self, cycle):
        loss = self.bit("o_map_loss")
        if self.model.map_loss:
            if not loss and cycle - self.loss_set_cycle > 8:
                self.fail("o_map_loss is low after a failed map read (Failures)")
        elif loss and (self.loss_clear_cycle is None or cycle - self.loss_clear_cycle > 4):
            self.fail("o_map_loss is high with no failed map read since it was cleared")

    # Scheduling

    def at(self, cycle, action):
        self.timers.append((cycle, action))

    def _scheduled(self, cycle):
        due = [item for item in self.timers if item[0] <= cycle]
        if due:
            self.timers = [item for item in self.timers if item[0] > cycle]
            for _, action in due:
                action()
        if self.leaves_due:
            keep = []
            for when, epoch in self.leaves_due:
                if when <= cycle:
                    self.leave(epoch)
                else:
                    keep.append((when, epoch))
            self.leaves_due = keep
        while self.auto_cas and self.cas_due and self.cas_due[0][0] <= cycle:
            _, _, entry = heapq.heappop(self.cas_due)
            if entry.cas is None and not entry.freed:
                self.commit_cas(entry.lba, buffered(entry.wbi), mapped(entry.ppa), entry.wbi,
                                entry)

    # Quiet points

    def busy(self):
        return bool(self.units or self.acas_outstanding or self.gcas_outstanding
                    or self.forces_pending
                    or self.gchk_outstanding or self.gmchk_outstanding or self.xrd_outstanding
                    or self.writebacks or self.map_reads or self.parked
                    or any(not source.idle for source in self.sources))

    def describe_busy(self):
        parts = []
        if self.units:
            parts.append("units " + ", ".join(
                f"{unit}{'' if unit.taken else ' (not taken)'}"
                for unit in list(self.units.values())[:6]))
        if self.acas_outstanding:
            parts.append(f"commit CAS IDs {sorted(self.acas_outstanding)[:8]}")
        if self.gcas_outstanding:
            parts.append(f"GC CAS IDs {sorted(self.gcas_outstanding)[:8]}")
        if self.gchk_outstanding or self.gmchk_outstanding:
            parts.append(f"{len(self.gchk_outstanding)} GC checks, "
                         f"{len(self.gmchk_outstanding)} map checks")
        if self.xrd_outstanding:
            parts.append(f"export reads {sorted(self.xrd_outstanding)[:8]}")
        for writeback in self.writebacks.values():
            parts.append(f"writeback of segment {writeback.segment} ({len(writeback.beats)} "
                         f"beats, placed {writeback.placed}, done {writeback.done})")
        for read in self.map_reads.values():
            parts.append(f"map read of segment {read.segment} into slot {read.mslot}")
        if self.parked:
            parts.append(f"reads parked on entries {sorted(self.parked)[:8]}")
        if self.forces_pending:
            parts.append(f"forced writebacks of segments {sorted(self.forces_pending)} not yet "
                         f"started")
        for source in self.sources:
            if not source.idle:
                parts.append(f"{source.valid} offered")
        return "; ".join(parts) or "nothing"

    def load(self, lba):
        """Accesses to lba offered or not yet settled."""
        return self.model.busy(lba) + self.queued[lba]

    def write_buffer_drained(self):
        return not self.auto_cas or all(entry.answered is not None
                                        for entry in self.wb_entries.values())

    async def quiesce(self, quiet=40, limit=200_000, check=True, report=True):
        """Wait until every request has its answer, then check counts and totals.

        Slow progress is fine here, because the stall watchdog catches a hang.
        """
        def quiet_now():
            return (not self.busy() and not self.leaves_due and self.write_buffer_drained()
                    and (self.traffic is None or self.traffic.idle())
                    and not self.bit("o_vdelta_valid") and not self.bit("o_dirty_valid")
                    and not self.bit("o_wbk_valid") and not self.bit("o_padp_valid")
                    and not self.bit("o_mrd_valid") and not self.bit("o_gsum_valid")
                    and not self.gsum_expected)

        await self.wait_for(quiet_now, "quiet point", limit)
        await self.cycles(quiet)
        await self.wait_for(quiet_now, "quiet point", limit)
        if check:
            self.check_quiet(report)

    def check_quiet(self, report=True):
        self.model.settle()
        if self.model.unsettled():
            self.fail(f"LBAs not settled at a quiet point: {self.model.unsettled()[:8]}")
        total = self.model.check_counts()
        wrong = [lba for lba in set(self.dirty_expected) | set(self.dirty_seen)
                 if self.dirty_expected[lba] != self.dirty_seen[lba]]
        if wrong:
            lba = wrong[0]
            self.fail(f"LBA {lba}: {self.dirty_seen[lba]} dirty-bit sets taken for "
                      f"{self.dirty_expected[lba]} WRITE, UNMAP and successful GC CAS")
        if self.gsum_expected:
            self.fail(f"{len(self.gsum_expected)} summary beats taken but never forwarded")
        unwoken = [wbi for wbi, queue in self.pending_wakes.items() if queue]
        if unwoken:
            self.fail(f"commit CAS answered without a wake for entries {unwoken[:8]}")
        if self.events["map_read"] != self.events["map_read_taken"]:
            self.fail(f"o_evt_map_read pulsed {self.events['map_read']} times for "
                      f"{self.events['map_read_taken']} map reads")
        if self.events["map_writeback"] != self.events["writeback"]:
            self.fail(f"o_evt_map_writeback pulsed {self.events['map_writeback']} times for "
                      f"{self.events['writeback']} writebacks")
        self.log.log(logging.INFO if report else logging.DEBUG,
                     "cycle %d: quiet point, %d accesses settled, valid counts sum to %d",
                     self.cycle, self.model.settled_ops, total)

    # Convenience for directed tests

    async def unit(self, op, lba, wbi=0, note=""):
        unit = self.submit_unit(UnitRequest(op, lba, wbi, note))
        await self.wait_for(lambda: unit.done.is_set(), f"answer to {unit}")
        return unit

    def lookup_nowait(self, lba, note=""):
        return self.submit_unit(UnitRequest(MREQ_LOOKUP, lba, note=note))

    async def lookup(self, lba, note=""):
        return await self.unit(MREQ_LOOKUP, lba, note=note)

    async def unmap(self, lba, note=""):
        return await self.unit(MREQ_UNMAP, lba, note=note)

    async def write_wait(self, lba, note=""):
        unit = self.write(lba, note)
        if unit is None:
            self.fail("write buffer full in a directed test")
        await self.wait_for(lambda: unit.done.is_set(), f"answer to {unit}")
        return unit

    async def done(self, record, what="answer"):
        event = record["done"] if isinstance(record, dict) else record.done
        await self.wait_for(event.is_set, what)
        return record

    def summary(self):
        stats = ", ".join(f"{name} {count}" for name, count in sorted(self.unit_stats.items()))
        events = ", ".join(f"{name} {count}" for name, count in sorted(self.events.items()))
        return f"units: {stats}; events: {events}; flips {self.flips}"

