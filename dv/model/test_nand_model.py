"""NAND model unit tests."""

import pytest

from model.encodings import (FCK_DONE, FCK_READ, FCK_TAKEN, FOP_ERASE, FOP_PROGRAM, FOP_READ,
                             FOP_SLOT_READ, FOP_ZERO, L2P_BUFFERED, L2P_MAPPED, OOB_DATA, OOB_MAP,
                             OOB_PAD, OOB_SUMMARY, POOL_GC, POOL_HOST, POOL_META, PPA, TEST_GEOMETRY,
                             WB_ENTRIES, BufferSlot, Descriptor, Oob, l2p_entry, summary_header,
                             summary_word)
from model.nand_model import (ERASE_CYCLES, PROGRAM_CYCLES, LATE_GROUPS_BEYOND_DIES,
                              READ_SINGLE_CYCLES,
                              TRANSFER_CYCLES_PER_PLANE,
                              NandModel, NandViolation, Timing)
from model.slots import ZERO, SlotStore, data_signature


class Harness:
    def __init__(self, timing=None):
        self.slots = SlotStore()
        self.nand = NandModel(TEST_GEOMETRY, self.slots, timing)
        self.next_id = 0
        self.seq = 1
        self.cycle = 0

    def issue(self, beats):
        for beat in beats:
            self.nand.descriptor(beat, self.cycle)

    def new_id(self):
        self.next_id = (self.next_id + 1) % 256
        return self.next_id

    def erase(self, die, sb):
        number = self.new_id()
        self.issue([Descriptor(FOP_ERASE, number, int(plane == 1), die, plane, sb, 0, 0, 0,
                               [BufferSlot(0, 0)] * 4, [Oob(0, 0)] * 4) for plane in range(2)])
        return number

    def program(self, die, sb, page, units, seq=None):
        """units: eight (slot, oob) pairs of the die group."""
        number = self.new_id()
        seq = self.seq if seq is None else seq
        self.seq = seq + 1
        beats = []
        for plane in range(2):
            chunk = units[plane * 4:(plane + 1) * 4]
            beats.append(Descriptor(FOP_PROGRAM, number, int(plane == 1), die, plane, sb, page,
                                    0xF, seq, [slot for slot, _ in chunk],
                                    [oob for _, oob in chunk]))
        self.issue(beats)
        return number

    def host_units(self, die, page, first_lba, first_slot=0):
        units = []
        for index in range(8):
            lba = first_lba + index
            slot = BufferSlot(POOL_HOST, first_slot + index)
            self.slots.put(slot, data_signature(lba, 1000 + lba))
            units.append((slot, Oob(OOB_DATA, lba)))
        return units

    def read(self, die, sb, page, plane, mask, slots):
        number = self.new_id()
        self.issue([Descriptor(FOP_READ, number, 1, die, plane, sb, page, mask, 0, slots,
                               [Oob(0, 0)] * 4)])
        return number

    def drain(self):
        items = []
        while self.nand.peek() is not None:
            items.append(self.nand.delivered(self.cycle))
        return items


def completions(items):
    return [(item[1].id, item[1].kind, item[1].last, item[1].fail) for item in items
            if item[0] == "fcomp"]


def test_erase_program_read():
    harness = Harness()
    erase = harness.erase(0, 3)
    assert completions(harness.drain()) == [(erase, FCK_DONE, 1, 0)]
    program = harness.program(0, 3, 0, harness.host_units(0, 0, 100))
    assert completions(harness.drain()) == [(program, FCK_TAKEN, 1, 0), (program, FCK_DONE, 1, 0)]
    assert harness.nand.is_durable(data_signature(102, 1102))
    assert harness.nand.counts["host"] == 8
    destination = [BufferSlot(POOL_HOST, 50 + unit) for unit in range(4)]
    read = harness.read(0, 3, 0, 1, 0b0101, destination)
    items = harness.drain()
    beat = items[0][1]
    assert (beat.id, beat.kind, beat.last, beat.plane, beat.seq) == (read, FCK_READ, 1, 1, 1)
    assert beat.oobs[0] == Oob(OOB_DATA, 104) and beat.oobs[2] == Oob(OOB_DATA, 106)
    assert harness.slots.host[50] == data_signature(104, 1104)
    assert harness.slots.host[52] == data_signature(106, 1106)
    assert harness.nand.idle()


