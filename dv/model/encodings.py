"""Curitiba-FTL packed encodings."""

from dataclasses import dataclass, field

# Enumerations
L2P_UNMAPPED, L2P_MAPPED, L2P_BUFFERED, L2P_LOST = range(4)
OOB_DATA, OOB_MAP, OOB_SUMMARY, OOB_PAD = range(4)
POOL_HOST, POOL_GC, POOL_META = range(3)
FOP_READ, FOP_PROGRAM, FOP_ERASE, FOP_ZERO, FOP_SLOT_READ = range(5)
FCK_READ, FCK_TAKEN, FCK_DONE = range(3)
HOP_READ, HOP_WRITE, HOP_UNMAP, HOP_FLUSH, HOP_HMREAD, HOP_EXPORT, HOP_DEACTIVATE, HOP_ILLEGAL = range(8)
(ST_OK, ST_INVALID, ST_MEDIA_ERROR, ST_INTEGRITY, ST_READ_ONLY, ST_NO_SLOT, ST_ROTATE_KEY,
 ST_UNSUPPORTED) = range(8)

OP_NAMES = ["READ", "WRITE", "UNMAP", "FLUSH", "HMREAD", "EXPORT", "DEACTIVATE", "ILLEGAL"]
STATUS_NAMES = ["OK", "INVALID", "MEDIA_ERROR", "INTEGRITY", "READ_ONLY", "NO_SLOT",
                "ROTATE_KEY", "UNSUPPORTED", "8", "9", "10", "11", "12", "13", "14", "15"]
FOP_NAMES = ["READ", "PROGRAM", "ERASE", "ZERO", "SLOT_READ"]
FCK_NAMES = ["READ", "TAKEN", "DONE", "3"]

UNITS_PER_PAGE = 4
TAGS = 32
MAX_LEN = 256
HOST_SLOTS = 4096
GC_SLOTS = 16
META_SLOTS = 32
WB_ENTRIES = 256
SUBREGION_LBAS = 4096
SUMMARY_GROUP_UNITS = 1024

# Metadata slot map
MSLOT_MSHR_BASE = 0
MSLOT_WBT_BASE = 8
MSLOT_SUMMARY_BASE = 16
MSLOT_PAD = 19
MSLOT_GC_SUMMARY_BASE = 20
MSLOT_MAP_SUMMARY = 22
SUMMARY_MSLOTS = (16, 17, 18, MSLOT_MAP_SUMMARY)

# Widths
PPA_W = 28
L2P_W = 32
OOB_W = 29
BSLOT_W = 14
FDESC_W = 246
FCOMP_W = 165
HCMD_W = 184
HRSP_W = 25
HMENTRY_W = 128
BEAT_W = 128
BEATS_PER_UNIT = 256


