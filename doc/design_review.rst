Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below is a concrete failing case
that they worked through the plan, with the fix that the plan and the
specification now carry and the test or run that covers it. Tests are named
by module and case.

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
     - ``test_hmap_race.hmap_race_export`` and ``test_hmap_race.hmap_race_deactivate_reuse``; ``test_hmap_unit.stale_entry_races_export`` on the unit bench
   * - R2
     - A failed host superblock becomes a GC victim while its earlier CASes wait on map misses, and the CASes land in an erased block.
     - high
     - A superblock is CLOSED, and a candidate, only when every placed unit is programmed and its CAS answered.
     - ``test_gc_failures.gc_host_program_fail_with_misses``; the CLOSED rule is asserted in the allocator
   * - R3
     - A dirty segment is evicted into the idle GC stream's partial die group, and a miss to it waits for a program that never comes.
     - high
     - Every waiter on a placed but unprogrammed unit asks for that die group to be padded, except a miss, which fills by slot read (M4).
     - ``test_evict.evict_dirty_miss_waits``
   * - R4
     - Pacing counts host and relocation units only, so map pages, summaries and pads sink the pool to the reserve and host writes wait.
     - high
     - Every non-relocation unit adds V credits and every relocation removes U - V.
     - ``test_gc_steady.gc_steady``, and ``test_gc_map_reserve.gc_map_reserve`` with a full writeback table
   * - R5
     - Key rotation during an export signs the rest under the new epoch with an old generation, and a later export reuses that generation.
     - high
     - Rotation ends the export with ROTATE_KEY, frees every slot and then restarts the counter.
     - ``test_hmap_rotate.hmap_rotate_during_export``
   * - R6
     - Writes acknowledged while host placement is held are not covered by a flush that records the placement position.
     - medium
     - A flush records the newest write-buffer entry allocated before it and waits for it and every older entry.
     - ``test_flush.flush_descriptors_held``, ``test_flush.flush_programs_stalled``
   * - R7
     - A read resolves a PPA in a victim, waits in a full queue, and the victim is erased under it.
     - medium
     - A read joins the read epoch in the cycle its PPA is resolved, and the erase waits for the old epoch.
     - ``test_gc_read_erase.gc_read_erase``
   * - R8
     - Unordered GC liveness lookups and unpaired reads use far more than 5% of die time.
     - high
     - Lookups are grouped by segment, GC reads take full pages and are paired, and the flash timing is fixed from a datasheet.
     - ``test_write_target.write_target`` (outside CI and not run to its end, see the known-issues list); ``make drive-model-test`` gives the model's die-time split
   * - R9
     - GC slots held until program done leave no slack.
     - high
     - Programs report data taken, and GC slots are freed then.
     - ``test_gc_failures.gc_program_fail_mid_stripe``, ``test_gc_mutants.gc_reread_last_slot``, ``test_write_target.write_target`` (outside CI, see the known-issues list)
   * - R10
     - The write-target test takes up to 80 minutes.
     - high
     - Fills run at zero latency and timing is on only for the measured window.
     - ``test_write_target.write_target``. Its fills are bound by the metadata streams, so the whole test needs some 15 million cycles, hours in the simulator. It runs outside CI (see the known-issues list)
   * - R11
     - A program failure in the die group that holds the summary leaves the superblock unwalkable.
     - high
     - A superblock closed by a failure is walked by OOB, not by its summaries.
     - ``test_gc_failures.gc_summary_program_fail``
   * - R12
     - Retirements leave a pool that never exceeds the reserve, and writes hang before read-only mode.
     - high
     - Read-only mode starts by the capacity rule of the specification, section Placement.
     - ``test_gc_retire.gc_erase_fail_read_only``
   * - R13
     - A map page read failure leaves valid counts that nothing can reach.
     - high
     - A record of map loss since reset, which software cannot clear, lets a walked victim be erased with its leftover count cleared.
     - ``test_gc_retire.gc_map_loss``, ``test_gc_map_loss.gc_map_loss_cleared``
   * - R14
     - Late completions and map beats from before a reset match new operations.
     - high
     - The flash side drives an idle input, and the block issues nothing and drops everything until it has seen it.
     - ``test_reset.reset_late_completions``
   * - R15
     - Budget slips in the plan.
     - low
     - Corrected in the plan.
     - none needed

