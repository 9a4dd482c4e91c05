# Melodica-ROC

Melodica-ROC is the digital periphery of a hybrid pixel-strip readout chip.
It serves 16,384 pixels in 64 double columns and 256 strips in 8 strip
groups. Every hit waits in its source's buffer until an external validation
claims it, and only claimed hits leave the chip. The validation table
broadcasts each validation to all 72 sources at once, the event builder
collects the copies in validation order, and the framer sends them as
scrambled 64b/66b blocks on one to four lanes. Configuration changes at epoch
boundaries while data flows, and every hit is judged by the configuration of
the epoch in which it was stamped.

The RTL is SystemVerilog for ASAP7 at 333 MHz, one clock, which is also the
3 ns timestamp tick.

```
 cmd_serial -> [command decoder] -> [timebase] -> time_bus (epoch index, timestamp)
                     |                   |
                     v                   v
               [configuration] <-> [reconfiguration]
                     |                   |
 strip_prompt -------+------> [validation table] == broadcast, horizon ==> 72 sources
                                    ^                                     |
 col_hit   -> [DC buffer x64] ------+-- nonempty, credits ----------------+
 strip_hit -> [strip group x8] -----+                                     |
                     |  readout queues                                    |
                     v                                                    |
               [event builder] -> [output framer] -> lane_block[0..3]
                     ^                  ^
               [monitor] ---- service frames
```

## Features

- Validated, triggerless and self-validation modes, chosen per epoch at run
  time.
- Double-column buffers of 32 entries and strip groups of 64 clusters with
  eight open clusters each, matched in parallel against every broadcast, with
  inclusive window edges and modular time.
- Sixteen validations in flight, strict slot-order broadcast with per-source
  credits, and busy, lost and no-epoch run records so that no validation
  number disappears.
- Overflow accounting through drop records (two per epoch index and source),
  loss words and trailer flags, and a 255-hit cap per event.
- Epoch switches at a commanded timestamp, timestamp resets, shadow and
  active banks held three times with voting and scrub, and per-pixel and
  per-strip masks.
- 64b/66b blocks with a self-synchronizing scrambler per lane, striping over
  one to four lanes, alignment blocks and lane-count changes at the first
  event of an epoch.
- A monitor with 24-bit per-source and global counters and periodic service
  frames.

