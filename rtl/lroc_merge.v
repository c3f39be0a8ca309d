// =============================================================================
// lroc_merge.v : merging input, forwarding queue and counters
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge (
    input  wire                       clk_per,
    input  wire                       rst_per,
    input  wire [  `LROC_PHASE_W-1:0] bx_phase,
    input  wire [   `LROC_LANE_W-1:0] merge_i,
    input  wire [`LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                       forward,
    input  wire                       cnt_clear,
    output wire                       locked,
    output wire                       m_fwd_valid,
    output wire [  `LROC_FRAME_W-1:0] m_fwd_block,
    input  wire                       m_fwd_ready,
    output wire [    `LROC_CNT_W-1:0] cnt_header,
    output wire [    `LROC_CNT_W-1:0] cnt_type,
    output wire [    `LROC_CNT_W-1:0] cnt_own,
    output wire [    `LROC_CNT_W-1:0] cnt_lock,
    output wire [    `LROC_CNT_W-1:0] cnt_full
);

  localparam FRAME_W = `LROC_SYNC_W + `LROC_BLOCK_W;
  localparam CAUSE_W = `LROC_BRK_CAUSE_W;
  localparam CNT_W = `LROC_CNT_W;
  localparam EVENTS = 5;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Receiver
  // ---------------------------------------------------------------------------
  wire               blk_valid;
  wire [FRAME_W-1:0] blk_block;
  wire               blk_forward;
  wire               blk_idle;
  wire [CAUSE_W-1:0] blk_cause;
  wire               ev_header;
  wire               ev_type;
  wire               ev_own;
  wire               ev_lock;
  wire               ev_full;

  lroc_merge_rx u_rx (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .bx_phase     (bx_phase),
      .merge_i      (merge_i),
      .chip_id      (chip_id),
      .locked       (locked),
      .m_blk_valid  (blk_valid),
      .m_blk_block  (blk_block),
      .m_blk_forward(blk_forward),
      .m_blk_idle   (blk_idle),
      .m_blk_cause  (blk_cause),
      .ev_header    (ev_header),
      .ev_type      (ev_type),
      .ev_own       (ev_own),
      .ev_lock      (ev_lock)
  );

  // ---------------------------------------------------------------------------
  // Forwarding queue
  // ---------------------------------------------------------------------------
  lroc_merge_queue u_queue (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .bx_phase     (bx_phase),
      .chip_id      (chip_id),
      .forward      (forward),
      .s_blk_valid  (blk_valid),
      .s_blk_block  (blk_block),
      .s_blk_forward(blk_forward),
      .s_blk_idle   (blk_idle),
      .s_blk_cause  (blk_cause),
      .m_fwd_valid  (m_fwd_valid),
      .m_fwd_block  (m_fwd_block),
      .m_fwd_ready  (m_fwd_ready),
      .ev_full      (ev_full)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  wire [      EVENTS-1:0] events;
  wire [EVENTS*CNT_W-1:0] count_flat;

  assign events = {ev_full, ev_lock, ev_own, ev_type, ev_header};

  genvar idx;
  generate
    for (idx = 0; idx < EVENTS; idx = idx + 1) begin : g_count
      reg [CNT_W-1:0] count_reg;

      always @(posedge clk_per) begin
        if (rst_per || cnt_clear) count_reg <= {CNT_W{1'b0}};
        else if (events[idx] && (count_reg != CNT_MAX)) count_reg <= count_reg + 1'b1;
      end

      assign count_flat[idx*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  assign cnt_header = count_flat[0*CNT_W+:CNT_W];
  assign cnt_type   = count_flat[1*CNT_W+:CNT_W];
  assign cnt_own    = count_flat[2*CNT_W+:CNT_W];
  assign cnt_lock   = count_flat[3*CNT_W+:CNT_W];
  assign cnt_full   = count_flat[4*CNT_W+:CNT_W];

endmodule
