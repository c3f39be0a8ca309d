// =============================================================================
// lroc_tb_tests_errors.svh : error, resync, clear and reset tests
// =============================================================================

// -----------------------------------------------------------------------------
// Base: every counter of the register map read at the end
// -----------------------------------------------------------------------------
virtual class lroc_error_test extends lroc_test;
  int must_release[$];

  function new(string name);
    super.new(name);
  endfunction

  // The stimulus is only good if these triggers do reach the chip.
  virtual function void on_crossing(int n);
    foreach (must_release[k]) begin
      bit found;
      if (must_release[k] + LROC_RELEASE_DELAY + 2 != n) continue;
      found = 1'b0;
      foreach (env.model.all_triggers[j]) if (env.model.all_triggers[j].t == must_release[k]) found = 1'b1;
      if (!found)
        lroc_report::error($sformatf("trigger for crossing %0d was not executed", must_release[k]));
    end
  endfunction

  virtual function void end_reads(int from);
    int list[$];
    list = '{`LROC_REG_ID, `LROC_REG_STATUS, `LROC_REG_EVCNT_LO, `LROC_REG_EVCNT_HI,
             `LROC_REG_NEXT_TAG};
    for (int a = `LROC_REG_CNT_FRAMES; a <= `LROC_REG_CNT_TRUNC; a++) list.push_back(a);
    for (int c = 0; c < n_col(); c++)
      if (n_col() <= 2 || c == 0 || c == n_col() - 1 ||
          env.model.cnt[`LROC_REG_CNT_LOSS0+c].total() > 0)
        list.push_back(`LROC_REG_CNT_LOSS0 + c);
    foreach (list[k]) from = env.read(list[k], from) + 17;
  endfunction

  // hit of one pixel picked from an index
  function void indexed_hit(int index, int h, int width = 2);
    int cols;
    cols = 8 * n_col();
    env.hit((7 * index + 3) % cols, (29 * index + 11) % 192, h, width);
  endfunction
endclass

// -----------------------------------------------------------------------------
// BCR and ECR with triggers in flight, BCR correct and at a wrong bunch count
// -----------------------------------------------------------------------------
class lroc_test_bcr_inflight extends lroc_error_test;
  int orbit;

  function new();
    super.new("bcr_inflight");
    budget = 4000;
  endfunction

  // triggers in the frames around a BCR frame at f, each with a hit spanning it
  function void traffic_around(int f, int index);
    int offsets[6] = '{-8, -3, -1, 4, 6, 11};
    foreach (offsets[k]) begin
      int t;
      t = f + offsets[k];
      indexed_hit(index + k, t - latency, 2);
      indexed_hit(index + k + 40, t - latency + 1, 3);
      env.trigger(t);
    end
  endfunction

  virtual function void build();
    int h;
    int d;
    int first;
    int f;
    latency = 60;
    orbit   = (n_col() > 2) ? 100 : 200;
    h = env.setup(latency, 2);

    // the first BCR after an ORBIT write is not checked
    d     = env.write(`LROC_REG_ORBIT, orbit, h);
    first = env.bcr(d + 1) - LROC_CMD_EFFECT;
    void'(env.read(`LROC_REG_STATUS, first + 8));

    // correct BCRs one and two orbits later (one on the full matrix, to keep
    // it short), with triggers in flight
    for (int k = 1; k <= ((n_col() > 2) ? 1 : 2); k++) begin
      f = env.bcr(first + k * orbit) - LROC_CMD_EFFECT;
      if (f != first + k * orbit)
        lroc_report::error($sformatf("BCR frame at %0d, not on the orbit at %0d", f,
                                     first + k * orbit));
      traffic_around(f, 10 * k);
    end

    // BCR at bunch count 37: a bunch error, flagged in the next header
    f = env.bcr(first + 3 * orbit + 37) - LROC_CMD_EFFECT;
    traffic_around(f, 50);
    void'(env.read(`LROC_REG_CNT_BCERR, f + 60));

    // an ECR with triggers in flight: those released before F + 5 keep
    // their counts
    f = env.command(`LROC_CODE_ECR, 0, f + 80) - LROC_CMD_EFFECT;
    traffic_around(f, 70);
    void'(env.read(`LROC_REG_EVCNT_LO, f + 40));

    // a second wrong BCR with no trigger until well after it
    f = env.bcr(f + 80) - LROC_CMD_EFFECT;
    hit_trigger(5, 77, f + 40, 2);
    void'(env.read(`LROC_REG_BCNT, f + 150));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Desync of one region, found by the stamp check and ended by a BCR
