// =============================================================================
// lroc_tb_tests_services.svh : lane, service, readback and injection tests
// =============================================================================

// -----------------------------------------------------------------------------
// Staged test base
// -----------------------------------------------------------------------------
// Stage 0 runs when the decoder is locked. Every later stage starts in the
// crossing after the previous one has been received in full.
virtual class lroc_services_test extends lroc_test;
  int      stage         = 0;
  int      stages        = 1;
  int      planned_until = 0;
  lroc_rng rng;

  function new(string name);
    super.new(name);
  endfunction

  pure virtual function void run_stage(int index, int from);

  virtual function void build();
    rng = new(env.sensor.rng.next());
    env.note(env.command_ready(env.first_e));
    run_stage(0, env.command_ready(env.first_e));
    stage         = 1;
    planned_until = env.last_action;
  endfunction

  // The crossing noted ahead keeps the end sequence of the base test waiting
  // while stages remain.
  virtual function void on_crossing(int n);
    if (stage >= stages) return;
    if (n > planned_until && env.quiet()) begin
      run_stage(stage++, n + 1);
      planned_until = env.last_action;
    end
    if (stage < stages) env.note(n + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Register read that keeps reads 17 or more crossings apart. Returns the
  // crossing from which the next read may be planned.
  function int spaced_read(int address, int from);
    return env.read(address, from) + 12;
  endfunction

  // Four-pixel clusters in distinct regions, all in crossing h.
  function void region_event(int h, int regions, int width = 4);
    bit used[int];
    for (int k = 0; k < regions; k++) begin
      int region;
      int cc;
      int rr;
      int rc;
      do region = rng.below(n_col() * `LROC_REGIONS); while (used.exists(region));
      used[region] = 1'b1;
      cc = region / `LROC_REGIONS;
      rr = (region / `LROC_RCOLS) % `LROC_RROWS;
      rc = region % `LROC_RCOLS;
      env.sensor.cluster(8 * cc + 2 * rc, 2 * rr, h, width, 4);
    end
    env.note(h + width);
  endfunction

  function int pixel_address(int col, int row);
    int pixel;
    pixel = lroc_geom::pixel(col, row);
    return (lroc_geom::ccol(pixel) << 11) | (lroc_geom::rrow(pixel) << 4) |
        (lroc_geom::rcol(pixel) << 2) | lroc_geom::pix_in_region(pixel);
  endfunction

  // Read back through the columns (PIX_CMD 4), in the frame after the
  // PIX_CMD write, which takes effect in D + 4, the first crossing a read
  // can. Returns the next free crossing. The two writes of the next read
  // keep the reads over 17 crossings apart.
  function int pixel_read(int col, int row, int from);
    int d;
    void'(env.write(`LROC_REG_PIX_ADDR, pixel_address(col, row), from));
    d = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_RD_PIXEL, from);
    return env.read(`LROC_REG_PIX_RDATA, d - LROC_CMD_EFFECT + 1) - LROC_CMD_EFFECT + 1;
  endfunction

  // Trigger unless its frame slot already holds another command.
  function void free_trigger(int t);
    int slot;
    slot = (t - env.ctrl.bit_offset / 4) / 4;
    if (env.ctrl.slot_first(slot) > t) slot--;
    if (env.ctrl.plan.exists(slot) && !env.ctrl.plan[slot].foreign &&
        (env.ctrl.plan[slot].code != `LROC_CODE_TRIGGER || env.ctrl.plan[slot].raw))
      return;
    env.trigger(t);
  endfunction

  function void expect_true(bit condition, string what);
    if (!condition) lroc_report::error({name, ": ", what});
  endfunction
endclass

