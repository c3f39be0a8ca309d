// =============================================================================
// lroc_evb_chk.sv : handshake, order and packing checks for lroc_evb
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_chk #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input wire                              clk_per,
    input wire                              rst_per,
    input wire                              chip_tagged,
    input wire [       `LROC_CHIP_ID_W-1:0] chip_id,
    input wire                              s_ev_valid,
    input wire [           `LROC_EVD_W-1:0] s_ev_desc,
    input wire                              s_ev_ready,
    input wire                              m_ev_done,
    input wire [                 N_COL-1:0] s_hit_valid,
    input wire [N_COL*`LROC_HIT_WORD_W-1:0] s_hit_data,
    input wire [                 N_COL-1:0] s_hit_ready,
    input wire [                 N_COL-1:0] s_mk_valid,
    input wire [  N_COL*`LROC_MARKER_W-1:0] s_mk_data,
    input wire [                 N_COL-1:0] s_mk_ready,
    input wire                              m_block_valid,
    input wire [         `LROC_BLOCK_W-1:0] m_block_data,
    input wire                              m_block_ready,
    input wire                              item_valid,
    input wire [          `LROC_ITEM_W-1:0] item_data,
    input wire                              item_ready,
    input wire                              tree_event,
    input wire                              direct,
    input wire                              queue_valid,
    input wire                              queue_held,
    input wire                              tree_out_valid,
    input wire                              block_valid,
    input wire                              block_ready,
    input wire                              pack_load,
    input wire [     `LROC_ITEM_KIND_W-1:0] pack_kind,
    input wire                              pack_item_more,
    input wire                              pack_accept,
    input wire [                       5:0] pack_pos,
    input wire [     `LROC_PITEM_REC_W-1:0] pack_rec,
    input wire [     `LROC_PITEM_LEN_W-1:0] pack_len,
    input wire                              pack_more,
    input wire                              pack_is_header,
    input wire                              pack_trailer,
    input wire                              hdr_open,
    input wire                              trunc,
    input wire                              pad_now,
    input wire                              flush_now,
    input wire [         `LROC_BLOCK_W-1:0] pack_block
);

  localparam REC_W = `LROC_PITEM_REC_W;
  localparam integer LAST_START_N = `LROC_BLOCK_W - `LROC_REC_MIN_ROOM;
  localparam integer AREA_LAST_N = `LROC_TB_AREA_W - `LROC_REC_MIN_ROOM;
  localparam [5:0] LAST_START = LAST_START_N[5:0];
  localparam [5:0] AREA_LAST = AREA_LAST_N[5:0];
  localparam [7:0] AREA_BITS = `LROC_TB_AREA_W;
  localparam TRAILER_TAG_MSB = REC_W - 1 - 4;

  wire                         ev_accept;
  wire                         pack_header;
  wire                         header_take;
  wire                         row_end_push;
  wire [                  7:0] pack_end;
  wire [`LROC_HEADER_BITS-1:0] header_fields;
  wire [      `LROC_TAG_W-1:0] header_tag;
  wire [      `LROC_TAG_W-1:0] trailer_tag;
  wire [                  5:0] last_start;
  wire [                  7:0] area_end;
  wire [                  7:0] cont_pos;
  wire                         tagged_ok;

  assign ev_accept     = s_ev_valid & s_ev_ready;
  assign pack_header   = pack_accept & pack_is_header;
  assign header_take   = pack_load & (pack_kind == `LROC_ITEM_HEADER);
  assign row_end_push  = item_valid & (item_data[`LROC_ITEM_KIND] == `LROC_ITEM_ROWEND);
  assign pack_end      = {2'b00, pack_pos} + {1'b0, pack_len};
  assign header_fields = pack_rec[REC_W-1-:`LROC_HEADER_BITS];
  assign header_tag    = header_fields[`LROC_HDR_TAG];
  assign trailer_tag   = pack_rec[TRAILER_TAG_MSB-:`LROC_TAG_W];
  assign last_start    = chip_tagged ? AREA_LAST : LAST_START;
  assign area_end      = chip_tagged ? AREA_BITS : 8'd64;
  // where the part after this one starts, one or two areas on
  assign cont_pos      = (pack_end >= 2 * area_end) ? pack_end - 2 * area_end :
                         (pack_end >= area_end) ? pack_end - area_end : pack_end;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg                              ev_hold_reg;
  reg [           `LROC_EVD_W-1:0] ev_desc_reg;
  reg                              block_hold_reg;
  reg [         `LROC_BLOCK_W-1:0] block_data_reg;
  reg [                 N_COL-1:0] hit_hold_reg;
  reg [N_COL*`LROC_HIT_WORD_W-1:0] hit_data_reg;
  reg [                 N_COL-1:0] mk_hold_reg;
  reg [  N_COL*`LROC_MARKER_W-1:0] mk_data_reg;
  reg                              in_flight_reg;
  reg [           `LROC_TAG_W-1:0] tag_reg;
  reg                              more_taken_reg;
  reg                              cont_reg;
  reg [                       5:0] cont_pos_reg;
  reg                              hdr_taken_reg;
  reg                              waiting_reg;
  reg [                       1:0] hdr_blocks_reg;
  reg                              start_due_reg;
  reg                              trailer_over_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      ev_hold_reg    <= 1'b0;
      block_hold_reg <= 1'b0;
      hit_hold_reg   <= {N_COL{1'b0}};
      mk_hold_reg    <= {N_COL{1'b0}};
      in_flight_reg  <= 1'b0;
      tag_reg        <= {`LROC_TAG_W{1'b0}};
      more_taken_reg <= 1'b0;
      cont_reg       <= 1'b0;
      cont_pos_reg   <= 6'd0;
      hdr_taken_reg  <= 1'b0;
      hdr_blocks_reg <= 2'd0;
      waiting_reg    <= 1'b0;
      start_due_reg  <= 1'b0;
    end else begin
      ev_hold_reg    <= s_ev_valid & ~s_ev_ready;
      block_hold_reg <= m_block_valid & ~m_block_ready;
      hit_hold_reg   <= s_hit_valid & ~s_hit_ready;
      mk_hold_reg    <= s_mk_valid & ~s_mk_ready;
      if (ev_accept) begin
        in_flight_reg <= 1'b1;
        tag_reg       <= s_ev_desc[`LROC_EVD_TAG];
      end else if (m_ev_done) begin
        in_flight_reg <= 1'b0;
      end

      // parts of a record, and an item taken but not yet placed
      if (pack_load) more_taken_reg <= pack_item_more;
      waiting_reg <= pack_load | (waiting_reg & ~pack_accept);
      if (pack_accept) begin
        cont_reg     <= pack_more;
        cont_pos_reg <= cont_pos[5:0];
      end

      // The header is open from the cycle after it is taken until the block
      // that holds its last bit is written, one block or two from its start.
      if (header_take) begin
        hdr_taken_reg  <= 1'b1;
        hdr_blocks_reg <= 2'd0;
      end else if (pack_header) begin
        hdr_blocks_reg <= ((pack_end > area_end) ? 2'd2 : 2'd1) - {1'b0, block_valid};
        hdr_taken_reg  <= ~block_valid | (pack_end > area_end);
      end else if (hdr_taken_reg && block_valid && (hdr_blocks_reg != 2'd0)) begin
        hdr_blocks_reg <= hdr_blocks_reg - 2'd1;
        hdr_taken_reg  <= (hdr_blocks_reg != 2'd1);
      end
    end
    // a tagged header opens its block, which carries START
    if (rst_per || block_valid) start_due_reg <= 1'b0;
    else if (pack_header) start_due_reg <= 1'b1;
    if (rst_per || flush_now) trailer_over_reg <= 1'b0;
    else if (pack_accept) trailer_over_reg <= pack_trailer & (pack_end > area_end);
    ev_desc_reg    <= s_ev_desc;
    block_data_reg <= m_block_data;
    hit_data_reg   <= s_hit_data;
    mk_data_reg    <= s_mk_data;
  end

  // A held head keeps its word. It may vanish, because a matrix reset empties
  // the column FIFOs and the end-of-column checker covers that case.
  wire [N_COL-1:0] hit_hold_ok;
  wire [N_COL-1:0] mk_hold_ok;

  genvar col;
  generate
    for (col = 0; col < N_COL; col = col + 1) begin : g_col
      assign hit_hold_ok[col] = ~hit_hold_reg[col] | ~s_hit_valid[col] | (
          (s_hit_data[col*`LROC_HIT_WORD_W+:`LROC_HIT_WORD_W] ==
           hit_data_reg[col*`LROC_HIT_WORD_W+:`LROC_HIT_WORD_W]));
      assign mk_hold_ok[col] = ~mk_hold_reg[col] | ~s_mk_valid[col] | (
          (s_mk_data[col*`LROC_MARKER_W+:`LROC_MARKER_W] ==
           mk_data_reg[col*`LROC_MARKER_W+:`LROC_MARKER_W]));
    end
  endgenerate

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

  // A tagged block carries the chip ID, START exactly on the block that opens
  // with a header, and a header never starts elsewhere.
  assign tagged_ok = !chip_tagged ||
      ((!pack_header || (pack_pos == 6'd0)) &&
       (!block_valid || ((pack_block[`LROC_TB_ID] == chip_id) &&
                         (pack_block[`LROC_TB_START] == (start_due_reg || pack_header)))) &&
       (!(m_block_valid && m_block_data[`LROC_TB_START]) ||
        (m_block_data[`LROC_TB_START-1-:2] == `LROC_REC_HEADER)) &&
       !pad_now);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The descriptor and the column heads come from other units, so the formal
  // run takes their handshakes as assumptions.
`ifdef FORMAL
  always @(posedge clk_per) begin
    if (!rst_per) begin
      assume (!ev_hold_reg || (s_ev_valid && (s_ev_desc == ev_desc_reg)));
      assume (&hit_hold_ok);
      assume (&mk_hold_ok);
      assert (!block_hold_reg || (m_block_valid && (m_block_data == block_data_reg)));
      assert ((s_hit_ready & ~s_hit_valid) == {N_COL{1'b0}});
      assert ((s_mk_ready & ~s_mk_valid) == {N_COL{1'b0}});
      assert (!item_valid || item_ready);
      assert (!block_valid || block_ready);
      assert (!(ev_accept && in_flight_reg));
      assert (!pack_header || (in_flight_reg && (header_tag == tag_reg)));
      assert (!(pack_accept && pack_trailer) || (in_flight_reg && (trailer_tag == tag_reg)));
      assert (!m_ev_done || in_flight_reg);
      assert (!pack_accept || cont_reg || (pack_pos <= last_start));
      assert (tagged_ok);
      assert (!(pack_accept && flush_now));
      assert (!(pack_accept && cont_reg) || (pack_pos == cont_pos_reg));
      assert (!(pack_load && pack_item_more) || (pack_kind == `LROC_PITEM_RECORD));
      assert (!(pack_load && more_taken_reg) || ((pack_kind == `LROC_PITEM_RECORD) &&
                                                 !pack_item_more));
      assert (hdr_open == (hdr_taken_reg & ~waiting_reg));
      assert (!row_end_push || tree_event);
      assert (!(direct && tree_out_valid));
      assert (queue_held == queue_valid);
    end
  end
`else
  a_ev_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !ev_hold_reg || (s_ev_valid && (s_ev_desc == ev_desc_reg)))
  else $error("event descriptor withdrawn or changed before it was taken");

  a_hit_hold :
  assert property (@(posedge clk_per) disable iff (check_off) &hit_hold_ok)
  else $error("column hit head changed before it was taken");

  a_mk_hold :
  assert property (@(posedge clk_per) disable iff (check_off) &mk_hold_ok)
  else $error("column marker head changed before it was taken");

  a_block_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !block_hold_reg || (m_block_valid && (m_block_data == block_data_reg)))
  else $error("data block withdrawn or changed before it was taken");

  a_hit_pop_valid :
  assert property (@(posedge clk_per) disable iff (check_off)
      (s_hit_ready & ~s_hit_valid) == {N_COL{1'b0}})
  else $error("hit pop without a hit");

  a_mk_pop_valid :
  assert property (@(posedge clk_per) disable iff (check_off)
      (s_mk_ready & ~s_mk_valid) == {N_COL{1'b0}})
  else $error("marker pop without a marker");

  a_queue_held :
  assert property (@(posedge clk_per) disable iff (check_off) queue_held == queue_valid)
  else $error("item queue flop disagrees with the queue's own valid flag");

  a_item_room :
  assert property (@(posedge clk_per) disable iff (check_off) !item_valid || item_ready)
  else $error("record pushed into a full item queue");

  a_block_room :
  assert property (@(posedge clk_per) disable iff (check_off) !block_valid || block_ready)
  else $error("block pushed into a full block queue");

  a_one_event :
  assert property (@(posedge clk_per) disable iff (check_off) !(ev_accept && in_flight_reg))
  else $error("event taken before the previous trailer was written");

  a_header_order :
  assert property (@(posedge clk_per) disable iff (check_off)
      !pack_header || (in_flight_reg && (header_tag == tag_reg)))
  else $error("header does not belong to the event taken last");

  a_trailer_order :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(pack_accept && pack_trailer) || (in_flight_reg && (trailer_tag == tag_reg)))
  else $error("trailer does not belong to the event taken last");

  a_done_in_flight :
  assert property (@(posedge clk_per) disable iff (check_off) !m_ev_done || in_flight_reg)
  else $error("event done without an event");

  a_record_room :
  assert property (@(posedge clk_per) disable iff (check_off)
      !pack_accept || cont_reg || (pack_pos <= last_start))
  else $error("record started with fewer than four bits left in the block");

  a_tagged_block :
  assert property (@(posedge clk_per) disable iff (check_off) tagged_ok)
  else $error("tagged block with a wrong chip ID or START, or an event not starting a block");

  a_flush_alone :
  assert property (@(posedge clk_per) disable iff (check_off) !(pack_accept && flush_now))
  else $error("record placed while a tagged part waits to be written");

  a_cont_behind :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(pack_accept && cont_reg) || (pack_pos == cont_pos_reg))
  else $error("continuation part not placed right behind its first part");

  a_cont_kind :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(pack_load && pack_item_more) || (pack_kind == `LROC_PITEM_RECORD))
  else $error("continuation flag on an item that is not a tree record");

  a_cont_follows :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(pack_load && more_taken_reg) || ((pack_kind == `LROC_PITEM_RECORD) && !pack_item_more))
  else $error("first part of a record not followed by its last part");

  a_hdr_open :
  assert property (@(posedge clk_per) disable iff (check_off)
      hdr_open == (hdr_taken_reg && !waiting_reg))
  else $error("hdr_open differs from the state of the block that holds the last header");

  a_row_end_tree :
  assert property (@(posedge clk_per) disable iff (check_off) !row_end_push || tree_event)
  else $error("row-end item in a region-format event");

  a_direct_alone :
  assert property (@(posedge clk_per) disable iff (check_off) !(direct && tree_out_valid))
  else $error("item sent past the tree unit while that unit holds an item");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_hit_cap_trunc :
  cover property (@(posedge clk_per) disable iff (check_off) trunc);

  c_tagged_start :
  cover property (@(posedge clk_per) disable iff (check_off)
      chip_tagged && m_block_valid && m_block_ready && m_block_data[`LROC_TB_START]);

  // tagged parts written before the next record: after a trailer that runs
  // into a second block, with fewer than four bits left, and from a record
  // over three blocks
  c_tagged_trailer_flush :
  cover property (@(posedge clk_per) disable iff (check_off)
      chip_tagged && flush_now && trailer_over_reg);

  c_tagged_room_flush :
  cover property (@(posedge clk_per) disable iff (check_off)
      chip_tagged && flush_now && (pack_pos < AREA_BITS[5:0]) && (pack_pos > AREA_LAST));

  c_tagged_three_blocks :
  cover property (@(posedge clk_per) disable iff (check_off)
      chip_tagged && flush_now && (pack_pos >= AREA_BITS[5:0]));

  c_hold_padding :
  cover property (@(posedge clk_per) disable iff (check_off) pad_now);

  // a header placed behind the previous event's trailer in one block
  c_events_share_block :
  cover property (@(posedge clk_per) disable iff (check_off) pack_header && (pack_pos != 6'd0));

  // a record too long for one item, whose last part closes a block
  c_cont_closes_block :
  cover property (@(posedge clk_per) disable iff (check_off)
      pack_accept && cont_reg && block_valid);
`endif

endmodule

bind lroc_evb lroc_evb_chk #(
    .N_COL         (N_COL)
) u_evb_chk (
    .clk_per       (clk_per),
    .rst_per       (rst_per),
    .chip_tagged   (chip_tagged),
    .chip_id       (chip_id),
    .s_ev_valid    (s_ev_valid),
    .s_ev_desc     (s_ev_desc),
    .s_ev_ready    (s_ev_ready),
    .m_ev_done     (m_ev_done),
    .s_hit_valid   (s_hit_valid),
    .s_hit_data    (s_hit_data),
    .s_hit_ready   (s_hit_ready),
    .s_mk_valid    (s_mk_valid),
    .s_mk_data     (s_mk_data),
    .s_mk_ready    (s_mk_ready),
    .m_block_valid (m_block_valid),
    .m_block_data  (m_block_data),
    .m_block_ready (m_block_ready),
    .item_valid    (item_valid),
    .item_data     (item_data),
    .item_ready    (item_ready),
    .tree_event    (tree_reg),
    .direct        (direct),
    .queue_valid   (queue_valid),
    .queue_held    (queue_held_reg),
    .tree_out_valid(tree_out_valid),
    .block_valid   (u_pack.block_valid),
    .block_ready   (u_pack.block_ready),
    .pack_load     (u_pack.rec_load),
    .pack_kind     (u_pack.item_kind),
    .pack_item_more(u_pack.item_more),
    .pack_accept   (u_pack.pack_accept),
    .pack_pos      (u_pack.pos_reg),
    .pack_rec      (u_pack.rec_data_reg),
    .pack_len      (u_pack.rec_len_reg),
    .pack_more     (u_pack.rec_more_reg),
    .pack_is_header(u_pack.rec_header_reg),
    .pack_trailer  (u_pack.rec_trailer_reg),
    .hdr_open      (hdr_open),
    .trunc         (trunc),
    .pad_now       (u_pack.pad_now),
    .flush_now     (u_pack.flush_now),
    .pack_block    (u_pack.block_data)
);
