"""Host-held map unit: export, verify checks, dirty bits, hints and key rotation."""

import cocotb

from hmap_bench import (HFB_DIRTY, HFB_NONE, HFB_SUBREGION, HFB_TAG, HFB_TYPE, HMC_DEACTIVATE,
                        HMC_EXPORT,
                        KEY_LOADED, KEY_UNSET, L2P_MAPPED, REASONS, ST_NO_SLOT, ST_OK,
                        ST_ROTATE_KEY, STATUS_NAMES, SUBREGION_LBAS, HmapBench, SlotModel, l2p,
                        unpack_entry)
from tb.traffic import timeout_ns

KEY_ONE = bytes(range(32))
NONCE_ONE = 0x1234ABCD
KEY_TWO = bytes(range(100, 132))
NONCE_TWO = 0x0BADF00D


def expect_status(bench, command, status):
    if command.status != status:
        bench.fail(f"{'EXPORT' if command.op == HMC_EXPORT else 'DEACTIVATE'} of "
                   f"{command.subregion} answered {STATUS_NAMES.get(command.status, command.status)}"
                   f", expected {STATUS_NAMES[status]}")


def expect_register(bench, name, value):
    seen = bench.word(name)
    if seen != value:
        bench.fail(f"{name} reads {seen}, expected {value}")


async def answer_all(bench, requests):
    for request in requests:
        await bench.wait_for(request.done.is_set, f"answer to unit {request.uid}", limit=20_000)


def expect_reason(bench, request, reason):
    if request.reason != reason:
        bench.fail(f"verify of LBA {request.lba} ({request.note}) answered "
                   f"{REASONS.get(request.reason, request.reason)}, expected {REASONS[reason]}")


def exported(command, lba):
    return command.beats[lba - command.subregion * SUBREGION_LBAS][0]


