// =============================================================================
// lroc_cfg_chk.sv : column path, register block and chip ID checks
// =============================================================================
`include "lroc_defs.vh"

module lroc_cfg_chk (
    input wire                     clk_per,
    input wire                     rst_per,
    input wire [`LROC_PHASE_W-1:0] bx_phase,
    input wire [`LROC_STAMP_W-1:0] cfg_latency,
    input wire [`LROC_STAMP_W-1:0] cfg_latency_eff,
    input wire                     correction,
    input wire [             20:0] corrected,
    input wire [              4:0] chip_id,
    input wire                     m_mon_wr_valid,
    input wire                     m_mon_rd_valid,
    input wire [`LROC_RADDR_W-1:0] m_mon_addr,
    input wire [             25:0] cw_cfg,
    input wire                     pix_go,
    input wire                     s_stamp_req_ready,
    input wire                     m_stamp_rsp_valid,
    input wire                     m_rb_valid,
    input wire [`LROC_RDATA_W-1:0] pix_rdata,
    input wire [             31:0] col_mask
);

  localparam [`LROC_PHASE_W-1:0] PHASE_RB = `LROC_PHASE_CMD + 4'd2;
  localparam [`LROC_PHASE_W-1:0] PHASE_RSP = `LROC_PHASE_COL_READ + 4'd1;
  localparam [`LROC_STAMP_W-1:0] LAT_OFFSET = `LROC_LAT_OFFSET;

  wire [2:0] cw_op;

  assign cw_op = cw_cfg[2:0];

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg                     run_reg;
  reg [`LROC_PHASE_W-1:0] phase_reg;
  reg [             25:0] cw_cfg_reg;
  reg                     corrected_reg;
  reg                     rb_reg;
  reg                     rsp_reg;
  reg [`LROC_RDATA_W-1:0] pix_rdata_reg;
  reg [`LROC_STAMP_W-1:0] latency_reg;
  reg [`LROC_STAMP_W-1:0] latency_eff_reg;
  reg [             31:0] col_mask_reg;
  reg [              4:0] chip_id_reg;
  reg                     id_fix_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      run_reg       <= 1'b0;
      phase_reg     <= {`LROC_PHASE_W{1'b0}};
      cw_cfg_reg    <= 26'd0;
      corrected_reg <= 1'b0;
      rb_reg        <= 1'b0;
      rsp_reg       <= 1'b0;
      pix_rdata_reg <= {`LROC_RDATA_W{1'b0}};
      latency_reg   <= {`LROC_STAMP_W{1'b0}};
      chip_id_reg   <= 5'd0;
      id_fix_reg    <= 1'b0;
    end else begin
      latency_eff_reg <= cfg_latency_eff;
      col_mask_reg    <= col_mask;
      run_reg       <= 1'b1;
      phase_reg     <= bx_phase;
      cw_cfg_reg    <= cw_cfg;
      corrected_reg <= |corrected;
      rb_reg        <= m_rb_valid;
      rsp_reg       <= m_stamp_rsp_valid;
      pix_rdata_reg <= pix_rdata;
      latency_reg   <= cfg_latency;
      chip_id_reg   <= chip_id;
      id_fix_reg    <= corrected[19];
    end
  end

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

  // The column inputs that do not belong to the control word are captured
  // at the crossing edge two clk_per periods after they may last change, so
  // they must not change at the end of phase 8.
  wire col_inputs_still;

  assign col_inputs_still = (cfg_latency_eff == latency_eff_reg) & (col_mask == col_mask_reg);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @(posedge clk_per) begin
    if (!rst_per) begin
      assert (!m_rb_valid || (bx_phase == PHASE_RB));
      assert (!(m_rb_valid && rb_reg));
      assert (!m_stamp_rsp_valid || (bx_phase == PHASE_RSP));
      assert (!(m_stamp_rsp_valid && rsp_reg));
      assert (!s_stamp_req_ready || ((bx_phase == `LROC_PHASE_CW) && !pix_go));
      assert (!run_reg || (cw_cfg == cw_cfg_reg) || (phase_reg == `LROC_PHASE_CW));
      assert (cw_op <= `LROC_CFG_RD_STAMP);
      assert (!(m_mon_wr_valid || m_mon_rd_valid) || (m_mon_addr > `LROC_REG_CFG_LAST));
      assert (cfg_latency_eff == cfg_latency + LAT_OFFSET);
      assert (!run_reg || (correction == corrected_reg));
      assert (!run_reg || (pix_rdata == pix_rdata_reg) || (phase_reg == `LROC_PHASE_COL_READ));
      assert (!run_reg || (bx_phase != `LROC_PHASE_LAST) || col_inputs_still);
      assert (!run_reg || (chip_id == chip_id_reg));
      assert (!(id_fix_reg && corrected[19]));
    end
  end
`else
  a_rb_phase :
  assert property (@(posedge clk_per) disable iff (check_off) m_rb_valid |-> (bx_phase == PHASE_RB))
  else $error("register block request outside its phase");

  a_rb_width :
  assert property (@(posedge clk_per) disable iff (check_off) !(m_rb_valid && rb_reg))
  else $error("register block request longer than one cycle");

  a_rsp_phase :
  assert property (@(posedge clk_per) disable iff (check_off) m_stamp_rsp_valid |-> (bx_phase == PHASE_RSP))
  else $error("stamp answer outside its phase");

  a_rsp_width :
  assert property (@(posedge clk_per) disable iff (check_off) !(m_stamp_rsp_valid && rsp_reg))
  else $error("stamp answer longer than one cycle");

  a_stamp_ready :
  assert property (@(posedge clk_per) disable iff (check_off)
      s_stamp_req_ready |-> (bx_phase == `LROC_PHASE_CW) && !pix_go)
  else $error("stamp check taken outside the control word phase or beside a pixel access");

  a_cw_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      run_reg && (cw_cfg != cw_cfg_reg) |-> (phase_reg == `LROC_PHASE_CW))
  else $error("configuration fields of the control word changed outside their phase");

  a_cw_op :
  assert property (@(posedge clk_per) disable iff (check_off) cw_op <= `LROC_CFG_RD_STAMP)
  else $error("unknown configuration access in the control word");

  a_mon_forward :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_mon_wr_valid || m_mon_rd_valid |-> (m_mon_addr > `LROC_REG_CFG_LAST))
  else $error("configuration address forwarded to monitoring");

  a_latency_eff :
  assert property (@(posedge clk_per) disable iff (check_off)
      run_reg |-> (cfg_latency_eff == latency_reg + LAT_OFFSET))
  else $error("effective latency is not the last cycle's latency plus the fixed offset");

  a_correction :
  assert property (@(posedge clk_per) disable iff (check_off) run_reg |-> (correction == corrected_reg))
  else $error("correction pulse does not follow the register votes");

  a_pix_rdata :
  assert property (@(posedge clk_per) disable iff (check_off)
      run_reg && (pix_rdata != pix_rdata_reg) |-> (phase_reg == `LROC_PHASE_COL_READ))
  else $error("PIX_RDATA changed outside the capture cycle");

  a_col_inputs_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      run_reg && (bx_phase == `LROC_PHASE_LAST) |-> col_inputs_still)
  else $error("effective latency or column mask changed inside the window of the column inputs");

  // The chip ID register has no reset of its own, so lroc_tmr_chk never
  // starts on it. These two checks stand in for it. A deliberate upset of two
  // copies must turn them off as well.
  a_chip_id_hold :
  assert property (@(posedge clk_per) disable iff (check_off) run_reg |-> (chip_id == chip_id_reg))
  else $error("chip ID changed outside a periphery reset");

  a_chip_id_scrubbed :
  assert property (@(posedge clk_per) disable iff (check_off) id_fix_reg |-> !corrected[19])
  else $error("chip ID copies still disagree a cycle after a correction");
`endif

endmodule

bind lroc_cfg lroc_cfg_chk u_cfg_chk (
    .clk_per          (clk_per),
    .rst_per          (rst_per),
    .bx_phase         (bx_phase),
    .cfg_latency      (cfg_latency),
    .cfg_latency_eff  (cfg_latency_eff),
    .correction       (correction),
    .corrected        (corrected),
    .chip_id          (strap_q),
    .m_mon_wr_valid   (m_mon_wr_valid),
    .m_mon_rd_valid   (m_mon_rd_valid),
    .m_mon_addr       (m_mon_addr),
    .cw_cfg           (cw_cfg),
    .pix_go           (pix_go_reg),
    .s_stamp_req_ready(s_stamp_req_ready),
    .m_stamp_rsp_valid(m_stamp_rsp_valid),
    .m_rb_valid       (m_rb_valid),
    .pix_rdata        (pix_rdata_reg),
    .col_mask         (col_mask_all)
);
