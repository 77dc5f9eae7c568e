Test plan
=========

The top-level tests drive ``cfl_top`` at the test geometry through cocotb. A
Python transaction model, written from the specification alone, predicts
every response, every read's slot contents and every counter. A NAND model
sits behind the descriptor and completion ports. It stores each unit's data
signature, OOB tag and sequence number, sends map pages back on the metadata
in stream ahead of their completions, and fails the test on any breach of
the flash interface rules. A drive model follows placement, garbage
collection, pacing, wear leveling and the map cache unit by unit and
predicts write amplification. The three models live in ``dv/model`` and
have their own unit tests there, which you run with ``pytest dv/model``.

How the tests check the block
-----------------------------

A unit's data is a signature of its LBA and a write number that is unique
over the run, so a stale or foreign read is caught wherever it comes from.
The testbench writes the signature into the host slot before the WRITE is
offered, and the NAND model copies the slot when it reports data taken. The
model applies commands in acceptance order, so the expected contents of a
read are fixed when it is accepted.

Every test checks the following as it runs:

* the status of every response, and for READ the contents of every slot,
* that a FLUSH is answered only after every WRITE acknowledged before its
  acceptance has been programmed,
* the descriptor rules: pages of a block programmed in order and only after
  an erase, no read of an erased or unwritten page, at most two operations
  per die and one program per plane page outstanding, unique operation IDs,
  beats of one operation back to back, sequence numbers unique, rising on
  each die and without gaps once the flash side is idle,
* that every programmed unit's OOB matches its slot (the LBA of a DATA unit,
  a writeback slot for MAP, a summary slot for SUMMARY at the summary
  offset, the pad slot for PAD),
* that every MAPPED entry of a written-back map page points at a unit whose
  OOB is DATA of that LBA,
* that every map page fills one plane page (``MAP_PAGE_UNITS`` 4) or one
  unit (``MAP_PAGE_UNITS`` 1) at no summary offset, and that no superblock
  holds both MAP and DATA units,
* that a SLOT_READ has the fields of the specification, names as its source
  a slot whose whole page has been sent on the metadata out stream, and is
  offered while nothing more is sent into that slot until its completion.
  The NAND model answers it from its copy of the source slot at once,
* that every valid and payload holds until its transfer, that no ready or
  valid is high in reset, that ``o_fcomp_ready`` stays high after the sweep,
  and that no descriptor is offered before ``i_flash_idle`` has been seen
  high after a reset,
* that no superblock gets a PROGRAM offered more than 2,000 cycles after a
  failed program of it was reported (programs that the scheduler had queued
  may still leave, and the test logs them), that a superblock retired by a
  failed program is never erased, and that after a failed erase no die of it
  is erased again and nothing is programmed in it. A descriptor already
  offered when a failure arrived may still go out, because a valid must hold
  until its transfer,
* that no page whose program failed is read, because a retired superblock
  is walked through its programmed die groups only. Such a read returns
  failing units, the test goes on, and the read fails the test at its end.
  Die groups of a superblock that failed after its first four failed ones
  are exempt, because the retire report lists only four,
* that no retired superblock is ever erased,
* a cycle budget for the whole test and a limit on cycles without a
  response.

At the end of each test the testbench flushes, checks that the latest data
of every LBA is in flash, reads back every LBA that was written, compares
each programmed summary with the units it lists, waits for the flash side to
stay idle and reads all 29 counters over APB. The model predicts the host,
command and drop counters. The programmed, erase, failure and map read
counters must equal what the NAND model saw at the flash ports (for
``MAP_READS`` the map page READ descriptors, without SLOT_READs), and
``RETIRED`` the superblocks that failed a program or an erase or that GC
retired after a walk with unreadable units.
``MAP_WRITEBACKS`` must lie between the map pages programmed and the pages
streamed out, because the specification does not say which of the two it
counts.

GC is checked from the ports as far as they show it:

* ``GC_VICTIMS`` lies between the summary reads (one per victim at the test
  geometry) plus the superblocks walked after a failed program, and the
  victims that can have been released: superblocks erased again after being
  written, retired ones, and written superblocks that the pool count says
  are back in the pool unerased.
