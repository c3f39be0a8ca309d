=========================
Leominster-ROC design
=========================

1 Units
=======

The design is split into the units below. Each unit is one module in ``rtl/``, except where a unit is
split for size, and library wrappers sit in ``rtl/lib/``.

=============== =========== ========= ============================================================
Unit            Instances   Clock     Function
=============== =========== ========= ============================================================
lroc_rst        1           both      reset synchronizers, stretching, cross-domain resets
lroc_phase      1           both      crossing phase counter locked to a ``clk_bx`` toggle flop
lroc_cmd        1           clk_per   frame alignment, lock, decode, trigger release
lroc_cfg        1           clk_per   triplicated registers, register access, pixel access
lroc_trig       1           clk_per   64 slots, tag bus, request queue, drain sequencing, busy
lroc_mon        1           clk_per   counters, bunch counter, reference stamp, reload, desync,
                                      injection, service blocks
lroc_evb        1           clk_per   header, column merge, row delta, hit cap, trailer, packing
lroc_stripe     1           clk_per   round-robin distribution of data blocks to the lanes
lroc_lane       4           clk_per   block FIFO, service share, idle, scrambler, gearbox
lroc_ccol       N_COL       clk_bx    column base, 384 regions, drain tree, markers, loss sum
lroc_region     384/column  clk_bx    synchronizers, leading edges, ToT, pixel configuration
lroc_rbuf       1/region    clk_bx    stamp counter, six entries, expiry, tagging, drops
lroc_eoc        N_COL       both      hit FIFO and marker queue across the 10:1 boundary
=============== =========== ========= ============================================================

2 Timing between the domains
============================

2.1 Phase
---------

``bx_phase`` counts 0 to 9 in ``clk_per`` and is 0 in the cycle that starts at a ``clk_bx`` edge. It
is formed by ``lroc_phase`` from a toggle flop in ``clk_bx`` and keeps counting through a matrix
reset.

2.2 Crossing the boundary
-------------------------

Every path between the domains starts and ends at a flop and meets one ``clk_per`` period. A
``clk_per`` flop that feeds ``clk_bx`` logic is updated at the end of phase 8 at the latest
(``LROC_PHASE_CW``) and holds its value until the ``clk_bx`` edge has captured it. A ``clk_bx`` flop
is seen by ``clk_per`` logic from phase 0 of the crossing after its edge.

2.3 Control word
----------------

The periphery writes one control word per crossing. Its fields come from three units: the tag bus and
tag operation from ``lroc_trig`` (bits 17:0), the stamp reload from ``lroc_mon`` (bits 28:18) and the
configuration access from ``lroc_cfg`` (bits 54:29). Each unit updates its fields at the end of phase
8 of crossing ``c`` and holds them for one crossing. The column base registers the word at the edge
that starts crossing ``c + 1``, and the regions evaluate it during ``c + 1``. The field layout is in
``lroc_defs.vh``.

A drain operation starts a drain: the column base holds the drain tag and drains until no entry of the
tag is left. Drop operations act in the one crossing in which the regions evaluate them.

2.4 Fixed delays
----------------

The following delays are fixed and are what the effective latency of ``L + 4`` rests on.

================================================ ==================================================
Event                                            Crossing
================================================ ==================================================
Discriminator rises                              ``h``
Region allocates the hit, stamp of ``h + 2``     ``h + 2`` (two synchronizer flops, edge flop)
Trigger frame bit of crossing ``t``              ``t``
Trigger released by ``lroc_cmd`` (phase 2 pulse) ``t + 5``
Tag-bus word written into the control word       ``t + 5``, end of phase 8
Tag-bus word evaluated by the regions            ``t + 6``
Expiring stamp in ``t + 6``                      stamp of ``t + 6`` minus ``L + 4`` = stamp of ``h + 2``
================================================ ==================================================

3 Internal interfaces
=====================

3.1 Command decoder outputs
---------------------------

Every command output of ``lroc_cmd`` is a one-cycle pulse in phase 2 (``LROC_PHASE_CMD``) of the
crossing in which the command takes effect. At most one trigger is released per crossing. The
dropped-frame pulse can occur up to three times in one crossing (phases 2, 4 and 6), once for each
dropped frame, aborted write or loss of lock, and the counter counts every cycle it is high.

3.2 Column and end-of-column FIFO
---------------------------------

The column writes hit words and end markers into its FIFO with ``valid``/``ready`` in ``clk_bx``. A
hit word holds region row, region column, hit map, four ToT fields and the window offset. A marker
holds the tag, the column's hit count for the tag and the count of the tag's entries freed by a drop
of the tag while it drained. ``done`` is high for one crossing, the crossing after the marker was
written. ``stall`` is high in every crossing in which a grant was held back by a full FIFO.
``loss_sum`` is the column's sum of region losses of one crossing, registered every crossing after a
fixed pipeline delay.

