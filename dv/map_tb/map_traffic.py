"""Random traffic on every port of the map unit."""

from collections import deque

from map_env import UnitRequest
from map_ports import (L2P_BUFFERED, L2P_MAPPED, LOST, MREQ_LOOKUP, MREQ_UNMAP, MREQ_WRITE,
                       buffered, entry_kind, entry_value, mapped)

# Unsettled accesses to one LBA before the traffic leaves it alone for a while
BUSY_LIMIT = 4


class Rates:
    """Chance per cycle that each neighbour starts something."""

    def __init__(self, unit=0.5, gc_cas=0.03, gc_check=0.05, map_check=0.01, flip=0.003,
                 export=0.004, host_join=0.005, force=0.0005, summary=0.0005, max_units=32):
        self.unit = unit
        self.gc_cas = gc_cas
        self.gc_check = gc_check
        self.map_check = map_check
        self.flip = flip
        self.export = export
        self.host_join = host_join
        self.force = force
        self.summary = summary
        self.max_units = max_units
        self.weights = [(MREQ_LOOKUP, 45), (MREQ_WRITE, 40), (MREQ_UNMAP, 15)]


class HostUnit:
    """A unit of cfl_cmd from its start to its completion, looking up again after a wake."""

    def __init__(self, op, lba, request):
        self.op = op
        self.lba = lba
        self.request = request
        self.release_at = None


