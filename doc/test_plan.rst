Test plan
=========

The top-level tests drive ``cfl_top`` at the test geometry through cocotb. A
Python transaction model, written from the specification alone, predicts
every response, every read's slot contents and every counter. A NAND model
sits behind the descriptor and completion ports. It stores each unit's data
signature, OOB tag and sequence number, sends map pages back on the metadata
in stream ahead of their completions, and fails the test on any breach of
the flash interface rules. The model and the NAND model live in
``dv/model`` and have their own unit tests there, which you run with
``pytest dv/model``.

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
* a cycle budget for the whole test and a limit on cycles without a
  response.

At the end of each test the testbench flushes, checks that the latest data
of every LBA is in flash, reads back every LBA that was written, compares
each programmed summary with the units it lists, waits for the flash side to
stay idle and reads all 29 counters over APB. The model predicts the host,
command and drop counters. The programmed, erase and map read counters must
equal what the NAND model saw at the flash ports. ``MAP_WRITEBACKS`` must lie
between the map pages programmed and the pages streamed out, because the
specification does not say which of the two it counts.

Random tests use fixed seeds derived from the run's seed and the test name.
Where a test below names backpressure, the testbench holds the ready of the
response port, the descriptor port and both output streams low at random,
and offers commands and completions with random gaps. The simulator starts
every register of the block from a random value. The flash model runs at
zero latency unless a test says otherwise.

Because the block has no garbage collection yet, each test writes fewer than
20,000 units, overwrites included, so that the free pool of the test
geometry is never exhausted.

Tests
-----

=========================== ================================================ ========================= ==========================
Test                        Covers                                           Specification section     Finding or required case
=========================== ================================================ ========================= ==========================
``smoke``                   A WRITE offered through reset and taken in the   Reset, Command            Reset, first cycle after
                            first ready cycle, then reads, unmap and flush   acceptance, Registers     the sweep
                            of a few LBAs at both ends, ID and GEOMETRY
``rw_edges``                LBA 0, the last LBA, ranges ending at the last   Command acceptance,
                            LBA, length 256 in every subregion, reads        Reads, Unmap
                            across subregion boundaries, long unmaps
``rw_read_after_write``     Reads accepted behind writes of the same LBAs    Ordering on one LBA,
                            (parked on BUFFERED), overwrites while their     Reads, Writes and flush
                            programs are in flight, unmap behind a write
``rw_all_tags_busy``        All 32 tags in flight with responses held, then  Command acceptance,
                            400 random commands over a hot set, random       Ordering on one LBA
                            backpressure on responses, descriptors and both
                            output streams
``illegal_commands``        Every INVALID form of every opcode, an illegal   Command acceptance,
                            command holding its tag until its response, and  Failures
                            that no illegal WRITE or UNMAP changes data
``busy_tag_drop``           Commands of every kind on a tag in flight are    Command acceptance
                            taken, dropped without response and counted in
                            ``BUSY_TAG_DROPS``, and change nothing
``unknown_completion``      Completions with an ID not outstanding are       Completions
                            dropped and counted
``register_errors``         Reset values and masks of the read-write         Registers
                            registers, writes to the write-only registers
                            without error, PSLVERR on writes to read-only
                            registers, reads of write-only ones, unmapped
                            addresses and partial strobes
``read_errors``             A failed unit read answers MEDIA_ERROR, an OOB   Reads, Host command,
                            of another LBA answers INTEGRITY and wins over   Failures
                            MEDIA_ERROR in one command, rewritten LBAs read
                            cleanly
``evict_dirty_miss_waits``  Seventeen dirty segments evict segment 0, whose  Map cache, Placement      R3, eviction of a dirty
                            writeback sits alone in the idle GC stream, and                            segment while a miss to
                            a miss to it must pad and wait                                             it waits
``evict_all_segments``      All 24 segments compete for 16 slots with        Map cache, Metadata
                            misses behind writebacks, map pages read back    streams
                            through the metadata in stream, backpressure
``flush_descriptors_held``  FLUSH of 200 acknowledged units while            Writes and flush          R6
                            descriptor backpressure holds placement, then a
                            reset under traffic, after which the flushed
                            units must still be in flash
``flush_programs_stalled``  The same with the flash side holding every       Writes and flush          R6
                            program before data taken
``flush_racing_writes``     An empty FLUSH answered at once, then flushes    Writes and flush
                            among writes in flight with backpressure
``reset_late_completions``  Reset with a map read, programs and erases held  Flash idle and reset,     R14, reset under traffic
                            on the flash side, whose completions and map     Reset
                            beats arrive after the sweep and must be dropped
                            and counted as stale, ``i_flash_idle`` held low
                            for 2,000 cycles, a WRITE in the first cycle
                            after the sweep, and all 24,576 LBAs reading
                            zeros
``reset_random_traffic``    Reset at a random point of random traffic with   Reset, The flash model    Reset under traffic
                            the flash model's timing scaled by 1/5,000, then
                            every LBA written before it reads zeros
``random_long``             1,500 random commands over the whole range and   Every section of the
                            a hot set with backpressure                      host interface
=========================== ================================================ ========================= ==========================

Not built
---------

These cases need features the block does not have yet, so no test exists
for them.

================================================ ==========================================
Case                                             Waits for
================================================ ==========================================
READ_ONLY status (R12)                           superblock retirement
a host overwrite racing a GC copy, a read held   garbage collection
in a full host-read queue across a victim's
erase (R7), R2, R9, R11, R13
a program failure mid-stripe during GC           garbage collection and program failure
                                                 handling
program and erase failures                       failure handling in the block (the NAND
                                                 model can inject both)
HMREAD with a loaded key, EXPORT, DEACTIVATE,    the host-held map
reload hints, key rotation with verifies in
flight (R5), an entry exported before a GC move,
unmap of a whole active subregion, R1
the throughput targets and write amplification   garbage collection and the host-held map
protocol model counterexamples                   none have been handed to the tests yet
================================================ ==========================================
