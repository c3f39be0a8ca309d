// =============================================================================
// lroc_lane.v : block queue, block choice, scrambler and gearbox
// =============================================================================
`include "lroc_defs.vh"

module lroc_lane (
    input  wire                     clk_per,
    input  wire                     rst_per,
    input  wire [`LROC_PHASE_W-1:0] bx_phase,
    input  wire                     lane_enable,
    input  wire                     s_data_valid,
    input  wire [`LROC_BLOCK_W-1:0] s_data_block,
    output wire                     s_data_ready,
    input  wire                     s_svc_valid,
    input  wire [`LROC_BLOCK_W-1:0] s_svc_block,
    output wire                     s_svc_ready,
    input  wire                     s_fwd_valid,
    input  wire [`LROC_FRAME_W-1:0] s_fwd_block,
    output wire                     s_fwd_ready,
    output wire [ `LROC_LANE_W-1:0] lane_o
);

  localparam SYNC_W = `LROC_SYNC_W;
  localparam FRAME_W = `LROC_FRAME_W;
  localparam GEAR_W = 128;
  localparam FILL_W = 7;
  // a frame loads only below one word of fill
  localparam SHIFT_W = 5;
  localparam HIST_W = `LROC_SVC_WINDOW - 1;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_AW = 2;

  // The next block is chosen late in the crossing so that a block queued by
  // phase 6 still leaves in the next lane word.
  localparam [`LROC_PHASE_W-1:0] PHASE_PICK = 4'd7;
  localparam [`LROC_PHASE_W-1:0] PHASE_LOAD = 4'd8;
  localparam [FILL_W-1:0] WORD_BITS = `LROC_LANE_W;
  localparam [FILL_W-1:0] FRAME_BITS = FRAME_W;
  localparam [`LROC_BLOCK_W-1:0] IDLE_BLOCK = {`LROC_BT_IDLE, {(`LROC_BLOCK_W - 8) {1'b0}}};

  integer                     i;

  // ---------------------------------------------------------------------------
  // Data block queue
  // ---------------------------------------------------------------------------
  // A lane that is switched off is held in reset, so it restarts like after a
  // periphery reset when it is switched on again.
  wire                        lane_clear;
  wire                        fifo_s_ready;
  wire                        fifo_m_valid;
  wire    [`LROC_BLOCK_W-1:0] fifo_m_data;
  wire                        fifo_m_ready;
  // the lane uses the valid and ready flags only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        FIFO_AW:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane_clear   = rst_per | ~lane_enable;
  assign s_data_ready = fifo_s_ready & ~lane_clear;

  lroc_fifo #(
      .WIDTH(`LROC_BLOCK_W),
      .DEPTH(FIFO_DEPTH),
      .AW   (FIFO_AW)
  ) u_fifo (
      .clk    (clk_per),
      .rst    (lane_clear),
      .s_valid(s_data_valid),
      .s_data (s_data_block),
      .s_ready(fifo_s_ready),
      .m_valid(fifo_m_valid),
      .m_data (fifo_m_data),
      .m_ready(fifo_m_ready),
      .level  (fifo_level)
  );

  // ---------------------------------------------------------------------------
  // Block choice
  // ---------------------------------------------------------------------------
  reg  [       HIST_W-1:0] hist_reg;
  reg  [       FILL_W-1:0] fill_reg;

  wire                     pick;
  wire                     take_svc;
  wire                     take_fwd;
  wire                     take_data;
  reg  [`LROC_BLOCK_W-1:0] payload;
  reg  [       SYNC_W-1:0] sync;

  // A held service block goes when the share allows, then a forwarded block,
  // then an own data block. A forwarded block keeps its own sync header and
  // counts as neither service nor data block.
  assign pick         = (bx_phase == PHASE_PICK) & (fill_reg < WORD_BITS) & ~lane_clear;
  assign take_svc     = pick & s_svc_valid & (hist_reg == {HIST_W{1'b0}});
  assign take_fwd     = pick & ~take_svc & s_fwd_valid;
  assign take_data    = pick & ~take_svc & ~take_fwd & fifo_m_valid;
  assign s_svc_ready  = take_svc;
  assign s_fwd_ready  = take_fwd;
  assign fifo_m_ready = take_data;

  always @* begin
    if (take_svc) begin
      payload = s_svc_block;
      sync    = `LROC_SYNC_CTRL;
    end else if (take_fwd) begin
      payload = s_fwd_block[`LROC_BLOCK_W-1:0];
      sync    = s_fwd_block[FRAME_W-1-:SYNC_W];
    end else if (take_data) begin
      payload = fifo_m_data;
      sync    = `LROC_SYNC_DATA;
    end else begin
      payload = IDLE_BLOCK;
      sync    = `LROC_SYNC_CTRL;
    end
  end

  // ---------------------------------------------------------------------------
  // Scrambler
  // ---------------------------------------------------------------------------
  reg [  `LROC_SCR_W-1:0] scr_reg;
  reg [  `LROC_SCR_W-1:0] scr_next;
  reg [`LROC_BLOCK_W-1:0] scrambled;

  // bit 63 first, each bit sees the scrambled bits 39 and 58 before it
  always @* begin
    scr_next = scr_reg;
    for (i = `LROC_BLOCK_W - 1; i >= 0; i = i - 1) begin
      scrambled[i] = payload[i] ^ scr_next[`LROC_SCR_TAP_A] ^ scr_next[`LROC_SCR_TAP_B];
      scr_next     = {scr_next[`LROC_SCR_W-2:0], scrambled[i]};
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  reg [     FRAME_W-1:0] frame_reg;
  reg                    frame_valid_reg;
  reg [      GEAR_W-1:0] gear_reg;
  reg [      GEAR_W-1:0] gear_next;
  reg [      FILL_W-1:0] fill_next;
  reg [`LROC_LANE_W-1:0] lane_reg;
  reg [`LROC_LANE_W-1:0] lane_next;

  // stream bits are kept from the top bit down, zero below the fill mark
  always @* begin
    gear_next = gear_reg;
    fill_next = fill_reg;
    lane_next = lane_reg;

    if (frame_valid_reg && (bx_phase == PHASE_LOAD)) begin
      gear_next = gear_reg | ({frame_reg, {(GEAR_W - FRAME_W) {1'b0}}} >> fill_reg[SHIFT_W-1:0]);
      fill_next = fill_reg + FRAME_BITS;
    end

    if (bx_phase == `LROC_PHASE_LAST) begin
      if (fill_reg >= WORD_BITS) begin
        lane_next = gear_reg[GEAR_W-1-:`LROC_LANE_W];
        gear_next = {gear_reg[GEAR_W-`LROC_LANE_W-1:0], {`LROC_LANE_W{1'b0}}};
        fill_next = fill_reg - WORD_BITS;
      end else begin
        lane_next = {`LROC_LANE_W{1'b0}};
      end
    end
  end

  always @(posedge clk_per) begin
    if (lane_clear) begin
      hist_reg        <= {HIST_W{1'b0}};
      scr_reg         <= `LROC_SCR_SEED;
      frame_reg       <= {FRAME_W{1'b0}};
      frame_valid_reg <= 1'b0;
      gear_reg        <= {GEAR_W{1'b0}};
      fill_reg        <= {FILL_W{1'b0}};
    end else begin
      frame_valid_reg <= pick;
      gear_reg        <= gear_next;
      fill_reg        <= fill_next;
      if (pick) begin
        hist_reg  <= {hist_reg[HIST_W-2:0], take_svc};
        scr_reg   <= scr_next;
        frame_reg <= {sync, scrambled};
      end
    end
  end

  // the word changes only at the crossing edge, also when the lane is switched off
  always @(posedge clk_per) begin
    if (rst_per) begin
      lane_reg <= {`LROC_LANE_W{1'b0}};
    end else if (lane_clear) begin
      if (bx_phase == `LROC_PHASE_LAST) begin
        lane_reg <= {`LROC_LANE_W{1'b0}};
      end
    end else begin
      lane_reg <= lane_next;
    end
  end

  assign lane_o = lane_reg;

endmodule
