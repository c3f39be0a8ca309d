// =============================================================================
// tb_merge_tests.svh : directed and random tests of the merging input
// =============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void plan_run(int k0, int n, spec_t s);
    for (int i = 0; i < n; i++) plan[k0+i] = s;
  endfunction

  // Forwardable blocks of every kind with another chip's ID, and a fifth idle
  // blocks, which keeps the load below lane 0's seven slots in eight.
  function automatic void mix_forwardable();
    set_mix(48, 20, 6, 6, 6, 6, 8, 0, 0, 0);
  endfunction

  function automatic void mix_data();
    set_mix(80, 20, 0, 0, 0, 0, 0, 0, 0, 0);
  endfunction

  function automatic kind_e forwardable_kind();
    kind_e kinds[6] = '{K_DATA, K_REGISTER, K_MONITOR, K_LUMI_HEADER, K_LUMI_DATA, K_BREAK};
    return kinds[$urandom_range(0, 5)];
  endfunction

  function automatic void mix_idle();
    set_mix(0, 100, 0, 0, 0, 0, 0, 0, 0, 0);
  endfunction

  // until neighbor block k has reached the receiver and its decision is made
  task automatic pass_block(int k, int extra = 0);
    int start = now;
    nb_ensure(k + extra);
    while (now - start < 3000) begin
      longint g = rx_pos_of(k + extra);
      if (g >= 0 && longint'(now) * WORD_BITS > g + FRAME_BITS + 4 * WORD_BITS && model.pend.size() == 0)
        break;
      cyc();
    end
  endtask

  function automatic int breaks_since(int from);
    int n = 0;
    for (int i = from; i < fwd_log.size(); i++) if (fwd_log[i].is_break) n++;
    return n;
  endfunction

  function automatic fwd_t last_break(int from);
    fwd_t f;
    f.nb = -2;
    for (int i = from; i < fwd_log.size(); i++) if (fwd_log[i].is_break) f = fwd_log[i];
    return f;
  endfunction

  function automatic bit [5:0] causes_of(fwd_t f);
    return f.frame[45:40];
  endfunction

  function automatic int dropped_of(fwd_t f);
    return f.frame[15:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Offsets
  // ---------------------------------------------------------------------------
  // The neighbor stops for long enough to lose lock and restarts at each block
  // offset to the words in turn, which also takes its blocks through every
  // alignment of the 33-word pattern. Each restart must lock within the bound
  // and forward its blocks whole.
  task automatic test_offsets();
    int first;
    int count;
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = FRAME_BITS;
    mix_forwardable();
    bring_up(first);
    for (int i = 0; i < count; i++) begin
      int off = (first + i) % FRAME_BITS;
      nb_restart_at(off, 70);
      hand(!locked, $sformatf("lock lost in 70 crossings of zero words before offset %0d", off));
      check_lock_bound(nb_first_crossing + (DES_BASE + off) / WORD_BITS);
      wait_taken(20);
    end
    drain();
    hand(model.n_locks == count + 1, $sformatf("%0d locks for %0d streams", model.n_locks,
                                               count + 1));
  endtask

  // ---------------------------------------------------------------------------
  // Lock bound
  // ---------------------------------------------------------------------------
  // Periphery resets and restarts of the neighbor at random offsets, with
  // streams from idle only to data only. FORWARD is set a while after some of
  // the resets, so that the lock is placed by its time.
  task automatic test_lock_bound();
    mix_forwardable();
    bring_up();
    for (int i = 0; i < 12; i++) begin
      int off = $urandom_range(0, FRAME_BITS - 1);
      case (i % 4)
        0: mix_idle();
        1: mix_data();
        2: set_mix(20, 60, 4, 4, 4, 4, 4, 0, 0, 0);
        default: mix_forwardable();
      endcase
      nb_reset();
      set_delay(DES_BASE + off);
      periph_reset($urandom_range(1, 3), i % 3 != 0);
      nb_restart();
      check_lock_bound(nb_first_crossing + (DES_BASE + off) / WORD_BITS);
      if (i % 3 == 0) begin
        xings($urandom_range(5, 40));
        write_forward(1'b1);
      end
      mix_forwardable();
      wait_taken(10);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Unlock count
  // ---------------------------------------------------------------------------
  // Invalid headers placed by their slot in the receiver's window of 64: 15 in
  // one window keep the lock, 15 at the end of one window and 15 at the start
  // of the next keep it, 16 in one window lose it at the 16th, in a row or
  // spread, and 15 followed by one in the next window keep it.
  task automatic bad_at_slots(int slots[$]);
    int k;
    xings(2 * UNLOCK_WINDOW + 8);
    k = block_at_slot(slots[0]);
    hand(k >= 0, "stimulus: window slot found");
    if (k < 0) return;
    foreach (slots[i]) plan[k+slots[i]-slots[0]] = spec(K_BAD_HEADER);
    if (trace) $display("trace: invalid headers from block %0d, window slot %0d, receiver at slot %0d",
                        k, window_slot(k), model.recv.win_blocks);
    pass_block(k + slots[slots.size()-1] - slots[0], 4);
  endtask

  task automatic expect_unlock(bit lost, int unlocks_before, string what);
    hand(model.n_unlocks == unlocks_before + lost, $sformatf("%s: %0d losses of lock, expected %0d",
                                                             what, model.n_unlocks - unlocks_before,
                                                             lost));
    if (lost) begin
      wait_lock(1000);
      wait_taken(70);
    end else begin
      hand(locked, {what, ": still locked"});
    end
  endtask

  task automatic test_unlock_count();
    int slots[$];
    int unlocks0;
    mix_data();
    bring_up();

    // 15 in a row inside one window
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 15; i++) slots.push_back(2 + i);
    bad_at_slots(slots);
    expect_unlock(1'b0, unlocks0, "15 in a row");

    // 15 spread over one window, the last in its last slot
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 15; i++) slots.push_back(8 + 4 * i);
    bad_at_slots(slots);
    expect_unlock(1'b0, unlocks0, "15 spread");

    // 15 at the end of a window, 15 at the start of the next
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 15; i++) slots.push_back(50 + i);
    for (int i = 0; i < 15; i++) slots.push_back(65 + i);
    bad_at_slots(slots);
    expect_unlock(1'b0, unlocks0, "15 and 15 across a window boundary");

    // 15 at the end of a window and one in the first slot of the next
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 15; i++) slots.push_back(50 + i);
    slots.push_back(65);
    bad_at_slots(slots);
    expect_unlock(1'b0, unlocks0, "15 and the 16th in the next window");

    // 16 in a row
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 16; i++) slots.push_back(3 + i);
    bad_at_slots(slots);
    expect_unlock(1'b1, unlocks0, "16 in a row");

    // 16 spread, the 16th in the window's last slot
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 16; i++) slots.push_back(4 + 4 * i);
    bad_at_slots(slots);
    expect_unlock(1'b1, unlocks0, "16 spread to the last slot");

    // 16 in the first 16 slots
    unlocks0 = model.n_unlocks;
    slots.delete();
    for (int i = 0; i < 16; i++) slots.push_back(1 + i);
    bad_at_slots(slots);
    expect_unlock(1'b1, unlocks0, "16 from the first slot");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Qualification
  // ---------------------------------------------------------------------------
  // After one invalid header the 63 blocks behind it are not forwarded and the
  // 64th is. One break block with the invalid-header cause and a dropped
  // count of one sits between the last block unlocks0 and the first after.
  task automatic test_qualify();
    mix_data();
    bring_up();
    for (int n = 0; n < 6; n++) begin
      int k = block_at_slot($urandom_range(1, 40));
      int from = fwd_log.size();
      int second = n % 3 == 2 ? $urandom_range(1, 40) : 0;
      int last_bad = k + second;
      plan[k-1] = spec(K_DATA);
      plan[k] = spec(K_BAD_HEADER);
      if (second > 0) plan[last_bad] = spec(K_BAD_HEADER);
      plan[last_bad+QUALIFY] = spec(K_DATA);
      pass_block(last_bad + QUALIFY, 2);
      drain();
      hand(forwarded(k - 1), $sformatf("block %0d before the invalid header forwarded", k - 1));
      for (int j = k + 1; j < last_bad + QUALIFY; j++)
        hand(!forwarded(j), $sformatf("block %0d, %0d after the invalid header, not forwarded", j,
                                      j - last_bad));
      hand(forwarded(last_bad + QUALIFY), $sformatf("block %0d, the 64th after the invalid header, forwarded",
                                                    last_bad + QUALIFY));
      hand(breaks_since(from) == 1, $sformatf("one break block, %0d seen", breaks_since(from)));
      begin
        fwd_t b = last_break(from);
        hand(causes_of(b) == 6'(1 << CAUSE_HEADER), $sformatf("break causes %b", causes_of(b)));
        hand(dropped_of(b) == 1, $sformatf("break dropped count %0d", dropped_of(b)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Zero words
  // ---------------------------------------------------------------------------
  // A neighbor that sends zero words never locks the receiver, after a
  // periphery reset or after a lock, and counts nothing once unlocked.
  task automatic test_zero_words();
    int start;
    nb_reset();
    periph_reset();
    start = now;
    while (now - start < 3000) begin
      hand(!locked, "zero words do not lock");
      xings(10);
    end
    mix_forwardable();
    bring_up();
    nb_reset();
    start = now;
    while (locked && now - start < 200) cyc();
    hand(!locked, "zero words lose the lock");
    start = now;
    while (now - start < 2000) begin
      hand(!locked, "zero words do not lock again");
      xings(10);
    end
    nb_restart();
    wait_lock();
    wait_taken(20);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Deserializer slips
  // ---------------------------------------------------------------------------
  // A dropped word, a repeated word and an inserted bit each move the stream
  // under a locked receiver, which must lose lock, find the new alignment and
  // forward again, with one break block for the gap.
  task automatic test_deserializer();
    op_e ops[3] = '{OP_DROP, OP_REPEAT, OP_INSERT};
    mix_forwardable();
    bring_up($urandom_range(0, FRAME_BITS - 1), 8);
    for (int n = 0; n < 9; n++) begin
      int from = fwd_log.size();
      int unlocks = model.n_unlocks;
      xings($urandom_range(5, 40));
      to_phase(PHASES - 1);
      des_op = ops[n%3];
      if (des_op == OP_DROP && des_q.size() < WORD_BITS) des_op = OP_REPEAT;
      cyc();
      for (int i = 0; i < 3000 && model.n_unlocks == unlocks; i++) cyc();
      hand(model.n_unlocks == unlocks + 1, $sformatf("%s: lock lost", ops[n%3].name()));
      wait_lock(1200);
      wait_taken(20);
      hand(breaks_since(from) >= 1, $sformatf("%s: a break block", ops[n%3].name()));
      hand(causes_of(last_break(from)) != 0, "the break has a cause");
      // keep the delay from growing past what a drop needs
      if (des_q.size() > 4 * WORD_BITS) begin
        nb_restart_at($urandom_range(0, FRAME_BITS - 1), 70);
        wait_lock(1200);
        wait_taken(10);
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Neighbor resets
  // ---------------------------------------------------------------------------
  // Zero words for a few crossings and then a new stream with its scrambler
  // reset, at the same delay. Forwarding stops at the first zero word and
  // resumes only with the 64th valid header of the new stream.
  task automatic test_neighbor_reset();
    mix_forwardable();
    bring_up();
    for (int n = 0; n < 10; n++) begin
      int from = fwd_log.size();
      int first_new;
      int last_old;
      xings($urandom_range(10, 60));
      last_old = nb_next - 1;
      nb_reset();
      xings(n % 5 + 1);
      nb_restart();
      first_new = nb_next;
      nb_ensure(first_new + QUALIFY + 2);
      while (model.n_locks == 0 || !locked) cyc();
      pass_block(first_new + 2 * QUALIFY, 0);
      wait_taken(30, 3000);
      hand(breaks_since(from) >= 1, "a break block for the neighbor's reset");
      for (int j = first_new; j < first_new + QUALIFY - 1; j++)
        hand(!forwarded(j), $sformatf("block %0d of the new stream not forwarded", j - first_new));
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------
  // A long run of forwardable blocks of every kind, each compared with the
  // model and with the bench's own descrambler.
  task automatic test_payloads();
    int blocks;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 3000;
    mix_forwardable();
    svc_mode = SVC_RANDOM;
    bring_up();
    wait_taken(blocks, blocks * 4);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Block types
  // ---------------------------------------------------------------------------
  // Every known type with another chip's ID, idle blocks, and every unknown
  // control type once, each unknown type between forwarded blocks, so that
  // each begins a gap of its own.
  task automatic test_block_types();
    int k;
    int n_unknown = 0;
    int from;
    mix_data();
    bring_up();
    from = fwd_log.size();
    k = plan_from(8);
    for (int kind = K_DATA; kind <= K_BREAK; kind++) begin
      plan_run(k, 6, spec(kind_e'(kind)));
      k += 6;
    end
    for (int t = 0; t < 256; t++) begin
      if (known_type(8'(t))) continue;
      plan[k] = spec(K_UNKNOWN, -1, t);
      plan[k+1] = spec(forwardable_kind());
      plan[k+2] = spec(K_IDLE);
      k += 3;
      n_unknown++;
    end
    pass_block(k, 4);
    drain();
    hand(model.n_type == n_unknown, $sformatf("%0d unknown types counted, %0d sent", model.n_type,
                                              n_unknown));
    hand(breaks_since(from) == n_unknown, $sformatf("%0d break blocks for %0d unknown types",
                                                    breaks_since(from), n_unknown));
    for (int i = from; i < fwd_log.size(); i++)
      if (fwd_log[i].is_break) begin
        hand(causes_of(fwd_log[i]) == 6'(1 << CAUSE_TYPE), $sformatf("causes %b",
                                                                    causes_of(fwd_log[i])));
        hand(dropped_of(fwd_log[i]) == 1, "dropped count 1");
      end
  endtask

  // ---------------------------------------------------------------------------
  // Own ID
  // ---------------------------------------------------------------------------
  // A block of each kind with this chip's ID is dropped and counted and begins
  // a gap. One right after another gap's cause adds no break block, and with
  // FORWARD off it is counted without a gap.
  task automatic test_own_id();
    int k;
    int from;
    int own = 0;
    int gaps;
    mix_data();
    bring_up();
    from = fwd_log.size();
    k = plan_from(8);
    for (int kind = K_DATA; kind <= K_BREAK; kind++) begin
      if (kind == K_IDLE) continue;
      plan[k] = spec(kind_e'(kind), own_id);
      plan[k+1] = spec(K_DATA);
      k += 4;
      own++;
    end
    pass_block(k, 2);
    drain();
    hand(breaks_since(from) == own, $sformatf("%0d break blocks for %0d own-ID blocks",
                                              breaks_since(from), own));
    for (int i = from; i < fwd_log.size(); i++)
      if (fwd_log[i].is_break)
        hand(causes_of(fwd_log[i]) == 6'(1 << CAUSE_OWN_ID), $sformatf("causes %b",
                                                                      causes_of(fwd_log[i])));

    // own ID right after an unknown type
    from = fwd_log.size();
    gaps = 0;
    k = plan_from(8);
    for (int kind = K_DATA; kind <= K_BREAK; kind++) begin
      if (kind == K_IDLE) continue;
      plan[k] = spec(K_UNKNOWN);
      plan[k+1] = spec(kind_e'(kind), own_id);
      plan[k+2] = spec(K_DATA);
      k += 4;
      own++;
      gaps++;
    end
    pass_block(k, 2);
    drain();
    hand(breaks_since(from) == gaps, $sformatf("%0d break blocks for %0d gaps", breaks_since(from),
                                               gaps));
    for (int i = from; i < fwd_log.size(); i++)
      if (fwd_log[i].is_break)
        hand(causes_of(fwd_log[i]) == 6'(1 << CAUSE_TYPE) && dropped_of(fwd_log[i]) == 1,
             $sformatf("causes %b dropped %0d", causes_of(fwd_log[i]), dropped_of(fwd_log[i])));

    // FORWARD off: counted, no gap
    write_forward(1'b0);
    from = fwd_log.size();
    k = plan_from(8);
    for (int kind = K_DATA; kind <= K_BREAK; kind++) begin
      if (kind == K_IDLE) continue;
      plan[k] = spec(kind_e'(kind), own_id);
      k += 2;
      own++;
    end
    pass_block(k, 2);
    drain();
    hand(fwd_log.size() == from, "nothing forwarded with FORWARD off");
    hand(model.n_own == own, $sformatf("%0d own-ID blocks counted, %0d sent", model.n_own, own));
    write_forward(1'b1);
    wait_taken(10);
  endtask

  // ---------------------------------------------------------------------------
  // Queue bound
  // ---------------------------------------------------------------------------
  // With lane 0's service share always waiting, bursts of forwardable blocks
  // at a bound of 38 + floor(7N/8) in every N slots lose nothing at any
  // phase, and the shortest burst that loses at this stream's offset loses
  // what the replay gives. The phase of lane 0 to the neighbor's blocks is
  // chosen by replaying lane 0 and the queue over the burst's decision cycles.
  function automatic int decide_cycle(int k);
    longint g = rx_pos_of(k) + FRAME_BITS - 1;
    return int'(g / WORD_BITS) * PHASES + model.vis_lat - 1;
  endfunction

  // losses of the queue for blocks decided in the cycles given, lane 0
  // starting after this cycle with the fill and service distance given
  function automatic int replay(int dec[$], int fill0, int svc_ago, output int peak);
    int fill = fill0;
    int slot = 0;
    int last_svc = -svc_ago;
    int vis[$];
    int lost = 0;
    int bi = 0;
    bit gap = 1'b0;
    bit brk = 1'b0;
    int c = cycle + 1;
    peak = 0;
    while (bi < dec.size() || vis.size() > 0) begin
      int ph = c % PHASES;
      if (ph == PICK_PHASE && fill < WORD_BITS) begin
        slot++;
        if (slot - last_svc >= SVC_WINDOW) last_svc = slot;
        else if (vis.size() > 0 && vis[0] <= c) begin
          void'(vis.pop_front());
          if (brk) begin
            vis.push_back(c + 1);
            brk = 1'b0;
          end
        end
        fill += FRAME_BITS;
      end
      while (bi < dec.size() && dec[bi] == c) begin
        if (brk) begin
          lost++;
        end else if (vis.size() < DEPTH) begin
          vis.push_back(c + 1);
          gap = 1'b0;
        end else begin
          lost++;
          if (!gap) begin
            gap = 1'b1;
            brk = 1'b1;
          end
        end
        bi++;
      end
      if (vis.size() > peak) peak = vis.size();
      if (ph == PHASES - 1) fill = fill >= WORD_BITS ? fill - WORD_BITS : 0;
      c++;
    end
    return lost;
  endfunction

  // Sets lane 0 to the phase with the most losses, then the highest peak, for
  // n forwardable blocks from k0, and returns the losses replayed.
  function automatic int worst_phase(int k0, int n, output int peak);
    int dec[$];
    int best_lost = -1;
    int best_peak = -1;
    int best_fill = 0;
    int best_svc = 0;
    for (int i = 0; i < n; i++) dec.push_back(decide_cycle(k0 + i));
    for (int f = 0; f < FRAME_BITS; f++)
      for (int s = 0; s < SVC_WINDOW; s++) begin
        int p;
        int l = replay(dec, f, s, p);
        if (l > best_lost || (l == best_lost && p > best_peak)) begin
          best_lost = l;
          best_peak = p;
          best_fill = f;
          best_svc = s;
        end
      end
    lane_phase(best_fill, best_svc);
    peak = best_peak;
    return best_lost;
  endfunction

  function automatic int most_lost(int k0, int n);
    int dec[$];
    int most = 0;
    for (int i = 0; i < n; i++) dec.push_back(decide_cycle(k0 + i));
    for (int f = 0; f < FRAME_BITS; f++)
      for (int s = 0; s < SVC_WINDOW; s++) begin
        int p;
        int l = replay(dec, f, s, p);
        if (l > most) most = l;
      end
    return most;
  endfunction

  task automatic burst(int n, int want_lost, bit worst = 1'b1);
    int k0;
    int lost0 = model.n_lost;
    int from = fwd_log.size();
    int full0 = cnt_full;
    int peak;
    int replayed;
    drain();
    xings(4);
    k0 = plan_from(6);
    nb_ensure(k0 - 1);
    plan_run(k0, n, spec(K_DATA));
    if (worst) replayed = worst_phase(k0, n, peak);
    else begin
      lane_phase($urandom_range(0, FRAME_BITS - 1), $urandom_range(0, SVC_WINDOW - 1));
      replayed = -1;
      peak = -1;
    end
    $display("burst of %0d from block %0d: lane fill %0d, service %0d slots ago, replay %0d lost, peak %0d",
             n, k0, lane_fill, lane_slot - svc_last, replayed, peak);
    if (want_lost < 0) begin
      hand(replayed > 0, $sformatf("replay: a burst of %0d loses at the worst phase", n));
      want_lost = replayed;
    end
    pass_block(k0 + n - 1, 2);
    drain();
    xings(10);
    hand(model.n_lost - lost0 == want_lost, $sformatf("burst of %0d: %0d blocks lost, expected %0d",
                                                      n, model.n_lost - lost0, want_lost));
    hand(cnt_full - full0 == want_lost, $sformatf("burst of %0d: CNT_MRG_FULL rose by %0d", n,
                                                  cnt_full - full0));
    hand(breaks_since(from) == (want_lost > 0), $sformatf("burst of %0d: %0d break blocks", n,
                                                          breaks_since(from)));
    if (want_lost > 0) begin
      fwd_t b = last_break(from);
      hand(causes_of(b) == 6'(1 << CAUSE_FULL), $sformatf("break causes %b", causes_of(b)));
      hand(dropped_of(b) >= 1 && dropped_of(b) <= want_lost, $sformatf("break dropped count %0d",
                                                                      dropped_of(b)));
    end
  endtask

  // a random stream held to the bound, as data and idle blocks from k0
  function automatic void plan_bounded(int k0, int n, int pct);
    bit on[$];
    for (int i = 0; i < n; i++) begin
      bit ok = $urandom_range(0, 99) < pct;
      if (ok) begin
        int count = 1;
        for (int s = i - 1; s >= 0 && ok; s--) begin
          count += on[s];
          if (count - (7 * (i - s + 1)) / 8 > DEPTH - 2) ok = 1'b0;
        end
        if (count - 7 / 8 > DEPTH - 2) ok = 1'b0;
      end
      on.push_back(ok);
      plan[k0+i] = spec(ok ? K_DATA : K_IDLE);
    end
  endfunction

  task automatic test_queue_bound();
    int most;
    int first_loss;
    int bound = DEPTH - 2;
    int n_bound = 8 * bound;
    mix_forwardable();
    svc_mode = SVC_FULL;
    bring_up();
    mix_idle();
    drain();

    // the longest burst within the bound: n <= 38 + floor(7n/8)
    while (n_bound + 1 - (7 * (n_bound + 1)) / 8 <= bound) n_bound++;
    $display("bound burst %0d blocks", n_bound);

    // within the bound at random phases and at the worst
    for (int i = 0; i < 3; i++) burst(n_bound, 0, 1'b0);
    burst(n_bound, 0);

    // one block more at the worst phase, and the shortest burst that loses
    begin
      int k0 = plan_from(6);
      nb_ensure(k0 - 1);
      most = most_lost(k0, n_bound + 1);
      for (first_loss = n_bound + 1; first_loss < n_bound + 40; first_loss++)
        if (most_lost(k0, first_loss) > 0) break;
    end
    $display("replay: a burst of %0d loses at most %0d, the shortest burst that loses has %0d blocks",
             n_bound + 1, most, first_loss);
    burst(n_bound, 0);
    burst(first_loss, -1);
    burst(n_bound, 0);

    // a random stream held to the bound
    begin
      int k0;
      int lost0 = model.n_lost;
      drain();
      k0 = plan_from(6);
      nb_ensure(k0 - 1);
      plan_bounded(k0, 1500, 97);
      lane_phase($urandom_range(0, FRAME_BITS - 1), $urandom_range(0, SVC_WINDOW - 1));
      pass_block(k0 + 1499, 2);
      drain();
      hand(model.n_lost == lost0, $sformatf("bounded random stream: %0d lost", model.n_lost - lost0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Beyond the queue bound
  // ---------------------------------------------------------------------------
  // The interface's bound of 38 + floor((7N + 2) / 8) forwardable blocks in
  // every N slots is exact. A burst of n_bound blocks, the longest within it,
  // loses nothing at any phase, and one block more loses exactly one at the
  // worst phase. The phase is searched on lane 0 and the queue alone, over the
  // burst's first bit 0 to 65 bits into a reference word, lane 0's fill at
  // that word's crossing (the 33 positions of its pick pattern, even fills
  // from 0 to 64) and the slot that its service share takes next (8). The
  // design runs both bursts at the worst phase, and the longer one again at a
  // losing phase with another start bit.

  // blocks replayed past the bound in search of the shortest burst that loses
  localparam int BEYOND_SPAN = 24;

  // decision cycles of n blocks whose first bit is 'start' bits into crossing 0
  function automatic void burst_decisions(int start, int n, ref int rel[$]);
    rel.delete();
    for (int i = 0; i < n; i++)
      rel.push_back(((start + i * FRAME_BITS + FRAME_BITS - 1) / WORD_BITS) * PHASES +
                    model.vis_lat - 1);
  endfunction

  // Queue and lane 0 over blocks decided in the cycles rel, counted from
  // crossing 0, in whose phase 0 lane 0 has the fill given and its service
  // share is svc_ago slots past. A take frees its entry before a block decided
  // in its cycle, and a waiting break block takes the entry freed. With
  // stop set it returns at the first loss.
  function automatic void queue_replay(int rel[$], int fill0, int svc_ago, bit stop,
                                       output int lost, output int first_loss,
                                       output int dropped, output int peak);
    int vis[$];
    int fill = fill0;
    int slot = 0;
    int svc_last = -svc_ago;
    int bi = 0;
    int gaps = 0;
    bit gap = 1'b0;
    bit brk_wait = 1'b0;
    lost = 0;
    first_loss = -1;
    dropped = 0;
    peak = 0;
    for (int x = 0; bi < rel.size() || vis.size() > 0; x++) begin
      int pick = x * PHASES + PICK_PHASE;
      for (int part = 0; part < 2; part++) begin
        int limit = part == 0 ? pick : (x + 1) * PHASES;
        if (part == 1 && fill < WORD_BITS) begin
          slot++;
          if (slot - svc_last >= SVC_WINDOW) svc_last = slot;
          else if (vis.size() > 0 && vis[0] <= pick) begin
            void'(vis.pop_front());
            if (brk_wait) begin
              vis.push_back(pick + 1);
              brk_wait = 1'b0;
            end
          end
          fill += FRAME_BITS;
        end
        while (bi < rel.size() && rel[bi] < limit) begin
          if (!brk_wait && vis.size() < DEPTH) begin
            vis.push_back(rel[bi] + 1);
            gap = 1'b0;
          end else begin
            lost++;
            if (first_loss < 0) first_loss = bi;
            if (stop) return;
            if (!gap) begin
              gap = 1'b1;
              brk_wait = 1'b1;
              gaps++;
            end
            if (brk_wait && gaps == 1) dropped++;
          end
          bi++;
        end
        if (vis.size() > peak) peak = vis.size();
      end
      fill = fill >= WORD_BITS ? fill - WORD_BITS : 0;
    end
  endfunction

  // The first block from plan_from(6) whose decisions fall in the cycles rel
  // counted from a crossing still ahead, and that crossing. Starts one bit
  // apart at an even and odd offset end their blocks in the same words, so the
  // stream as locked meets every phase searched.
  function automatic int place_burst(int rel[$], output int c_ref);
    int first = plan_from(6);
    for (int k = first; k < first + 4 * UNLOCK_WINDOW; k++) begin
      int d0 = decide_cycle(k);
      bit ok = 1'b1;
      if ((d0 - rel[0]) % PHASES != 0) continue;
      c_ref = (d0 - rel[0]) / PHASES;
      if (c_ref <= now) continue;
      for (int i = 1; i < rel.size() && ok; i++)
        ok = decide_cycle(k + i) - c_ref * PHASES == rel[i];
      if (ok) return k;
    end
    c_ref = -1;
    return -1;
  endfunction

  // A burst of forwardable blocks decided in the cycles rel from the crossing
  // where lane 0 is set to the fill and service slot given, checked against
  // the losses, the first block lost and the break's dropped count expected.
  task automatic burst_at(int rel[$], int fill, int svc_ago, int want_lost, int want_first,
                          int want_dropped);
    int n = rel.size();
    int k0;
    int c_ref;
    int lost0;
    int full0;
    int from;
    int sent = 0;
    drain();
    xings(4);
    lost0 = model.n_lost;
    full0 = cnt_full;
    from = fwd_log.size();
    k0 = place_burst(rel, c_ref);
    hand(k0 >= 0, $sformatf("stimulus: a start for the burst of %0d at the phase searched", n));
    if (k0 < 0) return;
    nb_ensure(k0 - 1);
    plan_run(k0, n, spec(K_DATA));
    while (!(now == c_ref && phase == 0)) cyc();
    lane_phase(fill, svc_ago);
    $display("burst of %0d from block %0d, crossing %0d: lane fill %0d, service %0d slots ago",
             n, k0, c_ref, fill, svc_ago);
    pass_block(k0 + n - 1, 2);
    drain();
    xings(10);

    for (int i = 0; i < n; i++) sent += forwarded(k0 + i);
    hand(sent == n - want_lost, $sformatf("burst of %0d: %0d blocks forwarded, expected %0d", n,
                                          sent, n - want_lost));
    if (want_first >= 0)
      hand(!forwarded(k0 + want_first), $sformatf("burst of %0d: block %0d of the burst lost", n,
                                                  want_first));
    hand(model.n_lost - lost0 == want_lost, $sformatf(
         "burst of %0d: the model lost %0d blocks, expected %0d", n, model.n_lost - lost0,
         want_lost));
    hand(cnt_full - full0 == want_lost, $sformatf("burst of %0d: CNT_MRG_FULL rose by %0d, expected %0d",
                                                  n, cnt_full - full0, want_lost));
    hand(breaks_since(from) == (want_lost > 0), $sformatf("burst of %0d: %0d break blocks", n,
                                                          breaks_since(from)));
    if (want_lost > 0 && breaks_since(from) > 0) begin
      fwd_t b = last_break(from);
      hand(causes_of(b) == 6'(1 << CAUSE_FULL), $sformatf("burst of %0d: break causes %b", n,
                                                           causes_of(b)));
      hand(dropped_of(b) == want_dropped, $sformatf("burst of %0d: break dropped count %0d, expected %0d",
                                                    n, dropped_of(b), want_dropped));
    end
  endtask

  task automatic test_queue_beyond();
    int bound = DEPTH - 2;
    int n_bound = 1;
    int n_beyond;
    int n_long;
    int rel[$];
    int shortest;
    int n_phases = 0;
    int n_losing = 0;
    int best_start = 0;
    int best_fill = 0;
    int best_svc = 0;
    int other_start = -1;
    int other_fill = 0;
    int other_svc = 0;
    int lost;
    int first;
    int dropped;
    int peak;

    // the longest burst within the bound: n <= 38 + floor((7n + 2) / 8)
    while (n_bound + 1 <= bound + (7 * (n_bound + 1) + 2) / 8) n_bound++;
    n_beyond = n_bound + 1;
    n_long = n_beyond + BEYOND_SPAN;
    $display("bound burst %0d blocks", n_bound);

    mix_forwardable();
    svc_mode = SVC_FULL;
    bring_up();
    mix_idle();
    drain();

    // search, keeping the phase that loses first
    shortest = n_long + 1;
    for (int start = 0; start < FRAME_BITS; start++) begin
      burst_decisions(start, n_long, rel);
      for (int fill = 0; fill < FRAME_BITS; fill += 2)
        for (int s = 0; s < SVC_WINDOW; s++) begin
          queue_replay(rel, fill, s, 1'b1, lost, first, dropped, peak);
          n_phases++;
          if (first == n_beyond - 1) begin
            n_losing++;
            if (start != best_start) begin
              other_start = start;
              other_fill = fill;
              other_svc = s;
            end
          end
          if (first >= 0 && first + 1 < shortest) begin
            shortest = first + 1;
            best_start = start;
            best_fill = fill;
            best_svc = s;
          end
        end
    end
    $display("replay: %0d phases, the shortest burst that loses has %0d blocks, %0d phases lose with %0d",
             n_phases, shortest, n_losing, n_beyond);
    $display("worst phase: first bit %0d bits into the reference word, lane fill %0d, service %0d slots ago",
             best_start, best_fill, best_svc);
    hand(shortest > n_bound, $sformatf("replay: a burst of %0d loses at some phase", n_bound));
    hand(shortest == n_beyond, $sformatf(
         "replay: the shortest burst that loses has %0d blocks, the interface gives %0d", shortest,
         n_beyond));

    // the longest burst within the bound at the worst phase
    burst_decisions(best_start, n_bound, rel);
    queue_replay(rel, best_fill, best_svc, 1'b0, lost, first, dropped, peak);
    $display("replay: a burst of %0d at the worst phase loses %0d, peak %0d", n_bound, lost, peak);
    hand(peak == DEPTH, $sformatf("replay: a burst of %0d fills the queue at the worst phase, peak %0d",
                                  n_bound, peak));
    burst_at(rel, best_fill, best_svc, 0, -1, 0);

    // one block more at the same phase
    burst_decisions(best_start, n_beyond, rel);
    queue_replay(rel, best_fill, best_svc, 1'b0, lost, first, dropped, peak);
    $display("replay: a burst of %0d at the worst phase loses %0d, block %0d first, dropped count %0d",
             n_beyond, lost, first, dropped);
    hand(lost == 1 && dropped == 1, $sformatf(
         "replay: a burst of %0d loses %0d with dropped count %0d at the worst phase", n_beyond,
         lost, dropped));
    burst_at(rel, best_fill, best_svc, 1, first, 1);

    // the same at the last losing phase with another start bit
    if (other_start >= 0) begin
      burst_decisions(other_start, n_beyond, rel);
      queue_replay(rel, other_fill, other_svc, 1'b0, lost, first, dropped, peak);
      $display("other losing phase: first bit %0d, lane fill %0d, service %0d slots ago, %0d lost",
               other_start, other_fill, other_svc, lost);
      burst_at(rel, other_fill, other_svc, lost, first, dropped);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Full queue and gap causes
  // ---------------------------------------------------------------------------
  // Lane 0 holds off until the queue is full. The first block lost begins a
  // gap, causes that arise unlocks0 its break block is queued are all flagged,
  // every block not forwarded meanwhile is counted, and the break block takes
  // the first entry that frees, ahead of the blocks arriving then.
  task automatic test_full_gap();
    int k;
    int from;
    fwd_t b;
    mix_data();
    svc_mode = SVC_RANDOM;
    bring_up();
    drain();

    // full, then an invalid header, an unknown type and an own-ID block
    from = fwd_log.size();
    lane_hold = 1'b1;
    k = plan_from(DEPTH + 30);
    plan[k] = spec(K_BAD_HEADER);
    plan[k+QUALIFY+4] = spec(K_UNKNOWN);
    plan[k+QUALIFY+8] = spec(K_MONITOR, own_id);
    pass_block(k + QUALIFY + 20, 0);
    hand(model.q.size() == DEPTH, $sformatf("queue full, %0d entries", model.q.size()));
    lane_hold = 1'b0;
    wait_taken(DEPTH + 2);
    b = last_break(from);
    hand(breaks_since(from) == 1, $sformatf("one break block, %0d seen", breaks_since(from)));
    hand(causes_of(b) == 6'((1 << CAUSE_FULL) | (1 << CAUSE_HEADER) | (1 << CAUSE_TYPE) |
                            (1 << CAUSE_OWN_ID)), $sformatf("break causes %b", causes_of(b)));
    hand(fwd_log.size() > from + DEPTH && fwd_log[from+DEPTH].is_break,
         "the break block follows the 40 queued blocks");
    drain();

    // full, then a loss of lock
    from = fwd_log.size();
    lane_hold = 1'b1;
    k = block_at_slot(2, DEPTH + 30);
    plan_run(k, 16, spec(K_BAD_HEADER));
    pass_block(k + 40, 0);
    lane_hold = 1'b0;
    wait_lock(1000);
    wait_taken(DEPTH + 10);
    b = last_break(from);
    hand(causes_of(b)[CAUSE_UNLOCK] && causes_of(b)[CAUSE_HEADER] && causes_of(b)[CAUSE_FULL],
         $sformatf("break causes %b after a loss of lock", causes_of(b)));
    drain();

    // full with a waiting break, then FORWARD cleared: no break, queued blocks sent
    from = fwd_log.size();
    lane_hold = 1'b1;
    k = plan_from(DEPTH + 8);
    pass_block(k, 0);
    write_forward(1'b0);
    lane_hold = 1'b0;
    drain();
    hand(breaks_since(from) == 0, "a waiting break block is discarded with FORWARD");
    hand(fwd_log.size() - from == DEPTH, $sformatf("the %0d queued blocks sent, %0d seen", DEPTH,
                                                   fwd_log.size() - from));
    write_forward(1'b1);
    wait_taken(10);
    b = last_break(from);
    hand(causes_of(b) == 6'(1 << CAUSE_ENABLE) && dropped_of(b) == 0,
         $sformatf("FORWARD set again: causes %b dropped %0d", causes_of(b), dropped_of(b)));
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // FORWARD under traffic
  // ---------------------------------------------------------------------------
  // FORWARD cleared with blocks queued, cleared inside a gap whose break block
  // is queued, and set again, at random times.
  task automatic test_forward_switch();
    mix_forwardable();
    svc_mode = SVC_FULL;
    bring_up();
    for (int n = 0; n < 16; n++) begin
      int from = fwd_log.size();
      case (n % 4)
        0: begin
          // off with blocks queued, so that they are still sent
          lane_hold = 1'b1;
          xings($urandom_range(4, 30));
          write_forward(1'b0);
          lane_hold = 1'b0;
        end
        1: begin
          // off inside a gap, its break block queued
          int k = plan_from(6);
          plan[k] = spec(K_UNKNOWN);
          plan_run(k + 1, 3, spec(K_IDLE));
          pass_block(k, 0);
          write_forward(1'b0);
        end
        2: begin
          // off right after an invalid header, on again unlocks0 qualification
          int k = plan_from(6);
          plan[k] = spec(K_BAD_HEADER);
          pass_block(k, 0);
          write_forward(1'b0);
          xings($urandom_range(2, 40));
          write_forward(1'b1);
          xings(150);
          write_forward(1'b0);
        end
        default: begin
          xings($urandom_range(2, 30));
          write_forward(1'b0);
        end
      endcase
      xings($urandom_range(5, 60));
      write_forward(1'b1);
      wait_taken(12, 3000);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Periphery resets
  // ---------------------------------------------------------------------------
  // Resets of one to three crossings with the queue empty, partly filled and
  // full, with FORWARD, a clear and a take offered in the first cycle after
  // each. Nothing from unlocks0 a reset may leave after it.
  task automatic test_reset_periph();
    mix_forwardable();
    svc_mode = SVC_RANDOM;
    bring_up();
    for (int n = 0; n < 9; n++) begin
      int off = $urandom_range(0, FRAME_BITS - 1);
      case (n % 3)
        0: drain();
        1: begin
          lane_hold = 1'b1;
          xings($urandom_range(5, 40));
        end
        default: begin
          lane_hold = 1'b1;
          xings(120);
        end
      endcase
      if (n % 2 == 0) begin
        nb_reset();
        set_delay(DES_BASE + off);
      end
      periph_reset($urandom_range(1, 3), n % 4 != 3, n % 2 == 1);
      lane_hold = 1'b0;
      if (n % 2 == 0) nb_restart();
      wait_lock(1000);
      if (n % 4 == 3) write_forward(1'b1);
      wait_taken(15);
      hand(fwd_log.size() > 0 && fwd_log[0].is_break && causes_of(fwd_log[0]) == 6'(1 << CAUSE_ENABLE),
           "the first block after a reset is the break block of the FORWARD write");
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Counter clear
  // ---------------------------------------------------------------------------
  // Counts of every kind, cleared at quiet times and counted again.
  task automatic test_clear();
    mix_data();
    svc_mode = SVC_RANDOM;
    bring_up();
    for (int n = 0; n < 6; n++) begin
      int k = block_at_slot(2);
      plan[k] = spec(K_BAD_HEADER);
      plan[k+70] = spec(K_UNKNOWN);
      plan[k+72] = spec(K_REGISTER, own_id);
      if (n % 2 == 1) plan_run(k + 80, 16, spec(K_BAD_HEADER));
      pass_block(k + 100, 2);
      wait_lock(1000);
      wait_taken(10);
      if (n % 3 == 2) begin
        lane_hold = 1'b1;
        pass_block(plan_from(DEPTH + 6), 0);
        lane_hold = 1'b0;
        drain();
      end
      xings(10);
      write_clear();
      xings(10);
      hand(cnt_header == 0 && cnt_type == 0 && cnt_own == 0 && cnt_lock == 0 && cnt_full == 0,
           "every counter cleared");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  // With +counter=full, lane 0 holds off and every forwardable block is lost
  // until CNT_MRG_FULL and the waiting break block's dropped count stop at
  // 0xFFFF. With +counter=own or type, blocks with this chip's ID or of an
  // unknown type run until that counter stops. The invalid-header and
  // lock-loss counters would take far longer and are left out.
  task automatic test_saturate();
    string which;
    int from;
    if (!$value$plusargs("counter=%s", which)) which = "full";
    mix_data();
    svc_mode = SVC_IDLE;
    bring_up();
    drain();
    from = fwd_log.size();
    case (which)
      "own": begin
        set_mix(100, 0, 0, 0, 0, 0, 0, 0, 0, 100);
        while (model.n_own < SAT + 20) xings(100);
        hand(cnt_own == SAT, $sformatf("CNT_MRG_OWN %0d", cnt_own));
      end
      "type": begin
        set_mix(0, 0, 0, 0, 0, 0, 0, 100, 0, 0);
        while (model.n_type < SAT + 20) xings(100);
        hand(cnt_type == SAT, $sformatf("CNT_MRG_TYPE %0d", cnt_type));
      end
      default: begin
        set_mix(100, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        lane_hold = 1'b1;
        while (model.n_lost < SAT + 20) xings(100);
        hand(cnt_full == SAT, $sformatf("CNT_MRG_FULL %0d", cnt_full));
        mix_idle();
        lane_hold = 1'b0;
        wait_taken(DEPTH + 1);
        begin
          fwd_t b = last_break(from);
          hand(breaks_since(from) == 1 && dropped_of(b) == SAT, $sformatf(
               "one break block with dropped count %0d, %0d break blocks", dropped_of(b),
               breaks_since(from)));
        end
      end
    endcase
    mix_data();
    wait_taken(10);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Random
  // ---------------------------------------------------------------------------
  // Random block kinds and IDs with invalid headers, deserializer slips,
  // neighbor resets, periphery resets, FORWARD switches, clears, lane 0
  // holds and every service mode.
  task automatic test_random();
    int xs;
    int start;
    if (!$value$plusargs("crossings=%d", xs)) xs = 20000;
    bring_up();
    start = now;
    while (now - start < xs) begin
      int r = $urandom_range(0, 99);
      set_mix($urandom_range(0, 60), $urandom_range(0, 40), $urandom_range(0, 8),
              $urandom_range(0, 8), $urandom_range(0, 8), $urandom_range(0, 8),
              $urandom_range(0, 4), $urandom_range(0, 3), $urandom_range(0, 2),
              $urandom_range(0, 5));
      svc_mode = svc_e'($urandom_range(0, 2));
      svc_pct = $urandom_range(5, 60);
      lane_hold = $urandom_range(0, 9) == 0;
      if (r < 4) begin
        to_phase(PHASES - 1);
        des_op = op_e'($urandom_range(1, 3));
        if (des_op == OP_DROP && des_q.size() < WORD_BITS) des_op = OP_REPEAT;
        if (des_q.size() > 5 * WORD_BITS) des_op = OP_NONE;
        cyc();
      end else if (r < 7) begin
        nb_reset();
        xings($urandom_range(1, 80));
        if ($urandom_range(0, 1)) set_delay(DES_BASE + $urandom_range(0, FRAME_BITS - 1));
        nb_restart();
      end else if (r < 9) begin
        if ($urandom_range(0, 1)) begin
          nb_reset();
          set_delay(DES_BASE + $urandom_range(0, FRAME_BITS - 1));
        end
        periph_reset($urandom_range(1, 3), $urandom_range(0, 1), $urandom_range(0, 1));
        if (!nb_on) nb_restart();
      end else if (r < 16) write_forward(!set_forward);
      else if (r < 19) write_clear();
      xings($urandom_range(20, 300));
    end
    lane_hold = 1'b0;
    if (!set_forward) write_forward(1'b1);
    mix_forwardable();
    wait_lock(1500);
    wait_taken(10, 3000);
    drain();
  endtask
