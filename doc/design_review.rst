==========================
Leominster-ROC plan review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and
again later by reading the plan against the requirements. Each row below gives a failing case that
held for the plan, its severity, the fix, and the test or run that covers it. A row whose test does not
exist yet says so.

1.1 First review
----------------

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Request mode, four-crossing window, request while Pending: the drain could start before the window's last tag-bus word, or never.
     - high
     - Queued bit per slot. A slot queued while Pending becomes Requested when the window completes. Drains start only on Requested.
     - Message model ``slot_messages`` (``make model``). ``trig_request_window`` (request one to eight crossings after release, four-crossing window, a hit in every window crossing). ``top2_readout_request_pending``, ``top2_readout_request_drain``.
   * - 2
     - Timeout drop in the control pipeline while a request for the same tag arrives: hang, or a reused tag out of order.
     - high
     - Dropping state. A request that finds Dropping is refused and counted. Free once the drop reached the matrix.
     - Message model ``slot_messages`` (``make model``). ``trig_request_timeout`` (request from two crossings before the timeout to six after it, then the tag again). ``top2_readout_timeout``, ``top2_readout_slot_reuse``.
   * - 3
     - Request mode, one stale unrequested event: the tag counter wraps onto its slot with busy low.
     - high
     - Busy also while the slot of the next tag or the one after it is not Free. Controller obligation in interface 5.5.
     - ``trig_wrap_stale`` and ``trig_wrap_full`` in the trigger-table bench. ``top2_readout_busy_next_tag``, ``top2_readout_busy_full``.
   * - 4
     - Clear in the second crossing of a four-crossing window: later words tag entries with a freed tag.
     - high
     - Clear ends every open window in the crossing it takes effect (interface 5.8).
     - ``region_drops`` (DROP_ALL_BUT while a window tags entries). ``trig_clear_window`` (clear one to seven crossings after release, then the tag again).
   * - 5
     - Matrix reset alone mid-event: markers erased, builder hangs.
     - high
     - Both end-of-column pointers reset together and read empty during either reset. The event being built is closed, other started drains are repeated.
     - ``top_reset_matrix``. ``trig_matrix_reset`` covers the table's side.
   * - 6
     - Hit cap 32 with 200 noisy entries in one column: the cap bounds no latency.
     - medium
     - The cap drops the tag in the regions, dropped counts return in the end markers and the trailer.
     - ``trig_cap_then_event`` checks the drop and the next drain at the table. ``top2_err_hit_cap``: a capped event of 60 hits sends 6, and the next event's first block leaves within 16 crossings of its frame.
   * - 7
     - One-crossing event closed on block boundaries averages about 216 bits, over 200.
     - high
     - Back-to-back packing, ToT of fired pixels only, hold of a partial block (interface 6.5).
     - ``target_trailer``, which prints the mean event size at the default hold and its lane share.
   * - 8
     - 63 requests at twice occupancy, four-crossing windows: a 64-word FIFO stalls the columns.
     - medium
     - 64-entry marker queue and 128-word hit FIFO per column, stall kept as a counted backstop.
     - ``ccol_fifo_full``. ``target_queue``: 63 events at twice design occupancy with four-crossing windows, requested in a shuffled order once all are Tagged, with no stall counted.
   * - 9
     - Full-matrix target runs overrun the CI time.
     - high
     - Sparse models, one full-matrix build configured at run time, target runs as parallel jobs.
     - The ``target_*`` runs, started longest limit first by ``make test``, which counts builds and runs
       against the cores. Build and run CPU times in the README, which lists the 2-core CI time as a
       known issue.
   * - 10
     - Builder read loop is about 19 logic levels at 400 MHz.
     - medium
     - Registered end-of-column heads and marker status.
     - ``make synth`` on the full chip meets ``clk_per`` by +101.8 ps, with no end-of-column FIFO among the worst paths once each FIFO gates its outputs from a read-side reset flop of its own. ``make pnr``: the two-column periphery meets setup at WC by +47.0 ps after layout.
   * - 11
     - Two-column layout of about 0.7 million cells has no stated run time.
     - low
     - Size and run time to be stated in the README.
     - ``make pnr`` lays out the two-column build in three blocks (region of 1,368 cells, core column of 15,113 cells around 384 region macros, periphery of 86,991 cells), in 243 s, 955 s and 290 s of flow time on four cores, as the README states.

1.2 Second review
-----------------

