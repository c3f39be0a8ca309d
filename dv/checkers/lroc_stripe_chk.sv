// =============================================================================
// lroc_stripe_chk.sv : lane dealing checks for lroc_stripe
// =============================================================================
`include "lroc_defs.vh"

module lroc_stripe_chk (
    input wire                        clk_per,
    input wire                        rst_per,
    input wire [`LROC_LANE_CNT_W-1:0] cfg_lanes,
    input wire                        s_block_valid,
    input wire                        s_block_ready,
    input wire [     `LROC_LANES-1:0] m_lane_valid
);

  wire                   deal;
  reg  [`LROC_LANES-1:0] active;

  assign deal = s_block_valid & s_block_ready;

  always @* begin
    for (int lane = 0; lane < `LROC_LANES; lane++) active[lane] = (lane <= int'(cfg_lanes));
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

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  a_lane_one :
  assert property (@(posedge clk_per) disable iff (check_off) $onehot0(m_lane_valid))
  else $error("data block offered to two lanes");

  a_lane_active :
  assert property (@(posedge clk_per) disable iff (check_off) (m_lane_valid & ~active) == '0)
  else $error("data block offered to an inactive lane");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_lanes_1 :
  cover property (@(posedge clk_per) disable iff (check_off) deal && (cfg_lanes == 2'd0));

  c_lanes_2 :
  cover property (@(posedge clk_per) disable iff (check_off) deal && (cfg_lanes == 2'd1));

  c_lanes_3 :
  cover property (@(posedge clk_per) disable iff (check_off) deal && (cfg_lanes == 2'd2));

  c_lanes_4 :
  cover property (@(posedge clk_per) disable iff (check_off) deal && (cfg_lanes == 2'd3));
`endif

endmodule

bind lroc_stripe lroc_stripe_chk u_stripe_chk (
    .clk_per      (clk_per),
    .rst_per      (rst_per),
    .cfg_lanes    (cfg_lanes),
    .s_block_valid(s_block_valid),
    .s_block_ready(s_block_ready),
    .m_lane_valid (m_lane_valid)
);
