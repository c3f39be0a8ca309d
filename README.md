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
                +----------+                    |  |               |             +----------+
                                                v  v               |                  ^ loss sums
  clk_per 400 MHz                      control word, one per crossing                 | stalls
 - - - - - - - - - - - - - - - - - - - - - - - - | - - - - - - - - | - - - - - - - - -|- - - - -
  clk_bx 40 MHz                                  v                 |                  |
             +--------------------------------------+       +-----------+             |
 disc_i ---->| lroc_ccol x32: column base,          |------>| lroc_eoc  |x32 ---------+
 inj_o  <----| drain tree, markers, loss sum,       |       | hit FIFO, |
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
  binary-tree records that carry one region row of a core column (2 by 8 pixels) per window offset,
  with the hit map as a depth-first tree code of 4 to 30 bits. A pipelined merge and encoder unit
  (`lroc_evb_tree`) forms them at one hit word per `clk_per` cycle.
- Four lanes with round-robin striping, idle and service blocks under a one-in-eight share, the
  x^58+x^39+1 scrambler and a 66:32 gearbox.
- Triplicated, scrubbed global registers, pixel configuration access with broadcast, counters,
  bunch counter, stamp reload and desync check, and an injection sequencer.

The ports, registers, formats and timing are specified in `doc/interface.rst`. The units and their
internal contracts are in `doc/design.rst`, and the plan review in `doc/design_review.rst`. Software
sees the registers through `sw/lroc_regs.h`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, the shared header `lroc_defs.vh`, file lists `lroc_chip.f` (32 columns) and `lroc_layout.f` (2 columns), lint waivers |
| `rtl/lib/` | wrappers for synchronizers, arrays, FIFOs and voted registers |
| `dv/tb/` | top-level testbench: clock model, controller, sensor model, lane receiver, reference model, scoreboard and tests, with file lists for the checkers |
| `dv/unit/` | testbenches of the region, of the core column with its end-of-column FIFO, of the trigger table, of the event builder, of the tree-record unit with the packer and of the monitoring unit |
| `dv/checkers/` | bound assertion checkers |
| `dv/mutants/` | drawn RTL faults, the script that runs them and the equivalence proofs of three rows |
| `dv/coverage/` | the reader of the test runs' coverage data and its exclusions |
| `formal/` | SymbiYosys proofs of the region buffer, the trigger table, the end-of-column FIFO and the tree unit |
| `model/` | Murphi models of the slot protocol and the drain pipeline |
| `syn/` | timing constraints of the chip, the core column, the region and the layout's periphery |
| `pnr/` | the layout's settings for the OpenROAD flow scripts, its hooks and the check summary |
| `doc/` | specification and design documents |
| `sw/` | register header for software |
| `tools/` | commands of the synthesis tool, the router, the simulator and the equivalence checker, with their versions (`tools/README.rst`) |

## Running

The test command is `bash .ci/run`, which checks the tools and runs `make ci` (lint, elab, formal,
test, coverage and mutants, ending with the test summary). The targets can also be run one at a time.

| Target | What it runs |
|---|---|
| `make lint` | Verible format check of the RTL, Verilator `-Wall` and slang on the 32-column and 2-column builds |
| `make elab` | the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets |
| `make mutants` | the planted faults of the enabled units against their catching tests |
| `make test` | every test in `dv/tests.list`, ending with a line `N passed, N failed` (`TEST_FILTER` selects tests by name) |
| `make formal` | the SymbiYosys proofs, one line per property |
| `make coverage` | line and branch coverage of `rtl/` and the checkers' cover points, read from the Verilator runs of the last `make test` |
| `make model` | the Murphi models (Debian package rumur), outside CI |
| `make synth` | synthesis and timing of the full design at the slow corner, outside CI |
| `make pnr` | synthesis, layout and timing at both corners of the two-column build, unit by unit, outside CI |
| `make pnr-equiv` | equivalence of each block's routed netlist with its RTL, outside CI |
| `make netlist-checks` | equivalence, a top-level test in each hit format, a start from unknown values, the copy upsets and the stamp upset on the synthesized two-column netlist, outside CI |

## Measured results

### Targets

