# Leominster-ROC

Leominster-ROC is the digital core of a 49,152-pixel readout chip for the outer barrel of a collider
tracker. The 192 by 256 pixels are grouped in 2x2 regions that share a six-entry hit buffer. Hits wait
in their region for a trigger latency of up to 500 bunch crossings. Triggered hits are drained column
by column into end-of-column FIFOs, and the event builder sends each event, in request order, on one
to four scrambled 64b/66b-style lanes. The design is Verilog-2005 and the testbench is SystemVerilog.

## Block diagram


```
         cmd_i, 4 bits per crossing                                lane_o, 4 x 32 bits per crossing
                |                                                               ^
                v                                                               |
 +------------+ +----------+ triggers, requests +-----------+ +----------+ +--------+ +-----------+
 | lroc_rst   | | lroc_cmd |------------------->| lroc_trig |-| lroc_evb |>| stripe |>| lroc_lane |x4
 | lroc_phase | +----------+                    +-----------+ +----------+ +--------+ +-----------+
 +------------+      | register access             |   tag bus,    ^ registered        ^ service
                     v                             |   drain, drop | heads             | blocks
                +----------+  pixel access         |               |             +----------+
                | lroc_cfg |--------------------+  |               |             | lroc_mon |
                +----------+                    |  |               |             | lroc_lumi|
                                                v  v               |             +----------+
  clk_per 400 MHz                      control word, one per crossing                 ^ loss and hit sums, stalls
 - - - - - - - - - - - - - - - - - - - - - - - - | - - - - - - - - | - - - - - - - - -|- - - - -
  clk_bx 40 MHz                                  v                 |                  |
             +--------------------------------------+       +-----------+             |
 disc_i ---->| lroc_ccol x32: column base,          |------>| lroc_eoc  |x32 ---------+
 inj_o  <----| drain tree, markers, count sums,     |       | hit FIFO, |
 trim_o <----| 384 x lroc_region (with lroc_rbuf)   |       | markers   |
             +--------------------------------------+       +-----------+
```


## Features

- 32 core columns of 4 by 96 regions, each region with its synchronizers, leading-edge grouping,
  4-bit ToT per pixel with an overflow code, pixel mask, injection enable and 5-bit trim.
- Region buffers of six entries with a 9-bit stamp counter, one expiry subtractor, tagging from a
  1- to 4-crossing tag bus, drain, drops and counted overflow.
- Command decoder with sync search over 16 bit offsets, lock hysteresis, parity and multi-frame
  register writes.
- Trigger table with 64 slots (Free, Pending, Tagged, Requested, Reading, Dropping), tag check and
  adoption, busy, automatic and request modes, timeout, clear, hit-cap drop and matrix-reset recovery.
- Event builder with column-order merge, row-delta addresses, ToT of fired pixels only, hit cap,
  back-to-back packing with a hold, and a trailer that repeats the header's identifiers.
- Two hit formats, chosen by a voted bit of `MODE` and flagged in every header: region records, and
  binary-tree records that carry one region row of a core column (2 by 8 pixels) per window offset.
- Four lanes with round-robin striping, idle and service blocks under a one-in-eight share, the
  x^58+x^39+1 scrambler and a 66:32 gearbox.
- Triplicated, scrubbed global registers, pixel configuration access with broadcast, counters,
  bunch counter, stamp reload and desync check, and an injection sequencer.
- Region hit counts for luminosity: every region hit, summed over the 32 columns in a pipeline of
  fixed depth, is counted in the bin of its own crossing's bunch count, over nibbles of 2^k orbits
  (k from 4 to 15). Two banks of 2,048 by 39 bits (RAM macros) count and read out in turn, and the
  histograms go out as luminosity blocks on lane 0's service share, with a voted enable, nibble
  extension when the readout is late, flags, status registers and a counter of extended nibbles.