MAX_CYCLES = 200_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def export_and_verify(dut):
    bench = HmapBench(dut, "export_and_verify", MAX_CYCLES, mac_latency=12)
    await bench.start()

    # Without a key, EXPORT answers ROTATE_KEY and every verify fails its tag
    expect_register(bench, "o_key_state", KEY_UNSET)
    expect_register(bench, "o_epoch", 0)
    command = await bench.export(2)
    expect_status(bench, command, ST_ROTATE_KEY)
    if command.beats:
        bench.fail("EXPORT without a key sent beats")
    command = await bench.deactivate(2)
    expect_status(bench, command, ST_OK)
    request = bench.verify(2 * SUBREGION_LBAS, 0, "no key")
    await answer_all(bench, [request])
    expect_reason(bench, request, HFB_TAG)
    bench.log.info("cycle %d: no-key cases done", bench.cycle)

    # Load the first key
    await bench.load_key(KEY_ONE, NONCE_ONE)
    expect_register(bench, "o_key_state", KEY_LOADED)
    expect_register(bench, "o_epoch", 1)
    expect_register(bench, "o_generation", 1)

    # Export a subregion of mixed entries
    bench.fill_subregion(2)
    command = await bench.export(2)
    expect_status(bench, command, ST_OK)
    bench.check_export(command, generation=1)
    expect_register(bench, "o_generation", 2)
    bench.log.info("cycle %d: export of 4,096 entries checked", bench.cycle)

    # Verify a batch that holds every reason
    base = 2 * SUBREGION_LBAS
    mapped = [lba for lba in range(base, base + SUBREGION_LBAS)
              if bench.table[lba] >> 30 == L2P_MAPPED]
    other = [lba for lba in range(base, base + SUBREGION_LBAS)
             if bench.table[lba] >> 30 != L2P_MAPPED]
    dirty = mapped[:4]
    for lba in dirty:
        done = bench.set_dirty(lba)
        await bench.wait_for(done.is_set, f"dirty-bit set of {lba}")
    done = bench.set_dirty(5 * SUBREGION_LBAS + 7)
    await bench.wait_for(done.is_set, "dirty-bit set outside every slot")

    cases = []
    for lba in mapped[10:30]:
        cases.append((bench.verify(lba, exported(command, lba), "fresh"), HFB_NONE))
    for lba in dirty:
        cases.append((bench.verify(lba, exported(command, lba), "dirty"), HFB_DIRTY))
    for lba in other[:4]:
        cases.append((bench.verify(lba, exported(command, lba), "not mapped"), HFB_TYPE))
    lba = mapped[40]
    mac, epoch, generation, entry = unpack_entry(exported(command, lba))
    word = exported(command, lba) ^ (1 << 70)
    cases.append((bench.verify(lba, word, "bad MAC"), HFB_TAG))
    word = bench.signed_entry(lba, entry, generation, epoch=epoch + 1)
    cases.append((bench.verify(lba, word, "next epoch"), HFB_TAG))
    word = bench.signed_entry(lba, entry, generation + 3)
    cases.append((bench.verify(lba, word, "wrong generation"), HFB_SUBREGION))
    word = bench.signed_entry(lba ^ (1 << 13), entry, generation)
    cases.append((bench.verify(lba ^ (1 << 13), word, "inactive subregion"), HFB_SUBREGION))
    word = bench.signed_entry(lba, l2p(L2P_MAPPED, 77), generation)
    cases.append((bench.verify(lba, word, "signed by software"), HFB_NONE))
    joins = bench.joins
    await answer_all(bench, [request for request, _ in cases])
    for request, reason in cases:
        expect_reason(bench, request, reason)
    passes = sum(1 for _, reason in cases if reason == HFB_NONE)
    if bench.joins - joins != passes:
        bench.fail(f"{bench.joins - joins} epoch joins for {passes} passing verifies")
    bench.log.info("cycle %d: %d verifies answered with the expected reasons", bench.cycle,
                   len(cases))

    # Deactivate, after which the subregion check fails
    command_off = await bench.deactivate(2)
    expect_status(bench, command_off, ST_OK)
    request = bench.verify(mapped[50], exported(command, mapped[50]), "deactivated")
    await answer_all(bench, [request])
    expect_reason(bench, request, HFB_SUBREGION)
    bench.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reload_hints(dut):
    bench = HmapBench(dut, "reload_hints", MAX_CYCLES, mac_latency=4)
    await bench.start()
    bench.hint_rate = 0.0
    bench.drive("i_hint_threshold", 3)
    await bench.load_key(KEY_ONE, NONCE_ONE)

    # Slot 0 holds subregion 2, slot 1 subregion 4
    for subregion in (2, 4):
        bench.fill_subregion(subregion)
        command = await bench.export(subregion)
        expect_status(bench, command, ST_OK)

    # Three distinct sets and a repeat raise nothing, the fourth raises a hint
    for offset in (1, 2, 3, 3):
        done = bench.set_dirty(4 * SUBREGION_LBAS + offset)
        await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(4)
    if bench.word("o_hint_valid"):
        bench.fail("hint raised at the threshold, before it was passed")
    done = bench.set_dirty(4 * SUBREGION_LBAS + 4)
    await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(3)
    expect_register(bench, "o_hint_valid", 1)
    expect_register(bench, "o_hint_subregion", 4)

    # A pending hint of a lower slot leaves first
    for offset in range(4):
        done = bench.set_dirty(2 * SUBREGION_LBAS + 100 + offset)
        await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(3)
    expect_register(bench, "o_hint_subregion", 2)
    bench.hint_rate = 1.0
    await bench.wait_for(lambda: len(bench.hints) >= 2, "two hints")
    await bench.cycles(4)
    if [subregion for subregion, _ in bench.hints] != [2, 4]:
        bench.fail(f"hints left as {bench.hints}, expected subregion 2 then 4")

    # More sets past the threshold raise no second hint
    bench.hints.clear()
    for offset in range(4):
        done = bench.set_dirty(2 * SUBREGION_LBAS + 200 + offset)
        await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(10)
    if bench.hints:
        bench.fail(f"hint raised twice for one slot: {bench.hints}")

    # A re-export drops a pending hint and restarts the count
    bench.hint_rate = 0.0
    command = await bench.export(2)
    expect_status(bench, command, ST_OK)
    for offset in range(4):
        done = bench.set_dirty(2 * SUBREGION_LBAS + 300 + offset)
        await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(3)
    expect_register(bench, "o_hint_valid", 1)
    expect_register(bench, "o_hint_subregion", 2)
    command = await bench.export(2)
    expect_status(bench, command, ST_OK)
    expect_register(bench, "o_hint_valid", 0)
    for offset in range(3):
        done = bench.set_dirty(2 * SUBREGION_LBAS + 500 + offset)
        await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(3)
    expect_register(bench, "o_hint_valid", 0)
    done = bench.set_dirty(2 * SUBREGION_LBAS + 600)
    await bench.wait_for(done.is_set, "dirty-bit set")
    await bench.cycles(3)
    expect_register(bench, "o_hint_valid", 1)
    expect_register(bench, "o_hint_subregion", 2)
    bench.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def rotation_during_export(dut):
    bench = HmapBench(dut, "rotation_during_export", MAX_CYCLES, mac_latency=12)
    await bench.start()
    await bench.load_key(KEY_ONE, NONCE_ONE)
    bench.fill_subregion(1)
    bench.fill_subregion(3)

    # Subregion 3 stays active, subregion 1 is cut short
    first = await bench.export(3)
    expect_status(bench, first, ST_OK)
    bench.beat_rate = 0.2
    command = bench.command(HMC_EXPORT, 5, 1)
    await bench.wait_for(lambda: len(command.beats) >= 300, "300 beats")
    lbas = [3 * SUBREGION_LBAS + offset for offset in range(0, 4000, 200)]
    requests = [bench.verify(lba, exported(first, lba), "in flight") for lba in lbas]
    await bench.cycles(2)
    bench.rotate_taken = None
    done = bench.rotate(KEY_TWO, NONCE_TWO)
    old_key, old_nonce, old_epoch = bench.key, bench.nonce, bench.epoch
    await bench.wait_for(lambda: getattr(bench, "rotate_taken", None), "rotation taken")
    rotate_cycle = bench.rotate_taken
    await bench.wait_for(command.done.is_set, "response of the cut export")
    expect_status(bench, command, ST_ROTATE_KEY)
    await bench.wait_for(done.is_set, "end of the rotation")
    await answer_all(bench, requests)
    bench.log.info("cycle %d: export cut after %d beats", bench.cycle, len(command.beats))

    # Beats sent after the rotation started are entries signed before it
    late = [beat for beat in command.beats if beat[2] > rotate_cycle]
    if len(late) > 8:
        bench.fail(f"{len(late)} beats after the rotation started")
    key, nonce, epoch = bench.key, bench.nonce, bench.epoch
    bench.key, bench.nonce, bench.epoch = old_key, old_nonce, old_epoch
    bench.check_export(command, generation=2, complete=False)
    if not command.beats or not command.beats[-1][1]:
        bench.fail("cut export ended without tlast")
    bench.key, bench.nonce, bench.epoch = key, nonce, epoch
    expect_register(bench, "o_epoch", 2)
    expect_register(bench, "o_generation", 1)
    expect_register(bench, "o_key_state", KEY_LOADED)

    # Old entries fail their tag, also once the subregion holds generation 1 again
    bench.beat_rate = 0.8
    again = await bench.export(3)
    expect_status(bench, again, ST_OK)
    bench.check_export(again, generation=1)
    stale = [bench.verify(lba, exported(first, lba), "old key") for lba in lbas[:6]]
    fresh = [bench.verify(lba, exported(again, lba), "new key") for lba in lbas[:6]]
    await answer_all(bench, stale + fresh)
    for request in stale:
        expect_reason(bench, request, HFB_TAG)
    for request in fresh:
        if bench.table[request.lba] >> 30 == L2P_MAPPED:
            expect_reason(bench, request, HFB_NONE)
        else:
            expect_reason(bench, request, HFB_TYPE)
    bench.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 2), timeout_unit="ns")