The targets of the requirements are measured by the `target_*` runs of `make test` on the 32-column
matrix, with the sensor model at the stated occupancy (design occupancy is 1e-4 hits per pixel per
crossing in two-pixel clusters). Each run fails when its target is missed and prints its figure on a
`FIGURE` line. First-block figures count crossings from the last bit of the trigger or read-request
frame, and trailer figures from the trigger crossing. The figures below come from the `make test`
run of the release 1.1 RTL in the suite section. The region-format first blocks take up to two
crossings more than in release 1.0 (10, 10, 6 and 6), and the other region-format figures are the
same but for the header's extra bit.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| First block, lane idle, automatic mode, design occupancy | 16 crossings or fewer | 12 crossings at most (40 events) | `target_first_block_auto1` |
| First block, lane idle, automatic mode, three times design occupancy | 16 crossings or fewer | 11 | `target_first_block_auto3` |
| First block, lane idle, request mode, design occupancy | 16 crossings or fewer | 8 | `target_first_block_req1` |
| First block, lane idle, request mode, three times design occupancy | 16 crossings or fewer | 8 | `target_first_block_req3` |
| Trailer after its trigger, 2,000 triggers at 1 MHz Poisson, one-crossing windows, one lane | 80 crossings or fewer | 38 crossings at most | `target_trailer` |
| Hit loss at design occupancy (same run) | none | none, 7,436 hits read out and compared | `target_trailer` |
| Region-overflow counts at three times design occupancy, 500 triggers | equal to the model's | 2 on the chip, 2 in the model, equal in every column | `target_overflow` |
| Region-overflow counts at 16 times design occupancy, latency 500, 30 triggers at 1 MHz, two lanes | equal to the model's | 1,203 on the chip, 1,203 in the model, equal in every column, losses in 32 columns and 827 regions, 30 events with 1,763 hits compared | `stress_overflow` |
| Region-overflow counts on two core columns at 80 times design occupancy, latency 100, 50 triggers | equal to the model's | 561 on the chip, 561 in the model, equal in both columns, losses in 323 regions, 50 events with 894 hits compared | `stress_overflow_col2` |
| Busy at twice design occupancy, four-crossing windows, two lanes, 1,000 triggers at 1 MHz | no crossing with `busy_o` high | none | `target_busy` |
| Column stalls with 63 events queued at twice design occupancy, four-crossing windows, request mode | none (a counted backstop) | none, 1,793 hits in 63 events | `target_queue` |
| Mean one-crossing event at design occupancy | under 200 bits | 170.4 bits of records with sync headers, 188.8 bits sent with padding at the default hold, 14.7% of one lane at 1 MHz | `target_trailer` |

The same targets in the tree format (`MODE` bit 1) are measured by the `target_tree_*` runs, each on
seeds of its own. The directed first-row run fills the first region row of core column 0 in all four
regions at all four offsets of a four-crossing window, 16 hit words that drain over 16 crossings.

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
windows. Each figure is the mean over the events of its run, so the two formats are compared on
traffic of different seeds.

| Occupancy | Region format | Tree format |
|---|---|---|
| Design | 170.4 bits, 2,000 events (`target_trailer`) | 168.7 bits, 2,000 events (`target_tree_trailer`) |
| Three times design | 343.1 bits, 500 events (`target_overflow`) | 333.1 bits, 40 events (`target_tree_first_block_auto3`) |

With two-pixel clusters a row seldom holds more than one region hit at design occupancy, so the tree
format saves little there, as the plan expected.

In the two `stress_overflow` runs a region receives about 2.5 hits on average within one latency,
against six entries, so hundreds of hits are lost while every event is still compared hit by hit. The regions with
losses are counted in the model, because the chip counts losses by column only. A stress run fails
with fewer than 300 losses, 100 regions with losses, or 20 columns with losses (both columns on the
two-column build), so a quiet run cannot pass. The two-column run also has the region-buffer
checker bound in every region.

### Synthesis

`make synth` synthesizes the region once, the core column once from the region's netlist, and the
chip once from the column's netlist, on ASAP7 at the slow corner (RVT, SS), with `clk_per` at 400 MHz,
`clk_bx` generated from it at 40 MHz, and input and output delays of 500 ps maximum and 50 ps minimum
on the chip's ports. The paths to and from the core columns' `clk_per` pins have the windows of two
or three periods of `doc/design.rst` section 7.3, and the column's own ports on that clock keep 500 ps
of the period. Slacks are those of the timing report on the netlist with ideal clocks and wires
estimated by fan-out. The worst slack of each clock over the region, column and chip runs is given
below.

| Clock | Worst setup slack | Run |
|---|---|---|
| `clk_per` (2,500 ps) | +115.6 ps | chip |
| `clk_bx` (25,000 ps) | +206.1 ps | core column |