def test_program_of_unerased_block_fails():
    harness = Harness()
    with pytest.raises(NandViolation, match="unerased"):
        harness.program(0, 3, 0, harness.host_units(0, 0, 100))


def test_program_out_of_page_order_fails():
    harness = Harness()
    harness.erase(1, 2)
    harness.drain()
    with pytest.raises(NandViolation, match="next in order is 0"):
        harness.program(1, 2, 1, harness.host_units(1, 1, 0))


def test_read_of_erased_page_fails():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    with pytest.raises(NandViolation, match="erased or unwritten"):
        harness.read(0, 0, 0, 0, 1, [BufferSlot(POOL_HOST, 0)] * 4)


def test_data_oob_must_match_slot():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    units = harness.host_units(0, 0, 10)
    units[3] = (units[3][0], Oob(OOB_DATA, 99))
    with pytest.raises(NandViolation, match="OOB LBA 99"):
        harness.program(0, 0, 0, units)


def test_sequence_numbers_rise_per_die_without_gaps():
    harness = Harness()
    for die in range(2):
        harness.erase(die, 0)
    harness.drain()
    harness.program(1, 0, 0, harness.host_units(1, 0, 8), seq=2)
    harness.drain()
    with pytest.raises(NandViolation, match="never issued"):
        harness.nand.check_sequence()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0), seq=1)
    harness.drain()
    assert harness.nand.check_sequence() == 2
    with pytest.raises(NandViolation, match="already used"):
        harness.program(0, 0, 1, harness.host_units(0, 1, 16), seq=2)


def test_sequence_numbers_rise_on_a_die():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0), seq=3)
    harness.drain()
    with pytest.raises(NandViolation, match="on die 0 after seq 3"):
        harness.program(0, 0, 1, harness.host_units(0, 1, 16), seq=2)


def test_three_outstanding_on_a_die_fails():
    harness = Harness()
    harness.erase(0, 0)
    harness.erase(0, 1)
    with pytest.raises(NandViolation, match="third operation"):
        harness.erase(0, 2)


def test_operation_id_reuse_fails():
    harness = Harness()
    harness.erase(0, 0)
    harness.next_id -= 1
    with pytest.raises(NandViolation, match="reused"):
        harness.erase(1, 0)


def test_interleaved_beats_fail():
    harness = Harness()
    first = Descriptor(FOP_ERASE, 1, 0, 0, 0, 0, 0, 0, 0, [BufferSlot(0, 0)] * 4, [Oob(0, 0)] * 4)
    other = Descriptor(FOP_ERASE, 2, 1, 1, 1, 0, 0, 0, 0, [BufferSlot(0, 0)] * 4, [Oob(0, 0)] * 4)
    harness.nand.descriptor(first, 0)
    with pytest.raises(NandViolation, match="interleaved"):
        harness.nand.descriptor(other, 1)


def test_zero_fills_slot_when_its_completion_is_taken():
    harness = Harness()
    harness.issue([Descriptor(FOP_ZERO, 9, 1, 0, 0, 0, 0, 1, 0,
                              [BufferSlot(POOL_HOST, 77)] + [BufferSlot(0, 0)] * 3,
                              [Oob(0, 0)] * 4)])
    assert harness.slots.host[77] != ZERO
    assert completions(harness.drain()) == [(9, FCK_READ, 1, 0)]
    assert harness.slots.host[77] == ZERO


def map_page(entries):
    beats = []
    for index in range(0, len(entries), 4):
        word = 0
        for lane, entry in enumerate(entries[index:index + 4]):
            word |= entry << (32 * lane)
        beats.append(word)
    return beats


