"""Host-held map model."""

from functools import lru_cache

from cryptography.hazmat.primitives import hashes, hmac

from .encodings import (HMENTRY, L2P, L2P_MAPPED, ST_NO_SLOT, ST_OK, ST_ROTATE_KEY,
                        SUBREGION_LBAS)

SLOTS = 64
KEY_BYTES = 32
GENERATION_LAST = 65_535
FIELD_MASK = 0xFFFF
HINT_THRESHOLD_RESET = 1024

# Key states as STATUS shows them
KEY_UNSET, KEY_LOADED, KEY_ROTATING = range(3)

# Check outcomes, in check order, and the counter of each fallback reason
PASS = "PASS"
TAG, TYPE, SUBREGION, DIRTY, OOB, DISABLED = "TAG", "TYPE", "SUBREGION", "DIRTY", "OOB", "DISABLED"
REASONS = (TAG, TYPE, SUBREGION, DIRTY, OOB, DISABLED)
REASON_COUNTERS = {reason: f"FALLBACK_{reason}" for reason in REASONS}

# Dirty bit states. A pending bit is set before the response of the command that owns it,
# and a maybe bit may or may not be set, because its set raced a clear of the slot or a
# relocation CAS whose time the ports do not show.
SET = "set"
MAYBE = "maybe"
GC_OWNER = "gc"


class HostMapError(AssertionError):
    pass


@lru_cache(maxsize=1 << 16)
def entry_mac(key, nonce, lba, epoch, generation, l2p):
    """First 8 bytes of HMAC-SHA-256 over nonce, LBA, epoch, generation and L2P entry."""
    message = (nonce.to_bytes(4, "big") + lba.to_bytes(4, "big") + epoch.to_bytes(2, "big")
               + generation.to_bytes(2, "big") + l2p.to_bytes(4, "big"))
    signer = hmac.HMAC(key, hashes.SHA256())
    signer.update(message)
    return int.from_bytes(signer.finalize()[:8], "big")


def key_words(key):
    """KEY0 to KEY7 register values, key byte 0 in KEY0 bits 31:24."""
    if len(key) != KEY_BYTES:
        raise HostMapError(f"key of {len(key)} bytes, expected {KEY_BYTES}")
    return [int.from_bytes(key[4 * index:4 * index + 4], "big") for index in range(8)]


def sign(key, nonce, lba, epoch, generation, l2p):
    """A whole hmentry_t word signed with key and nonce."""
    mac = entry_mac(key, nonce, lba, epoch, generation, l2p)
    return HMENTRY.pack(mac=mac, epoch=epoch, generation=generation, l2p=l2p)


def split_entry(word):
    return HMENTRY.unpack(word)


def subregion_of(lba):
    return lba // SUBREGION_LBAS


class Slot:
    """One active subregion slot."""

    def __init__(self, subregion, generation):
        self.subregion = subregion
        self.generation = generation
        self.bits = {}
        self.hint = None
        self.due_cycle = None

    def copy(self):
        other = Slot(self.subregion, self.generation)
        other.bits = {lba: state if isinstance(state, str) else set(state)
                      for lba, state in self.bits.items()}
        other.hint = self.hint
        other.due_cycle = self.due_cycle
        return other

    def possible_count(self):
        return len(self.bits)

    def certain_count(self):
        return sum(1 for state in self.bits.values() if state == SET)


