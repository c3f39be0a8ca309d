// =============================================================================
// tb_trig.sv : testbench of the trigger table
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_trig;
  import lroc_trig_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge and outputs are sampled 4 units after it.
  localparam int N_COL = 4;
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  localparam int PHASES = `LROC_PHASES;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                     rst_per;
  logic                     rst_bx_per;
  logic [`LROC_PHASE_W-1:0] bx_phase;
  logic                     s_trig_valid;
  logic [  `LROC_TAG_W-1:0] s_trig_tag;
  logic                     s_req_valid;
  logic [  `LROC_TAG_W-1:0] s_req_tag;
  logic                     clear;
  logic                     ecr;
  logic                     inj_trig;
  logic [ `LROC_BCNT_W-1:0] bcnt;
  logic                     bc_err;
  logic                     desync;
  logic                     gap;
  logic [              1:0] cfg_window;
  logic                     cfg_request_mode;
  logic [             15:0] cfg_timeout;
  logic [        N_COL-1:0] col_done;
  logic [             17:0] cw_trig;
  logic                     m_ev_valid;
  logic [  `LROC_EVD_W-1:0] m_ev_desc;
  logic                     m_ev_ready;
  logic                     s_ev_done;
  logic                     s_cap_drop;
  logic                     m_ev_close;
  logic                     m_ev_mreset;
  logic                     busy;
  logic                     trig_lost;
  logic                     tag_err;
  logic                     req_err;
  logic                     timeout;
  logic [`LROC_EVCNT_W-1:0] evcnt;
  logic [  `LROC_TAG_W-1:0] next_tag;

  lroc_trig #(
      .N_COL(N_COL)
  ) u_trig (
      .clk_per         (clk_per),
      .rst_per         (rst_per),
      .rst_bx_per      (rst_bx_per),
      .bx_phase        (bx_phase),
      .s_trig_valid    (s_trig_valid),
      .s_trig_tag      (s_trig_tag),
      .s_trig_first    (1'b0),
      .s_req_valid     (s_req_valid),
      .s_req_tag       (s_req_tag),
      .clear           (clear),
      .ecr             (ecr),
      .inj_trig        (inj_trig),
      .bcnt            (bcnt),
      .bc_err          (bc_err),
      .desync          (desync),
      .gap             (gap),
      .cfg_window      (cfg_window),
      .cfg_request_mode(cfg_request_mode),
      .cfg_timeout     (cfg_timeout),
      .col_done        (col_done),
      .cw_trig         (cw_trig),
      .m_ev_valid      (m_ev_valid),
      .m_ev_desc       (m_ev_desc),
      .m_ev_ready      (m_ev_ready),
      .s_ev_done       (s_ev_done),
      .s_cap_drop      (s_cap_drop),
      .m_ev_close      (m_ev_close),
      .m_ev_mreset     (m_ev_mreset),
      .busy            (busy),
      .trig_lost       (trig_lost),
      .tag_err         (tag_err),
      .req_err         (req_err),
      .timeout         (timeout),
      .evcnt           (evcnt),
      .next_tag        (next_tag)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  trig_model          model;
  string              test_name;
  int unsigned        seed;
  int                 errors;
  int                 hand_checks;
  int                 now;
  int                 cycle;
  int                 watchdog_limit;
  bit                 trace;

  // commands of the next crossing, one-shot
  bit                 do_trig;
  bit          [ 5:0] do_trig_tag;
  bit                 do_inj;
  bit                 do_req;
  bit          [ 5:0] do_req_tag;
  bit                 do_clear;
  bit                 do_ecr;
  bit                 do_bc_err;
  int                 last_frame;

  // levels and settings as driven
  bit          [ 1:0] set_window;
  bit                 set_mode;
  bit          [15:0] set_timeout;
  bit                 lvl_desync;
  bit                 lvl_gap;
  bit                 rst_per_sched    [int];
  bit                 rst_bx_sched     [int];
  bit          [11:0] bcnt_hist        [int];

  // matrix emulation
  int                 entries          [N_COL][TAGS];
  bit                 dr_active        [N_COL];
  bit          [ 5:0] dr_tag           [N_COL];
  int                 dr_extra         [N_COL];
  int                 mk_queue         [N_COL][$];
  bit                 mk_now           [N_COL];
  bit                 mk_prev          [N_COL];
  bit                 drained          [TAGS];
  bit          [17:0] cw_prev;
  int                 hits_fixed;
  int                 hits_max;
  int                 extra_max;
  int                 col_extra        [N_COL];
  int                 hold_until       [N_COL];
  int                 n_hits;

  // builder emulation
  int                 ready_pct;
  bit                 bld_active;
  bit          [ 5:0] bld_tag;
  int                 bld_col;
  int                 bld_done_at;
  bit                 bld_closed;
  bit                 bld_cap_sent;
  int                 cap_pct;
  int                 cap_at;
  int                 done_delay_max;
  int                 bld_step;
  bit                 bld_hold;

  // per crossing samples
  obs_t               obs;
  offer_t             offers           [$];
  bit          [57:0] taken_desc       [$];
  int                 n_close;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("MISMATCH [%s] crossing %0d: %s", test_name, now, msg);
  endfunction

  function automatic void hand(bit ok, string msg);
    hand_checks++;
    if (!ok) fail({"expectation: ", msg});
  endfunction

  function automatic void model_errors();
    while (model.errs.size() > 0) fail(model.errs.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix emulation, once per crossing at phase 0
  // ---------------------------------------------------------------------------
  function automatic int draw_hits();
    if (hits_fixed >= 0) return hits_fixed;
    return $urandom_range(0, hits_max);
  endfunction

  function automatic void matrix_crossing(bit in_reset);
    bit [2:0] op;
    bit [5:0] op_tag;
    op = cw_prev[11:9];
    op_tag = cw_prev[17:12];
    for (int c = 0; c < N_COL; c++) begin
      mk_prev[c] = mk_now[c] && !in_reset;
      mk_now[c]  = 1'b0;
    end
    if (in_reset) begin
      for (int c = 0; c < N_COL; c++) begin
        foreach (entries[c][t]) entries[c][t] = 0;
        dr_active[c] = 1'b0;
        mk_queue[c].delete();
      end
      foreach (drained[t]) drained[t] = 1'b0;
      return;
    end

    // tag-bus word written in the previous crossing
    if (cw_prev[0]) begin
      bit [5:0] tag = cw_prev[6:1];
      if (cw_prev[8:7] == 0) begin
        for (int c = 0; c < N_COL; c++)
        if (entries[c][tag] != 0 || (dr_active[c] && dr_tag[c] == tag))
          fail($sformatf("entries of an older event with tag %0d join a new window", tag));
        drained[tag] = 1'b0;
      end else if (drained[tag]) begin
        fail($sformatf("tag-bus word offset %0d for tag %0d after its drain", cw_prev[8:7], tag));
      end
      for (int c = 0; c < N_COL; c++) begin
        int k = draw_hits();
        entries[c][tag] += k;
        n_hits += k;
      end
    end

    // tag operation written in the previous crossing
    case (op)
      OP_DRAIN: begin
        drained[op_tag] = 1'b1;
        for (int c = 0; c < N_COL; c++) begin
          if (dr_active[c]) fail($sformatf("drain of tag %0d while column %0d drains", op_tag, c));
          dr_active[c] = 1'b1;
          dr_tag[c] = op_tag;
          dr_extra[c] = col_extra[c] >= 0 ? col_extra[c] : $urandom_range(0, extra_max);
        end
      end
      OP_DROP_ONE: for (int c = 0; c < N_COL; c++) entries[c][op_tag] = 0;
      OP_DROP_ALL_BUT, OP_DROP_ALL: begin
        for (int c = 0; c < N_COL; c++) begin
          if (dr_active[c] && entries[c][dr_tag[c]] != 0 &&
              (op == OP_DROP_ALL || dr_tag[c] != op_tag))
            fail($sformatf("clear drops entries of tag %0d while it drains", dr_tag[c]));
          for (int t = 0; t < TAGS; t++)
          if (op == OP_DROP_ALL || t != op_tag) entries[c][t] = 0;
        end
      end
      default: ;
    endcase

    // grants and end markers
    for (int c = 0; c < N_COL; c++) begin
      if (!dr_active[c] || now < hold_until[c]) continue;
      if (entries[c][dr_tag[c]] > 0) entries[c][dr_tag[c]]--;
      else if (dr_extra[c] > 0) dr_extra[c]--;
      else begin
        mk_queue[c].push_back(dr_tag[c]);
        mk_now[c] = 1'b1;
        dr_active[c] = 1'b0;
      end
    end
  endfunction

  // no entry holds the tag of a Free slot unless a drop for it is written
  function automatic void check_free_entries();
    bit [2:0] op;
    bit [5:0] op_tag;
    op = cw_trig[11:9];
    op_tag = cw_trig[17:12];
    for (int t = 0; t < TAGS; t++) begin
      bit held = 1'b0;
      for (int c = 0; c < N_COL; c++) if (entries[c][t] != 0) held = 1'b1;
      if (!held || model.st[t] != FREE) continue;
      if (op == OP_DROP_ALL || (op == OP_DROP_ALL_BUT && op_tag != t) ||
          (op == OP_DROP_ONE && op_tag == t))
        continue;
      fail($sformatf("entries hold tag %0d of a Free slot and no drop is written", t));
    end
  endfunction

  function automatic void matrix_reset();
    for (int c = 0; c < N_COL; c++) begin
      foreach (entries[c][t]) entries[c][t] = 0;
      dr_active[c] = 1'b0;
      mk_queue[c].delete();
      mk_now[c]  = 1'b0;
      mk_prev[c] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Builder emulation
  // ---------------------------------------------------------------------------
  // A slow builder (bld_step above 1) reads one column per call.
  function automatic void builder_markers();
    if (!bld_active || bld_closed) return;
    while (bld_col < N_COL && mk_queue[bld_col].size() > 0) begin
      int t = mk_queue[bld_col].pop_front();
      if (t != bld_tag)
        fail($sformatf("column %0d end marker of tag %0d while building tag %0d", bld_col, t,
                       bld_tag));
      bld_col++;
      if (bld_step > 1) break;
    end
    if (bld_col == N_COL && bld_done_at < 0)
      bld_done_at = cycle + 1 + $urandom_range(0, done_delay_max);
  endfunction

  // ---------------------------------------------------------------------------
  // One crossing of ten cycles
  // ---------------------------------------------------------------------------
  // The crossing runs in its own process, which the test thread starts by
  // setting 'go' and which clears it when the crossing is over. Calling one
  // process keeps the crossing out of every test, as Verilator inlines tasks.
  bit go;

  initial begin
    go = 1'b0;
    forever begin
      wait (go);
      one_crossing();
      go = 1'b0;
    end
  end

  task automatic xing();
    go = 1'b1;
    wait (!go);
  endtask

  task automatic one_crossing();
    bit in_rst_per;
    bit in_rst_bx;
    bit [11:0] bc_value;
    obs = '{default: 0};
    offers.delete();
    in_rst_per = rst_per_sched.exists(now);
    in_rst_bx = rst_bx_sched.exists(now);
    obs.n = now;
    obs.rst_per = in_rst_per;
    obs.rst_bx = in_rst_bx;
    obs.rst_bx_next = rst_bx_sched.exists(now + 1) || rst_per_sched.exists(now + 1);
    for (int p = 0; p < PHASES; p++) begin
      @(posedge clk_per);
      #1;
      cycle++;
      bx_phase = p;
      s_trig_valid = 1'b0;
      s_req_valid = 1'b0;
      clear = 1'b0;
      ecr = 1'b0;
      inj_trig = 1'b0;
      bc_err = 1'b0;
      s_ev_done = 1'b0;
      s_cap_drop = 1'b0;

      if (p == 0) begin
        rst_per = in_rst_per;
        rst_bx_per = in_rst_bx;
        if (in_rst_per) begin
          bld_active = 1'b0;
          bld_done_at = -1;
        end
        // the builder sees end markers from the crossing after they are written
        if (now % bld_step == 0) builder_markers();
        matrix_crossing(in_rst_per || in_rst_bx);
        for (int c = 0; c < N_COL; c++) col_done[c] = mk_prev[c];
        bc_value = $urandom;
        bcnt = bc_value;
        bcnt_hist[now] = bc_value;
        desync = lvl_desync;
        gap = lvl_gap;
      end
      if (p == `LROC_PHASE_CMD) begin
        s_trig_valid = do_trig;
        s_trig_tag = do_trig_tag;
        inj_trig = do_inj;
        s_req_valid = do_req;
        s_req_tag = do_req_tag;
        clear = do_clear;
        ecr = do_ecr;
        bc_err = do_bc_err;
        cfg_window = set_window;
        cfg_request_mode = set_mode;
        cfg_timeout = set_timeout;
      end

      // builder side of this cycle
      if (bld_active && cycle == bld_done_at) begin
        s_ev_done = 1'b1;
        if (trace) $display("trace %0d: event done in phase %0d", now, p);
        bld_active = 1'b0;
        bld_done_at = -1;
        obs.ev_done++;
      end
      if (bld_active && !bld_closed && !bld_cap_sent && p >= 1 && p <= 5 &&
          ((cap_at == now) || (cap_at < 0 && $urandom_range(0, 999) < cap_pct))) begin
        s_cap_drop = 1'b1;
        bld_cap_sent = 1'b1;
        if (trace) $display("trace %0d: cap drop in phase %0d", now, p);
        obs.cap_drop++;
        obs.cap_tag = bld_tag;
      end
      m_ev_ready = !bld_active && !s_ev_done && !bld_hold && !in_rst_bx && !in_rst_per &&
          $urandom_range(0, 99) < ready_pct;

      #3;
      if (s_ev_done) obs.mreset_at_done = m_ev_mreset;
      if (trig_lost) obs.lost_cnt++;
      if (tag_err) obs.tagerr_cnt++;
      if (req_err) obs.reqerr_cnt++;
      if (timeout) obs.timeout_cnt++;
      if (p == 5) obs.busy = busy;
      if (m_ev_close && !in_rst_per) begin
        obs.close++;
        n_close++;
        if (bld_active && !bld_closed) begin
          bld_closed  = 1'b1;
          bld_done_at = cycle + 1 + $urandom_range(0, 4);
        end
      end
      if (m_ev_valid && !in_rst_per) begin
        offer_t o;
        o.desc = m_ev_desc;
        o.phase = p;
        o.taken = m_ev_ready;
        offers.push_back(o);
        if (m_ev_ready) begin
          bld_active = 1'b1;
          bld_tag = m_ev_desc[13:8];
          bld_col = 0;
          bld_done_at = -1;
          bld_closed = 1'b0;
          bld_cap_sent = 1'b0;
          taken_desc.push_back(m_ev_desc);
          if (trace) $display("trace %0d: tag %0d taken in phase %0d", now, bld_tag, p);
        end
      end
      if (p == PHASES - 1) begin
        obs.cw = cw_trig;
        obs.next_tag = next_tag;
        obs.evcnt = evcnt;
      end
    end

    obs.trig = do_trig;
    obs.trig_tag = do_trig_tag;
    obs.inj = do_inj;
    obs.req = do_req;
    obs.req_tag = do_req_tag;
    obs.clear = do_clear;
    obs.ecr = do_ecr;
    obs.bc_err = do_bc_err;
    obs.desync = lvl_desync;
    obs.gap = lvl_gap;
    obs.window = set_window;
    obs.mode = set_mode;
    obs.timeout = set_timeout;
    for (int c = 0; c < N_COL; c++) obs.done[c] = col_done[c];
    if (trace)
      $display(
          "trace %0d: rst %b%b trig %b/%0d inj %b req %b/%0d clr %b done %b cw v%b t%0d o%0d op%0d/%0d busy %b nt %0d offers %0d",
          now, in_rst_per, in_rst_bx, do_trig, do_trig_tag, do_inj, do_req, do_req_tag, do_clear,
          col_done, obs.cw[0], obs.cw[6:1], obs.cw[8:7], obs.cw[11:9], obs.cw[17:12], obs.busy,
          obs.next_tag, offers.size());
    model.step(obs, offers);
    if (in_rst_per) begin
      matrix_reset();
      foreach (drained[t]) drained[t] = 1'b0;
    end else check_free_entries();
    model_errors();
    cw_prev = in_rst_per ? 18'd0 : obs.cw;

    do_trig = 1'b0;
    do_inj = 1'b0;
    do_req = 1'b0;
    do_clear = 1'b0;
    do_ecr = 1'b0;
    do_bc_err = 1'b0;
    now++;
    if (now > watchdog_limit) begin
      fail("watchdog: crossing limit reached");
      finish_test();
    end
  endtask

  task automatic tick(int n = 1);
    repeat (n) xing();
  endtask

  task automatic run_to(int c);
    while (now < c) xing();
  endtask

  // ---------------------------------------------------------------------------
  // Command helpers, as the command decoder releases them
  // ---------------------------------------------------------------------------
  // Commands come from 16-bit frames, so two of them take effect at least four
  // crossings apart, and the triggers of one frame fill four crossings.
  task automatic frame_slot();
    while (now < last_frame + 4) xing();
    last_frame = now;
  endtask

  // trigger frame with a pattern (bit 3 first) and the tag of its first trigger
  task automatic trig_frame(bit [3:0] pattern, int tag = -1);
    bit [5:0] t;
    frame_slot();
    t = tag < 0 ? model.next_tag : tag;
    for (int i = 3; i >= 0; i--) begin
      if (pattern[i]) begin
        do_trig = 1'b1;
        do_trig_tag = t;
        t++;
      end
      xing();
    end
  endtask

  task automatic trig_one(int tag = -1);
    trig_frame(4'b1000, tag);
  endtask

  task automatic request(bit [5:0] tag);
    frame_slot();
    do_req = 1'b1;
    do_req_tag = tag;
    xing();
  endtask

  task automatic clear_cmd();
    frame_slot();
    do_clear = 1'b1;
    xing();
  endtask

  task automatic ecr_cmd();
    frame_slot();
    do_ecr = 1'b1;
    xing();
  endtask

  // the next command frame takes effect in crossing c
  task automatic at_crossing(int c);
    if (c < last_frame + 4) fail($sformatf("stimulus: frame at %0d too close to %0d", c, last_frame));
    run_to(c);
    last_frame = c;
  endtask

  // wait until the table is empty and the builder idle
  task automatic settle(int max_cross = 3000);
    for (int k = 0; k < max_cross; k++) begin
      if (model.quiet() && !bld_active) break;
      xing();
    end
    hand(model.quiet() && !bld_active, $sformatf(
         "table empty at the end, %0d slots in use", model.in_use()));
    tick(4);
  endtask

  task automatic periph_reset(int len = 2);
    for (int k = 0; k < len; k++) rst_per_sched[now+k] = 1'b1;
    tick(len);
  endtask

  // matrix reset of crossings c to c + len - 1
  function automatic void matrix_reset_at(int c, int len = 2);
    for (int k = 0; k < len; k++) rst_bx_sched[c+k] = 1'b1;
  endfunction

  task automatic start_up(bit mode, bit [1:0] window, bit [15:0] timeout_value);
    set_mode = mode;
    set_window = window;
    set_timeout = timeout_value;
    periph_reset(3);
    tick(2);
  endtask

  function automatic int taken_count();
    return taken_desc.size();
  endfunction

  function automatic bit was_emitted(bit [5:0] tag, int from);
    for (int i = from; i < taken_desc.size(); i++) if (taken_desc[i][13:8] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_trig_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    int lag;
    model.final_pulses();
    model_errors();

    // The documents do not say in which crossing the table samples bcnt, so one
    // fixed lag of zero to two crossings after release must fit every event.
    lag = -1;
    for (int d = 0; d <= 2 && lag < 0; d++) begin
      bit ok = 1'b1;
      foreach (model.taken[i]) begin
        int x = model.taken[i].rel - d;
        if (bcnt_hist.exists(x) && bcnt_hist[x] != model.taken[i].desc[25:14]) ok = 1'b0;
      end
      if (ok) lag = d;
    end
    if (lag < 0) fail("descriptor bunch counts match bcnt at no fixed lag");
    $display(
        "%s: %0d crossings, %0d hand checks, %0d accepted, %0d lost, %0d emitted, %0d drains, %0d drops, %0d timeouts, %0d request errors, %0d clears, %0d closes, %0d busy crossings, %0d hits, bcnt lag %0d",
        test_name, now, hand_checks, model.n_accepted, model.n_lost, model.n_emitted,
        model.n_drains, model.n_drops, model.n_timeouts, model.n_reqerr, model.n_clears, n_close,
        model.n_busy, n_hits, lag);
    if (errors == 0 && now > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int cycles;
    errors = 0;
    hand_checks = 0;
    now = 0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("crossings=%d", cycles)) cycles = 10000;
    trace = $test$plusargs("trace");
    watchdog_limit = cycles + 20000;
    model = new(N_COL);
    $display("test %s", test_name);
    fork
      begin
        #(100 * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    do_trig = 1'b0;
    do_inj = 1'b0;
    do_req = 1'b0;
    do_clear = 1'b0;
    do_ecr = 1'b0;
    do_bc_err = 1'b0;
    last_frame = -10;
    set_window = 2'd0;
    set_mode = 1'b0;
    set_timeout = 16'd0;
    lvl_desync = 1'b0;
    lvl_gap = 1'b0;
    hits_fixed = -1;
    hits_max = 2;
    extra_max = 2;
    for (int c = 0; c < N_COL; c++) begin
      col_extra[c]  = -1;
      hold_until[c] = 0;
      mk_now[c]     = 1'b0;
      mk_prev[c]    = 1'b0;
      dr_active[c]  = 1'b0;
      foreach (entries[c][t]) entries[c][t] = 0;
    end
    foreach (drained[t]) drained[t] = 1'b0;
    cw_prev = '0;
    ready_pct = 100;
    bld_active = 1'b0;
    bld_done_at = -1;
    bld_closed = 1'b0;
    bld_hold = 1'b0;
    cap_pct = 0;
    cap_at = -1;
    done_delay_max = 6;
    bld_step = 1;
    n_close = 0;
    n_hits = 0;

    // reset from time zero, since registers start at random values
    rst_per = 1'b1;
    rst_bx_per = 1'b1;
    bx_phase = 4'd0;
    s_trig_valid = 1'b0;
    s_trig_tag = '0;
    s_req_valid = 1'b0;
    s_req_tag = '0;
    clear = 1'b0;
    ecr = 1'b0;
    inj_trig = 1'b0;
    bcnt = '0;
    bc_err = 1'b0;
    desync = 1'b0;
    gap = 1'b0;
    cfg_window = '0;
    cfg_request_mode = 1'b0;
    cfg_timeout = '0;
    col_done = '0;
    m_ev_ready = 1'b0;
    s_ev_done = 1'b0;
    s_cap_drop = 1'b0;
    rst_per_sched[0] = 1'b1;
    rst_per_sched[1] = 1'b1;
    case (test_name)
      "window_stages":     test_window_stages();
      "early_drain_reset": test_early_drain_reset();
      "clear_before_drain": test_clear_before_drain();
      "cap_after_drain":   test_cap_after_drain();
      "clear_entries":     test_clear_entries();
      "request_window":    test_request_window();
      "request_timeout":   test_request_timeout();
      "wrap_stale":        test_wrap_stale();
      "wrap_full":         test_wrap_full();
      "clear_window":      test_clear_window();
      "cap_then_event":    test_cap_then_event();
      "matrix_reset":      test_matrix_reset();
      "clear_drain_start": test_clear_drain_start();
      "reset_periph":      test_reset_periph();
      "tag_error":         test_tag_error();
      "inject_meet":       test_inject_meet();
      "timeout_write":     test_timeout_write();
      "timeout_hold":      test_timeout_hold();
      "random":            test_random(cycles);
      default:             fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