The ports, registers, formats and timing are specified in `doc/interface.rst`, the units, their
pipelines and the verification method in `doc/design.rst`, and the plan review in
`doc/design_review.rst`. Software sees the registers through `sw/lroc_regs.h`. The tools and the
steps they run are listed in `tools/README.rst`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/`, `rtl/lib/` | RTL with the shared header `lroc_defs.vh`, file lists `lroc_chip.f` (32 columns) and `lroc_layout.f` (2 columns), lint waivers, library wrappers |
| `dv/tb/`, `dv/unit/` | top-level testbench (controller, sensor model, lane receiver, reference model, scoreboard, tests) and unit testbenches |
| `dv/checkers/` | bound assertion checkers with the cover points |
| `dv/mutants/`, `dv/coverage/` | planted faults with their runner and proofs, and the coverage reader with its exclusions |
| `formal/`, `model/` | SymbiYosys proofs and Murphi models |
| `syn/`, `pnr/` | timing constraints, and the layout's settings and checks for the OpenROAD flow scripts |
| `doc/`, `sw/`, `tools/` | documents, the register header, and the tool commands with their versions |

## Running

The test command is `bash .ci/run`, which installs what it needs, checks the tools and runs
`make ci` (lint, elab, formal, test, coverage and mutants, ending with the test summary).

| Target | What it runs |
|---|---|
| `make lint` | Verible format check, Verilator `-Wall` and slang on the 32-column and 2-column builds |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | every test of `dv/tests.list`, ending with `N passed, N failed` (`TEST_FILTER` selects by name) |
| `make formal` | the SymbiYosys proofs, one line per property |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, from the last `make test` |
| `make mutants` | the planted faults against their catching tests |
| `make model` | the Murphi models, outside CI |
| `make synth` | synthesis and timing of the full chip at the slow corner, outside CI |
| `make pnr`, `make pnr-equiv` | layout of the two-column build unit by unit at both corners, and equivalence of the routed netlists, outside CI |
| `make netlist-checks` | equivalence, top-level tests, start from unknown values and upsets on the synthesized two-column netlist, outside CI |

## Measured results

### Targets

The `target_*` runs of `make test` measure the targets on the 32-column matrix, with the sensor model
at the stated occupancy (design occupancy is 1e-4 hits per pixel per crossing in two-pixel clusters).
Each run fails when its target is missed and prints its figure on a `FIGURE` line. First-block
figures count crossings from the last bit of the trigger or read-request frame, and trailer figures
from the trigger crossing. Every figure below was measured by `make test` in the `bash .ci/run` of the
continuous integration section, in the run named in the last column. Release 1.1 took two crossings
more for the region-format first blocks (12, 11, 8 and 8), because its builder wrote every item
through a stage register, which made a first block that had reached its lane by phase 6 arrive in
phase 7, after the lane's pick, and an idle lane picks only every second or third crossing. A
region-format item now goes from that register straight to the packer while the item FIFO is empty.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| First block, lane idle, automatic mode, design occupancy | 16 crossings or fewer | 10 crossings at most (40 events) | `target_first_block_auto1` |
| First block, lane idle, automatic mode, three times design occupancy | 16 crossings or fewer | 10 | `target_first_block_auto3` |
| First block, lane idle, request mode, design occupancy | 16 crossings or fewer | 6 | `target_first_block_req1` |
| First block, lane idle, request mode, three times design occupancy | 16 crossings or fewer | 6 | `target_first_block_req3` |
| Trailer after its trigger, 2,000 triggers at 1 MHz Poisson, one-crossing windows, one lane | 80 crossings or fewer | 37 crossings at most | `target_trailer` |
| Hit loss at design occupancy (same run) | none | none, 7,436 hits read out and compared | `target_trailer` |
| Region-overflow counts at three times design occupancy, 500 triggers | equal to the model's | 2 on the chip, 2 in the model, equal in every column | `target_overflow` |
| Region-overflow counts at 16 times design occupancy, latency 500, 30 triggers at 1 MHz, two lanes | equal to the model's | 1,203 on the chip, 1,203 in the model, equal in every column, losses in 32 columns and 827 regions, 30 events with 1,763 hits compared | `stress_overflow` |
| Region-overflow counts on two core columns at 80 times design occupancy, latency 100, 50 triggers | equal to the model's | 561 on the chip, 561 in the model, equal in both columns, losses in 323 regions, 50 events with 894 hits compared | `stress_overflow_col2` |
| Busy at twice design occupancy, four-crossing windows, two lanes, 1,000 triggers at 1 MHz | no crossing with `busy_o` high | none | `target_busy` |
| Column stalls with 63 events queued at twice design occupancy, four-crossing windows, request mode | none (a counted backstop) | none, 1,793 hits in 63 events | `target_queue` |
| Mean one-crossing event at design occupancy | under 200 bits | 170.4 bits of records with sync headers, 188.9 bits sent with padding at the default hold, 14.8% of one lane at 1 MHz | `target_trailer` |
| Luminosity nibble, full 3,564-bunch orbit, k = 4, design occupancy, 1 MHz Poisson triggers, one-crossing windows, one lane | every bin equal to the model's, no nibble extended, no trailer later than 80 crossings | nibble 0 (16 orbits) equal in all 3,564 bins, 208,896 counts, not extended, read out in 29,404 crossings; trailers 37 crossings at most over 2,157 events | `target_lumi` |

The same targets in the tree format (`MODE` bit 1) are measured on seeds of their own. The directed
first-row run fills the first region row of core column 0 in all four regions at all four offsets of a
four-crossing window, 16 hit words that drain over 16 crossings.

| Quantity, tree format | Target | Measured | Test |
|---|---|---|---|
| First block, lane idle, automatic mode, design occupancy | 16 crossings or fewer | 11 crossings at most (40 events) | `target_tree_first_block_auto1` |
| First block, lane idle, automatic mode, three times design occupancy | 16 crossings or fewer | 11 | `target_tree_first_block_auto3` |
| First block, lane idle, request mode, design occupancy | 16 crossings or fewer | 8 | `target_tree_first_block_req1` |
| First block, lane idle, request mode, three times design occupancy | 16 crossings or fewer | 8 | `target_tree_first_block_req3` |
| First block with a 16-word first row, four-crossing windows | 16 crossings or fewer | 14 (20 events) | `target_tree_first_row` |
| Trailer after its trigger, 2,000 triggers at 1 MHz Poisson, one-crossing windows, one lane | 80 crossings or fewer | 41 crossings at most | `target_tree_trailer` |
| Hit loss at design occupancy (same run) | none | none, 7,352 hits read out and compared | `target_tree_trailer` |
| Mean one-crossing event at design occupancy | under 200 bits | 168.7 bits of records with sync headers, 186.6 bits sent with padding at the default hold, 14.6% of one lane at 1 MHz | `target_tree_trailer` |
The mean event size of each format, records with their sync headers, is given below for one-crossing
windows, each the mean over the events of its run.

| Occupancy | Region format | Tree format |
|---|---|---|
| Design | 170.4 bits, 2,000 events (`target_trailer`) | 168.7 bits, 2,000 events (`target_tree_trailer`) |
| Three times design | 343.1 bits, 500 events (`target_overflow`) | 333.1 bits, 40 events (`target_tree_first_block_auto3`) |

A stress run fails with fewer than 300 losses, 100 regions with losses or 20 columns with losses
(both columns on the two-column build), so a quiet run cannot pass.

### Synthesis

`make synth` synthesizes the region, the core column and the chip at the slow corner of ASAP7 (RVT,
SS) with `clk_per` at 400 MHz and `clk_bx` generated from it at 40 MHz. The two luminosity banks are
the platform's RAM macro `fakeram7_2048x39`, timed by the arcs of its own Liberty file. The figures
below come from `make synth` on commit `a2dc358`, whose RTL is that of this README's commit.

| Clock | Worst setup slack | Run | Path |
|---|---|---|---|
| `clk_per` (2,500 ps) | +115.6 ps | chip | trigger table event count base to the released event count, 43 levels |
| `clk_bx` (25,000 ps) | +206.1 ps | core column | control word port to the column base's hit counter |
| `clk_per`, out of a RAM macro | +2,139.9 ps | chip | bank read data to the readout FIFO |
| `clk_per`, into a RAM macro | +1,703.0 ps | chip | sweep state to the address pins |

The cell area per unit is given below. The two macros are 6,707.7 um2 of `lroc_lumi`. The netlist
check of `make synth` finds 534 copy flops for the 178 bits of the 19 voted registers.

| Unit | Instances | Area each (um2) | Total (um2) |
|---|---|---|---|
| `lroc_region` | 12,288 | 179.9 | 2,210,464 |
| `lroc_ccol` without regions | 32 | 2,126.1 | 68,036 |
| `lroc_eoc` | 32 | 3,298.4 | 105,548 |
| `lroc_lumi` with its two RAM macros | 1 | 6,990.0 | 6,990 |
| `lroc_trig` | 1 | 4,003.4 | 4,003 |
| `lroc_evb` with `lroc_evb_tree` | 1 | 1,496.5 | 1,497 |
| `lroc_lane` | 4 | 329.0 | 1,316 |
| `lroc_mon` | 1 | 863.7 | 864 |
| `lroc_cfg` | 1 | 407.2 | 407 |
| `lroc_lumi_sum` | 1 | 297.0 | 297 |
| `lroc_cmd` | 1 | 93.4 | 93 |
| `lroc_stripe`, `lroc_phase`, `lroc_rst`, top-level cells | 1 each | | 32 |
| Whole chip | | | 2,399,547 |

### Protocol models and proofs

| Check | Result | Target |
|---|---|---|
| `slot_messages` model | no error, 4,682,468 states in 128 s | `make model` |
| `drain_pipeline` model | no error, 1,436,740 states in 245 s | `make model` |
| Region buffer, full size: entry never Free and Tagged, tag only inside its window, each hit drained once, dropped or counted | proved (k-induction) | `make formal` |
| Trigger table, 4 slots and 2 columns: slot steps, Free left only by a trigger, events offered in request order | proved (k-induction with seven invariants) | `make formal` |
| Trigger table, 4 slots: busy follows its two conditions | proved (PDR) | `make formal` |
| Trigger table, 2 slots and 1 column: a Requested slot is read within 8 crossings and a Reading slot freed within 6 | proved (PDR with five invariants) | `make formal` |
| End-of-column FIFO, 4 hit words and 2 markers: words leave in order and once, markers behind their hits | proved (k-induction) | `make formal` |
| Tree unit, full size up to the encoder's input: every hit word of an event leaves in one record, once, and no record holds a region twice | proved (k-induction, depth 4) | `make formal` |
| Luminosity unit, 4 words a bank: sweep, accumulation and readout never share a bank, each count is added to exactly one bin, every word read out is cleared | proved (k-induction, depth 10) | `make formal` |
| Luminosity unit, 4 words a bank: a header is followed by the data blocks of words 0 to (B - 1) / 2 in order | proved (k-induction, depth 8) | `make formal` |
| Luminosity unit, 4 words a bank: each data block carries the counts added to its bin since the bank was cleared, bins at or above B are zero | proved (k-induction, depth 8) | `make formal` |

The model figures are those of their last run, on release 1.1. The sizes, engines and assumptions of
each proof are in `doc/design.rst` section 5, and each property is also a concurrent assertion of its
bound checker.

### Layout

`make pnr` lays out the two-column build in three blocks from one config (`pnr/config.mk`) and one
SDC (`pnr/lroc_layout.sdc`): the region, the core column (its base logic around 384 copies of the
routed region as a hard macro), and the periphery (the two-column top with both core columns cut out
at their pins, and the two RAM macros). The router times both corners after routing, WC (SS, 0.63
V, 100 C) and BC (FF, 0.77 V, 25 C). Slacks are in ps. The method is in `doc/design.rst` section 7.

| Block | Commit | Cells | Die (um) | Routed nets | Router violations | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---|---|---|---|---|---|---|---|
| Region | `8c65077` | 1,363 | 23.0 x 23.0 | 1,604 of 1,604 | 0 | +1,411.8 | +1,458.1 | +58.1 | +27.2 |
| Core column | `fbfef30` | 15,928 and 384 regions | 470.0 x 702.0 | 169,078 of 169,078 | 0 | +88.0 | +299.6 | +17.6 | +26.1 |
| Periphery | `a2dc358` | 95,266 and 2 RAM macros | 230.3 x 230.3 | 100,683 of 100,683 | 0 | +21.7 | +252.1 | +56.7 | +19.7 |

The region's RTL is the same in all three commits, and the periphery's RTL of `a2dc358` is that of
this README's commit. On commit `8843aea` the periphery missed WC setup by 15.4 ps on the path from
a column loss sum port to its loss counter, because hold repair put about 300 ps of buffers on the
port ahead of the counter's 12-bit add. The loss counters now take the high part's increment and the
saturation test from the register, so that only the low add and a select follow the port, with the
same cycle behaviour (`doc/design.rst` section 7.4). The worst WC path is still a loss sum port.
`make pnr-equiv` proved all three routed blocks equal to their RTL, with the core columns and the
RAM macros compared at their pins: the region (1,517 cells, 3 s), the core column of `fbfef30`
(140,610 cells, 397 s) and the periphery of `a2dc358` (100,238 cells, 78 s), in one run on commit
`e6a1d82` on a machine shared with other runs.

### Netlist checks

`make netlist-checks` synthesizes the two-column build as `make synth` does the chip and runs the
checks below. All nine passed on commit `a2dc358`, whose RTL is that of this README's commit, with
the checks of commit `bcad9f0`, in 9.5 minutes (1,179,307 cells, +202.7 ps of `clk_per` slack in the
chip run). The unit proofs passed on the same commit.

| Check | Result | Target |
|---|---|---|
| Equivalence with the RTL: the region, the column run's core column, and the chip run against the RTL with that core column, with regions and RAM macros compared at their pins | equivalent, 3 of 3 proofs | `make netlist-equiv` |
| `top2_readout_windows` on the netlist with the PDK's cell models | passed, 24 events in 1,025 crossings | `make netlist-test` |
| `top2_tree_offsets` on the netlist, tree format | passed, 22 events with 236 hits in 1,569 crossings | `make netlist-tree` |
| `top2_sim_lumi_nibbles_occ3` on the netlist, luminosity counting on, 64-crossing orbits | passed, 3 nibbles with 192 bins and 2,677 counted hits equal to the model's | `make netlist-lumi` |
| Start from unknown values | passed, `busy_o`, `lane_o`, `trim_o` and `inj_o` known from the first crossing after reset | `make netlist-xstart` |
| One copy of each of the 19 voted registers upset in mid-traffic (`LUMI_CTRL` in a counted nibble), then two copies of one | corrected and counted as the model predicts | `make netlist-upset` |
| `top2_err_desync` on the netlist, the stamp of one region moved through its flops | passed, hits dropped at the resync counted as the model predicts | `make netlist-desync` |
| `top2_err_desync_resync` on the netlist, the upset read after a whole sweep of the stamp check | passed, desync status and count as the model predicts | `make netlist-resync` |
| Equivalence unit by unit | 16 of 16 proofs | `make netlist-equiv-units` |

### Coverage and planted faults

`make coverage` reads the line, branch and cover-point data that the Verilator runs of `make test`
write, from every model but the full-matrix one. `make mutants` runs each planted fault of
`dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy of `rtl/`, never to the product)
against its catching test. The figures come from the `bash .ci/run` below.

