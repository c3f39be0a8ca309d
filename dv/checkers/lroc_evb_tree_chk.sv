// =============================================================================
// lroc_evb_tree_chk.sv : handshake, hit count and record checks for lroc_evb_tree
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_tree_chk (
    input wire                     clk_per,
    input wire                     rst_per,
    input wire                     s_item_valid,
    input wire [ `LROC_ITEM_W-1:0] s_item_data,
    input wire                     s_item_ready,
    input wire                     col_empty,
    input wire                     hdr_open,
    input wire                     m_item_valid,
    input wire [`LROC_PITEM_W-1:0] m_item_data,
    input wire                     m_item_ready,
    input wire                     hold_valid,
    // the kind, the row-end causes and the hit fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `LROC_ITEM_W-1:0] hold_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             15:0] present,
    input wire [             63:0] map,
    input wire                     flush,
    input wire                     flush_go,
    input wire                     end_other_row,
    input wire                     end_repeat,
    input wire                     end_marker,
    input wire                     end_item,
    input wire                     end_idle,
    input wire                     merge,
    input wire                     enc_valid,
    input wire                     enc_pass,
    input wire                     enc_ready,
    input wire [             15:0] enc_map
);

  localparam OFFSETS = 4;
  localparam RCOLS = `LROC_RCOLS;
  localparam PIX = `LROC_PIX_PER_REGION;
  localparam LEAVES = `LROC_TREE_LEAVES;
  localparam ITEM_REC_W = `LROC_ITEM_REC_W;
  localparam BODY_W = `LROC_PITEM_REC_W;
  localparam BALANCE_W = 6;

  function automatic [2:0] region_count(input [LEAVES-1:0] leaves);
    integer r;
    region_count = 3'd0;
    for (r = 0; r < RCOLS; r = r + 1) begin
      region_count = region_count + {2'd0, |leaves[r*PIX+:PIX]};
    end
  endfunction

  function automatic [4:0] bit_count(input [OFFSETS*RCOLS-1:0] bits);
    integer b;
    bit_count = 5'd0;
    for (b = 0; b < OFFSETS * RCOLS; b = b + 1) begin
      bit_count = bit_count + {4'd0, bits[b]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Item fields
  // ---------------------------------------------------------------------------
  wire [ 1:0] in_kind;
  wire [ 3:0] in_map;
  wire        in_take;
  wire [ 1:0] hold_kind;
  wire [ 3:0] hold_map;
  wire [ 1:0] hold_rcol;
  wire [ 1:0] hold_offset;
  wire        hold_hit;
  wire [ 1:0] out_kind;
  wire        out_more;
  wire [ 6:0] out_len;
  wire [63:0] out_body;
  wire        out_take;

  assign in_kind     = s_item_data[`LROC_ITEM_KIND];
  assign in_map      = s_item_data[`LROC_HW_MAP];
  assign in_take     = s_item_valid & s_item_ready;
  assign hold_kind   = hold_data[`LROC_ITEM_KIND];
  assign hold_map    = hold_data[`LROC_HW_MAP];
  assign hold_rcol   = hold_data[`LROC_HW_RCOL];
  assign hold_offset = hold_data[`LROC_HW_OFFSET];
  assign hold_hit    = hold_valid & (hold_kind == `LROC_ITEM_HIT);
  assign out_kind    = m_item_data[`LROC_PITEM_KIND];
  assign out_more    = m_item_data[`LROC_PITEM_MORE];
  assign out_len     = m_item_data[`LROC_PITEM_LEN];
  assign out_body    = m_item_data[`LROC_PITEM_REC];
  assign out_take    = m_item_valid & m_item_ready;

  // headers in the builder record and in the packer record
  wire [`LROC_HEADER_BITS-1:0] in_header;
  wire [`LROC_HEADER_BITS-1:0] out_header;

  assign in_header  = s_item_data[ITEM_REC_W-1-:`LROC_HEADER_BITS];
  assign out_header = out_body[BODY_W-1-:`LROC_HEADER_BITS];

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The flags take an initial value so that they are clear
  // before the first edge.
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
  // Hit balance of the accumulators
  // ---------------------------------------------------------------------------
  // Hits taken at the input, less the hits and regions handed to the encoder,
  // equal the regions held in the accumulators and the held hit.
  reg  [    BALANCE_W-1:0] balance_reg;
  wire [    BALANCE_W-1:0] balance_in;
  wire [    BALANCE_W-1:0] balance_out;
  wire [    BALANCE_W-1:0] balance_held;
  wire [OFFSETS*RCOLS-1:0] present_map;
  wire                     map_ok;
  wire                     hold_present;
  wire [              2:0] enc_regions;
  wire [              4:0] present_count;
  wire                     event_edge;

  assign enc_regions = region_count(enc_map);
  assign present_count = bit_count(present);

  assign balance_in = {{(BALANCE_W - 1) {1'b0}}, in_take & (in_kind == `LROC_ITEM_HIT)};
  assign balance_out = ~(enc_valid & enc_ready) ? {BALANCE_W{1'b0}} :
      enc_pass ? {{(BALANCE_W - 1) {1'b0}}, hold_kind == `LROC_ITEM_HIT} :
      {{(BALANCE_W - 3) {1'b0}}, enc_regions};

  genvar offset;
  generate
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_offset
      genvar region;
      for (region = 0; region < RCOLS; region = region + 1) begin : g_region
        assign present_map[offset*RCOLS+region] = |map[offset*LEAVES+region*PIX+:PIX];
      end
    end
  endgenerate

  assign map_ok = (present == present_map);
  assign balance_held = {{(BALANCE_W - 5) {1'b0}}, present_count} +
      {{(BALANCE_W - 1) {1'b0}}, hold_hit};
  assign hold_present = present[hold_offset*RCOLS+hold_rcol];

  // a header or trailer handed to the encoder
  assign event_edge = enc_valid & enc_ready & enc_pass & hold_valid &
      ((hold_kind == `LROC_ITEM_HEADER) | (hold_kind == `LROC_ITEM_TRAILER));

  always @(posedge clk_per) begin
    if (rst_per) begin
      balance_reg <= {BALANCE_W{1'b0}};
    end else begin
      balance_reg <= balance_reg + balance_in - balance_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Formal properties
  // ---------------------------------------------------------------------------
  // The item FIFO sends hit words with a fired pixel only, which the counts
  // need. The balance, the region flags and the flush flag are helpers that
  // make the count inductive.
`ifdef FORMAL
  always @* begin
    assume (!(s_item_valid && (in_kind == `LROC_ITEM_HIT)) || (in_map != 4'd0));
    if (!check_off) begin
      f_tree_event : assert (!event_edge || (balance_reg == {BALANCE_W{1'b0}}));
      f_tree_region : assert (!merge || !hold_present);
      f_tree_balance : assert (balance_reg == balance_held);
      f_tree_map : assert (map_ok);
      f_tree_hold : assert (!hold_hit || (hold_map != 4'd0));
      f_tree_flush : assert (!flush || (present != 16'd0));
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Record decoding
  // ---------------------------------------------------------------------------
  // Node codes are read in preorder. Heap index n has children 2n and 2n + 1,
  // and the children of nodes 8 to 15 are leaves 2n - 16 and 2n - 15.
  localparam [4*15-1:0] PREORDER = {
    4'd15, 4'd14, 4'd7, 4'd13, 4'd12, 4'd6, 4'd3, 4'd11, 4'd10, 4'd5, 4'd9, 4'd8, 4'd4, 4'd2, 4'd1
  };

  function automatic bit decode(input bit [127:0] rec, input int len, input bit wide,
                                output bit [15:0] leaves, output bit [11:0] codes);
    bit [15:0] held;
    int pos;
    int fired;
    int node;
    int level;
    bit left;
    bit right;
    leaves = 16'd0;
    codes  = 12'd0;
    held   = 16'd2;
    case (rec[127:126])
      2'b10:   pos = 14;
      2'b01:   pos = 6;
      default: return 1'b0;
    endcase
    if (wide) pos = pos + 2;
    for (int step = 0; step < 15; step++) begin
      node  = int'(PREORDER[step*4+:4]);
      level = (node >= 8) ? 0 : (node >= 4) ? 1 : (node >= 2) ? 2 : 3;
      if (held[node]) begin
        if (!rec[127-pos]) begin
          left = 1'b1;
          right = 1'b0;
          pos = pos + 1;
          codes[level*3] = 1'b1;
        end else begin
          left  = rec[126-pos];
          right = 1'b1;
          pos   = pos + 2;
          if (left) codes[level*3+2] = 1'b1;
          else codes[level*3+1] = 1'b1;
        end
        if (node >= 8) begin
          leaves[2*node-16] = left;
          leaves[2*node-15] = right;
        end else begin
          held[2*node]   = left;
          held[2*node+1] = right;
        end
      end
    end
    fired = $countones(leaves);
    return (len == pos + 4 * fired) && (len >= `LROC_TREE_REC_MIN) && (len <= `LROC_TREE_REC_MAX);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-event hit counts
  // ---------------------------------------------------------------------------
  // Hits are counted at both ends from reset. At each trailer taken, the input
  // count is queued, and the output count must match it when the same trailer
  // leaves.
  localparam QUEUE = 8;

  int         in_hits;
  int         out_hits;
  int         trailer_in;
  int         trailer_out;
  int         queue         [QUEUE];
  bit         tree_in;
  bit         tree_out;
  bit         wide_out;
  bit         part_pending;
  bit [ 63:0] part_first;
  bit [127:0] record_whole;
  int         record_len;
  bit         record_done;
  bit         record_ok;
  bit [ 15:0] record_leaves;
  bit [ 11:0] record_codes;
  bit         count_ok;

  always @* begin
    record_whole = part_pending ? {part_first, out_body} : {out_body, 64'd0};
    record_len = int'(out_len) + (part_pending ? 64 : 0);
    record_done = out_take && (out_kind == `LROC_PITEM_RECORD) && !out_more;
    record_ok = decode(record_whole, record_len, wide_out, record_leaves, record_codes);
    count_ok = !(out_take && (out_kind == `LROC_ITEM_TRAILER)) ||
        ((trailer_out != trailer_in) && (queue[trailer_out%QUEUE] == out_hits));
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      in_hits      <= 0;
      out_hits     <= 0;
      trailer_in   <= 0;
      trailer_out  <= 0;
      tree_in      <= 1'b0;
      tree_out     <= 1'b0;
      wide_out     <= 1'b0;
      part_pending <= 1'b0;
    end else begin
      if (in_take) begin
        case (in_kind)
          `LROC_ITEM_HEADER: tree_in <= in_header[`LROC_HDR_FORMAT];
          `LROC_ITEM_HIT: in_hits <= in_hits + 1;
          `LROC_ITEM_TRAILER: begin
            queue[trailer_in%QUEUE] <= in_hits;
            trailer_in <= trailer_in + 1;
          end
          default: ;
        endcase
      end

      if (out_take) begin
        case (out_kind)
          `LROC_ITEM_HEADER: begin
            tree_out <= out_header[`LROC_HDR_FORMAT];
            wide_out <= (out_header[`LROC_HDR_WINDOW] != 2'd0);
          end
          `LROC_ITEM_HIT: out_hits <= out_hits + 1;
          `LROC_ITEM_TRAILER: trailer_out <= trailer_out + 1;
          default: begin
            part_pending <= out_more;
            if (out_more) begin
              part_first <= out_body;
            end else begin
              out_hits <= out_hits + int'(region_count(record_leaves));
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg                     in_hold_reg;
  reg [ `LROC_ITEM_W-1:0] in_data_reg;
  reg                     out_hold_reg;
  reg [`LROC_PITEM_W-1:0] out_data_reg;
  reg                     reset_reg;
  reg                     more_reg;

  always @(posedge clk_per) begin
    reset_reg <= rst_per;
    if (rst_per) begin
      in_hold_reg  <= 1'b0;
      out_hold_reg <= 1'b0;
      more_reg     <= 1'b0;
    end else begin
      in_hold_reg  <= s_item_valid & ~s_item_ready;
      out_hold_reg <= m_item_valid & ~m_item_ready;
      if (out_take) more_reg <= (out_kind == `LROC_PITEM_RECORD) & out_more;
    end
    in_data_reg  <= s_item_data;
    out_data_reg <= m_item_data;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire flush_start;

  assign flush_start = flush_go & ~flush;

  a_in_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !in_hold_reg || (s_item_valid && (s_item_data == in_data_reg)))
  else $error("builder item withdrawn or changed before it was taken");

  a_in_map :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(s_item_valid && tree_in && (in_kind == `LROC_ITEM_HIT)) || (in_map != 4'd0))
  else $error("hit word without a fired pixel in a tree-format event");

  a_out_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !out_hold_reg || (m_item_valid && (m_item_data == out_data_reg)))
  else $error("packer item withdrawn or changed before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk_per) disable iff (!reset_done)
      (!rst_per || !s_item_ready) && (!reset_reg || !m_item_valid))
  else $error("item handed over in reset");

  a_event_count :
  assert property (@(posedge clk_per) disable iff (check_off) count_ok)
  else $error("hits of an event lost or repeated in the tree unit");

  a_region_once :
  assert property (@(posedge clk_per) disable iff (check_off) !merge || !hold_present)
  else $error("region merged twice into one record");

  a_balance :
  assert property (@(posedge clk_per) disable iff (check_off) balance_reg == balance_held)
  else $error("accumulated regions differ from the hits taken and sent");

  a_event_balance :
  assert property (@(posedge clk_per) disable iff (check_off)
      !event_edge || (balance_reg == {BALANCE_W{1'b0}}))
  else $error("header or trailer passed with hits still accumulated");

  a_region_map :
  assert property (@(posedge clk_per) disable iff (check_off) map_ok)
  else $error("region flags disagree with the accumulated maps");

  a_hold_map :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(hold_hit && tree_in) || (hold_map != 4'd0))
  else $error("held hit word without a fired pixel");

  a_flush_filled :
  assert property (@(posedge clk_per) disable iff (check_off) !flush || (present != 16'd0))
  else $error("flush in progress with every accumulator empty");

  a_record_form :
  assert property (@(posedge clk_per) disable iff (check_off) !record_done || record_ok)
  else $error("tree record malformed or outside 14 to 110 bits");

  a_record_format :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(out_take && (out_kind == `LROC_PITEM_RECORD)) || tree_out)
  else $error("tree record in a region-format event");

  a_more_pair :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(more_reg && m_item_valid) || ((out_kind == `LROC_PITEM_RECORD) && !out_more))
  else $error("continued record not followed by its second part");

  a_more_len :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(m_item_valid && (out_kind == `LROC_PITEM_RECORD) && out_more) || (out_len == 7'd64))
  else $error("first part of a continued record is not 64 bits");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // node codes by level, leaf bit 3 at the root
  c_code_left_bit3 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[9]);
  c_code_right_bit3 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[10]);
  c_code_both_bit3 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[11]);
  c_code_left_bit2 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[6]);
  c_code_right_bit2 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[7]);
  c_code_both_bit2 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[8]);
  c_code_left_bit1 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[3]);
  c_code_right_bit1 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[4]);
  c_code_both_bit1 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[5]);
  c_code_left_bit0 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[0]);
  c_code_right_bit0 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[1]);
  c_code_both_bit0 :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && record_codes[2]);

  c_one_pixel :
  cover property (@(posedge clk_per) disable iff (check_off) record_done && ($countones(
      record_leaves
  ) == 1));
  c_sixteen_pixels :
  cover property (@(posedge clk_per) disable iff (check_off)
      record_done && (record_leaves == 16'hFFFF));
  c_record_110 :
  cover property (@(posedge clk_per) disable iff (check_off)
      record_done && (record_len == `LROC_TREE_REC_MAX));

  // row-end causes
  c_end_other_row :
  cover property (@(posedge clk_per) disable iff (check_off) flush_start && end_other_row);
  c_end_repeat :
  cover property (@(posedge clk_per) disable iff (check_off) flush_start && end_repeat);
  c_end_column :
  cover property (@(posedge clk_per) disable iff (check_off)
      flush_start && end_marker && hold_data[`LROC_ROWEND_COLUMN]);
  c_end_cap :
  cover property (@(posedge clk_per) disable iff (check_off)
      flush_start && end_marker && hold_data[`LROC_ROWEND_CAP]);
  c_end_trailer :
  cover property (@(posedge clk_per) disable iff (check_off)
      flush_start && end_item && (hold_kind == `LROC_ITEM_TRAILER));
  c_end_idle :
  cover property (@(posedge clk_per) disable iff (check_off)
      flush_start && end_idle && hdr_open && col_empty);
  c_four_offsets :
  cover property (@(posedge clk_per) disable iff (check_off)
      flush_start && (present[0+:RCOLS] != 4'd0) && (present[RCOLS+:RCOLS] != 4'd0) &&
      (present[2*RCOLS+:RCOLS] != 4'd0) && (present[3*RCOLS+:RCOLS] != 4'd0));
`endif

endmodule

bind lroc_evb_tree lroc_evb_tree_chk u_evb_tree_chk (
    .clk_per      (clk_per),
    .rst_per      (rst_per),
    .s_item_valid (s_item_valid),
    .s_item_data  (s_item_data),
    .s_item_ready (s_item_ready),
    .col_empty    (col_empty),
    .hdr_open     (hdr_open),
    .m_item_valid (m_item_valid),
    .m_item_data  (m_item_data),
    .m_item_ready (m_item_ready),
    .hold_valid   (hold_valid_reg),
    .hold_data    (hold_data_reg),
    .present      (present_reg),
    .map          (map_reg),
    .flush        (flush_reg),
    .flush_go     (flush_go),
    .end_other_row(end_other_row),
    .end_repeat   (end_repeat),
    .end_marker   (end_marker),
    .end_item     (end_item),
    .end_idle     (end_idle),
    .merge        (merge),
    .enc_valid    (emit | pass),
    .enc_pass     (~flush_go),
    .enc_ready    (enc_ready),
    .enc_map      (pick_map)
);