// -----------------------------------------------------------------------------
// One to four lanes, LANES changes, idle fill and mid-stream receivers
// -----------------------------------------------------------------------------
class lroc_test_lanes extends lroc_services_test;
  int lane_plan[$];
  int events           = 4;
  int monitor_interval = 0;
  bit hold_case        = 1'b1;
  int hold_write       = -1;
  int hold_blocks      = -1;
  int hold_lanes       = -1;
  int probe_start[$];
  int probe_lane_of[$];
  int probe_skip[$];

  function new(string name = "svc_lanes");
    super.new(name);
    budget   = 12000;
    latency  = 30;
    lane_plan = '{0, 1, 3, 2, 3, 0};
  endfunction

  virtual function void build();
    void'($value$plusargs("EVENTS=%d", events));
    stages = lane_plan.size() + 2;
    super.build();
  endfunction

  virtual function void run_stage(int index, int from);
    int h;
    if (index == 0) begin
      h = env.setup(latency);
      env.sb.check_targets = 1'b0;
      if (monitor_interval > 0) void'(env.write(`LROC_REG_MON_INTERVAL, monitor_interval, h));
      traffic(h + 10, events);
      return;
    end
    if (index == lane_plan.size() - 1 && hold_case) begin
      // The table is empty once the trailer is handed to the lanes, while
      // the block holding it may wait for PACK_HOLD. That block is formed
      // after the LANES write, so it is the first block of the new count.
      int d;
      int t;
      // Six regions leave a block count before the waiting block that is no
      // multiple of the lane count on both seeds of the test list, which the
      // final check requires. Seven did so only before the header grew to 45
      // bits.
      d = env.write(`LROC_REG_PACK_HOLD, 200, from);
      t = d + 10 + latency;
      region_event(d + 10, 6, 3);
      env.trigger(t);
      hold_write = env.write(`LROC_REG_LANES, lane_plan[index], t + 60);
      d = env.write(`LROC_REG_PACK_HOLD, 20, t + 260);
      traffic(d + 10, 2);
      return;
    end
    if (index <= lane_plan.size() - 1) begin
      int d;
      int lanes;
      lanes = lane_plan[index];
      d     = env.write(`LROC_REG_LANES, lanes, from);
      from  = spaced_read(`LROC_REG_LANES, d + 2);
      if (lanes == 3 && index == 2)
        for (int l = 0; l < `LROC_LANES; l++) probe_at(l, d + 10 + 7 * l, (5 + 12 * l) % 32);
      traffic(from + 10, events);
      return;
    end
    if (index == lane_plan.size()) begin
      // idle fill after the last change, long enough for monitoring blocks
      // of every counter, then the checks
      int missing;
      missing = (monitor_interval > 0) ? 12 + n_col() - env.sb.mon_blocks : 0;
      env.note(from + 80 + ((missing > 0) ? 17 * missing : 0));
      return;
    end
    final_checks();
  endfunction

  // Events of 6 to 40 regions, enough blocks to go round every lane.
  function void traffic(int h, int count);
    for (int k = 0; k < count; k++) begin
      int at;
      at = h + 40 * k;
      region_event(at, rng.range(6, 40), rng.range(2, 6));
      env.trigger(at + latency);
    end
  endfunction

  function void probe_at(int lane, int crossing, int skip);
    probe_start.push_back(crossing);
    probe_lane_of.push_back(lane);
    probe_skip.push_back(skip);
  endfunction

  virtual function void on_crossing(int n);
    foreach (probe_start[k])
      if (probe_start[k] == n) env.probe_lane(probe_lane_of[k], probe_skip[k]);
    if (n == hold_write + 1) begin
      hold_blocks = int'(env.blocks_before_change);
      hold_lanes  = env.lanes_before_change;
    end
    super.on_crossing(n);
  endfunction

  // Times a lane starts from reset: once after the reset for lane 0, and
  // once for every LANES write that switches it on.
  function int switched_on(int lane);
    int count;
    count = (lane == 0) ? 1 : 0;
    for (int k = 1; k < lane_plan.size(); k++)
      if (lane <= lane_plan[k] && lane > lane_plan[k-1]) count++;
    return count;
  endfunction

  function void final_checks();
    if (hold_case) begin
      lroc_report::info($sformatf(
          "block waiting for PACK_HOLD across the LANES write: %0d blocks on %0d lanes before it",
          hold_blocks, hold_lanes));
      expect_true(hold_lanes > 1 && hold_blocks % hold_lanes != 0,
                  "the old count would also have put the waiting block on lane 0");
    end
    if (env.model.regs[`LROC_REG_MON_INTERVAL] != 0)
      expect_true(env.sb.mon_blocks >= 12 + n_col(),
                  $sformatf("%0d monitoring blocks, fewer than the counters", env.sb.mon_blocks));
    for (int l = 0; l < `LROC_LANES; l++) begin
      expect_true(env.merge.data_per_lane[l] > 0, $sformatf("lane %0d sent no data block", l));
      expect_true(env.merge.idle_per_lane[l] > 0, $sformatf("lane %0d sent no idle block", l));
      expect_true(env.lane_locks[l] + env.rx[l].lock_count == switched_on(l),
                  $sformatf("lane %0d locked %0d times, switched on %0d times", l,
                            env.lane_locks[l] + env.rx[l].lock_count, switched_on(l)));
      lroc_report::info($sformatf("lane %0d: %0d data blocks, %0d idle blocks, locked %0d times",
                                  l, env.merge.data_per_lane[l], env.merge.idle_per_lane[l],
                                  env.lane_locks[l] + env.rx[l].lock_count));
    end
    expect_true(env.probes.size() == `LROC_LANES, "mid-stream receivers not started");
    foreach (env.probes[k]) begin
      expect_true(env.probes[k].lock_count == 1,
                  $sformatf("mid-stream receiver of lane %0d locked %0d times", env.probes[k].lane,
                            env.probes[k].lock_count));
      expect_true(env.probe_checked[k] >= 50,
                  $sformatf("mid-stream receiver of lane %0d checked only %0d blocks",
                            env.probes[k].lane, env.probe_checked[k]));
      lroc_report::info($sformatf("mid-stream receiver of lane %0d: %0d blocks agree",
                                  env.probes[k].lane, env.probe_checked[k]));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Four lanes only, short, for the full matrix
// -----------------------------------------------------------------------------
class lroc_test_lanes4 extends lroc_test_lanes;
  function new();
    super.new("svc_lanes4");
    lane_plan = '{0, 3};
    events    = 3;
    hold_case = 1'b0;
    // monitoring blocks as fast as the share allows, through every counter
    monitor_interval = 4;
  endfunction

  virtual function void run_stage(int index, int from);
    if (index == 1) begin
      int d;
      d    = env.write(`LROC_REG_LANES, 3, from);
      from = spaced_read(`LROC_REG_LANES, d + 2);
      for (int l = 0; l < `LROC_LANES; l++) probe_at(l, d + 8 + 5 * l, 3 + 9 * l);
      traffic(from + 10, 6);
      return;
    end
    super.run_stage(index, from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Service blocks under a saturated lane 0
// -----------------------------------------------------------------------------
class lroc_test_service_share extends lroc_services_test;
  int saturated_from;
  int saturated_to;
  int fast_from    = -1;
  int fast_to      = -1;
  int stretch_from = -1;
  int stretch_to   = -1;
  int idle_at_from;
  int blocks_at_from;
  int mon_at_from;
  int reads_at_from;
  int idle_in_window;
  int blocks_in_window;
  int mon_in_window;
  int reads_in_window;

  function new();
    super.new("svc_share");
    budget  = 12000;
    latency = 40;
    stages  = 6;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        int h;
        int read_from;
        h = env.setup(latency);
        env.sb.check_targets = 1'b0;
        void'(env.write(`LROC_REG_MON_INTERVAL, 24, h));

        // eight events of 180 four-pixel regions, one every 60 crossings,
        // keep lane 0 busy for over a thousand crossings
        h += 30;
        for (int k = 0; k < 8; k++) begin
          region_event(h + 60 * k, 180, rng.range(2, 8));
          env.trigger(h + 60 * k + latency);
        end
        saturated_from = h + latency + 150;
        saturated_to   = saturated_from + 700;

        // register reads every 20 or so crossings while the lane is full
        read_from = h + latency + 20;
        for (int k = 0; k < 30; k++) begin
          int list[5] = '{`LROC_REG_ID, `LROC_REG_LATENCY, `LROC_REG_MON_INTERVAL,
                          `LROC_REG_NEXT_TAG, `LROC_REG_CNT_FRAMES};
          read_from = spaced_read(list[k%5], read_from);
        end

        // a burst of six reads in consecutive frames: the first four fit the
        // queue, the last two may find it full
        read_from += 80;
        for (int k = 0; k < 6; k++) begin
          int d;
          d = env.read(`LROC_REG_CNT_LOSS0 + k % n_col(), read_from);
          if (k >= 4) env.model.read_may_drop[d] = 1'b1;
          read_from = d - LROC_CMD_EFFECT + 1;
        end
        read_from += 100;
        for (int k = 0; k < 4; k++) read_from = spaced_read(`LROC_REG_WINDOW + k, read_from);
      end
      1: begin
        // one more read with the lane quiet, then monitoring blocks due
        // every 4 crossings, which the share cuts to one in eight blocks
        from      = spaced_read(`LROC_REG_ID, from);
        fast_from = env.write(`LROC_REG_MON_INTERVAL, 4, from) + 40;
        fast_to   = fast_from + 330;
        void'(env.write(`LROC_REG_MON_INTERVAL, 0, fast_to + 10));
      end
      2: begin
        // four lanes: service blocks stay on lane 0 and out of the striping
        int h;
        int read_from;
        h = env.write(`LROC_REG_LANES, 3, from) + 10;
        void'(env.write(`LROC_REG_MON_INTERVAL, 30, h));
        h += 30;
        for (int k = 0; k < 8; k++) begin
          region_event(h + 50 * k, 120, rng.range(2, 8));
          env.trigger(h + 50 * k + latency);
        end
        read_from = h + latency;
        for (int k = 0; k < 20; k++) read_from = spaced_read(`LROC_REG_LATENCY + k % 6, read_from);
      end
      3: begin
        // register reads 16 crossings apart take every service slot for
        // three monitoring intervals. Lane 0 holds one block for its next
        // slot and one more may wait, so at most two leave in the 40
        // crossings after the last register block, where the share allows
        // three.
        from = env.write(`LROC_REG_MON_INTERVAL, 100, from) + 40;
        for (int k = 0; k < 20; k++) begin
          int d;
          d = env.read(`LROC_REG_ID + k % 3, from);
          if (k == 0) stretch_from = d;
          stretch_to = d;
          from = d + 11;
        end
        env.note(stretch_to + 150);
      end
      4: begin
        from = env.write(`LROC_REG_MON_INTERVAL, 0, from);
        from = env.write(`LROC_REG_LANES, 0, from + 60);
        void'(spaced_read(`LROC_REG_LANES, from + 10));
      end
      default: begin
        int fast;
        int during;
        int after;
        int last_block;
        during     = 0;
        after      = 0;
        last_block = -1;
        foreach (env.sb.reg_read_at[k])
          if (env.sb.reg_read_at[k] == stretch_to) last_block = env.sb.reg_crossings[k];
        expect_true(last_block > 0, "last read of the stretch not answered");
        foreach (env.sb.mon_crossings[k]) begin
          if (env.sb.mon_crossings[k] > stretch_from + 40 && env.sb.mon_crossings[k] <= last_block)
            during++;
          if (env.sb.mon_crossings[k] > last_block && env.sb.mon_crossings[k] <= last_block + 40)
            after++;
        end
        lroc_report::info($sformatf(
            "%0d monitoring blocks while reads took the slots, %0d in the 40 crossings after",
            during, after));
        expect_true(after <= 2, "more than two monitoring blocks waited");
        fast = 0;
        foreach (env.sb.mon_crossings[k])
          if (env.sb.mon_crossings[k] >= fast_from && env.sb.mon_crossings[k] < fast_to) fast++;
        lroc_report::info($sformatf("%0d monitoring blocks in %0d crossings due every 4", fast,
                                    fast_to - fast_from));
        expect_true(fast >= 19 && fast <= 21, "monitoring blocks not at one in eight blocks");
        for (int l = 1; l < `LROC_LANES; l++)
          expect_true(env.merge.data_per_lane[l] > 0, $sformatf("no data on lane %0d", l));
        lroc_report::info($sformatf(
            "lane 0 from crossing %0d to %0d: %0d blocks, %0d idle, %0d monitoring, %0d reads answered",
            saturated_from, saturated_to, blocks_in_window, idle_in_window, mon_in_window,
            reads_in_window));
        lroc_report::info($sformatf(
            "longest register block wait %0d crossings for spaced reads, %0d for any, %0d reads of the burst not answered",
            env.sb.reg_spaced_max, env.sb.reg_latency_max, env.sb.reads_dropped));
        expect_true(env.sb.reg_spaced_max >= 0, "no spaced read measured");
        expect_true(idle_in_window <= 2, "lane 0 was not saturated");
        expect_true(reads_in_window >= 20, "too few register blocks while saturated");
        expect_true(mon_in_window >= 3, "no monitoring blocks while saturated");
        expect_true(8 * (reads_in_window + mon_in_window) <= blocks_in_window + 8,
                    "service blocks above one in eight");
      end
    endcase
  endfunction

  virtual function void on_crossing(int n);
    int total;
    total = env.merge.data_per_lane[0] + env.merge.idle_per_lane[0] + env.sb.reads_checked +
        env.sb.mon_blocks;
    if (n == saturated_from) begin
      idle_at_from   = env.merge.idle_per_lane[0];
      blocks_at_from = total;
      mon_at_from    = env.sb.mon_blocks;
      reads_at_from  = env.sb.reads_checked;
    end
    if (n == saturated_to) begin
      idle_in_window   = env.merge.idle_per_lane[0] - idle_at_from;
      blocks_in_window = total - blocks_at_from;
      mon_in_window    = env.sb.mon_blocks - mon_at_from;
      reads_in_window  = env.sb.reads_checked - reads_at_from;
    end
    super.on_crossing(n);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Every global register: reset values, then two rounds of writes
// -----------------------------------------------------------------------------
class lroc_test_registers extends lroc_services_test;
  int rw[$];

  function new();
    super.new("svc_registers");
    budget = 12000;
    stages = 5;
    // stage 3 holds the immediate reads and the return to the defaults
    rw = '{`LROC_REG_LATENCY, `LROC_REG_WINDOW, `LROC_REG_MODE, `LROC_REG_TIMEOUT,
           `LROC_REG_HIT_CAP, `LROC_REG_PACK_HOLD, `LROC_REG_LANES, `LROC_REG_COLMASK_LO,
           `LROC_REG_COLMASK_HI, `LROC_REG_ORBIT, `LROC_REG_INJ_CTRL, `LROC_REG_INJ_DELAY,
           `LROC_REG_INJ_WIDTH, `LROC_REG_MON_INTERVAL, `LROC_REG_DSY_INTERVAL,
           `LROC_REG_PIX_ADDR, `LROC_REG_PIX_DATA, `LROC_REG_PIX_CMD, `LROC_REG_MERGE};
  endfunction

  // every address of the map, and unused ones around it
  function void all_addresses(ref int list[$]);
    list.delete();
    for (int a = 8'h00; a <= 8'h13; a++) list.push_back(a);
    for (int a = 8'h20; a <= 8'h2B; a++) list.push_back(a);
    for (int a = 8'h30; a <= 8'h34; a++) list.push_back(a);
    list.push_back(`LROC_REG_CNT_CLEAR);
    for (int c = 0; c < n_col(); c++) list.push_back(`LROC_REG_CNT_LOSS0 + c);
    list.push_back(8'h14);
    list.push_back(`LROC_REG_MERGE);
    for (int a = `LROC_REG_CHIP_ID; a <= `LROC_REG_CNT_MRG_FULL; a++) list.push_back(a);
    list.push_back(8'h3D);
    list.push_back(8'h1F);
    list.push_back(8'h2C);
    list.push_back(8'h35);
    if (n_col() < 32) list.push_back(`LROC_REG_CNT_LOSS0 + n_col());
    list.push_back(8'h60);
    list.push_back(8'hFF);
  endfunction

  // A legal value for the field with the unlisted bits set as well.
  function int legal_value(int address);
    int value;
    case (address)
      `LROC_REG_LATENCY:      value = rng.range(0, `LROC_LATENCY_MAX);
      `LROC_REG_WINDOW:       value = rng.below(4);
      `LROC_REG_TIMEOUT:      value = rng.range(100, 16'hFFFF);
      `LROC_REG_HIT_CAP:      value = rng.range(1, 1023);
      `LROC_REG_LANES:        value = rng.range(1, 3);
      `LROC_REG_ORBIT:        value = rng.range(16, 12'hFFF);
      `LROC_REG_INJ_DELAY:    value = rng.below(65536);
      `LROC_REG_MON_INTERVAL: value = rng.range(17, 60);
      `LROC_REG_PIX_CMD:      value = rng.chance(1, 2) ? 0 : rng.range(6, 7);
      default:                value = rng.below(65536);
    endcase
    return value | (16'hFFFF & ~lroc_model::reg_mask(address));
  endfunction

  virtual function void run_stage(int index, int from);
    int list[$];
    case (index)
      0: begin
        all_addresses(list);
        foreach (list[k]) from = spaced_read(list[k], from);
      end
      1, 2: begin
        // writes to every read-write register, to read-only ones and to
        // CNT_CLEAR, then every address read back
        foreach (rw[k]) begin
          int value;
          value = legal_value(rw[k]);
          from  = env.write(rw[k], value, from) - LROC_CMD_EFFECT + 1;
        end
        from = env.write(`LROC_REG_ID, 16'h1234, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_STATUS, 16'hFFFF, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_CNT_FRAMES, 16'h0055, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_CNT_CLEAR, 16'h0001, from) - LROC_CMD_EFFECT + 1;

        // the orbit counter runs on from the new ORBIT once a BCR sets it
        from = env.bcr(from) + 1;
        all_addresses(list);
        foreach (list[k]) from = spaced_read(list[k], from);
      end
      3: begin
        // each register read in the frame after its own write
        foreach (rw[k]) begin
          int d;
          if (rw[k] == `LROC_REG_LANES || rw[k] == `LROC_REG_ORBIT) continue;
          d    = env.write(rw[k], legal_value(rw[k]), from);
          from = spaced_read(rw[k], d - LROC_CMD_EFFECT + 1) + 8;
        end

        // back to the defaults that other stages rely on
        from = env.write(`LROC_REG_LANES, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_MON_INTERVAL, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_COLMASK_LO, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_COLMASK_HI, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_MODE, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_HIT_CAP, 1023, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_PACK_HOLD, 20, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_INJ_CTRL, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_MERGE, 0, from) - LROC_CMD_EFFECT + 1;
        from = env.write(`LROC_REG_LATENCY, 20, from) + 2;
        latency = 20;
        from = env.write(`LROC_REG_WINDOW, 0, from) + 2;
        for (int k = 0; k < rw.size(); k++) from = spaced_read(rw[k], from);
      end
      default: begin
        // one event with the new settings
        hit_trigger(5, 17, from + 10, 3);
        hit_trigger(8 * n_col() - 1, 191, from + 30, 5);
      end
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Pixel configuration by pixel, core column and matrix, read back
// -----------------------------------------------------------------------------
class lroc_test_pixel_config extends lroc_services_test;
  int samples          = 3;
  int cols[$];
  int rows[$];
  int first_stamp_read = -1;

  // The full matrix runs the column writes with a read-back in each core
  // column only, to stay within a minute.
  bit short_run = 1'b0;

  function new();
    super.new("svc_pixel_config");
    budget  = 40000;
    latency = 20;
    stages  = 8;
  endfunction

  virtual function void build();
    void'($value$plusargs("SAMPLES=%d", samples));
    short_run = $test$plusargs("SHORT");
    super.build();
  endfunction

  function int random_cfg();
    return rng.below(128);
  endfunction

  function int column_write(int ccol, int cfg, int from);
    void'(env.write(`LROC_REG_PIX_ADDR, ccol << 11, from));
    void'(env.write(`LROC_REG_PIX_DATA, cfg, from));
    return env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_CCOL, from) + 1;
  endfunction

  function int matrix_write(int cfg, int from);
    void'(env.write(`LROC_REG_PIX_DATA, cfg, from));
    return env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_MATRIX, from) + 1;
  endfunction

  function int read_samples(int from);
    foreach (cols[k]) from = pixel_read(cols[k], rows[k], from);
    return from;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        // samples in every core column, the column's corners among them
        for (int c = 0; c < n_col(); c++) begin
          for (int k = 0; k < samples; k++) begin
            int col;
            int row;
            col = 8 * c + rng.below(8);
            row = rng.below(192);
            if (k == 0) begin
              col = 8 * c + ((c % 2) ? 7 : 0);
              row = (c % 2) ? 0 : 191;
            end
            cols.push_back(col);
            rows.push_back(row);
            env.trim_probe(col, row);
          end
        end
        env.trim_probe(0, 0);
        env.trim_probe(8 * n_col() - 1, 191);

        // reset values, then a matrix write
        if (short_run) return;
        from = read_samples(from);
        from = matrix_write(7'h05 << 2 | 7'h02, from);
        from = read_samples(from);
      end
      1: begin
        // The short run points PIX_ADDR at the sample of each core column,
        // writes the column from it and reads the sample back, with PIX_DATA
        // kept for four columns at a time.
        if (short_run) begin
          for (int c = 0; c < n_col(); c++) begin
            int d;
            if (c % 4 == 0) void'(env.write(`LROC_REG_PIX_DATA, random_cfg(), from));
            void'(env.write(`LROC_REG_PIX_ADDR, pixel_address(cols[c * samples], rows[c * samples]), from));
            void'(env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_CCOL, from));
            d    = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_RD_PIXEL, from);
            from = env.read(`LROC_REG_PIX_RDATA, d - LROC_CMD_EFFECT + 1) - LROC_CMD_EFFECT + 1;
          end
          stage = stages - 1;
          return;
        end

        // every core column, then single pixels on top
        for (int c = 0; c < n_col(); c++) from = column_write(c, random_cfg(), from);
        for (int k = 0; k < cols.size(); k += 2)
          from = env.pixel_write(cols[k], rows[k], random_cfg(), from) + 1;
        from = read_samples(from);
      end
      2: begin
        // a pixel write, then a column write that covers it
        from = env.pixel_write(cols[0], rows[0], 7'h7F, from) + 1;
        from = pixel_read(cols[0], rows[0], from);
        from = column_write(lroc_geom::ccol(lroc_geom::pixel(cols[0], rows[0])), 7'h2A, from);
        from = pixel_read(cols[0], rows[0], from);
        from = matrix_write(7'h11 << 2, from);
        from = read_samples(from);
      end
      3: begin
        // the mask of each sample seen by hits
        int h;
        h = env.setup(latency, 1, from);
        for (int k = 0; k < cols.size(); k++)
          from = env.pixel_write(cols[k], rows[k], random_cfg() & 7'h7D, from) + 1;
        h = from + 10;
        foreach (cols[k]) env.hit(cols[k], rows[k], h, 2 + k % 5);
        env.trigger(h + latency);
      end
      4: begin
        from = read_samples(from);
      end
      5: begin
        // region stamps (PIX_CMD 5) of every sample's region: all regions
        // run in step with the reference, so the stamp minus the crossing of
        // the read is one constant modulo 512
        first_stamp_read = env.sb.reg_data.size();
        foreach (cols[k]) begin
          int d;
          void'(env.write(`LROC_REG_PIX_ADDR, pixel_address(cols[k], rows[k]), from));
          d    = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_RD_STAMP, from);
          from = env.read(`LROC_REG_PIX_RDATA, d - LROC_CMD_EFFECT + 1) - LROC_CMD_EFFECT + 1 +
              4 * rng.below(3);
        end
      end
      6: check_stamps();
      default: ;
    endcase
  endfunction

  function void check_stamps();
    int offset;
    int count;
    offset = -1;
    count  = 0;
    for (int k = first_stamp_read; k < env.sb.reg_data.size(); k++) begin
      int value;
      if (env.sb.reg_address[k] != `LROC_REG_PIX_RDATA) continue;
      value = mod_pos(env.sb.reg_data[k] - env.sb.reg_read_at[k], 512);
      if (offset < 0) offset = value;
      expect_true(value == offset, $sformatf("region stamp %0d read in crossing %0d is %0d off the others",
                                             env.sb.reg_data[k], env.sb.reg_read_at[k],
                                             mod_pos(value - offset, 512)));
      count++;
    end
    expect_true(count == cols.size(), $sformatf("%0d stamp reads answered", count));
    lroc_report::info($sformatf("%0d region stamps read, stamp minus read crossing %0d", count, offset));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Injection: delays and width on inj_o, automatic triggers, collisions
