// =============================================================================
// lroc_mon_chk.sv : handshake, pulse and counter checks for lroc_mon
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_chk #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input wire                                              clk_per,
    input wire                                              rst_per,
    input wire                                              rst_any_per,
    input wire [                         `LROC_PHASE_W-1:0] bx_phase,
    input wire                                              m_svc_valid,
    input wire [                         `LROC_BLOCK_W-1:0] m_svc_block,
    input wire                                              m_svc_ready,
    input wire                                              s_lumi_valid,
    input wire                                              s_lumi_ready,
    input wire                                              m_stamp_req_valid,
    input wire [`LROC_CCOL_W+`LROC_RROW_W+`LROC_RCOL_W-1:0] m_stamp_req_region,
    input wire                                              m_stamp_req_ready,
    input wire                                              bc_err,
    input wire                                              inj_trig,
    input wire                                              inj_pulse,
    input wire [                         `LROC_PHASE_W-1:0] inj_start_phase,
    input wire [                                       7:0] inj_width,
    input wire [                                      10:0] cw_reload,
    input wire                                              gap,
    input wire                                              desync,
    input wire                                              mismatch,
    input wire                                              clear,
    input wire [                        12*`LROC_CNT_W-1:0] event_counts,
    input wire [                     N_COL*`LROC_CNT_W-1:0] loss_counts,
    input wire [                                      11:0] events,
    input wire                                              loss_sample,
    input wire [                N_COL*`LROC_COL_LOSS_W-1:0] col_loss,
    input wire                                              reload_write,
    input wire                                              reload_reset,
    input wire                                              reload_bcr,
    input wire                                              reload_flush
);

  localparam CNT_W = `LROC_CNT_W;
  localparam COUNTERS = 12 + N_COL;
  localparam REGION_W = `LROC_CCOL_W + `LROC_RROW_W + `LROC_RCOL_W;
  localparam integer CCOL_COUNT_N = N_COL;
  localparam [`LROC_CCOL_W:0] CCOL_COUNT = CCOL_COUNT_N[`LROC_CCOL_W:0];
  localparam RL_VALID = 0;
  localparam RL_FLUSH = `LROC_CW_RELOAD_FLUSH - `LROC_CW_RELOAD;
  localparam [`LROC_PHASE_W-1:0] PHASE_BC_ERR = `LROC_PHASE_CMD + 4'd1;

  wire [COUNTERS*CNT_W-1:0] counts;
  wire [  `LROC_CCOL_W-1:0] req_ccol;
  wire [  `LROC_RROW_W-1:0] req_rrow;
  wire [ `LROC_PHASE_W-1:0] start_phase;

  assign counts      = {loss_counts, event_counts};
  assign req_ccol    = m_stamp_req_region[REGION_W-1-:`LROC_CCOL_W];
  assign req_rrow    = m_stamp_req_region[`LROC_RCOL_W+:`LROC_RROW_W];
  assign start_phase = (inj_start_phase == `LROC_PHASE_LAST) ? 4'd0 : inj_start_phase + 4'd1;

  // counters at their limit that see one more event
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  reg [      11:0] event_full;
  reg [N_COL-1:0] loss_full;

  always @* begin
    for (int k = 0; k < 12; k++)
      event_full[k] = events[k] && (event_counts[k*CNT_W+:CNT_W] == CNT_MAX);
    for (int k = 0; k < N_COL; k++)
      loss_full[k] = loss_sample && ({1'b0, loss_counts[k*CNT_W+:CNT_W]} +
          (CNT_W + 1)'(col_loss[k*`LROC_COL_LOSS_W+:`LROC_COL_LOSS_W]) > (CNT_W + 1)'(CNT_MAX));
  end

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg                      run_reg;
  reg                      any_reg;
  reg [ `LROC_PHASE_W-1:0] phase_reg;
  reg                      svc_wait_reg;
  reg [ `LROC_BLOCK_W-1:0] svc_block_reg;
  reg                      req_wait_reg;
  reg [      REGION_W-1:0] req_region_reg;
  reg                      bc_err_reg;
  reg                      inj_trig_reg;
  reg                      inj_pulse_reg;
  reg [               8:0] inj_high_reg;
  reg [              10:0] cw_reload_reg;
  reg                      desync_reg;
  reg                      mismatch_reg;
  reg                      clear_reg;
  reg [COUNTERS*CNT_W-1:0] counts_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      run_reg        <= 1'b0;
      any_reg        <= 1'b0;
      phase_reg      <= {`LROC_PHASE_W{1'b0}};
      svc_wait_reg   <= 1'b0;
      svc_block_reg  <= {`LROC_BLOCK_W{1'b0}};
      req_wait_reg   <= 1'b0;
      req_region_reg <= {REGION_W{1'b0}};
      bc_err_reg     <= 1'b0;
      inj_trig_reg   <= 1'b0;
      inj_pulse_reg  <= 1'b0;
      inj_high_reg   <= 9'd0;
      cw_reload_reg  <= 11'd0;
      desync_reg     <= 1'b0;
      mismatch_reg   <= 1'b0;
      clear_reg      <= 1'b0;
      counts_reg     <= {(COUNTERS * CNT_W) {1'b0}};
    end else begin
      run_reg        <= 1'b1;
      any_reg        <= rst_any_per;
      phase_reg      <= bx_phase;
      svc_wait_reg   <= m_svc_valid & ~m_svc_ready;
      svc_block_reg  <= m_svc_block;
      req_wait_reg   <= m_stamp_req_valid & ~m_stamp_req_ready;
      req_region_reg <= m_stamp_req_region;
      bc_err_reg     <= bc_err;
      inj_trig_reg   <= inj_trig;
      inj_pulse_reg  <= inj_pulse;
      inj_high_reg   <= inj_pulse ? inj_high_reg + 9'd1 : 9'd0;
      cw_reload_reg  <= cw_reload;
      desync_reg     <= desync;
      mismatch_reg   <= mismatch;
      clear_reg      <= clear;
      counts_reg     <= counts;
    end
  end

  // counter k never decreases without a clear
  function counts_ok;
    input [COUNTERS*CNT_W-1:0] current;
    input [COUNTERS*CNT_W-1:0] previous;
    integer k;
    begin
      counts_ok = 1'b1;
      for (k = 0; k < COUNTERS; k = k + 1) begin
        if (current[k*CNT_W+:CNT_W] < previous[k*CNT_W+:CNT_W]) counts_ok = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The disable condition is read after the edge's own updates,
  // which is why the flag is delayed once more. The flags take an initial
  // value so that they are clear before the first edge.
  /* verilator lint_off PROCASSINIT */
  reg  reset_seen = 1'b0;
  reg  reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */
  wire check_off;

  always @(posedge clk_per) begin
    if (rst_per) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end

  assign check_off = rst_per | ~reset_done;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Either reset clears the reload fields at once, which the column ignores
  // because it is in reset as well.
`ifdef FORMAL
  always @(posedge clk_per) begin
    if (!rst_per) begin
      assert (!svc_wait_reg || (m_svc_valid && (m_svc_block == svc_block_reg)));
      assert (!s_lumi_ready || s_lumi_valid);
      assert (!req_wait_reg || (m_stamp_req_valid && (m_stamp_req_region == req_region_reg)));
      assert (!m_stamp_req_valid || (({1'b0, req_ccol} < CCOL_COUNT) && (req_rrow < `LROC_RROWS)));
      assert (!bc_err || (bx_phase == PHASE_BC_ERR));
      assert (!(bc_err && bc_err_reg));
      assert (!inj_trig || (bx_phase == `LROC_PHASE_CMD));
      assert (!(inj_trig && inj_trig_reg));
      assert (!run_reg || any_reg || (cw_reload == cw_reload_reg) || (phase_reg == `LROC_PHASE_CW));
      assert (!cw_reload[RL_FLUSH] || cw_reload[RL_VALID]);
      assert (!(rst_any_per && any_reg) || gap);
      assert (!run_reg || !desync || desync_reg || mismatch_reg);
      assert (!run_reg || clear_reg || counts_ok(counts, counts_reg));
      assert (!(inj_pulse && !inj_pulse_reg) || (bx_phase == start_phase));
      assert (!(!inj_pulse && inj_pulse_reg) || (inj_high_reg == {1'b0, inj_width}));
    end
  end
`else
  a_lumi_ready :
  assert property (@(posedge clk_per) disable iff (check_off) !s_lumi_ready || s_lumi_valid)
  else $error("luminosity block taken without valid");

  a_svc_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_svc_valid && !m_svc_ready |=> m_svc_valid && $stable(
      m_svc_block
  ))
  else $error("service block withdrawn or changed before it was taken");

  a_req_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_stamp_req_valid && !m_stamp_req_ready |=> m_stamp_req_valid && $stable(
      m_stamp_req_region
  ))
  else $error("stamp check request withdrawn or changed before it was taken");

  a_req_range :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_stamp_req_valid |-> ({1'b0, req_ccol} < CCOL_COUNT) && (req_rrow < `LROC_RROWS))
  else $error("stamp check of a region that does not exist");

  a_bc_err_phase :
  assert property (@(posedge clk_per) disable iff (check_off) bc_err |-> (bx_phase == PHASE_BC_ERR))
  else $error("bunch error pulse outside its phase");

  a_bc_err_width :
  assert property (@(posedge clk_per) disable iff (check_off) bc_err |=> !bc_err)
  else $error("bunch error pulse longer than one cycle");

  a_inj_trig_phase :
  assert property (@(posedge clk_per) disable iff (check_off) inj_trig |-> (bx_phase == `LROC_PHASE_CMD))
  else $error("injection trigger outside the command phase");

  a_inj_trig_width :
  assert property (@(posedge clk_per) disable iff (check_off) inj_trig |=> !inj_trig)
  else $error("injection trigger longer than one cycle");

  a_reload_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      run_reg && !any_reg && (cw_reload != cw_reload_reg) |-> (phase_reg == `LROC_PHASE_CW))
  else $error("reload fields of the control word changed outside their phase");

  a_reload_flush :
  assert property (@(posedge clk_per) disable iff (check_off) cw_reload[RL_FLUSH] |-> cw_reload[RL_VALID])
  else $error("flush without a reload");

  a_gap_in_reset :
  assert property (@(posedge clk_per) disable iff (check_off) rst_any_per && any_reg |-> gap)
  else $error("gap low during a reset");

  a_desync_cause :
  assert property (@(posedge clk_per) disable iff (check_off) run_reg && desync && !desync_reg |-> mismatch_reg)
  else $error("desync raised without a stamp mismatch");

  a_counts_grow :
  assert property (@(posedge clk_per) disable iff (check_off) run_reg && !clear_reg |-> counts_ok(
      counts, counts_reg
  ))
  else $error("counter wrapped or dropped without a clear");

  a_inj_start :
  assert property (@(posedge clk_per) disable iff (check_off) inj_pulse && !inj_pulse_reg |-> (bx_phase == start_phase))
  else $error("injection pulse started in a wrong phase");

  a_inj_width :
  assert property (@(posedge clk_per) disable iff (check_off)
      !inj_pulse && inj_pulse_reg |-> (inj_high_reg == {1'b0, inj_width}))
  else $error("injection pulse width differs from INJ_WIDTH");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_saturated_frames :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[0]);

  c_saturated_lost :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[1]);

  c_saturated_tagerr :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[2]);

  c_saturated_bcerr :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[3]);

  c_saturated_desync :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[4]);

  c_saturated_busy :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[5]);

  c_saturated_correct :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[6]);

  c_saturated_reqerr :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[7]);

  c_saturated_timeout :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[8]);

  c_saturated_stall :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[9]);

  c_saturated_markerr :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[10]);

  c_saturated_trunc :
  cover property (@(posedge clk_per) disable iff (check_off) event_full[11]);

  c_saturated_loss_first :
  cover property (@(posedge clk_per) disable iff (check_off) loss_full[0]);

  c_saturated_loss_last :
  cover property (@(posedge clk_per) disable iff (check_off) loss_full[N_COL-1]);

  c_desync_set :
  cover property (@(posedge clk_per) disable iff (check_off) run_reg && desync && !desync_reg);

  c_desync_cleared :
  cover property (@(posedge clk_per) disable iff (check_off) run_reg && !desync && desync_reg);

  c_reload_reset :
  cover property (@(posedge clk_per) disable iff (check_off) reload_write && reload_reset);

  c_reload_bcr :
  cover property (@(posedge clk_per) disable iff (check_off) reload_write && reload_bcr);

  c_reload_latency :
  cover property (@(posedge clk_per) disable iff (check_off) reload_write && reload_flush);

  c_inj_auto_trigger :
  cover property (@(posedge clk_per) disable iff (check_off) inj_trig);
