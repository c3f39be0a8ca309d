// =============================================================================
// tb_svc.sv : service blocks and block choice of lane 0
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_svc;

  // ---------------------------------------------------------------------------
  // Clock and limits
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge.
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  // interface: a read's register block leaves lane 0 within 40 crossings
  localparam int LATENCY_MAX = 40;
  localparam int READ_GAP = 17;
  // lroc_cfg offers the register block in phase 4 of the read's crossing
  localparam int PHASE_RB = 4;
  // lane 0 picks its next block in phase 7 of the crossing before it leaves
  localparam int PHASE_PICK = 7;
  localparam bit [3:0] CHIP_ID = 4'd11;
  localparam bit [63:0] IDLE_PAYLOAD = {`LROC_BT_IDLE, 56'd0};

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                        rst_per;
  logic [   `LROC_PHASE_W-1:0] bx_phase;
  logic [`LROC_MON_INTERVAL_W-1:0] mon_interval;
  logic                        rb_valid;
  logic [   `LROC_RADDR_W-1:0] rb_addr;
  logic [ `LROC_RDATA16_W-1:0] rb_data;
  logic                        rb_ready;
  logic                        lumi_valid;
  logic [   `LROC_BLOCK_W-1:0] lumi_block;
  logic                        lumi_ready;
  logic                        svc_valid;
  logic [   `LROC_BLOCK_W-1:0] svc_block;
  logic                        svc_ready;
  logic                        data_valid;
  logic [   `LROC_BLOCK_W-1:0] data_block;
  logic                        data_ready;
  logic                        fwd_valid;
  logic [   `LROC_FRAME_W-1:0] fwd_block;
  logic                        fwd_ready;
  logic [    `LROC_LANE_W-1:0] lane;

  lroc_mon_svc #(
      .N_COL(2)
  ) u_svc (
      .clk_per         (clk_per),
      .rst_per         (rst_per),
      .bx_phase        (bx_phase),
      .cfg_mon_interval(mon_interval),
      .status          (16'h0040),
      .chip_id         (CHIP_ID),
      .bcnt_now        (12'h5A5),
      .cnt_addr        (),
      .cnt_value       (16'hC3C3),
      .s_rb_valid      (rb_valid),
      .s_rb_addr       (rb_addr),
      .s_rb_data       (rb_data),
      .s_rb_ready      (rb_ready),
      .s_lumi_valid    (lumi_valid),
      .s_lumi_block    (lumi_block),
      .s_lumi_ready    (lumi_ready),
      .m_svc_valid     (svc_valid),
      .m_svc_block     (svc_block),
      .m_svc_ready     (svc_ready)
  );

  lroc_lane u_lane (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .bx_phase    (bx_phase),
      .lane_enable (1'b1),
      .s_data_valid(data_valid),
      .s_data_block(data_block),
      .s_data_ready(data_ready),
      .s_svc_valid (svc_valid),
      .s_svc_block (svc_block),
      .s_svc_ready (svc_ready),
      .s_fwd_valid (fwd_valid),
      .s_fwd_block (fwd_block),
      .s_fwd_ready (fwd_ready),
      .lane_o      (lane)
  );

  // ---------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------
  string test_name;
  int    errors;
  int    reads;
  int    answered;
  int    worst;
  int    mon_seen;
  int    read_crossing[int];

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("MISMATCH [%s]: %s", test_name, msg);
  endfunction

  // counter of the k-th monitoring block: 0x20 to 0x2B, then CNT_LOSS[0] and [1]
  function automatic bit [7:0] mon_addr(int k);
    int step = k % 14;
    return step < 12 ? 8'(`LROC_REG_CNT_FRAMES + step) : 8'(`LROC_REG_CNT_LOSS0 + step - 12);
  endfunction

  // A register block picked by lane 0 in crossing c leaves in c + 1.
  task automatic run(int crossings, bit lumi_on, int interval);
    int next_read;
    mon_interval = interval;
    next_read = 5 + $urandom_range(0, 40);
    for (int c = 0; c < crossings; c++) begin
      for (int p = 0; p < `LROC_PHASES; p++) begin
        lumi_valid = lumi_on;
        data_valid = 1'b1;
        rb_valid   = (p == PHASE_RB) && (c == next_read);
        rb_data    = 16'(reads);
        if (rb_valid) begin
          read_crossing[reads] = c;
          reads++;
          next_read = c + READ_GAP + (($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : 0);
        end
        @(posedge clk_per);
        if (rb_valid && !rb_ready) fail($sformatf("read %0d not answered", reads - 1));
        if (svc_valid && svc_ready && svc_block[63:56] == `LROC_BT_REGISTER) begin
          int latency;
          latency = c + 1 - read_crossing[svc_block[47:32]];
          if (latency > worst) worst = latency;
          if (latency > LATENCY_MAX)
            fail($sformatf("register block of read %0d left %0d crossings after it",
                           svc_block[47:32], latency));
          if (svc_block[`LROC_RB_ID] != CHIP_ID)
            fail($sformatf("register block with chip ID %0d", svc_block[`LROC_RB_ID]));
          answered++;
        end
        if (svc_valid && svc_ready && svc_block[63:56] == `LROC_BT_MONITOR &&
            svc_block != {`LROC_BT_MONITOR, 16'h0040, 12'h5A5, mon_addr(mon_seen), 16'hC3C3, CHIP_ID})
        begin
          fail($sformatf("monitoring block %h", svc_block));
        end
        if (svc_valid && svc_ready && svc_block[63:56] == `LROC_BT_MONITOR) mon_seen++;
        #1;
        bx_phase = (p == `LROC_PHASE_LAST) ? 4'd0 : 4'(p + 1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lane 0 with forwarded blocks
  // ---------------------------------------------------------------------------
  // The lane stream is cut into 66-bit blocks from the first word after the
  // reset and descrambled (interface section 7.2). A block that leaves in
  // crossing c was chosen in phase 7 of c - 1, from what waited then: the held
  // service block when none of the seven blocks before was a service block,
  // else the forwarded block, else a data block, else an idle block.
  typedef enum int {K_SVC, K_FWD, K_DATA, K_IDLE} kind_t;

  typedef struct {
    bit                      svc_valid;
    bit [`LROC_BLOCK_W-1:0] svc_block;
    bit                      fwd_valid;
    bit [`LROC_FRAME_W-1:0] fwd_block;
  } pick_t;

  int    xing;
  bit    decode_on;
  bit    data_on;
  int    fwd_pct;
  pick_t picks         [int];
  bit    stream        [$];
  bit    started;
  int    first_word;
  int    n_block;
  bit    descr         [58];
  kind_t history       [$];
  bit [`LROC_FRAME_W-1:0] fwd_sent [$];
  bit [`LROC_BLOCK_W-1:0] data_sent[$];
  int    n_kind        [4];
  int    n_fwd_share;
  int    n_svc_over_fwd;

  // handshakes and the state at the pick, taken between the edges
  bit fwd_hs;
  bit data_hs;

  always @(negedge clk_per) begin
    fwd_hs  = fwd_valid & fwd_ready;
    data_hs = data_valid & data_ready;
    if (decode_on && !rst_per) begin
      if (bx_phase == PHASE_PICK) picks[xing] = '{svc_valid, svc_block, fwd_valid, fwd_block};
      if (fwd_valid && fwd_ready) fwd_sent.push_back(fwd_block);
      if (data_valid && data_ready) data_sent.push_back(data_block);
      if (bx_phase == 4'd0) lane_word(lane);
    end
  end

  function automatic void lane_word(bit [31:0] word);
    if (!started && word == 0) return;
    if (!started) begin
      started = 1'b1;
      first_word = xing;
    end
    for (int i = 31; i >= 0; i--) stream.push_back(word[i]);
    while (stream.size() >= `LROC_FRAME_W) lane_block();
  endfunction

  function automatic void lane_block();
    bit [1:0] sync;
    bit [63:0] payload;
    int leave;
    pick_t p;
    kind_t want;
    int svc_recent;
    sync = {stream[0], stream[1]};
    for (int i = 0; i < 2; i++) void'(stream.pop_front());
    for (int i = 63; i >= 0; i--) begin
      bit scrambled = stream.pop_front();
      payload[i] = scrambled ^ descr[38] ^ descr[57];
      for (int j = 57; j > 0; j--) descr[j] = descr[j-1];
      descr[0] = scrambled;
    end
    leave = first_word + (n_block * `LROC_FRAME_W) / `LROC_LANE_W;
    svc_recent = 0;
    foreach (history[i]) if (history[i] == K_SVC) svc_recent++;
    if (!picks.exists(leave - 1)) begin
      fail($sformatf("block %0d leaves in crossing %0d without a pick before it", n_block, leave));
      n_block++;
      return;
    end
    p = picks[leave-1];
    if (p.svc_valid && svc_recent == 0) want = K_SVC;
    else if (p.fwd_valid) want = K_FWD;
    else if (data_on) want = K_DATA;
    else want = K_IDLE;
    case (want)
      K_SVC: begin
        if (sync != `LROC_SYNC_CTRL || payload != p.svc_block)
          fail($sformatf("block %0d: %b %h, expected the service block %h", n_block, sync,
                         payload, p.svc_block));
        if (p.fwd_valid) n_svc_over_fwd++;
      end
      K_FWD: begin
        if ({sync, payload} != p.fwd_block)
          fail($sformatf("block %0d: %b %h, expected the forwarded block %b %h", n_block, sync,
                         payload, p.fwd_block[65:64], p.fwd_block[63:0]));
        if (fwd_sent.size() == 0 || fwd_sent[0] != p.fwd_block)
          fail($sformatf("block %0d: forwarded block not the next one taken", n_block));
        if (fwd_sent.size() > 0) void'(fwd_sent.pop_front());
        if (p.svc_valid) n_fwd_share++;
      end
      K_DATA: begin
        if (sync != `LROC_SYNC_DATA || data_sent.size() == 0 || payload != data_sent[0])
          fail($sformatf("block %0d: %b %h, expected the next data block", n_block, sync,
                         payload));
        if (data_sent.size() > 0) void'(data_sent.pop_front());
      end
      default: begin
        if (sync != `LROC_SYNC_CTRL || payload != IDLE_PAYLOAD)
          fail($sformatf("block %0d: %b %h, expected an idle block", n_block, sync, payload));
      end
    endcase
    n_kind[want]++;
    history.push_back(want);
    if (history.size() > `LROC_SVC_WINDOW - 1) void'(history.pop_front());
    n_block++;
  endfunction

  // Forwarded blocks wait at random, with random sync headers and payloads,
  // and are held until taken. Data blocks carry a count.
  task automatic run_forward(int crossings, bit with_data, int pct, int interval);
    bit [63:0] data_count;
    mon_interval = interval;
    decode_on = 1'b1;
    data_on = with_data;
    fwd_pct = pct;
    data_count = 64'h1;
    for (int c = 0; c < crossings; c++) begin
      for (int p = 0; p < `LROC_PHASES; p++) begin
        data_valid = with_data;
        data_block = data_count;
        rb_valid   = (p == PHASE_RB) && ($urandom_range(0, 19) == 0);
        rb_data    = 16'(reads);
        if (rb_valid) reads++;
        if (!fwd_valid && p == 0 && $urandom_range(0, 99) < fwd_pct) begin
          fwd_valid = 1'b1;
          fwd_block = {$urandom_range(0, 1) ? `LROC_SYNC_DATA : `LROC_SYNC_CTRL, $urandom(),
                       $urandom()};
        end
        @(posedge clk_per);
        #1;
        if (data_hs) data_count++;
        if (fwd_hs) fwd_valid = 1'b0;
        bx_phase = (p == `LROC_PHASE_LAST) ? 4'd0 : 4'(p + 1);
        if (p == `LROC_PHASE_LAST) xing++;
      end
    end
    data_valid = 1'b0;
    rb_valid   = 1'b0;
    fwd_pct    = 0;
  endtask

  task automatic check_forward(bit with_data);
    $display("%s: %0d blocks, %0d service, %0d forwarded, %0d data, %0d idle", test_name, n_block,
             n_kind[K_SVC], n_kind[K_FWD], n_kind[K_DATA], n_kind[K_IDLE]);
    $display("%s: %0d forwarded blocks while the share held a service block back, %0d service blocks ahead of a forwarded one",
             test_name, n_fwd_share, n_svc_over_fwd);
    if (fwd_sent.size() > 1) fail($sformatf("%0d forwarded blocks taken but not seen", fwd_sent.size()));
    if (n_kind[K_SVC] < 100 || n_kind[K_FWD] < 500 || n_fwd_share < 100 || n_svc_over_fwd < 50)
      fail("stimulus: too few service or forwarded blocks, or too few of them competing");
    if (with_data ? n_kind[K_DATA] < 100 : n_kind[K_IDLE] < 100)
      fail("stimulus: too few data or idle blocks");
  endtask

  initial begin
    int unsigned seed;
    int          crossings;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lumi";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 50000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors       = 0;
    reads        = 0;
    answered     = 0;
    worst        = 0;
    rst_per      = 1'b1;
    bx_phase     = 4'd0;
    mon_interval = '0;
    rb_valid     = 1'b0;
    rb_addr      = `LROC_REG_STATUS;
    rb_data      = '0;
    lumi_valid   = 1'b0;
    lumi_block   = {`LROC_BT_LUMI_DATA, 56'd0};
    data_valid   = 1'b0;
    data_block   = 64'h0000_0000_0000_0001;
    fwd_valid    = 1'b0;
    fwd_block    = '0;
    mon_seen     = 0;
    xing         = 0;
    decode_on    = 1'b0;
    data_on      = 1'b0;
    fwd_pct      = 0;
    started      = 1'b0;
    n_block      = 0;
    n_fwd_share  = 0;
    n_svc_over_fwd = 0;
    foreach (descr[i]) descr[i] = 1'b1;
    foreach (n_kind[i]) n_kind[i] = 0;
    repeat (3 * `LROC_PHASES) @(posedge clk_per);
    #1;
    rst_per = 1'b0;

    case (test_name)
      "lumi":    run(crossings, 1'b1, 1);
      "lumi_only": run(crossings, 1'b1, 0);
      "monitor": run(crossings, 1'b0, 1);
      "forward": begin
        run_forward(crossings, 1'b1, 40, 1);
        check_forward(1'b1);
      end
      "forward_idle": begin
        run_forward(crossings, 1'b0, 30, 2);
        check_forward(1'b0);
      end
      default:   fail({"unknown test ", test_name});
    endcase

    $display("%s: %0d reads, %0d answered, worst latency %0d crossings", test_name, reads, answered,
             worst);
    if (errors == 0 && (test_name inside {"forward", "forward_idle"} || answered > 1000 &&
                        reads - answered <= 2))
      $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
