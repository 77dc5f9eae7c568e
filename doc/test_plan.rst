Test plan
=========

The top-level tests drive ``cfl_top`` through cocotb. A Python transaction
model, written from the specification alone, predicts every response, every
read's slot contents and the host and command counters. A NAND model sits
behind the descriptor and completion ports. It stores each unit's data
signature, OOB tag and sequence number, sends map pages back on the metadata
in stream ahead of their completions, and fails the test on any breach of
the flash interface rules. A drive model follows placement, garbage
collection, pacing, wear leveling and the map cache unit by unit and
predicts write amplification. The three models live in ``dv/model`` and have
their own unit tests there, which ``make test-model`` runs with pytest.

The tests run at two geometries, each a shipped configuration of
``rtl/configs.mk``. The ``test`` configuration is the test geometry. The
``map4`` configuration keeps its dies and pages and uses the product's
4-unit map pages, which need 4,096-entry segments.

==================== ========== ==========
Parameter            ``test``   ``map4``
==================== ========== ==========
``DIES``             2          2
``PLANES``           2          2
``PAGES``            32         32
``SUPERBLOCKS``      64         256
``USER_LBAS``        24,576     98,304
``SEG_ENTRIES``      1,024      4,096
``SEGMENTS``         24         24
``MAP_PAGE_UNITS``   1          4
==================== ========== ==========

How the tests check the block
-----------------------------

A unit's data is a signature of its LBA and a write number that is unique
over the run, so a stale or foreign read is caught wherever it comes from.
The testbench writes the signature into the host slot before the WRITE is
offered, and the NAND model copies the slot when it reports data taken. The
NAND model writes the slots of a read as it hands over the completion, so a
response sent ahead of its data is caught too. The transaction model applies
commands in acceptance order, so the expected contents of a read are fixed
when it is accepted.

Every test checks the following as it runs:

* the status of every response, and for READ the contents of every slot,
* that a FLUSH is answered only after every WRITE acknowledged before its
  acceptance has been programmed. Data that a later WRITE or UNMAP replaced
  passes if it was programmed at some time, because GC may already have
  erased it,
* the descriptor rules: addresses in range, pages of a block programmed in
  order and only after an erase, no read of an erased or unwritten page, at
  most two operations per die and one program per plane page outstanding,
  unique operation IDs, beats of one operation back to back, a PROGRAM or
  ERASE with one beat per plane, sequence numbers unique, rising on each die
  and without gaps once the flash side is idle,
* that every programmed unit's OOB matches its slot (the LBA of a DATA unit,
  a writeback slot and a segment in range for MAP, a summary slot and its
  own superblock and group for SUMMARY, the pad slot for PAD), and that
  SUMMARY units lie at the summary offsets and nowhere else,
* that every MAPPED entry of a written-back map page, as it is programmed,
  points at a unit that was programmed with DATA of that LBA. The unit may
  have been erased since the page was streamed out (section Map cache),
* that a map page READ fetches the newest programmed page of its segment,
  and that every MAPPED entry of a page that a map page READ or SLOT_READ
  returns points at a unit whose OOB is DATA of that LBA,
* that every frame on the metadata out stream goes to one writeback or
  summary slot with the length of its page, and that no metadata slot is
  streamed again before the program that carries its page has taken it,
* that a SLOT_READ is one beat with the last bit set and no address, unit
  mask, sequence number or OOB, from a writeback slot that holds a page
  streamed since the last reset into an MSHR's slot. The NAND model answers
  it from its copy of the source slot at once,
* that every valid and payload holds until its transfer, that no ready or
  valid is high in reset, that ``o_fcomp_ready`` stays high after the sweep,
  and that no descriptor is offered before ``i_flash_idle`` has been seen
  high after a reset,
* that no superblock gets more than ``DIES + 4`` PROGRAMs offered after a
  failed program of it was reported, however late they come, and that it is
  never erased again, and that after a failed erase nothing is programmed in
  its superblock and no die that the failing erase round reached is erased
  again. A descriptor offered before a failure was reported may still go
  out, because a valid must hold until its transfer,
* that no page whose program failed is read, except a failed die group
  that a retire report cannot list. Such a read returns failing units, which
  count as read failures, the test goes on, and the read fails the test at
  its end,
* a cycle budget for the whole test and a limit on cycles without a
  response.

At the end of each test the testbench sends a FLUSH, which must answer OK,
checks that the latest data of every LBA is in flash, reads back every LBA
that was written, waits for the flash side to stay idle, compares each
programmed summary with the units it lists, checks that the sequence numbers
issued since reset have no gap, and reads all 29 counters over APB. The
transaction model predicts the host and command counters. The testbench
counts the unknown completions it sent and the completions and metadata
beats that the block took before the flash side was live. The programmed,
erase and failure counters must equal what the NAND model saw at the flash
ports, and ``RETIRED`` the superblocks that failed a program or an erase
since reset, together with the victims whose walk by OOB could not read a
unit that still held its LBA's latest data. ``MAP_READS`` must lie between the map page READ descriptors
and that number plus the SLOT_READs, and ``MAP_WRITEBACKS`` between the map
pages programmed and the pages streamed out, because the register table
leaves open whether a SLOT_READ counts as a map read and whether a writeback
counts when it is streamed or when it is programmed. Last, ``STATUS`` must
show the bits of an idle block (with the GC active bit free) and any bit the
test caused, and ``POOL`` must show the retired superblocks and a free count
between the usable superblocks less the written ones and the open streams,
and the usable superblocks.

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

Random tests use fixed seeds derived from the run's seed and the test name.
Where a test below gives a ready share, the testbench holds the ready of the
response port, the descriptor port and both output streams high in that
share of cycles at random, and offers commands and completions in 70% of
cycles. Both simulators start every register of the block from a random
value. The flash model runs at zero latency unless a test says otherwise.

The tests of the host data path write fewer than 20,000 units, overwrites
included, so they finish before GC starts at its reset thresholds. The GC
tests run on the geometry of the configuration that the bench was built
with. Most of them start GC early, with ``GC_START`` eight superblocks below
``SUPERBLOCKS`` and ``GC_STOP`` two above ``GC_START``, while ``GC_RESERVE``
and ``GC_LOW`` keep their reset values (3 and 5 at the test geometry, 6 and
11 in ``map4``). They write a working set with the same number of LBAs in
every map segment, so that GC collects many victims in a short run and
touches every segment.

Two watches run in every GC test. The first fails the test when, with 4-unit
map pages, a plane page that holds a MAP unit does not hold the four units
of one map page in order from one metadata slot. The second follows the host
slots. Once a program of host data reports done without failure, it fills
the freed slots with foreign data, as an integrator reusing them would, and
it fails the test when a host unit is programmed from a slot that no
accepted WRITE holds, or programmed again after a program of it has reported
done.

At the end of every GC test (the modules ``test_gc_*``, ``test_map4_gc``,
``test_map4_failures`` and ``test_write_target``), after the final checks,
``check_superblock_counts`` compares both counts of every superblock with
the map. It stops GC by setting ``GC_START`` and ``GC_STOP`` to 0, waits for
GC to finish its victim and the flash side to go idle, and reads the valid
count and the map page count of every superblock from ``cfl_alloc`` by
hierarchical name (``dv/tb/probes.py``). It then reads back every LBA. The
valid count must equal the LBAs whose read descriptor addressed that
superblock, and the map page count the segments whose newest programmed map
page lies in it. A program of data, or a read other than the read-back and
map page reads, fails the test while the counts are taken. The thresholds
are restored afterwards.

Running the tests
-----------------

``make test`` runs the model unit tests and then every test module on its
bench:

