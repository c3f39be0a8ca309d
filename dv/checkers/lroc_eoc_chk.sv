// =============================================================================
// lroc_eoc_chk.sv : occupancy, handshake and order checks for lroc_eoc
// =============================================================================
`include "lroc_defs.vh"

module lroc_eoc_chk (
    input wire                        clk_bx,
    input wire                        clk_per,
    input wire                        rst_any_bx,
    input wire                        rst_any_per,
    input wire                        read_block,
    input wire [  `LROC_EOC_HIT_AW:0] hit_wr_ptr,
    input wire [  `LROC_EOC_HIT_AW:0] hit_rd_ptr,
    input wire [  `LROC_EOC_HIT_AW:0] hit_rd_seen,
    input wire [   `LROC_EOC_MK_AW:0] mk_wr_ptr,
    input wire [   `LROC_EOC_MK_AW:0] mk_rd_ptr,
    input wire [   `LROC_EOC_MK_AW:0] mk_rd_seen,
    input wire [`LROC_HIT_WORD_W-1:0] hit_mem    [`LROC_EOC_HIT_DEPTH],
    input wire [  `LROC_MARKER_W-1:0] mk_mem     [ `LROC_EOC_MK_DEPTH],
    input wire                        s_hit_valid,
    input wire [`LROC_HIT_WORD_W-1:0] s_hit_data,
    input wire                        s_hit_ready,
    input wire                        s_mk_valid,
    input wire [  `LROC_MARKER_W-1:0] s_mk_data,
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
  // Tracked hit word and marker
  // ---------------------------------------------------------------------------
  // Words are counted in and out, and one word of each kind is tracked by its
  // data and by the count of words ahead of it. The formal tools pick the
  // tracked word freely, and the simulators track the next word written each
  // time the last one has left. A word is picked in clk_bx and followed in
  // clk_per, which takes it over at the first clk_per edge after the pick,
  // before the word can reach the head. Counts carry two bits more than the
  // pointers, so a difference of two counts keeps its sign.
  localparam HIT_CW = HIT_AW + 3;
  localparam MK_CW = MK_AW + 3;
  localparam [HIT_CW-1:0] HIT_CNT_ONE = 1;
  localparam [MK_CW-1:0] MK_CNT_ONE = 1;
  localparam [HIT_CW-1:0] HIT_CNT_ZERO = 0;
  localparam [MK_CW-1:0] MK_CNT_ZERO = 0;
  localparam [HIT_CW-1:0] HIT_HELD_MAX = {2'b00, HIT_DEPTH} + HIT_CNT_ONE;
  localparam [MK_CW-1:0] MK_HELD_MAX = {2'b00, MK_DEPTH} + MK_CNT_ONE;

`ifdef FORMAL
  (* anyseq *)wire hit_pick;
  (* anyseq *)wire mk_pick;
`else
  wire hit_pick = 1'b1;
  wire mk_pick = 1'b1;
`endif

  wire              hit_push;
  wire              hit_pop;
  wire              mk_push;
  wire              mk_pop;
  wire [HIT_CW-1:0] hit_held;
  wire [ MK_CW-1:0] mk_held;

  assign hit_push = s_hit_valid & s_hit_ready;
  assign hit_pop  = m_hit_valid & m_hit_ready;
  assign mk_push  = s_mk_valid & s_mk_ready;
  assign mk_pop   = m_mk_valid & m_mk_ready;

  // write side, and the pick
  reg [          HIT_CW-1:0] hit_in_reg;
  reg [           MK_CW-1:0] mk_in_reg;
  reg                        hit_track_reg;
  reg                        hit_flip_reg;
  reg [          HIT_CW-1:0] hit_pos_reg;
  reg [`LROC_HIT_WORD_W-1:0] hit_word_reg;
  reg                        mk_track_reg;
  reg                        mk_flip_reg;
  reg [           MK_CW-1:0] mk_pos_reg;
  reg [  `LROC_MARKER_W-1:0] mk_word_reg;
  reg [          HIT_CW-1:0] mk_hits_reg;
  reg                        hit_gone_reg;
  reg                        mk_gone_reg;
  reg                        hit_seen_reg;
  reg                        mk_seen_reg;

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      hit_in_reg    <= HIT_CNT_ZERO;
      mk_in_reg     <= MK_CNT_ZERO;
      hit_track_reg <= 1'b0;
      hit_flip_reg  <= 1'b0;
      mk_track_reg  <= 1'b0;
      mk_flip_reg   <= 1'b0;
    end else begin
      if (hit_push) hit_in_reg <= hit_in_reg + HIT_CNT_ONE;
      if (mk_push) mk_in_reg <= mk_in_reg + MK_CNT_ONE;

      if (hit_track_reg && hit_gone_reg && (hit_seen_reg == hit_flip_reg)) begin
        hit_track_reg <= 1'b0;
      end else if (!hit_track_reg && hit_push && hit_pick) begin
        hit_track_reg <= 1'b1;
        hit_flip_reg  <= ~hit_flip_reg;
        hit_pos_reg   <= hit_in_reg;
        hit_word_reg  <= s_hit_data;
      end

      // a hit written in the marker's own crossing counts as before it
      if (mk_track_reg && mk_gone_reg && (mk_seen_reg == mk_flip_reg)) begin
        mk_track_reg <= 1'b0;
      end else if (!mk_track_reg && mk_push && mk_pick) begin
        mk_track_reg <= 1'b1;
        mk_flip_reg  <= ~mk_flip_reg;
        mk_pos_reg   <= mk_in_reg;
        mk_word_reg  <= s_mk_data;
        mk_hits_reg  <= hit_in_reg + {{(HIT_CW - 1) {1'b0}}, hit_push};
      end
    end
  end

  // read side
  reg  [HIT_CW-1:0] hit_out_reg;
  reg  [ MK_CW-1:0] mk_out_reg;
  reg  [HIT_CW-1:0] hit_ahead_reg;
  reg  [ MK_CW-1:0] mk_ahead_reg;
  reg  [HIT_CW-1:0] mk_before_reg;
  wire              hit_follow;
  wire              mk_follow;
  wire              hit_at_head;
  wire              mk_at_head;

  assign hit_follow  = hit_track_reg & (hit_seen_reg == hit_flip_reg) & ~hit_gone_reg;
  assign mk_follow   = mk_track_reg & (mk_seen_reg == mk_flip_reg) & ~mk_gone_reg;
  assign hit_at_head = hit_follow & (hit_ahead_reg == HIT_CNT_ZERO);
  assign mk_at_head  = mk_follow & (mk_ahead_reg == MK_CNT_ZERO);

  always @(posedge clk_per) begin
    if (in_reset) begin
      hit_out_reg  <= HIT_CNT_ZERO;
      mk_out_reg   <= MK_CNT_ZERO;
      hit_seen_reg <= 1'b0;
      hit_gone_reg <= 1'b0;
      mk_seen_reg  <= 1'b0;
      mk_gone_reg  <= 1'b0;
    end else begin
      if (hit_pop) hit_out_reg <= hit_out_reg + HIT_CNT_ONE;
      if (mk_pop) mk_out_reg <= mk_out_reg + MK_CNT_ONE;

      if (hit_track_reg && (hit_seen_reg != hit_flip_reg)) begin
        hit_seen_reg  <= hit_flip_reg;
        hit_gone_reg  <= 1'b0;
        hit_ahead_reg <= hit_pos_reg - hit_out_reg - {{(HIT_CW - 1) {1'b0}}, hit_pop};
      end else if (hit_follow && hit_pop) begin
        if (hit_at_head) hit_gone_reg <= 1'b1;
        else hit_ahead_reg <= hit_ahead_reg - HIT_CNT_ONE;
      end

      if (mk_track_reg && (mk_seen_reg != mk_flip_reg)) begin
        mk_seen_reg   <= mk_flip_reg;
        mk_gone_reg   <= 1'b0;
        mk_ahead_reg  <= mk_pos_reg - mk_out_reg - {{(MK_CW - 1) {1'b0}}, mk_pop};
        mk_before_reg <= mk_hits_reg - hit_out_reg - {{(HIT_CW - 1) {1'b0}}, hit_pop};
      end else begin
        if (mk_follow && mk_pop) begin
          if (mk_at_head) mk_gone_reg <= 1'b1;
          else mk_ahead_reg <= mk_ahead_reg - MK_CNT_ONE;
        end
        if (mk_follow && hit_pop && (mk_before_reg != HIT_CNT_ZERO)) begin
          mk_before_reg <= mk_before_reg - HIT_CNT_ONE;
        end
      end
    end
  end

  // held words not offered for a whole cycle
  reg hit_idle_reg;
  reg mk_idle_reg;

  assign hit_held = hit_in_reg - hit_out_reg;
  assign mk_held  = mk_in_reg - mk_out_reg;

  always @(posedge clk_per) begin
    hit_idle_reg <= ~in_reset & (hit_held != HIT_CNT_ZERO) & ~m_hit_valid;
    mk_idle_reg  <= ~in_reset & (mk_held != MK_CNT_ZERO) & ~m_mk_valid;
  end

  // Order holds when the word offered with no word ahead of it is the tracked
  // word. A word lost, repeated or added shifts the later words, so the count
  // and order checks together find it.
  wire hit_order_ok;
  wire hit_count_ok;
  wire hit_offer_ok;
  wire mk_order_ok;
  wire mk_count_ok;
  wire mk_offer_ok;
  wire mk_after_ok;

  assign hit_order_ok = ~(hit_at_head & m_hit_valid) | (m_hit_data == hit_word_reg);
  assign hit_count_ok = ~hit_held[HIT_CW-1] & (hit_held <= HIT_HELD_MAX);
  assign hit_offer_ok = ~(hit_idle_reg & (hit_held != HIT_CNT_ZERO) & ~m_hit_valid);
  assign mk_order_ok  = ~(mk_at_head & m_mk_valid) | (m_mk_data == mk_word_reg);
  assign mk_count_ok  = ~mk_held[MK_CW-1] & (mk_held <= MK_HELD_MAX);
  assign mk_offer_ok  = ~(mk_idle_reg & (mk_held != MK_CNT_ZERO) & ~m_mk_valid);

  // a marker is offered only while every hit written before it is offered
  assign mk_after_ok  = ~(mk_at_head & m_mk_valid & (mk_before_reg != HIT_CNT_ZERO)) | m_hit_valid;

  // Helpers for induction. The counts match the pointers, with the head word
  // counted as read by the pointer and as held by the counts.
  wire [HIT_AW:0] hit_loaded;
  wire [ MK_AW:0] mk_loaded;
  wire            hit_ptr_ok;
  wire            mk_ptr_ok;
  wire            mk_before_ok;

  assign hit_loaded   = hit_out_reg[HIT_AW:0] + {{HIT_AW{1'b0}}, m_hit_valid};
  assign mk_loaded    = mk_out_reg[MK_AW:0] + {{MK_AW{1'b0}}, m_mk_valid};
  assign hit_ptr_ok   = (hit_in_reg[HIT_AW:0] == hit_wr_ptr) & (hit_loaded == hit_rd_ptr);
  assign mk_ptr_ok    = (mk_in_reg[MK_AW:0] == mk_wr_ptr) & (mk_loaded == mk_rd_ptr);
  assign mk_before_ok = ~mk_follow | (mk_before_reg <= hit_held);

  // A tracked word not yet in the head register stays in its RAM slot. Until
  // the read side takes it over, the word is the last one written.
  wire hit_taking;
  wire mk_taking;
  wire hit_place_ok;
  wire mk_place_ok;
  wire hit_slot_ok;
  wire mk_slot_ok;

  assign hit_taking = hit_track_reg & (hit_seen_reg != hit_flip_reg);
  assign mk_taking = mk_track_reg & (mk_seen_reg != mk_flip_reg);
  assign hit_place_ok = (hit_track_reg | (hit_seen_reg == hit_flip_reg)) &
      (~hit_taking | (((hit_in_reg - hit_pos_reg) == HIT_CNT_ONE) &
      ((hit_pos_reg - hit_out_reg) < hit_held) &
      ~(m_hit_valid & (hit_pos_reg == hit_out_reg)))) &
      (~hit_follow | (((hit_pos_reg - hit_out_reg) == hit_ahead_reg) & (hit_ahead_reg < hit_held)));
  assign mk_place_ok = (mk_track_reg | (mk_seen_reg == mk_flip_reg)) &
      (~mk_taking | (((mk_in_reg - mk_pos_reg) == MK_CNT_ONE) &
      ((mk_pos_reg - mk_out_reg) < mk_held) & ~(m_mk_valid & (mk_pos_reg == mk_out_reg)) &
      (mk_hits_reg == hit_in_reg))) &
      (~mk_follow | (((mk_pos_reg - mk_out_reg) == mk_ahead_reg) & (mk_ahead_reg < mk_held)));
  assign hit_slot_ok = ~(hit_taking | hit_follow) | (hit_at_head & m_hit_valid) |
      (hit_mem[hit_pos_reg[HIT_AW-1:0]] == hit_word_reg);
  assign mk_slot_ok = ~(mk_taking | mk_follow) | (mk_at_head & m_mk_valid) |
      (mk_mem[mk_pos_reg[MK_AW-1:0]] == mk_word_reg);

  // the captured read pointer lags the read pointer, never the write pointer
  wire [HIT_AW:0] hit_lag;
  wire [ MK_AW:0] mk_lag;
  wire            hit_seen_ok;
  wire            mk_seen_ok;

  assign hit_lag     = hit_wr_ptr - hit_rd_seen;
  assign mk_lag      = mk_wr_ptr - mk_rd_seen;
  assign hit_seen_ok = (hit_lag <= HIT_DEPTH) & ((hit_rd_ptr - hit_rd_seen) <= hit_lag);
  assign mk_seen_ok  = (mk_lag <= MK_DEPTH) & ((mk_rd_ptr - mk_rd_seen) <= mk_lag);

  // The read side leaves reset one clk_per cycle after the reset inputs, and
  // in that cycle the FIFO and the counts still hold their reset values.
  wire read_block_ok;

  assign read_block_ok = ~read_block | in_reset |
      ((hit_wr_ptr == {(HIT_AW + 1) {1'b0}}) & (hit_rd_ptr == {(HIT_AW + 1) {1'b0}}) &
      (hit_rd_seen == {(HIT_AW + 1) {1'b0}}) & (mk_wr_ptr == {(MK_AW + 1) {1'b0}}) &
      (mk_rd_ptr == {(MK_AW + 1) {1'b0}}) & (mk_rd_seen == {(MK_AW + 1) {1'b0}}) &
      (hit_in_reg == HIT_CNT_ZERO) & (hit_out_reg == HIT_CNT_ZERO) &
      (mk_in_reg == MK_CNT_ZERO) & (mk_out_reg == MK_CNT_ZERO) &
      ~hit_track_reg & ~mk_track_reg & ~hit_idle_reg & ~mk_idle_reg & ~hit_hold_reg & ~mk_hold_reg);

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

  always @* begin
    if (!in_reset) begin
      f_hit_order : assert (hit_order_ok);
      f_hit_count : assert (hit_count_ok);
      f_hit_offer : assert (hit_offer_ok);
      f_mk_order : assert (mk_order_ok);
      f_mk_count : assert (mk_count_ok);
      f_mk_offer : assert (mk_offer_ok);
      f_mk_after : assert (mk_after_ok);
      f_hit_ptr : assert (hit_ptr_ok);
      f_mk_ptr : assert (mk_ptr_ok);
      f_mk_before : assert (mk_before_ok);
      f_hit_seen : assert (hit_seen_ok);
      f_mk_seen : assert (mk_seen_ok);
      f_hit_place : assert (hit_place_ok);
      f_mk_place : assert (mk_place_ok);
      f_hit_slot : assert (hit_slot_ok);
      f_mk_slot : assert (mk_slot_ok);
      f_read_block : assert (read_block_ok);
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

  a_hit_order :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_order_ok)
  else $error("hit word offered out of order or changed");

  a_hit_count :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_count_ok)
  else $error("more hit words read than written, or more held than fit");

  a_hit_offer :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_offer_ok)
  else $error("held hit word not offered for two cycles");

  a_mk_order :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_order_ok)
  else $error("marker offered out of order or changed");

  a_mk_count :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_count_ok)
  else $error("more markers read than written, or more held than fit");

  a_mk_offer :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_offer_ok)
  else $error("held marker not offered for two cycles");

  a_mk_after :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_after_ok)
  else $error("marker offered while a hit written before it is not");

  a_hit_ptr :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_ptr_ok)
  else $error("hit counts differ from the FIFO pointers");

  a_mk_ptr :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_ptr_ok)
  else $error("marker counts differ from the queue pointers");

  a_mk_before :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_before_ok)
  else $error("tracked marker waits for more hits than are held");

  a_hit_seen :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_seen_ok)
  else $error("captured hit read pointer outside the FIFO");

  a_mk_seen :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_seen_ok)
  else $error("captured marker read pointer outside the queue");

  a_hit_place :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_place_ok)
  else $error("tracked hit word out of place in the counts");

  a_mk_place :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_place_ok)
  else $error("tracked marker out of place in the counts");

  a_hit_slot :
  assert property (@(posedge clk_per) disable iff (per_check_off) hit_slot_ok)
  else $error("tracked hit word changed in the RAM");

  a_mk_slot :
  assert property (@(posedge clk_per) disable iff (per_check_off) mk_slot_ok)
  else $error("tracked marker changed in the RAM");

  a_read_block :
  assert property (@(posedge clk_per) disable iff (per_check_off) read_block_ok)
  else $error("read side held in reset with words or counts left");
`endif

endmodule

bind lroc_eoc lroc_eoc_chk u_eoc_chk (
    .clk_bx     (clk_bx),
    .clk_per    (clk_per),
    .rst_any_bx (rst_any_bx),
    .rst_any_per(rst_any_per),
    .read_block (read_block),
    .hit_wr_ptr (hit_wr_ptr_reg),
    .hit_rd_ptr (hit_rd_ptr_reg),
    .hit_rd_seen(hit_rd_seen_reg),
    .mk_wr_ptr  (mk_wr_ptr_reg),
    .mk_rd_ptr  (mk_rd_ptr_reg),
    .mk_rd_seen (mk_rd_seen_reg),
    .hit_mem    (u_hit_ram.mem_reg),
    .mk_mem     (u_mk_ram.mem_reg),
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
