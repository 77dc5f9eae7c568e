"""Reference model of the map unit as seen at its ports."""

from collections import Counter

from map_ports import (LOST, UNMAPPED, buffered, entry_kind, entry_value, mapped, ppa_sb,
                       show_entry)
from model.encodings import L2P_MAPPED

LOOKUP, WRITE, UNMAP, CAS, GCHK, XRD, SNAP, LOSE = ("LOOKUP", "WRITE", "UNMAP", "CAS", "GCHK",
                                                   "XRD", "SNAP", "LOSE")
READ_ONLY_KINDS = (LOOKUP, GCHK, XRD, SNAP)

# Largest set of unsettled operations on one LBA that the order search takes
MAX_BATCH = 16


class MapMismatch(AssertionError):
    """The unit's ports disagree with the model."""


class Op:
    """One access to one L2P entry, with the cycles that bound its application.

    inv is the cycle the request was taken, resp the cycle its result was seen.
    The access took effect somewhere in between, so an access whose resp is
    before another's inv was applied first. keys holds the cycles of outputs
    that leave in pipeline order, one stream each, so two accesses with a key
    of the same stream were applied in the order of those keys.
    """

    __slots__ = ("kind", "port", "lba", "inv", "resp", "args", "result", "done", "note", "keys")

    def __init__(self, kind, port, lba, inv, args=None, note=""):
        self.kind = kind
        self.port = port
        self.lba = lba
        self.inv = inv
        self.resp = None
        self.args = args or {}
        self.result = None
        self.done = False
        self.note = note
        self.keys = {}

    def apply(self, value):
        """Return (consistent, value after) for this access applied to value."""
        kind = self.kind
        if kind == LOOKUP or kind == XRD or kind == SNAP:
            return self.result == value, value
        if kind == WRITE:
            return True, buffered(self.args["wbi"])
        if kind == UNMAP:
            return True, UNMAPPED
        if kind == CAS:
            hit = value == self.args["expect"]
            if hit != bool(self.result):
                return False, value
            return True, (self.args["new"] if hit else value)
        if kind == GCHK:
            return bool(self.result) == (value == mapped(self.args["ppa"])), value
        if kind == LOSE:
            return True, LOST
        raise ValueError(kind)

    def __str__(self):
        text = f"{self.kind}"
        if self.port:
            text += f"@{self.port}"
        args = self.args
        if self.kind == WRITE:
            text += f"(wbi={args['wbi']})"
        elif self.kind == CAS:
            text += f"(expect={show_entry(args['expect'])} new={show_entry(args['new'])})"
        elif self.kind == GCHK:
            text += f"(ppa={args['ppa']:#x})"
        text += f" taken {self.inv} seen {self.resp}"
        if self.kind in (LOOKUP, XRD, SNAP):
            text += f" -> {show_entry(self.result)}"
        elif self.kind in (CAS, GCHK):
            text += f" -> {self.result}"
        if self.note:
            text += f" [{self.note}]"
        return text


class LbaState:
    __slots__ = ("values", "ops", "last_batch")

    def __init__(self):
        self.values = frozenset([UNMAPPED])
        self.ops = []
        self.last_batch = []