====== ======================================== ================ ===============
Bench  Modules                                  Top level        Configuration
====== ======================================== ================ ===============
top    ``dv/tests/test_*.py`` except the others ``cfl_top``      ``test``
map    ``dv/map_tb/test_map*.py``               ``cfl_map``      ``test``
map4   ``dv/tests/test_map4_*.py``              ``cfl_top``      ``map4``
nohm   ``dv/tests/test_nohm_*.py``              ``cfl_top``      ``no_host_map``
groups ``dv/tests/test_gc_mutants.py``          ``cfl_top``      ``groups``
sha    ``dv/sha_tb/test_sha_*.py``              ``cfl_hmap_mac`` full size
hmap   ``dv/hmap_tb/test_hmap*.py``             ``cfl_hmap``     full size
====== ======================================== ================ ===============

``make test`` leaves out ``test_map4_gc`` and ``test_map4_failures``,
whose GC cases take over an hour together, and ``test_write_target``, which
needs some 15 million cycles (``OUTSIDE_TEST``), so CI does not run them.
``make test-<bench>`` runs one whole bench, and ``make test_gc_race`` runs
one module. ``TESTCASE`` picks cases within a module. Every module runs on
both simulators, except ``test_gc_*``, ``test_map4_*``,
``test_write_target`` and the host-held map modules other than
``test_hmap_basic`` and ``test_hmap_fallback``, which run on one simulator
only (``FIRST_SIM_ONLY``), because Verilator runs the GC tests several times
slower and to keep CI near half an hour. That is the first simulator, except
for ``test_gc_steady``, ``test_gc_stream_fails``, ``test_gc_cold_fail``,
``test_hmap_rotate`` and ``test_hmap_unit`` (``LAST_SIM_ONLY``), which run
on Verilator instead, because only Verilator measures coverage (see
"Coverage" below). ``make ci`` builds the Verilator models first, then
starts the mutants and these one-simulator runs ahead of the rest. The groups bench is
the test geometry with 128 pages a block and 32 superblocks, so that a
superblock holds two summary groups. The host-held map's unit bench runs
with behavioral HMAC pipes of a shorter latency unless ``HMAP_MAC=rtl``
is given.
A run takes its seed from ``SEED_<module>`` if set, else from ``SEED`` (1).
``test_smoke`` and ``test_reset`` run once more from each seed in
``EXTRA_SEEDS`` (2, 3 and 4), in run folders named ``<module>-seed<N>``, so
that reset is tried from several random start states.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gates``, which ``make pnr`` runs, takes the synthesized netlist of
the test configuration and runs it in four states from unknown values, with
the cell models and the memory macro models (see the section Gate-level
simulation of the tools notes).
Nothing of the design is read by name, so both checks see only the ports.

============================================= ==================================================
Test                                          Covers
============================================= ==================================================
``test_smoke.smoke`` (``make gates-test``)    The smoke test of the top-level bench against the
                                              netlist, with the geometry of the test
                                              configuration. It checks the data end to end
                                              against the model and reads the ID and GEOMETRY
                                              registers.
``test_netlist_reset.netlist_reset_known``    Reset sampled at one clock edge after a start from
(``make gates-reset``)                        unknown values, with the inputs idle. Every valid,
                                              ready and last output, ``o_pready`` and
                                              ``o_pslverr`` must be known in every cycle from the
                                              release until 500 cycles after the sweep, and each
                                              payload while the output that qualifies it is
                                              high. The test also fails if no control output is
                                              unknown before the first edge, or if
                                              ``o_cmd_ready`` has not risen 4,000 cycles after
                                              the release.
============================================= ==================================================

Tests
-----

The tables give each test as ``module.case``. These tests cover the host
data path and reset.

================================================== ================================================== ========================= ==========================
Test                                               Covers                                             Specification section     Finding or required case
================================================== ================================================== ========================= ==========================
``test_smoke.smoke``                               A WRITE offered through reset and taken in the     Reset, Command            Reset, first cycle after
                                                   first ready cycle, then reads, writes at both ends acceptance, Registers     the sweep
                                                   of the LBA range, an unmap and a FLUSH, and the ID
                                                   and GEOMETRY registers
``test_rw.rw_edges``                               LBA 0, the last LBA, ranges ending at the last     Command acceptance,
                                                   LBA, a 256-unit write in every 4,096-LBA           Reads, Unmap
                                                   subregion, reads across subregion boundaries,
                                                   256-unit unmaps
``test_rw.rw_read_after_write``                    Reads accepted right behind writes of the same     Ordering on one LBA,
                                                   LBAs, overwrites of five hot LBAs while their      Reads, Writes and flush
                                                   programs are in flight, unmap behind a write
``test_rw.rw_all_tags_busy``                       All 32 tags in flight with responses held, then    Command acceptance,
                                                   400 random commands, half of them on 12 hot LBAs,  Ordering on one LBA
                                                   with a ready share of 40%
``test_illegal.illegal_commands``                  Every INVALID form of every opcode, one at a time  Command acceptance,
                                                   and back to back, an illegal command holding its   Failures
                                                   tag until its response is taken, and no illegal
                                                   WRITE or UNMAP changing data
``test_illegal.busy_tag_drop``                     Commands of every kind on a tag in flight are      Command acceptance
                                                   taken, dropped without a response, counted in
                                                   ``BUSY_TAG_DROPS``, and change nothing
``test_illegal.unknown_completion``                Three completions with an ID not outstanding are   Completions
                                                   dropped and counted
``test_illegal.register_errors``                   Reset values and masks of the read-write           Registers
                                                   registers, EPOCH and GENERATION at zero with no
                                                   key loaded, writes to the write-only registers
                                                   without error, PSLVERR on writes to read-only
                                                   registers and counters, reads of write-only ones,
                                                   unmapped addresses and partial strobes
``test_read_errors.read_errors``                   A failed unit read answers MEDIA_ERROR, an OOB of  Reads, Host command,
                                                   another LBA answers INTEGRITY and wins over        Failures
                                                   MEDIA_ERROR in one command, rewritten LBAs read
                                                   cleanly
``test_evict.evict_dirty_miss_waits``              Seventeen dirty segments evict segment 0. Its      Map cache, Placement      R3, M4, eviction of a
                                                   writeback must be the only map page streamed, with                           dirty segment while a miss
                                                   no program of map or pad units and GC idle, so it                            to it waits
                                                   waits alone in the map stream's open die group.
                                                   The miss to it must then fill by SLOT_READ from
                                                   that writeback's slot, with no pad and no map page
                                                   read
``test_evict.evict_all_segments``                  Four rounds over all 24 segments in random order   Map cache, Metadata
                                                   for the 16 cache slots, each write followed by an  streams
                                                   8-unit read of another segment, both at any offset
                                                   of the segment, with a ready share of 50%. At
                                                   least one map page must be read back through the
                                                   metadata in stream
``test_evict.evict_slot_read_fail``                Segment 0's writeback waits as in                  Metadata streams, Map     M4
                                                   ``evict_dirty_miss_waits``, with every program     cache, Failures
                                                   held. The miss to segment 0 gets a SLOT_READ
                                                   answered with the whole page and every fail bit
                                                   set, and the miss to segment 1, which that miss
                                                   evicted, a SLOT_READ whose page lacks its middle
                                                   beat and whose completion has no failure. Each
                                                   miss must issue exactly one SLOT_READ and no map
                                                   page read, every entry of the segment, written or
                                                   not, must then read MEDIA_ERROR, and ``STATUS``
                                                   must show map loss. Rewritten LBAs read cleanly
                                                   and their neighbours still answer MEDIA_ERROR
``test_flush.flush_descriptors_held``              FLUSH of 200 acknowledged units while descriptor   Writes and flush          R6
                                                   backpressure holds placement, which must stay
                                                   unanswered for 3,000 cycles, then a reset under
                                                   traffic, at which the flushed units must be in
                                                   flash
``test_flush.flush_programs_stalled``              The same with the flash model holding every        Writes and flush          R6
                                                   program before data taken, without the reset
``test_flush.flush_racing_writes``                 An empty FLUSH answered within 200 cycles, then    Writes and flush
                                                   250 random commands with flushes among writes in
                                                   flight, with a ready share of 50%