The read side presents a registered head word and marker in ``clk_per`` with ``valid``/``ready``
(show-ahead). It accepts a pop at least every second ``clk_per`` cycle. Both pointers are reset by
either reset and the FIFO reads as empty while either reset is asserted.

3.3 Region and column base
--------------------------

The column base registers the control word and drives the 384 regions. For each region it provides
the tag bus, the drop operation, the reload, the drain state (active and tag), a one-hot drain grant,
write enables per pixel with the write data, and a read select. Each region returns a drain request,
its drain record (hit map, four ToT fields, window offset) of the lowest requesting entry, its loss
count and drop count of the crossing, and its read data, which is zero unless the region is
selected. The column base combines requests with a fixed-priority tree (region row, then region
column), and the records and read data with AND-OR trees.

3.4 Trigger table and event builder
-----------------------------------

``lroc_trig`` offers the event at the builder's queue pointer when its slot is Reading, as a
descriptor (event count, bunch count, tag, effective window, header flags) with ``valid``/``ready``.
The builder answers with ``ev_done`` when the trailer is written into the block stream, and with
``cap_drop`` when the hit cap is reached. The table answers a matrix reset with ``ev_close`` (close the
event being built at once) and holds ``ev_mreset`` high for an event that was in the table during a
matrix reset.

3.5 Configuration and monitoring
--------------------------------

``lroc_cfg`` owns addresses 0x00 to 0x1F and forwards every other access to ``lroc_mon``, which answers
a read in the next cycle. A stamp check request from ``lroc_mon`` accepted by ``lroc_cfg`` in crossing
``a`` is evaluated by the regions in ``a + 1`` and answered in ``a + 2`` with the stamp of ``a + 1``.
Register blocks pass from ``lroc_cfg`` through ``lroc_mon``, which merges them with monitoring blocks
into one service stream for lane 0.

4 Protocol models
=================

4.1 Models
----------

The slot protocol is model-checked in Murphi by ``make model`` (outside CI). The two models are listed
below, with what each leaves out given at the top of its file.

====================== ================================================ ============================
Model                  Scope                                            Result of ``make model``
====================== ================================================ ============================
``slot_messages.m``    Messages: trigger, window tagging, read request, No error, 4,682,468 states
                       timeout, clear, drain, drop, emission and both
                       resets, at 2 slots and 2 columns of 2 entries
``drain_pipeline.m``   Crossing by crossing: control word pipeline,     No error, 1,436,740 states
                       done collection, end-of-column queues, at 2
                       slots and 2 columns of one entry
====================== ================================================ ============================

Both check that no entry holds the tag of a Free slot unless a drop covering that tag is already in
the control pipeline, that events leave exactly once and in request order, and that nothing
deadlocks.

4.2 Counterexamples and decisions
---------------------------------

The counterexamples found while the models were written, and the decisions they forced, are listed
below. Each has a directed test in the trigger-table testbench: ``trig_window_stages`` (1),
``trig_early_drain_reset`` (2), ``trig_clear_before_drain`` (3), ``trig_cap_after_drain`` (4) and
``trig_clear_entries`` (5).

== =================================================================== ==================================================
#  Counterexample                                                      Decision
== =================================================================== ==================================================
1  Trigger A with a one-crossing window, trigger B with a longer       Window completions sit in three stages (end, next,
   window in the next crossing, any release in the crossing after:     due), and the due stage is loaded before a takeover
   B's takeover overwrote A's completion and A stayed Pending.         loads the stage behind it.
2  A slot drained early (queued while Pending), then a matrix reset:   A completion that finds a slot no longer Pending is
   the completion timer later found a Free slot.                       ignored. The event closes with the matrix-reset
                                                                       flag and its tag can be used again.
3  A builder that starts an event on Requested hangs when a clear      The builder starts an event only when its slot is
   frees the slot before its drain starts.                             Reading (interface 5.9).
4  A cap drop issued after the capped event's drain ended hits a       A cap drop is issued only while the capped event
   reused tag.                                                         drains, and is discarded once every column is done.
5  Right after a clear, entries still hold the tag of a slot that is   Accepted: the drop in crossing ``F+6`` removes them
   already Free, for one crossing.                                     (interface 5.8), and the invariant allows it.
== =================================================================== ==================================================

5 Formal proofs
===============

5.1 Setup
---------

