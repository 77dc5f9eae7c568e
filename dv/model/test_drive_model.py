"""Drive model unit tests."""

import itertools
import random

import pytest

from model.drive_model import (COLD, GC, HOST, K_HOST, K_MAP, K_PAD, K_RELOC, K_SUMMARY, MAP,
                               SB_CLOSED, SB_FREE, SB_VICTIM, DriveModel, ModelStall, Settings,
                               SummaryGroup, Writeback, erase_factor_for, predict_write_target,
                               ratio_geometry, write_target_workload)
from model.encodings import Geometry


def sequential(lbas, length=1, phase=0):
    for lba in range(0, lbas, length):
        yield lba, min(length, lbas - lba), phase


def uniform(rng, lbas, count, phase=0):
    for _ in range(count):
        yield rng.randrange(lbas), 1, phase


def test_workload_fills_then_writes_at_random():
    items = write_target_workload(seed=3)
    first = [next(items) for _ in range(96)]
    assert [item[0] for item in first] == list(range(0, 24576, 256))
    assert all(item[1] == 256 and item[2] == 0 for item in first)
    second = [next(items) for _ in range(24576)]
    assert sorted(item[0] for item in second) == list(range(24576))
    assert {item[1:] for item in second} == {(1, 1)}
    third = next(items)
    assert third[1:] == (1, 2)
    again = write_target_workload(seed=3)
    assert [next(again) for _ in range(24673)][-1] == third


def test_reset_pool_erases_the_first_two_ahead():
    model = DriveModel()
    assert list(model.pool) == list(range(64))
    model.drain()
    assert model.erased[0] and model.erased[1] and not model.erased[2]
    assert model.counters["erases"] == 2


def test_sequential_fill_takes_pool_in_order_and_writes_summaries():
    model = DriveModel()
    model.run(sequential(5110, 256), 10 ** 6)
    model.drain()
    assert model.host_written == 5110
    assert model.counters["victims"] == 0

    # Ten superblocks of 511 data units each, taken from the pool head in order
    assert model.programmed[K_HOST] == 5110
    assert model.programmed[K_SUMMARY] == 10
    assert [model.state[sb] for sb in range(10)] == [SB_CLOSED] * 10
    assert list(model.pool)[:2] == [10, 11] and len(model.pool) == 54
    assert all(model.erased[sb] for sb in (10, 11))
    model.check()


def test_host_stream_keeps_off_the_reserve():
    settings = Settings(gc_start=0, gc_stop=0)
    model = DriveModel(settings=settings)
    units = 62 * model.data_units
    workload = itertools.chain(sequential(24576, 256), sequential(24576, 256))
    with pytest.raises(ModelStall, match="pool 3"):
        model.run(workload, units)
    assert len(model.pool) == model.settings.gc_reserve == 3
    assert model.streams[HOST].sb is None


def test_lru_evicts_the_least_recent_and_writes_back_dirty_slots():
    model = DriveModel()
    model.drain()
    for segment in range(16):
        model._reference(segment, dirty=segment % 2 == 0)
    model._reference(0, dirty=False)
    model._reference(16, dirty=False)
    assert 1 not in model.cache and 0 in model.cache
    assert model.counters["writebacks"] == 0
    model._reference(17, dirty=False)
    assert 2 not in model.cache
    assert model.counters["writebacks"] == 1
    stream = model.streams[MAP]
    assert stream.sb is not None and model.streams[GC].sb is None
    assert model.contents[stream.sb][0] == (K_MAP, 2)
    assert list(model.cache)[-3:] == [0, 16, 17]