* ``GC_RELOCATIONS`` plus ``GC_CAS_FAILS`` equals the relocated units
  programmed. A relocation's CAS has failed for certain if the write or
  unmap that replaced its data was answered before the relocation's program
  was done, and has succeeded for certain if nothing replaced the data or a
  host read found the copy. Each counter must lie between its certain count
  and that count plus the open cases.
* ``POOL`` lies between the usable superblocks less the written ones and the
  open streams, and the usable superblocks.

Random tests use fixed seeds derived from the run's seed and the test name.
Where a test below names backpressure, the testbench holds the ready of the
response port, the descriptor port and both output streams low at random,
and offers commands and completions with random gaps. The simulator starts
every register of the block from a random value. The flash model runs at
zero latency unless a test says otherwise.

The tests of the host data path write fewer than 20,000 units, overwrites
included, so they finish before GC starts at its reset thresholds. The GC
tests raise ``GC_START`` and ``GC_STOP`` over APB and write a working set
with LBAs in every map segment, so that GC collects many victims in a short
run and every victim touches every segment.

At the end of every GC test, once the flash side is idle after the final
flush, the testbench checks both counts of every superblock (planned). It
reads each superblock's valid count and map page count from ``cfl_alloc``
by hierarchical access and compares them with the model: the valid count
must equal the LBAs whose latest data the model places in that superblock,
and the map page count the segments whose latest programmed map page lies
in it. A retired superblock is checked the same way.

Tests
-----

====================================== ================================================ ========================= ==========================
Test                                   Covers                                           Specification section     Finding or required case
====================================== ================================================ ========================= ==========================
``smoke``                              A WRITE offered through reset and taken in the   Reset, Command            Reset, first cycle after
                                       first ready cycle, then reads, unmap and flush   acceptance, Registers     the sweep
                                       of a few LBAs at both ends, ID and GEOMETRY
``rw_edges``                           LBA 0, the last LBA, ranges ending at the last   Command acceptance,
                                       LBA, length 256 in every subregion, reads        Reads, Unmap
                                       across subregion boundaries, long unmaps
``rw_read_after_write``                Reads accepted behind writes of the same LBAs    Ordering on one LBA,
                                       (parked on BUFFERED), overwrites while their     Reads, Writes and flush
                                       programs are in flight, unmap behind a write
``rw_all_tags_busy``                   All 32 tags in flight with responses held, then  Command acceptance,
                                       400 random commands over a hot set, random       Ordering on one LBA
                                       backpressure on responses, descriptors and both
                                       output streams
``illegal_commands``                   Every INVALID form of every opcode, an illegal   Command acceptance,
                                       command holding its tag until its response, and  Failures
                                       that no illegal WRITE or UNMAP changes data
``busy_tag_drop``                      Commands of every kind on a tag in flight are    Command acceptance
                                       taken, dropped without response and counted in
                                       ``BUSY_TAG_DROPS``, and change nothing
``unknown_completion``                 Completions with an ID not outstanding are       Completions
                                       dropped and counted
``register_errors``                    Reset values and masks of the read-write         Registers
                                       registers, writes to the write-only registers
                                       without error, PSLVERR on writes to read-only
                                       registers, reads of write-only ones, unmapped
                                       addresses and partial strobes
``read_errors``                        A failed unit read answers MEDIA_ERROR, an OOB   Reads, Host command,
                                       of another LBA answers INTEGRITY and wins over   Failures
                                       MEDIA_ERROR in one command, rewritten LBAs read
                                       cleanly
``evict_dirty_miss_waits``             Seventeen dirty segments evict segment 0, whose  Map cache, Placement      R3, M4, eviction of a
                                       writeback sits alone in the map stream's open                              dirty segment while a miss
                                       die group, and a miss to it fills by SLOT_READ                             to it waits
                                       at once, with no pad and no program
``evict_all_segments``                 All 24 segments compete for 16 slots with        Map cache, Metadata
                                       misses behind writebacks, map pages read back    streams
                                       through the metadata in stream, backpressure
``flush_descriptors_held``             FLUSH of 200 acknowledged units while            Writes and flush          R6
                                       descriptor backpressure holds placement, then a
                                       reset under traffic, after which the flushed
                                       units must still be in flash
``flush_programs_stalled``             The same with the flash side holding every       Writes and flush          R6
                                       program before data taken
``flush_racing_writes``                An empty FLUSH answered at once, then flushes    Writes and flush
                                       among writes in flight with backpressure
