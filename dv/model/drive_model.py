"""Placement, garbage collection and map cache model."""

import argparse
import heapq
import random
import sys
import time
from collections import OrderedDict, deque
from dataclasses import dataclass

from .encodings import TEST_GEOMETRY
from .nand_model import (ERASE_CYCLES, PROGRAM_CYCLES, READ_MULTI_CYCLES, READ_SINGLE_CYCLES,
                         TRANSFER_CYCLES_PER_PLANE)

# Streams
HOST, GC, COLD = range(3)
STREAM_NAMES = ["host", "gc", "cold"]

# Kinds of placed units
K_HOST, K_RELOC, K_MAP, K_SUMMARY, K_PAD = range(5)
KIND_NAMES = ["host", "gc", "map", "summary", "pad"]

# Die classes in priority order
C_HOST_READ, C_MAP_READ, C_GC_READ, C_PROGRAM, C_ERASE = range(5)
CLASS_NAMES = ["host read", "map read", "gc read", "program", "erase"]

BUCKETS = ["read", "read", "read", "program", "erase"]

# Superblock states
SB_FREE, SB_OPEN, SB_FULL, SB_CLOSED, SB_VICTIM, SB_RETIRED = range(6)

# Victim phases
PH_SUMMARY, PH_RELOCATE, PH_DRAIN = range(3)

UNMAPPED = -1

# A run stops once it has programmed this many units at this write amplification
RUNAWAY_UNITS = 50_000
RUNAWAY_WA = 20


@dataclass
class Settings:
    """Register values and fixed sizes that steer placement and GC."""

    gc_start: int = 4
    gc_stop: int = 6
    gc_reserve: int = 2
    wl_limit: int = 64
    wl_interval: int = 8
    aging_limit: int = 8
    cache_slots: int = 16
    write_buffer: int = 256
    gc_slots: int = 16
    writeback_entries: int = 8
    host_units_per_cycle: int = 1

    # Choices the specification leaves open: the order in which a victim's liveness
    # checks visit segments ("ascending" or "first_seen" in the summary), and whether
    # relocation CASes reach the map in program order ("program") or grouped by
    # segment once the victim's last program is done ("segment")
    segment_order: str = "ascending"
    cas_order: str = "program"


class ModelStall(AssertionError):
    """The model ran out of events with work left, which the block must never do."""


class DieGroup:
    __slots__ = ("sb", "page", "die", "stream", "units", "queued", "taken", "done")

    def __init__(self, sb, page, die, stream):
        self.sb = sb
        self.page = page
        self.die = die
        self.stream = stream
        self.units = []
        self.queued = False
        self.taken = False
        self.done = False


class Op:
    __slots__ = ("cls", "die", "cycles", "on_taken", "on_done", "taken_at", "kind")

    def __init__(self, cls, die, cycles, on_done=None, on_taken=None, taken_at=0, kind=None):
        self.cls = cls
        self.die = die
        self.cycles = cycles
        self.on_done = on_done
        self.on_taken = on_taken
        self.taken_at = taken_at
        self.kind = kind if kind is not None else cls


class Die:
    def __init__(self, index):
        self.index = index
        self.queues = [deque() for _ in CLASS_NAMES]
        self.skips = [0] * len(CLASS_NAMES)
        self.issued = deque()
        self.busy = {"program": 0, "read": 0, "erase": 0}
        self.started = 0


class Stream:
    def __init__(self, index):
        self.index = index
        self.sb = None
        self.point = 0
        self.group = None
        self.backlog = deque()


class Victim:
    def __init__(self, sb, greedy, valid):
        self.sb = sb
        self.greedy = greedy
        self.valid_at_choice = valid
        self.phase = PH_SUMMARY
        self.live = deque()
        self.reads_out = 0
        self.unplaced = 0
        self.pending = 0
        self.cas_segments = {}


def write_target_workload(geometry=TEST_GEOMETRY, seed=1):
    """Host writes of the write-target test as (lba, length, phase).

    The first fill is sequential in 256-unit writes, the second writes every LBA once in
    random order, and then uniform random 4 KiB writes run without end.
    """
    rng = random.Random(seed)
    lbas = geometry.user_lbas
    for lba in range(0, lbas, 256):
        yield lba, min(256, lbas - lba), 0
    order = list(range(lbas))
    rng.shuffle(order)
    for lba in order:
        yield lba, 1, 1
    while True:
        yield rng.randrange(lbas), 1, 2


