// =============================================================================
// lroc_tree_model.sv : tree-record model, stream decoder and row checker
// =============================================================================
// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_tree_model_pkg;

  // ---------------------------------------------------------------------------
  // Codes and sizes
  // ---------------------------------------------------------------------------
  localparam int BLOCK_BITS = 64;
  localparam int MIN_ROOM = 4;
  localparam int HEADER_BITS = 45;
  localparam int LEAVES = 16;
  localparam int CODE_MAX = 30;
  localparam int TREE_MAX = 110;

  localparam int REC_HEADER = 0;
  localparam int REC_HIT = 1;
  localparam int REC_TRAILER = 2;
  localparam int REC_PAD = 3;
  localparam int REC_TREE = 4;

  localparam int TF_TRUNC = 2;
  localparam int TF_MRESET = 1;
  localparam int TF_MERR = 0;

  // builder and packer items
  localparam bit [1:0] ITEM_HIT = 2'd0;
  localparam bit [1:0] ITEM_HEADER = 2'd1;
  localparam bit [1:0] ITEM_TRAILER = 2'd2;
  localparam bit [1:0] ITEM_ROWEND = 2'd3;
  localparam bit [1:0] ITEM_RECORD = 2'd3;

  // one region hit, ToT of pixel b in bits 4b+3:4b and zero where not fired
  typedef struct {
    bit [4:0]  ccol;
    bit [6:0]  rrow;
    bit [1:0]  rcol;
    bit [3:0]  hmap;
    bit [1:0]  offset;
    bit [15:0] tots;
  } thit_t;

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
    // hit records of both formats
    bit        delta;
    bit [4:0]  ccol;
    bit [6:0]  rrow;
    bit [3:0]  drow;
    bit [1:0]  offset;
    // region record
    bit [1:0]  rcol;
    bit [3:0]  hmap;
    bit [15:0] tots;
    // tree record, ToT of leaf l in bits 4l+3:4l
    bit [15:0] leaves;
    bit [63:0] ltots;
    // trailer
    bit [9:0]  hits;
    bit [2:0]  tflags;
    bit [15:0] tcount;
  } trec_t;

  // ---------------------------------------------------------------------------
  // Word helpers
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] hit_word(bit [6:0] rrow, bit [1:0] rcol, bit [3:0] hmap,
                                         bit [15:0] tots, bit [1:0] offset);
    return {rrow, rcol, hmap, tots[15:12], tots[11:8], tots[7:4], tots[3:0], offset, 1'b0};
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

  function automatic bit [15:0] rand_tots(bit [3:0] hmap, bit clean = 1'b0);
    bit [15:0] t;
    for (int b = 0; b < 4; b++)
      t[4*b+:4] = hmap[b] ? 4'($urandom_range(1, 15)) : clean ? 4'd0 : 4'($urandom);
    return t;
  endfunction

  function automatic string rec_str(trec_t r);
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

  function automatic string hit_str(thit_t h);
    return $sformatf("col %0d row %0d rcol %0d map %b offset %0d tot %h", h.ccol, h.rrow, h.rcol,
                     h.hmap, h.offset, h.tots);
  endfunction

  // ---------------------------------------------------------------------------
  // Tree code, interface section 6.6
  // ---------------------------------------------------------------------------
  // The nodes are walked in preorder from an explicit stack, since Verilator
  // does not take recursive functions. Code bits are left-aligned.
  function automatic int tree_code(bit [15:0] leaves, output bit [CODE_MAX-1:0] code);
    int lo[$];
    int size[$];
    int n = 0;
    code = '0;
    lo.push_back(0);
    size.push_back(LEAVES);
    while (lo.size() > 0) begin
      int l = lo.pop_back();
      int s = size.pop_back();
      int h = s / 2;
      bit [15:0] half = 16'(((32'd1 << h) - 1) << l);
      bit left = |(leaves & half);
      bit right = |(leaves & (half << h));
      if (!right) begin
        code[CODE_MAX-1-n] = 1'b0;
        n++;
      end else begin
        code[CODE_MAX-1-n] = 1'b1;
        code[CODE_MAX-2-n] = left;
        n += 2;
      end
      if (h > 1) begin
        if (right) begin
          lo.push_back(l + h);
          size.push_back(h);
        end
        if (left) begin
          lo.push_back(l);
          size.push_back(h);
        end
      end
    end
    return n;
  endfunction

  // code bits left-aligned, 'avail' of them present; -1 when more are needed
  function automatic int tree_uncode(bit [CODE_MAX-1:0] code, int avail, output bit [15:0] leaves);
    int lo[$];
    int size[$];
    int n = 0;
    leaves = '0;
    lo.push_back(0);
    size.push_back(LEAVES);
    while (lo.size() > 0) begin
      int l = lo.pop_back();
      int s = size.pop_back();
      int h = s / 2;
      bit left;
      bit right;
      if (n >= avail) return -1;
      if (!code[CODE_MAX-1-n]) begin
        left = 1'b1;
        right = 1'b0;
        n++;
      end else begin
        if (n + 1 >= avail) return -1;
        left = code[CODE_MAX-2-n];
        right = 1'b1;
        n += 2;
      end
      if (h == 1) begin
        leaves[l] = left;
        leaves[l+1] = right;
      end else begin
        if (right) begin
          lo.push_back(l + h);
          size.push_back(h);
        end
        if (left) begin
          lo.push_back(l);
          size.push_back(h);
        end
      end
    end
    return n;
  endfunction

  // a tree record left-aligned in 'bits', returning its length
  function automatic int tree_record(bit delta, bit [4:0] ccol, bit [6:0] rrow, bit [3:0] drow,
                                     bit wide, bit [1:0] offset, bit [15:0] leaves,
                                     bit [63:0] ltots, output bit [TREE_MAX-1:0] bits);
    bit [CODE_MAX-1:0] code;
    int code_len;
    int n = 0;
    bits = '0;
    code_len = tree_code(leaves, code);
    bits[TREE_MAX-1-:2] = delta ? 2'b01 : 2'b10;
    n = 2;
    if (delta) begin
      bits[TREE_MAX-1-n-:4] = drow;
      n += 4;
    end else begin
      bits[TREE_MAX-1-n-:12] = {ccol, rrow};
      n += 12;
    end
    if (wide) begin
      bits[TREE_MAX-1-n-:2] = offset;
      n += 2;
    end
    for (int i = 0; i < code_len; i++) bits[TREE_MAX-1-n-i] = code[CODE_MAX-1-i];
    n += code_len;
    for (int l = 0; l < LEAVES; l++) begin
      if (!leaves[l]) continue;
      bits[TREE_MAX-1-n-:4] = ltots[4*l+:4];
      n += 4;
    end
    return n;
  endfunction

  function automatic int tree_length(bit delta, bit wide, bit [15:0] leaves);
    bit [TREE_MAX-1:0] bits;
    return tree_record(delta, 5'd0, 7'd0, 4'd0, wide, 2'd0, leaves, 64'd0, bits);
  endfunction

  // leaves and leaf ToT codes of region hits that share a row and offset
  function automatic void hits_to_leaves(thit_t hits[$], output bit [15:0] leaves,
                                         output bit [63:0] ltots);
    leaves = '0;
    ltots = '0;
    foreach (hits[i]) begin
      for (int b = 0; b < 4; b++) begin
        int l = 4 * hits[i].rcol + b;
        if (!hits[i].hmap[b]) continue;
        leaves[l] = 1'b1;
        ltots[4*l+:4] = hits[i].tots[4*b+:4];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stream decoder, interface sections 6.1 to 6.6
  // ---------------------------------------------------------------------------
  // Blocks arrive whole. The format flag of each header selects how the hit
  // records of its event are read.
  class tree_decoder;
    bit       bits        [$];
    int       blk;
    int       pos;
    int       n_blocks;
    int       block_cycle [int];
    bit       in_event;
    bit       tree;
    bit [1:0] window;
    bit [4:0] last_ccol;
    bit [6:0] last_rrow;
    bit       have_hit;
    trec_t    recs        [$];
    string    errs        [$];

    function new();
      n_blocks = 0;
      restart();
    endfunction

    // a periphery reset drops the partial stream
    function void restart();
      bits.delete();
      recs.delete();
      blk = n_blocks;
      pos = 0;
      in_event = 1'b0;
      have_hit = 1'b0;
      tree = 1'b0;
      window = 2'd0;
    endfunction

    function void push_block(bit [63:0] data, int cycle);
      block_cycle[n_blocks] = cycle;
      for (int i = 63; i >= 0; i--) bits.push_back(data[i]);
      n_blocks++;
      parse();
    endfunction

    function bit [63:0] peek(int from, int width);
      bit [63:0] v = '0;
      for (int i = 0; i < width; i++) v = {v[62:0], bits[from+i]};
      return v;
    endfunction

    function bit [63:0] take(int width);
      bit [63:0] v = '0;
      for (int i = 0; i < width; i++) begin
        v = {v[62:0], bits.pop_front()};
        pos++;
        if (pos == BLOCK_BITS) begin
          pos = 0;
          blk++;
        end
      end
      return v;
    endfunction

    function void skip_block(string what);
      int room = BLOCK_BITS - pos;
      if (peek(0, room) != 0)
        errs.push_back($sformatf("block %0d: %s from bit %0d is not zero", blk, what, pos));
      void'(take(room));
    endfunction

    function int region_length(int map_at, int base);
      return base + (window != 0 ? 2 : 0) + 4 * $countones(peek(map_at, 4));
    endfunction

    // length of the tree record at the front, or 0 when more bits are needed
    function int tree_rec_length();
      bit [CODE_MAX-1:0] code;
      bit [15:0] leaves;
      int head = (peek(0, 2) == 2'b01 ? 6 : 14) + (window != 0 ? 2 : 0);
      int avail = bits.size() - head;
      int code_len;
      if (avail <= 0) return 0;
      code = '0;
      for (int i = 0; i < CODE_MAX && i < avail; i++) code[CODE_MAX-1-i] = bits[head+i];
      code_len = tree_uncode(code, avail, leaves);
      if (code_len < 0) return 0;
      return head + code_len + 4 * $countones(leaves);
    endfunction

    function void parse();
      forever begin
        trec_t r;
        int len;
        int room;
        if (bits.size() == 0) return;
        room = BLOCK_BITS - pos;
        if (room < MIN_ROOM) begin
          skip_block("tail");
          continue;
        end
        r = '{default: 0};
        r.block = blk;
        r.pos = pos;
        case (peek(0, 2))
          2'b11: len = HEADER_BITS;
          2'b10:
          len = !tree ? (bits.size() < 20 ? 20 : region_length(16, 20)) : tree_rec_length();
          2'b01:
          len = !tree ? (bits.size() < 12 ? 12 : region_length(8, 12)) : tree_rec_length();
          default: len = peek(2, 2) != 2'b01 ? 0 : bits.size() < 35 ? 35 : peek(32, 1) ? 51 : 35;
        endcase
        if (len == 0 && peek(0, 2) != 2'b00) return;
        if (len > bits.size()) return;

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
              if (!have_hit)
                errs.push_back($sformatf("block %0d: delta record first in its event", blk));
            end else begin
              r.ccol = take(5);
              r.rrow = take(7);
            end
            if (tree) begin
              bit [CODE_MAX-1:0] code;
              int code_len;
              if (window != 0) r.offset = take(2);
              code = '0;
              for (int i = 0; i < CODE_MAX && i < bits.size(); i++)
                code[CODE_MAX-1-i] = bits[i];
              code_len = tree_uncode(code, bits.size(), r.leaves);
              void'(take(code_len));
              for (int l = 0; l < LEAVES; l++) if (r.leaves[l]) r.ltots[4*l+:4] = take(4);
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
            if (r.pos == 0)
              errs.push_back($sformatf("block %0d: data block holds padding only", blk));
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
        recs.push_back(r);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Row checker, interface section 6.6
  // ---------------------------------------------------------------------------
  // The hits of an event are cut into rows at every place where a row must
  // end. Where the column ran empty while the header's block was open a row
  // may also end, and must end where the bench held that state long enough.
  // The checker walks the records and, at each row, takes the longest run of
  // hits whose records match, so a split shows as a shorter run.
  class tree_rows;
    thit_t hits    [$];
    bit    cut     [$];
    bit    allowed [$];
    bit    must    [$];
    bit    wide;
    trec_t want    [$];
    string errs    [$];
    int    splits;
    int    records;

    function new();
      wide = 1'b0;
      splits = 0;
      records = 0;
    endfunction

    function void add(thit_t h, bit cut_before);
      if (!wide) h.offset = 2'd0;
      h.tots = fired_tots(h.hmap, h.tots);
      hits.push_back(h);
      cut.push_back(cut_before);
      allowed.push_back(1'b0);
      must.push_back(1'b0);
    endfunction

    // first hit after 'p' that must start a new row
    function int row_end(int p);
      bit [3:0] held[4];
      for (int k = 0; k < 4; k++) held[k] = '0;
      for (int q = p; q < hits.size(); q++) begin
        if (q > p && (cut[q] || hits[q].ccol != hits[p].ccol || hits[q].rrow != hits[p].rrow))
          return q;
        if (held[hits[q].offset][hits[q].rcol]) return q;
        held[hits[q].offset][hits[q].rcol] = 1'b1;
      end
      return hits.size();
    endfunction

    // records of hits p to q-1, in ascending offset order
    function void row_records(int p, int q);
      want.delete();
      for (int off = 0; off < 4; off++) begin
        thit_t sel[$];
        trec_t r;
        for (int i = p; i < q; i++) if (hits[i].offset == off) sel.push_back(hits[i]);
        if (sel.size() == 0) continue;
        r = '{default: 0};
        r.kind = REC_TREE;
        r.ccol = sel[0].ccol;
        r.rrow = sel[0].rrow;
        r.offset = off;
        hits_to_leaves(sel, r.leaves, r.ltots);
        want.push_back(r);
      end
    endfunction

    function bit same(trec_t a, trec_t b);
      return a.kind == b.kind && a.ccol == b.ccol && a.rrow == b.rrow && a.offset == b.offset &&
          a.leaves == b.leaves && a.ltots == b.ltots;
    endfunction

    function void fail(string msg);
      errs.push_back(msg);
    endfunction

    // Checks the records of one event and returns the number of hits they
    // carry. 'hdr_first' and 'hdr_last' are the blocks of the header's first
    // and last bit. A closed event may stop after any hit.
    function int check(trec_t recs[$], int hdr_first, int hdr_last, bit closed);
      int p = 0;
      int r = 0;
      bit have_prev = 1'b0;
      bit [4:0] prev_ccol = '0;
      bit [6:0] prev_rrow = '0;
      while (p < hits.size() && r < recs.size()) begin
        int forced = row_end(p);
        int last = forced;
        int q;
        for (int i = p + 1; i < forced; i++) begin
          if (must[i]) begin
            last = i;
            break;
          end
        end
        for (q = last; q > p; q--) begin
          bit free = q == last || allowed[q];
          bit ok;
          if (!free && !closed) continue;
          row_records(p, q);
          ok = r + want.size() <= recs.size();
          for (int k = 0; ok && k < want.size(); k++) ok = same(recs[r+k], want[k]);
          if (ok && !free) ok = r + want.size() == recs.size();
          if (ok) break;
        end
        if (q == p) begin
          row_records(p, last);
          fail($sformatf(
               "record %0d: %s does not match the row from hit %0d (%s), which gives %0d records, the first of col %0d row %0d offset %0d leaves %b tot %h",
               r, rec_str(recs[r]), p, hit_str(hits[p]), want.size(), want[0].ccol,
               want[0].rrow, want[0].offset, want[0].leaves, want[0].ltots));
          return p;
        end

        // A row that ends early on an empty column starts its records in the
        // block of the header's last bit. The close of an event may cut any row.
        if (q < forced && (q == last || allowed[q])) begin
          splits++;
          if (recs[r].block != hdr_last)
            fail($sformatf(
                 "record %0d (%s) ends a row early at hit %0d and starts in block %0d, the header is in blocks %0d to %0d",
                 r, rec_str(recs[r]), q, recs[r].block, hdr_first, hdr_last));
        end

        // address form
        for (int k = 0; k < want.size(); k++) begin
          trec_t s = recs[r+k];
          bit delta = have_prev && s.ccol == prev_ccol && s.rrow >= prev_rrow &&
              s.rrow - prev_rrow <= 15;
          if (s.delta != delta)
            fail($sformatf("record %0d (%s): %s form expected", r + k, rec_str(s),
                           delta ? "delta" : "absolute"));
          have_prev = 1'b1;
          prev_ccol = s.ccol;
          prev_rrow = s.rrow;
        end
        records += want.size();
        r += want.size();
        p = q;
      end
      if (r < recs.size())
        fail($sformatf("%0d records after the last hit, first %s", recs.size() - r,
                       rec_str(recs[r])));
      if (p < hits.size() && !closed)
        fail($sformatf("%0d hits not sent, first %s", hits.size() - p, hit_str(hits[p])));
      return p;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Event
  // ---------------------------------------------------------------------------
  // The builder items of one event and what the stream must carry for them.
  // Items are made on demand: the header, the body in order, the trailer.
  class tree_event;
    int        id;
    bit [15:0] evcnt;
    bit [11:0] bcnt;
    bit [5:0]  tag;
    bit [1:0]  window;
    bit [5:0]  hflags;
    bit        tree;
    bit [2:0]  tflags;
    bit [15:0] tcount;
    bit [58:0] body      [$];
    int        n_hits;
    bit        cut_next;
    tree_rows  rows;
    trec_t     exp       [$];
    bit        have_prev;
    bit [4:0]  prev_ccol;
    bit [6:0]  prev_rrow;
    // as seen
    trec_t     obs       [$];
    int        hdr_first;
    int        hdr_last;
    int        hdr_pos;
    int        accept_cycle;
    int        hits_taken;
    bit        done;

    function new(int id, bit tree, int window);
      this.id = id;
      this.tree = tree;
      this.window = window;
      evcnt = $urandom;
      bcnt = $urandom;
      tag = $urandom;
      hflags = $urandom_range(0, 3) == 0 ? 6'($urandom) : 6'd0;
      tflags = '0;
      tcount = '0;
      n_hits = 0;
      cut_next = 1'b0;
      have_prev = 1'b0;
      rows = new();
      rows.wide = window != 0;
      hdr_first = -1;
      hdr_last = -1;
      hdr_pos = -1;
      accept_cycle = -1;
      hits_taken = 0;
      done = 1'b0;
    endfunction

    function int n_items();
      return body.size() + 2;
    endfunction

    function bit [58:0] item(int k);
      if (k == 0) return {ITEM_HEADER, 6'd45, header_bits(), 6'd0};
      if (k <= body.size()) return body[k-1];
      return trailer_item();
    endfunction

    function bit [44:0] header_bits();
      return {2'b11, evcnt, bcnt, tag, window, hflags, tree};
    endfunction

    function bit [58:0] trailer_item();
      bit [50:0] t = {4'b0001, tag, bcnt, 10'(n_hits), tflags, tcount};
      if (!tflags[TF_TRUNC]) t[15:0] = '0;
      return {ITEM_TRAILER, tflags[TF_TRUNC] ? 6'd51 : 6'd35, t};
    endfunction

    // a hit item, with random codes in the ToT fields of pixels that did not fire
    function void hit(int col, int row, int rcol, bit [3:0] hmap, int offset = 0,
                      bit [15:0] tots = 16'hFFFF, bit given = 1'b0);
      thit_t h;
      trec_t r;
      bit [31:0] word;
      if (!given) tots = rand_tots(hmap);
      offset = offset % (window + 1);
      word = hit_word(row, rcol, hmap, tots, offset);
      body.push_back({ITEM_HIT, 6'd0, 13'd0, window != 0, 5'(col), word});
      n_hits++;
      h.ccol = col;
      h.rrow = row;
      h.rcol = rcol;
      h.hmap = hmap;
      h.offset = offset;
      h.tots = tots;
      rows.add(h, cut_next);
      cut_next = 1'b0;

      // region record, interface section 6.3
      r = '{default: 0};
      r.kind = REC_HIT;
      r.ccol = col;
      r.rrow = row;
      r.delta = have_prev && col == prev_ccol && row >= prev_rrow && row - prev_rrow <= 15;
      r.drow = r.delta ? row - prev_rrow : 0;
      r.rcol = rcol;
      r.hmap = hmap;
      r.offset = offset;
      r.tots = fired_tots(hmap, tots);
      exp.push_back(r);
      have_prev = 1'b1;
      prev_ccol = col;
      prev_rrow = row;
    endfunction

    function void row_end(bit column, bit cap);
      body.push_back({ITEM_ROWEND, 6'd0, 49'd0, cap, column});
      cut_next = 1'b1;
    endfunction

    // the hits of a tree record, one hit item per region that holds a leaf
    function void tree_hits(int col, int row, bit [15:0] leaves, int offset = 0);
      for (int k = 0; k < 4; k++) if (leaves[4*k+:4] != 0) hit(col, row, k, leaves[4*k+:4], offset);
    endfunction

    function void truncate(int count);
      tflags[TF_TRUNC] = 1'b1;
      tcount = count;
    endfunction

    function trec_t header_rec();
      trec_t r = '{default: 0};
      r.kind = REC_HEADER;
      r.evcnt = evcnt;
      r.bcnt = bcnt;
      r.tag = tag;
      r.window = window;
      r.hflags = hflags;
      r.tree = tree;
      return r;
    endfunction

    function trec_t trailer_rec();
      trec_t r = '{default: 0};
      r.kind = REC_TRAILER;
      r.tag = tag;
      r.bcnt = bcnt;
      r.hits = n_hits;
      r.tflags = tflags;
      r.tcount = tflags[TF_TRUNC] ? tcount : 16'd0;
      return r;
    endfunction
  endclass

endpackage