``make formal`` runs SymbiYosys on the files in ``formal/``, one ``.sby`` file per property, outside
CI. Every proof reads the RTL as it is, with sizes reduced through the ``ifndef`` macros of
``lroc_defs.vh``, and proves the ``FORMAL`` forms of the assertions in the bound checkers. The
simulators check the concurrent forms of the same properties. A proof that fails, ends undecided or
times out fails the target, and the target prints one line per proof with its result, mode, depth and
engine. A proof that passed runs again only when a source changes.

The region-buffer proofs run on one ``lroc_region`` at full size (six entries, 9-bit stamps, 6-bit
tags). Every input is free after a reset in the first crossing, so the latency, tag bus, tag
operations, reloads, masking and drain signals take any value in any crossing.

The trigger-table proofs run on ``lroc_trig`` inside ``formal/lroc_trig_ftop.sv``. The wrapper
supplies a phase count that starts at any value, resets that change only at a crossing edge with the
periphery reset asserted in the first crossing, commands only in phase 2, register values that
change only with a command, and two models. The column model raises ``done`` for one whole crossing,
once per drain and column, from the second crossing after the drain was written, and forgets the
drain on a matrix reset. The builder model ends or caps only an event that it has taken. Both models
may wait for ever, except in the read bound.

A proof may carry a helper assertion of its unit when induction needs one, and the helper is proved
with it.

5.2 Read bound
--------------

The read bound is proved on 2 slots and one column under the following assumptions, which the
wrapper makes with ``LROC_FORMAL_LIVE``:

* no reset after the first crossing, and ``TIMEOUT`` is 0;
* the column raises ``done`` in the second crossing after the drain was written;
* the builder takes an offered event by the second cycle of the offer, and ends it by the third cycle
  after taking it.

The checker counts the crossings in which each slot is Requested, and asserts that no count exceeds
``LROC_READ_BOUND`` while every drain has closed within ``LROC_DRAIN_BOUND`` crossings and no matrix
reset has occurred. The proof uses 2 and 8 crossings. In simulation the bounds default to 2,400
crossings per drain and ``64 * 2,402`` crossings.

5.3 Results
-----------

The proofs and their results from ``make formal`` are listed below. A bounded proof found no failure
within the given number of ``clk_per`` cycles from reset (ten to a crossing). The two reach runs cover
the cases that the proofs depend on (a tagged entry, a grant, a drop, a loss and a full buffer, and a
built event, a timeout, busy, a lost trigger and a request-mode event) to show that the assumptions
leave them reachable.

== ==================================== ============== ========================= ================ ==========================
#  Property (assertions)                Proof          Unit and size             Engine           Result
== ==================================== ============== ========================= ================ ==========================
1  Entry never Free and Tagged          entry_state    ``lroc_region``, one      smtbmc yices,    Proved
   (``f_state_legal``, ``f_free_view``,                region, full size         k-induction 4
   ``f_tagged_no_hit``)
2  Tag only inside the window           tag_window     as 1                      as 1             Proved
   (``f_tag_window``, ``f_tag_taken``,
   ``f_tag_dropped``)
3  Hit drained once, dropped or         hit_once       as 1                      as 1             Proved
   counted (``f_grant_free``,
   ``f_grant_once``, ``f_drop_count``,
   ``f_loss_count``)
4  Slot steps of interface 5.4          slot_step      ``lroc_trig``, 4 slots,   smtbmc bitwuzla, No failure in 50 cycles
   (``f_slot_step``)                                   2 columns                 bounded
5  Free left only by a trigger          leave_free     as 4                      as 4             No failure in 50 cycles
   (``f_leave_free``)
6  Events offered in request order      emit_order     as 4                      as 4             No failure in 50 cycles
   (``f_order``, ``f_ev_reading``,
   ``f_ev_hold``)
7  Busy from its two conditions         busy_rule      as 4                      abc pdr          Proved
   (``f_busy_rule``, ``f_busy_edge``)
8  Requested slot read within 8         read_bound     ``lroc_trig``, 2 slots,   abc pdr          Undecided,
   crossings (``f_read_bound``)                        1 column                                   stopped after 1,500 s
-- Region cases reached                 region_reach   as 1                      smtbmc yices,    All 5 reached
                                                                                 cover 12
-- Trigger-table cases reached          trig_reach     as 4                      smtbmc bitwuzla, All 5 reached
                                                                                 cover 60
== ==================================== ============== ========================= ================ ==========================

The slot steps, Free exits and emission order depend on the request queue and the timeout list, which
are held in arrays. Neither the property-directed engine nor induction closed on them in the five to
fifteen minutes tried at 2 and 4 slots, so they are proved to a depth of five crossings from reset.
The read bound was left undecided by the property-directed engine, so it fails ``make formal``. The
concurrent forms of all eight properties passed in the top-level tests that were run with the
trigger-table checker bound (the three two-column tests, ``top_smoke`` and ``top_reset_matrix``), and
in the region and core-column tests.