class RandomTraffic:
    def __init__(self, bench, rates=None, hot_segments=6, locality=0.9, rotate=6000):
        self.bench = bench
        self.rng = bench.rng
        self.rates = rates or Rates()
        self.enabled = True
        self.mapped = {segment: deque(maxlen=200) for segment in range(bench.segments)}
        self.locality = locality
        self.rotate = rotate
        self.hot = self.rng.sample(range(bench.segments), hot_segments)
        self.hot_lbas = []
        self._pick_hot_lbas()
        self.writers = {}
        self.readers = {}
        self.active = []
        self.export_run = None
        self.flip_pending = None
        self.issued = 0
        bench.auto_leave = False

    def reset(self):
        """Forget every unit, as the unit's reset does."""
        for segment in self.mapped:
            self.mapped[segment].clear()
        self.writers = {}
        self.readers = {}
        self.active = []
        self.export_run = None
        self.flip_pending = None

    def note_mapped(self, lba):
        self.mapped[lba // self.bench.seg_entries].append(lba)

    def _pick_hot_lbas(self):
        entries = self.bench.seg_entries
        self.hot_lbas = [segment * entries + self.rng.randrange(entries)
                         for segment in self.hot for _ in range(8)]

    def _rotate_hot(self):
        """Swap two hot segments for cold ones, so every segment takes its turn."""
        cold = [segment for segment in range(self.bench.segments) if segment not in self.hot]
        for _ in range(2):
            self.hot[self.rng.randrange(len(self.hot))] = self.rng.choice(cold)
        self._pick_hot_lbas()

    def pick_segment(self):
        if self.rng.random() < self.locality:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.bench.segments)

    def pick_lba(self):
        if self.rng.random() < 0.25:
            return self.rng.choice(self.hot_lbas)
        return self.pick_segment() * self.bench.seg_entries + \
            self.rng.randrange(self.bench.seg_entries)

    def idle(self):
        flipping = self.flip_pending is not None and not self.flip_pending["done"].is_set()
        return not self.active and self.export_run is None and not flipping

    def step(self, cycle):
        bench = self.bench
        rates = self.rates
        rng = self.rng
        self._follow_units(cycle)
        if not self.enabled:
            self.export_run = None
            return
        if cycle % self.rotate == 0:
            self._rotate_hot()
        if cycle % 3000 == 0:
            for sink in bench.sinks:
                sink.rate = rng.choice([0.25, 0.5, 0.8, 0.9, 1.0])
            bench.acas.rate = rng.choice([0.3, 0.8, 1.0])
            bench.min.rate = rng.choice([0.5, 0.9, 1.0, 1.0])

        # cfl_cmd
        if rng.random() < rates.unit and len(bench.units) < rates.max_units \
                and len(bench.ureq.queue) < 2:
            self._start_unit(cycle)

        # cfl_gc
        if rng.random() < rates.gc_cas:
            self._gc_cas()
        if rng.random() < rates.gc_check:
            self._gc_check()
        if rng.random() < rates.map_check:
            self._map_check(cycle)
        if rng.random() < rates.flip:
            self._flip()
        if rng.random() < rates.force and bench.model.directory:
            bench.force_writeback(rng.choice(sorted(bench.model.directory)))
        if rng.random() < rates.summary:
            bench.summary_beats(rng.choice((20, 21)))

        # cfl_hmap
        if self.export_run is None and rng.random() < rates.export:
            segment = self.pick_segment()
            start = segment * bench.seg_entries + rng.randrange(bench.seg_entries)
            self.export_run = [start, rng.randint(16, 256)]
        if self.export_run is not None and rng.random() < 0.6 and len(bench.xrd.queue) < 2:
            lba, left = self.export_run
            if lba < bench.user_lbas and lba not in bench.xrd_pending \
                    and bench.load(lba) < BUSY_LIMIT:
                bench.export_read(lba)
            self.export_run = [lba + 1, left - 1] if left > 1 else None
        if rng.random() < rates.host_join:
            bench.host_join(leave_after=rng.randint(0, 400))

    # Host units under the ordering of the hazard CAM

    def _start_unit(self, cycle):
        bench = self.bench
        lba = self.pick_lba()
        if bench.load(lba) >= BUSY_LIMIT or lba in self.writers:
            return
        op = self._pick_op()
        if op != MREQ_LOOKUP and self.readers.get(lba):
            return
        if op == MREQ_WRITE:
            request = bench.write(lba, "random")
            if request is None:
                return
        else:
            request = bench.submit_unit(UnitRequest(op, lba, note="random"))
        request.park = True
        unit = HostUnit(op, lba, request)
        self.active.append(unit)
        if op == MREQ_LOOKUP:
            self.readers[lba] = self.readers.get(lba, 0) + 1
        else:
            self.writers[lba] = unit
        self.issued += 1

    def _pick_op(self):
        total = sum(weight for _, weight in self.rates.weights)
        point = self.rng.random() * total
        for op, weight in self.rates.weights:
            point -= weight
            if point < 0:
                return op
        return MREQ_LOOKUP

    def _follow_units(self, cycle):
        keep = []
        for unit in self.active:
            request = unit.request
            if unit.release_at is not None:
                if cycle >= unit.release_at:
                    self._release(unit)
                    continue
                keep.append(unit)
                continue
            if request.lost:
                self._release(unit)
                continue
            if not request.done.is_set():
                keep.append(unit)
                continue
            if request.relookup is not None:
                unit.request = request.relookup
                keep.append(unit)
                continue
            if unit.op == MREQ_LOOKUP:
                kind = entry_kind(request.entry)
                if kind == L2P_BUFFERED:
                    keep.append(unit)
                    continue
                if kind == L2P_MAPPED:
                    delay = self.rng.randint(0, 300)
                    self.bench.schedule_leave(request.epoch, delay)
                    unit.release_at = cycle + delay + 1
                    keep.append(unit)
                    continue
            self._release(unit)
        self.active = keep

    def _release(self, unit):
        if unit.op == MREQ_LOOKUP:
            count = self.readers.get(unit.lba, 0) - 1
            if count > 0:
                self.readers[unit.lba] = count
            else:
                self.readers.pop(unit.lba, None)
        elif self.writers.get(unit.lba) is unit:
            del self.writers[unit.lba]

    # cfl_gc

    def _mapped_pick(self):
        bench = self.bench
        candidates = self.mapped[self.pick_segment()]
        if not candidates:
            return None, None
        lba = self.rng.choice(candidates)
        if bench.load(lba) >= BUSY_LIMIT:
            return None, None
        return lba, bench.model.value(lba)

    def _gc_cas(self):
        bench = self.bench
        lba, value = self._mapped_pick()
        if lba is None or value is None or entry_kind(value) != L2P_MAPPED:
            return
        point = self.rng.random()
        expect = value
        if point < 0.04:
            expect = value | (1 << 28)
        elif point < 0.08:
            expect = buffered(entry_value(value) & 0xFF)
        elif point < 0.12:
            expect = mapped(bench.next_gc_ppa())
        new = LOST if self.rng.random() < 0.03 else mapped(bench.next_gc_ppa())
        bench.gc_cas(lba, expect, new, "random")

    def _gc_check(self):
        bench = self.bench
        lba, value = self._mapped_pick()
        if lba is None:
            return
        if value is not None and entry_kind(value) == L2P_MAPPED and self.rng.random() < 0.7:
            ppa = entry_value(value)
        else:
            ppa = self.rng.getrandbits(28)
        bench.gc_check(lba, ppa, "random")

    def _map_check(self, cycle):
        bench = self.bench
        directory = bench.model.directory
        if not directory:
            return
        segment = self.rng.choice(sorted(directory))
        if segment in bench.wb_by_segment:
            return
        ppa = directory[segment]
        if self.rng.random() < 0.3:
            ppa = self.rng.choice(list(bench.model.flash_pages))
        bench.gc_map_check(segment, ppa)

    def _flip(self):
        bench = self.bench
        if self.flip_pending is not None and not self.flip_pending["done"].is_set():
            return
        self.flip_pending = None
        if bench.model.old_epoch_count == 0 and bench.bit("o_old_epoch_empty"):
            self.flip_pending = bench.flip()
