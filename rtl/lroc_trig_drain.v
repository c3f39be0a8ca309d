// =============================================================================
// lroc_trig_drain.v : done collection and tag operation of a crossing
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_drain #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                     clk_per,
    input  wire                     rst_per,
    input  wire                     rst_bx_per,
    input  wire [`LROC_PHASE_W-1:0] bx_phase,
    input  wire [        N_COL-1:0] col_done,
    input  wire                     clear,
    input  wire                     cand_avail,
    input  wire                     cand_ready,
    input  wire [  `LROC_TAG_W-1:0] cand_tag,
    input  wire                     dropq_valid,
    input  wire [  `LROC_TAG_W-1:0] dropq_tag,
    input  wire                     s_cap_drop,
    input  wire [  `LROC_TAG_W-1:0] build_tag,
    output reg                      drain_go,
    output reg                      drop_issue,
    output wire                     drop_due,
    output wire [  `LROC_TAG_W-1:0] drop_due_tag,
    output wire                     mrst_cross,
    output wire [   `LROC_OP_W-1:0] op,
    output wire [  `LROC_TAG_W-1:0] op_tag
);

  // One operation is written per crossing, at the end of phase 7. Drops go
  // first (clear, hit cap, timeout) and the drain takes what is left. The next
  // drain may be written in the crossing in which the last done is seen. Done
  // is read in phase 2, because the wire from the far columns takes more than
  // one clk_per period.
  localparam TAG_W = `LROC_TAG_W;
  localparam [`LROC_PHASE_W-1:0] PH_STAGE = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PH_DONE = `LROC_PHASE_COL_READ;
  localparam [`LROC_PHASE_W-1:0] PH_CW = `LROC_PHASE_CW;

  reg                   active_reg;
  reg                   active_next;
  reg  [     TAG_W-1:0] tag_reg;
  reg  [     TAG_W-1:0] tag_next;
  reg  [     N_COL-1:0] seen_reg;
  reg  [     N_COL-1:0] seen_next;
  reg                   cap_reg;
  reg                   cap_next;
  reg  [     TAG_W-1:0] cap_tag_reg;
  reg  [     TAG_W-1:0] cap_tag_next;
  reg  [`LROC_OP_W-1:0] op_reg;
  reg  [`LROC_OP_W-1:0] op_next;
  reg  [     TAG_W-1:0] op_tag_reg;
  reg  [     TAG_W-1:0] op_tag_next;
  reg                   drop_a_reg;
  reg                   drop_a_next;
  reg  [     TAG_W-1:0] drop_a_tag_reg;
  reg  [     TAG_W-1:0] drop_a_tag_next;
  reg                   drop_b_reg;
  reg                   drop_b_next;
  reg  [     TAG_W-1:0] drop_b_tag_reg;
  reg  [     TAG_W-1:0] drop_b_tag_next;
  reg                   drop_due_reg;
  reg                   drop_due_next;
  reg  [     TAG_W-1:0] drop_due_tag_reg;
  reg  [     TAG_W-1:0] drop_due_tag_next;
  reg                   mrst_seen_reg;

  wire                  ph_stage;
  wire                  ph_done;
  wire                  ph_cw;
  wire                  cap_live;
  wire [     N_COL-1:0] seen_all;

  assign ph_stage   = (bx_phase == PH_STAGE);
  assign ph_done    = (bx_phase == PH_DONE);
  assign ph_cw      = (bx_phase == PH_CW);
  assign mrst_cross = rst_bx_per | mrst_seen_reg;
  assign seen_all   = seen_reg | col_done;

  // A cap drop is needed only while the capped event still drains.
  assign cap_live   = cap_reg & active_reg & (cap_tag_reg == tag_reg);

  always @* begin
    active_next       = active_reg;
    tag_next          = tag_reg;
    seen_next         = seen_reg;
    cap_next          = cap_reg;
    cap_tag_next      = cap_tag_reg;
    op_next           = op_reg;
    op_tag_next       = op_tag_reg;
    drop_a_next       = drop_a_reg;
    drop_a_tag_next   = drop_a_tag_reg;
    drop_b_next       = drop_b_reg;
    drop_b_tag_next   = drop_b_tag_reg;
    drop_due_next     = drop_due_reg;
    drop_due_tag_next = drop_due_tag_reg;
    drain_go          = 1'b0;
    drop_issue        = 1'b0;

    // drop completion stages
    if (ph_stage) begin
      drop_due_next     = drop_b_reg;
      drop_due_tag_next = drop_b_tag_reg;
      drop_b_next       = drop_a_reg;
      drop_b_tag_next   = drop_a_tag_reg;
      drop_a_next       = 1'b0;
    end

    // done collection
    if (ph_done && active_reg) begin
      seen_next = seen_all;
      if (&seen_all) begin
        active_next = 1'b0;
        seen_next   = {N_COL{1'b0}};
      end
    end

    // operation of the crossing
    if (ph_cw) begin
      op_next     = `LROC_OP_NONE;
      op_tag_next = {TAG_W{1'b0}};
      if (~cap_live) begin
        cap_next = 1'b0;
      end

      if (clear) begin
        op_next     = active_reg ? `LROC_OP_DROP_ALL_BUT : `LROC_OP_DROP_ALL;
        op_tag_next = active_reg ? tag_reg : {TAG_W{1'b0}};
      end else if (cap_live) begin
        op_next     = `LROC_OP_DROP_ONE;
        op_tag_next = cap_tag_reg;
        cap_next    = 1'b0;
      end else if (dropq_valid) begin
        op_next         = `LROC_OP_DROP_ONE;
        op_tag_next     = dropq_tag;
        drop_issue      = 1'b1;
        drop_a_next     = 1'b1;
        drop_a_tag_next = dropq_tag;
      end else if (cand_avail & cand_ready & ~active_reg & ~mrst_cross) begin
        op_next     = `LROC_OP_DRAIN;
        op_tag_next = cand_tag;
        drain_go    = 1'b1;
        active_next = 1'b1;
        tag_next    = cand_tag;
        seen_next   = {N_COL{1'b0}};
      end
    end

    if (s_cap_drop) begin
      cap_next     = 1'b1;
      cap_tag_next = build_tag;
    end

    // the matrix forgets every drain
    if (rst_bx_per) begin
      active_next = 1'b0;
      seen_next   = {N_COL{1'b0}};
      cap_next    = 1'b0;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      active_reg       <= 1'b0;
      tag_reg          <= {TAG_W{1'b0}};
      seen_reg         <= {N_COL{1'b0}};
      cap_reg          <= 1'b0;
      cap_tag_reg      <= {TAG_W{1'b0}};
      op_reg           <= `LROC_OP_NONE;
      op_tag_reg       <= {TAG_W{1'b0}};
      drop_a_reg       <= 1'b0;
      drop_a_tag_reg   <= {TAG_W{1'b0}};
      drop_b_reg       <= 1'b0;
      drop_b_tag_reg   <= {TAG_W{1'b0}};
      drop_due_reg     <= 1'b0;
      drop_due_tag_reg <= {TAG_W{1'b0}};
      mrst_seen_reg    <= 1'b0;
    end else begin
      active_reg       <= active_next;
      tag_reg          <= tag_next;
      seen_reg         <= seen_next;
      cap_reg          <= cap_next;
      cap_tag_reg      <= cap_tag_next;
      op_reg           <= op_next;
      op_tag_reg       <= op_tag_next;
      drop_a_reg       <= drop_a_next;
      drop_a_tag_reg   <= drop_a_tag_next;
      drop_b_reg       <= drop_b_next;
      drop_b_tag_reg   <= drop_b_tag_next;
      drop_due_reg     <= drop_due_next;
      drop_due_tag_reg <= drop_due_tag_next;
      mrst_seen_reg    <= rst_bx_per | (mrst_seen_reg & ~ph_stage);
    end
  end

  assign drop_due     = drop_due_reg;
  assign drop_due_tag = drop_due_tag_reg;
  assign op           = op_reg;
  assign op_tag       = op_tag_reg;

endmodule