``test_reset.reset_late_completions``              Reset with a map read and 12 writes held on the    Flash idle and reset,     R14, reset under traffic
                                                   flash side, whose completions and map beats arrive Reset
                                                   after the sweep and must be dropped and counted as
                                                   stale, ``i_flash_idle`` held low for 2,000 cycles,
                                                   a WRITE in the first cycle after the sweep, and
                                                   all 24,576 LBAs reading zeros
``test_reset.reset_random_traffic``                Reset 3,000 to 12,000 cycles into random traffic   Reset, The flash model    Reset under traffic
                                                   with the flash model's times scaled by 1/5,000 and
                                                   a ready share of 60%, then every LBA written
                                                   before it reads zeros and 150 more random commands
                                                   run
``test_reset_pulse.reset_pulse_counters``          A reset sampled at one edge after an INVALID       Reset, Registers          Reset, first cycle after
                                                   command and a 3-unit WRITE, with a READ taken in                             the reset
                                                   the first ready cycle and a read of
                                                   ``INVALID_COMMANDS`` set up in the first cycle
                                                   after the reset. A second one-cycle reset with
                                                   ``i_flash_idle`` held low leaves every counter at
                                                   zero
``test_reset_pulse.reset_pulse_epoch``             A one-cycle reset after a key load. EPOCH reads 0  Reset, Host-held map      Reset, first cycle after
                                                   from the first cycle after it, the key state is                              the reset
                                                   unset, an EXPORT in the first ready cycle answers
                                                   ROTATE_KEY and the next key load gives epoch 1
``test_reset_pulse.reset_pulse_under_writes``      Nine resets of one to five edges, each 8 to 127    Reset, Flash idle and     Reset under traffic, first
                                                   cycles after a 256-unit WRITE was taken among      reset                     cycle after the reset
                                                   random writes, reads and unmaps, with the flash
                                                   model's times scaled by 1/50,000. Each has a
                                                   command in the first ready cycle and a counter
                                                   read in the first cycle after it, and every LBA
                                                   written before it reads zeros (all 24,576 after
                                                   the first)
``test_random.random_long``                        1,500 random commands over the whole range and 24  Every section of the host
                                                   hot LBAs with a ready share of 50%                 interface
================================================== ================================================== ========================= ==========================

These tests cover the register file, the counters and the reset of the
register state. Each records every APB transfer at the ports and fails on a
wait state, because every access takes two cycles. A counter pair read under
traffic cannot show the capture of the upper 16 bits, because no simulation
drives a counter past 2^32, so ``regs_counter_pairs_under_traffic`` checks
that the high word is zero and that the low word lies between what the
testbench had seen answered before the read and accepted or programmed
after it.

================================================== ================================================== ========================= ==========================
Test                                               Covers                                             Specification section     Finding or required case
================================================== ================================================== ========================= ==========================
``test_regs.regs_address_space``                   Every word address of the 4 KiB space read from    Registers, Placement
                                                   reset and then written: reset values, PSLVERR for
                                                   unmapped addresses, writes to read-only registers
                                                   and counters and reads of CTRL, KEY0 to KEY7 and
                                                   KEY_NONCE, with no other register changed. Random
                                                   values, all ones, all zeros and alternating bits
                                                   in every read-write register read back through
                                                   its field mask, every partial strobe on every
                                                   read-write and write-only register, and PPROT
                                                   ignored. ``GC_RESERVE`` at all ones turns the
                                                   block read-only as the read-only rule predicts
``test_regs.regs_counter_pairs_under_traffic``     350 random commands with a ready share of 60%      Registers
                                                   while low-high pairs of ``HOST_WRITE_UNITS``,
                                                   ``HOST_READ_UNITS``, ``PROG_HOST_UNITS`` and
                                                   ``ERASES`` are read with 1 to 40 cycles between
                                                   the words. The high word is zero, the low word
                                                   never falls and lies within the testbench's
                                                   bounds, and at least ten pairs see the counter
                                                   move between their two reads
``test_regs.regs_reset_under_traffic``             Every read-write register at a value other than    Reset, Registers, Flash   Reset under traffic
                                                   its reset value and the key staged, then a reset   idle and reset
                                                   3,000 to 8,000 cycles into random traffic with
                                                   the flash times scaled by 1/5,000 and the flash
                                                   side held. An APB read of ``GC_STOP`` and a WRITE
                                                   both fall in the first cycle after the sweep.
                                                   While ``i_flash_idle`` is held low for 3,000
                                                   cycles every register and counter reads its reset
                                                   value, ``STATUS`` shows only the sweep done and
                                                   ``POOL`` every superblock free. The late
                                                   completions are then counted as stale
``test_regs.regs_ready_low_in_reset``              An APB read of ``ID`` held in its access phase     Reset, Registers          Reset under traffic
                                                   from reset on. ``o_pready`` stays low in reset
                                                   and during the sweep, and the read completes in
                                                   the first ready cycle with the identifier
``test_regs.regs_status_read_only``                Seven erase failures leave the block writable and  Registers, Placement,     R12
                                                   the eighth turns it read-only. ``STATUS``, the     Failures
                                                   retired field of ``POOL``, ``ERASE_FAILS`` and
                                                   ``RETIRED`` follow, and WRITE and UNMAP answer
                                                   READ_ONLY
``test_regs.regs_status_gc_active``                ``GC_START`` 63 and ``GC_STOP`` 64, then the       Registers, Garbage
                                                   streams take superblocks. ``STATUS`` shows GC      collection and pacing
                                                   active, still with ``GC_START`` lowered to 0, and
                                                   no longer within 20 reads once ``GC_STOP`` is at
                                                   the pool level
``test_regs.regs_status_map_loss``                 The map page of segment 5 fails its reads. The     Registers, Failures, Map
                                                   read answers MEDIA_ERROR and ``STATUS`` shows map  cache
                                                   loss, which a CTRL write with a partial strobe or
                                                   without the bit leaves set and
                                                   ``CTRL.CLEAR_MAP_LOSS`` clears within 20 reads.
                                                   Lost LBAs read MEDIA_ERROR until rewritten, and
                                                   ``READ_FAILS`` stays zero
``test_regs.regs_status_key_loaded``               The key and nonce staged and ``CTRL.ROTATE``       Registers, Host-held map
                                                   written. The key state reads loaded within 5,000
                                                   cycles, ``EPOCH`` 1 and ``GENERATION`` 1
``test_regs.regs_counter_events``                  Illegal commands, a busy tag, two stray            Registers, Map cache,
                                                   completions, a failed unit read, an OOB of         Completions
                                                   another LBA and a padded FLUSH, each counted. A
                                                   miss filled by SLOT_READ is not a map read, and a
                                                   writeback counts once streamed, before its
                                                   program
``test_regs.regs_counter_program_fail``            A host program of page 2 or above fails and its    Failures, Garbage
                                                   superblock is walked and retired. Four LBAs of     collection and pacing
                                                   the first relocation program are overwritten
                                                   while the flash side holds it, so their CASes
                                                   fail. ``PROGRAM_FAILS``, ``RETIRED``,
                                                   ``GC_VICTIMS``, ``GC_RELOCATIONS`` and
                                                   ``GC_CAS_FAILS`` rise
``test_regs.regs_counter_map_loss_cleared``        Segment 0 fills three superblocks and its map      Garbage collection and    R13
                                                   page fails its reads. GC is started, and           pacing, Failures
                                                   ``MAP_LOSS_CLEARED`` must equal the walked
                                                   victims that held counts of LOST entries
================================================== ================================================== ========================= ==========================

``make test-model`` also checks the register header. A pytest case compiles a
program that includes ``sw/cfl_regs.h`` with the system C compiler (``cc``)
and compares every offset, field, counter index, status code and reset value
with the register table of the transaction model, and fails when ``cc`` is
missing or the header defines a macro that the check does not cover.

These tests cover garbage collection, failures and the map stream.