``reset_late_completions``             Reset with a map read, programs and erases held  Flash idle and reset,     R14, reset under traffic
                                       on the flash side, whose completions and map     Reset
                                       beats arrive after the sweep and must be dropped
                                       and counted as stale, ``i_flash_idle`` held low
                                       for 2,000 cycles, a WRITE in the first cycle
                                       after the sweep, and all 24,576 LBAs reading
                                       zeros
``reset_random_traffic``               Reset at a random point of random traffic with   Reset, The flash model    Reset under traffic
                                       the flash model's timing scaled by 1/5,000, then
                                       every LBA written before it reads zeros
``random_long``                        1,500 random commands over the whole range and   Every section of the
                                       a hot set with backpressure                      host interface
``gc_steady``                          30,000 units of random writes, reads, unmaps and Garbage collection and    Writes never stall while
                                       flushes over 6,144 LBAs in all 24 segments with  pacing, Placement         the reserve holds (R4, M1)
                                       ``GC_START`` 40, backpressure, and GC counters
                                       against the flash. The test fails if WRITEs wait
                                       while no host data is programmed for 100,000
                                       cycles and ``POOL`` shows more free superblocks
                                       than ``GC_LOW`` all that time. Pacing may hold
                                       host placement for a whole victim, so the ports
                                       cannot tell a shorter wait for a superblock from
                                       pacing. An assertion in the allocator (planned)
                                       checks that the host stream never waits for a
                                       free superblock while pacing does not hold it
``gc_race``                            Each LBA that a GC read fetches is rewritten     Garbage collection and    Host overwrite racing a
                                       and read at once (all hot LBAs, half of the      pacing                    GC copy, R7
                                       rest), so overwrites race copies in flight. No
                                       read returns the old copy and at least one
                                       relocation CAS fails
``gc_read_erase``                      19,968 LBAs in all segments written and then     Read epoch, Garbage       R7
                                       overwritten at random until the pool is at       collection and pacing
                                       ``GC_RESERVE``, with ``GC_START`` 2 and
                                       ``GC_STOP`` 3 so a released victim is erased at
                                       once and ``AGING_LIMIT`` 1. Then flash times at
                                       1/1,000, and every live LBA of a victim is read
                                       from its summary read on, and every LBA that a
                                       GC read fetches, for 6 victims. No read reaches
                                       an erased page, every read returns the latest
                                       data, and host reads must reach victims
``gc_wear``                            ``WL_LIMIT`` 2 and ``WL_INTERVAL`` 1, cold data  Garbage collection and
                                       written once in four superblocks and a hot       pacing
                                       range rewritten until every cold superblock has
                                       been erased again
``gc_program_fail_mid_stripe``         A relocation program on die 1 fails while GC     Failures, Garbage         Program failure mid-stripe
                                       runs. Copies are read again, the superblock      collection between units  during GC, R9
                                       retires after GC has walked it
``gc_summary_program_fail``            The program that carries a summary fails, and    Failures                  R11
                                       GC walks the superblock by OOB
``gc_host_program_fail_with_misses``   A host program fails with map misses in every    Failures                  R2
                                       segment pending
``gc_erase_fail_read_only``            Seven erase failures after reset retire seven    Failures, Placement       R12
                                       superblocks, 22,016 LBAs are written and 3,000
                                       units rewritten with no WRITE hanging, an eighth
                                       failure turns the block read-only, WRITE and
                                       UNMAP answer READ_ONLY, reads and FLUSH go on
``gc_map_loss``                        A map page read fails, its segment reads         Failures, Map cache       R13
                                       MEDIA_ERROR, everything else is rewritten so GC
                                       must collect superblocks with unreachable
                                       units, ``MAP_LOSS_CLEARED`` rises, lost LBAs
                                       read MEDIA_ERROR until rewritten, and
                                       ``CTRL.CLEAR_MAP_LOSS`` clears the status bit
``gc_reset``                           Reset while a relocation program is at the       Reset, Flash idle and     Reset under traffic
                                       flash, a WRITE in the first cycle after the      reset
                                       sweep, written LBAs read zeros, then GC again
``write_target``                       Write target, see below                          The flash model,          R8, R10
                                                                                        Garbage collection and
                                                                                        pacing
====================================== ================================================ ========================= ==========================

Write target
------------