class HostMapState:
    """Key, epoch, generation counter and slots at one point of the command order."""

    def __init__(self):
        self.key = None
        self.nonce = None
        self.epoch = 0
        self.next_generation = 0
        self.exhausted = False
        self.slots = [None] * SLOTS

    def copy(self):
        other = HostMapState()
        other.key = self.key
        other.nonce = self.nonce
        other.epoch = self.epoch
        other.next_generation = self.next_generation
        other.exhausted = self.exhausted
        other.slots = [slot.copy() if slot is not None else None for slot in self.slots]
        return other

    @property
    def loaded(self):
        return self.key is not None

    def slot_of(self, subregion):
        for index, slot in enumerate(self.slots):
            if slot is not None and slot.subregion == subregion:
                return index
        return None

    def rotate(self, key, nonce):
        self.key = bytes(key)
        self.nonce = nonce
        self.epoch = (self.epoch + 1) & FIELD_MASK
        self.next_generation = 1
        self.exhausted = False
        self.slots = [None] * SLOTS

    def export(self, subregion):
        """Status, slot and generation of an EXPORT, applied to this state."""
        if not self.loaded or self.exhausted:
            return ST_ROTATE_KEY, None, None
        index = self.slot_of(subregion)
        if index is None:
            free = [number for number, slot in enumerate(self.slots) if slot is None]
            if not free:
                return ST_NO_SLOT, None, None
            index = free[0]
        generation = self.next_generation
        if generation == GENERATION_LAST:
            self.exhausted = True
        self.next_generation = (generation + 1) & FIELD_MASK
        old = self.slots[index]
        slot = Slot(subregion, generation)

        # A set still owed by a command in flight may land after the clear
        if old is not None:
            for lba, state in old.bits.items():
                if state != SET:
                    slot.bits[lba] = MAYBE
        self.slots[index] = slot
        return ST_OK, index, generation

    def deactivate(self, subregion):
        index = self.slot_of(subregion)
        if index is not None:
            self.slots[index] = None
        return index

    def dirty(self, lba, owner, raced):
        """A write, unmap (owner its command) or GC move (GC_OWNER) of the LBA."""
        index = self.slot_of(subregion_of(lba))
        if index is None:
            return None
        slot = self.slots[index]
        state = slot.bits.get(lba)
        if state == SET:
            return index
        if raced or state == MAYBE:
            slot.bits[lba] = MAYBE
        elif state is None:
            slot.bits[lba] = {owner}
        else:
            state.add(owner)
        return index

    def settle(self, owner):
        """Every set owed by owner has happened."""
        for slot in self.slots:
            if slot is None:
                continue
            for lba, state in slot.bits.items():
                if isinstance(state, set) and owner in state:
                    state.discard(owner)
                    if not state:
                        slot.bits[lba] = SET

    def dirty_outcomes(self, lba, slot):
        """Whether a check reads the bit set: a subset of {True, False}."""
        state = slot.bits.get(lba)
        if state is None:
            return {False}
        if state == SET:
            return {True}
        if state == MAYBE:
            return {True, False}
        # A write or unmap of the LBA is ordered ahead of the read, a GC move is not
        if state - {GC_OWNER}:
            return {True}
        return {True, False}

    def check(self, lba, word):
        """Outcomes of the first four checks of an HMREAD: reasons, or (PASS, PPA)."""
        entry = split_entry(word)
        if not self.loaded or entry["epoch"] != self.epoch or entry["mac"] != entry_mac(
                self.key, self.nonce, lba, entry["epoch"], entry["generation"], entry["l2p"]):
            return {TAG}
        l2p = L2P.unpack(entry["l2p"])
        if l2p["kind"] != L2P_MAPPED:
            return {TYPE}
        index = self.slot_of(subregion_of(lba))
        if index is None or self.slots[index].generation != entry["generation"]:
            return {SUBREGION}
        outcomes = set()
        for dirty in self.dirty_outcomes(lba, self.slots[index]):
            outcomes.add(DIRTY if dirty else (PASS, l2p["value"]))
        return outcomes