async def stale_entry_races_export(dut):
    bench = HmapBench(dut, "stale_entry_races_export", MAX_CYCLES * 2, mac_latency=4)
    await bench.start()
    bench.beat_rate = 1.0
    bench.xrd_rate = 1.0
    await bench.load_key(KEY_ONE, NONCE_ONE)
    bench.fill_subregion(2, mapped_share=1.0)
    command = await bench.export(2)
    lba = 2 * SUBREGION_LBAS + 77

    # A written LBA's old entry races a re-export or a deactivate and reuse,
    # launched at every delay around the verify's slot and dirty-bit checks
    passes = 0
    reasons = []
    for delay in range(0, 16):
        stale = exported(command, lba)
        done = bench.set_dirty(lba)
        await bench.wait_for(done.is_set, "dirty-bit set")
        request = bench.verify(lba, stale, f"stale, command after {delay} cycles")
        await bench.wait_for(lambda: request.taken is not None, "verify taken")
        await bench.cycles(delay)
        if delay % 2:
            off = await bench.deactivate(2)
            expect_status(bench, off, ST_OK)
        command = await bench.export(2)
        expect_status(bench, command, ST_OK)
        await answer_all(bench, [request])
        if request.passed:
            bench.fail(f"stale entry passed with the command {delay} cycles after it")
        reasons.append(REASONS[request.reason])
        fresh = bench.verify(lba, exported(command, lba), "fresh after re-export")
        await answer_all(bench, [fresh])
        expect_reason(bench, fresh, HFB_NONE)
        passes += 1
    bench.log.info("cycle %d: %d races, no stale pass, reasons by delay: %s", bench.cycle,
                   passes, " ".join(reasons))
    bench.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def generation_exhausted(dut):
    bench = HmapBench(dut, "generation_exhausted", MAX_CYCLES, mac_latency=4)
    await bench.start()
    bench.beat_rate = 1.0
    await bench.load_key(KEY_ONE, NONCE_ONE)
    bench.fill_subregion(3)

    # Take the last generation
    dut.next_generation_r.value = 0xFFFF
    await bench.cycles(1)
    expect_register(bench, "o_generation", 0xFFFF)
    command = await bench.export(3)
    expect_status(bench, command, ST_OK)
    bench.check_export(command, generation=0xFFFF)
    expect_register(bench, "o_gen_exhausted", 1)

    # Exports answer ROTATE_KEY until the next key
    command = await bench.export(4)
    expect_status(bench, command, ST_ROTATE_KEY)
    if command.beats:
        bench.fail("exhausted EXPORT sent beats")
    command = await bench.deactivate(3)
    expect_status(bench, command, ST_OK)
    await bench.load_key(KEY_TWO, NONCE_TWO)
    expect_register(bench, "o_gen_exhausted", 0)
    expect_register(bench, "o_generation", 1)
    command = await bench.export(3)
    expect_status(bench, command, ST_OK)
    bench.check_export(command, generation=1)
    bench.check()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES * 2), timeout_unit="ns")
