"""Curitiba-FTL transaction model."""

from dataclasses import dataclass, field

from .encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_READ, HOP_UNMAP,
                        HOP_WRITE, MAX_LEN, ST_INTEGRITY, ST_INVALID, ST_MEDIA_ERROR, ST_OK,
                        ST_READ_ONLY, ST_ROTATE_KEY, ST_UNSUPPORTED, SUBREGION_LBAS, TAGS,
                        TEST_GEOMETRY)
from .slots import ZERO

COUNTERS = [
    "HOST_WRITE_UNITS", "HOST_READ_UNITS", "PROG_HOST_UNITS", "PROG_GC_UNITS",
    "PROG_MAP_UNITS", "PROG_SUMMARY_UNITS", "PROG_PAD_UNITS", "ERASES", "FALLBACK_TAG",
    "FALLBACK_SUBREGION", "FALLBACK_DIRTY", "FALLBACK_OOB", "FALLBACK_TYPE",
    "FALLBACK_DISABLED", "GC_VICTIMS", "GC_RELOCATIONS", "GC_CAS_FAILS", "PROGRAM_FAILS",
    "ERASE_FAILS", "READ_FAILS", "RETIRED", "UNKNOWN_COMPLETIONS", "STALE_DROPS",
    "BUSY_TAG_DROPS", "INTEGRITY_ERRORS", "MAP_LOSS_CLEARED", "MAP_READS", "MAP_WRITEBACKS",
    "INVALID_COMMANDS",
]
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}

# Register map
REG_ID = 0x000
REG_GEOMETRY = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_POOL = 0x010
REG_GC_START = 0x014
REG_GC_STOP = 0x018
REG_GC_RESERVE = 0x01C
REG_WL_LIMIT = 0x020
REG_WL_INTERVAL = 0x024
REG_AGING_LIMIT = 0x028
REG_HINT_THRESHOLD = 0x02C
REG_EPOCH = 0x030
REG_GENERATION = 0x034
REG_GC_LOW = 0x038
REG_KEY0 = 0x040
REG_KEY_NONCE = 0x060
REG_COUNTERS = 0x100
ID_VALUE = 0x43464C31



def read_write_registers(map_page_units):
    """Return {address: (reset value, writable mask)} for one geometry."""
    reserve = 2 + map_page_units
    low = reserve + 1 + map_page_units
    return {
        REG_GC_START: (low + 1, 0x3FF),
        REG_GC_STOP: (low + 3, 0x3FF),
        REG_GC_RESERVE: (reserve, 0xF),
        REG_GC_LOW: (low, 0x3FF),
        REG_WL_LIMIT: (64, 0xFFFF),
        REG_WL_INTERVAL: (8, 0xFF),
        REG_AGING_LIMIT: (8, 0xFF),
        REG_HINT_THRESHOLD: (1024, 0x1FFF),
    }


def open_streams(geometry):
    """Streams with an open superblock each: host, GC, map and, if present, cold."""
    return 4 if geometry.cold_stream_en else 3


def is_read_only(geometry, usable, gc_reserve):
    """Whether the block is read-only with usable superblocks left."""
    data_units = geometry.data_units_per_sb
    needed = geometry.user_lbas + geometry.segments * geometry.map_page_units + \
        (gc_reserve + open_streams(geometry) + 1) * data_units
    return usable * data_units < needed


def read_only_retirements(geometry, gc_reserve):
    """Retired superblocks at which the block turns read-only."""
    retired = 0
    while not is_read_only(geometry, geometry.superblocks - retired, gc_reserve):
        retired += 1
    return retired


READ_ONLY_REGISTERS = [REG_ID, REG_GEOMETRY, REG_STATUS, REG_POOL, REG_EPOCH, REG_GENERATION]
WRITE_ONLY_REGISTERS = [REG_CTRL] + [REG_KEY0 + 4 * index for index in range(8)] + [REG_KEY_NONCE]


def counter_address(index):
    return REG_COUNTERS + 8 * index


@dataclass
class Expectation:
    """What the model predicts for one accepted command."""

    status: int
    reads: list = None
    writes: list = None
    dropped: bool = False
    durable: list = field(default_factory=list)
    alternatives: tuple = ()
    undo: dict = None
    records: list = field(default_factory=list)