The figures come from `make synth` on the release 1.2 RTL (commit `fbfef30`), which took 127 s
with four threads on a machine loaded by other jobs. The two luminosity banks are the
platform's RAM macro `fakeram7_2048x39`, kept as cells in the netlist and timed by the arcs of their
own Liberty file, whose ns the synthesis reads as the cells' ps (218 ps from clock to read data, 50
ps of setup). The worst path out of a macro, to the readout FIFO, has +2,139.9 ps, and the worst path
into one, from the sweep state to the address pins, +1,703.0 ps. The worst `clk_per` path still
runs from the trigger table's event count base to the released event count (`u_trig/rel_evcnt_reg`),
a 32-bit add of 43 logic levels (+81.3 ps in release 1.1), and the next paths (+147.8 ps) from the
builder's current column to the end-of-column marker heads. The builder's bypass of its item queue
for region-format events first missed `clk_per` by 41.2 ps in the chip run, from the queue's level
through the choice of the direct item into the packer's record (`u_pack.rec_data_reg[34]`, 26 logic
levels). The choice is now made by a flop that holds the queue's valid flag, set and cleared by its
push and pop, and the bound checker asserts that it equals the queue's own flag. The synthesis estimate of the layout (note FLOW-040) calls
the core column run 53 ps short, on the path from the drain tag register to the region pins, which
it charges with the budget of a module built apart, and the routed column met WC with +67.9 ps (see
below). The tree format first failed `clk_per` by up to 450 ps on the chip, from the column walk's decode
of the current column's head through the item FIFO's write and from the packer's ready through the
encoder stages. The builder now writes its items through a stage register whose data follows the
state alone, row-end items are written from a pending flag, and the encoder takes its input through
a skid register, so neither chain spans the item FIFO (`doc/design.rst` sections 3.6 and 3.7). The
end-of-column FIFOs no longer appear among the worst paths: each FIFO gates its
valid outputs from a read-side reset flop of its own (section 2.5 of `doc/design.rst`), and the
shared either-reset flop drives only the 32 set inputs and the monitoring. The worst `clk_bx` path
is in the core column run, from the control word port to the column base's hit counter, with 290 ps
inside the column's 500 ps share. In the chip run the worst `clk_bx` paths are the `busy_o` and
`lane_o` ports (+1,849.9 ps), and the drain operation paths into the column bases that led before
now have the two-period window. The `clk_per` slack of the core column run is +398.3 ps, on its
status outputs. A path from the tag counter to the adopted event count first missed by 160 ps and
was pipelined by forming the tag difference one cycle earlier. The cell area per unit is listed
below.

| Unit | Instances | Area each (um2) | Total (um2) |
|---|---|---|---|
| `lroc_region` | 12,288 | 179.9 | 2,210,464 |
| `lroc_ccol` without regions | 32 | 2,126.1 | 68,036 |
| `lroc_eoc` | 32 | 3,298.4 | 105,548 |
| `lroc_lumi` with its two RAM macros | 1 | 6,990.0 | 6,990 |
| `lroc_trig` | 1 | 4,003.4 | 4,003 |
| `lroc_evb` with `lroc_evb_tree` | 1 | 1,496.5 | 1,497 |
| `lroc_lane` | 4 | 329.0 | 1,316 |
| `lroc_mon` | 1 | 864.1 | 864 |
| `lroc_cfg` | 1 | 407.5 | 408 |
| `lroc_lumi_sum` | 1 | 297.0 | 297 |
| `lroc_cmd` | 1 | 93.5 | 94 |
| `lroc_stripe`, `lroc_phase`, `lroc_rst`, top-level cells | 1 each | | 32 |
| Whole chip | | | 2,399,547 |

The two macros take 6,707.7 um2 of `lroc_lumi`, and its logic 282.2 um2. The core column base grew
by 124.9 um2 with the hit sum. The netlist check of `make synth` finds 534 copy flops for the 178
bits of the 19 voted registers, three for each bit.

### Protocol models and proofs

| Check | Result | Target |
|---|---|---|
| `slot_messages` model | no error, 4,682,468 states in 128 s | `make model` |
| `drain_pipeline` model | no error, 1,436,740 states in 245 s | `make model` |
| Region buffer, full size: entry never Free and Tagged, tag only inside its window, each hit drained once, dropped or counted | proved (k-induction) | `make formal` |
| Trigger table, 4 slots and 2 columns: slot steps, Free left only by a trigger, events offered in request order | proved (k-induction with seven invariants, about 20 s each) | `make formal` |
| Trigger table, 4 slots: busy follows its two conditions | proved (PDR) | `make formal` |
| Trigger table, 2 slots and 1 column: a Requested slot is read within 8 crossings and a Reading slot freed within 6, while drains close within 2 crossings and the builder takes and ends events in time | proved (PDR with five invariants, about 65 s) | `make formal` |
| End-of-column FIFO, 4 hit words and 2 markers: words leave in order and once, markers behind their hits | proved (k-induction) | `make formal` |
| Tree unit, full size up to the encoder's input: every hit word of an event leaves in one record, once, and no record holds a region twice | proved (k-induction, depth 4, 4 s) | `make formal` |

The model times come from one run on three cores of a machine loaded by other jobs, where the same
two models took 21 s and 104 s before, so the `drain_pipeline` run used 245 s of the 300 s limit of
`make model`. The proofs passed in the two-core `bash .ci/run` of the suite section. The sizes,
engines and assumptions of each proof are given in `doc/design.rst` section 5. Each property is also
a concurrent assertion of its bound checker, which runs in the simulator.

### Layout

