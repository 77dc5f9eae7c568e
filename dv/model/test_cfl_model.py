"""Transaction model unit tests."""

import pytest

from model.cfl_model import (COUNTERS, REG_GC_LOW, REG_GC_RESERVE, REG_GC_START, REG_GC_STOP,
                             RELEASE_CLEAR, RELEASE_ERASE, RELEASE_RETIRE, FtlModel,
                             ModelError, is_read_only, open_streams, read_only_retirements,
                             read_write_registers)
from model.encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_ILLEGAL,
                             HOP_READ, HOP_UNMAP, HOP_WRITE, ST_INVALID, ST_MEDIA_ERROR, ST_OK,
                             ST_READ_ONLY, ST_ROTATE_KEY,
                             TEST_GEOMETRY, Geometry, HostCommand)
from model.slots import ZERO, data_signature


def write(model, tag, lba, length, cycle):
    ids = model.next_write_ids(length)
    signatures = [data_signature(lba + index, ids[index]) for index in range(length)]
    return model.accept(HostCommand(HOP_WRITE, tag, lba, length), cycle, signatures)


def test_counter_list_matches_the_register_table():
    assert len(COUNTERS) == 29
    assert COUNTERS[0] == "HOST_WRITE_UNITS"
    assert COUNTERS[22] == "STALE_DROPS"
    assert COUNTERS[28] == "INVALID_COMMANDS"


@pytest.mark.parametrize("op, lba, length", [
    (HOP_ILLEGAL, 0, 1),
    (HOP_READ, 0, 0),
    (HOP_WRITE, 0, 257),
    (HOP_UNMAP, 24575, 2),
    (HOP_READ, 24576, 1),
    (HOP_WRITE, 24320, 257),
    (HOP_HMREAD, 0, 2),
    (HOP_HMREAD, 0, 0),
    (HOP_HMREAD, 24576, 1),
    (HOP_EXPORT, 24576, 1),
    (HOP_DEACTIVATE, 1 << 26, 1),
])
def test_invalid_commands(op, lba, length):
    model = FtlModel()
    expectation = model.accept(HostCommand(op, 4, lba, length), 1, None)
    assert expectation.status == ST_INVALID
    assert model.counters["INVALID_COMMANDS"] == 1
    assert model.tag_busy(4)
    model.respond(4, 2)
    assert not model.tag_busy(4)


@pytest.mark.parametrize("op, lba, length", [
    (HOP_READ, 24320, 256), (HOP_READ, 24575, 1), (HOP_UNMAP, 0, 256), (HOP_FLUSH, 0, 0),
    (HOP_FLUSH, 1 << 26, 500), (HOP_HMREAD, 24575, 1), (HOP_EXPORT, 24575, 0),
])
def test_legal_edges(op, lba, length):
    model = FtlModel()
    assert model.legal(HostCommand(op, 0, lba, length))


def test_reads_follow_acceptance_order():
    model = FtlModel()
    before = model.accept(HostCommand(HOP_READ, 0, 10, 2), 1, None)
    first = write(model, 1, 10, 1, 2)
    after = model.accept(HostCommand(HOP_READ, 2, 9, 3), 3, None)
    model.accept(HostCommand(HOP_UNMAP, 3, 10, 1), 4, None)
    unmapped = model.accept(HostCommand(HOP_READ, 4, 10, 1), 5, None)
    assert before.reads == [ZERO, ZERO]
    assert after.reads == [ZERO, first.writes[0], ZERO]
    assert unmapped.reads == [ZERO]
    assert model.counters["HOST_READ_UNITS"] == 6
    assert model.counters["HOST_WRITE_UNITS"] == 1


def test_overwrite_keeps_latest():
    model = FtlModel()
    write(model, 0, 5, 4, 1)
    second = write(model, 1, 6, 1, 2)
    read = model.accept(HostCommand(HOP_READ, 2, 5, 4), 3, None)
    assert read.reads[1] == second.writes[0]
    assert read.reads[0][2] != second.writes[0][2]


def test_busy_tag_is_dropped():
    model = FtlModel()
    write(model, 7, 0, 1, 1)
    dropped = model.accept(HostCommand(HOP_READ, 7, 0, 1), 2, None)
    assert dropped.dropped
    assert model.counters["BUSY_TAG_DROPS"] == 1
    assert model.counters["HOST_READ_UNITS"] == 0


def test_flush_covers_writes_acknowledged_before_it():
    model = FtlModel()
    early = write(model, 0, 0, 2, 1)
    model.respond(0, 5)
    late = write(model, 1, 8, 1, 6)
    flush = model.accept(HostCommand(HOP_FLUSH, 2, 0, 0), 7, None)
    model.respond(1, 7)
    assert sorted(flush.durable) == sorted(early.writes)
    model.flushed(flush.durable)
    again = model.accept(HostCommand(HOP_FLUSH, 3, 0, 0), 8, None)
    assert again.durable == late.writes


def test_flush_same_cycle_ack_is_not_covered():
    model = FtlModel()
    write(model, 0, 0, 1, 1)
    model.respond(0, 5)
    flush = model.accept(HostCommand(HOP_FLUSH, 1, 0, 0), 5, None)
    assert flush.durable == []


def test_no_key_means_fallback_and_rotate_key():
    model = FtlModel()
    hmread = model.accept(HostCommand(HOP_HMREAD, 0, 3, 1), 1, None)
    assert hmread.status == ST_OK and hmread.reads == [ZERO]
    assert model.counters["FALLBACK_TAG"] == 1
    export = model.accept(HostCommand(HOP_EXPORT, 1, 3, 1), 2, None)
    assert export.status == ST_ROTATE_KEY