| Quantity | Figure | Target |
|---|---|---|
| Lines of `rtl/` | 2,081 of 2,081 (100.0%) | `make coverage` |
| Branches of `rtl/` | 870 of 871 (99.9%), one range excluded | `make coverage` |
| Cover points of the checkers | 96 of 96 hit, 198 instrumented runs | `make coverage` |
| Planted faults | 57 rows: 51 killed, 4 proved equivalent by eqy, 2 waived (m52, whose line was removed, and m55, which does not build) | `make mutants` |

### Continuous integration

The figures below come from one `bash .ci/run` of this README's test list from a clean clone with
an empty HOME, on the 8-core machine with nothing else running, on commit `13e0088`, whose RTL and
tests are those of this README's commit.

| Stage | Wall time | Target |
|---|---|---|
| Lint | 32 s | `make lint` |
| Elaboration check | 8 s | `make elab` |
| Proofs, 15 of 15 passed | 67 s | `make formal` |
| Tests, 283 passed and 0 failed | 967 s | `make test` |
| Coverage | 3 s | `make coverage` |
| Planted faults, 57 rows | 172 s | `make mutants` |
| Whole run | 1,249 s (20.8 minutes) | `bash .ci/run` |

The same run held to two cores of the machine (`taskset`, so that `nproc` gives 2), on commit
`133052c`, whose tests differ from this README's commit only in the `LUMI_CTRL` upset of
`top2_err_scrub`, took 3,105 s (51.8 minutes): lint 42 s, elaboration check 10 s, proofs 111 s,
tests 2,485 s, coverage 3 s and planted faults 454 s. The other six cores ran the netlist checks
for most of that time.

