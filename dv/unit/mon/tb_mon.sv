// =============================================================================
// tb_mon.sv : testbench of the monitoring unit
// =============================================================================
`include "lroc_defs.vh"

// Expected counts are kept in int and compared with 16-bit reads.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_mon;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge.
  localparam int N_COL = 2;
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  localparam int CNT_MAX = 16'hFFFF;
  localparam int EVENTS = `LROC_CNT_EVENTS;
  localparam int ORBIT = 3564;
  localparam int LATENCY = 10;
  localparam int STAMPS = 1 << `LROC_STAMP_W;

  // counters in register order from CNT_FRAMES
  localparam int C_FRAMES = 0;
  localparam int C_LOST = 1;
  localparam int C_TAGERR = 2;
  localparam int C_BCERR = 3;
  localparam int C_DESYNC = 4;
  localparam int C_BUSY = 5;
  localparam int C_CORRECT = 6;
  localparam int C_REQERR = 7;
  localparam int C_TIMEOUT = 8;
  localparam int C_STALL = 9;
  localparam int C_MARKERR = 10;
  localparam int C_TRUNC = 11;

  // status bits
  localparam int ST_DESYNC = 2;
  localparam int ST_STAMPS = 3;
  localparam int ST_MERGE_LOCKED = 6;
  localparam int ST_LAST = 6;

  // chip ID of the service blocks, bits 3:0 of a monitoring block and 31:28
  // of a register block
  localparam bit [3:0] CHIP_ID = 4'd9;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              rst_per;
  logic                              rst_any_per;
  logic [         `LROC_PHASE_W-1:0] bx_phase;
  logic                              bcr;
  logic                              inject;
  logic                              bad_frame;
  logic                              locked;
  logic                              trig_busy;
  logic                              trig_lost;
  logic                              tag_err;
  logic                              req_err;
  logic                              timeout;
  logic [         `LROC_EVCNT_W-1:0] evcnt;
  logic [           `LROC_TAG_W-1:0] next_tag;
  logic                              marker_err;
  logic                              trunc;
  logic [         `LROC_STAMP_W-1:0] cfg_latency;
  logic [          `LROC_BCNT_W-1:0] cfg_orbit;
  logic                              cfg_inj_auto;
  logic [    `LROC_INJ_COARSE_W-1:0] cfg_inj_coarse;
  logic [      `LROC_INJ_FINE_W-1:0] cfg_inj_fine;
  logic [     `LROC_INJ_WIDTH_W-1:0] cfg_inj_width;
  logic [  `LROC_MON_INTERVAL_W-1:0] cfg_mon_interval;
  logic [  `LROC_DSY_INTERVAL_W-1:0] cfg_dsy_interval;
  logic                              latency_written;
  logic                              orbit_written;
  logic                              correction;
  logic                              s_mon_wr_valid;
  logic                              s_mon_rd_valid;
  logic [         `LROC_RADDR_W-1:0] s_mon_addr;
  logic [       `LROC_RDATA16_W-1:0] s_mon_wdata;
  logic [       `LROC_RDATA16_W-1:0] m_mon_rdata;
  logic                              m_stamp_req_valid;
  logic [   `LROC_REGION_ADDR_W-1:0] m_stamp_req_region;
  logic                              s_stamp_rsp_valid;
  logic [         `LROC_STAMP_W-1:0] s_stamp_rsp_data;
  logic [N_COL*`LROC_COL_LOSS_W-1:0] col_loss;
  logic [                 N_COL-1:0] col_stall;
  logic [          `LROC_BCNT_W-1:0] bcnt;
  logic                              bc_err;
  logic                              desync;
  logic                              gap;
  logic                              inj_trig;
  logic [     `LROC_CW_RELOAD_W-1:0] cw_reload;
  logic                              inj_pulse;
  logic                              s_rb_ready;
  logic                              m_svc_valid;
  logic [         `LROC_BLOCK_W-1:0] m_svc_block;
  logic                              m_svc_ready;
  logic                              s_rb_valid;
  logic [         `LROC_RADDR_W-1:0] s_rb_addr;
  logic [       `LROC_RDATA16_W-1:0] s_rb_data;
  logic                              lumi_ext;
  logic [                       2:0] lumi_status;
  logic [     `LROC_LH_NIBBLE_W-1:0] lumi_nibble;
  logic                              s_lumi_valid;
  logic [         `LROC_BLOCK_W-1:0] s_lumi_block;
  logic                              s_lumi_ready;
  logic                              merge_locked;
  logic [           `LROC_CNT_W-1:0] merge_counts     [5];
  logic                              cnt_clear;

  lroc_mon #(
      .N_COL(N_COL)
  ) u_mon (
      .clk_per           (clk_per),
      .rst_per           (rst_per),
      .rst_any_per       (rst_any_per),
      .bx_phase          (bx_phase),
      .bcr               (bcr),
      .inject            (inject),
      .bad_frame         (bad_frame),
      .locked            (locked),
      .tags_checked      (1'b0),
      .chip_id           (CHIP_ID),
      .trig_busy         (trig_busy),
      .trig_lost         (trig_lost),
      .tag_err           (tag_err),
      .req_err           (req_err),
      .timeout           (timeout),
      .evcnt             (evcnt),
      .next_tag          (next_tag),
      .marker_err        (marker_err),
      .trunc             (trunc),
      .cfg_latency       (cfg_latency),
      .cfg_latency_eff   (cfg_latency),
      .cfg_orbit         (cfg_orbit),
      .cfg_inj_auto      (cfg_inj_auto),
      .cfg_inj_coarse    (cfg_inj_coarse),
      .cfg_inj_fine      (cfg_inj_fine),
      .cfg_inj_width     (cfg_inj_width),
      .cfg_mon_interval  (cfg_mon_interval),
      .cfg_dsy_interval  (cfg_dsy_interval),
      .latency_written   (latency_written),
      .orbit_written     (orbit_written),
      .correction        (correction),
      .s_mon_wr_valid    (s_mon_wr_valid),
      .s_mon_rd_valid    (s_mon_rd_valid),
      .s_mon_addr        (s_mon_addr),
      .s_mon_wdata       (s_mon_wdata),
      .m_mon_rdata       (m_mon_rdata),
      .m_stamp_req_valid (m_stamp_req_valid),
      .m_stamp_req_region(m_stamp_req_region),
      .m_stamp_req_ready (1'b1),
      .s_stamp_rsp_valid (s_stamp_rsp_valid),
      .s_stamp_rsp_data  (s_stamp_rsp_data),
      .col_loss          (col_loss),
      .col_stall         (col_stall),
      .lumi_ext          (lumi_ext),
      .lumi_status       (lumi_status),
      .lumi_nibble       (lumi_nibble),
      .merge_locked      (merge_locked),
      .cnt_mrg_hdr       (merge_counts[0]),
      .cnt_mrg_type      (merge_counts[1]),
      .cnt_mrg_own       (merge_counts[2]),
      .cnt_mrg_lock      (merge_counts[3]),
      .cnt_mrg_full      (merge_counts[4]),
      .cnt_clear         (cnt_clear),
      .bcnt              (bcnt),
      .bc_err            (bc_err),
      .desync            (desync),
      .gap               (gap),
      .inj_trig          (inj_trig),
      .cw_reload         (cw_reload),
      .inj_pulse         (inj_pulse),
      .s_rb_valid        (s_rb_valid),
      .s_rb_addr         (s_rb_addr),
      .s_rb_data         (s_rb_data),
      .s_rb_ready        (s_rb_ready),
      .s_lumi_valid      (s_lumi_valid),
      .s_lumi_block      (s_lumi_block),
      .s_lumi_ready      (s_lumi_ready),
      .m_svc_valid       (m_svc_valid),
      .m_svc_block       (m_svc_block),
      .m_svc_ready       (m_svc_ready)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  string test_name;
  int    errors;
  int    checks;
  int    cycle;
  int    crossing;

  // traffic modes
  bit    flood;
  bit    random_events;
  bit    mismatch_on;
  int    bcr_percent;
  int    loss_flood[N_COL];

  // one-shot requests for the next cycle
  bit    rd_pending;
  int    rd_addr;
  bit    clear_pending;
  // merging counters and lock
  int    n_clear;
  bit    lock_check;
  bit    mon_watch;
  int    n_watched;
  bit    bcr_pending;
  bit    latency_pending;
  bit    inject_pending;

  // expected counts and the bench's own reference stamp and bunch state
  int    expect_events[EVENTS];
  int    expect_loss[N_COL];
  int    expect_lumi_ext;

  // service stream: blocks offered and seen
  bit    svc_on;
  int    lumi_sent;
  int    lumi_seen;
  int    rb_sent;
  int    rb_seen;
  int    n_mon;
  int    last_kind;
  int    ready_percent;
  int    reference;
  bit    bcr_seen;
  int    bcr_crossing;
  bit    rsp_due;

  // service order after a reset: sources driven one by one
  bit    order_on;
  bit    order_rb;
  bit    order_lumi;
  bit    order_ready;
  bit    order_keep_mon;
  int    order_kinds[$];

  // injection observations
  int    pulse_first_crossing;
  int    pulse_first_phase;
  int    pulse_cycles;
  int    trig_crossing[$];

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("MISMATCH [%s] crossing %0d: %s", test_name, crossing, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle stimulus
  // ---------------------------------------------------------------------------
  function automatic bit draw(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  function automatic void count(int index, bit event_on);
    if (event_on && !rst_per) expect_events[index]++;
  endfunction

  // outputs seen in the cycle that the next edge samples
  function automatic void observe();
    if (inj_pulse) begin
      if (pulse_cycles == 0) begin
        pulse_first_crossing = crossing;
        pulse_first_phase    = bx_phase;
      end
      pulse_cycles++;
    end
    if (inj_trig) trig_crossing.push_back(crossing);
  endfunction

  function automatic void drive();
    bit direct[EVENTS];
    bit sample;

    sample = (bx_phase == 4'd0);
    foreach (direct[k]) direct[k] = flood || (random_events && draw(25));

    // pulses counted as they come
    bad_frame  = direct[C_FRAMES];
    trig_lost  = direct[C_LOST];
    tag_err    = direct[C_TAGERR];
    correction = direct[C_CORRECT];
    req_err    = direct[C_REQERR];
    timeout    = direct[C_TIMEOUT];
    marker_err = direct[C_MARKERR];
    trunc      = direct[C_TRUNC];
    count(C_FRAMES, bad_frame);
    count(C_LOST, trig_lost);
    count(C_TAGERR, tag_err);
    count(C_CORRECT, correction);
    count(C_REQERR, req_err);
    count(C_TIMEOUT, timeout);
    count(C_MARKERR, marker_err);
    count(C_TRUNC, trunc);
    lumi_ext = flood || (random_events && draw(25));
    if (lumi_ext && !rst_per) expect_lumi_ext++;

    // levels counted once per crossing
    if (sample) begin
      trig_busy = flood || (random_events && draw(50));
      col_stall = flood ? '1 : (random_events ? N_COL'($urandom_range(0, (1 << N_COL) - 1)) : '0);
      for (int c = 0; c < N_COL; c++) begin
        int loss;
        loss = flood ? loss_flood[c] : (random_events ? $urandom_range(0, 40) : 0);
        col_loss[c*`LROC_COL_LOSS_W+:`LROC_COL_LOSS_W] = loss;
        if (!rst_per) expect_loss[c] += loss;
      end
      count(C_BUSY, trig_busy);
      count(C_STALL, |col_stall);
    end

    // BCR in the command phase, an error unless a whole number of orbits passed
    bcr = 1'b0;
    if (bx_phase == `LROC_PHASE_CMD) begin
      bcr = bcr_pending || flood || (random_events && draw(bcr_percent));
      bcr_pending = 1'b0;
      if (bcr && !rst_per) begin
        count(C_BCERR, bcr_seen && ((crossing - bcr_crossing) % ORBIT != 0));
        bcr_seen     = 1'b1;
        bcr_crossing = crossing;
      end
    end

    // stamp check answers, one cycle after the request is taken
    s_stamp_rsp_valid = 1'b0;
    if (rsp_due && mismatch_on) begin
      s_stamp_rsp_valid = 1'b1;
      s_stamp_rsp_data  = (reference + STAMPS / 2) % STAMPS;
      rsp_due           = 1'b0;
      count(C_DESYNC, 1'b1);
    end
    if (m_stamp_req_valid) rsp_due = 1'b1;

    // register port
    s_mon_rd_valid = rd_pending;
    s_mon_addr     = rd_addr;
    rd_pending     = 1'b0;
    s_mon_wr_valid = clear_pending;
    s_mon_wdata    = 16'd1;
    if (clear_pending) begin
      s_mon_addr = `LROC_REG_CNT_CLEAR;
      foreach (expect_events[k]) expect_events[k] = 0;
      foreach (expect_loss[c]) expect_loss[c] = 0;
      expect_lumi_ext = 0;
    end
    clear_pending = 1'b0;

    // service sources and the lane's take in phase 7
    s_lumi_valid = svc_on;
    s_lumi_block = {`LROC_BT_LUMI_DATA, 56'(lumi_sent)};
    s_rb_valid   = svc_on && draw(2);
    s_rb_addr    = 8'h30;
    s_rb_data    = 16'(rb_sent);
    m_svc_ready  = m_svc_valid && (!svc_on || (bx_phase == 4'd7 && draw(ready_percent)));
    if (order_on) begin
      s_lumi_valid = order_lumi;
      s_rb_valid   = order_rb;
      s_rb_data    = 16'hA5;
      m_svc_ready  = m_svc_valid && order_ready && bx_phase == 4'd7 &&
          !(order_keep_mon && m_svc_block[63:56] == `LROC_BT_MONITOR);
    end

    latency_written = latency_pending;
    latency_pending = 1'b0;
    inject          = inject_pending && (bx_phase == `LROC_PHASE_CMD);
    if (inject) inject_pending = 1'b0;
  endfunction

  // handshakes of the cycle, taken between the edges
  bit              lumi_hs;
  bit              rb_hs;
  bit              svc_hs;
  bit [`LROC_BLOCK_W-1:0] svc_seen;
  bit              register_next;

  always @(negedge clk_per) begin
    lumi_hs  = s_lumi_valid & s_lumi_ready;
    rb_hs    = s_rb_valid & s_rb_ready;
    svc_hs   = m_svc_valid & m_svc_ready;
    svc_seen = m_svc_block;
  end

  // Register blocks go first, monitoring and luminosity blocks alternate when
  // both wait, and every source keeps its order.
  function automatic void service_edge();
    int kind;
    if (mon_watch && svc_hs && svc_seen[63:56] == `LROC_BT_MONITOR) begin
      check(svc_seen[3:0] == CHIP_ID, $sformatf(
            "monitoring block with chip ID %0d, expected %0d", svc_seen[3:0], CHIP_ID));
      check(!(svc_seen[27:20] inside {[`LROC_REG_CNT_MRG_HDR:`LROC_REG_CNT_MRG_FULL]}), $sformatf(
            "merging counter 0x%02h in the monitoring rotation", svc_seen[27:20]));
      check(!lock_check || (svc_seen[40+ST_MERGE_LOCKED] == merge_locked),
            "monitoring block status without the merging lock");
      check(svc_seen[55:41+ST_LAST] == 0, $sformatf(
            "monitoring block status 0x%04h, bits 15:%0d not zero", svc_seen[55:40], ST_LAST + 1));
      n_watched++;
    end
    if (order_on) begin
      if (svc_hs) order_kinds.push_back(svc_seen[63:56]);
      if (rb_hs) order_rb = 1'b0;
      if (lumi_hs) lumi_sent++;
      return;
    end
    if (!svc_on) return;
    if (svc_hs) begin
      kind = svc_seen[63:56];
      if (register_next)
        check(kind == `LROC_BT_REGISTER, $sformatf(
              "block type 0x%02h left while a register block waited", kind));
      case (kind)
        `LROC_BT_REGISTER: begin
          check(svc_seen[47:32] == 16'(rb_seen), $sformatf(
                "register block %0d, expected %0d", svc_seen[47:32], rb_seen));
          check(svc_seen[31:28] == CHIP_ID, $sformatf(
                "register block with chip ID %0d, expected %0d", svc_seen[31:28], CHIP_ID));
          rb_seen++;
        end
        `LROC_BT_LUMI_DATA: begin
          check(svc_seen[55:0] == 56'(lumi_seen), $sformatf(
                "luminosity block %0d, expected %0d", svc_seen[55:0], lumi_seen));
          check(last_kind != `LROC_BT_LUMI_DATA, "two luminosity blocks while monitoring waited");
          lumi_seen++;
          last_kind = kind;
        end
        `LROC_BT_MONITOR: begin
          check(last_kind != `LROC_BT_MONITOR, "two monitoring blocks while luminosity waited");
          check(svc_seen[3:0] == CHIP_ID, $sformatf(
                "monitoring block with chip ID %0d, expected %0d", svc_seen[3:0], CHIP_ID));
          n_mon++;
          last_kind = kind;
        end
        default: fail($sformatf("unknown block type 0x%02h", kind));
      endcase
      register_next = rb_sent > rb_seen;
    end
    if (lumi_hs) lumi_sent++;
    if (rb_hs) rb_sent++;
  endfunction

  task automatic step();
    @(posedge clk_per);
    service_edge();
    if (bx_phase == `LROC_PHASE_LAST) reference = rst_per ? 0 : (reference + 1) % STAMPS;
    if (rst_per) reference = 0;
    #1;
    cycle++;
    bx_phase = (bx_phase == `LROC_PHASE_LAST) ? 4'd0 : bx_phase + 4'd1;
    if (bx_phase == 4'd0) crossing++;
    observe();
    drive();
  endtask

  task automatic crossings(int n);
    repeat (n * `LROC_PHASES) step();
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic read_reg(input int address, output int value);
    rd_addr    = address;
    rd_pending = 1'b1;
    step();
    step();
    value = m_mon_rdata;
  endtask

  task automatic quiet();
    flood         = 1'b0;
    random_events = 1'b0;
    mismatch_on   = 1'b0;
    crossings(3);
  endtask

  task automatic check_counters(string when);
    int value;
    for (int k = 0; k < EVENTS; k++) begin
      int want;
      want = (expect_events[k] > CNT_MAX) ? CNT_MAX : expect_events[k];
      read_reg(`LROC_REG_CNT_FRAMES + k, value);
      check(value == want, $sformatf("%s: counter 0x%02h reads %0d, expected %0d", when,
                                     `LROC_REG_CNT_FRAMES + k, value, want));
    end
    for (int c = 0; c < N_COL; c++) begin
      int want;
      want = (expect_loss[c] > CNT_MAX) ? CNT_MAX : expect_loss[c];
      read_reg(`LROC_REG_CNT_LOSS0 + c, value);
      check(value == want, $sformatf("%s: CNT_LOSS[%0d] reads %0d, expected %0d", when, c, value,
                                     want));
    end
    read_reg(`LROC_REG_CNT_LOSS0 + N_COL, value);
    check(value == 0, $sformatf("%s: CNT_LOSS[%0d] reads %0d, expected 0", when, N_COL, value));
    begin
      int want;
      want = (expect_lumi_ext > CNT_MAX) ? CNT_MAX : expect_lumi_ext;
      read_reg(`LROC_REG_CNT_LUMI_EXT, value);
      check(value == want, $sformatf("%s: CNT_LUMI_EXT reads %0d, expected %0d", when, value, want));
    end
  endtask

  function automatic bit all_saturated();
    foreach (expect_events[k]) if (expect_events[k] < CNT_MAX + 2) return 1'b0;
    foreach (expect_loss[c]) if (expect_loss[c] < CNT_MAX + 2 * loss_flood[c]) return 1'b0;
    if (expect_lumi_ext < CNT_MAX + 2) return 1'b0;
    return 1'b1;
  endfunction

  task automatic reset_dut();
    rst_per     = 1'b1;
    rst_any_per = 1'b1;
    crossings(3);
    rst_per     = 1'b0;
    rst_any_per = 1'b0;
    bcr_seen    = 1'b0;
    rsp_due     = 1'b0;
    foreach (expect_events[k]) expect_events[k] = 0;
    foreach (expect_loss[c]) expect_loss[c] = 0;
    expect_lumi_ext = 0;
    crossings(6);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every counter is read against the bench's own count, before and after it
  // saturates and after a clear.
  task automatic test_counters();
    int value;
    reset_dut();
    mismatch_on   = 1'b1;
    random_events = 1'b1;
    crossings(2000);
    quiet();
    check_counters("random traffic");
    read_reg(`LROC_REG_STATUS, value);
    check(value[ST_DESYNC], "desync status low after stamp mismatches");
    for (int k = 0; k < 8; k++) begin
      lumi_status = 3'(k);
      lumi_nibble = 16'($urandom);
      read_reg(`LROC_REG_LUMI_STATUS, value);
      check(value == k, $sformatf("LUMI_STATUS reads 0x%04h, expected %0d", value, k));
      read_reg(`LROC_REG_LUMI_NIBBLE, value);
      check(value == lumi_nibble, $sformatf("LUMI_NIBBLE reads 0x%04h, expected 0x%04h", value,
                                            lumi_nibble));
    end

    flood       = 1'b1;
    mismatch_on = 1'b1;
    while (!all_saturated()) crossings(100);
    quiet();
    check_counters("after saturation");

    flood       = 1'b1;
    mismatch_on = 1'b1;
    crossings(50);
    quiet();
    check_counters("saturated, more events");

    clear_pending = 1'b1;
    crossings(1);
    check_counters("after CNT_CLEAR");

    random_events = 1'b1;
    mismatch_on   = 1'b1;
    crossings(300);
    quiet();
    check_counters("random traffic after the clear");
  endtask

  // Desync is set by a mismatch and ends one effective latency after the next
  // reload. Reloads follow a reset, a BCR and a latency write.
  task automatic test_stamps();
    int value;
    reset_dut();
    read_reg(`LROC_REG_STATUS, value);
    check(value[ST_STAMPS], "stamps not valid after the reset reload");
    check(!value[ST_DESYNC], "desync status high after reset");

    mismatch_on = 1'b1;
    crossings(5);
    quiet();
    read_reg(`LROC_REG_STATUS, value);
    check(value[ST_DESYNC], "desync status low after stamp mismatches");
    for (int k = 0; k < 8; k++) begin
      lumi_status = 3'(k);
      lumi_nibble = 16'($urandom);
      read_reg(`LROC_REG_LUMI_STATUS, value);
      check(value == k, $sformatf("LUMI_STATUS reads 0x%04h, expected %0d", value, k));
      read_reg(`LROC_REG_LUMI_NIBBLE, value);
      check(value == lumi_nibble, $sformatf("LUMI_NIBBLE reads 0x%04h, expected 0x%04h", value,
                                            lumi_nibble));
    end

    bcr_pending = 1'b1;
    crossings(LATENCY + 4);
    read_reg(`LROC_REG_STATUS, value);
    check(!value[ST_DESYNC], "desync status still high one latency after a BCR reload");

    mismatch_on = 1'b1;
    crossings(3);
    quiet();
    read_reg(`LROC_REG_STATUS, value);
    check(value[ST_DESYNC], "desync status low after new mismatches");

    latency_pending = 1'b1;
    crossings(LATENCY + 4);
    read_reg(`LROC_REG_STATUS, value);
    check(!value[ST_DESYNC], "desync status still high one latency after a latency write");

    quiet();
    check_counters("stamp checks");
  endtask

  // With INJ_CTRL[0] set the trigger for crossing P + L is released in
  // crossing P + L + 5, where P = D + 1 + coarse.
  task automatic injection(bit auto_trigger, int coarse, int fine, int width);
    int d;
    int p;
    cfg_inj_auto         = auto_trigger;
    cfg_inj_coarse       = coarse;
    cfg_inj_fine         = fine;
    cfg_inj_width        = width;
    pulse_cycles         = 0;
    pulse_first_crossing = -1;
    pulse_first_phase    = -1;
    trig_crossing.delete();

    inject_pending = 1'b1;
    while (bx_phase != `LROC_PHASE_CMD || inject_pending) step();
    d = crossing;
    p = d + 1 + coarse;
    crossings(coarse + LATENCY + 20);

    check(pulse_first_crossing == p && pulse_first_phase == fine,
          $sformatf("injection pulse starts in crossing %0d phase %0d, expected %0d phase %0d",
                    pulse_first_crossing - d, pulse_first_phase, p - d, fine));
    check(pulse_cycles == width, $sformatf("injection pulse of %0d cycles, expected %0d",
                                           pulse_cycles, width));
    if (auto_trigger) begin
      check(trig_crossing.size() == 1 && trig_crossing[0] == p + LATENCY + 5,
            $sformatf("%0d automatic triggers, first in crossing D+%0d, expected one in D+%0d",
                      trig_crossing.size(), (trig_crossing.size() > 0) ? trig_crossing[0] - d : -1,
                      p + LATENCY + 5 - d));
    end else begin
      check(trig_crossing.size() == 0, "automatic trigger without INJ_CTRL[0]");
    end
  endtask

  // Luminosity blocks always wait, monitoring falls due every crossing and
  // register blocks come at random.
  task automatic test_service();
    reset_dut();
    cfg_mon_interval = 16'd1;
    ready_percent = 60;
    last_kind = 0;
    svc_on = 1'b1;
    crossings(4000);
    check(n_mon > 500 && lumi_seen > 500 && rb_seen > 100, $sformatf(
          "too few blocks: %0d monitoring, %0d luminosity, %0d register", n_mon, lumi_seen,
          rb_seen));
    check(lumi_sent - lumi_seen <= 1 && rb_sent - rb_seen <= 5, $sformatf(
          "blocks missing: luminosity %0d of %0d, register %0d of %0d", lumi_seen, lumi_sent,
          rb_seen, rb_sent));
    $display("service: %0d monitoring, %0d luminosity, %0d register blocks", n_mon, lumi_seen,
             rb_seen);
  endtask

  // The lane takes nothing until monitoring and luminosity blocks both wait
  // behind a held register block, so the first choice between the two after
  // a periphery reset is seen. Monitoring is off until the register block is
  // held, because an empty slot takes the first block at once.
  task automatic service_after_reset(string when);
    int expected[5];
    expected         = '{`LROC_BT_REGISTER, `LROC_BT_MONITOR, `LROC_BT_LUMI_DATA,
                         `LROC_BT_MONITOR, `LROC_BT_LUMI_DATA};
    order_on         = 1'b1;
    order_rb         = 1'b0;
    order_lumi       = 1'b0;
    order_ready      = 1'b0;
    order_keep_mon   = 1'b0;
    cfg_mon_interval = 16'd0;
    reset_dut();
    order_kinds.delete();

    // register block held
    order_rb = 1'b1;
    crossings(4);
    check(!order_rb && m_svc_valid && m_svc_block[63:56] == `LROC_BT_REGISTER,
          $sformatf("%s: register block not held", when));

    // both kinds wait behind it
    cfg_mon_interval = 16'd1;
    order_lumi       = 1'b1;
    crossings(20);
    check(order_kinds.size() == 0, $sformatf("%s: a block left while the lane took none", when));

    // the lane takes one block per crossing
    order_ready = 1'b1;
    crossings(8);
    check(order_kinds.size() >= 5, $sformatf("%s: %0d blocks left in 8 crossings", when,
                                             order_kinds.size()));
    for (int k = 0; k < 5 && k < order_kinds.size(); k++)
      check(order_kinds[k] == expected[k], $sformatf(
            "%s: block %0d after the reset has type 0x%02h, expected 0x%02h", when, k,
            order_kinds[k], expected[k]));
  endtask

  // The second reset comes while a monitoring block is held, so the turns
  // alone would give luminosity the next slot.
  task automatic test_service_reset();
    service_after_reset("first reset");
    order_keep_mon = 1'b1;
    crossings(4);
    check(m_svc_valid && m_svc_block[63:56] == `LROC_BT_MONITOR &&
          order_kinds[$] == `LROC_BT_LUMI_DATA,
          "no monitoring block held after a luminosity block before the second reset");
    service_after_reset("second reset");
    $display("service_reset: %0d blocks after the second reset", order_kinds.size());
  endtask

  // The merging counters and lock come from the merging unit. They are read
  // at 0x38 to 0x3C and in STATUS bit 6, and a CNT_CLEAR write gives the unit
  // one clear pulse.
  always @(posedge clk_per) if (cnt_clear) n_clear++;

  task automatic test_merge();
    int value;
    int clears;
    reset_dut();
    quiet();
    for (int round = 0; round < 8; round++) begin
      merge_locked = round[0];
      foreach (merge_counts[k]) merge_counts[k] = 16'($urandom());
      if (round == 7) foreach (merge_counts[k]) merge_counts[k] = 16'hFFFF;
      crossings(1);
      read_reg(`LROC_REG_STATUS, value);
      check(value[ST_MERGE_LOCKED] == merge_locked, $sformatf(
            "STATUS bit 6 reads %0d, merging lock %0d", value[ST_MERGE_LOCKED], merge_locked));
      check(value[15:ST_LAST+1] == 0, $sformatf(
            "STATUS reads 0x%04h, bits 15:%0d not zero", value, ST_LAST + 1));
      for (int k = 0; k < 5; k++) begin
        read_reg(`LROC_REG_CNT_MRG_HDR + k, value);
        check(value == merge_counts[k], $sformatf("merging counter 0x%02h reads 0x%04h, expected 0x%04h",
              `LROC_REG_CNT_MRG_HDR + k, value, merge_counts[k]));
      end
      read_reg(`LROC_REG_CNT_MRG_FULL + 1, value);
      check(value == 0, $sformatf("address 0x3D reads 0x%04h", value));
    end

    // one clear pulse per CNT_CLEAR write, none for reads
    clears = n_clear;
    read_reg(`LROC_REG_CNT_CLEAR, value);
    check(n_clear == clears, "clear pulse on a read");
    clear_pending = 1'b1;
    crossings(2);
    check(n_clear == clears + 1, $sformatf("%0d clear pulses for one CNT_CLEAR write",
                                           n_clear - clears));

    // monitoring blocks never carry the merging counters, and their status
    // has the lock
    cfg_mon_interval = 16'd1;
    mon_watch = 1'b1;
    for (int round = 0; round < 4; round++) begin
      merge_locked = round[0];
      lock_check = 1'b0;
      crossings(5);
      lock_check = 1'b1;
      crossings(100);
    end
    lock_check = 1'b0;
    mon_watch = 1'b0;
    check(n_watched > 300, $sformatf("only %0d monitoring blocks", n_watched));
  endtask

  task automatic test_inject();
    reset_dut();
    injection(1'b1, 3, 4, 5);
    injection(1'b0, 0, 0, 2);
    injection(1'b1, 7, 9, 1);
    injection(1'b1, 0, 0, 12);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    crossing = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "counters";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test %s", test_name);

    // reset from time zero, since registers start at random values
    rst_per          = 1'b1;
    rst_any_per      = 1'b1;
    bx_phase         = `LROC_PHASE_LAST;
    bcr              = 1'b0;
    inject           = 1'b0;
    bad_frame        = 1'b0;
    locked           = 1'b1;
    merge_locked     = 1'b0;
    foreach (merge_counts[k]) merge_counts[k] = '0;
    n_clear          = 0;
    lock_check       = 1'b0;
    mon_watch        = 1'b0;
    n_watched        = 0;
    trig_busy        = 1'b0;
    trig_lost        = 1'b0;
    tag_err          = 1'b0;
    req_err          = 1'b0;
    timeout          = 1'b0;
    evcnt            = '0;
    next_tag         = '0;
    marker_err       = 1'b0;
    trunc            = 1'b0;
    cfg_latency      = LATENCY;
    cfg_orbit        = ORBIT;
    cfg_inj_auto     = 1'b0;
    cfg_inj_coarse   = '0;
    cfg_inj_fine     = '0;
    cfg_inj_width    = '0;
    cfg_mon_interval = '0;
    cfg_dsy_interval = 16'd1;
    latency_written  = 1'b0;
    orbit_written    = 1'b0;
    correction       = 1'b0;
    s_mon_wr_valid   = 1'b0;
    s_mon_rd_valid   = 1'b0;
    s_mon_addr       = '0;
    s_mon_wdata      = '0;
    s_stamp_rsp_valid = 1'b0;
    s_stamp_rsp_data = '0;
    col_loss         = '0;
    col_stall        = '0;
    flood            = 1'b0;
    random_events    = 1'b0;
    mismatch_on      = 1'b0;
    bcr_percent      = 20;
    loss_flood[0]    = 384;
    loss_flood[1]    = 1000;
    rd_pending       = 1'b0;
    rd_addr          = 0;
    clear_pending    = 1'b0;
    bcr_pending      = 1'b0;
    latency_pending  = 1'b0;
    inject_pending   = 1'b0;
    reference        = 0;
    bcr_seen         = 1'b0;
    bcr_crossing     = 0;
    rsp_due          = 1'b0;
    lumi_ext         = 1'b0;
    lumi_status      = '0;
    lumi_nibble      = '0;
    s_lumi_valid     = 1'b0;
    s_lumi_block     = '0;
    s_rb_valid       = 1'b0;
    s_rb_addr        = '0;
    s_rb_data        = '0;
    m_svc_ready      = 1'b0;
    svc_on           = 1'b0;
    order_on         = 1'b0;
    order_rb         = 1'b0;
    order_lumi       = 1'b0;
    order_ready      = 1'b0;
    order_keep_mon   = 1'b0;

    case (test_name)
      "counters":      test_counters();
      "stamps":        test_stamps();
      "inject":        test_inject();
      "service":       test_service();
      "service_reset": test_service_reset();
      "merge":         test_merge();
      default:         fail({"unknown test ", test_name});
    endcase

    $display("%s: %0d crossings, %0d checks", test_name, crossing, checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
