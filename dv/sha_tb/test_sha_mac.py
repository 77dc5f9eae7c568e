"""HMAC pipes: known answers, random jobs and throughput."""

import hashlib
import hmac as std_hmac

import cocotb

from sha_bench import PIPE_CYCLES, PIPES, ShaBench, expected_mac, timeout_ns

MAX_CYCLES = 40_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def known_answers(dut):
    bench = ShaBench(dut, "known_answers", MAX_CYCLES)
    await bench.start()

    # Cross-check the reference against the standard library once
    key = bytes(range(32))
    message = bytes(range(0x40, 0x50))
    reference = std_hmac.new(key, message, hashlib.sha256).digest()[:8]
    assert expected_mac(key, message) == reference, "the two HMAC references disagree"

    # Run single jobs under keys that differ at both ends
    keys = [key, bytes(32), bytes([0xff] * 32), bytes([0x80] + [0] * 30 + [0x01])]
    messages = [bytes(16), bytes([0xff] * 16), message, bytes([0x01] + [0] * 14 + [0x80])]
    for index, key in enumerate(keys):
        await bench.rekey(key, note=f"key {index}")
        for number, message in enumerate(messages):
            job = bench.queue_job(message, job_id=16 * index + number)
            await bench.run_jobs([job])
            bench.log.info("key %d message %d: MAC %s", index, number, job.mac.hex())
        await bench.drain()

    # Run the same messages again with all four pipes busy
    jobs = [bench.queue_job(message, note="batch") for message in messages * 2]
    await bench.run_jobs(jobs)
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def random_jobs(dut):
    bench = ShaBench(dut, "random_jobs", MAX_CYCLES)
    await bench.start()

    # Draw keys, messages, IDs and offer rates
    for batch in range(4):
        await bench.rekey(note=f"batch {batch}")
        bench.offer_rate = bench.rng.choice([0.05, 0.3, 1.0])
        bench.log.info("batch %d: 40 jobs offered at rate %.2f", batch, bench.offer_rate)
        jobs = bench.queue_jobs(40)
        await bench.run_jobs(jobs)
        await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def back_to_back(dut):
    bench = ShaBench(dut, "back_to_back", MAX_CYCLES)
    await bench.start()
    await bench.rekey()

    # Offer a job in every cycle
    count = 16 * PIPES
    jobs = bench.queue_jobs(count)
    await bench.run_jobs(jobs)
    await bench.drain()

    # The first four jobs go into the four pipes in consecutive cycles
    taken = [job.taken for job in jobs]
    if taken[:PIPES] != list(range(taken[0], taken[0] + PIPES)):
        raise AssertionError(f"first jobs taken in cycles {taken[:PIPES]}")
    if bench.most_in_flight != PIPES:
        raise AssertionError(f"{bench.most_in_flight} jobs in flight at most, not {PIPES}")

    # Measure the result rate
    results = [job.result_cycle for job in jobs]
    interval = (results[-1] - results[0]) / (count - 1)
    bound = PIPE_CYCLES / PIPES
    bench.log.info("%d results in %d cycles, one per %.2f cycles (bound %.2f)",
                   count, results[-1] - results[0], interval, bound)
    if interval > bound:
        raise AssertionError(f"one result per {interval:.2f} cycles, slower than {bound:.2f}")
    bench.finish()
