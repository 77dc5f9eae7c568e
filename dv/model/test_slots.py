"""Slot model unit tests."""

import pytest

from model.encodings import POOL_GC, POOL_HOST, POOL_META, BufferSlot
from model.slots import HostSlotAllocator, SlotError, SlotStore, ZERO, data_signature


def test_allocator_wraps_and_skips_busy_slots():
    allocator = HostSlotAllocator(size=16)
    first = allocator.allocate(10, "a")
    second = allocator.allocate(4, "b")
    assert (first, second) == (0, 10)
    assert allocator.allocate(4, "c") is None
    for index in range(10):
        allocator.release(index)
    third = allocator.allocate(4, "c")
    assert third == 14
    assert [allocator.owner[index] for index in (14, 15, 0, 1)] == ["c"] * 4


def test_allocator_respects_pins():
    allocator = HostSlotAllocator(size=8)
    allocator.pin(2)
    assert allocator.allocate(4, "a") == 3
    allocator.unpin(2)
    with pytest.raises(SlotError):
        allocator.unpin(2)
    with pytest.raises(SlotError):
        allocator.release(0)


def test_store_pools_and_metadata_frames():
    store = SlotStore()
    store.put(BufferSlot(POOL_HOST, 4095), data_signature(3, 1))
    store.put(BufferSlot(POOL_GC, 15), ZERO)
    assert store.get(BufferSlot(POOL_HOST, 4095)) == data_signature(3, 1)
    assert store.get(BufferSlot(POOL_GC, 15)) == ZERO
    with pytest.raises(SlotError):
        store.get(BufferSlot(POOL_GC, 16))
    store.meta_frame(9, list(range(512)))
    assert store.get(BufferSlot(POOL_META, 9 * 4 + 1))[1][0] == 256
    assert store.get(BufferSlot(POOL_META, 9 * 4 + 2)) is None
    with pytest.raises(SlotError):
        store.meta_frame(9, list(range(100)))