======================================================== ================================================== ========================= ==========================
Test                                                     Covers                                             Specification section     Finding or required case
======================================================== ================================================== ========================= ==========================
``test_gc_steady.gc_steady``                             13,000 units of random commands over 48 LBAs in    Garbage collection and    Writes never stall while
                                                         every segment, with GC started early and a ready   pacing, Placement         the reserve holds (R4, M1)
                                                         share of 80%. At least 20 victims must be walked.
                                                         The test fails if WRITEs are pending, no host data
                                                         is programmed for 100,000 cycles and every
                                                         ``POOL`` sample in that time shows more than
                                                         ``GC_RESERVE`` free superblocks. Pacing may hold
                                                         host placement for a whole victim, so the ports
                                                         cannot tell a shorter wait for a superblock from
                                                         pacing
``test_gc_race.gc_race``                                 7,000 units of random commands on 20 tags over 96  Garbage collection and    Host overwrite racing a GC
                                                         LBAs in every segment, with GC started early and a pacing                    copy, R7
                                                         ready share of 60%. Each LBA that a GC read
                                                         fetches (all of 256 hot LBAs, half of the rest) is
                                                         rewritten and read at once, and rewritten again in
                                                         30% of cases, unless its read is over 4,000
                                                         cycles old, so overwrites race copies in flight.
                                                         At least 100 overwrites must be accepted before
                                                         the relocation CAS of their LBA, no read may
                                                         return the old copy, and ``GC_CAS_FAILS`` must be
                                                         above zero
``test_gc_read_erase.gc_read_erase``                     832 LBAs in every segment written in order and     Read epoch, Garbage       R7
                                                         then at random with every ready high until the     collection and pacing
                                                         pool is at ``GC_RESERVE``, with ``GC_LOW`` and
                                                         ``GC_START`` also at the reset value of
                                                         ``GC_RESERVE``, ``GC_STOP`` one above it and
                                                         ``AGING_LIMIT`` 1. Then the flash times are scaled
                                                         by 1/1,000 with a ready share of 70%. Every live
                                                         LBA of a victim is read three times from its
                                                         summary read on, and every LBA that a GC read
                                                         fetches once, until six victims with GC reads are
                                                         erased. Host reads must reach a victim between its
                                                         first GC read and its erase, and every read
                                                         returns the latest data
``test_gc_reset.gc_reset``                               GC traffic until 200 units have been relocated.    Reset, Flash idle and     R14, reset under traffic
                                                         The flash side then freezes at a descriptor taken  reset
                                                         while a relocation program and a map page, slot or
                                                         summary read are outstanding, and reset follows
                                                         within three cycles. The flash side goes on 200
                                                         cycles into the sweep, with ``i_flash_idle`` held
                                                         low for 2,000 cycles after the reset, past the end
                                                         of the sweep. A WRITE offered through the reset
                                                         must be taken in the first cycle after the sweep,
                                                         and the first completion or metadata beat from
                                                         before the reset in that same cycle. At least one
                                                         completion and one metadata beat from before the
                                                         reset must be taken and dropped before the flash
                                                         is live, and ``STALE_DROPS`` must count them.
                                                         Written LBAs read zeros, then GC is started early
                                                         again for 6,000 units, in which it must run
``test_gc_wear.gc_wear``                                 ``WL_LIMIT`` 0, ``WL_INTERVAL`` 1, ``GC_START`` 50 Garbage collection and
                                                         and ``GC_STOP`` 52. LBAs 0 to 2,043 are written    pacing
                                                         once as cold data, and 2,048 LBAs from LBA 8,192
                                                         are rewritten in 256-unit writes for up to 80
                                                         rounds. Every cold superblock must be erased again
                                                         within 16 victims of the erase-count spread being
                                                         above ``WL_LIMIT`` for certain
``test_gc_wear.gc_wear_pool_low``                        The same data with ``WL_INTERVAL`` 2, ``GC_START`` Garbage collection and    S5, M3
                                                         10, ``GC_STOP`` 12 and ``GC_LOW`` at               pacing
                                                         ``SUPERBLOCKS``, so the pool stays at or below it.
                                                         Once the spread is above the limit, six greedy
                                                         victims must pass without a wear-leveling move.
                                                         With ``GC_LOW`` back at its reset value, three
                                                         moves must follow within 12 greedy victims, each
                                                         after at least ``WL_INTERVAL`` greedy victims, and
                                                         host data must be programmed during each move with
                                                         no gap longer than half the move
``test_gc_failures.gc_program_fail_mid_stripe``          A relocation program on die 1 fails while GC runs  Failures, Garbage         Program failure mid-stripe
                                                                                                            collection                during GC, R9
``test_gc_failures.gc_summary_program_fail``             The program of the die group that carries a        Failures                  R11
                                                         summary fails
``test_gc_failures.gc_host_program_fail_with_misses``    Map page reads take 1,000 cycles from the arming   Failures                  R2
                                                         on. A host program fails while a map read of a
                                                         segment is still running that was issued before
                                                         the DONE of an earlier die group of the same
                                                         superblock with a unit of that segment, so the
                                                         commit CAS of that unit waits behind the miss.
                                                         Ready share of 40%
``test_gc_failures.gc_program_fail_later_group_running`` With the flash times scaled by 1/2,000 from the    Failures                  S2
                                                         arming until 500 units after the failure, a host
                                                         program fails while a later die group of host data
                                                         in the same superblock runs on the other die. That
                                                         die group must finish cleanly and report all its
                                                         host slots done
``test_gc_failures.gc_retire_many_fails``                Every program is held until 160 acknowledged host  Failures, Garbage         S2
                                                         units are in no program, or for 6,000 cycles. Then collection between units
                                                         every program of the superblock of the first host
                                                         program to finish fails, which must be more than
                                                         four die groups. No die group among the first four
                                                         failures reported may be read, every other failed
                                                         die group before the first die group never issued
                                                         must be read by the walk, and the superblock is
                                                         retired and never erased
``test_gc_stream_fails.gc_stream_program_fail``          64-unit writes in order until a host program of    Failures, Garbage         ``cp_prog_fail_gc``
                                                         page 4 or above fails. The walk of its superblock  collection between units
                                                         relocates units into the GC stream, and the first
                                                         relocation program of page 1 or above fails.
                                                         ``POOL`` must show both superblocks retired, and
                                                         GC must have read units of each, before 500 units
                                                         of random commands over the written LBAs and the
                                                         final checks
``test_gc_stream_fails.map_stream_program_fail``         Random commands over 16 LBAs in every segment, so  Failures, Placement       ``cp_prog_fail_map``
                                                         that evictions write back map pages, until a map
                                                         page program of page 1 or above fails. ``POOL``
                                                         must show its superblock retired while the traffic
                                                         goes on, before 500 more units and the final
                                                         checks
``test_gc_cold_fail.cold_stream_program_fail``           ``WL_LIMIT`` 0, ``WL_INTERVAL`` 1, ``GC_START`` 50 Failures, Garbage         ``cp_prog_fail_cold``,
                                                         and ``GC_STOP`` 52. LBAs 0 to 2,043 are written    collection and pacing     ``cp_wear_move``
                                                         once as cold data, and 2,048 LBAs from LBA 8,192
                                                         are rewritten in 256-unit writes for up to 40
                                                         rounds, until a relocation program of page 1 or
                                                         above that carries cold data fails. Only a
                                                         wear-leveling move relocates cold data, so that
                                                         program belongs to the cold stream. ``POOL`` must
                                                         show its superblock retired, and GC must have read
                                                         units of it, before 500 more units of hot traffic
                                                         and the final checks
``test_gc_retire.gc_retire_at_reserve``                  Thresholds at their reset values and 640 LBAs in   Failures, Garbage         M3
                                                         every segment written in order and then            collection and pacing
                                                         overwritten until the pool is at ``GC_START``,
                                                         then a host program fails. The superblock must be
                                                         walked and retired, and the ``gc_steady`` watch
                                                         runs with the same limit. A pacing watch also
                                                         fails the test when a die group of new host data
                                                         is offered while every ``POOL`` and ``STATUS``
                                                         sample (one each 100 cycles) of the 3,000 cycles
                                                         before it showed GC active and the pool at or
                                                         below ``GC_RESERVE``
