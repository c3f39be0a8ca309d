// =============================================================================
// lroc_merge_chk.sv : queue, order, gap and counter checks for lroc_merge
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge_chk (
    input wire                                                      clk_per,
    input wire                                                      rst_per,
    input wire [                                 `LROC_PHASE_W-1:0] bx_phase,
    input wire [                               `LROC_CHIP_ID_W-1:0] chip_id,
    input wire                                                      forward,
    input wire                                                      cnt_clear,
    input wire                                                      locked,
    input wire                                                      m_fwd_valid,
    input wire [                    `LROC_SYNC_W+`LROC_BLOCK_W-1:0] m_fwd_block,
    input wire                                                      m_fwd_ready,
    input wire [                                   `LROC_CNT_W-1:0] cnt_header,
    input wire [                                   `LROC_CNT_W-1:0] cnt_type,
    input wire [                                   `LROC_CNT_W-1:0] cnt_own,
    input wire [                                   `LROC_CNT_W-1:0] cnt_lock,
    input wire [                                   `LROC_CNT_W-1:0] cnt_full,
    input wire                                                      blk_valid,
    input wire                                                      blk_forward,
    input wire [                             `LROC_BRK_CAUSE_W-1:0] blk_cause,
    input wire                                                      ev_lock,
    input wire                                                      ev_full,
    input wire [                             `LROC_MERGE_DEPTH-1:0] used,
    input wire [(`LROC_SYNC_W+`LROC_BLOCK_W)*`LROC_MERGE_DEPTH-1:0] entries,
    input wire                                                      blk_write,
    input wire                                                      brk_write,
    input wire [                    `LROC_SYNC_W+`LROC_BLOCK_W-1:0] write_block,
    input wire                                                      fwd_on,
    input wire                                                      gap,
    input wire                                                      owed,
    input wire [                             `LROC_BRK_CAUSE_W-1:0] owed_cause
);

  localparam FRAME_W = `LROC_SYNC_W + `LROC_BLOCK_W;
  localparam DEPTH = `LROC_MERGE_DEPTH;
  localparam LEVEL_W = `LROC_MERGE_AW + 1;
  localparam CAUSE_W = `LROC_BRK_CAUSE_W;
  localparam CNT_W = `LROC_CNT_W;
  localparam COUNTERS = 5;
  localparam RUN_W = 8;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [RUN_W-1:0] RUN_ONE = 1;
  localparam [RUN_W-1:0] RUN_ZERO = 0;
  localparam [`LROC_PHASE_W-1:0] PHASE_FORWARD = 4'd4;

  integer k;

  wire push;
  wire pop;

  assign push = blk_write | brk_write;
  assign pop  = m_fwd_valid & m_fwd_ready;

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
  // Queue level and handshake history
  // ---------------------------------------------------------------------------
  reg [LEVEL_W-1:0] level;
  reg               hold_reg;
  reg [FRAME_W-1:0] block_reg;
  reg               locked_reg;

  always @* begin
    level = {LEVEL_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) level = level + {{(LEVEL_W - 1) {1'b0}}, used[k]};
  end

  always @(posedge clk_per) begin
    if (rst_per) hold_reg <= 1'b0;
    else hold_reg <= m_fwd_valid & ~m_fwd_ready;
    block_reg  <= m_fwd_block;
    locked_reg <= locked;
  end

  wire used_ok;
  wire hold_ok;
  wire room_ok;
  wire write_ok;
  wire enqueue_ok;
  wire break_form_ok;

  assign used_ok = ((used & (used + 1'b1)) == {DEPTH{1'b0}});
  assign hold_ok = ~hold_reg | (m_fwd_valid & (m_fwd_block == block_reg));
  assign room_ok = ~push | ~used[DEPTH-1];
  assign write_ok = ~(blk_write & brk_write);
  assign enqueue_ok = ~blk_write | fwd_on;
  assign break_form_ok = ~brk_write | ((write_block[FRAME_W-1-:`LROC_SYNC_W] == `LROC_SYNC_CTRL) &
      (write_block[`LROC_BLOCK_W-1-:8] == `LROC_BT_BREAK) &
      (write_block[`LROC_BRK_ID] == chip_id) & (write_block[51:46] == 6'd0) &
      (write_block[39:16] == 24'd0) & (write_block[`LROC_BRK_CAUSE] != {CAUSE_W{1'b0}}));

  // ---------------------------------------------------------------------------
  // Gap model
  // ---------------------------------------------------------------------------
  // Forwarding, gaps and owed breaks are followed from the queue's inputs
  // alone. A gap begins at a cause while none is open and ends when a
  // forwarded block enters. A gap owes one break until it is queued, or until
  // clearing FORWARD discards it. The counts run since the last forwarded
  // block entered: gaps begun less those discarded, and breaks queued.
  reg              fwd_on_reg;
  reg              gap_reg;
  reg              owed_reg;
  reg  [RUN_W-1:0] gaps_in_reg;
  reg  [RUN_W-1:0] brk_in_reg;

  wire             fwd_take;
  wire             enable_now;
  wire             disable_now;
  wire             blk_on;
  wire             fwd_ok;
  wire             lost;
  wire             cause;
  wire             begin_now;
  wire             discard;

  assign fwd_take    = (bx_phase == PHASE_FORWARD);
  assign enable_now  = fwd_take & forward & ~fwd_on_reg;
  assign disable_now = fwd_take & ~forward & fwd_on_reg;
  assign blk_on      = blk_valid & fwd_on_reg & ~disable_now;
  assign fwd_ok      = blk_forward & (blk_cause == {CAUSE_W{1'b0}});
  assign lost        = blk_on & fwd_ok & ~blk_write;
  assign cause       = (blk_on & (blk_cause != {CAUSE_W{1'b0}})) | lost | enable_now;
  assign begin_now   = cause & ~gap_reg;
  assign discard     = disable_now & owed_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      fwd_on_reg  <= 1'b0;
      gap_reg     <= 1'b0;
      owed_reg    <= 1'b0;
      gaps_in_reg <= RUN_ZERO;
      brk_in_reg  <= RUN_ZERO;
    end else begin
      if (fwd_take) fwd_on_reg <= forward;

      if (disable_now || blk_write) gap_reg <= 1'b0;
      else if (begin_now) gap_reg <= 1'b1;

      if (disable_now || brk_write) owed_reg <= 1'b0;
      else if (begin_now) owed_reg <= 1'b1;

      if (blk_write) begin
        gaps_in_reg <= RUN_ZERO;
        brk_in_reg  <= RUN_ZERO;
      end else begin
        if (begin_now) gaps_in_reg <= gaps_in_reg + RUN_ONE;
        else if (discard) gaps_in_reg <= gaps_in_reg - RUN_ONE;
        if (brk_write) brk_in_reg <= brk_in_reg + RUN_ONE;
      end
    end
  end

  // a break only for a gap that owes one, before any forwarded block, and at
  // once when there is room
  wire brk_owed_ok;
  wire fwd_clear_ok;
  wire brk_prompt_ok;
  wire gap_in_ok;

  assign brk_owed_ok   = ~brk_write | owed_reg | begin_now;
  assign fwd_clear_ok  = ~blk_write | ~(owed_reg | begin_now);
  assign brk_prompt_ok = ~((owed_reg | begin_now) & ~used[DEPTH-1] & ~disable_now) | brk_write;
  assign gap_in_ok     = ~blk_write | (brk_in_reg == gaps_in_reg);

  // helper for induction, the model's state is the unit's, and an owed break
  // has its cause
  wire model_ok;

  assign model_ok = (fwd_on_reg == fwd_on) & (gap_reg == gap) & (owed_reg == owed) &
      (~owed_reg | gap_reg) & (~owed_reg | (owed_cause != {CAUSE_W{1'b0}}));

  // ---------------------------------------------------------------------------
  // Entry kinds and tracked entry
  // ---------------------------------------------------------------------------
  // The checker keeps a break flag for every entry, moved like the entries.
  // One entry is tracked by its data and by the number of entries ahead of
  // it. The formal tools pick the tracked entry freely, and the simulators
  // track the next entry written each time the last one has left. For a
  // tracked forwarded block the breaks queued since the last forwarded block
  // entered are kept, and the breaks that leave since the last forwarded
  // block left must match them when it leaves.
`ifdef FORMAL
  (* anyseq *) wire pick;
`else
  wire pick = 1'b1;
`endif

  reg  [  DEPTH-1:0] kind_reg;
  reg                track_reg;
  reg                track_brk_reg;
  reg  [LEVEL_W-1:0] ahead_reg;
  reg  [FRAME_W-1:0] word_reg;
  reg  [  RUN_W-1:0] expect_reg;
  reg  [  RUN_W-1:0] brk_out_reg;

  wire [LEVEL_W-1:0] write_pos;
  wire               head_brk;
  wire               at_head;

  assign write_pos = level - {{(LEVEL_W - 1) {1'b0}}, pop};
  assign head_brk  = kind_reg[0];
  assign at_head   = track_reg & (ahead_reg == {LEVEL_W{1'b0}});

  always @(posedge clk_per) begin
    if (rst_per) begin
      kind_reg    <= {DEPTH{1'b0}};
      track_reg   <= 1'b0;
      brk_out_reg <= RUN_ZERO;
    end else begin
      if (pop) kind_reg <= {1'b0, kind_reg[DEPTH-1:1]};
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (push && (write_pos == k[LEVEL_W-1:0])) kind_reg[k] <= brk_write;
      end

      if (pop) begin
        if (head_brk) brk_out_reg <= brk_out_reg + RUN_ONE;
        else brk_out_reg <= RUN_ZERO;
      end

      if (track_reg && pop) begin
        if (at_head) track_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end else if (!track_reg && push && pick) begin
        track_reg     <= 1'b1;
        track_brk_reg <= brk_write;
        ahead_reg     <= write_pos;
        word_reg      <= write_block;
        expect_reg    <= brk_in_reg;
      end
    end
  end

  // breaks in the queue after the last forwarded block, up to a position
  function [RUN_W:0] breaks_after_fwd;
    input [DEPTH-1:0] kinds;
    input [LEVEL_W-1:0] upto;
    integer j;
    begin
      breaks_after_fwd = {(RUN_W + 1) {1'b0}};
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (j < upto) begin
          if (kinds[j]) breaks_after_fwd[RUN_W-1:0] = breaks_after_fwd[RUN_W-1:0] + RUN_ONE;
          else breaks_after_fwd = {1'b1, RUN_ZERO};
        end
      end
    end
  endfunction

  // every break in the queue has its form
  function breaks_formed;
    input [DEPTH-1:0] kinds;
    input [DEPTH*FRAME_W-1:0] blocks;
    input [LEVEL_W-1:0] upto;
    input [`LROC_CHIP_ID_W-1:0] id;
    integer j;
    // only the fields that mark a break are compared
    /* verilator lint_off UNUSEDSIGNAL */
    reg [FRAME_W-1:0] block;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      breaks_formed = 1'b1;
      for (j = 0; j < DEPTH; j = j + 1) begin
        block = blocks[j*FRAME_W+:FRAME_W];
        if ((j < upto) && kinds[j] && !((block[FRAME_W-1-:`LROC_SYNC_W] == `LROC_SYNC_CTRL) &&
            (block[`LROC_BLOCK_W-1-:8] == `LROC_BT_BREAK) && (block[`LROC_BRK_ID] == id))) begin
          breaks_formed = 1'b0;
        end
      end
    end
  endfunction

  wire [RUN_W:0] track_breaks;
  wire [RUN_W:0] tail_breaks;
  wire           order_ok;
  wire           head_ok;
  wire           gap_out_ok;
  wire           brk_out_ok;
  wire           place_ok;
  wire           slot_ok;
  wire           expect_ok;
  wire           brk_in_ok;
  wire           kinds_ok;

  assign track_breaks = breaks_after_fwd(kind_reg, ahead_reg);
  assign tail_breaks = breaks_after_fwd(kind_reg, level);

  // the tracked entry leaves unchanged when the entries written before it have left
  assign order_ok = ~(at_head & m_fwd_valid) | (m_fwd_block == word_reg);
  assign head_ok = ~at_head | m_fwd_valid;

  // as many breaks between two forwarded blocks out as went in
  assign gap_out_ok = ~(at_head & pop & ~track_brk_reg) | (brk_out_reg == expect_reg);

  // a break leaves in its own form
  assign brk_out_ok = ~(m_fwd_valid & head_brk) |
      ((m_fwd_block[FRAME_W-1-:`LROC_SYNC_W] == `LROC_SYNC_CTRL) &
      (m_fwd_block[`LROC_BLOCK_W-1-:8] == `LROC_BT_BREAK) &
      (m_fwd_block[`LROC_BRK_ID] == chip_id));

  // Helpers for induction: the tracked entry sits at its place with its kind,
  // and the break counts equal the breaks in the queue after the last
  // forwarded block, with those already gone when no forwarded block is left.
  // only the lowest entry of each is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        DEPTH-1:0] kind_from;
  wire [DEPTH*FRAME_W-1:0] entries_from;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kind_from = kind_reg >> ahead_reg;
  assign entries_from = entries >> (ahead_reg * FRAME_W);
  assign place_ok = ~track_reg | ((ahead_reg < level) & (kind_from[0] == track_brk_reg));
  assign slot_ok = ~track_reg | (entries_from[FRAME_W-1:0] == word_reg);
  assign expect_ok = ~track_reg | track_brk_reg |
      (track_breaks[RUN_W] ? (track_breaks[RUN_W-1:0] == expect_reg) :
      ((brk_out_reg + track_breaks[RUN_W-1:0]) == expect_reg));
  assign kinds_ok = breaks_formed(kind_reg, entries, level, chip_id);
  assign brk_in_ok = (brk_in_reg + {{(RUN_W - 1) {1'b0}}, owed_reg} == gaps_in_reg) &
      (tail_breaks[RUN_W] ? (tail_breaks[RUN_W-1:0] == brk_in_reg) :
      ((brk_out_reg + tail_breaks[RUN_W-1:0]) == brk_in_reg));

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Each counter steps by one at most, holds at its maximum and reads zero
  // after a reset or a clear.
  wire [COUNTERS*CNT_W-1:0] counts;
  reg  [COUNTERS*CNT_W-1:0] counts_reg;
  reg                       cleared_reg;
  reg  [      COUNTERS-1:0] count_ok;

  assign counts = {cnt_full, cnt_lock, cnt_own, cnt_type, cnt_header};

  always @(posedge clk_per) begin
    counts_reg  <= counts;
    cleared_reg <= rst_per | cnt_clear;
  end

  always @* begin
    for (k = 0; k < COUNTERS; k = k + 1) begin
      count_ok[k] = cleared_reg ? (counts[k*CNT_W+:CNT_W] == {CNT_W{1'b0}}) :
          ((counts[k*CNT_W+:CNT_W] == counts_reg[k*CNT_W+:CNT_W]) |
          ((counts_reg[k*CNT_W+:CNT_W] != CNT_MAX) &
          (counts[k*CNT_W+:CNT_W] == counts_reg[k*CNT_W+:CNT_W] + 1'b1)));
    end
  end

  wire full_count_ok;

  assign full_count_ok = ~ev_full | fwd_on;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @* begin
    if (!rst_per) begin
      f_used : assert (used_ok);
      f_hold_room : assert (room_ok & write_ok & enqueue_ok);
      f_order : assert (order_ok);
      f_head : assert (head_ok);
      f_place : assert (place_ok);
      f_brk_owed : assert (brk_owed_ok);
      f_fwd_clear : assert (fwd_clear_ok);
      f_brk_prompt : assert (brk_prompt_ok);
      f_gap_in : assert (gap_in_ok);
      f_gap_out : assert (gap_out_ok);
      f_brk_out : assert (brk_out_ok);
      f_expect : assert (expect_ok);
      f_brk_in : assert (brk_in_ok);
      f_kinds : assert (kinds_ok);
      f_slot : assert (slot_ok);
      f_model : assert (model_ok);
      f_break_form : assert (break_form_ok);
      f_fwd_hold : assert (hold_ok);
      f_counts : assert (&count_ok);
      f_full_count : assert (full_count_ok);
    end
  end
`else
  a_used :
  assert property (@(posedge clk_per) disable iff (check_off) used_ok)
  else $error("queue entries not filled from the head up");

  a_fwd_hold :
  assert property (@(posedge clk_per) disable iff (check_off) hold_ok)
  else $error("forwarded block changed or withdrawn before it was taken");

  a_room :
  assert property (@(posedge clk_per) disable iff (check_off) room_ok)
  else $error("block written into a full queue");

  a_one_write :
  assert property (@(posedge clk_per) disable iff (check_off) write_ok)
  else $error("block and break written in one cycle");

  a_enqueue_on :
  assert property (@(posedge clk_per) disable iff (check_off) enqueue_ok)
  else $error("block queued while forwarding is off");

  a_break_form :
  assert property (@(posedge clk_per) disable iff (check_off) break_form_ok)
  else $error("break block written with wrong fields");

  a_order :
  assert property (@(posedge clk_per) disable iff (check_off) order_ok)
  else $error("queue entry left out of order or changed");

  a_head :
  assert property (@(posedge clk_per) disable iff (check_off) head_ok)
  else $error("queue entry at the head not offered");

  a_place :
  assert property (@(posedge clk_per) disable iff (check_off) place_ok)
  else $error("tracked entry out of place in the queue");

  a_brk_owed :
  assert property (@(posedge clk_per) disable iff (check_off) brk_owed_ok)
  else $error("break queued for no gap or twice for one gap");

  a_fwd_clear :
  assert property (@(posedge clk_per) disable iff (check_off) fwd_clear_ok)
  else $error("forwarded block queued while a break is owed");

  a_brk_prompt :
  assert property (@(posedge clk_per) disable iff (check_off) brk_prompt_ok)
  else $error("owed break not queued although the queue has room");

  a_gap_in :
  assert property (@(posedge clk_per) disable iff (check_off) gap_in_ok)
  else $error("breaks queued differ from the gaps since the last forwarded block");

  a_gap_out :
  assert property (@(posedge clk_per) disable iff (check_off) gap_out_ok)
  else $error("breaks sent differ from the breaks queued between two forwarded blocks");

  a_brk_out :
  assert property (@(posedge clk_per) disable iff (check_off) brk_out_ok)
  else $error("break block sent with wrong fields");

  a_expect :
  assert property (@(posedge clk_per) disable iff (check_off) expect_ok)
  else $error("break count of the tracked block differs from the queue");

  a_brk_in :
  assert property (@(posedge clk_per) disable iff (check_off) brk_in_ok)
  else $error("queued break count differs from the queue");

  a_slot :
  assert property (@(posedge clk_per) disable iff (check_off) slot_ok)
  else $error("tracked entry changed in the queue");

  a_kinds :
  assert property (@(posedge clk_per) disable iff (check_off) kinds_ok)
  else $error("break block in the queue with wrong fields");

  a_model :
  assert property (@(posedge clk_per) disable iff (check_off) model_ok)
  else $error("forwarding or gap state differs from the model");

  a_counts :
  assert property (@(posedge clk_per) disable iff (check_off) &count_ok)
  else $error("counter stepped by more than one, wrapped or missed a clear");

  a_full_count :
  assert property (@(posedge clk_per) disable iff (check_off) full_count_ok)
  else $error("queue loss counted while forwarding is off");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_cause_full :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_FULL]);

  c_cause_header :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_HEADER]);

  c_cause_type :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_TYPE]);

  c_cause_own_id :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_OWN_ID]);

  c_cause_unlock :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_UNLOCK]);

  c_cause_enable :
  cover property (@(posedge clk_per) disable iff (check_off)
      brk_write && write_block[40+`LROC_CAUSE_ENABLE]);

  c_queue_full :
  cover property (@(posedge clk_per) disable iff (check_off) used[DEPTH-1]);

  c_break_late :
  cover property (@(posedge clk_per) disable iff (check_off) brk_write && owed_reg);

  c_break_discarded :
  cover property (@(posedge clk_per) disable iff (check_off) discard);

  c_lock_gained :
  cover property (@(posedge clk_per) disable iff (check_off) locked && !locked_reg);

  c_lock_lost :
  cover property (@(posedge clk_per) disable iff (check_off) ev_lock);

  // the first block forwarded after a break is a tagged event start
  reg after_break_reg;

  always @(posedge clk_per) begin
    if (rst_per) after_break_reg <= 1'b0;
    else if (brk_write) after_break_reg <= 1'b1;
    else if (blk_write) after_break_reg <= 1'b0;
  end

  c_start_resume :
  cover property (@(posedge clk_per) disable iff (check_off)
      blk_write && after_break_reg && (write_block[FRAME_W-1-:`LROC_SYNC_W] == `LROC_SYNC_DATA) &&
      write_block[`LROC_TB_START]);
`endif

endmodule

bind lroc_merge lroc_merge_chk u_merge_chk (
    .clk_per    (clk_per),
    .rst_per    (rst_per),
    .bx_phase   (bx_phase),
    .chip_id    (chip_id),
    .forward    (forward),
    .cnt_clear  (cnt_clear),
    .locked     (locked),
    .m_fwd_valid(m_fwd_valid),
    .m_fwd_block(m_fwd_block),
    .m_fwd_ready(m_fwd_ready),
    .cnt_header (cnt_header),
    .cnt_type   (cnt_type),
    .cnt_own    (cnt_own),
    .cnt_lock   (cnt_lock),
    .cnt_full   (cnt_full),
    .blk_valid  (blk_valid),
    .blk_forward(blk_forward),
    .blk_cause  (blk_cause),
    .ev_lock    (ev_lock),
    .ev_full    (ev_full),
    .used       (u_queue.used_reg),
    .entries    (u_queue.entries_reg),
    .blk_write  (u_queue.blk_write),
    .brk_write  (u_queue.brk_write),
    .write_block(u_queue.write_block),
    .fwd_on     (u_queue.fwd_on_reg),
    .gap        (u_queue.gap_reg),
    .owed       (u_queue.owed_reg),
    .owed_cause (u_queue.cause_reg)
);