The CPU time of the run on eight cores, by group, is listed below. Verilator's files of each build
are compiled in a fixed 32 groups, whatever the number of slots, and each compiled file and each
build step is held to a CPU-time limit (`dv/run_tests.sh`, `doc/design.rst` section 9). The core
column models are built with Verilator's gate, DFG and table optimizations off, so that the regions
share one copy of their code.

| Group | Runs | CPU time (s) |
|---|---|---|
| Full-matrix tests, target and stress runs in Verilator | 38 | 2,211 |
| Two-column tests in Verilator with coverage | 77 | 977 |
| Unit tests in Verilator with coverage | 121 | 461 |
| Two-column tests in the simulator | 13 | 432 |
| Unit tests in the simulator | 34 | 57 |
| Verilator builds (longest: full matrix 461 s, core column bench 409 s, two columns 327 s) | 13 | 1,950 |
| Lint, elaboration check, proofs, coverage and planted faults | | 1,121 |
| Whole `bash .ci/run`, user and system time of all its processes | | 7,209 |

Machines of this kind differ in speed. Release 1.1's reference runs, `ccol_random_1`,
`target_busy` and `target_trailer`, took 272 s, 748 s and 1,456 s of CPU on a 2.0 GHz Xeon machine of
this kind, and 174 s, 406 s and 747 s here. They ran side by side from the models that `make test`
built at commit `67a3ebe`, whose RTL and tests are those of release 1.1, with nothing else on the
machine but a `make mutants` during the first three minutes of the last two. That machine is
therefore 1.57, 1.84 and 1.95 times slower, 1.78 times in the geometric mean. Scaled by 1.78, the
whole `bash .ci/run` above takes about 12,800 s of CPU there (14,100 s by the largest ratio), against
the budget of 9,600 s (see the known issues), and the two-core run about 92 minutes. The same
`target_trailer` took 417 s of CPU in the run above, 56% of release 1.1's 747 s. It was not timed
alone on the idle machine.