def test_map_page_program_and_read_back():
    harness = Harness()
    harness.erase(0, 0)
    harness.program_pages = 0
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()

    # Map page for segment 0 pointing LBA 1 at its unit
    entries = [0] * 1024
    entries[1] = l2p_entry(L2P_MAPPED, (0 << 18) | (0 << 7) | (0 << 4) | (0 << 2) | 1)
    harness.slots.meta_frame(8, map_page(entries))
    harness.erase(1, 0)
    harness.drain()
    units = [(BufferSlot(POOL_META, 32), Oob(OOB_MAP, 0))]
    units += [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 7
    harness.program(1, 0, 0, units)
    harness.drain()
    assert harness.nand.counts["map"] == 1 and harness.nand.counts["pad"] == 7

    harness.read(1, 0, 0, 0, 1, [BufferSlot(POOL_META, 0)] + [BufferSlot(0, 0)] * 3)
    items = harness.drain()
    assert items[0][0] == "min" and items[0][1] == 0
    assert items[0][2] == map_page(entries)
    assert items[1][0] == "fcomp" and items[1][1].oobs[0] == Oob(OOB_MAP, 0)
    assert harness.nand.counts["map_reads"] == 1


def test_map_page_pointing_at_wrong_unit_fails():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()
    entries = [0] * 1024
    entries[5] = l2p_entry(L2P_MAPPED, 1)
    harness.slots.meta_frame(9, map_page(entries))
    harness.erase(1, 0)
    harness.drain()
    units = [(BufferSlot(POOL_META, 36), Oob(OOB_MAP, 0))]
    units += [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 7
    with pytest.raises(NandViolation, match="LBA 5 maps to"):
        harness.program(1, 0, 0, units)


def program_map_page(harness, mslot, segment, entries, sb, page=0):
    """Stream a map page into a writeback slot and program it on die 1 as unit 2 of plane 0."""
    harness.nand.metadata_frame(mslot, map_page(entries))
    units = [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 8
    units[2] = (BufferSlot(POOL_META, mslot * 4), Oob(OOB_MAP, segment))
    harness.program(1, sb, page, units)
    harness.drain()


def test_stale_map_page_programs_but_is_never_read():
    harness = Harness()
    for die, sb in ((0, 0), (1, 1)):
        harness.erase(die, sb)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()

    # The page points LBA 1 into superblock 0, which is erased before the page is programmed
    entries = [0] * 1024
    entries[1] = l2p_entry(L2P_MAPPED, PPA.pack(sb=0, page=0, die=0, plane=0, unit=1))
    harness.erase(0, 0)
    harness.drain()
    program_map_page(harness, 8, 0, entries, sb=1)
    assert harness.nand.counts["map"] == 1

    # Reading it back, from flash or from its slot, is a fault
    with pytest.raises(NandViolation, match="LBA 1 maps to"):
        harness.read(1, 1, 0, 0, 0b0100, [BufferSlot(0, 0)] * 2 + [BufferSlot(POOL_META, 0),
                                                                  BufferSlot(0, 0)])
        harness.drain()
    with pytest.raises(NandViolation, match="names no data unit"):
        slot_read(harness, 1, 8)


def test_map_page_naming_a_unit_never_programmed_fails():
    harness = Harness()
    harness.erase(1, 1)
    harness.drain()
    entries = [0] * 1024
    entries[7] = l2p_entry(L2P_MAPPED, PPA.pack(sb=2, page=0, die=0, plane=0, unit=3))
    with pytest.raises(NandViolation, match="never programmed with that LBA"):
        program_map_page(harness, 8, 0, entries, sb=1)


def test_map_read_of_a_superseded_page_fails():
    harness = Harness()
    harness.erase(1, 1)
    harness.drain()
    program_map_page(harness, 8, 3, [0] * 1024, sb=1, page=0)
    program_map_page(harness, 9, 3, [0] * 1024, sb=1, page=1)
    harness.read(1, 1, 1, 0, 0b0100, [BufferSlot(0, 0)] * 2 + [BufferSlot(POOL_META, 0),
                                                              BufferSlot(0, 0)])
    harness.drain()
    with pytest.raises(NandViolation, match="newest programmed page"):
        harness.read(1, 1, 0, 0, 0b0100, [BufferSlot(0, 0)] * 2 + [BufferSlot(POOL_META, 4),
                                                                  BufferSlot(0, 0)])
        harness.drain()


def test_program_failure_injection():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.nand.fail_next_program(die=0)
    program = harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    assert completions(harness.drain()) == [(program, FCK_TAKEN, 1, 0), (program, FCK_DONE, 1, 1)]
    assert not harness.nand.is_durable(data_signature(0, 1000))
    assert harness.nand.counts["program_fails"] == 1



def test_stall_holds_only_the_chosen_programs():
    harness = Harness()
    harness.erase(0, 0)
    harness.erase(1, 0)
    harness.drain()
    harness.nand.stall_program_when = lambda op: op.die == 0
    held = harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    other = harness.program(1, 0, 0, harness.host_units(1, 0, 8, first_slot=8))
    assert completions(harness.drain()) == [(other, FCK_TAKEN, 1, 0), (other, FCK_DONE, 1, 0)]
    harness.nand.stall_program_when = None
    harness.nand.tick(harness.cycle)
    assert completions(harness.drain()) == [(held, FCK_TAKEN, 1, 0), (held, FCK_DONE, 1, 0)]

def test_timing_schedules_taken_and_done():
    scale = 0.001
    harness = Harness(Timing(scale))
    harness.erase(0, 0)
    erase_cycles = round(ERASE_CYCLES * scale)
    harness.nand.tick(erase_cycles - 1)
    assert harness.nand.peek() is None
    harness.nand.tick(erase_cycles)
    harness.drain()
    harness.cycle = erase_cycles
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    taken = erase_cycles + 2 * round(TRANSFER_CYCLES_PER_PLANE * scale)
    harness.nand.tick(taken - 1)
    assert harness.nand.peek() is None
    harness.nand.tick(taken)
    assert harness.drain()[0][1].kind == FCK_TAKEN
    harness.nand.tick(taken + round(PROGRAM_CYCLES * scale))
    assert harness.drain()[0][1].kind == FCK_DONE


def fill_superblock(harness, sb, summary):
    geometry = TEST_GEOMETRY
    for die in range(2):
        harness.erase(die, sb)
    harness.drain()
    harness.slots.meta_frame(16, map_page(summary))
    for page in range(32):
        for die in range(2):
            base = geometry.offset(page, die, 0, 0)
            units = harness.host_units(die, page, base, first_slot=base)
            if page == 31 and die == 1:
                units[7] = (BufferSlot(POOL_META, 16 * 4), Oob(OOB_SUMMARY, sb << 10))
            harness.program(die, sb, page, units)
            harness.drain()


def good_summary(sb):
    words = [summary_word(0, offset) for offset in range(511)]
    return words + [0] + [summary_word(2)] * 511 + [summary_header(sb, 0)]


def test_summary_matches_units():
    harness = Harness()
    fill_superblock(harness, 4, good_summary(4))
    assert harness.nand.check_summaries() == 1
    assert harness.nand.counts["summary"] == 1
    assert harness.nand.counts["host"] == 511


def test_summary_with_wrong_lba_fails():
    harness = Harness()
    summary = good_summary(4)
    summary[17] = summary_word(0, 9999)
    fill_superblock(harness, 4, summary)
    with pytest.raises(NandViolation, match="word 17"):
        harness.nand.check_summaries()


def test_summary_at_wrong_offset_fails():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.slots.meta_frame(16, map_page(good_summary(0)))
    units = harness.host_units(0, 0, 0)
    units[0] = (BufferSlot(POOL_META, 64), Oob(OOB_SUMMARY, 0))
    with pytest.raises(NandViolation, match="OOB kind 2 at offset 0"):
        harness.program(0, 0, 0, units)


def test_die_time_split_by_kind():
    scale = 0.001
    harness = Harness(Timing(scale))
    harness.erase(0, 0)
    erase = round(ERASE_CYCLES * scale)
    harness.nand.tick(erase)
    harness.drain()
    harness.cycle = erase
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    program = 2 * round(TRANSFER_CYCLES_PER_PLANE * scale) + round(PROGRAM_CYCLES * scale)
    harness.nand.tick(erase + program // 2)
    partial = harness.nand.die_time()
    assert partial["erase"] == erase and 0 < partial["program"] < program
    harness.nand.tick(erase + program)
    harness.drain()
    harness.cycle = erase + program
    harness.read(0, 0, 0, 0, 1, [BufferSlot(POOL_HOST, 9)] * 4)
    harness.nand.tick(erase + program + 100)
    harness.drain()
    time = harness.nand.die_time()
    assert time == {"program": program, "read": round(READ_SINGLE_CYCLES * scale),
                    "erase": erase}
    assert harness.nand.counts["host_reads"] == 1


def test_program_after_a_reported_failure_fails():
    harness = Harness()
    harness.erase(0, 5)
    harness.erase(1, 5)
    harness.drain()
    harness.nand.fail_program_when(lambda op: op.die == 1)
    harness.program(0, 5, 0, harness.host_units(0, 0, 0))
    harness.program(1, 5, 0, harness.host_units(1, 0, 8))
    items = completions(harness.drain())
    assert items[-1][3] == 1
    assert harness.nand.retired_sbs() == {5}

    # Reads of the programmed die group are allowed, and the die groups the block had
    # queued may still leave however late, but not one more
    harness.cycle = 10
    harness.read(0, 5, 0, 0, 1, [BufferSlot(POOL_HOST, 9)] * 4)
    harness.drain()
    limit = harness.nand.late_group_limit()
    assert limit == harness.nand.geometry.dies + LATE_GROUPS_BEYOND_DIES
    for page in range(1, limit + 1):
        harness.cycle = 10 + 100_000 * page
        harness.program(0, 5, page, harness.host_units(0, page, 8 + 8 * page))
        harness.drain()
    assert len(harness.nand.late_programs) == limit
    with pytest.raises(NandViolation, match="after its failed program"):
        harness.program(0, 5, limit + 1, harness.host_units(0, limit + 1, 16 + 8 * limit))


def test_erase_of_a_retired_superblock_fails():
    harness = Harness()
    left = harness.nand.fail_erase_when(lambda op: op.beats[0].sb == 7)
    harness.erase(0, 7)
    assert completions(harness.drain())[0][3] == 1
    assert left == [0] and harness.nand.counts["erase_fails"] == 1
    harness.cycle = 10

    # The other die may still be erased once, a second attempt on the failed die is wrong
    harness.erase(1, 7)
    harness.drain()
    with pytest.raises(NandViolation, match="retired by a failed erase"):
        harness.erase(0, 7)


def test_program_failure_rule_with_count():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.nand.fail_program_when(lambda op: op.beats[0].page >= 1, count=2)
    results = []
    for page in range(3):
        number = harness.program(0, 0, page, harness.host_units(0, page, 8 * page))
        results.append([item for item in completions(harness.drain()) if item[1] == FCK_DONE])
        harness.nand.failed_program_sbs.clear()
    assert [result[0][3] for result in results] == [0, 1, 1]
    assert harness.nand.counts["program_fails"] == 2
    assert number


def test_reads_are_counted_by_destination():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()
    harness.read(0, 0, 0, 0, 1, [BufferSlot(POOL_HOST, 1)] * 4)
    harness.read(0, 0, 0, 1, 3, [BufferSlot(1, 0), BufferSlot(1, 1)] + [BufferSlot(1, 2)] * 2)
    harness.drain()
    counts = harness.nand.counts
    assert (counts["host_reads"], counts["gc_reads"], counts["map_reads"],
            counts["summary_reads"]) == (1, 1, 0, 0)
    assert ((0, 0, 0, 0, 0), data_signature(0, 1000)) in harness.nand.host_read_records


def test_summary_read_is_not_a_map_read():
    harness = Harness()
    fill_superblock(harness, 4, good_summary(4))
    harness.read(1, 4, 31, 1, 8, [BufferSlot(0, 0)] * 3 + [BufferSlot(POOL_META, 20 * 4)])
    items = harness.drain()
    assert items[0][0] == "min" and items[0][1] == 20 and len(items[0][2]) == 256
    assert harness.nand.counts["summary_reads"] == 1
    assert harness.nand.counts["map_reads"] == 0


def test_read_failure_rule_fails_one_unit_of_one_read():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()
    left = harness.nand.fail_read_when(
        lambda op, beat, unit: beat.slots[unit].pool == POOL_GC and unit == 2)
    gc_slots = [BufferSlot(POOL_GC, unit) for unit in range(4)]

    # A host read is left alone, the first GC read fails unit 2 only, the next reads it
    fails = []
    for slots in ([BufferSlot(POOL_HOST, unit) for unit in range(4)], gc_slots, gc_slots):
        harness.read(0, 0, 0, 0, 0xF, slots)
        fails.extend(beat[3] for beat in completions(harness.drain()))
    assert fails == [0, 0b0100, 0]
    assert left == [0]
    assert harness.nand.counts["read_fails"] == 1
    assert harness.slots.get(BufferSlot(POOL_GC, 2)) == data_signature(2, 1002)


def test_unreadable_unit_of_a_walk_by_oob_is_recorded():
    harness = Harness()
    fill_superblock(harness, 4, good_summary(4))
    gc_slots = [BufferSlot(POOL_GC, unit) for unit in range(4)]

    # A unit that fails while the group is walked by its summary is not recorded
    harness.nand.fail_read_when(lambda op, beat, unit: beat.slots[unit].pool == POOL_GC)
    harness.read(0, 4, 0, 0, 0x1, gc_slots)
    harness.drain()
    assert harness.nand.unreadable_in_walks == {}

    # Once the summary read fails, a unit that the walk cannot read is recorded
    harness.nand.fail_read_when(lambda op, beat, unit: beat.slots[unit].pool == POOL_META)
    harness.read(1, 4, 31, 1, 8, [BufferSlot(0, 0)] * 3 + [BufferSlot(POOL_META, 20 * 4)])
    items = harness.drain()
    assert [item[0] for item in items] == ["fcomp"] and items[0][1].fail == 8
    assert harness.nand.oob_walk_groups == {(4, 0)}
    harness.nand.fail_read_when(lambda op, beat, unit: beat.slots[unit].pool == POOL_GC and
                                unit == 1)
    harness.read(0, 4, 0, 1, 0xF, gc_slots)
    harness.drain()
    records = harness.nand.unreadable_in_walks[4]
    assert [record.oob for record in records] == [Oob(OOB_DATA, 5)]
    assert harness.nand.counts["read_fails"] == 2

    # The erase that makes the superblock free again forgets the walk
    harness.erase(0, 4)
    harness.drain()
    assert harness.nand.unreadable_in_walks == {} and harness.nand.oob_walk_groups == set()


def test_relocated_units_are_recorded():
    harness = Harness()
    harness.erase(0, 0)
    harness.drain()
    units = harness.host_units(0, 0, 0)
    slot = BufferSlot(1, 3)
    harness.slots.put(slot, data_signature(2, 1002))
    units[2] = (slot, Oob(OOB_DATA, 2))
    harness.program(0, 0, 0, units)
    harness.drain()
    assert harness.nand.counts["gc"] == 1 and harness.nand.counts["host"] == 7
    assert harness.nand.relocations == [(data_signature(2, 1002), (0, 0, 0, 0, 2), 0)]


def test_read_of_a_failed_page_fails_its_units_and_is_recorded():
    harness = Harness()
    harness.erase(0, 2)
    harness.drain()
    harness.nand.fail_next_program()
    harness.program(0, 2, 0, harness.host_units(0, 0, 0))
    harness.drain()
    harness.read(0, 2, 0, 1, 0b0011, [BufferSlot(1, 0), BufferSlot(1, 1)] + [BufferSlot(1, 2)] * 2)
    beat = [item for item in harness.drain() if item[0] == "fcomp"][0][1]
    assert beat.fail == 0b0011
    assert len(harness.nand.failed_page_reads) == 1
    assert harness.nand.counts["read_fails"] == 2


def test_allowed_read_of_a_failed_page_is_recorded_apart():
    harness = Harness()
    harness.erase(0, 2)
    harness.drain()
    harness.nand.fail_next_program()
    harness.program(0, 2, 0, harness.host_units(0, 0, 0))
    harness.drain()
    harness.nand.failed_read_allowed = lambda beat: beat.plane == 1
    harness.read(0, 2, 0, 1, 0xF, [BufferSlot(1, 0)] * 4)
    harness.read(0, 2, 0, 0, 0x1, [BufferSlot(1, 1)] * 4)
    harness.drain()
    assert [beat.plane for _, beat in harness.nand.allowed_failed_reads] == [1]
    assert len(harness.nand.failed_page_reads) == 1
    assert harness.nand.counts["read_fails"] == 5


def slot_read(harness, dest, source):
    number = harness.new_id()
    slots = [BufferSlot(POOL_META, dest * 4), BufferSlot(POOL_META, source * 4)]
    harness.issue([Descriptor(FOP_SLOT_READ, number, 1, 0, 0, 0, 0, 0, 0,
                              slots + [BufferSlot(0, 0)] * 2, [Oob(0, 0)] * 4)])
    return number


def test_slot_read_answers_from_the_buffer_without_a_die():
    harness = Harness(Timing(0.001))
    entries = [l2p_entry(L2P_BUFFERED, index % WB_ENTRIES) for index in range(1024)]
    harness.nand.metadata_frame(10, map_page(entries))
    harness.erase(0, 0)
    harness.erase(0, 1)
    number = slot_read(harness, 3, 10)

    # The answer comes ahead of the busy die's erases
    items = []
    while harness.nand.peek() is not None and len(items) < 2:
        items.append(harness.nand.delivered(harness.cycle))
    assert items[0][0] == "min" and items[0][1] == 3 and items[0][2] == map_page(entries)
    assert items[1][0] == "fcomp"
    assert (items[1][1].id, items[1][1].kind, items[1][1].last, items[1][1].fail) == \
        (number, FCK_READ, 1, 0)
    assert harness.slots.meta[3][0] == harness.slots.meta[10][0]
    assert harness.nand.counts["slot_reads"] == 1
    assert harness.nand.counts["map_reads"] == 0
    assert all(busy == 0 for busy in harness.nand.die_time().values())


@pytest.mark.parametrize("mode, beats, fail", [("fail", 256, 0xF), ("missing", 255, 0)])
def test_slot_read_fault_injection(mode, beats, fail):
    harness = Harness()
    entries = [l2p_entry(L2P_BUFFERED, index % WB_ENTRIES) for index in range(1024)]
    harness.nand.metadata_frame(10, map_page(entries))
    left = harness.nand.fault_slot_read_when(lambda op: True, mode)
    slot_read(harness, 3, 10)
    items = harness.drain()
    assert items[0][0] == "min" and len(items[0][2]) == beats
    assert completions(items)[0][3] == fail
    assert harness.slots.meta[3][0] is None
    assert left == [0] and len(harness.nand.failed_slot_reads) == 1

    # The rule is spent, so the next slot read is clean
    slot_read(harness, 4, 10)
    items = harness.drain()
    assert len(items[0][2]) == 256 and completions(items)[0][3] == 0


def test_map_read_cycles_fix_map_page_reads_only():
    harness = Harness(Timing(map_read_cycles=500))
    harness.erase(0, 0)
    harness.drain()
    harness.program(0, 0, 0, harness.host_units(0, 0, 0))
    harness.drain()
    harness.read(0, 0, 0, 0, 1, [BufferSlot(POOL_HOST, 1)] * 4)
    assert completions(harness.drain())[0][1] == FCK_READ
    entries = [0] * 1024
    harness.slots.meta_frame(8, map_page(entries))
    harness.erase(1, 0)
    harness.drain()
    units = [(BufferSlot(POOL_META, 32), Oob(OOB_MAP, 0))]
    units += [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 7
    harness.program(1, 0, 0, units)
    harness.drain()
    harness.read(1, 0, 0, 0, 1, [BufferSlot(POOL_META, 0)] + [BufferSlot(0, 0)] * 3)
    harness.nand.tick(499)
    assert harness.nand.peek() is None
    harness.nand.tick(500)
    assert harness.drain()[0][0] == "min"


def test_slot_read_of_an_empty_slot_fails():
    harness = Harness()
    with pytest.raises(NandViolation, match="holds no page"):
        slot_read(harness, 0, 12)


def test_slot_read_of_a_page_streamed_before_reset_fails():
    harness = Harness()
    harness.nand.metadata_frame(9, map_page([0] * 1024))
    harness.nand.reset()
    with pytest.raises(NandViolation, match="before the last reset"):
        slot_read(harness, 0, 9)


@pytest.mark.parametrize("dest, source", [(8, 9), (0, 3), (0, 16)])
def test_slot_read_between_slots_of_the_wrong_use_fails(dest, source):
    harness = Harness()
    harness.nand.metadata_frame(source, map_page([0] * 1024))
    with pytest.raises(NandViolation, match="not a map page slot"):
        slot_read(harness, dest, source)


def test_slot_read_with_an_address_fails():
    harness = Harness()
    harness.nand.metadata_frame(9, map_page([0] * 1024))
    slots = [BufferSlot(POOL_META, 0), BufferSlot(POOL_META, 36)] + [BufferSlot(0, 0)] * 2
    with pytest.raises(NandViolation, match="SLOT_READ with an address"):
        harness.issue([Descriptor(FOP_SLOT_READ, 7, 1, 1, 0, 0, 0, 0, 0, slots,
                                  [Oob(0, 0)] * 4)])


def test_slot_page_done_follows_the_program_of_the_current_frame():
    harness = Harness()
    harness.erase(1, 0)
    harness.drain()
    harness.nand.metadata_frame(8, map_page([0] * 1024))
    units = [(BufferSlot(POOL_META, 32), Oob(OOB_MAP, 2))]
    units += [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 7
    harness.program(1, 0, 0, units)
    assert harness.nand.slot_page_done(8) is None
    harness.drain()
    assert harness.nand.slot_page_done(8) is not None

    # A slot read after the done still finds the page, and a new frame starts afresh
    slot_read(harness, 1, 8)
    assert harness.drain()[0][1] == 1
    harness.nand.metadata_frame(8, map_page([0] * 1024))
    assert harness.nand.slot_page_done(8) is None


def test_map_page_counts_follow_the_newest_program_of_each_segment():
    harness = Harness()
    harness.erase(1, 0)
    harness.erase(1, 1)
    harness.drain()
    pads = [(BufferSlot(POOL_META, 19 * 4), Oob(OOB_PAD, 0))] * 7
    for page, sb in ((0, 0), (1, 0), (0, 1)):
        harness.nand.metadata_frame(8, map_page([0] * 1024))
        harness.program(1, sb, page, [(BufferSlot(POOL_META, 32), Oob(OOB_MAP, 5))] + pads)
        harness.drain()
    harness.nand.metadata_frame(9, map_page([0] * 1024))
    harness.program(1, 0, 2, [(BufferSlot(POOL_META, 36), Oob(OOB_MAP, 6))] + pads)
    harness.drain()
    counts = harness.nand.map_page_counts()
    assert counts[0] == 1 and counts[1] == 1 and sum(counts) == 2

    # A failed program moves nothing
    harness.nand.fail_next_program(die=1)
    harness.nand.metadata_frame(9, map_page([0] * 1024))
    harness.program(1, 1, 1, [(BufferSlot(POOL_META, 36), Oob(OOB_MAP, 6))] + pads)
    harness.drain()
    assert harness.nand.map_page_counts()[:2] == [1, 1]


def test_erase_factor_scales_erases_only():
    timing = Timing(0.01, erase_factor=32 / 1152)
    assert timing.erase_cycles() == round(ERASE_CYCLES * 0.01 * 32 / 1152) == 1500
    assert timing.cycles(PROGRAM_CYCLES) == 6840
    harness = Harness(timing)
    harness.erase(0, 0)
    harness.cycle = 1499
    harness.nand.tick(harness.cycle)
    assert harness.nand.peek() is None
    harness.cycle = 1500
    harness.nand.tick(harness.cycle)
    assert completions(harness.drain())[0][1] == FCK_DONE
