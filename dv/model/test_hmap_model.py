"""Host-held map model unit tests."""

import hashlib
import hmac as std_hmac

import pytest

from model.cfl_model import FtlModel
from model.encodings import (HMENTRY, HOP_DEACTIVATE, HOP_EXPORT, HOP_HMREAD, HOP_UNMAP,
                             HOP_WRITE, L2P_BUFFERED, L2P_MAPPED, L2P_UNMAPPED, ST_NO_SLOT, ST_OK,
                             ST_ROTATE_KEY, Geometry, HostCommand, l2p_entry)
from model.hmap_model import (DIRTY, DISABLED, GENERATION_LAST, OOB, PASS, SLOTS, SUBREGION, TAG,
                              TYPE, HostMapModel, HostMapState, entry_mac, key_words, sign)
from model.slots import data_signature

KEY = bytes(range(32))
OTHER_KEY = bytes(range(100, 132))
NONCE = 0x01020304


def reference_mac(key, nonce, lba, epoch, generation, l2p):
    message = nonce.to_bytes(4, "big") + lba.to_bytes(4, "big") + epoch.to_bytes(2, "big") + \
        generation.to_bytes(2, "big") + l2p.to_bytes(4, "big")
    return std_hmac.new(key, message, hashlib.sha256).digest()[:8]


def loaded_state():
    state = HostMapState()
    state.rotate(KEY, NONCE)
    return state


def write(model, tag, lba, length, cycle):
    ids = model.next_write_ids(length)
    signatures = [data_signature(lba + index, ids[index]) for index in range(length)]
    return model.accept(HostCommand(HOP_WRITE, tag, lba, length), cycle, signatures)


def test_mac_matches_the_standard_library():
    for lba, epoch, generation, l2p in [(0, 1, 1, 0), (24575, 7, 65535, 0x4000_1234),
                                        ((1 << 27) - 1, 0xFFFF, 2, 0xFFFF_FFFF)]:
        expected = reference_mac(KEY, NONCE, lba, epoch, generation, l2p)
        assert entry_mac(KEY, NONCE, lba, epoch, generation, l2p) == int.from_bytes(expected, "big")


def test_entry_layout_puts_mac_byte_zero_on_top():
    word = sign(KEY, NONCE, 5, 3, 9, 0x4000_0007)
    mac = reference_mac(KEY, NONCE, 5, 3, 9, 0x4000_0007)
    assert word >> 120 == mac[0]
    assert (word >> 64) & 0xFF == mac[7]
    assert HMENTRY.unpack(word)["epoch"] == 3
    assert HMENTRY.unpack(word)["generation"] == 9
    assert word & 0xFFFF_FFFF == 0x4000_0007


def test_key_words_are_big_endian():
    words = key_words(KEY)
    assert words[0] == 0x00010203
    assert words[7] == 0x1C1D1E1F


def test_first_load_makes_epoch_one_and_generation_one():
    state = HostMapState()
    assert not state.loaded and state.epoch == 0
    assert state.export(0) == (ST_ROTATE_KEY, None, None)
    state.rotate(KEY, NONCE)
    assert state.epoch == 1 and state.next_generation == 1
    assert state.export(1) == (ST_OK, 0, 1)
    assert state.export(1) == (ST_OK, 0, 2)
    assert state.export(0) == (ST_OK, 1, 3)
    state.deactivate(1)
    assert state.export(5) == (ST_OK, 0, 4)
    state.rotate(OTHER_KEY, NONCE + 1)
    assert state.epoch == 2 and state.next_generation == 1
    assert all(slot is None for slot in state.slots)


def test_no_slot_with_every_slot_busy():
    state = loaded_state()
    for subregion in range(SLOTS):
        assert state.export(subregion)[0] == ST_OK
    assert state.export(SLOTS) == (ST_NO_SLOT, None, None)
    assert state.next_generation == SLOTS + 1
    assert state.export(3) == (ST_OK, 3, SLOTS + 1)


