# Leominster-ROC

Leominster-ROC is the digital core of a 49,152-pixel readout chip for the outer barrel of a collider
tracker. The 192 by 256 pixels are grouped in 2x2 regions that share a six-entry hit buffer. Hits wait
in their region for a trigger latency of up to 500 bunch crossings. Triggered hits are drained column
by column into end-of-column FIFOs, and the event builder sends each event, in request order, on one
to four scrambled 64b/66b-style lanes. The chip also counts region hits per bunch crossing for the
luminosity measurement, and several chips can share one command line, each addressed by the chip ID
of its strap pins. Two chips of a module can share one output link: a chip with forwarding on takes
the lane of its neighbor on a merging input and sends the neighbor's blocks on its own lane 0. The
design is Verilog-2005 and the testbench is SystemVerilog.

## Block diagram

```
   cmd_i, 4 bits per crossing, chip_id_i, tagged_i                 lane_o, 4 x 32 bits per crossing
                |                                                               ^
                v                                                               |
 +------------+ +----------+ triggers, requests +-----------+ +----------+ +--------+ +-----------+
 | lroc_rst   | | lroc_cmd |------------------->| lroc_trig |-| lroc_evb |>| stripe |>| lroc_lane |x4
 | lroc_phase | +----------+                    +-----------+ +----------+ +--------+ +-----------+
 +------------+      | register access             |   tag bus,    ^ registered      ^  ^ service
                     v                             |   drain, drop | heads  forwarded |  | blocks
                +----------+  pixel access         |               |  +------------+  |  +----------+
                | lroc_cfg |--------------------+  |    merge_i ---|->| lroc_merge |--+  | lroc_mon |
                +----------+                    |  |               |  +------------+     | lroc_lumi|
                                                v  v               |                     +----------+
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

The main features are listed below.

- 32 core columns of 4 by 96 regions, each region with synchronizers, leading-edge grouping, 4-bit ToT per pixel with an overflow code, pixel mask, injection enable and 5-bit trim.
- Region buffers of six entries with a 9-bit stamp counter, one expiry subtractor, tagging from a 1- to 4-crossing tag bus, drain, drops and counted overflow.
- Command decoder with sync search over 16 bit offsets, lock hysteresis, parity and multi-frame register writes and reads.
- Chip-ID addressing on a shared command line: a 4-bit ID from strap pins, taken at the end of a periphery reset into a voted register, addresses read requests, clears and register accesses to one chip (IDs 0 to 14) or to every chip (15). Triggers, BCR, ECR and injection stay broadcast, the registers that decide automatic injection triggers are written only by ID 15, register blocks carry the chip ID, and the first trigger after a periphery reset brings the chip's tag counter back in step with the line.
- Trigger table with 64 slots (Free, Pending, Tagged, Requested, Reading, Dropping), tag check and adoption, busy, automatic and request modes, timeout, clear, hit-cap drop and matrix-reset recovery.
- A merging input for a neighbor chip's lane: 32-to-66 gearbox with bit slip, 64b/66b-style block lock, descrambler, forwarding only of blocks with 64 valid headers in a row, a 40-block queue sized from its exact no-loss bound, one break block per gap with its causes and dropped count, and counters. Forwarded blocks go on lane 0 after the chip's own service blocks and before its data blocks. A strap selects tagged blocks, which carry the chip ID and an event-start bit, and every control block carries the chip ID.
- Event builder with column-order merge, row-delta addresses, ToT of fired pixels only, hit cap, back-to-back packing with a hold, and a trailer that repeats the header's identifiers.
- Two hit formats, chosen by a voted bit of `MODE` and flagged in every header: region records, and binary-tree records that carry one region row of a core column (2 by 8 pixels) per window offset.
- Four lanes with round-robin striping, idle and service blocks under a one-in-eight share, the x^58+x^39+1 scrambler and a 66:32 gearbox.
- Triplicated, scrubbed global registers, pixel configuration access with broadcast, counters, bunch counter, stamp reload and desync check, and an injection sequencer.
- Luminosity counts: every region hit is counted in the bin of its crossing's bunch count over nibbles of 2^k orbits (k from 4 to 15), in two RAM-macro banks of 2,048 by 39 bits that count and read out in turn. The histograms go out as luminosity blocks on lane 0's service share, with nibble extension, flags, status registers and a counter of extended nibbles.

The ports, registers, formats and timing are given in the interface specification, and the units,
their pipelines and the verification method in the design document, both in `doc/`. Software
sees the registers through `sw/lroc_regs.h`, and `tools/` lists the tools and the steps they run.

## Running

CI runs `bash .ci/run`, which installs what it needs, checks the tools and runs `make ci` (lint, elab,
formal, test, coverage and mutants, ending with the test summary). The make targets are listed below.

| Target | What it runs |
|---|---|
| `make lint` | Verible format check, Verilator `-Wall` and slang on the 32-column and 2-column builds, and the core column inputs that the full-matrix model evaluates between clock edges, derived with Yosys and compared with `dv/tb/tb_chip.lroc_ccol.edges` |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | every test of `dv/tests.list`, ending with `N passed, N failed` (`TEST_FILTER` selects by name) |
| `make formal` | the SymbiYosys proofs, one line per property |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, from the last `make test` |
| `make mutants` | the planted faults against their catching tests |
| `make model` | the Murphi models, outside CI |
| `make synth` | synthesis and timing of the full chip at the slow corner, outside CI |
| `make pnr`, `make pnr-equiv` | layout of the two-column build unit by unit at both corners, and equivalence of the routed netlists, outside CI |
| `make netlist-checks` | equivalence, top-level tests (forwarding on a tagged chip among them), start from unknown values and upsets on the synthesized two-column netlist, outside CI |

## Measured results

### Targets

The `target_*` runs of `make test` measure the targets on the 32-column matrix, with the sensor model
at the stated occupancy (design occupancy is 1e-4 hits per pixel per crossing in two-pixel clusters).
Each run fails when its target is missed and prints its figure on a `FIGURE` line. First-block
figures count crossings from the last bit of the trigger or read-request frame, and trailer figures
from the trigger crossing. The figures come from the CI run given below.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| First block, lane idle, automatic mode, design occupancy | 16 crossings or fewer | 10 crossings at most (40 events) | `target_first_block_auto1` |
| First block, lane idle, automatic mode, three times design occupancy | 16 crossings or fewer | 10 | `target_first_block_auto3` |
| First block, lane idle, request mode, design occupancy | 16 crossings or fewer | 7 | `target_first_block_req1` |
| First block, lane idle, request mode, three times design occupancy | 16 crossings or fewer | 7 | `target_first_block_req3` |
| Trailer after its trigger, 2,000 triggers or more at 1 MHz Poisson, one-crossing windows, one lane, luminosity counting on | 80 crossings or fewer | 39 crossings at most over 2,864 triggers | `target_trailer` |
| Hit loss at design occupancy (same run) | none | none, 10,641 hits read out and compared | `target_trailer` |
| Region-overflow counts at three times design occupancy, 500 triggers | equal to the model's | 2 on the chip, 2 in the model, equal in every column | `target_overflow` |
| Region-overflow counts at 16 times design occupancy, latency 500, 30 triggers at 1 MHz, two lanes | equal to the model's | 1,203 on the chip, 1,203 in the model, equal in every column, losses in 32 columns and 827 regions, 30 events with 1,763 hits compared | `stress_overflow` |
| Region-overflow counts on two core columns at 80 times design occupancy, latency 100, 50 triggers | equal to the model's | 561 on the chip, 561 in the model, equal in both columns, losses in 323 regions, 50 events with 894 hits compared | `stress_overflow_col2` |
| Busy at twice design occupancy, four-crossing windows, two lanes, 1,000 triggers at 1 MHz | no crossing with `busy_o` high | none | `target_busy` |
| Column stalls with 63 events queued at twice design occupancy, four-crossing windows, request mode | none (a counted backstop) | none, 1,793 hits in 63 events | `target_queue` |
| Mean one-crossing event at design occupancy (same run) | under 200 bits | 170.3 bits of records with sync headers, 188.5 bits sent with padding at the default hold, 14.7% of one lane at 1 MHz | `target_trailer` |
| Luminosity in the same run, full 3,564-bunch orbit, k = 4 | every bin equal to the model's, no nibble extended, through the swap after nibble 0's readout | nibble 0 (16 orbits) equal in all 3,564 bins, 210,193 counts, read out in 29,404 crossings, not extended; nibble 1's header number 1, 16 orbits, not extended | `target_trailer` |
| Register-read latency, two chips on one line, lane 0 shared with monitoring blocks | 40 crossings or fewer | 33 crossings on one chip, 18 on the other | `two_registers` |
| Trailer after its trigger with a neighbor at design occupancy merged into lane 0, 1,000 triggers at 1 MHz Poisson, one-crossing windows, one lane, tagged | 80 crossings or fewer | 73 crossings at most | `target_merge` |
| Loss on either chip (same run) | none | none: 1,000 events with 3,595 hits of the chip compared, 3,292 of 3,292 neighbor blocks forwarded and its 1,000 events decoded whole, one break block (forwarding enabled) | `target_merge` |
| Register read of the neighbor answered on this chip's lane 0 | interface 12.4: `R + 40 + d + 8` | 44 crossings at most over 83 reads, against 53 for a link delay `d` of 5 | `two_merge_registers` |
| Forwarding queue, 40 blocks, at the worst phase with lane 0's service share full | no loss up to `38 + floor((7 N + 2) / 8)` forwardable blocks in `N` slots, exact | 306 blocks in 306 slots lost none, 307 lost one with one break block | `merge_queue_beyond` |

The same targets in the tree format (`MODE` bit 1) are measured on seeds of their own.

| Quantity, tree format | Target | Measured | Test |
|---|---|---|---|
| First block, lane idle, automatic mode, design occupancy | 16 crossings or fewer | 12 crossings at most (40 events) | `target_tree_first_block_auto1` |
| First block, lane idle, automatic mode, three times design occupancy | 16 crossings or fewer | 11 | `target_tree_first_block_auto3` |
| First block, lane idle, request mode, design occupancy | 16 crossings or fewer | 7 | `target_tree_first_block_req1` |
| First block, lane idle, request mode, three times design occupancy | 16 crossings or fewer | 8 | `target_tree_first_block_req3` |
| First block with a 16-word first row, four-crossing windows | 16 crossings or fewer | 14 (20 events) | `target_tree_first_row` |
| Trailer after its trigger, 2,000 triggers at 1 MHz Poisson, one-crossing windows, one lane | 80 crossings or fewer | 41 crossings at most | `target_tree_trailer` |
| Hit loss at design occupancy (same run) | none | none, 7,352 hits read out and compared | `target_tree_trailer` |
| Mean one-crossing event at design occupancy | under 200 bits | 168.7 bits of records with sync headers, 186.6 bits sent with padding at the default hold, 14.6% of one lane at 1 MHz | `target_tree_trailer` |

On a tagged chip (`target_merge`) the mean one-crossing event at design occupancy is 181.4 bits of
records with sync headers and 214.0 bits sent with its block closed at the trailer, 16.7% of one lane
at 1 MHz, and the two chips of a merged link take 33.7% of lane 0.

At three times design occupancy the mean one-crossing event, records with their sync headers, is
343.1 bits over 500 events in the region format (`target_overflow`) and 321.2 bits over 40 events in
the tree format (`target_tree_first_block_auto3`).

### Synthesis

`make synth` synthesizes the region, the core column and the chip at the slow corner of ASAP7 (RVT,
SS) with `clk_per` at 400 MHz and `clk_bx` at 40 MHz. The two luminosity banks are the platform's RAM
macro `fakeram7_2048x39`. The figures below come from commit `44ac24c`, whose RTL is that of this
README's commit.

| Clock | Worst setup slack | Run | Path |
|---|---|---|---|
| `clk_per` (2,500 ps) | +76.0 ps | chip | trigger table's event count base to a released event count, 42 levels |
| `clk_bx` (25,000 ps) | +206.1 ps | core column | control word port to the column base's hit counter |
| `clk_per`, out of a RAM macro | +2,139.8 ps | chip | bank read data to the readout FIFO |
| `clk_per`, into a RAM macro | +1,744.7 ps | chip | sweep state to the address pins |

The cell area per unit is given below. The two macros are 6,707.7 um2 of `lroc_lumi`. The merging
unit is synthesized into the top level's cells. The netlist check of `make synth` finds 552 copy
flops for the 184 bits of the 22 voted registers.

| Unit | Instances | Area each (um2) | Total (um2) |
|---|---|---|---|
| `lroc_region` | 12,288 | 179.9 | 2,210,464 |
| `lroc_ccol` without regions | 32 | 2,126.1 | 68,036 |
| `lroc_eoc` | 32 | 3,298.0 | 105,537 |
| `lroc_lumi` with its two RAM macros | 1 | 6,992.2 | 6,992 |
| `lroc_trig` | 1 | 4,105.7 | 4,106 |
| `lroc_merge` and the other top-level cells | 1 | 1,690.4 | 1,690 |
| `lroc_evb` with `lroc_evb_tree` | 1 | 1,517.5 | 1,518 |
| `lroc_lane` | 4 | 339.0 | 1,356 |
| `lroc_mon` | 1 | 874.7 | 875 |
| `lroc_cfg` | 1 | 421.9 | 422 |
| `lroc_lumi_sum` | 1 | 296.3 | 296 |
| `lroc_cmd` | 1 | 99.4 | 99 |
| `lroc_stripe`, `lroc_phase`, `lroc_rst` | 1 each | | 30 |
| Whole chip | | | 2,401,421 |

### Protocol models and proofs

The models were last run on release 1.1. The proofs are listed below and described in the design
document, section 5.

| Check | Result | Target |
|---|---|---|
| `slot_messages` model | no error, 4,682,468 states in 128 s | `make model` |
| `drain_pipeline` model | no error, 1,436,740 states in 245 s | `make model` |
| Region buffer, full size: entry never Free and Tagged, tag only inside its window, each hit drained once, dropped or counted | proved (k-induction) | `make formal` |
| Trigger table, 4 slots and 2 columns: slot steps, Free left only by a trigger, events offered in request order, and a timeout head marked old is due | proved (k-induction with seven invariants) | `make formal` |
| Trigger table, 4 slots: busy follows its two conditions | proved (PDR) | `make formal` |
| Trigger table, 2 slots and 1 column: a Requested slot is read within 8 crossings and a Reading slot freed within 6 | proved (PDR with five invariants) | `make formal` |
| End-of-column FIFO, 4 hit words and 2 markers: words leave in order and once, markers behind their hits | proved (k-induction) | `make formal` |
| Tree unit, full size up to the encoder's input: every hit word of an event leaves in one record, once, and no record holds a region twice | proved (k-induction, depth 4) | `make formal` |
| Luminosity unit, 4 words a bank: sweep, accumulation and readout never share a bank, each count is added to exactly one bin, every word read out is cleared | proved (k-induction, depth 10) | `make formal` |
| Luminosity unit, 4 words a bank: a header is followed by the data blocks of words 0 to (B - 1) / 2 in order | proved (k-induction, depth 8) | `make formal` |
| Luminosity unit, 4 words a bank: each data block carries the counts added to its bin since the bank was cleared, bins at or above B are zero | proved (k-induction, depth 8) | `make formal` |
| Merging unit, queue of 4: forwarded blocks leave in order and once, and the breaks between two forwarded blocks equal the gaps begun between them, less those discarded by clearing `FORWARD` | proved (k-induction, depth 8) | `make formal` |

### Layout

`make pnr` lays out the two-column build as three blocks, the region, the core column and the
periphery, and times each at WC and BC after routing (design document, section 7). The last
layout of each block is given below, with slacks in ps. The region's and the core column's RTL has
not changed since their layouts, and the periphery's RTL is that of this README's commit.

| Block | Commit | Cells | Die (um) | Routed nets | Router violations | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---|---|---|---|---|---|---|---|
| Region | `8c65077` | 1,363 | 23.0 x 23.0 | 1,604 of 1,604 | 0 | +1,411.8 | +1,458.1 | +58.1 | +27.2 |
| Core column | `fbfef30` | 15,928 and 384 regions | 470.0 x 702.0 | 169,078 of 169,078 | 0 | +88.0 | +299.6 | +17.6 | +26.1 |
| Periphery | `44ac24c` | 107,630 synthesized, 2 RAM macros among them | 240.2 x 240.2 | 114,099 of 114,099 | 0 | +31.8 | +246.7 | +58.6 | +26.3 |

`make pnr-equiv` proved the routed region (1,517 cells, 3 s) and core column of `fbfef30` (140,610
cells, 397 s) equal to their RTL on commit `e6a1d82`, and the routed periphery of `44ac24c` (113,611
cells, 35 s) on that commit.

### Netlist checks

`make netlist-checks` synthesizes the two-column build as `make synth` does the chip and runs the
checks below. All ten passed on commit `44ac24c` (1,191,828 cells, +89.4 ps of `clk_per` slack in the
chip run, 10.7 minutes in all), and the unit proofs passed on the same RTL in 112 s.

| Check | Result | Target |
|---|---|---|
| Equivalence with the RTL: the region, the column run's core column, and the chip run against the RTL with that core column, with regions and RAM macros compared at their pins | equivalent, 3 of 3 proofs | `make netlist-equiv` |
| `top2_readout_windows` on the netlist with the PDK's cell models, chip strapped to ID 9 | passed, 24 events with 57 hits in 1,097 crossings | `make netlist-test` |
| `top2_tree_offsets` on the netlist, tree format | passed, 22 events with 236 hits in 1,674 crossings | `make netlist-tree` |
| `top2_sim_lumi_nibbles_occ3` on the netlist, luminosity counting on, 64-crossing orbits | passed, 3 nibbles with 192 bins and 2,675 counted hits equal to the model's | `make netlist-lumi` |
| `top2_merge_forward` on the netlist, a tagged chip forwarding a behavioral neighbor, `FORWARD` cleared and set again | passed, 279 neighbor blocks forwarded with 2 break blocks, 48 of 70 neighbor events whole and the others cut while `FORWARD` was clear | `make netlist-merge` |
| Start from unknown values | passed, `busy_o`, `lane_o`, `trim_o` and `inj_o` known from the first crossing after reset | `make netlist-xstart` |
| One copy of each of the 21 voted registers upset in mid-traffic (`CHIP_ID` with its tagged bit, `MERGE`, and `LUMI_CTRL` in a counted nibble), the tagged bit alone in another copy, then two copies of one | corrected and counted as the model predicts | `make netlist-upset` |
| `top2_err_desync` on the netlist, the stamp of one region moved through its flops | passed, hits dropped at the resync counted as the model predicts | `make netlist-desync` |
| `top2_err_desync_resync` on the netlist, the upset read after a whole sweep of the stamp check | passed, desync status and count as the model predicts | `make netlist-resync` |
| Equivalence unit by unit | 16 of 16 proofs | `make netlist-equiv-units` |

### Coverage and planted faults

`make coverage` reads the data of the Verilator runs of `make test`, and `make mutants` runs each
planted fault of `dv/mutants/mutants.tsv` against its catching test. The figures come from the CI run
below.

| Quantity | Figure | Target |
|---|---|---|
| Lines of `rtl/` | 2,333 of 2,333 (100.0%), none excluded | `make coverage` |
| Branches of `rtl/` | 1,006 of 1,007 (99.9%), none excluded, the one missed being the saturation of the luminosity orbit count at 2^20 - 1 | `make coverage` |
| Cover points of the checkers | 135 of 135 hit, 296 instrumented runs, the failing known issue `two_merge_slip` left out | `make coverage` |
| Planted faults | 91 rows: 80 killed, 8 proved equivalent by eqy, and 3 that left the table (m45 and m52, whose lines are gone, and m55, which does not build), none waived | `make mutants` |

### Continuous integration

The stage times below come from one `bash .ci/run` from a clean clone with an empty HOME, alone on
the 8-core machine, on commit `44ac24c`, whose RTL and tests are those of this README's commit.

| Stage | Wall time | Target |
|---|---|---|
| Lint | 31 s | `make lint` |
| Elaboration check | 7 s | `make elab` |
| Proofs, 16 of 16 passed | 59 s | `make formal` |
| Tests, 395 passed and 0 failed, one known issue failing | 627 s | `make test` |
| Coverage | 2 s | `make coverage` |
| Planted faults, 91 rows, m71's proof 476 s of them | 514 s | `make mutants` |
| Whole run | 1,240 s (20.7 minutes), 6,031 s of CPU time | `bash .ci/run` |

No side-by-side run was made for commit `44ac24c`, so the scaled figures below are those of commit
`6dbd56a`.

The CPU time is measured in a run made side by side with a run of release 1.2 (commit `68e81ba`),
both from clean clones and held to four cores each, and is scaled by the ratio of release 1.2's CPU
time on the slow machine to its CPU time in the pair (design document, section 9.4). The pair was run
on commit `6dbd56a`, whose table had no proof yet for m71, the longest single job of the planted
faults (476 s in the run above).

| Quantity | Figure |
|---|---|
| Commit `6dbd56a`'s run in the pair | 5,667 s of CPU time |
| Release 1.2's run in the pair | 6,256 s of CPU time |
| Release 1.2's run on the slow machine | 12,752 s of CPU time |
| Slow machine against the machine of the pair | 2.04 times as slow |
| Commit `6dbd56a`'s run, scaled to the slow machine | about 11,550 s of CPU time, over the budget of 10,800 s |
| The same with m71's proof, with both cores of the slow machine busy throughout | about 100 minutes, within CI's 120-minute limit |
| Commit `44ac24c`'s 6,031 s, scaled by the same ratio, with both cores busy throughout | about 12,300 s of CPU time and 103 minutes, within CI's 120-minute limit, if this machine runs as fast as the machine of the pair |

## Releases

Each release is named by its version and by the subject of the commit it was cut on, a commit whose
own `bash .ci/run` passed. The releases are listed below.

| Version | Commit subject | Adds |
|---|---|---|
| 0.1 | State the CI run time in the README | the full-size top level end to end with no stand-ins: one lane, one-crossing windows and directed hits at known crossings and latencies |
| 0.2 | State the measured CI time in the README | trigger windows, read requests, 64 tags in flight, busy, and the latency and occupancy targets on the full matrix under random traffic |
| 0.3 | State the measured CI figures and the releases in the README | desync detection and resync, tag and bunch checks, scrubbing, clear under traffic and error flags, with the formal proofs closed and all 30 planted faults in CI |
| 1.0 | Record release 1.0 and the sign-off figures in the README | four lanes, injection, monitoring and readback, coverage in CI, full-chip timing met, every block laid out and routed with its routed netlist proved equal to its RTL, and the netlist checks |
| 1.1 | Record release 1.1 and its sign-off figures in the README | the binary-tree hit format beside the region format, with its format bit, tree unit, model, tests, targets, proof, cover points and planted faults |
| 1.2 | Record release 1.2 and its sign-off figures in the README | region hit counts for luminosity: per-bunch histograms in nibbles of 2^k orbits from two RAM-macro banks, sent as luminosity blocks on lane 0, with their registers, model, unit and top-level tests, full-matrix target, proofs, cover points and planted faults, and the layout of the periphery with its two macros |
| 1.3 | Record release 1.3 and its sign-off figures in the README | chip-ID addressing on a shared command line: strap pins taken into a voted chip-ID register, read requests, clears and register accesses addressed to one chip or to all (ID 15), line registers written only by ID 15, the first trigger after a periphery reset taken without a tag check, the chip ID in register blocks, with a decoder unit bench, addressing in the model and the random tests, a two-chip testbench, cover points, planted faults and the periphery layout |
| 1.4 | Record release 1.4 and its sign-off figures in the README | the merging input: a neighbor chip's lane received, locked, descrambled and qualified, its blocks forwarded on lane 0 through a 40-block queue with break blocks at every gap, tagged blocks from a strap with the chip ID and an event-start bit, the chip ID in every control block, with a unit bench, a two-chip testbench, behavioral-neighbor tests, a merged full-matrix run, a proof, cover points, planted faults, the periphery layout and the netlist checks |

Release 0.3 was cut with two checks outside CI unmet (the routed core column's proof and 11.0 ps of
full-chip `clk_per` slack). Releases 1.0 to 1.4 passed every check of CI and of `make synth`,
`make pnr`, `make pnr-equiv` and `make netlist-checks` on their RTL, and release 1.4 was cut with CI's
CPU budget missed (known issues).

## Known issues

Every feature not yet complete, test not yet passing and check not yet met is listed below.

- The precision per-hit timestamp option of the later work is not built. It has no specification, RTL, model or tests.
- The specification gives no outcome for a write of `LATENCY` above 500 or of `ORBIT` below 16, and the design takes such values as written. A `LATENCY` of 508 to 511 then makes the 9-bit effective latency wrap to 0 to 3 crossings, and an `ORBIT` of 0 gives luminosity headers whose bin count wraps to 0. These readings of the RTL were not probed.
- The top-level model takes `HIT_CAP` when a trigger is released rather than when the builder starts the event (interface section 5.10), and it mispredicts a pixel read at an address outside the matrix, which returns 0 (section 8.4). No test writes `HIT_CAP` between a release and the start of that event, or makes such an access.
- The top-level model accepts a counter read within eight crossings of the count it predicts, so no test checks the lags of interface section 9.3.
- The RAM macro has one Liberty file (0.7 V, 25 C), used at WC and BC alike, and no GDS, so the macros are empty in the periphery's GDS.
- `bash .ci/run` misses its CPU budget: commit `6dbd56a` scales to about 11,550 s of CPU time on the slow machine against 10,800 s, after two passes of savings (design document, section 9.4). Later runs here cost more. m71's proof took 276 s to 476 s in four runs, and commit `44ac24c`, which adds three tests of a `TIMEOUT` hold past 2^16 crossings, took 6,031 s of CPU time against 5,654 s for commit `5bfad7c`. The largest costs are the builds (1,421 s in the pair), the full-matrix runs (1,223 s) and the two-column runs (1,307 s).
- The periphery layout meets BC hold by 26.3 ps, near the router's repair margin, and WC setup by 31.8 ps.
- The rows m45, m52 and m55 left the planted-fault table (m45 and m52 because their lines are gone, m45's padding bits now holding the luminosity header's chip ID, and m55 because it does not build), so their faults are neither killed nor proved equivalent.
- The top-level model does not follow a two-copy upset of `LUMI_CTRL`, so `make netlist-upset` and `top2_err_scrub` upset one copy of it only.
- The top-level model accepts a desync count of 0 or 1 for an upset stamp that a BCR reloads with the checks on, skips the stamp reload after a matrix reset for upset regions, and counts one desync per upset.
- `top2_lumi_losses` holds the background hits off for about 37% of its run and reloads the stamps at crossing 4,901 whatever the seed. It and `top2_lumi_reset_periphery` have no simulator copy.
- The full chip is not laid out. The far-column timing rests on an estimate of the 6.4 mm wire that leaves the loss and stall counts only 100 ps of margin, and the injection strobe has no balanced distribution.
- The core column meets timing only if the chip's clock distribution brings `clk_bx` to it 610 to 1,139 ps early, and no chip-level tree does so yet.
- The netlist simulations have no delays, the 32-column netlist is not simulated, and the two-clock equivalence proofs do not check glitches or clock crossings.
- `top2_err_desync` reads the desync status and count before the model's window closes, so it requires only the losses at the resync.
- The formal proofs run at reduced sizes and under assumptions given in the design document, section 5.
- The region-buffer checker is not bound in the full-matrix Verilator model, where it made a target run over fourteen times slower.
- No top-level test raises the marker-error flag, which no port can cause, and `CNT_BUSY` and `CNT_STALL` are compared only where the model predicts them.
- The top-level model accepts either matrix-reset flag for an event read during a matrix reset, so only the builder's unit tests check that boundary.
- The simulator marks its random start state as a trial feature in the version used.
- The `consecutive` test measures up to 24 crossings to the first block behind a busy lane, where the 16-crossing target for an idle lane does not apply.
- The top-level scoreboard accepts either hit format for events in flight around a `MODE` write.
- Two entries of one region with one tag and window offset arise at the top level only from a stamp upset (`top2_tree_stamp`), and the tree unit's bench does not check the trailer's matrix-reset flag.
- A register read takes effect only in every fourth crossing, in step with the frames, so no test reads the luminosity registers exactly at the sweep bit's clear after an enable, a disable, the readout bit's clear, a first extension or crossing `P + 205`.
- The service order among register, monitoring and luminosity blocks is checked at the top level only through the one-in-eight share, the register-read latency and the service block eight blocks before each readout's last block.
- The luminosity unit's bench changes `k` or disables counting only away from orbit starts and compares `status` and `nibble` within two crossings.
- The top-level model cannot decide the hits of a core column that is masked while it may be draining them, and fails such a run as undecided.
- No frame sequence can lose lock inside a register access, because the first bad data frame aborts it, so the rows of interface section 11 on lock loss inside an access are covered by an abort followed by a loss of lock.
- A slip of the deserializer or a restart of the neighbor is seen only at the first invalid header after it, so about two blocks with corrupted payloads reach the merging input's classification and some are forwarded, each followed by a break block (interface section 12.5). A corrupted block that reads as a service block of the neighbor, or corrupted blocks that complete the neighbor's open event before the break, are not discarded by a receiver. `two_merge_slip`, which requires that no corrupted block is forwarded, is a listed known issue.
- The testbench's receiver of forwarded blocks is switched off in `two_merge_slip_spec`, which decodes the neighbor's blocks and the break blocks itself, and no test sees a corrupted block that reads as a service block of the neighbor.
- Only one merging test (`top2_merge_forward`) runs on the netlist, and the two-chip tests run on the two-column RTL only.
- The merging unit's random bound test (`merge_queue_bound`) draws its streams from a looser form of the no-loss bound, so the exact bound is tested at the worst phase by `merge_queue_beyond` alone.
- The merging unit is synthesized into the top level's cells, so synthesis gives it no area line of its own.
- The top-level model can mispredict `STATUS` bit 5 in a monitoring block sampled near the first trigger after a periphery reset at short `MON_INTERVAL`, so the behavioral-neighbor tests send their first triggers before monitoring starts.
