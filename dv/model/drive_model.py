"""Placement, garbage collection and map cache model."""

import argparse
import heapq
import random
import sys
import time
from collections import OrderedDict, deque
from dataclasses import dataclass, replace

from .encodings import (BEATS_PER_UNIT, SUMMARY_GROUP_UNITS, TEST_GEOMETRY, UNITS_PER_PAGE,
                        Geometry)
from .nand_model import (ERASE_CYCLES, PROGRAM_CYCLES, READ_MULTI_CYCLES, READ_SINGLE_CYCLES,
                         TRANSFER_CYCLES_PER_PLANE)

# Streams, in the order they take superblocks from the pool
HOST, GC, COLD, MAP = range(4)
STREAM_NAMES = ["host", "gc", "cold", "map"]
TAKE_ORDER = (MAP, GC, COLD, HOST)

# Kinds of placed units
K_HOST, K_RELOC, K_MAP, K_SUMMARY, K_PAD = range(5)
KIND_NAMES = ["host", "gc", "map", "summary", "pad"]

# Die classes in priority order
C_HOST_READ, C_MAP_READ, C_GC_READ, C_PROGRAM, C_ERASE = range(5)
CLASS_NAMES = ["host read", "map read", "gc read", "program", "erase"]

BUCKETS = ["read", "read", "read", "program", "erase"]

# Superblock states
SB_FREE, SB_OPEN, SB_FULL, SB_CLOSED, SB_VICTIM, SB_RETIRED = range(6)

MAX_FORCES = 4
UNMAPPED = -1

# A run stops once it has programmed this many units at this write amplification
RUNAWAY_UNITS = 50_000
RUNAWAY_WA = 20
RATIO_RUNAWAY_WA = 200

# Write-target test, in host units after the two fills: random writes at zero latency, then
# with every flash time scaled by WRITE_TARGET_SCALE a settling part and the window
WRITE_TARGET_SCALE = 1 / 250
WRITE_TARGET_WARMUP = 25_000
WRITE_TARGET_SETTLE = 200
WRITE_TARGET_WINDOW = 2_000

# The prediction takes longer windows than the test, because the write amplification of a
# 2,000-unit window alone moves by about 3% (one standard deviation) from one to the next
WRITE_TARGET_MODEL_WINDOW = 16_000
WRITE_TARGET_MODEL_UNSCALED = 8_000


@dataclass
class Settings:
    """Register values and fixed sizes that steer placement and GC.

    Thresholds left at None take their reset values, which follow the map page size.
    """

    gc_start: int = None
    gc_stop: int = None
    gc_reserve: int = None
    gc_low: int = None
    wl_limit: int = 64
    wl_interval: int = 8
    aging_limit: int = 8
    cache_slots: int = 16
    write_buffer: int = 256
    gc_slots: int = 16
    writeback_entries: int = 8
    host_units_per_cycle: int = 1

    # The order in which a victim's liveness checks visit the segments of a summary group
    # ("ascending", or "first_seen" in the summary), which the specification leaves open
    segment_order: str = "ascending"

    def resolved(self, map_page_units):
        reserve = 2 + map_page_units if self.gc_reserve is None else self.gc_reserve
        low = reserve + 1 + map_page_units if self.gc_low is None else self.gc_low
        return replace(self, gc_reserve=reserve, gc_low=low,
                       gc_start=low + 1 if self.gc_start is None else self.gc_start,
                       gc_stop=low + 3 if self.gc_stop is None else self.gc_stop)


class ModelStall(AssertionError):
    """The model ran out of events with work left, which the block must never do."""


class ModelError(AssertionError):
    """A rule of the policy was broken inside the model."""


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


class Writeback:
    """A map page between its copy out of the cache and its program done."""

    __slots__ = ("segment", "forced", "group", "placed")

    def __init__(self, segment, forced):
        self.segment = segment
        self.forced = forced
        self.group = None
        self.placed = False


class SummaryGroup:
    """One summary group of a victim, from its summary read to its commits."""

    def __init__(self, index):
        self.index = index
        self.checked = False
        self.relocations = []
        self.unprogrammed = 0
        self.committed = False
        self.order = []
        self.live = []
        self.commits = None