`make pnr` lays out the two-column build in three blocks, because its matrix holds about 1.1 million
cells: the region (1,363 cells), the core column, and the periphery (94,916 cells and the two RAM
macros of the luminosity banks) as the two-column top with both core columns cut out at their pins.
The routed region is also a hard macro, and the core column is its base logic (15,849 cells) around
an array of 384 copies of that macro.
The column's 10,752 pixel-facing ports are placed as pins on M7 over the region macros that they
join, as the pixel front ends sit over their regions on the chip, and its other ports sit on the
middle of the bottom edge, which faces the periphery. All three blocks come from one config
(`pnr/config.mk`) and one SDC (`pnr/lroc_layout.sdc`), which reuses the constraints in `syn/`.
Synthesis makes each block's netlist, and the router then runs the OpenROAD flow scripts on ASAP7
and times both corners after routing, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C). Slacks are
in ps.

| Block | Cells | Die (um) | Routed nets | Router violations | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---|---|---|---|---|---|---|
| Region | 1,363 | 23.0 x 23.0 | 1,604 of 1,604 | 0 | +1,411.8 | +1,458.1 | +58.1 | +27.2 |
| Periphery | 94,916 and 2 RAM macros | 230.2 x 230.2 | 100,132 of 100,132 | 0 | +20.9 | +261.4 | +50.4 | +22.9 |
| Core column | 15,849 and 384 regions | 470.0 x 702.0 | 170,599 of 170,599 | 0 | +67.9 | +291.6 | +32.0 | +36.4 |

The rows come from one `make pnr` on the release 1.2 RTL (commit `8c65077`), with the periphery
first, then the region and the core column, each with three cores on a machine loaded by other jobs
(about 33 runnable tasks on 8 cores). The layout summary script passed every check on all three.
The flow took 622 s for the periphery, 123 s for the region (with its macro views) and 1,948 s for
the core column, of which 767 s went to its clock tree. The two RAM macros (20.3 x 166.6 um each)
sit on the bottom edge of the periphery, and its die grew from 186.5 um square to 230.2 um at the
same utilization of 40%. Both corners time the macros with the platform's only Liberty file of them,
which is characterized at 0.7 V and 25 C, so their arcs are not those of WC or BC. The worst WC
setup path of the periphery runs from a column loss sum port into the monitoring counter, and that
of the core column ends at its read data port (`rdata[6]`), which had +117.8 ps in release 1.1.
After the fix of the builder's bypass (commit `8843aea`, see Synthesis), `make pnr` of the periphery
alone missed WC setup by 15.4 ps (all other checks passed, 101,036 nets routed, 347 s) on that same
path, from `col0_loss_sum[0]` to the monitoring counter `u_mon.u_cnt.g_loss[0].count_reg[6]`, whose
RTL has not changed. The hold repair padded its 50 ps minimum input delay against about 190 ps of
clock tree with 10 buffers (300 ps), which the setup side of the same path then lacked. The
region and the core column, whose RTL is the same in both commits, were not laid out again. The
core column was laid out once more on commit `fbfef30`, whose hit sum takes no reset, and passed
every check on a less loaded machine in 655 s (15,928 cells, 169,078 nets routed, no violation,
setup +88.0 ps at WC and +299.6 ps at BC, hold +17.6 ps and +26.1 ps), and `make pnr-equiv` proved
it with its 384 region macros at their pins (140,610 cells, 90 s).
Every port of each block carries a minimum and a maximum delay. In the core column the minimum delay
of each discriminator input counts from the clock at its own region, and the ports on `clk_per`
count from the clock at the column base, because the column's own clock tree (610 to 1,139 ps at WC
in release 1.1) would otherwise use up the 500 ps that the column keeps of their windows. The chip's clock
distribution must therefore reach the column's registers when it reaches the periphery's (see the
known issues). `make pnr-equiv` then proved all three routed blocks equal to their RTL in 156 s:
the region (1,517 cells, 1 s), the core column base with its 384 region macros compared at their
pins (142,131 cells, 119 s), and the periphery with both core columns and both RAM macros compared
at their pins (99,687 cells, 33 s). On commit `8843aea` it proved the region and the core column
again and the periphery of the run that missed (100,591 cells, 30 s), all three in 160 s. Section 7
of `doc/design.rst` gives the method, the constraints, the attempts and the checks.

### Netlist checks

`make netlist-checks` synthesizes the two-column build as `make synth` does the chip and checks the
netlist. The figures below come from one run on the release 1.2 RTL (commit `8c65077`) with
`NPROC=4` on a machine loaded by other jobs, which passed all nine checks in 36.3 minutes (synthesis
361 s, equivalence 1,176 s). Synthesis gives 1,179,049 cells, with +181.6 ps of `clk_per` slack in
its chip run. A second run on commit `8843aea`, with the builder's fix, passed all nine checks with
the same simulation figures in 19.7 minutes (1,179,150 cells, +202.7 ps in the chip run, equivalence
540 s). In an earlier run, a run of
`top2_err_desync` with the stamp forced to its own value failed at the two reads of column 1's loss
count, so that check sees the upset.

