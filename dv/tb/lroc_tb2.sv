// =============================================================================
// lroc_tb2.sv : two chips sharing one command line
// =============================================================================
`timescale 1ns / 1ps
`include "lroc_defs.vh"

module lroc_tb2;
  import lroc_tb_pkg::*;
  import lroc_tb2_pkg::*;

  // The testbench itself carries no coverage counters.
  // verilator coverage_off

  localparam int N_COL  = 2;
  localparam int PIXELS = N_COL * `LROC_PIX_PER_COL;
  localparam int CHIPS  = 2;

  // ---------------------------------------------------------------------------
  // Pins, index 0 for chip A and 1 for chip B
  // ---------------------------------------------------------------------------
  logic                                   clk_per;
  logic                                   clk_bx;
  logic [                            3:0] cmd_i;
  logic                                   rst_per_n [CHIPS];
  logic                                   rst_bx_n  [CHIPS];
  logic [                            3:0] chip_id   [CHIPS];
  logic                                   tagged_pin[CHIPS];
  logic [                `LROC_LANE_W-1:0] merge_in  [CHIPS];
  wire  [                `LROC_LANE_W-1:0] deser_out;
  logic [                     PIXELS-1:0] disc      [CHIPS];
  wire  [                     PIXELS-1:0] inj       [CHIPS];
  wire  [      PIXELS*`LROC_TRIM_W-1:0] trim      [CHIPS];
  wire  [`LROC_LANES*`LROC_LANE_W-1:0] lanes     [CHIPS];
  wire                                    busy      [CHIPS];

  lroc_top #(
      .N_COL(N_COL)
  ) dut_a (
      .clk_per  (clk_per),
      .clk_bx   (clk_bx),
      .rst_per_n(rst_per_n[0]),
      .rst_bx_n (rst_bx_n[0]),
      .cmd_i    (cmd_i),
      .chip_id_i(chip_id[0]),
      .tagged_i (tagged_pin[0]),
      .merge_i  (merge_in[0]),
      .disc_i   (disc[0]),
      .inj_o    (inj[0]),
      .trim_o   (trim[0]),
      .lane_o   (lanes[0]),
      .busy_o   (busy[0])
  );

  lroc_top #(
      .N_COL(N_COL)
  ) dut_b (
      .clk_per  (clk_per),
      .clk_bx   (clk_bx),
      .rst_per_n(rst_per_n[1]),
      .rst_bx_n (rst_bx_n[1]),
      .cmd_i    (cmd_i),
      .chip_id_i(chip_id[1]),
      .tagged_i (tagged_pin[1]),
      .merge_i  (merge_in[1]),
      .disc_i   (disc[1]),
      .inj_o    (inj[1]),
      .trim_o   (trim[1]),
      .lane_o   (lanes[1]),
      .busy_o   (busy[1])
  );

  // ---------------------------------------------------------------------------
  // Merging input: lane 0 of chip B through the deserializer into chip A
  // ---------------------------------------------------------------------------
  // Tests without merging keep chip A's input at zero words, which never lock,
  // so its status and merge counters stay those of a chip with no neighbor.
  bit merging = 1'b0;

  lroc_tb_deser u_deser (
      .clk_bx(clk_bx),
      .word_i(lanes[1][`LROC_LANE_W-1:0]),
      .word_o(deser_out)
  );

  assign merge_in[0] = merging ? deser_out : '0;
  assign merge_in[1] = '0;

  // ---------------------------------------------------------------------------
  // PLL model
  // ---------------------------------------------------------------------------
  // Both clocks change in one process and one time step, as in the
  // single-chip testbench.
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
  lroc_env         env[CHIPS];
  lroc_two_test    test;
  lroc_disc_change changes[$];
  int              crossing;
  real             wall_start;
  string           test_name;
  int              errors_seen = 0;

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

  // Errors are counted in one place for both chips, so every new error is
  // followed by a line naming the chip whose work raised it.
  function automatic void blame(int chip);
    if (lroc_report::errors == errors_seen) return;
    if (errors_seen < lroc_report::max_print)
      $display("  (%0d error(s) above on chip %s)", lroc_report::errors - errors_seen,
               chip_name(chip));
    errors_seen = lroc_report::errors;
  endfunction

  task automatic finish_test();
    real wall;
    for (int chip = 0; chip < CHIPS; chip++) begin
      env[chip].sb.final_check();
      env[chip].neighbors.final_check();
      blame(chip);
    end
    test.final_check();
    blame(-1);
    wall = (wall_start < 0.0) ? 0.0 : wall_seconds() - wall_start;
    for (int chip = 0; chip < CHIPS; chip++)
      $display("FIGURES chip=%s id=%0d events=%0d hits=%0d register_reads=%0d reg_latency_max=%0d",
               chip_name(chip), env[chip].model.chip_id, env[chip].sb.events_checked,
               env[chip].sb.hits_checked, env[chip].sb.reads_checked,
               env[chip].sb.reg_latency_max);
    $display("RUN test=%s chips=%0d n_col=%0d crossings=%0d wall_s=%0.2f crossings_per_s=%0.1f",
             test_name, CHIPS, N_COL, crossing + 1, wall,
             (wall > 0.0) ? real'(crossing + 1) / wall : 0.0);
    if (lroc_report::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", lroc_report::errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // verilator lint_off WIDTHCONCAT
  initial begin
    disc[0] = '0;
    disc[1] = '0;
  end
  // verilator lint_on WIDTHCONCAT

  initial begin
    int unsigned seed;
    seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "two_config";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("VERBOSE=%d", lroc_report::verbosity));
    cmd_i    = 4'h0;
    crossing = -1;
    test     = lroc_two_tests::create(test_name);
    if (test == null) begin
      $display("TEST FAILED (unknown test %s)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end

    // chip A drives the line, chip B follows it
    env[0] = new(N_COL, seed, test.chip_a, int'(test.tagged_strap[0]));
    env[1] = new(N_COL, seed * 7919 + 13, test.chip_b, int'(test.tagged_strap[1]));
    env[1].leader = env[0];
    for (int chip = 0; chip < CHIPS; chip++) begin
      env[chip].shared_line = 1'b1;
      rst_per_n[chip]       = 1'b0;
      rst_bx_n[chip]        = 1'b0;
      chip_id[chip]         = 4'(env[chip].model.chip_id);
      tagged_pin[chip]      = env[chip].tagged_pins;
    end
    test.a = env[0];
    test.b = env[1];
    void'($value$plusargs("OFFSET=%d", env[0].ctrl.bit_offset));
    $display("test %s, seed %0d, chips %0d and %0d, %0d core columns each, frame bit offset %0d",
             test_name, seed, env[0].model.chip_id, env[1].model.chip_id, N_COL,
             env[0].ctrl.bit_offset);
    wall_start = wall_seconds();
    test.build();
    blame(-1);
    merging = test.merging;
    u_deser.bit_offset = test.link_offset;
    u_deser.delay      = test.link_delay;
    if (merging)
      $display("merging input of chip A from lane 0 of chip B, bit offset %0d, delay %0d",
               test.link_offset, test.link_delay);

    forever begin
      @(posedge clk_bx);
      crossing++;
      for (int chip = 0; chip < CHIPS; chip++) begin
        env[chip].begin_crossing(crossing);
        blame(chip);
      end
      test.on_crossing(crossing);
      blame(-1);
      case (test.slip_at(crossing))
        LROC_SLIP_DROP:   u_deser.drop_word();
        LROC_SLIP_REPEAT: u_deser.repeat_word();
        default:          ;
      endcase
      cmd_i <= env[0].cmd_bits;
      for (int chip = 0; chip < CHIPS; chip++) begin
        rst_per_n[chip] <= env[chip].rst_per_n;
        rst_bx_n[chip]  <= env[chip].rst_bx_n;
        chip_id[chip]   <= 4'(env[chip].chip_id_pins);
        tagged_pin[chip] <= env[chip].tagged_pins;
        if (env[chip].short_per) fork short_pulse(chip, 1'b1); join_none
        if (env[chip].short_bx) fork short_pulse(chip, 1'b0); join_none
        if (env[chip].upsets_now.size() > 0)
          lroc_report::error($sformatf("chip %s: the two-chip testbench upsets only the chip ID",
                                       chip_name(chip)));
      end
      while (test.id_upsets.size() > 0 && test.id_upsets[0].crossing <= crossing) begin
        automatic lroc_id_upset upset = test.id_upsets.pop_front();
        if (upset.crossing < crossing)
          lroc_report::error($sformatf("chip ID upset of crossing %0d planned too late",
                                       upset.crossing));
        else begin
          test.id_upset_taken(upset);
          fork apply_id_upset(upset); join_none
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Falling clk_per edges: front end, middle of the crossing, injection check
  // ---------------------------------------------------------------------------
  // As in the single-chip testbench, discriminators are written here only and
  // the outputs are sampled in the middle of the crossing.
  localparam int MID_PHASE = 6;

  logic [PIXELS-1:0] inj_expect      [CHIPS];
  logic [PIXELS-1:0] inj_prev        [CHIPS];
  logic [PIXELS-1:0] inj_last        [CHIPS];
  bit                inj_changed     [CHIPS];
  int                inj_end         [CHIPS];
  int                inj_bad_cycles  [CHIPS];
  int                inj_pulses_seen [CHIPS];

  // verilator lint_off WIDTHCONCAT
  initial begin
    for (int chip = 0; chip < CHIPS; chip++) begin
      inj_expect[chip]      = '0;
      inj_prev[chip]        = '0;
      inj_last[chip]        = '0;
      inj_changed[chip]     = 1'b1;
      inj_end[chip]         = 0;
      inj_bad_cycles[chip]  = 0;
      inj_pulses_seen[chip] = 0;
    end
  end

  always @(negedge clk_per) begin
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (inj[chip] !== inj_last[chip]) begin
        inj_changed[chip] = 1'b1;
        inj_last[chip]    = inj[chip];
        front_end_response(chip);
      end
    end
    if (env[0] != null && crossing >= 0 && phase == MID_PHASE) mid_crossing();
    for (int chip = 0; chip < CHIPS; chip++) begin
      check_injection(chip);
      blame(chip);
    end
  end
  // verilator lint_on WIDTHCONCAT

  // A pulse on inj_o is counted for the test when any pixel rises.
  task automatic front_end_response(int chip);
    if ($isunknown(inj[chip]) || env[chip] == null) return;
    if ((inj[chip] & ~inj_prev[chip]) != '0) test.pulses_seen[chip]++;
    for (int p = 0; p < PIXELS; p++)
      if (inj[chip][p] && !inj_prev[chip][p])
        if (env[chip].sensor.inject(p, crossing) != null) disc[chip][p] = 1'b1;
    inj_prev[chip] = inj[chip];
  endtask

  task automatic mid_crossing();
    for (int chip = 0; chip < CHIPS; chip++) begin
      changes.delete();
      env[chip].mid_crossing(crossing, lanes[chip], busy[chip], changes);
      foreach (changes[k]) disc[chip][changes[k].pixel] = changes[k].value;
      foreach (env[chip].trim_probes[k])
        env[chip].check_trim(crossing, env[chip].trim_probes[k],
                             int'(trim[chip][`LROC_TRIM_W*env[chip].trim_probes[k]+:`LROC_TRIM_W]));
      blame(chip);
    end
    test.on_lanes(crossing, lanes[0], lanes[1]);
    test.on_merge(crossing, merge_in[0]);
    blame(-1);
    if (test.finished(crossing)) finish_test();
    if (crossing >= test.budget) begin
      lroc_report::error($sformatf("watchdog: test ran past its budget of %0d crossings",
                                   test.budget));
      finish_test();
    end
  endtask

  // verilator lint_off WIDTHCONCAT
  task automatic check_injection(int chip);
    int      cycle;
    bit      expect_changed;
    lroc_env e;
    e = env[chip];
    if (e == null || crossing < 1 || e.per_low) return;
    cycle = `LROC_PHASES * crossing + (phase + `LROC_PHASES - 1) % `LROC_PHASES;
    expect_changed = (cycle == inj_end[chip]);
    while (e.model.inj_pulses.size() > 0 && e.model.inj_pulses[0].first_cycle <= cycle) begin
      lroc_inj_pulse pulse;
      pulse = e.model.inj_pulses.pop_front();
      if (pulse.first_cycle < cycle)
        lroc_report::error($sformatf("injection pulse of cycle %0d passed unchecked",
                                     pulse.first_cycle));
      if (pulse.cycles > 0) begin
        expect_changed = 1'b1;
        for (int p = 0; p < PIXELS; p++) inj_expect[chip][p] = e.model.inj_enabled(p);
        inj_end[chip] = cycle + pulse.cycles;
        inj_pulses_seen[chip]++;
      end
    end
    if ((inj_changed[chip] || expect_changed) &&
        (cycle < inj_end[chip] ? (inj[chip] !== inj_expect[chip]) : (inj[chip] !== '0))) begin
      inj_bad_cycles[chip]++;
      if (inj_bad_cycles[chip] <= 4)
        lroc_report::error($sformatf("inj_o %s in phase %0d: %0d pixels high, expected %0d",
                                     cycle < inj_end[chip] ? "differs from the pulse" :
                                                             "high outside a pulse",
                                     cycle % `LROC_PHASES, $countones(inj[chip]),
                                     cycle < inj_end[chip] ? $countones(inj_expect[chip]) : 0));
    end
    inj_changed[chip] = 1'b0;
  endtask
  // verilator lint_on WIDTHCONCAT

  // ---------------------------------------------------------------------------
  // Sub-crossing reset pulses
  // ---------------------------------------------------------------------------
  task automatic short_pulse(int chip, bit periphery);
    #3.75;
    if (periphery) rst_per_n[chip] = 1'b0;
    else rst_bx_n[chip] = 1'b0;
    #1.0;
    if (periphery) rst_per_n[chip] = 1'b1;
    else rst_bx_n[chip] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Upsets of one copy of a chip ID register
  // ---------------------------------------------------------------------------
  // The force starts half a clk_per cycle after the rising edge of the upset's
  // phase and is released before the next rising edge, so the copy holds the
  // flipped value for exactly that cycle.
  logic [3:0] id_value;

`define LROC_TB2_FLIP(CHIP, COPY) \
  begin \
    id_value = CHIP.u_cfg.u_chip_id.COPY ^ 4'(upset.mask); \
    force CHIP.u_cfg.u_chip_id.COPY = id_value; \
    #1.25; \
    release CHIP.u_cfg.u_chip_id.COPY; \
  end

  task automatic apply_id_upset(lroc_id_upset upset);
    repeat (upset.phase) #2.5;
    #0.625;
    case ({upset.chip[0], 2'(upset.copy)})
      3'b000:  `LROC_TB2_FLIP(dut_a, copy_a_reg)
      3'b001:  `LROC_TB2_FLIP(dut_a, copy_b_reg)
      3'b010:  `LROC_TB2_FLIP(dut_a, copy_c_reg)
      3'b100:  `LROC_TB2_FLIP(dut_b, copy_a_reg)
      3'b101:  `LROC_TB2_FLIP(dut_b, copy_b_reg)
      3'b110:  `LROC_TB2_FLIP(dut_b, copy_c_reg)
      default: lroc_report::error($sformatf("no chip ID copy %0d", upset.copy));
    endcase
  endtask

`undef LROC_TB2_FLIP
  // verilator coverage_on

endmodule
