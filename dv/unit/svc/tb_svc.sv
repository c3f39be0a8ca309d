// =============================================================================
// tb_svc.sv : register-read latency on lane 0 with other service blocks
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_svc;

  // ---------------------------------------------------------------------------
  // Clock and limits
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge.
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  // interface: a read's register block leaves lane 0 within 40 crossings
  localparam int LATENCY_MAX = 40;
  localparam int READ_GAP = 17;
  // lroc_cfg offers the register block in phase 4 of the read's crossing
  localparam int PHASE_RB = 4;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                        rst_per;
  logic [   `LROC_PHASE_W-1:0] bx_phase;
  logic [`LROC_MON_INTERVAL_W-1:0] mon_interval;
  logic                        rb_valid;
  logic [   `LROC_RADDR_W-1:0] rb_addr;
  logic [ `LROC_RDATA16_W-1:0] rb_data;
  logic                        rb_ready;
  logic                        lumi_valid;
  logic [   `LROC_BLOCK_W-1:0] lumi_block;
  logic                        lumi_ready;
  logic                        svc_valid;
  logic [   `LROC_BLOCK_W-1:0] svc_block;
  logic                        svc_ready;
  logic                        data_valid;
  logic                        data_ready;
  logic [    `LROC_LANE_W-1:0] lane;

  lroc_mon_svc #(
      .N_COL(2)
  ) u_svc (
      .clk_per         (clk_per),
      .rst_per         (rst_per),
      .bx_phase        (bx_phase),
      .cfg_mon_interval(mon_interval),
      .status          (16'h0000),
      .chip_id         (4'd0),
      .bcnt_now        (12'h000),
      .cnt_addr        (),
      .cnt_value       (16'h0000),
      .s_rb_valid      (rb_valid),
      .s_rb_addr       (rb_addr),
      .s_rb_data       (rb_data),
      .s_rb_ready      (rb_ready),
      .s_lumi_valid    (lumi_valid),
      .s_lumi_block    (lumi_block),
      .s_lumi_ready    (lumi_ready),
      .m_svc_valid     (svc_valid),
      .m_svc_block     (svc_block),
      .m_svc_ready     (svc_ready)
  );

  lroc_lane u_lane (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .bx_phase    (bx_phase),
      .lane_enable (1'b1),
      .s_data_valid(data_valid),
      .s_data_block(64'h0000_0000_0000_0001),
      .s_data_ready(data_ready),
      .s_svc_valid (svc_valid),
      .s_svc_block (svc_block),
      .s_svc_ready (svc_ready),
      .lane_o      (lane)
  );

  // ---------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------
  string test_name;
  int    errors;
  int    reads;
  int    answered;
  int    worst;
  int    read_crossing[int];

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("MISMATCH [%s]: %s", test_name, msg);
  endfunction

  // A register block picked by lane 0 in crossing c leaves in c + 1.
  task automatic run(int crossings, bit lumi_on, int interval);
    int next_read;
    mon_interval = interval;
    next_read = 5 + $urandom_range(0, 40);
    for (int c = 0; c < crossings; c++) begin
      for (int p = 0; p < `LROC_PHASES; p++) begin
        lumi_valid = lumi_on;
        data_valid = 1'b1;
        rb_valid   = (p == PHASE_RB) && (c == next_read);
        rb_data    = 16'(reads);
        if (rb_valid) begin
          read_crossing[reads] = c;
          reads++;
          next_read = c + READ_GAP + (($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : 0);
        end
        @(posedge clk_per);
        if (rb_valid && !rb_ready) fail($sformatf("read %0d not answered", reads - 1));
        if (svc_valid && svc_ready && svc_block[63:56] == `LROC_BT_REGISTER) begin
          int latency;
          latency = c + 1 - read_crossing[svc_block[47:32]];
          if (latency > worst) worst = latency;
          if (latency > LATENCY_MAX)
            fail($sformatf("register block of read %0d left %0d crossings after it",
                           svc_block[47:32], latency));
          answered++;
        end
        #1;
        bx_phase = (p == `LROC_PHASE_LAST) ? 4'd0 : 4'(p + 1);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int          crossings;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lumi";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 50000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors       = 0;
    reads        = 0;
    answered     = 0;
    worst        = 0;
    rst_per      = 1'b1;
    bx_phase     = 4'd0;
    mon_interval = '0;
    rb_valid     = 1'b0;
    rb_addr      = `LROC_REG_STATUS;
    rb_data      = '0;
    lumi_valid   = 1'b0;
    lumi_block   = {`LROC_BT_LUMI_DATA, 56'd0};
    data_valid   = 1'b0;
    repeat (3 * `LROC_PHASES) @(posedge clk_per);
    #1;
    rst_per = 1'b0;

    case (test_name)
      "lumi":    run(crossings, 1'b1, 1);
      "lumi_only": run(crossings, 1'b1, 0);
      "monitor": run(crossings, 1'b0, 1);
      default:   fail({"unknown test ", test_name});
    endcase

    $display("%s: %0d reads, %0d answered, worst latency %0d crossings", test_name, reads, answered,
             worst);
    if (errors == 0 && answered > 1000 && reads - answered <= 2) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
