// =============================================================================
// lroc_tb_tests_lumi.svh : luminosity count tests with traffic
// =============================================================================

// -----------------------------------------------------------------------------
// Luminosity test base
// -----------------------------------------------------------------------------
// Background hits and Poisson triggers run from the set-up to the end of the
// scenario. The scenario is a sequence of steps, each planned in the crossing
// that the model's own nibble state calls for, so that resets and writes land
// where the test wants them whatever the traffic did to the lane.
virtual class lroc_lumi_test extends lroc_injection_test;
  int orbit        = 200;
  int k            = 4;
  int occupancy    = 1;
  int nibbles      = 3;
  int lanes        = 1;
  int mon_interval = 0;
  int read_gap     = 0;
  int trigger_gap  = 40;
  int min_nibbles  = 3;
  real noise       = 2.0e-6;
  bit setup_bcr    = 1'b1;

  // step of the scenario, and the crossing it waits for
  int step         = 0;
  int wait_until   = 0;
  bit done         = 1'b0;
  int mark         = 0;

  // traffic
  bit hits_on      = 1'b0;
  bit triggers_on  = 1'b0;
  int next_trigger = -1;
  int next_read    = -1;
  int read_list[$];
  int read_index   = 0;
  int hits_from    = 0;
  int hush_from[$];
  int hush_to[$];
  int blackout_from[$];
  int blackout_to[$];
  int enabled_at   = -1;

  function new(string name);
    super.new(name);
    latency = 100;
    budget  = 60000;
  endfunction

  function void options();
    void'($value$plusargs("OCCUPANCY=%d", occupancy));
    void'($value$plusargs("NIBBLES=%d", nibbles));
    void'($value$plusargs("ORBIT=%d", orbit));
    void'($value$plusargs("LUMI_K=%d", k));
    void'($value$plusargs("LATENCY=%d", latency));
    void'($value$plusargs("LANES=%d", lanes));
  endfunction

  virtual function void run_stage(int index, int from);
    int ready;
    options();
    env.sb.check_targets = 1'b0;
    foreign_traffic();
    ready = configure(from);
    hits_on      = 1'b0;
    hits_from    = ready;
    triggers_on  = 1'b1;
    next_trigger = ready + latency + rng.exp_gap(real'(trigger_gap));
    if (read_gap > 0) next_read = ready + 40;
    read_list = '{`LROC_REG_LUMI_STATUS, `LROC_REG_LUMI_NIBBLE, `LROC_REG_CNT_LUMI_EXT,
                  `LROC_REG_LUMI_CTRL, `LROC_REG_ID, `LROC_REG_STATUS};
    wait_until = ready + 10;
  endfunction

  // ORBIT, a BCR after it, latency, lanes and monitoring. Returns the first
  // crossing whose hits are stored under them.
  function int configure(int from);
    int d;
    int ready;
    ready = from;
    if (setup_bcr) begin
      d = env.write(`LROC_REG_ORBIT, orbit, from);
      ready = env.bcr(d) + 1;
    end
    env.bcr_sent = 1'b1;
    if (latency != `LROC_LATENCY_RESET)
      ready = lroc_env::max2(ready, env.write(`LROC_REG_LATENCY, latency, from) + 2);
    if (lanes > 1)
      ready = lroc_env::max2(ready, env.write(`LROC_REG_LANES, lanes - 1, from) + 2);
    if (mon_interval > 0)
      ready = lroc_env::max2(ready, env.write(`LROC_REG_MON_INTERVAL, mon_interval, from) + 2);
    return ready;
  endfunction

  // ---------------------------------------------------------------------------
  // Every crossing: traffic, reads and the scenario
  // ---------------------------------------------------------------------------
  virtual function void on_crossing(int n);
    if (n == hits_from) hits_on = 1'b1;
    if (hits_on && !env.per_low && !hushed(n))
      env.sensor.background(n, n, 1.0e-4 * real'(occupancy), noise);
    if (triggers_on && next_trigger >= 0 && n >= next_trigger - 12) begin
      if (next_trigger > n + 4 && !blacked_out(next_trigger)) free_trigger(next_trigger);
      next_trigger += rng.exp_gap(real'(trigger_gap - 1));
    end
    if (next_read >= 0 && n >= next_read && !done) begin
      next_read = env.read(read_list[read_index % read_list.size()], n + 1) + read_gap -
          LROC_CMD_EFFECT;
      read_index++;
    end
    if (!done) begin
      if (n >= wait_until) scenario(n);
      env.note(n + 1);
    end
    if (n > 0 && n % 5000 == 0)
      lroc_report::info($sformatf("lumi: %0d nibbles ended, %0d compared, %0d events",
                                  env.model.lumi.ended.size(), env.model.lumi.nibbles_checked,
                                  env.sb.events_checked));
  endfunction

  // Steps of the scenario; each sets wait_until or leaves it to be called
  // again in the next crossing.
  pure virtual function void scenario(int n);

  function bit blacked_out(int t);
    foreach (blackout_from[k]) if (t >= blackout_from[k] && t <= blackout_to[k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit hushed(int n);
    foreach (hush_from[k]) if (n >= hush_from[k] && n <= hush_to[k]) return 1'b1;
    return 1'b0;
  endfunction

  function void blackout(int from, int to);
    blackout_from.push_back(from);
    blackout_to.push_back(to);
  endfunction

  // ---------------------------------------------------------------------------
  // Model state the steps wait for
  // ---------------------------------------------------------------------------
  function int nibbles_ended();
    return env.model.lumi.ended.size();
  endfunction

  function int nibbles_compared();
    return env.model.lumi.nibbles_checked;
  endfunction

  // crossings of the delayed stream since the nibble being counted started
  function int nibble_age(int n);
    if (env.model.lumi.nib == null) return -1;
    return n - env.model.lumi.nib.first - LROC_LUMI_DEPTH;
  endfunction

  function bit reading();
    return env.model.lumi.reading();
  endfunction

  // blocks of the readout in progress received so far, and its length
  function int readout_blocks(output int total);
    lroc_lumi_nibble prev;
    total = 0;
    if (env.model.lumi.readout < 0) return 0;
    prev  = env.model.lumi.ended[env.model.lumi.readout];
    total = prev.words() + 1;
    return prev.received;
  endfunction

  // the delayed stream has an orbit start within span of hit crossing h
  function bit near_orbit_start(int h, int span);
    for (int x = h - span; x <= h + span; x++) if (env.model.lumi.bunch(x) == 0) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // LUMI_CTRL writes
  // ---------------------------------------------------------------------------
  // With at given, the write is placed so that crossing W + at is an orbit
  // start, such as W + 197, the first that an enable can begin a nibble at,
  // or W - 8, the first whose counts a disable drops. Returns W.
  function int lumi_write(int value, int from, int at = LROC_NEVER);
    for (int tries = 0; tries < 4000 && at != LROC_NEVER; tries++) begin
      int slot;
      int w;
      slot = env.ctrl.find_free(from, 4);
      w    = env.ctrl.slot_first(slot + 3) + LROC_CMD_EFFECT;
      if (env.model.lumi.bunch(w + at) == 0) break;
      from = env.ctrl.slot_first(slot) + 1;
    end
    from = env.write(`LROC_REG_LUMI_CTRL, value, from);
    lroc_report::info($sformatf("LUMI_CTRL %h written, in effect in crossing %0d", value, from));
    return from;
  endfunction

  function int enable(int from, int at = LROC_NEVER);
    enabled_at = lumi_write((k << 4) | 1, from, at);
    return enabled_at;
  endfunction

  function int disable_counting(int from, int at = LROC_NEVER);
    return lumi_write(k << 4, from, at);
  endfunction

  // End of the scenario: counting off, traffic stops once the readout in
  // progress has been sent.
  function void finish(int n);
    void'(disable_counting(n + 1));
    step = 1000;
    wait_until = n + 20;
  endfunction

  function void finish_step(int n);
    if (reading() || env.model.lumi.counting()) return;
    hits_on     = 1'b0;
    triggers_on = 1'b0;
    done        = 1'b1;
    report();
  endfunction

  virtual function void report();
    lroc_lumi lumi;
    lumi = env.model.lumi;
    $display("FIGURE lumi nibbles_compared=%0d blocks=%0d bins=%0d counted_hits=%0d extended=%0d events=%0d register_spaced_max=%0d register_bound=%0d",
             lumi.nibbles_checked, lumi.blocks_checked, lumi.bins_checked, lumi.hits_counted,
             lumi.extended, env.sb.events_checked, env.sb.reg_spaced_max, env.sb.reg_bound);
    expect_true(lumi.nibbles_checked >= min_nibbles, $sformatf("%0d nibbles compared, %0d wanted",
                                                               lumi.nibbles_checked, min_nibbles));
    expect_true(env.sb.events_checked > 0, "no event compared");
  endfunction

  // Counters and the luminosity registers read at the end.
  virtual function void end_reads(int from);
    super.end_reads(from);
    from = env.last_action + 20;
    foreach (read_list[k]) from = env.read(read_list[k], from) + 15;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Nibbles under traffic at design or three times design occupancy
// -----------------------------------------------------------------------------
class lroc_test_lumi_nibbles extends lroc_lumi_test;
  function new(string name);
    super.new(name);
    read_gap = 150;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Two latencies: the bins follow the hit crossing, not the trigger
// -----------------------------------------------------------------------------
// Clusters in five regions at bunch 37 of every orbit make the bin easy to
// find, and a LATENCY write in mid-nibble must leave the histogram where it
// is. Triggers keep clear of the write, which frees the stored hits.
class lroc_test_lumi_latency extends lroc_lumi_test;
  int written = -1;

  function new();
    super.new("lumi_latency");
    latency = 20;
    nibbles = 3;
  endfunction

  virtual function void on_crossing(int n);
    if (hits_on && env.model.lumi.bunch(n) == 37)
      for (int r = 0; r < 5; r++) env.sensor.cluster(2 * r, 30 * r + 4, n, 3, 4);
    super.on_crossing(n);
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibbles_ended() >= 1 && nibble_age(n) > 8 * orbit) begin
        int slot;
        slot    = env.ctrl.find_free(n + 80, 4);
        written = env.ctrl.slot_first(slot + 3) + LROC_CMD_EFFECT;
        blackout(n, written + 60);
        void'(env.write(`LROC_REG_LATENCY, `LROC_LATENCY_MAX, n + 80));
        latency = `LROC_LATENCY_MAX;
        step = 2;
      end
      2: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    foreach (env.model.lumi.ended[k]) begin
      lroc_lumi_nibble nib;
      nib = env.model.lumi.ended[k];
      expect_true(nib.value(37) >= 5 * nib.orbits, $sformatf("bin 37 of nibble %0d holds %0d",
                                                              nib.number, nib.value(37)));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Pixel masks by core column and matrix, column masks
// -----------------------------------------------------------------------------
class lroc_test_lumi_masks extends lroc_lumi_test;
  function new();
    super.new("lumi_masks");
    occupancy = 3;
    nibbles   = 4;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibble_age(n) > 6 * orbit) begin
        // every pixel of core column 1 masked, and single pixels of column 0
        int d;
        d = env.pixel_write(9, 0, 7'h01 | (16 << 2), n + 1, `LROC_CFG_WR_CCOL);
        for (int p = 0; p < 6; p++) d = env.pixel_write(2 * p + 1, 20 * p + 3, 7'h01 | (16 << 2), d);
        lroc_report::info($sformatf("pixel masks written by crossing %0d", d));
        step = 2;
      end
      2: if (nibbles_ended() >= 1 && nibble_age(n) > 5 * orbit) begin
        // back to the reset configuration, then core column 0 masked
        int d;
        d = env.pixel_write(0, 0, 7'h40, n + 1, `LROC_CFG_WR_MATRIX);
        d = env.write(`LROC_REG_COLMASK_LO, 16'h0001, d + 200);
        lroc_report::info($sformatf("column mask written in crossing %0d", d));
        step = 3;
      end
      3: if (nibbles_ended() >= 2 && nibble_age(n) > 9 * orbit) begin
        void'(env.write(`LROC_REG_COLMASK_LO, 0, n + 1));
        step = 4;
      end
      4: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    $display("FIGURE lumi_masks masked_pixel_edges=%0d", env.model.hits_masked);
    expect_true(env.model.hits_masked >= 100, "too few hits on masked pixels");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Injected hits are counted
// -----------------------------------------------------------------------------
class lroc_test_lumi_inject extends lroc_lumi_test;
  int injections = 0;

  function new();
    super.new("lumi_inject");
    nibbles = 3;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        int d;
        d = enable_pixels(6, n + 1);
        d = settings(3, 4, 5, 1'b1, d);
        wait_until = enable(d) + 10;
        step = 1;
      end
      1: begin
        // one injection every 200 crossings or so, its trigger clear of others
        int d;
        int p;
        d = env.ctrl.slot_first(env.ctrl.find_free(n + 1, 1)) + LROC_CMD_EFFECT;
        p = d + 1 + 3;
        blackout(p + latency - 8, p + latency + 8);
        void'(inject(3, n + 1));
        injections++;
        wait_until = n + rng.range(150, 260);
        if (nibbles_ended() >= nibbles) finish(n);
      end
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    $display("FIGURE lumi_inject injections=%0d started=%0d", injections, env.model.inj_started);
    expect_true(env.model.inj_started >= 20, "too few injections");
  endfunction
endclass

// -----------------------------------------------------------------------------
// BCRs that move the bunch count, one at each of the eight crossings before a
// nibble boundary, and one that does not move it
// -----------------------------------------------------------------------------
// Frames start every four crossings, and 16 orbits of 64 crossings keep the
// boundary on one phase of them, so only two of the eight places fit a
// boundary. An orbit of 65 crossings, written to ORBIT and back, moves the
// phase by one where neither place is left.
class lroc_test_lumi_bcr extends lroc_lumi_test;
  bit taken[LROC_LUMI_DEPTH+1];
  int placed    = 0;
  int boundary  = -1;
  int unmoved   = 0;
  int nudges    = 0;
  int back_at   = -1;

  function new();
    super.new("lumi_bcr");
    orbit   = 64;
    nibbles = 14;
  endfunction

  // hit crossing of the orbit start at which the nibble being counted holds
  // its 16 orbits, from the model's bunch counts
  function int boundary_of();
    int h;
    int starts;
    if (env.model.lumi.nib == null) return -1;
    h      = env.model.lumi.nib.first;
    starts = 0;
    while (starts < (1 << k)) begin
      h++;
      if (env.model.lumi.bunch(h) == 0) starts++;
      if (h > env.model.lumi.nib.first + 40 * orbit) return -1;
    end
    return h;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibble_age(n) > 5 * orbit + 9) begin
        // in mid-nibble
        wait_until = env.bcr(n + 1) + 2 * orbit;
        step = 2;
      end
      2: begin
        // on an orbit start, where the count is 0 already
        for (int x = n + 8; x < n + 8 + orbit; x++) begin
          int slot;
          slot = env.ctrl.first_slot_from(x);
          if (env.model.lumi.bunch(x) != 0 || env.ctrl.slot_first(slot) != x ||
              !env.ctrl.slot_free(slot))
            continue;
          void'(env.bcr(x));
          unmoved++;
          break;
        end
        wait_until = n + orbit + 20;
        step = 3;
      end
      3: begin
        int b;
        b = boundary_of();
        if (b < 0 || b == boundary || b - n < 90 || b - n > 400) return;
        boundary = b;
        for (int j = 1; j <= LROC_LUMI_DEPTH; j++) begin
          int slot;
          slot = env.ctrl.first_slot_from(b - j);
          if (env.ctrl.slot_first(slot) != b - j || !env.ctrl.slot_free(slot) || taken[j]) continue;
          void'(env.bcr(b - j));
          taken[j] = 1'b1;
          placed++;
          lroc_report::info($sformatf("BCR of frame crossing %0d, %0d before the boundary %0d",
                                      b - j, j, b));
          wait_until = b + 20;
          break;
        end
        if (wait_until < b) begin
          wait_until = env.write(`LROC_REG_ORBIT, orbit + 1, n + 1) + orbit + 10;
          nudges++;
          step = 4;
        end
        if (placed == LROC_LUMI_DEPTH) begin
          mark = nibbles_ended();
          step = 5;
        end
      end
      4: begin
        wait_until = env.write(`LROC_REG_ORBIT, orbit, n + 1) + 10;
        step = 3;
      end
      5: if (nibbles_ended() >= mark + 2 || nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
    if (step == 3 && nibbles_ended() >= nibbles) finish(n);
  endfunction

  virtual function void report();
    int flagged;
    super.report();
    flagged = 0;
    foreach (env.model.lumi.ended[k]) if (env.model.lumi.ended[k].flags[`LROC_LFLAG_ORBIT]) flagged++;
    $display("FIGURE lumi_bcr before_boundary=%0d of %0d unmoved=%0d orbit_nudges=%0d flagged_nibbles=%0d",
             placed, LROC_LUMI_DEPTH, unmoved, nudges, flagged);
    expect_true(placed == LROC_LUMI_DEPTH, $sformatf("only %0d BCRs before a boundary", placed));
    expect_true(unmoved == 1, "no BCR on an orbit start");
  endfunction
endclass

// -----------------------------------------------------------------------------
// ORBIT raised and lowered in mid-nibble
// -----------------------------------------------------------------------------
// ORBIT goes from 100 to 300 in the second nibble and from 300 to 60 in the
// fourth. The first nibble of 60-crossing orbits ends before the readout of
// the 300 bins is complete, so it is extended.
class lroc_test_lumi_orbit extends lroc_lumi_test;
  function new();
    super.new("lumi_orbit");
    orbit   = 100;
    nibbles = 7;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibbles_ended() >= 1 && nibble_age(n) > 7 * orbit + 13) begin
        void'(env.write(`LROC_REG_ORBIT, 300, n + 1));
        orbit = 300;
        step = 2;
      end
      2: if (nibbles_ended() >= 3 && nibble_age(n) > 9 * orbit + 7) begin
        void'(env.write(`LROC_REG_ORBIT, 60, n + 1));
        orbit = 60;
        step = 3;
      end
      3: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    int top;
    super.report();
    top = 0;
    foreach (env.model.lumi.ended[k])
      if (env.model.lumi.ended[k].bin_count() > top) top = env.model.lumi.ended[k].bin_count();
    $display("FIGURE lumi_orbit most_bins=%0d extended=%0d", top, env.model.lumi.extended);
    expect_true(top == 300, "no nibble of 300 bins");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Resets in mid-nibble and in mid-readout, each with an access right after it
// -----------------------------------------------------------------------------
class lroc_test_lumi_reset extends lroc_lumi_test;
  bit periphery;
  int resets = 0;
  int reset_e[$];

  function new(bit periphery);
    super.new("lumi_reset_matrix");
    if (periphery) name = "lumi_reset_periphery";
    this.periphery = periphery;
    nibbles = 3;
    // a periphery reset returns LATENCY to its default, which the test keeps
    if (periphery) latency = `LROC_LATENCY_RESET;
  endfunction

  // Reset whose end crossing e is five crossings after a frame start, so
  // that a register read takes effect in e. Returns e.
  function int reset_now(int n);
    int e;
    int at;
    e  = env.ctrl.slot_first(env.ctrl.first_slot_from(n + 30)) + LROC_CMD_EFFECT;
    at = e - 4;
    blackout(at - 60, e + 30);
    // The specification does not give the first crossing whose hits a matrix
    // reset keeps from being formed. A hit of crossing h is allocated in
    // h + 2 (section 8.3), so hits of at - 2 and later meet the reset, and no
    // hit falls there. One region hit in each of the three crossings before
    // is formed ahead of the reset and must be counted.
    hush_from.push_back(at - 2);
    hush_to.push_back(at + 1);
    for (int d = 3; d <= 5; d++) env.hit(8 * (d % n_col()) + 2 * (d % 4), 180 - 4 * d, at - d, 2);
    if (periphery) begin
      env.cancel_frames(at - 4, env.command_ready(e));
      env.reset_pulse(1'b1, at, at + 2);
      // the first frame after lock is a read, and a hit lands in e
      void'(env.read(`LROC_REG_LUMI_STATUS, env.command_ready(e)));
      env.hit(5, 61, e, 3);
      env.hit(12, 100, e, 2);
    end else begin
      env.reset_pulse(1'b0, at, at + 2);
      void'(env.read(`LROC_REG_LUMI_STATUS, e - LROC_CMD_EFFECT));
      env.hit(5, 61, e, 3);
      env.hit(12, 100, e, 2);
      env.trigger(e + latency);
    end
    resets++;
    reset_e.push_back(e);
    if (periphery) lroc_report::info($sformatf("periphery reset from crossing %0d, E = %0d", at, e));
    else lroc_report::info($sformatf("matrix reset from crossing %0d, E = %0d", at, e));
    return e;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      // in mid-nibble
      1: if (nibbles_ended() >= 1 && nibble_age(n) > 7 * orbit + 11 && !reading()) begin
        int e;
        e = reset_now(n);
        wait_until = e + 1;
        step = 2;
      end
      2: begin
        if (periphery) wait_until = restart(n) + 2;
        step = periphery ? 20 : 3;
      end
      20: begin
        wait_until = enable(n + 1) + 10;
        step = 3;
      end
      // in mid-readout
      3: begin
        int got;
        int total;
        got = readout_blocks(total);
        if (reading() && got > total / 3 && got < total / 2) begin
          int e;
          e = reset_now(n);
          wait_until = e + 1;
          step = 4;
        end
      end
      4: begin
        if (periphery) wait_until = restart(n) + 2;
        mark = nibbles_ended();
        step = periphery ? 21 : 5;
      end
      21: begin
        wait_until = enable(n + 1) + 10;
        step = 5;
      end
      5: if (nibbles_ended() >= mark + 2) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  // After a periphery reset: ORBIT and a BCR again. Returns the crossing the
  // BCR takes effect, after which counting is enabled.
  function int restart(int n);
    int from;
    int d;
    from = env.command_ready(reset_e[$]) + 8;
    d = env.write(`LROC_REG_ORBIT, orbit, from);
    if (lanes > 1) void'(env.write(`LROC_REG_LANES, lanes - 1, d));
    return env.bcr(d);
  endfunction

  virtual function void report();
    super.report();
    $display("FIGURE lumi_reset resets=%0d dropped_blocks=%0d", resets, env.model.lumi.dropped_blocks);
    expect_true(resets == 2, "resets not placed");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Register reads and monitoring blocks beside luminosity blocks
// -----------------------------------------------------------------------------
// Reads 40 crossings apart and monitoring every 100 crossings share lane 0's
// service slots with the readouts of nibbles of 32 orbits. From the third
// readout on, reads 17 crossings apart and monitoring every 4 crossings
// starve the readout until a nibble is extended. The register-read bound of
// 40 crossings holds throughout.
class lroc_test_lumi_services extends lroc_lumi_test;
  int starve_from = -1;
  int starve_to   = -1;

  function new();
    super.new("lumi_services");
    orbit        = 100;
    k            = 5;
    mon_interval = 100;
    read_gap     = 40;
    nibbles      = 5;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        read_list.push_back(`LROC_REG_CNT_FRAMES);
        read_list.push_back(`LROC_REG_MON_INTERVAL);
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibbles_ended() >= 2 && reading()) begin
        starve_from = env.write(`LROC_REG_MON_INTERVAL, 4, n + 1);
        read_gap    = 17;
        step = 2;
      end
      2: if (env.model.lumi.extended > 0 || nibbles_ended() >= 4) begin
        starve_to = env.write(`LROC_REG_MON_INTERVAL, 100, n + 1);
        read_gap  = 40;
        step = 3;
      end
      3: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    $display("FIGURE lumi_services register_reads=%0d register_spaced_max=%0d register_max=%0d bound=%0d monitoring_blocks=%0d lumi_blocks=%0d extended=%0d starved_from=%0d starved_to=%0d",
             env.sb.reads_checked, env.sb.reg_spaced_max, env.sb.reg_latency_max,
             env.sb.reg_bound, env.sb.mon_blocks, env.model.lumi.blocks_checked,
             env.model.lumi.extended, starve_from, starve_to);
    expect_true(env.sb.reg_spaced_max >= 0 && env.sb.reg_spaced_max <= env.sb.reg_bound,
                "register-read latency not measured within its bound");
    expect_true(env.sb.mon_blocks >= 50, "too few monitoring blocks");
    expect_true(env.model.lumi.extended > 0, "no nibble extended");
  endfunction
endclass

// -----------------------------------------------------------------------------
// One to four lanes
// -----------------------------------------------------------------------------
class lroc_test_lumi_lanes extends lroc_lumi_test;
  function new();
    super.new("lumi_lanes");
    nibbles = 5;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1, 2, 3, 4: if (nibbles_ended() >= step && nibble_age(n) > 4 * orbit) begin
        // LANES is written with no event in the table
        int slot;
        int w;
        slot = env.ctrl.find_free(n + 200, 4);
        w    = env.ctrl.slot_first(slot + 3) + LROC_CMD_EFFECT;
        blackout(n, w + 30);
        void'(env.write(`LROC_REG_LANES, (step < 4) ? step : 0, n + 200));
        step++;
      end
      5: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    for (int l = 1; l < `LROC_LANES; l++)
      expect_true(env.merge.data_per_lane[l] > 0, $sformatf("no data on lane %0d", l));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Counting disabled and enabled again in mid-readout and in mid-nibble
// -----------------------------------------------------------------------------
// Orbits of 201 crossings move the orbit starts across the frame phases, so
// that the enables can be placed with an orbit start in W + 197, where the
// first nibble begins, and in W + 196, where it does not. The disables meet
// orbit starts in W - 8, whose counts they drop, and in W - 9.
class lroc_test_lumi_enable extends lroc_lumi_test;
  int first_w[$];
  int first_at[$];

  function new();
    super.new("lumi_enable");
    orbit   = 201;
    nibbles = 4;
  endfunction

  function void enable_edge(int n, int at);
    int w;
    w = enable(n + 1, at);
    first_w.push_back(w);
    first_at.push_back(at);
    wait_until = w + 10;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        enable_edge(n, LROC_LUMI_FIRST);
        step = 1;
      end
      1: begin
        int got;
        int total;
        got = readout_blocks(total);
        if (reading() && got > total / 3) begin
          wait_until = disable_counting(n + 1, -LROC_LUMI_DEPTH) + 40;
          step = 2;
        end
      end
      2: begin
        expect_true(reading(), "readout over before the enable");
        enable_edge(n, LROC_LUMI_FIRST - 1);
        step = 3;
      end
      3: if (nibbles_ended() >= 2 && nibble_age(n) > 9 * orbit && !reading()) begin
        wait_until = disable_counting(n + 1, -LROC_LUMI_DEPTH - 1) + 100;
        step = 4;
      end
      4: begin
        enable_edge(n, LROC_LUMI_FIRST + 5);
        step = 5;
      end
      5: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    foreach (first_w[k])
      lroc_report::info($sformatf("enable in crossing %0d with an orbit start in W + %0d", first_w[k],
                                  first_at[k]));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reads on the crossing before and the crossing of a nibble change
// -----------------------------------------------------------------------------
// A read takes effect only in every fourth crossing, in step with the frames.
// An enable with the first orbit start in W + 200 puts a read on h + 8 of
// every orbit start h that begins or ends a nibble, the last crossing that
// does not show the change, and one in W + 199 puts a read on h + 9, the
// first that does. LUMI_STATUS is read there when a nibble begins, and it
// takes turns with LUMI_NIBBLE when a nibble ends.
class lroc_test_lumi_read_edges extends lroc_lumi_test;
  int edge_offset = -1;
  int first_h     = -1;
  int probed_h    = -1;
  int edges       = 0;
  int edge_reads  = 0;

  function new();
    super.new("lumi_read_edges");
    orbit   = 201;
    nibbles = 3;
  endfunction

  // directed reads on exact crossings, so no foreign frame may take a slot
  virtual function void run_stage(int index, int from);
    super.run_stage(index, from);
    env.ctrl.foreign_rate = 0;
  endfunction

  function void enable_at(int n, int at);
    int w;
    w           = enable(n + 1, at);
    first_h     = w + at;
    edge_offset = (at % 4 == 0) ? LROC_LUMI_SHOWN - 1 : LROC_LUMI_SHOWN;
    wait_until  = w + 10;
  endfunction

  // Nibbles hold 2^k orbits of a fixed length, so the next change is known
  // well ahead of it.
  virtual function void on_crossing(int n);
    int h;
    h = -1;
    if (env.model.lumi.nib != null) h = env.model.lumi.nib.first + (orbit << k);
    else if (env.model.lumi.armed || first_h > n) h = first_h;
    if (edge_offset >= 0 && h > probed_h && n >= h - 60) begin
      int order[2];
      int first;
      probed_h = h;
      edges++;
      first = (env.model.lumi.nib == null) ? 0 : edges % 2;
      order[first]     = `LROC_REG_LUMI_STATUS;
      order[1 - first] = `LROC_REG_LUMI_NIBBLE;
      // A read is an ID frame and an address frame, and takes effect with
      // the second, so the pair goes in the two slots before r.
      foreach (order[j]) begin
        int r;
        int slot;
        r    = h + edge_offset + 8 * j;
        slot = env.ctrl.first_slot_from(r - LROC_CMD_EFFECT - 4);
        if (env.ctrl.slot_first(slot + 1) + LROC_CMD_EFFECT != r || !env.ctrl.slot_free(slot) ||
            !env.ctrl.slot_free(slot + 1))
          continue;
        void'(env.read(order[j], env.ctrl.slot_first(slot)));
        if (j == 0) edge_reads++;
      end
    end
    super.on_crossing(n);
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        enable_at(n, LROC_LUMI_FIRST + 3);
        step = 1;
      end
      1: if (nibbles_ended() >= nibbles) begin
        wait_until  = disable_counting(n + 1) + 20;
        edge_offset = -1;
        first_h     = -1;
        step = 2;
      end
      2: if (!reading() && !env.model.lumi.counting()) begin
        mark = nibbles_ended();
        enable_at(n, LROC_LUMI_FIRST + 2);
        step = 3;
      end
      3: if (nibbles_ended() >= mark + nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    super.report();
    $display("FIGURE lumi_read_edges edges=%0d edge_reads=%0d reads_near_change=%0d", edges,
             edge_reads, env.model.lumi.reads_near);
    expect_true(edge_reads >= 2 * nibbles, "too few reads on a nibble change");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Hits lost to a full region and to a stamp reload are counted
// -----------------------------------------------------------------------------
// Every 700 crossings three regions get eight hits in 22 crossings, so the
// seventh and eighth are lost. No trigger selects them, and the background is
// held off from 130 crossings more than a latency before each burst, because
// an entry whose release the model cannot place, such as one still waiting
// for its drain, would leave a full region undecided. Once, one
// region's stamp is moved and a BCR reloads it, with untagged hits that the
// reload frees, one allocated in the reload crossing and one stored after it.
class lroc_test_lumi_losses extends lroc_lumi_test;
  localparam int BURST_GAP  = 700;
  localparam int BURST_HITS = 8;
  localparam int UP_COL     = 12;
  localparam int UP_ROW     = 80;
  localparam int QUIET      = 130;
  int burst_cols[3] = '{2, 8, 14};
  int burst_rows[3] = '{40, 120, 170};
  int next_burst    = -1;
  int bursts        = 0;
  int reload_at     = -1;

  function new();
    super.new("lumi_losses");
    nibbles = 3;
  endfunction

  virtual function void run_stage(int index, int from);
    super.run_stage(index, from);
    next_burst = hits_from + latency + QUIET + 100;
  endfunction

  virtual function void on_crossing(int n);
    if (hits_on && !done && n == next_burst - latency - QUIET - 10) begin
      hush_from.push_back(next_burst - latency - QUIET);
      hush_to.push_back(next_burst + 3 * BURST_HITS + 2);
      blackout(next_burst + latency - 2, next_burst + 3 * BURST_HITS + latency + 2);
    end
    if (hits_on && !done && n == next_burst) begin
      foreach (burst_cols[r])
        for (int j = 0; j < BURST_HITS; j++)
          env.hit(burst_cols[r] + j % 2, burst_rows[r] + (j / 2) % 2, n + 3 * j, 2);
      bursts++;
      next_burst += BURST_GAP;
    end
    super.on_crossing(n);
  endfunction

  // Stamp moved 140 crossings before the BCR takes effect in b, then the hits
  // of the desync test around b
  function void reload(int n);
    int b;
    int upset;
    b     = env.bcr(n + 450);
    upset = b - latency - 40;
    hush_from.push_back(upset - latency - QUIET);
    hush_to.push_back(b + 10);
    blackout(upset - 12, b + latency + 12);
    env.stamp_upset(upset, UP_COL, UP_ROW, 37);
    env.hit(UP_COL, UP_ROW, b - 20, 2);
    env.hit(UP_COL + 1, UP_ROW, b - latency - 5, 2);
    env.hit(UP_COL + 1, UP_ROW + 1, b - 1, 2);
    env.hit(UP_COL, UP_ROW + 1, b, 2);
    env.trigger(b + latency);
    env.hit(UP_COL + 1, UP_ROW, b + 7, 3);
    env.trigger(b + 7 + latency);
    reload_at = b;
    lroc_report::info($sformatf("stamp moved in crossing %0d, BCR in effect in %0d", upset, b));
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        wait_until = enable(n + 1) + 10;
        step = 1;
      end
      1: if (nibbles_ended() >= 1 && nibble_age(n) > 4 * orbit) begin
        reload(n);
        step = 2;
      end
      2: if (nibbles_ended() >= nibbles) finish(n);
      default: finish_step(n);
    endcase
  endfunction

  virtual function void report();
    int losses;
    super.report();
    losses = 0;
    for (int c = 0; c < n_col(); c++) losses += env.model.cnt[`LROC_REG_CNT_LOSS0+c].total();
    $display("FIGURE lumi_losses bursts=%0d full_region_losses=%0d region_losses=%0d reload=%0d",
             bursts, env.model.hits_lost, losses, reload_at);
    expect_true(env.model.hits_lost >= 2 * 3 * 8, "too few hits lost to a full region");
    expect_true(losses > env.model.hits_lost, "no hit lost to the stamp reload");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_lumi;
  static function lroc_test create(string name);
    lroc_test_lumi_reset reset_test;
    case (name)
      "lumi_nibbles":         begin lroc_test_lumi_nibbles t = new(name); return t; end
      "lumi_latency":         begin lroc_test_lumi_latency t = new; return t; end
      "lumi_masks":           begin lroc_test_lumi_masks t = new; return t; end
      "lumi_inject":          begin lroc_test_lumi_inject t = new; return t; end
      "lumi_bcr":             begin lroc_test_lumi_bcr t = new; return t; end
      "lumi_orbit":           begin lroc_test_lumi_orbit t = new; return t; end
      "lumi_reset_matrix":    begin reset_test = new(1'b0); return reset_test; end
      "lumi_reset_periphery": begin reset_test = new(1'b1); return reset_test; end
      "lumi_services":        begin lroc_test_lumi_services t = new; return t; end
      "lumi_lanes":           begin lroc_test_lumi_lanes t = new; return t; end
      "lumi_enable":          begin lroc_test_lumi_enable t = new; return t; end
      "lumi_losses":          begin lroc_test_lumi_losses t = new; return t; end
      "lumi_read_edges":      begin lroc_test_lumi_read_edges t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
