"""Encoding unit tests."""

import random

from model.encodings import (BSLOT, FCOMP, FDESC, HCMD, HMENTRY, HRSP, L2P, OOB, PPA, BufferSlot,
                             Completion, Descriptor, Geometry, HostCommand, HostResponse, Oob,
                             TEST_GEOMETRY, beats_to_bytes, bytes_to_beats, pack_array,
                             summary_header)


def test_round_trip_every_layout():
    rng = random.Random(1)
    for layout in (PPA, L2P, OOB, BSLOT, FDESC, FCOMP, HCMD, HRSP, HMENTRY):
        for _ in range(200):
            word = rng.getrandbits(layout.width)
            assert layout.pack(**layout.unpack(word)) == word, layout.name


def test_field_positions_follow_the_bit_tables():
    assert FDESC.pack(op=3) == 3 << 243
    assert FDESC.pack(id=0xFF) == 0xFF << 235
    assert FDESC.pack(last=1) == 1 << 234
    assert FDESC.pack(die=7) == 7 << 231
    assert FDESC.pack(plane=3) == 3 << 229
    assert FDESC.pack(sb=0x3FF) == 0x3FF << 219
    assert FDESC.pack(page=0x7FF) == 0x7FF << 208
    assert FDESC.pack(unit_mask=0xF) == 0xF << 204
    assert FDESC.pack(seq=1) == 1 << 172
    assert FDESC.pack(slot=1) == 1 << 116
    assert FCOMP.pack(id=1) == 1 << 157
    assert FCOMP.pack(kind=1) == 1 << 155
    assert FCOMP.pack(last=1) == 1 << 154
    assert FCOMP.pack(plane=1) == 1 << 152
    assert FCOMP.pack(fail=1) == 1 << 148
    assert FCOMP.pack(seq=1) == 1 << 116
    assert HCMD.pack(op=7) == 7 << 181
    assert HCMD.pack(tag=1) == 1 << 176
    assert HCMD.pack(lba=1) == 1 << 149
    assert HCMD.pack(len=256) == 256 << 140
    assert HCMD.pack(slot=1) == 1 << 128
    assert HRSP.pack(tag=31) == 31 << 20
    assert HRSP.pack(status=0xF) == 0xF << 16
    assert HRSP.pack(hint_valid=1) == 1 << 15
    assert L2P.pack(kind=3) == 3 << 30
    assert OOB.pack(kind=3) == 3 << 27
    assert BSLOT.pack(pool=2) == 2 << 12
    assert PPA.pack(sb=1) == 1 << 18
    assert PPA.pack(page=1) == 1 << 7
    assert PPA.pack(die=1) == 1 << 4
    assert PPA.pack(plane=1) == 1 << 2
    assert HMENTRY.pack(mac=1) == 1 << 64
    assert HMENTRY.pack(epoch=1) == 1 << 48
    assert HMENTRY.pack(generation=1) == 1 << 32


def test_arrays_put_unit_three_on_top():
    assert pack_array([1, 0, 0, 0], 14) == 1
    assert pack_array([0, 0, 0, 1], 14) == 1 << 42
    beat = Descriptor(op=1, id=2, last=1, die=1, plane=0, sb=5, page=6, unit_mask=0xF, seq=7,
                      slots=[BufferSlot(0, 10 + unit) for unit in range(4)],
                      oobs=[Oob(0, 100 + unit) for unit in range(4)])
    word = beat.pack()
    assert (word >> (116 + 42)) & 0x3FFF == 13
    assert (word >> 87) & ((1 << 29) - 1) == 103
    assert Descriptor.unpack(word) == beat


def test_records_round_trip():
    completion = Completion(id=9, kind=1, last=1, plane=1, fail=2, seq=77,
                            oobs=[Oob(1, 5), Oob(0, 6), Oob(2, 7), Oob(3, 0)])
    assert Completion.unpack(completion.pack()) == completion
    command = HostCommand(op=1, tag=31, lba=24575, len=256, slot=4095, entry=(1 << 128) - 1)
    assert HostCommand.unpack(command.pack()) == command
    response = HostResponse(tag=3, status=6, hint_valid=1, hint_subregion=5)
    assert HostResponse.unpack(response.pack()) == response


def test_geometry_offsets():
    geometry = TEST_GEOMETRY
    assert geometry.units_per_sb == 512
    assert geometry.data_units_per_sb == 511
    assert geometry.units_per_die_group == 8
    assert geometry.offset(0, 1, 0, 0) == 8
    assert geometry.offset(1, 0, 0, 0) == 16
    assert geometry.offset(31, 1, 1, 3) == 511
    for offset in range(geometry.units_per_sb):
        assert geometry.offset(*geometry.location(offset)) == offset
    assert [offset for offset in range(512) if geometry.is_summary_offset(offset)] == [511]
    full = Geometry(dies=8, planes=4, pages=1152, superblocks=1024, user_lbas=1 << 27,
                    seg_entries=4096, segments=32768, map_page_units=4)
    assert full.units_per_sb == 147_456
    assert full.data_units_per_sb == 147_456 - 144
    assert geometry.geometry_register() == 2 | (2 << 4) | (1 << 8) | (1 << 9) | (64 << 16)


def test_beats_and_summary_header():
    beats = [random.Random(2).getrandbits(128) for _ in range(5)]
    assert bytes_to_beats(beats_to_bytes(beats)) == beats
    assert summary_header(3, 0) == (2 << 30) | (3 << 10)