// -----------------------------------------------------------------------------
// With one sweep the mismatch must be found within one pass of the stamp check
// over every region, and events are triggered all along. With more sweeps no
// event is triggered and nothing is read until the last one has passed, so
// the resync is checked however late the mismatch was found.
class lroc_test_desync extends lroc_error_test;
  localparam int UP_COL = 12;
  localparam int UP_ROW = 80;
  int sweeps;

  function new(int sweeps);
    super.new("desync");
    if (sweeps > 1) name = "desync_resync";
    this.sweeps = sweeps;
    budget      = 4000 + 800 * sweeps;
  endfunction

  virtual function void build();
    int h;
    int d;
    int first;
    int orbit;
    int upset;
    int sure;
    int f;
    int b;
    latency = 40;
    h = env.setup(latency);
    d = env.write(`LROC_REG_DSY_INTERVAL, 1, h);
    orbit = 400 + sweeps * (n_col() * `LROC_REGIONS + 40);
    d = env.write(`LROC_REG_ORBIT, orbit, d);
    first = env.bcr(d + 1) - LROC_CMD_EFFECT;
    upset = first + 60;
    sure  = upset + sweeps * (n_col() * `LROC_REGIONS) + LROC_COUNT_DELAY;
    env.stamp_upset(upset, UP_COL, UP_ROW, 37);

    // the resync is the next BCR on the orbit
    f = first + orbit;
    b = env.bcr(f);
    if (b - LROC_CMD_EFFECT != f) lroc_report::error("desync test: BCR frame off the orbit");

    // traffic outside the upset region, one event every 30 crossings
    for (int k = 0; 30 * k < orbit + 300; k++) begin
      int t;
      int col;
      int row;
      t   = first + 20 + 30 * k;
      col = (7 * k + 3) % (8 * n_col());
      row = (29 * k + 11) % 192;
      if (t - latency < first + 8) continue;
      if (sweeps > 1 && t + LROC_RELEASE_DELAY >= upset && t < sure + 20) continue;
      if (lroc_geom::region(lroc_geom::pixel(col, row)) !=
          lroc_geom::region(lroc_geom::pixel(UP_COL, UP_ROW)))
        env.hit(col, row, t - latency, 2);
      env.trigger(t);
    end

    // untagged hits of the upset region at the reload in b + 1: counted,
    // expiring in b + 1 (not counted), allocated in b + 1 (counted), and
    // stored after it
    env.hit(UP_COL, UP_ROW, b - 20, 2);
    env.hit(UP_COL + 1, UP_ROW, b - latency - 5, 2);
    env.hit(UP_COL + 1, UP_ROW + 1, b - 1, 2);
    env.hit(UP_COL, UP_ROW + 1, b, 2);
    env.trigger(b + latency);
    env.hit(UP_COL + 1, UP_ROW, b + 7, 3);
    env.trigger(b + 7 + latency);

    // status and count before, during and after
    void'(env.read(`LROC_REG_STATUS, upset - 30));
    void'(env.read(`LROC_REG_STATUS, sure + 20));
    void'(env.read(`LROC_REG_CNT_DESYNC, sure + 40));
    void'(env.read(`LROC_REG_STATUS, b + latency + `LROC_LAT_OFFSET + 20));
    void'(env.read(`LROC_REG_CNT_LOSS0 + 1, b + 30));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Stamp upset reloaded by a BCR before any check, then an upset that is found
// -----------------------------------------------------------------------------
// The stamp checks are off from before the upset until after the reload, so
// no check can have read the moved stamp and nothing may be counted. The
// second upset, with the checks on, shows that the check still counts.
class lroc_test_desync_reload extends lroc_error_test;
  localparam int UP_COL = 12;
  localparam int UP_ROW = 80;
  localparam int ORBIT  = 200;

  function new();
    super.new("desync_reload");
  endfunction

  virtual function void build();
    int h;
    int d;
    int first;
    int b;
    int on;
    int sweep;
    int upset;
    latency = 40;
    sweep   = n_col() * `LROC_REGIONS * 3;
    h = env.setup(latency);
    d = env.write(`LROC_REG_DSY_INTERVAL, 0, h);
    d = env.write(`LROC_REG_ORBIT, ORBIT, d);
    first = env.bcr(d + 1) - LROC_CMD_EFFECT;

    // upset and reload with the checks off
    env.stamp_upset(first + 60, UP_COL, UP_ROW, 37);
    b = env.bcr(first + ORBIT);
    if (b - LROC_CMD_EFFECT != first + ORBIT)
      lroc_report::error("desync test: BCR frame off the orbit");
    void'(env.read(`LROC_REG_STATUS, b + 10));

    // checks on, one check every third crossing, and a whole sweep
    on = env.write(`LROC_REG_DSY_INTERVAL, 1, b + 30);
    void'(env.read(`LROC_REG_CNT_DESYNC, on + sweep + 40));
    void'(env.read(`LROC_REG_STATUS, on + sweep + 60));

    // a second upset with the checks on is found within one sweep
    upset = on + sweep + 100;
    env.stamp_upset(upset, UP_COL, UP_ROW, 37);
    void'(env.read(`LROC_REG_CNT_DESYNC, upset + sweep + 40));
    void'(env.read(`LROC_REG_STATUS, upset + sweep + 60));
    budget = upset + sweep + 1500;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Frame tags ahead of and behind the chip's tag counter
