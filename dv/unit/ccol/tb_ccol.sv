// =============================================================================
// tb_ccol.sv : testbench of one core column with its end-of-column FIFO
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_ccol;
  import lroc_region_model_pkg::*;
  import lroc_ccol_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // One crossing is 100 time units and ten clk_per cycles. The control word
  // changes at phase 9, inside the window after the periphery writes it at the end of phase 7.
  localparam int BX_HALF = 50;
  localparam int PER_HALF = 5;
  localparam int CW_AT = 91;
  localparam int SAMPLE_AT = 95;
  localparam int MAX_ERRORS = 20;
  localparam int MAX_DELAY = 8;
  // column count of the regions' crossing x in crossing x + 2
  localparam int HIT_SUM_DELAY = 2;
  localparam int FIFO_WORDS = `LROC_EOC_HIT_DEPTH;

  logic clk_bx;
  logic clk_per;

  initial begin
    clk_bx = 1'b0;
    forever #(BX_HALF) clk_bx = ~clk_bx;
  end

  // both clocks rise together every crossing, the first time at 10
  initial begin
    clk_per = 1'b0;
    #(2 * PER_HALF);
    forever begin
      clk_per = 1'b1;
      #(PER_HALF);
      clk_per = 1'b0;
      #(PER_HALF);
    end
  end

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                                      rst_bx;
  logic                                      rst_any_bx;
  logic                                      rst_any_per;
  logic [                  `LROC_CCOL_W-1:0] col_index;
  logic [             `LROC_PIX_PER_COL-1:0] disc_i;
  logic [             `LROC_PIX_PER_COL-1:0] inj_o;
  logic [`LROC_PIX_PER_COL*`LROC_TRIM_W-1:0] trim_o;
  logic                                      inj_pulse;
  logic [                    `LROC_CW_W-1:0] cw_i;
  logic [                 `LROC_STAMP_W-1:0] latency_eff;
  logic                                      col_masked;
  logic                                      hit_valid;
  logic [              `LROC_HIT_WORD_W-1:0] hit_data;
  logic                                      hit_ready;
  logic                                      mk_valid;
  logic [                `LROC_MARKER_W-1:0] mk_data;
  logic                                      mk_ready;
  logic                                      done;
  logic [              `LROC_COL_LOSS_W-1:0] loss_sum;
  logic [              `LROC_COL_HITS_W-1:0] hit_sum;
  logic                                      stall;
  logic                                      rvalid;
  logic [                 `LROC_RDATA_W-1:0] rdata;
  logic                                      m_hit_valid;
  logic [              `LROC_HIT_WORD_W-1:0] m_hit_data;
  logic                                      m_hit_ready;
  logic                                      m_mk_valid;
  logic [                `LROC_MARKER_W-1:0] m_mk_data;
  logic                                      m_mk_ready;

  lroc_ccol u_ccol (
      .clk_bx     (clk_bx),
      .rst_bx     (rst_bx),
      .rst_any_bx (rst_any_bx),
      .col_index  (col_index),
      .disc_i     (disc_i),
      .inj_o      (inj_o),
      .trim_o     (trim_o),
      .inj_pulse  (inj_pulse),
      .cw_i       (cw_i),
      .latency_eff(latency_eff),
      .col_masked (col_masked),
      .m_hit_valid(hit_valid),
      .m_hit_data (hit_data),
      .m_hit_ready(hit_ready),
      .m_mk_valid (mk_valid),
      .m_mk_data  (mk_data),
      .m_mk_ready (mk_ready),
      .done       (done),
      .loss_sum   (loss_sum),
      .hit_sum    (hit_sum),
      .stall      (stall),
      .rvalid     (rvalid),
      .rdata      (rdata)
  );

  lroc_eoc u_eoc (
      .clk_bx     (clk_bx),
      .clk_per    (clk_per),
      .rst_any_bx (rst_any_bx),
      .rst_any_per(rst_any_per),
      .s_hit_valid(hit_valid),
      .s_hit_data (hit_data),
      .s_hit_ready(hit_ready),
      .s_mk_valid (mk_valid),
      .s_mk_data  (mk_data),
      .s_mk_ready (mk_ready),
      .m_hit_valid(m_hit_valid),
      .m_hit_data (m_hit_data),
      .m_hit_ready(m_hit_ready),
      .m_mk_valid (m_mk_valid),
      .m_mk_data  (m_mk_data),
      .m_mk_ready (m_mk_ready)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  ccol_model          model;
  string              test_name;
  int unsigned        seed;
  int                 errors;
  int                 hand_checks;
  int                 now;
  int                 watchdog_limit;
  bit                 checking;

  // settings as driven, and as seen by the crossing being evaluated
  bit          [ 8:0] lat_next;
  bit          [ 8:0] lat_eval;
  bit                 mask_next;
  bit                 mask_eval;
  cw_t                cw_next;
  cw_t                cw_eval;
  cw_t                cw_sched         [int];

  // resets of the next crossing
  bit                 rst_matrix;
  bit                 rst_any;

  // discriminators: crossings left high, and crossings forced low
  int                 high_left        [COL_PIXELS];
  int                 low_hold         [COL_PIXELS];
  bit                 pulses_active;

  // reader of the clk_per side
  int                 hit_ready_pct;
  int                 mk_ready_pct;
  bit                 prev_hit_stuck;
  bit                 prev_mk_stuck;
  bit          [31:0] prev_hit_data;
  bit          [31:0] prev_mk_data;
  word_t              popped_hits      [         $];
  word_t              popped_marks     [         $];
  int                 pops;
  bit                 inj_mode;
  bit                 inj_full;

  // series per crossing
  int                 dut_loss         [int];
  int                 exp_loss_lo      [int];
  int                 exp_loss_hi      [int];
  bit                 dut_grant        [int];
  bit                 exp_grant        [int];
  int                 dut_hits         [int];
  int                 exp_hits         [int];
  bit                 excluded         [int];
  bit                 grant_series_on;
  bit                 allow_stall;
  int                 hit_writes;
  int                 stall_crossings;
  int                 fill_recent      [         3];
  int                 first_stall_fill;
  int                 done_count;
  bit                 mk_written_prev;
  bit                 exp_rvalid;
  bit                 exp_rdata_known;
  bit          [ 8:0] exp_rdata;
  bit                 trim_dirty;
  bit                 trace;
  int                 cfg_hold;

  // statistics
  int                 n_drains;
  int                 n_drops;
  int                 n_reloads;
  int                 n_resets;
  int                 n_reads;
  int                 n_writes;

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

  // ---------------------------------------------------------------------------
  // Reader of the end-of-column FIFO
  // ---------------------------------------------------------------------------
  // Sampled in the middle of the clk_per cycle, so a transfer is counted at
  // the edge that follows; ready changes just after each edge.
  bit prev_in_reset;

  always @(negedge clk_per) begin
    bit in_reset;
    in_reset = rst_any_per || rst_any_bx;
    if (checking) begin
      if (in_reset && prev_in_reset && (m_hit_valid || m_mk_valid))
        fail("FIFO shows data during reset");
      if (!in_reset && prev_hit_stuck && (!m_hit_valid || m_hit_data !== prev_hit_data))
        fail("hit word withdrawn or changed before it was taken");
      if (!in_reset && prev_mk_stuck && (!m_mk_valid || m_mk_data !== prev_mk_data))
        fail("marker withdrawn or changed before it was taken");
      if (m_hit_valid && m_hit_ready && !in_reset) take_hit(m_hit_data);
      if (m_mk_valid && m_mk_ready && !in_reset) take_marker(m_mk_data);
    end
    prev_hit_stuck = m_hit_valid && !m_hit_ready && !in_reset;
    prev_mk_stuck  = m_mk_valid && !m_mk_ready && !in_reset;
    prev_hit_data  = m_hit_data;
    prev_mk_data   = m_mk_data;
    prev_in_reset  = in_reset;
  end

  always @(posedge clk_per) begin
    #1;
    m_hit_ready = $urandom_range(0, 99) < hit_ready_pct;
    m_mk_ready  = $urandom_range(0, 99) < mk_ready_pct;
    if (inj_mode) begin
      inj_pulse = $urandom_range(0, 1);
      #1;
      if (checking && cfg_hold == 0 && (inj_full || $urandom_range(0, 15) == 0)) begin
        for (int c = 0; c < PIXCOLS; c++)
        for (int row = 0; row < PIXROWS; row++)
        if (inj_o[bit_of(c, row)] !== (inj_pulse & model.inj_enable(c, row)))
          fail($sformatf("inj_o of pixel column %0d row %0d", c, row));
      end
    end
  end

  function automatic void take_hit(bit [31:0] w);
    word_t got;
    got.word = w;
    got.care = '1;
    got.crossing = now;
    if (model.hits_q.size() == 0) begin
      fail($sformatf("unexpected hit word %h", w));
      return;
    end
    if (((w ^ model.hits_q[0].word) & model.hits_q[0].care) != 0)
      fail($sformatf(
           "hit word %h, expected %h under care %h (granted in crossing %0d)",
           w,
           model.hits_q[0].word,
           model.hits_q[0].care,
           model.hits_q[0].crossing
           ));
    void'(model.hits_q.pop_front());
    popped_hits.push_back(got);
    pops++;
  endfunction

  function automatic void take_marker(bit [31:0] w);
    word_t got;
    got.word = w;
    got.care = '1;
    got.crossing = now;
    if (model.marks_q.size() == 0) begin
      fail($sformatf("unexpected marker %h", w));
      return;
    end
    if (((w ^ model.marks_q[0].word) & model.marks_q[0].care) != 0)
      fail($sformatf(
           "marker %h (tag %0d hits %0d dropped %0d), expected tag %0d hits %0d dropped %0d",
           w,
           w[31:26],
           w[25:14],
           w[13:2],
           model.marks_q[0].word[31:26],
           model.marks_q[0].word[25:14],
           model.marks_q[0].word[13:2]
           ));
    void'(model.marks_q.pop_front());
    popped_marks.push_back(got);
  endfunction

  // ---------------------------------------------------------------------------
  // One crossing
  // ---------------------------------------------------------------------------
  function automatic cw_t idle_cw();
    cw_t c;
    c = '{default: '0};
    return c;
  endfunction

  function automatic bit [COL_PIXELS-1:0] disc_value();
    bit [COL_PIXELS-1:0] d;
    pulses_active = 1'b0;
    for (int i = 0; i < COL_PIXELS; i++) begin
      if (low_hold[i] > 0) begin
        low_hold[i]--;
        high_left[i] = 0;
      end
      d[i] = high_left[i] > 0;
      if (high_left[i] > 0) begin
        high_left[i]--;
        pulses_active = 1'b1;
      end
    end
    return d;
  endfunction

  function automatic void check_trim();
    for (int c = 0; c < PIXCOLS; c++)
    for (int row = 0; row < PIXROWS; row++)
    if (trim_o[5*bit_of(c, row)+:5] !== model.trim(c, row)) begin
      fail($sformatf(
           "trim_o of pixel column %0d row %0d is %0d, expected %0d",
           c,
           row,
           trim_o[5*bit_of(
               c, row
           )+:5],
           model.trim(
               c, row
           )
           ));
      return;
    end
  endfunction

  // One crossing. The test thread sets 'go' 1 unit after the edge that starts
  // the crossing and waits until it is cleared 1 unit after the next edge. The
  // control word taken from cw_next is evaluated in the next crossing.
  bit go;

  initial begin
    go = 1'b0;
    forever begin
      int                  d;
      bit [COL_PIXELS-1:0] dv;
      bit                  hit_hs;
      bit                  mk_hs;
      bit                  in_reset;
      int                  fill_max;

      wait (go);
      rst_bx = rst_matrix;
      rst_any_bx = rst_any;
      rst_any_per = rst_any;
      in_reset = rst_any;
      if (rst_any) hit_writes = pops;
      dv = disc_value();
      d  = 1 + $urandom_range(0, 80);
      #(d);
      disc_i = dv;
      #(CW_AT - 1 - d);
      if (cw_sched.exists(now + 1)) begin
        cw_next = cw_sched[now+1];
        cw_sched.delete(now + 1);
      end
      cw_i = pack_cw(cw_next);
      col_masked = mask_next;
      latency_eff = lat_next;
      #(SAMPLE_AT - CW_AT);

      // outputs of this crossing
      hit_hs = hit_valid && hit_ready;
      mk_hs  = mk_valid && mk_ready;
      if (checking) begin
        if (in_reset && (hit_hs || mk_hs)) fail("FIFO takes a word during reset");
        if (!in_reset && done !== mk_written_prev)
          fail($sformatf(
               "done is %b, marker written in the previous crossing %b", done, mk_written_prev));
        if (!in_reset && rvalid !== exp_rvalid)
          fail($sformatf("rvalid %b, expected %b", rvalid, exp_rvalid));
        else if (!in_reset && exp_rvalid && exp_rdata_known && rdata !== exp_rdata)
          fail($sformatf("rdata %h, expected %h", rdata, exp_rdata));
        // the column may see the fill level up to two crossings late
        if (stall) begin
          fill_max = hit_writes - pops;
          foreach (fill_recent[k]) if (fill_recent[k] > fill_max) fill_max = fill_recent[k];
          if (stall_crossings == 0) first_stall_fill = hit_writes - pops;
          stall_crossings++;
          if (!allow_stall) fail("stall without a full FIFO");
          else if (fill_max < FIFO_WORDS - 4)
            fail($sformatf(
                 "stall with %0d words in the FIFO, at most %0d in the two crossings before",
                 hit_writes - pops,
                 fill_max
                 ));
        end
        if (cfg_hold == 0 && (trim_dirty || now % 16 == 0)) check_trim();
      end
      trim_dirty = cw_eval.cfg_op inside {CFG_WR_PIXEL, CFG_WR_CCOL, CFG_WR_MATRIX};

      // The column base may pass its reset to the regions a crossing late, so
      // the pixel outputs are not compared until two crossings after a reset.
      if (in_reset) cfg_hold = 2;
      else if (cfg_hold > 0) cfg_hold--;
      fill_recent[2] = fill_recent[1];
      fill_recent[1] = fill_recent[0];
      fill_recent[0] = hit_writes - pops;
      if (hit_hs) hit_writes++;
      if (done) done_count++;
      mk_written_prev = mk_hs;
      dut_loss[now]   = loss_sum;
      dut_grant[now]  = hit_hs;
      dut_hits[now]   = hit_sum;
      if (in_reset || !checking) excluded[now] = 1'b1;

      if (trace)
        $display(
            "trace %0d: rst %b%b cw %h mask %b loss %0d done %b stall %b rvalid %b",
            now,
            rst_matrix,
            rst_any,
            pack_cw(
                cw_eval
            ),
            mask_eval,
            loss_sum,
            done,
            stall,
            rvalid
        );

      // model
      model.step(now, cw_eval, mask_eval, lat_eval, rst_matrix, rst_any, disc_i,
                 allow_stall && stall);
      exp_loss_lo[now] = model.loss_lo;
      exp_loss_hi[now] = model.loss_hi;
      exp_grant[now] = model.granted;
      exp_hits[now] = model.hits;
      exp_rvalid = model.rvalid;
      exp_rdata_known = model.rdata_known;
      exp_rdata = model.rdata;
      if (in_reset) begin
        exp_rvalid = 1'b0;
        mk_written_prev = 1'b0;
      end
      if (cw_eval.cfg_op inside {CFG_RD_PIXEL, CFG_RD_STAMP}) n_reads++;

      cw_eval   = cw_next;
      mask_eval = mask_next;
      lat_eval  = lat_next;
      cw_next   = idle_cw();
      now++;
      if (now > watchdog_limit) begin
        fail("watchdog: crossing limit reached");
        finish_test();
      end
      @(posedge clk_bx);
      #1;
      go = 1'b0;
    end
  end

  task automatic xing();
    go = 1'b1;
    wait (!go);
  endtask

  task automatic tick(int n = 1);
    repeat (n) xing();
  endtask

  task automatic run_to(int c);
    while (now < c) xing();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // The control word for crossing x is driven in crossing x - 1.
  function automatic void at(int x, cw_t c);
    cw_sched[x] = c;
  endfunction

  function automatic cw_t tag_word(bit [5:0] tag, bit [1:0] offset);
    cw_t c = idle_cw();
    c.tb_valid = 1'b1;
    c.tb_tag = tag;
    c.tb_offset = offset;
    return c;
  endfunction

  function automatic cw_t op_word(bit [2:0] op, bit [5:0] tag);
    cw_t c = idle_cw();
    c.op = op;
    c.op_tag = tag;
    return c;
  endfunction

  // a hit on one pixel of a region, rising in this crossing
  function automatic void pulse_region(int region, int pix, int len = 1);
    high_left[bit_of(pixcol_of(region, pix), pixrow_of(region, pix))] = len;
  endfunction

  function automatic int region_at(int rrow, int rcol);
    return rrow * RCOLS + rcol;
  endfunction

  task automatic start_drain(bit [5:0] tag);
    cw_next = op_word(OP_DRAIN, tag);
    n_drains++;
  endtask

  // drain a tag and wait for its done
  task automatic drain(bit [5:0] tag, int max_cross = 3000);
    int seen = done_count;
    start_drain(tag);
    xing();
    for (int k = 0; k < max_cross && done_count == seen; k++) xing();
    hand(done_count > seen, $sformatf("done for tag %0d", tag));
  endtask

  // wait until the reader has taken every expected word
  task automatic settle(int max_cross = 400);
    for (int k = 0; k < max_cross; k++) begin
      if (model.hits_q.size() == 0 && model.marks_q.size() == 0) break;
      xing();
    end
    hand(model.hits_q.size() == 0, $sformatf("%0d hit words never arrived", model.hits_q.size()));
    hand(model.marks_q.size() == 0, $sformatf("%0d markers never arrived", model.marks_q.size()));
  endtask

  task automatic do_reset(bit matrix, int len = 2);
    if (matrix) for (int i = 0; i < COL_PIXELS; i++) low_hold[i] = len;
    rst_matrix = matrix;
    rst_any = 1'b1;
    tick(len);
    rst_matrix = 1'b0;
    rst_any = 1'b0;
    n_resets++;
  endtask

  task automatic start_up(bit [8:0] latency, bit [8:0] first_stamp = 9'd0);
    lat_next  = latency;
    lat_eval  = latency;
    mask_next = 1'b0;
    mask_eval = 1'b0;
    do_reset(1'b1, 3);
    checking = 1'b1;
    // reload in the first crossing after the reset
    cw_next = idle_cw();
    cw_next.reload = 1'b1;
    cw_next.reload_stamp = first_stamp;
    n_reloads++;
    tick(4);
  endtask

  task automatic quiet(int n);
    int k = 0;
    while (pulses_active && k < 200) begin
      xing();
      k++;
    end
    tick(n);
  endtask

  // ---------------------------------------------------------------------------
  // Series with a fixed pipeline delay
  // ---------------------------------------------------------------------------
  // The loss sum and the FIFO writes follow the regions after a fixed delay
  // that the documents leave to the design; each series must match the model
  // with one delay throughout.
  localparam int SERIES_LOSS = 0;
  localparam int SERIES_GRANT = 1;
  localparam int SERIES_HITS = 2;

  function automatic int series_delay(string what, int kind);
    int first = -1;
    int total = 0;
    for (int d = 0; d <= MAX_DELAY; d++) begin
      bit ok = 1'b1;
      for (int x = d; x < now && ok; x++) begin
        bit skip = 1'b0;
        for (int k = x - MAX_DELAY; k <= x + 1; k++) if (excluded.exists(k)) skip = 1'b1;
        if (skip) continue;
        case (kind)
          SERIES_GRANT: ok = dut_grant[x] == exp_grant[x-d];
          SERIES_HITS:  ok = dut_hits[x] == exp_hits[x-d];
          default:      ok = dut_loss[x] >= exp_loss_lo[x-d] && dut_loss[x] <= exp_loss_hi[x-d];
        endcase
      end
      if (ok) begin
        first = d;
        break;
      end
    end
    for (int x = 0; x < now; x++)
    total += kind == SERIES_GRANT ? int'(exp_grant[x]) :
             kind == SERIES_HITS ? exp_hits[x] : exp_loss_lo[x];
    if (first < 0) fail($sformatf("%s series matches the model at no fixed delay", what));
    else
      $display(
          "%s series matches the model with a delay of %0d crossings (%0d events)",
          what,
          first,
          total
      );
    return first;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  // Priority order and row order of a drain, one grant per crossing.
  task automatic test_drain_order();
    int h;
    int first;
    int last_x;
    int expect_region[$];
    int expect_count;
    int n0;
    start_up(9'd12);
    h = now;
    // crossing h
    pulse_region(region_at(5, 3), 0);
    pulse_region(region_at(5, 0), 0);
    pulse_region(region_at(2, 2), 1);
    pulse_region(region_at(90, 1), 3);
    pulse_region(region_at(0, 3), 2);
    pulse_region(region_at(2, 1), 0);
    xing();
    pulse_region(region_at(5, 0), 1);
    xing();
    pulse_region(region_at(2, 2), 2);
    xing();
    pulse_region(region_at(5, 0), 2);
    xing();
    // a window of four crossings covers every hit
    for (int k = 0; k < 4; k++) at(h + 2 + 12 + k, tag_word(6'd17, k));
    run_to(h + 2 + 12 + 5);
    expect_region = {
      region_at(0, 3),
      region_at(2, 1),
      region_at(2, 2),
      region_at(2, 2),
      region_at(5, 0),
      region_at(5, 0),
      region_at(5, 0),
      region_at(5, 3),
      region_at(90, 1)
    };
    hand(model.count_tag(6'd17) == expect_region.size(), "nine entries tagged");
    n0 = popped_hits.size();
    drain(6'd17);
    settle();
    hand(popped_hits.size() - n0 == expect_region.size(), "nine hits read");
    for (int k = 0; k < expect_region.size() && n0 + k < popped_hits.size(); k++) begin
      bit [31:0] w = popped_hits[n0+k].word;
      hand(w[31:25] == expect_region[k] / RCOLS && w[24:23] == expect_region[k] % RCOLS, $sformatf(
           "hit %0d from row %0d column %0d, expected region %0d",
           k,
           w[31:25],
           w[24:23],
           expect_region[k]
           ));
    end
    // offsets of region (5,0): entries hold offsets 0, 1, 3
    if (popped_hits.size() >= n0 + 7)
      hand(
          popped_hits[n0+4].word[2:1] == 0 && popped_hits[n0+5].word[2:1] == 1 &&
           popped_hits[n0+6].word[2:1] == 3,
          "window offsets in entry order");
    // the FIFO takes one word per crossing, in consecutive crossings
    first = -1;
    last_x = -1;
    expect_count = 0;
    for (int x = h; x < now; x++) begin
      if (dut_grant[x]) begin
        if (first < 0) first = x;
        last_x = x;
        expect_count++;
      end
    end
    hand(expect_count == 9 && last_x - first == 8, $sformatf(
         "nine FIFO writes in %0d crossings", last_x - first + 1));
    hand(
        popped_marks.size() > 0 && popped_marks[$].word[31:14] == {6'd17, 12'd9} &&
         popped_marks[$].word[13:2] == 0,
        "end marker of tag 17 counts nine hits");
  endtask

  // End marker hit and dropped counts.
  task automatic test_markers();
    int h;
    start_up(9'd10);

    // ten hits of tag 20; a drop of tag 20 meets the fourth grant
    h = now;
    for (int k = 0; k < 10; k++) pulse_region(region_at(3 * k + 1, k % 4), k % 4);
    xing();
    at(h + 2 + 10, tag_word(6'd20, 2'd0));
    run_to(h + 14);
    hand(model.count_tag(6'd20) == 10, "ten entries of tag 20");
    start_drain(6'd20);
    // drain evaluated in s, the drop in s + 3
    at(now + 4, op_word(OP_DROP_ONE, 6'd20));
    xing();
    tick(10);
    settle();
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd20, 12'd4, 12'd6}, $sformatf(
         "marker of tag 20 counts four hits and six dropped, got %h", popped_marks[$].word));

    // a drop of another tag during the drain counts nothing
    h = now;
    for (int k = 0; k < 3; k++) pulse_region(region_at(10 + k, 1), 0);
    xing();
    pulse_region(region_at(50, 2), 1);
    pulse_region(region_at(51, 2), 1);
    xing();
    at(h + 12, tag_word(6'd21, 2'd0));
    at(h + 13, tag_word(6'd22, 2'd0));
    run_to(h + 15);
    start_drain(6'd21);
    at(now + 2, op_word(OP_DROP_ONE, 6'd22));
    xing();
    tick(8);
    settle();
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd21, 12'd3, 12'd0},
         "marker of tag 21 counts three hits");
    drain(6'd22);
    settle();
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd22, 12'd0, 12'd0},
         "dropped tag 22 answers with an empty marker");

    // a drop before the drain counts nothing in the marker
    h = now;
    pulse_region(region_at(7, 3), 3);
    xing();
    at(h + 12, tag_word(6'd23, 2'd0));
    run_to(h + 14);
    cw_next = op_word(OP_DROP_ONE, 6'd23);
    xing();
    tick(1);
    drain(6'd23);
    settle();
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd23, 12'd0, 12'd0},
         "tag dropped before its drain");
  endtask

  // A full hit FIFO stalls the drain, loses nothing, and the drain resumes.
  task automatic test_fifo_full();
    int h;
    int n0;
    int seen;
    int p0;
    start_up(9'd10);
    allow_stall = 1'b1;
    grant_series_on = 1'b0;
    hit_ready_pct = 0;
    h = now;
    for (int i = 0; i < REGIONS; i++) pulse_region(i, i % 4);
    xing();
    at(h + 12, tag_word(6'd30, 2'd0));
    run_to(h + 14);
    hand(model.count_tag(6'd30) == REGIONS, "every region holds a hit of tag 30");
    n0   = popped_hits.size();
    seen = done_count;
    start_drain(6'd30);
    xing();
    for (int k = 0; k < 400 && stall_crossings < 20; k++) xing();
    hand(stall_crossings >= 20, "drain stalls on the full FIFO");
    $display("first stall with %0d words in the FIFO", first_stall_fill);
    hand(done_count == seen, "no marker while hits wait");
    // the read side takes a word at least every second clk_per cycle
    hit_ready_pct = 100;
    p0 = pops;
    tick(5);
    hand(pops - p0 >= 25, $sformatf("%0d words read in 50 clk_per cycles with ready held", pops - p0
         ));
    hit_ready_pct = 50;
    for (int k = 0; k < 3000 && done_count == seen; k++) xing();
    settle();
    hand(popped_hits.size() - n0 == REGIONS, $sformatf(
         "%0d of %0d hits read", popped_hits.size() - n0, REGIONS));
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd30, 12'(REGIONS), 12'd0},
         "marker of the stalled drain");
    // the next drain runs without a stall
    h = now;
    pulse_region(region_at(4, 1), 1);
    xing();
    at(h + 12, tag_word(6'd31, 2'd0));
    run_to(h + 14);
    hit_ready_pct = 100;
    drain(6'd31);
    settle();
  endtask

  // A masked column stores nothing, drops its entries and answers with markers.
  // The mask set in crossing D acts on hits of crossing D - 1 and later.
  task automatic test_masked();
    int h;
    start_up(9'd10);
    h = now;
    pulse_region(region_at(1, 1), 0);
    pulse_region(region_at(60, 2), 3);
    xing();
    at(h + 12, tag_word(6'd40, 2'd0));
    run_to(h + 14);
    hand(model.count_tag(6'd40) == 2, "two entries of tag 40");
    quiet(3);

    // mask: a hit of D - 2 is stored and freed, one of D - 1 is not stored
    pulse_region(region_at(3, 0), 0);
    xing();
    pulse_region(region_at(4, 0), 0);
    xing();
    mask_next = 1'b1;
    xing();
    tick(3);
    hand(model.occupancy() == 0, "masked column holds nothing");
    h = now;
    pulse_region(region_at(2, 2), 0);
    xing();
    at(h + 12, tag_word(6'd41, 2'd0));
    run_to(h + 14);
    hand(model.occupancy() == 0, "masked column stores nothing");
    drain(6'd40);
    drain(6'd41);
    settle();
    hand(
        popped_marks.size() >= 2 && popped_marks[$-1].word[31:2] == {6'd40, 24'd0} &&
         popped_marks[$].word[31:2] == {6'd41, 24'd0},
        "masked column answers with markers alone");
    quiet(3);

    // unmask: a hit of D - 2 is not stored, one of D - 1 is
    h = now;
    pulse_region(region_at(8, 0), 0);
    xing();
    pulse_region(region_at(9, 1), 1);
    xing();
    mask_next = 1'b0;
    xing();
    tick(2);
    hand(model.occupancy() == 1 && model.r[region_at(9, 1)].occupancy() == 1,
         "unmask acts on hits of the crossing before it");
    at(h + 1 + 12, tag_word(6'd42, 2'd0));
    run_to(h + 15);
    drain(6'd42);
    settle();
    hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd42, 12'd1, 12'd0},
         "unmasked column stores again");
  endtask

  // Pixel configuration writes (pixel, column and matrix), read-back and stamp read.
  task automatic test_config();
    cw_t c;
    start_up(9'd10, 9'd200);
    inj_mode = 1'b1;
    inj_full = 1'b1;
    for (int round = 0; round < 6; round++) begin
      // single pixels in this column and in another one
      for (int k = 0; k < 6; k++) begin
        c = idle_cw();
        c.cfg_op = CFG_WR_PIXEL;
        c.cfg_ccol = (k == 5) ? col_index + 1 : col_index;
        c.cfg_rrow = $urandom_range(0, RROWS - 1);
        c.cfg_rcol = $urandom;
        c.cfg_pix = $urandom;
        c.cfg_data = {5'($urandom), 1'($urandom), 1'b0};
        cw_next = c;
        n_writes++;
        xing();
        c.cfg_op = CFG_RD_PIXEL;
        cw_next  = c;
        tick(3);
      end
      // column broadcast, to this column and to another one
      c = idle_cw();
      c.cfg_op = CFG_WR_CCOL;
      c.cfg_ccol = col_index;
      c.cfg_data = {5'($urandom), 1'($urandom), 1'b0};
      cw_next = c;
      xing();
      c.cfg_ccol = col_index + 3;
      c.cfg_data = {5'($urandom), 1'($urandom), 1'b0};
      cw_next = c;
      tick(3);
      for (int k = 0; k < 4; k++) begin
        c = idle_cw();
        c.cfg_op = CFG_RD_PIXEL;
        c.cfg_ccol = col_index;
        c.cfg_rrow = $urandom_range(0, RROWS - 1);
        c.cfg_rcol = $urandom;
        c.cfg_pix = $urandom;
        cw_next = c;
        tick(2);
      end
      // matrix broadcast
      c = idle_cw();
      c.cfg_op = CFG_WR_MATRIX;
      c.cfg_ccol = col_index + 7;
      c.cfg_data = {5'($urandom), 1'($urandom), 1'b0};
      cw_next = c;
      tick(3);
      // stamp reads, here and in another column
      for (int k = 0; k < 4; k++) begin
        c = idle_cw();
        c.cfg_op = CFG_RD_STAMP;
        c.cfg_ccol = k == 3 ? col_index + 2 : col_index;
        c.cfg_rrow = $urandom_range(0, RROWS - 1);
        c.cfg_rcol = $urandom;
        cw_next = c;
        xing();
        // read answered in the crossing after its evaluation
        tick(1);
        hand(k == 3 || (rvalid && rdata == 9'(model.r[0].stamp - 9'd1)), "stamp read-back");
      end
    end
    inj_mode = 1'b0;
    inj_full = 1'b0;
    check_trim();
    // a matrix reset restores the defaults
    do_reset(1'b1, 2);
    tick(2);
    check_trim();
    hand(trim_o[4:0] == 5'd16, "trim after matrix reset");
  endtask

  // Either reset while the FIFO holds data, then an access in the first crossing after it.
  task automatic test_reset(bit matrix);
    int h;
    int e;
    int marks0;
    int hits0;
    start_up(9'd10);
    // hits and a marker wait in the FIFO
    hit_ready_pct = 0;
    mk_ready_pct = 0;
    h = now;
    for (int k = 0; k < 8; k++) pulse_region(region_at(k * 7, k % 4), 1);
    xing();
    at(h + 12, tag_word(6'd50, 2'd0));
    run_to(h + 14);
    drain(6'd50);
    tick(3);
    hand(m_hit_valid && m_mk_valid, "FIFO holds hits and a marker before the reset");
    // tagged entries are dropped too
    h = now;
    pulse_region(region_at(9, 0), 0);
    xing();
    at(h + 12, tag_word(6'd51, 2'd0));
    run_to(h + 14);
    hit_ready_pct = 100;
    mk_ready_pct  = 100;
    do_reset(matrix, 2);
    e = now;
    // crossing e is the first without reset: a reload and a drain are
    // evaluated in e + 1, and a hit of crossing e is stored
    hand(!m_hit_valid && !m_mk_valid, "FIFO empty after the reset");
    marks0 = popped_marks.size();
    hits0 = popped_hits.size();
    cw_next = op_word(OP_DRAIN, 6'd52);
    cw_next.reload = 1'b1;
    cw_next.reload_stamp = 9'd77;
    n_reloads++;
    n_drains++;
    pulse_region(region_at(20, 2), 2);
    xing();
    pulse_region(region_at(21, 2), 2);
    tick(4);
    hand(popped_marks.size() == marks0 + 1 && popped_marks[$].word[31:2] == {6'd52, 24'd0},
         "marker of the first drain after the reset");
    hand(popped_hits.size() == hits0, "no hit from before the reset");
    at(e + 2 + 10, tag_word(6'd53, 2'd0));
    at(e + 3 + 10, tag_word(6'd53, 2'd1));
    run_to(e + 15);
    hand(model.count_tag(6'd53) == 2, "hits of crossings e and e + 1 stored");
    drain(6'd51);
    drain(6'd53);
    settle();
    hand(
        popped_marks.size() >= 2 && popped_marks[$-1].word[31:2] == {6'd51, 24'd0} &&
         popped_marks[$].word[31:2] == {6'd53, 12'd2, 12'd0},
        "markers after the reset");
  endtask

  // No hit is stored before the first reload after a reset.
  task automatic test_first_reload();
    int e;
    start_up(9'd10);
    for (int matrix = 1; matrix >= 0; matrix--) begin
      // reload in the first crossing after the reset
      rst_matrix = matrix;
      rst_any = 1'b1;
      tick(1);
      pulse_region(region_at(30, 0), 0);  // rises in the last reset crossing
      tick(1);
      rst_matrix = 1'b0;
      rst_any = 1'b0;
      n_resets++;
      e = now;
      cw_next.reload = 1'b1;
      cw_next.reload_stamp = 9'd5;
      n_reloads++;
      pulse_region(region_at(31, 1), 1);  // rises in crossing e
      xing();
      tick(3);
      hand(model.occupancy() == 1 && model.r[region_at(31, 1)].occupancy() == 1,
           "only the hit of crossing e is stored");
      at(e + 12, tag_word(6'd60, 2'd0));
      run_to(e + 14);
      drain(6'd60);
      settle();
      hand(popped_marks.size() > 0 && popped_marks[$].word[31:2] == {6'd60, 12'd1, 12'd0},
           "one hit after the reset");

      // a late reload: hits before it and in its crossing are not stored
      rst_matrix = matrix;
      rst_any = 1'b1;
      tick(2);
      rst_matrix = 1'b0;
      rst_any = 1'b0;
      n_resets++;
      pulse_region(region_at(32, 2), 2);
      tick(6);
      hand(model.occupancy() == 0, "nothing stored without a reload");
      pulse_region(region_at(33, 3), 3);  // allocated in the reload crossing
      xing();
      cw_next.reload = 1'b1;
      cw_next.reload_stamp = 9'd5;
      n_reloads++;
      pulse_region(region_at(34, 0), 0);  // allocated one crossing after it
      xing();
      tick(3);
      hand(model.occupancy() == 1 && model.r[region_at(34, 0)].occupancy() == 1,
           "only the hit after the reload crossing is stored");
      tick(20);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic test_random(int crossings);
    bit [8:0] lat_choices    [ $] = '{9'd6, 9'd12, 9'd30, 9'd60};
    int       hot            [ $];
    int       hot_permille;
    int       bg_per_million;
    int       win_left;
    bit [5:0] win_tag;
    bit [1:0] win_offset;
    bit [5:0] next_tag;
    bit [5:0] ready_q        [ $];
    int       ready_at       [ $];
    bit       in_flight      [64];
    bit       draining;
    bit [5:0] drain_tag_q;
    int       done_seen;
    int       reset_left;
    bit       need_reload;
    int       reload_wait;
    int       mask_state;
    int       mask_wait;
    int       stop;
    start_up(lat_choices[$urandom_range(0, lat_choices.size()-1)], $urandom);
    for (int k = 0; k < 12; k++) hot.push_back($urandom_range(0, REGIONS - 1));
    hot_permille = $urandom_range(20, 60);
    bg_per_million = $urandom_range(100, 400);
    win_left = 0;
    next_tag = $urandom;
    draining = 1'b0;
    done_seen = done_count;
    reset_left = 0;
    need_reload = 1'b0;
    reload_wait = 0;
    mask_state = 0;
    inj_mode = 1'b1;
    hit_ready_pct = $urandom_range(20, 90);
    mk_ready_pct = $urandom_range(20, 90);
    foreach (in_flight[t]) in_flight[t] = 1'b0;
    $display("random: latency %0d, hot rate %0d per mille, background %0d per million, ready %0d%%",
             lat_eval, hot_permille, bg_per_million, hit_ready_pct);
    stop = now + crossings;
    while (now < stop) begin
      cw_t c = idle_cw();
      bit  op_used = 1'b0;

      // resets in mid-traffic
      if (reset_left == 0 && !need_reload && mask_state == 0 && $urandom_range(0, 2999) == 0) begin
        reset_left = $urandom_range(2, 3);
        rst_matrix = $urandom_range(0, 1);
        rst_any = 1'b1;
        if (rst_matrix) for (int i = 0; i < COL_PIXELS; i++) low_hold[i] = reset_left;
        n_resets++;
      end
      if (reset_left > 0) begin
        reset_left--;
        xing();
        if (reset_left == 0) begin
          rst_matrix = 1'b0;
          rst_any = 1'b0;
          need_reload = 1'b1;
          reload_wait = $urandom_range(0, 5);
          win_left = 0;
          draining = 1'b0;
          ready_q.delete();
          ready_at.delete();
          foreach (in_flight[t]) in_flight[t] = 1'b0;
          done_seen = done_count;
        end
        continue;
      end

      // discriminators, held off around mask changes
      if (mask_state == 0 || mask_state == 2) begin
        foreach (hot[k]) begin
          for (int p = 0; p < PIXELS; p++) begin
            int b = bit_of(pixcol_of(hot[k], p), pixrow_of(hot[k], p));
            if (high_left[b] == 0 && low_hold[b] == 0 && $urandom_range(0, 999) < hot_permille)
              high_left[b] = ($urandom_range(
                  0, 9
              ) == 0) ? $urandom_range(
                  6, 30
              ) : $urandom_range(
                  1, 5
              );
          end
        end
        for (int b = 0; b < COL_PIXELS; b++)
        if (high_left[b] == 0 && low_hold[b] == 0 && $urandom_range(0, 999999) < bg_per_million)
          high_left[b] = $urandom_range(1, 8);
      end

      // trigger windows; a newer trigger takes over, and a tag in flight is not reused
      if ((win_left == 0 && $urandom_range(
              0, 99
          ) < 6) || (win_left > 0 && $urandom_range(
              0, 99
          ) < 4)) begin
        if (!in_flight[next_tag]) begin
          win_left = $urandom_range(1, 4);
          win_tag = next_tag;
          in_flight[next_tag] = 1'b1;
          ready_q.push_back(next_tag);
          ready_at.push_back(now + 1 + win_left);
          next_tag++;
          win_offset = 0;
        end
      end
      if (win_left > 0) begin
        c.tb_valid = 1'b1;
        c.tb_tag = win_tag;
        c.tb_offset = win_offset;
        win_offset++;
        win_left--;
        // a takeover ends the older window at once
        if (ready_at.size() > 0) ready_at[$] = now + 2 + win_left;
      end

      // drains in trigger order, each after the done of the previous one
      if (draining && done_count > done_seen) begin
        draining = 1'b0;
        in_flight[drain_tag_q] = 1'b0;
      end
      if (!draining && mask_state != 1 && mask_state != 3 && ready_q.size() > 0 && ready_at[0] <= now &&
          $urandom_range(
              0, 99
          ) < 30) begin
        c.op = OP_DRAIN;
        c.op_tag = ready_q.pop_front();
        void'(ready_at.pop_front());
        draining = 1'b1;
        drain_tag_q = c.op_tag;
        done_seen = done_count;
        op_used = 1'b1;
        n_drains++;
      end

      // timeouts, hit cap drops and clears
      if (!op_used && $urandom_range(0, 999) < 8) begin
        case ($urandom_range(
            0, 2
        ))
          0:
          if (ready_q.size() > 0 && ready_at[0] <= now) begin
            c.op = OP_DROP_ONE;
            c.op_tag = ready_q.pop_front();
            void'(ready_at.pop_front());
            in_flight[c.op_tag] = 1'b0;
            op_used = 1'b1;
          end
          1:
          if (draining) begin
            c.op = OP_DROP_ONE;
            c.op_tag = drain_tag_q;
            op_used = 1'b1;
          end
          default:
          if ($urandom_range(0, 3) == 0) begin
            c.op = draining ? OP_DROP_ALL_BUT : OP_DROP_ALL;
            c.op_tag = drain_tag_q;
            c.tb_valid = 1'b0;
            win_left = 0;
            while (ready_q.size() > 0) begin
              in_flight[ready_q.pop_front()] = 1'b0;
              void'(ready_at.pop_front());
            end
            op_used = 1'b1;
          end
        endcase
        if (op_used) n_drops++;
      end

      // stamp reloads, some that change the stamp or flush
      if (need_reload) begin
        if (reload_wait > 0) reload_wait--;
        else begin
          c.reload = 1'b1;
          c.reload_stamp = $urandom;
          need_reload = 1'b0;
          n_reloads++;
        end
      end else if ($urandom_range(0, 299) == 0) begin
        c.reload = 1'b1;
        c.reload_stamp = model.r[0].stamp + 9'd2;
        if ($urandom_range(0, 3) == 0) begin
          if ($urandom_range(0, 1)) c.reload_stamp = $urandom;
          else c.reload_flush = 1'b1;
        end
        n_reloads++;
      end

      // column mask: quiet, mask, wait, quiet, unmask
      case (mask_state)
        0:
        if (!draining && $urandom_range(0, 3999) == 0) begin
          mask_state = 1;
          mask_wait  = 0;
        end
        1, 3: begin
          if (!pulses_active) mask_wait++;
          else mask_wait = 0;
          if (mask_wait >= 5 && !draining) begin
            mask_next  = mask_state == 1;
            mask_wait  = mask_state == 1 ? $urandom_range(5, 60) : 5;
            mask_state = mask_state == 1 ? 2 : 4;
          end
        end
        2: begin
          mask_wait--;
          if (mask_wait <= 0) begin
            mask_state = 3;
            mask_wait  = 0;
          end
        end
        default: begin
          mask_wait--;
          if (mask_wait <= 0) mask_state = 0;
        end
      endcase

      // configuration, without touching the pixel masks
      if ($urandom_range(0, 99) < 2) begin
        c.cfg_op   = 3'($urandom_range(1, 5));
        c.cfg_ccol = $urandom_range(0, 3) == 0 ? 5'($urandom) : col_index;
        c.cfg_rrow = $urandom_range(0, RROWS - 1);
        c.cfg_rcol = $urandom;
        c.cfg_pix  = $urandom;
        c.cfg_data = {5'($urandom), 1'($urandom), 1'b0};
        if (c.cfg_op inside {CFG_WR_PIXEL, CFG_WR_CCOL, CFG_WR_MATRIX}) n_writes++;
      end

      cw_next = c;
      xing();
    end

    // finish every drain and read everything
    hit_ready_pct = 80;
    mk_ready_pct  = 80;
    for (int k = 0; k < 3000 && draining && done_count == done_seen; k++) xing();
    tick(20);
    settle();
    $display("random: %0d hits, %0d markers, %0d dropped, %0d region hits formed, %0d lost",
             model.n_hits, model.n_markers, model.n_dropped, model.n_formed, model.n_lost);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    int loss_delay;
    int hits_delay;
    if (grant_series_on) void'(series_delay("FIFO write", SERIES_GRANT));
    loss_delay = series_delay("loss sum", SERIES_LOSS);
    hits_delay = series_delay("hit sum", SERIES_HITS);
    // The periphery takes both sums in one crossing, so they must share the
    // delay of the documents.
    if (model.n_formed > 0 && hits_delay != HIT_SUM_DELAY)
      fail($sformatf("hit sum delay %0d crossings, expected %0d", hits_delay, HIT_SUM_DELAY));
    if (model.n_formed > 0 && model.n_lost > 0 && loss_delay >= 0 && loss_delay != hits_delay)
      fail($sformatf("hit sum delay %0d differs from the loss sum delay %0d", hits_delay,
                     loss_delay));
    $display(
        "%s: %0d crossings, %0d hand checks, %0d drains, %0d drops, %0d reloads, %0d resets, %0d reads, %0d writes, %0d stalls",
        test_name, now, hand_checks, n_drains, n_drops, n_reloads, n_resets, n_reads, n_writes,
        stall_crossings);
    if (errors == 0 && now > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int cycles;
    int index;
    errors = 0;
    hand_checks = 0;
    now = 0;
    checking = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("crossings=%d", cycles)) cycles = 10000;
    if (!$value$plusargs("col=%d", index)) index = 5;
    trace = $test$plusargs("trace");
    watchdog_limit = cycles + 8000;
    col_index = index;
    model = new(col_index);
    $display("test %s, column %0d", test_name, col_index);
    fork
      begin
        #(100 * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    for (int i = 0; i < COL_PIXELS; i++) begin
      high_left[i] = 0;
      low_hold[i]  = 0;
    end
    lat_next = 9'd10;
    lat_eval = 9'd10;
    mask_next = 1'b0;
    mask_eval = 1'b0;
    cw_next = idle_cw();
    cw_eval = idle_cw();
    hit_ready_pct = 70;
    mk_ready_pct = 70;
    grant_series_on = 1'b1;
    allow_stall = 1'b0;
    inj_mode = 1'b0;
    inj_full = 1'b0;
    prev_in_reset = 1'b1;
    inj_pulse = 1'b0;
    m_hit_ready = 1'b0;
    m_mk_ready = 1'b0;
    trim_dirty = 1'b0;
    cfg_hold = 0;

    // reset from time zero, since registers start at random values
    rst_bx = 1'b1;
    rst_any_bx = 1'b1;
    rst_any_per = 1'b1;
    disc_i = '0;
    cw_i = '0;
    col_masked = 1'b0;
    latency_eff = lat_next;
    @(posedge clk_bx);
    #1;
    rst_matrix = 1'b1;
    rst_any = 1'b1;
    case (test_name)
      "drain_order":  test_drain_order();
      "markers":      test_markers();
      "fifo_full":    test_fifo_full();
      "masked":       test_masked();
      "config":       test_config();
      "reset_matrix": test_reset(1'b1);
      "reset_periph": test_reset(1'b0);
      "first_reload": test_first_reload();
      "random":       test_random(cycles);
      default:        fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
