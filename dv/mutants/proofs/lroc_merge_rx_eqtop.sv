// =============================================================================
// lroc_merge_rx_eqtop.sv : merging receiver with a crossing-aligned reset
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge_rx_eqtop (
    input  wire                                  clk_per,
    input  wire                                  rst_in,
    input  wire [             `LROC_PHASE_W-1:0] phase_start,
    input  wire [              `LROC_LANE_W-1:0] merge_i,
    input  wire [           `LROC_CHIP_ID_W-1:0] chip_id,
    output wire                                  locked_seen,
    output wire                                  m_blk_valid,
    output wire [`LROC_SYNC_W+`LROC_BLOCK_W-1:0] m_blk_block,
    output wire                                  m_blk_forward,
    output wire                                  m_blk_idle,
    output wire [         `LROC_BRK_CAUSE_W-1:0] m_blk_cause,
    output wire                                  ev_header,
    output wire                                  ev_type,
    output wire                                  ev_own,
    output wire                                  ev_lock
);

  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PH_ONE = 1;

  // The phase starts at any count and then runs 0 to 9. The periphery reset
  // changes only at a crossing edge and is asserted in the first crossing,
  // as the reset unit guarantees.
  reg                      started_reg = 1'b0;
  reg                      rst_per_reg = 1'b1;
  reg  [`LROC_PHASE_W-1:0] phase_reg;
  wire [`LROC_PHASE_W-1:0] phase;
  wire                     edge_next;
  wire                     locked;

  assign phase = started_reg ? phase_reg : (phase_start > PH_LAST ? PH_LAST : phase_start);
  assign edge_next = (phase == PH_LAST);

  always @(posedge clk_per) begin
    started_reg <= 1'b1;
    phase_reg   <= edge_next ? {`LROC_PHASE_W{1'b0}} : phase + PH_ONE;
    if (edge_next) rst_per_reg <= rst_in;
  end

  lroc_merge_rx u_rx (
      .clk_per      (clk_per),
      .rst_per      (rst_per_reg),
      .bx_phase     (phase),
      .merge_i      (merge_i),
      .chip_id      (chip_id),
      .locked       (locked),
      .m_blk_valid  (m_blk_valid),
      .m_blk_block  (m_blk_block),
      .m_blk_forward(m_blk_forward),
      .m_blk_idle   (m_blk_idle),
      .m_blk_cause  (m_blk_cause),
      .ev_header    (ev_header),
      .ev_type      (ev_type),
      .ev_own       (ev_own),
      .ev_lock      (ev_lock)
  );

  // The lock is shown one cycle late, so that the lock register itself can be
  // left unmatched.
  reg locked_seen_reg = 1'b0;

  always @(posedge clk_per) locked_seen_reg <= locked;

  assign locked_seen = locked_seen_reg;

endmodule
