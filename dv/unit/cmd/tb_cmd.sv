// =============================================================================
// tb_cmd.sv : testbench of the command decoder
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and the watchdog delay is
// drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_cmd;
  import lroc_cmd_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // One crossing is ten clk_per cycles of 10 units. Inputs change 1 unit after
  // a rising edge and outputs are sampled 4 units after it.
  localparam int PER_HALF = 5;
  localparam int PHASES = `LROC_PHASES;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                        rst_per;
  logic [   `LROC_PHASE_W-1:0] bx_phase;
  logic [     `LROC_CMD_W-1:0] cmd_i;
  logic [ `LROC_CHIP_ID_W-1:0] chip_id;
  logic                        locked;
  logic                        bad_frame;
  logic                        m_trig_valid;
  logic [     `LROC_TAG_W-1:0] m_trig_tag;
  logic                        m_trig_first;
  logic                        tags_checked;
  logic                        m_req_valid;
  logic [     `LROC_TAG_W-1:0] m_req_tag;
  logic                        clear;
  logic                        bcr;
  logic                        ecr;
  logic                        inject;
  logic                        m_reg_wr_valid;
  logic                        m_reg_rd_valid;
  logic [   `LROC_RADDR_W-1:0] m_reg_addr;
  logic [`LROC_RDATA16_W-1:0] m_reg_wdata;

  lroc_cmd u_cmd (
      .clk_per       (clk_per),
      .rst_per       (rst_per),
      .bx_phase      (bx_phase),
      .cmd_i         (cmd_i),
      .chip_id       (chip_id),
      .locked        (locked),
      .bad_frame     (bad_frame),
      .m_trig_valid  (m_trig_valid),
      .m_trig_tag    (m_trig_tag),
      .m_trig_first  (m_trig_first),
      .tags_checked  (tags_checked),
      .m_req_valid   (m_req_valid),
      .m_req_tag     (m_req_tag),
      .clear         (clear),
      .bcr           (bcr),
      .ecr           (ecr),
      .inject        (inject),
      .m_reg_wr_valid(m_reg_wr_valid),
      .m_reg_rd_valid(m_reg_rd_valid),
      .m_reg_addr    (m_reg_addr),
      .m_reg_wdata   (m_reg_wdata)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  cmd_model    model;
  string       test_name;
  int unsigned seed;
  int          errors;
  int          max_errors;
  int          hand_checks;
  int          now;
  int          watchdog_limit;
  bit          trace;

  // bit stream of the controller, first bit at the front
  bit          stream       [$];
  bit          rst_sched    [int];
  bit   [ 3:0] strap;

  // levels expected from cycle to cycle
  bit          exp_locked;
  bit          checks_level;
  bit          checks_next;
  bit          rst_prev;
  bit          started;

  // seen pulses, for the summary
  int          n_pulses;
  int          n_bad_pulses;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= max_errors) $display("MISMATCH [%s] crossing %0d: %s", test_name, now, msg);
    if (errors == 1) begin
      $display("  last frames of the model, by crossing of effect:");
      model.dump_history();
    end
  endfunction

  function automatic void hand(bit ok, string msg);
    hand_checks++;
    if (!ok) fail({"expectation: ", msg});
  endfunction

  function automatic void model_errors();
    while (model.errs.size() > 0) fail(model.errs.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic void compare(events_t e, events_t o);
    if (o.trig != e.trig) fail($sformatf("%0d trigger pulses, expected %0d", o.trig, e.trig));
    else if (e.trig == 1 && (o.trig_tag != e.trig_tag || o.trig_first != e.trig_first))
      fail($sformatf("trigger tag %0d first %b, expected tag %0d first %b", o.trig_tag,
                     o.trig_first, e.trig_tag, e.trig_first));
    if (o.req != e.req) fail($sformatf("%0d read request pulses, expected %0d", o.req, e.req));
    else if (e.req == 1 && o.req_tag != e.req_tag)
      fail($sformatf("read request tag %0d, expected %0d", o.req_tag, e.req_tag));
    if (o.clear != e.clear) fail($sformatf("%0d clear pulses, expected %0d", o.clear, e.clear));
    if (o.bcr != e.bcr) fail($sformatf("%0d BCR pulses, expected %0d", o.bcr, e.bcr));
    if (o.ecr != e.ecr) fail($sformatf("%0d ECR pulses, expected %0d", o.ecr, e.ecr));
    if (o.inject != e.inject)
      fail($sformatf("%0d injection pulses, expected %0d", o.inject, e.inject));
    if (o.wr != e.wr) begin
      fail($sformatf("%0d register writes (address %02h data %04h), expected %0d", o.wr, o.addr,
                     o.wdata, e.wr));
    end else if (e.wr == 1 && (o.addr != e.addr || o.wdata != e.wdata)) begin
      fail($sformatf("register write %02h = %04h, expected %02h = %04h", o.addr, o.wdata, e.addr,
                     e.wdata));
    end
    if (o.rd != e.rd) begin
      fail($sformatf("%0d register reads (address %02h), expected %0d", o.rd, o.addr, e.rd));
    end else if (e.rd == 1 && o.addr != e.addr) begin
      fail($sformatf("register read of %02h, expected %02h", o.addr, e.addr));
    end
    if (o.bad != e.bad) fail($sformatf("%0d dropped-frame pulses, expected %0d", o.bad, e.bad));
    if (o.locked != e.locked) fail($sformatf("locked is %b, expected %b", o.locked, e.locked));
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
    bit in_rst;
    bit [3:0] bits;
    bit first_due;
    int changes;
    events_t e;
    events_t o;

    // the controller fills idle slots with sync frames
    in_rst = rst_sched.exists(now);
    if (stream.size() < 4) sync_frames(1);
    for (int k = 3; k >= 0; k--) bits[k] = stream.pop_front();
    e = model.step(now, in_rst, bits, strap);
    model_errors();
    o = '{default: 0};
    first_due = e.trig == 1 && e.trig_first;
    changes = 0;

    for (int p = 0; p < PHASES; p++) begin
      @(posedge clk_per);
      #1;
      bx_phase = p;
      if (p == 0) begin
        rst_per = in_rst;
        cmd_i = bits;
        if (in_rst) chip_id = strap;
      end
      #3;

      // pulses
      if (m_trig_valid === 1'b1) begin
        o.trig++;
        o.trig_tag = m_trig_tag;
        o.trig_first = m_trig_first;
      end
      if (m_req_valid === 1'b1) begin
        o.req++;
        o.req_tag = m_req_tag;
      end
      if (clear === 1'b1) o.clear++;
      if (bcr === 1'b1) o.bcr++;
      if (ecr === 1'b1) o.ecr++;
      if (inject === 1'b1) o.inject++;
      if (m_reg_wr_valid === 1'b1) begin
        o.wr++;
        o.addr = m_reg_addr;
        o.wdata = m_reg_wdata;
      end
      if (m_reg_rd_valid === 1'b1) begin
        o.rd++;
        o.addr = m_reg_addr;
      end
      if (bad_frame === 1'b1) o.bad++;
      if (started && $isunknown({locked, bad_frame, m_trig_valid, m_req_valid, clear, bcr, ecr,
                                 inject, m_reg_wr_valid, m_reg_rd_valid, tags_checked}))
        fail($sformatf("unknown value on an output in phase %0d", p));

      // locked changes at most once, from the level of the last crossing
      if (started && p > 0 && locked !== o.locked) changes++;
      o.locked = locked;
      if (started && locked !== exp_locked && locked !== e.locked)
        fail($sformatf("locked is %b in phase %0d, expected %b", locked, p, e.locked));

      // Tags are checked from the cycle after the first trigger, and a reset
      // seen at an edge clears the level in the cycle that follows it.
      if (rst_prev) begin
        checks_level = 1'b0;
        checks_next  = 1'b0;
      end else if (checks_next) begin
        checks_level = 1'b1;
        checks_next  = 1'b0;
      end
      if (started && tags_checked !== checks_level)
        fail($sformatf("tags_checked is %b in phase %0d, expected %b", tags_checked, p,
                       checks_level));
      if (first_due && m_trig_valid === 1'b1 && !checks_level) checks_next = 1'b1;
      rst_prev = rst_per;
      if (in_rst) started = 1'b1;
    end
    if (first_due && !checks_next && !checks_level) checks_next = 1'b1;
    if (changes > 1) fail($sformatf("locked changes %0d times in one crossing", changes));

    if (trace)
      $display(
          "trace %0d: rst %b bits %b trig %0d/%0d/%b req %0d clr %0d bcr %0d ecr %0d inj %0d wr %0d rd %0d bad %0d locked %b (expected %0d %0d %0d %0d %0d %0d %0d %0d bad %0d locked %b)",
          now, in_rst, bits, o.trig, o.trig_tag, o.trig_first, o.req, o.clear, o.bcr, o.ecr,
          o.inject, o.wr, o.rd, o.bad, o.locked, e.trig, e.req, e.clear, e.bcr, e.ecr, e.inject,
          e.wr, e.rd, e.bad, e.locked);
    if (started) compare(e, o);
    exp_locked = e.locked;
    n_pulses += o.trig + o.req + o.clear + o.bcr + o.ecr + o.inject + o.wr + o.rd;
    n_bad_pulses += o.bad;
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
  // Frames
  // ---------------------------------------------------------------------------
  function automatic bit [15:0] f_trigger(bit [3:0] pattern, bit [5:0] tag);
    return encode(`LROC_CODE_TRIGGER, {pattern, tag});
  endfunction

  function automatic bit [15:0] f_request(bit [3:0] id, bit [5:0] tag);
    return encode(`LROC_CODE_READ_REQ, {id, tag});
  endfunction

  function automatic bit [15:0] f_clear(bit [3:0] id);
    return encode(`LROC_CODE_CLEAR, {id, 6'd0});
  endfunction

  function automatic bit [15:0] f_bcr();
    return encode(`LROC_CODE_BCR, 10'd0);
  endfunction

  function automatic bit [15:0] f_ecr();
    return encode(`LROC_CODE_ECR, 10'd0);
  endfunction

  function automatic bit [15:0] f_inject();
    return encode(`LROC_CODE_INJECT, 10'd0);
  endfunction

  function automatic bit [15:0] f_write(bit [3:0] id);
    return encode(`LROC_CODE_REG_WRITE, {id, 6'd0});
  endfunction

  function automatic bit [15:0] f_read(bit [3:0] id);
    return encode(`LROC_CODE_REG_READ, {id, 6'd0});
  endfunction

  function automatic bit [15:0] f_data(bit [7:0] value, bit [1:0] index);
    return encode(`LROC_CODE_DATA, {value, index});
  endfunction

  // a frame with one of its parity bits wrong
  function automatic bit [15:0] f_bad_parity(bit [15:0] f);
    return with_parity(f) ^ ($urandom_range(0, 1) ? 16'h0002 : 16'h0001);
  endfunction

  function automatic bit [15:0] f_unknown();
    bit [3:0] codes[6] = '{4'h0, 4'h8, 4'hB, 4'hC, 4'hD, 4'hE};
    return encode(codes[$urandom_range(0, 5)], 10'($urandom));
  endfunction

  // ---------------------------------------------------------------------------
  // Stream helpers
  // ---------------------------------------------------------------------------
  // A frame pushed now starts at the bit after the queued ones, so its first
  // crossing F follows from the queue length.
  function automatic int send(bit [15:0] f);
    int first = (4 * now + stream.size()) / 4;
    for (int b = 15; b >= 0; b--) stream.push_back(f[b]);
    return first;
  endfunction

  function automatic void sync_frames(int n);
    repeat (n) void'(send(SYNC));
  endfunction

  // moves the controller's frame grid by k bits
  function automatic void shift_bits(int k, bit random_bits = 1'b0);
    repeat (k) stream.push_back(random_bits ? 1'($urandom) : 1'b0);
  endfunction

  function automatic int send_write(bit [3:0] id, bit [7:0] addr, bit [15:0] value);
    void'(send(f_write(id)));
    void'(send(f_data(addr, INDEX_ADDR)));
    void'(send(f_data(value[15:8], INDEX_HIGH)));
    return send(f_data(value[7:0], INDEX_LOW));
  endfunction

  function automatic int send_read(bit [3:0] id, bit [7:0] addr);
    void'(send(f_read(id)));
    return send(f_data(addr, INDEX_ADDR));
  endfunction

  // the frame offset of the controller's next frame
  function automatic int next_offset();
    return (4 * now + stream.size()) % 16;
  endfunction

  // until every queued bit is sent and its effects are out
  task automatic flush(int extra = DELAY + 4);
    while (stream.size() >= 4) xing();
    tick(extra);
  endtask

  // Bad frames end the lock, then syncs come at a new offset. Two frames more
  // than needed are sent, since the decoder's grid may differ from the
  // controller's by then.
  task automatic realign(int k);
    repeat (UNLOCK_BAD + 2) void'(send(16'h0000));
    shift_bits(k, 1'b1);
    lock_up();
  endtask

  // realigns so that the decoder's frames end at bit o of 16
  task automatic align_to(int o);
    realign((o + 1 - next_offset() + 32) % 16);
    hand(model.offset == o, $sformatf("locked at offset %0d, expected %0d", model.offset, o));
  endtask

  // returns as the lock is found, so that the next frame sent is the first
  // that the decoder can take
  task automatic lock_up(int limit = 200);
    int locks = model.n_locks;
    sync_frames(LOCK_SYNCS);
    for (int i = 0; i < limit && model.n_locks == locks; i++) xing();
    hand(model.locked && model.n_locks > locks, "the decoder locks on sync frames");
  endtask

  // Reset of len crossings from the next one, with the stream of the
  // controller emptied, which then sends sync frames from the crossing after.
  task automatic reset_chip(int len, bit [3:0] new_strap, bit keep_stream = 1'b0);
    strap = new_strap;
    for (int k = 0; k < len; k++) rst_sched[now+k] = 1'b1;
    tick(len);
    if (!keep_stream) stream.delete();
  endtask

  task automatic start_up(bit [3:0] new_strap, int k = -1);
    reset_chip(3, new_strap);
    shift_bits(k < 0 ? $urandom_range(0, 15) : k, 1'b1);
    lock_up();
  endtask

  function automatic bit [3:0] other_id(bit [3:0] id);
    bit [3:0] x;
    do x = $urandom_range(0, 14); while (x == id);
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_cmd_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    model_errors();
    if (model.sched.size() > 0)
      fail($sformatf("%0d crossings of expected events lie past the end", model.sched.size()));
    $display(
        "%s: %0d crossings, %0d hand checks, %0d frames, %0d bad, %0d aborts, %0d locks, %0d unlocks, %0d triggers (%0d first), %0d writes and %0d reads executed, %0d accesses to other chips, %0d line writes ignored, %0d pulses, %0d dropped-frame pulses",
        test_name, now, hand_checks, model.n_frames, model.n_bad, model.n_aborts, model.n_locks,
        model.n_unlocks, model.n_triggers, model.n_firsts, model.executed(`LROC_CODE_REG_WRITE),
        model.executed(`LROC_CODE_REG_READ),
        model.ignored(`LROC_CODE_REG_WRITE) + model.ignored(`LROC_CODE_REG_READ) -
            model.n_line_ignored, model.n_line_ignored, n_pulses, n_bad_pulses);
    if (errors == 0 && now > 0 && hand_checks > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int cycles;
    int id;
    errors = 0;
    hand_checks = 0;
    now = 0;
    n_pulses = 0;
    n_bad_pulses = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("crossings=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("chip_id=%d", id)) id = 0;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    trace = $test$plusargs("trace");
    watchdog_limit = cycles + 20000;
    model = new();
    model.trace = trace;
    $display("test %s", test_name);
    fork
      begin
        #(100 * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    // reset from time zero, since registers start at random values
    strap = id;
    rst_per = 1'b1;
    bx_phase = '0;
    cmd_i = '0;
    chip_id = strap;
    exp_locked = 1'b0;
    checks_level = 1'b0;
    checks_next = 1'b0;
    rst_prev = 1'b1;
    started = 1'b0;
    rst_sched[0] = 1'b1;
    rst_sched[1] = 1'b1;
    case (test_name)
      "commands":      test_commands(id);
      "access_slots":  test_access_slots();
      "outside_data":  test_outside_data();
      "ignored_bits":  test_ignored_bits();
      "lock_loss":     test_lock_loss();
      "unlock_resync": test_unlock_resync();
      "line_registers": test_line_registers();
      "first_trigger": test_first_trigger();
      "reset_access":  test_reset_access();
      "random":        test_random(cycles);
      default:         fail({"unknown test ", test_name});
    endcase
    flush();
    finish_test();
  end

endmodule