def test_generation_exhausts_after_last_value():
    state = loaded_state()
    state.next_generation = GENERATION_LAST - 1
    assert state.export(0)[2] == GENERATION_LAST - 1
    assert not state.exhausted
    assert state.export(1)[2] == GENERATION_LAST
    assert state.exhausted
    assert state.export(2) == (ST_ROTATE_KEY, None, None)
    state.rotate(KEY, NONCE + 2)
    assert not state.exhausted and state.export(2) == (ST_OK, 0, 1)


def test_checks_in_order():
    state = loaded_state()
    state.export(0)
    mapped = l2p_entry(L2P_MAPPED, 0x1234)
    good = sign(KEY, NONCE, 10, 1, 1, mapped)
    assert state.check(10, good) == {(PASS, 0x1234)}

    # Tag: another LBA, a flipped bit, another key, an old epoch
    assert state.check(11, good) == {TAG}
    assert state.check(10, good ^ (1 << 100)) == {TAG}
    assert state.check(10, sign(OTHER_KEY, NONCE, 10, 1, 1, mapped)) == {TAG}
    assert state.check(10, sign(KEY, NONCE, 10, 2, 1, mapped)) == {TAG}
    assert HostMapState().check(10, good) == {TAG}

    # Type ahead of subregion: an unmapped entry of an inactive subregion
    assert state.check(5000, sign(KEY, NONCE, 5000, 1, 1, l2p_entry(L2P_UNMAPPED))) == {TYPE}
    assert state.check(10, sign(KEY, NONCE, 10, 1, 1, l2p_entry(L2P_BUFFERED, 3))) == {TYPE}

    # Subregion: inactive or another generation
    assert state.check(5000, sign(KEY, NONCE, 5000, 1, 1, mapped)) == {SUBREGION}
    assert state.check(10, sign(KEY, NONCE, 10, 1, 2, mapped)) == {SUBREGION}

    # Dirty: set by a write, cleared by a new export
    state.dirty(10, "write", False)
    assert state.check(10, good) == {DIRTY}
    state.settle("write")
    assert state.check(10, good) == {DIRTY}
    state.export(0)
    assert state.check(10, sign(KEY, NONCE, 10, 1, 2, mapped)) == {(PASS, 0x1234)}


def test_gc_move_may_or_may_not_be_seen_until_settled():
    state = loaded_state()
    state.export(0)
    good = sign(KEY, NONCE, 10, 1, 1, l2p_entry(L2P_MAPPED, 8))
    state.dirty(10, "gc", False)
    assert state.check(10, good) == {DIRTY, (PASS, 8)}
    state.settle("gc")
    assert state.check(10, good) == {DIRTY}


def test_write_racing_an_export_leaves_the_bit_open():
    model = HostMapModel()
    model.rotate(1, KEY, NONCE)
    model.end(1)
    model.export(2, 0)
    model.end(2)
    model.dirty(10, "first", False)
    status, _, generation, _ = model.export(3, 0)
    assert (status, generation) == (ST_OK, 2)
    model.dirty(11, "second", False)
    entry = sign(KEY, NONCE, 10, 1, 2, l2p_entry(L2P_MAPPED, 4))
    assert model.check(10, entry) == {SUBREGION, DIRTY, (PASS, 4)}
    model.settle("first", 10)
    model.settle("second", 11)
    model.end(3)
    assert model.check(10, entry) == {DIRTY, (PASS, 4)}
    assert model.check(11, sign(KEY, NONCE, 11, 1, 2, l2p_entry(L2P_MAPPED, 5))) == \
        {DIRTY, (PASS, 5)}


def test_rotation_states():
    model = HostMapModel()
    model.rotate(1, KEY, NONCE)
    model.end(1)
    model.export(2, 0)
    model.end(2)
    old = sign(KEY, NONCE, 3, 1, 1, l2p_entry(L2P_MAPPED, 9))
    model.rotate(3, OTHER_KEY, NONCE + 1)
    assert model.check(3, old) == {TAG, (PASS, 9)}
    assert model.check(3, old, accepted_in_rotation=True) == {TAG}
    model.end(3)
    assert model.check(3, old) == {TAG}
    assert model.current.epoch == 2 and model.current.next_generation == 1


def settle_write(model, name, lba, cycle):
    model.dirty(lba, name, False)
    model.settle(name, cycle)


