// =============================================================================
// tb_region.sv : testbench of one region with its buffer
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_region;
  import lroc_region_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // One crossing is 100 time units. Inputs from the column base change 1 unit
  // after the edge and outputs are sampled 5 units before the next edge.
  localparam int BX_HALF = 50;
  localparam int PER_HALF = 5;
  localparam int SAMPLE_AT = 95;
  localparam int MAX_ERRORS = 20;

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
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                         rst;
  logic                                         flush;
  logic [             `LROC_PIX_PER_REGION-1:0] disc_i;
  logic [             `LROC_PIX_PER_REGION-1:0] inj_o;
  logic [`LROC_PIX_PER_REGION*`LROC_TRIM_W-1:0] trim_o;
  logic                                         inj_pulse;
  logic                                         masked;
  logic [                    `LROC_STAMP_W-1:0] latency_eff;
  logic                                         tb_valid;
  logic [                      `LROC_TAG_W-1:0] tb_tag;
  logic [                   `LROC_OFFSET_W-1:0] tb_offset;
  logic [                                  2:0] op;
  logic [                      `LROC_TAG_W-1:0] op_tag;
  logic                                         reload;
  logic [                    `LROC_STAMP_W-1:0] reload_stamp;
  logic                                         reload_flush;
  logic                                         drain_active;
  logic [                      `LROC_TAG_W-1:0] drain_tag;
  logic                                         drain_req;
  logic                                         drain_grant;
  logic [                                 21:0] drain_record;
  logic [                     `LROC_LOSS_W-1:0] loss;
  logic [                     `LROC_LOSS_W-1:0] dropped;
  logic                                         hit;
  logic [             `LROC_PIX_PER_REGION-1:0] cfg_we;
  logic [                   `LROC_PIXCFG_W-1:0] cfg_wdata;
  logic                                         cfg_rd_sel;
  logic                                         cfg_rd_stamp;
  logic [                      `LROC_PIX_W-1:0] cfg_rd_pix;
  logic [                    `LROC_RDATA_W-1:0] cfg_rdata;

  lroc_region dut (
      .clk_bx      (clk_bx),
      .rst         (rst),
      .flush       (flush),
      .disc_i      (disc_i),
      .inj_o       (inj_o),
      .trim_o      (trim_o),
      .inj_pulse   (inj_pulse),
      .masked      (masked),
      .latency_eff (latency_eff),
      .tb_valid    (tb_valid),
      .tb_tag      (tb_tag),
      .tb_offset   (tb_offset),
      .op          (op),
      .op_tag      (op_tag),
      .reload      (reload),
      .reload_stamp(reload_stamp),
      .reload_flush(reload_flush),
      .drain_active(drain_active),
      .drain_tag   (drain_tag),
      .drain_req   (drain_req),
      .drain_grant (drain_grant),
      .drain_record(drain_record),
      .loss        (loss),
      .dropped     (dropped),
      .hit         (hit),
      .cfg_we      (cfg_we),
      .cfg_wdata   (cfg_wdata),
      .cfg_rd_sel  (cfg_rd_sel),
      .cfg_rd_stamp(cfg_rd_stamp),
      .cfg_rd_pix  (cfg_rd_pix),
      .cfg_rdata   (cfg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  region_model        model;
  region_in_t         in;
  region_out_t        last;
  string              test_name;
  int unsigned        seed;
  int                 errors;
  int                 hand_checks;
  int                 now;
  int                 watchdog_limit;
  bit                 checking;

  // persistent inputs
  bit          [ 8:0] lat_eff;
  bit                 mask_col;
  bit                 draining;
  bit          [ 5:0] drain_tag_q;

  // discriminator drive: crossings left high, and crossings forced low
  int                 high_left      [ PIXELS];
  int                 low_hold       [ PIXELS];

  // allocation record
  int                 alloc_cross    [ENTRIES];

  // sampled outputs of the last crossing
  bit                 s_req;
  bit          [21:0] s_record;
  int                 s_loss;
  int                 s_dropped;
  bit                 s_hit;
  bit          [ 8:0] s_rdata;

  // statistics
  int                 n_grants;
  int                 n_drains;
  int                 n_drops;
  int                 n_reloads;
  int                 n_resets;
  int                 n_reads;

  // losses of a masked region in a changing reload, which the documents leave
  // open, by the count seen
  int                 open_loss_low;
  int                 open_loss_high;

  // injection pulse in clk_per steps, checked against the enables
  bit                 inj_mode;

  always @(posedge clk_per) begin
    if (inj_mode) begin
      #1;
      inj_pulse = $urandom_range(0, 1);
      #1;
      if (checking) begin
        for (int p = 0; p < PIXELS; p++)
        if (inj_o[p] !== (inj_pulse & model.inj_enable(p)))
          fail($sformatf("inj_o pixel %0d is %b with pulse %b", p, inj_o[p], inj_pulse));
      end
    end
  end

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
  // One crossing
  // ---------------------------------------------------------------------------
  function automatic region_in_t idle();
    region_in_t i;
    i = idle_inputs(lat_eff);
    i.masked = mask_col;
    i.drain_active = draining;
    i.drain_tag = drain_tag_q;
    return i;
  endfunction

  task automatic drive(region_in_t i);
    rst          = i.rst;
    flush        = i.flush;
    masked       = i.masked;
    latency_eff  = i.latency_eff;
    tb_valid     = i.tb_valid;
    tb_tag       = i.tb_tag;
    tb_offset    = i.tb_offset;
    op           = i.op;
    op_tag       = i.op_tag;
    reload       = i.reload;
    reload_stamp = i.reload_stamp;
    reload_flush = i.reload_flush;
    drain_active = i.drain_active;
    drain_tag    = i.drain_tag;
    drain_grant  = i.drain_grant;
    cfg_we       = i.cfg_we;
    cfg_wdata    = i.cfg_wdata;
    cfg_rd_sel   = i.cfg_rd_sel;
    cfg_rd_stamp = i.cfg_rd_stamp;
    cfg_rd_pix   = i.cfg_rd_pix;
  endtask

  function automatic bit [3:0] disc_value();
    bit [3:0] d;
    for (int p = 0; p < PIXELS; p++) begin
      if (low_hold[p] > 0) begin
        low_hold[p]--;
        high_left[p] = 0;
      end
      d[p] = high_left[p] > 0;
      if (high_left[p] > 0) high_left[p]--;
    end
    return d;
  endfunction

  function automatic void check_static();
    for (int p = 0; p < PIXELS; p++) begin
      if (trim_o[5*p+:5] !== model.trim(p))
        fail($sformatf("trim_o pixel %0d is %0d, expected %0d", p, trim_o[5*p+:5], model.trim(p)));
      if (inj_o[p] !== (inj_pulse & model.inj_enable(p)))
        fail($sformatf(
             "inj_o pixel %0d is %b with pulse %b and enable %b",
             p,
             inj_o[p],
             inj_pulse,
             model.inj_enable(
                 p
             )
             ));
    end
  endfunction

  function automatic void compare(region_out_t exp);
    if (checking && s_hit !== exp.formed)
      fail($sformatf("hit pulse %b, expected %b", s_hit, exp.formed));
    if (!checking || !exp.check) return;
    if ($isunknown(loss) || s_loss < exp.loss_lo || s_loss > exp.loss_hi)
      fail($sformatf("loss %0d, expected %0d to %0d", loss, exp.loss_lo, exp.loss_hi));
    else if (exp.loss_lo != exp.loss_hi) begin
      if (s_loss == exp.loss_lo) open_loss_low++;
      else open_loss_high++;
    end
    if (exp.req_known) begin
      if ($isunknown(dropped) || s_dropped < exp.dropped_lo || s_dropped > exp.dropped_hi)
        fail($sformatf("dropped %0d, expected %0d to %0d", dropped, exp.dropped_lo, exp.dropped_hi
             ));
      if (drain_req !== exp.drain_req)
        fail($sformatf("drain_req %b, expected %b (tag %0d)", drain_req, exp.drain_req, drain_tag));
      else if (exp.drain_req && ((s_record ^ exp.record) & exp.record_care) != 0)
        fail($sformatf(
             "drain_record %h, expected %h under care %h", s_record, exp.record, exp.record_care));
    end
    if (exp.rdata_known && cfg_rdata !== exp.rdata)
      fail($sformatf("cfg_rdata %h, expected %h", cfg_rdata, exp.rdata));
  endfunction

  // One crossing with the inputs in 'in'. The test thread sets 'go' 1 unit
  // after the edge that starts the crossing and waits until it is cleared 1
  // unit after the next edge; the one-crossing fields are then idle again.
  bit go;

  initial begin
    go = 1'b0;
    forever begin
      int                d;
      bit          [3:0] dv;
      region_out_t       pre_out;
      wait (go);
      pre_out = model.peek(in);
      if (in.drain_grant && !pre_out.drain_req) in.drain_grant = 1'b0;
      drive(in);
      dv = disc_value();
      d  = 1 + $urandom_range(0, 80);
      #(d);
      disc_i = dv;
      #(SAMPLE_AT - 1 - d);
      s_req     = drain_req;
      s_record  = drain_record;
      s_loss    = loss;
      s_dropped = dropped;
      s_hit     = hit;
      s_rdata   = cfg_rdata;
      if (checking) check_static();
      last = model.step(in, disc_i);
      compare(last);
      if (last.stored) alloc_cross[last.alloc_entry] = now;
      if (last.granted_entry >= 0) n_grants++;
      if (in.cfg_rd_sel) n_reads++;
      now++;
      if (now > watchdog_limit) begin
        fail("watchdog: crossing limit reached");
        finish_test();
      end
      @(posedge clk_bx);
      #1;
      in = idle();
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

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // A pulse started now rises in this crossing and is allocated two crossings later.
  function automatic void pulse(int p, int len);
    high_left[p] = len;
  endfunction

  function automatic void pulse_map(bit [3:0] map, int len);
    for (int p = 0; p < PIXELS; p++) if (map[p]) high_left[p] = len;
  endfunction

  function automatic bit pixels_quiet(int p);
    return high_left[p] == 0 && !model.disc_d1[p] && !model.disc_d2[p] && !model.disc_d3[p] &&
        disc_i[p] == 1'b0;
  endfunction

  task automatic reset_region(bit matrix, int len = 2);
    for (int p = 0; p < PIXELS; p++) low_hold[p] = len + 4;
    draining = 1'b0;
    for (int k = 0; k < len; k++) begin
      in.rst = matrix;
      in.flush = 1'b1;
      in.drain_active = 1'b0;
      xing();
    end
    n_resets++;
  endtask

  task automatic do_reload(bit [8:0] value, bit flush_untagged = 1'b0);
    in.reload = 1'b1;
    in.reload_stamp = value;
    in.reload_flush = flush_untagged;
    n_reloads++;
    xing();
  endtask

  task automatic start_up(bit [8:0] latency, bit [8:0] first_stamp = 9'd0);
    lat_eff = latency;
    mask_col = 1'b0;
    draining = 1'b0;
    in = idle();
    reset_region(1'b1, 3);
    checking = 1'b1;
    tick(3);
    do_reload(first_stamp);
    tick(2);
  endtask

  // drain a tag to the end, granting in every crossing
  task automatic drain_all(bit [5:0] tag, output int count, input int max_cross = 40);
    count = 0;
    draining = 1'b1;
    drain_tag_q = tag;
    n_drains++;
    in = idle();
    for (int k = 0; k < max_cross; k++) begin
      if (!model.holds_tag(tag)) break;
      in.drain_grant = 1'b1;
      xing();
      count++;
    end
    draining = 1'b0;
    in = idle();
  endtask

  // drain a tag and compare the maps of its records in order
  task automatic drain_expect(bit [5:0] tag, bit [3:0] maps[$], string what);
    int k;
    draining = 1'b1;
    drain_tag_q = tag;
    n_drains++;
    in = idle();
    k  = 0;
    while (model.holds_tag(
        tag
    ) && k < 40) begin
      in.drain_grant = 1'b1;
      xing();
      if (k < maps.size())
        hand(s_req && s_record[21:18] == maps[k], $sformatf(
             "%s: record %0d of tag %0d has map %b, expected %b",
             what,
             k,
             tag,
             s_record[21:18],
             maps[k]
             ));
      k++;
    end
    hand(k == maps.size(), $sformatf(
         "%s: tag %0d drained %0d records, expected %0d", what, tag, k, maps.size()));
    in = idle();
    xing();
    hand(!s_req, $sformatf("%s: drain_req stays high after tag %0d is empty", what, tag));
    draining = 1'b0;
    in = idle();
  endtask

  // run until crossing c starts
  task automatic run_to(int c);
    while (now < c) xing();
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  // A trigger in the crossing entry 5 expires, while entries 0 to 4 hold
  // tagged hits; the neighbours of that crossing miss it.
  task automatic test_trigger_at_expiry();
    int       a0;
    bit [3:0] maps[$];
    start_up(9'd30);
    a0 = now + 2;
    for (int e = 0; e < ENTRIES; e++) begin
      pulse(e % PIXELS, 1);
      xing();
    end
    tick(2);
    for (int e = 0; e < ENTRIES; e++)
      hand(alloc_cross[e] == a0 + e, $sformatf("entry %0d allocated", e));
    for (int e = 0; e < ENTRIES - 1; e++) begin
      run_to(a0 + e + 30);
      in.tb_valid = 1'b1;
      in.tb_tag = 6'd10 + e;
      in.tb_offset = e % 4;
      xing();
    end
    hand(model.count_state(E_TAGGED) == 5, "five tagged entries");
    run_to(a0 + 5 + 30);
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd20;
    in.tb_offset = 2'd3;
    xing();
    tick(1);
    maps = {4'b0010};
    drain_expect(6'd20, maps, "tagged at expiry");
    for (int e = 0; e < ENTRIES - 1; e++) begin
      bit [3:0] one[$];
      one = {4'b0001 << (e % PIXELS)};
      drain_expect(6'd10 + e, one, "five tagged");
    end

    // window that ends one crossing early and starts one crossing late
    a0 = now + 2;
    pulse(0, 1);
    tick(3);
    run_to(a0 + 29);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd30;
    xing();
    xing();
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd31;
    xing();
    tick(1);
    hand(model.occupancy() == 0, "missed trigger frees the entry");
    maps.delete();
    drain_expect(6'd30, maps, "early trigger");
    drain_expect(6'd31, maps, "late trigger");
  endtask

  // Every ToT code, a multi-pixel hit, and ToT still counting at expiry.
  task automatic run_tot(bit [8:0] latency, int n, bit [3:0] map);
    int a0;
    int code;
    bit ok;
    a0 = now + 2;
    pulse_map(map, n);
    tick(3);
    run_to(a0 + latency);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd7;
    xing();
    code = (n < latency) ? ((n > 15) ? 15 : n) : 15;
    draining = 1'b1;
    drain_tag_q = 6'd7;
    in = idle();
    in.drain_grant = 1'b1;
    xing();
    ok = s_req && s_record[21:18] == map;
    for (int p = 0; p < PIXELS; p++) if (map[p]) ok &= s_record[2+4*p+:4] == code;
    hand(ok, $sformatf(
         "ToT of %0d crossings with latency %0d: record %h, expected code %0d",
         n,
         latency,
         s_record,
         code
         ));
    draining = 1'b0;
    in = idle();
    while (high_left[0] > 0 || high_left[1] > 0 || high_left[2] > 0 || high_left[3] > 0) xing();
    tick(3);
  endtask

  task automatic test_tot_codes();
    int a0;
    start_up(9'd40);
    for (int n = 1; n <= 20; n++) run_tot(9'd40, n, 4'b0001 << (n % 4));
    run_tot(9'd40, 39, 4'b0100);
    run_tot(9'd40, 40, 4'b0100);
    run_tot(9'd40, 41, 4'b1000);

    // short latency, so that codes below 15 meet the expiry
    lat_eff = 9'd8;
    in = idle();
    in.reload = 1'b1;
    in.reload_stamp = model.stamp + 9'd1;
    in.reload_flush = 1'b1;
    xing();
    tick(2);
    for (int n = 5; n <= 10; n++) run_tot(9'd8, n, 4'b0010);

    // four pixels of one hit with their own lengths
    lat_eff = 9'd40;
    in = idle();
    in.reload = 1'b1;
    in.reload_stamp = model.stamp + 9'd1;
    in.reload_flush = 1'b1;
    xing();
    tick(2);
    a0 = now + 2;
    for (int p = 0; p < PIXELS; p++) pulse(p, 3 * p + 2);
    tick(3);
    run_to(a0 + 40);
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd9;
    in.tb_offset = 2'd1;
    xing();
    draining = 1'b1;
    drain_tag_q = 6'd9;
    in = idle();
    in.drain_grant = 1'b1;
    xing();
    hand(s_req && s_record == {4'b1111, 4'd11, 4'd8, 4'd5, 4'd2, 2'd1}, $sformatf(
         "four-pixel record %h", s_record));
    draining = 1'b0;
    in = idle();
    tick(2);

    // an entry that expires untagged while its pixel counts is reused by
    // another pixel, and the late write must not reach the new hit
    lat_eff = 9'd8;
    in = idle();
    in.reload = 1'b1;
    in.reload_stamp = model.stamp + 9'd1;
    in.reload_flush = 1'b1;
    xing();
    tick(2);
    a0 = now + 2;
    pulse(0, 20);
    tick(10);
    pulse(1, 3);
    pulse(0, 0);
    tick(3);
    hand(alloc_cross[0] == now - 1, "reused entry 0 after untagged expiry");
    run_to(alloc_cross[0] + 8);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd11;
    xing();
    draining = 1'b1;
    drain_tag_q = 6'd11;
    in = idle();
    in.drain_grant = 1'b1;
    xing();
    hand(s_req && s_record[21:18] == 4'b0010 && s_record[9:6] == 4'd3, $sformatf(
         "reused entry record %h", s_record));
    draining = 1'b0;
    in = idle();
    tick(4);
  endtask

  // Seventh hit lost, lowest free entry, and reuse one crossing after a free.
  task automatic test_alloc_reuse();
    int       a0;
    int       x;
    int       cnt;
    bit [3:0] maps[$];
    start_up(9'd30);
    a0 = now + 2;
    // six hits in entries 0 to 5
    for (int e = 0; e < ENTRIES; e++) begin
      pulse(e % PIXELS, 1);
      xing();
    end
    // the seventh is lost
    pulse(2, 1);
    tick(3);
    hand(last.lost_hit && s_loss == 1, "seventh hit is lost and counted");
    tick(1);
    // tag every entry but 3, which expires untagged in a0 + 33
    for (int c = a0 + 30; c <= a0 + 35; c++) begin
      run_to(c);
      if (c != a0 + 33) begin
        in.tb_valid = 1'b1;
        in.tb_tag = 6'd5;
        in.tb_offset = c - a0 - 30 < 4 ? c - a0 - 30 : 3;
      end
      if (c == a0 + 31) pulse(1, 1);  // allocated in a0 + 33, entry 3 not yet free
      if (c == a0 + 32) pulse(2, 1);  // allocated in a0 + 34, takes entry 3
      xing();
      if (c == a0 + 33)
        hand(last.lost_hit && s_loss == 1, "hit in the crossing of the expiry is lost");
      if (c == a0 + 34)
        hand(last.stored && last.alloc_entry == 3 && s_loss == 0,
             "hit one crossing after the expiry takes entry 3");
    end
    tick(2);

    // one grant on tag 5 frees entry 0
    x = now + 2;
    pulse(3, 1);  // allocated in x, lost
    xing();
    pulse(0, 1);  // allocated in x + 1, takes entry 0
    xing();
    draining = 1'b1;
    drain_tag_q = 6'd5;
    in = idle();
    in.drain_grant = 1'b1;
    hand(now == x, "grant crossing");
    xing();
    hand(last.granted_entry == 0 && last.lost_hit && s_loss == 1,
         "hit in the crossing of a grant is lost");
    draining = 1'b0;
    in = idle();
    xing();
    hand(last.stored && last.alloc_entry == 0 && s_loss == 0, "hit after a grant takes entry 0");

    // a drop of tag 5 frees entries 1, 2, 4, 5; a hit in the drop crossing is lost
    pulse(1, 1);
    xing();
    pulse(2, 1);
    xing();
    in.op = OP_DROP_ONE;
    in.op_tag = 6'd5;
    xing();
    hand(s_dropped == 4, $sformatf("drop frees four tagged entries, dropped %0d", s_dropped));
    hand(last.lost_hit && s_loss == 1, "hit in the crossing of a drop is lost");
    xing();
    hand(last.stored && last.alloc_entry == 1, "hit after a drop takes entry 1");

    // tag entries 3 (pixel 2, oldest), 0 (pixel 0) and 1 (pixel 2) with tag 6;
    // the drain gives them in entry order
    for (int k = 0; k < 70; k++) begin
      in = idle();
      for (int e = 0; e < ENTRIES; e++) begin
        if (model.state[e] == E_HIT && 9'(model.stamp - lat_eff) == model.stamp_of[e]) begin
          in.tb_valid = 1'b1;
          in.tb_tag   = 6'd6;
        end
      end
      xing();
      if (model.count_state(E_HIT) == 0) break;
    end
    maps = {4'b0001, 4'b0100, 4'b0100};
    drain_expect(6'd6, maps, "entry order after reuse");
    drain_all(6'd5, cnt);
    hand(cnt == 0, "tag 5 was dropped");
  endtask

  // Untagged expiry frees all six entries for the next hits.
  task automatic test_expiry_frees();
    int a0;
    start_up(9'd12);
    a0 = now + 2;
    for (int e = 0; e < ENTRIES; e++) begin
      pulse(e % PIXELS, 1);
      xing();
    end
    tick(2);
    hand(model.occupancy() == 6, "six entries held");
    run_to(a0 + 12 + 5);
    xing();
    hand(model.occupancy() == 0, "every entry expired and freed");
    for (int e = 0; e < ENTRIES; e++) begin
      pulse(e % PIXELS, 1);
      xing();
    end
    tick(2);
    hand(model.occupancy() == 6 && model.hits_lost == 0, "six new hits stored");
    tick(20);
  endtask

  // Drop and drain grant on one entry, drops during a window and of an entry
  // tagged in the same crossing.
  task automatic test_drops();
    int       a0;
    int       cnt;
    bit [3:0] maps[$];
    start_up(9'd20);

    // three entries of tag 3, then grant and DROP_ONE 3 in one crossing
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    xing();
    pulse(2, 1);
    tick(3);
    run_to(a0 + 20);
    for (int k = 0; k < 3; k++) begin
      in.tb_valid = 1'b1;
      in.tb_tag = 6'd3;
      in.tb_offset = k;
      xing();
    end
    draining = 1'b1;
    drain_tag_q = 6'd3;
    in = idle();
    in.drain_grant = 1'b1;
    in.op = OP_DROP_ONE;
    in.op_tag = 6'd3;
    xing();
    hand(s_req && s_record[21:18] == 4'b0001 && s_record[1:0] == 2'd0,
         "granted entry gives its record in the drop crossing");
    hand(s_dropped == 2, $sformatf("drop with grant counts two, got %0d", s_dropped));
    xing();
    hand(!s_req, "nothing of tag 3 left");
    draining = 1'b0;
    in = idle();
    tick(2);

    // DROP_ALL_BUT 8 while tag 9 is being put on entries
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    xing();
    pulse(2, 1);
    xing();
    pulse(3, 1);
    tick(3);
    run_to(a0 + 20);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd8;
    xing();  // entry 0 takes tag 8
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd9;
    in.tb_offset = 2'd0;
    xing();  // entry 1 takes tag 9
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd9;
    in.tb_offset = 2'd1;
    in.op = OP_DROP_ALL_BUT;
    in.op_tag = 6'd8;
    xing();  // entry 1 dropped, entry 2 tagged and dropped in the same crossing
    hand(s_dropped >= 1 && s_dropped <= 2, $sformatf("drop in window dropped %0d", s_dropped));
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd9;
    in.tb_offset = 2'd2;
    xing();  // entry 3 takes tag 9 after the drop
    tick(1);
    maps = {4'b1000};
    drain_expect(6'd9, maps, "window after DROP_ALL_BUT");
    maps = {4'b0001};
    drain_expect(6'd8, maps, "kept tag");

    // DROP_ONE in the crossing the entry takes that tag
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    tick(3);
    run_to(a0 + 20);
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd12;
    in.op = OP_DROP_ONE;
    in.op_tag = 6'd12;
    xing();
    in.tb_valid = 1'b1;
    in.tb_tag = 6'd12;
    in.tb_offset = 2'd1;
    xing();
    tick(1);
    maps = {4'b0010};
    drain_expect(6'd12, maps, "drop of an entry tagged in the same crossing");

    // DROP_ALL
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    tick(3);
    run_to(a0 + 20);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd13;
    xing();
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd14;
    xing();
    in.op = OP_DROP_ALL;
    in.op_tag = 6'd13;
    xing();
    hand(s_dropped == 2, $sformatf("DROP_ALL dropped %0d", s_dropped));
    drain_all(6'd13, cnt);
    hand(cnt == 0, "DROP_ALL freed tag 13");
    drain_all(6'd14, cnt);
    hand(cnt == 0, "DROP_ALL freed tag 14");
  endtask

  // Reloads that change the stamp, that keep it, and that flush.
  task automatic test_reload();
    int       a0;
    bit [3:0] maps[$];
    start_up(9'd30, 9'd100);

    // two tagged and three untagged entries, none expiring near the reloads
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    xing();
    run_to(a0 + 18);
    pulse(2, 1);
    xing();
    pulse(3, 1);
    xing();
    pulse(0, 1);
    xing();
    run_to(a0 + 30);
    for (int e = 0; e < 2; e++) begin
      in.tb_valid = 1'b1;
      in.tb_tag   = 6'd21;
      xing();
    end
    hand(model.occupancy() == 5 && model.count_state(E_TAGGED) == 2, "two tagged, three untagged");
    // a reload that keeps the stamp changes nothing
    do_reload(model.stamp + 9'd1);
    hand(s_loss == 0 && model.occupancy() == 5, "reload to the same stamp keeps the entries");
    // a reload that changes the stamp frees the three untagged entries
    do_reload(model.stamp + 9'd200);
    hand(s_loss == 3, $sformatf("changing reload counts three losses, got %0d", s_loss));
    hand(model.occupancy() == 2, "only the tagged entries are left");
    in.cfg_rd_sel   = 1'b1;
    in.cfg_rd_stamp = 1'b1;
    xing();
    hand(s_rdata == model.stamp - 9'd1, "stamp read after the reload");
    maps = {4'b0001, 4'b0010};
    drain_expect(6'd21, maps, "tagged entries survive the reload");

    // hits after the reload expire on the new stamps
    a0 = now + 2;
    pulse(3, 1);
    tick(3);
    run_to(a0 + 30);
    in.tb_valid = 1'b1;
    in.tb_tag   = 6'd22;
    xing();
    maps = {4'b1000};
    drain_expect(6'd22, maps, "expiry after the reload");

    // flushing reload with the stamp kept
    a0 = now + 2;
    pulse(0, 1);
    xing();
    pulse(1, 1);
    tick(4);
    do_reload(model.stamp + 9'd1, 1'b1);
    hand(s_loss == 2, $sformatf("flushing reload counts two losses, got %0d", s_loss));
    hand(model.occupancy() == 0, "flushing reload frees the untagged entries");
    tick(4);

    // changing reload in the crossing entry 0 expires untagged, with entry 1
    // untagged and a new hit allocated in that crossing
    a0 = now + 2;
    pulse(0, 1);
    tick(3);
    pulse(1, 1);
    tick(3);
    run_to(a0 + 28);
    pulse(2, 1);
    tick(2);
    hand(now == a0 + 30, "reload crossing");
    do_reload(model.stamp + 9'd50);
    hand(last.lost_hit && s_loss == 2, $sformatf(
         "reload with an expiring entry and a new hit counts two losses, got %0d", s_loss));
    hand(model.occupancy() == 0, "changing reload leaves no untagged entry");
    tick(40);
  endtask

  // No hit is stored before the first reload after either reset.
  task automatic test_reset_reload();
    int       a0;
    int       cnt;
    bit [3:0] maps[$];
    for (int matrix = 1; matrix >= 0; matrix--) begin
      start_up(9'd20);
      // tagged entries before the reset are gone after it
      a0 = now + 2;
      pulse(0, 1);
      tick(3);
      run_to(a0 + 20);
      in.tb_valid = 1'b1;
      in.tb_tag   = 6'd40;
      xing();
      hand(model.holds_tag(6'd40), "tagged before reset");
      reset_region(matrix[0], 2);
      hand(!checking || model.occupancy() == 0, "reset empties the buffer");
      // hits allocated two and one crossings before the reload, in it and after it
      tick(6);
      pulse(1, 1);
      xing();
      pulse(2, 1);
      xing();
      pulse(3, 1);
      xing();
      pulse(0, 1);
      xing();
      do_reload(9'd300);
      hand(s_loss == 0 && !last.stored, "no hit stored in the reload crossing");
      xing();
      hand(last.stored && s_loss == 0, "hit after the reload crossing is stored");
      tick(2);
      hand(model.occupancy() == 1 && model.state[0] == E_HIT && model.map_of[0] == 4'b0001,
           "only the hit after the reload is stored");
      drain_all(6'd40, cnt);
      hand(cnt == 0, "tag from before the reset is gone");
      for (int k = 0; k < 30; k++) begin
        in.tb_valid = 1'b1;
        in.tb_tag   = 6'd41;
        xing();
      end
      maps = {4'b0001};
      drain_expect(6'd41, maps, "first hit after the reload");
    end
  endtask

  // Masked pixel and masked column.
  task automatic test_mask();
    bit [3:0] maps[$];
    int       cnt;
    start_up(9'd20);
    in.cfg_we = 4'b0100;
    in.cfg_wdata = {5'd16, 1'b0, 1'b1};
    xing();
    tick(3);
    pulse_map(4'b0110, 2);
    tick(3);
    pulse(2, 1);
    tick(3);
    hand(model.occupancy() == 1 && model.map_of[0] == 4'b0010, "masked pixel leaves the hit map");
    for (int k = 0; k < 24; k++) begin
      in.tb_valid = 1'b1;
      in.tb_tag   = 6'd50;
      xing();
    end
    maps = {4'b0010};
    drain_expect(6'd50, maps, "masked pixel");

    // column mask frees held entries and stores nothing
    pulse(0, 1);
    tick(3);
    pulse(1, 1);
    tick(3);
    for (int k = 0; k < 20; k++) begin
      in.tb_valid = 1'b1;
      in.tb_tag   = 6'd51;
      xing();
    end
    hand(model.holds_tag(6'd51), "entries of tag 51 before the mask");
    tick(3);
    mask_col = 1'b1;
    in = idle();
    tick(3);
    pulse(3, 1);
    tick(5);
    hand(s_loss == 0 && model.occupancy() == 0, "masked column holds nothing");
    mask_col = 1'b0;
    in = idle();
    tick(3);
    drain_all(6'd51, cnt);
    hand(cnt == 0, "masked column dropped its entries");
    pulse(3, 1);
    tick(3);
    hand(model.occupancy() == 1, "unmasked column stores again");
    tick(30);
  endtask

  // Pixel configuration write and read-back, trim, injection and stamp read.
  task automatic test_config();
    bit [6:0] value[PIXELS];
    start_up(9'd20, 9'd77);
    for (int p = 0; p < PIXELS; p++) hand(model.trim(p) == 5'd16, "trim after reset");
    for (int round = 0; round < 8; round++) begin
      for (int p = 0; p < PIXELS; p++) begin
        value[p] = $urandom;
        in.cfg_we = 4'b0001 << p;
        in.cfg_wdata = value[p];
        xing();
      end
      for (int p = 0; p < PIXELS; p++) begin
        in.cfg_rd_sel   = 1'b1;
        in.cfg_rd_stamp = 1'b0;
        in.cfg_rd_pix   = p;
        xing();
        hand(s_rdata == {2'b00, value[p]}, $sformatf("read-back of pixel %0d", p));
        hand(trim_o[5*p+:5] == value[p][6:2], $sformatf("trim_o of pixel %0d", p));
      end
      // injection pulse in clk_per steps
      inj_mode = 1'b1;
      tick(3);
      inj_mode = 1'b0;
      // broadcast to the four pixels
      in.cfg_we = 4'b1111;
      in.cfg_wdata = $urandom;
      for (int p = 0; p < PIXELS; p++) value[p] = in.cfg_wdata;
      xing();
      in.cfg_rd_sel   = 1'b1;
      in.cfg_rd_stamp = 1'b1;
      xing();
      hand(s_rdata == model.stamp - 9'd1, "stamp read");
      in.cfg_rd_sel   = 1'b0;
      in.cfg_rd_stamp = 1'b1;
      xing();
      hand(s_rdata == 9'd0, "read data zero when not selected");
    end
    // a matrix reset restores the defaults
    reset_region(1'b1, 2);
    tick(1);
    for (int p = 0; p < PIXELS; p++) hand(trim_o[5*p+:5] == 5'd16, "trim_o after matrix reset");
    in.cfg_rd_sel = 1'b1;
    in.cfg_rd_pix = 2'd3;
    xing();
    hand(s_rdata == {2'b00, CFG_RESET}, "configuration after matrix reset");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic test_random(int crossings);
    bit [8:0] lat_choices  [$] = '{9'd4, 9'd5, 9'd7, 9'd12, 9'd25, 9'd60, 9'd504};
    int       hit_permille;
    int       win_left;
    bit [5:0] win_tag;
    bit [1:0] win_offset;
    bit [5:0] next_tag;
    int       reset_left;
    bit       reset_matrix;
    int       reload_wait;
    int       mask_left;
    int       stop;
    start_up(lat_choices[$urandom_range(0, lat_choices.size()-1)], $urandom);
    hit_permille = lat_eff > 100 ? $urandom_range(2, 8) : $urandom_range(20, 90);
    win_left = 0;
    next_tag = $urandom;
    reset_left = 0;
    reload_wait = 0;
    mask_left = 0;
    inj_mode = 1'b1;
    $display("random: latency %0d, hit rate %0d per mille per pixel", lat_eff, hit_permille);
    stop = now + crossings;
    while (now < stop) begin
      in = idle();

      // resets in mid-traffic
      if (reset_left == 0 && reload_wait == 0 && $urandom_range(0, 1999) == 0) begin
        reset_left   = $urandom_range(1, 3);
        reset_matrix = $urandom_range(0, 1);
        for (int p = 0; p < PIXELS; p++) low_hold[p] = reset_left + 4;
        draining  = 1'b0;
        mask_left = 0;
        mask_col  = 1'b0;
        n_resets++;
      end
      if (reset_left > 0) begin
        in = idle();
        in.rst = reset_matrix;
        in.flush = 1'b1;
        in.drain_active = 1'b0;
        reset_left--;
        if (reset_left == 0) reload_wait = $urandom_range(1, 8);
        xing();
        continue;
      end

      // discriminators
      for (int p = 0; p < PIXELS; p++) begin
        if (high_left[p] == 0 && low_hold[p] == 0 && !model.disc_d1[p] && $urandom_range(
                0, 999
            ) < hit_permille) begin
          case ($urandom_range(
              0, 9
          ))
            0:       high_left[p] = $urandom_range(15, 60);
            1, 2:    high_left[p] = $urandom_range(6, 14);
            default: high_left[p] = $urandom_range(1, 5);
          endcase
        end
      end
      // sometimes several pixels rise together
      if ($urandom_range(0, 99) < 5) begin
        int len = $urandom_range(1, 8);
        for (int p = 0; p < PIXELS; p++)
        if (high_left[p] == 0 && low_hold[p] == 0 && !model.disc_d1[p] && $urandom_range(0, 1))
          high_left[p] = len;
      end

      // trigger windows, a newer trigger takes over
      if ((win_left == 0 && $urandom_range(
              0, 99
          ) < 8) || (win_left > 0 && $urandom_range(
              0, 99
          ) < 5)) begin
        win_left = $urandom_range(1, 4);
        win_tag  = next_tag;
        next_tag++;
        win_offset = 0;
      end
      if (win_left > 0) begin
        in.tb_valid = 1'b1;
        in.tb_tag = win_tag;
        in.tb_offset = win_offset;
        win_offset++;
        win_left--;
      end

      // drains, one tag at a time
      if (!draining && mask_left == 0 && $urandom_range(0, 99) < 10) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (model.state[e] == E_TAGGED) begin
            draining = 1'b1;
            drain_tag_q = model.tag_of[e];
            n_drains++;
            break;
          end
        end
      end
      in.drain_active = draining;
      in.drain_tag = drain_tag_q;
      if (draining && $urandom_range(0, 99) < 70) in.drain_grant = 1'b1;

      // drops
      if ($urandom_range(0, 99) < 2) begin
        in.op = 3'(OP_DROP_ONE + $urandom_range(0, 2));
        case ($urandom_range(
            0, 2
        ))
          0:       in.op_tag = draining ? drain_tag_q : win_tag;
          1:       in.op_tag = win_tag;
          default: in.op_tag = $urandom;
        endcase
        n_drops++;
      end

      // reloads, some that change the stamp or flush
      if (reload_wait > 0) begin
        reload_wait--;
        if (reload_wait == 0) begin
          in.reload = 1'b1;
          in.reload_stamp = $urandom;
          n_reloads++;
        end
      end else if ($urandom_range(0, 199) == 0) begin
        in.reload = 1'b1;
        in.reload_stamp = model.stamp + 9'd1;
        if ($urandom_range(0, 3) == 0) begin
          if ($urandom_range(0, 1)) in.reload_stamp = $urandom;
          else in.reload_flush = 1'b1;
        end
        n_reloads++;
      end

      // column mask for a while
      if (mask_left > 0) begin
        mask_left--;
        if (mask_left == 0) mask_col = 1'b0;
      end else if (!draining && $urandom_range(0, 2999) == 0) begin
        mask_left = $urandom_range(3, 40);
        mask_col  = 1'b1;
      end
      in.masked = mask_col;
      if (mask_col) in.drain_grant = 1'b0;

      // configuration: mask changes only on quiet pixels
      if ($urandom_range(0, 99) < 2) begin
        int p = $urandom_range(0, 3);
        in.cfg_we = 4'b0001 << p;
        in.cfg_wdata = $urandom;
        if (!pixels_quiet(p)) in.cfg_wdata[0] = model.cfg[p][0];
        else low_hold[p] = 3;
        if ($urandom_range(0, 3) != 0) in.cfg_wdata[0] = 1'b0;
      end
      if ($urandom_range(0, 99) < 3) begin
        in.cfg_rd_sel   = 1'b1;
        in.cfg_rd_stamp = $urandom_range(0, 1);
        in.cfg_rd_pix   = $urandom;
      end
      xing();
      if (draining && !model.holds_tag(drain_tag_q)) draining = 1'b0;
    end
    $display("random: %0d hits formed, %0d stored, %0d lost, %0d tagged, %0d reload losses, %0d grants",
             model.hits_formed, model.hits_stored, model.hits_lost, model.hits_tagged,
             model.reload_losses, n_grants);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    $display("masked region in a changing reload: %0d counted nothing, %0d counted its entries",
             open_loss_low, open_loss_high);
    $display("%s: %0d crossings, %0d hand checks, %0d drains, %0d drops, %0d reloads, %0d resets",
             test_name, now, hand_checks, n_drains, n_drops, n_reloads, n_resets);
    if (errors == 0 && now > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int cycles;
    model = new();
    errors = 0;
    hand_checks = 0;
    now = 0;
    checking = 1'b0;
    lat_eff = 9'd20;
    mask_col = 1'b0;
    draining = 1'b0;
    drain_tag_q = '0;
    inj_pulse = 1'b0;
    inj_mode = 1'b0;
    disc_i = '0;
    for (int p = 0; p < PIXELS; p++) begin
      high_left[p] = 0;
      low_hold[p]  = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("crossings=%d", cycles)) cycles = 20000;
    watchdog_limit = cycles + 5000;
    fork
      begin
        #(100 * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none
    $display("test %s", test_name);
    // reset from time zero, since registers start at random values
    in = idle();
    in.rst = 1'b1;
    in.flush = 1'b1;
    drive(in);
    @(posedge clk_bx);
    #1;
    in = idle();
    case (test_name)
      "trigger_at_expiry": test_trigger_at_expiry();
      "tot_codes":         test_tot_codes();
      "alloc_reuse":       test_alloc_reuse();
      "expiry_frees":      test_expiry_frees();
      "drops":             test_drops();
      "reload":            test_reload();
      "reset_reload":      test_reset_reload();
      "mask":              test_mask();
      "config":            test_config();
      "random":            test_random(cycles);
      default:             fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
