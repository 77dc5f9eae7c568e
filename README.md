# Curitiba-FTL

Curitiba-FTL is a hardware flash translation layer for a DRAM-less UFS-class
storage controller. It sits between the transport layer and the NAND channel
sequencers, maps 4 KiB units over 8 NAND dies of 4 planes, and keeps 32 host
commands in flight. It never moves user data itself. Every transfer is a
flash descriptor that names external buffer slots, and only map pages and
P2L summaries pass through the block.

```
          host commands / responses                         APB4
                    |                                         |
              +-----v------+   verify, export,          +-----v-----+
              |  cfl_cmd   |   deactivate, hints        |  cfl_csr  |  config, status,
              | tags, CAM, |<------------------------+  | registers |  key, counters
              | read issue |                         |  +-----+-----+
              +--+------+--+                         |        | key, rotate
    unit requests|      |write-buffer entries, pads  |  +-----v-----------+
              +--v----+ +--v--------+   dirty bits,  +->|    cfl_hmap     |--> export stream
metadata in ->|cfl_map|->| cfl_alloc |   export reads   | slots, bitmaps, |    (signed entries)
(map pages)   | L2P   |  | streams,  |<-------------+   | 4 HMAC pipes    |
              | cache |<-| write buf,|              +---+-----------------+
              +--+----+  | pool      |--> metadata out (map pages, summaries)
        map reads|       +----+------+
              +--v------------v--+     +--------+
              |     cfl_fsch     |<----| cfl_gc |  victims, relocations,
              +--+------------^--+     +--------+  CAS, pacing, wear leveling
                 |            |
         flash descriptors   flash completions, idle
```

## Features

What the block does today, each backed by the tests named in
`doc/test_plan.rst`:

- Host READ, WRITE, UNMAP and FLUSH end to end through the command intake,
  the L2P segment cache, the allocator and the flash scheduler.
- A 32-tag intake that splits commands into units at one unit per cycle, a
  64-entry LBA hazard CAM that orders writes and unmaps against everything
  else on one LBA, parking of reads on buffered data with padding of its die
  group, busy-tag drops and INVALID answers for illegal commands.
- A 16-slot segment cache with 8 merging MSHRs, exact LRU replacement, a
  segment directory, dirty writeback through the metadata out stream into
  the map stream, fills from the metadata in stream, slot reads that fill a
  miss from the metadata slot of its segment's writeback in flight, a CAS
  port and the read epoch.
- Host, GC, cold and map streams in multi-plane order with a 256-entry write
  buffer, P2L summaries, padding, map pages placed whole in one plane page, a
  free pool with erase-ahead, valid counts, map page counts and erase counts,
  a count query answered in order with the count changes, and the read-only
  rule.
- A flash scheduler with per-die class queues, aging, programs taken under
  one credit per die so that a busy die holds back no other, merged reads,
  multi-plane programs and erases, zero-fill reads and slot reads outside the
  die queues, two-step program completions and the flash-idle rule after
  reset.
- A garbage collector with two tournament trees (valid count plus map pages,
  and erase count) fed by a queue of pending walks, greedy, wear-leveling
  and retirement victims, summary walks linked by segment, full-page GC
  reads, relocations committed per summary group by CAS against the old PPA
  in the reverse of the check order, forced map writebacks, a release judged
  by a count query, read-epoch drain before erase, and pacing by placement
  credit and by the pool floor ``GC_LOW``.
- Program failure recovery: the failed superblock is closed and reported
  for retirement with its failed die groups, the units of failed and
  unissued die groups are placed again once its issued programs have
  finished, and the retirement walk skips the failed die groups.
- A host-held map with 64 subregion slots, a subregion CAM, generations, a
  4,096-bit dirty bitmap and dirty count per slot, reload hints, four
  HMAC-SHA-256 pipes at one round per cycle that verify host-mapped reads
  ahead of signing exports, host-mapped reads checked in the specified order
  with fallback to the plain path and a counter for each reason, exports
  streamed one signed entry per beat with L2P read ahead, deactivation, and
  key rotation that drains the pipes and restarts the generations. Without
  `HOST_MAP_EN` the block builds without it and answers as the
  specification says.
- An APB4 register file with the configuration, status, key staging and
  48-bit counters of the specification, and a C header (`sw/cfl_regs.h`)
  that a test checks against the register table.

`doc/known_issues.rst` lists everything that is missing, failing or known to
be wrong.

## Running

You need Verilator, slang, the simulator and the synthesis tool named in
`tools/README.rst`, Python 3.11 with cocotb 2.1, cocotbext-axi,
cocotbext-apb and cryptography, and rumur for the protocol models.
`bash .ci/run` installs the Python packages and rumur and runs the checks.