``write_target`` writes the workload of the requirements: a sequential fill
of all 24,576 LBAs in 256-unit writes, a second fill that writes every LBA
once in random order in 4 KiB writes, then uniform random 4 KiB writes. Both
fills and 25,000 further random writes run against the zero-latency flash
model. The further writes are needed because the second fill leaves every
superblock of the first one without a valid unit, so GC costs almost nothing
until the drive has been rewritten once more. Then the write-target timing
of the flash model is switched on (datasheet read and program times, erase
time scaled by pages per block), with every time multiplied by 1/250, so a
program takes 2,736 cycles, a multi-plane read 127 and an erase 600. After
200 writes have let the queues fill, a window of 2,000 programmed host units
is measured. At this scale a program still takes
longer than the metadata streams need for the map pages that its units
cause to be written and read (256 beats each at the test geometry), so the
window measures the flash. Every ready is held high in this test, because
backpressure would measure the testbench.

The drive model runs the same workload with the same seed, the same scale
and the same window, and the test compares the two windows:

* host throughput must reach 95% of the die program bandwidth divided by
  the model's write amplification. The die program bandwidth is one die
  group (8 units) per die per program operation, which takes the program
  time plus the transfer of its two plane pages,
* measured write amplification, all programmed units over host units
  programmed in the window, must lie within 3% of the model's,
* the die time split into program, read, erase and idle is reported.

The test also reports the die-time split and the host throughput
recomputed from the window's operations with every erase counted at the
unscaled time (21,600 cycles at this scale), labelled as unscaled. These
figures are for information and decide nothing. A missed target is listed
in the known-issues list with the split.

The drive model follows the commit order and the pacing of the
specification. Where the specification leaves a choice open it takes this
one: a summary group's liveness checks visit its segments in ascending
order. The drive model reports no steady state, and the test fails, when
the free pool runs out or more than 50,000 units are programmed at a write
amplification above 20. You run it alone, without a simulator, with
``python3 -m model.drive_model`` from ``dv`` (``--help`` lists the workload
and model options).

Drive model at the product's ratios
-----------------------------------

The test geometry cannot show what happens to GC at full size, where a
summary group's 1,023 LBAs fall in about 1,007 of 32,768 segments and nearly
every relocation CAS loads another segment. ``make drive_ratios`` (planned)
runs the drive model alone, outside CI, at a geometry that keeps those
ratios:

=================== ==========
Parameter           Value
=================== ==========
``DIES``            8
``PLANES``          4
``PAGES``           72
``SUPERBLOCKS``     256
``USER_LBAS``       2,097,152
``SEG_ENTRIES``     64
``SEGMENTS``        32,768
``MAP_PAGE_UNITS``  4
=================== ==========

A superblock then holds nine summary groups, the user space is 512/576 of
the raw space as in the product, and the segments and cache slots are the
product's. The 4-unit map pages of 64 entries exist only in the model, so
that a group's LBAs fall in as many segments as at full size. The pool
thresholds are at their reset values. The workload is that of the write
target, with a steady window of 1,000,000 host units. The run passes when
the model reaches a steady state, the pool never falls below
``GC_RESERVE``, and no host write waits for a free superblock while pacing
does not hold it. It reports write amplification, the share of map units
among programmed units, the lowest pool level, and how many host
placements each pacing term held.

Map page configuration
----------------------

The ``map4`` configuration (planned) runs the top-level tests below with
4-unit map pages: ``DIES`` 2, ``PLANES`` 2, ``PAGES`` 32, ``SUPERBLOCKS``
256, ``USER_LBAS`` 98,304, ``SEG_ENTRIES`` 4,096, ``SEGMENTS`` 24 and
``MAP_PAGE_UNITS`` 4. Twenty-four segments compete for the 16 cache slots
as at the test geometry, a die group holds two map pages, and the plane
page at the summary offset 511 carries three pads and the summary. The pool
thresholds are at their reset values for 4-unit map pages (``GC_RESERVE``
6, ``GC_LOW`` 11) unless a test raises ``GC_START`` and ``GC_STOP``.

Planned tests
-------------

These tests cover the review findings and the features of the map stream.
They do not exist yet.

