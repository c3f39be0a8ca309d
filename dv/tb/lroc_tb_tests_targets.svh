// =============================================================================
// lroc_tb_tests_targets.svh : latency and occupancy target runs
// =============================================================================

// -----------------------------------------------------------------------------
// Target run base
// -----------------------------------------------------------------------------
// Background clusters are drawn one crossing at a time, so the sensor holds
// only the pulses in flight however long the run is.
virtual class lroc_target_test extends lroc_test;
  int      occupancy    = 1;
  int      triggers     = 40;
  int      window       = 1;
  int      lanes        = 1;
  bit      request_mode = 1'b0;
  bit      tree_format  = 1'b0;
  int      hits_from    = 32'h3FFF_FFFF;
  int      hits_until   = -1;
  int      trigger_at[$];
  bit      reported     = 1'b0;
  lroc_rng rng;

  function new(string name);
    super.new(name);
    latency = `LROC_LATENCY_MAX;
  endfunction

  function void options();
    int value;
    void'($value$plusargs("OCCUPANCY=%d", occupancy));
    void'($value$plusargs("TRIGGERS=%d", triggers));
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("LANES=%d", lanes));
    void'($value$plusargs("LATENCY=%d", latency));
    if ($value$plusargs("MODE=%d", value)) request_mode = value[0];
    if ($value$plusargs("FORMAT=%d", value)) tree_format = value[0];
  endfunction

  // Registers; returns the first crossing whose hits are stored under them.
  function int configure();
    int start;
    int ready;
    env.sb.check_targets = 1'b0;
    env.sb.keep_events   = 1'b1;
    start = env.command_ready(env.first_e);
    ready = env.setup(latency, window);
    if (lanes > 1) ready = lroc_env::max2(ready, env.write(`LROC_REG_LANES, lanes - 1, start) + 2);
    if (request_mode || tree_format)
      ready = lroc_env::max2(ready,
                             env.write(`LROC_REG_MODE, {tree_format, request_mode}, start) + 2);
    rng = new(env.sensor.rng.next());
    foreign_traffic();
    return ready;
  endfunction

  // Triggers at a mean gap, and the background their windows need, on to
  // crossing run_to where it is given.
  function void poisson_triggers(int from, real mean_gap, int run_to = 0);
    int t;
    t = from + latency;
    for (int k = 0; k < triggers || t < run_to; k++) begin
      t += rng.exp_gap(mean_gap - 1.0);
      env.trigger(t);
      trigger_at.push_back(t);
    end
    background(from, t - latency + window);
  endfunction

  function void background(int from, int last);
    hits_from  = from;
    hits_until = last;
    env.note(last + 20);
    budget = last + latency + 4000;
  endfunction

  virtual function void on_crossing(int n);
    if (n >= hits_from && n <= hits_until)
      env.sensor.background(n, n, 1.0e-4 * real'(occupancy), 0.0);
    if (n > 0 && n % 10000 == 0)
      lroc_report::info($sformatf("%0d events of %0d received", env.sb.kept_events.size(),
                                  trigger_at.size()));
    if (phase == 2 && !reported) begin
      reported = 1'b1;
      complete();
      report();
    end
  endfunction

  pure virtual function void report();

  // Every region-loss counter is read back, so the model's counts are
  // compared for each column.
  virtual function void end_reads(int from);
    int list[$];
    list = '{`LROC_REG_CNT_FRAMES, `LROC_REG_CNT_LOST, `LROC_REG_CNT_TAGERR,
             `LROC_REG_CNT_REQERR, `LROC_REG_CNT_TIMEOUT, `LROC_REG_CNT_TRUNC,
             `LROC_REG_EVCNT_LO, `LROC_REG_NEXT_TAG};
    for (int c = 0; c < n_col(); c++) list.push_back(`LROC_REG_CNT_LOSS0 + c);
    foreach (list[k]) from = env.read(list[k], from) + 15;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and figures common to every run
  // ---------------------------------------------------------------------------
  function void complete();
    if (env.sb.kept_events.size() != trigger_at.size())
      lroc_report::error($sformatf("%0d events received for %0d triggers",
                                   env.sb.kept_events.size(), trigger_at.size()));
    if (env.model.lost_triggers != 0)
      lroc_report::error($sformatf("%0d triggers lost", env.model.lost_triggers));
    if (env.ctrl.withheld != 0)
      lroc_report::error($sformatf("controller withheld %0d triggers on busy", env.ctrl.withheld));
    $display("FIGURE run occupancy=%0d window=%0d lanes=%0d mode=%s latency=%0d triggers=%0d events=%0d hits=%0d%s",
             occupancy, window, lanes, request_mode ? "request" : "automatic", latency,
             trigger_at.size(), env.sb.kept_events.size(), env.sb.hits_checked,
             env.tagged_format ? " blocks=tagged" : "");
    $display("FIGURE event_size format=%s occupancy=%0d window=%0d mean_bits=%0.1f events=%0d",
             format_name(tree_format), occupancy, window, mean_event_bits(),
             env.sb.kept_events.size());
  endfunction

  // records with their share of sync headers, and of the chip ID and START
  // of tagged blocks
  function real mean_event_bits();
    longint sum;
    if (env.sb.kept_events.size() == 0) return 0.0;
    sum = 0;
    foreach (env.sb.kept_events[k]) sum += record_bits(env.sb.kept_events[k]);
    return real'(sum) * lane_bits_per_record_bit() / real'(env.sb.kept_events.size());
  endfunction

  function real lane_bits_per_record_bit();
    return 66.0 / real'(env.parser.area);
  endfunction

  function int region_losses_read();
    int sum;
    sum = 0;
    for (int c = 0; c < n_col(); c++) begin
      if (!env.sb.read_values.exists(`LROC_REG_CNT_LOSS0 + c)) begin
        lroc_report::error($sformatf("CNT_LOSS[%0d] was not read back", c));
        continue;
      end
      sum += env.sb.read_values[`LROC_REG_CNT_LOSS0+c];
    end
    return sum;
  endfunction

  function int region_losses_model();
    int sum;
    sum = 0;
    for (int c = 0; c < n_col(); c++) sum += env.model.cnt[`LROC_REG_CNT_LOSS0+c].total();
    return sum;
  endfunction

  // record bits of one event as received, without sync headers
  static function int record_bits(lroc_event_rec ev);
    int bits;
    if (ev.tree) return ev.bits;
    bits = LROC_HEADER_LEN + `LROC_TRAILER_BITS + (ev.tflags[2] ? `LROC_TRUNC_CNT_W : 0);
    foreach (ev.hits[k])
      bits += (ev.hits[k].abs_form ? 20 : 12) + ((ev.window > 1) ? 2 : 0) +
          4 * popcount4(ev.hits[k].map);
    return bits;
  endfunction

  function real mean_gap();
    if (trigger_at.size() < 2) return 0.0;
    return real'(trigger_at[$] - trigger_at[0]) / real'(trigger_at.size() - 1);
  endfunction
endclass

// -----------------------------------------------------------------------------
// First block within 16 crossings of the trigger or read-request frame
// -----------------------------------------------------------------------------
// Triggers are 60 to 90 crossings apart, 80 to 110 in request mode, so the
// lane is idle for each event, which the report checks. In request mode each
// trigger is requested 1 to 30 crossings after its own crossing, some while
// the window is still open.
class lroc_test_target_first extends lroc_target_test;
  localparam int TARGET = 16;
  int gap_min = 60;
  int gap_max = 90;
  int request_last[int];

  function new(string name = "target_first_block");
    super.new(name);
  endfunction

  virtual function void build();
    int h;
    int t;
    options();
    if (request_mode) begin
      gap_min = lroc_env::max2(gap_min, 80);
      gap_max = lroc_env::max2(gap_max, 110);
    end
    h = configure();
    t = h + latency;
    for (int k = 0; k < triggers; k++) begin
      t += rng.range(gap_min, gap_max);
      env.trigger(t);
      trigger_at.push_back(t);
    end
    if (request_mode) begin
      foreach (trigger_at[k]) begin
        int first;
        first = env.request(k % 64, trigger_at[k] + rng.range(1, 30)) - LROC_CMD_EFFECT;
        request_last[trigger_at[k]] = env.ctrl.slot_last(env.ctrl.first_slot_from(first));
      end
    end
    background(h, t - latency + window);
  endfunction

  virtual function void report();
    int worst;
    int worst_t;
    int previous_trailer;
    worst            = -1;
    worst_t          = -1;
    previous_trailer = -1000000;
    foreach (env.sb.kept_events[k]) begin
      lroc_trigger   trig;
      lroc_event_rec ev;
      int            reference;
      int            first;
      trig      = env.sb.kept_triggers[k];
      ev        = env.sb.kept_events[k];
      reference = trig.frame_last;
      if (request_mode) begin
        if (!request_last.exists(trig.t)) begin
          lroc_report::error($sformatf("event for trigger %0d was never requested", trig.t));
          continue;
        end
        if (request_last[trig.t] > reference) reference = request_last[trig.t];
      end
      if (previous_trailer >= reference)
        lroc_report::error($sformatf("lane not idle for the event of trigger %0d", trig.t));
      first = ev.first_block_crossing - reference;
      if (first > worst) begin
        worst   = first;
        worst_t = trig.t;
      end
      previous_trailer = ev.trailer_crossing;
    end
    $display("FIGURE first_block_idle_max=%0d target=%0d events=%0d worst_trigger=%0d", worst,
             TARGET, env.sb.kept_events.size(), worst_t);
    if (worst > TARGET)
      lroc_report::error($sformatf("first block %0d crossings after the frame, target %0d", worst,
                                   TARGET));
  endfunction
endclass

// -----------------------------------------------------------------------------
// First block with a 16-word first row
// -----------------------------------------------------------------------------
// Every event has four regions at four offsets in the first region row of
// core column 0, so that row drains over 16 crossings while the header's
// block waits for its records.
class lroc_test_target_first_row extends lroc_test_target_first;
  function new();
    super.new("target_first_row");
    window   = 4;
    triggers = 20;
    gap_min  = 100;
    gap_max  = 160;
  endfunction

  virtual function void build();
    super.build();
    foreach (trigger_at[k])
      for (int offset = 0; offset < 4; offset++)
        for (int rcol = 0; rcol < 4; rcol++)
          env.hit(2 * rcol + offset % 2, offset / 2, trigger_at[k] - latency + offset,
                  1 + (rcol + offset + k) % 8);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Trailer within 80 crossings of its trigger, no hit loss, event size
// -----------------------------------------------------------------------------
class lroc_test_target_trailer extends lroc_target_test;
  localparam int TARGET     = 80;
  localparam int SIZE_GUIDE = 200;
  localparam int LUMI_K     = 4;

  // luminosity counting (+LUMI), up to the header of nibble 1
  bit lumi      = 1'b0;
  bit lumi_done = 1'b0;
  int orbit     = `LROC_ORBIT_RESET;

  function new();
    super.new("target_trailer");
    triggers = 2000;
  endfunction

  // With counting on, triggers go on until nibble 1 has ended, so that the
  // luminosity blocks of nibble 0 share lane 0 with the events throughout.
  virtual function void build();
    int ready;
    int run_to;
    options();
    lumi   = $test$plusargs("LUMI");
    ready  = configure();
    run_to = lumi ? lumi_setup() + (2 << LUMI_K) * orbit + 400 : 0;
    poisson_triggers(ready, 40.0, run_to);
  endfunction

  // A BCR after the sweep starts nibble 0 at once rather than up to an orbit
  // later. Returns the BCR's crossing.
  function int lumi_setup();
    int w;
    w = env.write(`LROC_REG_LUMI_CTRL, (LUMI_K << 4) | 1, env.command_ready(env.first_e));
    return env.bcr(w + LROC_LUMI_SWEEP + 12);
  endfunction

  // The run is held open until the header of nibble 1 has been compared.
  // Nibble 1's readout then runs past the end of the run.
  virtual function void on_crossing(int n);
    if (lumi && !lumi_done) begin
      lroc_lumi model;
      model = env.model.lumi;
      if (model.ended.size() >= 2 && model.ended[1].header_at >= 0) begin
        model.ended[1].open_end = 1'b1;
        lumi_done = 1'b1;
      end else begin
        env.note(n + 1);
      end
    end
    super.on_crossing(n);
  endfunction

  virtual function void end_reads(int from);
    int list[$];
    super.end_reads(from);
    if (!lumi) return;
    list = '{`LROC_REG_LUMI_STATUS, `LROC_REG_LUMI_NIBBLE, `LROC_REG_CNT_LUMI_EXT,
             `LROC_REG_LUMI_CTRL, `LROC_REG_CNT_BCERR, `LROC_REG_CNT_MARKERR, `LROC_REG_ID,
             `LROC_REG_STATUS};
    from = env.last_action + 20;
    foreach (list[k]) from = env.read(list[k], from) + 15;
  endfunction

  virtual function void report();
    int     worst;
    int     worst_t;
    int     worst_frame;
    longint record_sum;
    real    record_mean;
    real    lane_mean;
    real    share;
    int     losses;
    worst       = -1;
    worst_t     = -1;
    worst_frame = -1;
    record_sum  = 0;
    foreach (env.sb.kept_events[k]) begin
      lroc_trigger   trig;
      lroc_event_rec ev;
      trig = env.sb.kept_triggers[k];
      ev   = env.sb.kept_events[k];
      if (ev.trailer_crossing - trig.t > worst) begin
        worst   = ev.trailer_crossing - trig.t;
        worst_t = trig.t;
      end
      if (ev.trailer_crossing - trig.frame_last > worst_frame)
        worst_frame = ev.trailer_crossing - trig.frame_last;
      record_sum += record_bits(ev);
    end

    // trailer latency
    $display("FIGURE trailer_max=%0d target=%0d from_frame_max=%0d worst_trigger=%0d mean_gap=%0.1f",
             worst, TARGET, worst_frame, worst_t, mean_gap());
    if (worst > TARGET)
      lroc_report::error($sformatf("trailer %0d crossings after its trigger, target %0d", worst,
                                   TARGET));

    // Event size: records with their share of sync headers, and the data
    // blocks actually sent per event, which adds the padding of closed blocks.
    if (env.sb.kept_events.size() > 0) begin
      record_mean = real'(record_sum) * lane_bits_per_record_bit() /
          real'(env.sb.kept_events.size());
      lane_mean   = 66.0 * real'(env.merge.data_blocks) / real'(env.sb.kept_events.size());
      share       = 100.0 * lane_mean * 1.0e6 / (real'(`LROC_LANE_W) * 40.0e6);
      $display("FIGURE event_bits_mean=%0.1f lane_bits_per_event=%0.1f guide=%0d lane_share_1mhz_percent=%0.1f%s",
               record_mean, lane_mean, SIZE_GUIDE, share,
               env.tagged_format ? " blocks=tagged" : "");
      // the requirement's figure, checked in the untagged tree format
      if (tree_format && !env.tagged_format && record_mean >= SIZE_GUIDE)
        lroc_report::error($sformatf("mean tree-format event of %0.1f bits, target under %0d",
                                     record_mean, SIZE_GUIDE));
    end

    // no hit loss
    losses = region_losses_read();
    $display("FIGURE region_losses_chip=%0d region_losses_model=%0d hits_read=%0d", losses,
             region_losses_model(), env.sb.hits_checked);
    if (losses != 0 || region_losses_model() != 0)
      lroc_report::error("hits lost at design occupancy");
    if (lumi) report_lumi();
  endfunction

  // Nibble 0 compared bin by bin, its readout done before the swap, and
  // nibble 1's header after that swap
  function void report_lumi();
    lroc_lumi model;
    model = env.model.lumi;
    foreach (model.ended[i]) begin
      lroc_lumi_nibble nib;
      longint          counts;
      nib    = model.ended[i];
      counts = 0;
      foreach (nib.bin[b]) counts += nib.bin[b];
      $display("FIGURE lumi_nibble number=%0d orbits=%0d bins=%0d flags=%b counts=%0d header_crossing=%0d last_block_crossing=%0d readout_crossings=%0d",
               nib.number, nib.orbits, nib.bin_count(), nib.flags[3:0], counts, nib.header_at,
               nib.last_block_at, nib.last_block_at - nib.ended_at);
      if (nib.flags[`LROC_LFLAG_EXTENDED])
        lroc_report::error($sformatf("nibble %0d extended", nib.number));
    end
    $display("FIGURE lumi nibbles_compared=%0d blocks=%0d bins=%0d counted_hits=%0d extended=%0d events=%0d",
             model.nibbles_checked, model.blocks_checked, model.bins_checked,
             model.hits_counted, model.extended, env.sb.events_checked);
    if (model.ended.size() < 2 || model.ended[1].header_at < 0) begin
      lroc_report::error("no header of nibble 1 received");
      return;
    end
    if (model.nibbles_checked < 1 || model.ended[0].last_block_at < 0)
      lroc_report::error("nibble 0 not read out");
    else if (model.ended[0].last_block_at - model.ended[0].ended_at >= (1 << LUMI_K) * orbit)
      lroc_report::error($sformatf("readout of nibble 0 not complete within %0d crossings",
                                   (1 << LUMI_K) * orbit));
    if (model.ended[0].bin_count() != orbit)
      lroc_report::error($sformatf("nibble 0 has %0d bins", model.ended[0].bin_count()));
    if (model.ended[1].number != 1 || model.ended[1].orbits != (1 << LUMI_K))
      lroc_report::error($sformatf("second header is for %s", model.ended[1].show()));
    if (model.extended > 0) lroc_report::error("a nibble was extended");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Region-overflow counts read from the chip against the model
// -----------------------------------------------------------------------------
class lroc_test_target_overflow extends lroc_target_test;
  function new();
    super.new("target_overflow");
    occupancy = 3;
    triggers  = 500;
  endfunction

  virtual function void build();
    options();
    poisson_triggers(configure(), 40.0);
  endfunction

  virtual function void report();
    int chip;
    int model;
    int columns;
    chip    = 0;
    model   = 0;
    columns = 0;
    for (int c = 0; c < n_col(); c++) begin
      int address;
      int expected;
      address  = `LROC_REG_CNT_LOSS0 + c;
      expected = env.model.cnt[address].total();
      if (expected > 16'hFFFF) expected = 16'hFFFF;
      model += expected;
      if (expected != 0) columns++;
      if (!env.sb.read_values.exists(address)) begin
        lroc_report::error($sformatf("CNT_LOSS[%0d] was not read back", c));
        continue;
      end
      chip += env.sb.read_values[address];
      if (env.sb.read_values[address] != expected)
        lroc_report::error($sformatf("CNT_LOSS[%0d] reads %0d, model %0d", c,
                                     env.sb.read_values[address], expected));
    end
    $display("FIGURE region_losses_chip=%0d region_losses_model=%0d columns_with_losses=%0d",
             chip, model, columns);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Region overflow under stress, exact in every column
// -----------------------------------------------------------------------------
// At the maximum latency and 16 times design occupancy a region holds about
// 2.4 hits on average, so several hundred hits are lost once the buffers have
// filled. The triggers select hits throughout, so the events also check which
// hit of a full region was lost. A run with fewer losses, lossy columns or
// lossy regions than the minimum fails, since it would not test the counts.
class lroc_test_stress_overflow extends lroc_target_test;
  int min_losses  = 300;
  int min_columns = 20;
  int min_regions = 100;

  function new();
    super.new("stress_overflow");
    occupancy = 16;
    lanes     = 2;
    triggers  = 30;
  endfunction

  virtual function void build();
    void'($value$plusargs("MIN_LOSSES=%d", min_losses));
    void'($value$plusargs("MIN_COLUMNS=%d", min_columns));
    void'($value$plusargs("MIN_REGIONS=%d", min_regions));
    options();
    poisson_triggers(configure(), 40.0);
  endfunction

  virtual function void report();
    int chip;
    int model;
    int columns;
    int regions;
    int by_region;
    chip    = 0;
    model   = 0;
    columns = 0;
    for (int c = 0; c < n_col(); c++) begin
      int address;
      int expected;
      address  = `LROC_REG_CNT_LOSS0 + c;
      expected = env.model.cnt[address].total();
      if (expected > 16'hFFFF) expected = 16'hFFFF;
      model += expected;
      if (!env.sb.read_values.exists(address)) begin
        lroc_report::error($sformatf("CNT_LOSS[%0d] was not read back", c));
        continue;
      end
      chip += env.sb.read_values[address];
      if (env.sb.read_values[address] != 0) columns++;
      if (env.sb.read_values[address] != expected)
        lroc_report::error($sformatf("CNT_LOSS[%0d] reads %0d, model %0d", c,
                                     env.sb.read_values[address], expected));
    end

    // regions from the model, since the chip counts by column only
    regions   = env.model.region_losses.num();
    by_region = 0;
    foreach (env.model.region_losses[r]) by_region += env.model.region_losses[r];
    if (by_region != model)
      lroc_report::error($sformatf("model tallies %0d losses by region and %0d by column",
                                   by_region, model));

    $display("FIGURE stress_losses_chip=%0d stress_losses_model=%0d columns_with_losses=%0d regions_with_losses=%0d events=%0d hits_compared=%0d",
             chip, model, columns, regions, env.sb.kept_events.size(), env.sb.hits_checked);
    if (chip < min_losses)
      lroc_report::error($sformatf("%0d region losses, minimum %0d", chip, min_losses));
    if (columns < min_columns)
      lroc_report::error($sformatf("losses in %0d columns, minimum %0d", columns, min_columns));
    if (regions < min_regions)
      lroc_report::error($sformatf("losses in %0d regions, minimum %0d", regions, min_regions));
    if (env.sb.hits_checked == 0) lroc_report::error("no hit compared");
  endfunction
endclass

// -----------------------------------------------------------------------------
// 1 MHz of triggers without busy
// -----------------------------------------------------------------------------
class lroc_test_target_busy extends lroc_target_test;
  function new();
    super.new("target_busy");
    occupancy = 2;
    window    = 4;
    lanes     = 2;
    triggers  = 1000;
  endfunction

  virtual function void build();
    options();
    poisson_triggers(configure(), 40.0);
  endfunction

  virtual function void report();
    $display("FIGURE busy_crossings=%0d target=0 trailer_max=%0d mean_gap=%0.1f",
             env.busy_count, env.sb.trailer_max, mean_gap());
    if (env.busy_count != 0)
      lroc_report::error($sformatf("busy_o high in %0d crossings", env.busy_count));
  endfunction
endclass

// -----------------------------------------------------------------------------
// 63 queued events at twice design occupancy without a column stall
// -----------------------------------------------------------------------------
// Request mode holds every event until the last window has closed, then the
// events are requested in a shuffled order, one frame each. The drains run
// ahead of the lane, so the end-of-column FIFOs fill with the waiting events.
class lroc_test_target_queue extends lroc_target_test;
  function new();
    super.new("target_queue");
    occupancy    = 2;
    window       = 4;
    triggers     = `LROC_BUSY_SLOTS;
    request_mode = 1'b1;
  endfunction

  virtual function void build();
    int ready;
    int from;
    int order[$];
    options();
    ready = configure();
    ready = lroc_env::max2(ready, env.write(`LROC_REG_TIMEOUT, 0, ready) + 2);
    poisson_triggers(ready, 40.0);
    for (int k = 0; k < trigger_at.size(); k++) order.push_back(k % `LROC_TAGS);
    for (int k = order.size() - 1; k > 0; k--) begin
      int j;
      int v;
      j        = rng.below(k + 1);
      v        = order[k];
      order[k] = order[j];
      order[j] = v;
    end
    from = trigger_at[$] + window + 20;
    foreach (order[k]) from = env.request(order[k], from) + 1;
    env.note(from + 40);
  endfunction

  virtual function void end_reads(int from);
    super.end_reads(from);
    void'(env.read(`LROC_REG_CNT_STALL, env.last_action + 20));
  endfunction

  virtual function void report();
    int stalls;
    stalls = env.sb.read_values.exists(`LROC_REG_CNT_STALL) ?
        env.sb.read_values[`LROC_REG_CNT_STALL] : -1;
    $display("FIGURE stall_crossings=%0d target=0 queued_events=%0d", stalls, trigger_at.size());
    if (stalls != 0) lroc_report::error($sformatf("CNT_STALL reads %0d", stalls));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_targets;
  static function lroc_test create(string name);
    case (name)
      "target_first_block": begin lroc_test_target_first t = new; return t; end
      "target_first_row":   begin lroc_test_target_first_row t = new; return t; end
      "target_trailer":     begin lroc_test_target_trailer t = new; return t; end
      "target_overflow":    begin lroc_test_target_overflow t = new; return t; end
      "target_busy":        begin lroc_test_target_busy t = new; return t; end
      "target_queue":       begin lroc_test_target_queue t = new; return t; end
      "stress_overflow":    begin lroc_test_stress_overflow t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
