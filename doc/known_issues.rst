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

* ``test_gc_read_erase.gc_read_erase``: a superblock is erased while it
  still holds acknowledged data that was never relocated (an LBA written
  once, programmed into superblock 0 and read back as missing by the final
  FLUSH check). This is known data loss under garbage collection, and its
  cause has not been found yet.
* ``test_gc_failures.gc_program_fail_mid_stripe``,
  ``test_gc_failures.gc_summary_program_fail`` and
  ``test_gc_failures.gc_host_program_fail_with_misses``: the walk of a
  superblock retired after a program failure reads the die group whose
  program failed. The specification says that walk skips the failed die
  group, so the testbench fails the test for each such read, although every
  other check of these tests passes. The allocator's retire
  report gives only the end of the issued die groups, not which of them
  failed.
* ``test_gc_failures.gc_erase_fail_read_only``: while erase failures retire
  superblocks and the pool is held near the reserve, a superblock is erased
  while it still holds acknowledged data that was never relocated (105 units
  found missing by the final FLUSH check). This is known data loss, like
  ``gc_read_erase`` above, and its cause has not been found yet.
* ``test_write_target.write_target``: host writes stop during the second
  fill, before the measured window. The pool is empty, GC is active, 31
  writes wait for 200,000 cycles and the flash side is idle. By then the
  design had programmed about seven times the pad units that the drive
  model predicts for the same point, and those pads used up the pool.
* ``test_gc_wear.gc_wear``: with ``WL_LIMIT`` at 2 and erase counts up to
  30, the cold superblocks are never chosen as wear-leveling victims, so
  wear leveling does not happen. The cause has not been found yet.

Missing features
----------------

* The host-held map (``cfl_hmap``) is not built. HMREAD always takes the
  plain read path and counts under ``FALLBACK_DISABLED`` even with
  ``HOST_MAP_EN`` set, EXPORT and DEACTIVATE answer UNSUPPORTED, the staged
  key and nonce are never used, and ``STATUS`` shows the key state as
  rotating after a write of ``CTRL.ROTATE`` because nothing takes the
  request.
* The counters of the host-held map fallbacks other than the disabled
  reason count nothing, because their events cannot happen yet.
* Line and branch coverage and formal proofs are not set up yet. They join
  once every unit runs at the top level. The layout flow (``make pnr``) and
  the equivalence check of the netlist are not set up yet either.

Missed targets and timing
-------------------------

* The host-mapped read rate and the export time of the requirements are not
  measured, because the host-held map is missing.
* The random-write throughput and write-amplification target of the
  requirements is not measured, because ``make test_write_target`` hangs
  before its window (see failing tests above). The drive model alone, run
  on the same workload, finds no steady state with relocation CASes sent
  in program order (write amplification above 20, because each relocation
  CAS that misses the cache causes a map writeback), and a write
  amplification of 5.89 at 68.4% of the bandwidth target when they reach
  the map grouped by segment. Erases alone take about 16% of die time at
  the test geometry, because the datasheet's 15 ms block erase is long
  against its 1,900 us program, so the 95% target cannot be met there as
  the requirements state it. The order of relocation CASes is not yet
  specified.
* While GC runs, the host is held for most cycles at the test geometry.
  Every pad that a map miss asks for in the GC stream adds V to the
  placement credit, and with 16 cache slots over 24 segments such pads are
  frequent. This follows the pacing law of the specification, and it keeps
  host throughput low while GC runs.
* ``make synth`` at full size (one run, on the design with the garbage
  collector): the clock of 360 MHz is met with 20 ps to spare by the
  synthesis tool's layout estimate, but the netlist as written misses by
  409 ps at 21 endpoints. Every failing path runs through the round-robin
  search over the 1,024 pending tree walks in ``cfl_gc_select``
  (``last_r`` to ``lane_sb_r``). No second attempt has been made.
* At full size, 16 GC slots allow roughly a quarter of the GC bandwidth that
  eight dies need, which bounds full-size random-write throughput.

Weaknesses
----------

* A unit that cannot be read while GC walks a superblock by OOB is counted
  dead, because its LBA is unknown. Its L2P or directory entry can then keep
  the victim's count above zero, so the engine clears the leftover count as
  under map loss, and a later read of that LBA reads an erased or rewritten
  page and answers INTEGRITY.
* The garbage-collection tests run for many minutes each in the simulator,
  so they run on the first simulator only and CI takes about forty minutes.
* A RAM wrapper's address assertion fired in reset from a random start
  state in the map unit's directory (fixed there). Other units have not been
  checked for the same case with many seeds.

Open review cases
-----------------

* At full size, GC of randomly written data may write more map pages than it
  frees (every relocation and every host write to a cold segment dirties a
  different segment, and each eviction writes a 4-unit map page). This has
  not been assessed at full size.
* A 4-unit map page is placed in one whole plane page, but no top-level test
  runs a geometry with 4-unit map pages.
