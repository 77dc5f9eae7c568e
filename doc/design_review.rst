Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below is a concrete failing case
that they worked through the plan, with the fix that the plan and the
specification now carry and the test or run that covers it. A test marked
"not built" belongs to a part of the block that does not exist yet. Its case
is in the test plan, and the known-issues list names the missing part.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A host-mapped read passes its tag and generation checks, then an export or a deactivate and reuse of its subregion clears the dirty bit, and the read returns data older than an acknowledged write.
     - high
     - The export writes the new generation before it clears the bitmap, and the checker compares the slot's subregion and generation again in the cycle the dirty bit returns.
     - not built (host-held map)
   * - R2
     - A failed host superblock becomes a GC victim while its earlier CASes wait on map misses, and the CASes land in an erased block.
     - high
     - A superblock is CLOSED, and a candidate, only when every placed unit is programmed and its CAS answered.
     - ``gc_host_program_fail_with_misses``; the CLOSED rule is asserted in the allocator (failing, see the known-issues list)
   * - R3
     - A dirty segment is evicted into the idle GC stream's partial die group, and a miss to it waits for a program that never comes.
     - high
     - Every waiter on a placed but unprogrammed unit asks for that die group to be padded.
     - ``test_evict``
   * - R4
     - Pacing counts host and relocation units only, so map pages, summaries and pads sink the pool to the reserve and host writes wait.
     - high
     - Every non-relocation unit adds V credits and every relocation removes U - V.
     - ``gc_steady``
   * - R5
     - Key rotation during an export signs the rest under the new epoch with an old generation, and a later export reuses that generation.
     - high
     - Rotation ends the export with ROTATE_KEY, frees every slot and then restarts the counter.
     - not built (host-held map)
   * - R6
     - Writes acknowledged while host placement is held are not covered by a flush that records the placement position.
     - medium
     - A flush records the newest write-buffer entry allocated before it and waits for it and every older entry.
     - ``test_flush``
   * - R7
     - A read resolves a PPA in a victim, waits in a full queue, and the victim is erased under it.
     - medium
     - A read joins the read epoch in the cycle its PPA is resolved, and the erase waits for the old epoch.
     - ``gc_read_erase`` (failing, see the known-issues list)
   * - R8
     - Unordered GC liveness lookups and unpaired reads use far more than 5% of die time.
     - high
     - Lookups are grouped by segment, GC reads take full pages and are paired, and the flash timing is fixed from a datasheet.
     - ``write_target`` (failing, see the known-issues list)
   * - R9
     - GC slots held until program done leave no slack.
     - high
     - Programs report data taken, and GC slots are freed then.
     - ``gc_program_fail_mid_stripe``, ``write_target`` (failing, see the known-issues list)
   * - R10
     - The write-target test takes up to 80 minutes.
     - high
     - Fills run at zero latency and timing is on only for the measured window.
     - ``write_target``, which ran 819 s in the simulator before it failed (failing, see the known-issues list)
   * - R11
     - A program failure in the die group that holds the summary leaves the superblock unwalkable.
     - high
     - A superblock closed by a failure is walked by OOB, not by its summaries.
     - ``gc_summary_program_fail`` (failing, see the known-issues list)
   * - R12
     - Retirements leave a pool that never exceeds the reserve, and writes hang before read-only mode.
     - high
     - Read-only mode starts by the capacity rule of the specification, section Placement.
     - ``gc_erase_fail_read_only``
   * - R13
     - A map page read failure leaves valid counts that nothing can reach.
     - high
     - A sticky map-loss flag lets a walked victim be erased with its leftover count cleared.
     - ``gc_map_loss``
   * - R14
     - Late completions and map beats from before a reset match new operations.
     - high
     - The flash side drives an idle input, and the block issues nothing and drops everything until it has seen it.
     - ``test_reset``
   * - R15
     - Budget slips in the plan.
     - low
     - Corrected in the plan.
     - none needed

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S2
     - A program failure places again units of a later die group whose program is still running, the integrator reuses their slots, and the second program stores foreign data under the old LBA.
     - high
     - After a failure the block waits for every issued program of the superblock, and places again only the failed and never-issued die groups (specification, section Failures).
     - ``gc_host_program_fail_with_misses``, ``gc_program_fail_mid_stripe`` (failing, see the known-issues list)
   * - S3
     - A signed UNMAPPED entry passes every check of a host-mapped read and returns data from before the unmap.
     - high
     - The entry's kind must be MAPPED, and any other kind falls back with its own reason (specification, section Host-held map).
     - not built (host-held map)
   * - S4
     - A 4-unit map page is split across two superblocks, and GC erases the half that the valid count does not cover.
     - high
     - A map page fills one whole plane page, never one that holds a summary (specification, section Placement).
     - not built (full-size map pages)
   * - S5
     - Wear leveling holds host writes for as long as any cold superblock is over the limit.
     - medium
     - A wear-leveling move needs ``WL_INTERVAL`` greedy victims since the last one and a pool above the reserve, and adds nothing to the credit.
     - ``gc_wear`` (failing, see the known-issues list)
   * - S6
     - A map entry signed before a reset verifies again after it, because the key, epoch and generation repeat, and returns pre-reset data.
     - high
     - A nonce that software never repeats is loaded with the key and signed into every entry, and nothing is exported or verified before a key is loaded.
     - not built (host-held map)

The first case of the second review, GC at full size writing more map pages
than it frees, is still being assessed with the garbage collector.

Protocol models
---------------

The Murphi models of the L2P protocol and of the map pipeline (the Makefile
target ``model``) were written from the specification while the units were
built, and each case below failed an earlier version of a model. The rule
beside it is now in the specification, and each case is a directed test of
the map unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - A commit CAS reaches the map before the write that set BUFFERED, fails, frees the entry, and the write then points at a free entry.
     - high
     - The allocator sends a commit CAS only after the map has reported the entry's commit.
     - ``commit_reported_when_applied``
   * - M2
     - A wake for a freed entry reaches the command intake before the answer that parks a read, and the read never wakes.
     - high
     - Wakes leave the map in the same order as unit answers.
     - ``wake_after_parking_answer``
   * - M3
     - A miss takes a slot as its clean victim while a relocation CAS in stage C still writes it.
     - high
     - A slot that a request in stage B, C or D uses is never a victim.
     - ``victim_not_in_use``
   * - M4
     - A request waiting in stage A for a victim blocks the replay that would free one.
     - high
     - A replay is decided ahead of a request that waits in stage A.
     - ``waiter_list_full_replay``
   * - M5
     - A held stage C compares a CAS against a word that stage D has since replaced, and overwrites an acknowledged unmap.
     - high
     - While stage C holds, it takes stage D's word.
     - ``back_to_back_same_word``, with random backpressure on the valid-count port
   * - M6
     - GC waits on a forced writeback that sits in a partial die group that nothing pads.
     - high
     - The collector's waits and forced copies are padded.
     - ``gc_wait_on_writeback_pads``