async def every_slot_busy(dut):
    bench = HmapBench(dut, "every_slot_busy", MAX_CYCLES * 2, mac_latency=1)
    await bench.start()
    bench.beat_rate = 1.0
    bench.xrd_rate = 1.0
    await bench.load_key(KEY_ONE, NONCE_ONE)

    # Fill the 64 slots, then a new subregion finds none
    for subregion in range(64):
        command = await bench.export(subregion)
        expect_status(bench, command, ST_OK)
    bench.log.info("cycle %d: 64 slots active", bench.cycle)
    command = await bench.export(64)
    expect_status(bench, command, ST_NO_SLOT)
    expect_register(bench, "o_generation", 65)

    # A held subregion is exported again in its own slot
    command = await bench.export(10)
    expect_status(bench, command, ST_OK)
    bench.check_export(command, generation=65)
    command = await bench.deactivate(20)
    expect_status(bench, command, ST_OK)
    command = await bench.export(64)
    expect_status(bench, command, ST_OK)
    bench.check()


RATE_CYCLES = 200_000


@cocotb.test(timeout_time=timeout_ns(RATE_CYCLES), timeout_unit="ns")
async def export_rate_with_reads(dut):
    bench = HmapBench(dut, "export_rate_with_reads", RATE_CYCLES, mac_latency=130)
    await bench.start()
    bench.beat_rate = 0.9
    bench.xrd_rate = 0.9
    await bench.load_key(KEY_ONE, NONCE_ONE)
    bench.fill_subregion(2)

    # Verify one entry per 300 cycles, the read test at half rate, while the
    # subregion exports under the full-length MAC
    command = bench.command(HMC_EXPORT, 9, 2)
    requests = []
    await bench.wait_for(lambda: command.taken is not None, "EXPORT taken")
    while not command.done.is_set():
        lba = 5 * SUBREGION_LBAS + len(requests)
        entry = bench.signed_entry(lba, l2p(L2P_MAPPED, lba), 1)
        requests.append(bench.verify(lba, entry, "read load"))
        for _ in range(300):
            if command.done.is_set():
                break
            await bench.cycles(1)
    await answer_all(bench, requests)
    expect_status(bench, command, ST_OK)
    bench.check_export(command, generation=1)
    spent = command.answered - command.taken
    bench.log.info("export of 4,096 entries took %d cycles with %d verifies beside it", spent,
                   len(requests))
    for request in requests:
        expect_reason(bench, request, HFB_SUBREGION)
    if spent > 160_000:
        bench.fail(f"export took {spent} cycles, the target is 160,000")
    bench.check()