| Check | Result | Target |
|---|---|---|
| Equivalence with the RTL: the region, and the rest with the 768 regions and the 2 RAM macros compared at their pins | equivalent (5 s and 1,171 s) | `make netlist-equiv` |
| Equivalence unit by unit: region, core column and each periphery unit | 13 of 13 equivalent on an earlier RTL, not run on release 1.2 (now 15 proofs) | `make netlist-equiv-units` |
| `top2_readout_windows` run on the netlist with the PDK's cell models | passed, 24 events in 1,025 crossings | `make netlist-test` |
| `top2_tree_offsets` run on the netlist, tree format with 110-bit records and four offsets in a row | passed, 22 events with 236 hits in 1,569 crossings | `make netlist-tree` |
| `top2_sim_lumi_nibbles_occ3` run on the netlist, luminosity counting on with 64-crossing orbits at three times design occupancy | passed, 3 nibbles with 192 bins and 2,677 counted hits equal to the model's in 4,413 crossings | `make netlist-lumi` |
| Start from unknown values: `busy_o`, `lane_o`, `trim_o` and `inj_o` known from the first crossing after reset | passed, every output known in 4,095 `clk_per` cycles from crossing 4 | `make netlist-xstart` |
| One copy of each of the 18 voted registers of release 1.1 upset in mid-traffic (not `LUMI_CTRL`), then two copies of one | corrected and counted as the model predicts | `make netlist-upset` |
| `top2_err_desync` run on the netlist, with the stamp of one region moved through its flops | passed, 2,130 crossings, the hits dropped at the resync counted as the model predicts | `make netlist-desync` |
| `top2_err_desync_resync` run on the netlist, the same upset read after a whole sweep of the stamp check | passed, 4,558 crossings, desync status and count as the model predicts | `make netlist-resync` |

### Coverage

Every Verilator model of `make test` other than the full-matrix one is built with line and user
coverage, and each run writes its own data file. `make coverage` merges the files of the last `make
test`. It fails when an instrumented run left no data or did not pass, below 90% of the lines or of
the branches of `rtl/`, on an exclusion that matches no coverage point, and on a labelled cover
property of `dv/checkers/` that is missing from the data or was not hit. It also fails on any line of
the data that it cannot read. One exclusion, the builder's arm for an end marker of another event, is
listed with its reason in `dv/coverage/exclusions.txt`.

The unit tests and the two-column tests feed the figures. The two-column tests run on one flat
Verilator model with every checker of `dv/tb/tb_matrix.f` bound, which leaves out the region buffer
checker, so that checker is exercised at the top level by the nine `top2_sim_` copies in the
simulator and at unit level by the region and core column tests. The figures below come from both
test runs of the suite section. The cover points and the test that first reached each are listed
in section 6.4 of `doc/design.rst`.

| Quantity | Figure | Target |
|---|---|---|
| Lines of `rtl/` | 1,562 of 1,562 (100.0%) | `make coverage` |
| Branches of `rtl/` | 640 of 640 (100.0%), one range excluded | `make coverage` |
| Cover points of the checkers | 56 of 56 hit | `make coverage` |
| Instrumented runs | 132 | `make coverage` |

### Suite

The suite has 237 tests: 126 unit tests of the region, the core column with its end-of-column FIFO,
the trigger table, the event builder, the tree unit with the packer and the monitoring unit in
Verilator and the simulator, 63 two-column top-level tests on a flat Verilator model (8 of them in the
tree format), 11 two-column tests in the simulator (nine copies with the region buffer checker bound,
the two-column stress run and the testbench self-test), and 37 full-matrix tests on one Verilator
model of the 32-column chip: 22 top-level tests and the 15 target and stress runs, 6 of them in the
tree format.

The full-matrix model is built once per `make test`, and each run gives it its seed and its random
start state. The core column is verilated once as a hierarchical block. The checkers of
`dv/tb/tb_chip.f` (periphery and end-of-column FIFOs) are bound in the top, and the core column
checker of `dv/tb/tb_chip.lroc_ccol.f` is bound inside the block. A checker bound into the core
column from the top's file list breaks the build, because the top is verilated against the block's
generated wrapper, which has only the block's ports. The bind's connections to the column's internal
nets then become implicit one-bit nets, and their width warnings stop the verilation, while the
block's own verilation with the same bind passes. The test runner therefore adds a list
`NAME.BLOCK.f`, next to the top list `NAME.f`, to the verilation of block `BLOCK` alone. With a
second drain grant planted in a copy of the core column, `top_random_traffic` failed on this model
at `a_one_grant` of the core column checker. The periphery checkers alone also built and linked with
the full matrix, and ran `target_first_block_auto1` in about the CPU time of the unchecked model. A
two-column hierarchical model with the same checkers also built, linked and passed
`top2_readout_windows`, so an earlier failure of such a model to link did not recur.