## Releases

Each release is named by its version and by the subject of the commit it was cut on, a commit whose
own `bash .ci/run` passed. No release is marked in the repository by any other means.

| Version | Commit subject | Adds |
|---|---|---|
| 0.1 | State the CI run time in the README | the full-size top level end to end with no stand-ins: one lane, one-crossing windows and directed hits at known crossings and latencies |
| 0.2 | State the measured CI time in the README | trigger windows, read requests, 64 tags in flight, busy, and the latency and occupancy targets on the full matrix under random traffic |
| 0.3 | State the measured CI figures and the releases in the README | desync detection and resync, tag and bunch checks, scrubbing, clear under traffic and error flags, with the formal proofs closed and all 30 planted faults in CI |
| 1.0 | Record release 1.0 and the sign-off figures in the README | four lanes, injection, monitoring and readback, coverage in CI, full-chip timing met, every block laid out and routed with its routed netlist proved equal to its RTL, and the netlist checks |
| 1.1 | Record release 1.1 and its sign-off figures in the README | the binary-tree hit format beside the region format, with its format bit, tree unit, model, tests, targets, proof, cover points and planted faults |
| 1.2 | Record release 1.2 and its sign-off figures in the README | region hit counts for luminosity: per-bunch histograms in nibbles of 2^k orbits from two RAM-macro banks, sent as luminosity blocks on lane 0, with their registers, model, unit and top-level tests, full-matrix target, proofs, cover points and planted faults, and the layout of the periphery with its two macros |

