// =============================================================================
// lroc_lumi_sum_eqtop.sv : hit count sum with the chip's phase counter
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi_sum_eqtop #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                              clk_per,
    input  wire                              rst_in,
    input  wire                              bx_edge,
    input  wire                              rst_bx_per,
    input  wire [N_COL*`LROC_COL_HITS_W-1:0] col_hits,
    input  wire [          `LROC_BCNT_W-1:0] bcnt,
    input  wire                              bcr,
    input  wire                              orbit_written,
    output wire                              m_cnt_valid,
    output wire [   `LROC_MATRIX_HITS_W-1:0] m_cnt_hits,
    output wire [          `LROC_BCNT_W-1:0] m_cnt_bcnt,
    output wire                              m_cnt_orbit,
    output wire                              m_cnt_mreset
);

  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PH_ONE = 1;

  // The periphery reset is asserted in the first cycle and is free after it.
  // The phase takes the next-state rule of lroc_phase on the same reset, with
  // its crossing edge left free: 0 under reset, 1 after a crossing edge, and
  // otherwise counting up to 9 and wrapping to 0. The BCR input is free in
  // every phase.
  reg                      started_reg = 1'b0;
  reg  [`LROC_PHASE_W-1:0] phase_reg;
  wire                     rst_per;

  assign rst_per = rst_in | ~started_reg;

  always @(posedge clk_per) begin
    started_reg <= 1'b1;
    if (rst_per) phase_reg <= {`LROC_PHASE_W{1'b0}};
    else if (bx_edge) phase_reg <= PH_ONE;
    else if (phase_reg >= PH_LAST) phase_reg <= {`LROC_PHASE_W{1'b0}};
    else phase_reg <= phase_reg + PH_ONE;
  end

  lroc_lumi_sum #(
      .N_COL(N_COL)
  ) u_sum (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .rst_bx_per   (rst_bx_per),
      .bx_phase     (phase_reg),
      .col_hits     (col_hits),
      .bcnt         (bcnt),
      .bcr          (bcr),
      .orbit_written(orbit_written),
      .m_cnt_valid  (m_cnt_valid),
      .m_cnt_hits   (m_cnt_hits),
      .m_cnt_bcnt   (m_cnt_bcnt),
      .m_cnt_orbit  (m_cnt_orbit),
      .m_cnt_mreset (m_cnt_mreset)
  );

endmodule
