"""Checks of the map model itself, run with pytest."""

import pytest

from map_model import CAS, GCHK, LOOKUP, LOSE, SNAP, UNMAP, WRITE, XRD, LruModel, MapMismatch, \
    MapModel
from map_ports import LOST, UNMAPPED, buffered, make_ppa, mapped
from model.encodings import TEST_GEOMETRY

PPA_A = make_ppa(3, 1, 0, 1, 2)
PPA_B = make_ppa(41, 0, 1, 0, 0)


def model():
    return MapModel(TEST_GEOMETRY)


def run(map_model, kind, port, lba, taken, seen, result=None, **args):
    op = map_model.begin(kind, port, lba, taken, **args)
    map_model.finish(op, seen, result)
    return op


def test_lookup_of_formatted_entry():
    map_model = model()
    run(map_model, LOOKUP, "ureq", 5, 1, 4, UNMAPPED)
    map_model.settle()
    assert map_model.value(5) == UNMAPPED


def test_lookup_with_wrong_value_fails():
    map_model = model()
    run(map_model, LOOKUP, "ureq", 5, 1, 4, buffered(3))
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_lookup_after_write_sees_it():
    map_model = model()
    run(map_model, WRITE, "ureq", 9, 1, 5, wbi=7)
    map_model.settle()
    run(map_model, LOOKUP, "ureq", 9, 6, 9, UNMAPPED)
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_port_order_binds_overlapping_requests():
    map_model = model()
    run(map_model, WRITE, "ureq", 9, 1, 20, wbi=7)
    run(map_model, LOOKUP, "ureq", 9, 2, 8, UNMAPPED)
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_overlapping_cas_and_write_in_either_order():
    for ok, final in ((1, buffered(8)), (0, buffered(8))):
        map_model = model()
        run(map_model, WRITE, "ureq", 9, 1, 3, wbi=7)
        map_model.settle()
        run(map_model, CAS, "acas", 9, 10, 14, ok, expect=buffered(7), new=mapped(PPA_A))
        run(map_model, WRITE, "ureq", 9, 11, 16, wbi=8)
        map_model.settle()
        assert map_model.value(9) == final


def test_cas_that_overtook_nothing_must_succeed():
    map_model = model()
    run(map_model, WRITE, "ureq", 9, 1, 3, wbi=7)
    run(map_model, CAS, "acas", 9, 5, 8, 0, expect=buffered(7), new=mapped(PPA_A))
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_cas_compares_whole_entry():
    map_model = model()
    run(map_model, CAS, "gcas", 9, 1, 3, 1, expect=UNMAPPED, new=mapped(PPA_A))
    run(map_model, CAS, "gcas", 9, 4, 6, 1, expect=mapped(PPA_A) | 1 << 28, new=LOST)
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_gc_check_needs_exact_mapped_entry():
    map_model = model()
    run(map_model, CAS, "gcas", 9, 1, 3, 1, expect=UNMAPPED, new=mapped(PPA_A))
    run(map_model, GCHK, "gchk", 9, 4, 6, 1, ppa=PPA_A)
    run(map_model, GCHK, "gchk", 9, 5, 7, 0, ppa=PPA_B)
    map_model.settle()
    run(map_model, GCHK, "gchk", 9, 8, 9, 1, ppa=PPA_B)
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_snapshot_must_hold_completed_writes():
    map_model = model()
    run(map_model, WRITE, "ureq", 9, 1, 3, wbi=7)
    snap = map_model.begin(SNAP, None, 9, 10)
    snap.resp = 10
    map_model.finish(snap, 40, UNMAPPED)
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_loss_then_reads_see_lost():
    map_model = model()
    run(map_model, WRITE, "ureq", 9, 1, 3, wbi=7)
    run(map_model, LOSE, None, 9, 10, 20)
    run(map_model, XRD, "xrd", 9, 25, 27, buffered(7))
    with pytest.raises(MapMismatch):
        map_model.settle()


def test_unmap_then_lookup():
    map_model = model()
    run(map_model, CAS, "gcas", 9, 1, 3, 1, expect=UNMAPPED, new=mapped(PPA_A))
    run(map_model, UNMAP, "ureq", 9, 4, 8)
    run(map_model, LOOKUP, "ureq", 9, 9, 12, UNMAPPED)
    map_model.settle()
    assert map_model.value(9) == UNMAPPED


def test_valid_counts():
    map_model = model()
    run(map_model, CAS, "gcas", 9, 1, 3, 1, expect=UNMAPPED, new=mapped(PPA_A))
    map_model.settle()
    map_model.vdelta({"dec_valid": 0, "dec_sb": 0, "inc_valid": 1, "inc_sb": 3, "amount": 1})
    assert map_model.check_counts() == 1
    map_model.vdelta({"dec_valid": 0, "dec_sb": 0, "inc_valid": 1, "inc_sb": 4, "amount": 1})
    with pytest.raises(MapMismatch):
        map_model.check_counts()
    with pytest.raises(MapMismatch):
        map_model.vdelta({"dec_valid": 1, "dec_sb": 5, "inc_valid": 0, "inc_sb": 0,
                          "amount": 1})


def test_directory_counts_map_pages():
    map_model = model()
    map_model.writeback_done(2, PPA_B, [UNMAPPED] * 1024, 10)
    map_model.vdelta({"map_page": 1, "dec_valid": 0, "dec_sb": 0, "inc_valid": 1, "inc_sb": 41,
                      "amount": 1})
    assert map_model.check_counts() == 1
    with pytest.raises(MapMismatch):
        map_model.vdelta({"map_page": 1, "dec_valid": 0, "dec_sb": 0, "inc_valid": 1,
                          "inc_sb": 41, "amount": 4})


def test_map_page_move_is_not_a_valid_count():
    map_model = model()
    map_model.writeback_done(2, PPA_B, [UNMAPPED] * 1024, 10)
    map_model.vdelta({"map_page": 0, "dec_valid": 0, "dec_sb": 0, "inc_valid": 1, "inc_sb": 41,
                      "amount": 1})
    with pytest.raises(MapMismatch):
        map_model.check_counts()


def test_lru_victims():
    lru = LruModel(slots=2)
    assert lru.access(1, True) == (False, None, False)
    assert lru.access(2, False) == (False, None, False)
    assert lru.access(1, False) == (True, None, False)
    assert lru.access(3, False) == (False, 2, False)
    assert lru.access(4, False) == (False, 1, True)


def test_ordered_outputs_resolve_overlap():
    map_model = model()
    cas = map_model.begin(CAS, "gcas", 9, 1, expect=UNMAPPED, new=mapped(PPA_A))
    unmap = map_model.begin(UNMAP, "ureq", 9, 2)
    cas.keys["dirty queue"] = 5
    unmap.keys["dirty queue"] = 7
    map_model.finish(cas, 5, 1)
    map_model.finish(unmap, 7)
    map_model.settle()
    assert map_model.value(9) == UNMAPPED


def test_overlap_without_order_stays_open():
    map_model = model()
    run(map_model, CAS, "gcas", 9, 1, 5, 1, expect=UNMAPPED, new=mapped(PPA_A))
    run(map_model, UNMAP, "ureq", 9, 2, 7)
    map_model.settle()
    assert map_model.value(9) is None
    with pytest.raises(MapMismatch):
        map_model.expected_counts()
