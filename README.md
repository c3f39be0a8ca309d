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
| `dv/tb/` | top-level testbench: clock model, controller, sensor model, lane receiver, reference model, scoreboard |
| `dv/unit/` | testbenches of the region and of the core column with its end-of-column FIFO |
| `dv/checkers/` | bound assertion checkers |
| `dv/mutants/` | drawn RTL faults and the script that runs them |
| `model/` | Murphi models of the slot protocol and the drain pipeline |
| `formal/` | SymbiYosys proofs of the region buffer and the trigger table, with the trigger table's wrapper |
| `doc/` | specification and design documents |
| `tools/` | commands of the synthesis tool and the simulator, with their versions (`tools/README.rst`) |

## Running

The test command is `bash .ci/run`, which checks the tools and runs `make ci` (lint, elab and test).
The targets can also be run one at a time.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 32-column and 2-column builds |
| `make elab` | the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets |
| `make test` | every test in `dv/tests.list`, ending with a line `N passed, N failed` |
| `make model` | the Murphi models (Debian package rumur), outside CI |
| `make formal` | the SymbiYosys proofs, one line per property, outside CI |

## Measured results

The figures below were measured by `make test` on the 32-column matrix and printed by the top-level
tests in their `FIGURE` and `RUN` lines. The first-block figure counts crossings from the last bit of
the trigger frame to the crossing in which the event's first block starts on the lane.

| Quantity | Target | Measured | Tests |
|---|---|---|---|
| First block after the trigger frame, lane idle | 16 crossings or fewer | 11 crossings at most | `top_*` in the simulator |
| Trailer after the trigger frame | 80 crossings or fewer at design occupancy, 1 MHz triggers | 56 crossings at most, in directed traffic only (the design-occupancy run does not exist yet) | `top_*` in the simulator |
| Models of the slot protocol | no error, under five minutes each | `slot_messages` 4,682,468 states in 21 s, `drain_pipeline` 1,436,740 states in 104 s | `make model` |

The suite has 64 tests: 13 region and 12 core-column unit tests in Verilator, the same benches in 20
simulator runs, 13 full-matrix top-level tests in the simulator, 3 two-column top-level tests in the
simulator and 3 full-matrix top-level tests in Verilator. Their cost on an 8-core machine with other
jobs running is given below.

| Quantity | Figure | Target that measured it |
|---|---|---|
| Verilator builds of the three testbenches, in parallel | 437 to 1,307 s, depending on other load | `make test` |
| Full-matrix top-level test in the simulator, compile and run | 17 to 98 s, 15 to 170 crossings per second | `make test` |
| Full-matrix top-level test in Verilator, run only | 3 to 45 s, about 150 crossings per second | `make test` |
| Lint of both builds, and the elaboration check | 37 s and 14 s | `make lint`, `make elab` |

The full-matrix Verilator build verilates each core column once (`--hierarchical`) and shares the
region code between instances (`-fno-gate -fno-dfg`), because a flat build of 12,288 regions takes
about half an hour. Lint uses the same hierarchical setting.

## Faults planted for test

`dv/mutants/mutants.tsv` holds 30 one-line RTL faults drawn once over all units. They are deliberate
test bugs, applied to a copy of `rtl/` and never to the product. `make mutants` runs the rows of the
units listed in `dv/mutants/enabled.txt`, which are those whose own testbenches pass: the region
buffer, the core column and the end-of-column FIFO. Of their 5 rows, 4 are killed and 1 (m20, a reset
value that cannot change behaviour) is waived with its reason. The other 25 rows wait for the
testbenches of their units.

## Known issues

Every feature not yet built, test not yet passing and check not yet run is listed here.

- The event builder has no testbench of its own yet and is run only through the top-level tests.
- The trigger table has a unit testbench (`dv/unit/trig`) with the protocol-model counterexamples as
  directed tests. Its test `trig_timeout_write` fails: a Tagged slot never times out once `TIMEOUT`
  was written to 0 and then to a nonzero value, where the specification has it time out counted
  from the crossing it became Tagged.
- The top-level tests cover automatic mode with one-crossing windows and one lane. Request mode,
  windows of 2 to 4 crossings, read requests, busy and tag wrap, clear, timeout, the hit cap, BCR and
  ECR under traffic, injection, monitoring blocks, desync detection and 2 to 4 lanes are in the RTL
  but not yet exercised by a test.
- The latency and occupancy targets of the requirements (80-crossing trailer over 2,000 triggers at
  design occupancy, no hit loss at design occupancy, exact overflow counts at three times design
  occupancy, no busy at twice design occupancy with four-crossing windows and two lanes) are not yet
  measured, nor is the mean event size.
- `bash .ci/run` took 29 minutes on 8 cores with other jobs running, over the ten-minute aim of
  CI. Most of it is the full-matrix Verilator build, which gets two compile jobs while the unit
  testbenches build beside it.
- `make synth`, `make pnr`, the equivalence checks and the netlist test are not yet written.
- Line and branch coverage is not yet part of CI, and the SymbiYosys proofs run only with
  `make formal`, outside CI. Of the 30 planted faults, 25 are not yet run in CI (see above).
- The trigger-table slot steps, Free exits and emission order are proved only to five crossings from
  reset, and the read-bound proof ends undecided, so `make formal` fails on it (`doc/design.rst`
  section 5). Only two-column and two full-matrix top-level tests have been run with the
  trigger-table checker bound.
- No check yet shows that the three copies of each voted register survive synthesis.
- No test yet applies a reset pulse shorter than a crossing at the top level.
- The simulator marks its random start state as a trial feature in the version used (see `tools/README.rst`).
- The `consecutive` test measures up to 24 crossings to the first block of events whose lane was
  still busy with the previous events. The 16-crossing target applies to an idle lane and is met
  there.
