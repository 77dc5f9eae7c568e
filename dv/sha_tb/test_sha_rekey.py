"""HMAC pipes: rekeys between and during jobs, and reset in mid-job."""

import cocotb

from sha_bench import MAC_LATENCY, PIPES, Rekey, ShaBench, timeout_ns

MAX_CYCLES = 40_000


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def rekey_between_jobs(dut):
    bench = ShaBench(dut, "rekey_between_jobs", MAX_CYCLES)
    await bench.start()
    await bench.rekey(note="first key")

    # Ask for a rekey while the pipes are full and more jobs wait
    for turn in range(3):
        jobs = bench.queue_jobs(4 * PIPES)
        await bench.cycles(bench.rng.randrange(1, MAC_LATENCY))
        rekey = bench.request_rekey(note=f"rekey {turn} under traffic")
        await bench.wait_for(rekey.done.is_set, "rekey done")
        before = [job for job in jobs if job.taken is not None and job.taken < rekey.taken]
        after = [job for job in jobs if job not in before]
        bench.log.info("rekey %d: %d jobs before it, %d after it", turn, len(before), len(after))
        await bench.run_jobs(jobs)
        if not before or not after:
            raise AssertionError("the rekey did not fall between jobs")
        if any(job.key != rekey.key for job in after):
            raise AssertionError("a job after the rekey ran under another key")

    # Two rekeys back to back, then jobs under the second key
    await bench.drain()
    await bench.rekey(note="back to back 1")
    second = await bench.rekey(note="back to back 2")
    jobs = bench.queue_jobs(8)
    await bench.run_jobs(jobs)
    if any(job.key != second.key for job in jobs):
        raise AssertionError("a job ran under the first of two rekeys")
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def jobs_during_rekey(dut):
    bench = ShaBench(dut, "jobs_during_rekey", MAX_CYCLES)
    await bench.start()

    # Offer a rekey and jobs in the same cycle from idle, and keep the jobs offered
    for turn in range(3):
        rekey = bench.request_rekey(note=f"turn {turn}")
        jobs = bench.queue_jobs(2 * PIPES)
        await bench.wait_for(rekey.done.is_set, "rekey done")
        await bench.run_jobs(jobs)
        if rekey.taken is None or jobs[0].taken != rekey.done_cycle:
            raise AssertionError(f"first job taken in cycle {jobs[0].taken}, "
                                 f"rekey done in cycle {rekey.done_cycle}")
        if any(job.key != rekey.key for job in jobs):
            raise AssertionError("a job offered during the rekey ran under the old key")
        await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=timeout_ns(MAX_CYCLES), timeout_unit="ns")
async def reset_mid_job(dut):
    bench = ShaBench(dut, "reset_mid_job", MAX_CYCLES)
    await bench.start()
    await bench.rekey(note="before the resets")

    # Reset with jobs in flight, and offer a job in the first cycle after it
    for turn in range(4):
        bench.queue_jobs(2 * PIPES)
        await bench.cycles(bench.rng.randrange(1, 2 * MAC_LATENCY))
        first = bench.queue_job(note="first after reset")
        bench.offer.remove(first)
        await bench.reset(bench.rng.randrange(1, 6), first_job=first)
        await bench.wait_for(lambda: first.taken is not None, "first job taken")
        if first.taken != bench.release_cycle + 1:
            raise AssertionError(f"first job taken in cycle {first.taken}, "
                                 f"reset released in cycle {bench.release_cycle}")
        await bench.drain()

        # Load a key again and check jobs under it
        await bench.rekey(note=f"after reset {turn}")
        jobs = bench.queue_jobs(PIPES + 1)
        await bench.run_jobs(jobs)

    # Reset during a rekey, then offer a rekey and a job in the first cycle after it
    for turn in range(2):
        await bench.drain()
        rekey = bench.request_rekey(note=f"cut by reset {turn}")
        await bench.wait_for(lambda: rekey.taken is not None, "rekey taken")
        await bench.cycles(bench.rng.randrange(1, MAC_LATENCY))
        first_rekey = Rekey(bench.random_key(), note="first after reset")
        first = bench.queue_job(note="offered with the first rekey")
        bench.offer.remove(first)
        await bench.reset(bench.rng.randrange(1, 6), first_job=first, first_rekey=first_rekey)
        await bench.wait_for(first_rekey.done.is_set, "rekey done after reset")
        if first_rekey.taken != bench.release_cycle + 1:
            raise AssertionError(f"first rekey taken in cycle {first_rekey.taken}, "
                                 f"reset released in cycle {bench.release_cycle}")
        await bench.run_jobs([first])
        if first.key != first_rekey.key:
            raise AssertionError("the job offered with the rekey ran under another key")

    await bench.drain()
    bench.finish()