class MapModel:
    """L2P entries, directory, valid counts and read epochs of the map unit.

    The order in which requests from different ports reach one entry is not
    visible, so every entry keeps the accesses not yet settled and accepts
    any order that respects the taken and seen cycles and each port's own
    order, and that explains every result.
    """

    def __init__(self, geometry, map_page_units=1, watch=None):
        self.geometry = geometry
        self.watch = watch
        self.seg_entries = geometry.seg_entries
        self.map_page_units = map_page_units
        self.reset()

    def reset(self):
        self.lbas = {}
        self.to_settle = set()
        self.settled_ops = 0
        self.orders_searched = 0
        self.directory = {}
        self.directory_history = {}
        self.flash_pages = {}
        self.leaked = Counter()
        self.reported = Counter()
        self.reported_pages = Counter()
        self.vdelta_count = 0
        self.epoch = 0
        self.epoch_count = [0, 0]
        self.map_loss = False
        self.lost_segments = []

    # Entries

    def state(self, lba):
        state = self.lbas.get(lba)
        if state is None:
            state = LbaState()
            self.lbas[lba] = state
        return state

    def begin(self, kind, port, lba, cycle, note="", **args):
        op = Op(kind, port, lba, cycle, args, note)
        if self.watch is not None and kind != SNAP and self.watch(lba):
            self.watch(lba, f"cycle {cycle}: {kind} of LBA {lba} taken {args or ''} {note}")
        state = self.state(lba)
        state.ops.append(op)
        if len(state.ops) > MAX_BATCH:
            raise MapMismatch(f"LBA {lba}: more than {MAX_BATCH} accesses without a quiet "
                              f"cycle, which the testbench must not cause:\n"
                              + "\n".join(f"  {op}" for op in state.ops))
        return op

    def finish(self, op, cycle, result=None):
        if op.resp is None:
            op.resp = cycle
        op.result = result
        op.done = True
        self.to_settle.add(op.lba)
        if self.watch is not None and op.kind != SNAP and self.watch(op.lba):
            self.watch(op.lba, f"cycle {cycle}: {op}")

    def busy(self, lba):
        """Number of accesses to lba not yet settled."""
        state = self.lbas.get(lba)
        return len(state.ops) if state else 0

    def value(self, lba):
        """The entry if it is settled and unique, else None."""
        state = self.lbas.get(lba)
        if state is None:
            return UNMAPPED
        if state.ops or len(state.values) != 1:
            return None
        return next(iter(state.values))

    def settle(self):
        for lba in list(self.to_settle):
            state = self.lbas[lba]
            if all(op.done for op in state.ops):
                self._settle(lba, state)
        self.to_settle.clear()

    def _settle(self, lba, state):
        ops = state.ops
        if not ops:
            return
        count = len(ops)
        before = [0] * count
        for later in range(count):
            for earlier in range(count):
                if earlier == later:
                    continue
                first, second = ops[earlier], ops[later]
                if first.resp < second.inv or (first.port is not None
                                               and first.port == second.port
                                               and first.inv < second.inv):
                    before[later] |= 1 << earlier
                    continue
                for stream, key in first.keys.items():
                    if stream in second.keys and key < second.keys[stream]:
                        before[later] |= 1 << earlier
                        break
        layer = {0: set(state.values)}
        for _ in range(count):
            following = {}
            for placed, values in layer.items():
                for index in range(count):
                    if placed >> index & 1 or before[index] & ~placed:
                        continue
                    for value in values:
                        consistent, after = ops[index].apply(value)
                        if consistent:
                            following.setdefault(placed | 1 << index, set()).add(after)
            layer = following
            if not layer:
                break
        self.orders_searched += 1
        finals = layer.get((1 << count) - 1)
        if not finals:
            lines = [f"LBA {lba} (segment {lba // self.seg_entries}): no order of these "
                     f"accesses explains their results, entry before them "
                     + " or ".join(show_entry(value) for value in sorted(state.values))]
            lines += [f"  {op}" for op in ops]
            raise MapMismatch("\n".join(lines))
        state.values = frozenset(finals)
        state.last_batch = ops if len(finals) > 1 else []
        state.ops = []
        self.settled_ops += count

    def unsettled(self):
        return [lba for lba, state in self.lbas.items() if state.ops]

    def ambiguous(self):
        return [lba for lba, state in self.lbas.items() if len(state.values) != 1]

    def segment_entries(self, segment):
        """Settled entries of one segment, or None where an entry is not settled."""
        base = segment * self.seg_entries
        return [self.value(base + index) for index in range(self.seg_entries)]

    # Directory and map pages

    def directory_entry(self, segment):
        return self.directory.get(segment)

    def segment_of_page(self, ppa):
        for segment, current in self.directory.items():
            if current == ppa:
                return segment
        return None

    def writeback_done(self, segment, ppa, content, cycle):
        old = self.directory.get(segment)
        self.directory[segment] = ppa
        self.directory_history.setdefault(segment, []).append((cycle, ppa))
        self.flash_pages[ppa] = list(content)
        return old

    def directory_changed_since(self, segment, cycle):
        return any(when >= cycle for when, _ in self.directory_history.get(segment, []))

    def replace_page(self, segment, content):
        """The flash now holds content for a segment that is neither cached nor busy.

        The unit reports no count change for entries it reads from flash, so the
        difference between the pages stays in the leaked counts.
        """
        ppa = self.directory[segment]
        for entry in self.flash_pages[ppa]:
            if entry_kind(entry) == L2P_MAPPED:
                self.leaked[ppa_sb(entry_value(entry))] += 1
        for entry in content:
            if entry_kind(entry) == L2P_MAPPED:
                self.leaked[ppa_sb(entry_value(entry))] -= 1
        self.flash_pages[ppa] = list(content)
        base = segment * self.seg_entries
        for index, entry in enumerate(content):
            state = self.state(base + index)
            if state.ops:
                raise MapMismatch(f"LBA {base + index} is busy while its page is replaced")
            state.values = frozenset([entry])

    def lose_segment(self, segment):
        """A failed map read drops the counts of every entry of the page it read."""
        ppa = self.directory.get(segment)
        page = self.flash_pages.get(ppa) if ppa is not None else None
        if page is not None:
            for entry in page:
                if entry_kind(entry) == L2P_MAPPED:
                    self.leaked[ppa_sb(entry_value(entry))] += 1
        self.map_loss = True
        self.lost_segments.append(segment)

    # Valid counts

    def vdelta(self, fields):
        self.vdelta_count += 1
        amount = fields["amount"]
        if fields.get("map_page", 0):
            # A directory move counts one map page, whatever the page's size in units
            if amount != 1:
                raise MapMismatch(f"map page move reported with amount {amount}, not 1")
            if fields["dec_valid"]:
                self.reported_pages[fields["dec_sb"]] -= 1
                if self.reported_pages[fields["dec_sb"]] < 0:
                    raise MapMismatch(f"map page count of superblock {fields['dec_sb']} went "
                                      f"below zero by the moves reported so far")
            if fields["inc_valid"]:
                self.reported_pages[fields["inc_sb"]] += 1
            return
        if fields["dec_valid"]:
            self.reported[fields["dec_sb"]] -= amount
            if self.reported[fields["dec_sb"]] < min(0, self.leaked[fields["dec_sb"]]):
                raise MapMismatch(f"valid count of superblock {fields['dec_sb']} went below "
                                  f"zero by the deltas reported so far")
        if fields["inc_valid"]:
            self.reported[fields["inc_sb"]] += amount

    def expected_counts(self):
        """Valid counts: the L2P entries pointing into each superblock, plus leaked ones."""
        counts = Counter()
        for lba, state in self.lbas.items():
            if state.ops or len(state.values) != 1:
                raise MapMismatch(
                    f"LBA {lba} is not settled at a count check: entry "
                    + " or ".join(show_entry(value) for value in sorted(state.values))
                    + "".join(f"\n  {op}" for op in state.ops + state.last_batch))
            value = next(iter(state.values))
            if entry_kind(value) == L2P_MAPPED:
                counts[ppa_sb(entry_value(value))] += 1
        counts.update(self.leaked)
        return counts

    def expected_pages(self):
        """Map page counts: the directory entries pointing into each superblock."""
        return Counter(ppa_sb(ppa) for ppa in self.directory.values())

    def check_counts(self):
        expected = self.expected_counts()
        pages = self.expected_pages()
        wrong = []
        for sb in sorted(set(expected) | set(self.reported)):
            if expected[sb] != self.reported[sb]:
                wrong.append(f"superblock {sb}: deltas sum to {self.reported[sb]}, "
                             f"model counts {expected[sb]}")
        for sb in sorted(set(pages) | set(self.reported_pages)):
            if pages[sb] != self.reported_pages[sb]:
                wrong.append(f"superblock {sb}: map page moves sum to "
                             f"{self.reported_pages[sb]}, directory holds {pages[sb]}")
        if wrong:
            raise MapMismatch("counts disagree: " + "; ".join(wrong[:8]))
        return sum(expected.values()) + self.map_page_units * sum(pages.values())

    # Read epochs

    def join(self, epoch):
        self.epoch_count[epoch] += 1

    def leave(self, epoch):
        if self.epoch_count[epoch] <= 0:
            raise MapMismatch(f"testbench left epoch {epoch} more often than it joined")
        self.epoch_count[epoch] -= 1

    def flip(self):
        self.epoch ^= 1

    @property
    def old_epoch_count(self):
        return self.epoch_count[self.epoch ^ 1]


class LruModel:
    """Exact replacement over the cache slots for requests applied one at a time."""

    def __init__(self, slots=16):
        self.slots = slots
        self.order = []
        self.dirty = set()

    def access(self, segment, modifies, in_flight=()):
        """Apply one access and return (hit, victim segment or None, victim was dirty).

        A dirty segment whose earlier writeback is still in flight (in_flight) is
        passed over as a victim.
        """
        hit = segment in self.order
        victim = None
        victim_dirty = False
        if hit:
            self.order.remove(segment)
        elif len(self.order) >= self.slots:
            victim = next(other for other in self.order
                          if not (other in self.dirty and other in in_flight))
            self.order.remove(victim)
            victim_dirty = victim in self.dirty
            self.dirty.discard(victim)
        self.order.append(segment)
        if modifies:
            self.dirty.add(segment)
        return hit, victim, victim_dirty
