"""Curitiba-FTL transaction model."""

from dataclasses import dataclass, field

from .encodings import (HOP_DEACTIVATE, HOP_EXPORT, HOP_FLUSH, HOP_HMREAD, HOP_READ, HOP_UNMAP,
                        HOP_WRITE, MAX_LEN, ST_INTEGRITY, ST_INVALID, ST_MEDIA_ERROR, ST_OK,
                        ST_READ_ONLY, ST_ROTATE_KEY, ST_UNSUPPORTED, SUBREGION_LBAS, TAGS,
                        TEST_GEOMETRY)
from .hmap_model import (DISABLED, GC_OWNER, OOB, PASS, REASON_COUNTERS, REASONS, HostMapModel,
                         subregion_of)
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

# Release of a GC victim
RELEASE_ERASE, RELEASE_CLEAR, RELEASE_RETIRE = range(3)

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
    hmap_id: int = None
    export: dict = None
    hm_read: "HostMappedRead" = None


@dataclass
class HostMappedRead:
    """The check outcomes an HMREAD unit may have, PASS or a fallback reason."""

    lba: int
    entry: int
    accepted: int
    in_rotation: bool = False
    outcomes: set = field(default_factory=set)


class ModelError(AssertionError):
    pass


class FtlModel:
    """Per-LBA state and statuses of the block, applied in acceptance order."""

    def __init__(self, geometry=TEST_GEOMETRY):
        self.geometry = geometry
        self.write_id = 0
        self.oob_check = None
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
        self.map_loss = False
        self.map_read_failed = False
        self.leftover = {}
        self.uncertain = {}
        self.uncertain_pending = {}
        self.history = {}
        self.transition = False
        self.hmap = HostMapModel() if self.geometry.host_map_en else None
        self.hmap_ids = 0
        self.hm_reads = []
        self.hm_in_flight = {}
        self.flushed_at = {}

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
            if self.hmap is not None:
                expectation.hmap_id = self._hmap_id()
            for lba, content in zip(lbas, contents):
                if content is not None and content[1] != lba:
                    raise ModelError(f"signature {content} does not name LBA {lba}")
                if expectation.undo is not None:
                    expectation.undo[lba] = True
                    self.uncertain[lba] = self.uncertain.get(lba, frozenset()) | {
                        self.expected_read(lba), content or ZERO}
                    self.uncertain_pending[lba] = self.uncertain_pending.get(lba, 0) + 1
                expectation.records.append(self._store(lba, content, cycle))
                if self.hmap is not None:
                    self.hmap.dirty(lba, expectation.hmap_id, maybe=expectation.undo is not None)
            if cmd.op == HOP_WRITE:
                self.counters["HOST_WRITE_UNITS"] += cmd.len
                expectation.writes = list(signatures)
            return expectation
        if cmd.op in (HOP_READ, HOP_HMREAD):
            hm_read = None
            if cmd.op == HOP_HMREAD:
                hm_read = HostMappedRead(cmd.lba, cmd.entry, cycle)
                if self.hmap is None:
                    hm_read.outcomes.add(DISABLED)
                else:
                    hm_read.in_rotation = self.hmap.rotating is not None
                    hm_read.outcomes |= self._check(cmd.lba, cmd.entry, hm_read.in_rotation)
                    self.hm_in_flight[cmd.tag] = hm_read
                self.hm_reads.append(hm_read)
                self._count_fallback(hm_read, +1)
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
            return Expectation(status=status, reads=reads, hm_read=hm_read)
        if cmd.op == HOP_FLUSH:
            covered = [signature for signature, acked in self.unflushed.items() if acked < cycle]
            return Expectation(status=ST_OK, durable=covered)
        if cmd.op == HOP_EXPORT:
            if not geometry.host_map_en:
                return Expectation(status=ST_UNSUPPORTED)
            number = self._hmap_id()
            subregion = subregion_of(cmd.lba)
            in_flight = [lba for other, other_expectation in self.tags.values()
                         if other.op in (HOP_WRITE, HOP_UNMAP) and
                         other_expectation.hmap_id is not None
                         for lba in range(other.lba, other.lba + other.len)
                         if subregion_of(lba) == subregion]
            status, index, generation, state = self.hmap.export(number, subregion, in_flight)
            expectation = Expectation(status=status, hmap_id=number)
            if status == ST_OK:
                expectation.export = {"subregion": subregion, "slot": index,
                                      "generation": generation, "epoch": state.epoch,
                                      "key": state.key, "nonce": state.nonce,
                                      "accepted": cycle}
            self._recheck()
            return expectation
        if cmd.op == HOP_DEACTIVATE:
            if not geometry.host_map_en:
                return Expectation(status=ST_UNSUPPORTED)
            number = self._hmap_id()
            self.hmap.deactivate(number, subregion_of(cmd.lba))
            self._recheck()
            return Expectation(status=ST_OK, hmap_id=number)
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
        self.hm_in_flight.pop(tag, None)
        if self.hmap is not None and expectation.hmap_id is not None:
            if cmd.op in (HOP_WRITE, HOP_UNMAP):
                self.hmap.settle(expectation.hmap_id, cycle)
            else:
                self.hmap.end(expectation.hmap_id)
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

    def mark_lost(self, lbas, superblocks=None):
        """A map page read failed, and the map entries of these LBAs became LOST.

        superblocks maps an LBA to the superblock that its MAPPED entry pointed into. That
        superblock's valid count keeps the unit, which no entry explains any more, until
        the superblock is collected.
        """
        for lba in lbas:
            self.data.pop(lba, None)
            self.faulty.pop(lba, None)
            self.lost.add(lba)
        for sb in (superblocks or {}).values():
            self.leftover[sb] = self.leftover.get(sb, 0) + 1
        self.map_loss = True
        self.map_read_failed = True

    def clear_map_loss(self):
        """CTRL.CLEAR_MAP_LOSS was written."""
        self.map_loss = False

    def release(self, sb, marked=False, unreadable=0):
        """Decide the release of a GC victim after its last CAS.

        V is the victim's leftover count plus the units of its walk that could not be
        read. A leftover count is cleared whenever a map page read has failed since
        reset, whatever software did with the map loss flag since.
        """
        value = self.leftover.pop(sb, 0) + unreadable
        if marked:
            return RELEASE_RETIRE
        if value == 0:
            return RELEASE_ERASE
        if unreadable:
            return RELEASE_RETIRE
        if self.map_read_failed:
            self.counters["MAP_LOSS_CLEARED"] += 1
            return RELEASE_CLEAR
        raise ModelError(f"victim {sb} keeps V {value} with no failed map page read since "
                         f"reset")

    def successor(self, content):
        """(accepted, responded) of the write or unmap that replaced content, or None."""
        records = self.history.get(content[1], [])
        for index, record in enumerate(records):
            if record[0] == content:
                if index + 1 < len(records):
                    return records[index + 1][1], records[index + 1][2]
                return None
        raise ModelError(f"content {content} was never written")

    def flushed(self, signatures, cycle=None):
        for signature in signatures:
            self.unflushed.pop(signature, None)
            self.flushed_at.setdefault(signature, cycle)

    # Host-held map

    def _hmap_id(self):
        self.hmap_ids += 1
        return self.hmap_ids

    def _check(self, lba, entry, in_rotation=False):
        """Outcomes of every check of an HMREAD, the read at the entry's PPA included."""
        outcomes = set()
        for outcome in self.hmap.check(lba, entry, accepted_in_rotation=in_rotation):
            if isinstance(outcome, tuple):
                good = self.oob_check is None or self.oob_check(outcome[1], lba)
                outcomes.add(PASS if good else OOB)
            else:
                outcomes.add(outcome)
        return outcomes

    def _recheck(self, lba=None):
        """A read in flight may see the newest state too."""
        for hm_read in self.hm_in_flight.values():
            if lba is None or hm_read.lba == lba:
                self._count_fallback(hm_read, -1)
                hm_read.outcomes |= self._check(hm_read.lba, hm_read.entry, hm_read.in_rotation)
                self._count_fallback(hm_read, +1)

    def _count_fallback(self, hm_read, step):
        """Keep the fallback counters at the reads whose only outcome is their reason."""
        if len(hm_read.outcomes) == 1:
            (outcome,) = hm_read.outcomes
            if outcome != PASS:
                self.counters[REASON_COUNTERS[outcome]] += step

    def rotate(self, key, nonce):
        """CTRL.ROTATE was written. Returns the rotation's ID for rotation_done."""
        number = self._hmap_id()
        self.hmap.rotate(number, key, nonce)
        for cmd, expectation in self.tags.values():
            if cmd.op == HOP_EXPORT and expectation.status == ST_OK and \
                    ST_ROTATE_KEY not in expectation.alternatives:
                expectation.alternatives += (ST_ROTATE_KEY,)
        self.key_loaded = True
        self._recheck()
        return number

    def rotation_done(self, number):
        self.hmap.end(number)

    def gc_move(self, lba, current):
        """A relocation of the LBA was programmed. Its CAS succeeds if its data is current."""
        if self.hmap is not None:
            self.hmap.dirty(lba, GC_OWNER, maybe=not current)
            self._recheck(lba)

    def gc_settled(self, cycle):
        """Every relocation CAS has been answered."""
        if self.hmap is not None:
            self.hmap.settle(GC_OWNER, cycle)

    def fallback_bounds(self):
        """Fewest and most HMREADs that may have fallen back for each reason."""
        bounds = {}
        for reason in REASONS:
            low = sum(1 for read in self.hm_reads if read.outcomes == {reason})
            high = sum(1 for read in self.hm_reads if reason in read.outcomes)
            bounds[REASON_COUNTERS[reason]] = (low, high)
        return bounds

    def fallbacks_feasible(self, seen):
        """Whether each HMREAD can be given one of its outcomes so that the counts match.

        seen maps each fallback counter to its value. An HMREAD that passed counts under
        no reason. By Hall's condition it suffices that, for every set of outcomes, the
        reads whose outcomes all lie in it are no more than its counts allow.
        """
        counts = {reason: seen[REASON_COUNTERS[reason]] for reason in REASONS}
        counts[PASS] = len(self.hm_reads) - sum(counts.values())
        if counts[PASS] < 0:
            return False
        names = list(counts)
        for mask in range(1, 1 << len(names)):
            chosen = {names[index] for index in range(len(names)) if mask >> index & 1}
            inside = sum(1 for read in self.hm_reads if read.outcomes <= chosen)
            if inside > sum(counts[name] for name in chosen):
                return False
        return True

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
