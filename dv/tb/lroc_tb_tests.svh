// =============================================================================
// lroc_tb_tests.svh : directed end-to-end tests and their registry
// =============================================================================

// -----------------------------------------------------------------------------
// Test base
// -----------------------------------------------------------------------------
virtual class lroc_test;
  string   name;
  lroc_env env;
  int      budget       = 20000;
  int      phase        = 0;
  int      quiet_since  = -1;
  int      quiet_length = 60;
  int      latency      = 400;
  bit      no_dut       = 1'b0;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual function void build();

  virtual function void on_crossing(int n);
  endfunction

  function int n_col();
    return env.n_col;
  endfunction

  // Commands addressed to other chips in the free frame slots of a random
  // test, per thousand slots, +FOREIGN=N to change the rate
  function void foreign_traffic(int rate = 30);
    void'($value$plusargs("FOREIGN=%d", rate));
    env.ctrl.foreign_rate = rate;
  endfunction

  // hit of one pixel and the trigger that selects it
  function void hit_trigger(int col, int row, int h, int width = 3);
    env.hit(col, row, h, width);
    env.trigger(h + latency);
  endfunction

  // Counters read at the end of every test.
  virtual function void end_reads(int from);
    int list[$];
    list = '{`LROC_REG_ID, `LROC_REG_CNT_FRAMES, `LROC_REG_CNT_LOST, `LROC_REG_CNT_TAGERR,
             `LROC_REG_CNT_BCERR, `LROC_REG_CNT_REQERR, `LROC_REG_CNT_TIMEOUT,
             `LROC_REG_CNT_MARKERR, `LROC_REG_CNT_TRUNC, `LROC_REG_EVCNT_LO, `LROC_REG_NEXT_TAG,
             `LROC_REG_STATUS};
    for (int c = 0; c < n_col(); c++)
      if (c == 0 || env.model.cnt[`LROC_REG_CNT_LOSS0+c].total() > 0)
        list.push_back(`LROC_REG_CNT_LOSS0 + c);
    foreach (list[k]) from = env.read(list[k], from) + 15;
  endfunction

  // End sequence: traffic drained, counters read back, a quiet tail.
  function bit finished(int n);
    case (phase)
      0: if (n > env.last_action && env.quiet()) begin
        end_reads(n + 1);
        phase = 1;
      end
      1: if (n > env.last_action && env.quiet()) begin
        quiet_since = n;
        phase       = 2;
      end
      default: if (n >= quiet_since + quiet_length) begin
        if (env.ctrl.foreign_total() > 0)
          lroc_report::info($sformatf("%0d commands addressed to other chips", env.ctrl.foreign_total()));
        return 1'b1;
      end
    endcase
    return 1'b0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Smoke: one hit, one trigger
// -----------------------------------------------------------------------------
class lroc_test_smoke extends lroc_test;
  function new();
    super.new("smoke");
    budget = 1500;
  endfunction

  virtual function void build();
    int h;
    h = env.setup(10);
    latency = 10;
    hit_trigger(3, 5, h + 20, 4);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Single hits at several latencies, columns, rows and regions
// -----------------------------------------------------------------------------
class lroc_test_single_hits extends lroc_test;
  function new();
    super.new("single_hits");
    budget = 8000;
  endfunction

  virtual function void build();
    int lat[4] = '{10, 37, 100, 400};
    int from;
    from = env.command_ready(env.first_e);
    foreach (lat[k]) begin
      int h;
      int cols;
      h    = env.setup(lat[k], 1, from);
      latency = lat[k];
      cols = 8 * n_col();
      // one pixel per event, walking columns, rows and pixel-in-region
      for (int i = 0; i < 8; i++) begin
        int col;
        int row;
        col = (i * 37 + k * 11) % cols;
        row = (i * 53 + k * 29) % 192;
        if (i == 0) begin
          col = cols - 1;
          row = 191;
        end
        if (i == 1) begin
          col = 0;
          row = 0;
        end
        hit_trigger(col, row, h + 10 + 60 * i, 1 + (i % 5));
      end
      // two hits of one event in different columns and one region row apart
      env.hit(1, 10, h + 600, 2);
      env.hit(cols - 2, 11, h + 600, 2);
      env.hit(9, 40, h + 600, 2);
      env.trigger(h + 600 + lat[k]);
      from = h + 600 + lat[k] + 80;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Clusters across region, core column and row-delta borders
// -----------------------------------------------------------------------------
class lroc_test_clusters extends lroc_test;
  function new();
    super.new("clusters");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int l;
    l = 20;
    h = env.setup(l);
    latency = l;

    // 2x2 cluster on the corner of four regions
    env.sensor.cluster(1, 1, h + 10, 5, 4);
    env.trigger(h + 10 + l);

    // whole region, all four pixels
    env.sensor.cluster(4, 20, h + 70, 6, 4);
    env.trigger(h + 70 + l);

    // pair across the core column border
    env.hit(7, 30, h + 130, 3);
    env.hit(8, 30, h + 130, 4);
    env.trigger(h + 130 + l);

    // pair across a region row border, and a column of hits with deltas
    // of 0, 1, 15 and 16 region rows
    env.hit(2, 3, h + 190, 2);
    env.hit(2, 4, h + 190, 2);
    env.hit(3, 4, h + 190, 2);
    env.hit(0, 34, h + 190, 2);
    env.hit(0, 68, h + 190, 2);
    env.hit(6, 68, h + 190, 7);
    env.trigger(h + 190 + l);

    // last core column and last row
    env.sensor.cluster(8 * n_col() - 2, 190, h + 250, 2, 4);
    env.hit(8 * n_col() - 9, 191, h + 250, 2);
    env.trigger(h + 250 + l);

    // a cluster in every core column in one event
    for (int c = 0; c < n_col(); c++) env.sensor.cluster(8 * c + 3, 2 * c + 1, h + 310, 3, 2);
    env.trigger(h + 310 + l);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Every ToT code, overflow by length and by expiry
// -----------------------------------------------------------------------------
class lroc_test_tot_codes extends lroc_test;
  function new();
    super.new("tot_codes");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int l;
    l = 40;
    h = env.setup(l);
    latency = l;

    // codes 1 to 14, one pixel each, in one event
    for (int w = 1; w <= 14; w++) env.hit(w, 7 + 2 * (w % 3), h + 10, w);
    // 15 and beyond
    env.hit(15, 7, h + 10, 15);
    env.hit(0, 9, h + 10, 22);
    env.trigger(h + 10 + l);

    // all four pixels of one region with different codes
    env.hit(4, 60, h + 80, 1);
    env.hit(5, 60, h + 80, 14);
    env.hit(4, 61, h + 80, 15);
    env.hit(5, 61, h + 80, 9);
    env.trigger(h + 80 + l);

    // still high when the entry expires: latency 2
    h = env.setup(2, 1, h + 200);
    latency = 2;
    env.hit(12, 100, h + 10, 12);
    env.hit(14, 100, h + 10, 3);
    env.trigger(h + 12);
    env.hit(10, 120, h + 70, 14);
    env.trigger(h + 72);

    // the expiry boundary k >= L + 4 at latency 8: 11 reports 11, 12 reports 15
    h = env.setup(8, 1, h + 150);
    latency = 8;
    env.hit(3, 30, h + 10, 11);
    env.hit(7, 30, h + 10, 12);
    env.hit(9, 31, h + 10, 13);
    env.trigger(h + 18);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Masked pixels through PIX_CMD writes, trims and read-back
// -----------------------------------------------------------------------------
class lroc_test_pixel_mask extends lroc_test;
  function new();
    super.new("pixel_mask");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int l;
    int d;
    l = 30;
    h = env.setup(l);
    latency = l;

    // mask (5, 9), trim 3 on (6, 9) and (12, 100)
    d = env.pixel_write(5, 9, 7'h01 | (20 << 2), h);
    d = env.pixel_write(6, 9, 3 << 2, d);
    d = env.pixel_write(12, 100, 7'h01, d);
    env.trim_probe(5, 9);
    env.trim_probe(6, 9);
    env.trim_probe(7, 9);
    // read back the first one
    d = env.pixel_write(5, 9, 7'h01 | (20 << 2), d, `LROC_CFG_RD_PIXEL);
    void'(env.read(`LROC_REG_PIX_RDATA, d + 3));
    h = d + 30;

    // masked pixel alone, masked pixel in a pair, unmasked neighbours
    env.hit(5, 9, h, 3);
    env.trigger(h + l);
    env.hit(5, 9, h + 60, 3);
    env.hit(4, 9, h + 60, 5);
    env.hit(6, 9, h + 60, 2);
    env.trigger(h + 60 + l);
    env.hit(12, 100, h + 120, 3);
    env.hit(13, 101, h + 120, 4);
    env.trigger(h + 120 + l);

    // unmask and hit again
    d = env.pixel_write(5, 9, 7'h00, h + 200);
    h = d + 20;
    env.hit(5, 9, h, 3);
    env.trigger(h + l);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Masked core column
// -----------------------------------------------------------------------------
class lroc_test_colmask extends lroc_test;
  function new();
    super.new("colmask");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int l;
    int d;
    int hi_col;
    l = 25;
    h = env.setup(l);
    latency = l;
    hi_col = (n_col() > 17) ? 17 : -1;
    d = env.write(`LROC_REG_COLMASK_LO, 16'h0002, h);
    if (hi_col > 0) d = env.write(`LROC_REG_COLMASK_HI, 16'h0002, d);
    h = d + 20;
    for (int c = 0; c < n_col() && c < 20; c++) env.hit(8 * c + 2, 40 + c, h, 3);
    env.trigger(h + l);
    env.hit(8 + 5, 10, h + 60, 3);
    env.trigger(h + 60 + l);
    void'(env.read(`LROC_REG_COLMASK_LO, h + 90));

    // unmask and hit again
    d = env.write(`LROC_REG_COLMASK_LO, 0, h + 120);
    if (hi_col > 0) d = env.write(`LROC_REG_COLMASK_HI, 0, d);
    h = d + 20;
    for (int c = 0; c < n_col() && c < 20; c++) env.hit(8 * c + 3, 50 + c, h, 2);
    env.trigger(h + l);
  endfunction
endclass

// -----------------------------------------------------------------------------
// The seventh hit in a region is lost and counted
// -----------------------------------------------------------------------------
class lroc_test_region_loss extends lroc_test;
  function new();
    super.new("region_loss");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int l;
    l = 100;
    h = env.setup(l);
    latency = l;

    // region (ccol 0, rrow 10, rcol 1): seven hits in seven crossings
    for (int k = 0; k < 7; k++) env.hit(2 + k % 2, 20 + (k / 2) % 2, h + k, 1);
    env.trigger(h + 1 + l);
    env.trigger(h + 6 + l);

    // region in the last core column: eight hits, two lost, then one more
    // after the unselected entries have expired
    for (int k = 0; k < 8; k++) env.hit(8 * n_col() - 1 - k % 2, 150 + (k / 2) % 2, h + 2 * k, 2);
    env.trigger(h + 14 + l);
    env.hit(8 * n_col() - 1, 150, h + l + 40, 2);
    env.trigger(h + 40 + 2 * l);

    // unselected entries free for hits of h + L + 5: six hits from g, a hit
    // of g + L + 4 is lost and one of g + L + 5 takes entry 0
    begin
      int g;
      g = h + 30;
      for (int k = 0; k < 6; k++) env.hit(10 + k % 2, 60 + (k / 2) % 2, g + k, 1);
      env.hit(11, 61, g + l + 4, 1);
      env.hit(10, 60, g + l + 5, 1);
      env.trigger(g + l + 4 + l);
      env.trigger(g + l + 5 + l);
    end

    // a drained entry frees for hits of x - 1, x its grant crossing: the
    // selected hit of s drains in s + L + 7, so a hit of s + L + 5 is lost
    // and one of s + L + 6 is stored
    begin
      int s;
      s = h + 60;
      env.hit(4, 80, s, 1);
      for (int k = 1; k < 6; k++) env.hit(4 + k % 2, 80 + (k / 2) % 2, s + 9 + k, 1);
      env.trigger(s + l);
      env.hit(5, 81, s + l + 5, 1);
      env.hit(4, 81, s + l + 6, 1);
      env.trigger(s + l + 6 + l);
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Region losses of one core column past the counter's limit
// -----------------------------------------------------------------------------
// One pixel of every region of core column 0 fires every other crossing. A
// region is full after six hits, and at the largest latency nothing expires
// during the run, so each later hit is lost (384 per round).
class lroc_test_loss_saturation extends lroc_test;
  function new();
    super.new("loss_saturation");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int rounds;
    latency = `LROC_LATENCY_MAX;
    h       = env.setup(latency);
    rounds  = 200;
    void'($value$plusargs("ROUNDS=%d", rounds));
    for (int k = 0; k < rounds; k++)
      for (int col = 0; col < 8; col += 2)
        for (int row = 0; row < 192; row += 2) env.hit(col, row, h + 2 * k, 1);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Largest latency
// -----------------------------------------------------------------------------
class lroc_test_latency_max extends lroc_test;
  function new();
    super.new("latency_max");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int l;
    l = `LROC_LATENCY_MAX;
    h = env.setup(l);
    latency = l;
    hit_trigger(10, 10, h + 5, 4);
    hit_trigger(8 * n_col() - 3, 77, h + 100, 6);
    env.sensor.cluster(9, 150, h + 200, 3, 4);
    env.trigger(h + 200 + l);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Events in consecutive crossings
// -----------------------------------------------------------------------------
class lroc_test_consecutive extends lroc_test;
  function new();
    super.new("consecutive");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int l;
    int f;
    l = 30;
    h = env.setup(l);
    latency = l;

    // pattern 1111 in one frame, a hit in each crossing
    f = env.ctrl.slot_first(env.ctrl.first_slot_from(h + 20 + l));
    for (int k = 0; k < 4; k++) begin
      env.hit(2 * k + 1, 10 + 3 * k, f + k - l, 2);
      env.trigger(f + k);
    end

    // two consecutive frames, eight triggers, hits in some of the crossings
    f = env.ctrl.slot_first(env.ctrl.first_slot_from(f + 80));
    for (int k = 0; k < 8; k++) begin
      if (k != 2 && k != 5) env.hit(8 * ((k * 3) % n_col()) + k, 100 + k, f + k - l, 1 + k);
      env.trigger(f + k);
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reset of one domain in mid-traffic, then an access right after it
// -----------------------------------------------------------------------------
class lroc_test_reset extends lroc_test;
  bit periphery;
  int reset_at;

  function new(bit periphery);
    super.new("reset_matrix");
    if (periphery) name = "reset_periphery";
    this.periphery = periphery;
    budget         = 5000;
  endfunction

  virtual function void build();
    int h;
    int l;
    int e;
    int first;
    int cols;
    l       = 40;
    latency = l;
    cols    = 8 * n_col();
    h       = env.setup(l);

    // a trimmed pixel, kept by a periphery reset and reset by a matrix reset
    first = env.pixel_write(3, 20, 5 << 2, h);
    env.trim_probe(3, 20);
    h = first + 10;

    // traffic: a hit and its trigger every 12 crossings, running into the reset
    reset_at = h + 12 * 10 + l + 3;
    e        = reset_at + 3 + 2;
    for (int k = 0; k < 20; k++) begin
      int t;
      t = h + 12 * k + l;
      if (periphery && t > reset_at - 8) break;
      hit_trigger((3 + 5 * k) % cols, 20 + 3 * k, h + 12 * k, 2 + k % 4);
    end
    env.reset_pulse(periphery, reset_at, reset_at + 3);

    if (periphery) begin
      // Registers are back at their defaults (latency 400). The decoder needs
      // four syncs, so nothing is sent until then; the first frame after lock
      // is a trigger, then a BCR, then a hit in crossing E and its trigger.
      latency = 400;
      first   = env.command_ready(e);
      env.cancel_frames(reset_at - 4, first);
      env.trigger(first);
      void'(env.bcr(first + 1));
      env.hit(50 % cols, 60, e, 3);
      env.trigger(e + 400);
      env.hit(51 % cols, 61, e + 1, 3);
      env.trigger(e + 1 + 400);
      void'(env.read(`LROC_REG_LATENCY, first + 30));
    end else begin
      // a hit in crossing E with its trigger, a trigger whose window starts
      // before E, and a hit two crossings later
      env.hit(50 % cols, 60, e, 3);
      env.trigger(e + l);
      env.trigger(e + l - 2);
      env.hit(52 % cols, 62, e + 2, 3);
      env.trigger(e + 2 + l);
      void'(env.read(`LROC_REG_ID, e));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// LATENCY write in mid-traffic: stored hits are freed and counted
// -----------------------------------------------------------------------------
class lroc_test_latency_write extends lroc_test;
  function new();
    super.new("latency_write");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int top_col;
    latency = 100;
    h       = env.setup(latency);
    top_col = 8 * n_col() - 1;

    // first write, same latency, taking effect in d: the reload reaches the
    // regions in d + 1, so two stored hits and the hits of d - 2 and d - 1
    // are counted
    d = env.write(`LROC_REG_LATENCY, 100, h + 120);
    env.hit(1, 10, d - 50, 2);
    env.hit(2, 30, d - 40, 2);
    env.hit(3, 50, d - 2, 1);
    env.hit(top_col, 20, d - 1, 1);
    void'(env.read(`LROC_REG_CNT_LOSS0, d + 20));
    void'(env.read(`LROC_REG_CNT_LOSS0 + n_col() - 1, d + 40));

    // second write, to 60: in the last column the entry that the new latency
    // expires in d + 1 is freed without being counted, one that expired by
    // the old latency in d is gone, and the neighbours are counted; in
    // column 0 the entry that the old latency would expire in d + 1 is counted
    d = env.write(`LROC_REG_LATENCY, 60, d + 140);
    env.hit(top_col, 40, d - 65, 1);
    env.hit(top_col - 2, 60, d - 64, 1);
    env.hit(top_col - 4, 80, d - 66, 1);
    env.hit(top_col - 6, 100, d - 106, 1);
    env.hit(4, 100, d - 105, 1);
    void'(env.read(`LROC_REG_CNT_LOSS0 + n_col() - 1, d + 20));
    void'(env.read(`LROC_REG_CNT_LOSS0, d + 40));

    // hits of d and later are stored and read with the new latency, and a
    // trigger whose window starts before d has the gap flag
    latency = 60;
    env.hit(5, 70, d, 3);
    env.hit(6, 72, d + 1, 3);
    env.trigger(d - 1 + 60);
    env.trigger(d + 60);
    env.trigger(d + 1 + 60);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random traffic at design occupancy with Poisson triggers at 1 MHz
// -----------------------------------------------------------------------------
class lroc_test_random extends lroc_test;
  int triggers = 150;

  function new();
    super.new("random_traffic");
    budget = 15000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int last_hit;
    int lanes;
    int format;
    lroc_rng rng;
    latency = 100;
    h       = env.setup(latency);
    rng     = new(env.sensor.rng.next());
    void'($value$plusargs("TRIGGERS=%d", triggers));
    if ($value$plusargs("LANES=%d", lanes) && lanes > 1)
      h = lroc_env::max2(h, env.write(`LROC_REG_LANES, lanes - 1, env.command_ready(env.first_e)) + 2);
    if ($value$plusargs("FORMAT=%d", format) && format[0])
      h = lroc_env::max2(h, env.write(`LROC_REG_MODE, 2, env.command_ready(env.first_e)) + 2);
    foreign_traffic();
    last_hit = h + 40 * triggers;
    env.sensor.background(h, last_hit, 1.0e-4, 2.0e-6);
    env.note(last_hit + 20);
    t = h + latency;
    for (int k = 0; k < triggers; k++) begin
      t += rng.exp_gap(40.0);
      if (t > last_hit + latency) break;
      env.trigger(t);
    end
    budget = last_hit + latency + 2000;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests;
  static function lroc_test create(string name);
    lroc_test_reset reset_test;
    case (name)
      "smoke":           begin lroc_test_smoke t = new; return t; end
      "single_hits":     begin lroc_test_single_hits t = new; return t; end
      "clusters":        begin lroc_test_clusters t = new; return t; end
      "tot_codes":       begin lroc_test_tot_codes t = new; return t; end
      "pixel_mask":      begin lroc_test_pixel_mask t = new; return t; end
      "colmask":         begin lroc_test_colmask t = new; return t; end
      "region_loss":     begin lroc_test_region_loss t = new; return t; end
      "loss_saturation": begin lroc_test_loss_saturation t = new; return t; end
      "latency_max":     begin lroc_test_latency_max t = new; return t; end
      "consecutive":     begin lroc_test_consecutive t = new; return t; end
      "reset_periphery": begin reset_test = new(1'b1); return reset_test; end
      "reset_matrix":    begin reset_test = new(1'b0); return reset_test; end
      "random_traffic":  begin lroc_test_random t = new; return t; end
      "latency_write":   begin lroc_test_latency_write t = new; return t; end
      "selftest":        begin lroc_test_selftest t = new; return t; end
      default: begin
        lroc_test t;
        t = lroc_tests_readout::create(name);
        if (t == null) t = lroc_tests_errors::create(name);
        if (t == null) t = lroc_tests_services::create(name);
        if (t == null) t = lroc_tests_targets::create(name);
        if (t == null) t = lroc_tests_tree::create(name);
        if (t == null) t = lroc_tests_lumi::create(name);
        if (t == null) t = lroc_tests_chip::create(name);
        if (t == null) t = lroc_tests_merge::create(name);
        return t;
      end
    endcase
  endfunction
endclass