class DriveModel:
    """Where every unit goes, what GC moves and what the map cache writes back.

    Time is in clock cycles. Flash operations take the flash model's times multiplied by
    scale (zero gives zero latency), and the block itself is taken to add no latency
    apart from accepting at most host_units_per_cycle host units a cycle.
    """

    def __init__(self, geometry=TEST_GEOMETRY, settings=None, scale=0.0):
        self.geometry = geometry
        self.settings = settings or Settings()
        self.scale = scale
        g = geometry
        self.units_per_sb = g.units_per_sb
        self.group_units = g.units_per_die_group
        self.summary_offsets = [offset for offset in range(g.units_per_sb)
                                if g.is_summary_offset(offset)]
        self.data_units = g.units_per_sb - len(self.summary_offsets)
        self.is_summary = [g.is_summary_offset(offset) for offset in range(g.units_per_sb)]

        # Map and superblocks
        self.l2p = [UNMAPPED] * g.user_lbas
        self.directory = [None] * g.segments
        sbs = g.superblocks
        self.state = [SB_FREE] * sbs
        self.valid = [0] * sbs
        self.unsettled = [0] * sbs
        self.erase_count = [0] * sbs
        self.erased = [False] * sbs
        self.erasing = [0] * sbs
        self.contents = [[None] * g.units_per_sb for _ in range(sbs)]
        self.pool = deque(range(sbs))
        self.max_erase_count = 0

        # Write buffer, host placement and pacing
        settings = self.settings
        self.entry_lba = [None] * settings.write_buffer
        self.entry_freed = [True] * settings.write_buffer
        self.head = 0
        self.tail = 0
        self.host_queue = deque()
        self.credit = 0

        # Map cache
        self.cache = OrderedDict()
        self.writebacks = {}
        self.deferred_writebacks = deque()

        # GC
        self.gc_active = False
        self.victim = None
        self.greedy_since_wl = 0
        self.gc_slots_free = settings.gc_slots
        self.read_queue = deque()

        # Flash and events
        self.streams = [Stream(index) for index in range(3)]
        self.dies = [Die(index) for index in range(g.dies)]
        self.groups = {}
        self.now = 0
        self.events = []
        self.event_serial = 0
        self.workload = None
        self.lookahead = None
        self.stop_phase = None
        self.placing_host = False
        self.host_limit = 0
        self.host_pending = False
        self.host_blocked = False

        # Results
        self.programmed = [0] * len(KIND_NAMES)
        self.host_written = 0
        self.counters = {"victims": 0, "wl_victims": 0, "relocations": 0, "cas_fails": 0,
                         "map_reads": 0, "writebacks": 0, "erases": 0, "pad_requests": 0,
                         "cache_misses": 0, "cache_refs": 0, "summary_reads": 0,
                         "gc_reads": 0}
        self.window_start = None
        self.pad_reasons = {}
        self._ensure_erase_ahead()

    # Time

    def cycles(self, base):
        return int(round(base * self.scale))

    def _at(self, delay, action, *args):
        self.event_serial += 1
        heapq.heappush(self.events, (self.now + delay, self.event_serial, action, args))

    def set_scale(self, scale):
        """Change the flash times for operations issued from now on."""
        self.scale = scale

    # Host side

    def run(self, workload, units, stop_phase=None):
        """Accept up to units more host units from workload, or stop before stop_phase.

        Returns once the last of them is accepted, with later events left for the next run.
        """
        if workload is not self.workload:
            self.workload = workload
            self.lookahead = None
        self.stop_phase = stop_phase
        self.host_limit = self.host_written + units
        self._host_wake()
        start_programmed = sum(self.programmed)
        start_host = self.host_written
        while self.events:
            if self.host_written >= self.host_limit or self._phase_ended():
                return self.host_written
            when, _, action, args = heapq.heappop(self.events)
            self.now = when
            action(*args)

            # A runaway write amplification means GC can no longer keep up
            programmed = sum(self.programmed) - start_programmed
            if programmed > RUNAWAY_UNITS and \
                    programmed > RUNAWAY_WA * max(1, self.host_written - start_host):
                raise ModelStall(f"cycle {self.now}: {programmed} units programmed for "
                                 f"{self.host_written - start_host} host units, write "
                                 f"amplification above {RUNAWAY_WA}; " + self.describe())
        if self.host_written < self.host_limit and not self._phase_ended():
            raise ModelStall(f"cycle {self.now}: no events left with {self.host_written} "
                             f"of {self.host_limit} host units written; " + self.describe())
        return self.host_written

    def drain(self):
        """Run every event left, with the host stopped, until the model is idle."""
        limit = self.host_limit
        self.host_limit = self.host_written
        while self.events:
            when, _, action, args = heapq.heappop(self.events)
            self.now = when
            action(*args)
        self.host_limit = limit

    def _phase_ended(self):
        """The next write belongs to the phase the run stops before, or there is none."""
        item = self._peek()
        return item is None or (self.stop_phase is not None and item[2] >= self.stop_phase)

    def _peek(self):
        if self.lookahead is None:
            try:
                lba, length, phase = next(self.workload)
            except StopIteration:
                return None
            self.lookahead = [lba, length, phase]
        return self.lookahead

    def _next_unit(self):
        if self._phase_ended():
            return None
        item = self.lookahead
        lba = item[0]
        item[0] += 1
        item[1] -= 1
        if item[1] == 0:
            self.lookahead = None
        return lba

    def _host_wake(self):
        if not self.host_pending:
            self.host_pending = True
            self._at(0, self._host_step)

    def _host_step(self):
        """Accept host units, at most the host rate a cycle, while write-buffer entries are free."""
        self.host_pending = False
        settings = self.settings
        accepted = 0
        while accepted < settings.host_units_per_cycle:
            if self.host_written >= self.host_limit:
                return
            if self.head - self.tail >= settings.write_buffer:
                self.host_blocked = True
                return
            lba = self._next_unit()
            if lba is None:
                return
            self._host_write(lba)
            accepted += 1
        self.host_pending = True
        self._at(1, self._host_step)

    def _host_write(self, lba):
        entry = self.head % self.settings.write_buffer
        self.head += 1
        self.entry_lba[entry] = lba
        self.entry_freed[entry] = False
        self._reference(lba // self.geometry.seg_entries, dirty=True)
        self._drop(self.l2p[lba])
        self.l2p[lba] = -2 - entry
        self.host_written += 1
        self.host_queue.append(entry)
        self._place_host()

    def _drop(self, old):
        if old >= 0:
            sb = old // self.units_per_sb
            self.valid[sb] -= 1

    def _free_entry(self, entry):
        self.entry_freed[entry] = True
        size = self.settings.write_buffer
        while self.tail < self.head and self.entry_freed[self.tail % size]:
            self.tail += 1
        if self.host_blocked and self.head - self.tail < size:
            self.host_blocked = False
            self._host_wake()

    def _host_held(self):
        victim = self.victim
        return (victim is not None and victim.greedy and self.credit > 0
                and self._gc_has_work())

    def _gc_has_work(self):
        victim = self.victim
        return victim is not None and (victim.phase == PH_SUMMARY or victim.unplaced > 0)

    def _place_host(self):
        # Placing can open a superblock, which can start GC and come back here
        if self.placing_host:
            return
        self.placing_host = True
        while self.host_queue and not self._host_held():
            entry = self.host_queue[0]
            if not self._place(HOST, K_HOST, self.entry_lba[entry], entry):
                break
            self.host_queue.popleft()
        self.placing_host = False

    # Placement

    def _take_sb(self, stream):
        settings = self.settings
        if not self.pool or not self.erased[self.pool[0]]:
            return False
        if stream == HOST:
            if len(self.pool) <= settings.gc_reserve:
                return False
            if self.streams[GC].backlog or self.streams[COLD].backlog:
                return False
        elif stream == COLD and self.streams[GC].backlog:
            return False
        sb = self.pool.popleft()
        self.state[sb] = SB_OPEN
        self.erased[sb] = False
        self.valid[sb] = 0
        self.unsettled[sb] = 0
        self.contents[sb] = [None] * self.units_per_sb
        target = self.streams[stream]
        target.sb = sb
        target.point = 0
        self._ensure_erase_ahead()
        self._check_gc()
        return True

    def _place(self, stream_index, kind, key, extra):
        """Place one unit at the stream's write point. Returns False if it has no superblock."""
        stream = self.streams[stream_index]
        if stream.sb is None and not self._take_sb(stream_index):
            return False
        self._put(stream, kind, key, extra)
        return True

    def _put(self, stream, kind, key, extra):
        sb = stream.sb
        offset = stream.point
        page, die, plane, unit = self.geometry.location(offset)
        group = stream.group
        if group is None or group.sb != sb or group.page != page or group.die != die:
            group = DieGroup(sb, page, die, stream.index)
            stream.group = group
            self.groups[(sb, page, die)] = group
        group.units.append((kind, key, extra, sb * self.units_per_sb + offset))
        self.contents[sb][offset] = (kind, key)
        self.unsettled[sb] += 1
        stream.point += 1
        if kind == K_MAP:
            self.writebacks[key] = group

        # Pacing credit
        victim = self.victim
        if victim is not None and victim.greedy:
            if kind == K_RELOC:
                self.credit -= self.data_units - victim.valid_at_choice
            else:
                self.credit += victim.valid_at_choice

        # The summary goes in as soon as the data before it is placed
        if stream.point < self.units_per_sb and self.is_summary[stream.point]:
            self._put(stream, K_SUMMARY, sb, None)
            return
        if len(group.units) == self.group_units:
            self._queue_program(group)
        if stream.point >= self.units_per_sb:
            self.state[sb] = SB_FULL
            stream.sb = None
            stream.group = None

    def _pad(self, group, reason):
        """Pad a die group that is still being filled, so that it is programmed."""
        if group is None or group.queued:
            return
        self.counters["pad_requests"] += 1
        stream = self.streams[group.stream]
        if stream.group is not group:
            return
        self.pad_reasons[reason] = self.pad_reasons.get(reason, 0) + \
            self.group_units - len(group.units)
        while not group.queued:
            self._put(stream, K_PAD, 0, None)

    def _drain_backlog(self, stream_index):
        stream = self.streams[stream_index]
        while stream.backlog:
            kind, key, extra = stream.backlog[0]
            if not self._place(stream_index, kind, key, extra):
                return False
            stream.backlog.popleft()
            if kind == K_RELOC:
                self._relocation_placed(extra)
        return True

    def _place_or_backlog(self, stream_index, kind, key, extra):
        stream = self.streams[stream_index]
        if stream.backlog or not self._place(stream_index, kind, key, extra):
            stream.backlog.append((kind, key, extra))
            return False
        return True

    def _retry_placement(self):
        self._drain_backlog(GC)
        self._drain_backlog(COLD)
        self._place_host()

    # Flash dies

    def _queue_program(self, group):
        group.queued = True
        transfer = self.cycles(TRANSFER_CYCLES_PER_PLANE) * self.geometry.planes
        op = Op(C_PROGRAM, group.die, transfer + self.cycles(PROGRAM_CYCLES),
                on_done=self._program_done, on_taken=self._program_taken, taken_at=transfer)
        op.kind = group
        self._enqueue(op)

    def _enqueue(self, op):
        die = self.dies[op.die]
        die.queues[op.cls].append(op)
        self._issue(die)

    def _issue(self, die):
        while len(die.issued) < 2:
            waiting = [cls for cls, queue in enumerate(die.queues) if queue]
            if not waiting:
                return
            limit = self.settings.aging_limit
            aged = [cls for cls in waiting if die.skips[cls] >= limit]
            if aged:
                chosen = max(aged, key=lambda cls: (die.skips[cls], -cls))
            else:
                chosen = waiting[0]
            for cls in range(len(die.queues)):
                if cls == chosen or not die.queues[cls]:
                    die.skips[cls] = 0
                else:
                    die.skips[cls] += 1
            op = die.queues[chosen].popleft()
            die.issued.append(op)
            if len(die.issued) == 1:
                self._start(die, op)

    def _start(self, die, op):
        die.started = self.now
        if op.on_taken is not None:
            self._at(op.taken_at, op.on_taken, op)
        self._at(op.cycles, self._finish, die, op)

    def _finish(self, die, op):
        die.busy[BUCKETS[op.cls]] += self.now - die.started
        die.issued.popleft()
        if die.issued:
            self._start(die, die.issued[0])
        self._issue(die)
        if op.on_done is not None:
            op.on_done(op)

    # Programs

    def _program_taken(self, op):
        group = op.kind
        group.taken = True
        for kind, _, extra, _ in group.units:
            if kind == K_RELOC:
                self.gc_slots_free += 1
        if self.read_queue:
            self._issue_gc_reads()

    def _program_done(self, op):
        group = op.kind
        group.done = True
        del self.groups[(group.sb, group.page, group.die)]
        sb = group.sb
        for kind, key, extra, location in group.units:
            self.programmed[kind] += 1
            if kind == K_HOST:
                self._commit_cas(key, extra, location)
            elif kind == K_RELOC:
                self._gc_cas(key, extra, location)
            elif kind == K_MAP:
                self._writeback_done(key, location)
            self.unsettled[sb] -= 1
        self._maybe_close(sb)
        self._check_victim()
        self._retry_placement()

    def _maybe_close(self, sb):
        if self.state[sb] == SB_FULL and self.unsettled[sb] == 0:
            self.state[sb] = SB_CLOSED
            self._check_gc()

    def _commit_cas(self, lba, entry, location):
        segment = lba // self.geometry.seg_entries
        if self.l2p[lba] == -2 - entry:
            self.l2p[lba] = location
            self.valid[location // self.units_per_sb] += 1
            self._reference(segment, dirty=True)
        else:
            self._reference(segment, dirty=False)
        self._free_entry(entry)

    def _gc_cas(self, lba, old, location):
        segment = lba // self.geometry.seg_entries
        victim = self.victim
        if self.l2p[lba] == old:
            self.l2p[lba] = location
            self.valid[old // self.units_per_sb] -= 1
            self.valid[location // self.units_per_sb] += 1
            self.counters["relocations"] += 1
            dirty = True
        else:
            self.counters["cas_fails"] += 1
            dirty = False
        if self.settings.cas_order == "segment":
            victim.cas_segments[segment] = victim.cas_segments.get(segment, False) or dirty
        else:
            self._reference(segment, dirty=dirty)
        victim.pending -= 1

    # Map cache

    def _reference(self, segment, dirty):
        """One map pipeline request for a segment: LRU update, miss, eviction, writeback."""
        self.counters["cache_refs"] += 1
        cache = self.cache
        if segment in cache:
            cache.move_to_end(segment)
            if dirty:
                cache[segment] = True
            return
        self.counters["cache_misses"] += 1

        # A miss to a segment whose writeback is in flight pads its die group and waits
        group = self.writebacks.get(segment)
        if group is not None:
            self._pad(group, "miss on writeback")
        if len(cache) >= self.settings.cache_slots:
            evicted, evicted_dirty = cache.popitem(last=False)
            if evicted_dirty:
                self._writeback(evicted)
        if self.directory[segment] is not None:
            self._map_read(self.directory[segment])
        cache[segment] = dirty

    def _force(self, segment):
        """Forced writeback of a live map page: copy the segment, loading it if needed.

        A force leaves the recency order alone, so a segment it loads is least recent.
        """
        cache = self.cache
        if segment not in cache:
            self.counters["cache_misses"] += 1
            if len(cache) >= self.settings.cache_slots:
                evicted, evicted_dirty = cache.popitem(last=False)
                if evicted_dirty:
                    self._writeback(evicted)
            self._map_read(self.directory[segment])
            cache[segment] = False
            cache.move_to_end(segment, last=False)
        cache[segment] = False
        self._writeback(segment)

    def _writeback(self, segment):
        """Stream out a dirty segment and place it, or hold it while the table is full.

        The map pipeline stalls while the table is full, so the model places the page
        once an entry frees and pads each placed writeback's die group only once.
        """
        self.counters["writebacks"] += 1
        if len(self.writebacks) >= self.settings.writeback_entries:
            for group in list(self.writebacks.values()):
                self._pad(group, "writeback table full")
            self.deferred_writebacks.append(segment)
            return
        self.writebacks[segment] = None
        self._place_or_backlog(GC, K_MAP, segment, None)

    def _writeback_done(self, segment, location):
        old = self.directory[segment]
        if old is not None:
            self.valid[old // self.units_per_sb] -= 1
        self.directory[segment] = location
        self.valid[location // self.units_per_sb] += 1
        self.writebacks.pop(segment, None)
        while self.deferred_writebacks and \
                len(self.writebacks) < self.settings.writeback_entries:
            waiting = self.deferred_writebacks.popleft()
            self.writebacks[waiting] = None
            self._place_or_backlog(GC, K_MAP, waiting, None)

    def _map_read(self, location):
        self.counters["map_reads"] += 1
        offset = location % self.units_per_sb
        _, die, _, _ = self.geometry.location(offset)
        self._enqueue(Op(C_MAP_READ, die, self.cycles(READ_SINGLE_CYCLES)))

    # Free pool and erases

    def _ensure_erase_ahead(self):
        for sb in list(self.pool)[:2]:
            if not self.erased[sb] and not self.erasing[sb]:
                self.erasing[sb] = self.geometry.dies
                for die in range(self.geometry.dies):
                    self._enqueue(Op(C_ERASE, die, self.cycles(ERASE_CYCLES),
                                     on_done=self._erase_done, kind=sb))

    def _erase_done(self, op):
        sb = op.kind
        self.erasing[sb] -= 1
        if self.erasing[sb] == 0:
            self.erased[sb] = True
            self.erase_count[sb] += 1
            self.max_erase_count = max(self.max_erase_count, self.erase_count[sb])
            self.counters["erases"] += 1
            self._retry_placement()

    # Garbage collection

    def _check_gc(self):
        settings = self.settings
        if not self.gc_active and len(self.pool) <= settings.gc_start:
            self.gc_active = True
        if self.gc_active and self.victim is None:
            if len(self.pool) >= settings.gc_stop:
                self.gc_active = False
                self.credit = 0
                self._place_host()
                return
            self._choose_victim()

    def _choose_victim(self):
        settings = self.settings
        closed = [sb for sb, state in enumerate(self.state) if state == SB_CLOSED]
        if not closed:
            return
        victim_sb = None
        greedy = True
        if self.greedy_since_wl >= settings.wl_interval and len(self.pool) > settings.gc_reserve:
            coldest = min(closed, key=lambda sb: (self.erase_count[sb], sb))
            if self.max_erase_count - self.erase_count[coldest] > settings.wl_limit:
                victim_sb = coldest
                greedy = False
        if victim_sb is None:
            victim_sb = min(closed, key=lambda sb: (self.valid[sb], sb))
        self.state[victim_sb] = SB_VICTIM
        victim = Victim(victim_sb, greedy, self.valid[victim_sb])
        if greedy:
            self.credit = 0
        self.victim = victim
        self.counters["victims"] += 1
        if greedy:
            self.greedy_since_wl = min(255, self.greedy_since_wl + 1)
        else:
            self.greedy_since_wl = 0
            self.counters["wl_victims"] += 1

        # Read the summary, one unit, from the die that holds it
        self.counters["summary_reads"] += 1
        _, die, _, _ = self.geometry.location(self.summary_offsets[-1])
        op = Op(C_GC_READ, die, self.cycles(READ_SINGLE_CYCLES), on_done=self._summary_read,
                kind=victim)

        # A summary read goes ahead of GC data reads in its die's queue
        self.dies[die].queues[C_GC_READ].appendleft(op)
        self._issue(self.dies[die])

    def _summary_read(self, op):
        """Check every listed unit, segment by segment, and queue reads of the live ones."""
        victim = op.kind
        sb = victim.sb
        base = sb * self.units_per_sb
        seg_entries = self.geometry.seg_entries
        by_segment = {}
        for offset, content in enumerate(self.contents[sb]):
            if content is None:
                continue
            kind, key = content
            if kind in (K_HOST, K_RELOC):
                by_segment.setdefault(key // seg_entries, []).append(offset)
            elif kind == K_MAP:
                by_segment.setdefault(key, []).append(offset)
        live = []
        order = sorted(by_segment) if self.settings.segment_order == "ascending" \
            else list(by_segment)
        for segment in order:
            for offset in by_segment[segment]:
                kind, key = self.contents[sb][offset]
                if kind == K_MAP:
                    if self.directory[key] == base + offset and key not in self.writebacks \
                            and key not in self.deferred_writebacks:
                        self._force(key)
                    continue
                self._reference(segment, dirty=False)
                if self.l2p[key] == base + offset:
                    live.append(offset)
        live.sort()

        # One read per die group with live units, both planes together
        reads = {}
        for offset in live:
            page, die, _, _ = self.geometry.location(offset)
            reads.setdefault((page, die), []).append(offset)
        for (page, die), offsets in sorted(reads.items()):
            self.read_queue.append((victim, die, offsets))
        victim.unplaced = len(live)
        victim.phase = PH_RELOCATE if live else PH_DRAIN
        self._issue_gc_reads()
        self._check_victim()
        self._place_host()

    def _issue_gc_reads(self):
        while self.read_queue:
            victim, die, offsets = self.read_queue[0]
            if len(offsets) > self.gc_slots_free:
                return
            self.read_queue.popleft()
            self.gc_slots_free -= len(offsets)
            victim.reads_out += 1
            self.counters["gc_reads"] += 1
            planes = {self.geometry.location(offset)[2] for offset in offsets}
            base = READ_MULTI_CYCLES if len(planes) > 1 else READ_SINGLE_CYCLES
            self._enqueue(Op(C_GC_READ, die, self.cycles(base), on_done=self._gc_read_done,
                             kind=(victim, offsets)))

    def _gc_read_done(self, op):
        victim, offsets = op.kind
        victim.reads_out -= 1
        stream = COLD if not victim.greedy and self.geometry.cold_stream_en else GC
        base = victim.sb * self.units_per_sb
        for offset in offsets:
            _, lba = self.contents[victim.sb][offset]
            victim.pending += 1
            if self._place_or_backlog(stream, K_RELOC, lba, base + offset):
                self._relocation_placed(base + offset)
        self._place_host()

    def _relocation_placed(self, old):
        victim = self.victim
        victim.unplaced -= 1
        if victim.unplaced == 0 and victim.phase == PH_RELOCATE:
            victim.phase = PH_DRAIN

            # Nothing else may fill the last die group soon, so pad it
            for stream in (self.streams[GC], self.streams[COLD]):
                group = stream.group
                if group is not None and not group.queued and any(
                        kind == K_RELOC for kind, _, _, _ in group.units):
                    self._pad(group, "victim drained")
            self._place_host()

    def _check_victim(self):
        victim = self.victim
        # A live map page of the victim leaves only when its writeback is done, so pad it
        if victim is None or victim.phase != PH_DRAIN or victim.pending:
            return
        for segment in sorted(victim.cas_segments):
            self._reference(segment, dirty=victim.cas_segments.pop(segment))
        if self.valid[victim.sb]:
            low = victim.sb * self.units_per_sb
            for segment, group in list(self.writebacks.items()):
                location = self.directory[segment]
                if group is not None and location is not None and \
                        low <= location < low + self.units_per_sb:
                    self._pad(group, "victim map page")
            return
        sb = victim.sb
        self.state[sb] = SB_FREE
        self.pool.append(sb)
        self.victim = None
        self._ensure_erase_ahead()
        self._check_gc()
        self._place_host()

    # Results

    def _busy(self):
        """Busy cycles of every die so far, the running operation included."""
        result = []
        for die in self.dies:
            busy = dict(die.busy)
            if die.issued:
                busy[BUCKETS[die.issued[0].cls]] += self.now - die.started
            result.append(busy)
        return result

    def start_window(self):
        self.window_start = (self.now, list(self.programmed), self.host_written,
                             self._busy(), dict(self.counters))

    def window(self):
        """Figures since start_window (or since reset if it was never called)."""
        start_time, start_programmed, start_host, start_busy, start_counters = \
            self.window_start or (0, [0] * len(KIND_NAMES), 0,
                                  [{"program": 0, "read": 0, "erase": 0} for _ in self.dies],
                                  dict.fromkeys(self.counters, 0))
        programmed = [now - before for now, before in zip(self.programmed, start_programmed)]
        elapsed = max(1, self.now - start_time)
        busy = {}
        for now, before in zip(self._busy(), start_busy):
            for bucket, value in now.items():
                busy[bucket] = busy.get(bucket, 0) + value - before[bucket]
        total = elapsed * len(self.dies)
        split = {bucket: value / total for bucket, value in busy.items()}
        split["idle"] = max(0.0, 1 - sum(split.values()))
        host = programmed[K_HOST]
        return {
            "cycles": elapsed,
            "host_units": host,
            "programmed": dict(zip(KIND_NAMES, programmed)),
            "wa": sum(programmed) / host if host else float("nan"),
            "host_per_cycle": host / elapsed,
            "die_split": split,
            "counters": {name: self.counters[name] - start_counters[name]
                         for name in self.counters},
            "pool": len(self.pool),
        }

    def program_bandwidth(self):
        """Units a cycle that the dies program when they do nothing else."""
        per_op = self.cycles(PROGRAM_CYCLES) + \
            self.cycles(TRANSFER_CYCLES_PER_PLANE) * self.geometry.planes
        return len(self.dies) * self.group_units / per_op if per_op else float("inf")

    def describe(self):
        streams = ", ".join(f"{STREAM_NAMES[s.index]} sb={s.sb} point={s.point} "
                            f"backlog={len(s.backlog)}" for s in self.streams)
        victim = self.victim
        text = "none" if victim is None else \
            f"sb {victim.sb} phase {victim.phase} unplaced {victim.unplaced} " \
            f"pending {victim.pending} reads {victim.reads_out}"
        return (f"pool {len(self.pool)}, gc {'on' if self.gc_active else 'off'}, victim "
                f"{text}, credit {self.credit}, host queue {len(self.host_queue)}, write "
                f"buffer {self.head - self.tail}, {streams}")

    # Consistency

    def check(self):
        """Recount every valid count from the map and the directory."""
        counts = [0] * self.geometry.superblocks
        for location in self.l2p:
            if location >= 0:
                counts[location // self.units_per_sb] += 1
        for location in self.directory:
            if location is not None:
                counts[location // self.units_per_sb] += 1
        for sb, (counted, kept) in enumerate(zip(counts, self.valid)):
            if counted != kept:
                raise AssertionError(f"superblock {sb}: valid count {kept}, map holds {counted}")
        for lba, location in enumerate(self.l2p):
            if location >= 0:
                sb, offset = divmod(location, self.units_per_sb)
                if self.contents[sb][offset] not in ((K_HOST, lba), (K_RELOC, lba)):
                    raise AssertionError(f"LBA {lba} maps to sb {sb} offset {offset}, which "
                                         f"holds {self.contents[sb][offset]}")


def predict_write_target(seed=1, steady_units=20_000, warmup_units=30_000, scale=1 / 1000,
                         settle_units=500, settings=None, geometry=TEST_GEOMETRY, log=None):
    """Run the write-target workload and return the measured window's figures.

    Both fills and warmup_units random writes run at zero latency. Then the flash times
    take scale, settle_units more writes let the queues fill, and the window follows.
    """
    model = DriveModel(geometry, settings, scale=0.0)
    workload = write_target_workload(geometry, seed)
    started = time.time()
    for phase in (1, 2):
        model.run(workload, 10 ** 9, stop_phase=phase)
        if log:
            log(f"fill {phase} done: {model.host_written} host units, "
                f"{model.counters['victims']} victims, pool {len(model.pool)}")
    model.run(workload, warmup_units)
    if log:
        log(f"warm-up done: {model.host_written} host units, "
            f"{model.counters['victims']} victims, pool {len(model.pool)}")
    model.set_scale(scale)
    model.run(workload, settle_units)
    model.start_window()
    model.run(workload, steady_units)
    model.check()
    result = model.window()
    result["bandwidth"] = model.program_bandwidth()
    result["run_seconds"] = time.time() - started
    return result


def format_result(result):
    lines = [f"host units {result['host_units']} in {result['cycles']} cycles",
             "programmed " + ", ".join(f"{name} {count}"
                                        for name, count in result["programmed"].items()),
             f"write amplification {result['wa']:.4f}",
             "die time " + ", ".join(f"{name} {share:.1%}"
                                     for name, share in result["die_split"].items())]
    if "bandwidth" in result:
        ratio = result["host_per_cycle"] / (result["bandwidth"] / result["wa"])
        lines.append(f"host throughput {result['host_per_cycle']:.3e} units a cycle, "
                     f"{ratio:.1%} of program bandwidth divided by write amplification")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Predict the write amplification of the "
                                                 "write-target workload.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--steady", type=int, default=20_000,
                        help="measured random 4 KiB writes after the warm-up")
    parser.add_argument("--warmup", type=int, default=30_000,
                        help="random 4 KiB writes at zero latency after the fills")
    parser.add_argument("--settle", type=int, default=500,
                        help="random 4 KiB writes with timing on before the window")
    parser.add_argument("--scale", type=float, default=1 / 1000,
                        help="common factor on every flash time in the measured phase")
    parser.add_argument("--segment-order", choices=["ascending", "first_seen"],
                        default="ascending")
    parser.add_argument("--cas-order", choices=["program", "segment"], default="program")
    args = parser.parse_args(argv)
    settings = Settings(segment_order=args.segment_order, cas_order=args.cas_order)
    try:
        result = predict_write_target(args.seed, args.steady, args.warmup, args.scale,
                                      args.settle, settings,
                                      log=lambda text: print(text, flush=True))
    except ModelStall as stall:
        print(f"no steady state: {stall}")
        return 1
    print(format_result(result))
    print(f"model run time {result['run_seconds']:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
