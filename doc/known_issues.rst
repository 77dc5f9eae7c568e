Known issues
============

Each line names a missing feature, a failing test, a missed target or a
known weakness, with its reason. A release has none of the first three
kinds.

Failing tests
-------------

The test cases below fail on the current design. They stay in the suite,
and ``make test`` reports them apart from the other failures, so that they
do not fail the run.

* ``test_gc_failures.gc_retire_many_fails``: the case no longer reaches
  its scenario, which needs more failed die groups in one superblock than
  the four a retire report lists. It holds every program at the flash model
  while host die groups queue, then fails every program of the superblock
  of the first host program to finish, so the count of failed die groups
  is the count in flight at that moment, which depends on timing. Before
  this landing it passed. On this design it reached four failed die groups
  (three with the per-die program credit taken out, two with seed 2), and
  the test stops there. The test needs a stimulus that puts more die
  groups of one superblock in flight, which at two dies with one queued
  program group per die and two places at the flash allows at most six.
* ``test_map4_failures.map4_gc_program_fail_mid_stripe``: the test passes
  its 1,500,000-cycle watchdog with the design still making progress, on
  the bench with 4-unit map pages, whose map pages stream four times the
  beats. The 5,000 units written before the failure is armed took until
  cycle 1,433,139 in the last run, because the metadata output carried
  3,468 map units (about 0.59 beats a cycle, the testbench's 60% ready)
  against 5,147 host units, and GC relocated only 406 units before the
  watchdog. ``make test`` leaves ``test_map4_gc`` and
  ``test_map4_failures`` out because they take over an hour, and ``make
  test-map4`` runs them.

Tests outside CI
----------------

* ``test_write_target.write_target`` runs only with ``make
  test_write_target TEST_TIMEOUT=36000``. It needs about 20 million cycles,
  which is four to eight hours in the simulator, and it has not been run to
  its end. Its fills run at zero flash latency and are bound by the design's
  metadata streams, which carry a beat in about 87% of the cycles while the
  testbench is always ready. At the 8,000th unit of the second fill the
  design had taken 77 victims where the drive model takes 47, with the same
  345 relocations a victim, because it streamed about twice the model's map
  pages and programmed six times its pad units. Host die groups waited
  inside the block (95 accepted host units in no program at the 4,000th
  unit, a full write buffer at the 8,000th) while the flash held one to
  four operations, so each relocation CAS found its segment evicted again.
  That run was made before programs moved to a credit per die, which let a
  die busy with reads hold back every die's programs, and it was stopped
  for time. How much the credit change closes the gap has not been
  measured.
* ``make test-hmap HMAP_MAC=rtl`` (the host-held map's unit bench with the
  HMAC pipes in RTL instead of their model, outside CI) fails six of its
  eight cases (``reload_hints``, ``rotation_during_export``,
  ``stale_entry_races_export``, ``generation_exhausted``,
  ``every_slot_busy`` and ``random_traffic``) on their cycle budgets. The
  same failures were seen on the design before this landing's HMAC timing
  change. The cause has not been looked into.

Missing features
----------------

* The formal proofs leave out the map unit's waiter lists (128 entries, a
  size fixed by the package, where a bounded run stalled at 11 cycles), the
  intake's tag table (checked in simulation only), and the export at its
  shipped reorder and sign sizes (a proof at ``REORDER`` 8 and ``SIGNS`` 4
  did not finish in 400 seconds).

Missed targets and timing
-------------------------

* The random-write throughput and write-amplification target is not
  measured, because ``make test_write_target`` has not been run to its end
  (see above). The drive model predicts a miss on this workload (``make
  drive-model-test``, seed 3913744842, 16,000 units): write amplification
  8.79 and host throughput 87.4% of the program bandwidth divided by write
  amplification, against 95%, with die time 87.4% program, 3.1% read, 0.6%
  erase and 8.9% idle. The model now stalls its map requests while a dirty
  victim waits for a writeback table entry, as the map pipeline does, and
  pads the map pages placed during such a stall. Pad units are then more
  than half of everything programmed, because a full writeback table pads
  each placed map page's die group. The test's own 2,000-unit window varies
  by about 3% between seeds of the model, which is as wide as the write
  amplification tolerance.
* At the product's map ratios (``make drive-model``), the drive model finds
  no steady state. After a sequential fill, write amplification is 11.4
  after 32,768 random writes and 32.7 after 65,536, and then passes 200,
  with the pool at ``GC_LOW`` and no host wait for a free superblock.
  Nearly every relocation CAS loads another segment, the map stream fills
  with writebacks, and the map victims that follow are mostly live map
  pages that GC forces out again. This is the second review's case S1,
  still open.
* At full size, 16 GC slots allow roughly a quarter of the GC bandwidth that
  eight dies need, which bounds full-size random-write throughput.
* The port-to-port path from ``i_rst_n`` through the intake's ready to
  ``o_cmd_ready`` has 1,378 ps between its input and output delays. The
  synthesis layout estimate gave it between +25.6 and +126 ps of slack in
  two runs of ``make synth`` on nearly the same logic. In the layout of
  ``cfl_cmd`` it met the clock, with the unit's worst setup slack +996.1 ps
  (``make pnr``).

Weaknesses
----------