6 Coverage
==========

6.1 Measurement
---------------

``make coverage`` measures line and branch coverage of ``rtl/`` in Verilator, outside CI. It builds
four models with line and user coverage: the region, core-column and trigger-table testbenches, and a
flat two-column model of the top-level testbench (``-GN_COL=2``) with the checkers of
``tb_matrix.f``. The unit tests of ``dv/tests.list`` run as listed. The two-column tests of the
simulator run on the two-column model, except five of the six seeds of the random readout test, which
added no line or branch in a run with all of them. The coverage files of the tests are merged with
``verilator_coverage``, and the figures are given per RTL file and in total.

A line is counted when a statement in a procedural block or an arm of a condition covers it.
Continuous assignments without a condition carry no point in Verilator. Every arm of an ``if``,
``else if``, ``case`` item and ``?:`` is a branch, the implicit ``else`` of an ``if`` included. A
point that several instances, parameter sets or models share is counted once, and is hit when any of
them hit it.

The target fails when line or branch coverage is below 90%, when a test fails, when a cover point is
not hit or when an exclusion matches no point. It prints a ``FIGURE`` line with both totals and writes
the missed lines and branches to ``build/coverage/report.txt``, with annotated sources beside it.

The models are compiled without C++ optimization, which takes the two-column build from about 16 to
4 minutes and halves its run speed. The region-buffer checker is left out of the two-column model,
because it slows the 768 regions down about tenfold, and runs in the region and core-column tests.
The two-column model is flat, so the stamp upsets of the desynchronization tests run in it
(``LROC_TB_FLAT``).

6.2 Results
-----------

The figures below come from one run of ``make coverage`` with 98 tests on four models. It took 30
minutes on 3 cores of a shared machine, of which the four builds took 10.

=========================== ============= ======= ============= =========
File                        Lines         Line %  Branches      Branch %
=========================== ============= ======= ============= =========
``lroc_evb.v``              150 / 150     100.0   32 / 34       94.1
``lroc_mon_cnt.v``          15 / 15       100.0   11 / 12       91.7
the other 25 files          1,396 / 1,396 100.0   592 / 592     100.0
Total                       1,561 / 1,561 100.0   635 / 638     99.5
=========================== ============= ======= ============= =========

The three missed branches are saturation arms of 16-bit counters, which no test runs long enough to
fill. They are listed below.

=================== ===== ====================================================================
File                Line  Arm
=================== ===== ====================================================================
``lroc_evb.v``      321   Truncated count saturates when a column's dropped hits are added
``lroc_evb.v``      327   Truncated count already at its maximum when a capped hit is dropped
``lroc_mon_cnt.v``  64    Column loss counter saturates
=================== ===== ====================================================================

6.3 Exclusions
--------------

Each exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the line range and the
reason. There is one.

=================== ======== ==================================================================
File                Lines    Reason
=================== ======== ==================================================================
``lroc_evb.v``      312-318  Foreign end-marker arm. The matrix drains one event at a time, so
                             every end marker carries the tag being built (interface section 5.9)
=================== ======== ==================================================================

Without it, line coverage is 1,561 of 1,566 and branch coverage 635 of 639.

6.4 Cover points
----------------

The cover points are concurrent ``cover property`` statements in the bound checkers. Verilator counts
them into the coverage files, and the target reads them from there. The region-buffer points are
reached in the region and core-column tests, and the trigger-table points in the trigger-table and
two-column tests.

============================ ============================================================== =======
Cover point                  Case                                                           Hits
============================ ============================================================== =======
``c_expiry_five_tagged``     Trigger in the crossing an entry expires, other five Tagged    2
``c_tot_at_expiry``          ToT counter still running in the crossing its entry expires    2,154
``c_buffer_full``            All six entries in use                                         68,418
``c_hit_lost``               Region hit lost                                                7,416
``c_tagged_dropped``         Tagged entry dropped                                           283
``c_drain_grant``            Entry granted to the drain                                     5,953
``c_busy_last_slot``         Busy with 63 triggers in flight                                4,757
``c_tag_wrap``               Trigger takes tag 63, so the next tag wraps                    688
``c_clear_in_flight``        Clear with triggers in flight                                  1,204
``c_ecr_in_flight``          Event-counter reset with triggers in flight                    592
``c_cap_drop``               Hit cap reached                                                8,156
============================ ============================================================== =======

The ``c_tot_at_expiry`` count comes from the region tests alone, run after the point was redefined.
The command decoder, monitoring and event builder carry no cover points yet, so lock loss inside a
trigger frame and a bunch-counter reset with triggers in flight are shown by their tests only.
