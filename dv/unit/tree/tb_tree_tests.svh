// =============================================================================
// tb_tree_tests.svh : directed and random tests of the tree-record unit
// =============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic run_one(tree_event ev);
    send(ev);
    settle();
  endtask

  // a leaf set whose delta record has the given length, or zero
  function automatic bit [15:0] leaves_of_length(int len, bit wide, int tries = 4000);
    for (int k = 0; k < tries; k++) begin
      bit [15:0] leaves = 16'($urandom);
      int n = k % 16;
      if (k < 2000) for (int b = 0; b < 16; b++) if ($urandom_range(0, 15) > n) leaves[b] = 1'b0;
      if (leaves == 0) continue;
      if (tree_length(1'b1, wide, leaves) == len) return leaves;
    end
    return '0;
  endfunction

  // the record count of the packer's input so far
  task automatic expect_records(int first, int count, int limit, string what);
    for (int k = 0; k < limit && n_rec_items < first + count; k++) cyc();
    hand(n_rec_items == first + count, $sformatf(
         "%s: %0d records handed to the packer within %0d cycles, expected %0d", what,
         n_rec_items - first, limit, count));
  endtask

  // ---------------------------------------------------------------------------
  // Encoding
  // ---------------------------------------------------------------------------
  // Every nonempty map of 16 pixels, one record each, with random ToT codes.
  // Each event holds up to 255 maps, one region row each, so a record is
  // delta coded except the first of a column.
  task automatic test_all_maps();
    tree_event ev;
    int made = 0;
    int in_event = 0;
    bit [TREE_MAX-1:0] bits;
    bit [CODE_MAX-1:0] code;
    int len;

    // the worked example of the interface section 6.6
    len = tree_record(1'b0, 5'd3, 7'd10, 4'd0, 1'b0, 2'd0, 16'b0000_0000_0010_0001,
                      64'h0000_0000_0070_0005, bits);
    hand(len == 30, $sformatf("model: example record of %0d bits", len));
    hand(bits[TREE_MAX-1-:30] == 30'b10_00011_0001010_01100010_0101_0111, $sformatf(
         "model: example record %b", bits[TREE_MAX-1-:30]));
    hand(tree_code(16'hFFFF, code) == 30 && tree_code(16'h0001, code) == 4 &&
         tree_code(16'h8000, code) == 8, "model: code lengths of 16, leaf 0 and leaf 15");

    gap_pct = 0;
    force_empty = 0;
    set_hold = 4;
    for (int m = 1; m < 65536; m++) begin
      int slot;
      if (in_event == 0) ev = new_event(1'b1, $urandom_range(0, 3));
      slot = in_event;
      ev.tree_hits(slot / 96, slot % 96, 16'(m));
      in_event++;
      if (in_event == 255 || m == 65535) begin
        send(ev);
        made++;
        in_event = 0;
        // keep a few events queued
        while (send_q.size() > 2) cyc();
      end
    end
    settle();
    hand(n_records == 65535, $sformatf("%0d records for 65535 maps", n_records));
    hand(n_splits == 0, $sformatf("%0d early row ends with the columns never empty", n_splits));

    // A hit waits only while records leave, give or take a few cycles an event.
    $display("all_maps: hits waited %0d cycles, %0d record items handed over", n_hit_stalls,
             n_rec_parts);
    hand(n_hit_stalls <= 2 * n_rec_parts + 16 * made, $sformatf(
         "hits waited %0d cycles for %0d record items in %0d events", n_hit_stalls, n_rec_parts,
         made));
  endtask

  // The shortest and longest records, and a record of exactly one block.
  task automatic test_lengths();
    tree_event ev;
    bit [15:0] leaves;

    // 14 bits: delta, one crossing, leaf 0
    ev = new_event(1'b1, 0);
    ev.hit(4, 20, 0, 4'b0001);
    ev.hit(4, 21, 0, 4'b0001);
    run_one(ev);
    hand(ev.obs.size() == 2, $sformatf("14-bit case: %0d records", ev.obs.size()));
    if (ev.obs.size() == 2)
      hand(64 * (ev.obs[1].end_block - ev.obs[1].block) + ev.obs[1].end_pos - ev.obs[1].pos == 14,
           "delta record of leaf 0 is 14 bits long");

    // 110 bits: absolute, a wide window, all 16 pixels, and 102 bits as delta
    for (int w = 1; w < 4; w++) begin
      ev = new_event(1'b1, w);
      ev.tree_hits(31, 95, 16'hFFFF, w);
      ev.tree_hits(31, 95, 16'hFFFF, 0);
      run_one(ev);
      hand(ev.obs.size() == 2, $sformatf("110-bit case: %0d records", ev.obs.size()));
      if (ev.obs.size() == 2) begin
        hand(64 * (ev.obs[0].end_block - ev.obs[0].block) + ev.obs[0].end_pos - ev.obs[0].pos == 110,
             "absolute record of 16 pixels is 110 bits long");
        hand(64 * (ev.obs[1].end_block - ev.obs[1].block) + ev.obs[1].end_pos - ev.obs[1].pos == 102,
             "delta record of 16 pixels is 102 bits long");
      end
    end

    // records of 64 and 65 bits, which the packer takes as one and two items
    for (int len = 63; len <= 66; len++) begin
      ev = new_event(1'b1, 1);
      ev.hit(7, 3, 0, 4'b0001);
      leaves = leaves_of_length(len, 1'b1);
      hand(leaves != 0, $sformatf("stimulus: a record of %0d bits", len));
      ev.tree_hits(7, 4, leaves, 1);
      run_one(ev);
    end
  endtask

  // A record of 14, 64, 65, 102 and 110 bits starting at every bit of a block
  // where a record may start. Records of one pixel before it set its start,
  // and each event opens a new block.
  task automatic test_boundaries();
    int lens[5] = '{14, 64, 65, 102, 110};
    set_hold = 0;
    force_empty = 0;
    foreach (lens[t]) begin
      for (int s = 0; s <= BLOCK_BITS - MIN_ROOM; s++) begin
        bit wide = lens[t] != 14;
        bit absolute = lens[t] == 110;
        bit [15:0] target = lens[t] >= 102 ? 16'hFFFF : leaves_of_length(lens[t], wide);
        bit [15:0] fill[$];
        int goal;
        int pos;
        int min_len = wide ? 16 : 14;
        int max_len = wide ? 30 : 28;
        tree_event ev;
        int tries;
        hand(target != 0, $sformatf("stimulus: a record of %0d bits", lens[t]));

        // fillers: one absolute record, then delta records of 14 to 30 bits
        for (tries = 0; tries < 200; tries++) begin
          pos = HEADER_BITS + tree_length(1'b0, wide, 16'h0001);
          goal = BLOCK_BITS * ((pos + 3 * max_len) / BLOCK_BITS + 1) + s;
          fill.delete();
          while (pos < goal) begin
            int rem;
            int len;
            if (BLOCK_BITS - pos % BLOCK_BITS < MIN_ROOM) pos += BLOCK_BITS - pos % BLOCK_BITS;
            rem = goal - pos;
            if (rem < min_len) break;
            if (rem <= max_len) len = rem;
            else len = $urandom_range(min_len, rem - min_len < max_len ? rem - min_len : max_len);
            fill.push_back(leaves_of_length(len, wide));
            if (fill[fill.size()-1] == 0) break;
            pos += len;
          end
          if (pos == goal) break;
        end
        hand(pos == goal, $sformatf("stimulus: fillers to bit %0d", s));

        ev = new_event(1'b1, wide ? 1 : 0);
        ev.tree_hits(2, 0, 16'h0001);
        foreach (fill[i]) ev.tree_hits(2, 1 + i, fill[i]);
        ev.tree_hits(absolute ? 3 : 2, absolute ? 0 : 1 + fill.size(), target);
        run_one(ev);
        if (ev.obs.size() == fill.size() + 2) begin
          trec_t r = ev.obs[fill.size()+1];
          hand(r.pos == s && 64 * (r.end_block - r.block) + r.end_pos - r.pos == lens[t],
               $sformatf("record of %0d bits at bit %0d: seen %0d bits at bit %0d", lens[t], s,
                         64 * (r.end_block - r.block) + r.end_pos - r.pos, r.pos));
        end else begin
          hand(0, $sformatf("record of %0d bits at bit %0d: %0d records, expected %0d", lens[t], s,
                            ev.obs.size(), fill.size() + 2));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Row ends
  // ---------------------------------------------------------------------------
  task automatic test_row_ends();
    tree_event ev;
    int first;
    force_empty = 0;

    // another row, another column, a repeated region
    ev = new_event();
    ev.hit(5, 10, 0, 4'b0001);
    ev.hit(5, 11, 1, 4'b0010);
    ev.hit(6, 11, 1, 4'b0100);
    ev.hit(6, 11, 1, 4'b1000);
    ev.hit(6, 11, 2, 4'b1111);
    ev.hit(6, 11, 2, 4'b0011);
    run_one(ev);
    hand(ev.obs.size() == 5, $sformatf("rows, columns and repeats: %0d records, expected 5",
                                       ev.obs.size()));

    // row-end items of each cause inside a row, and the trailer right after a hit
    for (int cause = 1; cause < 4; cause++) begin
      ev = new_event();
      ev.hit(9, 40, 0, 4'b0001);
      ev.hit(9, 40, 1, 4'b0001);
      ev.row_end(cause[0], cause[1]);
      ev.hit(9, 40, 2, 4'b0001);
      ev.row_end(cause[0], cause[1]);
      ev.hit(9, 41, 3, 4'b0001);
      run_one(ev);
      hand(ev.obs.size() == 3, $sformatf("row-end items with bits %b: %0d records, expected 3",
                                         2'(cause), ev.obs.size()));
    end

    // A row-end item sends the row at once, without waiting for the next item.
    for (int cause = 1; cause < 4; cause++) begin
      ev = new_event();
      ev.hit(12, 7, 1, 4'b0110);
      ev.hit(12, 7, 3, 4'b0001);
      ev.row_end(cause[0], cause[1]);
      ev.hit(13, 0, 0, 4'b0001);
      send(ev);
      while (!(send_q.size() > 0 && send_idx == 4)) cyc();
      pause = 1'b1;
      first = n_rec_items;
      cycles(1);
      expect_records(first, 1, MUST_CYCLES, $sformatf("row-end item with bits %b", 2'(cause)));
      pause = 1'b0;
      settle();
    end

    // An empty column under the open header block ends the row, which
    // leaves before the next item.
    ev = new_event();
    ev.hit(20, 30, 0, 4'b0001);
    ev.hit(20, 30, 2, 4'b0001);
    ev.hit(20, 30, 3, 4'b0001);
    send(ev);
    while (send_idx < 2) cyc();
    pause = 1'b1;
    for (int k = 0; k < 10 && !hdr_open; k++) cyc();
    hand(hdr_open && ev.hdr_pos < 0, "stimulus: header block open");
    first = n_rec_items;
    force_empty = 1;
    expect_records(first, 1, 3 * MUST_CYCLES, "empty column under the open header block");
    cycles(MUST_CYCLES);
    force_empty = 0;
    pause = 1'b0;
    settle();
    hand(ev.obs.size() == 2 && ev.rows.splits == 1, $sformatf(
         "empty column under the open header block: %0d records, %0d early row ends",
         ev.obs.size(), ev.rows.splits));

    // the same with the next hit already offered: the unit holds an item
    ev = new_event();
    ev.hit(20, 30, 0, 4'b0001);
    ev.hit(20, 30, 2, 4'b0001);
    force_empty = 1;
    run_one(ev);
    force_empty = 0;
    hand(ev.obs.size() == 1, $sformatf("empty column with an item offered: %0d records",
                                       ev.obs.size()));

    // Once the header's block is closed the row waits for its next hit.
    ev = new_event();
    for (int r = 0; r < 12; r++) ev.hit(1, r, r % 4, 4'b1001);
    ev.hit(2, 50, 0, 4'b0001);
    ev.hit(2, 50, 1, 4'b0001);
    send(ev);
    while (send_idx < 14) cyc();
    pause = 1'b1;
    for (int k = 0; k < 400 && (hdr_open || ev.hdr_pos < 0); k++) cyc();
    hand(!hdr_open && ev.hdr_pos >= 0, "stimulus: header block closed");
    cycles(2 * MUST_CYCLES);
    first = n_rec_items;
    force_empty = 1;
    cycles(4 * MUST_CYCLES);
    hand(n_rec_items == first, $sformatf(
         "empty column after the header block closed: %0d records handed over",
         n_rec_items - first));
    force_empty = 0;
    pause = 1'b0;
    settle();
    hand(ev.rows.splits == 0 && ev.obs.size() == 13, $sformatf(
         "empty column after the header block closed: %0d records, %0d early row ends",
         ev.obs.size(), ev.rows.splits));

    // empty columns at random under open header blocks
    gap_pct = 60;
    gap_max = 30;
    empty_pct = 70;
    force_empty = -1;
    for (int k = 0; k < 40; k++) begin
      ev = new_event(1'b1, $urandom_range(0, 3));
      for (int r = 0; r < 3; r++)
        for (int c = 0; c < 4; c++) if ($urandom_range(0, 2) > 0) ev.hit(k % 32, 2 * r, c, rand_map(), $urandom_range(0, 3));
      send(ev);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  // One row with hits of every offset, in drain order, leaves one record per
  // offset in ascending offset order.
  task automatic test_windows();
    tree_event ev;
    force_empty = 0;
    for (int w = 1; w < 4; w++) begin
      ev = new_event(1'b1, w);
      for (int c = 0; c < 4; c++) for (int k = w; k >= 0; k--) if ((c + k) % 2 == 0 || k == w - c) ev.hit(17, 60, c, rand_map(), k);
      ev.hit(17, 61, 0, 4'b0001, 0);
      run_one(ev);
      hand(ev.obs.size() == w + 2, $sformatf("window %0d: %0d records, expected %0d", w + 1,
                                             ev.obs.size(), w + 2));
      for (int k = 0; k <= w && k < ev.obs.size(); k++)
        hand(ev.obs[k].offset == k, $sformatf("window %0d: record %0d has offset %0d", w + 1, k,
                                              ev.obs[k].offset));
    end

    // four offsets in one row, then a repeated region of one offset
    ev = new_event(1'b1, 3);
    ev.hit(3, 9, 0, 4'b0001, 3);
    ev.hit(3, 9, 0, 4'b0010, 1);
    ev.hit(3, 9, 1, 4'b0100, 0);
    ev.hit(3, 9, 1, 4'b1000, 2);
    ev.hit(3, 9, 2, 4'b0011, 1);
    ev.hit(3, 9, 2, 4'b0110, 1);
    ev.hit(3, 9, 3, 4'b1111, 3);
    run_one(ev);
    hand(ev.obs.size() == 6, $sformatf("repeated region with four offsets: %0d records, expected 6",
                                       ev.obs.size()));

    // random rows in wide windows
    for (int k = 0; k < 30; k++) begin
      ev = new_event(1'b1, $urandom_range(1, 3));
      for (int r = 0; r < 96; r += $urandom_range(1, 20))
        for (int c = 0; c < 4; c++)
          for (int o = 0; o <= ev.window; o++) if ($urandom_range(0, 1)) ev.hit(k, r, c, rand_map(), o);
      send(ev);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Region format
  // ---------------------------------------------------------------------------
  // Region-format events pass as region records, also between tree events.
  task automatic test_region();
    tree_event ev;
    int diffs[10] = '{0, 15, 16, 1, 14, 17, 0, 2, 13, 12};
    int row;
    force_empty = -1;
    gap_pct = 30;
    gap_max = 10;
    empty_pct = 50;
    for (int w = 0; w < 4; w++) begin
      ev = new_event(1'b0, w);
      for (int m = 1; m < 16; m++) ev.hit(m, 6 * m, m % 4, m, m % (w + 1));
      send(ev);
    end
    ev = new_event(1'b0, 3);
    row = 0;
    foreach (diffs[i]) begin
      row += diffs[i];
      ev.hit(0, row, diffs[i] == 0 && i > 0 ? 3 : 0, rand_map(), i % 4);
    end
    ev.hit(1, row, 0, 4'b1111, 0);
    send(ev);
    settle();

    for (int k = 0; k < 40; k++) begin
      ev = new_event(k % 3 != 0, $urandom_range(0, 3));
      for (int c = 0; c < 32; c++) begin
        if ($urandom_range(0, 3) != 0) continue;
        for (int r = 0; r < 96; r += $urandom_range(1, 30)) ev.hit(c, r, $urandom_range(0, 3), rand_map(), $urandom_range(0, 3));
      end
      if ($urandom_range(0, 3) == 0) ev.truncate($urandom);
      send(ev);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Backpressure
  // ---------------------------------------------------------------------------
  // Long stalls of the block stream, so the packer holds the tree unit and
  // the unit holds its input.
  task automatic test_backpressure(int events);
    ready_pct = 30;
    stall_permille = 30;
    stall_max = 200;
    force_empty = -1;
    gap_pct = 20;
    gap_max = 8;
    empty_pct = 50;
    both_pct = 20;
    for (int k = 0; k < events; k++) begin
      tree_event ev = new_event($urandom_range(0, 4) != 0, $urandom_range(0, 3));
      for (int c = 0; c < 32; c++) begin
        if ($urandom_range(0, 2) != 0) continue;
        for (int r = $urandom_range(0, 5); r < 96; r += $urandom_range(0, 12))
          for (int rc = 0; rc < 4; rc++) if ($urandom_range(0, 1)) ev.hit(c, r, rc, rand_map(), $urandom_range(0, 3));
        if (ev.tree) ev.row_end(1'b1, 1'b0);
      end
      send(ev);
      while (send_q.size() > 3) cyc();
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // A periphery reset with a row held, with a record split over two items, and
  // with a partial block waiting. The next event is offered in the first cycle
  // after the reset and starts a clean stream.
  task automatic test_reset_periph();
    tree_event ev;
    force_empty = 0;
    for (int round = 0; round < 4; round++) begin
      ev = new_event(1'b1, 1);
      for (int r = 0; r < 4; r++) ev.tree_hits(8, 10 + r, 16'hFFFF, r % 2);
      send(ev);
      case (round)
        0: while (send_idx < 3) cyc();
        1: begin
          ready_pct = 0;
          for (int k = 0; k < 300 && send_idx < 6; k++) cyc();
          cycles(10);
        end
        2: begin
          for (int k = 0; k < 300 && !(pack_item_valid && pack_item_data[`LROC_PITEM_MORE]); k++)
            cyc();
          hand(pack_item_valid && pack_item_data[`LROC_PITEM_MORE],
               "stimulus: reset with the first part of a record offered");
        end
        default: begin
          set_hold = 200;
          while (send_q.size() > 0) cyc();
          cycles(30);
        end
      endcase
      pause = 1'b1;
      cycles(round);
      periph_reset(2 * PHASES + round);
      ready_pct = 100;
      pause = 1'b0;
      ev = new_event(1'b1, 2);
      ev.tree_hits(0, 0, 16'hA5A5, 1);
      ev.tree_hits(0, 0, 16'h0001, 2);
      send(ev);
      while (cycle < rst_until) cyc();
      hand(s_item_valid, "stimulus: header offered in the first cycle after the reset");
      settle();
      hand(ev.hdr_pos == 0, $sformatf("round %0d: header after the reset at bit %0d", round,
                                      ev.hdr_pos));
      set_hold = 20;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random events
  // ---------------------------------------------------------------------------
  task automatic test_random(int events);
    int tree_pct;
    int periph_per;
    int col_pct;
    tree_pct = $urandom_range(50, 100);
    ready_pct = $urandom_range(20, 100);
    stall_permille = $urandom_range(0, 20);
    stall_max = $urandom_range(1, 80);
    gap_pct = $urandom_range(0, 80);
    gap_max = $urandom_range(1, 40);
    empty_pct = $urandom_range(0, 100);
    both_pct = $urandom_range(0, 50);
    col_pct = $urandom_range(5, 50);
    set_hold = $urandom_range(0, 40);
    force_empty = -1;
    periph_per = $test$plusargs("periph") ? $urandom_range(2000, 8000) : 0;
    $display(
        "random: tree %0d%%, ready %0d%%, stalls %0d/1000 up to %0d, gaps %0d%% up to %0d, empty %0d%%, empty with item %0d%%, columns %0d%%, hold %0d, resets 1/%0d",
        tree_pct, ready_pct, stall_permille, stall_max, gap_pct, gap_max, empty_pct, both_pct,
        col_pct, set_hold, periph_per);
    for (int k = 0; k < events; k++) begin
      tree_event ev = new_event($urandom_range(0, 99) < tree_pct, $urandom_range(0, 3));
      int cap_at = $urandom_range(0, 4) == 0 ? $urandom_range(1, 60) : -1;
      for (int c = 0; c < 32 && ev.n_hits != cap_at; c++) begin
        if ($urandom_range(0, 99) < col_pct) begin
          int r = $urandom_range(0, 95);
          int rows = $urandom_range(1, 8);
          for (int j = 0; j < rows && ev.n_hits != cap_at; j++) begin
            for (int rc = 0; rc < 4 && ev.n_hits != cap_at; rc++) begin
              int n = $urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : $urandom_range(0, 1);
              for (int e = 0; e < n && ev.n_hits != cap_at; e++) ev.hit(c, r, rc, rand_map(), $urandom_range(0, 3));
            end
            r += $urandom_range(0, 20);
            if (r > 95) break;
          end
        end
        if (ev.tree && ev.n_hits == cap_at) ev.row_end($urandom_range(0, 1), 1'b1);
        else if (ev.tree && $urandom_range(0, 1)) ev.row_end(1'b1, 1'b0);
      end
      if ($urandom_range(0, 4) == 0) ev.truncate($urandom);
      send(ev);
      while (send_q.size() > 3) begin
        if (periph_per > 0 && $urandom_range(0, periph_per) == 0) periph_reset($urandom_range(20, 30));
        else cyc();
      end
      if ($urandom_range(0, 30) == 0) begin
        settle();
        set_hold = $urandom_range(0, 40);
      end
    end
    settle();
  endtask
