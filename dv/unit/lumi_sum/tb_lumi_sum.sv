// =============================================================================
// tb_lumi_sum.sv : testbench of the matrix hit count and its marks
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_lumi_sum #(
    parameter int N_COL = 2
);

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // One crossing is 100 time units. clk_per flops of the bench change 1 unit
  // after their edge.
  localparam int BX_HALF = 50;
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  localparam int COL_W = `LROC_COL_HITS_W;
  localparam int ORBIT_RESET = 3564;
  localparam int DEPTH = 8;

  logic clk_bx;
  logic clk_per;

  initial begin
    clk_bx = 1'b0;
    forever #(BX_HALF) clk_bx = ~clk_bx;
  end

  initial begin
    clk_per = 1'b0;
    forever begin
      #(PER_HALF);
      clk_per = ~clk_per;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                              rst_per;
  logic                              rst_bx_per;
  logic [         `LROC_PHASE_W-1:0] bx_phase;
  logic [N_COL*`LROC_COL_HITS_W-1:0] col_hits;
  logic                              bcr;
  logic                              orbit_written;
  logic [          `LROC_BCNT_W-1:0] cfg_orbit;
  logic [          `LROC_BCNT_W-1:0] bcnt;
  logic [          `LROC_BCNT_W-1:0] bcnt_now;
  logic                              bc_err;
  logic                              bc_checked;
  logic                              cnt_valid;
  logic [   `LROC_MATRIX_HITS_W-1:0] cnt_hits;
  logic [          `LROC_BCNT_W-1:0] cnt_bcnt;
  logic                              cnt_orbit;
  logic                              cnt_mreset;

  lroc_mon_bunch u_bunch (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .bx_phase     (bx_phase),
      .bcr          (bcr),
      .cfg_orbit    (cfg_orbit),
      .orbit_written(orbit_written),
      .bcnt         (bcnt),
      .bcnt_now     (bcnt_now),
      .bc_err       (bc_err),
      .bc_checked   (bc_checked)
  );

  lroc_lumi_sum #(
      .N_COL(N_COL)
  ) dut (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .rst_bx_per   (rst_bx_per),
      .bx_phase     (bx_phase),
      .col_hits     (col_hits),
      .bcnt         (bcnt),
      .bcr          (bcr),
      .orbit_written(orbit_written),
      .m_cnt_valid  (cnt_valid),
      .m_cnt_hits   (cnt_hits),
      .m_cnt_bcnt   (cnt_bcnt),
      .m_cnt_orbit  (cnt_orbit),
      .m_cnt_mreset (cnt_mreset)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  // Crossing x starts at time 100 x. Hit crossings are numbered the same way.
  int          errors;
  int          checks;
  int          crossings;
  string       test_name;
  int unsigned seed;

  // periphery reset: first crossing without it
  int          per_start;
  bit          per_reset;

  // matrix reset: crossing of assertion and first crossing without it
  int          mreset_first         [$];
  int          mreset_end           [$];
  bit          mreset_on;
  int          mreset_left;

  // column counts of each hit crossing, and their sum
  int          hits_of              [int];
  int          col_of               [int] [];

  // bunch count model
  int          bcr_at               [int];
  int          write_at             [int];
  int          bc_of                [int];
  int          bc_last;
  int          orbit_marks          [int];
  int          quiet_until;

  // statistics
  int          n_bcr;
  int          n_moved;
  int          n_writes;
  int          n_mresets;
  int          n_marked;
  int          n_nonzero;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("MISMATCH [%s] crossing %0d: %s", test_name, crossings, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The orbit length that the count of crossing x follows: an ORBIT write
  // taking effect in crossing W applies to the counts of W - 4 on.
  function automatic int length_at(int x);
    int len = ORBIT_RESET;
    int best = -1;
    foreach (write_at[w]) if (w - 4 <= x && w > best && w >= per_start) begin
      best = w;
      len  = write_at[w];
    end
    return len;
  endfunction

  function automatic int advance(int count, int x);
    return (count >= length_at(x) - 1) ? 0 : count + 1;
  endfunction

  // Bunch count of crossing x, from crossing E of the last periphery reset on.
  // A BCR sets the count of its first crossing to 0.
  function automatic int bunch(int x);
    if (x < per_start) return ORBIT_RESET - (per_start - x);
    if (bc_of.exists(x)) return bc_of[x];
    if (x == per_start) bc_of[x] = 0;
    else bc_of[x] = advance(bunch(x - 1), x);
    if (bcr_at.exists(x)) bc_of[x] = 0;
    return bc_of[x];
  endfunction

  // a hit crossing that a matrix reset keeps from the regions
  function automatic bit in_mreset(int h);
    if (mreset_on && h >= mreset_first[$] - 1) return 1'b1;
    foreach (mreset_end[k]) begin
      if (h >= mreset_first[k] - 1 && h <= mreset_end[k] - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_stream(int x);
    int h = x - DEPTH;
    int exp_hits;
    bit exp_orbit;
    bit exp_mreset;
    exp_hits   = hits_of.exists(h) ? hits_of[h] : 0;
    exp_orbit  = orbit_marks.exists(h);
    exp_mreset = in_mreset(h);
    checks++;
    if (cnt_hits !== exp_hits)
      fail($sformatf("hit crossing %0d: count %0d, expected %0d", h, cnt_hits, exp_hits));
    if (cnt_bcnt !== bunch(h))
      fail($sformatf("hit crossing %0d: bunch count %0d, expected %0d", h, cnt_bcnt, bunch(h)));
    if (cnt_orbit !== exp_orbit)
      fail($sformatf("hit crossing %0d: orbit mark %b, expected %b", h, cnt_orbit, exp_orbit));
    if (cnt_mreset !== exp_mreset)
      fail($sformatf("hit crossing %0d: matrix-reset mark %b, expected %b", h, cnt_mreset,
                     exp_mreset));
    if (exp_hits != 0) n_nonzero++;
    if (exp_mreset) n_marked++;
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing stimulus
  // ---------------------------------------------------------------------------
  int hit_pct;
  int bcr_pm;
  int write_pm;
  int mreset_pm;
  int per_reset_at;
  bit mid_reset_done;

  // hits of crossing h leave the column bases in crossing h + 4
  function automatic void make_hits(int h);
    int sum = 0;
    col_of[h] = new[N_COL];
    for (int c = 0; c < N_COL; c++) begin
      int v = 0;
      if ($urandom_range(0, 99) < hit_pct) v = $urandom_range(0, 3) == 0 ? 384 : $urandom_range(0, 40);
      if (h < per_start || in_mreset(h)) v = 0;
      col_of[h][c] = v;
      sum += v;
    end
    hits_of[h] = sum;
  endfunction

  task automatic drive_columns(int x);
    int h = x - 4;
    for (int c = 0; c < N_COL; c++)
    col_hits[c*COL_W+:COL_W] = col_of.exists(h) ? col_of[h][c] : 0;
  endtask

  // One crossing, entered 1 unit after its starting edge.
  task automatic crossing_body(int x);
    int assert_at;
    bit do_bcr;
    bit do_write;
    int new_orbit;

    // matrix reset release happens at the edge, so it is decided first
    if (mreset_on) begin
      mreset_left--;
      if (mreset_left == 0) begin
        rst_bx_per = 1'b0;
        mreset_on = 1'b0;
        mreset_end.push_back(x);
      end
    end

    make_hits(x - 2);
    drive_columns(x);

    // commands take effect in phase 2, at most one every four crossings
    do_bcr = 1'b0;
    do_write = 1'b0;
    if (!per_reset && x >= quiet_until && x >= per_start + 10) begin
      if ($urandom_range(0, 999) < bcr_pm) do_bcr = 1'b1;
      else if ($urandom_range(0, 999) < write_pm) do_write = 1'b1;
    end
    if (do_bcr || do_write) quiet_until = x + 4 + $urandom_range(0, 3);

    assert_at = -1;
    if (!per_reset && !mreset_on && x >= per_start + 4 && $urandom_range(0, 999) < mreset_pm)
      assert_at = 10 * $urandom_range(0, 9) + $urandom_range(2, 8);

    // phase p runs from 10 p to 10 p + 10 within the crossing, and the loop
    // enters it 1 unit after its edge
    for (int p = 0; p < 10; p++) begin
      if (p == 2 && do_bcr) begin
        bcr = 1'b1;
        bcr_at[x-5] = 1;
        n_bcr++;
        if (bunch_before(x - 5) != 0) begin
          orbit_marks[x-6] = 1;
          n_moved++;
        end
      end
      if (p == 2 && do_write) begin
        orbit_written = 1'b1;
        new_orbit = $urandom_range(16, 60);
        write_at[x] = new_orbit;
        orbit_marks[x-5] = 1;
        n_writes++;
      end
      if (assert_at >= 0 && assert_at / 10 == p) begin
        #(assert_at - 10 * p - 1);
        rst_bx_per = 1'b1;
        mreset_on = 1'b1;
        mreset_left = $urandom_range(2, 6);
        mreset_first.push_back(x);
        n_mresets++;
      end
      @(posedge clk_per);
      #1;
      if (p == 2) begin
        bcr = 1'b0;
        if (orbit_written) cfg_orbit = new_orbit;
        orbit_written = 1'b0;
      end
      if (p < 9) bx_phase = per_reset ? 4'd0 : 4'(p + 1);
      else bx_phase = 4'd0;
      if (cnt_valid !== (!per_reset && p == 2))
        fail($sformatf("count valid %b in phase %0d", cnt_valid, p + 1));
      if (cnt_valid === 1'b1 && x >= per_start) check_stream(x);
    end
  endtask

  // the count the chip had for crossing f before a BCR set it to 0
  function automatic int bunch_before(int f);
    if (f <= per_start) return 0;
    return advance(bunch(f - 1), f);
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic periphery_reset(int x, int len);
    // asserted after the edge of crossing x, released at the edge of x + len;
    // the column sums and the line lose what they held
    for (int h = x - DEPTH - 2; h <= x + len; h++) begin
      if (col_of.exists(h)) foreach (col_of[h][c]) col_of[h][c] = 0;
      hits_of[h] = 0;
      orbit_marks.delete(h);
    end
    rst_per = 1'b1;
    per_reset = 1'b1;
    cfg_orbit = ORBIT_RESET;
    bx_phase = 4'd0;
    per_start = x + len;
    bc_of.delete();
    write_at.delete();
  endtask

  initial begin
    int total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("crossings=%d", total)) total = 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    hit_pct = 60;
    bcr_pm = 15;
    write_pm = 8;
    mreset_pm = 4;
    per_reset_at = total / 2;
    if (test_name == "marks") begin
      bcr_pm = 60;
      write_pm = 40;
      mreset_pm = 20;
    end

    rst_bx_per = 1'b0;
    bcr = 1'b0;
    orbit_written = 1'b0;
    col_hits = '0;
    mreset_on = 1'b0;
    quiet_until = 0;
    crossings = 0;
    @(posedge clk_bx);
    #1;
    periphery_reset(0, 3);

    for (int x = 0; x < total; x++) begin
      crossings = x;
      if (x == per_start) begin
        rst_per = 1'b0;
        per_reset = 1'b0;
      end
      if (x >= per_reset_at && !mid_reset_done && !mreset_on &&
          (mreset_end.size() == 0 || x > mreset_end[$] + 12)) begin
        mid_reset_done = 1'b1;
        periphery_reset(x, 2 + $urandom_range(0, 3));
      end
      crossing_body(x);
    end

    $display("%s: %0d crossings, %0d checks, %0d nonzero counts, %0d BCRs (%0d moved), %0d ORBIT writes, %0d matrix resets (%0d hit crossings marked)",
             test_name, total, checks, n_nonzero, n_bcr, n_moved, n_writes, n_mresets, n_marked);
    if (errors == 0 && checks > total / 2 && n_moved > 0 && n_writes > 0 && n_marked > 0)
      $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
