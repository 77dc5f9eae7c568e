# Curitiba-FTL

Curitiba-FTL is a hardware flash translation layer for a DRAM-less UFS-class
storage controller. It sits between the transport layer and the NAND channel
sequencers, maps 4 KiB units over 8 NAND dies of 4 planes, and keeps 32 host
commands in flight. It never moves user data itself. Every transfer is a
flash descriptor that names external buffer slots, and only map pages and
P2L summaries pass through the block.

```
              host commands / responses                APB4
                        |                                |
                  +-----v------+                   +-----v-----+
                  |  cfl_cmd   |                   |  cfl_csr  |  config, status,
                  | tags, CAM, |                   | registers |  counters
                  | read issue |                   +-----------+
                  +--+------+--+
        unit requests|      |write-buffer entries, pads
                  +--v---+  +--v--------+  metadata out (map pages, summaries)
  metadata in --->|cfl_map|->| cfl_alloc |-------------------------------->
  (map pages)     | L2P  |  | streams,  |
                  | cache|<-| write buf,|
                  +--+---+  | pool      |
            map reads|      +----+------+
                  +--v-----------v--+     +--------+
                  |    cfl_fsch     |<----| cfl_gc |  victims, relocations,
                  +--+-----------^--+     +--------+  CAS, pacing, wear leveling
                     |           |
                     |           |
             flash descriptors  flash completions, idle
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
  segment directory, dirty writeback through the metadata out stream and the
  GC stream, fills from the metadata in stream, a CAS port and the read epoch.
- Host, GC and cold streams in multi-plane order with a 256-entry write
  buffer, P2L summaries, padding, a free pool with erase-ahead, valid and
  erase counts and the read-only rule.
- A flash scheduler with per-die class queues, aging, merged reads,
  multi-plane programs and erases, zero-fill reads, two-step program
  completions and the flash-idle rule after reset.
- A garbage collector with two tournament trees (valid count and erase
  count), greedy, wear-leveling and retirement victims, summary walks linked
  by segment, full-page GC reads, relocations committed by CAS against the
  old PPA, forced map writebacks, read-epoch drain before erase, and pacing
  by placement credit. It is wired into the top level and runs in the
  garbage-collection tests, several of which still fail (see below).
- Program failure recovery in the allocator: the failed superblock is
  closed and reported for retirement, and the units of failed and unissued
  die groups are placed again once its issued programs have finished.
- An APB4 register file with the configuration, status, key staging and
  48-bit counters of the specification, and a C header (`sw/cfl_regs.h`).

The host-held map with its SHA-256 pipes is not built yet.
`doc/known_issues.rst` lists everything that is missing, failing or known to
be wrong.

## Running

You need Verilator, slang, the simulator and the synthesis tool named in
`tools/README.rst`, Python 3.11 with cocotb 2.1, cocotbext-axi,
cocotbext-apb and cryptography, and rumur for the protocol models.
`bash .ci/run` installs the Python packages and rumur and runs the checks.

| Target | What it does |
| --- | --- |
| `make ci` | lint, tests, elaboration check and the mutants of the units whose tests pass (about forty minutes on eight cores) |
| `make lint` | Verilator `-Wall` and slang on every shipped configuration |
| `make test` | every cocotb test, on both simulators except the long garbage-collection tests, which run on the first simulator only (`SIMS` picks the simulators, see `tools/README.rst`) |
| `make synth` | synthesis at full size, timed at 360 MHz at the slow corner |
| `make elab` | elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table of `dv/mutants` |
| `make model` | the Murphi models of the L2P protocol (outside CI) |

The tools, their versions and which of them runs each step are in
`tools/README.rst`.

## Results

| Figure | Value | Make target | Requirement |
| --- | --- | --- | --- |
| data-path and map testbench tests | all pass | `make test` | all pass |
| worst setup slack at 360 MHz, slow corner, full size, netlist as written | -409 ps at 21 endpoints, all in the GC victim search | `make synth` | no negative slack |
| worst setup slack, synthesis layout estimate | +20 ps (same run) | `make synth` | no negative slack |
| cells and registers at full size | 458,650 cells, 105,279 registers, 203 memory macros | `make synth` | |
| host-mapped read rate, export time | not measured (no host-held map) | | requirements, section Targets |
| random-write throughput and write amplification | not met or not measured, see the known-issues list | `make test_write_target` | requirements, section Targets |

## Documents

- `doc/interface.rst`: the specification of the ports, registers and unit
  interfaces.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/test_plan.rst`: the tests and what each covers.
- `doc/known_issues.rst`: missing features, failing tests and known weaknesses.
