// =============================================================================
// tb_lumi.sv : testbench of the luminosity histogram unit
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_lumi;
  import lroc_lumi_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // Ten clk_per cycles of 10 units make a crossing. Inputs change 1 unit after
  // a rising edge and outputs are sampled 4 units after it.
  localparam int PER_HALF = 5;
  localparam int PHASES = `LROC_PHASES;
  localparam int MAX_ERRORS = 20;
  localparam int HITS_MAX = `LROC_REGIONS * `LROC_NCOL_CHIP;
  // lane 0 blocks of 20.625 cycles, eight per service block
  localparam int LANE_BLOCK_X8 = 165;
  localparam int SVC_WINDOW = `LROC_SVC_WINDOW;
  // crossings of count stream generated ahead of the one sent
  localparam int LOOK = 4;
  // crossings either side of a change in which the outputs may still follow
  localparam int SETTLE = 2;
  // crossings within which an extended nibble gives its pulse
  localparam int EXT_DELAY = 3;
  // Cycles before and after a nibble's last orbit start in which the lane
  // takes no last block of a readout, which the specification lets the unit
  // count as handed over or not.
  localparam int GUARD_BEFORE = 20;
  localparam int GUARD_AFTER = 30;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                           rst_per;
  logic [    `LROC_CHIP_ID_W-1:0] chip_id;
  logic                           cfg_enable;
  logic [     `LROC_LUMI_K_W-1:0] cfg_k;
  logic                           s_cnt_valid;
  logic [`LROC_MATRIX_HITS_W-1:0] s_cnt_hits;
  logic [       `LROC_BCNT_W-1:0] s_cnt_bcnt;
  logic                           s_cnt_orbit;
  logic                           s_cnt_mreset;
  logic                           m_blk_valid;
  logic [      `LROC_BLOCK_W-1:0] m_blk_data;
  logic                           m_blk_ready;
  logic                           ext_count;
  logic [  `LROC_LH_NIBBLE_W-1:0] nibble;
  logic [                    2:0] status;

  lroc_lumi u_dut (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .chip_id     (chip_id),
      .cfg_enable  (cfg_enable),
      .cfg_k       (cfg_k),
      .s_cnt_valid (s_cnt_valid),
      .s_cnt_hits  (s_cnt_hits),
      .s_cnt_bcnt  (s_cnt_bcnt),
      .s_cnt_orbit (s_cnt_orbit),
      .s_cnt_mreset(s_cnt_mreset),
      .m_blk_valid (m_blk_valid),
      .m_blk_data  (m_blk_data),
      .m_blk_ready (m_blk_ready),
      .ext_count   (ext_count),
      .nibble      (nibble),
      .status      (status)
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
  int          valid_phase;
  int          cfg_phase;
  int          watchdog_limit;
  bit          trace;
  lumi_model   model;

  // configuration driven
  bit          set_enable;
  int          set_k;

  // count stream
  xing_t       strm_q         [$];
  int          gen_next;
  int          gen_bcnt;
  int          orbit_len;
  int          bcr_at         [int];
  int          orbit_at       [int];
  bit          mreset_at      [int];
  int          hits_at        [int];
  int          hits_zero_pct;
  int          hits_big_pct;
  int          hits_min;
  int          hits_max;
  bit          hits_bunch;
  int          bunch_hits     [BINS];

  // lane
  typedef enum int {
    RDY_ALWAYS,
    RDY_PULSE,
    RDY_HOLD,
    RDY_RANDOM,
    RDY_NEVER,
    RDY_LANE
  } rdy_e;
  rdy_e        rdy_mode;
  int          other_pct;
  int          ready_pct;
  int          stall_permille;
  int          stall_max;
  int          stall_left;
  int          lane_blocks;
  int          svc_last;
  bit          svc_open;
  bit          lane_held;
  bit          guard_on;
  int          n_guarded;

  // resets
  int          rst_until;
  bit          rst_prev;
  bit          rst_req;
  int          rst_len;
  bit          rst_first_access;
  bit          rst_enable_after;

  // checks
  bit          blk_held;
  bit [63:0]   blk_held_data;
  int          n_ext_pulses;
  int          ext_hist       [$];
  bit [2:0]    st_model_hist  [$];
  bit [2:0]    st_open_hist   [$];
  bit [2:0]    st_dut_hist    [$];
  int          nib_model_hist [$];
  int          nib_dut_hist   [$];
  int          n_status_checks;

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

  function automatic void model_errors();
    while (model.errs.size() > 0) fail(model.errs.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Count stream
  // ---------------------------------------------------------------------------
  // Crossings are made LOOK crossings ahead of the one sent, and an event of
  // crossing c must be scheduled before crossing c - 1 is made. A BCR at c
  // sets the count of c to 0 and marks c - 1 if it moved the count. A new
  // orbit length at c applies from c on and marks c - 1.
  function automatic int natural_next(int prev, int len);
    return prev >= len - 1 ? 0 : prev + 1;
  endfunction

  function automatic int draw_hits(int bcnt);
    int r;
    if (hits_bunch) return bunch_hits[bcnt];
    r = $urandom_range(0, 99);
    if (r < hits_zero_pct) return 0;
    if (r < hits_zero_pct + hits_big_pct) return $urandom_range(HITS_MAX - 200, HITS_MAX);
    return $urandom_range(hits_min, hits_max);
  endfunction

  function automatic int bcnt_of(int c);
    int len = orbit_len;
    int next;
    if (orbit_at.exists(c)) len = orbit_at[c];
    next = natural_next(gen_bcnt, len);
    if (bcr_at.exists(c)) next = 0;
    return next;
  endfunction

  function automatic void gen_one();
    xing_t x;
    int c = gen_next;
    int len_next;
    int nat;
    if (orbit_at.exists(c)) orbit_len = orbit_at[c];
    gen_bcnt = bcnt_of(c);
    if (orbit_at.exists(c)) orbit_at.delete(c);
    if (bcr_at.exists(c)) bcr_at.delete(c);
    x.bcnt = gen_bcnt;
    x.mreset = mreset_at.exists(c);
    if (x.mreset) mreset_at.delete(c);
    x.hits = x.mreset ? 0 : draw_hits(gen_bcnt);
    if (hits_at.exists(c)) begin
      x.hits = hits_at[c];
      hits_at.delete(c);
    end

    // marks of the crossing after
    len_next = orbit_at.exists(c + 1) ? orbit_at[c+1] : orbit_len;
    nat = natural_next(gen_bcnt, len_next);
    x.orbit = orbit_at.exists(c + 1) || (bcr_at.exists(c + 1) && nat != 0);
    strm_q.push_back(x);
    gen_next++;
  endfunction

  // the crossing index of strm_q[0]
  function automatic int strm_base();
    return gen_next - strm_q.size();
  endfunction

  function automatic void fill_stream(int upto);
    while (gen_next <= upto) gen_one();
  endfunction

  // Generated crossings are dropped and made again from the bunch count given.
  function automatic void restart_stream(int bcnt);
    int base = strm_base();
    while (strm_q.size() > 0 && base + strm_q.size() > now + 1) void'(strm_q.pop_back());
    gen_next = base + strm_q.size();
    gen_bcnt = bcnt == 0 ? orbit_len - 1 : bcnt - 1;
    fill_stream(now + LOOK);
  endfunction

  function automatic void sched_bcr(int c);
    hand(c > gen_next, $sformatf("stimulus: BCR at crossing %0d scheduled in time", c));
    bcr_at[c] = 1;
  endfunction

  function automatic void sched_orbit(int c, int len);
    hand(c > gen_next, $sformatf("stimulus: ORBIT at crossing %0d scheduled in time", c));
    orbit_at[c] = len;
  endfunction

  function automatic void sched_mreset(int c, int n);
    hand(c >= gen_next, $sformatf("stimulus: matrix reset at crossing %0d scheduled in time", c));
    for (int j = 0; j < n; j++) mreset_at[c+j] = 1'b1;
  endfunction

  // next crossing at or after c of the made stream with count 0, or -1
  function automatic int next_start(int c);
    for (int j = 0; j < strm_q.size(); j++)
      if (strm_base() + j >= c && strm_q[j].bcnt == 0) return strm_base() + j;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane 0 service share
  // ---------------------------------------------------------------------------
  // Block boundaries of lane 0 fall every 20.625 cycles, and a service block
  // may go at a boundary when none went in the seven before. RDY_LANE follows
  // lane 0, which holds one service block for its next slot and chooses the
  // next one when the held block goes, or at once when none is held. A register
  // or monitoring block is chosen instead in other_pct of the choices. RDY_PULSE
  // and RDY_HOLD offer each slot to the unit itself, for one cycle or until
  // taken, and give other_pct of the slots to other blocks.
  function automatic bit lane_boundary();
    return (cycle * 8) / LANE_BLOCK_X8 != ((cycle - 1) * 8) / LANE_BLOCK_X8;
  endfunction

  // The last block of a readout is not taken near an orbit start at which
  // the nibble being counted could end.
  function automatic bit guarded();
    int c;
    int v;
    if (!guard_on || !model.counting || model.pending() != 1) return 1'b0;
    if (model.orbits < (1 << model.k)) return 1'b0;
    v = model.last_start * PHASES + valid_phase;
    if (v <= cycle && cycle - v <= GUARD_AFTER) return 1'b1;
    c = next_start(now);
    while (c >= 0) begin
      v = c * PHASES + valid_phase;
      if (v >= cycle) return v - cycle <= GUARD_BEFORE;
      c = next_start(c + 1);
    end
    return 1'b0;
  endfunction

  function automatic bit lane_ready();
    bit r;
    bit b = lane_boundary();
    if (b) begin
      lane_blocks++;
      if (lane_blocks - svc_last >= SVC_WINDOW && !svc_open) begin
        if ($urandom_range(0, 99) < other_pct) svc_last = lane_blocks;
        else svc_open = 1'b1;
      end
    end
    if (rdy_mode == RDY_LANE && b && lane_held && lane_blocks - svc_last >= SVC_WINDOW) begin
      lane_held = 1'b0;
      svc_last = lane_blocks;
      if ($urandom_range(0, 99) < other_pct) lane_held = 1'b1;
    end
    if (rdy_mode == RDY_LANE && !lane_held && $urandom_range(0, 4999) < other_pct)
      lane_held = 1'b1;
    case (rdy_mode)
      RDY_LANE:   r = !lane_held;
      RDY_ALWAYS: r = 1'b1;
      RDY_NEVER:  r = 1'b0;
      RDY_PULSE:  r = svc_open && b;
      RDY_HOLD:   r = svc_open;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          r = 1'b0;
        end else if ($urandom_range(0, 999) < stall_permille) begin
          stall_left = $urandom_range(1, stall_max);
          r = 1'b0;
        end else begin
          r = $urandom_range(0, 99) < ready_pct;
        end
      end
    endcase
    // a pulse slot not taken goes to data blocks
    if (rdy_mode == RDY_PULSE && b) svc_open = 1'b0;
    if (r && guarded()) begin
      n_guarded++;
      r = 1'b0;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, once per crossing
  // ---------------------------------------------------------------------------
  // Status and nibble number are compared where the model's value held for
  // SETTLE crossings either side, and extension pulses must come within
  // EXT_DELAY crossings of the model's swap decision.
  function automatic void crossing_checks();
    int n = st_model_hist.size();
    int ext_lo;
    st_model_hist.push_back(model.status());
    st_open_hist.push_back(model.status_open());
    st_dut_hist.push_back(status);
    nib_model_hist.push_back(model.nibble_out());
    nib_dut_hist.push_back(nibble);
    ext_hist.push_back(model.ext_total);
    if (ext_hist.size() > EXT_DELAY + 1) void'(ext_hist.pop_front());
    ext_lo = ext_hist[0];
    if (n_ext_pulses > model.ext_total)
      fail($sformatf("%0d extension pulses, the model extended %0d nibbles", n_ext_pulses,
                     model.ext_total));
    else if (n_ext_pulses < ext_lo)
      fail($sformatf("%0d extension pulses, the model extended %0d nibbles %0d crossings ago",
                     n_ext_pulses, ext_lo, EXT_DELAY));

    if (n > 2 * SETTLE) begin
      int m = n - SETTLE;
      for (int b = 0; b < 3; b++) begin
        bit steady = 1'b1;
        for (int j = n - 2 * SETTLE; j <= n; j++)
          if (st_model_hist[j][b] != st_model_hist[m][b] || st_open_hist[j][b]) steady = 1'b0;
        if (steady) begin
          n_status_checks++;
          if (st_dut_hist[m][b] != st_model_hist[m][b])
            fail($sformatf("status bit %0d is %b, expected %b, %0d crossings ago", b,
                           st_dut_hist[m][b], st_model_hist[m][b], SETTLE));
        end
      end
      begin
        bit steady = 1'b1;
        for (int j = n - 2 * SETTLE; j <= n; j++)
          if (nib_model_hist[j] != nib_model_hist[m]) steady = 1'b0;
        if (steady && nib_dut_hist[m] != nib_model_hist[m])
          fail($sformatf("nibble number %0d, expected %0d, %0d crossings ago", nib_dut_hist[m],
                         nib_model_hist[m], SETTLE));
      end
      void'(st_model_hist.pop_front());
      void'(st_open_hist.pop_front());
      void'(st_dut_hist.pop_front());
      void'(nib_model_hist.pop_front());
      void'(nib_dut_hist.pop_front());
    end
  endfunction

  function automatic void clear_history();
    st_model_hist.delete();
    st_open_hist.delete();
    st_dut_hist.delete();
    nib_model_hist.delete();
    nib_dut_hist.delete();
    ext_hist.delete();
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
    bit first_after;

    @(posedge clk_per);
    #1;
    cycle++;
    phase = cycle % PHASES;
    now = cycle / PHASES;
    if (phase == 0) begin
      fill_stream(now + LOOK);
      while (strm_base() < now) void'(strm_q.pop_front());
    end
    if (rst_req) begin
      rst_req = 1'b0;
      rst_until = cycle + rst_len;
    end
    in_rst = cycle < rst_until;
    first_after = !in_rst && rst_prev;
    rst_per = in_rst;
    if (in_rst) begin
      model.reset(cycle);
      set_enable = 1'b0;
      blk_held = 1'b0;
      svc_open = 1'b0;
      lane_held = 1'b0;
      clear_history();
    end

    if (first_after && rst_enable_after) set_enable = 1'b1;

    // configuration
    cfg_enable = set_enable;
    cfg_k = set_k;
    model.config_cycle(cycle, set_enable, set_k);

    // count stream, one valid cycle per crossing
    s_cnt_valid = 1'b0;
    s_cnt_hits = 14'($urandom);
    s_cnt_bcnt = 12'($urandom);
    s_cnt_orbit = 1'($urandom);
    s_cnt_mreset = 1'($urandom);
    if (!in_rst && phase == valid_phase) begin
      xing_t x = strm_q[0];
      s_cnt_valid = 1'b1;
      s_cnt_hits = x.hits;
      s_cnt_bcnt = x.bcnt;
      s_cnt_orbit = x.orbit;
      s_cnt_mreset = x.mreset;
      model.crossing(cycle, now, x);
      if (trace && (x.orbit || x.mreset || x.bcnt == 0))
        $display("trace %0d: crossing %0d bcnt %0d hits %0d orbit %b mreset %b", cycle, now,
                 x.bcnt, x.hits, x.orbit, x.mreset);
    end

    // lane
    m_blk_ready = in_rst ? 1'($urandom) : lane_ready();
    if (first_after && rst_first_access) m_blk_ready = 1'b1;

    // -------------------------------------------------------------------------
    // Sample
    // -------------------------------------------------------------------------
    #3;
    if (rst_prev && in_rst && (m_blk_valid || ext_count))
      fail($sformatf("output active during the periphery reset: block %b, extension %b",
                     m_blk_valid, ext_count));
    rst_prev = in_rst;
    if (in_rst) return;

    // an offer stays, unchanged, until it is taken
    if (blk_held && !(m_blk_valid && m_blk_data == blk_held_data))
      fail($sformatf("block withdrawn or changed before it was taken: %s",
                     block_str(blk_held_data)));
    blk_held = m_blk_valid && !m_blk_ready;
    blk_held_data = m_blk_data;
    if (m_blk_valid && model.pending() == 0)
      fail($sformatf("block offered with no readout in progress: %s", block_str(m_blk_data)));

    if (m_blk_valid && m_blk_ready) begin
      if (trace) $display("trace %0d: block %s", cycle, block_str(m_blk_data));
      model.take(cycle, m_blk_data);
      if (rdy_mode == RDY_PULSE || rdy_mode == RDY_HOLD) begin
        svc_open = 1'b0;
        svc_last = lane_blocks;
      end
      lane_held = 1'b1;
    end
    if (ext_count) n_ext_pulses++;
    model_errors();
    if (phase == (valid_phase + 5) % PHASES) crossing_checks();

    if (cycle > watchdog_limit) begin
      fail("watchdog: cycle limit reached");
      finish_test();
    end
  endtask

  task automatic cycles(int n);
    repeat (n) cyc();
  endtask

  task automatic xings(int n);
    repeat (n * PHASES) cyc();
  endtask

  // to the start of crossing c
  task automatic run_to(int c);
    while (now < c || phase != 0) cyc();
  endtask

  // to cycle p of the current or next crossing
  task automatic to_phase(int p);
    while (phase != p) cyc();
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  // Reset of len cycles whose first cycle after it carries a count.
  task automatic periph_reset(int len = 2 * PHASES, bit access = 1'b1, bit enable_after = 1'b0);
    int end_phase = (valid_phase + PHASES - 1) % PHASES;
    while ((phase + len) % PHASES != end_phase) cyc();
    rst_req = 1'b1;
    rst_len = len;
    rst_first_access = access;
    rst_enable_after = enable_after;
    cyc();
    while (cycle < rst_until) cyc();
  endtask

  // LUMI_CTRL changes away from the valid cycle, so that each change applies
  // from the next crossing's count.
  task automatic enable(bit en);
    to_phase(cfg_phase);
    set_enable = en;
    cyc();
  endtask

  task automatic write_k(int k);
    to_phase(cfg_phase);
    set_k = k;
    cyc();
  endtask

  // to the first crossing of the model's next nibble
  task automatic wait_swap(int limit = 100000);
    int n = model.sent.size();
    int start = now;
    while (model.sent.size() == n && now - start < limit) cyc();
    hand(model.sent.size() > n, $sformatf("a nibble ended within %0d crossings", limit));
  endtask

  task automatic wait_nibbles(int n, int limit = 100000);
    repeat (n) wait_swap(limit);
  endtask

  // until the model has counted its first nibble's first crossing
  task automatic wait_counting(int limit = 20000);
    int start = now;
    while (!model.counting && now - start < limit) cyc();
    hand(model.counting, $sformatf("counting within %0d crossings", limit));
  endtask

  // until the readout in progress has been taken
  task automatic wait_readout(int limit = 200000);
    int start = now;
    while (model.pending() > 0 && now - start < limit) cyc();
    hand(model.pending() == 0, $sformatf("readout taken within %0d crossings, %0d blocks left",
                                         limit, model.pending()));
  endtask

  // until readout block b of the readout in progress is the next one
  task automatic wait_block(int left, int limit = 200000);
    int start = now;
    while (model.pending() > left && now - start < limit) cyc();
  endtask

  // Counting stops, the readout finishes at full lane speed and no further
  // block follows.
  task automatic settle();
    int blocks;
    enable(1'b0);
    rdy_mode = RDY_ALWAYS;
    wait_readout();
    blocks = model.n_blocks;
    xings(300);
    hand(model.n_blocks == blocks, "no block after the last readout");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_lumi_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    int ext_nibbles = 0;
    model_errors();
    foreach (model.sent[i]) if (model.sent[i].flags[FL_EXTENDED]) ext_nibbles++;
    hand(n_ext_pulses == model.ext_total, $sformatf(
         "%0d extension pulses for %0d extended nibbles", n_ext_pulses, model.ext_total));
    $display(
        "%s: %0d crossings, %0d hand checks, %0d status checks, %0d nibbles sent (%0d extended), %0d blocks, %0d data blocks, %0d discarded, %0d lane slots held back",
        test_name, now, hand_checks, n_status_checks, model.sent.size(), ext_nibbles,
        model.n_blocks, model.n_data, model.n_discarded, n_guarded);
    if (errors == 0 && model.n_data > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    errors = 0;
    hand_checks = 0;
    cycle = -1;
    now = 0;
    phase = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("phase=%d", valid_phase)) valid_phase = $urandom_range(0, PHASES - 1);
    cfg_phase = (valid_phase + PHASES - $urandom_range(3, 6)) % PHASES;
    trace = $test$plusargs("trace");
    watchdog_limit = 3000000;
    $display("test %s, count phase %0d, configuration phase %0d", test_name, valid_phase,
             cfg_phase);
    fork
      begin
        #(2 * PER_HALF * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    model = new();
    // every seed takes its own chip ID, 15 included
    chip_id = 4'($urandom_range(0, 15));
    model.chip_id = chip_id;
    $display("chip ID %0d", chip_id);
    set_enable = 1'b0;
    set_k = 4;
    orbit_len = 32;
    gen_next = 0;
    gen_bcnt = orbit_len - 1;
    hits_zero_pct = 20;
    hits_big_pct = 2;
    hits_min = 0;
    hits_max = 400;
    hits_bunch = 1'b0;
    rdy_mode = RDY_LANE;
    other_pct = 20;
    ready_pct = 50;
    stall_permille = 0;
    stall_max = 1;
    stall_left = 0;
    lane_blocks = 0;
    svc_last = -SVC_WINDOW;
    svc_open = 1'b0;
    lane_held = 1'b0;
    guard_on = 1'b1;
    n_guarded = 0;
    rst_prev = 1'b0;
    rst_req = 1'b0;
    rst_first_access = 1'b0;
    rst_enable_after = 1'b0;
    blk_held = 1'b0;
    n_ext_pulses = 0;
    n_status_checks = 0;

    // reset from time zero, since registers start at random values
    rst_per = 1'b1;
    cfg_enable = 1'b0;
    cfg_k = '0;
    s_cnt_valid = 1'b0;
    s_cnt_hits = '0;
    s_cnt_bcnt = '0;
    s_cnt_orbit = 1'b0;
    s_cnt_mreset = 1'b0;
    m_blk_ready = 1'b0;
    rst_until = 3 * PHASES;
    fill_stream(LOOK);
    xings(4);

    case (test_name)
      "swaps":          test_swaps();
      "extend":         test_extend();
      "saturate":       test_saturate();
      "complete_window": test_complete_window();
      "enable_readout": test_enable_readout();
      "orbit_change":   test_orbit_change();
      "orbit_full":     test_orbit_full();
      "bcr_boundary":   test_bcr_boundary();
      "mreset":         test_mreset();
      "reset_periph":   test_reset_periph();
      "long_orbit":     test_long_orbit();
      "backpressure":   test_backpressure();
      "k_values":       test_k_values();
      "random":         test_random();
      default:          fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
