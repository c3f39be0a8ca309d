// =============================================================================
// tb_evb_tests.svh : directed and random tests of the event builder
// =============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic run_one(evb_event ev, int max_crossings = 3000);
    queue_event(ev);
    wait_done(ev, max_crossings);
  endtask

  task automatic set_cap_idle(int cap);
    settle();
    set_cap = cap;
  endtask

  // ---------------------------------------------------------------------------
  // Event contents
  // ---------------------------------------------------------------------------
  // Empty events with every window, one at a time and then back to back.
  task automatic test_empty_event();
    for (int w = 0; w < 4; w++) run_one(new_event(w));
    settle();
    for (int k = 0; k < 6; k++) queue_event(new_event(k % 4));
    settle();
  endtask

  // One hit in the first, a middle and the last column, each alone.
  task automatic test_one_hit();
    int cols[3] = '{0, n_col / 2, n_col - 1};
    for (int w = 0; w < 4; w += 3) begin
      foreach (cols[i]) begin
        evb_event ev = new_event(w);
        ev.add_hit(cols[i], $urandom_range(0, 95), $urandom_range(0, 3), rand_map());
        run_one(ev);
        settle();
      end
    end
  endtask

  // Hits over many columns, where the busy low columns finish their drain long
  // after the high ones, and the builder must still go in column order.
  task automatic test_column_order();
    evb_event ev;
    ev = new_event();
    ev.fill_column(0, 40);
    ev.fill_column(2, 5);
    if (n_col > 3) ev.fill_column(n_col - 1, 1);
    if (n_col > 4) ev.fill_column(n_col - 2, 3);
    run_one(ev);
    settle();

    ev = new_event(1);
    for (int c = 0; c < n_col; c++) ev.fill_column(c, c % 3 == 0 ? 4 : n_col - c);
    run_one(ev);
    settle();

    // slow columns and gaps at the heads
    grant_pct = 40;
    gap_pct = 50;
    for (int k = 0; k < 6; k++) begin
      ev = new_event($urandom_range(0, 3));
      for (int c = 0; c < n_col; c++) if ($urandom_range(0, 2) == 0) ev.fill_column(c, $urandom_range(1, 8));
      queue_event(ev);
    end
    settle();
  endtask

  // Row differences of 0, 1, 15 and 16 within a column, and rows that repeat
  // across a column boundary, which must restart with an absolute address.
  task automatic test_row_delta();
    evb_event ev;
    int c0 = n_col > 3 ? 3 : 0;
    int c1 = c0 + 1 < n_col ? c0 + 1 : c0;
    ev = new_event();
    ev.add_hit(c0, 0, 0, 4'b0001);
    ev.add_hit(c0, 0, 0, 4'b0010);
    ev.add_hit(c0, 0, 2, 4'b1000);
    ev.add_hit(c0, 1, 3, 4'b0100);
    ev.add_hit(c0, 16, 0, 4'b1111);
    ev.add_hit(c0, 32, 1, 4'b0011);
    ev.add_hit(c0, 47, 1, 4'b0110);
    ev.add_hit(c0, 95, 3, 4'b1001);
    if (c1 != c0) begin
      ev.add_hit(c1, 95, 0, 4'b0001);
      ev.add_hit(c1, 95, 1, 4'b0001);
    end
    if (c1 + 1 < n_col) ev.add_hit(c1 + 1, 95, 1, 4'b0101);
    if (c1 + 2 < n_col) ev.add_hit(c1 + 2, 0, 0, 4'b0101);
    run_one(ev);
    settle();

    // differences on both sides of the delta range in a window of four crossings
    ev = new_event(3);
    begin
      int diffs[10] = '{0, 15, 16, 1, 14, 17, 0, 2, 13, 12};
      int row = 0;
      foreach (diffs[i]) begin
        row += diffs[i];
        ev.add_hit(0, row, diffs[i] == 0 && i > 0 ? 3 : 0, rand_map());
      end
    end
    run_one(ev);
    settle();
  endtask

  // Every hit map, with nonzero ToT codes in the fields of pixels that did not
  // fire, which must not appear in the records.
  task automatic test_tot_fired();
    evb_event ev;
    for (int w = 0; w < 4; w++) begin
      ev = new_event(w);
      for (int m = 1; m < 16; m++) ev.add_hit(m % n_col, 6 * m, m % 4, m);
      run_one(ev);
    end
    settle();

    // codes 1, 14 and 15 in every pixel
    ev = new_event();
    for (int v = 0; v < 3; v++) begin
      bit [3:0] code = v == 0 ? 4'd1 : v == 1 ? 4'd14 : 4'd15;
      ev.plan[0].push_back(hit_word(10 * v, v, 4'b1111, {4{code}}, 2'd0));
      ev.plan[0].push_back(hit_word(10 * v + 1, v, 4'b0101, {4'hF, code, 4'hF, code}, 2'd0));
    end
    run_one(ev);
    settle();
  endtask

  // Effective windows of one to four crossings with every offset, so the
  // offset field is present only above one.
  task automatic test_windows();
    for (int w = 0; w < 4; w++) begin
      evb_event ev = new_event(w);
      for (int k = 0; k <= w; k++) begin
        ev.add_hit(0, 10 + k, 0, rand_map(), k);
        ev.add_hit(n_col - 1, 90 - 20 * k, 1, rand_map(), k);
      end
      run_one(ev);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Hit cap
  // ---------------------------------------------------------------------------
  // Events under, at and over the cap, with hits that already wait in the
  // FIFOs, so the builder discards them.
  task automatic test_hit_cap();
    evb_event ev;
    int sizes[6] = '{4, 5, 6, 7, 20, 60};
    set_cap_idle(5);
    foreach (sizes[i]) begin
      ev = new_event($urandom_range(0, 3));
      for (int k = 0; k < sizes[i]; k++) ev.add_hit((k * 7) % n_col, k % 96, k % 4, rand_map());
      // all hits in the FIFOs before the builder starts
      offer_delay_max = 0;
      queue_event(ev);
      wait_done(ev);
      settle();
      hand(ev.exp[ev.exp.size()-1].hits == (sizes[i] < 5 ? sizes[i] : 5), $sformatf(
           "model sends %0d hits of %0d", ev.exp[ev.exp.size()-1].hits, sizes[i]));
    end

    // cap of one, and the largest cap against a larger event
    set_cap_idle(1);
    ev = new_event();
    ev.add_hit(0, 1, 0, 4'b0001);
    ev.add_hit(n_col - 1, 2, 0, 4'b0001);
    run_one(ev);
    set_cap_idle(1023);
    ev = new_event();
    for (int c = 0; c < n_col; c++) for (int k = 0; k < 1100 / n_col + 1; k++) ev.add_hit(c, k % 96, k % 4, rand_map());
    run_one(ev, 6000);
    settle();
  endtask

  // The cap is reached while the columns still hold entries of the event, so
  // the cap drop empties them and their markers carry the dropped count.
  task automatic test_capped_drop();
    evb_event ev;
    set_cap_idle(10);
    for (int slow = 0; slow < 2; slow++) begin
      ready_pct = slow ? 30 : 100;
      ev = new_event();
      for (int c = 0; c < n_col; c++) for (int k = 0; k < 60; k++) ev.add_hit(c, k, 0, rand_map());
      run_one(ev);
      settle();
      hand(ev.total_dropped(n_col) > 0, $sformatf("event %0d: entries dropped by the cap", ev.id));
      hand(ev.exp[ev.exp.size()-1].tcount == n_col * 60 - 10, $sformatf(
           "model: %0d sent and %0d truncated of %0d", ev.exp[ev.exp.size()-1].hits,
           ev.exp[ev.exp.size()-1].tcount, n_col * 60));
    end
    ready_pct = 100;

    // A full matrix selected: the truncated count saturates.
    set_cap_idle(3);
    ev = new_event(3);
    for (int c = 0; c < n_col; c++)
    for (int r = 0; r < 96; r++) for (int rc = 0; rc < 4; rc++) for (int e = 0; e < 6; e++)
      ev.add_hit(c, r, rc, rand_map());
    run_one(ev, 6000);
    settle();

    // the cap exactly met leaves the event whole
    set_cap_idle(n_col * 2);
    ev = new_event();
    for (int c = 0; c < n_col; c++) for (int k = 0; k < 2; k++) ev.add_hit(c, 40 + k, 1, rand_map());
    run_one(ev);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Packing and hold
  // ---------------------------------------------------------------------------
  // Events queued together follow each other without padding, each header in
  // the block of the trailer before it where the block has room.
  task automatic test_back_to_back();
    evb_event evq[$];
    set_hold = 20;
    for (int k = 0; k < 12; k++) begin
      evb_event ev = new_event($urandom_range(0, 3));
      if (k % 3 != 0) ev.fill_column($urandom_range(0, n_col - 1), $urandom_range(1, 4));
      queue_event(ev);
      evq.push_back(ev);
    end
    settle();
    for (int k = 1; k < evq.size(); k++) begin
      int want_block = evq[k-1].trl_end_pos <= 60 ? evq[k-1].trl_last_block : evq[k-1].trl_last_block + 1;
      int want_pos = evq[k-1].trl_end_pos <= 60 ? evq[k-1].trl_end_pos : 0;
      hand(evq[k].hdr_block == want_block && evq[k].hdr_pos == want_pos, $sformatf(
           "event %0d header at block %0d bit %0d, expected block %0d bit %0d after the trailer",
           evq[k].id, evq[k].hdr_block, evq[k].hdr_pos, want_block, want_pos));
    end
    hand(n_pads == 1, $sformatf("%0d paddings in the stream, expected 1 at its end", n_pads));
  endtask

  // The partial block after a trailer waits PACK_HOLD crossings for the next
  // header, then closes with padding.
  task automatic test_hold();
    evb_event a;
    evb_event b;
    int waited;
    int holds[4] = '{10, 1, 0, 255};
    foreach (holds[i]) begin
      set_hold = holds[i];

      // alone: closed with padding after the hold
      a = new_event();
      a.add_hit(0, 5, 1, 4'b0011);
      queue_event(a);
      wait_done(a);
      wait_trailer(a, set_hold + 10);
      waited = dec.block_cycle[a.trl_last_block] - a.done_cycle;
      hand(waited >= PHASES * (set_hold - 1) && waited <= PHASES * (set_hold + 2), $sformatf(
           "hold %0d: trailer block sent %0d cycles after the trailer", set_hold, waited));
      settle();

      // next trigger four crossings before the hold ends: the header joins
      if (set_hold >= 6) begin
        a = new_event();
        run_one(a);
        b = new_event();
        crossings(set_hold - 4);
        run_one(b);
        settle();
        hand(b.hdr_block == a.trl_last_block && b.hdr_pos == a.trl_end_pos, $sformatf(
             "hold %0d: header at block %0d bit %0d, trailer ended at block %0d bit %0d",
             set_hold, b.hdr_block, b.hdr_pos, a.trl_last_block, a.trl_end_pos));
      end

      // next trigger after the hold: the header opens a new block
      a = new_event();
      run_one(a);
      b = new_event();
      crossings(set_hold + 4);
      run_one(b);
      settle();
      hand(b.hdr_pos == 0 && b.hdr_block == a.trl_last_block + 1, $sformatf(
           "hold %0d: late header at block %0d bit %0d, trailer ended in block %0d", set_hold,
           b.hdr_block, b.hdr_pos, a.trl_last_block));
    end

    // Hits that trickle in slower than a zero hold: no padding inside the event.
    set_hold = 0;
    grant_pct = 10;
    a = new_event(1);
    a.fill_column(0, 10, 0);
    a.fill_column(n_col - 1, 5, 0);
    run_one(a);
    settle();
    grant_pct = 100;

    // Two events that end exactly on a block boundary (112 and 80 bits): the
    // full block leaves without waiting for the hold.
    set_hold = 30;
    a = new_event();
    a.add_hit(0, 7, 2, 4'b0111, 0);
    b = new_event();
    queue_event(a);
    queue_event(b);
    wait_done(b);
    wait_trailer(b, 10);
    hand(b.trl_end_pos == BLOCK_BITS && a.hdr_pos == 0, $sformatf(
         "stimulus: events from bit %0d end at bit %0d", a.hdr_pos, b.trl_end_pos));
    if (b.trl_seen) begin
      waited = dec.block_cycle[b.trl_last_block] - b.done_cycle;
      hand(waited <= 2 * PHASES, $sformatf("full block sent %0d cycles after the trailer", waited));
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Markers and identifiers
  // ---------------------------------------------------------------------------
  // Markers with dropped counts of an event that reached no cap, alone and
  // summing past the 16-bit truncated count, and markers that wait behind slow
  // hit columns.
  task automatic test_markers();
    evb_event ev;
    ev = new_event();
    ev.fill_column(0, 3);
    ev.extra_dropped[n_col > 5 ? 5 : n_col - 1] = 3;
    run_one(ev);
    settle();

    ev = new_event(2);
    for (int c = 0; c < n_col; c++) begin
      if (c % 4 == 1) ev.fill_column(c, 2);
      ev.extra_dropped[c] = 4095;
    end
    run_one(ev);
    settle();

    // every column empty, its marker alone
    grant_pct = 30;
    gap_pct = 70;
    ev = new_event();
    run_one(ev);
    ev = new_event();
    ev.fill_column(n_col - 1, 20);
    run_one(ev);
    settle();
  endtask

  // An end marker with another tag: the event completes with the flag.
  task automatic test_marker_error();
    evb_event ev;
    int col = n_col > 2 ? 2 : 0;
    ev = new_event();
    ev.fill_column(0, 3);
    if (n_col > 3) ev.fill_column(n_col - 1, 3);
    ev.mk_tag[col] = ev.tag + 1;
    run_one(ev);
    settle();
    periph_reset(2);
    crossings(2);
    ev = new_event();
    ev.fill_column(0, 2);
    run_one(ev);
    settle();
  endtask

  // Header identifiers at their extremes and each flag alone, repeated in the
  // trailer.
  task automatic test_identifiers();
    bit [31:0] counts[4] = '{32'hFFFF_FFFF, 32'h0001_0000, 32'h0000_0000, 32'hA5A5_5A5A};
    bit [11:0] bunches[4] = '{12'hFFF, 12'h000, 12'h801, 12'h7FE};
    bit [5:0] tags[4] = '{6'd63, 6'd0, 6'd32, 6'd31};
    for (int k = 0; k < 4; k++) begin
      evb_event ev = new_event(k);
      ev.evcnt = counts[k];
      ev.bcnt = bunches[k];
      ev.tag = tags[k];
      ev.hflags = 6'd0;
      ev.set_tags();
      ev.add_hit(k % n_col, k, 0, 4'b0001);
      queue_event(ev);
    end
    for (int f = 0; f <= 6; f++) begin
      evb_event ev = new_event();
      ev.hflags = f < 6 ? 6'd1 << f : 6'h3F;
      queue_event(ev);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // A matrix reset while an event is built: it closes at once with the flag,
  // and the events behind it follow without hits and with the flag.
  task automatic test_mreset_close();
    evb_event a;
    evb_event b;
    evb_event c;
    evb_event d;
    grant_pct = 50;
    a = new_event();
    for (int col = 0; col < n_col; col++) a.fill_column(col, 30);
    b = new_event(1);
    b.fill_column(0, 4);
    c = new_event();
    c.fill_column(n_col - 1, 4);
    queue_event(a);
    queue_event(b);
    queue_event(c);
    for (int k = 0; k < 3000 && !(building == a && a.hits_read > 10); k++) cyc();
    hand(building == a && a.hits_read > 10, "stimulus: first event built when the reset comes");
    matrix_reset(2);
    hand(close_ev == a, "stimulus: first event closed");
    wait_done(a, 10);
    if (a.done_cycle >= 0)
      hand(a.done_cycle - close_cycle <= 2 * PHASES, $sformatf(
           "closed event done %0d cycles after the close", a.done_cycle - close_cycle));
    settle();
    hand(b.mreset && c.mreset && b.written_hits(n_col) == 0, "stimulus: later events flagged");

    // a reset with no event in the builder, one queued behind it
    offer_delay_min = 60;
    offer_delay_max = 60;
    d = new_event();
    d.fill_column(0, 50);
    queue_event(d);
    crossings(2);
    hand(building == null, "stimulus: builder idle when the reset comes");
    matrix_reset(3);
    settle();
    offer_delay_min = 0;
    offer_delay_max = 0;

    // and the next event carries neither hits lost nor the flag
    grant_pct = 100;
    d = new_event();
    d.fill_column(0, 5);
    run_one(d);
    settle();
  endtask

  // A matrix reset in each of the cycles around the end of an event, after the
  // builder has taken its last end marker: an event whose trailer is written
  // after the close carries the flag.
  task automatic test_mreset_trailer();
    for (int d = 0; d < 24; d++) begin
      evb_event ev = new_event();
      ev.fill_column(0, 3, 0);
      if (d % 2 == 1) ev.fill_column(n_col - 1, 2, 0);
      queue_event(ev);
      for (int k = 0; k < 3000 && !(building == ev && ev.markers_read == n_col) && ev.done_cycle < 0; k++)
        cyc();
      mreset_len = 2;
      mreset_cycle = cycle + 1 + d / 2;
      cycles(d / 2 + 2);
      settle();
      if (ev.closed)
        $display("matrix reset %0d cycles after the last marker: event closed, done %0d cycles later",
                 d / 2 + 1, ev.done_cycle - close_cycle);
      else $display("matrix reset %0d cycles after the last marker: event already done", d / 2 + 1);
    end
  endtask

  // A periphery reset in the middle of an event and with a block held, then
  // an event offered in the first cycle after the reset.
  task automatic test_reset_periph();
    evb_event a;
    grant_pct = 50;
    for (int round = 0; round < 3; round++) begin
      a = new_event();
      for (int col = 0; col < n_col; col++) a.fill_column(col, 20);
      queue_event(a);
      if (round == 1) ready_pct = 0;
      for (int k = 0; k < 3000 && !(building == a && (a.hits_read > 5 || k > 300)); k++) cyc();
      hand(building == a, "stimulus: event built when the reset comes");
      periph_reset(2 + round);
      ready_pct = 100;
      a = new_event(2);
      a.fill_column(0, 6);
      queue_event(a, now + 2 + round);
      settle();
      hand(a.hdr_pos == 0, $sformatf("header after the reset at bit %0d", a.hdr_pos));
      $display("reset round %0d: event offered in cycle %0d, the first after the reset, taken in cycle %0d",
               round, PHASES * rst_per_until, a.accept_cycle);
    end

    // a reset while a partial block waits for its hold
    set_hold = 40;
    a = new_event();
    a.fill_column(0, 2);
    run_one(a);
    crossings(3);
    periph_reset(2);
    a = new_event();
    a.fill_column(1 % n_col, 2);
    queue_event(a, now + 2);
    settle();
    hand(a.hdr_pos == 0, "header after a reset starts a block");
  endtask

  // ---------------------------------------------------------------------------
  // Random events and backpressure
  // ---------------------------------------------------------------------------
  task automatic test_random(int events);
    int made;
    int big_pct;
    int col_pct;
    int arrive_pct;
    int mreset_per;
    int periph_per;
    int phase_len;
    made = 0;
    ready_pct = $urandom_range(10, 100);
    stall_permille = $urandom_range(0, 20);
    stall_max = $urandom_range(1, 60);
    gap_pct = $urandom_range(0, 100);
    grant_pct = $urandom_range(50, 100);
    offer_delay_max = $urandom_range(0, 30);
    drain_gap_max = $urandom_range(0, 5);
    big_pct = $urandom_range(0, 8);
    col_pct = $urandom_range(5, 40);
    arrive_pct = $urandom_range(2, 40);
    mreset_per = $test$plusargs("mreset") ? $urandom_range(300, 1500) : 0;
    periph_per = $test$plusargs("periph") ? $urandom_range(500, 2000) : 0;
    set_tree = $test$plusargs("tree");
    flip_permille = $test$plusargs("mixed") ? $urandom_range(1, 20) : 0;
    $display(
        "random: ready %0d%%, stalls %0d/1000 up to %0d, head gaps %0d%%, grants %0d%%, offer delay 0..%0d, big %0d%%, columns %0d%%, arrivals %0d%%, matrix resets 1/%0d, periphery resets 1/%0d, tree format %0d, format flips %0d/1000",
        ready_pct, stall_permille, stall_max, gap_pct, grant_pct, offer_delay_max, big_pct,
        col_pct, arrive_pct, mreset_per, periph_per, set_tree, flip_permille);

    while (made < events) begin
      // settings change only while the builder is idle
      settle();
      set_cap = $urandom_range(0, 2) == 0 ? $urandom_range(1, 40) : 1023;
      set_hold = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 40);
      phase_len = $urandom_range(10, 60);
      if (trace) $display("trace %0d: cap %0d hold %0d", now, set_cap, set_hold);
      for (int k = 0; k < phase_len && made < events; ) begin
        if (drain_q.size() < 8 && $urandom_range(0, 99) < arrive_pct) begin
          evb_event ev = new_event($urandom_range(0, 3));
          bit big = $urandom_range(0, 99) < big_pct;
          for (int c = 0; c < n_col; c++) begin
            if (big && $urandom_range(0, 1) == 0) ev.fill_column(c, $urandom_range(10, 150));
            else if ($urandom_range(0, 99) < col_pct) ev.fill_column(c, $urandom_range(1, 6));
          end
          queue_event(ev);
          made++;
          k++;
        end
        if (mreset_per > 0 && $urandom_range(0, mreset_per) == 0) matrix_reset($urandom_range(2, 3));
        else if (periph_per > 0 && $urandom_range(0, periph_per) == 0) periph_reset($urandom_range(2, 3));
        else crossings(1);
      end
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Tree format
  // ---------------------------------------------------------------------------
  // The format input changes between events, right after an event is taken
  // and at random while events wait, and each event keeps the format it had
  // when it was taken.
  task automatic test_tree_format();
    evb_event evq[$];
    for (int k = 0; k < 12; k++) begin
      evb_event ev = new_event(k % 4);
      ev.fill_column(k % n_col, 6);
      if (n_col > 1) ev.fill_column((k + 1) % n_col, 3);
      queue_event(ev);
      evq.push_back(ev);
    end
    foreach (evq[k]) begin
      for (int j = 0; j < 3000 && building != evq[k] && evq[k].done_cycle < 0; j++) cyc();
      set_tree = !set_tree;
    end
    settle();
    foreach (evq[k])
      hand(evq[k].tree == k[0], $sformatf("event %0d taken in %s format", evq[k].id,
                                          evq[k].tree ? "tree" : "region"));

    // changes at random, also in the cycle an event is taken
    offer_delay_max = 12;
    flip_permille = 150;
    for (int k = 0; k < 40; k++) begin
      evb_event ev = new_event($urandom_range(0, 3));
      for (int c = 0; c < n_col; c++) if ($urandom_range(0, 3) == 0) ev.fill_column(c, $urandom_range(1, 5));
      queue_event(ev);
      crossings($urandom_range(0, 3));
    end
    settle();
    flip_permille = 0;
  endtask

  // A hit cap that falls inside a row: the row leaves with the hits taken
  // before the cap.
  task automatic test_tree_cap();
    evb_event ev;
    set_tree = 1'b1;
    for (int cap = 1; cap <= 9; cap++) begin
      set_cap_idle(cap);
      ev = new_event(cap % 4);
      for (int r = 0; r < 3; r++) for (int rc = 0; rc < 4; rc++) ev.add_hit(0, 20 + r, rc, rand_map());
      if (n_col > 1) ev.fill_column(n_col - 1, 4);
      run_one(ev);
      settle();
      hand(ev.obs_hits == cap, $sformatf("cap %0d: %0d hits sent", cap, ev.obs_hits));
    end

    // the cap in a row of several offsets, with the columns still draining
    grant_pct = 40;
    for (int cap = 2; cap <= 12; cap += 5) begin
      set_cap_idle(cap);
      ev = new_event(3);
      for (int c = 0; c < n_col; c++) for (int r = 0; r < 4; r++) for (int rc = 0; rc < 4; rc++) ev.add_hit(c, 2 * r, rc, rand_map(), (r + rc) % 4);
      run_one(ev);
      settle();
    end
    grant_pct = 100;
    set_cap_idle(1023);
  endtask

  // A matrix reset that closes a tree-format event in the middle of a row:
  // the hits taken leave before the trailer and count as sent.
  task automatic test_tree_mreset();
    set_tree = 1'b1;
    grant_pct = 50;
    for (int round = 0; round < 6; round++) begin
      evb_event a = new_event(round % 4);
      evb_event b = new_event();
      int stop = 9 + 4 * round;
      for (int c = 0; c < n_col; c++) for (int r = 0; r < 8; r++) for (int rc = 0; rc < 4; rc++) a.add_hit(c, 3 * r, rc, rand_map(), rc % (round % 4 + 1));
      b.fill_column(0, 3);
      queue_event(a);
      queue_event(b);
      for (int k = 0; k < 30000 && !(building == a && a.hits_read >= stop && a.hits_read % 4 != 0); k++)
        cyc();
      hand(building == a && a.hits_read % 4 != 0, "stimulus: closed in the middle of a row");
      mreset_len = 2;
      mreset_cycle = cycle + 1;
      cycles(2);
      hand(close_ev == a && a.closed, "stimulus: event closed by the matrix reset");
      settle();
      $display("round %0d: closed after %0d hits taken, %0d sent", round, a.hits_read, a.obs_hits);
    end
    grant_pct = 100;
  endtask

  // Columns that run empty while the header's block is open: rows may end
  // early then, and only then.
  task automatic test_tree_col_empty();
    evb_event ev;
    set_tree = 1'b1;

    // The grants stop for five crossings after the first hit is read, so the
    // first row waits with the header's block open and must end early. Its
    // records then fill the header's block, which leaves during the stop. The
    // records need not show the early end, since offsets may part the row.
    for (int w = 0; w < 4; w++) begin
      int resumed;
      ev = new_event(w);
      for (int r = 0; r < 12; r++) for (int rc = 0; rc < 4; rc++) ev.add_hit(0, r, rc, rand_map());
      queue_event(ev);
      for (int k = 0; k < 3000 && !(building == ev && ev.hits_read > 0); k++) cyc();
      grant_pct = 0;
      crossings(5);
      grant_pct = 100;
      resumed = cycle;
      wait_done(ev);
      settle();
      hand(ev.hdr_last >= 0 && dec.block_cycle[ev.hdr_last] < resumed, $sformatf(
           "window %0d: header's block left in cycle %0d, the first row was held until cycle %0d",
           w + 1, ev.hdr_last >= 0 ? dec.block_cycle[ev.hdr_last] : -1, resumed));
    end

    // one grant per crossing, so the column is empty between the hits of a row
    for (int w = 0; w < 4; w++) begin
      ev = new_event(w);
      for (int r = 0; r < 12; r++) for (int rc = 0; rc < 4; rc++) ev.add_hit(0, r, rc, rand_map());
      run_one(ev);
      settle();
    end

    // a full first column closes the header's block, then a slow column
    if (n_col > 1) begin
      offer_delay_min = 40;
      offer_delay_max = 40;
      ev = new_event();
      for (int r = 0; r < 10; r++) ev.add_hit(0, r, 0, 4'b1111);
      for (int r = 0; r < 10; r++) for (int rc = 0; rc < 4; rc++) ev.add_hit(n_col - 1, 50 + r, rc, rand_map());
      grant_pct = 30;
      run_one(ev);
      settle();
      offer_delay_min = 0;
      offer_delay_max = 0;
    end

    // heads that come and go, and backpressure
    grant_pct = 60;
    gap_pct = 60;
    ready_pct = 40;
    for (int k = 0; k < 30; k++) begin
      ev = new_event($urandom_range(0, 3));
      for (int c = 0; c < n_col; c++) if ($urandom_range(0, 2) == 0) ev.fill_column(c, $urandom_range(1, 12), 40);
      queue_event(ev);
    end
    settle();
    grant_pct = 100;
    gap_pct = 0;
    ready_pct = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Tagged blocks
  // ---------------------------------------------------------------------------
  // Every event opens a block, so an event queued behind another starts at bit
  // 0 of the block after the one that holds the other's trailer, and that
  // block leaves at once whatever PACK_HOLD is. The decoder checks the chip ID
  // and START of every block and the records over 59-bit areas.
  task automatic test_tagged();
    evb_event evq[$];
    evb_event a;
    int waited;
    hand(chip_tagged, "stimulus: the test runs on a tagged chip");
    set_hold = 255;
    for (int format = 0; format < 2; format++) begin
      set_tree = format[0];
      crossings(2);
      evq.delete();
      for (int k = 0; k < 16; k++) begin
        evb_event ev = new_event(k % 4);
        if (k % 4 == 1) ev.fill_column($urandom_range(0, n_col - 1), $urandom_range(1, 6));
        // full rows, which give tree records over 64 bits
        if (k % 4 == 2)
          for (int r = 0; r < 6; r++)
            for (int rc = 0; rc < 4; rc++) ev.add_hit(k % n_col, 10 + 3 * r, rc, 4'b1111);
        if (k % 4 == 3)
          for (int c = 0; c < n_col; c++) if ($urandom_range(0, 2) == 0) ev.fill_column(c, 3);
        queue_event(ev);
        evq.push_back(ev);
      end
      settle();
      foreach (evq[k]) begin
        hand(evq[k].tree == format[0], $sformatf("event %0d taken in the other format",
                                                 evq[k].id));
        if (k > 0)
          hand(evq[k].hdr_pos == 0 && evq[k].hdr_block == evq[k-1].trl_last_block + 1,
               $sformatf("event %0d header at block %0d bit %0d, previous trailer in block %0d",
                         evq[k].id, evq[k].hdr_block, evq[k].hdr_pos, evq[k-1].trl_last_block));
      end
    end
    set_tree = 1'b0;

    // alone: the trailer's block is not held
    for (int k = 0; k < 4; k++) begin
      a = new_event();
      for (int j = 0; j <= k; j++) a.add_hit(0, 5 + j, 1, 4'b0011);
      queue_event(a);
      wait_done(a);
      wait_trailer(a, 20);
      waited = dec.block_cycle[a.trl_last_block] - a.done_cycle;
      hand(waited <= PHASES, $sformatf("trailer block sent %0d cycles after the trailer", waited));
      settle();
    end

    // Tree records of every length, until a first part of 64 bits has started
    // in the last bits of an area, and a record of one part has left fewer
    // than four bits in the next area.
    set_tree = 1'b1;
    crossings(2);
    for (int k = 0; k < 600 && (dec.n_late_long == 0 || dec.n_short_room == 0); k++) begin
      evb_event ev = new_event();
      int col = $urandom_range(0, n_col - 1);
      for (int r = 0; r < 8; r++) begin
        int fired = $urandom_range(1, 16);
        for (int rc = 0; rc < 4 && fired > 0; rc++) begin
          bit [3:0] hmap = fired >= 4 ? 4'hF : 4'((1 << fired) - 1) << $urandom_range(0, 4 - fired);
          ev.add_hit(col, 2 * r, rc, hmap);
          fired -= $countones(hmap);
        end
      end
      queue_event(ev);
      if (k % 8 == 7) settle();
    end
    settle();
    set_tree = 1'b0;

    hand(dec.n_starts == next_id, $sformatf("%0d blocks with START for %0d events", dec.n_starts,
                                            next_id));
    hand(dec.n_crossing > 20 && dec.n_three > 0 && dec.n_late_long > 0 && dec.n_short_room > 0,
         $sformatf("stimulus: %0d records over two areas, %0d over three, %0d parts over three, %0d leaving under four bits",
                   dec.n_crossing, dec.n_three, dec.n_late_long, dec.n_short_room));
    $display("tagged: %0d blocks, %0d events, %0d records over two areas, %0d over three",
             dec.n_blocks, next_id, dec.n_crossing, dec.n_three);
    $display("tagged: %0d first parts over three areas, %0d records leaving under four bits",
             dec.n_late_long, dec.n_short_room);
  endtask