``test_gc_retire.gc_erase_fail_read_only``               Seven erase failures after reset retire seven      Failures, Placement       R12
                                                         superblocks, one fewer than the read-only rule
                                                         needs at the test geometry. 22,016 LBAs are
                                                         written and 3,000 units rewritten with no WRITE
                                                         hanging and the block still writable. An eighth
                                                         failure turns the block read-only, WRITE and UNMAP
                                                         answer READ_ONLY, and reads and FLUSH go on
``test_gc_retire.gc_map_loss``                           The newest map page of segment 5 fails its reads.  Failures, Map cache       R13
                                                         A read of the segment answers MEDIA_ERROR and
                                                         ``STATUS`` shows map loss. Everything else is
                                                         rewritten with GC started at 16 superblocks used
                                                         until ``MAP_LOSS_CLEARED`` rises, lost LBAs read
                                                         MEDIA_ERROR until rewritten, and
                                                         ``CTRL.CLEAR_MAP_LOSS`` clears the status bit
                                                         within 20 register reads
``test_gc_map_loss.gc_map_loss_cleared``                 LBAs 0 to 9 are written into superblock 0 ahead    Garbage collection and
                                                         of data that dies, and the map page of segment 0   pacing, Failures
                                                         fails. READ of LBAs 0 to 9 answers MEDIA_ERROR,
                                                         ``CTRL.CLEAR_MAP_LOSS`` clears the flag, and GC
                                                         runs from above the pool level until superblock 0
                                                         has been chosen. ``RETIRED`` must stay 0 and
                                                         ``MAP_LOSS_CLEARED`` must match the model's
                                                         release of each victim. Superblock 0 must then be
                                                         erased and programmed again, segment 0 must read
                                                         MEDIA_ERROR and both counts of every superblock
                                                         must match the map
``test_gc_map_loss.gc_map_loss_kept``                    The same with the map loss flag left set, up to    Garbage collection and
                                                         the release of superblock 0                        pacing, Failures
``test_gc_unreadable.gc_unreadable_summary_walk``        Superblock 0 is filled and all but LBAs 0 to 19    Garbage collection and
                                                         are rewritten. GC starts just above the pool       pacing, Failures
                                                         level, the summary read of superblock 0 fails, and
                                                         in the walk by OOB the GC read of LBA 5's unit
                                                         fails once. Superblock 0 must be the only victim
                                                         and be retired, never erased, with every other
                                                         live LBA relocated once. LBA 5 must still read
                                                         back its data from that unit, because the flash
                                                         model fails only that one read
``test_gc_unreadable.gc_unreadable_retirement_walk``     LBAs 0 to 199 are written and flushed, then the    Garbage collection
                                                         program of superblock 0 that carries LBAs 1000 to  between units, Failures
                                                         1063 fails. In the retirement walk the GC read of
                                                         LBA 5's unit fails once. The checks are those of
                                                         the summary walk case
``test_gc_slot_read.slot_read_program_held``             The flash model holds every program while the      Map cache, Metadata       M4, R3
                                                         evictions of eight dirty segments (one die group   streams
                                                         of map pages) fill a die group of the map stream.
                                                         A miss to one of them must be served within 20,000
                                                         cycles by exactly one SLOT_READ from that
                                                         writeback's slot into an MSHR's slot, with no map
                                                         page read and no pad, before the held program
                                                         finishes. The mapped unit then reads back once the
                                                         programs go on
``test_gc_slot_read.slot_read_partial_group``            The same with one eviction, whose writeback waits  Map cache, Metadata       M4, R3
                                                         alone in a partial die group                       streams
``test_gc_map_reserve.gc_map_reserve``                   All 24,576 LBAs written in order in 256-unit       Placement, Map pipeline,  Writes never stall while
                                                         writes, the first 64 units of each written twice,  Garbage collection and    the reserve holds (R4)
                                                         so GC runs during the fill with victims about      pacing
                                                         four fifths live. Then 1,000 single-unit writes
                                                         at random LBAs, of which about a third miss the
                                                         map cache and evict a dirty segment, so the
                                                         writeback table stays full. From the start the
                                                         ``write_target`` watch samples ``POOL`` every
                                                         1,000 cycles and fails the test when a sample is
                                                         at or below ``GC_RESERVE`` while a die group of
                                                         accepted host units waits and no host data has
                                                         been programmed for 20,000 cycles
``test_write_target.write_target``                       Write target, see below                            The flash model, Garbage  R8, R10
                                                                                                            collection and pacing
======================================================== ================================================== ========================= ==========================

The five cases of ``test_gc_failures`` start GC early over 48 LBAs in every
segment, with a ready share of 60% unless the table gives another, and run
5,000 units of random commands first. In the first four the NAND model then
fails the next program that matches the case, which must be offered within
6,000 more units. ``POOL`` must then show every failed superblock retired,
and GC must have read units of it, before the final checks.

Write target
------------

``test_write_target.write_target`` writes the workload of the requirements:
a sequential fill of all 24,576 LBAs in 256-unit writes, a second fill that
writes every LBA once in random order in 4 KiB writes, then uniform random 4
KiB writes. At its start the test prints the drive model's prediction for
the same workload, seed and window. Both fills and 25,000 further random
writes run against the zero-latency flash model. The further writes are
needed because the second fill leaves every superblock of the first one
without a valid unit, so GC costs almost nothing until the drive has been
rewritten once more. Then the flash model's times are switched on, each
multiplied by 1/250 and the erase time further by pages per block over
1,152, so a program takes 2,736 cycles, a multi-plane read 127 and an erase
600. After 200 more units have let the queues fill, a window of 2,000
programmed host units is measured. At this scale a program still takes
longer than the metadata streams need for the map pages that its units cause
to be written and read, so the window measures the flash. Every ready is
held high in this test, because backpressure would measure the testbench.

The test compares the window with the model's:

* host throughput must reach 95% of the die program bandwidth divided by the
  model's write amplification. The die program bandwidth is one die group (8
  units) per die per program operation, which takes the program time plus
  the transfer of its two plane pages,
* measured write amplification, all programmed units over host units
  programmed in the window, must lie within 3% of the model's,
* the die time split into program, read, erase and idle is reported.

A second window of 1,000 host units follows with the erase time of the
datasheet (21,600 cycles at this scale) and is compared with the model's
prediction for it. Its figures are for information and decide nothing. The
test also fails when the model reaches no steady state. From the fills to
the end of the windows a watch samples ``POOL`` every 1,000 cycles. It fails
the test when a sample is at or below ``GC_RESERVE`` while at least a die
group of accepted host units is in no program and no host program has been
offered for 20,000 cycles, or for eight program times once the timing is on.
The final checks run at zero latency again. The known-issues list gives the
current state of this target.

The drive model follows the commit order and the pacing of the
specification. Where the specification leaves a choice open it takes this
one: a summary group's liveness checks visit its segments in ascending order
(``--segment-order`` picks the other). The drive model reports no steady
state when it runs out of work to do with host writes left, or when more
than 50,000 units are programmed at a write amplification above 20. You run
it alone, without a simulator, with ``python3 -m model.drive_model`` from
``dv`` (``--help`` lists the workload and model options).

Drive model at the product's ratios
-----------------------------------

The test geometry cannot show what happens to GC at full size, where a
summary group's 1,023 LBAs fall in about 1,007 of 32,768 segments and nearly
every relocation CAS loads another segment. ``make drive-model`` runs the
drive model alone (``--ratio``), outside CI, at a geometry where a group's
LBAs fall in about 991 of 16,384 segments:

==================== ==========
Parameter            Value
==================== ==========
``DIES``             8
``PLANES``           4
``PAGES``            32
``SUPERBLOCKS``      175
``USER_LBAS``        524,288
``SEG_ENTRIES``      32
``SEGMENTS``         16,384
``MAP_PAGE_UNITS``   4
==================== ==========