def test_one_hint_per_crossing():
    model = HostMapModel(threshold=2)
    model.rotate(1, KEY, NONCE)
    model.end(1)
    model.export(2, 1)
    model.end(2)
    settle_write(model, "a", 4096, 10)
    settle_write(model, "b", 4097, 11)
    assert model.response_hint(0, 0, 12) is None
    settle_write(model, "c", 4097, 13)
    assert model.response_hint(0, 0, 14) is None
    settle_write(model, "d", 4098, 20)

    # The response offered before the crossing was answered may go without
    assert model.response_hint(0, 0, 20) is None
    assert "pending" in model.response_hint(0, 0, 21)
    assert model.response_hint(1, 1, 21) is None
    assert model.response_hint(0, 0, 22) is None
    settle_write(model, "e", 4099, 23)
    assert model.response_hint(0, 0, 24) is None
    assert "no dirty count" in model.response_hint(1, 1, 25)


def test_hints_leave_lowest_slot_first_and_drop_on_clear():
    model = HostMapModel(threshold=0)
    model.rotate(1, KEY, NONCE)
    model.end(1)
    model.export(2, 4)
    model.export(3, 2)
    model.end(3)
    settle_write(model, "a", 2 * 4096, 10)
    settle_write(model, "b", 4 * 4096, 10)
    assert "ahead of" in model.response_hint(1, 2, 11)
    assert model.response_hint(1, 4, 11) is None
    assert model.response_hint(1, 2, 12) is None

    # A pending hint may leave until the export that clears its slot ends
    model.export(4, 4)
    settle_write(model, "c", 2 * 4096 + 1, 13)
    model.dirty(4 * 4096 + 5, "d", False)
    model.export(5, 4)
    assert model.response_hint(1, 4, 14) is None
    model.end(4)
    model.end(5)
    assert model.response_hint(0, 0, 15) is None
    assert model.undelivered() == []


def deactivate_behind_export(threshold):
    model = HostMapModel(threshold=threshold)
    model.rotate(1, KEY, NONCE)
    model.end(1)
    model.export(2, 1)
    model.end(2)
    model.export(3, 0)
    model.deactivate(4, 1)
    return model


def test_hint_may_leave_while_a_deactivate_of_its_slot_waits():
    model = deactivate_behind_export(threshold=2)
    for cycle, lba in enumerate((4096, 4097, 4098), start=10):
        settle_write(model, f"w{cycle}", lba, cycle)

    # The slot still counts sets until the deactivate ends, so one hint may leave
    assert model.response_hint(1, 1, 20) is None
    assert "no dirty count" in model.response_hint(1, 1, 21)
    model.end(3)
    model.end(4)
    assert model.undelivered() == []


def test_hint_is_refused_below_the_threshold_and_after_the_deactivate():
    model = deactivate_behind_export(threshold=2)
    settle_write(model, "a", 4096, 10)
    settle_write(model, "b", 4097, 11)
    assert "no dirty count" in model.response_hint(1, 1, 12)

    # Crossing while waiting opens a hint, and the deactivate's end closes it again
    settle_write(model, "c", 4098, 13)
    model.end(3)
    model.end(4)
    assert "no dirty count" in model.response_hint(1, 1, 14)
    settle_write(model, "d", 4099, 15)
    assert "no dirty count" in model.response_hint(1, 1, 16)

    # Subregion 0, whose export is the command in front, raised nothing
    assert "no dirty count" in model.response_hint(1, 0, 17)


def ftl_with_key(geometry=None):
    model = FtlModel(geometry) if geometry else FtlModel()
    number = model.rotate(KEY, NONCE)
    model.rotation_done(number)
    return model


