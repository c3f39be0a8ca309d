// =============================================================================
// lroc_tb_selftest.svh : testbench pieces checked against each other
// =============================================================================

class lroc_test_selftest extends lroc_test;
  lroc_rng rng;

  function new();
    super.new("selftest");
    no_dut = 1'b1;
    budget = 10;
    rng    = new(7);
  endfunction

  virtual function void build();
    frame_vectors();
    for (int offset = 0; offset < 16; offset++) controller_against_monitor(offset);
    scrambler_vectors();
    gearbox_round_trip(0);
    gearbox_round_trip(13);
    records_round_trip();
    tagged_round_trip();
    tagged_corrupted(1'b1, 1'b0);
    tagged_corrupted(1'b0, 1'b0);
    tagged_corrupted(1'b1, 1'b1);
    tree_vectors();
    tree_round_trip();
    tree_checks();
    sensor_pileup();
    model_loss();
  endfunction

  function void expect_eq(string what, longint got, longint exp);
    if (got != exp) lroc_report::error($sformatf("selftest %s: %0h, expected %0h", what, got, exp));
  endfunction

  // ---------------------------------------------------------------------------
  // Frames against hand-computed values
  // ---------------------------------------------------------------------------
  function void frame_vectors();
    expect_eq("sync frame", lroc_frame::make(4'hF, 10'h1A6), 16'hF69A);
    expect_eq("trigger 1000 tag 5", lroc_frame::trigger(4'b1000, 5), 16'h1817);
    expect_eq("trigger 1111 tag 63", lroc_frame::trigger(4'b1111, 63), 16'h1FFD);
    expect_eq("read request tag 17", lroc_frame::make(4'h2, 10'd17), 16'h2045);
    expect_eq("read request chip 5 tag 17", lroc_frame::addressed(4'h2, 5, 17), 16'h2545);
    expect_eq("register write chip 9", lroc_frame::addressed(4'h6, 9), 16'h6903);
    expect_eq("data 0x90 index 1", lroc_frame::data(8'h90, 1), 16'hA906);
    expect_eq("address 0x37 index 2", lroc_frame::data(8'h37, 2), 16'hA37B);
    expect_eq("bcr", lroc_frame::make(4'h4, 0), 16'h4001);
    expect_eq("sync parity", lroc_frame::parity_ok(16'hF69A), 1);
    expect_eq("bad parity", lroc_frame::parity_ok(16'hF69B), 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Controller encoding against the frame monitor, at one bit offset
  // ---------------------------------------------------------------------------
  function void controller_against_monitor(int offset);
    lroc_controller    ctrl;
    lroc_frame_monitor monitor;
    lroc_sent_frame    sent[$];
    lroc_sent_frame    expected[$];
    int                ready;
    ctrl            = new;
    monitor         = new;
    ctrl.bit_offset = offset;
    ready           = ctrl.slot_first(ctrl.first_slot_from(0) + 4);
    void'(ctrl.trigger(ready + 1));
    void'(ctrl.trigger(ready + 3));
    void'(ctrl.reg_write(8'h05, 16'h0123, ready));
    void'(ctrl.reg_read(8'h31, ready));
    void'(ctrl.command(`LROC_CODE_BCR, 0, ready));
    void'(ctrl.trigger_frame(4'b1111, ready + 20));
    void'(ctrl.read_request(9, ready + 20, 5));
    for (int n = 0; n < ready + 80; n++) begin
      bit [3:0] bits;
      bits = ctrl.emit(n, sent);
      monitor.push(n, bits);
    end
    // an access is decoded at its last data frame
    foreach (sent[k])
      if (sent[k].plan.write_part < 0 && sent[k].plan.read_part < 0 ||
          sent[k].plan.write_part == 3 || sent[k].plan.read_part == 1)
        expected.push_back(sent[k]);
    expect_eq($sformatf("offset %0d frames decoded", offset), monitor.events.size(),
              expected.size());
    expect_eq($sformatf("offset %0d frames sent", offset), expected.size(), 6);
    foreach (monitor.events[k]) begin
      if (k >= expected.size()) break;
      expect_eq($sformatf("offset %0d frame %0d first crossing", offset, k), monitor.events[k].first,
                expected[k].first);
      if (monitor.events[k].kind == "write_done") begin
        expect_eq("write address", monitor.events[k].address, 8'h05);
        expect_eq("write data", monitor.events[k].data, 16'h0123);
        expect_eq("write chip ID", monitor.events[k].chip, expected[k].plan.chip);
      end else if (monitor.events[k].kind == "reg_read") begin
        expect_eq("read address", monitor.events[k].address, 8'h31);
        expect_eq("read chip ID", monitor.events[k].chip, expected[k].plan.chip);
      end else begin
        expect_eq($sformatf("offset %0d frame %0d", offset, k), monitor.events[k].frame,
                  expected[k].frame);
      end
    end
    expect_eq("monitor dropped frames", monitor.dropped, 0);
    expect_eq("controller tag", ctrl.tag, 6);
    expect_eq("frame last crossing", ctrl.slot_last(0), (offset + 15) / 4);
  endfunction

  // ---------------------------------------------------------------------------
  // Scrambler against hand-computed blocks, and descrambler round trip
  // ---------------------------------------------------------------------------
  function void scrambler_vectors();
    lroc_scrambler tx;
    lroc_scrambler rx;
    tx = new;
    rx = new;
    expect_eq("scrambled idle", tx.scramble({8'h1E, 56'd0}), 64'h1E00_0000_01C3_FFC7);
    expect_eq("scrambled data", tx.scramble(64'h0123_4567_89AB_CDEF), 64'h8120_C298_7656_7D8A);
    void'(rx.descramble(64'h1E00_0000_01C3_FFC7));
    expect_eq("descrambled", rx.descramble(64'h8120_C298_7656_7D8A), 64'h0123_4567_89AB_CDEF);
    tx = new;
    rx = new;
    for (int k = 0; k < 200; k++) begin
      bit [63:0] data;
      data = {rng.next(), rng.next()};
      expect_eq("scrambler round trip", rx.descramble(tx.scramble(data)), data);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gearbox round trip with zero words before the first block
  // ---------------------------------------------------------------------------
  function void gearbox_round_trip(int zeros);
    lroc_lane_tx tx;
    lroc_lane_rx rx;
    bit [ 1:0]   headers[$];
    bit [63:0]   payloads[$];
    int          got;
    tx = new;
    rx = new(0);
    for (int k = 0; k < 300; k++) begin
      bit [63:0] payload;
      bit [ 1:0] header;
      if (k % 3 == 0) begin
        header  = `LROC_SYNC_CTRL;
        payload = {`LROC_BT_IDLE, 56'd0};
      end else begin
        header  = `LROC_SYNC_DATA;
        payload = {rng.next(), rng.next()};
      end
      tx.send(header, payload);
      headers.push_back(header);
      payloads.push_back(payload);
    end
    for (int n = 0; n < zeros; n++) rx.push_word(n, 0);
    got = 0;
    for (int n = zeros; n < zeros + 590; n++) begin
      rx.push_word(n, tx.word());
      while (rx.out.size() > 0) begin
        lroc_block block;
        block = rx.out.pop_front();
        expect_eq("gearbox header", block.header, headers[got]);
        expect_eq("gearbox payload", block.payload, payloads[got]);
        expect_eq("gearbox block crossing", block.crossing, zeros + (66 * got) / 32);
        got++;
      end
    end
    expect_eq("gearbox blocks", got, 590 * 32 / 66);
  endfunction

  // ---------------------------------------------------------------------------
  // Packer and codec against the parser
  // ---------------------------------------------------------------------------
  function void records_round_trip();
    lroc_record_packer packer;
    lroc_record_parser parser;
    lroc_event_rec     sent[$];
    bit                q[$];
    lroc_event_rec     ev;
    packer = new;
    parser = new;

    // hand-computed header
    ev        = new;
    ev.evcnt  = 16'h1234;
    ev.bcnt   = 12'hABC;
    ev.tag    = 6'h2A;
    ev.window = 2;
    ev.hflags = 6'b100001;
    lroc_record_codec::header(q, ev);
    begin
      bit [63:0] v;
      v = 0;
      foreach (q[k]) v = {v[62:0], q[k]};
      expect_eq("header bits", v, 64'h1891_A55E_54C2);
      expect_eq("header length", q.size(), LROC_HEADER_LEN);
    end

    for (int e = 0; e < 60; e++) begin
      ev = random_event(e);
      sent.push_back(ev);
      q.delete();
      lroc_record_codec::header(q, ev);
      packer.add(q);
      foreach (ev.hits[k]) begin
        q.delete();
        lroc_record_codec::hit(q, ev.hits[k], ev.window);
        packer.add(q);
      end
      q.delete();
      lroc_record_codec::trailer(q, ev);
      packer.add(q);
      if (e % 5 == 4) packer.pad();
    end
    packer.pad();
    foreach (packer.payloads[k]) begin
      lroc_block block;
      block          = new;
      block.header   = `LROC_SYNC_DATA;
      block.payload  = packer.payloads[k];
      block.crossing = k;
      parser.take(block);
    end
    expect_eq("records: events", parser.events.size(), sent.size());
    foreach (parser.events[e]) begin
      lroc_event_rec got;
      if (e >= sent.size()) break;
      got = parser.events[e];
      ev  = sent[e];
      expect_eq("records: event count", got.evcnt, ev.evcnt);
      expect_eq("records: bunch", got.bcnt, ev.bcnt);
      expect_eq("records: tag", got.tag, ev.tag);
      expect_eq("records: window", got.window, ev.window);
      expect_eq("records: flags", got.hflags, ev.hflags);
      expect_eq("records: hits", got.hits.size(), ev.hits.size());
      foreach (got.hits[k]) begin
        if (k >= ev.hits.size()) break;
        expect_eq("records: form", got.hits[k].abs_form, ev.hits[k].abs_form);
        expect_eq("records: ccol", got.hits[k].ccol, ev.hits[k].ccol);
        expect_eq("records: rrow", got.hits[k].rrow, ev.hits[k].rrow);
        expect_eq("records: rcol", got.hits[k].rcol, ev.hits[k].rcol);
        expect_eq("records: map", got.hits[k].map, ev.hits[k].map);
        if (ev.window > 1) expect_eq("records: offset", got.hits[k].offset, ev.hits[k].offset);
        for (int b = 0; b < 4; b++) expect_eq("records: tot", got.hits[k].tot[b], ev.hits[k].tot[b]);
      end
      expect_eq("records: trailer tag", got.t_tag, ev.t_tag);
      expect_eq("records: trailer bunch", got.t_bcnt, ev.t_bcnt);
      expect_eq("records: hit count", got.hit_count, ev.hit_count);
      expect_eq("records: trailer flags", got.tflags, ev.tflags);
      expect_eq("records: truncated", got.trunc_count, ev.trunc_count);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tree records against hand-computed values
  // ---------------------------------------------------------------------------
  function lroc_event_rec random_event(int e);
    lroc_event_rec ev;
    int            nhits;
    ev          = new;
    ev.evcnt    = rng.below(65536);
    ev.bcnt     = rng.below(4096);
    ev.tag      = rng.below(64);
    ev.window   = rng.range(1, 4);
    ev.hflags   = rng.below(64);
    nhits       = (e % 7 == 0) ? 0 : rng.range(1, 12);
    for (int k = 0; k < nhits; k++) begin
      lroc_hit_rec h;
      h      = new;
      h.ccol = rng.below(32);
      h.rrow = rng.below(96);
      if (k > 0 && rng.chance(1, 2)) begin
        h.ccol = ev.hits[k-1].ccol;
        h.rrow = ev.hits[k-1].rrow + rng.below(16);
        if (h.rrow > 95) h.rrow = 95;
      end
      h.abs_form = !(k > 0 && h.ccol == ev.hits[k-1].ccol && h.rrow >= ev.hits[k-1].rrow &&
                     h.rrow - ev.hits[k-1].rrow <= 15);
      h.delta    = h.abs_form ? 0 : h.rrow - ev.hits[k-1].rrow;
      h.rcol     = rng.below(4);
      h.map      = rng.range(1, 15);
      h.offset   = (ev.window > 1) ? rng.below(ev.window) : 0;
      for (int b = 0; b < 4; b++) h.tot[b] = h.map[b] ? rng.range(1, 15) : 0;
      ev.hits.push_back(h);
    end
    ev.has_trailer = 1'b1;
    ev.t_tag       = ev.tag;
    ev.t_bcnt      = ev.bcnt;
    ev.hit_count   = nhits;
    ev.tflags      = rng.below(8);
    ev.trunc_count = ev.tflags[2] ? rng.below(65536) : 0;
    return ev;
  endfunction

  function void pack_event(lroc_record_packer packer, lroc_event_rec ev);
    bit q[$];
    packer.begin_event();
    lroc_record_codec::header(q, ev);
    packer.add(q);
    foreach (ev.hits[k]) begin
      q.delete();
      lroc_record_codec::hit(q, ev.hits[k], ev.window);
      packer.add(q);
    end
    q.delete();
    lroc_record_codec::trailer(q, ev);
    packer.add(q);
    packer.end_event();
  endfunction

  function void compare_events(string what, lroc_event_rec got, lroc_event_rec ev);
    expect_eq({what, ": event count"}, got.evcnt, ev.evcnt);
    expect_eq({what, ": bunch"}, got.bcnt, ev.bcnt);
    expect_eq({what, ": tag"}, got.tag, ev.tag);
    expect_eq({what, ": hits"}, got.hits.size(), ev.hits.size());
    foreach (got.hits[k]) begin
      if (k >= ev.hits.size()) break;
      expect_eq({what, ": rrow"}, got.hits[k].rrow, ev.hits[k].rrow);
      expect_eq({what, ": map"}, got.hits[k].map, ev.hits[k].map);
      for (int b = 0; b < 4; b++) expect_eq({what, ": tot"}, got.hits[k].tot[b], ev.hits[k].tot[b]);
    end
    expect_eq({what, ": trailer flags"}, got.tflags, ev.tflags);
    expect_eq({what, ": truncated"}, got.trunc_count, ev.trunc_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Tagged blocks: own stream, and a forwarded stream with a break
  // ---------------------------------------------------------------------------
  // Forwarded stream of chip 5: a break block of chip 3 inside event 10, the
  // rest of event 10 and the first block of event 11 lost. Event 10 is
  // discarded, event 11 is skipped up to the next START, and event 12 on are
  // whole.
  function void tagged_round_trip();
    lroc_record_packer packer;
    lroc_record_parser own;
    lroc_tagged_rx     rx;
    lroc_event_rec     sent[$];
    lroc_event_rec     decoded[$];
    int                first[$];
    int                skip_from;
    int                skip_to;
    packer = new;
    own    = new;
    rx     = new;
    packer.set_tagged(5);
    own.set_tagged(1'b1, 5);
    for (int e = 0; e < 30; e++) begin
      sent.push_back(random_event(e));
      first.push_back(packer.payloads.size());
      pack_event(packer, sent[e]);
    end
    skip_from = first[10] + 1;
    skip_to   = first[11];
    foreach (packer.payloads[k]) begin
      lroc_block block;
      block          = new;
      block.header   = `LROC_SYNC_DATA;
      block.payload  = packer.payloads[k];
      block.crossing = k;
      own.take(block);
      if (k == skip_from) begin
        lroc_block break_block;
        break_block         = new;
        break_block.header  = `LROC_SYNC_CTRL;
        break_block.payload = {`LROC_BT_BREAK, 4'd3, 6'd0, 6'b100010, 24'd0, 16'd7};
        rx.take(break_block);
      end
      if (k < skip_from || k > skip_to) rx.take(block);
    end
    expect_eq("tagged own: events", own.events.size(), sent.size());
    expect_eq("tagged own: START errors", own.start_errors, 0);
    foreach (own.events[e]) if (e < sent.size()) compare_events("tagged own", own.events[e], sent[e]);
    expect_eq("tagged forwarded: events", rx.events[5].size(), sent.size() - 2);
    expect_eq("tagged forwarded: discarded", rx.events_discarded, 1);
    expect_eq("tagged forwarded: breaks", rx.breaks_seen, 1);
    expect_eq("tagged forwarded: break causes", rx.breaks[0].causes, 6'b100010);
    expect_eq("tagged forwarded: break dropped", rx.breaks[0].dropped, 7);
    expect_eq("tagged forwarded: skipped", rx.blocks_skipped, first[12] - first[11] - 1);
    decoded = rx.events[5];
    foreach (decoded[e]) begin
      int k;
      k = (e < 10) ? e : e + 2;
      if (k < sent.size()) compare_events("tagged forwarded", decoded[e], sent[k]);
      expect_eq("tagged forwarded: chip", decoded[e].chip, 5);
    end
  endfunction

  // Forwarded stream of chip 5 with a block cut at a stale alignment after
  // event 3, whose record area begins with an unknown record type. With a
  // break block after it, the fault is excused and every event is decoded.
  // Without one, the fault is reported once, when event 4 is emitted. As the
  // receiver's own stream, the fault is reported at once.
  function void tagged_corrupted(bit with_break, bit own);
    lroc_record_packer packer;
    lroc_tagged_rx     rx;
    lroc_event_rec     sent[$];
    int                first[$];
    int                errors_before;
    int                print;
    int                found;
    string             what;
    what        = $sformatf("corrupted block, break %0d, own %0d", with_break, own);
    packer      = new;
    rx          = new;
    rx.own_chip = own ? 5 : 3;
    packer.set_tagged(5);
    for (int e = 0; e < 8; e++) begin
      sent.push_back(random_event(e));
      first.push_back(packer.payloads.size());
      pack_event(packer, sent[e]);
    end
    errors_before = lroc_report::errors;
    print         = lroc_report::max_print;
    lroc_report::max_print = -2;
    foreach (packer.payloads[k]) begin
      lroc_block block;
      if (k == first[4]) begin
        block          = new;
        block.header   = `LROC_SYNC_DATA;
        block.payload  = {4'd5, 1'b0, 4'b0010, 55'h12_3456_789A_BCDE};
        block.crossing = k;
        rx.take(block);
        if (with_break) begin
          block         = new;
          block.header  = `LROC_SYNC_CTRL;
          block.payload = {`LROC_BT_BREAK, 4'd3, 6'd0, 6'b000010, 24'd0, 16'd1};
          rx.take(block);
        end
      end
      block          = new;
      block.header   = `LROC_SYNC_DATA;
      block.payload  = packer.payloads[k];
      block.crossing = k;
      rx.take(block);
    end
    rx.final_check();
    found                  = lroc_report::errors - errors_before;
    lroc_report::errors    = errors_before;
    lroc_report::max_print = print;
    expect_eq({what, ": errors"}, found, (with_break && !own) ? 0 : 1);
    expect_eq({what, ": excused"}, rx.faults_excused, (with_break && !own) ? 1 : 0);
    expect_eq({what, ": reported"}, rx.faults_reported, (with_break || own) ? 0 : 1);
    expect_eq({what, ": events"}, rx.events[5].size(), sent.size());
    foreach (rx.events[5][e])
      if (e < sent.size()) compare_events(what, rx.events[5][e], sent[e]);
  endfunction

  static function longint bits_value(bit q[$]);
    longint v;
    v = 0;
    foreach (q[k]) v = (v << 1) | q[k];
    return v;
  endfunction

  static function lroc_hit_rec region_hit(int ccol, int rrow, int rcol, bit [3:0] map, int offset,
                                          int tot_base);
    lroc_hit_rec h;
    h        = new;
    h.ccol   = ccol;
    h.rrow   = rrow;
    h.rcol   = rcol;
    h.map    = map;
    h.offset = offset;
    for (int b = 0; b < 4; b++) h.tot[b] = map[b] ? 1 + (tot_base + b) % 15 : 0;
    return h;
  endfunction

  function void tree_vectors();
    lroc_tree_encoder encoder;
    lroc_tree_rec     r;
    lroc_hit_rec      hits[$];
    bit               q[$];
    encoder = new;

    // worked example: leaves 0 (ToT 5) and 5 (ToT 7) in core column 3, row 10
    hits.push_back(region_hit(3, 10, 0, 4'b0001, 0, 4));
    hits.push_back(region_hit(3, 10, 1, 4'b0010, 0, 5));
    encoder.records(hits, 1);
    expect_eq("worked example records", encoder.out.size(), 1);
    r = encoder.out[0];
    lroc_record_codec::tree(q, r, 1);
    expect_eq("worked example length", q.size(), 30);
    expect_eq("worked example bits", bits_value(q), 30'b10_00011_0001010_01100010_0101_0111);

    // one pixel takes 4 to 8 code bits: leaf 0 alone 0000, leaf 15 alone 10101010
    r        = new;
    r.leaves = 16'h0001;
    q.delete();
    lroc_record_codec::tree_code(q, r.leaves, 0, 16);
    expect_eq("code of leaf 0", bits_value(q), 4'b0000);
    expect_eq("code length of leaf 0", q.size(), 4);
    q.delete();
    lroc_record_codec::tree_code(q, 16'h8000, 0, 16);
    expect_eq("code of leaf 15", bits_value(q), 8'b10101010);
    q.delete();
    lroc_record_codec::tree_code(q, 16'h0402, 0, 16);
    expect_eq("code of leaves 1 and 10", bits_value(q), 10'b11_0_0_10_0_10_0);
    expect_eq("code length of leaves 1 and 10", q.size(), 10);

    // shortest record: delta form, one pixel at leaf 0, window 1
    r          = new;
    r.abs_form = 1'b0;
    r.delta    = 9;
    r.leaves   = 16'h0001;
    r.tot[0]   = 14;
    q.delete();
    lroc_record_codec::tree(q, r, 1);
    expect_eq("14-bit record length", q.size(), 14);
    expect_eq("14-bit record bits", bits_value(q), 14'b01_1001_0000_1110);

    // longest record: absolute form, offset, 16 pixels
    r          = new;
    r.abs_form = 1'b1;
    r.ccol     = 31;
    r.rrow     = 95;
    r.offset   = 3;
    r.leaves   = 16'hFFFF;
    for (int leaf = 0; leaf < 16; leaf++) r.tot[leaf] = 15 - leaf % 15;
    q.delete();
    lroc_record_codec::tree(q, r, 4);
    expect_eq("110-bit record length", q.size(), 110);
    expect_eq("110-bit record address", bits_value(q[0:15]), 16'b10_11111_1011111_11);
    for (int k = 16; k < 46; k++) expect_eq("110-bit record code", q[k], 1);
    for (int leaf = 0; leaf < 16; leaf++)
      expect_eq("110-bit record ToT", bits_value(q[46+4*leaf:49+4*leaf]), 15 - leaf % 15);
  endfunction

  // ---------------------------------------------------------------------------
  // Model's tree encoder against the parser
  // ---------------------------------------------------------------------------
  // Events in the tree format with hand-made records first (the worked example,
  // a 14-bit record, a 110-bit record across a block boundary), then random
  // region hits in drain order with repeated regions.
  function void tree_round_trip();
    lroc_tree_encoder  encoder;
    lroc_record_packer packer;
    lroc_record_parser parser;
    lroc_event_rec     sent[$];
    lroc_tree_rec      records[$][$];
    lroc_event_rec     ev;
    bit                q[$];
    encoder = new;
    packer  = new;
    parser  = new;

    for (int e = 0; e < 80; e++) begin
      lroc_hit_rec hits[$];
      int          ccol;
      int          rrow;
      ev        = new;
      ev.evcnt  = rng.below(65536);
      ev.bcnt   = rng.below(4096);
      ev.tag    = rng.below(64);
      ev.window = rng.range(1, 4);
      ev.hflags = rng.below(64);
      ev.tree   = 1'b1;
      case (e)
        0: begin
          ev.window = 1;
          hits.push_back(region_hit(3, 10, 0, 4'b0001, 0, 4));
          hits.push_back(region_hit(3, 10, 1, 4'b0010, 0, 5));
        end
        1: begin
          ev.window = 1;
          hits.push_back(region_hit(5, 40, 2, 4'b1000, 0, 3));
          hits.push_back(region_hit(5, 49, 0, 4'b0001, 0, 7));
        end
        2: begin
          ev.window = 4;
          for (int k = 0; k < 4; k++) hits.push_back(region_hit(31, 95, k, 4'b1111, 3, 4 * k));
        end
        default: begin
          ccol = rng.below(32);
          rrow = rng.below(96);
          for (int k = rng.range(0, 24); k > 0; k--) begin
            lroc_hit_rec h;
            int          rcol;
            if (rng.chance(1, 5)) begin
              ccol = ccol + rng.range(1, 3);
              rrow = rng.below(96);
            end else if (rng.chance(1, 3)) begin
              rrow = rrow + rng.range(1, 20);
            end
            if (ccol > 31 || rrow > 95) break;
            rcol = (hits.size() > 0 && hits[$].ccol == ccol && hits[$].rrow == rrow) ?
                hits[$].rcol + (rng.chance(1, 4) ? 0 : rng.range(0, 1)) : rng.below(4);
            if (rcol > 3) break;
            h = region_hit(ccol, rrow, rcol, rng.chance(1, 6) ? 4'hF : rng.range(1, 15),
                           rng.below(ev.window), rng.below(15));
            hits.push_back(h);
          end
        end
      endcase
      encoder.records(hits, ev.window);
      ev.hits        = hits;
      ev.has_trailer = 1'b1;
      ev.t_tag       = ev.tag;
      ev.t_bcnt      = ev.bcnt;
      ev.hit_count   = hits.size();
      ev.tflags      = rng.below(8);
      ev.trunc_count = ev.tflags[2] ? rng.below(65536) : 0;
      sent.push_back(ev);
      records.push_back(encoder.out);
      q.delete();
      lroc_record_codec::header(q, ev);
      packer.add(q);
      foreach (encoder.out[k]) begin
        q.delete();
        lroc_record_codec::tree(q, encoder.out[k], ev.window);
        packer.add(q);
      end
      q.delete();
      lroc_record_codec::trailer(q, ev);
      packer.add(q);
      if (e % 7 == 6) packer.pad();
    end
    packer.pad();
    foreach (packer.payloads[k]) begin
      lroc_block block;
      block          = new;
      block.header   = `LROC_SYNC_DATA;
      block.payload  = packer.payloads[k];
      block.crossing = k;
      parser.take(block);
    end

    expect_eq("tree events", parser.events.size(), sent.size());
    foreach (parser.events[e]) begin
      lroc_event_rec got;
      if (e >= sent.size()) break;
      got = parser.events[e];
      ev  = sent[e];
      expect_eq("tree: format flag", got.tree, 1);
      expect_eq("tree: window", got.window, ev.window);
      expect_eq("tree: hit count", got.hit_count, ev.hits.size());
      expect_eq("tree: region hits", got.hits.size(), ev.hits.size());
      expect_eq("tree: records", got.trees.size(), records[e].size());
      foreach (got.trees[k]) begin
        if (k >= records[e].size()) break;
        expect_eq($sformatf("tree: event %0d record %0d", e, k),
                  got.trees[k].same_as(records[e][k]), 1);
        expect_eq("tree: record form", got.trees[k].abs_form, records[e][k].abs_form);
        expect_eq("tree: record length", got.trees[k].bits, records[e][k].bits);
      end
      foreach (ev.hits[k]) begin
        bit found;
        found = 1'b0;
        foreach (got.hits[j]) begin
          bit same;
          same = got.hits[j].ccol == ev.hits[k].ccol && got.hits[j].rrow == ev.hits[k].rrow &&
              got.hits[j].rcol == ev.hits[k].rcol && got.hits[j].map == ev.hits[k].map &&
              (ev.window == 1 || got.hits[j].offset == ev.hits[k].offset);
          for (int b = 0; b < 4; b++) if (got.hits[j].tot[b] != ev.hits[k].tot[b]) same = 1'b0;
          if (same) found = 1'b1;
        end
        expect_eq($sformatf("tree: event %0d hit %0d decoded", e, k), found, 1);
      end
    end

    // the hand-made records, and records across a block boundary
    if (parser.events.size() >= 3) begin
      lroc_model      model;
      lroc_scoreboard sb;
      int             across;
      model = new(32);
      sb    = new(model);
      sb.tally(parser.events[0].trees[0]);
      expect_eq("worked example root code 0", sb.tree_codes[0][0], 1);
      expect_eq("worked example level 1 code 11", sb.tree_codes[1][2], 1);
      expect_eq("worked example level 2 codes 0", sb.tree_codes[2][0], 2);
      expect_eq("worked example level 3 code 0", sb.tree_codes[3][0], 1);
      expect_eq("worked example level 3 code 10", sb.tree_codes[3][1], 1);
      foreach (parser.events[e])
        foreach (parser.events[e].trees[k]) sb.tally(parser.events[e].trees[k]);
      expect_eq("tree: node codes by level", sb.tree_codes_seen(), 12);
      expect_eq("worked example as parsed", parser.events[0].trees[0].bits, 30);
      expect_eq("14-bit record as parsed", parser.events[1].trees[1].bits, 14);
      expect_eq("110-bit record as parsed", parser.events[2].trees[0].bits, 110);
      across = 0;
      foreach (parser.events[e])
        foreach (parser.events[e].trees[k])
          if (parser.events[e].trees[k].position % 64 + parser.events[e].trees[k].bits > 64)
            across++;
      if (across < 10)
        lroc_report::error($sformatf("selftest: %0d tree records across a block boundary", across));
      lroc_report::info($sformatf("selftest: %0d tree-format events, %0d across a block boundary",
                                  parser.events.size(), across));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Record checks of the scoreboard on faulty record lists
  // ---------------------------------------------------------------------------
  function lroc_tree_rec tree_rec(int ccol, int rrow, int offset, bit [15:0] leaves, int block,
                                  bit abs_form = 1'b0);
    lroc_tree_rec r;
    r          = new;
    r.abs_form = abs_form;
    r.ccol     = ccol;
    r.rrow     = rrow;
    r.offset   = offset;
    r.leaves   = leaves;
    r.block    = block;
    r.bits     = 40;
    return r;
  endfunction

  // Runs a check that must report errors (or none), with its messages held back.
  function void expect_flagged(string what, lroc_event_rec ev, bit flagged);
    lroc_model      model;
    lroc_scoreboard sb;
    int             errors_before;
    int             print;
    model  = new(32);
    sb     = new(model);
    errors_before = lroc_report::errors;
    print  = lroc_report::max_print;
    lroc_report::max_print = -2;
    sb.check_row("selftest", ev, 0, ev.trees.size());
    begin
      int found;
      found = lroc_report::errors - errors_before;
      lroc_report::errors    = errors_before;
      lroc_report::max_print = print;
      if ((found > 0) != flagged)
        lroc_report::error($sformatf("selftest record check %s: %0d errors", what, found));
    end
  endfunction

  function void tree_checks();
    lroc_event_rec ev;

    // one row, offset 1 twice, in late blocks without a repeated region
    ev              = new;
    ev.window       = 2;
    ev.header_block = 0;
    ev.trees        = '{tree_rec(4, 7, 0, 16'h0001, 3, 1), tree_rec(4, 7, 1, 16'h0010, 3),
                        tree_rec(4, 7, 1, 16'h0100, 3)};
    expect_flagged("late split", ev, 1);

    // the same right after the header's block
    ev.trees[1].block = 1;
    expect_flagged("split after the header's block", ev, 0);

    // a repeated region justifies it in any block
    ev.trees[1].block  = 3;
    ev.trees[2].leaves = 16'h0020;
    expect_flagged("split at a repeated region", ev, 0);

    // drain order broken across the row end
    ev.trees[1].block  = 1;
    ev.trees[2].leaves = 16'h0001;
    expect_flagged("region column going back", ev, 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Sensor pile-up: a second hit on a high pixel lengthens the pulse
  // ---------------------------------------------------------------------------
  function void sensor_pileup();
    lroc_sensor      sensor;
    lroc_disc_change changes[$];
    lroc_pulse       edges[$];
    int              rises;
    int              falls;
    sensor = new(2, 3);
    sensor.hit(1, 1, 10, 5);
    sensor.hit(1, 1, 12, 6);
    sensor.hit(1, 1, 19, 2);
    rises = 0;
    falls = 0;
    for (int n = 0; n < 30; n++) begin
      changes.delete();
      edges.delete();
      sensor.step(n, changes, edges);
      foreach (changes[k]) begin
        if (changes[k].value) rises++;
        else falls++;
        if (!changes[k].value) expect_eq("pile-up fall", n, (rises == 1) ? 18 : 21);
      end
      foreach (edges[k]) if (edges[k].rise == 10) expect_eq("pile-up length", 0, 0);
    end
    expect_eq("pile-up rises", rises, 2);
    expect_eq("pile-up falls", falls, 2);
    expect_eq("pile-up count", sensor.pileups, 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Model: seven hits in one region, one lost
  // ---------------------------------------------------------------------------
  function void model_loss();
    lroc_model model;
    lroc_pulse edges[$];
    model = new(2);
    model.periphery_reset_end(0);
    model.matrix_reset_end(0);
    for (int n = 10; n < 17; n++) begin
      lroc_pulse pulse;
      pulse       = new;
      pulse.pixel = lroc_geom::pixel(2 + n % 2, 20);
      pulse.rise  = n;
      pulse.fall  = n + 1;
      edges.delete();
      edges.push_back(pulse);
      model.hits(n, edges);
    end
    expect_eq("model losses", model.cnt[`LROC_REG_CNT_LOSS0].total(), 1);
    expect_eq("model stored", model.by_crossing.size(), 6);
  endfunction
endclass