The cases found by reading the plan a second time are listed below.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A clear between an event's header and the start of its drain frees the slot, no drain is issued and the builder waits for ever.
     - high
     - The builder starts an event only when its slot is Reading. A drain start that meets a clear in one crossing does not start (interface 5.9, 10).
     - Message model ``slot_messages`` (a builder that starts on Requested fails it). ``trig_clear_before_drain`` and ``trig_clear_drain_start`` (clear or matrix reset from one crossing before the drain start to two after it).
   * - 2
     - An automatic injection trigger takes a tag the controller does not count, and tag adoption moves the event count by 63 instead of -1.
     - high
     - The injection trigger takes the next tag and count in its release crossing and the controller counts it (interface 5.11). The adoption difference is signed (interface 5.3).
     - ``top2_svc_inj_counted`` (the controller counts the injection trigger and the next command trigger matches) and ``top2_svc_inj_uncounted`` (adoption of a tag one behind gives the event count minus one).
   * - 3
     - Synthesis can merge the three copies of a voted register into one flop, with every check still passing.
     - high
     - The copies are marked to be kept. A count of the copies in the netlist and an upset test on the netlist are needed.
     - ``make synth`` counts three kept flops for each of the 172 voted bits in the chip netlist. ``make netlist-upset`` upsets one copy of each voted register in the synthesized two-column netlist in mid-traffic and checks the correction and its count against the model.
   * - 4
     - Hits erased by a matrix reset vanish from events triggered after it, with no flag.
     - medium
     - Gap flag in the header of every trigger whose window starts before the stamps were valid again (interface 3.2, 6.2).
     - ``top_reset_matrix``, ``top_reset_periphery``, ``top2_err_reset_matrix`` and ``top2_err_reset_periphery`` check the gap flag against the reference model.
   * - 5
     - A stamp reload that corrects a region moves its stored hits into another event, and the desync flag has already cleared.
     - medium
     - A reload that changes a region's stamp frees its untagged entries and counts them as losses. Desync stays set for one effective latency after the reload. A latency write frees every untagged entry and sets the gap flag (interface 8.3).
     - ``region_reload``, ``top2_err_desync_resync`` (upset stamp, resync by BCR, losses counted, desync status held one effective latency), ``top2_err_desync_reload`` (a stamp upset that a BCR mends before any check is never counted) and ``top2_err_latency_write``.
   * - 6
     - A periphery reset pulse shorter than a crossing is never seen by the matrix domain.
     - high
     - Reset pins are caught by asynchronously cleared flops in ``clk_bx`` and every internal reset lasts at least two crossings in both domains (interface 3.2).
     - ``top2_err_short_reset_per``, ``top2_err_short_reset_bx``, ``top_err_short_reset_per`` and ``top_err_short_reset_bx`` (a 1 ns pulse between clock edges on each pin).

1.3 Tree format review
----------------------