The region buffer checker is not bound in the full-matrix model. Bound in all 12,288 regions, it
made `target_first_block_auto1` take more than 830 s of CPU time against 58 s without it (the run
was stopped there), and the block's compile 685 s against 233 s. It is bound in the nine
two-column copies (`top2_sim_`) and the two-column stress run in the simulator, and in the region
and core column unit tests.

`make test` builds one Verilator model per top, file list and build arguments. Builds and runs
share `NPROC` slots, one per core by default, so the runner never starts more jobs than the machine
has cores, and a job starts whenever a slot is free and its memory fits. A free slot goes to a
waiting build step first, the model whose tests have the most time in their limits first, and
otherwise to a run. A build takes one slot to
verilate and up to a quarter of the slots to compile, but a compile takes only the slots that are
free, so it never waits for slots and never holds one back from a run. Runs whose model is built, or
that need none, start longest time limit first. The simulator compiles each of its tests for
itself, because its random start state needs a compile per run, and it simulates each test on one
thread. `build/test/times.txt` lists the wall and CPU seconds and the peak memory of every build and
run.

The memory rule takes the peak resident memory of each kind of job, measured by the runner, and
starts a job only while its peak and those of the running jobs fit in nine tenths of the memory.
The largest peaks of the two runs below and the values of the rule are listed in the table.

| Job | Largest peak measured (MB) | Rule (MB) |
|---|---|---|
| Verilation (core column unit bench) | 1,248 | 1,400 |
| One C++ compile job (core column unit bench compiled as one file, on two cores) | 3,697 | 4,000 |
| Verilator run (`target_trailer`) | 161 | 200 |
| Simulator run, two core columns or a unit (`top2_sim_readout_random_21`) | 1,641 | 1,800 |
| Simulator run, full matrix (none in the list, `top_smoke` measured alone) | 2,240 | 4,096 |

With 23 GB of memory the 8-core machine can hold a simulator run in every slot at once, and up to
five compile jobs. The two-core run still had 2,600 MB for a compile job, which on two slots held
back no job.

A `bash .ci/run` of the release 1.1 RTL and test list (commit `367d70b`) from a clean clone, held to
cores 2 to 7 of the 8-core machine with `NPROC=6` while synthesis, layout and netlist checks of the
same RTL ran on those cores too, passed every stage. Its figures are below. Its coverage stage ran
with the end-marker exclusion still at the lines it had before that commit, so `make coverage` was
run again on the same test data with the exclusion at its lines, with the figures given here.

| Quantity | Figure | Target that measured it |
|---|---|---|
| Lint, elaboration check and proofs | 54 s, 12 s and 91 s | `make lint`, `make elab`, `make formal` |
| Tests, 237 passed and 0 failed | 1,708 s, with 5,200 s of CPU time in the runs and 2,969 s in the 9 builds | `make test` |
| Coverage | 1,817 of 1,817 lines and 775 of 775 branches (100.0%), one range excluded, 79 of 79 cover points hit, 159 instrumented runs | `make coverage` |
| Planted faults, all 38 rows | 174 s, 35 killed and 3 proved equivalent | `make mutants` |

The CPU time of its test runs falls into the groups below. The longest builds are the two-column
model (1,033 s of CPU time) and the core column unit bench (813 s), and the longest runs are
`target_trailer` and `target_tree_trailer`.

| Group | Runs | CPU time (s) |
|---|---|---|
| Full-matrix tests, target and stress runs in Verilator | 37 | 3,429 |
| Unit tests in Verilator | 96 | 671 |
| Two-column tests in Verilator with coverage | 63 | 595 |
| Two-column tests in the simulator, with the stress run and the self-test | 11 | 439 |
| Unit tests in the simulator | 30 | 67 |

A `bash .ci/run` of the same 237 tests from a clean clone, held to cores 0 and 1 of the 8-core
machine (`taskset -c 0,1` with `NPROC=2`) while other work ran on the remaining cores, passed every
stage in 73 minutes (4,378 s), within the 90-minute aim for a 2-core machine. It ran on commit
`341965b`, whose builder differs from the release only in the item stage register of section 3.6 of
`doc/design.rst`, with the same tests. Lint took 47 s, elaboration 10 s, the proofs 106 s, the
tests 3,944 s (4,935 s of CPU time in the runs and 2,899 s in the builds), coverage 3 s and the
planted faults 268 s (35 killed, 3 proved equivalent).

An earlier `bash .ci/run` of the test list before the tree-format tests (198 tests) from a clean clone,
held to cores 0 and 1 of the 8-core machine (`taskset -c 0,1` with `NPROC=2`), passed every stage in
50 minutes. The stages took the times below.

| Quantity | Figure | Target that measured it |
|---|---|---|
| Lint, elaboration check and proofs | 37 s, 9 s and 82 s | `make lint`, `make elab`, `make formal` |
| Tests, 198 passed and 0 failed | 2,667 s, with 3,111 s of CPU time in the runs and 2,206 s in the 8 builds | `make test` |
| Coverage | 100.0% of the lines and of the branches, 56 of 56 cover points hit, 132 instrumented runs, 3 s | `make coverage` |
| Planted faults, all 30 rows | 201 s, 27 killed and 3 proved equivalent | `make mutants` |
| `bash .ci/run`, whole | 50 minutes (2,999 s) on two cores | `make ci` |

