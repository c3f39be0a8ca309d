// =============================================================================
// lroc_phase.v : crossing phase counter locked to clk_bx
// =============================================================================
`include "lroc_defs.vh"

module lroc_phase (
    input  wire                     clk_per,
    input  wire                     clk_bx,
    input  wire                     rst_per,
    input  wire                     rst_bx,
    output wire [`LROC_PHASE_W-1:0] bx_phase
);

  // ---------------------------------------------------------------------------
  // Crossing toggle
  // ---------------------------------------------------------------------------
  reg toggle_reg;

  always @(posedge clk_bx) begin
    if (rst_per | rst_bx) toggle_reg <= 1'b0;
    else toggle_reg <= ~toggle_reg;
  end

  // ---------------------------------------------------------------------------
  // Edge detect and phase count
  // ---------------------------------------------------------------------------
  // The toggle changes only at a clk_bx edge, so it differs from its clk_per
  // copy exactly in phase 0. A matrix reset stops the toggle without moving
  // the count, and the periphery reset holds phase 0 until it is released at
  // a crossing edge.
  reg                      toggle_seen_reg;
  reg  [`LROC_PHASE_W-1:0] phase_reg;
  reg  [`LROC_PHASE_W-1:0] phase_next;
  wire                     bx_edge;

  assign bx_edge = toggle_reg ^ toggle_seen_reg;

  always @* begin
    if (bx_edge) phase_next = `LROC_PHASE_W'd1;
    else if (phase_reg >= `LROC_PHASE_LAST) phase_next = {`LROC_PHASE_W{1'b0}};
    else phase_next = phase_reg + `LROC_PHASE_W'd1;
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      toggle_seen_reg <= 1'b0;
      phase_reg       <= {`LROC_PHASE_W{1'b0}};
    end else begin
      toggle_seen_reg <= toggle_reg;
      phase_reg       <= phase_next;
    end
  end

  assign bx_phase = phase_reg;

endmodule
