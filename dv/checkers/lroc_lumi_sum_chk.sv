// =============================================================================
// lroc_lumi_sum_chk.sv : count stream checks for lroc_lumi_sum
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi_sum_chk #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input wire                               clk_per,
    input wire                               rst_per,
    input wire [          `LROC_PHASE_W-1:0] bx_phase,
    input wire [N_COL*`LROC_COL_HITS_W-1:0] col_hits,
    input wire                               m_cnt_valid,
    input wire [    `LROC_MATRIX_HITS_W-1:0] m_cnt_hits,
    input wire [           `LROC_BCNT_W-1:0] m_cnt_bcnt,
    input wire                               m_cnt_orbit,
    input wire                               m_cnt_mreset
);

  localparam COL_W = `LROC_COL_HITS_W;
  localparam integer COL_MAX = `LROC_REGIONS;
  localparam integer MATRIX_MAX_N = `LROC_REGIONS * N_COL;
  localparam [`LROC_MATRIX_HITS_W-1:0] MATRIX_MAX = MATRIX_MAX_N[`LROC_MATRIX_HITS_W-1:0];
  localparam [`LROC_PHASE_W-1:0] PHASE_VALID = `LROC_PHASE_CMD + 4'd1;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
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

  reg [N_COL-1:0] col_over;
  integer col;

  always @* begin
    for (col = 0; col < N_COL; col = col + 1)
    col_over[col] = (col_hits[col*COL_W+:COL_W] > COL_MAX[COL_W-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_valid_phase :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_cnt_valid == (bx_phase == PHASE_VALID))
  else $error("count valid outside phase %0d or missing in it", PHASE_VALID);

  a_stable :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_cnt_valid || $stable({m_cnt_hits, m_cnt_bcnt, m_cnt_orbit, m_cnt_mreset}))
  else $error("count stream changed between two valid cycles");

  a_hits_range :
  assert property (@(posedge clk_per) disable iff (check_off) m_cnt_hits <= MATRIX_MAX)
  else $error("matrix count %0d above %0d", m_cnt_hits, MATRIX_MAX);

  a_col_range :
  assert property (@(posedge clk_per) disable iff (check_off)
      (bx_phase != `LROC_PHASE_COL_COUNT) || (col_over == {N_COL{1'b0}}))
  else $error("column count above %0d", COL_MAX);

endmodule

bind lroc_lumi_sum lroc_lumi_sum_chk #(
    .N_COL(N_COL)
) u_lumi_sum_chk (
    .clk_per     (clk_per),
    .rst_per     (rst_per),
    .bx_phase    (bx_phase),
    .col_hits    (col_hits),
    .m_cnt_valid (m_cnt_valid),
    .m_cnt_hits  (m_cnt_hits),
    .m_cnt_bcnt  (m_cnt_bcnt),
    .m_cnt_orbit (m_cnt_orbit),
    .m_cnt_mreset(m_cnt_mreset)
);