The 16 cache slots are the product's. The 32-entry segments exist only in
the model. Their live map pages take far more of the user space than the
product's, and the superblock count adds that room back, so the spare space
is close to the product's. The pool thresholds are at their reset values.
The workload is a sequential fill in 256-unit writes and then uniform random
4 KiB writes at zero latency, three drive fills before the window and one in
it by default (``--drive-writes`` and ``--window-writes``, which you pass in
``DRIVE_MODEL_ARGS``). The run prints its progress every sixteenth of a
drive fill and ends with the window's write amplification, the lowest and
mean pool level, the units each victim freed and wrote, the map writebacks,
map reads and slot reads, whether the host waited for a free superblock, and
the pad units by reason. It stops early once the write amplification passes
200 over more than 50,000 programmed units and reports the figures up to
there. It decides nothing. The README and the known-issues list give its
current figures.

Host-held map
-------------

The host-held map tests run on the top bench with a key loaded through APB,
except where a case checks the state without one. A second model,
``dv/model/hmap_model.py``, follows the key, the epoch, the generation
counter, the 64 slots and their dirty bits in command order, and the
transaction model asks it for the outcome of every HMREAD. Expected MACs
come from the ``cryptography`` package's HMAC, and the model's own unit test
compares them with the standard library's.

The testbench drives ``i_exp_tready`` itself, at the test's ready share, and
checks every export beat as it is taken: its epoch and generation are those
the model gave the export, its MAC verifies over the LBA of its position,
and its L2P entry is one the LBA can hold at the time of the read. That is
UNMAPPED for an LBA without data, MAPPED with a place where the NAND model
saw the LBA's data programmed, or BUFFERED while no FLUSH answered before
the export covered the write. The entry of the newest WRITE or UNMAP
answered before the export's acceptance and of any accepted since are
allowed. ``tlast`` must be on beat 4,096, or on the last beat of an export
that a key rotation ended, and the response must follow the last beat.

An EXPORT, a DEACTIVATE or a key rotation takes effect at some point between
its acceptance (or the ``CTRL.ROTATE`` write) and its end, so the model keeps
the state before each one that has not ended, and an HMREAD may see any
state from its acceptance to its response. A dirty bit whose set may land
before or after a clear of its slot, or a GC move whose CAS the ports do not
show, is open until it is settled. The outcome of an HMREAD is therefore a
set: PASS or one fallback reason, and OOB where the NAND model holds no DATA
of the LBA at the entry's PPA. The port does not show the reason, so the
testbench checks the six fallback counters together. They must fit some
choice of one outcome for each HMREAD, which it checks by Hall's condition
over every set of outcomes. Directed cases read the counters after each
step, and every case where the model leaves one outcome is exact.

Every response's hint is checked against the model. A hint must belong to a
slot whose dirty count can have passed ``HINT_THRESHOLD`` since its last
clear, only once per crossing, and not ahead of a hint of a lower slot that
was already due. A hint is due once the responses of the commands that set
enough bits have been accepted, and the next response offered after that
must carry it or a hint of a lower slot. A hint whose slot is cleared or
freed may leave until the clearing command ends, and never after. At the end
of every test no due hint may be left, and ``STATUS``, ``EPOCH`` and
``GENERATION`` must match the model.

==================================================== ================================================== ========================= ==========================
Test                                                 Covers                                             Specification section     Finding or required case
==================================================== ================================================== ========================= ==========================
``test_hmap_basic.hmap_basic``                       EXPORT before the first key load answers           Host-held map, Registers
                                                     ROTATE_KEY, then a key load, an export of a
                                                     written subregion, HMREADs of every mapped entry
                                                     (PASS), of unmapped ones (TYPE), with a wrong LBA
                                                     or a flipped bit (TAG), after writes (DIRTY) and
                                                     after DEACTIVATE (SUBREGION), ready share 50%
``test_hmap_basic.hmap_export_stalled``              HMREADs every 100 to 400 cycles while the export   Host-held map
                                                     stream is held for 60,000 cycles in mid-export.
                                                     All but one tag of them must be answered meanwhile
``test_hmap_fallback.hmap_fallback_reasons``         One HMREAD for each reason with the counters read  Host-held map, Reads      S3
                                                     after each: no key, a bad MAC, an old epoch (TAG),
                                                     WRITE LBA 0, FLUSH, UNMAP and EXPORT (TYPE,
                                                     zeros), a BUFFERED entry, a freed slot, an older
                                                     generation and a subregion never exported, a write
                                                     and an unmap after the export, an entry the
                                                     testbench signs with the PPA of another LBA and a
                                                     unit whose OOB comes back wrong (OOB, then
                                                     INTEGRITY), and a failing read (MEDIA_ERROR, no
                                                     fallback)
``test_hmap_rotate.hmap_rotate_verifies_in_flight``  Three rotations, each among 32 HMREADs in flight,  Host-held map (key        Key rotation with verifies
                                                     then HMREADs with the old entries (TAG) and a      rotation)                 in flight
                                                     re-export at generation 1
``test_hmap_rotate.hmap_rotate_during_export``       Rotations after 1, 300 and 2,000 beats of an       Host-held map (key        R5
                                                     export with a ready share of 20%: the export ends  rotation)
                                                     with ROTATE_KEY and ``tlast`` on its last beat,
                                                     every earlier entry fails the tag, a re-export
                                                     takes generation 1 under the new epoch
``test_hmap_unmap.hmap_unmap_subregion``             UNMAP of all 4,096 LBAs of an exported subregion   Host-held map, Unmap      Unmap of a whole active
                                                     with ``HINT_THRESHOLD`` 1,000: exactly one hint,                             subregion
                                                     old entries DIRTY and zeros, a re-export of
                                                     UNMAPPED entries (TYPE), and a second hint after
                                                     the count restarts
``test_hmap_unmap.hmap_hint_dropped_by_export``      A crossing while the response port is held,        Host-held map
                                                     followed by an export of the subregion that may
                                                     drop the hint
``test_hmap_race.hmap_race_export``                  Four rounds of HMREADs with entries made stale by  Host-held map             R1
                                                     writes, and fresh ones, around an export of the
                                                     same subregion. No read returns stale data
``test_hmap_race.hmap_race_deactivate_reuse``        Three rounds of stale and fresh HMREADs around a   Host-held map             R1
                                                     DEACTIVATE, an export of another subregion into
                                                     the freed slot and a re-export
``test_hmap_gc.hmap_gc_move``                        Cold data of one subregion exported with GC idle,  Host-held map, Garbage    An entry exported before a
                                                     then GC started early moves it while HMREADs of it collection and pacing     GC move
                                                     run. After GC stops, moved entries fall back DIRTY
                                                     and the others pass, and every read is right
``test_hmap_slots.hmap_slot_order``                  EXPORT takes the subregion's own slot or the       Host-held map
                                                     lowest free one, seen in the order of two hints
                                                     raised by one WRITE across a subregion boundary
``test_hmap_slots.hmap_generation_exhausted``        The next generation set to 65,534 through the      Host-held map, Registers
                                                     simulator, two exports, ``STATUS`` bit 7,
                                                     ROTATE_KEY, and a rotation that restarts the
                                                     counter
``test_hmap_reset.hmap_reset_mid_export``            Reset during an export, EXPORT in the first cycle  Reset, Host-held map      S6, reset, first cycle
                                                     after the sweep (ROTATE_KEY), then the same key                              after the sweep
                                                     under a new nonce fails every entry from before
``test_hmap_reset.hmap_reset_mid_verify``            Three resets with HMREADs in flight, each with an  Reset, Host-held map      S6, reset, first cycle
                                                     HMREAD in the first cycle after the sweep                                    after the sweep
``test_hmap_reset.hmap_reset_mid_rotation``          Reset right after a ``CTRL.ROTATE`` write among    Reset, Host-held map      Reset, first cycle after
                                                     HMREADs, EXPORT in the first cycle after the sweep                           the sweep
                                                     (ROTATE_KEY), the key registers unset, then a key
                                                     load at epoch 1
