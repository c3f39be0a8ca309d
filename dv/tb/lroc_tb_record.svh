// =============================================================================
// lroc_tb_record.svh : event records, record parser and packer
// =============================================================================

// header length with the format flag (section 6.2)
localparam int LROC_HEADER_LEN = 45;

// A conditional of two string literals is padded to the longer one, so the
// name is chosen in an if.
function automatic string format_name(bit tree);
  if (tree) return "tree";
  return "region";
endfunction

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
  // tree record that carried the hit, and a second offset the model allows
  int       record     = -1;
  int       offset_alt = -1;

  function string show();
    string s;
    s = $sformatf("%s c%0d r%0d/%0d map%b off%0d tot", abs_form ? "abs" : "dlt", ccol, rrow, rcol,
                  map, offset);
    for (int b = 0; b < 4; b++) if (map[b]) s = {s, $sformatf(" %0d", tot[b])};
    return s;
  endfunction
endclass

// Tree record (section 6.6): leaf 4 k + b is pixel b of region column k.
class lroc_tree_rec;
  bit        abs_form;
  int        ccol;
  int        rrow;
  int        delta;
  int        offset;
  bit [15:0] leaves;
  int        tot[16];
  int        bits;
  int        block    = -1;
  int        position = -1;

  function string show();
    string s;
    s = $sformatf("%s c%0d r%0d off%0d leaves%b %0d bits tot", abs_form ? "abs" : "dlt", ccol,
                  rrow, offset, leaves, bits);
    for (int leaf = 0; leaf < 16; leaf++) if (leaves[leaf]) s = {s, $sformatf(" %0d", tot[leaf])};
    return s;
  endfunction

  function bit [3:0] map(int rcol);
    return leaves[4*rcol+:4];
  endfunction

  function bit same_as(lroc_tree_rec other);
    if (other.ccol != ccol || other.rrow != rrow || other.offset != offset) return 1'b0;
    if (other.leaves != leaves) return 1'b0;
    for (int leaf = 0; leaf < 16; leaf++)
      if (leaves[leaf] && other.tot[leaf] != tot[leaf]) return 1'b0;
    return 1'b1;
  endfunction
endclass

