// =============================================================================
// lroc_tb_record.svh : event records, record parser and packer
// =============================================================================

// header length with the format flag (section 6.2)
localparam int LROC_HEADER_LEN = 45;

// -----------------------------------------------------------------------------
// Event as seen at the lanes, or as predicted
// -----------------------------------------------------------------------------
class lroc_hit_rec;
  bit       abs_form;
  int       ccol;
  int       rrow;
  int       delta;
  int       rcol;
  bit [3:0] map;
  int       offset;
  int       tot[4];

  function string show();
    string s;
    s = $sformatf("%s c%0d r%0d/%0d map%b off%0d tot", abs_form ? "abs" : "dlt", ccol, rrow, rcol,
                  map, offset);
    for (int b = 0; b < 4; b++) if (map[b]) s = {s, $sformatf(" %0d", tot[b])};
    return s;
  endfunction
endclass

class lroc_event_rec;
  // header
  int          evcnt;
  int          bcnt;
  int          tag;
  int          window;
  bit    [5:0] hflags;
  bit          tree;
  // hits
  lroc_hit_rec hits[$];
  // trailer
  bit          has_trailer;
  int          t_tag;
  int          t_bcnt;
  int          hit_count;
  bit    [2:0] tflags;
  int          trunc_count;
  // block crossings
  int          first_block_crossing;
  int          trailer_crossing;

  function string show_header();
    return $sformatf("ev%0d bc%0d tag%0d win%0d flags%b %s", evcnt, bcnt, tag, window, hflags,
                     tree ? "tree" : "region");
  endfunction

  function string show_trailer();
    return $sformatf("tag%0d bc%0d hits%0d flags%b trunc%0d", t_tag, t_bcnt, hit_count, tflags,
                     trunc_count);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Record encoder, used by the packer of the self-test