// -----------------------------------------------------------------------------
virtual class lroc_injection_test extends lroc_services_test;
  int inj_cols[$];
  int inj_rows[$];

  function new(string name);
    super.new(name);
  endfunction

  // injection enable on a few pixels in every core column
  function int enable_pixels(int per_col, int from);
    for (int c = 0; c < n_col(); c++) begin
      for (int k = 0; k < per_col; k++) begin
        int col;
        int row;
        col = 8 * c + rng.below(8);
        row = rng.below(192);
        inj_cols.push_back(col);
        inj_rows.push_back(row);
        env.sensor.inj_width[lroc_geom::pixel(col, row)] = rng.range(1, 14);
        from = env.pixel_write(col, row, (rng.below(32) << 2) | 7'h02, from) + 1;
      end
    end
    return from;
  endfunction

  function int settings(int coarse, int fine, int width, bit automatic_trigger, int from,
                        int unused_bits = 0);
    void'(env.write(`LROC_REG_INJ_CTRL, automatic_trigger, from));
    void'(env.write(`LROC_REG_INJ_DELAY, (fine << 12) | (unused_bits << 9) | coarse, from));
    return env.write(`LROC_REG_INJ_WIDTH, width, from) + 1;
  endfunction

  // Injection command. Returns the crossing P of its pulse, and has the
  // controller count the automatic trigger when asked to.
  function int inject(int coarse, int from, bit counted = 1'b1, bit automatic_trigger = 1'b1);
    int d;
    int p;
    d = env.command(`LROC_CODE_INJECT, 0, from);
    p = d + 1 + coarse;
    if (automatic_trigger && counted) env.ctrl.expect_injection(p + latency);
    env.note(p + latency + 40);
    return p;
  endfunction
endclass

class lroc_test_inj_pulse extends lroc_injection_test;
  function new();
    super.new("svc_inj_pulse");
    budget  = 12000;
    latency = 25;
    stages  = 4;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = env.setup(latency);
        from = enable_pixels(4, from);
        // a core column with injection enabled everywhere, then one pixel
        // of it switched off again
        void'(env.write(`LROC_REG_PIX_ADDR, 1 << 11, from));
        void'(env.write(`LROC_REG_PIX_DATA, 7'h02 | (9 << 2), from));
        from = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_CCOL, from) + 1;
        from = env.pixel_write(8 + 3, 50, 7'h00, from) + 1;
        env.trim_probe(8 + 3, 50);
        // a masked pixel still carries the strobe but reports no hit
        from = env.pixel_write(6, 70, 7'h03, from) + 1;
      end
      1: begin
        // pulses without a trigger: coarse delay, every fine phase, widths
        // from 1 to past a crossing, and a fine phase above 9
        int fine[12] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 15};
        int width[12] = '{1, 2, 10, 3, 9, 4, 25, 1, 255, 7, 5, 13};
        for (int k = 0; k < 12; k++) begin
          int coarse;
          int p;
          coarse = (k * 7) % 40;
          from   = settings(coarse, fine[k], width[k], 1'b0, from, (k == 5) ? 7 : 0);
          p      = inject(coarse, from, 1'b1, 1'b0);
          // a second command inside the coarse delay is ignored
          if (k == 3) void'(env.command(`LROC_CODE_INJECT, 0, from + 2));
          from   = p + 20;
        end
        // the largest coarse delay
        from = settings(511, 2, 3, 1'b0, from);
        from = inject(511, from, 1'b1, 1'b0) + 20;
      end
      2: begin
        // automatic triggers: the injected hits read out in their crossing,
        // with the whole core column switched off again to keep events short
        void'(env.write(`LROC_REG_PIX_ADDR, 1 << 11, from));
        void'(env.write(`LROC_REG_PIX_DATA, 7'h00, from));
        from = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_CCOL, from) + 1;
        foreach (inj_cols[k])
          if (inj_cols[k] / 8 == 1) from = env.pixel_write(inj_cols[k], inj_rows[k], 7'h02, from) + 1;
        for (int k = 0; k < 6; k++) begin
          int coarse;
          int p;
          coarse = 3 + 11 * k;
          from   = settings(coarse, (3 * k) % 10, 1 + 4 * k, 1'b1, from);
          p      = inject(coarse, from);
          // a command trigger after it, counted after the injection trigger
          hit_trigger(4 + k, 100 + k, p + 12, 3);
          from = p + latency + 30;
        end
        // INJ_WIDTH = 0: no pulse, still a trigger
        from = settings(5, 0, 0, 1'b1, from);
        void'(inject(5, from));
      end
      default: begin
        void'(spaced_read(`LROC_REG_CNT_LOST, from));
        void'(spaced_read(`LROC_REG_CNT_TAGERR, from + 20));
        expect_true(env.model.inj_started == 20 && env.model.inj_ignored == 1,
                    $sformatf("%0d sequences started, %0d ignored", env.model.inj_started,
                              env.model.inj_ignored));
        expect_true(env.model.inj_triggers == 7,
                    $sformatf("%0d automatic triggers", env.model.inj_triggers));
      end
    endcase
  endfunction
endclass

// Injection enable on the whole matrix by broadcast, then off again
class lroc_test_inj_matrix extends lroc_injection_test;
  function new();
    super.new("svc_inj_matrix");
    budget  = 10000;
    latency = 40;
    stages  = 4;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = env.setup(latency);
        env.sb.check_targets = 1'b0;
        void'(env.write(`LROC_REG_LANES, 3, from));
        void'(env.write(`LROC_REG_PIX_DATA, 7'h02 | (21 << 2), from));
        from = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_MATRIX, from) + 1;
        env.trim_probe(0, 0);
        env.trim_probe(8 * n_col() - 1, 191);
      end
      1: begin
        // every pixel injected, one event of every region
        from = settings(4, 7, 15, 1'b1, from);
        void'(inject(4, from));
      end
      2: begin
        // enable off everywhere: no strobe, an empty injection event
        void'(env.write(`LROC_REG_PIX_DATA, 7'h00, from));
        from = env.write(`LROC_REG_PIX_CMD, `LROC_CFG_WR_MATRIX, from) + 1;
        void'(inject(4, from));
      end
      default: begin
        lroc_report::info($sformatf("%0d events, %0d hits", env.sb.events_checked,
                                    env.sb.hits_checked));
        expect_true(env.sb.hits_checked >= n_col() * `LROC_REGIONS,
                    "injected hits of the whole matrix not read out");
        from = env.write(`LROC_REG_LANES, 0, from);
        void'(spaced_read(`LROC_REG_LANES, from + 5));
      end
    endcase
  endfunction
