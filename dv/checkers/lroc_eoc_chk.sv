// =============================================================================
// lroc_eoc_chk.sv : occupancy and handshake checks for lroc_eoc
// =============================================================================
`include "lroc_defs.vh"

module lroc_eoc_chk (
    input wire                        clk_bx,
    input wire                        clk_per,
    input wire                        rst_any_bx,
    input wire                        rst_any_per,
    input wire [  `LROC_EOC_HIT_AW:0] hit_wr_ptr,
    input wire [  `LROC_EOC_HIT_AW:0] hit_rd_ptr,
    input wire [   `LROC_EOC_MK_AW:0] mk_wr_ptr,
    input wire [   `LROC_EOC_MK_AW:0] mk_rd_ptr,
    input wire                        s_hit_valid,
    input wire                        s_hit_ready,
    input wire                        s_mk_valid,
    input wire                        s_mk_ready,
    input wire                        m_hit_valid,
    input wire [`LROC_HIT_WORD_W-1:0] m_hit_data,
    input wire                        m_hit_ready,
    input wire                        m_mk_valid,
    input wire [  `LROC_MARKER_W-1:0] m_mk_data,
    input wire                        m_mk_ready
);

  localparam HIT_AW = `LROC_EOC_HIT_AW;
  localparam MK_AW = `LROC_EOC_MK_AW;
  localparam [HIT_AW:0] HIT_DEPTH = `LROC_EOC_HIT_DEPTH;
  localparam [MK_AW:0] MK_DEPTH = `LROC_EOC_MK_DEPTH;

  wire            in_reset;
  wire [HIT_AW:0] hit_level;
  wire [ MK_AW:0] mk_level;

  assign in_reset  = rst_any_bx | rst_any_per;
  assign hit_level = hit_wr_ptr - hit_rd_ptr;
  assign mk_level  = mk_wr_ptr - mk_rd_ptr;

  // ---------------------------------------------------------------------------
  // Read side history
  // ---------------------------------------------------------------------------
  reg                        hit_hold_reg;
  reg [`LROC_HIT_WORD_W-1:0] hit_data_reg;
  reg                        mk_hold_reg;
  reg [  `LROC_MARKER_W-1:0] mk_data_reg;

  always @(posedge clk_per) begin
    if (in_reset) begin
      hit_hold_reg <= 1'b0;
      mk_hold_reg  <= 1'b0;
    end else begin
      hit_hold_reg <= m_hit_valid & ~m_hit_ready;
      mk_hold_reg  <= m_mk_valid & ~m_mk_ready;
    end
    hit_data_reg <= m_hit_data;
    mk_data_reg  <= m_mk_data;
  end

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks of each clock start one
  // cycle after its first reset. The disable condition is read after the
  // edge's own updates, which is why the flags are delayed once more. The
  // flags take an initial value so that they are clear before the first edge.
  /* verilator lint_off PROCASSINIT */
  reg  per_reset_seen = 1'b0;
  reg  per_reset_done = 1'b0;
  reg  bx_reset_seen = 1'b0;
  reg  bx_reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */
  wire per_check_off;
  wire bx_check_off;

  always @(posedge clk_per) begin
    if (in_reset) per_reset_seen <= 1'b1;
    per_reset_done <= per_reset_seen;
  end

  always @(posedge clk_bx) begin
    if (rst_any_bx) bx_reset_seen <= 1'b1;
    bx_reset_done <= bx_reset_seen;
  end

  assign per_check_off = in_reset | ~per_reset_done;
  assign bx_check_off  = rst_any_bx | ~bx_reset_done;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A level above the depth means an overflow, or an underflow that carried
  // the read pointer past the write pointer.
`ifdef FORMAL
  always @(posedge clk_per) begin
    if (!in_reset) begin
      assert (hit_level <= HIT_DEPTH);
      assert (mk_level <= MK_DEPTH);
      assert (!hit_hold_reg || (m_hit_valid && (m_hit_data == hit_data_reg)));
      assert (!mk_hold_reg || (m_mk_valid && (m_mk_data == mk_data_reg)));
    end else begin
      assert (!m_hit_valid && !m_mk_valid);
    end
  end

  always @(posedge clk_bx) begin
    if (!rst_any_bx) begin
      assert (!(s_hit_valid && s_hit_ready) || (hit_level < HIT_DEPTH));
      assert (!(s_mk_valid && s_mk_ready) || (mk_level < MK_DEPTH));
    end
  end
`else
  a_hit_level :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_level <= HIT_DEPTH)
  else $error("hit FIFO overflow or underflow");

  a_mk_level :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_level <= MK_DEPTH)
  else $error("marker queue overflow or underflow");

  a_hit_hold :
  assert property (@(posedge clk_per) disable iff (per_check_off)
      !hit_hold_reg || (m_hit_valid && (m_hit_data == hit_data_reg)))
  else $error("hit head word changed or vanished before it was taken");

  a_mk_hold :
  assert property (@(posedge clk_per) disable iff (per_check_off)
      !mk_hold_reg || (m_mk_valid && (m_mk_data == mk_data_reg)))
  else $error("marker head changed or vanished before it was taken");

  a_empty_in_reset :
  assert property (@(posedge clk_per) disable iff (!per_reset_done)
      !in_reset || (!m_hit_valid && !m_mk_valid))
  else $error("read side not empty during a reset");

  a_hit_write_room :
  assert property (@(posedge clk_bx) disable iff (bx_check_off)
      !(s_hit_valid && s_hit_ready) || (hit_level < HIT_DEPTH))
  else $error("hit word accepted by a full FIFO");

  a_mk_write_room :
  assert property (@(posedge clk_bx) disable iff (bx_check_off)
      !(s_mk_valid && s_mk_ready) || (mk_level < MK_DEPTH))
  else $error("marker accepted by a full queue");
`endif

endmodule

bind lroc_eoc lroc_eoc_chk u_eoc_chk (
    .clk_bx     (clk_bx),
    .clk_per    (clk_per),
    .rst_any_bx (rst_any_bx),
    .rst_any_per(rst_any_per),
    .hit_wr_ptr (hit_wr_ptr_reg),
    .hit_rd_ptr (hit_rd_ptr_reg),
    .mk_wr_ptr  (mk_wr_ptr_reg),
    .mk_rd_ptr  (mk_rd_ptr_reg),
    .s_hit_valid(s_hit_valid),
    .s_hit_ready(s_hit_ready),
    .s_mk_valid (s_mk_valid),
    .s_mk_ready (s_mk_ready),
    .m_hit_valid(m_hit_valid),
    .m_hit_data (m_hit_data),
    .m_hit_ready(m_hit_ready),
    .m_mk_valid (m_mk_valid),
    .m_mk_data  (m_mk_data),
    .m_mk_ready (m_mk_ready)
);
