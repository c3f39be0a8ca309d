// =============================================================================
// lroc_tb_neighbor.svh : behavioral neighbor chip on the merging input
// =============================================================================

// -----------------------------------------------------------------------------
// Deserializer settings, applied by the testbench top in every crossing
// -----------------------------------------------------------------------------
class lroc_deser_ctl;
  localparam int DROP   = -1;
  localparam int REPEAT = -2;

  static int unsigned bit_offset = 0;
  static int unsigned delay      = 1;
  static int          slips[$];
endclass

// -----------------------------------------------------------------------------
// Blocks, gaps and events of the neighbor
// -----------------------------------------------------------------------------
localparam longint LROC_NBR_FAR = 64'h3FFF_FFFF_FFFF;

// Expected gap of the forwarded stream (section 12.5), in neighbor block slots.
// The first forwardable block lost lies in [first_min, first_max], and
// forwarding resumes in [resume_min, resume_max], or, when exact, at the first
// forwardable block from resume_min.
class lroc_nbr_gap;
  string    what;
  longint   first_min   = -1;
  longint   first_max   = LROC_NBR_FAR;
  longint   resume_min  = 0;
  longint   resume_max  = LROC_NBR_FAR;
  bit       exact       = 1'b0;
  int       lost        = -1;
  bit [5:0] causes      = 0;
  bit [5:0] may_causes  = 0;
  int       dropped_min = 1;
  int       dropped_max = 1;
  int       garbage     = 0;
  int       resume_at   = -1;
  longint   resume_slot = -1;
  longint   last_fault  = -1;
  int       fault_rule  = 0;
  bit       repeats     = 1'b0;
  bit       optional    = 1'b0;
  int       garbage_seen = 0;
  int       breaks      = 0;
  int       lost_seen   = 0;

  function string show();
    return $sformatf("%s (slots %0d..%0d, resume %0d..%0d%s)", what, first_min, first_max,
                     resume_min, resume_max, exact ? " exact" : "");
  endfunction
endclass

class lroc_nbr_block;
  bit          [ 1:0] header;
  bit          [63:0] payload;
  string              kind;
  bit                 forwardable     = 1'b1;
  longint             slot            = -1;
  int                 crossing        = -1;
  int                 not_before      = 0;
  longint             not_before_slot = 0;
  int                 event_index     = -1;
  bit                 forwarded       = 1'b0;
  int                 breaks_before   = 0;
  lroc_nbr_gap        gap;
endclass

class lroc_nbr_event;
  lroc_event_rec ev;
  int            blocks[$];
  int            trigger = -1;
endclass

