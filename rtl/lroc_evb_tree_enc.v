// =============================================================================
// lroc_evb_tree_enc.v : tree-record encoder pipeline
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_tree_enc (
    input  wire                         clk_per,
    input  wire                         rst_per,
    input  wire                         s_rec_valid,
    input  wire                         s_rec_pass,
    input  wire [`LROC_ITEM_KIND_W-1:0] s_rec_kind,
    input  wire [`LROC_PITEM_LEN_W-1:0] s_rec_len,
    input  wire [`LROC_PITEM_REC_W-1:0] s_rec_body,
    input  wire [`LROC_TREE_LEAVES-1:0] s_rec_map,
    input  wire                         s_rec_delta,
    input  wire                         s_rec_wide,
    input  wire [     `LROC_CCOL_W-1:0] s_rec_col,
    input  wire [     `LROC_RROW_W-1:0] s_rec_row,
    input  wire [    `LROC_DELTA_W-1:0] s_rec_diff,
    input  wire [   `LROC_OFFSET_W-1:0] s_rec_offset,
    output wire                         s_rec_ready,
    output wire                         m_item_valid,
    output wire                         busy,
    output wire [    `LROC_PITEM_W-1:0] m_item_data,
    input  wire                         m_item_ready
);

  localparam LEAVES = `LROC_TREE_LEAVES;
  localparam KIND_W = `LROC_ITEM_KIND_W;
  localparam LEN_W = `LROC_PITEM_LEN_W;
  localparam BODY_W = `LROC_PITEM_REC_W;
  localparam TOT_W = `LROC_TOT_W;
  localparam COUNT_W = `LROC_TREE_LEAF_W + 1;
  localparam POS_W = `LROC_TREE_LEAF_W;

  // record prefix: type, address or row step, window offset
  localparam PREFIX_W = 2 + `LROC_CCOL_W + `LROC_RROW_W + `LROC_OFFSET_W;
  localparam PREFIX_LEN_W = 5;
  localparam [PREFIX_LEN_W-1:0] ABS_LEN = 2 + `LROC_CCOL_W + `LROC_RROW_W;
  localparam [PREFIX_LEN_W-1:0] DELTA_LEN = 2 + `LROC_DELTA_W;
  localparam [PREFIX_LEN_W-1:0] OFFSET_LEN = `LROC_OFFSET_W;

  // code widths of the pair, quad and octet subtrees and of the root's own code
  localparam PAIR_W = 2;
  localparam QUAD_W = 6;
  localparam QUAD_LEN_W = 3;
  localparam OCTET_W = 14;
  localparam OCTET_LEN_W = 4;
  localparam ROOT_W = 2;

  localparam REC_W = `LROC_TREE_REC_MAX;
  localparam SHIFT_W = 6;
  localparam [LEN_W-1:0] PART_LEN = BODY_W;
  localparam TAIL_W = REC_W - BODY_W;

  integer leaf;
  integer slot;

  // ---------------------------------------------------------------------------
  // Stage handshakes
  // ---------------------------------------------------------------------------
  reg in_valid_reg;
  reg quad_valid_reg;
  reg octet_valid_reg;
  reg octet_half_reg;
  reg octet_pass_reg;
  reg out_valid_reg;

  wire octet_long;
  wire out_free;
  wire octet_send;
  wire octet_leave;
  wire octet_free;
  wire quad_free;
  wire in_free;

  assign out_free    = ~out_valid_reg | m_item_ready;
  assign octet_send  = octet_valid_reg & out_free;
  assign octet_leave = octet_send & (octet_pass_reg | ~octet_long | octet_half_reg);
  assign octet_free  = ~octet_valid_reg | octet_leave;
  assign quad_free   = ~quad_valid_reg | octet_free;
  assign in_free     = ~in_valid_reg | quad_free;

  // ---------------------------------------------------------------------------
  // Input skid
  // ---------------------------------------------------------------------------
  // An item offered while the input stage is held waits here, so the input
  // ready comes from a flop and the tree unit's hold does not wait on the
  // stage chain back from the packer.
  reg                       skid_valid_reg;
  reg                       skid_pass_reg;
  reg  [        KIND_W-1:0] skid_kind_reg;
  reg  [         LEN_W-1:0] skid_len_reg;
  reg  [        BODY_W-1:0] skid_body_reg;
  reg  [        LEAVES-1:0] skid_map_reg;
  reg                       skid_delta_reg;
  reg                       skid_wide_reg;
  reg  [  `LROC_CCOL_W-1:0] skid_col_reg;
  reg  [  `LROC_RROW_W-1:0] skid_row_reg;
  reg  [ `LROC_DELTA_W-1:0] skid_diff_reg;
  reg  [`LROC_OFFSET_W-1:0] skid_offset_reg;
  wire                      src_valid;
  wire                      src_pass;
  wire [        KIND_W-1:0] src_kind;
  wire [         LEN_W-1:0] src_len;
  wire [        BODY_W-1:0] src_body;
  wire [        LEAVES-1:0] src_map;
  wire                      src_delta;
  wire                      src_wide;
  wire [  `LROC_CCOL_W-1:0] src_col;
  wire [  `LROC_RROW_W-1:0] src_row;
  wire [ `LROC_DELTA_W-1:0] src_diff;
  wire [`LROC_OFFSET_W-1:0] src_offset;

  assign s_rec_ready = ~skid_valid_reg;
  assign src_valid = skid_valid_reg | s_rec_valid;
  assign src_pass = skid_valid_reg ? skid_pass_reg : s_rec_pass;
  assign src_kind = skid_valid_reg ? skid_kind_reg : s_rec_kind;
  assign src_len = skid_valid_reg ? skid_len_reg : s_rec_len;
  assign src_body = skid_valid_reg ? skid_body_reg : s_rec_body;
  assign src_map = skid_valid_reg ? skid_map_reg : s_rec_map;
  assign src_delta = skid_valid_reg ? skid_delta_reg : s_rec_delta;
  assign src_wide = skid_valid_reg ? skid_wide_reg : s_rec_wide;
  assign src_col = skid_valid_reg ? skid_col_reg : s_rec_col;
  assign src_row = skid_valid_reg ? skid_row_reg : s_rec_row;
  assign src_diff = skid_valid_reg ? skid_diff_reg : s_rec_diff;
  assign src_offset = skid_valid_reg ? skid_offset_reg : s_rec_offset;

  always @(posedge clk_per) begin
    if (rst_per) begin
      skid_valid_reg <= 1'b0;
    end else if (skid_valid_reg) begin
      skid_valid_reg <= ~in_free;
    end else begin
      skid_valid_reg <= s_rec_valid & ~in_free;
    end
  end

  always @(posedge clk_per) begin
    if (!skid_valid_reg) begin
      skid_pass_reg <= s_rec_pass;
      skid_kind_reg <= s_rec_kind;
      skid_len_reg <= s_rec_len;
      skid_body_reg <= s_rec_body;
      skid_map_reg <= s_rec_map;
      skid_delta_reg <= s_rec_delta;
      skid_wide_reg <= s_rec_wide;
      skid_col_reg <= s_rec_col;
      skid_row_reg <= s_rec_row;
      skid_diff_reg <= s_rec_diff;
      skid_offset_reg <= s_rec_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  reg                      in_pass_reg;
  reg [        KIND_W-1:0] in_kind_reg;
  reg [         LEN_W-1:0] in_len_reg;
  reg [        BODY_W-1:0] in_body_reg;
  reg [        LEAVES-1:0] in_map_reg;
  reg                      in_delta_reg;
  reg                      in_wide_reg;
  reg [  `LROC_CCOL_W-1:0] in_col_reg;
  reg [  `LROC_RROW_W-1:0] in_row_reg;
  reg [ `LROC_DELTA_W-1:0] in_diff_reg;
  reg [`LROC_OFFSET_W-1:0] in_offset_reg;

  always @(posedge clk_per) begin
    if (in_free) begin
      in_pass_reg   <= src_pass;
      in_kind_reg   <= src_kind;
      in_len_reg    <= src_len;
      in_body_reg   <= src_body;
      in_map_reg    <= src_map;
      in_delta_reg  <= src_delta;
      in_wide_reg   <= src_wide;
      in_col_reg    <= src_col;
      in_row_reg    <= src_row;
      in_diff_reg   <= src_diff;
      in_offset_reg <= src_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix
  // ---------------------------------------------------------------------------
  wire [`LROC_OFFSET_W-1:0] offset_field;
  wire [      PREFIX_W-1:0] prefix;
  wire [  PREFIX_LEN_W-1:0] prefix_len;

  assign offset_field = in_wide_reg ? in_offset_reg : {`LROC_OFFSET_W{1'b0}};
  assign prefix = in_delta_reg ?
      {`LROC_REC_HIT_DELTA, in_diff_reg, offset_field,
       {(PREFIX_W - 2 - `LROC_DELTA_W - `LROC_OFFSET_W) {1'b0}}} :
      {`LROC_REC_HIT_ABS, in_col_reg, in_row_reg, offset_field};
  assign prefix_len = (in_delta_reg ? DELTA_LEN : ABS_LEN) +
      (in_wide_reg ? OFFSET_LEN : {PREFIX_LEN_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Pair and quad codes
  // ---------------------------------------------------------------------------
  // A node writes {right, left & right}: 0 for the left half only, 10 for the
  // right half only, 11 for both. Codes are left-aligned in their field.
  wire [    8*PAIR_W-1:0] pair_code;
  wire [         8*2-1:0] pair_len;
  wire [    4*QUAD_W-1:0] quad_code;
  wire [4*QUAD_LEN_W-1:0] quad_len;

  genvar node;
  generate
    for (node = 0; node < 8; node = node + 1) begin : g_pair
      wire left;
      wire right;

      assign left = in_map_reg[2*node];
      assign right = in_map_reg[2*node+1];
      assign pair_code[node*PAIR_W+:PAIR_W] = {right, left & right};
      assign pair_len[node*2+:2] = right ? 2'd2 : {1'b0, left};
    end

    for (node = 0; node < 4; node = node + 1) begin : g_quad
      wire                  left;
      wire                  right;
      wire [           1:0] own_len;
      wire [           1:0] left_len;
      wire [           1:0] right_len;
      wire [    QUAD_W-1:0] own_part;
      wire [    QUAD_W-1:0] left_part;
      wire [    QUAD_W-1:0] right_part;
      wire [QUAD_LEN_W-1:0] right_shift;

      assign left = |in_map_reg[4*node+:2];
      assign right = |in_map_reg[4*node+2+:2];
      assign own_len = right ? 2'd2 : {1'b0, left};
      assign left_len = pair_len[(2*node)*2+:2];
      assign right_len = pair_len[(2*node+1)*2+:2];
      assign own_part = {right, left & right, {(QUAD_W - 2) {1'b0}}};
      assign left_part = {pair_code[(2*node)*PAIR_W+:PAIR_W], {(QUAD_W - PAIR_W) {1'b0}}} >>
          own_len;
      assign right_shift = {1'b0, own_len} + {1'b0, left_len};
      assign right_part = {pair_code[(2*node+1)*PAIR_W+:PAIR_W], {(QUAD_W - PAIR_W) {1'b0}}} >>
          right_shift;
      assign quad_code[node*QUAD_W+:QUAD_W] = own_part | left_part | right_part;
      assign quad_len[node*QUAD_LEN_W+:QUAD_LEN_W] = right_shift + {1'b0, right_len};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Prefix counts of the map
  // ---------------------------------------------------------------------------
  // pos of a leaf is the number of fired leaves below it, so its ToT slot
  wire [         4*3-1:0] quad_sum;
  wire [         4*4-1:0] quad_base;
  wire [LEAVES*POS_W-1:0] leaf_pos;
  wire [     COUNT_W-1:0] fired;

  generate
    for (node = 0; node < 4; node = node + 1) begin : g_quad_sum
      wire [1:0] low_sum;
      wire [1:0] high_sum;

      assign low_sum = {1'b0, in_map_reg[4*node]} + {1'b0, in_map_reg[4*node+1]};
      assign high_sum = {1'b0, in_map_reg[4*node+2]} + {1'b0, in_map_reg[4*node+3]};
      assign quad_sum[node*3+:3] = {1'b0, low_sum} + {1'b0, high_sum};

      assign leaf_pos[(4*node)*POS_W+:POS_W] = quad_base[node*4+:4];
      assign leaf_pos[(4*node+1)*POS_W+:POS_W] = quad_base[node*4+:4] + {3'd0, in_map_reg[4*node]};
      assign leaf_pos[(4*node+2)*POS_W+:POS_W] = quad_base[node*4+:4] + {2'd0, low_sum};
      assign leaf_pos[(4*node+3)*POS_W+:POS_W] = quad_base[node*4+:4] + {2'd0, low_sum} +
          {3'd0, in_map_reg[4*node+2]};
    end
  endgenerate

  assign quad_base[0+:4] = 4'd0;
  assign quad_base[4+:4] = {1'b0, quad_sum[0+:3]};
  assign quad_base[8+:4] = {1'b0, quad_sum[0+:3]} + {1'b0, quad_sum[3+:3]};
  assign quad_base[12+:4] = {1'b0, quad_sum[0+:3]} + {1'b0, quad_sum[3+:3]} +
      {1'b0, quad_sum[6+:3]};
  assign fired = {1'b0, quad_base[12+:4]} + {2'd0, quad_sum[9+:3]};

  // ---------------------------------------------------------------------------
  // Quad stage
  // ---------------------------------------------------------------------------
  reg                    quad_pass_reg;
  reg [      KIND_W-1:0] quad_kind_reg;
  reg [       LEN_W-1:0] quad_len_reg;
  reg [      BODY_W-1:0] quad_body_reg;
  reg [      LEAVES-1:0] quad_map_reg;
  reg [    PREFIX_W-1:0] quad_prefix_reg;
  reg [PREFIX_LEN_W-1:0] quad_prefix_len_reg;
  reg [    4*QUAD_W-1:0] quad_code_reg;
  reg [4*QUAD_LEN_W-1:0] quad_code_len_reg;
  reg [LEAVES*POS_W-1:0] quad_pos_reg;
  reg [     COUNT_W-1:0] quad_fired_reg;

  always @(posedge clk_per) begin
    if (quad_free) begin
      quad_pass_reg       <= in_pass_reg;
      quad_kind_reg       <= in_kind_reg;
      quad_len_reg        <= in_len_reg;
      quad_body_reg       <= in_body_reg;
      quad_map_reg        <= in_map_reg;
      quad_prefix_reg     <= prefix;
      quad_prefix_len_reg <= prefix_len;
      quad_code_reg       <= quad_code;
      quad_code_len_reg   <= quad_len;
      quad_pos_reg        <= leaf_pos;
      quad_fired_reg      <= fired;
    end
  end

  // ---------------------------------------------------------------------------
  // Octet and root codes
  // ---------------------------------------------------------------------------
  wire [    2*OCTET_W-1:0] octet_code;
  wire [2*OCTET_LEN_W-1:0] octet_len;
  wire                     root_left;
  wire                     root_right;
  wire [       ROOT_W-1:0] root_code;
  wire [              1:0] root_len;

  generate
    for (node = 0; node < 2; node = node + 1) begin : g_octet
      wire                   left;
      wire                   right;
      wire [            1:0] own_len;
      wire [ QUAD_LEN_W-1:0] left_len;
      wire [ QUAD_LEN_W-1:0] right_len;
      wire [    OCTET_W-1:0] own_part;
      wire [    OCTET_W-1:0] left_part;
      wire [    OCTET_W-1:0] right_part;
      wire [OCTET_LEN_W-1:0] right_shift;

      assign left = |quad_map_reg[8*node+:4];
      assign right = |quad_map_reg[8*node+4+:4];
      assign own_len = right ? 2'd2 : {1'b0, left};
      assign left_len = quad_code_len_reg[(2*node)*QUAD_LEN_W+:QUAD_LEN_W];
      assign right_len = quad_code_len_reg[(2*node+1)*QUAD_LEN_W+:QUAD_LEN_W];
      assign own_part = {right, left & right, {(OCTET_W - 2) {1'b0}}};
      assign left_part = {quad_code_reg[(2*node)*QUAD_W+:QUAD_W], {(OCTET_W - QUAD_W) {1'b0}}} >>
          own_len;
      assign right_shift = {2'd0, own_len} + {1'b0, left_len};
      assign right_part = {quad_code_reg[(2*node+1)*QUAD_W+:QUAD_W], {(OCTET_W - QUAD_W) {1'b0}}}
          >> right_shift;
      assign octet_code[node*OCTET_W+:OCTET_W] = own_part | left_part | right_part;
      assign octet_len[node*OCTET_LEN_W+:OCTET_LEN_W] = right_shift + {1'b0, right_len};
    end
  endgenerate

  assign root_left  = |quad_map_reg[LEAVES/2-1:0];
  assign root_right = |quad_map_reg[LEAVES-1:LEAVES/2];
  assign root_code  = {root_right, root_left & root_right};
  assign root_len   = root_right ? 2'd2 : {1'b0, root_left};

  // ---------------------------------------------------------------------------
  // Field positions and length
  // ---------------------------------------------------------------------------
  wire [SHIFT_W-1:0] low_shift;
  wire [SHIFT_W-1:0] high_shift;
  wire [SHIFT_W-1:0] tots_shift;
  wire [  LEN_W-1:0] total_len;

  assign low_shift  = {1'b0, quad_prefix_len_reg} + {4'd0, root_len};
  assign high_shift = low_shift + {2'd0, octet_len[0+:OCTET_LEN_W]};
  assign tots_shift = high_shift + {2'd0, octet_len[OCTET_LEN_W+:OCTET_LEN_W]};
  assign total_len  = {1'b0, tots_shift} + {quad_fired_reg, 2'b00};

  // ---------------------------------------------------------------------------
  // ToT compaction
  // ---------------------------------------------------------------------------
  // Slot s takes the ToT of the fired leaf with s fired leaves below it. The
  // first slot is the most significant field.
  reg [BODY_W-1:0] tots_compact;

  always @* begin
    tots_compact = {BODY_W{1'b0}};
    for (slot = 0; slot < LEAVES; slot = slot + 1) begin
      for (leaf = slot; leaf < LEAVES; leaf = leaf + 1) begin
        if (quad_map_reg[leaf] && (quad_pos_reg[leaf*POS_W+:POS_W] == slot[POS_W-1:0])) begin
          tots_compact[BODY_W-1-slot*TOT_W-:TOT_W] = tots_compact[BODY_W-1-slot*TOT_W-:TOT_W] |
              quad_body_reg[leaf*TOT_W+:TOT_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Octet stage
  // ---------------------------------------------------------------------------
  reg [      KIND_W-1:0] octet_kind_reg;
  reg [       LEN_W-1:0] octet_len_reg;
  reg [      BODY_W-1:0] octet_body_reg;
  reg [    PREFIX_W-1:0] octet_prefix_reg;
  reg [PREFIX_LEN_W-1:0] octet_prefix_len_reg;
  reg [      ROOT_W-1:0] octet_root_reg;
  reg [   2*OCTET_W-1:0] octet_code_reg;
  reg [     SHIFT_W-1:0] octet_low_shift_reg;
  reg [     SHIFT_W-1:0] octet_high_shift_reg;
  reg [     SHIFT_W-1:0] octet_tots_shift_reg;

  always @(posedge clk_per) begin
    if (octet_free) begin
      octet_pass_reg       <= quad_pass_reg;
      octet_kind_reg       <= quad_kind_reg;
      octet_len_reg        <= quad_pass_reg ? quad_len_reg : total_len;
      octet_body_reg       <= quad_pass_reg ? quad_body_reg : tots_compact;
      octet_prefix_reg     <= quad_prefix_reg;
      octet_prefix_len_reg <= quad_prefix_len_reg;
      octet_root_reg       <= root_code;
      octet_code_reg       <= octet_code;
      octet_low_shift_reg  <= low_shift;
      octet_high_shift_reg <= high_shift;
      octet_tots_shift_reg <= tots_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Record placement
  // ---------------------------------------------------------------------------
  wire [ REC_W-1:0] record;
  wire [BODY_W-1:0] first_part;
  wire [BODY_W-1:0] second_part;

  assign record = {octet_prefix_reg, {(REC_W - PREFIX_W) {1'b0}}} |
      ({octet_root_reg, {(REC_W - ROOT_W) {1'b0}}} >> octet_prefix_len_reg) |
      ({octet_code_reg[0+:OCTET_W], {(REC_W - OCTET_W) {1'b0}}} >> octet_low_shift_reg) |
      ({octet_code_reg[OCTET_W+:OCTET_W], {(REC_W - OCTET_W) {1'b0}}} >> octet_high_shift_reg) |
      ({octet_body_reg, {(REC_W - BODY_W) {1'b0}}} >> octet_tots_shift_reg);

  assign octet_long = (octet_len_reg > PART_LEN);
  assign first_part = record[REC_W-1-:BODY_W];
  assign second_part = {record[TAIL_W-1:0], {(BODY_W - TAIL_W) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  // A record longer than one item leaves in two cycles and holds the octet
  // stage for both.
  reg  [`LROC_PITEM_W-1:0] out_data_reg;
  reg  [`LROC_PITEM_W-1:0] out_data_next;
  wire [        LEN_W-1:0] part_len;

  assign part_len = ~octet_long ? octet_len_reg :
      (octet_half_reg ? octet_len_reg - PART_LEN : PART_LEN);

  always @* begin
    if (octet_pass_reg) begin
      out_data_next = {octet_kind_reg, 1'b0, octet_len_reg, octet_body_reg};
    end else begin
      out_data_next = {
        `LROC_PITEM_RECORD,
        octet_long & ~octet_half_reg,
        part_len,
        octet_half_reg ? second_part : first_part
      };
    end
  end

  always @(posedge clk_per) begin
    if (octet_send) begin
      out_data_reg <= out_data_next;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      in_valid_reg    <= 1'b0;
      quad_valid_reg  <= 1'b0;
      octet_valid_reg <= 1'b0;
      octet_half_reg  <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (in_free) in_valid_reg <= src_valid;
      if (quad_free) quad_valid_reg <= in_valid_reg;
      if (octet_free) octet_valid_reg <= quad_valid_reg;
      if (octet_leave) begin
        octet_half_reg <= 1'b0;
      end else if (octet_send && !octet_pass_reg) begin
        octet_half_reg <= 1'b1;
      end
      if (out_free) out_valid_reg <= octet_send;
    end
  end

  assign m_item_valid = out_valid_reg;
  assign busy = skid_valid_reg | in_valid_reg | quad_valid_reg | octet_valid_reg | out_valid_reg;
  assign m_item_data = out_data_reg;

endmodule