================================================= =========================================================== =================
Test                                              Covers                                                      Finding
================================================= =========================================================== =================
``test_evict.evict_slot_read_program_held``       The NAND model holds every program of the map stream        M4, R3
                                                  before data taken while misses reach segments whose
                                                  writebacks are in flight. Each fills by SLOT_READ without
                                                  waiting, no pad is programmed, and every read returns the
                                                  latest data. When the programs go on, each directory
                                                  update follows its program, and a writeback's slot is
                                                  reused only after its SLOT_READs have completed
``test_evict.evict_slot_read_fail``               A SLOT_READ completes with a fail bit, and another with a   M4
                                                  beat missing. The segment's entries read MEDIA_ERROR, map
                                                  loss is set, and rewritten LBAs read cleanly
``test_map4.map4_evict``                          ``evict_dirty_miss_waits`` and ``evict_all_segments`` in    S4, M4
                                                  the ``map4`` configuration, with every map page checked to
                                                  fill one plane page at no summary offset
``test_map4.map4_flush``                          ``flush_descriptors_held`` in the ``map4`` configuration    S4
``test_map4.map4_gc_steady``                      ``gc_steady`` in the ``map4`` configuration, with map       S1, S4, M1
                                                  superblocks collected, and no map page split across
                                                  superblocks or erased while its directory entry points
                                                  at it
``test_map4.map4_gc_race``                        ``gc_race`` in the ``map4`` configuration                   S4
``test_map4.map4_program_fail``                   ``gc_program_fail_mid_stripe`` in the ``map4``              S4
                                                  configuration, with a failed program of a die group that
                                                  holds map pages, which are placed again from their slots
``test_gc_wear.gc_wear_near_low``                 Wear leveling with ``WL_LIMIT`` 2 and ``WL_INTERVAL`` 2     S5, M3
                                                  while the pool stays near ``GC_LOW``. A wear-leveling
                                                  victim is chosen only with the pool above ``GC_LOW`` and
                                                  after two greedy victims, and no WRITE waits for a free
                                                  superblock
``test_gc_failures.gc_retire_at_reserve``         A program failure retires a superblock while the pool       M3
                                                  holds ``GC_RESERVE`` superblocks. The retirement victim is
                                                  walked and retired, the host is held until the pool is
                                                  above ``GC_LOW``, and no WRITE hangs
``test_gc_failures.gc_program_fail_later_group``  With the flash model's timing scaled by 1/1,000, a program  S2
                                                  on die 0 fails while the next die group of the same
                                                  superblock still programs on die 1. No unit of a die group
                                                  that completed is placed again, no host slot is programmed
                                                  twice, and every LBA reads its latest data
``test_gc_failures.gc_retire_many_fails``         Five die groups of one superblock fail. The retire report   S2
                                                  lists four, the walk skips them and reads the fifth, and
                                                  the superblock is never erased
count check of every GC test                      Both counts of every superblock against the model at the    M2
                                                  end of every ``gc_`` and ``map4_`` test (section How the
                                                  tests check the block)
``make drive_ratios``                             The drive model at the product's ratios (section Drive      S1, M1
                                                  model at the product's ratios)
``make model``                                    The protocol model of the L2P messages with SLOT_READ       M4
                                                  fills and the writeback table's release rule, and each
                                                  counterexample as a test of the map unit testbench
================================================= =========================================================== =================

Not built
---------

These cases need features the block does not have yet, so no test exists
for them.

================================================ ==========================================
Case                                             Waits for
================================================ ==========================================
HMREAD with a loaded key, EXPORT, DEACTIVATE,    the host-held map
reload hints, key rotation with verifies in
flight, an entry exported before a GC move,
unmap of a whole active subregion
``test_hmap.hmread_export_race``: an HMREAD      the host-held map
racing an export of its subregion, and a
deactivate and slot reuse (R1)
``test_hmap.rotate_during_export``: key          the host-held map
rotation in mid-export, then a re-export of the
subregion, whose generation must be new (R5)
``test_hmap.hmread_unmapped_entry``: WRITE LBA   the host-held map
0, FLUSH, UNMAP, EXPORT, then an HMREAD with the
signed UNMAPPED entry falls back with reason
TYPE and reads zeros (S3)
``test_hmap.reset_stale_entry``: an entry        the host-held map
signed before a reset, with the same key loaded
after it under a new nonce, falls back with
reason TAG, and an HMREAD or EXPORT before the
key load falls back or answers ROTATE_KEY (S6)
the host-mapped read and export targets          the host-held map
================================================ ==========================================