| Target | What it does |
| --- | --- |
| `make ci` | lint, tests, coverage, elaboration check, formal proofs and the mutants of every unit (22 minutes on eight cores in a clean run of this design) |
| `make lint` | Verilator `-Wall` and slang on every shipped configuration |
| `make coverage` | line and branch coverage of the Verilator test runs and the cover points of the test plan, against 90% (part of `make ci`, see the test plan's section "Coverage") |
| `make test` | every cocotb test except the GC cases of the 4-unit bench and the write target, on both simulators except the long garbage-collection and host-held map tests, which run on one simulator only, Verilator for the five that coverage needs (`SIMS` picks the simulators, see `tools/README.rst`) |
| `make test-map4` | every test of the bench with 4-unit map pages, the GC cases included (over an hour, outside CI) |
| `make test_write_target` | the write target of the requirements (some 15 million cycles, hours, outside CI) |
| `make test-hmap`, `make test-sha` | the unit benches of the host-held map and its HMAC pipes |
| `make synth` | synthesis at full size, timed at 360 MHz at the slow corner; fails on negative setup slack |
| `make pnr` | the release layout checks, outside CI: each of the seven units synthesized alone at full size, placed and routed from one configuration and the block constraints, checked for setup and hold at the slow and fast corners, routing, design rules and constraint gaps, and proved equal to its RTL; then `make gates` (see `syn/README.rst`, 9 minutes for the layouts and 8 for `make gates` on eight cores) |
| `make gates` | the synthesized netlist of the test configuration in the simulator, from unknown values: the smoke test (`make gates-test`) and the reset check (`make gates-reset`), part of the release checks (see `tools/README.rst`) |
| `make elab` | elaboration check: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of four units at small sizes (`formal/`, listed in the test plan) |
| `make mutants` | the mutant table of `dv/mutants` |
| `make model` | the Murphi models of the L2P protocol (outside CI) |
| `make drive-model`, `make drive-model-test` | the drive model alone at the product's map ratios, or at the test geometry on the write target's workload (outside CI) |

The tools, their versions and which of them runs each step are in
`tools/README.rst`.

## Results

| Figure | Value | Make target | Requirement |
| --- | --- | --- | --- |
| worst setup slack at 360 MHz, slow corner, full size, netlist as written | +107.2 ps, no failing endpoint (synthesis aimed at 95% of the period, see `tools/README.rst`) | `make synth` | no negative slack |
| worst setup slack, synthesis layout estimate | +158 ps (same run) | `make synth` | no negative slack |
| cells and registers at full size | 577,529 cells, 133,574 registers, 279 memory macros | `make synth` | |
| layouts of the seven units at full size, unit by unit | all placed and routed with every net routed, no router violation and no constraint gap, and every routed netlist proved equal to its RTL | `make pnr` | release checks |
| worst setup slack of the unit layouts, slow corner | +43.9 ps (`cfl_map`), the other units +201.7 ps and more | `make pnr` | no negative slack |
| worst hold slack of the unit layouts, fast corner | +13.2 ps (`cfl_gc`) | `make pnr` | no negative slack |
| synthesized netlist of the test configuration, from unknown values | smoke test passes, every control output known from the first cycle after a one-edge reset | `make gates` | one top-level test, control outputs known |
| host-mapped read rate, 32 tags busy, every map segment cold, zero-latency flash | one read issued per 32.4 cycles, no fallback | `make test_hmap_targets` | one per 150 cycles |
| line and branch coverage of the Verilator runs | lines 99.1% (4,781 of 4,823), branches 98.1% (1,936 of 1,974); all 21 cover points hit | `make coverage` | 90% each, every cover point |
| 4,096-entry export with host-mapped reads at half rate | 149,684 cycles | `make test_hmap_targets` | at most 160,000 cycles |
| HMAC pipes alone, back to back | one MAC per 31.0 cycles over four pipes | `make test_sha_mac` | 32.5 cycles by the plan's budget |
| random-write throughput and write amplification | not measured: the test needs about 20 million cycles (four to eight hours) and has not been run to its end | `make test_write_target TEST_TIMEOUT=36000` | requirements, section Targets |
| drive model's prediction for the write target (test geometry, erase time scaled by pages per block, 16,000 units) | write amplification 8.79, host throughput 87.4% of program bandwidth divided by write amplification, die time 87.4% program, 3.1% read, 0.6% erase, 8.9% idle | `make drive-model-test DRIVE_MODEL_ARGS="--seed 3913744842"` | at least 95% |
| drive model at the product's ratios (8 dies, 4 planes, 16,384 segments of 32 entries, 4-unit map pages, 16 cached) | no steady state: write amplification 11.4 after 32,768 random writes, 32.7 after 65,536, then past 200, with the pool never below 10 and no host wait for a free superblock | `make drive-model DRIVE_MODEL_ARGS="--drive-writes 0.75 --window-writes 0.25"` | GC frees more than it writes |

## Documents

- `doc/interface.rst`: the specification of the ports, registers and unit
  interfaces.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/test_plan.rst`: the tests and what each covers.
- `doc/known_issues.rst`: missing features, failing tests and known weaknesses.
