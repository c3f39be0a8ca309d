// =============================================================================
// lroc_merge_rx.v : merging input gearbox, block lock, descrambler, classes
// =============================================================================
`include "lroc_defs.vh"

module lroc_merge_rx (
    input  wire                                  clk_per,
    input  wire                                  rst_per,
    input  wire [             `LROC_PHASE_W-1:0] bx_phase,
    input  wire [              `LROC_LANE_W-1:0] merge_i,
    input  wire [           `LROC_CHIP_ID_W-1:0] chip_id,
    output wire                                  locked,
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

  localparam SYNC_W = `LROC_SYNC_W;
  localparam BLOCK_W = `LROC_BLOCK_W;
  localparam FRAME_W = SYNC_W + BLOCK_W;
  localparam WORD_W = `LROC_LANE_W;
  localparam GEAR_W = FRAME_W + WORD_W;
  localparam FILL_W = 7;
  localparam TYPE_W = 8;
  localparam ID_W = `LROC_CHIP_ID_W;
  localparam CAUSE_W = `LROC_BRK_CAUSE_W;
  localparam RUN_W = 6;
  localparam WIN_W = 6;
  localparam INV_W = 4;

  // clk_per phases of the receive pipeline
  localparam [`LROC_PHASE_W-1:0] PHASE_SAMPLE = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PHASE_APPEND = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PHASE_SLIP = 4'd1;
  localparam [`LROC_PHASE_W-1:0] PHASE_CUT = 4'd2;

  localparam [FILL_W-1:0] WORD_BITS = WORD_W;
  localparam [FILL_W-1:0] FRAME_BITS = FRAME_W;
  localparam [FILL_W-1:0] FILL_ONE = 1;

  localparam integer RUN_LAST_N = `LROC_LOCK_VALID - 1;
  localparam integer WIN_LAST_N = `LROC_UNLOCK_WINDOW - 1;
  localparam integer INV_LAST_N = `LROC_UNLOCK_INVALID - 1;
  localparam [RUN_W-1:0] RUN_LAST = RUN_LAST_N[RUN_W-1:0];
  localparam [WIN_W-1:0] WIN_LAST = WIN_LAST_N[WIN_W-1:0];
  localparam [INV_W-1:0] INV_LAST = INV_LAST_N[INV_W-1:0];

  integer              i;

  // ---------------------------------------------------------------------------
  // Word sample
  // ---------------------------------------------------------------------------
  // Taken like cmd_i at the edge that ends the crossing, so the word of
  // crossing C is appended in phase 0 of crossing C+1.
  reg     [WORD_W-1:0] word_reg;
  reg                  word_valid_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      word_reg       <= {WORD_W{1'b0}};
      word_valid_reg <= 1'b0;
    end else if (bx_phase == PHASE_SAMPLE) begin
      word_reg       <= merge_i;
      word_valid_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox and bit slip
  // ---------------------------------------------------------------------------
  // Stream bits are kept from the top bit down, zero below the fill mark. The
  // fill is below one block before the append, so a crossing cuts at most one
  // block. A slip asked for by a block drops the oldest bit left, before the
  // next cut.
  reg  [ GEAR_W-1:0] gear_reg;
  reg  [ GEAR_W-1:0] gear_next;
  reg  [ FILL_W-1:0] fill_reg;
  reg  [ FILL_W-1:0] fill_next;
  reg                slip_pend_reg;
  reg  [FRAME_W-1:0] raw_reg;
  reg                raw_valid_reg;

  wire               append;
  wire               slip_now;
  wire               cut;
  wire               slip_ask;

  assign append   = (bx_phase == PHASE_APPEND) & word_valid_reg;
  assign slip_now = (bx_phase == PHASE_SLIP) & slip_pend_reg & (fill_reg != {FILL_W{1'b0}});
  assign cut      = (bx_phase == PHASE_CUT) & (fill_reg >= FRAME_BITS);

  always @* begin
    gear_next = gear_reg;
    fill_next = fill_reg;
    if (append) begin
      gear_next = gear_reg | ({word_reg, {FRAME_W{1'b0}}} >> fill_reg);
      fill_next = fill_reg + WORD_BITS;
    end
    if (slip_now) begin
      gear_next = {gear_reg[GEAR_W-2:0], 1'b0};
      fill_next = fill_reg - FILL_ONE;
    end
    if (cut) begin
      gear_next = {gear_reg[GEAR_W-FRAME_W-1:0], {FRAME_W{1'b0}}};
      fill_next = fill_reg - FRAME_BITS;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      gear_reg      <= {GEAR_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      slip_pend_reg <= 1'b0;
      raw_valid_reg <= 1'b0;
    end else begin
      gear_reg      <= gear_next;
      fill_reg      <= fill_next;
      raw_valid_reg <= cut;
      if (slip_ask) slip_pend_reg <= 1'b1;
      else if (slip_now) slip_pend_reg <= 1'b0;
    end
    if (cut) raw_reg <= gear_reg[GEAR_W-1-:FRAME_W];
  end

  // ---------------------------------------------------------------------------
  // Descrambler
  // ---------------------------------------------------------------------------
  reg [`LROC_SCR_W-1:0] scr_reg;
  reg [`LROC_SCR_W-1:0] scr_next;
  reg [    BLOCK_W-1:0] plain;

  // bit 63 first, each bit cleared of the received bits 39 and 58 before it
  always @* begin
    scr_next = scr_reg;
    for (i = BLOCK_W - 1; i >= 0; i = i - 1) begin
      plain[i] = raw_reg[i] ^ scr_next[`LROC_SCR_TAP_A] ^ scr_next[`LROC_SCR_TAP_B];
      scr_next = {scr_next[`LROC_SCR_W-2:0], raw_reg[i]};
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) scr_reg <= `LROC_SCR_SEED;
    else if (raw_valid_reg) scr_reg <= scr_next;
  end

  // ---------------------------------------------------------------------------
  // Block lock
  // ---------------------------------------------------------------------------
  // The run of valid headers serves both the lock search and the forwarding
  // qualification. Slips follow invalid headers only, so the run always
  // counts blocks at the current alignment.
  reg              locked_reg;
  reg  [RUN_W-1:0] run_reg;
  reg  [WIN_W-1:0] win_reg;
  reg  [INV_W-1:0] inv_reg;

  wire             header_bad;
  wire             run_full;
  wire             lock_gain;
  wire             lock_loss;

  assign header_bad = ~(raw_reg[FRAME_W-1] ^ raw_reg[FRAME_W-2]);
  assign run_full   = (run_reg == RUN_LAST);
  assign lock_gain  = raw_valid_reg & ~locked_reg & ~header_bad & run_full;
  assign lock_loss  = raw_valid_reg & locked_reg & header_bad & (inv_reg == INV_LAST);
  assign slip_ask   = raw_valid_reg & header_bad & (~locked_reg | lock_loss);

  always @(posedge clk_per) begin
    if (rst_per) begin
      locked_reg <= 1'b0;
      run_reg    <= {RUN_W{1'b0}};
      win_reg    <= {WIN_W{1'b0}};
      inv_reg    <= {INV_W{1'b0}};
    end else if (raw_valid_reg) begin
      if (header_bad) run_reg <= {RUN_W{1'b0}};
      else if (!run_full) run_reg <= run_reg + 1'b1;

      if (lock_gain) begin
        locked_reg <= 1'b1;
        win_reg    <= {WIN_W{1'b0}};
        inv_reg    <= {INV_W{1'b0}};
      end else if (lock_loss) begin
        locked_reg <= 1'b0;
      end else if (locked_reg) begin
        if (win_reg == WIN_LAST) begin
          win_reg <= {WIN_W{1'b0}};
          inv_reg <= {INV_W{1'b0}};
        end else begin
          win_reg <= win_reg + 1'b1;
          if (header_bad) inv_reg <= inv_reg + 1'b1;
        end
      end
    end
  end

  assign locked = locked_reg;

  // ---------------------------------------------------------------------------
  // Descrambled block
  // ---------------------------------------------------------------------------
  reg [FRAME_W-1:0] blk_reg;
  reg               blk_valid_reg;
  reg               blk_bad_reg;
  reg               blk_locked_reg;
  reg               blk_qual_reg;
  reg               blk_loss_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      blk_valid_reg  <= 1'b0;
      blk_bad_reg    <= 1'b0;
      blk_locked_reg <= 1'b0;
      blk_qual_reg   <= 1'b0;
      blk_loss_reg   <= 1'b0;
    end else begin
      blk_valid_reg <= raw_valid_reg;
      if (raw_valid_reg) begin
        blk_bad_reg    <= header_bad;
        blk_locked_reg <= locked_reg;
        blk_qual_reg   <= ~header_bad & run_full;
        blk_loss_reg   <= lock_loss;
      end
    end
    if (raw_valid_reg) blk_reg <= {raw_reg[FRAME_W-1-:SYNC_W], plain};
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------
  wire [ SYNC_W-1:0] sync;
  wire [ TYPE_W-1:0] block_type;
  wire               is_data;
  wire               is_ctrl;
  wire               type_idle;
  wire               type_reg;
  wire               type_mon;
  wire               type_lumi_header;
  wire               type_lumi_data;
  wire               type_break;
  wire               type_known;
  wire [   ID_W-1:0] block_id;
  wire               id_block;
  wire               own;
  wire               unknown;
  wire               idle;
  wire               forward_ok;
  wire [CAUSE_W-1:0] cause;

  assign sync = blk_reg[FRAME_W-1-:SYNC_W];
  assign block_type = blk_reg[BLOCK_W-1-:TYPE_W];
  assign is_data = (sync == `LROC_SYNC_DATA);
  assign is_ctrl = (sync == `LROC_SYNC_CTRL);
  assign type_idle = (block_type == `LROC_BT_IDLE);
  assign type_reg = (block_type == `LROC_BT_REGISTER);
  assign type_mon = (block_type == `LROC_BT_MONITOR);
  assign type_lumi_header = (block_type == `LROC_BT_LUMI_HEADER);
  assign type_lumi_data = (block_type == `LROC_BT_LUMI_DATA);
  assign type_break = (block_type == `LROC_BT_BREAK);
  assign type_known = type_reg | type_mon | type_lumi_header | type_lumi_data | type_break;

  // ID field by block kind, luminosity data and break share one place
  assign block_id = is_data ? blk_reg[`LROC_TB_ID] :
      type_reg ? blk_reg[`LROC_RB_ID] :
      type_mon ? blk_reg[`LROC_MB_ID] :
      type_lumi_header ? blk_reg[`LROC_LH_ID] : blk_reg[`LROC_LD_ID];

  assign id_block = is_data | (is_ctrl & type_known);
  assign own = blk_qual_reg & id_block & (block_id == chip_id);
  assign unknown = blk_qual_reg & is_ctrl & ~type_known & ~type_idle;
  assign idle = blk_qual_reg & is_ctrl & type_idle;
  assign forward_ok = blk_qual_reg & id_block & (block_id != chip_id);

  assign cause = ({{(CAUSE_W - 1) {1'b0}}, blk_bad_reg} << `LROC_CAUSE_HEADER) |
      ({{(CAUSE_W - 1) {1'b0}}, unknown} << `LROC_CAUSE_TYPE) |
      ({{(CAUSE_W - 1) {1'b0}}, own} << `LROC_CAUSE_OWN_ID) |
      ({{(CAUSE_W - 1) {1'b0}}, blk_loss_reg} << `LROC_CAUSE_UNLOCK);

  reg               out_valid_reg;
  reg               out_forward_reg;
  reg               out_idle_reg;
  reg [CAUSE_W-1:0] out_cause_reg;
  reg               ev_header_reg;
  reg               ev_type_reg;
  reg               ev_own_reg;
  reg               ev_lock_reg;

  always @(posedge clk_per) begin
    if (rst_per || !blk_valid_reg) begin
      out_valid_reg   <= 1'b0;
      out_forward_reg <= 1'b0;
      out_idle_reg    <= 1'b0;
      out_cause_reg   <= {CAUSE_W{1'b0}};
      ev_header_reg   <= 1'b0;
      ev_type_reg     <= 1'b0;
      ev_own_reg      <= 1'b0;
      ev_lock_reg     <= 1'b0;
    end else begin
      out_valid_reg   <= 1'b1;
      out_forward_reg <= forward_ok;
      out_idle_reg    <= idle;
      out_cause_reg   <= cause;
      ev_header_reg   <= blk_bad_reg & blk_locked_reg;
      ev_type_reg     <= unknown;
      ev_own_reg      <= own;
      ev_lock_reg     <= blk_loss_reg;
    end
  end

  // the block register holds until the next cut, at least a crossing later
  assign m_blk_valid   = out_valid_reg;
  assign m_blk_block   = blk_reg;
  assign m_blk_forward = out_forward_reg;
  assign m_blk_idle    = out_idle_reg;
  assign m_blk_cause   = out_cause_reg;
  assign ev_header     = ev_header_reg;
  assign ev_type       = ev_type_reg;
  assign ev_own        = ev_own_reg;
  assign ev_lock       = ev_lock_reg;

endmodule
