"""Packed payloads of the map unit's ports."""

from model.encodings import L2P, L2P_BUFFERED, L2P_LOST, L2P_MAPPED, L2P_UNMAPPED, PPA, Layout

LBA_W = 27
SEG_W = 15
SB_W = 10
WBI_W = 8
UID_W = 6
GC_PEND_W = 8
META_SLOT_W = 5
AMOUNT_W = 3

MREQ_LOOKUP, MREQ_WRITE, MREQ_UNMAP = range(3)
MREQ_NAMES = ["LOOKUP", "WRITE", "UNMAP"]

CACHE_SLOTS = 16
MSHRS = 8
WBT_ENTRIES = 8
WB_ENTRIES = 256
MSLOT_MSHR_BASE = 0
MSLOT_WBT_BASE = 8

MREQ = Layout("mreq_t", [("op", 2), ("uid", UID_W), ("lba", LBA_W), ("wbi", WBI_W)])
MRSP = Layout("mrsp_t", [("uid", UID_W), ("entry", 32), ("joined", 1), ("epoch", 1)])
CAS_REQ = Layout("cas_req_t", [("lba", LBA_W), ("expect_entry", 32), ("new_entry", 32),
                               ("id", WBI_W)])
CAS_RSP = Layout("cas_rsp_t", [("id", WBI_W), ("ok", 1)])
VDELTA = Layout("vdelta_t", [("map_page", 1), ("dec_valid", 1), ("dec_sb", SB_W), ("inc_valid", 1),
                             ("inc_sb", SB_W), ("amount", AMOUNT_W)])
WBK_BEAT = Layout("wbk_beat_t", [("data", 128), ("last", 1), ("forced", 1), ("segment", SEG_W),
                                 ("mslot", META_SLOT_W)])
WBK_PLACE = Layout("wbk_place_t", [("segment", SEG_W), ("ppa", 28)])
WBK_DONE = Layout("wbk_done_t", [("segment", SEG_W), ("ppa", 28), ("fail", 1)])
MRD_REQ = Layout("mrd_req_t", [("slot_read", 1), ("src_mslot", META_SLOT_W), ("ppa", 28),
                                ("mslot", META_SLOT_W)])
MRD_DONE = Layout("mrd_done_t", [("mslot", META_SLOT_W), ("fail", 1)])

for _layout, _width in ((MREQ, 43), (MRSP, 40), (CAS_REQ, 99), (CAS_RSP, 9), (VDELTA, 26),
                        (WBK_BEAT, 150), (WBK_PLACE, 43), (WBK_DONE, 44), (MRD_REQ, 39),
                        (MRD_DONE, 6)):
    assert _layout.width == _width, _layout.name

KIND_NAMES = ["UNMAPPED", "MAPPED", "BUFFERED", "LOST"]
UNMAPPED = 0
LOST = L2P.pack(kind=L2P_LOST)


def mapped(ppa):
    return L2P.pack(kind=L2P_MAPPED, value=ppa)


def buffered(wbi):
    return L2P.pack(kind=L2P_BUFFERED, value=wbi)


def entry_kind(entry):
    return entry >> 30


def entry_value(entry):
    return entry & ((1 << 28) - 1)


def ppa_sb(ppa):
    return ppa >> 18


def make_ppa(sb, page=0, die=0, plane=0, unit=0):
    return PPA.pack(sb=sb, page=page, die=die, plane=plane, unit=unit)


def show_entry(entry):
    if entry is None:
        return "-"
    kind = entry_kind(entry)
    extra = ""
    if entry & (3 << 28):
        extra = f" reserved={(entry >> 28) & 3}"
    if kind == L2P_MAPPED:
        fields = PPA.unpack(entry_value(entry))
        return (f"MAPPED(sb={fields['sb']} page={fields['page']} die={fields['die']} "
                f"plane={fields['plane']} unit={fields['unit']}){extra}")
    if kind == L2P_BUFFERED:
        return f"BUFFERED({entry_value(entry)}){extra}"
    if kind == L2P_UNMAPPED and entry_value(entry) == 0:
        return f"UNMAPPED{extra}"
    return f"{KIND_NAMES[kind]}(value={entry_value(entry):#x}){extra}"


def page_beats(entries):
    """Beats of one map page, entry 4k + j in bits 32j+31:32j of beat k."""
    beats = []
    for base in range(0, len(entries), 4):
        word = 0
        for index in range(4):
            word |= entries[base + index] << (32 * index)
        beats.append(word)
    return beats


def beat_entries(beat):
    return [(beat >> (32 * index)) & 0xFFFFFFFF for index in range(4)]


__all__ = [name for name in dir() if not name.startswith("_")] + ["L2P_UNMAPPED", "L2P_MAPPED",
                                                                   "L2P_BUFFERED", "L2P_LOST"]
