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
  failing units, the test goes on, and the read fails the test at its end,
* a cycle budget for the whole test and a limit on cycles without a
  response.

At the end of each test the testbench flushes, checks that the latest data
of every LBA is in flash, reads back every LBA that was written, compares
each programmed summary with the units it lists, waits for the flash side to
stay idle and reads all 29 counters over APB. The model predicts the host,
command and drop counters. The programmed, erase, failure and map read
counters must equal what the NAND model saw at the flash ports, and
``RETIRED`` the superblocks that failed a program or an erase.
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
``evict_dirty_miss_waits``             Seventeen dirty segments evict segment 0, whose  Map cache, Placement      R3, eviction of a dirty
                                       writeback sits alone in the idle GC stream, and                            segment while a miss to
                                       a miss to it must pad and wait                                             it waits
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
``gc_steady``                          30,000 units of random writes, reads, unmaps     Garbage collection and    Writes never stall while
                                       and flushes over 6,144 LBAs in all 24 segments   pacing, Placement         the reserve holds (R4)
                                       with ``GC_START`` 40, backpressure, and GC
                                       counters against the flash. The test fails if
                                       WRITEs wait while no host data is programmed
                                       for 100,000 cycles and ``POOL`` shows more free
                                       superblocks than ``GC_RESERVE`` all that time.
                                       Pacing may hold host placement for a whole
                                       victim, so the ports cannot tell a shorter wait
                                       for a superblock from pacing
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
``gc_erase_fail_read_only``            Nine erase failures after reset retire nine      Failures, Placement       R12
                                       superblocks, 22,016 LBAs are written and 3,000
                                       units rewritten with no WRITE hanging, a tenth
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
until the drive has been rewritten once more. Then every flash time is
multiplied by 1/250 (a program takes 2,736 cycles, a multi-plane read 127,
an erase 21,600), 200 writes let the queues fill, and a window of 2,000
programmed host units is measured. At this scale a program still takes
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

The drive model leaves open what the specification leaves open and takes
these choices: a victim's liveness checks visit segments in ascending order,
relocation CASes reach the map in program order, and host placement waits on
the credit only while the victim still has units to read or place. The drive model reports
no steady state, and the test fails, when the free pool runs out or more
than 50,000 units are programmed at a write amplification above 20. You run
it alone, without a simulator, with ``python3 -m model.drive_model`` from
``dv`` (``--help`` lists the workload and model options).

Not built
---------

These cases need features the block does not have yet, so no test exists
for them.

================================================ ==========================================
Case                                             Waits for
================================================ ==========================================
HMREAD with a loaded key, EXPORT, DEACTIVATE,    the host-held map
reload hints, key rotation with verifies in
flight (R5), an entry exported before a GC move,
unmap of a whole active subregion, R1
the host-mapped read and export targets          the host-held map
protocol model counterexamples                   none have been handed to the tests yet
================================================ ==========================================
