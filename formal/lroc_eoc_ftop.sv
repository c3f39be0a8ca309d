// =============================================================================
// lroc_eoc_ftop.sv : end-of-column FIFO with both clocks formed
// =============================================================================
`include "lroc_defs.vh"

module lroc_eoc_ftop (
    (* gclk *) input wire                        gclk,
               input wire                        bx_pick,
               input wire                        rst_in,
               input wire                        s_hit_valid,
               input wire [`LROC_HIT_WORD_W-1:0] s_hit_data,
               input wire                        s_mk_valid,
               input wire [  `LROC_MARKER_W-1:0] s_mk_data,
               input wire                        m_hit_ready,
               input wire                        m_mk_ready
);

  // ---------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------
  // clk_per toggles on every global step. clk_bx rises only with clk_per, on
  // any choice of its rising edges, so every ratio and an uneven crossing are
  // covered. Both resets come from one clk_bx flop, as in lroc_rst, and are
  // asserted in the first crossing.
  reg clk_per_reg = 1'b0;
  reg clk_bx_reg = 1'b0;
  reg rst_reg = 1'b1;

  always @(posedge gclk) begin
    clk_per_reg <= ~clk_per_reg;
    clk_bx_reg  <= ~clk_per_reg & bx_pick;
  end

  always @(posedge clk_bx_reg) rst_reg <= rst_in;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  wire                        s_hit_ready;
  wire                        s_mk_ready;
  wire                        m_hit_valid;
  wire [`LROC_HIT_WORD_W-1:0] m_hit_data;
  wire                        m_mk_valid;
  wire [  `LROC_MARKER_W-1:0] m_mk_data;

  lroc_eoc u_eoc (
      .clk_bx     (clk_bx_reg),
      .clk_per    (clk_per_reg),
      .rst_any_bx (rst_reg),
      .rst_any_per(rst_reg),
      .s_hit_valid(s_hit_valid),
      .s_hit_data (s_hit_data),
      .s_hit_ready(s_hit_ready),
      .s_mk_valid (s_mk_valid),
      .s_mk_data  (s_mk_data),
      .s_mk_ready (s_mk_ready),
      .m_hit_valid(m_hit_valid),
      .m_hit_data (m_hit_data),
      .m_hit_ready(m_hit_ready),
      .m_mk_valid (m_mk_valid),
      .m_mk_data  (m_mk_data),
      .m_mk_ready (m_mk_ready)
  );

endmodule