Release 0.3 was cut with two checks outside CI unmet (the routed core column's proof and 11.0 ps of
full-chip `clk_per` slack). Releases 1.0, 1.1 and 1.2 passed every check of CI and of
`make synth`, `make pnr`, `make pnr-equiv` and `make netlist-checks` on their RTL.

## Known issues

Every feature not yet complete, test not yet passing and check not yet met is listed here.

- The platform's RAM macro has one Liberty file, characterized at 0.7 V and 25 C, which the layout uses
  at WC and BC alike, and no GDS, so the macros are empty in the periphery's GDS.
- `bash .ci/run` misses its CPU budget after two attempts. It takes 7,209 s of CPU here, about 12,800 s
  on the slow machine of this kind, against 9,600 s. The largest costs are the 38 full-matrix runs
  (2,211 s, `target_lumi` 469 s and `target_trailer` 417 s the longest), the Verilator builds
  (1,950 s) and the 77 two-column runs (977 s). On two cores the run took 51.8 minutes here, about 92
  minutes scaled to the slow machine, inside CI's 120-minute limit but over the 90-minute aim there.
  The full-matrix model's compile, 461 s of CPU here, would take about 820 s there, within half of its
  1,800 s limit.
- The periphery layout meets WC setup by 21.7 ps, on a loss sum port whose path carries 13 hold
  buffers (385 ps) ahead of the low add, and BC hold by 19.7 ps, just under the router's 20 ps repair
  margin. A faster low add was not tried.