``test_hmap_random.hmap_random``                     Two subregions exported, then 2,000 random         Host-held map
                                                     commands about 120 cycles apart over three
                                                     subregions: WRITE, UNMAP, READ, FLUSH, HMREADs
                                                     with the newest or older entries, one export at a
                                                     time, DEACTIVATE, a key rotation among HMREADs
                                                     late in the run, ``HINT_THRESHOLD`` 40 and a ready
                                                     share of 50%
``test_hmap_targets.hmap_read_rate``                 1,088 HMREADs on all 32 tags over segments that    Host-held map             Host-mapped read target
                                                     are not resident, zero-latency flash, no
                                                     backpressure: the last 1,024 issue at one per 150
                                                     cycles or faster, with no fallback and no map read
``test_hmap_targets.hmap_export_time``               A 4,096-entry export while HMREADs arrive at one   Host-held map             Export target
                                                     per 300 cycles, no backpressure: response within
                                                     160,000 cycles of acceptance
``test_nohm_host_map.nohm_plain_path``               HMREADs read like READs and count as disabled,     Reads, Host-held map
                                                     EXPORT and DEACTIVATE answer UNSUPPORTED, no
                                                     export beat
``test_nohm_host_map.nohm_reset_hmread_first``       Reset with HMREADs and EXPORTs in flight, HMREAD   Reset                     Reset, first cycle after
                                                     in the first cycle after the sweep                                           the sweep
==================================================== ================================================== ========================= ==========================

The test geometry has six subregions and the ``map4`` geometry 24, so no
test reaches 64 active slots, and NO_SLOT is checked only by the model's
unit test. The targets are measured with every ready high, because they
state what the block sustains. At the test geometry 24 segments share 16
cache slots, so only the segments of the subregions read are made cold,
and the read rate test fails on any map read.

Map page configuration
----------------------

The ``map4`` bench runs cases of the top-level tests in the ``map4``
configuration, on the first simulator only. Twenty-four segments compete for
the 16 cache slots as at the test geometry, and a die group holds two map
pages. The ``gc_steady``, ``gc_race`` and program failure cases start GC at
``GC_START`` 248, and the others keep the reset thresholds of 4-unit map
pages. The eviction and flush cases get cycle budgets and watchdogs four
times those of the test geometry, because a map page streams four times the
beats, and they run the map page watch of the GC tests.

=============================================================== ======================================================== ==========
Test                                                            Covers                                                   Finding
=============================================================== ======================================================== ==========
``test_map4_host.map4_evict_dirty_miss_waits``                  ``test_evict.evict_dirty_miss_waits``                    S4, M4
``test_map4_host.map4_evict_all_segments``                      ``test_evict.evict_all_segments``                        S4, M4
``test_map4_host.map4_flush_descriptors_held``                  ``test_flush.flush_descriptors_held``                    S4
``test_map4_host.map4_flush_programs_stalled``                  ``test_flush.flush_programs_stalled``                    S4
``test_map4_host.map4_flush_racing_writes``                     ``test_flush.flush_racing_writes``                       S4
``test_map4_gc.map4_gc_steady``                                 ``test_gc_steady.gc_steady``                             S1, S4, M1
``test_map4_gc.map4_gc_race``                                   ``test_gc_race.gc_race``                                 S4
``test_map4_gc.map4_slot_read_program_held``                    ``test_gc_slot_read.slot_read_program_held`` with two    S4, M4
                                                                evictions, which fill one die group
``test_map4_failures.map4_gc_program_fail_mid_stripe``          ``test_gc_failures.gc_program_fail_mid_stripe``          S4
``test_map4_failures.map4_gc_summary_program_fail``             ``test_gc_failures.gc_summary_program_fail``             S4
``test_map4_failures.map4_gc_host_program_fail_with_misses``    ``test_gc_failures.gc_host_program_fail_with_misses``    S4
``test_map4_failures.map4_gc_program_fail_later_group_running`` ``test_gc_failures.gc_program_fail_later_group_running`` S4
=============================================================== ======================================================== ==========

Map unit bench and protocol models
----------------------------------

The map bench drives ``cfl_map`` alone at the test geometry, with the
modules ``test_map_basic``, ``test_map_cache``, ``test_map_cas``,
``test_map_epoch``, ``test_map_gc``, ``test_map_loss``, ``test_map_murphi``
and ``test_map_random`` in ``dv/map_tb``. Two protocol models in
``dv/murphi`` check the L2P messages between the units and the map unit's
pipeline, with SLOT_READ fills and the release of writeback slots. ``make
model`` runs them outside CI, each for at most 300 seconds, and
``dv/murphi/README.rst`` describes them. The counterexamples they found are
cases of ``test_map_murphi``.


Formal proofs
-------------

``make formal`` runs SymbiYosys on four units at small sizes, and ``make
ci`` includes it. Each proof is a property module in ``formal/`` that
instantiates the unit, constrains its inputs to what the interface rules
allow, and checks the property with immediate assertions. The die queue's
proof instead takes its two properties from the checker
``cfl_fsch_dieq_aging`` in ``dv/checkers``, which holds the aging rule's
skip counts and class choice once for the proof and the simulators. The
``.sby`` file reads the whole ``rtl/cfl.f`` list, so a proof follows its
unit when files are added or split. Every task has a limit of 300 seconds,
and a task that fails, stays undecided or runs out of time fails the target.
The four proofs take under half a minute when run one after another.

=================== =============================== ====================== =================== ==================== ========================
Unit                Property                        Sizes                  Mode                Depth                Assertions in simulation
=================== =============================== ====================== =================== ==================== ========================
``cfl_fsch_idfree`` An operation ID goes out only   ``COUNT`` 4 and 3,     prove (abc pdr)     unbounded            ``a_alloc_is_free``,
                    while it is free, and an ID is  ``WIDTH`` 2                                                     ``a_no_double_free``,
                    offered whenever one is free                                                                    ``a_any_free``
``cfl_cmd_arb``     One grant, to a requester, and  ``REQUESTERS`` 5 and 8 prove (abc pdr)     unbounded            ``a_grant_onehot``,
                    a held request is granted                                                                       ``a_grant_requested``,
                    before ``REQUESTERS`` grants                                                                    ``a_fair``
                    of others
``cfl_fsch_dieq``   A grant takes the class that    ``PLANES`` 2, queue    prove (k-induction, unbounded, induction ``a_class_choice``,
                    the aging rule chose in the     depths 2,              smtbmc yices)       at 4 cycles          ``a_skip_rule``
                    cycle before it, and the skip   ``AGING_W`` 3 and 8
                    counts follow the rule
``cfl_hmap_export`` Export beats leave in LBA       ``REORDER`` 2,         prove (k-induction, unbounded, induction ``a_beat_in_order``,
                    order, each entry once with its ``SIGNS`` 2            smtbmc yices)       at 3 cycles          ``a_ok_complete``
                    own L2P value and the MAC of
                    its own message, ``tlast`` only
                    on entry 4,095 unless a
                    rotation cut the export, and
                    OK only after 4,096 beats
=================== =============================== ====================== =================== ==================== ========================

The assertions in the last column sit at the end of each unit's module,
except those of the die queue, which ``dv/checkers/cfl_checker_bind.sv``
binds into every die queue. All of them run in every simulation of the top
bench, on both simulators. The testbench's HMAC check of every export beat
covers the MAC in simulation.

The environments follow the specification, with these choices:

* The die queue's skip count stops at its largest value (255 at full size),
  and the rule is checked with that limit. The class is chosen in the cycle
  before the grant, so a class that starts waiting in that cycle waits for
  the next choice.
* The export proof answers reads in any order, which includes the order
  within a segment that ``cfl_map`` keeps, returns each MAC a fixed two
  cycles after its job and fills free cycles with verify results. Every
  slot is free and the nonce is zero, because the order of beats depends on
  neither. Each entry is its own LBA, and each MAC holds the LBA and entry
  of its message, so a beat that carries another entry's value or MAC fails.
* The two k-induction proofs state their invariants next to the property
  (pointer order, the contents of the reorder buffer, the sign slots and
  the MAC pipe, and the skip counts). They read internal signals of the unit
  by hierarchical name, so a change of those names needs the same change in
  the property module.

