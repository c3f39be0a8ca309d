// =============================================================================
// tb_lumi_tests.svh : directed and random tests of the luminosity unit
// =============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // A new orbit length from the next crossing that can still be scheduled.
  task automatic set_orbit(int len);
    sched_orbit(gen_next + 1, len);
  endtask

  task automatic start(int k, int len);
    write_k(k);
    if (len != orbit_len) set_orbit(len);
    xings(LOOK + 2);
    enable(1'b1);
    wait_counting();
  endtask

  // first crossing of the next nibble, for a steady orbit and no extension
  function automatic int boundary(int len);
    return model.last_start + len * ((1 << model.k) - model.orbits + 1);
  endfunction

  function automatic nib_t last_sent();
    return model.sent[model.sent.size()-1];
  endfunction

  // a random count for every bunch, taken by every orbit
  function automatic void bunch_pattern(int max);
    hits_bunch = 1'b1;
    foreach (bunch_hits[b]) bunch_hits[b] = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(0, max);
  endfunction

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------
  // Random counts and random bunch patterns over short orbits of odd and even
  // lengths, two nibbles or more each, with lane 0's service share.
  task automatic test_swaps();
    int lens[6] = '{16, 17, 31, 64, 33, 20};
    rdy_mode = RDY_LANE;
    other_pct = 10;
    start(4, lens[0]);
    foreach (lens[i]) begin
      if (i > 0) set_orbit(lens[i]);
      if (i % 2 == 1) bunch_pattern(HITS_MAX);
      else hits_bunch = 1'b0;
      wait_nibbles(3);
    end
    settle();
    hand(model.sent.size() >= 18, $sformatf("%0d nibbles sent", model.sent.size()));
    hand(model.ext_total <= 6, $sformatf("stimulus: %0d of %0d nibbles extended", model.ext_total,
                                         model.sent.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Extension
  // ---------------------------------------------------------------------------
  // Lane 0's slots mostly go to other service blocks, then none at all for a
  // while, so readouts outlast their nibbles. Full service afterwards ends the
  // extensions.
  task automatic test_extend();
    int ext_before;
    rdy_mode = RDY_LANE;
    other_pct = 90;
    start(4, 64);
    wait_nibbles(4);
    hand(model.ext_total >= 2, $sformatf("stimulus: %0d nibbles extended with 90%% of slots taken",
                                         model.ext_total));
    ext_before = model.ext_total;
    rdy_mode = RDY_NEVER;
    xings(3000);
    rdy_mode = RDY_HOLD;
    other_pct = 60;
    wait_nibbles(2);
    hand(model.ext_total > ext_before, "stimulus: the nibble counted while starved extended");
    hand(model.sent[model.sent.size()-2].orbits > 16 * 3, $sformatf(
         "stimulus: %0d orbits in the starved nibble", model.sent[model.sent.size()-2].orbits));
    rdy_mode = RDY_PULSE;
    other_pct = 0;
    wait_nibbles(4);
    hand(!last_sent().flags[FL_EXTENDED], "stimulus: the last nibble under full service not extended");
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Readout complete at an orbit start
  // ---------------------------------------------------------------------------
  // The last block of a readout is handed over a given number of cycles from
  // the orbit start at which the nibble being counted holds 2^k orbits: two
  // crossings or more before it the nibble ends, three crossings or more
  // after it the nibble is extended by one orbit.
  task automatic last_block_at(int offset);
    int c;
    int v;
    int n = model.sent.size();
    int ext = model.ext_total;
    rdy_mode = RDY_ALWAYS;
    wait_swap();
    wait_block(1);
    rdy_mode = RDY_NEVER;
    while (!(model.orbits == (1 << model.k) && next_start(now) > now)) cyc();
    c = next_start(now);
    v = c * PHASES + valid_phase;
    while (cycle < v + offset - 1) cyc();
    rdy_mode = RDY_ALWAYS;
    cyc();
    rdy_mode = RDY_NEVER;
    hand(model.pending() == 0, $sformatf("stimulus: last block taken at offset %0d", offset));
    xings(LOOK + 4);
    if (offset < 0) begin
      hand(model.sent.size() == n + 2 && model.first == c, $sformatf(
           "stimulus: nibble ended at crossing %0d with the last block %0d cycles before", c,
           -offset));
    end else begin
      hand(model.sent.size() == n + 1 && model.ext_total == ext + 1, $sformatf(
           "stimulus: nibble extended at crossing %0d with the last block %0d cycles after", c,
           offset));
    end
  endtask

  task automatic test_complete_window();
    int offsets[10] = '{-21, 31, -25, 35, -40, 60, -21, 31, -100, 200};
    guard_on = 1'b0;
    start(4, 16);
    wait_swap();
    foreach (offsets[i]) last_block_at(offsets[i]);
    rdy_mode = RDY_LANE;
    other_pct = 0;
    wait_nibbles(2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  // Bins summed to just below, exactly at and beyond 2^19 - 1 over 64 orbits
  // of 16 bunches, one kind of nibble after another, each followed by one with
  // small counts that must come out unsaturated and unflagged.
  function automatic void plan_nibble(int from, int kind);
    for (int o = 0; o < 64; o++) begin
      for (int b = 0; b < 16; b++) begin
        int h;
        case (kind)
          0: h = b < 8 ? 8191 : (b == 8 ? (o == 1 ? 8254 : 8191) : $urandom_range(0, 100));
          1: h = b == 3 ? 8192 : $urandom_range(0, 2000);
          2: h = HITS_MAX;
          3: h = b == 15 ? 8191 : $urandom_range(0, 12);
          default: h = $urandom_range(0, 300);
        endcase
        hits_at[from+16*o+b] = h;
      end
    end
  endfunction

  task automatic test_saturate();
    int kinds[8] = '{4, 0, 4, 1, 4, 2, 3, 2};
    rdy_mode = RDY_ALWAYS;
    hits_max = 300;
    hits_zero_pct = 0;
    hits_big_pct = 0;
    start(6, 16);
    wait_swap();
    foreach (kinds[i]) begin
      int next = boundary(16);
      plan_nibble(next, kinds[i]);
      wait_swap();
      hand(model.first == next, $sformatf("stimulus: nibble started in crossing %0d, planned %0d",
                                          model.first, next));
    end
    wait_swap();
    foreach (model.sent[i])
      if (model.sent[i].number >= 2)
        hand(model.sent[i].flags[FL_SATURATED] == (kinds[model.sent[i].number-2] inside {0, 1, 2}),
             $sformatf("model: saturation flag of nibble %0d", model.sent[i].number));
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Enable and disable during a readout
  // ---------------------------------------------------------------------------
  // Counting is disabled and enabled again at several points of a 33-block
  // readout. The readout completes with every one of its bins compared, and
  // the nibbles after the enable start again at number 0.
  task automatic off_on(int at_left, int off_cycles, string what);
    wait_swap();
    wait_block(at_left);
    hand(model.pending() == at_left, $sformatf("stimulus: %s at %0d blocks left", what,
                                               model.pending()));
    enable(1'b0);
    cycles(off_cycles);
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);
    hand(model.sent[model.sent.size()-2].number == 0, $sformatf(
         "%s: first nibble after the enable numbered 0", what));
  endtask

  task automatic test_enable_readout();
    int m;
    rdy_mode = RDY_LANE;
    other_pct = 0;
    bunch_pattern(4000);
    start(4, 64);
    off_on(22, 1, "off for one cycle");
    off_on(32, 2 * PHASES, "off after the header");
    off_on(12, 3 * PHASES + 7, "off for three crossings");
    off_on(1, 5, "off before the last block");

    // off until the readout is over
    wait_swap();
    wait_block(20);
    enable(1'b0);
    wait_readout();
    xings(50);
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);

    // off and on twice during one readout, the second time during the sweep
    wait_swap();
    wait_block(25);
    enable(1'b0);
    xings(3);
    enable(1'b1);
    xings(40);
    hand(model.sweeping, "stimulus: sweep running");
    enable(1'b0);
    xings(2);
    enable(1'b1);
    wait_counting();
    hand(model.pending() > 0, "stimulus: readout still running when the first nibble starts");
    wait_nibbles(2);

    // on during a readout, off during its sweep until the readout is over,
    // then on again
    wait_swap();
    wait_block(8);
    enable(1'b0);
    xings(2);
    enable(1'b1);
    xings(20);
    enable(1'b0);
    wait_readout();
    hand(model.sweeping, "stimulus: readout over during the sweep");
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);

    // off in the crossing after a swap, which leaves the ended nibble to be
    // read out
    wait_swap();
    enable(1'b0);
    hand(model.pending() > 0, "stimulus: the nibble ended before the disable is in readout");
    xings(30);
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);

    // off from the orbit start that would have ended the nibble, or from the
    // crossing before it, which discards the nibble
    wait_readout();
    run_to(boundary(64) - 1);
    m = model.sent.size();
    enable(1'b0);
    xings(2);
    hand(model.sent.size() == m && model.pending() == 0, "stimulus: no nibble ended at the disable");
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);

    // off while counting, with no readout
    wait_swap();
    wait_readout();
    xings(100);
    m = model.n_discarded;
    enable(1'b0);
    hand(model.n_discarded == m + 1, "stimulus: a nibble discarded");
    xings(10);
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // ORBIT written in mid-nibble
  // ---------------------------------------------------------------------------
  // ORBIT raised from 24 to 60 and lowered from 60 to 20 in mid-nibble, with
  // the count past and below the new end, each followed by nibbles of both
  // banks, and then raised and lowered inside one nibble.
  task automatic orbit_write_at(int bcnt, int len);
    int c;
    do begin
      cyc();
      c = gen_next + 1;
    end while (bcnt_of(c - 1) != bcnt || model.orbits < 3 || model.orbits > (1 << model.k) - 3);
    sched_orbit(c, len);
  endtask

  task automatic test_orbit_change();
    rdy_mode = RDY_PULSE;
    other_pct = 10;
    start(4, 24);
    wait_nibbles(2);
    orbit_write_at(10, 60);
    wait_nibbles(4);
    orbit_write_at(45, 20);
    wait_nibbles(4);
    orbit_write_at(17, 50);
    wait_nibbles(1);
    orbit_write_at(7, 16);
    wait_nibbles(4);
    // up and down in one nibble
    orbit_write_at(5, 64);
    xings(70);
    orbit_write_at(30, 18);
    wait_nibbles(4);
    // the value ORBIT holds written again, marked and flagged all the same
    orbit_write_at(9, 18);
    wait_nibbles(2);
    // up at the last crossing before a boundary, down at the first
    sched_orbit(boundary(18), 40);
    wait_nibbles(3);
    sched_orbit(boundary(40) + 1, 22);
    wait_nibbles(4);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // ORBIT raised to a full orbit in mid-nibble
  // ---------------------------------------------------------------------------
  // ORBIT raised from 1,000 to 3,564 in mid-nibble and lowered back in a later
  // one. The nibble of the raise holds 3,564 bins, every one of which must be
  // read out and cleared with it, and the short nibbles after the lowering
  // wait for the readouts of the long ones.
  task automatic test_orbit_full();
    nib_t raised;
    rdy_mode = RDY_LANE;
    other_pct = 0;
    start(4, 1000);
    wait_nibbles(1);
    orbit_write_at(700, 3564);
    wait_nibbles(3);
    raised = model.sent[model.sent.size()-3];
    hand(raised.n_bins == 3564 && raised.flags[FL_ORBIT], $sformatf(
         "stimulus: nibble of the raise has %0d bins, flags %b", raised.n_bins, raised.flags));
    orbit_write_at(2500, 1000);
    wait_nibbles(3);
    hand(last_sent().n_bins == 1000, $sformatf("stimulus: %0d bins after the lowering",
                                               last_sent().n_bins));
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // BCRs before and after a nibble boundary
  // ---------------------------------------------------------------------------
  // A BCR that sets the count to 0 in crossing B - j, for each of the eight
  // crossings before the boundary B, ends the nibble there with its short last
  // orbit flagged. At B it moves nothing, and after B it shortens the first
  // orbit of the new nibble.
  task automatic test_bcr_boundary();
    int len = 32;
    int offsets[14] = '{1, 2, 3, 4, 5, 6, 7, 8, 0, -1, -2, -8, 20, -20};
    rdy_mode = RDY_LANE;
    other_pct = 0;
    start(4, len);
    wait_swap();
    foreach (offsets[i]) begin
      int b;
      int j = offsets[i];
      wait_readout();
      b = boundary(len);
      sched_bcr(b - j);
      wait_swap();
      if (j > 0) begin
        hand(model.first == b - j, $sformatf("stimulus: BCR at B - %0d ends the nibble there", j));
        hand(last_sent().flags[FL_ORBIT], $sformatf("model: BCR at B - %0d flags the nibble", j));
      end else if (j == 0) begin
        hand(!last_sent().flags[FL_ORBIT], "model: BCR at B flags nothing");
      end
      if (j < 0) begin
        wait_swap();
        hand(last_sent().flags[FL_ORBIT], $sformatf("model: BCR at B + %0d flags the next nibble",
                                                    -j));
      end
    end
    // BCRs in four crossings in a row in mid-nibble, whose orbits of one
    // crossing add to bin 0 in consecutive crossings
    wait_swap();
    xings(100);
    for (int j = 0; j < 4; j++) sched_bcr(gen_next + 3 + j);
    wait_nibbles(2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Matrix-reset marks
  // ---------------------------------------------------------------------------
  task automatic test_mreset();
    int len = 20;
    int b;
    rdy_mode = RDY_PULSE;
    other_pct = 0;
    start(4, len);
    wait_nibbles(2);
    // mid-nibble
    sched_mreset(gen_next + 30, 12);
    wait_nibbles(2);
    // last crossing of a nibble, then first crossing of one
    b = boundary(len);
    sched_mreset(b - 1, 1);
    wait_nibbles(2);
    b = boundary(len);
    sched_mreset(b, 1);
    wait_nibbles(2);
    // across a boundary
    b = boundary(len);
    sched_mreset(b - 3, 6);
    wait_nibbles(3);
    // while disabled and while waiting for the first nibble
    enable(1'b0);
    sched_mreset(gen_next + 2, 5);
    xings(20);
    enable(1'b1);
    sched_mreset(gen_next + 2, 3);
    wait_counting();
    wait_nibbles(2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Periphery reset
  // ---------------------------------------------------------------------------
  // Resets in mid-nibble, in mid-readout with the header waiting and with
  // data waiting, during the sweep and just before a swap. The first cycle
  // after each carries a count and a ready lane, and counting is enabled again
  // at once or later. Nothing from before a reset may be sent after it.
  task automatic after_reset(int enable_delay, int bcnt);
    if (bcnt >= 0) restart_stream(bcnt);
    if (enable_delay == 0) set_enable = 1'b1;
    cycles(enable_delay);
    enable(1'b1);
    wait_counting();
    wait_nibbles(2);
  endtask

  task automatic test_reset_periph();
    int len = 32;
    rdy_mode = RDY_LANE;
    other_pct = 0;
    start(4, len);
    wait_nibbles(2);

    // mid-nibble, no readout
    wait_readout();
    xings(100);
    periph_reset(2 * PHASES);
    after_reset(0, 0);

    // mid-readout, data waiting
    wait_swap();
    wait_block(8);
    periph_reset(25);
    after_reset(PHASES * 3, -1);

    // header waiting
    wait_readout();
    rdy_mode = RDY_NEVER;
    wait_swap();
    xings(20);
    periph_reset(1);
    rdy_mode = RDY_PULSE;
    after_reset(0, 5);

    // during the sweep after an enable
    enable(1'b0);
    xings(10);
    enable(1'b1);
    xings(60);
    hand(model.sweeping, "stimulus: sweep running");
    periph_reset(12);
    after_reset(1, -1);

    // a few crossings before a swap, readout complete
    wait_readout();
    run_to(boundary(len) - 3);
    periph_reset(2 * PHASES);
    after_reset(0, -1);

    // the first crossing after the reset is an orbit start, enable held
    wait_swap();
    wait_block(4);
    periph_reset(2 * PHASES);
    after_reset(0, 0);

    // Enabled in the first cycle after the reset, which carries a count. The
    // crossing 205 later is no orbit start, so whether the enable applies to
    // that first count or the next cannot move the first nibble.
    wait_swap();
    wait_block(6);
    periph_reset(3 * PHASES, 1'b1, 1'b1);
    restart_stream(1);
    wait_counting();
    wait_nibbles(2);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Longest orbits
  // ---------------------------------------------------------------------------
  // ORBIT at 4,095 fills 2,048 words up to the last, and a full 3,564-bunch
  // orbit follows, with the lane taking every block offered.
  task automatic test_long_orbit();
    rdy_mode = RDY_ALWAYS;
    hits_zero_pct = 10;
    hits_max = 2000;
    start(4, 4095);
    wait_swap();
    hand(last_sent().n_bins == 4095, $sformatf("stimulus: %0d bins", last_sent().n_bins));
    set_orbit(3564);
    rdy_mode = RDY_LANE;
    other_pct = 0;
    wait_nibbles(2);
    hand(last_sent().n_bins == 3564, $sformatf("stimulus: %0d bins", last_sent().n_bins));
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Lane back-pressure
  // ---------------------------------------------------------------------------
  task automatic test_backpressure();
    start(4, 40);
    bunch_pattern(9000);
    rdy_mode = RDY_RANDOM;
    ready_pct = 30;
    stall_permille = 5;
    stall_max = 400;
    wait_nibbles(6);
    rdy_mode = RDY_HOLD;
    other_pct = 50;
    wait_nibbles(4);
    rdy_mode = RDY_RANDOM;
    ready_pct = 3;
    stall_permille = 0;
    wait_nibbles(4);
    rdy_mode = RDY_PULSE;
    other_pct = 30;
    wait_nibbles(4);
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Nibble lengths
  // ---------------------------------------------------------------------------
  // k = 4 and k = 7, values below 4 acting as 4, and k changed in mid-nibble
  // both above and below the orbits already counted.
  task automatic test_k_values();
    rdy_mode = RDY_LANE;
    other_pct = 0;
    start(4, 16);
    wait_nibbles(3);
    write_k(7);
    wait_nibbles(3);
    hand(last_sent().orbits == 128, $sformatf("stimulus: nibble of %0d orbits at k = 7",
                                              last_sent().orbits));
    write_k(0);
    wait_nibbles(3);
    hand(last_sent().orbits == 16, $sformatf("stimulus: nibble of %0d orbits at k = 0",
                                             last_sent().orbits));
    write_k(5);
    wait_nibbles(2);
    // raised past the orbits counted, then lowered below them
    wait_swap();
    xings(16 * 20);
    write_k(6);
    wait_swap();
    xings(16 * 40);
    write_k(3);
    wait_nibbles(3);
    write_k(15);
    xings(16 * 70);
    write_k(4);
    wait_nibbles(3);

    // k written just before the count of the orbit start at which the
    // nibble holds 16 orbits: lowered to 4 it ends there, raised to 5 it goes on
    for (int j = 0; j < 2; j++) begin
      int b;
      wait_readout();
      write_k(j == 0 ? 5 : 4);
      while (model.orbits != 16) cyc();
      b = model.last_start + 16;
      run_to(b - 1);
      write_k(j == 0 ? 4 : 5);
      run_to(b + 1);
      hand(j == 0 ? model.first == b : model.orbits == 17, $sformatf(
           "stimulus: k = %0d written before crossing %0d", j == 0 ? 4 : 5, b));
      wait_nibbles(2);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Random
  // ---------------------------------------------------------------------------
  // A disable or a new k in any cycle of a crossing when no orbit start comes
  // in the next two, where the crossing from which it applies changes nothing.
  // A register write holds its value for several crossings, so a disable is
  // held over one count at least before the next enable.
  task automatic any_cycle(bit en, int k);
    int c = next_start(now);
    if (c >= 0 && c <= now + 2 || en && !set_enable) begin
      enable(en);
      write_k(k);
    end else begin
      cycles($urandom_range(0, PHASES - 1));
      set_enable = en;
      set_k = k;
      cyc();
    end
  endtask

  // Every operation at random times: ORBIT writes, BCRs, matrix-reset marks,
  // enable and disable, k, lane modes, count patterns and periphery resets.
  task automatic test_random();
    int crossings;
    int end_at;
    int k_max;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 40000;
    if (!$value$plusargs("kmax=%d", k_max)) k_max = 6;
    start($urandom_range(4, 5), $urandom_range(16, 64));
    end_at = now + crossings;
    while (now < end_at) begin
      int r = $urandom_range(0, 99);
      xings($urandom_range(50, 1500));
      if (r < 15) set_orbit($urandom_range(16, 64));
      else if (r < 30) sched_bcr(gen_next + $urandom_range(1, 40));
      else if (r < 38) sched_mreset(gen_next + $urandom_range(1, 40), $urandom_range(1, 30));
      else if (r < 48) begin
        any_cycle(1'b0, set_k);
        cycles($urandom_range(1, 400));
        to_phase(valid_phase);
        cyc();
        enable(1'b1);
      end else if (r < 56) any_cycle(set_enable, $urandom_range(0, k_max));
      else if (r < 72) begin
        rdy_mode = rdy_e'($urandom_range(0, 5));
        if (rdy_mode == RDY_NEVER && $urandom_range(0, 1)) rdy_mode = RDY_LANE;
        other_pct = $urandom_range(0, 90);
        ready_pct = $urandom_range(2, 100);
        stall_permille = $urandom_range(0, 10);
        stall_max = $urandom_range(1, 300);
      end else if (r < 84) begin
        if ($urandom_range(0, 1)) bunch_pattern($urandom_range(10, HITS_MAX));
        else hits_bunch = 1'b0;
        hits_zero_pct = $urandom_range(0, 80);
        hits_big_pct = $urandom_range(0, 10);
        hits_max = $urandom_range(10, HITS_MAX);
      end else if (r < 90) begin
        periph_reset($urandom_range(1, 40), $urandom_range(0, 1));
        if ($urandom_range(0, 1)) restart_stream(0);
        cycles($urandom_range(0, 30));
        enable(1'b1);
      end
    end
    settle();
  endtask