- Two planted faults are waived, because neither can be run: m52, whose line (the reset of the
  column hit sum) was removed after it was drawn, and m55, which moves an index past its vector and
  does not build. Neither is killed or proved equivalent.
- The top-level model does not follow a two-copy upset of `LUMI_CTRL` into its luminosity part, so
  `make netlist-upset` and `top2_err_scrub` upset one copy of it only.
- The top-level model accepts a desync count of 0 or 1 for an upset stamp that a BCR reloads while
  the stamp checks are on, before one sweep and 8 crossings (a margin of the model's own, because the
  interface gives none). It does not apply the stamp reload after a matrix reset to upset regions, and
  it counts one desync for each upset, also for a second upset of a region already out of step.
  `top2_err_desync_reload` checks the reload with the checks off, where the count is exactly 0.
- `top2_lumi_losses` holds the background hits off for about 37% of its run, around each burst that
  overflows regions, where the model could not decide, and reloads the stamps once, at crossing 4,901
  whatever the seed. It and `top2_lumi_reset_periphery` have no simulator copy.
- The full chip is not laid out. The wire to the farthest core columns (6.4 mm at an assumed 50 um
  pixel pitch) is covered by two- and three-period windows and multicycle exceptions, which rest on an
  engineering estimate of the buffered wire delay (`doc/design.rst` section 7.3). The loss and stall
  counts keep only 100 ps of margin by that estimate. The injection strobe has no balanced
  distribution across the chip yet.
