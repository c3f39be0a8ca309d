// =============================================================================
// tb_evb.sv : testbench of the event builder
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_evb #(
    parameter int N_COL = 32
);
  import lroc_evb_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge and outputs are sampled 4 units after it.
  localparam int PER_HALF = 5;
  localparam int PHASES = `LROC_PHASES;
  localparam int HIT_DEPTH = `LROC_EOC_HIT_DEPTH;
  localparam int MAX_ERRORS = 20;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              rst_per;
  logic [         `LROC_PHASE_W-1:0] bx_phase;
  logic [        `LROC_HITCAP_W-1:0] cfg_hit_cap;
  logic                              cfg_tree_format;
  logic [     `LROC_PACK_HOLD_W-1:0] cfg_pack_hold;
  logic                              chip_tagged;
  logic [       `LROC_CHIP_ID_W-1:0] chip_id;
  logic                              s_ev_valid;
  logic [           `LROC_EVD_W-1:0] s_ev_desc;
  logic                              s_ev_ready;
  logic                              m_ev_done;
  logic                              m_cap_drop;
  logic                              s_ev_close;
  logic                              s_ev_mreset;
  logic [                 N_COL-1:0] s_hit_valid;
  logic [N_COL*`LROC_HIT_WORD_W-1:0] s_hit_data;
  logic [                 N_COL-1:0] s_hit_ready;
  logic [                 N_COL-1:0] s_mk_valid;
  logic [  N_COL*`LROC_MARKER_W-1:0] s_mk_data;
  logic [                 N_COL-1:0] s_mk_ready;
  logic                              m_block_valid;
  logic [         `LROC_BLOCK_W-1:0] m_block_data;
  logic                              m_block_ready;
  logic                              marker_err;
  logic                              trunc;

  lroc_evb #(
      .N_COL(N_COL)
  ) u_evb (
      .clk_per        (clk_per),
      .rst_per        (rst_per),
      .bx_phase       (bx_phase),
      .cfg_hit_cap    (cfg_hit_cap),
      .cfg_tree_format(cfg_tree_format),
      .cfg_pack_hold  (cfg_pack_hold),
      .chip_tagged    (chip_tagged),
      .chip_id        (chip_id),
      .s_ev_valid     (s_ev_valid),
      .s_ev_desc      (s_ev_desc),
      .s_ev_ready     (s_ev_ready),
      .m_ev_done      (m_ev_done),
      .m_cap_drop     (m_cap_drop),
      .s_ev_close     (s_ev_close),
      .s_ev_mreset    (s_ev_mreset),
      .s_hit_valid    (s_hit_valid),
      .s_hit_data     (s_hit_data),
      .s_hit_ready    (s_hit_ready),
      .s_mk_valid     (s_mk_valid),
      .s_mk_data      (s_mk_data),
      .s_mk_ready     (s_mk_ready),
      .m_block_valid  (m_block_valid),
      .m_block_data   (m_block_data),
      .m_block_ready  (m_block_ready),
      .marker_err     (marker_err),
      .trunc          (trunc)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [31:0] word;
    int        avail;
    int        ev_id;
  } item_t;

  string       test_name;
  int unsigned seed;
  int          errors;
  int          hand_checks;
  int          cycle;
  int          now;
  int          phase;
  int          watchdog_limit;
  int          n_col;
  bit          trace;

  // settings as driven
  int          set_cap;
  int          set_hold;
  bit          set_tree;
  int          flip_permille;

  // end-of-column FIFOs
  item_t       hitq            [N_COL][$];
  item_t       mkq             [N_COL][$];
  int          gap_until       [N_COL];
  int          first_empty     [N_COL];
  int          fifo_hold_until;

  // events
  evb_event    evs             [int];
  int          next_id;
  bit [5:0]    next_tag;
  bit [31:0]   next_evcnt;
  evb_event    drain_q         [$];
  int          drain_arrive    [$];
  evb_event    draining;
  int          drain_free_at;
  evb_event    offer_q         [$];
  int          offer_at        [$];
  bit          offered         [int];
  evb_event    building;
  evb_event    sb_q            [$];
  int          sb_idx;
  bit          sb_in_event;
  evb_event    cap_ev;
  int          cap_drop_at;
  evb_event    done_list       [$];

  // resets
  int          rst_per_until;
  bit          rst_prev;
  bit          rst_start_now;
  bit          ev_held;
  bit          close_now;
  evb_event    close_ev;
  bit          close_old_mreset;
  int          close_cycle;

  // downstream
  int          ready_pct;
  int          stall_permille;
  int          stall_max;
  int          stall_left;
  int          gap_pct;
  int          grant_pct;
  int          offer_delay_min;
  int          offer_delay_max;
  int          drain_gap_max;
  evb_decoder  dec;

  // counts
  int          n_trunc_pulses;
  int          n_merr_pulses;
  int          n_wrong_markers;
  int          n_trunc_trailers;
  int          n_pads;
  int          n_hits_sent;
  int          n_events_done;
  int          n_closed;
  int          n_tree_events;
  int          n_tree_splits;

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
  function automatic evb_event new_event(int window = 0);
    evb_event ev = new(next_id);
    evs[next_id] = ev;
    next_id++;
    ev.tag = next_tag;
    next_tag++;
    ev.evcnt = next_evcnt;
    next_evcnt += 1 + ($urandom_range(0, 9) == 0 ? $urandom_range(1, 3) : 0);
    ev.bcnt = $urandom;
    ev.window = window;
    ev.hflags = $urandom_range(0, 3) == 0 ? 6'($urandom) : 6'd0;
    ev.set_tags();
    return ev;
  endfunction

  // the event's trigger: its drain may start from crossing 'at'
  function automatic void queue_event(evb_event ev, int at = -1);
    drain_q.push_back(ev);
    drain_arrive.push_back(at < 0 ? now : at);
  endfunction

  function automatic bit idle();
    return drain_q.size() == 0 && draining == null && offer_q.size() == 0 && building == null &&
        sb_q.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix and end-of-column FIFOs, once per crossing at phase 0
  // ---------------------------------------------------------------------------
  function automatic void flush_fifos();
    for (int c = 0; c < n_col; c++) begin
      hitq[c].delete();
      mkq[c].delete();
    end
  endfunction

  function automatic void matrix_crossing();
    bit all_done;
    if (now < fifo_hold_until || now < rst_per_until) begin
      flush_fifos();
      return;
    end

    // cap drop evaluated by the columns in this crossing
    if (cap_ev != null && now >= cap_drop_at) begin
      if (draining == cap_ev) begin
        for (int c = 0; c < n_col; c++) begin
          if (cap_ev.mk_done[c]) continue;
          cap_ev.dropped[c] += cap_ev.plan[c].size();
          cap_ev.plan[c].delete();
        end
      end
      cap_ev = null;
    end

    // grants and end markers
    if (draining != null) begin
      all_done = 1'b1;
      for (int c = 0; c < n_col; c++) begin
        item_t it;
        if (draining.mk_done[c]) continue;
        it.avail = PHASES * (now + 1);
        it.ev_id = draining.id;
        if (draining.plan[c].size() > 0) begin
          all_done = 1'b0;
          if (hitq[c].size() < HIT_DEPTH && $urandom_range(0, 99) < grant_pct) begin
            it.word = draining.plan[c].pop_front();
            draining.written[c].push_back(it.word);
            hitq[c].push_back(it);
          end
        end else begin
          it.word = marker_word(draining.mk_tag[c], draining.written[c].size(),
                                draining.dropped[c] + draining.extra_dropped[c]);
          mkq[c].push_back(it);
          draining.mk_done[c] = 1'b1;
        end
      end
      if (all_done) begin
        draining.finalized = 1'b1;
        draining.predict(N_COL);
        if (trace) $display("trace %0d: event %0d drained", now, draining.id);
        draining = null;
        drain_free_at = now + 2 + $urandom_range(0, drain_gap_max);
      end
    end

    // next drain, offered to the builder from its start
    if (draining == null && drain_q.size() > 0 && now >= drain_free_at && now >= drain_arrive[0])
    begin
      draining = drain_q.pop_front();
      void'(drain_arrive.pop_front());
      draining.selected_hits = draining.planned_hits(N_COL);
      if (!offered.exists(draining.id)) begin
        offered[draining.id] = 1'b1;
        offer_q.push_back(draining);
        offer_at.push_back(cycle + $urandom_range(offer_delay_min, offer_delay_max));
      end
      if (trace) $display("trace %0d: drain of event %0d tag %0d", now, draining.id, draining.tag);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // The event being built is closed and every other event still in the table
  // is drained again without hits (interface 3.2).
  function automatic void apply_matrix_reset(int len);
    evb_event redo[$];
    fifo_hold_until = now + len;
    flush_fifos();
    close_now = 1'b0;
    if (building != null) begin
      close_ev = building;
      close_old_mreset = building.mreset;
      close_cycle = cycle;
      close_now = 1'b1;
      building.closed = 1'b1;
      building.mreset = 1'b1;
      building.finalized = 1'b1;
      building.predict(N_COL);
      n_closed++;
    end
    foreach (offer_q[i]) redo.push_back(offer_q[i]);
    if (draining != null && draining != building) begin
      bit listed = 1'b0;
      foreach (redo[i]) if (redo[i] == draining) listed = 1'b1;
      if (!listed) redo.push_back(draining);
    end
    // The closed event may still wait for the drain of an earlier reset.
    foreach (drain_q[i]) if (drain_q[i] != building) redo.push_back(drain_q[i]);
    drain_q.delete();
    drain_arrive.delete();
    foreach (redo[i]) begin
      redo[i].mreset = 1'b1;
      redo[i].finalized = 1'b0;
      for (int c = 0; c < MAX_COL; c++) begin
        redo[i].plan[c].delete();
        redo[i].written[c].delete();
        redo[i].read_gap[c].delete();
        redo[i].dropped[c] = 0;
        redo[i].extra_dropped[c] = 0;
        redo[i].mk_done[c] = 1'b0;
      end
      drain_q.push_back(redo[i]);
      drain_arrive.push_back(now);
    end
    draining = null;
    cap_ev = null;
    drain_free_at = now + len;
    if (trace) $display("trace %0d: matrix reset, %0d events drained again", now, redo.size());
  endfunction

  // everything in flight is lost without a trailer
  function automatic void apply_periph_reset(int len);
    // Pulses whose trailer the reset drops are not counted against the stream.
    hand(n_trunc_pulses >= n_trunc_trailers && n_merr_pulses <= n_wrong_markers, $sformatf(
         "before the reset: trunc high in %0d cycles for %0d truncated trailers, marker_err in %0d for %0d wrong markers",
         n_trunc_pulses, n_trunc_trailers, n_merr_pulses, n_wrong_markers));
    n_trunc_pulses = n_trunc_trailers;
    n_merr_pulses = n_wrong_markers;
    rst_per_until = now + len;
    flush_fifos();
    drain_q.delete();
    drain_arrive.delete();
    draining = null;
    offer_q.delete();
    offer_at.delete();
    building = null;
    sb_q.delete();
    sb_idx = 0;
    sb_in_event = 1'b0;
    cap_ev = null;
    drain_free_at = now + len;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic string rec_diff(rec_t seen, rec_t want);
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
        if (!seen.delta && seen.ccol != want.ccol) return "core column";
        if (!seen.delta && seen.rrow != want.rrow) return "region row";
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

  // The rows of a tree-format event are checked once its trailer is seen. A
  // row may end early where its column showed no head after the read of the
  // hit before, while the header's block had not left.
  function automatic void tree_check(evb_event ev);
    int hdr_cycle = dec.block_cycle.exists(ev.hdr_last) ? dec.block_cycle[ev.hdr_last] : -1;
    int sent;
    for (int i = 0; i < ev.rows.hits.size(); i++) begin
      int c = ev.row_col[i];
      int j = ev.row_idx[i];
      int empty_at = j < ev.read_gap[c].size() ? ev.read_gap[c][j] : -1;
      ev.rows.allowed[i] = empty_at >= 0 && empty_at < hdr_cycle;
    end
    ev.rows.errs.delete();
    ev.rows.splits = 0;
    ev.rows.records = 0;
    sent = ev.rows.check(ev.obs, ev.hdr_block, ev.hdr_last, ev.closed);
    foreach (ev.rows.errs[i]) fail($sformatf("event %0d: %s", ev.id, ev.rows.errs[i]));
    n_tree_splits += ev.rows.splits;
    n_tree_events++;
    if (ev.closed && ev.hits_read <= ev.cap)
      hand(ev.obs_hits == ev.hits_read, $sformatf(
           "closed tree-format event %0d: %0d hits sent of %0d taken from the columns", ev.id,
           ev.obs_hits, ev.hits_read));
  endfunction

  function automatic void sb_tree(evb_event ev, rec_t seen);
    rec_t want;
    string why;
    if (trace) $display("trace %0d: event %0d block %0d bit %0d: %s", now, ev.id, seen.block, seen.pos,
                        rec_str(seen));
    case (seen.kind)
      REC_HEADER: begin
        want = ev.exp[0];
        why = rec_diff(seen, want);
        if (why != "")
          fail($sformatf("event %0d header (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                         ev.id, seen.block, seen.pos, why, rec_str(seen), rec_str(want)));
        sb_in_event = 1'b1;
        ev.hdr_block = seen.block;
        ev.hdr_pos = seen.pos;
        ev.hdr_last = seen.end_pos == 0 ? seen.end_block - 1 : seen.end_block;
        ev.obs.delete();
        ev.obs_hits = 0;
      end
      REC_TREE: begin
        if (!sb_in_event) fail($sformatf("event %0d: %s before the header", ev.id, rec_str(seen)));
        ev.obs.push_back(tree_rec(seen));
        ev.obs_hits += tree_hits(seen);
        n_hits_sent += tree_hits(seen);
      end
      REC_TRAILER: begin
        if (!sb_in_event) fail($sformatf("event %0d: trailer before the header", ev.id));
        tree_check(ev);
        want = ev.exp[ev.exp.size()-1];
        if (ev.closed) begin
          want.hits = ev.obs_hits;
          want.tflags[TF_TRUNC] = seen.tflags[TF_TRUNC];
          want.tcount = seen.tcount;
          $display("closed event %0d: %0d hits sent in %0d tree records, trailer flags %b, truncated count %0d",
                   ev.id, want.hits, ev.obs.size(), seen.tflags, seen.tcount);
        end
        why = rec_diff(seen, want);
        if (why != "")
          fail($sformatf("event %0d trailer (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                         ev.id, seen.block, seen.pos, why, rec_str(seen), rec_str(want)));
        if (seen.tflags[TF_TRUNC]) n_trunc_trailers++;
        ev.trl_last_block = seen.end_pos == 0 ? seen.end_block - 1 : seen.end_block;
        ev.trl_end_pos = seen.end_pos == 0 ? dec.area : seen.end_pos;
        ev.trl_seen = 1'b1;
        sb_in_event = 1'b0;
        sb_idx = 0;
        void'(sb_q.pop_front());
      end
      default:
      fail($sformatf("event %0d (block %0d bit %0d): %s in a tree-format event", ev.id, seen.block,
                     seen.pos, rec_str(seen)));
    endcase
  endfunction

  function automatic void sb_match();
    while (dec.errs.size() > 0) fail({"stream: ", dec.errs.pop_front()});
    while (dec.recs.size() > 0) begin
      rec_t seen = dec.recs[0];
      rec_t want;
      evb_event ev;
      string why;
      if (seen.kind == REC_PAD) begin
        if (sb_in_event)
          fail($sformatf("block %0d: padding inside event %0d", seen.block, sb_q[0].id));
        n_pads++;
        void'(dec.recs.pop_front());
        continue;
      end
      if (sb_q.size() == 0) begin
        fail($sformatf("block %0d: %s with no event taken", seen.block, rec_str(seen)));
        void'(dec.recs.pop_front());
        continue;
      end
      ev = sb_q[0];
      if (!ev.finalized) return;
      void'(dec.recs.pop_front());
      if (ev.tree) begin
        sb_tree(ev, seen);
        continue;
      end

      // A closed event sends any leading part of its hits, and its trailer
      // counts what was sent.
      if (ev.closed && seen.kind == REC_TRAILER && sb_idx < ev.exp.size()) begin
        want = ev.exp[ev.exp.size()-1];
        want.hits = sb_idx - 1;
        want.tflags[TF_TRUNC] = seen.tflags[TF_TRUNC];
        want.tcount = seen.tcount;
        sb_idx = ev.exp.size() - 1;
        $display("closed event %0d: %0d hits sent, trailer flags %b, truncated count %0d", ev.id,
                 want.hits, seen.tflags, seen.tcount);
      end else if (sb_idx < ev.exp.size()) begin
        want = ev.exp[sb_idx];
      end else begin
        want = '{default: 0};
        want.kind = REC_PAD;
      end
      why = rec_diff(seen, want);
      if (why != "")
        fail($sformatf("event %0d record %0d (block %0d bit %0d): %s differs\n  seen     %s\n  expected %s",
                       ev.id, sb_idx, seen.block, seen.pos, why, rec_str(seen), rec_str(want)));
      if (seen.kind == REC_HEADER) begin
        sb_in_event = 1'b1;
        ev.hdr_block = seen.block;
        ev.hdr_pos = seen.pos;
      end
      if (seen.kind == REC_HIT) n_hits_sent++;
      sb_idx++;
      if (seen.kind == REC_TRAILER) begin
        if (seen.tflags[TF_TRUNC]) n_trunc_trailers++;
        ev.trl_last_block = seen.end_pos == 0 ? seen.end_block - 1 : seen.end_block;
        ev.trl_end_pos = seen.end_pos == 0 ? dec.area : seen.end_pos;
        ev.trl_seen = 1'b1;
        sb_in_event = 1'b0;
        sb_idx = 0;
        void'(sb_q.pop_front());
      end
    end
  endfunction

  // Hits past the cap are discarded, so a finished event leaves nothing behind.
  function automatic void check_consumed(evb_event ev);
    for (int c = 0; c < n_col; c++) begin
      for (int i = 0; i < hitq[c].size(); i++)
      if (hitq[c][i].ev_id == ev.id) begin
        fail($sformatf("event %0d done with a hit left in column %0d", ev.id, c));
        break;
      end
      for (int i = 0; i < mkq[c].size(); i++)
      if (mkq[c][i].ev_id == ev.id) begin
        fail($sformatf("event %0d done with its marker left in column %0d", ev.id, c));
        break;
      end
    end
  endfunction

  // hit cap answer of a finished event (interface 5.10)
  function automatic void check_cap(evb_event ev);
    if (ev.closed) return;
    if (ev.selected_hits > ev.cap)
      hand(ev.cap_pulses == 1, $sformatf(
           "event %0d selected %0d hits over a cap of %0d: %0d cap-drop cycles, expected 1",
           ev.id, ev.selected_hits, ev.cap, ev.cap_pulses));
    else if (ev.selected_hits < ev.cap)
      hand(ev.cap_pulses == 0, $sformatf(
           "event %0d selected %0d hits under a cap of %0d: %0d cap-drop cycles", ev.id,
           ev.selected_hits, ev.cap, ev.cap_pulses));
    else
      hand(ev.cap_pulses <= 1, $sformatf(
           "event %0d selected exactly the cap of %0d hits: %0d cap-drop cycles", ev.id, ev.cap,
           ev.cap_pulses));
  endfunction

  // ---------------------------------------------------------------------------
  // One clk_per cycle
  // ---------------------------------------------------------------------------
  // The cycle runs in its own process, which the test thread starts by setting
  // 'go' and which clears it when the cycle is over. Calling one process keeps
  // the cycle out of every test, as Verilator inlines tasks.
  bit go;
  bit mreset_req;
  int mreset_len;
  int mreset_cycle;
  bit periph_req;
  int periph_len;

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
    evb_event at_builder;

    @(posedge clk_per);
    #1;
    cycle++;
    phase = cycle % PHASES;
    now = cycle / PHASES;
    bx_phase = phase;
    s_ev_close = 1'b0;
    close_now = 1'b0;
    rst_start_now = 1'b0;

    // crossing boundary
    if (phase == 0) begin
      if (periph_req) begin
        periph_req = 1'b0;
        rst_start_now = 1'b1;
        apply_periph_reset(periph_len);
      end
      if (mreset_req) begin
        mreset_req = 1'b0;
        apply_matrix_reset(mreset_len);
      end
      matrix_crossing();
    end
    if (cycle == mreset_cycle) apply_matrix_reset(mreset_len);
    in_rst = now < rst_per_until;
    rst_per = in_rst;
    s_ev_close = close_now;
    cfg_hit_cap = set_cap;
    cfg_pack_hold = set_hold;
    if (flip_permille > 0 && $urandom_range(0, 999) < flip_permille) set_tree = !set_tree;
    cfg_tree_format = set_tree;

    // descriptor, held once offered
    s_ev_valid = 1'b0;
    if (!in_rst && offer_q.size() > 0 && (ev_held || cycle >= offer_at[0])) begin
      s_ev_valid = 1'b1;
      s_ev_desc  = offer_q[0].desc();
    end
    at_builder = building != null ? building : offer_q.size() > 0 ? offer_q[0] : null;
    s_ev_mreset = at_builder != null && at_builder.mreset;

    // column heads, shown from the cycle their word is written and held until taken
    for (int c = 0; c < n_col; c++) begin
      bit hv = hitq[c].size() > 0 && hitq[c][0].avail <= cycle && cycle > gap_until[c];
      bit mv = mkq[c].size() > 0 && mkq[c][0].avail <= cycle;
      s_hit_valid[c] = hv;
      s_hit_data[c*32+:32] = hv ? hitq[c][0].word : 32'($urandom);
      s_mk_valid[c] = mv;
      s_mk_data[c*32+:32] = mv ? mkq[c][0].word : 32'($urandom);
      if (building != null && !hv && !mv && first_empty[c] < 0) first_empty[c] = cycle;
    end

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
      if (m_block_valid || m_ev_done || m_cap_drop || trunc || marker_err)
        fail("builder output active during the periphery reset");
    end
    rst_prev = in_rst;
    ev_held = s_ev_valid && !s_ev_ready;

    // Transfers in the cycle the reset starts belong to the stream it drops.
    if (rst_start_now) begin
      dec.restart();
      return;
    end

    if (m_ev_done) begin
      if (building == null) fail("event done with no event taken");
      else begin
        if (building == close_ev && close_now) begin
          // the trailer was written before the closure reached the builder
          building.closed = 1'b0;
          building.mreset = close_old_mreset;
          building.predict(N_COL);
          n_closed--;
        end
        building.done_cycle = cycle;
        check_cap(building);
        if (!building.closed && building.wrong_markers(N_COL) == 0) check_consumed(building);
        done_list.push_back(building);
        n_events_done++;
        if (trace) $display("trace %0d: event %0d done in phase %0d", now, building.id, phase);
        building = null;
      end
    end

    if (s_ev_valid && s_ev_ready && !in_rst) begin
      building = offer_q.pop_front();
      void'(offer_at.pop_front());
      building.accept_cycle = cycle;
      building.cap = set_cap;
      building.tree = cfg_tree_format;
      for (int c = 0; c < n_col; c++) first_empty[c] = -1;
      if (building.finalized) building.predict(N_COL);
      sb_q.push_back(building);
      if (trace) $display("trace %0d: event %0d taken in phase %0d", now, building.id, phase);
    end

    for (int c = 0; c < n_col; c++) begin
      if (s_hit_valid[c] && s_hit_ready[c]) begin
        item_t it = hitq[c].pop_front();
        if (building == null || it.ev_id != building.id)
          fail($sformatf("column %0d hit of event %0d taken while building event %0d", c, it.ev_id,
                         building == null ? -1 : building.id));
        else begin
          building.hits_read++;
          building.read_gap[c].push_back(first_empty[c]);
        end
        first_empty[c] = -1;
        if ($urandom_range(0, 99) < gap_pct) gap_until[c] = cycle + 1;
      end
      if (s_mk_valid[c] && s_mk_ready[c]) begin
        item_t it = mkq[c].pop_front();
        if (building == null || it.ev_id != building.id)
          fail($sformatf("column %0d marker of event %0d taken while building event %0d", c,
                         it.ev_id, building == null ? -1 : building.id));
        else begin
          building.markers_read++;
          if (it.word[31:26] != building.tag) n_wrong_markers++;
        end
      end
    end

    if (m_cap_drop) begin
      if (building == null) fail("cap drop with no event taken");
      else begin
        building.cap_pulses++;
        if (cap_ev == null && draining == building) begin
          cap_ev = building;
          cap_drop_at = now + 1;
        end
      end
    end
    if (trunc) n_trunc_pulses++;
    if (marker_err) n_merr_pulses++;

    if (m_block_valid && m_block_ready && !in_rst) begin
      if (trace) $display("trace %0d: block %0d %h", now, dec.n_blocks, m_block_data);
      dec.push_block(m_block_data, cycle);
    end
    sb_match();

    if (now > watchdog_limit) begin
      fail("watchdog: crossing limit reached");
      finish_test();
    end
  endtask

  task automatic cycles(int n);
    repeat (n) cyc();
  endtask

  task automatic crossings(int n);
    repeat (n * PHASES) cyc();
  endtask

  // to the start of the next crossing
  task automatic next_crossing();
    do cyc(); while (phase != 0);
  endtask

  task automatic matrix_reset(int len = 2);
    mreset_req = 1'b1;
    mreset_len = len;
    next_crossing();
  endtask

  task automatic periph_reset(int len = 2);
    periph_req = 1'b1;
    periph_len = len;
    next_crossing();
  endtask

  task automatic wait_done(evb_event ev, int max_crossings = 3000);
    for (int k = 0; k < max_crossings * PHASES && ev.done_cycle < 0; k++) cyc();
    hand(ev.done_cycle >= 0, $sformatf("event %0d done within %0d crossings", ev.id,
                                       max_crossings));
  endtask

  task automatic wait_trailer(evb_event ev, int max_crossings = 3000);
    for (int k = 0; k < max_crossings * PHASES && !ev.trl_seen; k++) cyc();
    hand(ev.trl_seen, $sformatf("trailer of event %0d received within %0d crossings", ev.id,
                                max_crossings));
  endtask

  // every event built and every block closed and received
  task automatic settle(int max_crossings = 20000);
    int k;
    for (k = 0; k < max_crossings && !idle(); k++) crossings(1);
    hand(idle(), $sformatf(
         "all events built: %0d to drain, %0d to offer, %0d in the builder, %0d to receive",
         drain_q.size() + (draining != null), offer_q.size(), building != null, sb_q.size()));
    for (k = 0; k < set_hold + 4 + 4 * stall_max && dec.bits.size() > 0; k++) crossings(1);
    hand(dec.bits.size() == 0, $sformatf(
         "last block closed within %0d crossings of the last trailer, %0d bits left",
         set_hold + 4 + 4 * stall_max, dec.bits.size()));
    hand(!dec.in_event, "no event open at the end of the stream");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_evb_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    sb_match();
    hand(n_trunc_pulses == n_trunc_trailers, $sformatf(
         "trunc high in %0d cycles for %0d truncated trailers", n_trunc_pulses,
         n_trunc_trailers));
    hand(n_merr_pulses == n_wrong_markers, $sformatf(
         "marker_err high in %0d cycles for %0d markers with a wrong tag", n_merr_pulses,
         n_wrong_markers));
    $display(
        "%s: %0d crossings, %0d hand checks, %0d events built, %0d closed, %0d hits sent, %0d blocks, %0d paddings, %0d truncated, %0d in tree format with %0d early row ends",
        test_name, now, hand_checks, n_events_done, n_closed, n_hits_sent, dec.n_blocks, n_pads,
        n_trunc_trailers, n_tree_events, n_tree_splits);
    if (errors == 0 && n_events_done > 0) $display("TEST PASSED");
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
    n_col = N_COL;
    cycle = -1;
    now = 0;
    phase = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("events=%d", events)) events = 300;
    trace = $test$plusargs("trace");
    watchdog_limit = 200000;
    $display("test %s", test_name);
    fork
      begin
        #(100 * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    dec = new();
    // a tagged chip takes a chip ID of its own on every seed, 15 included
    chip_tagged = $test$plusargs("tagged");
    chip_id = chip_tagged ? 4'($urandom_range(0, 15)) : 4'd0;
    dec.set_tagged(chip_tagged, chip_id);
    if (chip_tagged) $display("tagged blocks, chip ID %0d", chip_id);
    next_id = 0;
    next_tag = 6'($urandom);
    next_evcnt = $urandom;
    draining = null;
    building = null;
    cap_ev = null;
    close_ev = null;
    drain_free_at = 0;
    fifo_hold_until = 0;
    rst_per_until = 0;
    rst_prev = 1'b0;
    rst_start_now = 1'b0;
    ev_held = 1'b0;
    sb_idx = 0;
    sb_in_event = 1'b0;
    set_cap = 1023;
    set_hold = 20;
    set_tree = 1'b0;
    flip_permille = 0;
    ready_pct = 100;
    stall_permille = 0;
    stall_max = 1;
    stall_left = 0;
    gap_pct = 0;
    grant_pct = 100;
    offer_delay_min = 0;
    offer_delay_max = 0;
    drain_gap_max = 0;
    mreset_req = 1'b0;
    mreset_cycle = -1;
    periph_req = 1'b0;
    n_trunc_pulses = 0;
    n_merr_pulses = 0;
    n_wrong_markers = 0;
    n_trunc_trailers = 0;
    n_pads = 0;
    n_hits_sent = 0;
    n_events_done = 0;
    n_closed = 0;
    n_tree_events = 0;
    n_tree_splits = 0;
    for (int c = 0; c < n_col; c++) begin
      gap_until[c] = -1;
      first_empty[c] = -1;
    end

    // reset from time zero, since registers start at random values
    rst_per = 1'b1;
    bx_phase = '0;
    cfg_hit_cap = 10'd1023;
    cfg_pack_hold = 8'd20;
    cfg_tree_format = 1'b0;
    s_ev_valid = 1'b0;
    s_ev_desc = '0;
    s_ev_close = 1'b0;
    s_ev_mreset = 1'b0;
    s_hit_valid = '0;
    s_hit_data = '0;
    s_mk_valid = '0;
    s_mk_data = '0;
    m_block_ready = 1'b1;
    rst_per_until = 3;
    crossings(4);

    case (test_name)
      "empty_event":    test_empty_event();
      "one_hit":        test_one_hit();
      "column_order":   test_column_order();
      "row_delta":      test_row_delta();
      "tot_fired":      test_tot_fired();
      "windows":        test_windows();
      "hit_cap":        test_hit_cap();
      "capped_drop":    test_capped_drop();
      "back_to_back":   test_back_to_back();
      "hold":           test_hold();
      "markers":        test_markers();
      "marker_error":   test_marker_error();
      "identifiers":    test_identifiers();
      "mreset_close":   test_mreset_close();
      "mreset_trailer": test_mreset_trailer();
      "reset_periph":   test_reset_periph();
      "random":         test_random(events);
      "tree_format":    test_tree_format();
      "tree_cap":       test_tree_cap();
      "tree_mreset":    test_tree_mreset();
      "tree_col_empty": test_tree_col_empty();
      "tagged":         test_tagged();
      default:          fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
