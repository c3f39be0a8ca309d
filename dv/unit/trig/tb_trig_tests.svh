// =============================================================================
// tb_trig_tests.svh : directed and random tests of the trigger table
// =============================================================================

  // ---------------------------------------------------------------------------
  // Protocol model counterexamples
  // ---------------------------------------------------------------------------
  // Triggers in consecutive crossings, each taking over the window of the one
  // before, with the completions of all of them in flight at once.
  task automatic test_window_stages();
    bit [3:0] patterns[5] = '{4'b1100, 4'b1110, 4'b1111, 4'b1011, 4'b1101};
    for (int mode = 0; mode < 2; mode++) begin
      for (int w = 1; w < 4; w++) begin
        start_up(mode, w, 16'd0);
        foreach (patterns[i]) begin
          int first = taken_count();
          bit [5:0] tag0 = model.next_tag;
          int count = $countones(patterns[i]);
          trig_frame(patterns[i]);
          if (mode == 1) begin
            tick(2);
            for (int k = count - 1; k >= 0; k--) request(tag0 + k);
          end
          tick(30);
          hand(taken_count() - first == count, $sformatf(
               "window %0d pattern %b: %0d events emitted of %0d", w + 1, patterns[i],
               taken_count() - first, count));
        end
        settle();
      end
    end
  endtask

  // A slot drained in its last window crossing, then a matrix reset before the
  // window completion would have been seen; the tag is used again at once.
  task automatic test_early_drain_reset();
    start_up(1'b0, 2'd3, 16'd0);
    hits_fixed = 1;
    for (int k = 0; k < 8; k++) begin
      int r = last_frame + 4 > now ? last_frame + 4 : now;
      bit [5:0] tag = model.next_tag;
      int first = taken_count();
      matrix_reset_at(r + 1 + k, 2);
      trig_one();
      run_to(r + k + 6);
      for (int x = 0; x < 40 && model.st[tag] != FREE; x++) xing();
      trig_one(tag);
      tick(30);
      hand(was_emitted(tag, first), $sformatf("reset offset %0d: tag %0d emitted", k, tag));
      hand(taken_count() - first == 2, $sformatf(
           "reset offset %0d: %0d events emitted, expected 2", k, taken_count() - first));
      settle();
    end
  endtask

  // A Requested event that a clear frees before its drain starts is never
  // offered, and the builder goes on with later events.
  task automatic test_clear_before_drain();
    bit [5:0] a;
    bit [5:0] b;
    bit [5:0] c;
    int first;
    start_up(1'b1, 2'd0, 16'd0);
    hits_fixed = 2;
    first = taken_count();
    a = model.next_tag;
    trig_one();
    b = model.next_tag;
    trig_one();
    for (int col = 0; col < N_COL; col++) hold_until[col] = now + 40;
    request(a);
    request(b);
    tick(6);
    hand(model.st[b] == REQUESTED, "second event waits as Requested");
    clear_cmd();
    run_to(hold_until[0] + 2);
    for (int col = 0; col < N_COL; col++) hold_until[col] = 0;
    tick(20);
    hand(was_emitted(a, first), "draining event completes");
    hand(!was_emitted(b, first), "cleared event is not emitted");
    c = model.next_tag;
    trig_one();
    request(c);
    tick(20);
    hand(was_emitted(c, first), "next event emitted after the clear");
    settle();
  endtask

  // Cap drops around the end of the capped event's drain, then the tag again.
  task automatic test_cap_after_drain();
    start_up(1'b0, 2'd0, 16'd0);
    hits_fixed = 3;
    done_delay_max = 25;
    for (int j = -4; j <= 2; j++) begin
      bit [5:0] tag = model.next_tag;
      int first = taken_count();
      int r;
      for (int col = 0; col < N_COL; col++) col_extra[col] = 0;
      r = last_frame + 4 > now ? last_frame + 4 : now;
      // drain written in r + 1, three grants, marker in r + 5, done in r + 6
      cap_at = r + 6 + j;
      trig_one();
      run_to(r + 13);
      cap_at = -1;
      for (int x = 0; x < 40 && model.st[tag] != FREE; x++) xing();
      trig_one(tag);
      tick(20);
      hand(taken_count() - first == 2, $sformatf("cap offset %0d: both events emitted", j));
      settle();
    end
    done_delay_max = 6;
  endtask

  // Entries of cleared events go in the crossing after the clear, and their tags
  // serve again at once.
  task automatic test_clear_entries();
    bit [5:0] tags[3];
    for (int mode = 0; mode < 2; mode++) begin
      int first;
      start_up(mode, 2'd1, 16'd0);
      hits_fixed = 2;
      first = taken_count();
      // one event draining slowly, two more behind it
      for (int col = 0; col < N_COL; col++) col_extra[col] = 12;
      foreach (tags[i]) begin
        tags[i] = model.next_tag;
        trig_one();
      end
      if (mode == 1) request(tags[0]);
      tick(2);
      clear_cmd();
      for (int col = 0; col < N_COL; col++) col_extra[col] = -1;
      foreach (tags[i]) if (i > 0) trig_one(tags[i]);
      if (mode == 1) begin
        request(tags[1]);
        request(tags[2]);
      end
      tick(40);
      hand(taken_count() - first == 3, $sformatf("mode %0d: %0d events emitted, expected 3", mode,
                                                  taken_count() - first));
      settle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // First review
  // ---------------------------------------------------------------------------
  // Trigger in frame position p, request k crossings later on the frame grid.
  task automatic trig_then(int k, output int r);
    int p = (4 - k % 4) % 4;
    int m = (k + p) / 4;
    bit [3:0] pattern = 4'b1000 >> p;
    int f;
    frame_slot();
    f = now;
    last_frame = f - 4;
    r = f + p;
    trig_frame(pattern);
    run_to(f + 4 * m);
  endtask

  task automatic test_request_window();
    start_up(1'b1, 2'd3, 16'd0);
    hits_fixed = 1;
    for (int k = 1; k <= 8; k++) begin
      bit [5:0] tag = model.next_tag;
      int first = taken_count();
      int r;
      trig_then(k, r);
      hand(now == r + k, $sformatf("request placed %0d crossings after the trigger", now - r));
      request(tag);
      tick(30);
      hand(was_emitted(tag, first), $sformatf("request %0d crossings after release: emitted", k));
      settle();
    end
  endtask

  task automatic test_request_timeout();
    localparam int TO = 12;
    start_up(1'b1, 2'd0, 16'(TO));
    hits_fixed = 1;
    for (int j = -2; j <= 6; j++) begin
      bit [5:0] tag = model.next_tag;
      int first = taken_count();
      int r;
      frame_slot();
      r = now;
      last_frame = r - 4;
      trig_one();
      // Tagged in r + 2, timeout in r + 2 + TO
      at_crossing(r + 2 + TO + j);
      do_req = 1'b1;
      do_req_tag = tag;
      xing();
      tick(20);
      hand(was_emitted(tag, first) == (j <= 0), $sformatf(
           "request %0d crossings from the timeout: emitted %b", j, was_emitted(tag, first)));
      // the tag serves again once Free
      first = taken_count();
      trig_one(tag);
      request(tag);
      tick(20);
      hand(was_emitted(tag, first), $sformatf("tag %0d reused after the timeout", tag));
      settle();
    end
  endtask

  // One stale unrequested event while the tag counter wraps onto it.
  task automatic test_wrap_stale();
    bit [5:0] stale;
    int lost0;
    start_up(1'b1, 2'd0, 16'd0);
    stale = model.next_tag;
    trig_one();
    for (int i = 0; i < 80; i++) begin
      bit [5:0] tag = model.next_tag;
      if (model.busy_exp) break;
      trig_one();
      request(tag);
      tick(8);
    end
    hand(model.busy_exp, "busy rises before the counter reaches the stale slot");
    hand(model.next_tag == stale - 6'd1 || model.next_tag == stale - 6'd2, $sformatf(
         "busy with next tag %0d, stale slot %0d", model.next_tag, stale));
    // the one trigger allowed after busy rises
    begin
      bit [5:0] tag = model.next_tag;
      trig_one();
      request(tag);
      tick(8);
    end
    if (model.next_tag != stale) begin
      bit [5:0] tag = model.next_tag;
      trig_one();
      request(tag);
      tick(8);
    end
    // a trigger sent against busy onto the stale slot is lost
    lost0 = model.n_lost;
    trig_one();
    hand(model.n_lost == lost0 + 1, "trigger onto the stale slot is lost");
    request(stale);
    tick(20);
    hand(was_emitted(stale, 0), "stale event emitted on request");
    begin
      bit [5:0] tag = model.next_tag;
      trig_one();
      request(tag);
    end
    settle();
  endtask

  // 63 and 64 events in flight, then requests in random order.
  task automatic test_wrap_full();
    bit [5:0] tags[$];
    start_up(1'b1, 2'd0, 16'd0);
    for (int i = 0; i < 64; i++) begin
      if (model.in_use() >= 62) tick(4);
      tags.push_back(model.next_tag);
      trig_one();
    end
    tick(8);
    hand(model.in_use() == 64, $sformatf("%0d slots in use, expected 64", model.in_use()));
    hand(busy === 1'b1, "busy with every slot in use");
    trig_one();
    hand(model.n_lost == 1, "trigger with every slot in use is lost");
    tags.shuffle();
    foreach (tags[i]) request(tags[i]);
    settle();
    hand(model.n_emitted == 64, $sformatf("%0d events emitted, expected 64", model.n_emitted));

    // automatic mode with the builder held
    set_mode = 1'b0;
    tick(2);
    bld_hold = 1'b1;
    for (int i = 0; i < 64; i++) begin
      if (model.in_use() >= 62) tick(4);
      trig_one();
    end
    tick(10);
    hand(busy === 1'b1, "busy with the builder held");
    bld_hold = 1'b0;
    settle();
    trig_one();
    settle();
  endtask

  // Clear in every crossing of an open four-crossing window, then the tag again.
  task automatic test_clear_window();
    for (int mode = 0; mode < 2; mode++) begin
      start_up(mode, 2'd3, 16'd0);
      hits_fixed = 1;
      for (int k = 1; k <= 7; k++) begin
        bit [5:0] tag = model.next_tag;
        int first = taken_count();
        int r;
        trig_then(k, r);
        do_clear = 1'b1;
        last_frame = now;
        xing();
        tick(4);
        for (int x = 0; x < 40 && model.st[tag] != FREE; x++) xing();
        first = taken_count();
        trig_one(tag);
        if (mode == 1) request(tag);
        tick(20);
        hand(was_emitted(tag, first), $sformatf("mode %0d clear at %0d: tag %0d used again", mode,
                                                 k, tag));
        settle();
      end
    end
  endtask

  // Capped event with many entries, followed by a normal event.
  task automatic test_cap_then_event();
    start_up(1'b0, 2'd0, 16'd0);
    for (int k = 0; k < 4; k++) begin
      int first = taken_count();
      int r;
      int r2;
      bit [5:0] second;
      hits_fixed = 40;
      for (int col = 0; col < N_COL; col++) col_extra[col] = 0;
      frame_slot();
      r = now;
      last_frame = r - 4;
      cap_at = r + 3 + k;
      trig_one();
      hits_fixed = 1;
      second = model.next_tag;
      r2 = last_frame + 4;
      trig_one();
      for (int x = 0; x < 40 && !was_emitted(second, first); x++) xing();
      hand(was_emitted(second, first), "event after a capped one is emitted");
      hand(now - r2 < 16, $sformatf("event after a capped one taken %0d crossings after release",
                                    now - r2));
      cap_at = -1;
      settle();
    end
  endtask

  // Matrix reset while the builder is in a middle column of one event and two
  // more are drained, then a trigger in the first crossing after the reset.
  task automatic test_matrix_reset();
    for (int variant = 0; variant < 4; variant++) begin
      int first;
      int b;
      start_up(1'b0, 2'd0, 16'd0);
      hits_fixed = 1;
      bld_step = 6;
      first = taken_count();
      trig_frame(4'b1110);
      tick(4 + 3 * variant);
      b = now + 1;
      matrix_reset_at(now, 2);
      tick(2);
      hand(now == b + 1, "stimulus: first crossing after the reset");
      bld_step = 1;
      last_frame = now - 4;
      trig_one();
      tick(30);
      hand(taken_count() - first == 4, $sformatf(
           "variant %0d: %0d events emitted, expected 4", variant, taken_count() - first));
      settle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Second review
  // ---------------------------------------------------------------------------
  // Event B waits for the drain of A, which ends with the done of crossing e,
  // so B's drain would start in e. A clear or a matrix reset comes in e + k.
  task automatic test_clear_drain_start();
    for (int what = 0; what < 2; what++) begin
      for (int k = -1; k <= 2; k++) begin
        bit [5:0] a;
        bit [5:0] b;
        int first;
        int e;
        start_up(1'b0, 2'd0, 16'd0);
        hits_fixed = 1;
        first = taken_count();
        for (int col = 0; col < N_COL; col++) begin
          hold_until[col] = now + 30;
          col_extra[col]  = 0;
        end
        a = model.next_tag;
        trig_one();
        b = model.next_tag;
        trig_one();
        // one grant in hold_until, markers a crossing later, done and B's drain
        // one crossing after that
        e = hold_until[0] + 2;
        if (what == 0) begin
          at_crossing(e + k);
          do_clear = 1'b1;
          xing();
        end else begin
          matrix_reset_at(e + k, 2);
        end
        tick(40);
        for (int col = 0; col < N_COL; col++) begin
          hold_until[col] = 0;
          col_extra[col]  = -1;
        end
        hand(was_emitted(a, first), $sformatf("%s at e + (%0d): draining event emitted",
                                               what ? "reset" : "clear", k));
        if (what == 0)
          hand(was_emitted(b, first) == (k > 0), $sformatf(
               "clear at e + (%0d): waiting event emitted %b", k, was_emitted(b, first)));
        else hand(was_emitted(b, first), $sformatf("reset at e + (%0d): waiting event emitted", k));
        trig_one();
        settle();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets, tag errors and injection
  // ---------------------------------------------------------------------------
  task automatic test_reset_periph();
    for (int mode = 0; mode < 2; mode++) begin
      int first;
      start_up(mode, 2'd2, 16'd50);
      hits_fixed = 1;
      bld_step = 4;
      for (int i = 0; i < 6; i++) begin
        bit [5:0] tag = model.next_tag;
        trig_one();
        if (mode == 1 && i % 2 == 0) request(tag);
      end
      tick(3);
      periph_reset(2);
      bld_step = 1;
      hand(model.next_tag == 0, "next tag 0 after the reset");
      // trigger in the first crossing after the reset
      last_frame = now - 4;
      first = taken_count();
      trig_one();
      if (mode == 1) request(6'd0);
      tick(20);
      hand(was_emitted(6'd0, first), "first trigger after the reset emitted");
      settle();
    end
  endtask

  task automatic test_tag_error();
    int offsets[6] = '{1, -1, 5, 31, -32, 0};
    start_up(1'b0, 2'd1, 16'd0);
    hits_fixed = 1;
    foreach (offsets[i]) begin
      int first = taken_count();
      trig_one(model.next_tag + offsets[i]);
      tick(12);
      hand(taken_count() == first + 1, $sformatf("tag offset %0d: event emitted", offsets[i]));
    end
    // a tag error inside a pattern, later triggers agree again
    trig_frame(4'b1111, model.next_tag + 3);
    tick(20);
    ecr_cmd();
    trig_frame(4'b1010);
    settle();
  endtask

  task automatic test_inject_meet();
    int first;
    bit [31:0] count;
    start_up(1'b0, 2'd0, 16'd0);
    hits_fixed = 1;
    // injection trigger alone
    frame_slot();
    do_inj = 1'b1;
    xing();
    tick(12);
    hand(taken_count() == 1 && taken_desc[0][0], "injection trigger emitted with its flag");
    trig_one();
    tick(12);
    // injection trigger and command trigger in one crossing
    first = taken_count();
    count = model.evcnt;
    frame_slot();
    do_inj = 1'b1;
    do_trig = 1'b1;
    do_trig_tag = model.next_tag;
    xing();
    $display("meeting: event count advanced by %0d", evcnt - count);
    hand(evcnt == count + 1 || evcnt == count + 2, $sformatf(
         "event count advanced by %0d", evcnt - count));
    tick(4);
    trig_one();
    tick(20);
    hand(taken_count() == first + 2, "both command triggers emitted");
    if (taken_count() == first + 2) begin
      hand(!taken_desc[first][0] && (taken_desc[first][3] || taken_desc[first+1][3]),
           "lost flag after the lost injection trigger");
      $display("meeting: lost flag in the header of the %s trigger",
               taken_desc[first][3] ? "same crossing's command" : "next");
    end
    ecr_cmd();
    trig_one();
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic test_random(int crossings);
    string mode_arg;
    int mode_kind;
    int trig_pct;
    int clear_permille;
    int mreset_per;
    int periph_at;
    bit sent_after_busy;
    int last_trig;
    int frame_left;
    int frame_pos;
    bit frame_is_trig;
    bit [3:0] pattern;

    if (!$value$plusargs("mode=%s", mode_arg)) mode_arg = "mixed";
    mode_kind = mode_arg == "auto" ? 0 : mode_arg == "request" ? 1 : 2;
    ready_pct = $urandom_range(20, 100);
    done_delay_max = $urandom_range(0, 30);
    hits_max = $urandom_range(0, 4);
    extra_max = $urandom_range(0, 6);
    cap_pct = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(5, 60);
    trig_pct = $urandom_range(30, 90);
    clear_permille = $urandom_range(1, 6);
    mreset_per = $urandom_range(1500, 5000);
    periph_at = $test$plusargs("periph") ? $urandom_range(crossings / 3, 2 * crossings / 3) : -1;
    start_up(mode_kind == 1 ? 1'b1 : mode_kind == 0 ? 1'b0 : 1'($urandom_range(0, 1)),
             2'($urandom), 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(8, 300)));
    $display("random: mode %s, ready %0d%%, hits 0..%0d, extra 0..%0d, cap %0d/1000, timeout %0d",
             mode_arg, ready_pct, hits_max, extra_max, cap_pct, set_timeout);
    sent_after_busy = 1'b0;
    last_trig = -100;
    frame_left = 0;
    frame_pos = 0;

    while (now < crossings) begin
      bit busy_now;
      bit reset_near;
      busy_now = model.busy_exp;
      if (!busy_now) sent_after_busy = 1'b0;
      reset_near = 1'b0;
      for (int x = now - 3; x <= now + 4; x++)
      if (rst_bx_sched.exists(x) || rst_per_sched.exists(x)) reset_near = 1'b1;

      // resets
      if (now == periph_at) begin
        periph_reset(2);
        last_frame = now - 4;
        frame_left = 0;
        continue;
      end
      if ($urandom_range(0, mreset_per) == 0 && !reset_near) matrix_reset_at(now + 1, $urandom_range(2, 3));

      // levels
      if ($urandom_range(0, 499) == 0) lvl_desync = !lvl_desync;
      if ($urandom_range(0, 499) == 0) lvl_gap = !lvl_gap;

      // a new frame every four crossings at most
      if (frame_left == 0 && now >= last_frame + 4 && $urandom_range(0, 99) < 70) begin
        int kind = $urandom_range(0, 99);
        last_frame = now;
        frame_is_trig = 1'b0;
        if (kind < (set_mode ? trig_pct / 2 : trig_pct)) begin
          frame_is_trig = 1'b1;
          frame_left = 4;
          frame_pos = 0;
          pattern = $urandom_range(1, 15);
        end else if (kind < trig_pct / 2 + 45 && set_mode) begin
          // request a waiting event, now and then a wrong tag
          int cands[$];
          for (int t = 0; t < TAGS; t++)
          if ((model.st[t] == PENDING || model.st[t] == TAGGED) && !model.queued[t] &&
              !(model.st[t] == TAGGED && set_timeout != 0 &&
                model.tagged_at[t] + int'(set_timeout) >= now - 1 &&
                model.tagged_at[t] + int'(set_timeout) <= now + 1))
            cands.push_back(t);
          if (cands.size() > 0 && $urandom_range(0, 19) != 0) begin
            do_req = 1'b1;
            do_req_tag = cands[$urandom_range(0, cands.size() - 1)];
          end else if ($urandom_range(0, 3) == 0) begin
            do_req = 1'b1;
            do_req_tag = $urandom;
            if (model.st[do_req_tag] == TAGGED && set_timeout != 0 &&
                model.tagged_at[do_req_tag] + int'(set_timeout) >= now - 1)
              do_req = 1'b0;
          end
        end else if (kind < 93 && !set_mode && $urandom_range(0, 9) == 0) begin
          // a read request in automatic mode is always refused
          do_req = 1'b1;
          do_req_tag = $urandom;
        end else if (kind < 96) begin
          if ($urandom_range(0, 999) < clear_permille * 10 && !reset_near &&
              !model.timeout_near(set_timeout, now - 2, 5) && model.drops.size() == 0) begin
            bit dropping = 1'b0;
            for (int t = 0; t < TAGS; t++) if (model.st[t] == DROPPING) dropping = 1'b1;
            if (!dropping) do_clear = 1'b1;
          end
        end else if (kind < 97) begin
          do_ecr = 1'b1;
        end else if (kind < 98) begin
          do_bc_err = 1'b1;
        end else begin
          // register writes
          case ($urandom_range(0, 2))
            0: set_window = $urandom;
            1: begin
              bit waiting = 1'b0;
              for (int t = 0; t < TAGS; t++)
              if (model.st[t] == TAGGED && !model.queued[t]) waiting = 1'b1;
              if (!waiting)
                set_timeout = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(8, 300);
            end
            default:
            if (mode_kind == 2 && model.quiet() && !bld_active && model.q.size() == 0)
              set_mode = !set_mode;
          endcase
        end
      end

      // trigger releases of a trigger frame
      if (frame_left > 0) begin
        if (frame_is_trig && pattern[3-frame_pos]) begin
          bit [5:0] t = model.next_tag;
          bit window_open = model.win_open && model.st[model.win_tag] == PENDING &&
              model.last_eval[model.win_tag] > now;
          bit spaced = model.in_use() < 62 || now - last_trig >= 7;
          bit legal = !busy_now || !sent_after_busy;
          if (model.st[t] == FREE && spaced && legal) begin
            do_trig = 1'b1;
            do_trig_tag = t;
            if ($urandom_range(0, 99) == 0 && !window_open) begin
              do_trig_tag = t + 6'($urandom_range(1, 63));
              if (model.st[do_trig_tag] != FREE || model.frees_soon(do_trig_tag, now))
                do_trig_tag = t;
            end
          end else if (model.st[t] != FREE && !model.frees_soon(t, now) && !window_open &&
                       $urandom_range(0, 9) == 0) begin
            // against busy, so the trigger is lost
            do_trig = 1'b1;
            do_trig_tag = t;
          end
          if (do_trig) begin
            last_trig = now;
            if (busy_now) sent_after_busy = 1'b1;
          end
        end
        frame_pos++;
        frame_left--;
      end

      // injection triggers away from command triggers
      if (!do_trig && !do_clear && $urandom_range(0, 299) == 0) begin
        bit [5:0] t = model.next_tag;
        if (model.st[t] == FREE && !busy_now && model.in_use() < 60) begin
          do_inj = 1'b1;
          last_trig = now;
        end
      end

      xing();
    end

    // wind down: no triggers, every waiting event requested
    frame_left = 0;
    for (int k = 0; k < 4000 && !(model.quiet() && !bld_active); k++) begin
      if (set_mode && now >= last_frame + 4) begin
        for (int t = 0; t < TAGS; t++) begin
          if ((model.st[t] == PENDING || model.st[t] == TAGGED) && !model.queued[t] &&
              !(model.st[t] == TAGGED && set_timeout != 0 &&
                model.tagged_at[t] + int'(set_timeout) <= now + 1)) begin
            do_req = 1'b1;
            do_req_tag = t;
            last_frame = now;
            break;
          end
        end
      end
      xing();
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Timeout writes
  // ---------------------------------------------------------------------------
  // A slot Tagged while the timeout is 0 never times out. A new nonzero value
  // applies at once to the other Tagged slots, and 0 holds them.
  task automatic test_timeout_write();
    bit [5:0] never;
    bit [5:0] early;
    bit [5:0] held;
    int r;
    int timeouts;
    start_up(1'b1, 2'd0, 16'd0);
    hits_fixed = 1;
    never = model.next_tag;
    trig_one();
    tick(10);
    frame_slot();
    set_timeout = 16'd100;
    xing();

    // Tagged with 100, cut to 40 twenty crossings later
    early = model.next_tag;
    frame_slot();
    r = now;
    last_frame = r - 4;
    trig_one();
    at_crossing(r + 22);
    set_timeout = 16'd40;
    xing();
    timeouts = model.n_timeouts;
    run_to(r + 2 + 40 + 4);
    hand(model.n_timeouts == timeouts + 1, "shortened timeout fires");
    hand(model.got_timeout == model.exp_timeout, "shortened timeout counted");
    hand(model.st[never] == TAGGED, "slot Tagged while the timeout was 0 stays Tagged");

    // Tagged with 40, held by a write of 0, released by a write of 60
    held = model.next_tag;
    frame_slot();
    r = now;
    last_frame = r - 4;
    trig_one();
    at_crossing(r + 10);
    set_timeout = 16'd0;
    xing();
    run_to(r + 80);
    hand(model.st[held] == TAGGED, "no timeout while the timeout is 0");
    frame_slot();
    set_timeout = 16'd200;
    xing();
    run_to(r + 2 + 200 + 4);
    hand(model.st[held] != TAGGED, "timeout after the write of a nonzero value");
    hand(model.got_timeout == model.exp_timeout, $sformatf(
         "timeout of tag %0d counted %0d times of %0d", held, model.got_timeout, model.exp_timeout));
    hand(model.st[never] == TAGGED, "slot Tagged while the timeout was 0 still Tagged");
    request(never);
    tick(20);
    hand(was_emitted(never, 0), "old event emitted on request");
    settle();
  endtask

  // nonzero write after a hold, with an optional request in one timeout crossing
  task automatic hold_release(int hold, bit [15:0] value, bit [5:0] order[$], int skip,
                              string what);
    int first;
    int base;
    int w;
    int k;
    base = model.tagged_at[order[0]];
    at_crossing(base + hold);
    w = now;
    set_timeout = value;
    first = model.timed_out.size();
    xing();
    if (skip >= 0) begin
      at_crossing(w + skip);
      do_req = 1'b1;
      do_req_tag = order[skip];
      xing();
    end
    run_to(w + order.size() + 4);
    k = first;
    foreach (order[i]) begin
      if (i == skip) continue;
      hand(k < model.timed_out.size() && model.timed_out[k] == order[i] &&
           model.timed_out_at[k] == w + i, $sformatf(
           "%s: tag %0d times out in crossing %0d after the write", what, order[i], i));
      k++;
    end
    hand(model.timed_out.size() == k, $sformatf(
         "%s: %0d timeouts, expected %0d", what, model.timed_out.size() - first, k - first));
    hand(model.got_timeout == model.exp_timeout, $sformatf("%s: timeouts counted", what));
  endtask

  // Slots Tagged under a nonzero timeout and held by a write of 0 for more than
  // 2^16 crossings, then for more than 2^17, time out one per crossing in Tagged
  // order once a value below their wait is written.
  task automatic test_timeout_hold();
    bit [5:0] never;
    bit [5:0] order[$];
    start_up(1'b1, 2'd0, 16'd1000);
    hits_fixed = 1;

    // six slots from tag 62, so that Tagged order is not tag order
    trig_frame(4'b1111, 62);
    trig_frame(4'b1100);
    order = '{6'd62, 6'd63, 6'd0, 6'd1, 6'd2, 6'd3};
    tick(4);
    frame_slot();
    set_timeout = 16'd0;
    xing();
    foreach (order[i]) hand(model.to_armed[order[i]], $sformatf("tag %0d armed", order[i]));
    never = model.next_tag;
    trig_one();
    tick(8);
    hand(model.st[never] == TAGGED && !model.to_armed[never], "slot Tagged while the timeout is 0");

    // held past the 16-bit wrap, the fifth slot requested in its timeout crossing
    hold_release(65536 + 100, 16'd300, order, 4, "hold of 2^16 + 100");
    hand(model.st[order[4]] == REQUESTED || model.st[order[4]] == READING ||
         was_emitted(order[4], 0), "request wins over the timeout");

    // held past the wrap of the 17-bit count
    order = '{};
    for (int i = 0; i < 4; i++) order.push_back(model.next_tag + 6'(i));
    trig_frame(4'b1111);
    tick(4);
    frame_slot();
    set_timeout = 16'd0;
    xing();
    foreach (order[i]) hand(model.to_armed[order[i]], $sformatf("tag %0d armed", order[i]));
    hold_release(131072 + 40, 16'd200, order, -1, "hold of 2^17 + 40");

    hand(model.st[never] == TAGGED, "slot Tagged while the timeout was 0 still Tagged");
    request(never);
    tick(20);
    hand(was_emitted(never, 0), "held event emitted on request");
    settle();
  endtask
