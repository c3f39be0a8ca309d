// =============================================================================
// lroc_eoc_eqtop.sv : end-of-column FIFO with forced first resets
// =============================================================================
`include "lroc_defs.vh"

module lroc_eoc_eqtop (
    input  wire                        clk_bx,
    input  wire                        clk_per,
    input  wire                        rst_bx_in,
    input  wire                        rst_per_in,
    input  wire                        s_hit_valid,
    input  wire [`LROC_HIT_WORD_W-1:0] s_hit_data,
    output wire                        s_hit_ready,
    input  wire                        s_mk_valid,
    input  wire [  `LROC_MARKER_W-1:0] s_mk_data,
    output wire                        s_mk_ready,
    output wire                        m_hit_valid,
    output wire [`LROC_HIT_WORD_W-1:0] m_hit_shown,
    input  wire                        m_hit_ready,
    output wire                        m_mk_valid,
    output wire [  `LROC_MARKER_W-1:0] m_mk_shown,
    input  wire                        m_mk_ready
);

  // Each reset is asserted until the first edge of its clock. The clocks are
  // left free, which covers every ratio and phase of the two. Head data is
  // compared only while it is valid, because the RAMs take no reset.
  reg                         started_bx_reg = 1'b0;
  reg                         started_per_reg = 1'b0;
  wire [`LROC_HIT_WORD_W-1:0] m_hit_data;
  wire [  `LROC_MARKER_W-1:0] m_mk_data;

  always @(posedge clk_bx) started_bx_reg <= 1'b1;
  always @(posedge clk_per) started_per_reg <= 1'b1;

  lroc_eoc u_eoc (
      .clk_bx     (clk_bx),
      .clk_per    (clk_per),
      .rst_any_bx (rst_bx_in | ~started_bx_reg),
      .rst_any_per(rst_per_in | ~started_per_reg),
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

  assign m_hit_shown = m_hit_valid ? m_hit_data : {`LROC_HIT_WORD_W{1'b0}};
  assign m_mk_shown  = m_mk_valid ? m_mk_data : {`LROC_MARKER_W{1'b0}};

endmodule