def test_reset_formats():
    model = FtlModel()
    write(model, 0, 0, 1, 1)
    model.reset()
    assert model.expected_read(0) == ZERO
    assert not model.tag_busy(0)
    assert all(value == 0 for value in model.counters.values())


def test_signature_must_name_its_lba():
    model = FtlModel()
    with pytest.raises(ModelError):
        model.accept(HostCommand(HOP_WRITE, 0, 3, 1), 1, [data_signature(4, 1)])


def test_lost_lbas_fail_until_rewritten():
    model = FtlModel()
    write(model, 0, 1024, 4, 1)
    model.mark_lost(range(1024, 2048))
    read = model.accept(HostCommand(HOP_READ, 1, 1022, 4), 2, None)
    assert read.status == ST_MEDIA_ERROR and read.reads[:2] == [ZERO, ZERO]
    assert read.reads[2:] == [None, None]
    write(model, 2, 1024, 1, 3)
    model.accept(HostCommand(HOP_UNMAP, 3, 1025, 1), 4, None)
    again = model.accept(HostCommand(HOP_READ, 4, 1024, 3), 5, None)
    assert again.status == ST_MEDIA_ERROR
    assert again.reads[1] == ZERO and again.reads[2] is None


def test_read_only_transition_accepts_either_outcome():
    model = FtlModel()
    first = write(model, 0, 7, 1, 1)
    model.respond(0, 2)
    model.transition = True
    late = write(model, 1, 7, 1, 3)
    assert late.alternatives == (ST_READ_ONLY,)
    read = model.accept(HostCommand(HOP_READ, 2, 7, 1), 4, None)
    assert read.reads[0] == frozenset({first.writes[0], late.writes[0]})
    model.respond(1, 5, ST_READ_ONLY)
    assert model.expected_read(7) == first.writes[0]
    assert model.successor(first.writes[0]) is None


def test_successor_gives_acceptance_and_response_cycles():
    model = FtlModel()
    first = write(model, 0, 3, 1, 10)
    model.respond(0, 12)
    write(model, 1, 3, 1, 20)
    assert model.successor(first.writes[0]) == (20, None)
    model.respond(1, 25)
    assert model.successor(first.writes[0]) == (20, 25)


def test_two_refused_writes_restore_the_last_accepted_data():
    model = FtlModel()
    first = write(model, 0, 9, 1, 1)
    model.respond(0, 2)
    model.transition = True
    write(model, 1, 9, 1, 3)
    write(model, 2, 9, 1, 4)
    model.respond(1, 5, ST_READ_ONLY)
    read = model.accept(HostCommand(HOP_READ, 3, 9, 1), 6, None)
    assert first.writes[0] in read.reads[0]
    model.respond(2, 7, ST_READ_ONLY)
    assert model.expected_read(9) == first.writes[0]
    assert 9 not in model.uncertain
    assert model.counters["HOST_WRITE_UNITS"] == 1


def test_register_reset_values_follow_map_page_units():
    test = read_write_registers(1)
    assert [test[address][0] for address in (REG_GC_RESERVE, REG_GC_LOW, REG_GC_START,
                                             REG_GC_STOP)] == [3, 5, 6, 8]
    full = read_write_registers(4)
    assert [full[address][0] for address in (REG_GC_RESERVE, REG_GC_LOW, REG_GC_START,
                                             REG_GC_STOP)] == [6, 11, 12, 14]


def test_read_only_counts_four_open_streams():
    # 56 x 511 is below 24,576 + 24 + (3 + 4 + 1) x 511, and 57 x 511 is not
    assert open_streams(TEST_GEOMETRY) == 4
    assert not is_read_only(TEST_GEOMETRY, 57, 3)
    assert is_read_only(TEST_GEOMETRY, 56, 3)
    assert read_only_retirements(TEST_GEOMETRY, 3) == 8


def test_read_only_without_the_cold_stream():
    geometry = Geometry(cold_stream_en=0)
    assert open_streams(geometry) == 3
    assert not is_read_only(geometry, 56, 3)
    assert is_read_only(geometry, 55, 3)
    assert read_only_retirements(geometry, 3) == 9


def lose_segment_zero(model):
    model.mark_lost(range(1024), superblocks={lba: 0 for lba in range(10)} | {10: 3})


@pytest.mark.parametrize("cleared", [False, True])
def test_leftover_count_is_cleared_after_any_map_loss(cleared):
    model = FtlModel()
    lose_segment_zero(model)
    assert model.map_loss
    if cleared:
        model.clear_map_loss()
        assert not model.map_loss
    assert model.release(5) == RELEASE_ERASE
    assert model.release(0) == RELEASE_CLEAR
    assert model.counters["MAP_LOSS_CLEARED"] == 1

    # A superblock is cleared once, so its next release after reuse is a plain erase
    assert model.release(0) == RELEASE_ERASE
    assert model.release(3) == RELEASE_CLEAR
    assert model.counters["MAP_LOSS_CLEARED"] == 2


def test_release_rows_in_order():
    model = FtlModel()
    lose_segment_zero(model)
    assert model.release(0, marked=True) == RELEASE_RETIRE
    assert model.release(3, unreadable=1) == RELEASE_RETIRE
    assert model.release(7, unreadable=0) == RELEASE_ERASE
    assert model.counters["MAP_LOSS_CLEARED"] == 0


def test_leftover_count_without_map_loss_is_a_design_error():
    model = FtlModel()
    model.leftover[4] = 2
    with pytest.raises(ModelError):
        model.release(4)


def test_reset_forgets_map_loss():
    model = FtlModel()
    lose_segment_zero(model)
    model.reset()
    assert not model.map_loss and not model.map_read_failed and not model.leftover