def test_full_writeback_table_stalls_the_map_pipeline():
    model = DriveModel(settings=Settings(cache_slots=2, writeback_entries=1), scale=0.01)
    model.drain()
    segment_lbas = [segment * model.geometry.seg_entries for segment in range(5)]
    workload = iter([(lba, 1, 0) for lba in segment_lbas])
    model.run(workload, 4)

    # The second dirty victim finds the table full, so the next host unit waits until
    # the padded map page is programmed
    assert model.counters["stalls"] == 1 and model._map_stalled()
    stalled_at = model.now
    model.run(workload, 1)
    assert model.now > stalled_at and model.counters["stalls"] == 2
    model.drain()
    assert not model._map_stalled()
    assert model.counters["cache_overruns"] == 0
    assert model.programmed[K_PAD] > 0
    model.check()


def test_miss_on_a_segment_in_writeback_fills_by_slot_read_without_a_pad():
    model = DriveModel()
    model.drain()
    for segment in range(17):
        model._reference(segment, dirty=True)
    group = model.writebacks[0].group
    assert not group.queued
    reads = model.counters["map_reads"]
    model._reference(0, dirty=True)
    assert not group.queued
    assert model.counters["slot_reads"] == 1 and model.counters["map_reads"] == reads
    assert model.pad_reasons == {}

    # The segment is dirty again with its writeback in flight, so it stays though least
    # recent
    for segment in range(2, 17):
        model._reference(segment, dirty=False)
    assert next(iter(model.cache)) == 0
    model._reference(17, dirty=False)
    assert 0 in model.cache and 2 not in model.cache


def closed_superblocks(model, valid):
    for sb, count in valid.items():
        model.pool.remove(sb)
        model.state[sb] = SB_CLOSED
        model.valid[sb] = count


def test_greedy_takes_fewest_valid_with_lowest_index_on_ties():
    model = DriveModel()
    closed_superblocks(model, {20: 300, 21: 120, 22: 120, 23: 500})
    model._choose_victim()
    assert model.victim.sb == 21 and model.victim.greedy
    assert model.state[21] == SB_VICTIM
    assert model.credit == 0


def test_wear_leveling_waits_for_the_interval_and_the_spread():
    settings = Settings(wl_limit=3, wl_interval=2)
    model = DriveModel(settings=settings)
    closed_superblocks(model, {20: 10, 21: 500, 22: 400})
    model.erase_count[21] = 1
    model.erase_count[22] = 2
    model.max_erase_count = 5

    # Spread 4 exceeds the limit, but two greedy victims must come first
    for expected in (20, 22):
        model._choose_victim()
        assert model.victim.sb == expected and model.victim.greedy
        model.state[expected] = SB_FREE
        model.victim = None
    model._choose_victim()
    assert model.victim.sb == 21 and not model.victim.greedy
    assert model.greedy_since_wl == 0


def test_pacing_holds_host_placement_while_credit_is_positive():
    model = DriveModel()
    model.drain()
    closed_superblocks(model, {30: 311})
    model.gc_active = True
    model._choose_victim()
    victim = model.victim
    assert model._gc_has_work()

    # Each host unit adds V, each relocation removes U - V
    model.credit = 0
    assert not model._host_held()
    model._place(HOST, K_HOST, 0, 0)
    assert model.credit == 311 and model._host_held()
    model._place(GC, K_RELOC, 1, 30 * model.units_per_sb)
    assert model.credit == 311 - (model.data_units - 311) and model._host_held()
    model._place(GC, K_RELOC, 2, 30 * model.units_per_sb + 1)
    assert model.credit < 0 and not model._host_held()
    assert victim.greedy


def test_relocation_cas_fails_after_a_host_overwrite():
    model = DriveModel()
    model.run(sequential(600, 1), 600)
    model.drain()
    location = model.l2p[5]
    assert location >= 0
    model._host_write(5)
    group = SummaryGroup(0)
    group.order = [0]
    group.relocations = [(5, location, 40 * model.units_per_sb)]
    model._commit_group(group)
    assert model.counters["cas_fails"] == 1 and model.counters["relocations"] == 0
    assert model.l2p[5] != 40 * model.units_per_sb