// -----------------------------------------------------------------------------
class lroc_test_tag_check extends lroc_error_test;
  int tag_next = 0;

  function new();
    super.new("tag_check");
    budget = 4000;
  endfunction

  // trigger frame with a forced first tag; returns the frame's first crossing
  function int forced(int from, bit [3:0] pattern, int delta);
    int f;
    int tag;
    tag = mod_pos(tag_next + delta, 64);
    f   = env.ctrl.trigger_frame(pattern, from, tag);
    for (int k = 0; k < 4; k++) if (pattern[3-k]) indexed_hit(f + k, f + k - latency, 2);
    tag_next = (tag + popcount4(pattern)) % 64;
    env.note(f + 30);
    return f;
  endfunction

  function int plain(int t);
    indexed_hit(t, t - latency, 2);
    env.trigger(t);
    tag_next = (tag_next + 1) % 64;
    return t;
  endfunction

  virtual function void build();
    int h;
    int t;
    int deltas[8] = '{5, -3, 31, -32, 0, 17, -1, 2};
    latency = 30;
    h       = env.setup(latency);
    t       = h + latency + 8;
    void'(plain(t));
    foreach (deltas[k]) begin
      int f;
      f = forced(t + 40, (k % 3 == 1) ? 4'b1010 : 4'b1000, deltas[k]);
      t = plain(f + 40);
      void'(env.read(`LROC_REG_NEXT_TAG, t + 10));
    end

    // a tag one behind while the slot of the previous trigger is still in use:
    // that trigger is lost, and flagged in the next accepted header
    t = plain(t + 40);
    begin
      int f;
      f = forced(t + 4, 4'b1000, -1);
    end
    void'(plain(t + 60));
    void'(env.read(`LROC_REG_CNT_TAGERR, t + 100));
    void'(env.read(`LROC_REG_CNT_LOST, t + 120));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scrubbing of the voted registers under traffic
// -----------------------------------------------------------------------------
class lroc_test_scrub extends lroc_error_test;
  localparam int LUMI_ORBIT = 64;
  localparam int LUMI_K = 4;
  int lumi_upset = -1;
  bit lumi_off = 1'b0;

  function new();
    super.new("scrub");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int at;
    int last_hit;
    int enabled;
    lroc_rng rng;
    latency = 50;
    h       = env.setup(latency, 2);
    rng     = new(env.sensor.rng.next());
    last_hit = h + 800;
    env.sensor.background(h, last_hit, 1.0e-4, 2.0e-6);
    t = h + latency;
    while (t < last_hit + latency) begin
      t += rng.range(9, 40);
      env.trigger(t);
    end

    // one copy of every voted register, a, b and c in turn, low bits flipped
    at = h + 100;
    for (int a = `LROC_REG_LATENCY; a <= `LROC_REG_PIX_CMD; a++) begin
      int mask;
      mask = lroc_model::reg_mask(a) & ((a % 2 == 0) ? 16'h0003 : 16'h0001);
      env.copy_upset(at, a, 1 << (a % 3), mask);
      at += 23;
    end
    env.copy_upset(at, `LROC_REG_MERGE, 1 << (`LROC_REG_MERGE % 3), 16'h0001);
    at += 23;
    env.copy_upset(at, `LROC_REG_CHIP_ID, 1 << (`LROC_REG_CHIP_ID % 3), 16'h0015);
    at += 23;

    // the tagged bit alone, in another copy, so that its own correction is counted
    env.copy_upset(at, `LROC_REG_CHIP_ID, 1 << ((`LROC_REG_CHIP_ID + 1) % 3),
                   1 << `LROC_CHIP_TAGGED);
    at += 23;

    // values and correction count read back
    void'(env.read(`LROC_REG_CHIP_ID, at));
    void'(env.read(`LROC_REG_MERGE, at + 2));
    void'(env.read(`LROC_REG_LATENCY, at + 5));
    void'(env.read(`LROC_REG_WINDOW, at + 25));
    void'(env.read(`LROC_REG_CNT_CORRECT, at + 45));

    // two copies of INJ_WIDTH: the pair outvotes the third, which is then
    // rewritten to the pair's value
    env.copy_upset(at + 70, `LROC_REG_INJ_WIDTH, 3'b101, 16'h000A);
    void'(env.read(`LROC_REG_INJ_WIDTH, at + 90));
    void'(env.read(`LROC_REG_CNT_CORRECT, at + 110));

    // LUMI_CTRL with counting on, upset once nibble 0 has begun
    enabled = env.write(`LROC_REG_ORBIT, LUMI_ORBIT, at + 130);
    enabled = env.write(`LROC_REG_LUMI_CTRL, (LUMI_K << 4) | 1, enabled + 1);
    env.note(enabled + LROC_LUMI_FIRST + LUMI_ORBIT + 20);
    budget = lroc_env::max2(last_hit + 2500, enabled + 4000);
  endfunction

  // One copy of the enable bit and of k's low bit is flipped halfway through
  // nibble 0, which counts background hits. A vote that failed would stop the
  // count or lengthen the nibble, and its blocks would then differ from the
  // model's. Counting is disabled once nibble 0 has ended, so that no later
  // readout is cut off by the end of the test.
  virtual function void on_crossing(int n);
    lroc_lumi_nibble nibble;
    super.on_crossing(n);
    if (lumi_upset >= 0 && !lumi_off && env.model.lumi.ended.size() > 0) begin
      void'(env.write(`LROC_REG_LUMI_CTRL, 0, n + 1));
      lumi_off = 1'b1;
    end
    nibble = env.model.lumi.nib;
    if (lumi_upset >= 0 || nibble == null) return;
    lumi_upset = nibble.first + LROC_LUMI_DEPTH + (LUMI_ORBIT << LUMI_K) / 2;
    env.sensor.background(n + 1, nibble.first + (LUMI_ORBIT << LUMI_K) - 1, 1.0e-4, 2.0e-6);
    env.copy_upset(lumi_upset, `LROC_REG_LUMI_CTRL, 1 << (`LROC_REG_LUMI_CTRL % 3), 16'h0011);
    void'(env.read(`LROC_REG_LUMI_CTRL, lumi_upset + 20));
    void'(env.read(`LROC_REG_CNT_CORRECT, lumi_upset + 40));
    env.note(nibble.first + (LUMI_ORBIT << LUMI_K) + LROC_LUMI_DEPTH + LROC_LUMI_LAG + 20);
    lroc_report::info($sformatf("LUMI_CTRL upset in crossing %0d, nibble %0d from hit crossing %0d",
                                lumi_upset, nibble.number, nibble.first));
  endfunction

  // The upset must fall inside a nibble with counts that was compared in full.
  virtual function void end_reads(int from);
    bit seen;
    seen = 1'b0;
    foreach (env.model.lumi.ended[k]) begin
      lroc_lumi_nibble nibble;
      nibble = env.model.lumi.ended[k];
      if (lumi_upset >= 0 && nibble.first + LROC_LUMI_DEPTH < lumi_upset &&
          nibble.last + LROC_LUMI_DEPTH > lumi_upset && nibble.bin.size() > 0 &&
          nibble.received == nibble.words() + 1)
        seen = 1'b1;
    end
    if (!seen)
      lroc_report::error($sformatf("LUMI_CTRL upset in crossing %0d not in a compared nibble with counts",
                                   lumi_upset));
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Clear under random traffic
// -----------------------------------------------------------------------------
class lroc_test_clear extends lroc_error_test;
  bit      request;
  lroc_rng rng;
  int      last_hit;
  int      clears_from;
  int      clears_until;
  int      next_clear;
  string   state_names[int];
  bit      handled[int];
  bit      long_event[int];
  bit      companion[int];

  function new(bit request);
    super.new("clear_auto");
    if (request) name = "clear_request";
    this.request = request;
    budget       = 6000;
    state_names  = '{`LROC_SLOT_PENDING: "Pending", `LROC_SLOT_TAGGED: "Tagged",
                     `LROC_SLOT_REQUESTED: "Requested", `LROC_SLOT_READING: "Reading",
                     `LROC_SLOT_DROPPING: "Dropping"};
  endfunction

  virtual function void build();
    int h;
    int t;
    int d;
    latency = 40;
    h       = env.setup(latency, 4);
    rng     = new(env.sensor.rng.next());
    if (request) begin
      // the first-block target counts from the read request, not the trigger
      env.sb.check_targets = 1'b0;
      d = env.write(`LROC_REG_MODE, 1, h);
      d = env.write(`LROC_REG_TIMEOUT, 24, d);
      h = d + 2;
    end
    last_hit     = h + 1600;
    clears_from  = h + latency + 20;
    clears_until = last_hit + latency - 300;
    next_clear   = clears_from;
    env.sensor.background(h, last_hit, request ? 1.5e-4 : 3.0e-4, 2.0e-6);

    // now and then an event with a long drain, 30 hits in one core column
    for (int b = h + 100; b < last_hit - 100; b += 200) begin
      for (int j = 0; j < 30; j++) env.hit(2 * (j % 4) + 1, 6 * j + 2, b, 2);
      env.trigger(b + latency);
      long_event[b+latency] = 1'b1;
      env.hit(8 * n_col() - 2, 100, b + 5, 2);
      env.trigger(b + latency + 5);
      companion[b+latency+5] = 1'b1;
    end

    // triggers in bursts, with clusters that make the drains long
    t = h + latency;
    while (t < last_hit + latency - 10) begin
      int burst;
      t += rng.exp_gap(14.0);
      burst = rng.chance(1, 3) ? rng.range(2, 4) : 1;
      for (int k = 0; k < burst; k++) begin
        if (rng.chance(request ? 2 : 1, 4))
          for (int c = 0; c < 6; c++) env.sensor.cluster(rng.below(8 * n_col() - 1),
                                                           rng.below(191), t + k - latency, 3, 4);
        env.trigger(t + k);
      end
      t += burst;
    end
    env.note(last_hit + latency + 40);
    budget = last_hit + latency + 2500;
  endfunction

  virtual function void on_crossing(int n);
    int f;

    // clears at random, and some aimed at a timeout in request mode
    if (n == next_clear - 8 && n < clears_until) begin
      f = env.ctrl.clear(next_clear);
      next_clear = f + rng.range(30, 90);
    end
    if (request && n > clears_from && n < clears_until) begin
      foreach (env.model.slots[tag]) begin
        lroc_trigger trig;
        int          drop_at;
        trig = env.model.slots[tag];
        if (trig == null || trig.state != `LROC_SLOT_TAGGED || trig.queued) continue;
        if (handled.exists(trig.id)) continue;

        // Dropping: an unrequested event, cleared the crossing after its timeout
        if (trig.t % 5 == 0) begin
          drop_at = trig.tagged_at + env.model.regs[`LROC_REG_TIMEOUT];
          f = drop_at + 1 - LROC_CMD_EFFECT;
          if (f > n + 2 && env.ctrl.slot_free(env.ctrl.first_slot_from(f)) &&
              env.ctrl.slot_first(env.ctrl.first_slot_from(f)) == f) begin
            void'(env.ctrl.clear(f));
            handled[trig.id] = 1'b1;
          end
          continue;
        end

        // Requested: a long event is requested, then another one, which waits
        // for the drain, and a clear follows
        if (long_event.exists(trig.t)) begin
          foreach (env.model.slots[other]) begin
            lroc_trigger next;
            next = env.model.slots[other];
            if (next == null || next == trig || next.queued || !companion.exists(next.t)) continue;
            if (next.state != `LROC_SLOT_TAGGED && next.state != `LROC_SLOT_PENDING) continue;
            f = env.ctrl.slot_first(env.ctrl.find_free(n + 1, 3));
            f = env.ctrl.read_request(tag, f);
            f = env.ctrl.read_request(other, f + 1);
            f = env.ctrl.clear(f + 1);
            env.note(f + 20);
            lroc_report::debug($sformatf("clear at %0d after requests for tags %0d and %0d", f, tag,
                                         other));
            handled[trig.id] = 1'b1;
            break;
          end
        end
      end
    end

    // a clear aimed at a queued event that waits for the drain before it
    if (n > clears_from && n < clears_until && rng.chance(1, 4)) begin
      int effect;
      effect = env.ctrl.slot_first(env.ctrl.find_free(n + 1, 1)) + LROC_CMD_EFFECT;
      foreach (env.model.slots[tag]) begin
        lroc_trigger trig;
        trig = env.model.slots[tag];
        if (trig == null || trig.state != `LROC_SLOT_READING || trig.drain_start <= effect + 1)
          continue;
        void'(env.ctrl.clear(n + 1));
        break;
      end
    end

    // read requests in groups, so some wait behind a drain, for most
    // events; some are never asked for and time out
    if (request && n < last_hit + latency + 40 && rng.chance(1, 40)) begin
      int asked;
      asked = 0;
      foreach (env.model.slots[tag]) begin
        lroc_trigger trig;
        trig = env.model.slots[tag];
        if (trig == null || trig.queued || trig.t % 5 == 0 || long_event.exists(trig.t) ||
            companion.exists(trig.t))
          continue;
        if (trig.state != `LROC_SLOT_PENDING && trig.state != `LROC_SLOT_TAGGED) continue;
        if (asked < 3) void'(env.request(tag, n + 1));
        asked++;
      end
    end

    if (n == clears_until + 200) report_states();
  endfunction

  function void report_states();
    int want[$];
    want = '{`LROC_SLOT_PENDING, `LROC_SLOT_REQUESTED, `LROC_SLOT_READING};
    if (request) want = '{`LROC_SLOT_PENDING, `LROC_SLOT_TAGGED, `LROC_SLOT_REQUESTED,
                          `LROC_SLOT_READING, `LROC_SLOT_DROPPING};
    foreach (want[k]) begin
      if (!env.model.clear_met.exists(want[k]))
        lroc_report::error($sformatf("no clear landed on a %s slot", state_names[want[k]]));
      else
        lroc_report::info($sformatf("clears met %0d %s slots", env.model.clear_met[want[k]],
                                    state_names[want[k]]));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Every header and trailer flag from its cause, every counter compared
