// =============================================================================
// lroc_merge_queue.v : forwarding queue, gaps and break blocks
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge_queue (
    input  wire                                  clk_per,
    input  wire                                  rst_per,
    input  wire [             `LROC_PHASE_W-1:0] bx_phase,
    input  wire [           `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                                  forward,
    input  wire                                  s_blk_valid,
    input  wire [`LROC_SYNC_W+`LROC_BLOCK_W-1:0] s_blk_block,
    input  wire                                  s_blk_forward,
    input  wire                                  s_blk_idle,
    input  wire [         `LROC_BRK_CAUSE_W-1:0] s_blk_cause,
    output wire                                  m_fwd_valid,
    output wire [`LROC_SYNC_W+`LROC_BLOCK_W-1:0] m_fwd_block,
    input  wire                                  m_fwd_ready,
    output wire                                  ev_full
);

  localparam FRAME_W = `LROC_SYNC_W + `LROC_BLOCK_W;
  localparam DEPTH = `LROC_MERGE_DEPTH;
  localparam CAUSE_W = `LROC_BRK_CAUSE_W;
  localparam COUNT_W = `LROC_BRK_DROPPED_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;
  localparam [CAUSE_W-1:0] CAUSE_ENABLE = 1 << `LROC_CAUSE_ENABLE;
  localparam [CAUSE_W-1:0] CAUSE_FULL = 1 << `LROC_CAUSE_FULL;

  // FORWARD is taken once per crossing, one phase before the blocks, so a
  // break for forwarding enabled never meets a block at the single write port.
  localparam [`LROC_PHASE_W-1:0] PHASE_FORWARD = 4'd4;

  integer k;

  // ---------------------------------------------------------------------------
  // Forwarding switch
  // ---------------------------------------------------------------------------
  reg fwd_on_reg;
  wire fwd_take;
  wire enable_now;
  wire disable_now;
  wire blk_on;

  assign fwd_take    = (bx_phase == PHASE_FORWARD);
  assign enable_now  = fwd_take & forward & ~fwd_on_reg;
  assign disable_now = fwd_take & ~forward & fwd_on_reg;
  assign blk_on      = s_blk_valid & fwd_on_reg & ~disable_now;

  always @(posedge clk_per) begin
    if (rst_per) fwd_on_reg <= 1'b0;
    else if (fwd_take) fwd_on_reg <= forward;
  end

  // ---------------------------------------------------------------------------
  // Gap and break
  // ---------------------------------------------------------------------------
  // A break owed while the queue is full takes the first free entry, ahead of
  // a block of the same cycle, which is then lost. The break carries the
  // events of its gap up to and including the cycle in which it is queued.
  reg  [CAUSE_W-1:0] cause_reg;
  reg  [COUNT_W-1:0] dropped_reg;
  reg  [COUNT_W-1:0] dropped_up_reg;
  reg                gap_reg;
  reg                owed_reg;

  wire               room;
  wire               fwd_ok;
  wire               want_fwd;
  wire               blk_write;
  wire               brk_write;
  wire               lost;
  wire               counted;
  wire [CAUSE_W-1:0] cause_block;
  wire [CAUSE_W-1:0] cause_queue;
  wire [CAUSE_W-1:0] cause_now;
  wire               begin_now;
  wire [CAUSE_W-1:0] cause_sum;
  wire [COUNT_W-1:0] dropped_up2;
  wire [COUNT_W-1:0] dropped_base;
  wire [COUNT_W-1:0] dropped_base_up;
  wire [COUNT_W-1:0] dropped_base_up2;
  wire [COUNT_W-1:0] dropped_sum;
  wire [COUNT_W-1:0] dropped_sum_up;
  wire [FRAME_W-1:0] break_block;

  // a block with a cause is never forwarded, and only a dropped idle is quiet
  assign fwd_ok = s_blk_forward & (s_blk_cause == {CAUSE_W{1'b0}});
  assign want_fwd = blk_on & fwd_ok;
  assign blk_write = want_fwd & room & ~owed_reg & ~enable_now;
  assign lost = want_fwd & ~blk_write;
  assign counted = blk_on & ~blk_write & ~(s_blk_idle & ~fwd_ok);
  assign cause_block = s_blk_cause & {CAUSE_W{blk_on}};
  assign cause_queue = (CAUSE_FULL & {CAUSE_W{lost}}) | (CAUSE_ENABLE & {CAUSE_W{enable_now}});
  assign cause_now = cause_block | cause_queue;
  assign begin_now = ~gap_reg & (cause_now != {CAUSE_W{1'b0}});
  assign brk_write = room & (owed_reg | begin_now) & ~disable_now;

  assign cause_sum = (owed_reg ? cause_reg : {CAUSE_W{1'b0}}) | cause_now;
  // The count is kept with its successor, so the block of the cycle only
  // selects and no adder sits between the block flags and the queue entries.
  assign dropped_up2 = (dropped_up_reg == COUNT_MAX) ? COUNT_MAX : dropped_up_reg + 1'b1;
  assign dropped_base = owed_reg ? dropped_reg : COUNT_ZERO;
  assign dropped_base_up = owed_reg ? dropped_up_reg : COUNT_ONE;
  assign dropped_base_up2 = owed_reg ? dropped_up2 : COUNT_TWO;
  assign dropped_sum = counted ? dropped_base_up : dropped_base;
  assign dropped_sum_up = counted ? dropped_base_up2 : dropped_base_up;

  reg [`LROC_BLOCK_W-1:0] break_payload;

  always @* begin
    break_payload                     = {`LROC_BLOCK_W{1'b0}};
    break_payload[`LROC_BLOCK_W-1-:8] = `LROC_BT_BREAK;
    break_payload[`LROC_BRK_ID]       = chip_id;
    break_payload[`LROC_BRK_CAUSE]    = cause_sum;
    break_payload[`LROC_BRK_DROPPED]  = dropped_sum;
  end

  assign break_block = {`LROC_SYNC_CTRL, break_payload};

  always @(posedge clk_per) begin
    if (rst_per || disable_now) begin
      gap_reg        <= 1'b0;
      owed_reg       <= 1'b0;
      cause_reg      <= {CAUSE_W{1'b0}};
      dropped_reg    <= COUNT_ZERO;
      dropped_up_reg <= COUNT_ONE;
    end else begin
      if (blk_write) gap_reg <= 1'b0;
      else if (begin_now) gap_reg <= 1'b1;

      if (brk_write) owed_reg <= 1'b0;
      else if (begin_now) owed_reg <= 1'b1;

      if ((owed_reg || begin_now) && !brk_write) begin
        cause_reg      <= cause_sum;
        dropped_reg    <= dropped_sum;
        dropped_up_reg <= dropped_sum_up;
      end else begin
        cause_reg      <= {CAUSE_W{1'b0}};
        dropped_reg    <= COUNT_ZERO;
        dropped_up_reg <= COUNT_ONE;
      end
    end
  end

  assign ev_full = lost;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  // Entries shift towards the head, so the head is a register and the lane
  // reads it without a select. used_reg marks the filled entries from the
  // head up. An entry freed by a take is written from the next cycle on.
  reg  [        DEPTH-1:0] used_reg;
  reg  [        DEPTH-1:0] used_next;
  reg  [DEPTH*FRAME_W-1:0] entries_reg;
  reg  [DEPTH*FRAME_W-1:0] entries_next;
  reg                      tail;

  wire                     push;
  wire                     pop;
  wire [      FRAME_W-1:0] write_block;
  wire [        DEPTH-1:0] used_below;
  wire [        DEPTH-1:0] used_above;

  assign room        = ~used_reg[DEPTH-1];
  assign push        = blk_write | brk_write;
  assign pop         = used_reg[0] & m_fwd_ready;
  assign write_block = brk_write ? break_block : s_blk_block;
  assign used_below  = {used_reg[DEPTH-2:0], 1'b1};
  assign used_above  = {1'b0, used_reg[DEPTH-1:1]};

  always @* begin
    used_next = used_reg;
    if (push && !pop) used_next = used_below;
    else if (pop && !push) used_next = used_above;
  end

  always @(posedge clk_per) begin
    if (rst_per) used_reg <= {DEPTH{1'b0}};
    else used_reg <= used_next;
  end

  // the tail is the last used entry after a take, else the first free one
  always @* begin
    entries_next = entries_reg;
    for (k = 0; k < DEPTH; k = k + 1) begin
      tail = pop ? (used_reg[k] & ~used_above[k]) : (~used_reg[k] & used_below[k]);
      if (push && tail) entries_next[k*FRAME_W+:FRAME_W] = write_block;
      else if (pop && (k < DEPTH - 1))
        entries_next[k*FRAME_W+:FRAME_W] = entries_reg[(k+1)*FRAME_W+:FRAME_W];
    end
  end

  always @(posedge clk_per) begin
    entries_reg <= entries_next;
  end

  assign m_fwd_valid = used_reg[0];
  assign m_fwd_block = entries_reg[FRAME_W-1:0];

endmodule