* The layout of ``cfl_map`` met setup at the slow corner by +43.9 ps
  (``make pnr``), with some 27,000 hold buffers in its layout, most of
  them behind its inputs, whose delays are timed from the clock port while
  its clock tree has 516 to 631 ps of latency. Earlier settings of the same flow missed by up
  to 300 ps, so a small change of the unit or of the flow can make it miss.
* The memory macros of the platform have one Liberty view, so the fast
  corner of the layouts times them with their slow-corner delays.
* The full-size netlist of ``make synth`` meets 360 MHz by +107.2 ps in its
  own timing report. Its closest paths end in the free list of the map
  unit's waiters, in the round adders of the SHA-256 pipes (+113.1 ps) and
  in the pending count of the allocator's die-group tracking (+123.2 ps).
  The last two are carry chains in one cycle, which synthesis builds as
  ripple chains, and the margin of such a path moved by over 100 ps with
  changes in other units. The build aims at 95% of the period because the
  estimate that synthesis builds to times carry chains faster than the
  netlist timing does.
* The block is laid out only unit by unit (``make pnr``), so a path that
  crosses from one unit into another is timed as a whole in synthesis
  alone, and in each unit's layout against the port budget of the
  constraints.

* Rows m34 and m36 of the mutant table are caught only by
  ``test_gc_mutants``, which runs on a bench of its own with two summary
  groups per superblock (``make test-groups``), because m34 changes the
  design only when a superblock holds more than one summary group. The
  other GC tests never run such a geometry, and the testbench's expected
  range of ``GC_VICTIMS`` takes one summary read for each victim, which
  holds only with one group, so ``test_gc_mutants`` replaces that range
  with one from the reads of first and last groups.
* Programs cross to ``cfl_fsch`` under one credit per die, and die groups
  of one stream within a superblock leave in placement order, so a stream
  whose next die group waits for its die's credit holds back its own later
  groups, also those of idle dies.
* The bound of ``DIES + 4`` programs of a superblock offered after its
  failed program was reported (section Failures of the specification) is
  derived from a failure that reaches ``cfl_alloc`` 6 cycles after its DONE,
  as seen in one trace. That delay was not proved fixed.
* A retire report lists at most four failed die groups of a superblock. If
  more of its die groups fail, the retirement walk reads the others, and
  their units count as read failures. No L2P or directory entry points into
  a failed die group, so such a read costs only die time. Only
  ``gc_retire_many_fails`` allows such reads, and every other test flags a
  read of a failed page.
* The testbench checks both counts of every superblock only at the end of a
  garbage-collection test, with GC stopped, because it derives the expected
  counts from a read-back of every LBA.
* ``test_gc_retire.gc_map_loss`` checks only that ``MAP_LOSS_CLEARED`` is
  above zero. ``test_regs.regs_counter_map_loss_cleared`` predicts its
  exact value in a smaller case.
* No test carries a counter past bit 31, so the capture of the upper word
  is checked only with an upper word of zero.
* The OOB fallback of a host-mapped read cannot be reached by legal host
  traffic, because every legal change of L2P sets the dirty bit. The tests
  reach it with an entry the testbench signs itself and with a unit whose
  OOB the flash model corrupts. NO_SLOT cannot be reached at the test
  geometries, which have 6 and 24 subregions, so only the host-held map's
  unit bench (``every_slot_busy``) and the model's unit test cover it. That
  a pending hint is dropped rather than sent later cannot be told apart at
  the ports.
* In the GC tests more pad units are programmed than host units (6,668
  against 6,003 in ``gc_reset``), most of them for GC victims that wait on
  the programs of their relocations.
* ``test_gc_race`` launches a race only within 4,000 cycles of the GC read
  of its LBA, because a relocation CAS follows its read by about 7,000
  cycles at the median, and drops older ones. In the last run 570 races
  were launched and 1,832 dropped, and 548 of the launched races were
  accepted before the relocation CAS of their LBA. The test needs 100 such
  races. It counts them from the collector's CAS request inside the top
  level (``gcas_valid``, ``gcas_ready``, ``gcas``), so a rename of those
  signals breaks the test.
* The GC tests' observer records no erase of a walked victim (none in
  ``gc_race`` or ``gc_steady``), although the ``ERASES`` counter rises. A
  released victim goes back to the free pool unerased and is erased once it
  comes within two of the pool head, which those victims may not reach
  before the tests end. That has not been checked. Only
  ``test_gc_map_loss.gc_map_loss_cleared`` checks that its victim is erased,
  before it is programmed again.
* After a failed map page read, the collector clears every leftover count
  that it finds until the next reset, so a count left by a design fault in
  a later victim is cleared and erased instead of being asserted. A record
  per superblock would keep the check, at 1,024 bits for the full size.
* Whether a unit is placed in the cycle in which reset is sampled cannot be
  seen at the ports. ``test_reset_pulse.reset_pulse_under_writes`` scales
  the flash times by 1/50,000 so that programs keep pace with a long WRITE
  and units are placed in most of its cycles. With the 1/5,000 scale of the
  other reset tests, the placement credit's assertions did not fire on the
  design before their mend in one run, so that scale would not catch it.
* ``cfl_top.sv`` holds more than the house limit of about 600 lines of
  logic (826, counted without blank lines, comments and the assertion
  section), nearly all of it instance wiring.