def test_zero_latency_steady_state_without_map_misses():
    model = DriveModel(settings=Settings(cache_slots=24), scale=0.0)
    workload = write_target_workload(seed=2)
    model.run(workload, 10 ** 9, stop_phase=1)
    model.run(workload, 10 ** 9, stop_phase=2)
    model.run(workload, 20_000)
    model.start_window()
    model.run(workload, 10_000)
    model.check()
    result = model.window()

    # Greedy GC with 24,576 LBAs on the test geometry moves two to three units a host unit
    assert result["programmed"]["map"] == 0
    assert 2.5 < result["wa"] < 4.5
    assert result["counters"]["victims"] > 20
    assert all(state != SB_FREE or sb in model.pool for sb, state in enumerate(model.state))


def test_write_target_prediction_is_repeatable():
    settings = Settings()
    first = predict_write_target(seed=4, steady_units=1_500, warmup_units=3_000,
                                 settle_units=200, settings=settings)
    second = predict_write_target(seed=4, steady_units=1_500, warmup_units=3_000,
                                  settle_units=200, settings=settings)
    assert first["programmed"] == second["programmed"]
    assert first["wa"] > 1
    shares = first["die_split"]
    assert abs(sum(shares.values()) - 1) < 1e-9
    assert shares["program"] > 0.3 and shares["erase"] > 0


def test_unscaled_window_follows_the_scaled_one():
    result = predict_write_target(seed=4, steady_units=1_000, warmup_units=3_000,
                                  settle_units=200, unscaled_units=500)
    second = result["unscaled"]
    assert 350 <= second["host_units"] <= 650
    assert second["die_split"]["erase"] > 4 * result["die_split"]["erase"]


def test_cold_stream_takes_wear_leveling_moves():
    settings = Settings(wl_limit=0, wl_interval=0, gc_start=50, gc_stop=52)
    model = DriveModel(settings=settings)
    rng = random.Random(5)
    model.run(sequential(2000, 256), 10 ** 6)
    model.run(uniform(rng, 1000, 60_000), 10 ** 6)
    model.check()

    # The pool is a FIFO, so a second erase of any superblock needs 64 erases first
    assert model.max_erase_count >= 2
    assert model.counters["wl_victims"] > 0
    assert model.streams[COLD].sb is not None


def test_thresholds_take_their_reset_values():
    assert DriveModel().settings.gc_reserve == 3
    settings = DriveModel(ratio_geometry()).settings
    assert (settings.gc_reserve, settings.gc_low, settings.gc_start, settings.gc_stop) == \
        (6, 11, 12, 14)
    assert erase_factor_for(Geometry()) == 32 / 1152


def test_value_counts_map_pages_and_a_writeback_moves_them():
    model = DriveModel(ratio_geometry())
    model.drain()
    writeback = Writeback(7, forced=False)
    model.writebacks[7] = writeback
    assert model._place_map_page(writeback)
    group = writeback.group
    location = group.units[0][3]
    model._writeback_done(writeback, location)
    sb = location // model.units_per_sb
    assert model.map_pages[sb] == 1 and model.valid[sb] == 0
    assert model.value(sb) == 4
    model.directory[7] = location
    model.check()


def test_map_page_fills_a_plane_page_without_a_summary_offset():
    model = DriveModel(ratio_geometry())
    model.drain()
    stream = model.streams[MAP]
    model._place(MAP, K_PAD, 0, None)
    writeback = Writeback(3, forced=False)
    assert model._place_map_page(writeback)
    sb = stream.sb
    assert [model.contents[sb][offset][0] for offset in range(8)] == \
        [K_PAD] * 4 + [K_MAP] * 4

    # The plane page at offsets 1,020 to 1,023 holds the group's summary
    stream.point = 1019
    assert model._place_map_page(Writeback(4, forced=False))
    assert model.contents[sb][1019][0] == K_PAD
    assert [model.contents[sb][offset][0] for offset in range(1020, 1028)] == \
        [K_PAD] * 3 + [K_SUMMARY] + [K_MAP] * 4