class lroc_event_rec;
  // header
  int           evcnt;
  int           bcnt;
  int           tag;
  int           window;
  bit     [5:0] hflags;
  bit           tree;
  // hits, and in the tree format the records that carried them
  lroc_hit_rec  hits[$];
  lroc_tree_rec trees[$];
  // trailer
  bit           has_trailer;
  int           t_tag;
  int           t_bcnt;
  int           hit_count;
  bit     [2:0] tflags;
  int           trunc_count;
  // block crossings, merged block of the header, record bits
  int           first_block_crossing;
  int           trailer_crossing;
  int           header_block;
  int           bits = 0;
  // chip of a tagged event, from its blocks
  int           chip = -1;

  function string show_header();
    return $sformatf("ev%0d bc%0d tag%0d win%0d flags%b %s", evcnt, bcnt, tag, window, hflags,
                     format_name(tree));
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

  static function void tree(ref bit q[$], input lroc_tree_rec r, input int window);
    int start;
    start = q.size();
    if (r.abs_form) begin
      push_bits(q, 2'b10, 2);
      push_bits(q, r.ccol, 5);
      push_bits(q, r.rrow, 7);
    end else begin
      push_bits(q, 2'b01, 2);
      push_bits(q, r.delta, 4);
    end
    if (window > 1) push_bits(q, r.offset, 2);
    tree_code(q, r.leaves, 0, 16);
    for (int leaf = 0; leaf < 16; leaf++) if (r.leaves[leaf]) push_bits(q, r.tot[leaf], 4);
    r.bits = q.size() - start;
  endfunction

  // Node over leaves first .. first + size - 1, in preorder: 0 left half
  // only, 10 right half only, 11 both.
  static function void tree_code(ref bit q[$], input bit [15:0] leaves, input int first,
                                 input int size);
    bit left;
    bit right;
    if (size == 1) return;
    left  = 1'b0;
    right = 1'b0;
    for (int leaf = first; leaf < first + size / 2; leaf++) left |= leaves[leaf];
    for (int leaf = first + size / 2; leaf < first + size; leaf++) right |= leaves[leaf];
    if (!left && !right) return;
    if (!right) q.push_back(1'b0);
    else begin
      q.push_back(1'b1);
      q.push_back(left);
    end
    if (left) tree_code(q, leaves, first, size / 2);
    if (right) tree_code(q, leaves, first + size / 2, size / 2);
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

// Packs records into 64-bit payloads the way section 6.5 describes, or into
// the record areas of tagged blocks (section 12.1), where each event begins a
// block with START and the trailer's block is closed at once.
class lroc_record_packer;
  bit        fill[$];
  bit [63:0] payloads[$];
  int        area       = 64;
  bit        tagged_format = 1'b0;
  int        chip       = 0;
  bit        start      = 1'b0;

  function void set_tagged(int id);
    tagged_format = 1'b1;
    area          = `LROC_TB_AREA_W;
    chip          = id;
  endfunction

  function void begin_event();
    if (tagged_format) begin
      pad();
      start = 1'b1;
    end
  endfunction

  function void end_event();
    if (tagged_format) pad();
  endfunction

  function void add(bit record[$]);
    if (area - fill.size() < `LROC_REC_MIN_ROOM) pad();
    foreach (record[k]) begin
      fill.push_back(record[k]);
      if (fill.size() == area) emit();
    end
  endfunction

  function void pad();
    while (fill.size() < area && fill.size() > 0) fill.push_back(1'b0);
    if (fill.size() == area) emit();
  endfunction

  function void emit();
    bit [63:0] p;
    p = 0;
    for (int i = 0; i < area; i++) p[area-1-i] = fill[i];
    if (tagged_format) begin
      p[`LROC_TB_ID]    = chip;
      p[`LROC_TB_START] = start;
    end
    start = 1'b0;
    payloads.push_back(p);
    fill.delete();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Record parser
// -----------------------------------------------------------------------------
// A tagged stream (section 12.1) is read over the 59-bit record areas of its
// blocks, and START must be set exactly on the blocks whose area begins with
// a header.
class lroc_record_parser;
  lroc_block     blocks[$];
  int            pos          = 0;
  lroc_event_rec open_event;
  lroc_event_rec events[$];
  int            records      = 0;
  int            pad_blocks   = 0;
  int            block_base   = 0;
  bit            tagged_format       = 1'b0;
  int            area         = 64;
  int            chip         = -1;
  bit            front_header = 1'b0;
  int            start_errors = 0;
  // A deferring parser keeps its first fault instead of reporting it and
  // parses nothing more until drop().
  bit            defer_faults = 1'b0;
  string         failure      = "";

  function void set_tagged(bit value, int id = -1);
    tagged_format = value;
    area   = value ? `LROC_TB_AREA_W : 64;
    chip   = id;
  endfunction

  function void take(lroc_block block);
    blocks.push_back(block);
    parse();
  endfunction

  // Forgets the partial event and every bit not yet parsed.
  function void drop();
    blocks.delete();
    pos          = 0;
    open_event   = null;
    front_header = 1'b0;
    failure      = "";
  endfunction

  function void fault(string msg);
    if (!defer_faults) lroc_report::error(msg);
    else if (failure == "") failure = msg;
  endfunction

  function int available();
    if (blocks.size() == 0) return 0;
    return area - pos + area * (blocks.size() - 1);
  endfunction

  function bit [63:0] peek(int n);
    bit [63:0] v;
    int        b;
    int        p;
    b = 0;
    p = pos;
    v = 0;
    for (int i = 0; i < n; i++) begin
      v = {v[62:0], blocks[b].payload[area-1-p]};
      p++;
      if (p == area) begin
        p = 0;
        b++;
      end
    end
    return v;
  endfunction

  // crossing of the block that holds the n-th bit from the cursor
  function int crossing_at(int n);
    return blocks[(pos + n) / area].crossing;
  endfunction

  function void consume(int n);
    pos += n;
    while (pos >= area && blocks.size() > 0) begin
      pos -= area;
      if (tagged_format) check_start(blocks[0]);
      void'(blocks.pop_front());
      block_base++;
    end
  endfunction

  function void check_start(lroc_block block);
    if (block.start() != front_header) begin
      start_errors++;
      fault($sformatf("%s block of chip %0d at crossing %0d has START %0d, %s",
                      block.is_data() ? "tagged data" : "control", chip, block.crossing,
                      block.start(), front_header ? "its area begins with a header" :
                          "its area does not begin with a header"));
    end
    front_header = 1'b0;
  endfunction

  // n-th bit from the cursor
  function bit bit_at(int n);
    return blocks[(pos + n) / area].payload[area-1-(pos+n)%area];
  endfunction

  function int field_at(int n, int width);
    int v;
    v = 0;
    for (int i = 0; i < width; i++) v = (v << 1) | bit_at(n + i);
    return v;
  endfunction

  function void parse();
    forever begin
      int        room;
      bit [63:0] v;
      if (blocks.size() == 0 || failure != "") return;
      room = area - pos;
      if (room < `LROC_REC_MIN_ROOM) begin
        if (peek(room) != 0) fault("bits after the last record of a block not zero");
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
          if (open_event != null && open_event.tree) begin
            if (!tree_record(v[3:2] == `LROC_REC_HIT_ABS)) return;
            records++;
            continue;
          end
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
            if (peek(room) != 0) fault("padding not zero");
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
            fault($sformatf("unknown record type %b at crossing %0d", v[3:0], blocks[0].crossing));
            consume(room);
          end
        end
      endcase
      records++;
    end
  endfunction

  // Tree record at the cursor; 0 while its last bit has not arrived.
  function bit tree_record(bit abs_form);
    lroc_tree_rec r;
    lroc_hit_rec  h;
    int           at;
    bit           incomplete;
    bit    [15:0] leaves;
    int           window;
    window = open_event.window;
    at     = abs_form ? 14 : 6;
    if (window > 1) at += 2;
    if (available() < at + 1) return 1'b0;
    incomplete  = 1'b0;
    leaves = 0;
    tree_node(at, 0, 16, leaves, incomplete);
    if (incomplete || available() < at + 4 * $countones(leaves)) return 1'b0;
    r          = new;
    r.abs_form = abs_form;
    r.leaves   = leaves;
    r.bits     = at + 4 * $countones(leaves);
    r.block    = block_base;
    r.position = area * block_base + pos;
    if (abs_form) begin
      r.ccol = field_at(2, 5);
      r.rrow = field_at(7, 7);
    end else begin
      r.delta = field_at(2, 4);
      if (open_event.trees.size() == 0) begin
        fault("delta tree record first in its event");
      end else begin
        r.ccol = open_event.trees[$].ccol;
        r.rrow = open_event.trees[$].rrow + r.delta;
      end
    end
    r.offset = (window > 1) ? field_at(abs_form ? 14 : 6, 2) : 0;
    for (int leaf = 0; leaf < 16; leaf++) begin
      if (!leaves[leaf]) continue;
      r.tot[leaf] = field_at(at, 4);
      at += 4;
    end
    consume(r.bits);
    open_event.bits += r.bits;
    open_event.trees.push_back(r);
    for (int k = 0; k < 4; k++) begin
      if (r.map(k) == 0) continue;
      h          = new;
      h.abs_form = r.abs_form;
      h.ccol     = r.ccol;
      h.rrow     = r.rrow;
      h.rcol     = k;
      h.map      = r.map(k);
      h.offset   = r.offset;
      h.record   = open_event.trees.size() - 1;
      for (int b = 0; b < 4; b++) h.tot[b] = r.tot[4*k+b];
      open_event.hits.push_back(h);
    end
    return 1'b1;
  endfunction

  // Reads the code of one node and those below it from bit at on.
  function void tree_node(ref int at, input int first, input int size, ref bit [15:0] leaves,
                          ref bit incomplete);
    bit left;
    bit right;
    if (size == 1) begin
      leaves[first] = 1'b1;
      return;
    end
    if (incomplete || available() < at + 2) begin
      incomplete = 1'b1;
      return;
    end
    if (!bit_at(at)) begin
      left  = 1'b1;
      right = 1'b0;
      at += 1;
    end else begin
      left  = bit_at(at + 1);
      right = 1'b1;
      at += 2;
    end
    if (left) tree_node(at, first, size / 2, leaves, incomplete);
    if (right) tree_node(at, first + size / 2, size / 2, leaves, incomplete);
  endfunction

  function void header(bit [63:0] v);
    lroc_event_rec ev;
    if (tagged_format && pos != 0)
      fault($sformatf("header of chip %0d at bit %0d of a tagged block at crossing %0d", chip, pos,
                      blocks[0].crossing));
    front_header = (pos == 0);
    if (open_event != null) begin
      fault($sformatf("header before the trailer of the event with tag %0d", open_event.tag));
      if (failure != "") return;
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
    ev.header_block         = block_base;
    ev.bits                 = LROC_HEADER_LEN;
    ev.chip                 = chip;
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
    if (h.map == 0) fault("hit record with an empty hit map");
    if (open_event == null) begin
      fault("hit record outside an event");
      return;
    end
    open_event.bits += need;
    if (!abs_form) begin
      if (open_event.hits.size() == 0) begin
        fault("delta hit record first in its event");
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
      fault("trailer outside an event");
      return;
    end
    open_event.bits += need;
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

// -----------------------------------------------------------------------------
// Forwarded streams of a shared link (section 12.6)
// -----------------------------------------------------------------------------
class lroc_break_rec;
  int       chip;
  bit [5:0] causes;
  int       dropped;
  int       crossing;
  int       discarded = 0;

  function string show();
    return $sformatf("break of chip %0d at crossing %0d, causes %b, %0d dropped, %0d events discarded",
                     chip, crossing, causes, dropped, discarded);
  endfunction
endclass

class lroc_tagged_stream;
  int                chip;
  lroc_record_parser parser;
  bit                waiting_start  = 1'b1;
  int                skipped        = 0;
  int                decoded        = 0;
  int                discarded      = 0;
  // first parse fault since the last break block, not yet reported
  string             fault          = "";
  int                fault_crossing = -1;

  function new(int chip, bit defer);
    this.chip           = chip;
    parser              = new;
    parser.set_tagged(1'b1, chip);
    parser.defer_faults = defer;
  endfunction
endclass

// Decoder of the foreign blocks of one lane 0 (lroc_lane_merge.foreign), fed
// in lane 0 order through take().
//   events[id]       events of chip id, decoded into the records that the
//                    scoreboard compares, in order; the reader pops them
//   services[id]     register and monitoring blocks of chip id
//   lumi_blocks[id]  luminosity header and data blocks of chip id
//   breaks           every break block, with its causes, dropped count and
//                    the partial events it discarded
//   streams[id]      per-chip counts: decoded, discarded, skipped
//   events_decoded, events_discarded, breaks_seen, blocks_skipped
// A break block from chip X discards the partial event of every other chip's
// stream, which on a link of two chips is the chip behind X, and that stream
// resumes at its next data block with START. A stream also starts at its
// first block with START, and the data blocks before it are skipped.
//
// Blocks cut at a stale alignment can be forwarded before the break block of
// the slip (section 12.5). A parse fault in a foreign stream therefore marks
// its partial event as bad, drops it and resumes at the next START. The
// fault is an error only when that stream emits an event before a break
// block arrives, or when no break block follows it by the end of the test.
// Faults in the stream of own_chip are reported at once.
class lroc_tagged_rx;
  lroc_tagged_stream streams[int];
  lroc_event_rec     events[int][$];
  lroc_service_block services[int][$];
  lroc_block         lumi_blocks[int][$];
  lroc_break_rec     breaks[$];
  int                own_chip         = -1;
  int                events_decoded   = 0;
  int                events_discarded = 0;
  int                breaks_seen      = 0;
  int                blocks_skipped   = 0;
  int                faults_excused   = 0;
  int                faults_reported  = 0;

  function lroc_tagged_stream stream(int id);
    if (!streams.exists(id)) streams[id] = new(id, id != own_chip);
    return streams[id];
  endfunction

  function void take(lroc_block block);
    int id;
    id = block.chip(1'b1);
    if (block.is_data()) begin
      data_block(stream(id), block);
      return;
    end
    case (block.block_type())
      `LROC_BT_BREAK:    take_break(block);
      `LROC_BT_REGISTER, `LROC_BT_MONITOR: services[id].push_back(lroc_lane_merge::service_of(block));
      `LROC_BT_LUMI_HEADER, `LROC_BT_LUMI_DATA: lumi_blocks[id].push_back(block);
      default:
        lroc_report::error($sformatf("forwarded control block of type %h", block.block_type()));
    endcase
  endfunction

  function void data_block(lroc_tagged_stream s, lroc_block block);
    if (s.waiting_start && !block.start()) begin
      s.skipped++;
      blocks_skipped++;
      return;
    end
    s.waiting_start = 1'b0;
    s.parser.take(block);

    // bad partial event
    if (s.parser.failure != "") begin
      if (s.fault == "") begin
        s.fault          = s.parser.failure;
        s.fault_crossing = block.crossing;
      end
      lroc_report::debug($sformatf("chip %0d stream: block at crossing %0d dropped with its event: %s",
                                   s.chip, block.crossing, s.parser.failure));
      s.parser.events.delete();
      s.parser.drop();
      s.waiting_start = 1'b1;
      return;
    end
    if (s.parser.events.size() > 0 && s.fault != "") report_fault(s, "emitted an event");

    while (s.parser.events.size() > 0) begin
      events[s.chip].push_back(s.parser.events.pop_front());
      s.decoded++;
      events_decoded++;
    end
  endfunction

  function void take_break(lroc_block block);
    lroc_break_rec rec;
    rec          = new;
    rec.chip     = block.payload[`LROC_BRK_ID];
    rec.causes   = block.payload[`LROC_BRK_CAUSE];
    rec.dropped  = block.payload[`LROC_BRK_DROPPED];
    rec.crossing = block.crossing;
    if (block.payload[51:46] != 0 || block.payload[39:16] != 0)
      lroc_report::error($sformatf("break block %h: bits outside its fields not zero",
                                   block.payload));
    foreach (streams[id]) begin
      if (id == rec.chip) continue;
      if (streams[id].fault != "") begin
        lroc_report::debug($sformatf("chip %0d stream: fault at crossing %0d excused by the break: %s",
                                     id, streams[id].fault_crossing, streams[id].fault));
        streams[id].fault = "";
        faults_excused++;
      end
      if (streams[id].parser.open_event != null) begin
        streams[id].discarded++;
        rec.discarded++;
        events_discarded++;
      end
      streams[id].parser.drop();
      streams[id].waiting_start = 1'b1;
    end
    breaks_seen++;
    breaks.push_back(rec);
    lroc_report::debug(rec.show());
  endfunction

  function void report_fault(lroc_tagged_stream s, string what);
    lroc_report::error($sformatf("chip %0d stream %s after a fault at crossing %0d without a break block: %s",
                                 s.chip, what, s.fault_crossing, s.fault));
    s.fault = "";
    faults_reported++;
  endfunction

  // A fault still waiting for its break block at the end of the test.
  function void final_check();
    foreach (streams[id]) if (streams[id].fault != "") report_fault(streams[id], "ended");
  endfunction
endclass