The plan of the tree-record format was reviewed in the same way before its design work. The findings
are numbered on from the first review and listed below.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 12
     - Lane idle, four-crossing window, the first row of the first column hit in all four regions in all four crossings: 16 words drain one per crossing and the row ends only with the 17th, so the header's block leaves about 18 crossings after the frame.
     - high
     - While the block that holds the header is open and no record is on its way, a row also ends whenever its column has no further word waiting. A row and offset can then appear in several records, the later with row delta 0 (interface 6.6).
     - ``target_tree_first_row`` (the directed 16-word first row on the full matrix) and the four ``target_tree_first_block_*`` runs. ``tree_row_ends`` and ``evb_tree_col_empty`` require the early row end and its first record in the header's block.
   * - 13
     - A stamp upset and a BCR reload leave two entries of one region with one stamp. Both take the same tag and offset, the second word is ORed into the accumulator, and one hit vanishes while the trailer counts two.
     - high
     - Each offset accumulator keeps a region-present vector, and a word of a region already present ends the row. The proof ``tree_count`` shows that no record holds a region twice.
     - ``top2_tree_stamp`` (forced stamp offset and BCR reload with hits on both sides, compared with the model), ``tree_row_ends`` and ``tree_windows`` (repeated region), ``make formal`` (``tree_count``).
   * - 14
     - A periphery reset with two accumulators full flushes records into a packer in reset, or after the reset with no header in front of them.
     - medium
     - A periphery reset clears the accumulators, the held word and the encoder pipeline and emits nothing (design 3.7).
     - ``top2_tree_reset_periphery`` (reset in the middle of a row, trigger in the first crossing after it), ``tree_reset_periph`` and ``tree_sim_reset_periph`` (reset with a row held, the block stream stalled and a two-part record waiting, header offered in the first cycle after).
   * - 15
     - The plan gave 4 code bits for a single pixel. Pixel 15 codes as 10 10 10 10, 8 bits.
     - low
     - 4 to 8 code bits, 6 on average, and records of 14 to 110 bits (interface 6.6).
     - ``tree_all_maps`` (all 65,535 maps against the bench's model with random ToT) and ``tree_lengths`` (14-, 102- and 110-bit records).

1.4 Luminosity counts review
----------------------------

The plan of the region hit counts for luminosity was reviewed in the same way before its design
work. The findings are numbered on from the tree format review and listed below.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 16
     - Counting disabled and enabled again while bank A is still read out: the enable swept both banks, so most data blocks of the announced nibble went out as zeros with no flag, and the sweep fought the readout for the bank's single port.
     - high
     - On enable only the bank that is not being read out is swept, and the first nibble starts in it. The readout completes and clears its own bank (interface 10.5).
     - ``lumi_enable_readout`` and ``lumi_sim_enable_readout`` (disable and enable in mid-readout, every bin of the nibble in readout compared with the model), ``top2_lumi_enable``, and the proof ``lumi_banks`` (sweep, accumulation and readout never share a bank).
   * - 17
     - ``ORBIT`` raised from 1,000 to 3,564 in mid-nibble: the readout covered only the words of the latched orbit length, so the higher bins stayed in the bank and were added, unflagged, to a later nibble.
     - high
     - The readout covers the words up to the highest bunch count of the nibble, and the header gives that number of bins (interface 10.2, 10.4).
     - ``lumi_orbit_change`` (``ORBIT`` raised and lowered in mid-nibble, the following nibbles of both banks compared), ``lumi_orbit_full`` (the case above, 1,000 raised to 3,564 and lowered back), ``top2_lumi_orbit``, and the proof ``lumi_bins`` (bins at or above the bin count are zero, and a nibble starts in an all-zero bank).
   * - 18
     - The bin was defined by the bunch count that a trigger for the hit would carry, which is that of crossing h + L, while the datapath binned by the count of crossing h, so the histogram was rotated by L and moved with every latency write.
     - medium
     - The bin is the bunch count of the hit crossing itself, and the interface states that a hit of crossing h read out at offset 0 carries bcnt(h + L) in its header (interface 10.1).
     - ``top2_lumi_latency`` (two latencies, bins from the model's definition), and every ``top2_lumi_*`` test and ``target_trailer``, whose model bins by the hit crossing.
   * - 19
     - A BCR moves the bunch count by 2 while counts arrive D crossings late: the flag went to the nibble before the one that counted the short orbit, which counted as one of 16 orbits under an unflagged header.
     - medium
     - Every event that marks a nibble travels with the counts, delayed by D = 8, and nibbles end on the delayed stream's orbit starts. A BCR that moves the count marks the last crossing of the orbit it cut (interface 10.3).
     - ``lumi_bcr_boundary`` (a BCR at each of the 8 crossings before a nibble boundary, cover points ``c_lumi_bcr_short_1`` to ``_8``), ``lumi_sum_marks_2`` and ``lumi_sum_sim_marks`` (marks against the bunch counter's model), and ``top2_lumi_bcr``.

1.5 Chip-ID addressing review
-----------------------------

The plan of the chip-ID addressing was reviewed in the same way before its design work, with the
released interface as well. The findings are numbered on from the luminosity review and listed below.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 20
     - Two chips, ``INJ_CTRL[0]`` set on one and clear on the other by addressed writes, or two coarse delays, then a broadcast injection. Only one chip releases the automatic trigger, or the two release it in different crossings, so the next trigger frame's tag is right for one chip only. The other flags a false tag error and adopts, and a later trigger can be lost and an event count repeated.
     - high
     - ``LATENCY``, ``INJ_CTRL``, ``INJ_DELAY`` and ``INJ_WIDTH`` are line registers, written only by writes addressed to 15. A chip is left out of an injection by its pixel injection enables alone (interface 4.5).
     - ``two_inject`` (automatic triggers with only one chip's pixels enabled, no tag error on either chip, and line-register writes addressed to one chip ignored by both), ``cmd_line_registers`` (each line register written to the own ID, another ID and 15) and ``top2_chip_line_registers``.
   * - 21
     - One chip's periphery is reset while the other runs at tag 37. The reset chip restarts at tag 0, the next broadcast trigger carries 37, and the reset chip flags a tag error and moves its event count by -27, so its events disagree with the line until the next ECR.
     - medium
     - The first command trigger after a periphery reset takes the frame's tag without a check and without moving the event count. ``STATUS`` bit 5 shows that tags are checked again. The interface gives the rejoin sequence of broadcast line-register writes, addressed writes, ECR and BCR (interface 4.6).
     - ``two_rejoin`` (one chip reset in mid-traffic, an access in the first crossing the decoder takes after it, the headers of both chips equal to the controller's counts after the sequence), ``top2_chip_rejoin``, ``cmd_first_trigger`` and ``cmd_reset_access``.
   * - 22
     - An upset of the chip-ID register in the cycle in which a write addressed to another chip is compared makes this chip execute it, and its voted ``LATENCY`` keeps the wrong value.
     - low
     - The ID is taken at the end of a periphery reset into a majority-voted register with write-back, and its corrections are counted (interface 4.5, 9.1).
     - ``two_chip_id_upset`` (one copy upset while a write to the other chip is compared, and under traffic), ``top2_chip_id_upset``, and ``make netlist-upset``, which upsets one copy of the chip ID on the synthesized netlist.

1.6 Merging input review
------------------------

The plan of the merging input was reviewed in the same way before its design work, with the released
interface as well. The findings are numbered on from the chip-ID review and listed below.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 30 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - B (ID 5) and A (ID 12) tagged, A forwarding B. B's periphery is reset, its tagged setting returns to 0, and its first untagged header block reads 1100 in bits 63:60, so the receiver appends it to chip 12's own stream. A legal write of the setting also switched the format inside a block held for ``PACK_HOLD``.
     - high
     - The tagged format is a strap, ``tagged_i``, taken at the end of a periphery reset into a voted register, so a chip's format never changes while it runs. ``FORWARD`` acts only on a tagged chip (interface 12.1, 12.4).
     - ``two_merge_reset_b`` and ``two_merge_reset_a`` (B's and A's periphery resets in mid-traffic, every block of both chips decoded by ID and compared with their models).
   * - 24
     - The deserializer drops a word, or B restarts on a new word boundary after a short reset. A stays locked at the stale alignment for about 32 blocks and forwards about 8 random blocks with random IDs, some with A's own ID, which shifts A's round-robin merge at the receiver for good, and some with ``START`` set, which resume B at a phantom header.
     - high
     - A block is forwarded only when it and the 63 blocks before it had valid headers, so any invalid header stops forwarding for at least 64 blocks and begins a gap. A received block with this chip's own ID is dropped and counted (interface 12.2, 12.3).
     - ``merge_*`` unit tests (a dropped and a repeated word, a short neighbor reset, own-ID blocks of every type, the 64-block qualification), ``two_merge_slip_spec`` (a dropped and a repeated word between two chips, with the corrupted blocks that interface 12.5 allows before each break) and ``top2_merge_headers``. ``two_merge_slip`` requires that no corrupted block is forwarded after a slip and is a listed known issue.
   * - 25
     - 62 triggers in 62 crossings, which busy allows. B sends about 186 tagged blocks back to back while A's luminosity readout takes every eighth slot, and a 16-block queue overflows near block 128 and drops one block in eight. Runs of 60 blocks with one idle between them overflow it in the third run.
     - high
     - The queue is sized from the exact bound, ``D - 2 + floor(7N/8)`` forwardable blocks in any ``N`` slots, with ``D = 40``, so that 64 events in flight at design occupancy with the neighbor's own service blocks never overflow it. The interface states the bound (interface 12.4).
     - ``top2_merge_backlog`` (64 events back to back during A's luminosity readout, no loss), ``top2_merge_bound`` and the unit tests of the queue at its bound (no loss) and one block beyond it (one loss counted, one break).
   * - 26
     - Under the backlog of finding 25 each header follows the previous trailer, so ``START`` is set on about one event in 15, and after a break the receiver discards most of the 19 events that follow although seven in eight of their blocks arrived.
     - high
     - While tagged, the packer closes the block of each event's trailer at once, so every event begins a block with ``START`` set, and the cost is measured beside the untagged figure (interface 12.1).
     - Resumption after every break in ``top2_merge_headers``, ``top2_merge_bound``, ``two_merge_slip_spec`` and ``two_merge_reset_b``, with each chip's events after the gap compared with its model, and the tagged event size of ``target_merge``.