The CPU time of the test runs of that two-core run falls into the groups below. The longest builds are the core column
unit bench (743 s of CPU time) and the two-column model (732 s), and the longest run
`target_trailer` (780 s, against 1,198 s in the simulator before).

| Group | Runs | CPU time (s) |
|---|---|---|
| Full-matrix target and stress runs in Verilator | 9 | 1,645 |
| Unit tests in Verilator | 77 | 493 |
| Two-column tests in Verilator with coverage | 55 | 406 |
| Full-matrix top-level tests in Verilator | 22 | 307 |
| Two-column tests in the simulator, with the stress run and the self-test | 11 | 230 |
| Unit tests in the simulator | 24 | 30 |

## Faults planted for test

`dv/mutants/mutants.tsv` holds 38 one-line RTL faults. They are deliberate test bugs, applied to a
copy of `rtl/` and never to the product. The first 30 were drawn once over all units of release
1.0. Eight more were drawn for the tree format, three per class over the new unit (`lroc_evb_tree`
and its encoder) and one per class over the lines of the block packer that changed since release
1.0, and the table held them before any of them ran. `make mutants` runs the rows of the units
listed in `dv/mutants/enabled.txt`, which holds every unit of the table, so all 38 rows run in CI.
35 rows are killed by their catching tests. The other three change the reset value of a register
that no input sequence can observe (m05 in the trigger table, m16 in the block packer and m20 in the
end-of-column FIFO), and each is proved equivalent to the unchanged unit at its ports by eqy, from a
proof file named in the table. No row is waived. Every catching test is a simulator run
(`top2_sim_`, `trig_sim_`, `ccol_sim_`, `region_sim_` or `tree_sim_`), which compiles in seconds for
each mutated tree. Two of the new rows, both on the encoder's skid register, survived the first
tests tried and are caught by `tree_sim_backpressure`, the simulator copy of the back-pressure test
added for them. See `dv/mutants/README.rst`.

## Releases

Each release below is named by its version and by the subject of the commit it was cut on, a commit
whose own `bash .ci/run` passed. No release is marked in the repository by any other means.

| Version | Commit subject | Adds |
|---|---|---|
| 0.1 | State the CI run time in the README | the full-size top level end to end with no stand-ins: one lane, one-crossing windows and directed hits at known crossings and latencies |
| 0.2 | State the measured CI time in the README | trigger windows, read requests, 64 tags in flight, busy, and the latency and occupancy targets on the full matrix under random traffic |
| 0.3 | State the measured CI figures and the releases in the README | desync detection and resync, tag and bunch checks, scrubbing, clear under traffic and error flags at the top level, with the formal proofs closed and all 30 planted faults in CI |
| 1.0 | Record release 1.0 and the sign-off figures in the README | four lanes, injection, monitoring and readback with every cover point hit, coverage in CI, region-overflow counts under stress, full-chip timing met, the final RTL laid out and routed in all three blocks with every routed netlist proved equal to its RTL, and the netlist checks with the stamp upsets |
| 1.1 | Record release 1.1 and its sign-off figures in the README | the binary-tree hit format beside the region format, with its format bit, header flag, tree unit, model, unit and top-level tests, tree-format targets, proof, cover points and planted faults, and the full-matrix tests on one Verilator model with the checkers bound |

Release 0.3 did not meet every check outside CI: the routed core column's proof was left undecided,
and `make synth` missed `clk_per` by 11.0 ps on the full chip at that release. Release 1.0 passes
lint, elab, formal, test, coverage and mutants in CI, and `make synth`, `make pnr`, `make pnr-equiv`
and `make netlist-checks` on its RTL, with the figures above. Release 1.1 passes lint, elab,
formal, test, coverage and mutants in CI, and on its RTL `make synth`, `make pnr-periphery` (the
region and core column RTL is that of the release 1.0 layout), `make pnr-equiv` of the periphery and
`make netlist-checks`. The open points of both, none of them a known data corruption or hang, are the
known issues below.

## Known issues

Every feature not yet built, test not yet passing and check not yet run is listed here.

- The full chip is not laid out. The wire to the farthest core columns (6.4 mm at an assumed 50 um
  pixel pitch) is covered by two- and three-period windows and multicycle exceptions, which rest on an
  engineering estimate of the buffered wire delay and need M6 and M7 for the control word, the column
  settings and the loss and stall counts (`doc/design.rst` section 7.3). The loss and stall counts keep
  only 100 ps of margin by that estimate. The injection strobe has no balanced distribution across
  the chip yet.