- The core column's layout meets timing only because its `clk_per` ports count from the clock at a
  register of the column base. The column's clock tree takes 610 to 1,139 ps at WC, so the chip's
  clock distribution must bring `clk_bx` to the column early by about that much, and no chip-level
  tree does so yet (`doc/design.rst` sections 7.2 and 7.4). The synthesis tool's estimate of the layout
  calls the core column run 53 ps short at its ports, where the routed column meets WC.
- The netlist simulations have no delays, and the full 32-column netlist is not simulated. The
  equivalence proofs of the two-clock units run with the checker's control rule off, so glitches and
  clock crossings are not checked by them.
- In `top2_err_desync` the desync status and count are read before the model's window for the stamp
  check has closed, so that test requires only the losses at the resync, and `top2_err_desync_resync`
  requires the mismatch to be found.
- The formal proofs run at reduced sizes (4 slots for the slot steps and busy, 2 slots and one column
  for the read bound, 4 words for the end-of-column FIFO and the luminosity banks). The read bound
  assumes no reset after the first crossing, `TIMEOUT` 0, and a builder that takes and ends events
  within a few cycles. The luminosity proofs assume counts at least four cycles apart and track one
  bin at a time. The equivalence proof of m05 assumes that resets change only at a crossing edge.
- The region-buffer checker is not bound in the full-matrix Verilator model, where it made a target
  run take over fourteen times its CPU time. It is bound in the two-column simulator runs and the
  region and core column unit tests.
- The marker-error flag has no cause that the ports can produce, so no top-level test raises it (the
  builder's unit tests do). `CNT_BUSY` and `CNT_STALL` are compared with the model only where the
  model predicts them.
- A matrix reset that reaches the builder after an event's trailer has been handed to the lanes
  leaves that trailer's flag clear (interface section 6.4). The top-level model accepts either flag for
  an event read during a reset, so only the builder's unit tests check this boundary.
- The simulator marks its random start state as a trial feature in the version used (`tools/README.rst`).
- The `consecutive` test measures up to 24 crossings to the first block of events whose lane was
  still busy with the previous events. The 16-crossing target applies to an idle lane and is met there.
- When the builder starts an event cannot be seen at the ports, so the top-level scoreboard accepts
  either hit format for events in flight around a `MODE` write. The builder's unit tests check the
  exact event at which the format changes.
- Two entries of one region with one tag and window offset are built at the top level only by an
  upset of the region's stamp counter (`top2_tree_stamp`). The tree unit's own tests drive repeated
  regions directly. The tree unit's bench does not check the trailer's matrix-reset flag, and requires
  a row to end on an empty column within 16 cycles, a bound of its own.
- The top-level luminosity model accepts `LUMI_STATUS`, `LUMI_NIBBLE` and `CNT_LUMI_EXT` reads within
  a window of two crossings, and the readout bit within 19 crossings before the last block is seen,
  because the interface gives no exact crossing for them. The service order among register,
  monitoring and luminosity blocks is checked in the monitoring unit's tests, and at the top level
  only through the one-in-eight share and the register-read latency. `target_lumi` completes one nibble,
  which has no readout before it, so its "no nibble extended" holds for that nibble alone.
- The luminosity unit's bench changes `k` or disables counting only away from orbit starts, and
  `status` and `nibble` are compared with a tolerance of two crossings. A disable shorter than one
  crossing is ignored by the unit, which register writes cannot produce.
