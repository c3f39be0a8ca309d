// =============================================================================
// lroc_evb_pack.v : event record coding and block packing
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_pack (
    input  wire                         clk_per,
    input  wire                         rst_per,
    input  wire [    `LROC_PHASE_W-1:0] bx_phase,
    input  wire [`LROC_PACK_HOLD_W-1:0] cfg_pack_hold,
    input  wire                         chip_tagged,
    input  wire [  `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                         s_item_valid,
    input  wire [    `LROC_PITEM_W-1:0] s_item_data,
    output wire                         s_item_ready,
    output wire                         m_block_valid,
    output wire [    `LROC_BLOCK_W-1:0] m_block_data,
    input  wire                         m_block_ready,
    input  wire                         trailer_mreset,
    output wire                         ev_done,
    output wire                         hdr_open
);

  // item word
  localparam REC_W = `LROC_PITEM_REC_W;
  localparam LEN_W = `LROC_PITEM_LEN_W;
  localparam MRESET_BIT = REC_W - `LROC_TRAILER_BITS + `LROC_TFLAG_MRESET;
  localparam POS_W = 6;
  localparam HOLD_W = `LROC_PACK_HOLD_W;
  localparam [HOLD_W-1:0] HOLD_MAX = {HOLD_W{1'b1}};

  // hit record
  localparam HIT_PREFIX_ABS = 20;
  localparam HIT_PREFIX_DELTA = 12;
  localparam HIT_TAIL_W = `LROC_OFFSET_W + `LROC_PIX_PER_REGION * `LROC_TOT_W;
  localparam TOTS_W = `LROC_PIX_PER_REGION * `LROC_TOT_W;

  // block positions, over the whole payload or over a tagged block's area
  localparam AREA_W = `LROC_TB_AREA_W;
  localparam [POS_W:0] BLOCK_BITS = `LROC_BLOCK_W;
  localparam [POS_W:0] LAST_START = `LROC_BLOCK_W - `LROC_REC_MIN_ROOM;
  localparam [POS_W:0] AREA_BITS = AREA_W;
  localparam [POS_W:0] AREA_LAST_START = AREA_W - `LROC_REC_MIN_ROOM;
  localparam BLOCK_FIFO_DEPTH = 4;
  localparam BLOCK_FIFO_AW = 2;

  integer                         p;

  // ---------------------------------------------------------------------------
  // Item fields
  // ---------------------------------------------------------------------------
  wire    [`LROC_ITEM_KIND_W-1:0] item_kind;
  wire                            item_more;
  wire    [            LEN_W-1:0] item_len;
  wire    [            REC_W-1:0] item_rec;
  // hit word bit 0 is spare
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ `LROC_HIT_WORD_W-1:0] hit_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     `LROC_CCOL_W-1:0] hit_col;
  wire                            hit_wide;
  wire    [     `LROC_RROW_W-1:0] hit_row;
  wire    [     `LROC_RCOL_W-1:0] hit_rcol;
  wire    [      `LROC_MAP_W-1:0] hit_map;
  wire    [   `LROC_OFFSET_W-1:0] hit_offset;
  wire    [           TOTS_W-1:0] hit_tots;

  assign item_kind = s_item_data[`LROC_PITEM_KIND];
  assign item_more = s_item_data[`LROC_PITEM_MORE];
  assign item_len = s_item_data[`LROC_PITEM_LEN];
  assign item_rec = s_item_data[`LROC_PITEM_REC];
  assign hit_word = item_rec[`LROC_IHIT_WORD];
  assign hit_col = item_rec[`LROC_IHIT_CCOL];
  assign hit_wide = item_rec[`LROC_IHIT_WIDE];
  assign hit_row = hit_word[`LROC_HW_RROW];
  assign hit_rcol = hit_word[`LROC_HW_RCOL];
  assign hit_map = hit_word[`LROC_HW_MAP];
  assign hit_offset = hit_word[`LROC_HW_OFFSET];
  assign hit_tots = {
    hit_word[`LROC_HW_TOT3],
    hit_word[`LROC_HW_TOT2],
    hit_word[`LROC_HW_TOT1],
    hit_word[`LROC_HW_TOT0]
  };

  // ---------------------------------------------------------------------------
  // Hit coding
  // ---------------------------------------------------------------------------
  reg                     prev_valid_reg;
  reg                     prev_valid_next;
  reg  [`LROC_CCOL_W-1:0] prev_col_reg;
  reg  [`LROC_CCOL_W-1:0] prev_col_next;
  reg  [`LROC_RROW_W-1:0] prev_row_reg;
  reg  [`LROC_RROW_W-1:0] prev_row_next;

  wire [  `LROC_RROW_W:0] row_diff;
  wire                    use_delta;
  reg  [      TOTS_W-1:0] tots_packed;
  reg  [             2:0] fired;
  reg  [  HIT_TAIL_W-1:0] hit_tail;
  reg  [       LEN_W-1:0] tail_len;
  reg  [       REC_W-1:0] hit_rec;
  reg  [       LEN_W-1:0] hit_len;

  assign row_diff = {1'b0, hit_row} - {1'b0, prev_row_reg};
  assign use_delta = prev_valid_reg & (prev_col_reg == hit_col) & ~row_diff[`LROC_RROW_W] &
      (row_diff[`LROC_RROW_W-1:`LROC_DELTA_W] == {(`LROC_RROW_W - `LROC_DELTA_W) {1'b0}});

  // ToT of fired pixels only, pixel 0 first
  always @* begin
    tots_packed = {TOTS_W{1'b0}};
    fired       = 3'd0;
    for (p = 0; p < `LROC_PIX_PER_REGION; p = p + 1) begin
      if (hit_map[p]) begin
        tots_packed = tots_packed | ({hit_tots[p*`LROC_TOT_W+:`LROC_TOT_W], {(TOTS_W - `LROC_TOT_W) {1'b0}}}
                                     >> (fired * `LROC_TOT_W));
        fired = fired + 3'd1;
      end
    end

    if (hit_wide) begin
      hit_tail = {hit_offset, tots_packed};
      tail_len = {{(LEN_W - 5) {1'b0}}, fired, 2'b00} + `LROC_OFFSET_W;
    end else begin
      hit_tail = {tots_packed, {`LROC_OFFSET_W{1'b0}}};
      tail_len = {{(LEN_W - 5) {1'b0}}, fired, 2'b00};
    end

    if (use_delta) begin
      hit_rec = {
        `LROC_REC_HIT_DELTA,
        row_diff[`LROC_DELTA_W-1:0],
        hit_rcol,
        hit_map,
        hit_tail,
        {(REC_W - HIT_PREFIX_DELTA - HIT_TAIL_W) {1'b0}}
      };
      hit_len = HIT_PREFIX_DELTA + tail_len;
    end else begin
      hit_rec = {
        `LROC_REC_HIT_ABS,
        hit_col,
        hit_row,
        hit_rcol,
        hit_map,
        hit_tail,
        {(REC_W - HIT_PREFIX_ABS - HIT_TAIL_W) {1'b0}}
      };
      hit_len = HIT_PREFIX_ABS + tail_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Record stage
  // ---------------------------------------------------------------------------
  reg              rec_valid_reg;
  reg              rec_valid_next;
  reg  [REC_W-1:0] rec_data_reg;
  reg  [REC_W-1:0] rec_data_next;
  reg  [LEN_W-1:0] rec_len_reg;
  reg  [LEN_W-1:0] rec_len_next;
  reg              rec_trailer_reg;
  reg              rec_trailer_next;
  reg              rec_header_reg;
  reg              rec_header_next;
  reg              rec_more_reg;
  reg              rec_more_next;

  reg              flush_reg;
  wire             rec_load;
  wire             pack_accept;
  wire             block_ready;

  assign pack_accept  = rec_valid_reg & block_ready & ~flush_reg;
  assign s_item_ready = ~rec_valid_reg | pack_accept;
  assign rec_load     = s_item_valid & s_item_ready;

  always @* begin
    rec_valid_next   = rec_valid_reg;
    rec_data_next    = rec_data_reg;
    rec_len_next     = rec_len_reg;
    rec_trailer_next = rec_trailer_reg;
    rec_header_next  = rec_header_reg;
    rec_more_next    = rec_more_reg;
    prev_valid_next  = prev_valid_reg;
    prev_col_next    = prev_col_reg;
    prev_row_next    = prev_row_reg;

    if (rec_load) begin
      rec_valid_next   = 1'b1;
      rec_trailer_next = (item_kind == `LROC_ITEM_TRAILER);
      rec_header_next  = (item_kind == `LROC_ITEM_HEADER);
      rec_more_next    = item_more;
      if (item_kind == `LROC_ITEM_HIT) begin
        rec_data_next   = hit_rec;
        rec_len_next    = hit_len;
        prev_valid_next = 1'b1;
        prev_col_next   = hit_col;
        prev_row_next   = hit_row;
      end else begin
        rec_data_next   = item_rec;
        rec_len_next    = item_len;
        prev_valid_next = 1'b0;
      end
    end else if (pack_accept) begin
      rec_valid_next = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Block packing
  // ---------------------------------------------------------------------------
  reg  [  `LROC_BLOCK_W-1:0] part_reg;
  reg  [  `LROC_BLOCK_W-1:0] part_next;
  reg  [          POS_W-1:0] pos_reg;
  reg  [          POS_W-1:0] pos_next;
  reg                        hold_reg;
  reg                        hold_next;
  reg  [         HOLD_W-1:0] hold_cnt_reg;
  reg  [         HOLD_W-1:0] hold_cnt_next;
  reg                        flush_next;
  reg                        start_reg;
  reg                        start_next;
  reg                        ev_done_reg;
  reg                        hdr_open_reg;
  reg                        hdr_open_next;
  reg                        hdr_placed_reg;
  reg                        hdr_placed_next;

  wire [          REC_W-1:0] rec_word;
  wire [2*`LROC_BLOCK_W-1:0] placed;
  wire [  `LROC_BLOCK_W-1:0] merged;
  wire [  `LROC_BLOCK_W-1:0] rest;
  wire [            POS_W:0] rec_end;
  wire [          POS_W-1:0] rec_over;
  wire [            POS_W:0] area_bits;
  wire [            POS_W:0] last_start;
  wire                       pad_now;
  wire                       flush_now;
  wire                       block_start;
  reg                        block_valid;
  reg  [  `LROC_BLOCK_W-1:0] block_area;
  wire [  `LROC_BLOCK_W-1:0] block_data;

  // A matrix reset can close the event after its trailer was queued. The table
  // holds the flag until the event is done, so it is added as the trailer enters
  // the block.
  assign rec_word = rec_data_reg |
      ({{(REC_W - 1) {1'b0}}, rec_trailer_reg & trailer_mreset} << MRESET_BIT);

  // Tagged blocks hold records in their top 59 bits, below the chip ID and
  // START, so the block ends at bit 59 of the part.
  assign area_bits = chip_tagged ? AREA_BITS : BLOCK_BITS;
  assign last_start = chip_tagged ? AREA_LAST_START : LAST_START;

  assign placed = {rec_word, {(2 * `LROC_BLOCK_W - REC_W) {1'b0}}} >> pos_reg;
  assign merged = part_reg | placed[2*`LROC_BLOCK_W-1:`LROC_BLOCK_W];
  assign rest = chip_tagged ? placed[2*`LROC_BLOCK_W-1-AREA_W-:`LROC_BLOCK_W] :
      placed[`LROC_BLOCK_W-1:0];
  assign rec_end = {1'b0, pos_reg} + rec_len_reg;
  assign rec_over = rec_end[POS_W-1:0] - area_bits[POS_W-1:0];
  assign pad_now = hold_reg & (hold_cnt_reg >= cfg_pack_hold) & ~rec_valid_reg & block_ready;
  assign flush_now = flush_reg & block_ready;

  // A tagged event starts a block, so its header is placed at position 0.
  assign block_start = start_reg | (pack_accept & rec_header_reg & (pos_reg == {POS_W{1'b0}}));

  always @* begin
    part_next     = part_reg;
    pos_next      = pos_reg;
    hold_next     = hold_reg;
    hold_cnt_next = hold_cnt_reg;
    flush_next    = flush_reg;
    block_valid   = 1'b0;
    block_area    = merged;

    if (pack_accept) begin
      if (rec_end >= area_bits) begin
        block_valid = 1'b1;
        part_next   = rest;
        pos_next    = rec_over;
      end else if (((rec_end > last_start) || (chip_tagged && rec_trailer_reg)) && !rec_more_reg) begin
        // The block closes on zero bits when fewer than four bits are left,
        // and in a tagged event after the trailer. A continuation part is
        // placed behind its first part all the same.
        block_valid = 1'b1;
        part_next   = {`LROC_BLOCK_W{1'b0}};
        pos_next    = {POS_W{1'b0}};
      end else begin
        part_next = merged;
        pos_next  = rec_end[POS_W-1:0];
      end
    end else if (pad_now) begin
      block_valid = 1'b1;
      block_area  = part_reg;
      part_next   = {`LROC_BLOCK_W{1'b0}};
      pos_next    = {POS_W{1'b0}};
    end else if (flush_now) begin
      block_valid = 1'b1;
      block_area = part_reg;
      part_next = {part_reg[`LROC_BLOCK_W-AREA_W-1:0], {AREA_W{1'b0}}};
      pos_next = (pos_reg >= AREA_BITS[POS_W-1:0]) ? pos_reg - AREA_BITS[POS_W-1:0] : {POS_W{1'b0}};
    end

    // A tagged part is written before the next record is placed when it
    // holds a trailer, when fewer than four bits are left in it, or when it
    // already fills an area. A 64-bit record that starts late in an area
    // spans three blocks, and the block queue takes one per cycle.
    if (pack_accept) begin
      flush_next = chip_tagged & (pos_next != {POS_W{1'b0}}) &
          (rec_trailer_reg | ({1'b0, pos_next} >= area_bits) |
           (({1'b0, pos_next} > last_start) & ~rec_more_reg));
    end else if (flush_now) begin
      flush_next = 1'b0;
    end

    // hold of a partial block after a trailer
    if (pack_accept) begin
      hold_next     = rec_trailer_reg & (pos_next != {POS_W{1'b0}}) & ~chip_tagged;
      hold_cnt_next = {HOLD_W{1'b0}};
    end else if (pad_now) begin
      hold_next = 1'b0;
    end else if (hold_reg && (bx_phase == `LROC_PHASE_LAST) && (hold_cnt_reg != HOLD_MAX)) begin
      hold_cnt_next = hold_cnt_reg + 1'b1;
    end

    // START stays with the header's block until that block is written.
    start_next = block_valid ? 1'b0 : block_start;

    // The header is open until the block that holds its last bit is written.
    // A header that runs into the next block stays open for that block.
    hdr_open_next = hdr_open_reg;
    hdr_placed_next = hdr_placed_reg;
    if (pack_accept && rec_header_reg) begin
      hdr_placed_next = ~block_valid | (rec_end > area_bits);
      hdr_open_next   = hdr_placed_next;
    end else if (hdr_placed_reg && block_valid) begin
      hdr_placed_next = 1'b0;
      hdr_open_next   = 1'b0;
    end
    if (rec_load && (item_kind == `LROC_ITEM_HEADER)) begin
      hdr_open_next = 1'b1;
    end
  end

  assign block_data = chip_tagged ? {chip_id, block_start, block_area[`LROC_BLOCK_W-1-:AREA_W]} :
      block_area;

  always @(posedge clk_per) begin
    if (rst_per) begin
      rec_valid_reg   <= 1'b0;
      rec_data_reg    <= {REC_W{1'b0}};
      rec_len_reg     <= {LEN_W{1'b0}};
      rec_trailer_reg <= 1'b0;
      rec_header_reg  <= 1'b0;
      rec_more_reg    <= 1'b0;
      prev_valid_reg  <= 1'b0;
      prev_col_reg    <= {`LROC_CCOL_W{1'b0}};
      prev_row_reg    <= {`LROC_RROW_W{1'b0}};
      part_reg        <= {`LROC_BLOCK_W{1'b0}};
      pos_reg         <= {POS_W{1'b0}};
      hold_reg        <= 1'b0;
      hold_cnt_reg    <= {HOLD_W{1'b0}};
      flush_reg       <= 1'b0;
      start_reg       <= 1'b0;
      ev_done_reg     <= 1'b0;
      hdr_open_reg    <= 1'b0;
      hdr_placed_reg  <= 1'b0;
    end else begin
      rec_valid_reg   <= rec_valid_next;
      rec_data_reg    <= rec_data_next;
      rec_len_reg     <= rec_len_next;
      rec_trailer_reg <= rec_trailer_next;
      rec_header_reg  <= rec_header_next;
      rec_more_reg    <= rec_more_next;
      prev_valid_reg  <= prev_valid_next;
      prev_col_reg    <= prev_col_next;
      prev_row_reg    <= prev_row_next;
      part_reg        <= part_next;
      pos_reg         <= pos_next;
      hold_reg        <= hold_next;
      hold_cnt_reg    <= hold_cnt_next;
      flush_reg       <= flush_next;
      start_reg       <= start_next;
      ev_done_reg     <= pack_accept & rec_trailer_reg;
      hdr_open_reg    <= hdr_open_next;
      hdr_placed_reg  <= hdr_placed_next;
    end
  end

  assign ev_done  = ev_done_reg;
  // A record waiting in the record stage may still close the header's block.
  assign hdr_open = hdr_open_reg & ~rec_valid_reg;

  // ---------------------------------------------------------------------------
  // Block queue
  // ---------------------------------------------------------------------------
  // the packer uses the ready flag only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BLOCK_FIFO_AW:0] block_level;
  /* verilator lint_on UNUSEDSIGNAL */

  lroc_fifo #(
      .WIDTH(`LROC_BLOCK_W),
      .DEPTH(BLOCK_FIFO_DEPTH),
      .AW   (BLOCK_FIFO_AW)
  ) u_block_fifo (
      .clk    (clk_per),
      .rst    (rst_per),
      .s_valid(block_valid),
      .s_data (block_data),
      .s_ready(block_ready),
      .m_valid(m_block_valid),
      .m_data (m_block_data),
      .m_ready(m_block_ready),
      .level  (block_level)
  );

endmodule