Second review
-------------

After the first landing the plan was read again against the full-size
geometry and the failure cases. Each case below held for the plan of that
time.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - At full size, GC of randomly written data uses more space than it frees until writes hang. A summary group's 1,023 LBAs fall in about 1,007 of 32,768 segments with 16 cached, so nearly every relocation CAS dirties another segment, whose eviction writes a 4-unit map page into the GC stream. Each live unit then costs 5 units, the reserve runs out in mid-victim, GC superblocks end up one fifth live data, and the credit holds the host.
     - high
     - Map pages go to a map stream of their own, pacing holds the host at or below ``GC_LOW``, relocations commit grouped by segment, and the reserve is 2 + ``MAP_PAGE_UNITS`` superblocks (specification, sections Placement and Garbage collection and pacing).
     - drive model at the product's ratios, ``make drive-model``, which still finds no steady state (see the known-issues list); ``test_map4_gc.map4_gc_steady``
   * - S2
     - A program failure places again units of a later die group whose program is still running. That program completes, the integrator frees and refills its slots, and the second program stores foreign data under the old LBA.
     - high
     - After a failure the block waits for every issued program of the superblock, and places again only the failed and never-issued die groups (specification, section Failures).
     - ``test_gc_failures.gc_program_fail_later_group_running``, ``test_gc_failures.gc_host_program_fail_with_misses``, ``test_gc_failures.gc_program_fail_mid_stripe``, ``test_gc_failures.gc_retire_many_fails``
   * - S3
     - A signed UNMAPPED entry, whose PPA field is 0, passes every check of a host-mapped read, which reads PPA 0 and returns the data of LBA 0 from before the unmap.
     - high
     - The entry's kind must be MAPPED, and any other kind falls back with reason TYPE (specification, section Host-held map).
     - ``test_hmap_fallback.hmap_fallback_reasons``
   * - S4
     - A 4-unit map page is split across two superblocks, and GC erases the half that the second superblock's count does not cover.
     - high
     - A map page fills one plane page that holds no summary offset (specification, section Placement).
     - ``test_map4_gc.map4_gc_steady``, ``test_map4_host.map4_evict_all_segments``, and the map page placement check of every GC test
   * - S5
     - Wear leveling holds host writes for as long as any cold superblock is over the limit, because a fully live cold victim removes no credit. At full size 600 cold superblocks take about an hour.
     - medium
     - At most one wear-leveling move every ``WL_INTERVAL`` greedy victims, only with the pool above ``GC_LOW``, and its V stays out of the credit, which paces the host by units checked and moved instead.
     - ``test_gc_wear.gc_wear``, ``test_gc_wear.gc_wear_pool_low``
   * - S6
     - After a reset the epoch and generation restart and the same key can be loaded again, so a map entry signed before the reset verifies again and returns data from before the reset, which the flash still holds.
     - high
     - A nonce that software never repeats across resets is loaded with the key and signed into every entry, and nothing is exported or verified before a key is loaded (specification, section Host-held map).
     - ``test_hmap_reset.hmap_reset_mid_export`` and ``test_hmap_reset.hmap_reset_mid_verify``

Review of the map stream
------------------------