class HostMapModel:
    """The host-held map over the command order, with the states a check may still see.

    EXPORT, DEACTIVATE and key rotation take effect at some point between their
    acceptance (or the CTRL.ROTATE write) and their end, so the model keeps the state
    before each one that has not ended. A check may see any state from its acceptance
    to its response, except that a read accepted during a rotation waits for its end.
    """

    def __init__(self, threshold=HINT_THRESHOLD_RESET):
        self.states = [(None, HostMapState())]
        self.threshold = threshold
        self.rotating = None
        self.optional_hints = []
        self.hints_sent = []

    @property
    def current(self):
        return self.states[-1][1]

    # Commands that change the state

    def _push(self, command_id, state):
        self.states.append((command_id, state))

    def export(self, command_id, subregion, in_flight=()):
        """EXPORT of a subregion. in_flight lists LBAs whose WRITE or UNMAP is in flight."""
        state = self.current.copy()
        before = self.current.slot_of(subregion)
        status, index, generation = state.export(subregion)
        if status == ST_OK:
            self._drop_hint(before, command_id)

            # Their sets may land after the clear, also where the subregion had no slot
            for lba in in_flight:
                if subregion_of(lba) == subregion:
                    state.slots[index].bits[lba] = MAYBE
        self._push(command_id, state)
        return status, index, generation, state

    def deactivate(self, command_id, subregion):
        state = self.current.copy()
        index = state.deactivate(subregion)
        if index is not None:
            self._drop_hint(index, command_id)
        self._push(command_id, state)
        return index

    def rotate(self, command_id, key, nonce):
        state = self.current.copy()
        for index, slot in enumerate(self.current.slots):
            if slot is not None:
                self._drop_hint(index, command_id)
        state.rotate(key, nonce)
        self._push(command_id, state)
        self.rotating = command_id
        return state

    def _drop_hint(self, before, command_id):
        """A pending hint of a slot that is cleared or freed may still leave until then."""
        if before is None:
            return
        slot = self.current.slots[before]
        if slot is not None and slot.hint in ("possible", "due"):
            self.optional_hints.append((slot.subregion, command_id))

    def end(self, command_id):
        """A command has ended, so no state before it can be seen any more."""
        for position, (owner, _) in enumerate(self.states):
            if owner == command_id and position > 0:
                self.states = [(None, self.states[position][1])] + self.states[position + 1:]
                break
        self.optional_hints = [item for item in self.optional_hints if item[1] != command_id]
        if self.rotating == command_id:
            self.rotating = None

    # Dirty bits

    def dirty(self, lba, owner, maybe=False):
        """Apply a set to every state that may be current."""
        raced = maybe
        for position, (command_id, state) in enumerate(self.states):
            if position > 0 and command_id is not None:
                previous = self.states[position - 1][1]
                subregion = subregion_of(lba)
                if previous.slot_of(subregion) is not None or state.slot_of(subregion) is not None:
                    old = previous.slot_of(subregion)
                    new = state.slot_of(subregion)
                    if old != new or (new is not None and
                                      state.slots[new].generation != previous.slots[old].generation):
                        raced = True
            state.dirty(lba, owner, raced)
        self._update_hint(lba)
        self._update_waiting_hint(lba)

    def _update_waiting_hint(self, lba):
        """A slot that an accepted EXPORT, DEACTIVATE or rotation has not yet changed still
        counts its sets, so its hint may leave until that command ends."""
        subregion = subregion_of(lba)
        for position in range(len(self.states) - 1):
            state = self.states[position][1]
            index = state.slot_of(subregion)
            if index is None:
                continue
            slot = state.slots[index]
            later = self.states[position + 1][1].slot_of(subregion)
            if later == index and self.states[position + 1][1].slots[later].generation == slot.generation:
                continue
            if slot.hint is None and slot.possible_count() > self.threshold:
                slot.hint = "possible"
                self.optional_hints.append((subregion, self.states[position + 1][0]))

    def settle(self, owner, cycle):
        for _, state in self.states:
            state.settle(owner)
        for index, slot in enumerate(self.current.slots):
            if slot is not None:
                self._update_slot_hint(slot, cycle)

    def _update_hint(self, lba):
        index = self.current.slot_of(subregion_of(lba))
        if index is not None:
            self._update_slot_hint(self.current.slots[index], None)

    def _update_slot_hint(self, slot, cycle):
        if slot.hint in ("sent",):
            return
        if slot.hint != "due" and cycle is not None and slot.certain_count() > self.threshold:
            slot.hint = "due"
            slot.due_cycle = cycle
        elif slot.hint is None and slot.possible_count() > self.threshold:
            slot.hint = "possible"

    # Hints seen on responses

    def response_hint(self, hint_valid, subregion, offered):
        """Check the hint field of a response offered at cycle offered. Returns an error."""
        due = [(index, slot) for index, slot in enumerate(self.current.slots)
               if slot is not None and slot.hint == "due" and slot.due_cycle is not None
               and slot.due_cycle < offered]
        if not hint_valid:
            if due:
                return (f"response offered at cycle {offered} carries no hint, but a hint for "
                        f"subregion {due[0][1].subregion} is pending since cycle "
                        f"{due[0][1].due_cycle}")
            return None
        index = self.current.slot_of(subregion)
        slot = self.current.slots[index] if index is not None else None
        if slot is not None and slot.hint in ("possible", "due"):
            lower = [item for item in due if item[0] < index]
            if lower:
                return (f"hint for subregion {subregion} (slot {index}) leaves ahead of the "
                        f"pending hint of subregion {lower[0][1].subregion} (slot {lower[0][0]})")
            slot.hint = "sent"
            self.hints_sent.append(subregion)
            return None
        for position, (optional, command_id) in enumerate(self.optional_hints):
            if optional == subregion:
                del self.optional_hints[position]
                self.hints_sent.append(subregion)
                return None
        return f"hint for subregion {subregion}, which has no dirty count past the threshold"

    def undelivered(self):
        """Hints that must have left by now."""
        return [slot.subregion for slot in self.current.slots
                if slot is not None and slot.hint == "due"]

    # Checks

    def check(self, lba, word, accepted_in_rotation=False):
        """Outcomes of the first four checks over every state the read may see."""
        states = self.states
        if accepted_in_rotation and self.rotating is not None:
            for position, (command_id, _) in enumerate(states):
                if command_id == self.rotating:
                    states = states[position:]
                    break
        outcomes = set()
        for _, state in states:
            outcomes |= state.check(lba, word)
        return outcomes

    # Registers

    def key_state(self):
        if self.rotating is not None:
            return KEY_ROTATING
        return KEY_LOADED if self.current.loaded else KEY_UNSET
