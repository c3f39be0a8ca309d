// =============================================================================
// lroc_evb_model.sv : reference model and stream decoder of the event builder
// =============================================================================
// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_evb_model_pkg;

  // ---------------------------------------------------------------------------
  // Codes and sizes
  // ---------------------------------------------------------------------------
  localparam int MAX_COL = 32;
  localparam int BLOCK_BITS = 64;
  localparam int TAGGED_AREA_BITS = 59;
  localparam int MIN_ROOM = 4;
  localparam int HEADER_BITS = 45;
  localparam int TRUNC_MAX = 65535;

  localparam int REC_HEADER = 0;
  localparam int REC_HIT = 1;
  localparam int REC_TRAILER = 2;
  localparam int REC_PAD = 3;
  localparam int REC_TREE = 4;

  localparam int TF_TRUNC = 2;
  localparam int TF_MRESET = 1;
  localparam int TF_MERR = 0;

  // one record, as decoded from the block stream or predicted by the model
  typedef struct {
    int        kind;
    int        block;
    int        pos;
    int        end_block;
    int        end_pos;
    // header
    bit [15:0] evcnt;
    bit [11:0] bcnt;
    bit [5:0]  tag;
    bit [1:0]  window;
    bit [5:0]  hflags;
    bit        tree;
    // hit, ToT of pixel b in bits 4b+3:4b and zero for a pixel that did not fire
    bit        delta;
    bit [4:0]  ccol;
    bit [6:0]  rrow;
    bit [3:0]  drow;
    bit [1:0]  rcol;
    bit [3:0]  hmap;
    bit [1:0]  offset;
    bit [15:0] tots;
    // tree record, ToT of leaf l in bits 4l+3:4l
    bit [15:0] leaves;
    bit [63:0] ltots;
    // trailer
    bit [9:0]  hits;
    bit [2:0]  tflags;
    bit [15:0] tcount;
  } rec_t;

  // ---------------------------------------------------------------------------
  // Word helpers
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] hit_word(bit [6:0] rrow, bit [1:0] rcol, bit [3:0] hmap,
                                         bit [15:0] tots, bit [1:0] offset);
    return {rrow, rcol, hmap, tots[15:12], tots[11:8], tots[7:4], tots[3:0], offset, 1'b0};
  endfunction

  function automatic bit [31:0] marker_word(bit [5:0] tag, int hits, int dropped);
    return {tag, 12'(hits), 12'(dropped), 2'b00};
  endfunction

  function automatic bit [15:0] fired_tots(bit [3:0] hmap, bit [15:0] tots);
    bit [15:0] t = '0;
    for (int b = 0; b < 4; b++) if (hmap[b]) t[4*b+:4] = tots[4*b+:4];
    return t;
  endfunction

  function automatic bit [3:0] rand_map();
    bit [3:0] m;
    do m = $urandom; while (m == 0);
    return m;
  endfunction

  function automatic string rec_str(rec_t r);
    case (r.kind)
      REC_HEADER:
      return $sformatf(
          "header evcnt %h bcnt %h tag %0d window %0d flags %b format %s", r.evcnt, r.bcnt,
          r.tag, r.window + 1, r.hflags, r.tree ? "tree" : "region");
      REC_HIT:
      return $sformatf(
          "%s hit col %0d row %0d drow %0d rcol %0d map %b offset %0d tot %h",
          r.delta ? "delta" : "absolute", r.ccol, r.rrow, r.drow, r.rcol, r.hmap, r.offset,
          r.tots);
      REC_TREE:
      return $sformatf(
          "%s tree col %0d row %0d drow %0d offset %0d leaves %b tot %h",
          r.delta ? "delta" : "absolute", r.ccol, r.rrow, r.drow, r.offset, r.leaves, r.ltots);
      REC_TRAILER:
      return $sformatf(
          "trailer tag %0d bcnt %h hits %0d flags %b truncated %0d", r.tag, r.bcnt, r.hits,
          r.tflags, r.tcount);
      default: return "padding";
    endcase
  endfunction

  // a tree record as the row checker takes it
  function automatic lroc_tree_model_pkg::trec_t tree_rec(rec_t r);
    lroc_tree_model_pkg::trec_t t = '{default: 0};
    t.kind = lroc_tree_model_pkg::REC_TREE;
    t.block = r.block;
    t.pos = r.pos;
    t.end_block = r.end_block;
    t.end_pos = r.end_pos;
    t.delta = r.delta;
    t.ccol = r.ccol;
    t.rrow = r.rrow;
    t.drow = r.drow;
    t.offset = r.offset;
    t.leaves = r.leaves;
    t.ltots = r.ltots;
    return t;
  endfunction

  // region hits in a tree record
  function automatic int tree_hits(rec_t r);
    int n = 0;
    for (int k = 0; k < 4; k++) if (r.leaves[4*k+:4] != 0) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Event
  // ---------------------------------------------------------------------------
  // The plan holds the entries the matrix selected, in drain order. The bench
  // moves them into 'written' as the columns write their FIFOs, and counts the
  // rest as dropped when the cap drop reaches the matrix.
  class evb_event;
    int        id;
    bit [31:0] evcnt;
    bit [11:0] bcnt;
    bit [5:0]  tag;
    bit [1:0]  window;
    bit [5:0]  hflags;
    bit        tree;
    bit [31:0] plan     [MAX_COL][$];
    bit [31:0] written  [MAX_COL][$];
    // first cycle the column showed no head after the read before each hit
    int        read_gap [MAX_COL][$];
    int        dropped  [MAX_COL];
    int        extra_dropped[MAX_COL];
    bit [5:0]  mk_tag   [MAX_COL];
    bit        mk_done  [MAX_COL];
    int        cap;
    bit        mreset;
    bit        closed;
    bit        finalized;
    int        accept_cycle;
    int        done_cycle;
    int        cap_pulses;
    int        hits_read;
    int        markers_read;
    int        selected_hits;
    int        hdr_block;
    int        hdr_pos;
    int        trl_last_block;
    int        trl_end_pos;
    bit        trl_seen;
    rec_t      exp[$];
    // tree format: hits sent in order, where each was read, records seen
    lroc_tree_model_pkg::tree_rows rows;
    int        row_col  [$];
    int        row_idx  [$];
    lroc_tree_model_pkg::trec_t obs[$];
    int        hdr_last;
    int        obs_hits;

    function new(int id);
      this.id = id;
      for (int c = 0; c < MAX_COL; c++) begin
        dropped[c] = 0;
        extra_dropped[c] = 0;
        mk_done[c] = 1'b0;
      end
      cap = 1023;
      tree = 1'b0;
      mreset = 1'b0;
      closed = 1'b0;
      finalized = 1'b0;
      accept_cycle = -1;
      done_cycle = -1;
      cap_pulses = 0;
      hits_read = 0;
      markers_read = 0;
      selected_hits = 0;
      hdr_block = -1;
      hdr_pos = -1;
      trl_last_block = -1;
      trl_end_pos = -1;
      trl_seen = 1'b0;
      hdr_last = -1;
      obs_hits = 0;
      rows = new();
    endfunction

    // a hit with random ToT codes, and random codes in the fields of pixels
    // that did not fire unless 'clean' is set
    function void add_hit(int col, int row, int rcol, bit [3:0] hmap, int offset = -1,
                          bit clean = 1'b0);
      bit [15:0] tots;
      for (int b = 0; b < 4; b++) begin
        tots[4*b+:4] = hmap[b] ? 4'($urandom_range(1, 15)) : clean ? 4'd0 : 4'($urandom);
      end
      if (offset < 0) offset = $urandom_range(0, window);
      plan[col].push_back(hit_word(row, rcol, hmap, tots, offset));
    endfunction

    // random region hits of one column in drain order
    function void fill_column(int col, int regions, int extra_pct = 20);
      int keys[$];
      for (int k = 0; k < regions; k++) keys.push_back($urandom_range(0, 383));
      keys.sort();
      foreach (keys[k]) begin
        if (k > 0 && keys[k] == keys[k-1]) continue;
        add_hit(col, keys[k] / 4, keys[k] % 4, rand_map());
        while ($urandom_range(0, 99) < extra_pct) add_hit(col, keys[k] / 4, keys[k] % 4, rand_map());
      end
    endfunction

    function bit [57:0] desc();
      return {evcnt, bcnt, tag, window, hflags};
    endfunction

    function void set_tags();
      for (int c = 0; c < MAX_COL; c++) mk_tag[c] = tag;
    endfunction

    function int planned_hits(int n_col);
      int n = 0;
      for (int c = 0; c < n_col; c++) n += plan[c].size();
      return n;
    endfunction

    function int written_hits(int n_col);
      int n = 0;
      for (int c = 0; c < n_col; c++) n += written[c].size();
      return n;
    endfunction

    function int total_dropped(int n_col);
      int n = 0;
      for (int c = 0; c < n_col; c++) n += dropped[c] + extra_dropped[c];
      return n;
    endfunction

    function int wrong_markers(int n_col);
      int n = 0;
      for (int c = 0; c < n_col; c++) if (mk_tag[c] != tag) n++;
      return n;
    endfunction

    // -------------------------------------------------------------------------
    // Expected records from the FIFO contents, interface sections 5.10 and 6
    // -------------------------------------------------------------------------
    function void predict(int n_col);
      rec_t r;
      int sent;
      int discarded;
      int lost;
      exp.delete();

      r = '{default: 0};
      r.kind = REC_HEADER;
      r.evcnt = evcnt[15:0];
      r.bcnt = bcnt;
      r.tag = tag;
      r.window = window;
      r.hflags = hflags;
      r.tree = tree;
      exp.push_back(r);

      sent = 0;
      discarded = 0;
      rows = new();
      rows.wide = window != 0;
      row_col.delete();
      row_idx.delete();
      for (int c = 0; c < n_col; c++) begin
        bit have_prev = 1'b0;
        int prev_row = 0;
        for (int i = 0; i < written[c].size(); i++) begin
          bit [31:0] w = written[c][i];
          int row = w[31:25];
          if (sent >= cap) begin
            discarded++;
            continue;
          end
          if (tree) begin
            lroc_tree_model_pkg::thit_t h;
            h.ccol = c;
            h.rrow = row;
            h.rcol = w[24:23];
            h.hmap = w[22:19];
            h.offset = w[2:1];
            h.tots = w[18:3];
            rows.add(h, 1'b0);
            row_col.push_back(c);
            row_idx.push_back(i);
          end
          r = '{default: 0};
          r.kind = REC_HIT;
          r.ccol = c;
          r.rrow = row;
          r.delta = have_prev && row >= prev_row && row - prev_row <= 15;
          r.drow = r.delta ? row - prev_row : 0;
          r.rcol = w[24:23];
          r.hmap = w[22:19];
          r.offset = window != 0 ? w[2:1] : 2'd0;
          r.tots = fired_tots(w[22:19], w[18:3]);
          exp.push_back(r);
          have_prev = 1'b1;
          prev_row = row;
          sent++;
        end
      end

      lost = discarded + total_dropped(n_col);
      r = '{default: 0};
      r.kind = REC_TRAILER;
      r.tag = tag;
      r.bcnt = bcnt;
      r.hits = sent;
      r.tflags[TF_TRUNC] = lost != 0;
      r.tflags[TF_MRESET] = mreset;
      r.tflags[TF_MERR] = wrong_markers(n_col) != 0;
      r.tcount = lost > TRUNC_MAX ? TRUNC_MAX : lost;
      exp.push_back(r);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream decoder, interface sections 6.1 to 6.4
  // ---------------------------------------------------------------------------
  // Blocks arrive whole, so every bit of the block of the front bit is present.
  // A tagged block carries the chip ID in bits 63:60 and START in bit 59, and
  // its records fill bits 58:0.
  class evb_decoder;
    bit    bits    [$];
    int    blk;
    int    pos;
    int    n_blocks;
    bit    is_tagged;
    bit [3:0] chip_id;
    int    area;
    bit    start_bit[int];
    int    start_checked;
    int    n_starts;
    int    n_crossing;
    int    n_three;
    int    n_late_long;
    int    n_short_room;
    int    block_cycle[int];
    bit    in_event;
    bit    tree;
    bit [1:0] window;
    bit [4:0] last_ccol;
    bit [6:0] last_rrow;
    bit    have_hit;
    rec_t  recs    [$];
    string errs    [$];

    function new();
      n_blocks = 0;
      n_starts = 0;
      n_crossing = 0;
      n_three = 0;
      n_late_long = 0;
      n_short_room = 0;
      set_tagged(1'b0, 4'd0);
      restart();
    endfunction

    function void set_tagged(bit on, bit [3:0] id);
      is_tagged = on;
      chip_id = id;
      area = on ? TAGGED_AREA_BITS : BLOCK_BITS;
    endfunction

    // a periphery reset drops the partial stream
    function void restart();
      bits.delete();
      recs.delete();
      blk = n_blocks;
      start_checked = n_blocks - 1;
      pos = 0;
      in_event = 1'b0;
      have_hit = 1'b0;
      tree = 1'b0;
      window = 2'd0;
    endfunction

    function void push_block(bit [63:0] data, int cycle);
      block_cycle[n_blocks] = cycle;
      if (is_tagged) begin
        if (data[63:60] != chip_id)
          errs.push_back($sformatf("block %0d: chip ID %0d, expected %0d", n_blocks, data[63:60],
                                   chip_id));
        start_bit[n_blocks] = data[59];
        if (data[59]) n_starts++;
      end
      for (int i = area - 1; i >= 0; i--) bits.push_back(data[i]);
      n_blocks++;
      parse();
    endfunction

    // START is set exactly on the blocks whose area begins with a header.
    // Blocks that no record starts in are passed on the way.
    function void check_start(int at_blk, int at_pos, bit header);
      if (!is_tagged || at_blk == start_checked) return;
      for (int b = start_checked + 1; b < at_blk; b++)
        if (start_bit[b]) errs.push_back($sformatf("block %0d: START without a header", b));
      if (start_bit[at_blk] != (header && at_pos == 0))
        errs.push_back($sformatf("block %0d: START %0d, first record at bit %0d is%s a header",
                                 at_blk, start_bit[at_blk], at_pos, header ? "" : " not"));
      start_checked = at_blk;
    endfunction

    function bit [31:0] peek(int from, int width);
      bit [31:0] v = '0;
      for (int i = 0; i < width; i++) v = {v[30:0], bits[from+i]};
      return v;
    endfunction

    function bit [31:0] take(int width);
      bit [31:0] v = '0;
      for (int i = 0; i < width; i++) begin
        v = {v[30:0], bits.pop_front()};
        pos++;
        if (pos == area) begin
          pos = 0;
          blk++;
        end
      end
      return v;
    endfunction

    function void skip_block(string what);
      int room = area - pos;
      if (peek(0, room > 32 ? 32 : room) != 0 || (room > 32 && peek(32, room - 32) != 0))
        errs.push_back($sformatf("block %0d: %s from bit %0d is not zero", blk, what, pos));
      void'(take(room > 32 ? 32 : room));
      if (room > 32) void'(take(room - 32));
    endfunction

    function int hit_length(int map_at, int base);
      return base + (window != 0 ? 2 : 0) + 4 * $countones(peek(map_at, 4));
    endfunction

    // length of the tree record at the front, or 0 when more bits are needed
    function int tree_length();
      bit [lroc_tree_model_pkg::CODE_MAX-1:0] code;
      bit [15:0] leaves;
      int head = (peek(0, 2) == 2'b01 ? 6 : 14) + (window != 0 ? 2 : 0);
      int avail = bits.size() - head;
      int code_len;
      if (avail <= 0) return 0;
      code = '0;
      for (int i = 0; i < lroc_tree_model_pkg::CODE_MAX && i < avail; i++)
        code[lroc_tree_model_pkg::CODE_MAX-1-i] = bits[head+i];
      code_len = lroc_tree_model_pkg::tree_uncode(code, avail, leaves);
      if (code_len < 0) return 0;
      return head + code_len + 4 * $countones(leaves);
    endfunction

    function void parse();
      forever begin
        rec_t r;
        int len;
        int room;
        if (bits.size() == 0) return;
        room = area - pos;
        if (room < MIN_ROOM) begin
          skip_block("tail");
          continue;
        end
        r = '{default: 0};
        r.block = blk;
        r.pos = pos;
        case (peek(0, 2))
          2'b11: len = HEADER_BITS;
          2'b10: len = tree ? tree_length() : bits.size() < 20 ? 20 : hit_length(16, 20);
          2'b01: len = tree ? tree_length() : bits.size() < 12 ? 12 : hit_length(8, 12);
          default: len = peek(2, 2) != 2'b01 ? 0 : bits.size() < 35 ? 35 : peek(32, 1) ? 51 : 35;
        endcase
        if (len == 0 && peek(0, 2) != 2'b00) return;
        if (len > bits.size()) return;
        check_start(blk, pos, peek(0, 2) == 2'b11);

        casez (4'(peek(0, 4)))
          4'b11??: begin
            void'(take(2));
            r.kind = REC_HEADER;
            r.evcnt = take(16);
            r.bcnt = take(12);
            r.tag = take(6);
            r.window = take(2);
            r.hflags = take(6);
            r.tree = take(1);
            if (in_event) errs.push_back($sformatf("block %0d: header inside an event", blk));
            if (is_tagged && r.pos != 0)
              errs.push_back($sformatf("block %0d: tagged event starts at bit %0d", blk, r.pos));
            in_event = 1'b1;
            have_hit = 1'b0;
            window = r.window;
            tree = r.tree;
          end
          4'b10??, 4'b01??: begin
            r.kind = tree ? REC_TREE : REC_HIT;
            r.delta = take(2) == 2'b01;
            if (r.delta) begin
              r.drow = take(4);
              r.ccol = last_ccol;
              r.rrow = last_rrow + r.drow;
              if (!have_hit) errs.push_back($sformatf("block %0d: delta hit first in its event", blk));
            end else begin
              r.ccol = take(5);
              r.rrow = take(7);
            end
            if (tree) begin
              bit [lroc_tree_model_pkg::CODE_MAX-1:0] code;
              int code_len;
              if (window != 0) r.offset = take(2);
              code = '0;
              for (int i = 0; i < lroc_tree_model_pkg::CODE_MAX && i < bits.size(); i++)
                code[lroc_tree_model_pkg::CODE_MAX-1-i] = bits[i];
              code_len = lroc_tree_model_pkg::tree_uncode(code, bits.size(), r.leaves);
              void'(take(code_len));
              for (int l = 0; l < 16; l++) if (r.leaves[l]) r.ltots[4*l+:4] = take(4);
            end else begin
              r.rcol = take(2);
              r.hmap = take(4);
              if (window != 0) r.offset = take(2);
              for (int b = 0; b < 4; b++) if (r.hmap[b]) r.tots[4*b+:4] = take(4);
            end
            if (!in_event) errs.push_back($sformatf("block %0d: hit outside an event", blk));
            last_ccol = r.ccol;
            last_rrow = r.rrow;
            have_hit = 1'b1;
          end
          4'b0001: begin
            void'(take(4));
            r.kind = REC_TRAILER;
            r.tag = take(6);
            r.bcnt = take(12);
            r.hits = take(10);
            r.tflags = take(3);
            if (r.tflags[TF_TRUNC]) r.tcount = take(16);
            if (!in_event) errs.push_back($sformatf("block %0d: trailer outside an event", blk));
            in_event = 1'b0;
          end
          4'b0000: begin
            r.kind = REC_PAD;
            if (r.pos == 0) errs.push_back($sformatf("block %0d: data block holds padding only", blk));
            skip_block("padding");
          end
          default: begin
            errs.push_back($sformatf("block %0d bit %0d: unknown record type %b", blk, pos, peek(0, 4)));
            skip_block("unknown record");
            continue;
          end
        endcase
        r.end_block = blk;
        r.end_pos = pos;
        if ((pos == 0 ? blk - 1 : blk) > r.block) n_crossing++;
        if ((pos == 0 ? blk - 1 : blk) > r.block + 1) n_three++;
        // a 64-bit first part over three areas, and a record of one part that
        // leaves fewer than four bits in the next area
        len = (blk - r.block) * area + pos - r.pos;
        if (len > 64 && r.pos > area - 6) n_late_long++;
        if (len <= 64 && blk == r.block + 1 && pos > area - MIN_ROOM) n_short_room++;
        recs.push_back(r);
      end
    endfunction
  endclass

endpackage
