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

* ``test_gc_race.gc_race``: the test passes its 2,500,000-cycle watchdog
  with the design still making progress. GC starts with eight superblocks
  used, so it runs without a break and its victims are nearly fully live.
  The run is bound by the metadata output stream, which moves a beat in
  about 54% of the cycles because the testbench takes one in 60%, and which
  carries about 200 map writebacks in each 100,000 cycles. Host commands
  wait on map misses, and the racing commands take most of what the stream
  allows, because the racer may use all 32 tags while the traffic generator
  keeps fewer than 20 commands in flight. A change that made host pads wait
  512 cycles for host units, and let held host units fill a host die group
  asked to be padded, cut host pad units from about 200 to 4 in each
  100,000 cycles and raised the host data placed by about half. With it and
  the writeback-table change the run still hit the watchdog, after 22,782
  accepted commands and between 4,000 and 5,999 of its 7,000 traffic units.
  That change was taken out again before this landing, because with it
  ``test_hmap_random`` failed on a reload hint that the testbench's
  host-map model rejected. The hint was legal (see the weaknesses below),
  but the model's fix could not be run through CI before this landing.
* ``test_map4_failures.map4_gc_program_fail_mid_stripe``: the same watchdog
  reason at 1,500,000 cycles on the bench with 4-unit map pages, whose map
  pages stream four times the beats. In the first 700,000 cycles the
  metadata output held a beat in every cycle and moved one whenever the
  testbench was ready (57% to 63% of cycles), before and after GC started.
  ``make test`` leaves ``test_map4_gc`` and ``test_map4_failures`` out
  because they take over an hour, and ``make test-map4`` runs them. They
  were not run to their end before this landing.

Tests outside CI
----------------

* ``test_write_target.write_target`` runs only with ``make
  test_write_target``. Its two fills run at zero flash latency but are
  bound by the metadata streams: at the test geometry a third of random
  writes miss the map cache, and each miss streams a 256-beat page in and
  often one out, so the whole test needs some 15 million cycles, which is
  hours in the simulator. It was not run to its end in this landing (a run
  of this design's writeback-table change was stopped at cycle 440,000, in
  the second fill, with no reserve failure). An earlier run stopped in the
  second fill with the host waiting for a free superblock while the reserve
  held, because every placed writeback of a full writeback table was padded
  at once and each map page took a die group of its own. Placed writebacks
  are now padded only once no page is left to stream out, and
  ``test_gc_map_reserve`` checks the reserve under that load in CI (it
  fails on the design without the change). With the change the same seed
  earlier ran to cycle 2,300,000 with the pool never below 5 before it was
  stopped for time.

Missed cover points
-------------------

The cover points below are missed by the Verilator runs of ``make
coverage``, which alone count cover points. ``make coverage`` reports them
apart, so that they do not fail the run, and says so when one of them is
hit.

* ``cp_credit_holds_host``: its bind connected a port of the pacing unit
  under a name that the pacing change had replaced, so the point read a
  constant and was missed in the last clean run. The bind now connects the
  GC-active input, but that was not run before this landing, so it is not
  known whether ``test_gc_steady`` hits the point.

* ``cp_prog_fail_gc``: only ``test_gc_failures`` fails programs outside the
  host stream, and it runs on the first simulator only, which counts no
  cover points. Moving it to Verilator would make it the longest run of CI
  (an estimate of over an hour, not measured).
* ``cp_prog_fail_map``: the same reason as ``cp_prog_fail_gc``.
* ``cp_prog_fail_cold``: the same reason. It was not checked whether any
  test fails a program of the cold stream at all.
* ``cp_wear_move``: only ``test_gc_wear`` makes wear-leveling moves, and it
  runs on the first simulator only.

Missing features
----------------

* The layout flow (``make pnr``), the equivalence check of the routed
  netlist and the gate-level test of the synthesized netlist are not set
  up.