// -----------------------------------------------------------------------------
class lroc_test_flags_counters extends lroc_error_test;
  function new();
    super.new("flags_counters");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int f;
    int t;
    int tag;
    latency = 30;
    h       = env.setup(latency);

    // bad frames: parity, unknown code, data outside a write, pattern 0000,
    // and a write aborted by a sync in its first data slot
    f = env.ctrl.raw_frame(lroc_frame::make(`LROC_CODE_ECR, 0) ^ 16'h0001, h);
    f = env.ctrl.raw_frame(lroc_frame::make(4'h8, 10'h055), f + 8);
    f = env.ctrl.raw_frame(lroc_frame::data(8'h12, 0), f + 8);
    f = env.ctrl.raw_frame(lroc_frame::trigger(4'b0000, 3), f + 8);
    f = env.command(`LROC_CODE_REG_WRITE, {4'(env.ctrl.target(-1)), 6'd0}, f + 8);
    void'(env.read(`LROC_REG_CNT_FRAMES, f + 20));
    h = f + 40;

    // tag error, then a trigger lost on a busy slot and the lost flag
    t = h + latency;
    hit_trigger(3, 10, t - latency, 2);
    tag = 1;
    f = env.ctrl.trigger_frame(4'b1000, t + 40, tag + 3);
    env.hit(4, 12, f - latency, 2);
    f = env.ctrl.trigger_frame(4'b1000, f + 4, tag + 3);
    hit_trigger(5, 14, f + 8 - latency, 2);

    // bunch error at a wrong bunch count
    d = env.bcr(f + 40);
    hit_trigger(6, 16, d + 20 - latency, 2);

    // gap: a window that starts before a LATENCY write
    d = env.write(`LROC_REG_LATENCY, latency, d + 40);
    env.trigger(d + latency - 2);
    hit_trigger(7, 18, d + 3, 2);

    // truncation at a cap of two
    d = env.write(`LROC_REG_HIT_CAP, 2, d + latency + 20);
    for (int k = 0; k < 5; k++) env.hit(2 * k, 40, d + 10, 2);
    env.trigger(d + 10 + latency);
    d = env.write(`LROC_REG_HIT_CAP, 1023, d + latency + 40);

    // region loss: seven hits in one region
    for (int k = 0; k < 7; k++) env.hit(4 + k % 2, 60 + (k / 2) % 2, d + 10 + k, 1);
    env.trigger(d + 12 + latency);

    // request mode: timeout, refused request, answered request
    d = env.write(`LROC_REG_MODE, 1, d + latency + 40);
    d = env.write(`LROC_REG_TIMEOUT, 30, d);
    t = d + 10 + latency;
    hit_trigger(9, 20, t - latency, 2);
    hit_trigger(10, 22, t + 8 - latency, 2);
    void'(env.request(12, t + 9));
    void'(env.request(63, t + 16));
    d = env.write(`LROC_REG_MODE, 0, t + 80);

    // matrix reset with events in the table: the trailer flag
    t = d + 20 + latency;
    hit_trigger(11, 24, t - latency, 2);
    env.sensor.cluster(12, 100, t + 1 - latency, 5, 4);
    env.trigger(t + 4);
    env.reset_pulse(1'b0, t + 8, t + 10);
    hit_trigger(13, 30, t + 60, 2);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Hit cap under traffic
// -----------------------------------------------------------------------------
class lroc_test_hit_cap extends lroc_error_test;
  int          cap;
  lroc_trigger watched;
  int          watched_t = -1;

  function new();
    super.new("hit_cap");
    budget = 5000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int last_hit;
    lroc_rng rng;
    latency = 40;
    h       = env.setup(latency);
    rng     = new(env.sensor.rng.next());
    cap     = 6;
    void'($value$plusargs("HIT_CAP=%d", cap));
    d       = env.write(`LROC_REG_HIT_CAP, cap, h);
    h       = d + 2;

    // 60 region hits in one event, then a two-hit event one frame later
    t = h + latency + 10;
    for (int k = 0; k < 60; k++) env.hit((k * 5) % (8 * n_col()), 3 + 3 * k, t - latency, 3);
    env.trigger(t);
    env.hit(1, 190, t + 4 - latency, 2);
    env.hit(9, 100, t + 4 - latency, 2);
    env.trigger(t + 4);
    watched_t = t + 4;

    // exactly the cap: not truncated
    t += 60;
    for (int k = 0; k < 6; k++) env.hit(2 + 2 * k, 50 + k, t - latency, 2);
    env.trigger(t);

    // random traffic with four-crossing windows and clusters
    d = env.write(`LROC_REG_WINDOW, 3, t + 20);
    h = d + 2;
    last_hit = h + 1200;
    env.sensor.background(h, last_hit, 3.0e-4, 2.0e-6);
    t = h + latency;
    while (t < last_hit + latency - 5) begin
      t += rng.exp_gap(25.0);
      if (rng.chance(1, 3))
        for (int c = 0; c < 4; c++)
          env.sensor.cluster(rng.below(8 * n_col() - 1), rng.below(191), t - latency, 3, 4);
      env.trigger(t);
    end
    void'(env.read(`LROC_REG_CNT_TRUNC, last_hit + latency + 100));
    budget = last_hit + latency + 2500;
  endfunction

  // The event after the capped one leaves within 16 crossings of its frame.
  virtual function void on_crossing(int n);
    if (watched == null)
      foreach (env.model.all_triggers[k])
        if (env.model.all_triggers[k].t == watched_t) watched = env.model.all_triggers[k];
    if (watched != null && watched.received && watched.first_block >= 0) begin
      if (watched.first_block - watched.frame_last > 16)
        lroc_report::error($sformatf(
            "event after a capped event: first block %0d crossings after its frame",
            watched.first_block - watched.frame_last));
      else
        lroc_report::info($sformatf("event after a capped event: first block after %0d crossings",
                                    watched.first_block - watched.frame_last));
      watched_t = -1;
      watched   = null;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Command lock lost in the middle of a trigger frame
// -----------------------------------------------------------------------------
class lroc_test_lock_loss extends lroc_error_test;
  function new();
    super.new("lock_loss");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int f;
    int slot;
    int relock;
    latency = 30;
    h       = env.setup(latency);

    // events before
    for (int k = 0; k < 4; k++) hit_trigger(2 + k, 10 + 5 * k, h + 10 + 9 * k, 2);

    // seven bad frames, then a trigger frame broken on the line: the eighth
    // bad frame, which ends the lock, and none of its triggers is released
    slot = env.ctrl.find_free(h + 80, 14);
    for (int k = 0; k < 7; k++) begin
      bit [15:0] frame;
      frame = (k % 2 == 0) ? lroc_frame::make(`LROC_CODE_BCR, 0) ^ 16'h0002 :
          lroc_frame::make(4'hC, 10'h1A5);
      void'(env.ctrl.raw_frame(frame, env.ctrl.slot_first(slot + k)));
    end
    f = env.ctrl.trigger_frame(4'b1111, env.ctrl.slot_first(slot + 7));
    env.ctrl.plan[slot+7].corrupt = 16'h0100;
    for (int k = 0; k < 4; k++) indexed_hit(k, f + k - latency, 2);

    // unlocked: a trigger frame is not executed and breaks the sync run
    f = env.ctrl.trigger_frame(4'b0100, env.ctrl.slot_first(slot + 9));
    indexed_hit(9, f + 1 - latency, 2);

    // four syncs relock, then triggers with a tag error and later ones clean
    relock = env.ctrl.slot_first(slot + 14);
    hit_trigger(10, 40, relock + 1 - latency, 2);
    hit_trigger(11, 44, relock + 12 - latency, 2);
    hit_trigger(12, 48, relock + 30 - latency, 2);
    must_release = '{relock + 1, relock + 12, relock + 30};
    void'(env.read(`LROC_REG_CNT_FRAMES, relock + 50));
    void'(env.read(`LROC_REG_STATUS, relock + 70));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Bit slip in the middle of a trigger frame
// -----------------------------------------------------------------------------
// Two bits of the line repeat in the third crossing of a trigger frame. The
// frame and every later one are bad at the old alignment, so the decoder
// unlocks after eight of them and locks again on four syncs at the new one.
class lroc_test_lock_slip extends lroc_error_test;
  function new();
    super.new("lock_slip");
    budget = 3000;
  endfunction

  virtual function void build();
    int h;
    int f;
    int slot;
    latency = 30;
    h       = env.setup(latency);
    for (int k = 0; k < 3; k++) hit_trigger(2 + k, 10 + 5 * k, h + 10 + 9 * k, 2);

    slot = env.ctrl.find_free(h + 60, 40);
    f    = env.ctrl.trigger_frame(4'b1111, env.ctrl.slot_first(slot));
    for (int k = 0; k < 4; k++) indexed_hit(k, f + k - latency, 2);
    env.ctrl.slips[f+2] = 2;

    // frames after the slip are planned at the new bit offset, well after
    // the eight bad frames and four syncs that the relock takes
    env.ctrl.bit_offset += 2;
    f = env.ctrl.slot_first(slot + 40) + 1;
    hit_trigger(10, 40, f + 1 - latency, 2);
    hit_trigger(11, 44, f + 12 - latency, 2);
    must_release = '{f + 1, f + 12};
    void'(env.read(`LROC_REG_CNT_FRAMES, f + 30));
    void'(env.read(`LROC_REG_STATUS, f + 50));
    env.ctrl.bit_offset -= 2;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reset of one domain in mid-traffic, long or shorter than a crossing
// -----------------------------------------------------------------------------
class lroc_test_err_reset extends lroc_error_test;
  bit periphery;
  bit short_pulse;

  int shift    = 0;
  int reset_at = -1;

  function new(bit periphery, bit short_pulse);
    super.new("reset_matrix_traffic");
    if (periphery) name = "reset_periphery_traffic";
    if (short_pulse) name = periphery ? "short_reset_periphery" : "short_reset_matrix";
    this.periphery   = periphery;
    this.short_pulse = short_pulse;
    budget           = 3000;
  endfunction

  virtual function void build();
    int h;
    int at;
    int e;
    int first;
    int d;
    latency = 30;
    h       = env.setup(latency);
    void'($value$plusargs("RESET_SHIFT=%d", shift));

    // a trimmed pixel: kept by a periphery reset, reset by a matrix reset
    d = env.pixel_write(3, 20, 5 << 2, h);
    env.trim_probe(3, 20);
    h = d + 10;

    // large events back to back, so at the reset tagged hits wait in the
    // regions and hit words wait in the end-of-column FIFOs
    for (int k = 0; k < 6; k++) begin
      for (int j = 0; j < 30; j++) env.hit(8 * (j % 2) + (j % 7), 2 + 6 * j, h + 4 * k, 3);
      env.trigger(h + 4 * k + latency);
    end
    for (int k = 0; k < 4; k++) hit_trigger(8 * (k % n_col()) + 6, 150 + 4 * k, h + 40 + 5 * k, 2);

    // the reset lands while they drain, with its end crossing e on a frame start
    e = env.ctrl.slot_first(env.ctrl.first_slot_from(h + latency + 14 + 4 * shift)) + 4;
    if (short_pulse) begin
      at = e - 2;
      env.short_reset(periphery, at);
    end else begin
      at = e - 4;
      env.reset_pulse(periphery, at, at + 2);
    end
    reset_at = at;

    if (periphery) begin
      // nothing planned reaches the decoder in reset; the first frame after
      // lock is a trigger, taking effect in e + 21
      env.cancel_frames(at - 4, e + 40);
      first = env.command_ready(e);
      if (first != e + 16) lroc_report::error($sformatf("first frame at %0d, not e + 16", first));
      latency = `LROC_LATENCY_RESET;
      env.trigger(first);
      must_release.push_back(first);
      void'(env.bcr(first + 4));
      // The new latency of 100 makes no stored hit expire near the write,
      // which the latency-write tests cover.
      d = env.write(`LROC_REG_LATENCY, 100, first + 8);
      latency = 100;
      env.hit(5, 60, e - 1, 3);
      env.hit(6, 62, e, 3);
      env.hit(8 * n_col() - 3, 70, e, 3);
      env.hit(4, 72, e + 1, 3);
      env.hit(8 * n_col() - 5, 74, e + 2, 3);
      hit_trigger(7, 64, d + 1, 3);
      hit_trigger(9, 66, d + 9, 3);
      for (int k = 0; k < 6; k++) hit_trigger(8 * (k % n_col()) + k, 2 + 6 * k, d + 20 + 4 * k, 2);
      void'(env.read(`LROC_REG_LATENCY, d + 60));
    end else begin
      // a hit in crossing e is stored, one of e - 1 is not; commands go on
      env.hit(5, 60, e - 1, 3);
      env.trigger(e - 1 + latency);
      env.hit(6, 62, e, 3);
      env.trigger(e + latency);
      env.hit(7, 64, e + 4, 3);
      env.trigger(e + 4 + latency);
      env.trigger(e - LROC_RELEASE_DELAY);
      must_release.push_back(e - LROC_RELEASE_DELAY);
      void'(env.read(`LROC_REG_ID, e - 8));
      for (int k = 0; k < 6; k++)
        hit_trigger(8 * (k % n_col()) + k, 2 + 6 * k, e + 20 + 4 * k, 2);
    end
  endfunction

  // The reset must land while an event is being read and tagged hits wait.
  virtual function void on_crossing(int n);
    super.on_crossing(n);
    if (n == reset_at - 1) begin
      int reading;
      int waiting;
      reading = 0;
      waiting = 0;
      foreach (env.model.slots[tag]) begin
        lroc_trigger trig;
        trig = env.model.slots[tag];
        if (trig == null || trig.hits.size() == 0) continue;
        if (trig.state == `LROC_SLOT_READING && trig.drain_start <= n) reading++;
        else if (trig.is_complete) waiting++;
      end
      if (reading == 0 || waiting == 0)
        lroc_report::error($sformatf("reset lands with %0d events read and %0d waiting", reading,
                                     waiting));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_errors;
  static function lroc_test create(string name);
    lroc_test_clear     clear_test;
    lroc_test_err_reset reset_test;
    lroc_test_desync    desync_test;
    case (name)
      "bcr_inflight":            begin lroc_test_bcr_inflight t = new; return t; end
      "desync":                  begin desync_test = new(1); return desync_test; end
      "desync_resync":           begin desync_test = new(4); return desync_test; end
      "desync_reload":           begin lroc_test_desync_reload t = new; return t; end
      "tag_check":               begin lroc_test_tag_check t = new; return t; end
      "scrub":                   begin lroc_test_scrub t = new; return t; end
      "clear_auto":              begin clear_test = new(1'b0); return clear_test; end
      "clear_request":           begin clear_test = new(1'b1); return clear_test; end
      "flags_counters":          begin lroc_test_flags_counters t = new; return t; end
      "hit_cap":                 begin lroc_test_hit_cap t = new; return t; end
      "lock_loss":               begin lroc_test_lock_loss t = new; return t; end
      "lock_slip":               begin lroc_test_lock_slip t = new; return t; end
      "reset_periphery_traffic": begin reset_test = new(1'b1, 1'b0); return reset_test; end
      "reset_matrix_traffic":    begin reset_test = new(1'b0, 1'b0); return reset_test; end
      "short_reset_periphery":   begin reset_test = new(1'b1, 1'b1); return reset_test; end
      "short_reset_matrix":      begin reset_test = new(1'b0, 1'b1); return reset_test; end
      default: return null;
    endcase
  endfunction
endclass
