"""NAND flash model behind the descriptor and completion ports."""

from collections import deque
from dataclasses import dataclass, field

from .encodings import (BEATS_PER_UNIT, FCK_DONE, FCK_READ, FCK_TAKEN, FOP_ERASE, FOP_NAMES,
                        FOP_PROGRAM, FOP_READ, FOP_SLOT_READ, FOP_ZERO, L2P, L2P_BUFFERED,
                        L2P_MAPPED, L2P_UNMAPPED, META_SLOTS, MSLOT_MSHR_BASE, MSLOT_PAD,
                        MSLOT_SUMMARY_BASE, MSLOT_WBT_BASE, SUMMARY_GROUP_UNITS, SUMMARY_MSLOTS,
                        OOB_DATA, OOB_MAP, OOB_PAD, OOB_SUMMARY, POOL_GC, POOL_HOST, POOL_META,
                        PPA, UNITS_PER_PAGE, WB_ENTRIES, BufferSlot, Completion, Oob, split_beat,
                        summary_header, summary_word)
from .slots import PAD, ZERO, SlotError, describe


class NandViolation(AssertionError):
    """The block broke a rule of the flash interface."""


# Array timing in clock cycles at 360 MHz
READ_SINGLE_CYCLES = 26_640
READ_MULTI_CYCLES = 31_680
PROGRAM_CYCLES = 684_000
ERASE_CYCLES = 5_400_000
TRANSFER_CYCLES_PER_PLANE = 8_844

DIE_TIME_KINDS = ("program", "read", "erase")

# Die groups of a failed superblock that the block may still offer after the failure is
# reported, beyond the number of dies (section Failures of the specification)
LATE_GROUPS_BEYOND_DIES = 4
SUMMARY_READ_SLOTS = (20, 21)


@dataclass
class Timing:
    """Array times scaled by one common factor; a factor of zero gives zero latency.

    erase_factor scales the block erase time further, for example by pages per block over
    the datasheet's 1,152, so that an erase costs the die time per programmed page that
    it costs at full size.
    """

    scale: float = 0.0
    erase_factor: float = 1.0
    map_read_cycles: int = 0

    def cycles(self, base):
        return int(round(base * self.scale))

    def read_cycles(self, base, map_read):
        """Array time of a read. A nonzero map_read_cycles fixes the time of map page reads."""
        if map_read and self.map_read_cycles:
            return self.map_read_cycles
        return self.cycles(base)

    def erase_cycles(self):
        return int(round(ERASE_CYCLES * self.scale * self.erase_factor))

    @property
    def zero_latency(self):
        return self.scale == 0 and not self.map_read_cycles


@dataclass
class UnitRecord:
    content: tuple
    oob: Oob
    seq: int
    epoch: int


@dataclass
class FlashOp:
    id: int
    op: int
    die: int
    epoch: int
    issued: int
    beats: list = field(default_factory=list)
    complete: bool = False
    started: int = None
    taken_at: int = None
    done_at: int = None
    taken_sent: bool = False
    finished: bool = False
    fail: int = 0
    taken_contents: list = None
    kind_name: str = None
    summary: tuple = None
    map_frames: dict = None
    map_read: bool = False

    def name(self):
        return f"{FOP_NAMES[self.op]} id={self.id} die={self.die}"


class Block:
    """One block index on one plane of one die."""

    def __init__(self):
        self.erased = False
        self.next_page = 0
        self.pages = {}


