"""External buffer slots."""

from .encodings import (BEATS_PER_UNIT, GC_SLOTS, HOST_SLOTS, META_SLOTS, POOL_GC, POOL_HOST,
                        POOL_META, UNITS_PER_PAGE)

ZERO = ("Z",)
PAD = ("P",)


def data_signature(lba, write_id):
    """Content of a host unit written as write number write_id of the run."""
    return ("D", lba, write_id)


def garbage(number):
    return ("X", number)


def describe(content):
    if content is None:
        return "nothing"
    kind = content[0]
    if kind == "D":
        return f"data(lba={content[1]}, write={content[2]})"
    if kind == "Z":
        return "zeros"
    if kind == "X":
        return f"garbage#{content[1]}"
    if kind == "B":
        return f"metadata({len(content[1])} beats)"
    if kind == "P":
        return "pad"
    return repr(content)


class SlotError(AssertionError):
    pass


class SlotStore:
    """Contents of the host, GC and metadata slots as the flash side sees them."""

    def __init__(self):
        self.garbage_count = 0
        self.host = [self.new_garbage() for _ in range(HOST_SLOTS)]
        self.gc = [self.new_garbage() for _ in range(GC_SLOTS)]
        self.meta = [[None] * UNITS_PER_PAGE for _ in range(META_SLOTS)]
        self.meta_frames = [0] * META_SLOTS

    def new_garbage(self):
        self.garbage_count += 1
        return garbage(self.garbage_count)

    def _pool(self, slot):
        if slot.pool == POOL_HOST:
            if slot.index >= HOST_SLOTS:
                raise SlotError(f"host slot {slot.index} out of range")
            return self.host, slot.index
        if slot.pool == POOL_GC:
            if slot.index >= GC_SLOTS:
                raise SlotError(f"GC slot {slot.index} out of range")
            return self.gc, slot.index
        raise SlotError(f"slot pool {slot.pool} is not a unit pool")

    def get(self, slot):
        if slot.pool == POOL_META:
            mslot, unit = divmod(slot.index, UNITS_PER_PAGE)
            if mslot >= META_SLOTS:
                raise SlotError(f"metadata slot {mslot} out of range")
            return self.meta[mslot][unit]
        pool, index = self._pool(slot)
        return pool[index]

    def put(self, slot, content):
        if slot.pool == POOL_META:
            mslot, unit = divmod(slot.index, UNITS_PER_PAGE)
            if mslot >= META_SLOTS:
                raise SlotError(f"metadata slot {mslot} out of range")
            self.meta[mslot][unit] = content
            return
        pool, index = self._pool(slot)
        pool[index] = content

    def meta_frame(self, mslot, beats):
        """Store a map page or summary that arrived on the metadata out stream."""
        if mslot >= META_SLOTS:
            raise SlotError(f"metadata out frame for slot {mslot}")
        if not beats or len(beats) % BEATS_PER_UNIT or len(beats) > BEATS_PER_UNIT * UNITS_PER_PAGE:
            raise SlotError(f"metadata out frame of {len(beats)} beats for slot {mslot}")
        units = len(beats) // BEATS_PER_UNIT
        for unit in range(UNITS_PER_PAGE):
            if unit < units:
                chunk = tuple(beats[unit * BEATS_PER_UNIT:(unit + 1) * BEATS_PER_UNIT])
                self.meta[mslot][unit] = ("B", chunk)
            else:
                self.meta[mslot][unit] = None
        self.meta_frames[mslot] += 1


class HostSlotAllocator:
    """Hands out runs of host slots, index modulo 4,096, for the testbench's commands."""

    def __init__(self, size=HOST_SLOTS):
        self.size = size
        self.owner = [None] * size
        self.pins = [0] * size
        self.next = 0
        self.free_count = size

    def is_free(self, index):
        return self.owner[index] is None and self.pins[index] == 0

    def allocate(self, length, owner):
        """Return a base index with length free slots after it, or None."""
        if length > self.free_count:
            return None
        start = self.next
        scanned = 0
        while scanned < self.size:
            run = 0
            while run < length and self.is_free((start + run) % self.size):
                run += 1
            if run == length:
                for offset in range(length):
                    self.owner[(start + offset) % self.size] = owner
                self.free_count -= length
                self.next = (start + length) % self.size
                return start
            skip = run + 1
            start = (start + skip) % self.size
            scanned += skip
        return None

    def release(self, index, owner=None):
        if self.owner[index] is None:
            raise SlotError(f"host slot {index} released twice")
        if owner is not None and self.owner[index] != owner:
            raise SlotError(f"host slot {index} released by {owner}, held by {self.owner[index]}")
        self.owner[index] = None
        self.free_count += 1

    def pin(self, index):
        self.pins[index] += 1

    def unpin(self, index):
        if self.pins[index] <= 0:
            raise SlotError(f"host slot {index} unpinned twice")
        self.pins[index] -= 1

    def release_all(self):
        for index in range(self.size):
            if self.owner[index] is not None:
                self.owner[index] = None
                self.free_count += 1