The change that gave map pages their own stream was reviewed in the same
way, by a reviewer who had only the requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - At full size a half-live data victim causes about 4V map units through its CASes, which add more credit than its relocations remove. The host is held for the whole victim, the victim takes 2.5 superblocks to free one, nearly empty map victims then give all their space to the host, and the host ends up waiting at the reserve.
     - high
     - Host placement also waits while GC is active and the pool holds ``GC_LOW`` or fewer superblocks (reset value ``GC_RESERVE`` + 1 + ``MAP_PAGE_UNITS``), between victims too.
     - ``make drive-model``; the free-superblock check of ``test_gc_steady.gc_steady``, the reserve watch of ``test_gc_map_reserve.gc_map_reserve`` and the reserve watch of ``test_write_target.write_target`` (outside CI and not run to its end, see the known-issues list)
   * - M2
     - Map pages counted in the valid count break the rule that a valid count equals the L2P entries pointing into its superblock, for every map superblock.
     - medium
     - Each superblock keeps a map page count beside its valid count, and V is the valid count plus ``MAP_PAGE_UNITS`` times the map page count.
     - the check of both counts of every superblock at the end of every GC test
   * - M3
     - A wear-leveling or retirement victim frees no space and leaves the credit at zero, so the host runs unpaced, the pool falls two superblocks, and the host waits for a free superblock with the reserve intact.
     - medium
     - Wear leveling starts only with the pool above ``GC_LOW``, and once the pool has fallen to ``GC_LOW`` a credit of its own paces the host half a unit for each unit checked and half a unit for each unit moved.
     - ``test_gc_wear.gc_wear_pool_low``, ``test_gc_retire.gc_retire_at_reserve``
   * - M4
     - At the test geometry most misses hit a segment whose writeback waits in the map stream's open die group. Each asks for a pad, map die groups carry about 3.3 pages of 8, and about 30% of misses wait a program time, so write amplification depends on flash timing.
     - medium
     - A miss to a segment whose writeback is in flight fills from the writeback's metadata slot by a SLOT_READ, without a die access and without a pad. The protocol model checks the slot read first.
     - ``test_gc_slot_read.slot_read_program_held``, ``test_gc_slot_read.slot_read_partial_group``, ``test_evict.evict_dirty_miss_waits``; ``make model`` with the slot read (P7, P8)
   * - M5
     - At the test geometry the liveness checks and the commits each load every segment of a group, in the same order, so GC reads, map loads and host misses take about 8% of die time against a budget of 5%.
     - medium
     - Commits run in the reverse of the segment order of the checks, and the write target is judged on the datasheet's read and program times with the erase time scaled by pages per block. A miss is listed with its die-time split.
     - ``test_write_target.write_target`` and its die-time split (outside CI and not run to its end, see the known-issues list); ``make drive-model-test`` gives the model's split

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
   * - P1
     - A commit CAS reaches the map before the write that set BUFFERED, fails, frees the entry, and the write then points at a free entry.
     - high
     - The allocator sends a commit CAS only after the map has reported the entry's commit.
     - ``test_map_murphi.commit_reported_when_applied``
   * - P2
     - A wake for a freed entry reaches the command intake before the answer that parks a read, and the read never wakes.
     - high
     - Wakes leave the map in the same order as unit answers.
     - ``test_map_murphi.wake_after_parking_answer``
   * - P3
     - A miss takes a slot as its clean victim while a relocation CAS in stage C still writes it.
     - high
     - A slot that a request in stage B, C or D uses is never a victim.
     - ``test_map_murphi.victim_not_in_use``
   * - P4
     - A request waiting in stage A for a victim blocks the replay that would free one.
     - high
     - A replay is decided ahead of a request that waits in stage A.
     - ``test_map_murphi.waiter_list_full_replay``
   * - P5
     - A held stage C compares a CAS against a word that stage D has since replaced, and overwrites an acknowledged unmap.
     - high
     - While stage C holds, it takes stage D's word.
     - ``test_map_cas.back_to_back_same_word``, with random backpressure on the valid-count port
   * - P6
     - GC waits on a forced writeback that sits in a partial die group that nothing pads.
     - high
     - The collector's waits and forced copies are padded.
     - ``test_map_murphi.gc_wait_on_writeback_pads``
   * - P7
     - A writeback's program completes and frees its table entry, and with it the metadata slot, while a slot read of that slot is still outstanding, so the fill reads a reused slot.
     - high
     - A writeback table entry and its metadata slot are freed only once the program is done, the directory updated and no slot read of it outstanding.
     - ``test_map_murphi.slot_held_for_slot_read``
   * - P8
     - A segment filled by a slot read is dirtied by a CAS and evicted while its first writeback is still in flight, so two writebacks of one segment race for the directory.
     - high
     - A dirty slot whose segment has a writeback in flight is never a victim.
     - ``test_map_murphi.refilled_segment_kept_dirty``