The interface, register map and every record are specified in
`doc/interface.rst`. `doc/microarchitecture.rst` describes how the units talk
to each other, and `doc/design_review.rst` lists the faults found in the plan
and what covers each one. The register header for software is
`include/mel_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `mel.f` as the file list of both builds |
| `dv/` | Testbench, C reference model and checker, stimulus generators, directed cases, unit testbench, mutants |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration check, synthesis and place-and-route configuration |
| `doc/` | Specification and design documents |
| `include/` | Register header |

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the full build and on the
8 double-column, 2 strip-group build), `elab` (Yosys with read_slang on both
builds, failing on any latch, combinational loop, undriven or multiply
driven net), `unit-test` (the match-core testbench), `test` (the top-level
tests at full size), `coverage`, `formal` and `mutants`, and ends with a
line that counts passed and failed tests. `JOBS` sets how many builds and
simulations run at once (CI uses every core). The test plan is in
`doc/test_plan.rst`.

The EDA tools (Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
the OpenROAD flow) are expected on the PATH, as on the rtl-flow machine.

## Measured results

Figures measured by the make targets named in each row, on fixed seeds.
Cycle counts are 3 ns clock cycles.

| What | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Lint, Verilator -Wall and slang, full and 8 + 2 builds | clean | clean | `make lint` |
| Yosys elaboration, full and 8 + 2 builds | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Match-core unit tests | all pass | 21 of 21 | `make unit-test` |
| Top-level tests against the reference model | all pass | 40 of 40 | `make test` |
| Loss at the stated load in validated mode | below 0.2% | 0 of 9,829 in-window hits (0%) | `make test` (`fullload_2`, 1,000,000 cycles) |
| Latency, validation to last trailer bit, two lanes, 99th percentile | below 2 us (667 cycles) | 534 cycles (1.60 us), maximum 598 | `make test` (`fullload_2`) |
| Reconfiguration, 200 switches and 5 timestamp resets under the stated load | no wrong-epoch hit, no lost validation, loss at the steady level | 0 wrong-epoch hits, 0 lost validations, 0 of 16,674 hits lost | `make test` (`reconfig_1`) |
| RTL line and branch coverage at 8 + 2 | 90% | 96.5% of lines, 95.4% of branches | `make coverage` |
| SymbiYosys proofs (match core, validation table, epoch handover) | all pass | all pass, depths in `formal/README.rst` | `make formal` |
| Mutants | every one killed or listed | 22 of 30 killed; 2 waived as equivalent and 6 listed without a test | `make mutants` |
| Cells at 8 + 2 after synthesis (ASAP7, WC) | 75,000 to 100,000 | 339,938 cells, 49,895 flops | `make synth` |
| Configuration copies in the netlist | three per bit | 576 flops for 192 bits | `make synth` |
| Gate-level reset from X, 8 + 2 netlist in Icarus | every control output known | known | `make gls` |
| Layout of `mel_reconfig` at 3.0 ns, WC and BC | routed, no DRC, no negative slack | 1,188 cells, setup +1,226 ps, hold +3.5 ps, 0 DRC | `make pnr-unit UNIT=mel_reconfig` |

`make ci` runs lint, elab, unit-test, test, coverage, formal and mutants in
that order and closes with the summed test count. `make synth`, `make gls`
and `make pnr` run outside CI.

## Known issues

Each line is a missed target, a check that is not met or not built, or a
weakness found by a test, a proof or by reading the design.

- The 8 + 2 build synthesizes to 339,938 cells and 49,895 flops (`make
  synth`), about 3.4 times the budget of 75,000 to 100,000 cells. The match
  core is most of it (18,700 cells at 32 entries), because every stored bit
  needs a hold multiplexer on ASAP7 and the parallel compare, queued match
  vectors and copier pipeline add about 1.8 times the planned storage. The
  strip group (45,901 cells after the flow's synthesis) is over the 40,000
  cells that one unit layout may have.
- `make pnr` has finished only `mel_reconfig`, which meets every check. The
  layout of `mel_validation_table` was stopped in detailed routing after
  1 h 20 min (setup +829 ps and hold +9.9 ps estimated after the clock
  tree), and the other units have not been run. Timing closure at 333 MHz is
  therefore shown for one unit only. Two attempts were made (the first
  stopped at the clock tree on an SDC fault that is fixed).
- The top-level testbench has not been run on the synthesized netlist,
  because Verilator did not finish elaborating the 340,000-cell netlist in
  ten minutes. Only the reset check from X runs on it (`make gls`), and the
  netlist test that flips one configuration copy is not written.
- Mutants that survive the mutant suite are listed with their reasons in
  `dv/mutants/survivors.txt` (22 of 30 killed by `make mutants`). Two are
  waived as equivalent, and six need tests that are not written yet: runs of
  two kinds on one slot, a service frame held past SVC_MAX_DEFER, and the
  truncated-hit counters.
- No test puts runs of two validation kinds on one slot, and the reference
  model would order such runs by arrival, where the specification orders
  them by kind.
- No directed case puts a timestamp reset right where validations wait in
  the table and one in the decoder (design review R6). Timestamp resets under
  load are exercised only by random traffic (`reconfig_1`).
- The command line keeps lock through a slip of one to three bits if only
  SYNC or IDLE frames follow, because those frames read late still have a
  good CRC. The specification tells the host to send five 0xFFFF frames to
  force a new hunt.
- A run of exactly 64 lost VALIDATE tags cannot be seen, because tags are
  six bits.
- Writing COMP_GAMMA or COMP_FOCAL while validations are pending can let the
  horizon pass windows that a VALIDATE in flight still opens. No test or
  proof covers such a write.
- MON_DATA_LO and MON_DATA_HI are separate reads of a counter that keeps
  counting. The specification gives a read order that detects a carry.
- The builder pops a source at most every other cycle, so hit words leave at
  one every two cycles. That is above the four-lane rate of one word every
  three cycles.
- The horizon of a self-validation epoch takes the delay as zero, so hits are
  kept as long as in validated mode.
- Expiries caused by a release reach the monitor over up to 32 or 64 cycles.
- The reference model counts fewer expired hits per source than the block
  reports (32 against 124 in one `monitor_service` run at 8 + 2), so the
  tests do not compare the expired counters.
- `make test` may not relink the simulation when only the model library has
  changed. A clean build (as in CI) is not affected.
