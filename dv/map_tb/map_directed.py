"""Helpers shared by the directed map tests."""

from map_env import MapBench
from map_model import LruModel
from map_ports import MREQ_LOOKUP, MREQ_NAMES, MREQ_UNMAP, MREQ_WRITE, show_entry
from tb.traffic import test_seed


def bench_for(dut, name, max_cycles, **kwargs):
    return MapBench(dut, test_seed(name), max_cycles=max_cycles, **kwargs)


class Sequencer:
    """Requests applied one at a time, each checked for the writeback and map read it causes.

    With one request in flight the order of the map pipeline is known, so the
    replacement rule of section Map cache predicts every victim exactly.
    """

    def __init__(self, bench):
        self.bench = bench
        self.lru = LruModel()

    def segment(self, lba):
        return lba // self.bench.seg_entries

    async def access(self, op, lba, expect=None, note=""):
        bench = self.bench
        segment = self.segment(lba)
        modifies = op in (MREQ_WRITE, MREQ_UNMAP)
        order = list(self.lru.order)
        in_flight = set(bench.wb_by_segment)
        hit, victim, victim_dirty = self.lru.access(segment, modifies, in_flight)
        has_page = bench.model.directory_entry(segment) is not None
        writebacks_before = len(bench.writeback_log)
        reads_before = len(bench.map_read_log)
        slot_reads_before = len(bench.slot_read_log)

        if op == MREQ_WRITE:
            unit = await bench.write_wait(lba, note)
        else:
            unit = await bench.unit(op, lba, note=note)
        if bench.hold_done or bench.hold_segments:
            # A held writeback keeps the bench busy, and a request's victim has started
            # streaming and its map read has been issued by the time it is answered
            await bench.cycles(20)
        else:
            await bench.quiesce(quiet=8, check=False)

        writebacks = [item[1] for item in bench.writeback_log[writebacks_before:]]
        reads = [item[1] for item in bench.map_read_log[reads_before:]]
        slot_reads = [item[1] for item in bench.slot_read_log[slot_reads_before:]]
        expected_writebacks = [victim] if victim_dirty else []
        expected_reads = [segment] if not hit and has_page and segment not in in_flight else []
        expected_slot_reads = [segment] if not hit and segment in in_flight else []
        where = (f"{MREQ_NAMES[op]} of LBA {lba} (segment {segment}) with recency order "
                 f"{order}, least recent first, dirty segments {sorted(self.lru.dirty)} and "
                 f"writebacks in flight {sorted(in_flight)}")
        if writebacks != expected_writebacks:
            bench.fail(f"{where}: writebacks of segments {writebacks}, expected "
                       f"{expected_writebacks} (Map cache, replacement)")
        if reads != expected_reads:
            bench.fail(f"{where}: map reads of segments {reads}, expected {expected_reads} "
                       f"(Map cache)")
        if slot_reads != expected_slot_reads:
            bench.fail(f"{where}: slot reads of segments {slot_reads}, expected "
                       f"{expected_slot_reads} (Map cache, slot reads)")
        if expect is not None and unit.entry != expect:
            bench.fail(f"{where}: answered {show_entry(unit.entry)}, expected "
                       f"{show_entry(expect)}")
        return unit

    async def lookup(self, lba, expect=None, note=""):
        return await self.access(MREQ_LOOKUP, lba, expect, note)

    async def write(self, lba, note=""):
        return await self.access(MREQ_WRITE, lba, note=note)

    async def unmap(self, lba, note=""):
        return await self.access(MREQ_UNMAP, lba, note=note)

    async def evict(self, segment, spare_segments=None):
        """Miss on other segments until segment is the victim."""
        bench = self.bench
        spare = [other for other in (spare_segments or range(bench.segments))
                 if other != segment]
        turn = 0
        while segment in self.lru.order:
            candidates = [other for other in spare if other not in self.lru.order]
            if not candidates or turn > 64:
                bench.fail(f"testbench could not evict segment {segment}")
            other = candidates[turn % len(candidates)]
            await self.lookup(other * bench.seg_entries + 1)
            turn += 1


async def push_out(bench, segment):
    """Evict segment whatever the recency order, by one lookup in every other segment."""
    for other in range(bench.segments):
        if other != segment:
            await bench.lookup(other * bench.seg_entries + 2)
    await bench.quiesce()