// -----------------------------------------------------------------------------
// Neighbor chip
// -----------------------------------------------------------------------------
// Sends a scripted block stream as lane 0 of a tagged chip through the
// testbench's scrambler and gearbox, keeps every non-idle block and every
// event it sent, and checks the forwarded stream and the decoded events of
// its chip ID against them.
class lroc_neighbor;
  localparam int PIXELS     = 49152;
  localparam int BAD_TYPE   = 8'h2D;
  localparam int FAULT_HDR  = 1;
  localparam int FAULT_LOCK = 2;

  int                chip;
  int                dut_chip;
  lroc_lane_tx       tx;
  lroc_rng           rng;
  real               occupancy     = 1.0;

  // lane state
  bit                active        = 1'b0;
  bit                restart_due   = 1'b0;
  bit                service_on    = 1'b0;
  bit                fill          = 1'b0;
  int                run_left      = -1;
  int                idle_every    = 0;
  int                since_service = 7;
  longint            slot          = 0;
  int                now           = -1;
  longint            first_slot[int];

  // scripted blocks and what was sent
  lroc_nbr_block     queue[$];
  lroc_nbr_block     sent[$];
  lroc_nbr_event     events[$];
  lroc_nbr_gap       gaps[$];
  longint            unqualified[$];
  int                evcnt         = 0;
  int                filler_count  = 0;
  int                control_count = 0;
  int                lumi_word     = -1;
  int                lumi_nibble   = 0;
  int                lumi_bins     = 3564;
  int                lumi_count    = 0;

  // results of the checks
  int                forwarded     = 0;
  int                lost          = 0;
  int                garbage       = 0;
  bit                garbage_at[int];
  int                events_unsent = 0;
  int                breaks        = 0;
  int                events_whole  = 0;
  int                events_cut    = 0;
  longint            data_bits     = 0;
  longint            record_bits   = 0;

  function new(int chip, int dut_chip, int unsigned seed);
    this.chip     = chip & 15;
    this.dut_chip = dut_chip & 15;
    tx            = new;
    rng           = new(seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Lane word of each crossing
  // ---------------------------------------------------------------------------
  function bit [31:0] word(int n);
    now = n;
    if (!active) return 32'h0;
    if (first_slot.size() == 0) unqualified.push_back(slot);
    if (restart_due) restart();
    if (fill && queue.size() == 0) void'(add_event(make_event(n)));
    first_slot[n] = slot;
    while (tx.stream.size() < 32) next_block();
    return tx.word();
  endfunction

  // first slot sent in crossing n or later
  function longint slot_of(int n);
    for (int c = n; c <= now; c++) if (first_slot.exists(c)) return first_slot[c];
    return slot;
  endfunction

  // The gearbox starts again at bit 31 of this crossing's word with a fresh
  // scrambler, like a lane switched on, and the partly sent block is cut.
  // A restart waits while no block is partly sent, because one at a block
  // boundary keeps the alignment and shows no invalid header.
  function void restart();
    if (tx.stream.size() == 0) return;
    if (sent.size() > 0 && sent[$].slot == slot - 1) begin
      sent[$].forwardable = 1'b0;
      sent[$].kind        = {sent[$].kind, " cut"};
    end
    tx          = new;
    restart_due = 1'b0;
    unqualified.push_back(slot - 1);
  endfunction

  // A run of run_left slots is sent without idle blocks, and nothing but idle
  // blocks after it until run_left is set again. With idle_every the lane
  // leaves that share of slots idle.
  function void next_block();
    lroc_nbr_block b;
    if (run_left == 0 || (idle_every > 0 && slot % idle_every == idle_every - 1)) begin
      tx.send_idle();
      slot++;
      return;
    end
    if (service_on && since_service >= 7) begin
      b             = lumi_block();
      since_service = 0;
    end else begin
      since_service++;
      if (queue.size() > 0 && queue[0].not_before <= now && queue[0].not_before_slot <= slot)
        b = queue.pop_front();
      else if (queue.size() > 0 && queue[0].not_before_slot > slot) b = filler();
      else b = null;
    end
    if (b == null && run_left > 0) b = filler();
    if (b != null && run_left > 0) run_left--;
    if (b == null) begin
      tx.send_idle();
      slot++;
      return;
    end
    b.slot     = slot++;
    b.crossing = now;
    tx.send(b.header, b.payload);
    sent.push_back(b);
    if (b.event_index >= 0) events[b.event_index].blocks.push_back(sent.size() - 1);
    if (b.gap != null) note_fault(b);
  endfunction

  // Invalid headers keep the following 63 blocks from qualifying, and a
  // block dropped by its class ends its gap at the next forwardable block.
  function void note_fault(lroc_nbr_block b);
    lroc_nbr_gap g;
    g = b.gap;
    if (g.first_min < 0) g.first_min = b.slot;
    g.last_fault = b.slot;
    if (g.fault_rule != 0) unqualified.push_back(b.slot);
    case (g.fault_rule)
      FAULT_HDR: begin
        g.resume_min = b.slot + 64;
        g.first_max  = g.resume_min;
      end
      FAULT_LOCK: begin
        g.resume_min = b.slot + 64;
        g.first_max  = g.resume_min;
        g.resume_max = b.slot + 420;
      end
      default: begin
        g.resume_min = b.slot + 1;
        g.first_max  = b.slot;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Events at design occupancy
  // ---------------------------------------------------------------------------
  function int poisson(real mean);
    real limit;
    real product;
    int  count;
    limit   = $exp(-mean);
    product = 1.0;
    count   = -1;
    do begin
      count++;
      product = product * ((real'(rng.next() % 1000000) + 0.5) / 1000000.0);
    end while (product > limit);
    return count;
  endfunction

  // Two-pixel clusters at 1e-4 per pixel and crossing over the full matrix,
  // one crossing, in drain order.
  function lroc_event_rec make_event(int bunch);
    lroc_event_rec ev;
    bit      [3:0] map    [int];
    int            tot    [int];
    int            clusters;
    int            prev_ccol;
    int            prev_rrow;
    ev       = new;
    clusters = poisson(occupancy * 1.0e-4 * real'(PIXELS) / 2.0);
    for (int k = 0; k < clusters; k++) begin
      int col;
      int row;
      col = rng.below(256);
      row = rng.below(192);
      add_pixel(map, tot, col, row);
      if (rng.chance(1, 2) && col + 1 < 256) add_pixel(map, tot, col + 1, row);
      else if (row + 1 < 192) add_pixel(map, tot, col, row + 1);
    end
    ev.evcnt  = evcnt & 16'hFFFF;
    ev.tag    = evcnt % 64;
    ev.bcnt   = mod_pos(bunch, 3564);
    ev.window = 1;
    ev.hflags = 0;
    ev.tree   = 1'b0;
    evcnt++;
    prev_ccol = -1;
    prev_rrow = -100;
    foreach (map[region]) begin
      lroc_hit_rec h;
      int          cc;
      int          rr;
      h         = new;
      cc        = region / (96 * 4);
      rr        = (region / 4) % 96;
      h.ccol    = cc;
      h.rrow    = rr;
      h.rcol    = region % 4;
      h.map     = map[region];
      h.offset  = 0;
      h.abs_form = !(cc == prev_ccol && rr - prev_rrow >= 0 && rr - prev_rrow <= 15);
      h.delta   = rr - prev_rrow;
      for (int b = 0; b < 4; b++) h.tot[b] = h.map[b] ? tot[4*region+b] : 0;
      ev.hits.push_back(h);
      prev_ccol = cc;
      prev_rrow = rr;
    end
    ev.has_trailer = 1'b1;
    ev.t_tag       = ev.tag;
    ev.t_bcnt      = ev.bcnt;
    ev.hit_count   = ev.hits.size();
    ev.tflags      = 0;
    return ev;
  endfunction

  function void add_pixel(ref bit [3:0] map[int], ref int tot[int], input int col,
                          input int row);
    int pixel;
    int region;
    int b;
    pixel              = lroc_geom::pixel(col, row);
    region             = lroc_geom::region(pixel);
    b                  = lroc_geom::pix_in_region(pixel);
    map[region][b]     = 1'b1;
    tot[4*region+b]    = rng.range(1, 8);
  endfunction

  // Packs an event into tagged data blocks and queues them. Returns its index.
  function int add_event(lroc_event_rec ev, int not_before = 0, int trigger = -1);
    lroc_record_packer packer;
    lroc_nbr_event     e;
    bit                q[$];
    int                bits;
    int                window;
    window = 1;
    packer = new;
    packer.set_tagged(chip);
    packer.begin_event();
    lroc_record_codec::header(q, ev);
    packer.add(q);
    bits = q.size();
    foreach (ev.hits[k]) begin
      q.delete();
      lroc_record_codec::hit(q, ev.hits[k], window);
      packer.add(q);
      bits += q.size();
    end
    q.delete();
    lroc_record_codec::trailer(q, ev);
    packer.add(q);
    bits += q.size();
    packer.end_event();
    e         = new;
    e.ev      = ev;
    e.trigger = trigger;
    events.push_back(e);
    record_bits += bits;
    data_bits   += 66 * packer.payloads.size();
    foreach (packer.payloads[k]) begin
      lroc_nbr_block b;
      b             = new;
      b.header      = `LROC_SYNC_DATA;
      b.payload     = packer.payloads[k];
      b.kind        = "data";
      b.not_before  = not_before;
      b.event_index = events.size() - 1;
      queue.push_back(b);
    end
    return events.size() - 1;
  endfunction

  function void add_events(int count, int not_before = 0);
    for (int k = 0; k < count; k++) void'(add_event(make_event(not_before + k), not_before));
  endfunction

  // ---------------------------------------------------------------------------
  // Control blocks with this chip's ID
  // ---------------------------------------------------------------------------
  // Luminosity readout of a full orbit, one block whenever the share allows.
  function lroc_nbr_block lumi_block();
    lroc_nbr_block b;
    b         = new;
    b.header  = `LROC_SYNC_CTRL;
    b.payload = 0;
    b.kind    = "service";
    if (lumi_word < 0) begin
      b.payload[63:56]       = `LROC_BT_LUMI_HEADER;
      b.payload[55:40]       = lumi_nibble;
      b.payload[39:20]       = 16;
      b.payload[19:8]        = lumi_bins;
      b.payload[`LROC_LH_ID] = chip;
    end else begin
      b.payload[63:56]       = `LROC_BT_LUMI_DATA;
      b.payload[`LROC_LD_ID] = chip;
      b.payload[50:40]       = lumi_word;
      b.payload[37:19]       = lumi_count;
      b.payload[18:0]        = lumi_count + 1;
      lumi_count += 2;
    end
    lumi_word++;
    if (lumi_word > (lumi_bins - 1) / 2) begin
      lumi_word = -1;
      lumi_nibble++;
    end
    return b;
  endfunction

  // monitoring block with a running count, sent while a fault waits for its slot
  function lroc_nbr_block filler();
    lroc_nbr_block b;
    b                      = new;
    b.header               = `LROC_SYNC_CTRL;
    b.payload              = 0;
    b.payload[63:56]       = `LROC_BT_MONITOR;
    b.payload[39:28]       = filler_count % 3564;
    b.payload[27:20]       = 8'h20;
    b.payload[19:4]        = filler_count;
    b.payload[`LROC_MB_ID] = chip;
    b.kind                 = "filler";
    filler_count++;
    return b;
  endfunction

  function lroc_nbr_block control(bit [7:0] block_type, int id = -1);
    lroc_nbr_block b;
    if (id < 0) id = chip;
    b         = new;
    b.header  = `LROC_SYNC_CTRL;
    b.payload = 0;
    b.kind    = "control";
    b.payload[63:56] = block_type;
    control_count++;
    case (block_type)
      `LROC_BT_REGISTER: begin
        b.payload[55:48]       = 8'h30;
        b.payload[47:32]       = control_count;
        b.payload[`LROC_RB_ID] = id;
      end
      `LROC_BT_MONITOR: begin
        b.payload[55:40]       = 16'h0009;
        b.payload[39:28]       = control_count;
        b.payload[27:20]       = 8'h21;
        b.payload[19:4]        = control_count;
        b.payload[`LROC_MB_ID] = id;
      end
      `LROC_BT_LUMI_HEADER: begin
        b.payload[55:40]       = control_count;
        b.payload[39:20]       = 1;
        b.payload[19:8]        = 2;
        b.payload[`LROC_LH_ID] = id;
      end
      `LROC_BT_LUMI_DATA: begin
        b.payload[`LROC_LD_ID] = id;
        b.payload[37:19]       = control_count;
      end
      `LROC_BT_BREAK: begin
        b.payload[`LROC_BRK_ID]                         = id;
        b.payload[40+`LROC_CAUSE_HEADER]                = 1'b1;
        b.payload[`LROC_BRK_DROPPED]                    = control_count;
      end
      default: begin
        b.payload[55:0] = {rng.next(), rng.next()};
        b.kind          = "unknown type";
        b.forwardable   = 1'b0;
      end
    endcase
    return b;
  endfunction

  function void add_control(bit [7:0] block_type, int not_before = 0);
    lroc_nbr_block b;
    b            = control(block_type);
    b.not_before = not_before;
    queue.push_back(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  function lroc_nbr_gap new_gap(string what, int rule, bit [5:0] causes);
    lroc_nbr_gap g;
    g            = new;
    g.what       = what;
    g.fault_rule = rule;
    g.causes     = causes;
    g.exact      = (rule != FAULT_LOCK);
    gaps.push_back(g);
    return g;
  endfunction

  // Invalid sync headers, one after the other from slot at on. With 16 or
  // more in one window the receiver loses lock.
  function lroc_nbr_gap bad_headers(int count, longint at, bit unlock);
    lroc_nbr_gap g;
    g = new_gap($sformatf("%0d invalid headers", count), unlock ? FAULT_LOCK : FAULT_HDR,
                6'd1 << `LROC_CAUSE_HEADER);
    for (int k = 0; k < count; k++) begin
      lroc_nbr_block b;
      b                 = new;
      b.header          = k[0] ? 2'b11 : 2'b00;
      b.payload         = {rng.next(), rng.next()};
      b.kind            = "bad header";
      b.forwardable     = 1'b0;
      b.not_before_slot = (k == 0) ? at : 0;
      b.gap             = g;
      queue.push_back(b);
    end
    return g;
  endfunction

  // One block that the receiver drops by its class: an unknown control type,
  // or a data or register block carrying the receiving chip's ID.
  function lroc_nbr_gap dropped_block(string kind, longint at);
    lroc_nbr_gap   g;
    lroc_nbr_block b;
    case (kind)
      "unknown type": begin
        g = new_gap(kind, 0, 6'd1 << `LROC_CAUSE_TYPE);
        b = control(BAD_TYPE);
      end
      "own data": begin
        g                  = new_gap(kind, 0, 6'd1 << `LROC_CAUSE_OWN_ID);
        b                  = new;
        b.header           = `LROC_SYNC_DATA;
        b.payload          = {rng.next(), rng.next()};
        b.payload[`LROC_TB_ID]    = dut_chip;
        b.payload[`LROC_TB_START] = 1'b1;
      end
      default: begin
        g = new_gap(kind, 0, 6'd1 << `LROC_CAUSE_OWN_ID);
        b = control(`LROC_BT_REGISTER, dut_chip);
      end
    endcase
    b.kind            = kind;
    b.forwardable     = 1'b0;
    b.not_before_slot = at;
    b.gap             = g;
    queue.push_back(b);
    return g;
  endfunction

  // A new alignment: a gearbox restart of this chip, or a word dropped or
  // repeated by the deserializer. The receiver keeps its old boundary until
  // invalid headers lose its lock, and blocks cut at that boundary whose
  // headers happen to be valid are qualified, so a few blocks that were never
  // sent may be forwarded before the break block, and their classes may add
  // the unknown-type or own-ID cause.
  function lroc_nbr_gap new_alignment(string what, int slip = 0);
    lroc_nbr_gap g;
    g            = new_gap(what, FAULT_LOCK, 0);
    g.may_causes = (6'd1 << `LROC_CAUSE_HEADER) | (6'd1 << `LROC_CAUSE_TYPE) |
        (6'd1 << `LROC_CAUSE_OWN_ID);
    g.first_min  = slot - 4 - 2 * lroc_deser_ctl::delay;
    g.first_max  = slot + 66;
    g.resume_min = slot + 60;
    g.resume_max = slot + 480;
    g.last_fault = slot;
    g.garbage    = 8;
    g.repeats    = 1'b1;
    if (what == "gearbox restart") restart_due = 1'b1;
    else lroc_deser_ctl::slips.push_back(slip);
    return g;
  endfunction

  // FORWARD cleared at effect crossing off and set again at on; on < 0 is
  // the first enable. The slots are taken when the stream is checked.
  function lroc_nbr_gap forward_gap(int off, int on);
    lroc_nbr_gap g;
    g             = new_gap(on < 0 ? "forwarding enabled" : "forwarding off and on", 0,
                            6'd1 << `LROC_CAUSE_ENABLE);
    g.may_causes  = 6'd1 << `LROC_CAUSE_HEADER;
    g.dropped_min = 0;
    g.exact       = 1'b0;
    g.first_min   = 0;
    g.resume_min  = 0;
    g.first_max   = LROC_NBR_FAR;
    g.resume_at   = on;
    g.last_fault  = off;
    return g;
  endfunction

  // Queue-full losses from a run of slots: exactly lost forwardable blocks, or
  // with lost < 0 any number in gaps of their own, each with a break block.
  function lroc_nbr_gap full_gap(longint first, longint last, int lost);
    lroc_nbr_gap g;
    g            = new_gap("queue full", 0, 6'd1 << `LROC_CAUSE_FULL);
    g.exact      = 1'b0;
    g.first_min  = first;
    g.first_max  = last;
    g.resume_min = first;
    g.lost       = lost;
    g.dropped_min = (lost < 0) ? 1 : lost;
    g.dropped_max = (lost < 0) ? 16'hFFFF : lost;
    g.repeats     = (lost < 0);
    return g;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Outside a gap a forwarded block is matched to the first sent block of
  // equal content from the cursor on that was sent before it. Within a gap
  // several sent blocks can have its content, for example data blocks that
  // hold only the zero end of a trailer, so the first one that the next
  // forwarded blocks up to a break block continue is taken, and of those
  // preferably one that can be qualified.
  function int find_sent(lroc_block foreign[$], int at, int fw[$], int from, bit in_gap);
    int best;
    int best_rank;
    best      = -1;
    best_rank = -1;
    for (int k = from; k < fw.size() && k < from + 6000; k++) begin
      int rank;
      if (sent[fw[k]].crossing >= foreign[at].crossing) break;
      if (!same_block(foreign[at], sent[fw[k]])) continue;
      if (!in_gap) return k;
      rank = 2 * continued(foreign, at, fw, k) + qualifiable(sent[fw[k]]);
      if (rank > best_rank) begin
        best      = k;
        best_rank = rank;
      end
      if (rank == 3) break;
    end
    return best;
  endfunction

  function bit same_block(lroc_block b, lroc_nbr_block s);
    return s.header == b.header && s.payload == b.payload;
  endfunction

  // whether the forwarded blocks after foreign[at] follow sent block fw[k]
  function bit continued(lroc_block foreign[$], int at, int fw[$], int k);
    for (int d = 1; d <= 4 && at + d < foreign.size(); d++) begin
      lroc_block b;
      b = foreign[at+d];
      if (!b.is_data() && b.block_type() == `LROC_BT_BREAK && b.payload[`LROC_BRK_ID] == dut_chip)
        break;
      if (k + d >= fw.size() || !same_block(b, sent[fw[k+d]])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The forwarded stream of this chip (foreign blocks of lane 0 other than
  // the receiving chip's break blocks) must be the forwardable blocks sent,
  // in order, with gaps only where the gap list expects them, each marked by
  // exactly one break block of the receiving chip.
  function void check_forwarded(lroc_block foreign[$]);
    int          fw[$];
    int          p;
    int          g;
    int          pending_garbage;
    bit          in_gap;
    lroc_nbr_gap cur;
    longint      last_slot;
    foreach (sent[k]) if (sent[k].forwardable) fw.push_back(k);
    foreach (gaps[k]) begin
      if (gaps[k].what == "forwarding off and on") begin
        gaps[k].first_min  = slot_of(gaps[k].last_fault - 16);
        gaps[k].first_max  = slot_of(gaps[k].last_fault + 12);
        gaps[k].resume_min = slot_of(gaps[k].resume_at - 16);
        gaps[k].resume_max = slot_of(gaps[k].resume_at + 16);
      end
    end
    p               = 0;
    g               = 0;
    in_gap          = 1'b0;
    pending_garbage = 0;
    last_slot       = -1;
    foreach (foreign[i]) begin
      lroc_block b;
      int        j;
      int        skipped;
      b = foreign[i];
      if (!b.is_data() && b.block_type() == `LROC_BT_BREAK && b.payload[`LROC_BRK_ID] == dut_chip)
          begin
        bit [5:0] causes;
        int       dropped;
        causes  = b.payload[`LROC_BRK_CAUSE];
        dropped = b.payload[`LROC_BRK_DROPPED];
        breaks++;
        // Blocks forwarded at a stale boundary end a gap, so the next invalid
        // header there begins another one with a break block of its own.
        if (in_gap && cur.repeats) begin
          cur.breaks++;
          continue;
        end
        if (in_gap) begin
          lroc_report::error($sformatf("second break block (causes %b) in the gap of %s",
                                       causes, cur.what));
          continue;
        end
        // A repeating gap takes every break block of its slots.
        if (cur != null && cur.repeats && (causes & ~(cur.causes | cur.may_causes)) == 0 &&
            last_slot <= cur.first_max) begin
          cur.breaks++;
          if (dropped < cur.dropped_min || dropped > cur.dropped_max)
            lroc_report::error($sformatf("break block for %s with %0d dropped, expected %0d..%0d",
                                         cur.what, dropped, cur.dropped_min, cur.dropped_max));
          in_gap = 1'b1;
          continue;
        end
        while (g < gaps.size() && gaps[g].optional && last_slot > gaps[g].first_max) g++;
        if (g >= gaps.size()) begin
          lroc_report::error($sformatf("break block at crossing %0d (causes %b, %0d dropped) where no gap was expected",
                                       b.crossing, causes, dropped));
          continue;
        end
        cur = gaps[g++];
        cur.breaks++;
        lroc_report::info($sformatf("break block at crossing %0d for %s: causes %b, %0d dropped",
                                    b.crossing, cur.show(), causes, dropped));
        if ((causes & cur.causes) != cur.causes || (causes & ~(cur.causes | cur.may_causes)) != 0 ||
            causes == 0)
          lroc_report::error($sformatf("break block for %s with causes %b, expected %b (and maybe %b)",
                                       cur.what, causes, cur.causes, cur.may_causes));
        if (dropped < cur.dropped_min || dropped > cur.dropped_max)
          lroc_report::error($sformatf("break block for %s with %0d dropped, expected %0d..%0d",
                                       cur.what, dropped, cur.dropped_min, cur.dropped_max));
        if (cur.exact ? last_slot >= cur.first_min :
                        !cur.repeats && last_slot >= cur.resume_min && cur.resume_min > 0)
          lroc_report::error($sformatf("break block for %s after block of slot %0d", cur.what,
                                       last_slot));
        in_gap          = 1'b1;
        pending_garbage = 0;
        continue;
      end

      j = find_sent(foreign, i, fw, p, in_gap);
      if (j < 0) begin
        if (!in_gap && g < gaps.size() && pending_garbage < gaps[g].garbage) begin
          pending_garbage++;
          garbage++;
          garbage_at[b.crossing] = 1'b1;
          lroc_report::info($sformatf("block %b %h forwarded at crossing %0d before the break of %s was never sent",
                                      b.header, b.payload, b.crossing, gaps[g].what));
          continue;
        end
        if (in_gap && cur.garbage > cur.garbage_seen) begin
          cur.garbage_seen++;
          garbage++;
          garbage_at[b.crossing] = 1'b1;
          lroc_report::info($sformatf("block %b %h forwarded at crossing %0d in the gap of %s was never sent",
                                      b.header, b.payload, b.crossing, cur.what));
          continue;
        end
        lroc_report::error($sformatf("forwarded block %b %h at crossing %0d was not sent next (next sent slot %0d)",
                                     b.header, b.payload, b.crossing,
                                     (p < fw.size()) ? sent[fw[p]].slot : -1));
        continue;
      end
      lroc_report::debug($sformatf("neighbor slot %0d (%s %h, sent in crossing %0d) forwarded at crossing %0d",
                                   sent[fw[j]].slot, sent[fw[j]].kind, sent[fw[j]].payload,
                                   sent[fw[j]].crossing, b.crossing));
      check_qualified(sent[fw[j]], b.crossing);
      if (pending_garbage > 0)
        lroc_report::error($sformatf("%0d unsent blocks forwarded without a break block after them",
                                     pending_garbage));
      pending_garbage = 0;
      skipped         = j - p;
      if (!in_gap && skipped > 0) begin
        lroc_report::error($sformatf("%0d blocks of chip %0d lost without a break block, slots %0d..%0d",
                                     skipped, chip, sent[fw[p]].slot, sent[fw[j-1]].slot));
      end else if (in_gap) begin
        longint resume;
        resume = sent[fw[j]].slot;
        cur.resume_slot = resume;
        if (skipped > 0 && (sent[fw[p]].slot < cur.first_min || sent[fw[p]].slot > cur.first_max))
          lroc_report::error($sformatf("%s: blocks of slots %0d..%0d lost, the first expected within %0d..%0d",
                                       cur.what, sent[fw[p]].slot, sent[fw[j-1]].slot,
                                       cur.first_min, cur.first_max));
        if (resume < cur.resume_min)
          lroc_report::error($sformatf("%s: forwarding resumed at slot %0d, before slot %0d",
                                       cur.what, resume, cur.resume_min));
        if (cur.exact) begin
          int k;
          k = p;
          while (k < fw.size() && sent[fw[k]].slot < cur.resume_min) k++;
          if (k != j)
            lroc_report::error($sformatf("%s: forwarding resumed at slot %0d, expected slot %0d",
                                         cur.what, resume, (k < fw.size()) ? sent[fw[k]].slot : -1));
        end else if (resume > cur.resume_max) begin
          lroc_report::error($sformatf("%s: forwarding resumed at slot %0d, after slot %0d",
                                       cur.what, resume, cur.resume_max));
        end
        cur.lost_seen += skipped;
        if (cur.lost >= 0 && skipped != cur.lost)
          lroc_report::error($sformatf("%s: %0d blocks lost, expected %0d", cur.what, skipped,
                                       cur.lost));
      end
      lost += skipped;
      in_gap = 1'b0;
      sent[fw[j]].forwarded     = 1'b1;
      sent[fw[j]].breaks_before = breaks;
      last_slot                 = sent[fw[j]].slot;
      forwarded++;
      p = j + 1;
    end
    while (g < gaps.size() && gaps[g].optional) g++;
    if (g < gaps.size())
      lroc_report::error($sformatf("%0d expected gaps without a break block, the first %s",
                                   gaps.size() - g, gaps[g].show()));
    if (p < fw.size())
      lroc_report::error($sformatf("%0d blocks of chip %0d from slot %0d never forwarded",
                                   fw.size() - p, chip, sent[fw[p]].slot));
  endfunction

  // A block is qualified only when it and the 63 blocks before it had valid
  // headers, so none of the 63 slots before it may hold an invalid header, the
  // start of the stream or a block cut by a gearbox restart.
  function bit qualifiable(lroc_nbr_block b);
    foreach (unqualified[k]) if (unqualified[k] <= b.slot && b.slot - unqualified[k] < 64) return 1'b0;
    return 1'b1;
  endfunction

  function void check_qualified(lroc_nbr_block b, int crossing);
    foreach (unqualified[k]) begin
      if (unqualified[k] <= b.slot && b.slot - unqualified[k] < 64)
        lroc_report::error($sformatf("%s block of slot %0d (sent in crossing %0d) forwarded at crossing %0d, %0d slots after the unqualifying slot %0d",
                                     b.kind, b.slot, b.crossing, crossing, b.slot - unqualified[k],
                                     unqualified[k]));
    end
  endfunction

  // Every event whose blocks were all forwarded with no break block between
  // them is decoded whole and in order, and no other event is. An event
  // completed by a block that was never sent, forwarded before the break
  // block of a slip, is left out, because a receiver cannot tell it from a
  // whole one (section 12.5).
  function void check_events(lroc_tagged_rx rx);
    lroc_event_rec got[$];
    int            next;
    if (rx.events.exists(chip)) begin
      foreach (rx.events[chip][k]) begin
        lroc_event_rec ev;
        ev = rx.events[chip][k];
        if (garbage_at.exists(ev.trailer_crossing)) begin
          events_unsent++;
          lroc_report::info($sformatf("event %s of chip %0d completed by a block never sent at crossing %0d",
                                      ev.show_header(), chip, ev.trailer_crossing));
        end else begin
          got.push_back(ev);
        end
      end
    end
    next = 0;
    foreach (events[e]) begin
      bit whole;
      whole = events[e].blocks.size() > 0;
      foreach (events[e].blocks[k]) begin
        lroc_nbr_block b;
        b = sent[events[e].blocks[k]];
        if (!b.forwarded || b.breaks_before != sent[events[e].blocks[0]].breaks_before)
          whole = 1'b0;
      end
      if (!whole) begin
        events_cut++;
        continue;
      end
      events_whole++;
      if (next >= got.size()) begin
        lroc_report::error($sformatf("event %0d of chip %0d (%s) forwarded whole but not decoded",
                                     e, chip, events[e].ev.show_header()));
        continue;
      end
      compare_event(events[e].ev, got[next++]);
    end
    if (next < got.size())
      lroc_report::error($sformatf("%0d events of chip %0d decoded beyond those forwarded whole",
                                   got.size() - next, chip));
  endfunction

  function void compare_event(lroc_event_rec want, lroc_event_rec got);
    string what;
    what = "";
    if (got.evcnt != want.evcnt || got.bcnt != want.bcnt || got.tag != want.tag ||
        got.window != want.window || got.hflags != want.hflags || got.tree != want.tree)
      what = $sformatf("header %s, sent %s", got.show_header(), want.show_header());
    else if (!got.has_trailer || got.t_tag != want.t_tag || got.t_bcnt != want.t_bcnt ||
             got.hit_count != want.hit_count || got.tflags != want.tflags)
      what = $sformatf("trailer %s, sent %s", got.show_trailer(), want.show_trailer());
    else if (got.hits.size() != want.hits.size())
      what = $sformatf("%0d hits, sent %0d", got.hits.size(), want.hits.size());
    else
      foreach (want.hits[k]) begin
        lroc_hit_rec a;
        lroc_hit_rec b;
        a = want.hits[k];
        b = got.hits[k];
        if (a.abs_form != b.abs_form || a.ccol != b.ccol || a.rrow != b.rrow ||
            a.rcol != b.rcol || a.map != b.map || a.offset != b.offset)
          what = $sformatf("hit %0d %s, sent %s", k, b.show(), a.show());
        for (int p = 0; p < 4; p++)
          if (a.map[p] && a.tot[p] != b.tot[p])
            what = $sformatf("hit %0d %s, sent %s", k, b.show(), a.show());
        if (what != "") break;
      end
    if (what != "")
      lroc_report::error($sformatf("forwarded event %0d of chip %0d: %s", want.evcnt, chip, what));
  endfunction

  function void report(string name);
    $display("FIGURE neighbor test=%s chip=%0d sent_blocks=%0d forwarded=%0d lost=%0d unsent_forwarded=%0d breaks=%0d events=%0d whole=%0d cut=%0d completed_unsent=%0d",
             name, chip, sent.size(), forwarded, lost, garbage, breaks, events.size(),
             events_whole, events_cut, events_unsent);
  endfunction
endclass