class ModelError(AssertionError):
    pass


class FtlModel:
    """Per-LBA state and statuses of the block, applied in acceptance order."""

    def __init__(self, geometry=TEST_GEOMETRY):
        self.geometry = geometry
        self.write_id = 0
        self.reset()

    def reset(self):
        self.data = {}
        self.tags = {}
        self.read_only = False
        self.key_loaded = False
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.unflushed = {}
        self.faulty = {}
        self.lost = set()
        self.uncertain = {}
        self.uncertain_pending = {}
        self.history = {}
        self.transition = False

    # Legality at acceptance

    def legal(self, cmd):
        geometry = self.geometry
        if cmd.op in (HOP_READ, HOP_WRITE, HOP_UNMAP):
            return 1 <= cmd.len <= MAX_LEN and cmd.lba + cmd.len <= geometry.user_lbas
        if cmd.op == HOP_HMREAD:
            return cmd.len == 1 and cmd.lba < geometry.user_lbas
        if cmd.op in (HOP_EXPORT, HOP_DEACTIVATE):
            return cmd.lba < geometry.user_lbas
        return cmd.op == HOP_FLUSH

    def next_write_ids(self, count):
        first = self.write_id + 1
        self.write_id += count
        return list(range(first, first + count))

    def tag_busy(self, tag):
        return tag in self.tags

    def accept(self, cmd, cycle, signatures=None):
        """Apply one accepted command. Returns its Expectation."""
        if not 0 <= cmd.tag < TAGS:
            raise ModelError(f"tag {cmd.tag} out of range")
        if cmd.tag in self.tags:
            self.counters["BUSY_TAG_DROPS"] += 1
            return Expectation(status=None, dropped=True)
        expectation = self._apply(cmd, cycle, signatures)
        self.tags[cmd.tag] = (cmd, expectation)
        return expectation

    def _apply(self, cmd, cycle, signatures):
        geometry = self.geometry
        if not self.legal(cmd):
            self.counters["INVALID_COMMANDS"] += 1
            return Expectation(status=ST_INVALID)
        lbas = range(cmd.lba, cmd.lba + cmd.len)
        if cmd.op in (HOP_WRITE, HOP_UNMAP):
            if self.read_only:
                return Expectation(status=ST_READ_ONLY)
            if cmd.op == HOP_WRITE and (signatures is None or len(signatures) != cmd.len):
                raise ModelError(f"WRITE of {cmd.len} units needs one signature a unit")
            contents = signatures if cmd.op == HOP_WRITE else [None] * cmd.len
            expectation = Expectation(status=ST_OK)

            # While the block may turn read-only, either outcome is right
            if self.transition:
                expectation.alternatives = (ST_READ_ONLY,)
                expectation.undo = {}
            for lba, content in zip(lbas, contents):
                if content is not None and content[1] != lba:
                    raise ModelError(f"signature {content} does not name LBA {lba}")
                if expectation.undo is not None:
                    expectation.undo[lba] = True
                    self.uncertain[lba] = self.uncertain.get(lba, frozenset()) | {
                        self.expected_read(lba), content or ZERO}
                    self.uncertain_pending[lba] = self.uncertain_pending.get(lba, 0) + 1
                expectation.records.append(self._store(lba, content, cycle))
            if cmd.op == HOP_WRITE:
                self.counters["HOST_WRITE_UNITS"] += cmd.len
                expectation.writes = list(signatures)
            return expectation
        if cmd.op in (HOP_READ, HOP_HMREAD):
            if cmd.op == HOP_HMREAD:
                if not geometry.host_map_en:
                    self.counters["FALLBACK_DISABLED"] += 1
                elif not self.key_loaded:
                    self.counters["FALLBACK_TAG"] += 1
                else:
                    raise ModelError("HMREAD with a loaded key is not modelled yet")
            self.counters["HOST_READ_UNITS"] += cmd.len
            reads = []
            status = ST_OK
            for lba in lbas:
                content = self.data.get(lba, ZERO)
                fault = self.faulty.get(lba)
                if lba in self.uncertain:
                    reads.append(self.uncertain[lba])
                elif lba in self.lost:
                    reads.append(None)
                    if status == ST_OK:
                        status = ST_MEDIA_ERROR
                elif fault is not None and fault[1] == content:
                    reads.append(None)
                    if fault[0] == ST_INTEGRITY:
                        self.counters["INTEGRITY_ERRORS"] += 1
                        status = ST_INTEGRITY
                    elif status == ST_OK:
                        status = ST_MEDIA_ERROR
                else:
                    reads.append(content)
            return Expectation(status=status, reads=reads)
        if cmd.op == HOP_FLUSH:
            covered = [signature for signature, acked in self.unflushed.items() if acked < cycle]
            return Expectation(status=ST_OK, durable=covered)
        if cmd.op == HOP_EXPORT:
            if not geometry.host_map_en:
                return Expectation(status=ST_UNSUPPORTED)
            if not self.key_loaded:
                return Expectation(status=ST_ROTATE_KEY)
            raise ModelError("EXPORT with a loaded key is not modelled yet")
        if cmd.op == HOP_DEACTIVATE:
            if not geometry.host_map_en:
                return Expectation(status=ST_UNSUPPORTED)
            return Expectation(status=ST_OK)
        raise ModelError(f"unhandled op {cmd.op}")

    def _store(self, lba, content, cycle):
        """Apply one WRITE (content) or UNMAP (None) unit at acceptance."""
        if content is None:
            self.data.pop(lba, None)
        else:
            self.data[lba] = content
        self.lost.discard(lba)
        record = [content, cycle, None]
        self.history.setdefault(lba, []).append(record)
        return record

    def respond(self, tag, cycle, status=None):
        """The response of a tag was taken. Returns (command, expectation)."""
        if tag not in self.tags:
            raise ModelError(f"response for tag {tag}, which has no command in flight")
        cmd, expectation = self.tags.pop(tag)
        if cmd.op in (HOP_WRITE, HOP_UNMAP) and expectation.status == ST_OK:
            refused = status == ST_READ_ONLY and ST_READ_ONLY in expectation.alternatives
            if refused:
                self._undo(cmd, expectation)
            else:
                for record in expectation.records:
                    record[2] = cycle
            for lba in expectation.undo or ():
                self.uncertain_pending[lba] -= 1
                if not self.uncertain_pending[lba]:
                    del self.uncertain_pending[lba]
                    self.uncertain.pop(lba, None)
            if refused:
                return cmd, expectation
        if cmd.op == HOP_WRITE and expectation.status == ST_OK and expectation.writes:
            for signature in expectation.writes:
                self.unflushed[signature] = cycle
        return cmd, expectation

    def _undo(self, cmd, expectation):
        """A WRITE or UNMAP of the read-only transition was refused.

        Read-only mode is sticky, so every later refused command is undone the same way,
        and each LBA ends at its newest record that was not refused.
        """
        for record in expectation.records:
            lba = cmd.lba + expectation.records.index(record)
            self.history[lba].remove(record)
            remaining = self.history[lba]
            content = remaining[-1][0] if remaining else None
            if content is None:
                self.data.pop(lba, None)
            else:
                self.data[lba] = content
        if cmd.op == HOP_WRITE:
            self.counters["HOST_WRITE_UNITS"] -= cmd.len

    def mark_lost(self, lbas):
        """The map entries of these LBAs became LOST."""
        for lba in lbas:
            self.data.pop(lba, None)
            self.faulty.pop(lba, None)
            self.lost.add(lba)

    def successor(self, content):
        """(accepted, responded) of the write or unmap that replaced content, or None."""
        records = self.history.get(content[1], [])
        for index, record in enumerate(records):
            if record[0] == content:
                if index + 1 < len(records):
                    return records[index + 1][1], records[index + 1][2]
                return None
        raise ModelError(f"content {content} was never written")

    def flushed(self, signatures):
        for signature in signatures:
            self.unflushed.pop(signature, None)

    def inject(self, lba, status):
        """The unit holding the LBA's current data fails its reads with status."""
        if status not in (ST_MEDIA_ERROR, ST_INTEGRITY):
            raise ModelError(f"status {status} cannot be injected")
        if lba not in self.data:
            raise ModelError(f"LBA {lba} holds no data to fail")
        self.faulty[lba] = (status, self.data[lba])

    def expected_read(self, lba):
        return self.data.get(lba, ZERO)

    def subregion(self, lba):
        return lba // SUBREGION_LBAS