def test_pool_term_holds_the_host_while_gc_has_work():
    model = DriveModel()
    model.drain()
    closed_superblocks(model, {30: 311})
    model.gc_active = True
    model._choose_victim()
    model.credit = -1000
    while len(model.pool) > model.settings.gc_low:
        model.pool.pop()
    assert model._gc_has_work() and model._host_held()
    model.pool.append(62)
    assert not model._host_held()


def test_pool_term_holds_the_host_between_victims():
    model = DriveModel()
    model.drain()
    model.gc_active = True
    while len(model.pool) > model.settings.gc_low:
        model.pool.pop()
    assert model.victim is None
    assert model._gc_has_work() and model._host_held()
    model.gc_active = False
    assert not model._host_held()


def test_release_clears_the_credit():
    model = DriveModel()
    model.drain()
    closed_superblocks(model, {30: 0})
    model.gc_active = True
    model._choose_victim()
    model._place(HOST, K_HOST, 0, 0)
    assert model.credit == 0
    model.credit = 5
    model._release(model.victim)
    assert model.credit == 0 and model.victim is None


def test_wear_leveling_move_holds_the_host_only_at_or_below_gc_low():
    settings = Settings(wl_limit=0, wl_interval=0)
    model = DriveModel(settings=settings)
    model.drain()
    closed_superblocks(model, {20: 10, 21: model.data_units})
    model.erase_count[20] = 3
    model.max_erase_count = 3
    model.gc_active = True
    model._choose_victim()
    victim = model.victim
    assert victim.sb == 21 and not victim.greedy

    # Above GC_LOW the credit stays at zero and nothing holds the host
    model._place(HOST, K_HOST, 0, 0)
    assert model.credit == 0 and not model._host_held()

    # At GC_LOW a host unit adds two, and each unit checked or moved removes one
    while len(model.pool) > model.settings.gc_low:
        model.pool.pop()
    model._place(HOST, K_HOST, 1, 1)
    assert model.credit == 2 and model._host_held()
    model._wear_credit(-1)
    assert model.credit == 1 and model._host_held()
    model._place(COLD, K_RELOC, 2, 21 * model.units_per_sb)
    assert model.credit == 0 and not model._host_held()


def test_forced_map_pages_pay_off_the_credit():
    model = DriveModel()
    model.drain()
    closed_superblocks(model, {30: 311})
    model._choose_victim()
    model._place_map_page(Writeback(5, forced=False))
    assert model.credit == 311
    model._place_map_page(Writeback(6, forced=True))
    assert model.credit == 311 - (model.data_units - 311)


def test_wear_leveling_waits_for_the_pool_above_gc_low():
    settings = Settings(wl_limit=0, wl_interval=0)
    model = DriveModel(settings=settings)
    closed_superblocks(model, {20: 10, 21: 500})
    model.erase_count[21] = 0
    model.erase_count[20] = 3
    model.max_erase_count = 3
    while len(model.pool) > model.settings.gc_low:
        model.pool.pop()
    model._choose_victim()
    assert model.victim.sb == 20 and model.victim.greedy
    model.victim = None
    model.state[20] = SB_CLOSED
    model.pool.append(60)
    model._choose_victim()
    assert model.victim.sb == 21 and not model.victim.greedy


def test_commits_run_in_the_reverse_of_the_linked_order():
    model = DriveModel()
    model.drain()
    seen = []
    model._reference = lambda segment, dirty: seen.append(segment)
    group = SummaryGroup(0)
    group.order = [2, 9, 4]
    group.relocations = [(2 * 1024, 1, 2), (4 * 1024 + 3, 3, 4), (9 * 1024 + 1, 5, 6),
                         (4 * 1024 + 8, 7, 8)]
    model._commit_group(group)
    assert seen == [4, 4, 9, 2]