def test_model_hmread_after_export():
    model = ftl_with_key()
    model.oob_check = lambda ppa, lba: ppa == 77
    write(model, 0, 100, 1, 1)
    model.respond(0, 2)
    export = model.accept(HostCommand(HOP_EXPORT, 1, 100, 0), 3, None)
    assert export.status == ST_OK
    assert export.export["generation"] == 1 and export.export["epoch"] == 1
    model.respond(1, 9000)
    fresh = sign(KEY, NONCE, 100, 1, 1, l2p_entry(L2P_MAPPED, 77))
    elsewhere = sign(KEY, NONCE, 100, 1, 1, l2p_entry(L2P_MAPPED, 78))
    for tag, entry, outcome in [(2, fresh, PASS), (3, elsewhere, OOB), (4, fresh ^ 1, TAG)]:
        command = model.accept(HostCommand(HOP_HMREAD, tag, 100, 1, entry=entry), 9001, None)
        assert command.hm_read.outcomes == {outcome}
        assert command.reads == [data_signature(100, 1)]
        model.respond(tag, 9002)
    write(model, 5, 100, 1, 9003)
    model.respond(5, 9004)
    command = model.accept(HostCommand(HOP_HMREAD, 6, 100, 1, entry=fresh), 9005, None)
    assert command.hm_read.outcomes == {DIRTY}
    model.respond(6, 9006)
    model.accept(HostCommand(HOP_DEACTIVATE, 7, 0, 0), 9007, None)
    model.respond(7, 9008)
    command = model.accept(HostCommand(HOP_UNMAP, 8, 200, 1), 9009, None)
    model.respond(8, 9010)
    bounds = model.fallback_bounds()
    assert bounds["FALLBACK_OOB"] == (1, 1) and bounds["FALLBACK_DIRTY"] == (1, 1)
    assert model.counters["FALLBACK_TAG"] == 1


def test_rotation_ends_an_export_in_flight():
    model = ftl_with_key()
    export = model.accept(HostCommand(HOP_EXPORT, 1, 0, 0), 3, None)
    number = model.rotate(OTHER_KEY, NONCE + 1)
    assert export.alternatives == (ST_ROTATE_KEY,)
    model.respond(1, 10, ST_ROTATE_KEY)
    model.rotation_done(number)
    again = model.accept(HostCommand(HOP_EXPORT, 2, 0, 0), 11, None)
    assert again.export["generation"] == 1 and again.export["epoch"] == 2


def test_without_host_map():
    model = FtlModel(Geometry(host_map_en=0))
    command = model.accept(HostCommand(HOP_HMREAD, 0, 5, 1, entry=123), 1, None)
    assert command.hm_read.outcomes == {DISABLED}
    assert model.counters["FALLBACK_DISABLED"] == 1
    assert model.accept(HostCommand(HOP_EXPORT, 1, 5, 0), 1, None).status != ST_OK


@pytest.mark.parametrize("seen, feasible", [
    ({"TAG": 1, "DIRTY": 1}, True),
    ({"TAG": 2}, True),
    ({"DIRTY": 2}, False),
    ({"TAG": 1, "DIRTY": 2}, False),
    ({}, False),
    ({"TAG": 1}, True),
])
def test_fallback_feasibility(seen, feasible):
    model = ftl_with_key()
    model.hm_reads = []
    for outcomes in ({TAG}, {DIRTY, PASS}, {TAG, PASS}):
        read = type("Read", (), {})()
        read.outcomes = outcomes
        model.hm_reads.append(read)
    counts = {f"FALLBACK_{reason}": 0 for reason in (TAG, TYPE, SUBREGION, DIRTY, OOB, DISABLED)}
    counts.update({f"FALLBACK_{reason}": value for reason, value in seen.items()})
    assert model.fallbacks_feasible(counts) == feasible


def test_write_in_flight_when_an_inactive_subregion_is_exported():
    model = ftl_with_key()
    model.oob_check = lambda ppa, lba: True
    write(model, 0, 4096 + 5, 2, 1)
    export = model.accept(HostCommand(HOP_EXPORT, 1, 4096, 0), 2, None)
    model.respond(0, 3)
    model.respond(1, 9000)
    entry = sign(KEY, NONCE, 4096 + 5, 1, export.export["generation"], l2p_entry(L2P_MAPPED, 4))
    command = model.accept(HostCommand(HOP_HMREAD, 2, 4096 + 5, 1, entry=entry), 9001, None)
    assert command.hm_read.outcomes == {DIRTY, PASS}
    entry = sign(KEY, NONCE, 4096 + 7, 1, export.export["generation"], l2p_entry(L2P_MAPPED, 4))
    command = model.accept(HostCommand(HOP_HMREAD, 3, 4096 + 7, 1, entry=entry), 9001, None)
    assert command.hm_read.outcomes == {PASS}
