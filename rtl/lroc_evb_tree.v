// =============================================================================
// lroc_evb_tree.v : row accumulators and row ends of the tree format
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_tree (
    input  wire                     clk_per,
    input  wire                     rst_per,
    input  wire                     s_item_valid,
    input  wire [ `LROC_ITEM_W-1:0] s_item_data,
    output wire                     s_item_ready,
    input  wire                     col_empty,
    input  wire                     hdr_open,
    output wire                     m_item_valid,
    output wire [`LROC_PITEM_W-1:0] m_item_data,
    input  wire                     m_item_ready
);

  localparam ITEM_W = `LROC_ITEM_W;
  localparam REC_W = `LROC_ITEM_REC_W;
  localparam BODY_W = `LROC_PITEM_REC_W;
  localparam LEN_W = `LROC_PITEM_LEN_W;
  localparam OFFSETS = 1 << `LROC_OFFSET_W;
  localparam LEAVES = `LROC_TREE_LEAVES;
  localparam RCOLS = `LROC_RCOLS;
  localparam PIX = `LROC_PIX_PER_REGION;
  localparam TOT_W = `LROC_TOT_W;
  localparam TOTS_W = LEAVES * TOT_W;
  localparam REGION_TOTS_W = PIX * TOT_W;
  localparam HEADER_FORMAT = REC_W - `LROC_HEADER_BITS + `LROC_HDR_FORMAT;

  integer              o;

  // ---------------------------------------------------------------------------
  // Held item
  // ---------------------------------------------------------------------------
  reg                  hold_valid_reg;
  reg     [ITEM_W-1:0] hold_data_reg;
  wire                 hold_take;

  assign s_item_ready = ~rst_per & (~hold_valid_reg | hold_take);

  always @(posedge clk_per) begin
    if (rst_per) begin
      hold_valid_reg <= 1'b0;
    end else if (s_item_ready) begin
      hold_valid_reg <= s_item_valid;
    end
  end

  always @(posedge clk_per) begin
    if (s_item_ready) hold_data_reg <= s_item_data;
  end

  // item fields
  wire [`LROC_ITEM_KIND_W-1:0] hold_kind;
  wire [ `LROC_ITEM_LEN_W-1:0] hold_len;
  wire [            REC_W-1:0] hold_rec;
  // hit word bit 0 is spare
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `LROC_HIT_WORD_W-1:0] hold_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         hold_wide;
  wire [     `LROC_CCOL_W-1:0] hold_col;
  wire [     `LROC_RROW_W-1:0] hold_row;
  wire [     `LROC_RCOL_W-1:0] hold_rcol;
  wire [      `LROC_MAP_W-1:0] hold_map;
  wire [    REGION_TOTS_W-1:0] hold_tots;
  wire [   `LROC_OFFSET_W-1:0] hold_offset;

  assign hold_kind = hold_data_reg[`LROC_ITEM_KIND];
  assign hold_len = hold_data_reg[`LROC_ITEM_LEN];
  assign hold_rec = hold_data_reg[`LROC_ITEM_REC];
  assign hold_word = hold_rec[`LROC_IHIT_WORD];
  assign hold_wide = hold_rec[`LROC_IHIT_WIDE];
  assign hold_col = hold_rec[`LROC_IHIT_CCOL];
  assign hold_row = hold_word[`LROC_HW_RROW];
  assign hold_rcol = hold_word[`LROC_HW_RCOL];
  assign hold_map = hold_word[`LROC_HW_MAP];
  assign hold_offset = hold_word[`LROC_HW_OFFSET];
  assign hold_tots = {
    hold_word[`LROC_HW_TOT3],
    hold_word[`LROC_HW_TOT2],
    hold_word[`LROC_HW_TOT1],
    hold_word[`LROC_HW_TOT0]
  };

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg                       tree_reg;
  reg                       flush_reg;
  reg  [  `LROC_CCOL_W-1:0] row_col_reg;
  reg  [  `LROC_RROW_W-1:0] row_row_reg;
  reg                       row_wide_reg;
  reg  [ OFFSETS*RCOLS-1:0] present_reg;
  reg  [OFFSETS*LEAVES-1:0] map_reg;
  reg  [OFFSETS*TOTS_W-1:0] tots_reg;
  reg                       prev_valid_reg;
  reg  [  `LROC_CCOL_W-1:0] prev_col_reg;
  reg  [  `LROC_RROW_W-1:0] prev_row_reg;

  // ---------------------------------------------------------------------------
  // Row end
  // ---------------------------------------------------------------------------
  wire [       OFFSETS-1:0] filled;
  wire                      any_filled;
  wire                      hold_hit;
  wire                      hold_header;
  wire                      hold_trailer;
  wire                      hold_row_end;
  wire                      tree_hit;
  wire                      same_row;
  wire [         RCOLS-1:0] hold_present;
  wire                      end_other_row;
  wire                      end_repeat;
  wire                      end_marker;
  wire                      end_item;
  wire                      end_idle;
  wire                      enc_busy;
  wire                      held_end;
  wire                      flush_go;
  wire                      hold_wait;

  genvar offset;
  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_filled
      assign filled[offset] = |present_reg[offset*RCOLS+:RCOLS];
    end
  endgenerate

  assign any_filled = |filled;
  assign hold_hit = hold_valid_reg & (hold_kind == `LROC_ITEM_HIT);
  assign hold_header = hold_valid_reg & (hold_kind == `LROC_ITEM_HEADER);
  assign hold_trailer = hold_valid_reg & (hold_kind == `LROC_ITEM_TRAILER);
  assign hold_row_end = hold_valid_reg & (hold_kind == `LROC_ITEM_ROWEND);
  assign tree_hit = hold_hit & tree_reg;
  assign same_row = (hold_col == row_col_reg) & (hold_row == row_row_reg);
  assign hold_present = present_reg[hold_offset*RCOLS+:RCOLS];

  // causes, each only with a filled accumulator
  assign end_other_row = tree_hit & any_filled & ~same_row;
  assign end_repeat = tree_hit & any_filled & same_row & hold_present[hold_rcol];
  assign end_marker = hold_row_end & any_filled;
  assign end_item = (hold_header | hold_trailer) & any_filled;
  // The idle cause waits for an empty encoder, so that its records start in the
  // header's block.
  assign end_idle = ~hold_valid_reg & ~s_item_valid & ~enc_busy & hdr_open & col_empty & any_filled;
  assign held_end = end_other_row | end_repeat | end_marker | end_item;
  assign flush_go = flush_reg | held_end | end_idle;

  // The idle cause occurs only with an empty input, so the held item's handling
  // leaves it out and the input ready does not depend on s_item_valid.
  assign hold_wait = flush_reg | held_end;

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  // The filled accumulators leave lowest offset first, one per cycle, and the
  // held item waits until the last one has left.
  wire [       OFFSETS-1:0] pick;
  wire [`LROC_OFFSET_W-1:0] pick_offset;
  wire                      pick_last;
  wire                      enc_ready;
  wire                      emit;
  reg  [        LEAVES-1:0] pick_map;
  reg  [        TOTS_W-1:0] pick_tots;

  assign pick = filled & ~{filled[OFFSETS-2:0], 1'b0} & ~{filled[OFFSETS-3:0], 2'b00} &
      ~{filled[0], 3'b000};
  assign pick_offset = {pick[3] | pick[2], pick[3] | pick[1]};
  assign pick_last = ((filled & ~pick) == {OFFSETS{1'b0}});
  assign emit = flush_go & enc_ready;

  always @* begin
    pick_map  = {LEAVES{1'b0}};
    pick_tots = {TOTS_W{1'b0}};
    for (o = 0; o < OFFSETS; o = o + 1) begin
      pick_map  = pick_map | (map_reg[o*LEAVES+:LEAVES] & {LEAVES{pick[o]}});
      pick_tots = pick_tots | (tots_reg[o*TOTS_W+:TOTS_W] & {TOTS_W{pick[o]}});
    end
  end

  // row step from the previous record of the event
  wire [`LROC_RROW_W:0] row_step;
  wire                  use_delta;

  assign row_step = {1'b0, row_row_reg} - {1'b0, prev_row_reg};
  assign use_delta = prev_valid_reg & (prev_col_reg == row_col_reg) & ~row_step[`LROC_RROW_W] &
      (row_step[`LROC_RROW_W-1:`LROC_DELTA_W] == {(`LROC_RROW_W - `LROC_DELTA_W) {1'b0}});

  // ---------------------------------------------------------------------------
  // Held item handling
  // ---------------------------------------------------------------------------
  wire merge;
  wire pass;
  wire pass_hit;
  wire drop;

  assign merge = tree_hit & ~hold_wait;
  assign pass = (hold_header | hold_trailer | (hold_hit & ~tree_reg)) & ~hold_wait;
  assign pass_hit = hold_kind == `LROC_ITEM_HIT;
  assign drop = hold_row_end & ~hold_wait;
  assign hold_take = merge | drop | (pass & enc_ready);

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  reg [ OFFSETS*RCOLS-1:0] present_next;
  reg [OFFSETS*LEAVES-1:0] map_next;

  always @* begin
    present_next = present_reg;
    map_next     = map_reg;
    for (o = 0; o < OFFSETS; o = o + 1) begin
      if (emit && pick[o]) begin
        present_next[o*RCOLS+:RCOLS] = {RCOLS{1'b0}};
        map_next[o*LEAVES+:LEAVES]   = {LEAVES{1'b0}};
      end
    end
    if (merge) begin
      present_next[hold_offset*RCOLS+hold_rcol] = 1'b1;
      map_next[hold_offset*LEAVES+hold_rcol*PIX+:PIX] = hold_map;
    end
  end

  always @(posedge clk_per) begin
    if (merge) begin
      tots_reg[hold_offset*TOTS_W+hold_rcol*REGION_TOTS_W+:REGION_TOTS_W] <= hold_tots;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      tree_reg       <= 1'b0;
      flush_reg      <= 1'b0;
      row_col_reg    <= {`LROC_CCOL_W{1'b0}};
      row_row_reg    <= {`LROC_RROW_W{1'b0}};
      row_wide_reg   <= 1'b0;
      present_reg    <= {(OFFSETS * RCOLS) {1'b0}};
      map_reg        <= {(OFFSETS * LEAVES) {1'b0}};
      prev_valid_reg <= 1'b0;
      prev_col_reg   <= {`LROC_CCOL_W{1'b0}};
      prev_row_reg   <= {`LROC_RROW_W{1'b0}};
    end else begin
      flush_reg   <= flush_go & ~(emit & pick_last);
      present_reg <= present_next;
      map_reg     <= map_next;

      if (pass && enc_ready && hold_header) begin
        tree_reg       <= hold_rec[HEADER_FORMAT];
        prev_valid_reg <= 1'b0;
      end

      if (merge) begin
        row_col_reg  <= hold_col;
        row_row_reg  <= hold_row;
        row_wide_reg <= hold_wide;
      end

      if (emit) begin
        prev_valid_reg <= 1'b1;
        prev_col_reg   <= row_col_reg;
        prev_row_reg   <= row_row_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  wire [BODY_W-1:0] pass_body;

  assign pass_body = pass_hit ? {{(BODY_W - REC_W) {1'b0}}, hold_rec} :
      {hold_rec, {(BODY_W - REC_W) {1'b0}}};

  lroc_evb_tree_enc u_enc (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .s_rec_valid (emit | pass),
      .s_rec_pass  (~flush_go),
      .s_rec_kind  (hold_kind),
      .s_rec_len   ({{(LEN_W - `LROC_ITEM_LEN_W) {1'b0}}, hold_len}),
      .s_rec_body  (flush_go ? pick_tots : pass_body),
      .s_rec_map   (pick_map),
      .s_rec_delta (use_delta),
      .s_rec_wide  (row_wide_reg),
      .s_rec_col   (row_col_reg),
      .s_rec_row   (row_row_reg),
      .s_rec_diff  (row_step[`LROC_DELTA_W-1:0]),
      .s_rec_offset(pick_offset),
      .s_rec_ready (enc_ready),
      .m_item_valid(m_item_valid),
      .busy        (enc_busy),
      .m_item_data (m_item_data),
      .m_item_ready(m_item_ready)
  );

endmodule
