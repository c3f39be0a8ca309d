// =============================================================================
// lroc_stripe.v : round-robin dealing of data blocks to lanes
// =============================================================================
`include "lroc_defs.vh"

module lroc_stripe (
    input  wire                                 clk_per,
    input  wire                                 rst_per,
    input  wire [         `LROC_LANE_CNT_W-1:0] cfg_lanes,
    input  wire                                 s_block_valid,
    input  wire [            `LROC_BLOCK_W-1:0] s_block_data,
    output wire                                 s_block_ready,
    output wire [              `LROC_LANES-1:0] m_lane_valid,
    output wire [`LROC_LANES*`LROC_BLOCK_W-1:0] m_lane_data,
    input  wire [              `LROC_LANES-1:0] m_lane_ready
);

  integer                        lane;

  reg     [                 1:0] sel_reg;
  reg     [                 1:0] sel_next;
  reg     [`LROC_LANE_CNT_W-1:0] lanes_reg;
  reg     [     `LROC_LANES-1:0] lane_valid;

  wire                           steady;
  wire                           deal;

  // ---------------------------------------------------------------------------
  // Dealing
  // ---------------------------------------------------------------------------
  // Dealing pauses for the cycle in which the lane count changes, so that no
  // block goes to a lane that has just been switched off.
  assign steady        = (lanes_reg == cfg_lanes);
  assign s_block_ready = steady & ~rst_per & m_lane_ready[sel_reg];
  assign deal          = s_block_valid & s_block_ready;

  always @* begin
    for (lane = 0; lane < `LROC_LANES; lane = lane + 1) begin
      lane_valid[lane] = s_block_valid & steady & ~rst_per & (sel_reg == lane[1:0]);
    end

    sel_next = sel_reg;
    if (!steady) begin
      sel_next = 2'd0;
    end else if (deal) begin
      sel_next = (sel_reg == cfg_lanes) ? 2'd0 : sel_reg + 2'd1;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      sel_reg   <= 2'd0;
      lanes_reg <= 2'd0;
    end else begin
      sel_reg   <= sel_next;
      lanes_reg <= cfg_lanes;
    end
  end

  assign m_lane_valid = lane_valid;
  assign m_lane_data  = {`LROC_LANES{s_block_data}};

endmodule