// -----------------------------------------------------------------------------
class lroc_record_codec;
  static function void header(ref bit q[$], lroc_event_rec ev);
    push_bits(q, 2'b11, 2);
    push_bits(q, ev.evcnt & 16'hFFFF, 16);
    push_bits(q, ev.bcnt, 12);
    push_bits(q, ev.tag, 6);
    push_bits(q, ev.window - 1, 2);
    push_bits(q, ev.hflags, 6);
    push_bits(q, ev.tree, 1);
  endfunction

  static function void hit(ref bit q[$], lroc_hit_rec h, int window);
    if (h.abs_form) begin
      push_bits(q, 2'b10, 2);
      push_bits(q, h.ccol, 5);
      push_bits(q, h.rrow, 7);
    end else begin
      push_bits(q, 2'b01, 2);
      push_bits(q, h.delta, 4);
    end
    push_bits(q, h.rcol, 2);
    push_bits(q, h.map, 4);
    if (window > 1) push_bits(q, h.offset, 2);
    for (int b = 0; b < 4; b++) if (h.map[b]) push_bits(q, h.tot[b], 4);
  endfunction

  static function void trailer(ref bit q[$], lroc_event_rec ev);
    push_bits(q, 4'b0001, 4);
    push_bits(q, ev.t_tag, 6);
    push_bits(q, ev.t_bcnt, 12);
    push_bits(q, ev.hit_count, 10);
    push_bits(q, ev.tflags, 3);
    if (ev.tflags[2]) push_bits(q, ev.trunc_count, 16);
  endfunction
endclass

// Packs records into 64-bit payloads the way section 6.5 describes.
class lroc_record_packer;
  bit        fill[$];
  bit [63:0] payloads[$];

  function void add(bit record[$]);
    if (64 - fill.size() < `LROC_REC_MIN_ROOM) pad();
    foreach (record[k]) begin
      fill.push_back(record[k]);
      if (fill.size() == 64) emit();
    end
  endfunction

  function void pad();
    while (fill.size() < 64 && fill.size() > 0) fill.push_back(1'b0);
    if (fill.size() == 64) emit();
  endfunction

  function void emit();
    bit [63:0] p;
    for (int i = 0; i < 64; i++) p[63-i] = fill[i];
    payloads.push_back(p);
    fill.delete();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Record parser
// -----------------------------------------------------------------------------
class lroc_record_parser;
  lroc_block     blocks[$];
  int            pos          = 0;
  lroc_event_rec open_event;
  lroc_event_rec events[$];
  int            records      = 0;
  int            pad_blocks   = 0;

  function void take(lroc_block block);
    blocks.push_back(block);
    parse();
  endfunction

  function int available();
    if (blocks.size() == 0) return 0;
    return 64 - pos + 64 * (blocks.size() - 1);
  endfunction

  function bit [63:0] peek(int n);
    bit [63:0] v;
    int        b;
    int        p;
    b = 0;
    p = pos;
    v = 0;
    for (int i = 0; i < n; i++) begin
      v = {v[62:0], blocks[b].payload[63-p]};
      p++;
      if (p == 64) begin
        p = 0;
        b++;
      end
    end
    return v;
  endfunction

  // crossing of the block that holds the n-th bit from the cursor
  function int crossing_at(int n);
    return blocks[(pos + n) / 64].crossing;
  endfunction

  function void consume(int n);
    pos += n;
    while (pos >= 64 && blocks.size() > 0) begin
      pos -= 64;
      void'(blocks.pop_front());
    end
  endfunction

  function void parse();
    forever begin
      int        room;
      bit [63:0] v;
      if (blocks.size() == 0) return;
      room = 64 - pos;
      if (room < `LROC_REC_MIN_ROOM) begin
        if (peek(room) != 0) lroc_report::error("bits after the last record of a block not zero");
        consume(room);
        continue;
      end
      v = peek(4);
      case (v[3:2])
        2'b11: begin
          if (available() < LROC_HEADER_LEN) return;
          header(peek(LROC_HEADER_LEN));
          consume(LROC_HEADER_LEN);
        end
        2'b10, 2'b01: begin
          int fixed;
          int need;
          int window;
          bit abs_form;
          abs_form = (v[3:2] == `LROC_REC_HIT_ABS);
          fixed  = abs_form ? 20 : 12;
          window = (open_event != null) ? open_event.window : 1;
          if (available() < fixed) return;
          v    = peek(fixed);
          need = fixed + ((window > 1) ? 2 : 0) + 4 * popcount4(v[3:0]);
          if (available() < need) return;
          hit(peek(need), need, abs_form, window);
          consume(need);
        end
        default: begin
          if (v[1:0] == `LROC_ESC_PAD) begin
            if (peek(room) != 0) lroc_report::error("padding not zero");
            pad_blocks++;
            consume(room);
          end else if (v[1:0] == `LROC_ESC_TRAILER) begin
            int need;
            if (available() < `LROC_TRAILER_BITS) return;
            v    = peek(`LROC_TRAILER_BITS);
            need = `LROC_TRAILER_BITS + (v[2] ? `LROC_TRUNC_CNT_W : 0);
            if (available() < need) return;
            trailer(peek(need), need);
            consume(need);
          end else begin
            lroc_report::error($sformatf("unknown record type %b at crossing %0d", v[3:0],
                                         blocks[0].crossing));
            consume(room);
          end
        end
      endcase
      records++;
    end
  endfunction

  function void header(bit [63:0] v);
    lroc_event_rec ev;
    if (open_event != null) begin
      lroc_report::error($sformatf("header before the trailer of the event with tag %0d",
                                   open_event.tag));
      events.push_back(open_event);
    end
    ev                      = new;
    ev.evcnt                = v[42:27];
    ev.bcnt                 = v[26:15];
    ev.tag                  = v[14:9];
    ev.window               = int'(v[8:7]) + 1;
    ev.hflags               = v[6:1];
    ev.tree                 = v[0];
    ev.first_block_crossing = crossing_at(0);
    open_event              = ev;
  endfunction

  function void hit(bit [63:0] v, int need, bit abs_form, int window);
    lroc_hit_rec h;
    int          rest;
    h          = new;
    h.abs_form = abs_form;
    rest       = need - 2;
    if (abs_form) begin
      h.ccol = (v >> (rest - 5)) & 5'h1F;
      rest -= 5;
      h.rrow = (v >> (rest - 7)) & 7'h7F;
      rest -= 7;
    end else begin
      h.delta = (v >> (rest - 4)) & 4'hF;
      rest -= 4;
    end
    h.rcol = (v >> (rest - 2)) & 2'h3;
    rest -= 2;
    h.map = (v >> (rest - 4)) & 4'hF;
    rest -= 4;
    if (window > 1) begin
      h.offset = (v >> (rest - 2)) & 2'h3;
      rest -= 2;
    end
    for (int b = 0; b < 4; b++) begin
      if (h.map[b]) begin
        h.tot[b] = (v >> (rest - 4)) & 4'hF;
        rest -= 4;
      end
    end
    if (h.map == 0) lroc_report::error("hit record with an empty hit map");
    if (open_event == null) begin
      lroc_report::error("hit record outside an event");
      return;
    end
    if (!abs_form) begin
      if (open_event.hits.size() == 0) begin
        lroc_report::error("delta hit record first in its event");
      end else begin
        h.ccol = open_event.hits[$].ccol;
        h.rrow = open_event.hits[$].rrow + h.delta;
      end
    end
    open_event.hits.push_back(h);
  endfunction

  function void trailer(bit [63:0] v, int need);
    int shift;
    shift = need - 35;
    if (open_event == null) begin
      lroc_report::error("trailer outside an event");
      return;
    end
    open_event.has_trailer      = 1'b1;
    open_event.t_tag            = (v >> (shift + 25)) & 6'h3F;
    open_event.t_bcnt           = (v >> (shift + 13)) & 12'hFFF;
    open_event.hit_count        = (v >> (shift + 3)) & 10'h3FF;
    open_event.tflags           = (v >> shift) & 3'h7;
    open_event.trunc_count      = (shift > 0) ? int'(v & 16'hFFFF) : 0;
    open_event.trailer_crossing = crossing_at(need - 1);
    events.push_back(open_event);
    open_event = null;
  endfunction
endclass