`endif

endmodule

bind lroc_mon lroc_mon_chk #(
    .N_COL(N_COL)
) u_mon_chk (
    .clk_per           (clk_per),
    .rst_per           (rst_per),
    .rst_any_per       (rst_any_per),
    .bx_phase          (bx_phase),
    .m_svc_valid       (m_svc_valid),
    .m_svc_block       (m_svc_block),
    .m_svc_ready       (m_svc_ready),
    .s_lumi_valid      (s_lumi_valid),
    .s_lumi_ready      (s_lumi_ready),
    .m_stamp_req_valid (m_stamp_req_valid),
    .m_stamp_req_region(m_stamp_req_region),
    .m_stamp_req_ready (m_stamp_req_ready),
    .bc_err            (bc_err),
    .inj_trig          (inj_trig),
    .inj_pulse         (inj_pulse),
    .inj_start_phase   (u_inj.start_phase_reg),
    .inj_width         (u_inj.width_reg),
    .cw_reload         (cw_reload),
    .gap               (gap),
    .desync            (desync),
    .mismatch          (mismatch),
    .clear             (clear),
    .event_counts      (u_cnt.event_flat),
    .loss_counts       (u_cnt.loss_flat),
    .events            (events),
    .loss_sample       (sample),
    .col_loss          (col_loss),
    .reload_write      (u_stamp.reload_write),
    .reload_reset      (u_stamp.reload_reset_reg),
    .reload_bcr        (u_stamp.reload_bcr_reg),
    .reload_flush      (u_stamp.reload_flush_reg)
);