class Layout:
    """A packed struct, fields listed most significant first."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        position = sum(width for _, width in fields)
        self.width = position
        for name, width in fields:
            position -= width
            self.fields.append((name, position, width))

    def pack(self, **values):
        word = 0
        for name, low, width in self.fields:
            value = int(values.get(name, 0))
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
            word |= value << low
        return word

    def unpack(self, word):
        if word < 0 or word >> self.width:
            raise ValueError(f"{self.name} word {word:#x} wider than {self.width} bits")
        return {name: (word >> low) & ((1 << width) - 1) for name, low, width in self.fields}


PPA = Layout("ppa_t", [("sb", 10), ("page", 11), ("die", 3), ("plane", 2), ("unit", 2)])
L2P = Layout("l2p_t", [("kind", 2), ("reserved", 2), ("value", 28)])
OOB = Layout("oob_t", [("kind", 2), ("lba", 27)])
BSLOT = Layout("bslot_t", [("pool", 2), ("index", 12)])
FDESC = Layout("fdesc_t", [("op", 3), ("id", 8), ("last", 1), ("die", 3), ("plane", 2),
                           ("sb", 10), ("page", 11), ("unit_mask", 4), ("seq", 32),
                           ("slot", 4 * BSLOT_W), ("oob", 4 * OOB_W)])
FCOMP = Layout("fcomp_t", [("id", 8), ("kind", 2), ("last", 1), ("plane", 2), ("fail", 4),
                           ("seq", 32), ("oob", 4 * OOB_W)])
HCMD = Layout("hcmd_t", [("op", 3), ("tag", 5), ("lba", 27), ("len", 9), ("slot", 12),
                         ("entry", 128)])
HRSP = Layout("hrsp_t", [("tag", 5), ("status", 4), ("hint_valid", 1), ("hint_subregion", 15)])
HMENTRY = Layout("hmentry_t", [("mac", 64), ("epoch", 16), ("generation", 16), ("l2p", 32)])

for _layout, _width in ((PPA, PPA_W), (L2P, L2P_W), (OOB, OOB_W), (BSLOT, BSLOT_W),
                        (FDESC, FDESC_W), (FCOMP, FCOMP_W), (HCMD, HCMD_W), (HRSP, HRSP_W),
                        (HMENTRY, HMENTRY_W)):
    assert _layout.width == _width, _layout.name


def pack_array(items, width):
    """Pack four elements with element 3 in the top field."""
    word = 0
    for index, item in enumerate(items):
        if item >> width:
            raise ValueError(f"array element {item:#x} wider than {width} bits")
        word |= item << (index * width)
    return word


def unpack_array(word, width, count=UNITS_PER_PAGE):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


# Records used by the testbench

@dataclass(frozen=True)
class Ppa:
    sb: int
    page: int
    die: int
    plane: int
    unit: int

    def pack(self):
        return PPA.pack(sb=self.sb, page=self.page, die=self.die, plane=self.plane, unit=self.unit)

    @classmethod
    def unpack(cls, word):
        return cls(**PPA.unpack(word))


@dataclass(frozen=True)
class Oob:
    kind: int
    lba: int

    def pack(self):
        return OOB.pack(kind=self.kind, lba=self.lba)

    @classmethod
    def unpack(cls, word):
        return cls(**OOB.unpack(word))


@dataclass(frozen=True)
class BufferSlot:
    pool: int
    index: int

    def pack(self):
        return BSLOT.pack(pool=self.pool, index=self.index)

    @classmethod
    def unpack(cls, word):
        return cls(**BSLOT.unpack(word))


@dataclass
class Descriptor:
    op: int
    id: int
    last: int
    die: int
    plane: int
    sb: int
    page: int
    unit_mask: int
    seq: int
    slots: list
    oobs: list

    def pack(self):
        return FDESC.pack(op=self.op, id=self.id, last=self.last, die=self.die, plane=self.plane,
                          sb=self.sb, page=self.page, unit_mask=self.unit_mask, seq=self.seq,
                          slot=pack_array([slot.pack() for slot in self.slots], BSLOT_W),
                          oob=pack_array([oob.pack() for oob in self.oobs], OOB_W))

    @classmethod
    def unpack(cls, word):
        fields = FDESC.unpack(word)
        slots = [BufferSlot.unpack(item) for item in unpack_array(fields.pop("slot"), BSLOT_W)]
        oobs = [Oob.unpack(item) for item in unpack_array(fields.pop("oob"), OOB_W)]
        return cls(slots=slots, oobs=oobs, **fields)

    def __str__(self):
        units = ",".join(f"{slot.pool}:{slot.index}" for slot in self.slots)
        return (f"{FOP_NAMES[self.op]} id={self.id} last={self.last} die={self.die} "
                f"plane={self.plane} sb={self.sb} page={self.page} mask={self.unit_mask:#x} "
                f"seq={self.seq} slots={units}")


@dataclass
class Completion:
    id: int
    kind: int
    last: int
    plane: int = 0
    fail: int = 0
    seq: int = 0
    oobs: list = None
    writes: list = field(default=None, compare=False, repr=False)

    def pack(self):
        oobs = self.oobs or [Oob(0, 0)] * UNITS_PER_PAGE
        return FCOMP.pack(id=self.id, kind=self.kind, last=self.last, plane=self.plane,
                          fail=self.fail, seq=self.seq,
                          oob=pack_array([oob.pack() for oob in oobs], OOB_W))

    @classmethod
    def unpack(cls, word):
        fields = FCOMP.unpack(word)
        oobs = [Oob.unpack(item) for item in unpack_array(fields.pop("oob"), OOB_W)]
        return cls(oobs=oobs, **fields)


@dataclass
class HostCommand:
    op: int
    tag: int
    lba: int
    len: int
    slot: int = 0
    entry: int = 0

    def pack(self):
        return HCMD.pack(op=self.op, tag=self.tag, lba=self.lba, len=self.len, slot=self.slot,
                         entry=self.entry)

    @classmethod
    def unpack(cls, word):
        return cls(**HCMD.unpack(word))

    def __str__(self):
        return (f"{OP_NAMES[self.op]} tag={self.tag} lba={self.lba} len={self.len} "
                f"slot={self.slot}")


@dataclass
class HostResponse:
    tag: int
    status: int
    hint_valid: int = 0
    hint_subregion: int = 0

    def pack(self):
        return HRSP.pack(tag=self.tag, status=self.status, hint_valid=self.hint_valid,
                         hint_subregion=self.hint_subregion)

    @classmethod
    def unpack(cls, word):
        return cls(**HRSP.unpack(word))

    def __str__(self):
        return f"tag={self.tag} status={STATUS_NAMES[self.status]} hint={self.hint_valid}"


def l2p_entry(kind, value=0):
    return L2P.pack(kind=kind, value=value)


def summary_word(kind, lba=0):
    """Summary word for one unit: kind in 31:30, LBA or segment in 26:0."""
    return (kind << 30) | lba


def summary_header(sb, group):
    return (2 << 30) | (sb << 10) | group


def split_beat(beat):
    """Four 32-bit words of a 128-bit beat, word 0 in the low bits."""
    return [(beat >> (32 * index)) & 0xFFFFFFFF for index in range(4)]


def beats_to_bytes(beats):
    return b"".join(beat.to_bytes(BEAT_W // 8, "little") for beat in beats)


def bytes_to_beats(data):
    if len(data) % (BEAT_W // 8):
        raise ValueError(f"stream frame of {len(data)} bytes is not whole beats")
    step = BEAT_W // 8
    return [int.from_bytes(data[index:index + step], "little") for index in range(0, len(data), step)]


@dataclass(frozen=True)
class Geometry:
    dies: int = 2
    planes: int = 2
    pages: int = 32
    superblocks: int = 64
    user_lbas: int = 24576
    seg_entries: int = 1024
    segments: int = 24
    map_page_units: int = 1
    host_map_en: int = 1
    cold_stream_en: int = 1

    @property
    def units_per_sb(self):
        return self.pages * self.dies * self.planes * UNITS_PER_PAGE

    @property
    def units_per_die_group(self):
        return self.planes * UNITS_PER_PAGE

    def offset(self, page, die, plane, unit):
        return ((page * self.dies + die) * self.planes + plane) * UNITS_PER_PAGE + unit

    def location(self, offset):
        """(page, die, plane, unit) of a unit offset."""
        unit = offset % UNITS_PER_PAGE
        rest = offset // UNITS_PER_PAGE
        plane = rest % self.planes
        rest //= self.planes
        return rest // self.dies, rest % self.dies, plane, unit

    def is_summary_offset(self, offset):
        last = SUMMARY_GROUP_UNITS - 1
        return offset % SUMMARY_GROUP_UNITS == last or offset == self.units_per_sb - 1

    @property
    def data_units_per_sb(self):
        return sum(1 for offset in range(self.units_per_sb) if not self.is_summary_offset(offset))

    def geometry_register(self):
        return (self.dies | (self.planes << 4) | (self.host_map_en << 8)
                | (self.cold_stream_en << 9) | (int(self.map_page_units == 4) << 10)
                | (self.superblocks << 16))


TEST_GEOMETRY = Geometry()