* The formal proofs leave out the map unit's waiter lists (128 entries, a
  size fixed by the package, where a bounded run stalled at 11 cycles), the
  intake's tag table (checked in simulation only), and the export at its
  shipped reorder and sign sizes (a proof at ``REORDER`` 8 and ``SIGNS`` 4
  did not finish in 400 seconds).

Missed targets and timing
-------------------------

* The random-write throughput and write-amplification target is not
  measured, because ``make test_write_target`` was not run to its end (see
  above). The drive model predicts a miss on this workload (``make
  drive-model-test``): write amplification 4.60 and host throughput 78.5%
  of the program bandwidth divided by write amplification, against 95%,
  with die time 78.5% program, 4.2% read, 0.5% erase and 16.7% idle (erase
  time scaled by pages per block). The model's idle time comes from the 16
  GC slots, which leave die groups of the GC stream waiting for reads, and
  its victims are about three quarters live, because the pool stays near
  ``GC_START`` and the free superblocks take most of the spare space. In a
  partial run of the second fill with the current pacing, which holds the
  host whenever GC is active, the design walked 74 victims and relocated 25,449 units
  where the model had 41 and 14,664, and missed the map cache about twice
  as often, so the measured write amplification may miss the model's by
  more than 3%. The cause has not been looked into.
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
* The full-size design misses 360 MHz at the slow corner by 189.5 ps in
  the netlist's own timing report (``make synth``), with 40 failing
  endpoints, while the synthesis layout estimate meets the clock with 2 ps
  to spare. This is the best of two attempts: the first
  integrated run missed by 275.9 ps in the SHA-256 round constant lookup
  and the valid-count forwarding, which were then registered a cycle early.
  The remaining failing paths are the first round's h+K+W sum of each HMAC
  pipe, which starts from the pipe's block select (-189.5 ps), and the
  ready of the map's unit requests, which runs from the writeback table
  into the state of the command unit's entries (-97.0 ps). The synthesis
  run trades spare time for area and builds ripple-carry adders, so a
  32-bit add takes most of a cycle. The run was made on a design whose
  logic differs from this one only by the shared FIFO and the split of the
  command unit, which keep every unit's behaviour cycle for cycle. This
  design was not synthesized.

Weaknesses
----------

* Rows m34 and m36 of the mutant table are caught only by
  ``test_gc_mutants``, which runs on a bench of its own with two summary
  groups per superblock (``make test-groups``), because m34 changes the
  design only when a superblock holds more than one summary group. The
  other GC tests never run such a geometry, and the testbench's expected
  range of ``GC_VICTIMS`` takes one summary read for each victim, which
  holds only with one group, so ``test_gc_mutants`` replaces that range
  with one from the reads of first and last groups.
* ``cfl_alloc`` hands die groups to ``cfl_fsch`` over one channel, whose
  ready depends on room in the target die's program queue. A die group
  whose die is busy with reads therefore holds back the programs of every
  other die. In one traced run of the host-program-failure case with map
  misses no program went to either die for 7,260 cycles. The specification
  allows it, but it costs program bandwidth whenever map reads queue on
  one die.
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
* The testbench's host-map model works out reload hints only from the
  state after every accepted EXPORT, DEACTIVATE and rotation has taken
  effect. A DEACTIVATE accepted during an export waits for the export's
  response, and its slot still counts dirty bits meanwhile, so a hint that
  the slot raises in that window is legal, and required by the
  specification, but the model rejects it. The timing of the current design
  has not produced this case in CI. A fix that lets such a hint leave until
  the waiting command ends was tried outside the repository and passed
  ``test_hmap_random`` in the case above.
* Five files hold more than the house limit of about 600 lines of logic,
  counted without blank lines, comments and the assertion section:
  ``cfl_alloc.sv`` (802), ``cfl_gc_engine.sv`` (701), ``cfl_gc_pend.sv``
  (691), ``cfl_map.sv`` (610) and ``cfl_top.sv`` (823, nearly all of it
  instance wiring).
