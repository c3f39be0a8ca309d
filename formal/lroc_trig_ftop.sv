// =============================================================================
// lroc_trig_ftop.sv : trigger table with column and builder models
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_ftop #(
    parameter N_COL       = 2,
    parameter COL_BOUND   = 2,
    parameter READY_BOUND = 4,
    parameter BUILD_BOUND = 8
) (
    input wire                     clk_per,
    input wire                     rst_in,
    input wire                     rst_bx_in,
    input wire                     trig_in,
    input wire [  `LROC_TAG_W-1:0] trig_tag_in,
    input wire                     req_in,
    input wire [  `LROC_TAG_W-1:0] req_tag_in,
    input wire                     clear_in,
    input wire                     ecr_in,
    input wire                     inj_in,
    input wire [ `LROC_BCNT_W-1:0] bcnt,
    input wire                     bc_err,
    input wire                     desync,
    input wire                     gap,
    input wire [              1:0] window_in,
    input wire                     mode_in,
    input wire [             15:0] timeout_in,
    input wire [        N_COL-1:0] done_pick,
    input wire                     ready_in,
    input wire                     done_in,
    input wire                     cap_in
);

  localparam TAG_W = `LROC_TAG_W;
  localparam OP_LSB = TAG_W + 3;
  localparam [3:0] PH_CMD = `LROC_PHASE_CMD;
  localparam [3:0] PH_LAST = `LROC_PHASE_LAST;

  // ---------------------------------------------------------------------------
  // Crossing phase and resets
  // ---------------------------------------------------------------------------
  // The phase starts anywhere. Both resets change only at a crossing edge,
  // and the periphery reset is asserted in the first crossing.
  reg  [3:0] phase_reg;
  reg        rst_per_reg = 1'b1;
  reg        rst_bx_reg = 1'b0;
  wire       edge_next;
  wire       rst_per_in;
  wire       rst_bx_per_in;

  assign edge_next = (phase_reg == PH_LAST);

`ifdef LROC_FORMAL_LIVE
  // The live proofs allow no reset after the first crossing. The inputs are
  // tied off rather than assumed low, so that the reset logic drops out.
  assign rst_per_in    = 1'b0;
  assign rst_bx_per_in = 1'b0;
`else
  assign rst_per_in    = rst_in;
  assign rst_bx_per_in = rst_bx_in;
`endif

  always @(posedge clk_per) begin
    phase_reg <= edge_next ? 4'd0 : phase_reg + 4'd1;
    if (edge_next) begin
      rst_per_reg <= rst_per_in;
      rst_bx_reg  <= rst_bx_per_in;
    end
  end

  always @* assume (phase_reg <= PH_LAST);

  // ---------------------------------------------------------------------------
  // Commands in phase 2, registers written by commands
  // ---------------------------------------------------------------------------
  wire        cmd_slot;
  reg  [ 1:0] window_reg;
  reg         mode_reg;
  reg  [15:0] timeout_reg;
  wire [15:0] timeout_cfg;

  assign cmd_slot = (phase_reg == PH_CMD) & ~rst_per_reg;

  // timeouts off in the live proofs
`ifdef LROC_FORMAL_LIVE
  assign timeout_cfg = 16'd0;
`else
  assign timeout_cfg = timeout_reg;
`endif

  always @(posedge clk_per) begin
    if (cmd_slot) begin
      window_reg  <= window_in;
      mode_reg    <= mode_in;
      timeout_reg <= timeout_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------
  // A drain written in crossing c reaches the columns in c + 1, and a column
  // raises done for one whole crossing from c + 2 on.
  wire [       17:0] cw_trig;
  wire [        2:0] cw_op;
  reg  [  N_COL-1:0] col_wait_reg;
  reg  [  N_COL-1:0] col_done_reg;
  reg  [        3:0] col_age_reg;

  assign cw_op = cw_trig[OP_LSB+:3];

  always @(posedge clk_per) begin
    if (rst_per_reg) begin
      col_wait_reg <= {N_COL{1'b0}};
      col_done_reg <= {N_COL{1'b0}};
      col_age_reg  <= 4'd0;
    end else if (edge_next) begin
      if (rst_bx_reg | rst_bx_per_in) begin
        col_wait_reg <= {N_COL{1'b0}};
        col_done_reg <= {N_COL{1'b0}};
      end else if (cw_op == `LROC_OP_DRAIN) begin
        col_wait_reg <= {N_COL{1'b1}};
        col_done_reg <= {N_COL{1'b0}};
        col_age_reg  <= 4'd0;
      end else begin
        col_wait_reg <= col_wait_reg & ~done_pick;
        col_done_reg <= col_wait_reg & done_pick;
        col_age_reg  <= col_age_reg + {3'd0, col_wait_reg != {N_COL{1'b0}}};
      end
    end
  end

`ifdef LROC_FORMAL_LIVE
  always @* begin
    if (col_age_reg >= COL_BOUND) assume ((col_wait_reg & ~done_pick) == {N_COL{1'b0}});
  end
`endif

  // ---------------------------------------------------------------------------
  // Event builder
  // ---------------------------------------------------------------------------
  wire       m_ev_valid;
  wire       m_ev_ready;
  wire       s_ev_done;
  wire       s_cap_drop;
  reg        building_reg;
  reg  [3:0] offer_age_reg;
  reg  [3:0] build_age_reg;

  assign m_ev_ready = ready_in;
  assign s_ev_done  = done_in & building_reg;
  assign s_cap_drop = cap_in & building_reg;

  always @(posedge clk_per) begin
    if (rst_per_reg) begin
      building_reg  <= 1'b0;
      offer_age_reg <= 4'd0;
      build_age_reg <= 4'd0;
    end else begin
      if (m_ev_valid & m_ev_ready) building_reg <= 1'b1;
      else if (s_ev_done) building_reg <= 1'b0;
      offer_age_reg <= (m_ev_valid & ~m_ev_ready) ? offer_age_reg + 4'd1 : 4'd0;
      build_age_reg <= (building_reg & ~s_ev_done) ? build_age_reg + 4'd1 : 4'd0;
    end
  end

`ifdef LROC_FORMAL_LIVE
  always @* begin
    if (offer_age_reg >= READY_BOUND) assume (ready_in);
    if (build_age_reg >= BUILD_BOUND) assume (done_in);
  end
`endif

  // ---------------------------------------------------------------------------
  // Trigger table
  // ---------------------------------------------------------------------------
  wire                     m_ev_close;
  wire                     m_ev_mreset;
  wire [  `LROC_EVD_W-1:0] m_ev_desc;
  wire                     busy;
  wire                     trig_lost;
  wire                     tag_err;
  wire                     req_err;
  wire                     timeout;
  wire [`LROC_EVCNT_W-1:0] evcnt;
  wire [      TAG_W-1:0] next_tag;

  lroc_trig #(
      .N_COL(N_COL)
  ) u_trig (
      .clk_per         (clk_per),
      .rst_per         (rst_per_reg),
      .rst_bx_per      (rst_bx_reg),
      .bx_phase        (phase_reg),
      .s_trig_valid    (trig_in & cmd_slot),
      .s_trig_tag      (trig_tag_in),
      .s_trig_first    (1'b0),
      .s_req_valid     (req_in & cmd_slot),
      .s_req_tag       (req_tag_in),
      .clear           (clear_in & cmd_slot),
      .ecr             (ecr_in & cmd_slot),
      .inj_trig        (inj_in & cmd_slot),
      .bcnt            (bcnt),
      .bc_err          (bc_err),
      .desync          (desync),
      .gap             (gap),
      .cfg_window      (window_reg),
      .cfg_request_mode(mode_reg),
      .cfg_timeout     (timeout_cfg),
      .col_done        (col_done_reg),
      .cw_trig         (cw_trig),
      .m_ev_valid      (m_ev_valid),
      .m_ev_desc       (m_ev_desc),
      .m_ev_ready      (m_ev_ready),
      .s_ev_done       (s_ev_done),
      .s_cap_drop      (s_cap_drop),
      .m_ev_close      (m_ev_close),
      .m_ev_mreset     (m_ev_mreset),
      .busy            (busy),
      .trig_lost       (trig_lost),
      .tag_err         (tag_err),
      .req_err         (req_err),
      .timeout         (timeout),
      .evcnt           (evcnt),
      .next_tag        (next_tag)
  );

`ifdef LROC_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability of the proofs' cases
  // ---------------------------------------------------------------------------
  reg [1:0] built_reg;

  always @(posedge clk_per) begin
    if (rst_per_reg) built_reg <= 2'd0;
    else if (s_ev_done & (built_reg != 2'd3)) built_reg <= built_reg + 2'd1;
  end

  always @* begin
    if (!rst_per_reg) begin
      c_built : cover (built_reg == 2'd1);
      c_timeout : cover (timeout);
      c_busy : cover (busy);
      c_lost : cover (trig_lost);
      c_request : cover (mode_reg & (built_reg == 2'd1));
    end
  end
`endif

endmodule
