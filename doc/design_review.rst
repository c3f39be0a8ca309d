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
     - Message model ``slot_messages`` (``make model``). Trigger-table bench with a request in each crossing of an open window: not yet written.
   * - 2
     - Timeout drop in the control pipeline while a request for the same tag arrives: hang, or a reused tag out of order.
     - high
     - Dropping state. A request that finds Dropping is refused and counted. Free once the drop reached the matrix.
     - Message model ``slot_messages`` (``make model``). Trigger-table bench with a request in each crossing from timeout to Free: not yet written.
   * - 3
     - Request mode, one stale unrequested event: the tag counter wraps onto its slot with busy low.
     - high
     - Busy also while the slot of the next tag or the one after it is not Free. Controller obligation in interface 5.5.
     - Top-level tag-wrap tests: not yet written.
   * - 4
     - Clear in the second crossing of a four-crossing window: later words tag entries with a freed tag.
     - high
     - Clear ends every open window in the crossing it takes effect (interface 5.8).
     - ``region_drops`` (DROP_ALL_BUT while a window tags entries). Trigger-table bench with a clear in each window crossing: not yet written.
   * - 5
     - Matrix reset alone mid-event: markers erased, builder hangs.
     - high
     - Both end-of-column pointers reset together and read empty during either reset. The event being built is closed, other started drains are repeated.
     - ``top_reset_matrix``.
   * - 6
     - Hit cap 32 with 200 noisy entries in one column: the cap bounds no latency.
     - medium
     - The cap drops the tag in the regions, dropped counts return in the end markers and the trailer.
     - Top-level capped-event test: not yet written.
   * - 7
     - One-crossing event closed on block boundaries averages about 216 bits, over 200.
     - high
     - Back-to-back packing, ToT of fired pixels only, hold of a partial block (interface 6.5).
     - ``target_trailer``, which prints the mean event size at the default hold and its lane share.
   * - 8
     - 63 requests at twice occupancy, four-crossing windows: a 64-word FIFO stalls the columns.
     - medium
     - 64-entry marker queue and 128-word hit FIFO per column, stall kept as a counted backstop.
     - ``ccol_fifo_full``. Occupancy run with 63 queued events: not yet written.
   * - 9
     - Full-matrix target runs overrun the CI time.
     - high
     - Sparse models, one full-matrix build configured at run time, target runs as parallel jobs.
     - The ``target_*`` runs, started first and beside the Verilator builds by ``make test``. Build and
       run times in the README.
   * - 10
     - Builder read loop is about 19 logic levels at 400 MHz.
     - medium
     - Registered end-of-column heads and marker status.
     - Synthesis timing of the builder and end-of-column FIFO: not yet run.
   * - 11
     - Two-column layout of about 0.7 million cells has no stated run time.
     - low
     - Size and run time to be stated in the README.
     - Layout run: not yet run.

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
     - Message model ``slot_messages`` (a builder that starts on Requested fails it). Trigger-table bench with a clear in the crossings around a drain start: not yet written.
   * - 2
     - An automatic injection trigger takes a tag the controller does not count, and tag adoption moves the event count by 63 instead of -1.
     - high
     - The injection trigger takes the next tag and count in its release crossing and the controller counts it (interface 5.11). The adoption difference is signed (interface 5.3).
     - Top-level injection test: not yet written.
   * - 3
     - Synthesis can merge the three copies of a voted register into one flop, with every check still passing.
     - high
     - The copies are marked to be kept. A count of the copies in the netlist and an upset test on the netlist are needed.
     - Netlist check: not yet run, listed as a known issue.
   * - 4
     - Hits erased by a matrix reset vanish from events triggered after it, with no flag.
     - medium
     - Gap flag in the header of every trigger whose window starts before the stamps were valid again (interface 3.2, 6.2).
     - ``top_reset_matrix`` and ``top_reset_periphery`` check the gap flag against the reference model.
   * - 5
     - A stamp reload that corrects a region moves its stored hits into another event, and the desync flag has already cleared.
     - medium
     - A reload that changes a region's stamp frees its untagged entries and counts them as losses. Desync stays set for one effective latency after the reload. A latency write frees every untagged entry and sets the gap flag (interface 8.3).
     - ``region_reload``.
   * - 6
     - A periphery reset pulse shorter than a crossing is never seen by the matrix domain.
     - high
     - Reset pins are caught by asynchronously cleared flops in ``clk_bx`` and every internal reset lasts at least two crossings in both domains (interface 3.2).
     - Top-level test with a pulse shorter than a crossing: not yet written.