class Victim:
    def __init__(self, sb, greedy, value, groups):
        self.sb = sb
        self.greedy = greedy
        self.value = value
        self.groups = [SummaryGroup(index) for index in range(groups)]
        self.next_group = 0
        self.reading_summary = False
        self.unplaced = 0
        self.reads_out = 0
        self.forces = 0
        self.forces_unplaced = 0
        self.checking = None
        self.checks = deque()
        self.paused = False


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
    scale (zero gives zero latency), erases also by erase_factor, and the block itself is
    taken to add no latency apart from accepting at most host_units_per_cycle host units
    a cycle.
    """

    def __init__(self, geometry=TEST_GEOMETRY, settings=None, scale=0.0, erase_factor=1.0):
        self.geometry = geometry
        g = geometry
        self.map_units = g.map_page_units
        self.settings = (settings or Settings()).resolved(self.map_units)
        self.scale = scale
        self.erase_factor = erase_factor
        self.units_per_sb = g.units_per_sb
        self.group_units = g.units_per_die_group
        self.summary_offsets = [offset for offset in range(g.units_per_sb)
                                if g.is_summary_offset(offset)]
        self.data_units = g.units_per_sb - len(self.summary_offsets)
        self.is_summary = [g.is_summary_offset(offset) for offset in range(g.units_per_sb)]
        self.group_count = len(self.summary_offsets)

        # Map and superblocks
        self.l2p = [UNMAPPED] * g.user_lbas
        self.directory = [None] * g.segments
        sbs = g.superblocks
        self.state = [SB_FREE] * sbs
        self.valid = [0] * sbs
        self.map_pages = [0] * sbs
        self.unsettled = [0] * sbs
        self.erase_count = [0] * sbs
        self.erased = [False] * sbs
        self.erasing = [0] * sbs
        self.contents = [None] * sbs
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

        # Map cache, in recency order with the least recent first
        self.cache = OrderedDict()
        self.writebacks = {}
        self.deferred_writebacks = deque()
        self.deferred = {}
        self.stalled_commits = deque()
        self.gc_references = False

        # GC
        self.gc_active = False
        self.victim = None
        self.greedy_since_wl = 0
        self.gc_slots_free = settings.gc_slots
        self.read_queue = deque()

        # Flash and events
        self.streams = [Stream(index) for index in range(len(STREAM_NAMES))]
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
        self.host_starved = False

        # Results
        self.programmed = [0] * len(KIND_NAMES)
        self.host_written = 0
        self.counters = {"victims": 0, "wl_victims": 0, "relocations": 0, "cas_fails": 0,
                         "map_reads": 0, "slot_reads": 0, "writebacks": 0, "forced": 0,
                         "gc_writebacks": 0, "erases": 0, "pad_requests": 0,
                         "cache_misses": 0, "cache_refs": 0, "summary_reads": 0,
                         "gc_reads": 0, "host_sb_waits": 0, "released_units": 0,
                         "gc_written_units": 0, "cache_overruns": 0, "stalls": 0}
        self.pool_low = len(self.pool)
        self.pool_samples = []
        self.runaway = RUNAWAY_WA
        self.window_start = None
        self.pad_reasons = {}
        self._ensure_erase_ahead()

    # Time

    def cycles(self, base):
        return int(round(base * self.scale))

    def _at(self, delay, action, *args):
        self.event_serial += 1
        heapq.heappush(self.events, (self.now + delay, self.event_serial, action, args))

    def set_scale(self, scale, erase_factor=None):
        """Change the flash times for operations issued from now on."""
        self.scale = scale
        if erase_factor is not None:
            self.erase_factor = erase_factor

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
                    programmed > self.runaway * max(1, self.host_written - start_host):
                raise ModelStall(f"cycle {self.now}: {programmed} units programmed for "
                                 f"{self.host_written - start_host} host units, write "
                                 f"amplification above {self.runaway}; " + self.describe())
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
            if self.head - self.tail >= settings.write_buffer or self._map_stalled():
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
            self.valid[old // self.units_per_sb] -= 1

    def _free_entry(self, entry):
        self.entry_freed[entry] = True
        size = self.settings.write_buffer
        while self.tail < self.head and self.entry_freed[self.tail % size]:
            self.tail += 1
        if self.host_blocked and self.head - self.tail < size and not self._map_stalled():
            self.host_blocked = False
            self._host_wake()

    def value(self, sb):
        """V of a superblock: its valid count plus a map page's units per directory entry."""
        return self.valid[sb] + self.map_units * self.map_pages[sb]

    def _host_held(self):
        if not self._gc_has_work():
            return False
        if self.credit > 0:
            return True

        # A wear-leveling move is paced by its credit alone
        victim = self.victim
        if victim is not None and not victim.greedy:
            return False
        return len(self.pool) <= self.settings.gc_low

    def _wear_credit(self, change):
        """A wear-leveling move adds two for each unit placed and removes one for each unit
        checked or moved, and keeps the credit at zero while the pool is above GC_LOW."""
        if len(self.pool) > self.settings.gc_low:
            self.credit = 0
        else:
            self.credit += change

    def _gc_has_work(self):
        # GC has work from the pool falling to GC_START until it rises to GC_STOP, between
        # victims too, so that the host cannot fill its superblock in a gap
        return self.gc_active

    def _place_host(self):
        # Placing can open a superblock, which can start GC and come back here
        if self.placing_host:
            return
        self.placing_host = True
        while self.host_queue and not self._host_held():
            entry = self.host_queue[0]
            if not self._place(HOST, K_HOST, self.entry_lba[entry], entry):
                if not self.host_starved:
                    self.host_starved = True
                    if len(self.pool) <= self.settings.gc_reserve:
                        self.counters["host_sb_waits"] += 1
                break
            self.host_starved = False
            self.host_queue.popleft()
        self.placing_host = False

    # Placement

    def _take_sb(self, stream):
        settings = self.settings
        if not self.pool or not self.erased[self.pool[0]]:
            return False
        if stream == HOST and len(self.pool) <= settings.gc_reserve:
            return False
        for other in TAKE_ORDER:
            if other == stream:
                break
            if self.streams[other].backlog:
                return False
        sb = self.pool.popleft()
        self.pool_low = min(self.pool_low, len(self.pool))
        self.pool_samples.append(len(self.pool))
        self.state[sb] = SB_OPEN
        self.erased[sb] = False
        self.valid[sb] = 0
        self.map_pages[sb] = 0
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

    def _place_map_page(self, writeback):
        """Place a whole map page in the map stream, padding up to a plane page that holds
        no summary offset when a page fills a plane page."""
        stream = self.streams[MAP]
        units = self.map_units
        while True:
            if stream.sb is None and not self._take_sb(MAP):
                return False
            point = stream.point
            if units == 1 or (point % UNITS_PER_PAGE == 0 and not any(
                    self.is_summary[point + unit] for unit in range(units))):
                break
            self._put(stream, K_PAD, 0, None)
        for _ in range(units):
            self._put(stream, K_MAP, writeback.segment, writeback)
        writeback.placed = True
        return True

    def _put(self, stream, kind, key, extra):
        sb = stream.sb
        offset = stream.point
        page, die, _, _ = self.geometry.location(offset)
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
            extra.group = group

        # Pacing credit: relocations and forced map pages pay, everything else costs
        victim = self.victim
        relocation = kind == K_RELOC or (kind == K_MAP and extra.forced)
        if victim is not None and victim.greedy:
            if relocation:
                self.credit -= self.data_units - victim.value
            else:
                self.credit += victim.value
        elif victim is not None:
            self._wear_credit(-1 if relocation else 2)
        if victim is not None and (relocation or stream.index in (GC, COLD)):
            self.counters["gc_written_units"] += 1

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
            if kind == K_MAP:
                if not self._place_map_page(extra):
                    return False
            elif not self._place(stream_index, kind, key, extra):
                return False
            stream.backlog.popleft()
            self._placed(kind, extra)
        return True

    def _place_or_backlog(self, stream_index, kind, key, extra):
        stream = self.streams[stream_index]
        if not stream.backlog:
            placed = self._place_map_page(extra) if kind == K_MAP else \
                self._place(stream_index, kind, key, extra)
            if placed:
                self._placed(kind, extra)
                return True
        stream.backlog.append((kind, key, extra))
        return False

    def _placed(self, kind, extra):
        if kind == K_RELOC:
            self._relocation_placed()
        elif kind == K_MAP and extra.forced:
            self._force_placed()

        # A page placed while the table is full is padded like those placed before
        if kind == K_MAP and self._map_stalled():
            self._pad(extra.group, "writeback table full")

    def _retry_placement(self):
        for stream in TAKE_ORDER[:-1]:
            self._drain_backlog(stream)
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
        for kind, _, _, _ in group.units:
            if kind == K_RELOC:
                self.gc_slots_free += 1
        if self.read_queue:
            self._issue_gc_reads()

    def _program_done(self, op):
        group = op.kind
        group.done = True
        del self.groups[(group.sb, group.page, group.die)]
        sb = group.sb
        seen = set()
        for kind, key, extra, location in group.units:
            self.programmed[kind] += 1
            if kind == K_HOST:
                if self._map_stalled():
                    self.stalled_commits.append((key, extra, location))
                else:
                    self._commit_cas(key, extra, location)
            elif kind == K_RELOC:
                self._relocation_programmed(key, extra, location)
            elif kind == K_MAP and extra not in seen:
                seen.add(extra)
                self._writeback_done(extra, location)
            self.unsettled[sb] -= 1
        self._maybe_close(sb)
        self._advance_victim()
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

    # Map cache

    def _choose_slot(self):
        """Evict the least recent segment that may leave, writing it back if dirty.

        A segment whose writeback is in flight stays while it is dirty again or was copied
        by a force, because a segment has at most one writeback in flight.
        """
        self._trim_cache(self.settings.cache_slots - 1)

    def _trim_cache(self, size):
        cache = self.cache
        while len(cache) > size:
            for segment, dirty in cache.items():
                writeback = self._writeback_of(segment)
                if writeback is None or not (dirty or writeback.forced):
                    break
            else:
                # The map pipeline would stall here until a writeback is done. A stall
                # on a full table stops later requests first, so only the request that
                # caused it gets here. The model lets the cache run over by a slot for
                # it, counts it and evicts the extra slot once a writeback is done.
                if size < self.settings.cache_slots:
                    self.counters["cache_overruns"] += 1
                return
            del cache[segment]
            if dirty:
                self._writeback(segment, forced=False)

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
        self._choose_slot()
        self._fill(segment)
        cache[segment] = dirty

    def _writeback_of(self, segment):
        return self.writebacks.get(segment) or self.deferred.get(segment)

    def _fill(self, segment):
        """Load a segment: from its writeback's slot while that is in flight, else from flash."""
        if self._writeback_of(segment) is not None:
            self.counters["slot_reads"] += 1
        elif self.directory[segment] is not None:
            self._map_read(self.directory[segment])

    def _force(self, segment):
        """Forced writeback of a live map page: copy the segment, loading it if needed.

        A force leaves the recency order alone, so a segment it loads is least recent.
        """
        cache = self.cache
        if segment not in cache:
            self.counters["cache_misses"] += 1
            self._choose_slot()
            self._fill(segment)
            cache[segment] = False
            cache.move_to_end(segment, last=False)
        cache[segment] = False
        self.counters["forced"] += 1
        self._writeback(segment, forced=True)

    def _writeback(self, segment, forced):
        """Stream out a segment and place it, or hold it while the table is full.

        The map pipeline stalls while the table is full, so the model places the page
        once an entry frees and pads each placed writeback's die group only once. Host
        units, host commits and GC checks and commits wait until no page is held.
        """
        self.counters["writebacks"] += 1
        if self.gc_references and not forced:
            self.counters["gc_writebacks"] += 1
        writeback = Writeback(segment, forced)
        if forced:
            self.victim.forces_unplaced += 1
            self.victim.forces += 1
        if len(self.writebacks) >= self.settings.writeback_entries:
            for other in list(self.writebacks.values()):
                self._pad(other.group, "writeback table full")
            if not self.deferred_writebacks:
                self.counters["stalls"] += 1
            self.deferred_writebacks.append(writeback)
            self.deferred[segment] = writeback
            return
        self.writebacks[segment] = writeback
        self._place_or_backlog(MAP, K_MAP, segment, writeback)

    def _map_stalled(self):
        """A dirty victim waits for a writeback table entry, so the map pipeline stalls
        and no later request reaches the cache until a writeback is done."""
        return bool(self.deferred_writebacks)

    def _end_stall(self):
        """Let the requests that waited behind the stall go, in the order they came."""
        while self.stalled_commits and not self._map_stalled():
            self._commit_cas(*self.stalled_commits.popleft())
        if self._map_stalled():
            return
        self._advance_victim()
        if self.host_blocked and self.head - self.tail < self.settings.write_buffer:
            self.host_blocked = False
            self._host_wake()

    def _writeback_done(self, writeback, location):
        segment = writeback.segment
        old = self.directory[segment]
        if old is not None:
            self.map_pages[old // self.units_per_sb] -= 1
        self.directory[segment] = location
        self.map_pages[location // self.units_per_sb] += 1
        if self.writebacks.get(segment) is writeback:
            del self.writebacks[segment]
        if writeback.forced:
            self.victim.forces -= 1
        self._trim_cache(self.settings.cache_slots)
        while self.deferred_writebacks and \
                len(self.writebacks) < self.settings.writeback_entries:
            waiting = self.deferred_writebacks.popleft()
            del self.deferred[waiting.segment]
            self.writebacks[waiting.segment] = waiting
            self._place_or_backlog(MAP, K_MAP, waiting.segment, waiting)
        if not self._map_stalled():
            self._end_stall()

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
                cycles = int(round(ERASE_CYCLES * self.scale * self.erase_factor))
                for die in range(self.geometry.dies):
                    self._enqueue(Op(C_ERASE, die, cycles, on_done=self._erase_done, kind=sb))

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
        if self.greedy_since_wl >= settings.wl_interval and len(self.pool) > settings.gc_low:
            coldest = min(closed, key=lambda sb: (self.erase_count[sb], sb))
            if self.max_erase_count - self.erase_count[coldest] > settings.wl_limit:
                victim_sb = coldest
                greedy = False
        if victim_sb is None:
            victim_sb = min(closed, key=lambda sb: (self.value(sb), sb))
        self.state[victim_sb] = SB_VICTIM
        victim = Victim(victim_sb, greedy, self.value(victim_sb), self.group_count)
        self.credit = 0
        self.victim = victim
        self.counters["victims"] += 1
        if greedy:
            self.greedy_since_wl = min(255, self.greedy_since_wl + 1)
        else:
            self.greedy_since_wl = 0
            self.counters["wl_victims"] += 1
        self._next_summary()

    def _next_summary(self):
        """Read the next group's summary while the pending table has room for its group."""
        victim = self.victim
        if victim is None or victim.reading_summary or victim.next_group >= len(victim.groups):
            return
        open_groups = sum(1 for group in victim.groups[:victim.next_group]
                          if not group.committed)
        if open_groups >= 2:
            return
        victim.reading_summary = True
        self.counters["summary_reads"] += 1
        offset = self.summary_offsets[victim.next_group]
        _, die, _, _ = self.geometry.location(offset)
        op = Op(C_GC_READ, die, self.cycles(READ_SINGLE_CYCLES), on_done=self._summary_read,
                kind=victim)

        # A summary read goes ahead of GC data reads in its die's queue
        self.dies[die].queues[C_GC_READ].appendleft(op)
        self._issue(self.dies[die])

    def _summary_read(self, op):
        """Link a group's units by segment and start its liveness checks."""
        victim = op.kind
        group = victim.groups[victim.next_group]
        victim.next_group += 1
        sb = victim.sb
        seg_entries = self.geometry.seg_entries
        first = group.index * SUMMARY_GROUP_UNITS
        last = min(first + SUMMARY_GROUP_UNITS, self.units_per_sb)
        by_segment = {}
        for offset in range(first, last):
            content = self.contents[sb][offset]
            if content is None:
                continue
            kind, key = content
            if kind in (K_HOST, K_RELOC):
                by_segment.setdefault(key // seg_entries, []).append(offset)
            elif kind == K_MAP:
                by_segment.setdefault(key, []).append(offset)
        order = sorted(by_segment) if self.settings.segment_order == "ascending" \
            else list(by_segment)
        group.order = order
        victim.checks = deque((segment, offset) for segment in order
                              for offset in by_segment[segment])
        victim.checking = group
        self._run_checks(victim)

    def _resume_checks(self, victim):
        victim.paused = False
        if self.victim is victim:
            self._run_checks(victim)

    def _run_checks(self, victim):
        """Check units in linked order, holding while the forces in flight are at their limit."""
        group = victim.checking
        if group is None:
            return
        base = victim.sb * self.units_per_sb
        checks = victim.checks
        self.gc_references = True
        while checks and not self._map_stalled():
            segment, offset = checks[0]
            kind, key = self.contents[victim.sb][offset]
            if kind == K_MAP:
                if self.directory[key] == base + offset and self._writeback_of(key) is None:
                    if not self._force_room(victim):
                        break

                    # The copy streams out before the next check goes on
                    self._force(key)
                    checks.popleft()
                    victim.paused = True
                    self.gc_references = False
                    self._at(self.map_units * BEATS_PER_UNIT, self._resume_checks, victim)
                    return
            else:
                self._reference(segment, dirty=False)
                if not victim.greedy:
                    self._wear_credit(-1)
                if self.l2p[key] == base + offset:
                    group.live.append(offset)
            checks.popleft()
        self.gc_references = False
        if checks:
            if len(self.writebacks) >= self.settings.writeback_entries:
                for writeback in list(self.writebacks.values()):
                    self._pad(writeback.group, "writeback table full")
            self._advance_victim()
            return
        victim.checking = None
        victim.reading_summary = False
        live = sorted(group.live)
        group.unprogrammed = len(live)
        group.checked = True

        # One read per die group with live units, both planes together
        reads = {}
        for offset in live:
            page, die, _, _ = self.geometry.location(offset)
            reads.setdefault((page, die), []).append(offset)
        for (page, die), offsets in sorted(reads.items()):
            self.read_queue.append((victim, group, die, offsets))
        victim.unplaced += len(live)
        self._issue_gc_reads()
        self._advance_victim()
        self._place_host()

    def _issue_gc_reads(self):
        while self.read_queue:
            victim, group, die, offsets = self.read_queue[0]
            if len(offsets) > self.gc_slots_free:
                return
            self.read_queue.popleft()
            self.gc_slots_free -= len(offsets)
            victim.reads_out += 1
            self.counters["gc_reads"] += 1
            planes = {self.geometry.location(offset)[2] for offset in offsets}
            base = READ_MULTI_CYCLES if len(planes) > 1 else READ_SINGLE_CYCLES
            self._enqueue(Op(C_GC_READ, die, self.cycles(base), on_done=self._gc_read_done,
                             kind=(victim, group, offsets)))

    def _gc_read_done(self, op):
        victim, group, offsets = op.kind
        victim.reads_out -= 1
        stream = COLD if not victim.greedy and self.geometry.cold_stream_en else GC
        base = victim.sb * self.units_per_sb
        for offset in offsets:
            _, lba = self.contents[victim.sb][offset]
            self._place_or_backlog(stream, K_RELOC, lba, (group, base + offset))
        self._advance_victim()
        self._place_host()

    def _relocation_placed(self):
        self.victim.unplaced -= 1

    def _force_placed(self):
        self.victim.forces_unplaced -= 1

    def _relocation_programmed(self, lba, extra, location):
        group, old = extra
        group.relocations.append((lba, old, location))
        group.unprogrammed -= 1

    def _commit_group(self, group):
        """Issue a group's relocation CASes in the reverse of its segment-linked order,
        stopping at a map pipeline stall and going on from there once it ends."""
        if group.commits is None:
            seg_entries = self.geometry.seg_entries
            by_segment = {}
            for lba, old, new in group.relocations:
                by_segment.setdefault(lba // seg_entries, []).append((lba, old, new))
            group.commits = deque((segment, relocation) for segment in reversed(group.order)
                                  for relocation in by_segment.get(segment, ()))
        self.gc_references = True
        while group.commits and not self._map_stalled():
            segment, (lba, old, new) = group.commits.popleft()
            if self.l2p[lba] == old:
                self.l2p[lba] = new
                self.valid[old // self.units_per_sb] -= 1
                self.valid[new // self.units_per_sb] += 1
                self.counters["relocations"] += 1
                self._reference(segment, dirty=True)
            else:
                self.counters["cas_fails"] += 1
                self._reference(segment, dirty=False)
        self.gc_references = False
        group.committed = not group.commits

    def _advance_victim(self):
        """Commit finished groups, read the next summary, pad what the victim waits on and
        release the victim once nothing of it is left."""
        victim = self.victim
        if victim is None:
            return
        stalled = self._map_stalled()
        if victim.checking is not None and not victim.paused and self._force_room(victim) \
                and not stalled:
            self._run_checks(victim)
            return
        for group in victim.groups[:victim.next_group]:
            if group.checked and not group.committed and group.unprogrammed == 0 and \
                    not self._map_stalled():
                self._commit_group(group)
        self._next_summary()

        # Once nothing of the victim is being read or handed over, it waits only on
        # programs, so pad its open die groups
        handing = victim.reads_out or victim.reading_summary or self._victim_backlog()
        if victim.paused:
            return
        waiting = any(group.checked and not group.committed for group in victim.groups)
        if not handing and (waiting and not self.read_queue or self._slots_wait_on_open()):
            for index in (GC, COLD):
                group = self.streams[index].group
                if group is not None and any(kind == K_RELOC for kind, _, _, _ in group.units):
                    self._pad(group, "victim waits on relocations")
        if victim.forces and not victim.forces_unplaced and victim.checking is None:
            group = self.streams[MAP].group
            if group is not None and any(kind == K_MAP and extra.forced
                                         for kind, _, extra, _ in group.units):
                self._pad(group, "forced map page")
        if handing or waiting or self.read_queue or victim.unplaced or victim.forces or \
                victim.next_group < len(victim.groups):
            return

        # A live map page whose eviction writeback is in flight moves with it
        low = victim.sb * self.units_per_sb
        if self.map_pages[victim.sb]:
            for writeback in list(self.writebacks.values()):
                location = self.directory[writeback.segment]
                if location is not None and low <= location < low + self.units_per_sb:
                    self._pad(writeback.group, "victim map page")
            return
        if self.valid[victim.sb]:
            raise ModelError(f"victim {victim.sb} keeps {self.valid[victim.sb]} valid units "
                             f"after its last commit")
        self._release(victim)

    def _slots_wait_on_open(self):
        """The next GC read needs slots that programs already queued will not free."""
        if not self.read_queue:
            return False
        coming = sum(1 for group in self.groups.values() if group.queued and not group.taken
                     for kind, _, _, _ in group.units if kind == K_RELOC)
        return len(self.read_queue[0][3]) > self.gc_slots_free + coming

    def _force_room(self, victim):
        """A force may go: fewer than the limit unplaced and a writeback table entry free."""
        return victim.forces_unplaced < MAX_FORCES and \
            len(self.writebacks) < self.settings.writeback_entries

    def _victim_backlog(self):
        return any(kind == K_RELOC for index in (GC, COLD)
                   for kind, _, _ in self.streams[index].backlog)

    def _release(self, victim):
        sb = victim.sb
        self.counters["released_units"] += self.data_units
        self.state[sb] = SB_FREE
        self.pool.append(sb)
        self.victim = None
        self.credit = 0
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
                             self._busy(), dict(self.counters), len(self.pool_samples))

    def window(self):
        """Figures since start_window (or since reset if it was never called)."""
        start_time, start_programmed, start_host, start_busy, start_counters, start_samples = \
            self.window_start or (0, [0] * len(KIND_NAMES), 0,
                                  [{"program": 0, "read": 0, "erase": 0} for _ in self.dies],
                                  dict.fromkeys(self.counters, 0), 0)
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
        samples = self.pool_samples[start_samples:] or [len(self.pool)]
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
            "pool_min": min(samples),
            "pool_mean": sum(samples) / len(samples),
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
            f"sb {victim.sb} group {victim.next_group} unplaced {victim.unplaced} " \
            f"forces {victim.forces} reads {victim.reads_out}"
        return (f"pool {len(self.pool)}, gc {'on' if self.gc_active else 'off'}, victim "
                f"{text}, credit {self.credit}, host queue {len(self.host_queue)}, write "
                f"buffer {self.head - self.tail}, {streams}")

    # Consistency

    def check(self):
        """Recount both counts of every superblock from the map and the directory."""
        counts = [0] * self.geometry.superblocks
        pages = [0] * self.geometry.superblocks
        for location in self.l2p:
            if location >= 0:
                counts[location // self.units_per_sb] += 1
        for location in self.directory:
            if location is not None:
                pages[location // self.units_per_sb] += 1
        for sb in range(self.geometry.superblocks):
            if counts[sb] != self.valid[sb] or pages[sb] != self.map_pages[sb]:
                raise AssertionError(f"superblock {sb}: valid count {self.valid[sb]} and "
                                     f"{self.map_pages[sb]} map pages, map holds {counts[sb]} "
                                     f"and {pages[sb]}")
        for lba, location in enumerate(self.l2p):
            if location >= 0:
                sb, offset = divmod(location, self.units_per_sb)
                if self.contents[sb][offset] not in ((K_HOST, lba), (K_RELOC, lba)):
                    raise AssertionError(f"LBA {lba} maps to sb {sb} offset {offset}, which "
                                         f"holds {self.contents[sb][offset]}")


def erase_factor_for(geometry):
    """Erase time factor that gives an erase the die time per programmed page of a
    full-size block."""
    return geometry.pages / FULL_PAGES


def predict_write_target(seed=1, steady_units=WRITE_TARGET_MODEL_WINDOW,
                         warmup_units=WRITE_TARGET_WARMUP, scale=WRITE_TARGET_SCALE,
                         settle_units=WRITE_TARGET_SETTLE, settings=None,
                         geometry=TEST_GEOMETRY, log=None, erase_factor=None,
                         progress_every=None, unscaled_units=None):
    """Run the write-target workload and return the measured window's figures.

    Both fills and warmup_units random writes run at zero latency. Then the flash times
    take scale, erases also erase_factor, settle_units more writes let the queues fill,
    and the window follows. With unscaled_units, a second window of that many host units
    follows with the datasheet erase time, after settle_units more. With progress_every
    and log, the fills and the warm-up log their totals every progress_every host units,
    in the terms of the test's own lines.
    """
    if erase_factor is None:
        erase_factor = erase_factor_for(geometry)
    model = DriveModel(geometry, settings, scale=0.0)
    workload = write_target_workload(geometry, seed)
    started = time.time()
    step = progress_every if log and progress_every else 10 ** 9
    for phase in (1, 2):
        first = model.host_written
        while True:
            model.run(workload, step, stop_phase=phase)
            if step < 10 ** 9:
                log(progress_line(model, model.host_written - first))
            if model._phase_ended():
                break
        if log:
            log(f"fill {phase} done: {model.host_written} host units, "
                f"{model.counters['victims']} victims, pool {len(model.pool)}")
    first = model.host_written
    while model.host_written - first < warmup_units:
        model.run(workload, min(step, warmup_units - (model.host_written - first)))
        if step < 10 ** 9:
            log(progress_line(model, model.host_written - first))
    if log:
        log(f"warm-up done: {model.host_written} host units, "
            f"{model.counters['victims']} victims, pool {len(model.pool)}")
    model.set_scale(scale, erase_factor)
    model.run(workload, settle_units)
    model.start_window()
    model.run(workload, steady_units)
    model.check()
    result = model.window()
    result["bandwidth"] = model.program_bandwidth()

    # A second window with the datasheet erase time follows the first, as in the test
    if unscaled_units:
        model.set_scale(scale, 1.0)
        model.run(workload, settle_units)
        model.start_window()
        model.run(workload, unscaled_units)
        model.check()
        result["unscaled"] = model.window()
        result["unscaled"]["bandwidth"] = model.program_bandwidth()
    result["run_seconds"] = time.time() - started
    return result


def progress_line(model, written):
    """Totals so far, named as in the write-target test's progress lines."""
    programmed = dict(zip(KIND_NAMES, model.programmed))
    counters = model.counters
    return (f"{written} units written in this part: programmed host {programmed['host']}, "
            f"gc {programmed['gc']}, map {programmed['map']}, summary "
            f"{programmed['summary']}, pad {programmed['pad']}; map reads "
            f"{counters['map_reads']}, slot reads {counters['slot_reads']}, writebacks "
            f"{counters['writebacks']}, summary reads {counters['summary_reads']}, gc reads "
            f"{counters['gc_reads']}, erases {counters['erases']}; victims "
            f"{counters['victims']}, pool {len(model.pool)}, write buffer "
            f"{model.head - model.tail}")


# Full-size figures the ratio geometry keeps
FULL_PAGES = 1152


def ratio_geometry():
    """A geometry with the product's map ratios at a size the model runs in minutes.

    It keeps 16 cached segments, 4-unit map pages and summary groups of 1,023 units. A
    group's LBAs fall in about 991 of its 16,384 segments, against 1,007 of 32,768 at full
    size, so nearly every check and commit of a group misses the cache as in the product.
    Segments hold 32 entries, so the live map pages take 12.5% of user space where the
    product's take 0.1%, and the superblock count adds their room back: the spare left
    after the live map pages, four open streams and GC_STOP free superblocks is 10.0% of
    user space, against the product's 10.3%.
    """
    return Geometry(dies=8, planes=4, pages=32, superblocks=175, user_lbas=16384 * 32,
                    seg_entries=32, segments=16384, map_page_units=4,
                    host_map_en=1, cold_stream_en=1)


def random_workload(geometry, seed):
    """A sequential fill in 256-unit writes, then uniform random 4 KiB writes."""
    rng = random.Random(seed)
    lbas = geometry.user_lbas
    for lba in range(0, lbas, 256):
        yield lba, min(256, lbas - lba), 0
    while True:
        yield rng.randrange(lbas), 1, 1


def run_ratio_model(seed=1, drive_writes=3.0, window_writes=1.0, settings=None, log=print):
    """Random writes at the ratio geometry at zero latency; returns the window's figures."""
    geometry = ratio_geometry()
    model = DriveModel(geometry, settings, scale=0.0)
    model.runaway = RATIO_RUNAWAY_WA
    workload = random_workload(geometry, seed)
    started = time.time()
    model.run(workload, 10 ** 9, stop_phase=1)
    log(f"sequential fill done: {model.host_written} host units, pool {len(model.pool)}")
    warmup = int(drive_writes * geometry.user_lbas)
    step = geometry.user_lbas // 16
    done = 0
    result = {"stall": None}
    try:
        _ratio_phases(model, workload, warmup, step, window_writes, started, log, result)
    except ModelStall as stall:
        result["stall"] = str(stall)
        log(f"the model stops: {stall}")
    model.check()
    result.update(model.window())
    result["run_seconds"] = time.time() - started
    result["geometry"] = geometry
    result["settings"] = model.settings
    result["data_units"] = model.data_units
    result["pool_lowest_ever"] = model.pool_low
    result["pads"] = dict(model.pad_reasons)
    result["host_sb_waits_total"] = model.counters["host_sb_waits"]
    return result


def _ratio_phases(model, workload, warmup, step, window_writes, started, log, result):
    geometry = model.geometry
    done = 0
    while done < warmup:
        model.start_window()
        model.run(workload, min(step, warmup - done))
        done += min(step, warmup - done)
        part = model.window()
        log(f"{done} random writes: {model.counters['victims']} victims, write amplification "
            f"{part['wa']:.2f}, pool {len(model.pool)} (lowest {part['pool_min']}, mean "
            f"{part['pool_mean']:.1f}), host waits for a superblock "
            f"{model.counters['host_sb_waits']}, {time.time() - started:.0f} s")
    result["host_sb_waits_before"] = model.counters["host_sb_waits"]
    model.start_window()
    log("window starts")
    model.run(workload, int(window_writes * geometry.user_lbas))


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
    if "pool_min" in result:
        lines.append(f"free pool at each superblock taken: lowest {result['pool_min']}, "
                     f"mean {result['pool_mean']:.2f}")
    return "\n".join(lines)


def format_ratio_result(result):
    geometry = result["geometry"]
    settings = result["settings"]
    counters = result["counters"]
    victims = max(1, counters["victims"])
    waits = result["host_sb_waits_total"]
    written = counters["gc_written_units"] + geometry.map_page_units * counters["gc_writebacks"]
    lines = [
        f"geometry: {geometry.dies} dies x {geometry.planes} planes, {geometry.pages} pages, "
        f"{geometry.superblocks} superblocks of {result['data_units']} data units, "
        f"{geometry.user_lbas} LBAs, {geometry.segments} segments of {geometry.seg_entries} "
        f"entries, {geometry.map_page_units}-unit map pages, {settings.cache_slots} cached",
        f"registers: GC_RESERVE {settings.gc_reserve}, GC_LOW {settings.gc_low}, GC_START "
        f"{settings.gc_start}, GC_STOP {settings.gc_stop}, WL_LIMIT {settings.wl_limit}, "
        f"WL_INTERVAL {settings.wl_interval}",
        f"window: {result['host_units']} host units, {counters['victims']} victims "
        f"({counters['wl_victims']} wear leveling)",
        "programmed " + ", ".join(f"{name} {count}"
                                   for name, count in result["programmed"].items()),
        f"write amplification {result['wa']:.3f}",
        f"free pool at each superblock taken: lowest {result['pool_min']}, mean "
        f"{result['pool_mean']:.2f} (lowest over the whole run {result['pool_lowest_ever']})",
        f"per victim: {counters['released_units'] / victims:.0f} units freed, "
        f"{written / victims:.0f} written (relocations, forced map pages, GC stream pads and "
        f"summaries {counters['gc_written_units'] / victims:.0f}, map pages its checks and "
        f"commits evicted {geometry.map_page_units * counters['gc_writebacks'] / victims:.0f})",
        f"map: {counters['writebacks']} writebacks, {counters['map_reads']} map reads, "
        f"{counters['slot_reads']} slot reads, {counters['forced']} forced",
        f"host waited for a free superblock: {'yes' if waits else 'no'} ({waits} times in "
        f"the whole run)",
        "pad units by reason: " + ", ".join(f"{reason} {units}"
                                            for reason, units in result["pads"].items()),
        f"model run time {result['run_seconds']:.0f} s",
    ]
    if result["stall"]:
        lines.insert(2, "window: the run stopped before its end, figures since the last "
                        "progress line or the window start")
        lines.append(f"stopped: {result['stall']}")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Predict the write amplification of the "
                                                 "write-target workload, or of random writes "
                                                 "at a geometry with the product's ratios.")
    parser.add_argument("--ratio", action="store_true",
                        help="run the geometry with the product's map ratios")
    parser.add_argument("--seed", type=int, default=1,
                        help="workload seed, which the write-target test logs as its seed")
    parser.add_argument("--drive-writes", type=float, default=3.0,
                        help="random writes before the window, in drive fills (--ratio)")
    parser.add_argument("--window-writes", type=float, default=1.0,
                        help="random writes in the window, in drive fills (--ratio)")
    parser.add_argument("--steady", type=int, default=WRITE_TARGET_MODEL_WINDOW,
                        help="measured random 4 KiB writes after the warm-up")
    parser.add_argument("--warmup", type=int, default=WRITE_TARGET_WARMUP,
                        help="random 4 KiB writes at zero latency after the fills")
    parser.add_argument("--settle", type=int, default=WRITE_TARGET_SETTLE,
                        help="random 4 KiB writes with timing on before the window")
    parser.add_argument("--scale", type=float, default=WRITE_TARGET_SCALE,
                        help="common factor on every flash time in the measured phase")
    parser.add_argument("--progress", type=int, default=None,
                        help="log totals every this many host units of the fills and warm-up")
    parser.add_argument("--segment-order", choices=["ascending", "first_seen"],
                        default="ascending")
    args = parser.parse_args(argv)
    settings = Settings(segment_order=args.segment_order)
    try:
        if args.ratio:
            result = run_ratio_model(args.seed, args.drive_writes, args.window_writes,
                                     settings, log=lambda text: print(text, flush=True))
            print(format_ratio_result(result))
            return 0
        result = predict_write_target(args.seed, args.steady, args.warmup, args.scale,
                                      args.settle, settings,
                                      log=lambda text: print(text, flush=True),
                                      progress_every=args.progress)
    except ModelStall as stall:
        print(f"no steady state: {stall}")
        return 1
    print(format_result(result))
    print(f"model run time {result['run_seconds']:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