RANDOM_CYCLES = 150_000
RANDOM_SUBREGIONS = 6


@cocotb.test(timeout_time=timeout_ns(RANDOM_CYCLES), timeout_unit="ns")
async def random_traffic(dut):
    bench = HmapBench(dut, "random_traffic", RANDOM_CYCLES, mac_latency=6)
    await bench.start()
    rng = bench.rng
    threshold = 12
    bench.drive("i_hint_threshold", threshold)
    model = SlotModel(bench, threshold)
    bench.observer = model
    for subregion in range(RANDOM_SUBREGIONS):
        bench.fill_subregion(subregion)
    await bench.load_key(KEY_ONE, NONCE_ONE)

    # Verifies, dirty-bit sets and commands at random, checked against the model
    command = None
    issued = 0
    rotations = 0
    while bench.cycle < RANDOM_CYCLES - 20_000:
        if command is None or command.done.is_set():
            if command is not None and rng.random() < 0.5:
                command = None
            elif rng.random() < 0.002:
                op = HMC_EXPORT if rng.random() < 0.75 else HMC_DEACTIVATE
                subregion = rng.randrange(RANDOM_SUBREGIONS)
                waiting = list(bench.dirty) + ([bench.dirty_current] if bench.dirty_current else [])
                if all(lba // SUBREGION_LBAS != subregion for lba, _ in waiting):
                    command = bench.command(op, rng.randrange(32), subregion)
        if len(model.pending) < 32 and rng.random() < 0.05:
            model.verify(*random_verify(bench, model, rng))
            issued += 1
        if not bench.rotates and rng.random() < 0.0001:
            key = bytes(rng.randrange(256) for _ in range(32))
            bench.rotate(key, rng.randrange(1 << 32))
            rotations += 1
        if not bench.dirty and rng.random() < 0.02:
            lba = rng.randrange(RANDOM_SUBREGIONS * SUBREGION_LBAS)
            if lba // SUBREGION_LBAS not in model.flux and (
                    command is None or command.done.is_set()
                    or command.subregion != lba // SUBREGION_LBAS):
                bench.set_dirty(lba)
        await bench.cycles(1)

    # Let everything finish, then every raised hint must have left
    if command is not None:
        await bench.wait_for(command.done.is_set, "last command")
    await bench.wait_for(lambda: not model.pending, "last verify answers", limit=20_000)
    await bench.wait_for(lambda: not bench.dirty and not bench.dirty_current, "last sets")
    await bench.wait_for(lambda: not (bench.rotates or bench.rotate_current
                                      or getattr(bench, "rotate_busy", None)), "last rotation")
    bench.hint_rate = 1.0
    await bench.cycles(20)
    if model.hints_pending:
        bench.fail(f"hints of slots {sorted(model.hints_pending)} never left")
    bench.log.info("%d verifies: %s; %d hints, %d rotations", issued,
                   ", ".join(f"{REASONS[reason]} {count}"
                             for reason, count in sorted(model.outcomes.items())),
                   len(bench.hints), rotations)
    bench.check()


def random_verify(bench, model, rng):
    """An exported entry, an older one, a damaged one or one never exported."""
    subregion = rng.randrange(RANDOM_SUBREGIONS)
    lba = subregion * SUBREGION_LBAS + rng.randrange(SUBREGION_LBAS)
    if model.recent_dirty and rng.random() < 0.3:
        lba = rng.choice(model.recent_dirty)
    history = bench.exported_entries.get(lba, [])
    choice = rng.random()
    if history and choice < 0.6:
        return lba, history[-1], "latest export"
    if len(history) > 1 and choice < 0.75:
        return lba, rng.choice(history[:-1]), "older export"
    if history and choice < 0.85:
        return lba, history[-1] ^ (1 << rng.randrange(128)), "damaged"
    generation = rng.randrange(1, max(2, model.next_generation + 1))
    return lba, bench.signed_entry(lba, bench.table[lba], generation), "software signed"
