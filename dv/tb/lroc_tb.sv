// =============================================================================
// lroc_tb.sv : top-level testbench with clock and pin drivers
// =============================================================================
`timescale 1ns / 1ps
`include "lroc_defs.vh"

module lroc_tb;
  import lroc_tb_pkg::*;

  // The testbench itself carries no coverage counters.
  // verilator coverage_off

  parameter int N_COL = `LROC_NCOL_CHIP;
  localparam int PIXELS = N_COL * `LROC_PIX_PER_COL;

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  logic                                   clk_per;
  logic                                   clk_bx;
  logic                                   rst_per_n;
  logic                                   rst_bx_n;
  logic [                            3:0] cmd_i;
  logic [                            3:0] chip_id_i;
  logic                                   tagged_i;
  logic [                           31:0] merge_word;
  logic [                           31:0] neighbor_word;
  logic [                     PIXELS-1:0] disc_i;
  wire  [                     PIXELS-1:0] inj_o;
  wire  [      PIXELS*`LROC_TRIM_W-1:0] trim_o;
  wire  [`LROC_LANES*`LROC_LANE_W-1:0] lane_o;
  wire                                    busy_o;

  // The synthesized netlist is built for one column count and has no
  // parameter, so LROC_TB_NETLIST leaves the override out.
`ifdef LROC_TB_NETLIST
  lroc_top dut (
`else
  lroc_top #(
      .N_COL(N_COL)
  ) dut (
`endif
      .clk_per  (clk_per),
      .clk_bx   (clk_bx),
      .rst_per_n(rst_per_n),
      .rst_bx_n (rst_bx_n),
      .cmd_i    (cmd_i),
      .chip_id_i(chip_id_i),
      .tagged_i (tagged_i),
      .merge_i  (merge_word),
      .disc_i   (disc_i),
      .inj_o    (inj_o),
      .trim_o   (trim_o),
      .lane_o   (lane_o),
      .busy_o   (busy_o)
  );

  // ---------------------------------------------------------------------------
  // Deserializer of the merging input
  // ---------------------------------------------------------------------------
  lroc_tb_deser u_deser (
      .clk_bx(clk_bx),
      .word_i(neighbor_word),
      .word_o(merge_word)
  );

  // offset, delay and slips asked for by the test
  task automatic deser_settings();
    u_deser.bit_offset = lroc_deser_ctl::bit_offset;
    u_deser.delay      = lroc_deser_ctl::delay;
    while (lroc_deser_ctl::slips.size() > 0) begin
      int slip;
      slip = lroc_deser_ctl::slips.pop_front();
      if (slip == lroc_deser_ctl::DROP) u_deser.drop_word();
      else if (slip == lroc_deser_ctl::REPEAT) u_deser.repeat_word();
      else u_deser.slip_bits(slip);
    end
  endtask

  // ---------------------------------------------------------------------------
  // PLL model
  // ---------------------------------------------------------------------------
  // Both clocks change in one process and one time step, so no derived-clock
  // delta race can separate their rising edges.
  int phase;

  initial begin
    clk_per = 1'b0;
    clk_bx  = 1'b0;
    phase   = 0;
    forever begin
      #1.25;
      clk_per = 1'b1;
      if (phase == 0) clk_bx = 1'b1;
      else if (phase == 5) clk_bx = 1'b0;
      phase = (phase == `LROC_PHASES - 1) ? 0 : phase + 1;
      #1.25;
      clk_per = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequencer
  // ---------------------------------------------------------------------------
  lroc_env         env;
  lroc_test        test;
  lroc_disc_change changes[$];
  int              crossing;
  real             wall_start;
  string           test_name;
  bit              xcheck        = 1'b0;
  int              xcheck_cycles = 0;
  int              xcheck_bad    = 0;
  int              xcheck_early  = 0;

  // Elapsed wall time from the system uptime, where the host provides it.
  function automatic real wall_seconds();
    real value;
    int  fd;
    value = -1.0;
    fd    = $fopen("/proc/uptime", "r");
    if (fd != 0) begin
      void'($fscanf(fd, "%f", value));
      $fclose(fd);
    end
    return value;
  endfunction

  task automatic finish_test();
    real wall;
    if (!test.no_dut) begin
      env.sb.final_check();
      env.neighbors.final_check();
    end
    wall = (wall_start < 0.0) ? 0.0 : wall_seconds() - wall_start;
    if (env != null) begin
      $display("FIGURE first_block_max=%0d trailer_max=%0d", env.sb.first_block_max,
               env.sb.trailer_max);
      $display("FIGURES first_block_idle_max=%0d events=%0d hits=%0d register_reads=%0d",
               env.sb.first_idle_max, env.sb.events_checked, env.sb.hits_checked,
               env.sb.reads_checked);
      if (env.tagged_format || env.merge.foreign_blocks > 0)
        $display("FIGURES tagged=%0d start_blocks=%0d foreign_blocks=%0d break_blocks=%0d forwarded_events=%0d",
                 env.tagged_format, env.merge.start_blocks, env.merge.foreign_blocks,
                 env.merge.break_blocks, env.neighbors.events_decoded);
    end
    if (xcheck)
      $display("FIGURES xcheck_from=%0d xcheck_cycles=%0d xcheck_unknown=%0d xcheck_early=%0d",
               env.first_e, xcheck_cycles, xcheck_bad, xcheck_early);
    $display("RUN test=%s n_col=%0d crossings=%0d wall_s=%0.2f crossings_per_s=%0.1f", test_name,
             N_COL, crossing + 1, wall, (wall > 0.0) ? real'(crossing + 1) / wall : 0.0);
    if (lroc_report::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", lroc_report::errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // The discriminators start low in a block of their own, because a pin that
  // the sequencer below writes is seen as written after its delays.
  // verilator lint_off WIDTHCONCAT
  initial disc_i = '0;
  // verilator lint_on WIDTHCONCAT

  initial begin
    int unsigned seed;
    seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("VERBOSE=%d", lroc_report::verbosity));
    void'($value$plusargs("STOP_ERRORS=%d", lroc_report::stop_at));
    rst_per_n  = 1'b0;
    rst_bx_n   = 1'b0;
    cmd_i      = 4'h0;
    neighbor_word = 32'h0;
    crossing   = -1;
    test      = lroc_tests::create(test_name);
    if (test == null) begin
      $display("TEST FAILED (unknown test %s)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end
    env       = new(N_COL, seed);
    test.env  = env;
    chip_id_i = 4'(env.chip_id_pins);
    tagged_i  = env.tagged_pins;
    void'($value$plusargs("OFFSET=%d", env.ctrl.bit_offset));
    $display("test %s, seed %0d, %0d core columns, frame bit offset %0d", test_name, seed, N_COL,
             env.ctrl.bit_offset);
    wall_start = wall_seconds();
    test.build();
    if (test.no_dut) finish_test();

    forever begin
      @(posedge clk_bx);
      crossing++;
      env.begin_crossing(crossing);
      test.on_crossing(crossing);
      cmd_i      <= env.cmd_bits;
      rst_per_n  <= env.rst_per_n;
      rst_bx_n   <= env.rst_bx_n;
      chip_id_i  <= 4'(env.chip_id_pins);
      tagged_i   <= env.tagged_pins;

      // The neighbor's lane word that the environment holds for this
      // crossing, zero unless a test sets env.merge_word, reaches merge_i
      // through the deserializer model.
      neighbor_word <= env.merge_word;
      deser_settings();
      if (env.short_per) fork short_pulse(1'b1); join_none
      if (env.short_bx) fork short_pulse(1'b0); join_none

      // upsets in the middle of the crossing, away from every clock edge
      if (env.upsets_now.size() > 0) begin
        #13.125;
        apply_upsets();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Falling clk_per edges: front end, middle of the crossing, injection check
  // ---------------------------------------------------------------------------
  // The discriminators are written here and never after a delay. Verilator
  // evaluates every core column block again at each trigger of a process that
  // writes the block's inputs or waits on its outputs, and with a delayed
  // writer and a wait on inj_o that was 54 times per crossing instead of 21,
  // half of a full-matrix run. The design has no falling-edge logic, so the
  // outputs sampled here are those of the middle of the crossing, and the
  // regions see a discriminator change at the same rising clk_bx edge as
  // before.
  localparam int MID_PHASE = 6;  // falling edge 13.75 ns into the crossing

  // The cycle index is ten per crossing plus the phase, and a pulse covers the
  // pixels whose injection enable the model holds when it starts.
  logic [PIXELS-1:0] inj_expect;
  logic [PIXELS-1:0] inj_prev;
  logic [PIXELS-1:0] inj_last;
  int                inj_end         = 0;
  int                inj_bad_cycles  = 0;
  int                inj_pulses_seen = 0;

  // verilator lint_off WIDTHCONCAT
  initial begin
    inj_expect = '0;
    inj_prev   = '0;
    inj_last   = '0;
  end
  // verilator lint_on WIDTHCONCAT

  // The wide compare of the injection check runs only in a cycle in which
  // inj_o or the expected pulse has changed, to keep it off most cycles.
  bit inj_changed = 1'b1;

  // The full matrix is wider than the replication warning limit.
  // verilator lint_off WIDTHCONCAT
  always @(negedge clk_per) begin
    if (inj_o !== inj_last) begin
      inj_changed = 1'b1;
      inj_last    = inj_o;
      front_end_response();
    end
    if (env != null && crossing >= 0 && phase == MID_PHASE) mid_crossing();
    check_injection();
  end
  // verilator lint_on WIDTHCONCAT

  // Each rising inj_o bit raises its pixel's discriminator, with the pulse
  // that the sensor model gives it.
  task automatic front_end_response();
    if ($isunknown(inj_o)) return;
    for (int p = 0; p < PIXELS; p++) begin
      if (inj_o[p] && !inj_prev[p] && env != null) begin
        if (env.sensor.inject(p, crossing) != null) disc_i[p] = 1'b1;
      end
    end
    inj_prev = inj_o;
  endtask

  task automatic mid_crossing();
    changes.delete();
    env.mid_crossing(crossing, lane_o, busy_o, changes);
    foreach (changes[k]) disc_i[changes[k].pixel] = changes[k].value;
    foreach (env.trim_probes[k])
      env.check_trim(crossing, env.trim_probes[k],
                     int'(trim_o[`LROC_TRIM_W*env.trim_probes[k]+:`LROC_TRIM_W]));
    if (test.finished(crossing)) finish_test();
    if (crossing >= test.budget) begin
      lroc_report::error($sformatf("watchdog: test ran past its budget of %0d crossings",
                                   test.budget));
      finish_test();
    end

    // A planted fault's run ends once its verdict is known.
    if (lroc_report::stop_at > 0 && lroc_report::errors >= lroc_report::stop_at) finish_test();
  endtask

  // verilator lint_off WIDTHCONCAT
  task automatic check_injection();
    int cycle;
    bit expect_changed;
    if (env == null || crossing < 1 || env.per_low) return;
    cycle = `LROC_PHASES * crossing + (phase + `LROC_PHASES - 1) % `LROC_PHASES;
    expect_changed = (cycle == inj_end);
    while (env.model.inj_pulses.size() > 0 && env.model.inj_pulses[0].first_cycle <= cycle) begin
      lroc_inj_pulse pulse;
      pulse = env.model.inj_pulses.pop_front();
      if (pulse.first_cycle < cycle)
        lroc_report::error($sformatf("injection pulse of cycle %0d passed unchecked", pulse.first_cycle));
      if (pulse.cycles > 0) begin
        expect_changed = 1'b1;
        for (int p = 0; p < PIXELS; p++) inj_expect[p] = env.model.inj_enabled(p);
        inj_end = cycle + pulse.cycles;
        inj_pulses_seen++;
        lroc_report::debug($sformatf("injection pulse from crossing %0d phase %0d for %0d cycles",
                                     cycle / `LROC_PHASES, cycle % `LROC_PHASES, pulse.cycles));
      end
    end
    if ((inj_changed || expect_changed) &&
        (cycle < inj_end ? (inj_o !== inj_expect) : (inj_o !== '0))) begin
      inj_bad_cycles++;
      if (inj_bad_cycles <= 4)
        lroc_report::error($sformatf("inj_o %s in phase %0d: %0d pixels high, expected %0d",
                                     cycle < inj_end ? "differs from the pulse" : "high outside a pulse",
                                     cycle % `LROC_PHASES, $countones(inj_o),
                                     cycle < inj_end ? $countones(inj_expect) : 0));
    end
    inj_changed = 1'b0;
  endtask
  // verilator lint_on WIDTHCONCAT

  // ---------------------------------------------------------------------------
  // Unknown outputs after reset
  // ---------------------------------------------------------------------------
  // With +XCHECK every output bit is checked at each falling clk_per edge from
  // the first crossing after reset, for a run that starts from unknown values.
  // Cycles with unknown outputs before that crossing are counted as well.
  initial xcheck = $test$plusargs("XCHECK");

  always @(negedge clk_per) begin
    if (xcheck && env != null && crossing < env.first_e) begin
      if ($isunknown({busy_o, lane_o, trim_o, inj_o})) xcheck_early++;
    end else if (xcheck && env != null) begin
      xcheck_cycles++;
      if ($isunknown({busy_o, lane_o, trim_o, inj_o})) begin
        xcheck_bad++;
        if (xcheck_bad <= 4)
          lroc_report::error($sformatf(
              "unknown outputs in crossing %0d phase %0d: %0d %0d %0d %0d bits of %s", crossing,
              (phase + `LROC_PHASES - 1) % `LROC_PHASES, $countbits(busy_o, 1'bx, 1'bz),
              $countbits(lane_o, 1'bx, 1'bz), $countbits(trim_o, 1'bx, 1'bz),
              $countbits(inj_o, 1'bx, 1'bz), "busy_o, lane_o, trim_o, inj_o"));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-crossing reset pulses
  // ---------------------------------------------------------------------------
  // The pulse falls 1.5 clk_per cycles into the crossing and rises 1 ns later,
  // so no clock edge samples the pin low.
  task automatic short_pulse(bit periphery);
    #3.75;
    if (periphery) rst_per_n = 1'b0;
    else rst_bx_n = 1'b0;
    #1.0;
    if (periphery) rst_per_n = 1'b1;
    else rst_bx_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Upsets of stamp counters and voted register copies
  // ---------------------------------------------------------------------------
  // One 16-bit mask serves registers of every width, so width warnings are
  // waived for the upsets only.
  // verilator lint_off WIDTHEXPAND
  // verilator lint_off WIDTHTRUNC
  // Each upset is a force released half a clk_per cycle later, between clock
  // edges, so the flop keeps the upset value until its next edge.
  localparam string STAMP_PATH = "g_col[1].u_ccol.g_rrow[40].g_rcol[2]";

  // forced values, static because a force keeps reading its right-hand side
  logic [`LROC_STAMP_W-1:0] stamp_value;
  logic [             15:0] copy_value [3];
  logic [             15:0] tagged_value[3];

  // The core column is a separately built block in Verilator's hierarchical
  // build, which allows no reference into it, so the stamp upset runs in the
  // simulator and in flat Verilator builds (LROC_TB_FLAT) only. The copy
  // upsets are left out of that build as well.
`ifdef VERILATOR
`ifndef LROC_TB_FLAT
`define LROC_TB_NO_UPSET
`endif
`endif

  function automatic bit two_copies(logic [2:0] copies);
    return (copies == 3'b011) || (copies == 3'b101) || (copies == 3'b110);
  endfunction

`ifdef LROC_TB_NO_UPSET
  task automatic apply_upsets();
    lroc_report::error("upsets need the simulator or a flat Verilator build");
  endtask
`elsif LROC_TB_NETLIST
  task automatic apply_upsets();
    foreach (env.upsets_now[k]) begin
      automatic lroc_upset upset = env.upsets_now[k];
      fork apply_upset(upset); join_none
    end
  endtask

  task automatic apply_upset(lroc_upset upset);
    if (upset.stamp) upset_stamp(upset);
    else upset_copies(upset, 1'b1);
  endtask

  task automatic upset_stamp(lroc_upset upset);
    if (lroc_geom::region(upset.pixel) != lroc_geom::region_of(1, 40, 2))
      lroc_report::error($sformatf("testbench upsets only the stamp of region %s", STAMP_PATH));
    netlist_stamp_upset(upset.delta);
  endtask
`else
  // A force made by a waiting process puts the forced register, and all the
  // logic that it feeds, in Verilator's active region, where it is evaluated
  // again at every time step of the run. The forces are therefore made and
  // released by edge-triggered blocks that never wait, on strobes from the
  // sequencer.
  lroc_upset upsets_live[$];
  bit        upset_on  = 1'b0;
  bit        upset_off = 1'b0;

  task automatic apply_upsets();
    bit double;
    upsets_live = env.upsets_now;
    double      = 1'b0;
    foreach (upsets_live[k])
      if (!upsets_live[k].stamp && two_copies(upsets_live[k].copies)) double = 1'b1;
    upset_off = 1'b0;
    upset_on  = 1'b1;
    #1.25;
    upset_on  = 1'b0;
    upset_off = 1'b1;
    if (double) begin
      @(posedge clk_per);
      @(posedge clk_per);
      $asserton(0, dut.u_cfg);
    end
  endtask

  always @(posedge upset_on)
    foreach (upsets_live[k]) begin
      if (upsets_live[k].stamp) upset_stamp(upsets_live[k], 1'b1);
      else upset_copies(upsets_live[k], 1'b1);
    end

  always @(posedge upset_off)
    foreach (upsets_live[k]) begin
      if (upsets_live[k].stamp) upset_stamp(upsets_live[k], 1'b0);
      else upset_copies(upsets_live[k], 1'b0);
    end

  task automatic upset_stamp(lroc_upset upset, bit on);
    if (!on) begin
      release dut.g_col[1].u_ccol.g_rrow[40].g_rcol[2].u_region.u_rbuf.stamp_reg;
      return;
    end
    if (lroc_geom::region(upset.pixel) != lroc_geom::region_of(1, 40, 2))
      lroc_report::error($sformatf("testbench upsets only the stamp of region %s", STAMP_PATH));
    stamp_value = dut.g_col[1].u_ccol.g_rrow[40].g_rcol[2].u_region.u_rbuf.stamp_reg + upset.delta;
    force dut.g_col[1].u_ccol.g_rrow[40].g_rcol[2].u_region.u_rbuf.stamp_reg = stamp_value;
  endtask
`endif

`ifndef LROC_TB_NO_UPSET

`ifdef LROC_TB_NETLIST
`ifdef LROC_TB_NETLIST_UPSETS
`include "lroc_tb_netlist_upsets.svh"
`else
  task automatic netlist_flip(string unit, int copy, int index);
    lroc_report::error("copy upsets on the netlist need the generated upset task");
  endtask

  task automatic netlist_stamp_upset(int delta);
    lroc_report::error("stamp upsets on the netlist need the generated upset task");
  endtask
`endif

  // every selected bit of every selected copy, started without waiting
  task automatic netlist_flip_copies(string unit, logic [2:0] copies, logic [15:0] mask);
    for (int copy = 0; copy < 3; copy++) begin
      for (int index = 0; index < 16; index++) begin
        if (copies[copy] && mask[index]) begin
          automatic int flip_copy = copy;
          automatic int flip_index = index;
          fork
            netlist_flip(unit, flip_copy, flip_index);
          join_none
        end
      end
    end
  endtask

`define LROC_TB_FLIP_COPIES(UNIT) netlist_flip_copies(`"UNIT`", copies, mask);
`define LROC_TB_FLIP_TAGGED netlist_flip_copies("u_tagged", copies, 16'h0001);
`else
`define LROC_TB_FLIP(UNIT, COPY, INDEX, VALUE, MASK) \
  if (copies[INDEX] && on) begin \
    VALUE[INDEX] = dut.u_cfg.UNIT.COPY ^ MASK; \
    force dut.u_cfg.UNIT.COPY = VALUE[INDEX]; \
  end else if (copies[INDEX]) begin \
    release dut.u_cfg.UNIT.COPY; \
  end

`define LROC_TB_FLIP_COPIES(UNIT) \
  begin \
    if (double && on) $assertoff(0, dut.u_cfg.UNIT); \
    `LROC_TB_FLIP(UNIT, copy_a_reg, 0, copy_value, mask) \
    `LROC_TB_FLIP(UNIT, copy_b_reg, 1, copy_value, mask) \
    `LROC_TB_FLIP(UNIT, copy_c_reg, 2, copy_value, mask) \
  end

  // The tagged bit is voted beside the chip ID and forced from values of its
  // own, since a force keeps reading its right-hand side.
`define LROC_TB_FLIP_TAGGED \
  begin \
    if (double && on) $assertoff(0, dut.u_cfg.u_tagged); \
    `LROC_TB_FLIP(u_tagged, copy_a_reg, 0, tagged_value, 16'h0001) \
    `LROC_TB_FLIP(u_tagged, copy_b_reg, 1, tagged_value, 16'h0001) \
    `LROC_TB_FLIP(u_tagged, copy_c_reg, 2, tagged_value, 16'h0001) \
  end
`endif

  // The configuration unit stores INJ_DELAY and LUMI_CTRL without their
  // unused bits, so a register mask is packed to the bits of the copies.
  function automatic logic [15:0] copy_mask(int address, logic [15:0] mask);
    case (address)
      `LROC_REG_INJ_DELAY: return {mask[15:12], mask[8:0]};
      `LROC_REG_LUMI_CTRL: return {mask[`LROC_LUMI_K], mask[`LROC_LUMI_EN]};
      `LROC_REG_CHIP_ID:   return mask[3:0];
      default:             return mask;
    endcase
  endfunction

  task automatic upset_copies(lroc_upset upset, bit on);
    logic [15:0] mask;
    logic [ 2:0] copies;
    bit          double;
    mask   = copy_mask(upset.address, upset.mask);
    copies = upset.copies;
    double = two_copies(copies);
    case (upset.address)
      `LROC_REG_LATENCY:      `LROC_TB_FLIP_COPIES(u_latency)
      `LROC_REG_WINDOW:       `LROC_TB_FLIP_COPIES(u_window)
      `LROC_REG_MODE:         `LROC_TB_FLIP_COPIES(u_mode)
      `LROC_REG_TIMEOUT:      `LROC_TB_FLIP_COPIES(u_timeout)
      `LROC_REG_HIT_CAP:      `LROC_TB_FLIP_COPIES(u_hit_cap)
      `LROC_REG_PACK_HOLD:    `LROC_TB_FLIP_COPIES(u_pack_hold)
      `LROC_REG_LANES:        `LROC_TB_FLIP_COPIES(u_lanes)
      `LROC_REG_COLMASK_LO:   `LROC_TB_FLIP_COPIES(u_colmask_lo)
      `LROC_REG_COLMASK_HI:   `LROC_TB_FLIP_COPIES(u_colmask_hi)
      `LROC_REG_ORBIT:        `LROC_TB_FLIP_COPIES(u_orbit)
      `LROC_REG_INJ_CTRL:     `LROC_TB_FLIP_COPIES(u_inj_ctrl)
      `LROC_REG_INJ_DELAY:    `LROC_TB_FLIP_COPIES(u_inj_delay)
      `LROC_REG_INJ_WIDTH:    `LROC_TB_FLIP_COPIES(u_inj_width)
      `LROC_REG_MON_INTERVAL: `LROC_TB_FLIP_COPIES(u_mon_interval)
      `LROC_REG_DSY_INTERVAL: `LROC_TB_FLIP_COPIES(u_dsy_interval)
      `LROC_REG_PIX_ADDR:     `LROC_TB_FLIP_COPIES(u_pix_addr)
      `LROC_REG_PIX_DATA:     `LROC_TB_FLIP_COPIES(u_pix_data)
      `LROC_REG_PIX_CMD:      `LROC_TB_FLIP_COPIES(u_pix_cmd)
      `LROC_REG_LUMI_CTRL:    `LROC_TB_FLIP_COPIES(u_lumi_ctrl)
      `LROC_REG_MERGE:        `LROC_TB_FLIP_COPIES(u_merge)
      `LROC_REG_CHIP_ID: begin
        if (mask != 0) `LROC_TB_FLIP_COPIES(u_chip_id)
        if (upset.mask[`LROC_CHIP_TAGGED]) `LROC_TB_FLIP_TAGGED
      end
      default: lroc_report::error($sformatf("no voted register at %h", upset.address));
    endcase
`ifdef LROC_TB_NETLIST
    // The chip ID and the tagged bit are voted apart but counted as one
    // correction when both are upset at one edge, so every flip of an upset
    // is started before any is waited for.
    wait fork;
`endif
  endtask

`undef LROC_TB_FLIP_COPIES
`undef LROC_TB_FLIP_TAGGED
`undef LROC_TB_FLIP
`endif
`undef LROC_TB_NO_UPSET
  // verilator lint_on WIDTHEXPAND
  // verilator lint_on WIDTHTRUNC
  // verilator coverage_on

endmodule
