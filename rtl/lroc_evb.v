// =============================================================================
// lroc_evb.v : event builder control and column merge
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                              clk_per,
    input  wire                              rst_per,
    input  wire [         `LROC_PHASE_W-1:0] bx_phase,
    input  wire [        `LROC_HITCAP_W-1:0] cfg_hit_cap,
    input  wire [     `LROC_PACK_HOLD_W-1:0] cfg_pack_hold,
    input  wire                              cfg_tree_format,
    input  wire                              chip_tagged,
    input  wire [       `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                              s_ev_valid,
    input  wire [           `LROC_EVD_W-1:0] s_ev_desc,
    output wire                              s_ev_ready,
    output wire                              m_ev_done,
    output wire                              m_cap_drop,
    input  wire                              s_ev_close,
    input  wire                              s_ev_mreset,
    input  wire [                 N_COL-1:0] s_hit_valid,
    input  wire [N_COL*`LROC_HIT_WORD_W-1:0] s_hit_data,
    output wire [                 N_COL-1:0] s_hit_ready,
    input  wire [                 N_COL-1:0] s_mk_valid,
    input  wire [  N_COL*`LROC_MARKER_W-1:0] s_mk_data,
    output wire [                 N_COL-1:0] s_mk_ready,
    output wire                              m_block_valid,
    output wire [         `LROC_BLOCK_W-1:0] m_block_data,
    input  wire                              m_block_ready,
    output wire                              marker_err,
    output wire                              trunc
);

  localparam COL_W = (N_COL > 1) ? $clog2(N_COL) : 1;
  localparam integer LAST_INDEX = N_COL - 1;
  localparam [COL_W-1:0] LAST_COL = LAST_INDEX[COL_W-1:0];

  // builder states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COLS = 2'd1;
  localparam [1:0] ST_TRAILER = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // builder items
  localparam LEN_W = `LROC_ITEM_LEN_W;
  localparam REC_W = `LROC_ITEM_REC_W;
  localparam ITEM_W = `LROC_ITEM_W;
  localparam ITEM_FIFO_DEPTH = 4;
  localparam ITEM_FIFO_AW = 2;

  localparam [LEN_W-1:0] TRAILER_LEN = `LROC_TRAILER_BITS;
  localparam [LEN_W-1:0] TRAILER_TRUNC_LEN = `LROC_TRAILER_BITS + `LROC_TRUNC_CNT_W;
  localparam [LEN_W-1:0] HEADER_LEN = `LROC_HEADER_BITS;
  localparam [`LROC_TRUNC_CNT_W-1:0] TRUNC_MAX = {`LROC_TRUNC_CNT_W{1'b1}};

  integer                         c;
  integer                         s;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg     [                  1:0] state_reg;
  reg     [                  1:0] state_next;
  reg     [            COL_W-1:0] cur_reg;
  reg     [            COL_W-1:0] cur_next;
  reg     [   `LROC_HITCNT_W-1:0] count_reg;
  reg     [   `LROC_HITCNT_W-1:0] count_next;
  reg     [   `LROC_EVHITS_W-1:0] sent_reg;
  reg     [   `LROC_EVHITS_W-1:0] sent_next;
  reg     [   `LROC_HITCAP_W-1:0] cap_reg;
  reg     [   `LROC_HITCAP_W-1:0] cap_next;
  reg                             capped_reg;
  reg                             capped_next;
  reg     [`LROC_TRUNC_CNT_W-1:0] trunc_cnt_reg;
  reg     [`LROC_TRUNC_CNT_W-1:0] trunc_cnt_next;
  reg                             merr_reg;
  reg                             merr_next;
  reg                             mreset_reg;
  reg                             mreset_next;
  reg     [      `LROC_TAG_W-1:0] tag_reg;
  reg     [      `LROC_TAG_W-1:0] tag_next;
  reg     [     `LROC_BCNT_W-1:0] bcnt_reg;
  reg     [     `LROC_BCNT_W-1:0] bcnt_next;
  reg                             wide_reg;
  reg                             wide_next;
  reg                             tree_reg;
  reg                             tree_next;
  reg                             cap_ended_reg;
  reg                             cap_ended_next;
  reg     [                  1:0] end_pend_reg;
  reg     [                  1:0] end_pend_next;
  reg     [            N_COL-1:0] skip_reg;
  reg     [            N_COL-1:0] skip_next;
  reg                             cap_drop_reg;
  reg                             cap_drop_next;
  reg                             marker_err_reg;
  reg                             marker_err_next;
  reg                             trunc_reg;
  reg                             trunc_next;

  // ---------------------------------------------------------------------------
  // Current column heads
  // ---------------------------------------------------------------------------
  wire                            hit_valid_cur;
  wire    [ `LROC_HIT_WORD_W-1:0] hit_cur;
  wire                            mk_valid_cur;
  // marker bits 1:0 are spare
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   `LROC_MARKER_W-1:0] mk_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      `LROC_TAG_W-1:0] mk_tag_cur;
  wire    [   `LROC_HITCNT_W-1:0] mk_hits_cur;
  wire    [   `LROC_HITCNT_W-1:0] mk_dropped_cur;
  wire    [  `LROC_TRUNC_CNT_W:0] trunc_sum;

  assign hit_valid_cur = s_hit_valid[cur_reg];
  assign hit_cur = s_hit_data[cur_reg*`LROC_HIT_WORD_W+:`LROC_HIT_WORD_W];
  assign mk_valid_cur = s_mk_valid[cur_reg];
  assign mk_cur = s_mk_data[cur_reg*`LROC_MARKER_W+:`LROC_MARKER_W];
  assign mk_tag_cur = mk_cur[`LROC_MK_TAG];
  assign mk_hits_cur = mk_cur[`LROC_MK_HITS];
  assign mk_dropped_cur = mk_cur[`LROC_MK_DROPPED];
  assign trunc_sum = {1'b0, trunc_cnt_reg} +
      {{(`LROC_TRUNC_CNT_W + 1 - `LROC_HITCNT_W) {1'b0}}, mk_dropped_cur};

  // ---------------------------------------------------------------------------
  // Empty column scan
  // ---------------------------------------------------------------------------
  // skip_reg marks columns whose head marker closes the event with no hit and
  // no drop. A run of them starting at the current column is passed in one cycle.
  reg  [N_COL-1:0] at_or_after;
  reg  [N_COL-1:0] blocked;
  reg  [N_COL-1:0] blocked_seen;
  reg  [N_COL-1:0] scan_pop;
  reg  [N_COL-1:0] scan_first;
  reg  [COL_W-1:0] scan_col;
  wire             scan_end;

  always @* begin
    for (c = 0; c < N_COL; c = c + 1) begin
      at_or_after[c] = (c[COL_W-1:0] >= cur_reg);
    end

    blocked      = at_or_after & ~skip_reg;

    // running OR, log depth
    blocked_seen = blocked;
    for (s = 1; s < N_COL; s = s * 2) begin
      for (c = N_COL - 1; c >= s; c = c - 1) begin
        blocked_seen[c] = blocked_seen[c] | blocked_seen[c-s];
      end
    end

    scan_pop   = at_or_after & ~blocked_seen;
    scan_first = blocked & ~{blocked_seen[N_COL-2:0], 1'b0};

    scan_col   = {COL_W{1'b0}};
    for (c = 0; c < N_COL; c = c + 1) begin
      if (scan_first[c]) begin
        scan_col = scan_col | c[COL_W-1:0];
      end
    end
  end

  assign scan_end = ~blocked_seen[N_COL-1];

  // ---------------------------------------------------------------------------
  // Item queue
  // ---------------------------------------------------------------------------
  // The walk writes each item into a stage register, which feeds the FIFO, so
  // the column head decode ends at a flop and not at the FIFO's pointers.
  // Every queued item carries its route past the tree unit (bit ITEM_W). A
  // direct item that finds the FIFO empty goes from the stage register to the
  // packer, so the stage adds no cycle to the region format.
  reg                   item_valid;
  reg  [    ITEM_W-1:0] item_data;
  wire                  item_ready;
  wire                  item_direct;
  reg                   stage_valid_reg;
  reg  [      ITEM_W:0] stage_data_reg;
  wire                  fifo_valid;
  wire                  fifo_ready;
  wire                  stage_bypass;
  wire                  stage_pass;
  wire                  queue_valid;
  wire [      ITEM_W:0] queue_word;
  wire [    ITEM_W-1:0] queue_data;
  wire                  queue_route;
  wire                  queue_ready;
  wire [ITEM_FIFO_AW:0] item_level;
  wire                  queue_push;
  wire                  queue_pop;
  wire                  queue_last;
  reg                   queue_held_reg;

  assign item_ready = ~stage_valid_reg | fifo_ready;

  always @(posedge clk_per) begin
    if (rst_per) begin
      stage_valid_reg <= 1'b0;
    end else if (item_ready) begin
      stage_valid_reg <= item_valid;
    end
  end

  always @(posedge clk_per) begin
    if (item_ready) begin
      stage_data_reg <= {item_direct, item_data};
    end
  end

  lroc_fifo #(
      .WIDTH(ITEM_W + 1),
      .DEPTH(ITEM_FIFO_DEPTH),
      .AW   (ITEM_FIFO_AW)
  ) u_item_fifo (
      .clk    (clk_per),
      .rst    (rst_per),
      .s_valid(fifo_valid),
      .s_data (stage_data_reg),
      .s_ready(fifo_ready),
      .m_valid(queue_valid),
      .m_data (queue_word),
      .m_ready(queue_ready),
      .level  (item_level)
  );

  assign queue_route = queue_word[ITEM_W];
  assign queue_data = queue_word[ITEM_W-1:0];
  assign stage_bypass = stage_valid_reg & stage_data_reg[ITEM_W] & ~queue_held_reg;
  assign fifo_valid = stage_valid_reg & ~stage_pass;

  // Queue not empty, as a flop of its own
  // The FIFO's valid flag is decoded from its level and would select every
  // bit of the direct item, which missed the clock into the packer. This flop
  // holds the same flag, set and cleared by the FIFO's push and pop.
  assign queue_push = fifo_valid & fifo_ready;
  assign queue_pop = queue_valid & queue_ready;
  assign queue_last = (item_level == {{ITEM_FIFO_AW{1'b0}}, 1'b1});

  always @(posedge clk_per) begin
    if (rst_per) begin
      queue_held_reg <= 1'b0;
    end else begin
      queue_held_reg <= queue_push | (queue_held_reg & ~(queue_pop & queue_last));
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // the header carries bits 15:0 of the event count only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `LROC_EVCNT_W-1:0] desc_evcnt;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [`LROC_HEADER_BITS-1:0] header_fields;
  wire [            REC_W-1:0] header_rec;
  wire [            REC_W-1:0] trailer_rec;
  wire                         trunc_flag;
  wire                         mreset_flag;

  assign desc_evcnt = s_ev_desc[`LROC_EVD_EVCNT];

  always @* begin
    header_fields[`LROC_HDR_TYPE]   = `LROC_REC_HEADER;
    header_fields[`LROC_HDR_EVCNT]  = desc_evcnt[`LROC_HEADER_EVCNT_W-1:0];
    header_fields[`LROC_HDR_BCNT]   = s_ev_desc[`LROC_EVD_BCNT];
    header_fields[`LROC_HDR_TAG]    = s_ev_desc[`LROC_EVD_TAG];
    header_fields[`LROC_HDR_WINDOW] = s_ev_desc[`LROC_EVD_WINDOW];
    header_fields[`LROC_HDR_FLAGS]  = s_ev_desc[`LROC_EVD_HFLAGS];
    header_fields[`LROC_HDR_FORMAT] = cfg_tree_format;
  end

  assign header_rec = {header_fields, {(REC_W - `LROC_HEADER_BITS) {1'b0}}};

  assign trunc_flag = (trunc_cnt_reg != {`LROC_TRUNC_CNT_W{1'b0}});
  assign mreset_flag = mreset_reg | s_ev_mreset | s_ev_close;

  assign trailer_rec = {
    `LROC_REC_ESCAPE,
    `LROC_ESC_TRAILER,
    tag_reg,
    bcnt_reg,
    sent_reg,
    trunc_flag,
    mreset_flag,
    merr_reg,
    trunc_cnt_reg
  };

  // ---------------------------------------------------------------------------
  // Builder
  // ---------------------------------------------------------------------------
  reg              accept;
  reg  [N_COL-1:0] hit_pop;
  reg  [N_COL-1:0] mk_pop;
  reg              capped_now;
  reg              tag_bad;
  reg              col_end;
  reg              cap_end_due;
  reg              end_write;
  reg              advance;
  wire             ev_done;

  always @* begin
    state_next      = state_reg;
    cur_next        = cur_reg;
    count_next      = count_reg;
    sent_next       = sent_reg;
    cap_next        = cap_reg;
    capped_next     = capped_reg;
    trunc_cnt_next  = trunc_cnt_reg;
    merr_next       = merr_reg;
    mreset_next     = mreset_reg;
    tag_next        = tag_reg;
    bcnt_next       = bcnt_reg;
    wide_next       = wide_reg;
    tree_next       = tree_reg;
    cap_ended_next  = cap_ended_reg;
    end_pend_next   = end_pend_reg;
    cap_drop_next   = 1'b0;
    marker_err_next = 1'b0;
    trunc_next      = 1'b0;
    item_valid      = 1'b0;
    hit_pop         = {N_COL{1'b0}};
    mk_pop          = {N_COL{1'b0}};
    accept          = 1'b0;
    advance         = 1'b0;

    capped_now      = capped_reg | (sent_reg == cap_reg);
    tag_bad         = mk_valid_cur & (mk_tag_cur != tag_reg);
    col_end         = mk_valid_cur & ~tag_bad & (count_reg >= mk_hits_cur);

    // A tree-format event ends its rows with row-end items. The causes are
    // collected in a flop and written in a later cycle, before any further
    // item of the event, so the marker compare stays off the queue's write.
    cap_end_due     = tree_reg & capped_now & ~cap_ended_reg;
    end_write       = (end_pend_reg != 2'b00) & item_ready;

    case (state_reg)
      ST_IDLE: begin
        accept = s_ev_valid & item_ready & ~rst_per;
        if (accept) begin
          tag_next       = s_ev_desc[`LROC_EVD_TAG];
          bcnt_next      = s_ev_desc[`LROC_EVD_BCNT];
          wide_next      = (s_ev_desc[`LROC_EVD_WINDOW] != {`LROC_OFFSET_W{1'b0}});
          tree_next      = cfg_tree_format;
          cap_ended_next = 1'b0;
          end_pend_next  = 2'b00;
          cap_next       = cfg_hit_cap;
          cur_next       = {COL_W{1'b0}};
          count_next     = {`LROC_HITCNT_W{1'b0}};
          sent_next      = {`LROC_EVHITS_W{1'b0}};
          capped_next    = 1'b0;
          trunc_cnt_next = {`LROC_TRUNC_CNT_W{1'b0}};
          merr_next      = 1'b0;
          mreset_next    = s_ev_mreset;
          item_valid     = 1'b1;
          state_next     = ST_COLS;
        end
      end

      ST_COLS: begin
        mreset_next = mreset_reg | s_ev_mreset;

        // one drop request when the cap is reached
        if (!capped_reg && (sent_reg == cap_reg)) begin
          capped_next   = 1'b1;
          cap_drop_next = 1'b1;
        end

        if (cap_end_due) begin
          cap_ended_next = 1'b1;
          end_pend_next[`LROC_ROWEND_CAP] = 1'b1;
        end

        if (s_ev_close) begin
          mreset_next = 1'b1;
          state_next  = ST_TRAILER;
        end else if (end_pend_reg != 2'b00) begin
          // the pending row end goes first
          if (end_write) begin
            item_valid    = 1'b1;
            end_pend_next = end_pend_next & ~end_pend_reg;
          end
        end else if (skip_reg[cur_reg]) begin
          mk_pop     = scan_pop & s_mk_valid;
          count_next = {`LROC_HITCNT_W{1'b0}};
          if (scan_end) begin
            state_next = ST_TRAILER;
          end else begin
            cur_next = scan_col;
          end
        end else if (tag_bad) begin
          // A foreign marker is consumed so that a stale one cannot block the
          // column for every later event.
          mk_pop[cur_reg] = 1'b1;
          merr_next       = 1'b1;
          marker_err_next = 1'b1;
          advance         = 1'b1;
        end else if (col_end) begin
          mk_pop[cur_reg] = 1'b1;
          trunc_cnt_next  = trunc_sum[`LROC_TRUNC_CNT_W] ? TRUNC_MAX :
                                                           trunc_sum[`LROC_TRUNC_CNT_W-1:0];
          advance = 1'b1;
        end else if (hit_valid_cur && capped_now) begin
          hit_pop[cur_reg] = 1'b1;
          count_next       = count_reg + 1'b1;
          if (trunc_cnt_reg != TRUNC_MAX) begin
            trunc_cnt_next = trunc_cnt_reg + 1'b1;
          end
        end else if (hit_valid_cur && item_ready) begin
          hit_pop[cur_reg] = 1'b1;
          count_next = count_reg + 1'b1;
          sent_next = sent_reg + 1'b1;
          item_valid = 1'b1;
        end

        if (advance) begin
          count_next = {`LROC_HITCNT_W{1'b0}};
          if (cur_reg == LAST_COL) begin
            state_next = ST_TRAILER;
          end else begin
            cur_next = cur_reg + 1'b1;
          end
        end

        if (tree_reg && advance) begin
          end_pend_next[`LROC_ROWEND_COLUMN] = 1'b1;
        end
      end

      ST_TRAILER: begin
        mreset_next = mreset_flag;
        if (end_pend_reg != 2'b00) begin
          if (end_write) begin
            item_valid    = 1'b1;
            end_pend_next = 2'b00;
          end
        end else if (item_ready) begin
          item_valid = 1'b1;
          trunc_next = trunc_flag;
          state_next = ST_DONE;
        end
      end

      default: begin
        if (ev_done) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  // Item data follows the state alone, so the walk's decision drives only
  // item_valid.
  always @* begin
    case (state_reg)
      ST_IDLE: item_data = {`LROC_ITEM_HEADER, HEADER_LEN, header_rec};
      ST_COLS: begin
        if (end_pend_reg != 2'b00) begin
          item_data = {`LROC_ITEM_ROWEND, {LEN_W{1'b0}}, {(REC_W - 2) {1'b0}}, end_pend_reg};
        end else begin
          item_data = {
            `LROC_ITEM_HIT,
            {LEN_W{1'b0}},
            {(REC_W - 1 - `LROC_CCOL_W - `LROC_HIT_WORD_W) {1'b0}},
            wide_reg,
            {{(`LROC_CCOL_W - COL_W) {1'b0}}, cur_reg},
            hit_cur
          };
        end
      end
      default: begin
        if (end_pend_reg != 2'b00) begin
          item_data = {`LROC_ITEM_ROWEND, {LEN_W{1'b0}}, {(REC_W - 2) {1'b0}}, end_pend_reg};
        end else begin
          item_data = {
            `LROC_ITEM_TRAILER, trunc_flag ? TRAILER_TRUNC_LEN : TRAILER_LEN, trailer_rec
          };
        end
      end
    endcase
  end

  // Skip flags follow the marker heads one cycle late. A head popped in this
  // cycle is masked because its successor is not visible yet.
  wire [`LROC_TAG_W-1:0] skip_tag;

  assign skip_tag = accept ? s_ev_desc[`LROC_EVD_TAG] : tag_reg;

  genvar col;
  generate
    for (col = 0; col < N_COL; col = col + 1) begin : g_skip
      // marker bits 1:0 are spare
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`LROC_MARKER_W-1:0] mk_word;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mk_word = s_mk_data[col*`LROC_MARKER_W+:`LROC_MARKER_W];

      always @* begin
        skip_next[col] = s_mk_valid[col] & ~mk_pop[col] & (mk_word[`LROC_MK_TAG] == skip_tag) &
            (mk_word[`LROC_MK_HITS] == {`LROC_HITCNT_W{1'b0}}) &
            (mk_word[`LROC_MK_DROPPED] == {`LROC_HITCNT_W{1'b0}});
      end
    end
  endgenerate

  always @(posedge clk_per) begin
    if (rst_per) begin
      state_reg      <= ST_IDLE;
      cur_reg        <= {COL_W{1'b0}};
      count_reg      <= {`LROC_HITCNT_W{1'b0}};
      sent_reg       <= {`LROC_EVHITS_W{1'b0}};
      cap_reg        <= {`LROC_HITCAP_W{1'b0}};
      capped_reg     <= 1'b0;
      trunc_cnt_reg  <= {`LROC_TRUNC_CNT_W{1'b0}};
      merr_reg       <= 1'b0;
      mreset_reg     <= 1'b0;
      tag_reg        <= {`LROC_TAG_W{1'b0}};
      bcnt_reg       <= {`LROC_BCNT_W{1'b0}};
      wide_reg       <= 1'b0;
      tree_reg       <= 1'b0;
      cap_ended_reg  <= 1'b0;
      end_pend_reg   <= 2'b00;
      skip_reg       <= {N_COL{1'b0}};
      cap_drop_reg   <= 1'b0;
      marker_err_reg <= 1'b0;
      trunc_reg      <= 1'b0;
    end else begin
      state_reg      <= state_next;
      cur_reg        <= cur_next;
      count_reg      <= count_next;
      sent_reg       <= sent_next;
      cap_reg        <= cap_next;
      capped_reg     <= capped_next;
      trunc_cnt_reg  <= trunc_cnt_next;
      merr_reg       <= merr_next;
      mreset_reg     <= mreset_next;
      tag_reg        <= tag_next;
      bcnt_reg       <= bcnt_next;
      wide_reg       <= wide_next;
      tree_reg       <= tree_next;
      cap_ended_reg  <= cap_ended_next;
      end_pend_reg   <= end_pend_next;
      skip_reg       <= skip_next;
      cap_drop_reg   <= cap_drop_next;
      marker_err_reg <= marker_err_next;
      trunc_reg      <= trunc_next;
    end
  end

  assign s_ev_ready  = (state_reg == ST_IDLE) & item_ready & ~rst_per;
  assign s_hit_ready = hit_pop;
  assign s_mk_ready  = mk_pop;
  assign m_cap_drop  = cap_drop_reg;
  assign marker_err  = marker_err_reg;
  assign trunc       = trunc_reg;
  assign m_ev_done   = ev_done;

  // The tree unit ends an open row while the walk waits on an empty column.
  wire col_empty;

  assign col_empty = (state_reg == ST_COLS) & ~hit_valid_cur & ~mk_valid_cur;

  // ---------------------------------------------------------------------------
  // Tree records
  // ---------------------------------------------------------------------------
  wire                     tree_in_valid;
  wire                     tree_in_ready;
  wire                     tree_out_valid;
  wire [`LROC_PITEM_W-1:0] tree_out_data;
  wire                     tree_out_ready;
  wire                     hdr_open;

  lroc_evb_tree u_tree (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .s_item_valid(tree_in_valid),
      .s_item_data (queue_data),
      .s_item_ready(tree_in_ready),
      .col_empty   (col_empty),
      .hdr_open    (hdr_open),
      .m_item_valid(tree_out_valid),
      .m_item_data (tree_out_data),
      .m_item_ready(tree_out_ready)
  );

  // ---------------------------------------------------------------------------
  // Region-format shortcut
  // ---------------------------------------------------------------------------
  // The tree unit takes five cycles to pass an item. A region-format event
  // whose header is written while no event is routed through that unit goes
  // straight from the item queue to the packer, which keeps the timing of the
  // region format. Every other event goes through the unit, so that the items
  // keep their order. The route is decided as the header is written and kept
  // with each queued item.
  localparam PAD_W = `LROC_PITEM_REC_W - REC_W;
  localparam FORMAT_BIT = REC_W - `LROC_HEADER_BITS + `LROC_HDR_FORMAT;
  localparam EVENTS_W = 4;

  reg                          ev_direct_reg;
  reg  [         EVENTS_W-1:0] via_events_reg;
  wire                         item_push;
  wire                         item_header;
  wire [           ITEM_W-1:0] direct_data;
  wire [`LROC_ITEM_KIND_W-1:0] direct_kind;
  wire                         direct;
  wire                         stage_via_header;
  wire [`LROC_PITEM_REC_W-1:0] direct_rec;
  wire                         tree_out_trailer;
  wire                         pack_valid;
  wire [    `LROC_PITEM_W-1:0] pack_data;
  wire                         pack_ready;

  assign item_push = item_valid & item_ready;
  assign item_header = (item_data[`LROC_ITEM_KIND] == `LROC_ITEM_HEADER);
  assign item_direct = item_header ?
      (~item_data[FORMAT_BIT] & (via_events_reg == {EVENTS_W{1'b0}})) : ev_direct_reg;
  // An event is counted as its header leaves the stage. The next header is
  // written only after the previous trailer was placed, so no header waits
  // uncounted in the stage when a route is decided.
  assign stage_via_header = stage_valid_reg & fifo_ready & ~stage_data_reg[ITEM_W] &
      (stage_data_reg[`LROC_ITEM_KIND] == `LROC_ITEM_HEADER);

  assign direct = (queue_held_reg & queue_route) | stage_bypass;
  assign stage_pass = stage_bypass & pack_ready;
  assign direct_data = queue_held_reg ? queue_data : stage_data_reg[ITEM_W-1:0];
  assign direct_kind = direct_data[`LROC_ITEM_KIND];
  assign direct_rec = (direct_kind == `LROC_ITEM_HIT) ?
      {{PAD_W{1'b0}}, direct_data[`LROC_ITEM_REC]} : {direct_data[`LROC_ITEM_REC], {PAD_W{1'b0}}};

  assign tree_in_valid = queue_valid & ~queue_route;
  assign queue_ready = queue_route ? pack_ready : tree_in_ready;
  // A direct item is at the head only while the tree unit is empty, so its
  // output needs no gate here and its ready chain stays off the route.
  assign tree_out_ready = pack_ready;
  assign pack_valid = direct | tree_out_valid;
  assign pack_data = direct ?
      {direct_kind, 1'b0, 1'b0, direct_data[`LROC_ITEM_LEN], direct_rec} : tree_out_data;

  // events routed through the tree unit, from header written to trailer out
  assign tree_out_trailer = tree_out_valid & tree_out_ready &
      (tree_out_data[`LROC_PITEM_KIND] == `LROC_ITEM_TRAILER);

  always @(posedge clk_per) begin
    if (rst_per) begin
      ev_direct_reg  <= 1'b0;
      via_events_reg <= {EVENTS_W{1'b0}};
    end else begin
      if (item_push && item_header) begin
        ev_direct_reg <= item_direct;
      end
      if (stage_via_header && !tree_out_trailer) begin
        via_events_reg <= via_events_reg + 1'b1;
      end else if (tree_out_trailer && !stage_via_header) begin
        via_events_reg <= via_events_reg - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  lroc_evb_pack u_pack (
      .clk_per       (clk_per),
      .rst_per       (rst_per),
      .bx_phase      (bx_phase),
      .cfg_pack_hold (cfg_pack_hold),
      .chip_tagged   (chip_tagged),
      .chip_id       (chip_id),
      .s_item_valid  (pack_valid),
      .s_item_data   (pack_data),
      .s_item_ready  (pack_ready),
      .m_block_valid (m_block_valid),
      .m_block_data  (m_block_data),
      .m_block_ready (m_block_ready),
      .trailer_mreset(mreset_flag),
      .ev_done       (ev_done),
      .hdr_open      (hdr_open)
  );

endmodule
