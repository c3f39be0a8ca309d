// =============================================================================
// lroc_tb_tests_tree.svh : tree-format hit record tests
// =============================================================================

// -----------------------------------------------------------------------------
// Tree test base
// -----------------------------------------------------------------------------
virtual class lroc_tree_test extends lroc_error_test;
  lroc_rng rng;
  bit      reported = 1'b0;

  function new(string name);
    super.new(name);
  endfunction

  // MODE with the tree format; returns the first crossing after the write
  function int tree_format(int from, bit request = 1'b0);
    return env.write(`LROC_REG_MODE, (1 << `LROC_MODE_TREE) | request, from) + 2;
  endfunction

  // Pixels of the given leaves of one region row, hit in crossing h. Leaf
  // 4 k + b is pixel b of region column k (interface section 6.6).
  function void row_hits(int ccol, int rrow, bit [15:0] leaves, int h, int width = 0);
    for (int leaf = 0; leaf < 16; leaf++) begin
      if (!leaves[leaf]) continue;
      env.hit(8 * ccol + 2 * (leaf / 4) + leaf % 2, 2 * rrow + (leaf % 4) / 2, h,
              (width > 0) ? width : 1 + (leaf * 7 + h) % 13);
    end
  endfunction

  function bit [15:0] random_leaves();
    case (rng.below(6))
      0:       return 16'hFFFF;
      1:       return 16'h0001 << rng.below(16);
      default: return rng.range(1, 16'hFFFF);
    endcase
  endfunction

  virtual function void on_crossing(int n);
    super.on_crossing(n);
    if (phase == 2 && !reported) begin
      reported = 1'b1;
      report();
    end
  endfunction

  virtual function void report();
    $display("FIGURE tree_events=%0d tree_records=%0d split_rows=%0d events=%0d hits=%0d",
             env.sb.tree_events, env.sb.tree_records, env.sb.tree_split_rows,
             env.sb.events_checked, env.sb.hits_checked);
    $display("FIGURE tree_cover %s", env.sb.tree_cover());
    if (env.sb.tree_events == 0) lroc_report::error("no event in the tree format");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random traffic in phases of window and lane count
// -----------------------------------------------------------------------------
// Triggers are Poisson at 1 MHz. Every window from 1 to 4 and every lane
// count from 1 to 4 gets a phase, in an order drawn from the seed, and a
// third of the events gets a region row with many fired pixels.
class lroc_test_tree_random extends lroc_tree_test;
  int occupancy = 1;
  int triggers  = 60;

  function new();
    super.new("tree_random");
    budget = 30000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int from;
    int windows[$];
    int lanes[$];
    latency = 100;
    rng     = new(env.sensor.rng.next());
    void'($value$plusargs("OCCUPANCY=%d", occupancy));
    void'($value$plusargs("TRIGGERS=%d", triggers));
    h       = env.setup(latency);
    from    = tree_format(h);
    foreign_traffic();
    windows = '{1, 2, 3, 4};
    lanes   = '{1, 2, 3, 4};
    shuffle(windows);
    shuffle(lanes);
    foreach (windows[p]) begin
      int last_hit;

      // LANES is written with the trigger table empty (section 7.3)
      d        = env.write(`LROC_REG_WINDOW, windows[p] - 1, from);
      d        = env.write(`LROC_REG_LANES, lanes[p] - 1, d);
      h        = d + 10;
      last_hit = h + 40 * triggers;
      env.sensor.background(h, last_hit, 1.0e-4 * real'(occupancy), 2.0e-6);
      t = h + latency;
      for (int k = 0; k < triggers; k++) begin
        t += rng.exp_gap(39.0);
        if (t > last_hit + latency) break;
        env.trigger(t);
        if (rng.chance(1, 3))
          row_hits(rng.below(n_col()), rng.below(`LROC_RROWS), random_leaves(),
                   t - latency + rng.below(windows[p]), rng.range(1, 6));
      end
      from = t + 300;
      env.note(from);
    end
    budget = from + 3000;
  endfunction

  function void shuffle(ref int list[$]);
    for (int k = list.size() - 1; k > 0; k--) begin
      int j;
      int v;
      j       = rng.below(k + 1);
      v       = list[k];
      list[k] = list[j];
      list[j] = v;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Rows with hits at several offsets, every node code, 1 and 16 fired pixels
// -----------------------------------------------------------------------------
// A pixel fires again only two crossings after its pulse ends, so the leaf
// sets of neighbouring offsets are disjoint.
class lroc_test_tree_offsets extends lroc_tree_test;
  function new();
    super.new("tree_offsets");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int d;
    latency = 40;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency, 4);
    h       = tree_format(h);

    // one row at four offsets: 1, 14, 2 and 4 pixels, then a row holding leaf
    // 15 alone, whose code is 10 at every level
    t = h + latency + 10;
    row_hits(0, 5, 16'h0001, t - latency, 1);
    row_hits(0, 5, 16'h7FFE, t - latency + 1, 1);
    row_hits(0, 5, 16'h8001, t - latency + 2, 5);
    row_hits(0, 5, 16'h0660, t - latency + 3, 3);
    row_hits(0, 6, 16'h8000, t - latency + 1, 4);
    row_hits(1, 90, 16'h0421, t - latency + 3);
    env.trigger(t);

    // 16 pixels at one offset: 110-bit records, the first right after the header
    t += 60;
    row_hits(0, 0, 16'hFFFF, t - latency + 2);
    row_hits(1, 95, 16'hFFFF, t - latency + 3);
    env.trigger(t);

    // row deltas of 0, 1, 15 and 16 in both columns, four offsets
    t += 60;
    for (int k = 0; k < 4; k++) begin
      row_hits(0, 20, 16'h0001 << (4 * k + k), t - latency + k, 2);
      row_hits(1, 20 + 16 * k, 16'h1 << (5 * k), t - latency + k, 2);
    end
    row_hits(0, 21, 16'hA5A5, t - latency, 1);
    row_hits(0, 36, 16'h5A5A, t - latency + 2, 2);
    row_hits(0, 52, 16'hF00F, t - latency + 1, 3);
    env.trigger(t);

    // windows of 1, 2 and 3 crossings
    for (int w = 1; w <= 3; w++) begin
      d = env.write(`LROC_REG_WINDOW, w - 1, t + 20);
      t = d + latency + 10;
      for (int k = 0; k < w; k++) begin
        row_hits(0, 40 + 3 * k, random_leaves(), t - latency + k, 1);
        row_hits(1, 7 + k, random_leaves(), t - latency + k, 1);
      end
      env.trigger(t);
    end

    // random leaf sets, a few rows per event, four-crossing windows
    d = env.write(`LROC_REG_WINDOW, 3, t + 20);
    t = d + latency + 10;
    for (int e = 0; e < 16; e++) begin
      int rows;
      rows = rng.range(1, 5);
      for (int r = 0; r < rows; r++)
        row_hits(rng.below(n_col()), rng.below(`LROC_RROWS), random_leaves(),
                 t - latency + rng.below(4), 1);
      env.trigger(t);
      t += 30;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Hit cap cutting a row
// -----------------------------------------------------------------------------
class lroc_test_tree_cap extends lroc_tree_test;
  function new();
    super.new("tree_cap");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int d;
    int last_hit;
    latency = 40;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency);
    h       = tree_format(h);
    d       = env.write(`LROC_REG_HIT_CAP, 5, h);
    t       = d + latency + 10;

    // three regions in one row, four in the next: the cap of 5 cuts the
    // second row after two regions, and column 1 is dropped
    row_hits(0, 3, 16'h0111, t - latency);
    row_hits(0, 4, 16'h1111, t - latency);
    row_hits(1, 10, 16'h0003, t - latency);
    env.trigger(t);

    // two regions at four offsets: the cap takes region 0 at every offset and
    // region 1 at offset 0
    d = env.write(`LROC_REG_WINDOW, 3, t + 20);
    t = d + latency + 10;
    for (int k = 0; k < 4; k++)
      row_hits(0, 30, (k % 2 == 0) ? 16'h0021 : 16'h0012, t - latency + k, 1);
    env.trigger(t);

    // a cap of one, then exactly the cap
    d = env.write(`LROC_REG_HIT_CAP, 1, t + 20);
    t = d + latency + 10;
    row_hits(0, 50, 16'hFFFF, t - latency + 1);
    env.trigger(t);
    d = env.write(`LROC_REG_HIT_CAP, 4, t + 20);
    t = d + latency + 10;
    row_hits(1, 60, 16'h1248, t - latency + 2);
    env.trigger(t);

    // random traffic with clusters and rich rows under a cap of 7
    d        = env.write(`LROC_REG_HIT_CAP, 7, t + 20);
    h        = d + 2;
    last_hit = h + 1200;
    env.sensor.background(h, last_hit, 3.0e-4, 2.0e-6);
    t = h + latency;
    while (t < last_hit + latency - 5) begin
      t += rng.exp_gap(25.0);
      if (rng.chance(1, 2))
        row_hits(rng.below(n_col()), rng.below(`LROC_RROWS), random_leaves(),
                 t - latency + rng.below(4), 1);
      env.trigger(t);
    end
    void'(env.read(`LROC_REG_CNT_TRUNC, last_hit + latency + 100));
    budget = last_hit + latency + 2500;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reset of one domain in the middle of a row
// -----------------------------------------------------------------------------
// The first event has 16 hit words in the first row of core column 0, which
// drain one per crossing, and the reset lands six crossings into them while
// further events wait. The reset is placed once the model knows the drain
// start. A matrix reset is followed by a trigger released in crossing E, the
// first after the reset, and a register read; after a periphery reset the
// first frame after lock is a trigger, which takes effect in P + 21.
class lroc_test_tree_reset extends lroc_tree_test;
  bit          periphery;
  int          watched_t = -1;
  lroc_trigger watched;
  int          reset_at  = -1;

  function new(bit periphery);
    super.new("tree_reset_matrix");
    if (periphery) name = "tree_reset_periphery";
    this.periphery = periphery;
    budget         = 4000;
  endfunction

  virtual function void build();
    int h;
    int t;
    latency = 30;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency, 4);
    h       = tree_format(h);
    t       = h + latency + 10;
    for (int k = 0; k < 4; k++)
      row_hits(0, 0, (k % 2 == 0) ? 16'h3333 : 16'hCCCC, t - latency + k, 1);
    row_hits(0, 9, 16'h00F0, t - latency + 1);
    row_hits(1, 4, 16'hFFFF, t - latency + 2);
    env.trigger(t);
    watched_t = t;
    for (int k = 1; k <= 4; k++) begin
      row_hits(k % 2, 20 + 7 * k, random_leaves(), t + 4 * k - latency + rng.below(4), 1);
      env.trigger(t + 4 * k);
    end
  endfunction

  virtual function void on_crossing(int n);
    super.on_crossing(n);
    if (watched == null)
      foreach (env.model.all_triggers[k])
        if (env.model.all_triggers[k].t == watched_t) watched = env.model.all_triggers[k];
    if (reset_at < 0 && watched != null && watched.drain_start >= 0) plan_reset(n);
  endfunction

  function void plan_reset(int n);
    int e;
    int first;
    int d;
    reset_at = watched.drain_start + 6;
    e        = reset_at + 4;
    if (reset_at <= n + 1) lroc_report::error("tree reset test: the drain started too soon");
    env.reset_pulse(periphery, reset_at, reset_at + 2);
    lroc_report::info($sformatf("%s reset from %0d, drain of trigger %0d from %0d, E %0d",
                                periphery ? "periphery" : "matrix", reset_at, watched_t,
                                watched.drain_start, e));
    if (periphery) begin
      env.cancel_frames(reset_at - 4, e + 40);
      first   = env.command_ready(e);
      latency = `LROC_LATENCY_RESET;
      env.trigger(first);
      must_release.push_back(first);
      void'(env.read(`LROC_REG_MODE, first + 4));
      void'(env.bcr(first + 8));
      d       = env.write(`LROC_REG_LATENCY, 60, first + 12);
      d       = env.write(`LROC_REG_WINDOW, 1, d);
      d       = tree_format(d);
      latency = 60;
      env.hit(5, 60, e - 1, 3);
      env.hit(6, 62, e, 3);
      row_hits(1, 70, 16'h0F0F, e + 1);
      for (int k = 0; k < 4; k++) begin
        row_hits(k % 2, 3 + 9 * k, random_leaves(), d + 10 + 6 * k, 1);
        env.trigger(d + 10 + 6 * k + latency);
      end
    end else begin
      env.trigger(e - LROC_RELEASE_DELAY);
      must_release.push_back(e - LROC_RELEASE_DELAY);
      void'(env.read(`LROC_REG_ID, e - LROC_CMD_EFFECT));
      env.hit(5, 60, e - 1, 3);
      env.trigger(e - 1 + latency);
      row_hits(0, 30, 16'hFFFF, e);
      env.trigger(e + latency);
      for (int k = 0; k < 4; k++) begin
        row_hits(k % 2, 40 + 9 * k, random_leaves(), e + 20 + 6 * k, 1);
        env.trigger(e + 20 + 6 * k + latency);
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Two entries of one region with one stamp
// -----------------------------------------------------------------------------
// The stamp of one region is moved back by two crossings between a hit of
// crossing a and a hit of a + 2 in that region, so both entries carry the
// stamp of a. A four-crossing window over a to a + 3 selects both with one
// tag-bus word. Whether that word is the one of offset 0 or of offset 2 depends
// on how a region compares stamps, which the specification leaves open, so
// either is accepted for the two, but they must share it and arrive in two
// records (a repeated region ends the row). Neighbouring regions of the row
// are hit on both sides, at offsets 0 and 2. A BCR then reloads the stamps.
class lroc_test_tree_stamp extends lroc_tree_test;
  localparam int UP_COL = 12;
  localparam int UP_ROW = 80;
  int a;
  int t;
  bit marked  = 1'b0;
  bit checked = 1'b0;

  function new();
    super.new("tree_stamp");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int b;
    latency = 40;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency, 4);
    h       = tree_format(h);
    env.sb.keep_events = 1'b1;
    void'(env.read(`LROC_REG_STATUS, h));

    // a plain event first, then the pair
    row_hits(0, 12, 16'h0F0F, h + 10);
    env.trigger(h + 10 + latency);
    a = h + 60;
    t = a + latency;
    env.stamp_upset(a + 3, UP_COL, UP_ROW, -2);
    env.hit(UP_COL, UP_ROW, a, 2);
    env.hit(UP_COL + 1, UP_ROW + 1, a + 2, 3);
    env.hit(UP_COL - 2, UP_ROW, a, 2);
    env.hit(UP_COL - 1, UP_ROW + 1, a + 2, 2);
    env.hit(UP_COL + 2, UP_ROW, a, 4);
    env.hit(UP_COL + 3, UP_ROW + 1, a + 2, 1);
    env.hit(UP_COL - 4, UP_ROW, a + 1, 2);
    row_hits(1, 41, 16'h0180, a + 1);
    env.trigger(t);

    // the BCR reload after the tagging, then hits of the region stored again
    b = env.bcr(t + 30);
    void'(env.read(`LROC_REG_CNT_LOSS0 + 1, b + 10));
    env.hit(UP_COL, UP_ROW, b + 10, 2);
    env.hit(UP_COL + 1, UP_ROW, b + 11, 2);
    env.trigger(b + 10 + latency);
    void'(env.read(`LROC_REG_STATUS, b + latency + 60));
  endfunction

  // The two hits get each other's offset as the one the model also allows.
  virtual function void on_crossing(int n);
    super.on_crossing(n);
    if (!marked && n == a + 4) begin
      lroc_rhit pair[$];
      int       region;
      marked = 1'b1;
      region = lroc_geom::region(lroc_geom::pixel(UP_COL, UP_ROW));
      foreach (env.model.by_crossing[h])
        foreach (env.model.by_crossing[h].items[k])
          if (env.model.by_crossing[h].items[k].region == region)
            pair.push_back(env.model.by_crossing[h].items[k]);
      if (pair.size() != 2) begin
        lroc_report::error($sformatf("tree stamp test: %0d hits of the upset region stored",
                                     pair.size()));
        return;
      end
      pair[0].offset_alt = pair[1].h - a;
      pair[1].offset_alt = pair[0].h - a;
    end
    if (!checked) check_pair();
  endfunction

  function void check_pair();
    foreach (env.sb.kept_triggers[k]) begin
      lroc_event_rec ev;
      int            offsets[$];
      int            records[$];
      if (env.sb.kept_triggers[k].t != t) continue;
      checked = 1'b1;
      ev      = env.sb.kept_events[k];
      foreach (ev.hits[j])
        if (ev.hits[j].ccol == UP_COL / 8 && ev.hits[j].rrow == UP_ROW / 2 &&
            ev.hits[j].rcol == (UP_COL % 8) / 2) begin
          offsets.push_back(ev.hits[j].offset);
          records.push_back(ev.hits[j].record);
        end
      if (offsets.size() != 2) begin
        lroc_report::error($sformatf("tree stamp test: %0d hits of the upset region in the event",
                                     offsets.size()));
        return;
      end
      if (offsets[0] != offsets[1] || records[0] == records[1])
        lroc_report::error($sformatf(
            "tree stamp test: the two entries came at offsets %0d and %0d in records %0d and %0d",
            offsets[0], offsets[1], records[0], records[1]));
      $display("FIGURE tree_stamp_pair_offset=%0d records=%0d,%0d", offsets[0], records[0],
               records[1]);
    end
  endfunction

  virtual function void report();
    super.report();
    if (!checked) lroc_report::error("tree stamp test: the event of the pair never arrived");
  endfunction
endclass

// -----------------------------------------------------------------------------
// FORMAT written under traffic
// -----------------------------------------------------------------------------
// Eight writes alternate the format while triggers arrive every 8 to 30
// crossings. Events in flight around a write may come in either format, and
// the scoreboard requires one change point per write.
class lroc_test_tree_format_write extends lroc_tree_test;
  int writes[$];

  function new();
    super.new("tree_format_write");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int last_hit;
    latency = 60;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency, 2);
    env.sb.keep_events = 1'b1;
    last_hit = h + 1800;
    env.sensor.background(h, last_hit, 2.0e-4, 2.0e-6);
    t = h + latency;
    while (t < last_hit + latency - 5) begin
      t += rng.range(8, 30);
      if (rng.chance(1, 3))
        row_hits(rng.below(n_col()), rng.below(`LROC_RROWS), random_leaves(),
                 t - latency + rng.below(2), 1);
      env.trigger(t);
    end
    for (int k = 0; k < 8; k++)
      writes.push_back(env.write(`LROC_REG_MODE, (k % 2 == 0) ? 2 : 0, h + latency + 150 +
                                 200 * k + rng.below(40)));
    budget = last_hit + latency + 2500;
  endfunction

  virtual function void report();
    int in_flight;
    int tree;
    super.report();
    in_flight = 0;
    tree      = 0;
    foreach (env.sb.kept_events[k]) begin
      lroc_trigger trig;
      trig = env.sb.kept_triggers[k];
      if (env.sb.kept_events[k].tree) tree++;
      foreach (writes[w])
        if (writes[w] >= trig.drain_start - 2 &&
            writes[w] <= env.sb.kept_events[k].trailer_crossing + 1)
          in_flight++;
    end
    $display("FIGURE format_writes=%0d events_in_flight=%0d tree_events=%0d region_events=%0d",
             writes.size(), in_flight, tree, env.sb.kept_events.size() - tree);
    if (in_flight < 3)
      lroc_report::error($sformatf("only %0d events in flight around a format write", in_flight));
    if (tree == 0 || tree == env.sb.kept_events.size())
      lroc_report::error("events of one format only");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_tree;
  static function lroc_test create(string name);
    lroc_test_tree_reset reset_test;
    case (name)
      "tree_random":          begin lroc_test_tree_random t = new; return t; end
      "tree_offsets":         begin lroc_test_tree_offsets t = new; return t; end
      "tree_cap":             begin lroc_test_tree_cap t = new; return t; end
      "tree_reset_matrix":    begin reset_test = new(1'b0); return reset_test; end
      "tree_reset_periphery": begin reset_test = new(1'b1); return reset_test; end
      "tree_stamp":           begin lroc_test_tree_stamp t = new; return t; end
      "tree_format_write":    begin lroc_test_tree_format_write t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
