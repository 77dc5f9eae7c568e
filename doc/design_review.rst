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

==== ================================================ ======== ==================================================== ======================================
Id   Failing case                                     Severity Fix                                                  Test or run
==== ================================================ ======== ==================================================== ======================================
R1   A host-mapped read passes its tag and generation high     The export writes the new generation before it      not built (host-held map)
     checks, then an export or a deactivate and                clears the bitmap, and the checker compares the
     reuse of its subregion clears the dirty bit, and          slot's subregion and generation again in the cycle
     the read returns data older than an                       the dirty bit returns.
     acknowledged write.
R2   A failed host superblock becomes a GC victim     high     A superblock is CLOSED, and a candidate, only when   not built (GC); the CLOSED rule is
     while its earlier CASes wait on map misses, and           every placed unit is programmed and its CAS          asserted in the allocator
     the CASes land in an erased block.                        answered.
R3   A dirty segment is evicted into the idle GC      high     Every waiter on a placed but unprogrammed unit       ``test_evict``
     stream's partial die group, and a miss to it              asks for that die group to be padded.
     waits for a program that never comes.
R4   Pacing counts host and relocation units only,    high     Every non-relocation unit adds V credits and every   not built (GC)
     so map pages, summaries and pads sink the pool            relocation removes U - V.
     to the reserve and host writes wait.
R5   Key rotation during an export signs the rest     high     Rotation ends the export with ROTATE_KEY, frees      not built (host-held map)
     under the new epoch with an old generation, and           every slot and then restarts the counter.
     a later export reuses that generation.
R6   Writes acknowledged while host placement is      medium   A flush records the newest write-buffer entry        ``test_flush``
     held are not covered by a flush that records              allocated before it and waits for it and every
     the placement position.                                   older entry.
R7   A read resolves a PPA in a victim, waits in a    medium   A read joins the read epoch in the cycle its PPA is  not built (GC)
     full queue, and the victim is erased under it.            resolved, and the erase waits for the old epoch.
R8   Unordered GC liveness lookups and unpaired       high     Lookups are grouped by segment, GC reads take full   not built (GC, write target)
     reads use far more than 5% of die time.                   pages and are paired, and the flash timing is fixed
                                                               from a datasheet.
R9   GC slots held until program done leave no        high     Programs report data taken, and GC slots are freed   not built (GC)
     slack.                                                    then.
R10  The write-target test takes up to 80 minutes.    high     Fills run at zero latency and timing is on only for  not built (write target)
                                                               the measured window.
R11  A program failure in the die group that holds    high     A superblock closed by a failure is walked by OOB,   not built (failures)
     the summary leaves the superblock unwalkable.             not by its summaries.
R12  Retirements leave a pool that never exceeds the  high     Read-only mode starts by the capacity rule of the    not built (failures)
     reserve, and writes hang before read-only mode.           specification, section Placement.
R13  A map page read failure leaves valid counts      high     A sticky map-loss flag lets a walked victim be       not built (GC)
     that nothing can reach.                                   erased with its leftover count cleared.
R14  Late completions and map beats from before a     high     The flash side drives an idle input, and the block   ``test_reset``
     reset match new operations.                               issues nothing and drops everything until it has
                                                               seen it.
R15  Budget slips in the plan.                        low      Corrected in the plan.                               none needed
==== ================================================ ======== ==================================================== ======================================

Second review
-------------

==== ================================================ ======== ==================================================== ======================================
Id   Failing case                                     Severity Fix                                                  Test or run
==== ================================================ ======== ==================================================== ======================================
S2   A program failure places again units of a later  high     After a failure the block waits for every issued     not built (failures)
     die group whose program is still running, the             program of the superblock, and places again only
     integrator reuses their slots, and the second             the failed and never-issued die groups
     program stores foreign data under the old LBA.            (specification, section Failures).
S3   A signed UNMAPPED entry passes every check of a  high     The entry's kind must be MAPPED, and any other kind  not built (host-held map)
     host-mapped read and returns data from before             falls back with its own reason (specification,
     the unmap.                                                section Host-held map).
S4   A 4-unit map page is split across two            high     A map page fills one whole plane page, never one     not built (full-size map pages)
     superblocks, and GC erases the half that the              that holds a summary (specification, section
     valid count does not cover.                               Placement).
S5   Wear leveling holds host writes for as long as   medium   A wear-leveling move needs ``WL_INTERVAL`` greedy    not built (GC)
     any cold superblock is over the limit.                    victims since the last one and a pool above the
                                                               reserve, and adds nothing to the credit.
S6   A map entry signed before a reset verifies       high     A nonce that software never repeats is loaded with   not built (host-held map)
     again after it, because the key, epoch and                the key and signed into every entry, and nothing is
     generation repeat, and returns pre-reset data.            exported or verified before a key is loaded.
==== ================================================ ======== ==================================================== ======================================

The first case of the second review, GC at full size writing more map pages
than it frees, is still being assessed with the garbage collector.
