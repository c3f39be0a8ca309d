// =============================================================================
// lroc_merge_ftop.sv : merging input with a free input word and lane
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge_ftop (
    input wire                       clk_per,
    input wire                       rst_in,
    input wire [   `LROC_LANE_W-1:0] merge_i,
    input wire [`LROC_CHIP_ID_W-1:0] chip_id_in,
    input wire                       forward,
    input wire                       cnt_clear,
    input wire                       m_fwd_ready
);

  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;

  // ---------------------------------------------------------------------------
  // Crossing phase, reset and chip ID
  // ---------------------------------------------------------------------------
  // The phase starts anywhere. The periphery reset changes only at a crossing
  // edge and is asserted in the first crossing. The chip ID is taken during
  // a reset and holds outside it, as the voted register does.
  reg  [  `LROC_PHASE_W-1:0] phase_reg;
  reg                        rst_per_reg = 1'b1;
  reg  [`LROC_CHIP_ID_W-1:0] chip_id_reg;
  wire                       edge_next;

  assign edge_next = (phase_reg == PH_LAST);

  always @(posedge clk_per) begin
    phase_reg <= edge_next ? {`LROC_PHASE_W{1'b0}} : phase_reg + 1'b1;
    if (edge_next) rst_per_reg <= rst_in;
    if (rst_per_reg) chip_id_reg <= chip_id_in;
  end

  always @* assume (phase_reg <= PH_LAST);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  wire                     locked;
  wire                     m_fwd_valid;
  wire [`LROC_FRAME_W-1:0] m_fwd_block;
  wire [  `LROC_CNT_W-1:0] cnt_header;
  wire [  `LROC_CNT_W-1:0] cnt_type;
  wire [  `LROC_CNT_W-1:0] cnt_own;
  wire [  `LROC_CNT_W-1:0] cnt_lock;
  wire [  `LROC_CNT_W-1:0] cnt_full;

  lroc_merge u_merge (
      .clk_per    (clk_per),
      .rst_per    (rst_per_reg),
      .bx_phase   (phase_reg),
      .merge_i    (merge_i),
      .chip_id    (chip_id_reg),
      .forward    (forward),
      .cnt_clear  (cnt_clear),
      .locked     (locked),
      .m_fwd_valid(m_fwd_valid),
      .m_fwd_block(m_fwd_block),
      .m_fwd_ready(m_fwd_ready),
      .cnt_header (cnt_header),
      .cnt_type   (cnt_type),
      .cnt_own    (cnt_own),
      .cnt_lock   (cnt_lock),
      .cnt_full   (cnt_full)
  );

endmodule