The map unit's waiter lists hold 128 entries, a size fixed by the package,
and a bounded run stalled at 11 cycles, so they have no proof. The
intake's tag table is checked by simulation only. An export proof with
``REORDER`` 8 and ``SIGNS`` 4 did not finish in 400 seconds.
Coverage
--------

Line and branch coverage comes from the Verilator runs of the cocotb tests,
because the first simulator counts neither. Every Verilator bench is built
with ``--coverage-line``, which places a point on each block and on each arm
of an ``if``, a ``case`` and a conditional operator, and with
``--coverage-user``, which counts the cover properties of ``dv/cover``. Each
Verilator run writes ``coverage.dat`` into its run folder. ``COVERAGE=0``
builds the benches without coverage.

``make coverage`` runs the Verilator runs of ``make test`` that are not yet
done, merges their data with ``verilator_coverage`` into
``build/coverage/merged.dat`` and runs ``dv/coverage.py`` on it. The target
is part of ``make ci``. It fails when a Verilator run left no data, when line
or branch coverage is below 90%, or when a cover point of the list below is
missed or missing from the data. The report (``build/coverage/report.txt``)
gives lines and branches for each file of ``rtl/cfl.f`` and in total, and
``build/coverage/uncovered.txt`` lists every line and arm that no run
reached.

The script merges the points of every bench, configuration and instance by
their place in the source, so a line is covered when any run reaches it in
any configuration. A line counts once for every point that stands for it,
and is covered when one of them was hit. A branch is one arm of an ``if``, a
``case`` or a conditional operator. The simulation models of the memory
macros are not counted. Code in a generate branch that no bench elaborates
gets no point, so it needs no exclusion.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.txt`` holds the exclusions, one a line, each with its
reason. An exclusion names a file pattern and a regular expression that the
first source line of a point must match, so that it follows the code when
lines move, or a region from such a line to the ```endif`` that closes it.
The script reports an exclusion that matches nothing and a point excluded
as unreachable that was hit.

========================= ========================================= ==========================================
File                      Code                                      Reason
========================= ========================================= ==========================================
every RTL file            Code between ```ifndef SYNTHESIS`` and    Assertions and the logic that feeds only
                          its ```endif``                            them, which synthesis never sees
every RTL file            ``property`` declarations                 Verilator gives a named property a block
                                                                    point, although no logic of it runs. A
                                                                    failing assertion stops the test anyway
``cfl_cmd*.sv``           ``default`` arm of the tag state case     The case lists all six states of a reset
                                                                    register
========================= ========================================= ==========================================

Figures
~~~~~~~

The figures come from a clean run of ``make ci`` on this design, over the
34 Verilator runs that ``make coverage`` selects. Lines reach 99.1% (4,781
of 4,823) and branches 98.1% (1,936 of 1,974), and all 21 cover points are
hit.

====================== ================ ================
Files                  Lines            Branches
====================== ================ ================
``cfl_cmd*``           99.5%            97.0%
``cfl_map*``           99.9%            99.5%
``cfl_alloc*``         99.0%            98.8%
``cfl_fsch*``          100.0%           99.4%
``cfl_gc*``            97.5%            95.8%
``cfl_hmap*``          100.0%           99.6%
``cfl_csr*``           100.0%           100.0%
``cfl_fifo``           100.0%           100.0%
``cfl_ram*``           100.0%           83.3%
Total                  99.1%            98.1%
====================== ================ ================

Most of what is left is in the collector and the allocator. The collector's
code for superblocks of more than one summary group runs only on the groups
bench, and its walk of failed banks only in ``test_gc_failures``, both on the
first simulator. The allocator's placement of 4-unit map pages runs only on
the ``map4`` bench, also on the first simulator. The RAM wrappers return
zeros for an address past their depth, which an assertion forbids.

Verilator took 2.6 times as long as the first simulator for
``test_gc_steady`` (2,970 s against 1,147 s on a shared machine), so only
the modules of ``LAST_SIM_ONLY`` moved to it: ``test_gc_steady``, the two
key rotation modules, and the short failure cases of ``test_gc_stream_fails``
and ``test_gc_cold_fail``, which took 454 s and 494 s on Verilator on a
shared machine. Coverage itself added about 4% to a Verilator run
(``test_reset-seed2``, 142 s against 137 s).

Cover points
------------

The cover points are ``cover property`` statements in ``dv/cover``, bound
into the units by ``dv/cover/cfl_cover_bind.sv``, so the RTL stays as it is.
Most of them watch unit ports. ``make coverage`` fails when one of them is
missed by every run.

The long modules that fail programs outside the host stream
(``test_gc_failures``) and make wear-leveling moves (``test_gc_wear``) run
on the first simulator only. The short cases of ``test_gc_stream_fails``
and ``test_gc_cold_fail`` reach the same events on Verilator. The cold case
fails a program that carries cold data, which only a wear-leveling move
relocates, so it hits ``cp_wear_move`` as well.

============================== ============================================ ================= ==================================
Cover point                    Event                                        Watched at        Hit in make coverage by
============================== ============================================ ================= ==================================
``cp_tags_all_busy``           All 32 tags in flight, followed from the     ``cfl_top``       ``test_regs``, ``test_evict``,
                               host ports                                                     ``test_nohm_host_map``
``cp_wbt_full``                The map writeback table has no free entry    ``cfl_map_wbt``   ``test_regs``, ``test_evict``,
                                                                                              ``test_map_cache``,
                                                                                              ``test_map_murphi``,
                                                                                              ``test_map_random``
``cp_fallback_tag``            An HMREAD falls back with reason TAG         ``cfl_csr``       ``test_hmap_fallback``
``cp_fallback_type``           An HMREAD falls back with reason TYPE        ``cfl_csr``       ``test_hmap_fallback``
``cp_fallback_subregion``      An HMREAD falls back with reason SUBREGION   ``cfl_csr``       ``test_hmap_fallback``
``cp_fallback_dirty``          An HMREAD falls back with reason DIRTY       ``cfl_csr``       ``test_hmap_fallback``
``cp_fallback_oob``            An HMREAD falls back with reason OOB         ``cfl_csr``       ``test_hmap_fallback``
``cp_fallback_disabled``       An HMREAD without the host-held map          ``cfl_csr``       ``test_nohm_host_map``
``cp_gc_cas_fail``             A relocation's CAS fails, because a host     ``cfl_csr``       ``test_regs``
                               write or unmap won
``cp_prog_fail_host``          A program of a host die group fails          ``cfl_alloc``     ``test_regs``,
                                                                                              ``test_gc_stream_fails``
``cp_prog_fail_gc``            A program of a GC die group fails            ``cfl_alloc``     ``test_gc_stream_fails``
``cp_prog_fail_cold``          A program of a cold die group fails          ``cfl_alloc``     ``test_gc_cold_fail``
``cp_prog_fail_map``           A program of a map die group fails           ``cfl_alloc``     ``test_gc_stream_fails``
``cp_erase_fail``              An erase fails                               ``cfl_csr``       ``test_regs``
``cp_retired``                 A superblock is retired                      ``cfl_csr``       ``test_regs``
``cp_read_only_entry``         The block turns read-only                    ``cfl_csr``       ``test_regs``, ``test_illegal``
``cp_map_loss``                The map loss flag is set                     ``cfl_csr``       ``test_regs``, ``test_evict``
``cp_wear_move``               Victim choice offers a wear-leveling victim  ``cfl_gc_select`` ``test_gc_cold_fail``
``cp_credit_holds_host``       The pacing credit holds the host with the    ``cfl_gc_pace``   ``test_regs``
                               pool above ``GC_LOW``
``cp_rotate_export_in_flight`` A key rotation is taken between the first    ``cfl_hmap``      ``test_hmap_unit``,
                               and last beat of an export                                     ``test_hmap_rotate``
``cp_rotate_verify_in_flight`` A key rotation is taken with verifies in     ``cfl_hmap``      ``test_hmap_unit``,
                               flight                                                         ``test_hmap_rotate``
============================== ============================================ ================= ==================================
