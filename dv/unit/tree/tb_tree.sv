// =============================================================================
// tb_tree.sv : testbench of the tree-record unit and the packer
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_tree;
  import lroc_tree_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // Ten clk_per cycles of 10 units make a crossing. Inputs change 1 unit after
  // a rising edge and outputs are sampled 4 units after it.
  localparam int PER_HALF = 5;
  localparam int PHASES = `LROC_PHASES;
  localparam int MAX_ERRORS = 20;
  // An empty column that lasts this long under an open header block must
  // have ended the row.
  localparam int MUST_CYCLES = 16;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                         rst_per;
  logic [    `LROC_PHASE_W-1:0] bx_phase;
  logic [`LROC_PACK_HOLD_W-1:0] cfg_pack_hold;
  logic                         s_item_valid;
  logic [     `LROC_ITEM_W-1:0] s_item_data;
  logic                         s_item_ready;
  logic                         col_empty;
  logic                         hdr_open;
  logic                         pack_item_valid;
  logic [    `LROC_PITEM_W-1:0] pack_item_data;
  logic                         pack_item_ready;
  logic                         m_block_valid;
  logic [    `LROC_BLOCK_W-1:0] m_block_data;
  logic                         m_block_ready;
  logic                         trailer_mreset;
  logic                         ev_done;

  lroc_evb_tree u_tree (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .s_item_valid(s_item_valid),
      .s_item_data (s_item_data),
      .s_item_ready(s_item_ready),
      .col_empty   (col_empty),
      .hdr_open    (hdr_open),
      .m_item_valid(pack_item_valid),
      .m_item_data (pack_item_data),
      .m_item_ready(pack_item_ready)
  );

  lroc_evb_pack u_pack (
      .clk_per       (clk_per),
      .rst_per       (rst_per),
      .bx_phase      (bx_phase),
      .cfg_pack_hold (cfg_pack_hold),
      .chip_tagged   (1'b0),
      .chip_id       (4'd0),
      .s_item_valid  (pack_item_valid),
      .s_item_data   (pack_item_data),
      .s_item_ready  (pack_item_ready),
      .m_block_valid (m_block_valid),
      .m_block_data  (m_block_data),
      .m_block_ready (m_block_ready),
      .trailer_mreset(trailer_mreset),
      .ev_done       (ev_done),
      .hdr_open      (hdr_open)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int          errors;
  int          hand_checks;
  int          cycle;
  int          now;
  int          phase;
  int          watchdog_limit;
  bit          trace;
  int          set_hold;
  int          next_id;

  // items to the tree unit
  tree_event   send_q         [$];
  int          send_idx;
  bit          held;
  int          gap_left;
  bit          gap_empty;
  int          gap_pct;
  int          gap_max;
  int          empty_pct;
  int          both_pct;
  bit          pause;
  int          force_empty;

  // empty-column state since the last item taken
  bit          cond_seen;
  int          cond_run;
  bit          must_seen;
  bit          row_open;

  // downstream
  int          ready_pct;
  int          stall_permille;
  int          stall_max;
  int          stall_left;

  // packer items
  bit          mon_more;
  int          mon_first;
  bit          mon_tree;
  int          n_hdr_taken;
  int          n_rec_items;
  int          n_rec_parts;
  int          n_hit_stalls;

  // offers held from the cycle before
  bit          item_held;
  bit [`LROC_PITEM_W-1:0] item_held_data;
  bit          block_held;
  bit [`LROC_BLOCK_W-1:0] block_held_data;

  // scoreboard
  tree_decoder dec;
  tree_event   sb_q           [$];
  bit          sb_in_event;
  int          n_hdr_seen;
  int          n_done;
  int          n_trailers;
  int          n_pads;
  int          n_records;
  int          n_splits;
  int          n_events;

  // resets
  int          rst_until;
  bit          rst_prev;
  bit          rst_start_now;
  bit          rst_req;
  int          rst_len;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS)
      $display("MISMATCH [%s] crossing %0d cycle %0d: %s", test_name, now, cycle, msg);
  endfunction

  function automatic void hand(bit ok, string msg);
    hand_checks++;
    if (!ok) fail({"expectation: ", msg});
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  function automatic tree_event new_event(bit tree = 1'b1, int window = 0);
    tree_event ev = new(next_id, tree, window);
    next_id++;
    return ev;
  endfunction

  function automatic void send(tree_event ev);
    send_q.push_back(ev);
  endfunction

  function automatic bit idle();
    return send_q.size() == 0 && sb_q.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic string rec_diff(trec_t seen, trec_t want);
    if (seen.kind != want.kind) return "record type";
    case (seen.kind)
      REC_HEADER: begin
        if (seen.evcnt != want.evcnt) return "event count";
        if (seen.bcnt != want.bcnt) return "bunch count";
        if (seen.tag != want.tag) return "tag";
        if (seen.window != want.window) return "window";
        if (seen.hflags != want.hflags) return "flags";
        if (seen.tree != want.tree) return "format";
      end
      REC_HIT: begin
        if (seen.delta != want.delta) return "address form";
        if (seen.ccol != want.ccol) return "core column";
        if (seen.rrow != want.rrow) return "region row";
        if (seen.delta && seen.drow != want.drow) return "row delta";
        if (seen.rcol != want.rcol) return "region column";
        if (seen.hmap != want.hmap) return "hit map";
        if (seen.offset != want.offset) return "window offset";
        if (seen.tots != want.tots) return "ToT";
      end
      REC_TRAILER: begin
        if (seen.tag != want.tag) return "tag";
        if (seen.bcnt != want.bcnt) return "bunch count";
        if (seen.hits != want.hits) return "hit count";
        if (seen.tflags != want.tflags) return "flags";
        if (seen.tcount != want.tcount) return "truncated count";
      end
      default: ;
    endcase
    return "";
  endfunction

  function automatic void check_event(tree_event ev);
    if (!ev.tree) begin
      for (int k = 0; k < ev.obs.size() || k < ev.exp.size(); k++) begin
        string why;
        if (k >= ev.obs.size()) begin
          fail($sformatf("event %0d: %0d region records missing, first %s", ev.id,
                         ev.exp.size() - k, rec_str(ev.exp[k])));
          break;
        end
        if (k >= ev.exp.size()) begin
          fail($sformatf("event %0d: %0d region records too many, first %s", ev.id,
                         ev.obs.size() - k, rec_str(ev.obs[k])));
          break;
        end
        why = rec_diff(ev.obs[k], ev.exp[k]);
        if (why != "") begin
          fail($sformatf("event %0d record %0d (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                         ev.id, k, ev.obs[k].block, ev.obs[k].pos, why, rec_str(ev.obs[k]),
                         rec_str(ev.exp[k])));
          break;
        end
      end
      n_records += ev.obs.size();
    end else begin
      void'(ev.rows.check(ev.obs, ev.hdr_first, ev.hdr_last, 1'b0));
      foreach (ev.rows.errs[i]) fail($sformatf("event %0d: %s", ev.id, ev.rows.errs[i]));
      n_records += ev.rows.records;
      n_splits += ev.rows.splits;
    end
    ev.done = 1'b1;
    n_events++;
  endfunction

  function automatic void sb_match();
    while (dec.errs.size() > 0) fail({"stream: ", dec.errs.pop_front()});
    while (dec.recs.size() > 0) begin
      trec_t seen = dec.recs.pop_front();
      tree_event ev;
      string why;
      if (seen.kind == REC_PAD) begin
        if (sb_in_event) fail($sformatf("block %0d: padding inside event %0d", seen.block, sb_q[0].id));
        n_pads++;
        continue;
      end
      if (sb_q.size() == 0) begin
        fail($sformatf("block %0d bit %0d: %s with no event sent", seen.block, seen.pos,
                       rec_str(seen)));
        continue;
      end
      ev = sb_q[0];
      case (seen.kind)
        REC_HEADER: begin
          why = rec_diff(seen, ev.header_rec());
          if (why != "")
            fail($sformatf("event %0d header (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                           ev.id, seen.block, seen.pos, why, rec_str(seen),
                           rec_str(ev.header_rec())));
          if (sb_in_event) fail($sformatf("event %0d: header inside the event before it", ev.id));
          ev.hdr_first = seen.block;
          ev.hdr_last = seen.end_pos == 0 ? seen.end_block - 1 : seen.end_block;
          ev.hdr_pos = seen.pos;
          sb_in_event = 1'b1;
          n_hdr_seen++;
        end
        REC_TRAILER: begin
          if (!sb_in_event) fail($sformatf("event %0d: trailer without its header", ev.id));
          why = rec_diff(seen, ev.trailer_rec());
          if (why != "")
            fail($sformatf("event %0d trailer (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                           ev.id, seen.block, seen.pos, why, rec_str(seen),
                           rec_str(ev.trailer_rec())));
          check_event(ev);
          n_trailers++;
          sb_in_event = 1'b0;
          void'(sb_q.pop_front());
        end
        default: begin
          if (!sb_in_event) fail($sformatf("event %0d: record before its header", ev.id));
          if ((seen.kind == REC_TREE) != ev.tree)
            fail($sformatf("event %0d: %s in a %s-format event", ev.id, rec_str(seen),
                           ev.tree ? "tree" : "region"));
          ev.obs.push_back(seen);
        end
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packer items, design section 3.6
  // ---------------------------------------------------------------------------
  function automatic void item_monitor(bit [`LROC_PITEM_W-1:0] d);
    bit [1:0] kind = d[`LROC_PITEM_KIND];
    bit more = d[`LROC_PITEM_MORE];
    int len = d[`LROC_PITEM_LEN];
    if (mon_more && kind != ITEM_RECORD)
      fail($sformatf("packer item of kind %0d after the first part of a record", kind));
    if (more && kind != ITEM_RECORD)
      fail($sformatf("continuation flag on a packer item of kind %0d", kind));
    case (kind)
      ITEM_HEADER: begin
        if (len != HEADER_BITS) fail($sformatf("header item of length %0d", len));
        mon_tree = d[63-HEADER_BITS+1];
        n_hdr_taken++;
      end
      ITEM_TRAILER: if (len != 35 && len != 51) fail($sformatf("trailer item of length %0d", len));
      ITEM_HIT: if (mon_tree) fail("region hit item in a tree-format event");
      default: begin
        if (!mon_tree) fail("record item in a region-format event");
        if (mon_more) begin
          if (more) fail("record in three items");
          if (mon_first + len <= 64 || mon_first + len > TREE_MAX)
            fail($sformatf("record of %0d and %0d bits in two items", mon_first, len));
        end else if (!more && (len < 14 || len > 64)) begin
          fail($sformatf("record item of %0d bits", len));
        end else if (more && (len < 1 || len > 64)) begin
          fail($sformatf("first part of a record of %0d bits", len));
        end
        if (len >= 1 && len < 64 && (d[63:0] << len) != 0)
          fail($sformatf("record item of %0d bits with bits set past its length: %h", len,
                         d[63:0]));
        if (!more) n_rec_items++;
        n_rec_parts++;
      end
    endcase
    mon_more = more;
    mon_first = len;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Everything in flight is lost without a trailer.
  function automatic void apply_reset(int len);
    hand(n_done >= n_trailers, $sformatf("before the reset: ev_done in %0d cycles for %0d trailers",
                                         n_done, n_trailers));
    n_done = 0;
    n_trailers = 0;
    rst_until = cycle + len;
    send_q.delete();
    send_idx = 0;
    held = 1'b0;
    gap_left = 0;
    sb_q.delete();
    sb_in_event = 1'b0;
    n_hdr_taken = 0;
    n_hdr_seen = 0;
    mon_more = 1'b0;
    mon_tree = 1'b0;
    cond_seen = 1'b0;
    cond_run = 0;
    must_seen = 1'b0;
    row_open = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One clk_per cycle
  // ---------------------------------------------------------------------------
  // The cycle runs in its own process, which the test thread starts by setting
  // 'go' and which clears it when the cycle is over, so Verilator does not
  // inline the cycle into every test.
  bit go;

  initial begin
    go = 1'b0;
    forever begin
      wait (go);
      one_cycle();
      go = 1'b0;
    end
  end

  task automatic cyc();
    go = 1'b1;
    wait (!go);
  endtask

  task automatic one_cycle();
    bit in_rst;
    bit cond;

    @(posedge clk_per);
    #1;
    cycle++;
    phase = cycle % PHASES;
    now = cycle / PHASES;
    bx_phase = phase;
    rst_start_now = 1'b0;
    if (rst_req) begin
      rst_req = 1'b0;
      rst_start_now = 1'b1;
      apply_reset(rst_len);
    end
    in_rst = cycle < rst_until;
    rst_per = in_rst;
    cfg_pack_hold = set_hold;
    trailer_mreset = 1'b0;

    // items, held once offered
    if (in_rst) begin
      held = 1'b0;
    end else if (!held) begin
      if (gap_left > 0) gap_left--;
      else if (!pause && send_q.size() > 0) begin
        s_item_data = send_q[0].item(send_idx);
        held = 1'b1;
      end
    end
    s_item_valid = held;
    if (!held) s_item_data = {$urandom, $urandom};

    if (force_empty >= 0) col_empty = force_empty;
    else if (held) col_empty = $urandom_range(0, 99) < both_pct;
    else col_empty = gap_empty;

    // downstream readiness
    if (stall_left > 0) begin
      stall_left--;
      m_block_ready = 1'b0;
    end else if ($urandom_range(0, 999) < stall_permille) begin
      stall_left = $urandom_range(1, stall_max);
      m_block_ready = 1'b0;
    end else begin
      m_block_ready = $urandom_range(0, 99) < ready_pct;
    end

    // -------------------------------------------------------------------------
    // Sample
    // -------------------------------------------------------------------------
    #3;
    if (rst_prev && in_rst) begin
      if (m_block_valid || ev_done || pack_item_valid || hdr_open)
        fail($sformatf("output active during the periphery reset: block %b, done %b, item %b, header open %b",
                       m_block_valid, ev_done, pack_item_valid, hdr_open));
    end
    rst_prev = in_rst;
    if (rst_start_now) begin
      dec.restart();
      item_held = 1'b0;
      block_held = 1'b0;
      return;
    end
    if (in_rst) return;

    // an offer stays, unchanged, until it is taken
    if (item_held && !(pack_item_valid && pack_item_data == item_held_data))
      fail("packer item withdrawn or changed before it was taken");
    if (block_held && !(m_block_valid && m_block_data == block_held_data))
      fail("block withdrawn or changed before it was taken");
    item_held = pack_item_valid && !pack_item_ready;
    item_held_data = pack_item_data;
    block_held = m_block_valid && !m_block_ready;
    block_held_data = m_block_data;

    // Once the block of the last header taken has left, that block is closed.
    if (hdr_open && n_hdr_taken == n_hdr_seen)
      fail($sformatf("hdr_open high although the block of header %0d has been sent", n_hdr_seen));

    // empty column under an open header block, with a row held
    cond = col_empty && hdr_open && !s_item_valid;
    if (cond) cond_seen = 1'b1;
    if (cond && row_open && m_block_ready) cond_run++;
    else cond_run = 0;
    if (cond_run >= MUST_CYCLES) must_seen = 1'b1;

    if (s_item_valid && !s_item_ready && send_q[0].tree &&
        s_item_data[`LROC_ITEM_KIND] == ITEM_HIT)
      n_hit_stalls++;

    if (s_item_valid && s_item_ready) begin
      tree_event ev = send_q[0];
      bit [1:0] kind = s_item_data[`LROC_ITEM_KIND];
      if (kind == ITEM_HIT) begin
        ev.rows.allowed[ev.hits_taken] = cond_seen;
        ev.rows.must[ev.hits_taken] = must_seen;
        ev.hits_taken++;
      end
      if (send_idx == 0) begin
        ev.accept_cycle = cycle;
        sb_q.push_back(ev);
      end
      row_open = ev.tree && kind == ITEM_HIT;
      cond_seen = 1'b0;
      must_seen = 1'b0;
      cond_run = 0;
      held = 1'b0;
      send_idx++;
      if (send_idx == ev.n_items()) begin
        void'(send_q.pop_front());
        send_idx = 0;
      end
      gap_left = 0;
      if ($urandom_range(0, 99) < gap_pct) begin
        gap_left = $urandom_range(1, gap_max);
        gap_empty = $urandom_range(0, 99) < empty_pct;
      end
      if (trace) $display("trace %0d: item %h taken", cycle, s_item_data);
    end

    if (pack_item_valid && pack_item_ready) item_monitor(pack_item_data);
    if (ev_done) n_done++;

    if (m_block_valid && m_block_ready) begin
      if (trace) $display("trace %0d: block %0d %h", cycle, dec.n_blocks, m_block_data);
      dec.push_block(m_block_data, cycle);
    end
    sb_match();

    if (cycle > watchdog_limit) begin
      fail("watchdog: cycle limit reached");
      finish_test();
    end
  endtask

  task automatic cycles(int n);
    repeat (n) cyc();
  endtask

  task automatic crossings(int n);
    repeat (n * PHASES) cyc();
  endtask

  task automatic periph_reset(int len = 2 * PHASES);
    rst_req = 1'b1;
    rst_len = len;
    cyc();
  endtask

  // until every item is taken
  task automatic drain_items(int max_cycles = 100000);
    for (int k = 0; k < max_cycles && (send_q.size() > 0 || held); k++) cyc();
    hand(send_q.size() == 0, $sformatf("all items taken within %0d cycles", max_cycles));
  endtask

  // every event sent and received, and the last block closed
  task automatic settle(int max_cycles = 400000);
    int k;
    int limit;
    for (k = 0; k < max_cycles && !idle(); k++) cyc();
    hand(idle(), $sformatf("all events received: %0d to send, %0d to receive", send_q.size(),
                           sb_q.size()));
    limit = PHASES * (set_hold + 4) + 4 * stall_max;
    for (k = 0; k < limit && dec.bits.size() > 0; k++) cyc();
    hand(dec.bits.size() == 0, $sformatf("last block closed within %0d cycles, %0d bits left",
                                         limit, dec.bits.size()));
    hand(!dec.in_event, "no event open at the end of the stream");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_tree_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    sb_match();
    hand(n_done == n_trailers, $sformatf("ev_done high in %0d cycles for %0d trailers", n_done,
                                         n_trailers));
    $display(
        "%s: %0d cycles, %0d hand checks, %0d events, %0d hit records, %0d early row ends, %0d blocks, %0d paddings",
        test_name, cycle, hand_checks, n_events, n_records, n_splits, dec.n_blocks, n_pads);
    if (errors == 0 && n_events > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int events;
    errors = 0;
    hand_checks = 0;
    cycle = -1;
    now = 0;
    phase = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("events=%d", events)) events = 300;
    trace = $test$plusargs("trace");
    watchdog_limit = 3000000;
    $display("test %s", test_name);
    fork
      begin
        #(2 * PER_HALF * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    dec = new();
    next_id = 0;
    set_hold = 20;
    send_idx = 0;
    held = 1'b0;
    gap_left = 0;
    gap_empty = 1'b0;
    gap_pct = 0;
    gap_max = 1;
    empty_pct = 0;
    both_pct = 0;
    pause = 1'b0;
    force_empty = 0;
    cond_seen = 1'b0;
    cond_run = 0;
    must_seen = 1'b0;
    row_open = 1'b0;
    ready_pct = 100;
    stall_permille = 0;
    stall_max = 1;
    stall_left = 0;
    mon_more = 1'b0;
    mon_first = 0;
    mon_tree = 1'b0;
    n_hdr_taken = 0;
    n_rec_items = 0;
    n_rec_parts = 0;
    n_hit_stalls = 0;
    sb_in_event = 1'b0;
    n_hdr_seen = 0;
    n_done = 0;
    n_trailers = 0;
    n_pads = 0;
    n_records = 0;
    n_splits = 0;
    n_events = 0;
    rst_prev = 1'b0;
    rst_start_now = 1'b0;
    rst_req = 1'b0;
    item_held = 1'b0;
    block_held = 1'b0;

    // reset from time zero, since registers start at random values
    rst_per = 1'b1;
    bx_phase = '0;
    cfg_pack_hold = 8'd20;
    trailer_mreset = 1'b0;
    s_item_valid = 1'b0;
    s_item_data = '0;
    col_empty = 1'b0;
    m_block_ready = 1'b1;
    rst_until = 3 * PHASES;
    crossings(4);

    case (test_name)
      "all_maps":     test_all_maps();
      "lengths":      test_lengths();
      "boundaries":   test_boundaries();
      "row_ends":     test_row_ends();
      "backpressure": test_backpressure(events);
      "reset_periph": test_reset_periph();
      "region":       test_region();
      "windows":      test_windows();
      "random":       test_random(events);
      default:        fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