endclass

// Injection trigger and command trigger in one release crossing, and in
// neighbouring ones
class lroc_test_inj_collision extends lroc_injection_test;
  function new();
    super.new("svc_inj_collision");
    budget  = 8000;
    latency = 30;
    stages  = 4;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = env.setup(latency);
        from = enable_pixels(2, from);
      end
      1: begin
        int offsets[3] = '{0, -1, 1};
        from = settings(10, 4, 6, 1'b1, from);
        foreach (offsets[k]) begin
          int p;
          int t;
          p = env.command(`LROC_CODE_INJECT, 0, from) + 1 + 10;
          t = p + latency;
          if (offsets[k] != 0) env.ctrl.expect_injection(t);
          // the command trigger selects a hit of its own
          env.hit((20 + k) % (8 * n_col()), 30 + k, t + offsets[k] - latency, 4);
          env.trigger(t + offsets[k]);
          env.note(t + 40);
          from = t + 60;
        end
        hit_trigger(2, 2, from + 10, 2);
      end
      2: begin
        // three-crossing windows: a command trigger one crossing after the
        // injection trigger ends its window, and an injection trigger two
        // crossings after a command trigger ends that one's
        int offsets[2] = '{1, -2};
        from = env.write(`LROC_REG_WINDOW, 2, from) + 2;
        foreach (offsets[k]) begin
          int p;
          int t;
          p = env.command(`LROC_CODE_INJECT, 0, from) + 1 + 10;
          t = p + latency;
          env.ctrl.expect_injection(t);
          for (int j = -2; j < 3; j++) env.hit((10 + 2 * k + (j & 1)) % (8 * n_col()), 60 + 4 * j + k, p + j, 2);
          env.trigger(t + offsets[k]);
          env.note(t + 40);
          from = t + 60;
        end
      end
      default: begin
        from = spaced_read(`LROC_REG_CNT_LOST, from);
        from = spaced_read(`LROC_REG_NEXT_TAG, from);
        from = spaced_read(`LROC_REG_EVCNT_LO, from);
        expect_true(env.model.inj_lost == 1 && env.model.inj_triggers == 4,
                    $sformatf("%0d injection triggers lost, %0d released", env.model.inj_lost,
                              env.model.inj_triggers));
      end
    endcase
  endfunction
endclass

// Tag 10 and event count 1000 expected on both sides when the automatic
// trigger comes. The controller counts it, or sends tag 10 again.
class lroc_test_inj_count extends lroc_injection_test;
  bit counted;
  int expect_tag   = 10;
  int expect_count = 1000;

  function new(string name, bit counted);
    super.new(name);
    this.counted = counted;
    budget  = 12000;
    latency = 20;
    stages  = 5;
  endfunction

  // Triggers in frames of four, one frame every 16 crossings.
  function int trigger_run(int count, int from);
    int f;
    f = env.ctrl.slot_first(env.ctrl.first_slot_from(from + latency));
    while (count > 0) begin
      for (int k = 0; k < 4 && count > 0; k++) begin
        env.trigger(f + k);
        count--;
      end
      f = env.ctrl.slot_first(env.ctrl.first_slot_from(f + 16));
    end
    return f;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = env.setup(latency);
        from = enable_pixels(1, from);
        // tag minus count must reach 10 - 1000 modulo 64, that is 34
        void'(trigger_run(34, from));
      end
      1: begin
        from = env.command(`LROC_CODE_ECR, 0, from) + 1;
        void'(trigger_run(expect_count, from));
      end
      2: begin
        expect_true(env.ctrl.tag == expect_tag && env.ctrl.evcnt == expect_count,
                    $sformatf("controller at tag %0d count %0d before the injection", env.ctrl.tag,
                              env.ctrl.evcnt));
        from = spaced_read(`LROC_REG_NEXT_TAG, from);
        from = spaced_read(`LROC_REG_EVCNT_LO, from);
        from = settings(2, 5, 8, 1'b1, from);
        void'(inject(2, from, counted));
      end
      3: begin
        // the next command trigger: tag 11 and count 1001 when counted, tag
        // 10 with a tag error and count 1000 when not
        if (counted) begin
          expect_true(env.ctrl.tag == expect_tag + 1, "controller did not count the injection");
          hit_trigger(9, 9, from + 5, 3);
        end else begin
          env.hit(9, 9, from + 5, 3);
          env.trigger(from + 5 + latency, expect_tag);
        end
      end
      default: begin
        from = spaced_read(`LROC_REG_NEXT_TAG, from);
        from = spaced_read(`LROC_REG_EVCNT_LO, from);
        from = spaced_read(`LROC_REG_CNT_TAGERR, from);
        check_last_events();
      end
    endcase
  endfunction

  function void check_last_events();
    lroc_trigger last;
    lroc_trigger inj;
    int          size;
    size = env.model.emit_queue.size();
    expect_true(size >= 2, "events missing");
    if (size < 2) return;
    inj  = env.model.emit_queue[size-2];
    last = env.model.emit_queue[size-1];
    expect_true(inj.injection && inj.tag == expect_tag && inj.evcnt == expect_count,
                $sformatf("injection event tag %0d count %0d", inj.tag, inj.evcnt));
    if (counted)
      expect_true(last.tag == expect_tag + 1 && last.evcnt == expect_count + 1 &&
                  !last.hflags[`LROC_HFLAG_TAG_ERR],
                  $sformatf("next event tag %0d count %0d flags %b", last.tag, last.evcnt,
                            last.hflags));
    else
      expect_true(last.tag == expect_tag && last.evcnt == expect_count &&
                  last.hflags[`LROC_HFLAG_TAG_ERR],
                  $sformatf("next event tag %0d count %0d flags %b", last.tag, last.evcnt,
                            last.hflags));
  endfunction
endclass

// Injection sequences during random traffic and command triggers
class lroc_test_inj_traffic extends lroc_injection_test;
  int sequences = 8;

  function new();
    super.new("svc_inj_traffic");
    budget  = 15000;
    latency = 60;
    stages  = 3;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = env.setup(latency);
        from = enable_pixels(6, from);
      end
      1: begin
        int injections[$];
        int t;
        int last_hit;
        void'($value$plusargs("SEQUENCES=%d", sequences));
        from = settings(7, 3, 12, 1'b1, from);
        for (int k = 0; k < sequences; k++) begin
          int p;
          p = inject(7, from + 150 * k);
          injections.push_back(p + latency);
        end
        last_hit = from + 150 * sequences;
        env.sensor.background(from, last_hit, 3.0e-4, 2.0e-6);
        env.note(last_hit + 20);
        t = from + latency + 10;
        forever begin
          bit clear;
          t += rng.exp_gap(30.0);
          if (t > last_hit + latency) break;
          clear = 1'b1;
          foreach (injections[k]) if (t >= injections[k] - 4 && t <= injections[k] + 4) clear = 1'b0;
          if (clear) free_trigger(t);
        end
      end
      default: begin
        from = spaced_read(`LROC_REG_CNT_LOST, from);
        from = spaced_read(`LROC_REG_CNT_TAGERR, from);
        lroc_report::info($sformatf("%0d injection triggers, %0d events, %0d hits",
                                    env.model.inj_triggers, env.sb.events_checked,
                                    env.sb.hits_checked));
        expect_true(env.model.inj_triggers == sequences, "automatic triggers missing");
      end
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Counters and monitoring blocks after random traffic with errors
// -----------------------------------------------------------------------------
class lroc_test_monitoring extends lroc_services_test;
  int interval = 20;

  function new();
    super.new("svc_monitoring");
    budget  = 15000;
    latency = 80;
    stages  = 5;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        int h;
        int t;
        int last_hit;
        h = env.setup(latency);
        void'(env.write(`LROC_REG_MON_INTERVAL, interval, h));
        void'(env.write(`LROC_REG_HIT_CAP, 6, h));
        env.sb.check_targets = 1'b0;
        h += 30;

        // random traffic at three times design occupancy
        last_hit = h + 2500;
        env.sensor.background(h, last_hit, 3.0e-4, 5.0e-6);
        env.note(last_hit + 20);
        // bad frames, a bunch error and a read request refused in automatic mode
        void'(env.ctrl.raw_frame(16'h8001, h + 400));
        void'(env.ctrl.raw_frame(lroc_frame::trigger(4'b1000, 3) ^ 16'h0004, h + 700));
        env.note(h + 720);
        void'(env.command(`LROC_CODE_BCR, 0, h + 1200));
        void'(env.request(17, h + 1800));

        t = h + latency;
        forever begin
          t += rng.exp_gap(40.0);
          if (t > last_hit + latency) break;
          free_trigger(t);
        end

        // region losses: eight hits in one region in eight crossings, in
        // both the first and the last core column
        for (int k = 0; k < 8; k++) begin
          env.hit(2 + k % 2, 40 + (k / 2) % 2, h + 300 + k, 1);
          env.hit(8 * n_col() - 1 - k % 2, 120 + (k / 2) % 2, h + 900 + 2 * k, 1);
        end
        // a truncated event
        for (int k = 0; k < 9; k++) env.hit(8 * (k % n_col()) + 4, 20 * k + 1, h + 1500, 2);
        free_trigger(h + 1500 + latency);
      end
      1: begin
        // a tag error with the lane quiet, then a trigger that repeats the
        // tag of one still in the table and is lost
        int t;
        hit_trigger(30 % (8 * n_col()), 33, from + 5, 2);
        env.trigger(from + 200, 5);
        t = env.ctrl.slot_first(env.ctrl.first_slot_from(from + 300));
        region_event(t - latency, 40, 3);
        env.trigger(t, 40);
        env.trigger(t + 4, 40);
        hit_trigger(12, 70, t + 30 - latency, 3);
      end
      2: begin
        // request mode: one event requested, the next one times out
        int d;
        int tag;
        int t;
        tag = env.ctrl.tag;
        d   = env.write(`LROC_REG_MODE, 1, from);
        d   = env.write(`LROC_REG_TIMEOUT, 50, d);
        t   = env.ctrl.slot_first(env.ctrl.first_slot_from(d + 10));
        env.hit(6, 6, t - latency, 2);
        env.trigger(t);
        env.hit(7, 8, t + 8 - latency, 2);
        env.trigger(t + 8);
        void'(env.request(tag, t + 20));
        d = env.write(`LROC_REG_MODE, 0, t + 200);
        void'(env.write(`LROC_REG_TIMEOUT, 4000, d));
      end
      3: begin
        // every counter read, cleared, and read again
        for (int a = `LROC_REG_CNT_FRAMES; a <= `LROC_REG_CNT_TRUNC; a++) from = spaced_read(a, from);
        for (int c = 0; c < n_col(); c++) from = spaced_read(`LROC_REG_CNT_LOSS0 + c, from);
        from = env.write(`LROC_REG_CNT_CLEAR, 1, from);
        lroc_report::info($sformatf("CNT_CLEAR written in crossing %0d", from));
        from++;
        for (int a = `LROC_REG_CNT_FRAMES; a <= `LROC_REG_CNT_TRUNC; a++) from = spaced_read(a, from);
        for (int c = 0; c < n_col(); c++) from = spaced_read(`LROC_REG_CNT_LOSS0 + c, from);
        env.note(from + 5 * interval);
      end
      default: begin
        check_intervals();
      end
    endcase
  endfunction

  function void check_intervals();
    int gaps;
    expect_true(env.sb.mon_blocks >= 100, $sformatf("only %0d monitoring blocks", env.sb.mon_blocks));
    gaps = 0;
    for (int k = 1; k < env.sb.mon_crossings.size(); k++) begin
      int gap;
      bit reads;
      gap = env.sb.mon_crossings[k] - env.sb.mon_crossings[k-1];

      // register blocks go first, so a gap with one in it may be longer
      reads = 1'b0;
      foreach (env.sb.reg_crossings[j])
        if (env.sb.reg_crossings[j] > env.sb.mon_crossings[k-1] &&
            env.sb.reg_crossings[j] < env.sb.mon_crossings[k])
          reads = 1'b1;
      if (reads) continue;
      if (gap < interval - 17 || gap > interval + 17) gaps++;
      if (gap > interval + 17)
        lroc_report::info($sformatf("monitoring gap of %0d crossings before crossing %0d", gap,
                                    env.sb.mon_crossings[k]));
    end
    lroc_report::info($sformatf("%0d monitoring blocks, %0d gaps off the interval, oldest sample %0d crossings",
                                env.sb.mon_blocks, gaps, env.sb.mon_age_max));
    begin
      int address;
      address = `LROC_REG_CNT_FRAMES;
      repeat (12 + n_col()) begin
        lroc_report::info($sformatf("counter %h: %0d counted by the model", address,
                                    env.model.cnt[address].total()));
        address = env.model.monitor_next(address);
      end
    end
    expect_true(gaps <= 4, "monitoring blocks off their interval");
  endfunction
endclass

// -----------------------------------------------------------------------------
// FORWARD with the merging input at zero
// -----------------------------------------------------------------------------
// Zero words never lock, so nothing is forwarded and STATUS bit 6 stays 0. On
// a tagged chip each write that sets FORWARD begins a gap, whose break block
// carries this chip's ID and the enable cause. An untagged chip sends none.
class lroc_test_forward_idle extends lroc_services_test;
  int enables[$];
  bit forward = 1'b0;

  function new();
    super.new("svc_forward_idle");
    budget  = 12000;
    latency = 40;
    stages  = 4;
  endfunction

  function int merge_reads(int from);
    int list[$];
    list = '{`LROC_REG_MERGE, `LROC_REG_CHIP_ID, `LROC_REG_STATUS, `LROC_REG_CNT_MRG_HDR,
             `LROC_REG_CNT_MRG_TYPE, `LROC_REG_CNT_MRG_OWN, `LROC_REG_CNT_MRG_LOCK,
             `LROC_REG_CNT_MRG_FULL};
    foreach (list[k]) from = spaced_read(list[k], from);
    return from;
  endfunction

  function int events(int from, int count);
    for (int k = 0; k < count; k++) region_event(from + 30 * k, 1 + k % 5, 3);
    for (int k = 0; k < count; k++) free_trigger(from + 30 * k + latency);
    return from + 30 * count + latency + 20;
  endfunction

  function int set_forward(bit value, int from);
    int d;
    d = env.write(`LROC_REG_MERGE, value, from);
    if (value && !forward) enables.push_back(d);
    forward = value;
    return d - LROC_CMD_EFFECT + 1;
  endfunction

  virtual function void run_stage(int index, int from);
    env.merge.accept_foreign = env.tagged_format;
    case (index)
      0: begin
        from = env.setup(latency, 1, from);
        from = merge_reads(from);
        void'(events(from, 6));
      end
      1: begin
        from = set_forward(1'b1, from);
        from = merge_reads(from + 20);
        void'(events(from, 8));
      end
      2: begin
        // cleared counters, FORWARD off and on again
        from = env.write(`LROC_REG_CNT_CLEAR, 1, from) - LROC_CMD_EFFECT + 1;
        from = merge_reads(from);
        from = set_forward(1'b0, from);
        from = spaced_read(`LROC_REG_MERGE, from);
        from = set_forward(1'b1, from + 40);
        from = set_forward(1'b1, from + 40);
        void'(events(from + 20, 4));
      end
      default: begin
        void'(merge_reads(from));
      end
    endcase
  endfunction

  virtual function void end_reads(int from);
    int want;
    want = env.tagged_format ? enables.size() : 0;
    lroc_report::info($sformatf("FORWARD set %0d times, %0d break blocks, %0d foreign blocks",
                                enables.size(), env.merge.break_blocks,
                                env.merge.foreign_blocks));
    expect_true(env.merge.foreign_blocks == env.merge.break_blocks,
                "a block other than a break block was forwarded");
    expect_true(env.merge.break_blocks == want,
                $sformatf("%0d break blocks, expected %0d", env.merge.break_blocks, want));
    foreach (env.neighbors.breaks[k]) begin
      lroc_break_rec b;
      int            d;
      b = env.neighbors.breaks[k];
      d = (k < enables.size()) ? enables[k] : -1;
      lroc_report::info(b.show());
      expect_true(b.chip == env.chip_id, $sformatf("break block carries chip ID %0d", b.chip));
      expect_true(b.causes[`LROC_CAUSE_ENABLE], "break block without the enable cause");
      expect_true((b.causes & ~(6'd1 << `LROC_CAUSE_ENABLE | 6'd1 << `LROC_CAUSE_HEADER)) == 0,
                  $sformatf("break block with causes %b", b.causes));
      expect_true(b.dropped <= 1, $sformatf("break block with %0d dropped blocks", b.dropped));
      expect_true(d >= 0 && b.crossing >= d && b.crossing <= d + 16,
                  $sformatf("break block at crossing %0d for the write of crossing %0d",
                            b.crossing, d));
    end
    expect_true(env.neighbors.events_decoded == 0, "forwarded events decoded");
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_services;
  static function lroc_test create(string name);
    case (name)
      "svc_lanes":         begin lroc_test_lanes t = new; return t; end
      "svc_lanes4":        begin lroc_test_lanes4 t = new; return t; end
      "svc_share":         begin lroc_test_service_share t = new; return t; end
      "svc_registers":     begin lroc_test_registers t = new; return t; end
      "svc_pixel_config":  begin lroc_test_pixel_config t = new; return t; end
      "svc_inj_pulse":     begin lroc_test_inj_pulse t = new; return t; end
      "svc_inj_collision": begin lroc_test_inj_collision t = new; return t; end
      "svc_inj_matrix":    begin lroc_test_inj_matrix t = new; return t; end
      "svc_inj_counted":   begin lroc_test_inj_count t = new(name, 1'b1); return t; end
      "svc_inj_uncounted": begin lroc_test_inj_count t = new(name, 1'b0); return t; end
      "svc_inj_traffic":   begin lroc_test_inj_traffic t = new; return t; end
      "svc_monitoring":    begin lroc_test_monitoring t = new; return t; end
      "svc_forward_idle":  begin lroc_test_forward_idle t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