class NandModel:
    def __init__(self, geometry, slots, timing=None, allow_erased_reads=False, log=None):
        self.geometry = geometry
        self.slots = slots
        self.timing = timing or Timing()
        self.allow_erased_reads = allow_erased_reads
        self.log = log
        self.blocks = {}
        self.epoch = 0
        self.programmed_sbs = set()
        self.seqs_issued = set()
        self.die_last_seq = [0] * geometry.dies
        self.cycle = 0
        self.in_flight = {}
        self.partial = None
        self.die_queues = [deque() for _ in range(geometry.dies)]
        self.die_current = [None] * geometry.dies
        self.outbox = deque()
        self.paused = False
        self.stall_programs = False
        self.stall_program_when = None
        self.fail_program_rules = []
        self.fail_erase_rules = []
        self.fail_read_units = set()
        self.fail_read_rules = []
        self.corrupt_read_units = set()
        self.oob_walk_groups = set()
        self.unreadable_in_walks = {}
        self.slot_read_fault_rules = []
        self.failed_slot_reads = []
        self.failed_read_allowed = None
        self.allowed_failed_reads = []
        self.summaries = {}
        self.map_pages = {}
        self.data_programmed = set()
        self.frames = {}
        self.durable = {}
        self.erase_progress = {}
        self.counts = {"host": 0, "gc": 0, "map": 0, "summary": 0, "pad": 0, "erases": 0,
                       "map_reads": 0, "slot_reads": 0, "summary_reads": 0, "gc_reads": 0, "host_reads": 0,
                       "programs": 0, "reads": 0, "zeros": 0, "program_fails": 0,
                       "erase_fails": 0, "read_fails": 0, "victim_erases": 0}
        self.die_busy = [dict.fromkeys(DIE_TIME_KINDS, 0) for _ in range(geometry.dies)]
        self.failed_program_sbs = {}
        self.failed_erase_sbs = {}
        self.erase_round = {}
        self.erase_counts = [0] * geometry.superblocks
        self.relocations = []
        self.host_read_records = set()
        self.failed_page_reads = []
        self.late_programs = []
        self.late_groups = {}
        self.content_log = {}
        self.on_descriptor = []
        self.on_final = []
        self.violations = []
        self.history = deque(maxlen=8)

    # Rule checks

    def violation(self, message):
        recent = "; ".join(self.history)
        text = f"cycle {self.cycle}: {message} (last operations: {recent})"
        self.violations.append(text)
        raise NandViolation(text)

    def block(self, die, plane, sb):
        key = (die, plane, sb)
        if key not in self.blocks:
            self.blocks[key] = Block()
        return self.blocks[key]

    def _check_address(self, beat):
        geometry = self.geometry
        if beat.die >= geometry.dies:
            self.violation(f"die {beat.die} out of range in {beat}")
        if beat.plane >= geometry.planes:
            self.violation(f"plane {beat.plane} out of range in {beat}")
        if beat.sb >= geometry.superblocks:
            self.violation(f"superblock {beat.sb} out of range in {beat}")
        if beat.page >= geometry.pages:
            self.violation(f"page {beat.page} out of range in {beat}")

    def _check_slot(self, slot, beat):
        if slot.pool == POOL_HOST:
            return
        if slot.pool == POOL_GC and slot.index < 16:
            return
        if slot.pool == POOL_META and slot.index < META_SLOTS * UNITS_PER_PAGE:
            return
        self.violation(f"bad buffer slot {slot} in {beat}")

    # Descriptor intake

    def descriptor(self, beat, cycle, offered=None):
        """One descriptor beat taken at cycle, first offered at cycle offered."""
        self.cycle = cycle
        if self.partial is None:
            if beat.id in self.in_flight:
                self.violation(f"operation ID {beat.id} reused while "
                               f"{self.in_flight[beat.id].name()} is in flight: {beat}")
            self.partial = FlashOp(id=beat.id, op=beat.op, die=beat.die, epoch=self.epoch,
                                   issued=cycle if offered is None else offered)
        elif beat.id != self.partial.id or beat.op != self.partial.op:
            self.violation(f"descriptor beats interleaved: {beat} inside {self.partial.name()}")
        self.partial.beats.append(beat)
        if len(self.partial.beats) > self.geometry.planes:
            self.violation(f"{self.partial.name()} has more beats than planes")
        if beat.last:
            op = self.partial
            self.partial = None
            self._accept(op)

    def _accept(self, op):
        beats = op.beats
        geometry = self.geometry
        first = beats[0]
        if op.op == FOP_ZERO:
            if len(beats) != 1 or first.unit_mask != 1 or first.seq != 0:
                self.violation(f"ZERO must be one beat with unit_mask 1 and seq 0: {first}")
            if first.slots[0].pool != POOL_HOST:
                self.violation(f"ZERO into a non-host slot: {first}")
        elif op.op == FOP_SLOT_READ:
            self._check_slot_read(op)
        else:
            for beat in beats:
                self._check_address(beat)
                if beat.die != first.die:
                    self.violation(f"{op.name()} spans dies: {beat}")
            planes = [beat.plane for beat in beats]
            if len(set(planes)) != len(planes):
                self.violation(f"{op.name()} repeats a plane: {planes}")

            # Count operations outstanding on the die
            busy = [other for other in self.in_flight.values()
                    if other.die == op.die and other.op not in (FOP_ZERO, FOP_SLOT_READ)]
            if len(busy) >= 2:
                self.violation(f"{op.name()} is a third operation outstanding on die {op.die}: "
                               + ", ".join(other.name() for other in busy))

        # A descriptor offered before a failure was reported may still go out, and the
        # other dies of a failed erase may still be erased once
        if op.op == FOP_SLOT_READ:
            reported = None
        else:
            reported = self.failed_erase_sbs.get(first.sb)
        if reported is not None and op.issued > reported[0]:
            if op.op == FOP_PROGRAM or (op.op == FOP_ERASE and op.die in reported[1]):
                self.violation(f"{op.name()} of superblock {first.sb}, retired by a failed "
                               f"erase")
        if op.op == FOP_ERASE and first.sb in self.erase_round:
            self.erase_round[first.sb].add(op.die)
        elif op.op == FOP_ERASE:
            self.erase_round[first.sb] = {op.die}
        reported = self.failed_program_sbs.get(first.sb)
        if reported is not None and op.issued > reported and op.op != FOP_SLOT_READ:
            if op.op == FOP_ERASE:
                self.violation(f"{op.name()} of superblock {first.sb}, retired by a failed "
                               f"program")
            if op.op == FOP_PROGRAM:
                self.late_programs.append(f"cycle {op.issued}: {op.name()} of superblock "
                                          f"{first.sb} page {first.page}, failure reported at "
                                          f"cycle {reported}")
                late = self.late_groups.get(first.sb, 0) + 1
                self.late_groups[first.sb] = late
                if late > self.late_group_limit():
                    self.violation(f"{op.name()} of superblock {first.sb} page {first.page} is "
                                   f"program {late} offered after its failed program was "
                                   f"reported at cycle {reported}, over the limit of "
                                   f"{self.late_group_limit()}")

        if op.op == FOP_PROGRAM:
            if len(beats) != geometry.planes:
                self.violation(f"PROGRAM id={op.id} has {len(beats)} beats, "
                               f"not one per plane")
            for beat in beats:
                if beat.unit_mask != 0xF:
                    self.violation(f"PROGRAM beat without every unit: {beat}")
                if beat.sb != first.sb or beat.page != first.page:
                    self.violation(f"PROGRAM beats on different block or page: {beat}")
                if beat.seq != first.seq:
                    self.violation(f"PROGRAM beats with different seq: {beat}")
                for slot in beat.slots:
                    self._check_slot(slot, beat)
            # Programs take sequence numbers in placement order, and dies issue in their own
            # order, so a die may pass a number that another die issues later
            if first.seq == 0 or first.seq in self.seqs_issued:
                self.violation(f"PROGRAM seq {first.seq} is zero or already used")
            if first.seq <= self.die_last_seq[op.die]:
                self.violation(f"PROGRAM seq {first.seq} on die {op.die} after seq "
                               f"{self.die_last_seq[op.die]}")
            self.seqs_issued.add(first.seq)
            self.die_last_seq[op.die] = first.seq
            self.programmed_sbs.add(first.sb)
            for other in self.in_flight.values():
                if other.op == FOP_PROGRAM and other.die == op.die and \
                        other.beats[0].sb == first.sb and other.beats[0].page == first.page:
                    self.violation(f"second PROGRAM of die {op.die} sb {first.sb} page "
                                   f"{first.page} while id={other.id} is outstanding")
            self.counts["programs"] += 1
        elif op.op == FOP_ERASE:
            if len(beats) != geometry.planes:
                self.violation(f"ERASE id={op.id} has {len(beats)} beats, not one per plane")
            for beat in beats:
                if beat.unit_mask != 0 or beat.page != 0 or beat.seq != 0:
                    self.violation(f"ERASE beat with unit_mask, page or seq set: {beat}")
                if beat.sb != first.sb:
                    self.violation(f"ERASE beats on different blocks: {beat}")
        elif op.op == FOP_READ:
            for beat in beats:
                if beat.page != first.page:
                    self.violation(f"READ beats on different pages: {beat}")
                if beat.unit_mask == 0:
                    self.violation(f"READ beat with no unit: {beat}")
                if beat.seq != 0:
                    self.violation(f"READ beat with seq set: {beat}")
                for unit in range(UNITS_PER_PAGE):
                    if beat.unit_mask >> unit & 1:
                        self._check_slot(beat.slots[unit], beat)
            pools = {(beat.slots[unit].pool, beat.slots[unit].index // UNITS_PER_PAGE)
                     for beat in beats for unit in range(UNITS_PER_PAGE)
                     if beat.unit_mask >> unit & 1}
            meta = {index for pool, index in pools if pool == POOL_META}
            kinds = {pool for pool, _ in pools}
            if len(kinds) > 1:
                self.violation(f"{op.name()} reads into slots of more than one pool")
            if meta and meta <= set(SUMMARY_READ_SLOTS):
                self.counts["summary_reads"] += 1
            elif meta and max(meta) < MSLOT_WBT_BASE:
                self.counts["map_reads"] += 1
                op.map_read = True
            elif meta:
                self.violation(f"{op.name()} reads into metadata slots {sorted(meta)}")
            elif POOL_GC in kinds:
                self.counts["gc_reads"] += 1
            else:
                self.counts["host_reads"] += 1
            self.counts["reads"] += 1

        op.complete = True
        self.history.append(f"{op.name()} sb={first.sb} page={first.page} seq={first.seq} "
                            f"at {self.cycle}")
        self.in_flight[op.id] = op
        for callback in self.on_descriptor:
            callback(op)
        if op.op == FOP_ZERO:
            self.counts["zeros"] += 1
            completion = Completion(id=op.id, kind=FCK_READ, last=1,
                                    writes=[(first.slots[0], ZERO)])
            self.outbox.append(("fcomp", completion, op, True))
        elif op.op == FOP_SLOT_READ:
            self._slot_read(op)
        else:
            self.die_queues[op.die].append(op)
        self.tick(self.cycle)

    # Slot reads

    def metadata_frame(self, mslot, beats):
        """A map page or summary arrived on the metadata out stream."""
        self.slots.meta_frame(mslot, beats)
        self._frame(mslot)

    def _frame(self, mslot):
        """State of the page that a metadata slot holds now."""
        number = self.slots.meta_frames[mslot]
        state = self.frames.get(mslot)
        if state is None or state["frame"] != number:
            state = {"frame": number, "epoch": self.epoch, "done": None}
            self.frames[mslot] = state
        return state

    def _check_slot_read(self, op):
        beats = op.beats
        first = beats[0]
        if len(beats) != 1:
            self.violation(f"{op.name()} has {len(beats)} beats, not one")
        if first.die or first.plane or first.sb or first.page or first.unit_mask or first.seq \
                or any(oob.pack() for oob in first.oobs):
            self.violation(f"SLOT_READ with an address, unit_mask, seq or OOB set: {first}")
        dest, source = first.slots[0], first.slots[1]
        for slot, low, high, name in ((dest, MSLOT_MSHR_BASE, MSLOT_WBT_BASE, "destination"),
                                      (source, MSLOT_WBT_BASE, MSLOT_SUMMARY_BASE, "source")):
            mslot, unit = divmod(slot.index, UNITS_PER_PAGE)
            if slot.pool != POOL_META or unit or not low <= mslot < high:
                self.violation(f"SLOT_READ {name} slot {slot.pool}:{slot.index} is not a "
                               f"map page slot of that use: {first}")
        if any(slot.pack() for slot in first.slots[2:]):
            self.violation(f"SLOT_READ with slots 2 and 3 set: {first}")

        # The source must hold a page streamed since reset
        mslot = source.index // UNITS_PER_PAGE
        state = self._frame(mslot)
        content = self.slots.meta[mslot][0]
        if state["frame"] == 0 or content is None or content[0] != "B":
            self.violation(f"SLOT_READ of metadata slot {mslot}, which holds no page")
        if state["epoch"] != self.epoch:
            self.violation(f"SLOT_READ of metadata slot {mslot}, whose page was streamed "
                           f"before the last reset")

    def _slot_read(self, op):
        first = op.beats[0]
        dest = first.slots[0].index // UNITS_PER_PAGE
        source = first.slots[1].index // UNITS_PER_PAGE
        units = -(-self.geometry.seg_entries // (BEATS_PER_UNIT * 4))
        beats = []
        writes = []
        for unit in range(units):
            content = self.slots.meta[source][unit]
            if content is None or content[0] != "B":
                self.violation(f"{op.name()}: unit {unit} of metadata slot {source} holds "
                               f"{describe(content)}")
            beats.extend(content[1])
            writes.append((BufferSlot(POOL_META, dest * UNITS_PER_PAGE + unit), content))
        self.counts["slot_reads"] += 1
        self.history.append(f"{op.name()} slot {source} -> {dest} at {self.cycle}")

        # Injected faults: every fail bit set over a whole page, or a page short of a beat
        fail = 0
        fault = next((mode for mode in (rule(op) for rule in self.slot_read_fault_rules)
                      if mode), None)
        if fault == "fail":
            fail = (1 << UNITS_PER_PAGE) - 1
            writes = []
        elif fault == "missing":
            del beats[len(beats) // 2]
            writes = []
        elif fault is not None:
            raise ValueError(f"unknown slot read fault {fault}")
        if fault is not None:
            self.failed_slot_reads.append((self.cycle, op.id, source, dest, fault))
        elif op.epoch == self.epoch:
            for unit, (_, content) in enumerate(writes):
                where = f"{op.name()} slot {source} unit {unit}"
                segment = self._page_segment(content[1])
                if segment is not None:
                    self._check_map_read(where, segment, unit, content[1])
                elif any(L2P.unpack(word)["kind"] == L2P_MAPPED
                         for beat in content[1] for word in split_beat(beat)):
                    self.violation(f"{where}: the first MAPPED entry names no data unit")
        self.outbox.append(("min", dest, beats, op))
        self.outbox.append(("fcomp", Completion(id=op.id, kind=FCK_READ, last=1, fail=fail,
                                                writes=writes), op, True))

    def slot_page_done(self, mslot):
        """Cycle at which the program of the slot's current page was done, or None."""
        return self._frame(mslot)["done"]

    # Execution

    def tick(self, cycle):
        self.cycle = cycle
        if self.paused:
            return
        for die in range(self.geometry.dies):
            while True:
                op = self.die_current[die]
                if op is None:
                    if not self.die_queues[die]:
                        break
                    head = self.die_queues[die][0]
                    if head.op == FOP_PROGRAM and (self.stall_programs or (
                            self.stall_program_when is not None and
                            self.stall_program_when(head))):
                        break
                    op = self.die_queues[die].popleft()
                    self._start(op)
                    self.die_current[die] = op
                if op.op == FOP_PROGRAM and not op.taken_sent:
                    if op.taken_at > cycle:
                        break
                    self._program_taken(op)
                if op.done_at > cycle:
                    break
                self._finish(op)
                self.die_current[die] = None

    def _start(self, op):
        timing = self.timing
        op.started = self.cycle
        op.kind_name = {FOP_PROGRAM: "program", FOP_ERASE: "erase"}.get(op.op, "read")
        if op.op == FOP_PROGRAM:
            transfer = timing.cycles(TRANSFER_CYCLES_PER_PLANE) * len(op.beats)
            op.taken_at = self.cycle + transfer
            op.done_at = op.taken_at + timing.cycles(PROGRAM_CYCLES)
        elif op.op == FOP_READ:
            base = READ_SINGLE_CYCLES if len(op.beats) == 1 else READ_MULTI_CYCLES
            op.done_at = self.cycle + timing.read_cycles(base, op.map_read)
        else:
            op.done_at = self.cycle + timing.erase_cycles()

    def _program_taken(self, op):
        current = op.epoch == self.epoch
        contents = []
        for beat in op.beats:
            for unit in range(UNITS_PER_PAGE):
                slot = beat.slots[unit]
                oob = beat.oobs[unit]
                try:
                    content = self.slots.get(slot)
                except SlotError as error:
                    self.violation(f"{op.name()}: {error}")
                if current:
                    self._check_program_unit(op, beat, unit, slot, oob, content)
                if oob.kind == OOB_PAD:
                    content = PAD
                contents.append(content)
        op.taken_contents = contents
        op.map_frames = {beat.slots[unit].index // UNITS_PER_PAGE:
                         self._frame(beat.slots[unit].index // UNITS_PER_PAGE)["frame"]
                         for beat in op.beats for unit in range(UNITS_PER_PAGE)
                         if beat.oobs[unit].kind == OOB_MAP and
                         beat.slots[unit].pool == POOL_META}
        op.taken_sent = True
        self.outbox.append(("fcomp", Completion(id=op.id, kind=FCK_TAKEN, last=1), op, False))

    def _check_program_unit(self, op, beat, unit, slot, oob, content):
        geometry = self.geometry
        offset = geometry.offset(beat.page, beat.die, beat.plane, unit)
        where = f"{op.name()} sb={beat.sb} page={beat.page} plane={beat.plane} unit={unit}"
        mslot = slot.index // UNITS_PER_PAGE
        if geometry.is_summary_offset(offset) != (oob.kind == OOB_SUMMARY):
            self.violation(f"{where}: OOB kind {oob.kind} at offset {offset}")
        if oob.kind == OOB_DATA:
            if slot.pool == POOL_META:
                self.violation(f"{where}: DATA unit from metadata slot {slot.index}")
            if content is None or content[0] != "D" or content[1] != oob.lba:
                self.violation(f"{where}: DATA OOB LBA {oob.lba} but slot {slot.pool}:"
                               f"{slot.index} holds {describe(content)}")
        elif oob.kind == OOB_MAP:
            if slot.pool != POOL_META or not MSLOT_WBT_BASE <= mslot < MSLOT_SUMMARY_BASE:
                self.violation(f"{where}: MAP unit from slot {slot.pool}:{slot.index}")
            if oob.lba >= geometry.segments:
                self.violation(f"{where}: MAP unit of segment {oob.lba}")
            if content is None or content[0] != "B":
                self.violation(f"{where}: map page slot {mslot} never streamed out")
            page_unit = slot.index % UNITS_PER_PAGE
            self._check_map_unit(where, oob.lba, page_unit, content[1])
        elif oob.kind == OOB_SUMMARY:
            if slot.pool != POOL_META or mslot not in SUMMARY_MSLOTS:
                self.violation(f"{where}: SUMMARY unit from slot {slot.pool}:{slot.index}")
            sb = (oob.lba >> 10) & 0x3FF
            group = oob.lba & 0x3FF
            if sb != beat.sb or group != offset // SUMMARY_GROUP_UNITS:
                self.violation(f"{where}: SUMMARY OOB names sb {sb} group {group}")
            if content is None or content[0] != "B":
                self.violation(f"{where}: summary slot {mslot} never streamed out")
            op.summary = ((beat.sb, group), (content[1], op.epoch))
        else:
            if slot.pool != POOL_META or mslot != MSLOT_PAD:
                self.violation(f"{where}: PAD unit from slot {slot.pool}:{slot.index}")
            if oob.lba != 0:
                self.violation(f"{where}: PAD OOB with LBA {oob.lba}")

    def _map_entries(self, segment, page_unit, beats):
        """(LBA, entry word) of every entry of one map page unit inside the user space."""
        geometry = self.geometry
        entries_per_unit = BEATS_PER_UNIT * 4
        for beat_index, beat in enumerate(beats):
            for word_index, word in enumerate(split_beat(beat)):
                entry_index = page_unit * entries_per_unit + beat_index * 4 + word_index
                if entry_index < geometry.seg_entries:
                    yield segment * geometry.seg_entries + entry_index, word

    def _check_map_unit(self, where, segment, page_unit, beats):
        """Check a map page unit as it is programmed.

        The page holds the segment as it was when it was streamed out, and the segment may
        have changed since, so a MAPPED entry need only name a unit that was programmed with
        that LBA's data. The unit may have been erased since, because GC can move the LBA
        and erase its old superblock before the page is programmed. Such a page is never
        read, which _check_map_read checks.
        """
        for lba, word in self._map_entries(segment, page_unit, beats):
            entry = L2P.unpack(word)
            if entry["reserved"]:
                self.violation(f"{where}: entry of LBA {lba} has reserved bits {word:#x}")
            if lba >= self.geometry.user_lbas:
                if word:
                    self.violation(f"{where}: entry of LBA {lba} past the user space "
                                   f"is {word:#x}")
                continue
            if entry["kind"] == L2P_UNMAPPED and entry["value"]:
                self.violation(f"{where}: UNMAPPED entry of LBA {lba} with value {word:#x}")
            elif entry["kind"] == L2P_BUFFERED and entry["value"] >= WB_ENTRIES:
                self.violation(f"{where}: BUFFERED entry of LBA {lba} is {word:#x}")
            elif entry["kind"] == L2P_MAPPED:
                if (entry["value"], lba) not in self.data_programmed:
                    self.violation(f"{where}: entry of LBA {lba} maps to "
                                   f"{PPA.unpack(entry['value'])}, which was never "
                                   f"programmed with that LBA's data")

    def _check_map_read(self, where, segment, page_unit, beats):
        """Check a map page unit that fills the cache, against the flash contents now.

        A fill returns the segment's current entries, so every MAPPED entry must name a
        unit that holds that LBA's data.
        """
        for lba, word in self._map_entries(segment, page_unit, beats):
            entry = L2P.unpack(word)
            if lba >= self.geometry.user_lbas or entry["kind"] != L2P_MAPPED:
                continue
            ppa = PPA.unpack(entry["value"])
            record = self.unit_at(ppa["die"], ppa["plane"], ppa["sb"], ppa["page"],
                                  ppa["unit"])
            if record is None or record.oob.kind != OOB_DATA or record.oob.lba != lba:
                found = "nothing" if record is None else \
                    f"OOB kind {record.oob.kind} LBA {record.oob.lba}"
                self.violation(f"{where}: entry of LBA {lba} maps to {ppa}, which holds "
                               f"{found}")

    def _check_map_fill(self, op, beat, unit, page_unit, record):
        """A map read must fetch the newest programmed page of its segment."""
        where = (f"{op.name()} sb={beat.sb} page={beat.page} plane={beat.plane} "
                 f"unit={unit}")
        if record.oob.kind != OOB_MAP:
            self.violation(f"{where}: map read of a unit with OOB kind {record.oob.kind}")
        segment = record.oob.lba
        newest = self.map_pages.get(segment)
        if newest is None or newest[0] != record.seq:
            self.violation(f"{where}: map read of a page of segment {segment} with seq "
                           f"{record.seq}, but the newest programmed page is {newest}")
        self._check_map_read(where, segment, page_unit, record.content[1])

    def _page_segment(self, beats):
        """Segment of a streamed map page, from the unit that its first MAPPED entry names."""
        for beat_index, beat in enumerate(beats):
            for word_index, word in enumerate(split_beat(beat)):
                entry = L2P.unpack(word)
                if entry["kind"] != L2P_MAPPED:
                    continue
                ppa = PPA.unpack(entry["value"])
                record = self.unit_at(ppa["die"], ppa["plane"], ppa["sb"], ppa["page"],
                                      ppa["unit"])
                if record is None or record.oob.kind != OOB_DATA:
                    return None
                return record.oob.lba // self.geometry.seg_entries
        return None

    def _finish(self, op):
        op.finished = True
        self.die_busy[op.die][op.kind_name] += op.done_at - op.started
        if op.op == FOP_PROGRAM:
            self._program_done(op)
        elif op.op == FOP_ERASE:
            self._erase_done(op)
        else:
            self._read_done(op)

    def _program_done(self, op):
        first = op.beats[0]
        failing = any([rule(op) for rule in self.fail_program_rules])
        for beat in op.beats:
            block = self.block(beat.die, beat.plane, beat.sb)
            if not block.erased:
                self.violation(f"{op.name()}: program of unerased block sb {beat.sb} "
                               f"die {beat.die} plane {beat.plane}")
            if beat.page != block.next_page:
                self.violation(f"{op.name()}: program of page {beat.page} of sb {beat.sb} "
                               f"die {beat.die} plane {beat.plane}, next in order is "
                               f"{block.next_page}")
            block.next_page = beat.page + 1
        if failing:
            op.fail = 1
            self.counts["program_fails"] += 1
            for beat in op.beats:
                self.block(beat.die, beat.plane, beat.sb).pages[beat.page] = "failed"
        else:
            if op.summary is not None:
                self.summaries[op.summary[0]] = op.summary[1]
            contents = iter(op.taken_contents)
            for beat in op.beats:
                records = []
                for unit in range(UNITS_PER_PAGE):
                    oob = beat.oobs[unit]
                    records.append(UnitRecord(next(contents), oob, first.seq, op.epoch))
                    if oob.kind == OOB_DATA and op.epoch == self.epoch:
                        ppa = PPA.pack(sb=beat.sb, page=beat.page, die=beat.die,
                                       plane=beat.plane, unit=unit)
                        self.data_programmed.add((ppa, oob.lba))
                self.block(beat.die, beat.plane, beat.sb).pages[beat.page] = records
        self.outbox.append(("fcomp", Completion(id=op.id, kind=FCK_DONE, last=1, fail=op.fail),
                            op, True))

    def _erase_done(self, op):
        first = op.beats[0]
        failing = any([rule(op) for rule in self.fail_erase_rules])
        if failing:
            op.fail = 1
            self.counts["erase_fails"] += 1
        for beat in op.beats:
            block = self.block(beat.die, beat.plane, beat.sb)
            for page, records in block.pages.items():
                if isinstance(records, list):
                    for unit, record in enumerate(records):
                        self._forget(record)
                        if record.content in self.content_log:
                            self.content_log[record.content].append(
                                (self.cycle, "erased", beat.die, beat.plane, beat.sb, page,
                                 unit))
            block.pages = {}
            block.next_page = 0
            block.erased = not failing
        self.summaries.pop((first.sb, 0), None)

        # Forget the failed walk of a victim that is erased for reuse
        self.unreadable_in_walks.pop(first.sb, None)
        self.oob_walk_groups = {item for item in self.oob_walk_groups if item[0] != first.sb}
        self.outbox.append(("fcomp", Completion(id=op.id, kind=FCK_DONE, last=1, fail=op.fail),
                            op, True))

    def _walk_read_failed(self, beat, unit, record):
        """Note a failed summary read, or a unit that a walk by OOB could not read."""
        slot = beat.slots[unit]
        group = self.geometry.offset(beat.page, beat.die, beat.plane, unit) // SUMMARY_GROUP_UNITS
        if slot.pool == POOL_META and slot.index // UNITS_PER_PAGE in SUMMARY_READ_SLOTS:
            self.oob_walk_groups.add((beat.sb, group))
        elif slot.pool == POOL_GC and record.oob.kind == OOB_DATA and (
                (beat.sb, group) in self.oob_walk_groups or beat.sb in self.failed_program_sbs):
            self.unreadable_in_walks.setdefault(beat.sb, []).append(record)

    def _forget(self, record):
        content = record.content
        if content and content[0] == "D" and content in self.durable:
            self.durable[content] -= 1
            if self.durable[content] <= 0:
                del self.durable[content]

    def _read_done(self, op):
        meta_units = []
        beats_out = []
        for index, beat in enumerate(op.beats):
            oobs = []
            writes = []
            fail = 0
            seq = 0
            block = self.block(beat.die, beat.plane, beat.sb)
            records = block.pages.get(beat.page)
            for unit in range(UNITS_PER_PAGE):
                if not beat.unit_mask >> unit & 1:
                    oobs.append(Oob(0, 0))
                    continue
                key = (beat.die, beat.plane, beat.sb, beat.page, unit)
                if not isinstance(records, list):
                    # A page whose program failed reads back failing, and the test reports
                    # each such read at its end unless it allows that read
                    if records == "failed" and op.epoch == self.epoch:
                        if unit == min(u for u in range(UNITS_PER_PAGE)
                                       if beat.unit_mask >> u & 1):
                            allowed = self.failed_read_allowed
                            if allowed is not None and allowed(beat):
                                self.allowed_failed_reads.append((self.cycle, beat))
                            else:
                                self.failed_page_reads.append(f"cycle {self.cycle}: {beat}")
                        if beat.slots[unit].pool != POOL_META:
                            self.counts["read_fails"] += 1
                    elif not self.allow_erased_reads:
                        self.violation(f"{op.name()}: read of erased or unwritten page sb "
                                       f"{beat.sb} page {beat.page} die {beat.die} plane "
                                       f"{beat.plane} ({beat})")
                    oobs.append(Oob(3, (1 << 27) - 1))
                    fail |= 1 << unit
                    content = self.slots.new_garbage()
                else:
                    record = records[unit]
                    seq = record.seq
                    oobs.append(record.oob)
                    content = record.content
                    if key in self.fail_read_units or \
                            any(rule(op, beat, unit) for rule in self.fail_read_rules):
                        fail |= 1 << unit
                        content = self.slots.new_garbage()
                        # READ_FAILS counts host and GC units, and a failed map
                        # page read shows as map loss instead
                        if beat.slots[unit].pool != POOL_META and op.epoch == self.epoch:
                            self.counts["read_fails"] += 1
                        if op.epoch == self.epoch:
                            self._walk_read_failed(beat, unit, record)
                    elif key in self.corrupt_read_units:
                        oobs[-1] = Oob(record.oob.kind, record.oob.lba ^ 1)
                slot = beat.slots[unit]
                if slot.pool == POOL_META and fail >> unit & 1:
                    continue
                if slot.pool == POOL_META and op.map_read and op.epoch == self.epoch:
                    self._check_map_fill(op, beat, unit, slot.index % UNITS_PER_PAGE, record)
                if slot.pool == POOL_META:
                    meta_units.append((slot.index, content))
                elif slot.pool == POOL_HOST and not fail >> unit & 1:
                    self.host_read_records.add((key, content))
                writes.append((slot, content))
            last = int(index == len(op.beats) - 1)
            beats_out.append(Completion(id=op.id, kind=FCK_READ, last=last, plane=beat.plane,
                                        fail=fail, seq=seq, oobs=oobs, writes=writes))

        # Send map pages ahead of the completion
        pages = {}
        for index, content in meta_units:
            mslot, unit = divmod(index, UNITS_PER_PAGE)
            pages.setdefault(mslot, []).append((unit, content))
        for mslot, units in pages.items():
            beats = []
            for unit, content in sorted(units):
                if content is None or content[0] != "B":
                    self.violation(f"{op.name()}: map read of a unit that holds "
                                   f"{describe(content)}")
                beats.extend(content[1])
            self.outbox.append(("min", mslot, beats, op))
        for index, completion in enumerate(beats_out):
            self.outbox.append(("fcomp", completion, op, bool(completion.last)))

    # Delivery

    def peek(self):
        return self.outbox[0] if self.outbox else None

    def delivered(self, cycle):
        """The head of the outbox has been taken by the block."""
        self.cycle = cycle
        item = self.outbox.popleft()
        if item[0] != "fcomp":
            return item
        _, completion, op, final = item

        # Slots read into are written as their completion is handed over, so that a
        # response sent ahead of its data is caught
        for slot, content in completion.writes or []:
            self.slots.put(slot, content)

        # Count only what the block issued since its last reset
        current = op.epoch == self.epoch
        if current and completion.kind == FCK_DONE and completion.fail:
            sb = op.beats[0].sb
            if op.op == FOP_PROGRAM:
                self.failed_program_sbs.setdefault(sb, cycle)
            elif op.op == FOP_ERASE and sb not in self.failed_erase_sbs:
                self.failed_erase_sbs[sb] = (cycle, set(self.erase_round.get(sb, ())))
        if op.op == FOP_PROGRAM and completion.kind == FCK_DONE and not completion.fail:
            self._count_program(op, current)
            for mslot, frame in (op.map_frames or {}).items():
                state = self._frame(mslot)
                if state["frame"] == frame and state["done"] is None:
                    state["done"] = cycle
        if op.op == FOP_ERASE and not completion.fail and current:
            self._count_erase(op)
        if final:
            del self.in_flight[op.id]
            for callback in self.on_final:
                callback(op)
        return item

    def _count_program(self, op, current):
        contents = iter(op.taken_contents)
        for beat in op.beats:
            for unit in range(UNITS_PER_PAGE):
                content = next(contents)
                oob = beat.oobs[unit]
                slot = beat.slots[unit]
                if oob.kind == OOB_DATA and content and content[0] == "D":
                    self.durable[content] = self.durable.get(content, 0) + 1
                    self.content_log.setdefault(content, []).append(
                        (self.cycle, "programmed", beat.die, beat.plane, beat.sb, beat.page,
                         unit))
                if not current:
                    continue
                if oob.kind == OOB_DATA:
                    self.counts["gc" if slot.pool == POOL_GC else "host"] += 1
                    if slot.pool == POOL_GC:
                        self.relocations.append((content, (beat.die, beat.plane, beat.sb,
                                                           beat.page, unit), self.cycle))
                elif oob.kind == OOB_MAP:
                    self.counts["map"] += 1
                    newest = self.map_pages.get(oob.lba)
                    if newest is None or newest[0] <= beat.seq:
                        self.map_pages[oob.lba] = (beat.seq, beat.sb)
                elif oob.kind == OOB_SUMMARY:
                    self.counts["summary"] += 1
                else:
                    self.counts["pad"] += 1

    def _count_erase(self, op):
        sb = op.beats[0].sb
        dies = self.erase_progress.setdefault(sb, set())
        dies.add(op.die)
        if len(dies) == self.geometry.dies:
            self.erase_round.pop(sb, None)
            self.counts["erases"] += 1
            self.erase_counts[sb] += 1
            if sb in self.programmed_sbs:
                self.counts["victim_erases"] += 1
                self.programmed_sbs.discard(sb)
            self.erase_progress[sb] = set()

    # State queries

    def unit_at(self, die, plane, sb, page, unit):
        if die >= self.geometry.dies or plane >= self.geometry.planes:
            return None
        block = self.blocks.get((die, plane, sb))
        if block is None:
            return None
        records = block.pages.get(page)
        if not isinstance(records, list):
            return None
        return records[unit]

    def idle(self):
        return not self.in_flight and self.partial is None and not self.outbox

    def outstanding(self):
        return len(self.in_flight)

    def late_group_limit(self):
        """Die groups of a superblock that may still be offered after its failed program."""
        return self.geometry.dies + LATE_GROUPS_BEYOND_DIES

    def retired_sbs(self):
        """Superblocks that failed a program or an erase since the last reset."""
        return set(self.failed_program_sbs) | set(self.failed_erase_sbs)

    def die_time(self):
        """Busy cycles by kind, summed over dies, the running operations included."""
        total = dict.fromkeys(DIE_TIME_KINDS, 0)
        for die in range(self.geometry.dies):
            for kind in DIE_TIME_KINDS:
                total[kind] += self.die_busy[die][kind]
            op = self.die_current[die]
            if op is not None and op.started is not None:
                total[op.kind_name] += max(0, min(self.cycle, op.done_at) - op.started)
        return total

    def map_page_counts(self):
        """Directory entries per superblock: the newest programmed page of every segment."""
        counts = [0] * self.geometry.superblocks
        for _, sb in self.map_pages.values():
            counts[sb] += 1
        return counts

    def is_durable(self, content):
        return content in self.durable

    def reset(self):
        """The block was reset. Operations already issued run on."""
        self.epoch += 1
        self.programmed_sbs = set()
        self.counts = dict.fromkeys(self.counts, 0)
        self.failed_program_sbs = {}
        self.failed_erase_sbs = {}
        self.oob_walk_groups = set()
        self.unreadable_in_walks = {}
        self.erase_round = {}
        self.erase_counts = [0] * self.geometry.superblocks
        self.relocations = []
        self.host_read_records = set()
        self.failed_page_reads = []
        self.late_programs = []
        self.late_groups = {}
        self.content_log = {}
        self.map_pages = {}
        self.data_programmed = set()
        self.erase_progress = {}
        self.seqs_issued = set()
        self.die_last_seq = [0] * self.geometry.dies
        self.partial = None

    # Failure injection

    def fail_program_when(self, predicate, count=1):
        """Fail the next count programs for which predicate(op) holds."""
        left = [count]

        def rule(op):
            if left[0] <= 0 or not predicate(op):
                return False
            left[0] -= 1
            return True
        self.fail_program_rules.append(rule)
        return left

    def fail_erase_when(self, predicate, count=1):
        """Fail the next count erases for which predicate(op) holds."""
        left = [count]

        def rule(op):
            if left[0] <= 0 or not predicate(op):
                return False
            left[0] -= 1
            return True
        self.fail_erase_rules.append(rule)
        return left

    def fail_next_program(self, die=None):
        return self.fail_program_when(lambda op: die is None or op.die == die)

    def fail_next_erase(self, die=None):
        return self.fail_erase_when(lambda op: die is None or op.die == die)

    def fault_slot_read_when(self, predicate, mode, count=1):
        """Answer the next count SLOT_READs for which predicate(op) holds with a fault.

        mode "fail" sends the page and a completion with every fail bit set, and "missing"
        sends the page without its middle beat and a completion without failure.
        """
        left = [count]

        def rule(op):
            if left[0] <= 0 or not predicate(op):
                return None
            left[0] -= 1
            return mode
        self.slot_read_fault_rules.append(rule)
        return left

    def fail_read_when(self, predicate, count=1):
        """Fail the next count units of READs for which predicate(op, beat, unit) holds.

        Only that read of the unit fails, and later reads return it as programmed.
        """
        left = [count]

        def rule(op, beat, unit):
            if left[0] <= 0 or not predicate(op, beat, unit):
                return False
            left[0] -= 1
            return True
        self.fail_read_rules.append(rule)
        return left

    def fail_read(self, die, plane, sb, page, unit):
        self.fail_read_units.add((die, plane, sb, page, unit))

    def corrupt_read(self, die, plane, sb, page, unit):
        """Return the unit's OOB with the LBA's low bit flipped."""
        self.corrupt_read_units.add((die, plane, sb, page, unit))

    def history_of(self, content):
        """Programs and erases of the units that held content, oldest first."""
        return self.content_log.get(content, [])

    def locate(self, content):
        """(die, plane, sb, page, unit) of every programmed unit holding content."""
        found = []
        for (die, plane, sb), block in self.blocks.items():
            for page, records in block.pages.items():
                if isinstance(records, list):
                    for unit, record in enumerate(records):
                        if record.content == content:
                            found.append((die, plane, sb, page, unit))
        return found

    # End of test

    def check_sequence(self):
        """Once the flash side is idle, the numbers issued since reset run from 1 without a gap."""
        if self.seqs_issued and max(self.seqs_issued) != len(self.seqs_issued):
            missing = sorted(set(range(1, max(self.seqs_issued) + 1)) - self.seqs_issued)
            self.violation(f"PROGRAM sequence numbers {missing[:8]} never issued")
        return len(self.seqs_issued)

    def check_summaries(self):
        """Compare every programmed summary with the units it lists."""
        geometry = self.geometry
        checked = 0
        for (sb, group), (beats, epoch) in sorted(self.summaries.items()):
            if epoch != self.epoch:
                continue
            words = [word for beat in beats for word in split_beat(beat)]
            base = group * SUMMARY_GROUP_UNITS
            for index in range(1023):
                offset = base + index
                if offset >= geometry.units_per_sb:
                    if words[index] != summary_word(2):
                        self.violation(f"summary of sb {sb}: word {index} past the end is "
                                       f"{words[index]:#x}")
                    continue
                if geometry.is_summary_offset(offset):
                    continue
                page, die, plane, unit = geometry.location(offset)
                record = self.unit_at(die, plane, sb, page, unit)
                if record is None:
                    self.violation(f"summary of sb {sb} lists offset {offset}, which was "
                                   f"never programmed")
                kind = {OOB_DATA: 0, OOB_MAP: 1, OOB_PAD: 3}.get(record.oob.kind)
                if kind is None:
                    self.violation(f"summary of sb {sb}: offset {offset} holds a summary")
                expected = summary_word(kind, record.oob.lba if kind != 3 else 0)
                if words[index] != expected:
                    self.violation(f"summary of sb {sb}: word {index} is {words[index]:#x}, "
                                   f"unit holds {expected:#x}")
            if words[1023] != summary_header(sb, group):
                self.violation(f"summary of sb {sb}: header word is {words[1023]:#x}")
            checked += 1
        return checked