- The synthesis tool's estimate of the layout shows the core column run missing `clk_per` by 53 ps at
  its ports, where the timing report of the same run shows +398.3 ps and the routed column +67.9 ps
  at WC (+117.8 ps in release 1.1).
- The RAM macro of the luminosity banks has one Liberty file in the platform, characterized at
  0.7 V and 25 C, which synthesis (SS) and both layout corners (WC and BC) use as it is, so the
  macro's clock-to-output, setup and hold times are not those of the corners. The platform has no
  layout of the macro either, so it is empty in the periphery's GDS.
- The periphery layout of the release 1.2 RTL with the builder's fix (commit `8843aea`) misses WC
  setup by 15.4 ps, from `col0_loss_sum[0]` into the region-loss counter of column 0, a path padded by
  the hold repair. Registering the loss sums before the add would move the counters' update into the
  cycle in which a register read samples them (phase 2), so it needs the read to add the pending
  loss, and it was not done.
- `make netlist-upset` upsets the 18 voted registers of release 1.1 but not `LUMI_CTRL`, because the
  testbench's upset table does not list it.
- `bash .ci/run` has not been timed on the idle 8-core machine for release 1.1, against the
  30-minute aim. Its run of the suite section on six cores shared with synthesis, layout and netlist
  checks took about 34 minutes over all stages (tests 1,708 s), and on two cores it took 73 minutes.
  The largest costs are the 37 full-matrix runs (3,429 s of CPU time, `target_trailer` and
  `target_tree_trailer` the longest) and the builds of the two-column model (1,033 s) and of the
  core column unit bench (813 s).
- The core column's layout meets timing only because its `clk_per` ports count from the clock at a
  register of the column base, and not from an ideal clock at the port as in `syn/lroc_ccol.sdc`. The
  column's clock tree takes 610 to 1,139 ps at WC across its 470 x 702 um die, so the chip's clock
  distribution must bring `clk_bx` to the column early by about that much, and no chip-level tree
  does so yet (`doc/design.rst` sections 7.2 and 7.4).
- The netlist simulations have no delays, and the full 32-column netlist is not simulated. The
  equivalence proofs of the two-clock units run with the checker's control rule off, so glitches and
  clock crossings are not checked by them.
- In `top2_err_desync` the desync status and count are read before the model's window for the stamp
  check has closed. At a desync interval of 1 a sweep of the stamp check takes three crossings per
  region (2,312 crossings with two columns), while the resync follows the upset after 1,148
  crossings, so those reads accept a mismatch not yet found. That test therefore requires only the
  losses at the resync, and `top2_err_desync_resync` is the one that requires the mismatch to be
  found.
- The formal proofs run at reduced sizes (4 slots for the slot steps and busy, 2 slots and one column
  for the read bound, 4 words for the end-of-column FIFO). The read bound assumes no reset after the
  first crossing, `TIMEOUT` 0, and a builder that takes and ends events within a few cycles. The
  equivalence proof of m05 assumes that resets change only at a crossing edge, as `lroc_rst` makes
  them.
- The region-buffer checker is not bound in the full-matrix Verilator model, where it made a
  target run take over fourteen times its CPU time. It is bound in the two-column simulator runs and
  the region and core column unit tests only (see the suite section). The simulator did not reach the
  first crossing with it bound into 12,288 regions.
- The marker-error flag has no cause that the ports can produce, so no top-level test raises it (the
  builder's unit tests do). `CNT_BUSY` and `CNT_STALL` are compared with the model only where the
  model predicts them.
- A matrix reset that reaches the builder after an event's trailer has been handed to the lanes
  leaves that trailer's flag clear while the slot is still Reading, as interface section 6.4 now
  states. The top-level model accepts either flag for an event read during a reset, so only the
  builder's unit tests check this boundary.
- The simulator marks its random start state as a trial feature in the version used (see
  `tools/README.rst`).
- The `consecutive` test measures up to 24 crossings to the first block of events whose lane was
  still busy with the previous events. The 16-crossing target applies to an idle lane and is met
  there.
- The routed periphery keeps +12.4 ps of WC setup slack with the tree unit, against +47.0 ps in
  release 1.0, and the chip's synthesis keeps +81.3 ps of `clk_per` slack on the trigger table's
  event count path.
- When the builder starts an event cannot be seen at the ports, so the top-level scoreboard accepts
  either hit format for events in flight around a `MODE` write, and requires one format per event and
  a write between events of different formats. The builder's unit tests check the exact event at which
  the format changes.
- Two entries of one region with one tag and window offset are built at the top level only by an
  upset of the region's stamp counter between two of its hits (`top2_tree_stamp`), since a reload
  frees every untagged entry. The tree unit's own tests drive repeated regions directly.
- The tree unit's bench drives the packer's matrix-reset input low and does not check the trailer's
  matrix-reset flag, which the builder's unit tests and the top-level tests check. The interface
  gives no bound on how soon a row ends on an empty column while the header's block is open, so the
  unit bench requires it within 16 cycles, a bound of its own.
