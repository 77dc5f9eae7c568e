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

* ``test_write_target.write_target``: the second fill stops at cycle
  1,361,751, before the measured window. The pool is at the reserve (3),
  288 accepted host units wait in no program and no host program has left
  for 49,090 cycles, so the host stream waits for a free superblock while
  the reserve is intact. The pool term holds the host only while GC has a
  victim, and between two victims the host stream fills its open superblock
  and finds the pool at the reserve. The drive model's pool also falls to
  the reserve on this workload.
* ``test_gc_wear.gc_wear_pool_low``: in its second phase the host places no
  data for 2,414 of the 4,168 cycles of a wear-leveling move while the pool
  is above ``GC_LOW``, where the test allows at most half of the move. The
  cause has not been found.
* ``test_gc_race.gc_race``: the test passes its 2,500,000-cycle watchdog
  with the design still making progress (16,612 commands accepted by cycle
  2,160,000). The test starts GC with eight superblocks used, so GC runs
  without a break and its victims are nearly fully live. The metadata
  streams bound the run, not the collector. From cycle 100,000 to 500,000
  GC relocated 810 to 930 units and programmed 202 to 215 map pages in each
  100,000 cycles, the metadata output held a beat in about 90% of the
  cycles and moved one in 54%, because the testbench takes a beat in 60% of
  cycles, and the GC slots were all idle 84% to 89% of the time. Each race
  read of a buffered LBA pads the host stream's open die group, which
  added 1,070 to 1,198 pad units in each 100,000 cycles, and the placement
  credit held the host in about 90% of the cycles. No check of the test
  had failed when the watchdog fired.
* ``test_map4_failures.map4_gc_program_fail_mid_stripe``: the same watchdog
  reason at 1,500,000 cycles on the bench with 4-unit map pages, whose map
  pages stream four times the beats. In the first 700,000 cycles the
  metadata output held a beat in every cycle and moved one whenever the
  testbench was ready (57% to 63% of cycles), for 224 to 236 map units in
  each 100,000 cycles, before and after GC started. The host wrote 2,001 of
  the 5,000 units that come before the failure by cycle 328,199 and then
  136 to 527 units in each 100,000 cycles. The other cases of
  ``test_map4_failures`` and ``map4_gc_race`` were not run to their end
  before this landing. ``make test`` leaves both modules out because they
  take over an hour, and ``make test-map4`` runs them.

Missing features
----------------

* The host-held map (``cfl_hmap``) is not built. HMREAD always takes the
  plain read path and counts under ``FALLBACK_DISABLED`` even with
  ``HOST_MAP_EN`` set, EXPORT and DEACTIVATE answer UNSUPPORTED, the staged
  key and nonce are never used, and ``STATUS`` shows the key state as
  rotating after a write of ``CTRL.ROTATE`` because nothing takes the
  request. The rules of the second review's cases on the host-held map (an
  entry whose kind is not MAPPED falls back with reason TYPE, and the nonce
  that keeps entries from before a reset from verifying) are in the
  specification and the test plan only.
* The counters of the host-held map fallbacks other than the disabled
  reason count nothing, because their events cannot happen yet.
* Line and branch coverage and formal proofs are not set up yet. They join
  once every unit runs at the top level. The layout flow (``make pnr``) and
  the equivalence check of the netlist are not set up yet either.

Missed targets and timing
-------------------------

* The random-write throughput and write-amplification target of the
  requirements is not measured, because ``make test_write_target`` stops
  before its window (see failing tests above). The drive model itself
  predicts a miss on this workload: write amplification 1.656 and host
  throughput 88.6% of the program bandwidth divided by write amplification
  (erase time scaled by pages per block), against the 95% target, because
  the pool term of pacing holds the host.
* At the product's map ratios (``make drive-model``), the drive model finds
  no steady state. After a sequential fill, write amplification is 11.4
  after 32,768 random writes and 32.7 after 65,536, and then passes 200,
  with the pool held at ``GC_LOW``. Nearly every relocation CAS loads
  another segment, the map stream fills with writebacks, and the map
  victims that follow are mostly live map pages that GC forces out again.
  The map stream, the pool term and the grouped commits of the plan do not
  make GC free more than it writes at these ratios. In the same run 16 GC
  slots, one full-size die group, leave most GC die groups to be padded.
* The host-mapped read rate and the export time of the requirements are not
  measured, because the host-held map is missing.
* At full size, 16 GC slots allow roughly a quarter of the GC bandwidth that
  eight dies need, which bounds full-size random-write throughput.

Weaknesses
----------

* The collector's mutant rows stay out of the CI mutant run while some of
  its tests fail, as do those of any unit whose tests do not all pass.
  Rows m34 and m36 are caught by ``test_gc_mutants``, which runs on a bench
  of its own with two summary groups per superblock (``make test-groups``),
  because m34 changes the design only when a superblock holds more than one
  summary group. The other GC tests never run such a geometry, and the
  testbench's expected range of ``GC_VICTIMS`` takes one summary read for
  each victim, which holds only with one group, so ``test_gc_mutants``
  replaces that range with one from the reads of first and last groups.

* A retire report lists at most four failed die groups of a superblock. If
  more of its die groups fail, the retirement walk reads the others. No L2P
  or directory entry points into a failed die group, so such a read costs
  only die time, but the testbench flags it.
* The victim choice waits four cycles after a release so that the released
  superblock shows in the free pool level before the wear-leveling gate
  reads it. It relies on the allocator counting a release within five
  cycles. A slower count would make wear leveling stop without any other
  effect.
* The testbench checks both counts of every superblock only at the end of a
  garbage-collection test, with GC stopped, because it derives the expected
  counts from a read-back of every LBA.
* The map unit testbench runs on both simulators in ``make test``, but the
  map unit changes of the slot read were run on the first simulator only
  before they landed.
* The timing margin at full size is small (+24.9 ps on the writeback table
  to waiter list path in the map unit, +7 ps by the layout estimate). A
  register on the unit request between the command unit and the map unit
  made that path worse and was not kept.
* Two planned tests are not written yet: a SLOT_READ that completes with a
  fail bit (``evict_slot_read_fail``) and a superblock with more failed die
  groups than a retire report lists (``gc_retire_many_fails``).
* Some tests check less than their names say. The host program failure
  case never makes sure that map misses are pending when the program fails.
  The GC reset case only logs, and does not fail, when the relocation
  program it aimed at finished before the reset. The eviction case does not
  check that the writeback sits alone in its die group. The random eviction
  case reads only the first 1,016 entries of each segment, a quarter of a
  segment on the bench with 4-unit map pages.
