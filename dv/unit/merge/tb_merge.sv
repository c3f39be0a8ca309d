// =============================================================================
// tb_merge.sv : testbench of the merging input
// =============================================================================
`include "lroc_defs.vh"

// Stimulus mixes int arithmetic with sized fields, and delays are drawn at run time.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off ZERODLY */
module tb_merge;
  import lroc_merge_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and sizes
  // ---------------------------------------------------------------------------
  // Ten clk_per cycles of 10 units make a crossing. Inputs change 1 unit after
  // a rising edge, lane 0 looks at the offer 2 units after it, and outputs are
  // sampled 4 units after it.
  localparam int PER_HALF = 5;
  localparam int MAX_ERRORS = 20;
  localparam int FRAME_BITS = `LROC_SYNC_W + `LROC_BLOCK_W;
  localparam int SVC_WINDOW = `LROC_SVC_WINDOW;
  // lane 0 picks its next block in phase 7 of a crossing whose fill is below
  // one word
  localparam int PICK_PHASE = 7;
  // the interface's lock bound, in blocks from a stream's first block
  localparam int LOCK_BOUND = 400;
  // deserializer delay, in bits, before a block offset is added
  localparam int DES_BASE = WORD_BITS;

  logic clk_per;

  initial begin
    clk_per = 1'b0;
    forever #(PER_HALF) clk_per = ~clk_per;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                          rst_per;
  logic [     `LROC_PHASE_W-1:0] bx_phase;
  logic [      `LROC_LANE_W-1:0] merge_i;
  logic [   `LROC_CHIP_ID_W-1:0] chip_id;
  logic                          forward;
  logic                          cnt_clear;
  logic                          locked;
  logic                          m_fwd_valid;
  logic [        FRAME_BITS-1:0] m_fwd_block;
  logic                          m_fwd_ready;
  logic [       `LROC_CNT_W-1:0] cnt_header;
  logic [       `LROC_CNT_W-1:0] cnt_type;
  logic [       `LROC_CNT_W-1:0] cnt_own;
  logic [       `LROC_CNT_W-1:0] cnt_lock;
  logic [       `LROC_CNT_W-1:0] cnt_full;

  lroc_merge u_dut (
      .clk_per    (clk_per),
      .rst_per    (rst_per),
      .bx_phase   (bx_phase),
      .merge_i    (merge_i),
      .chip_id    (chip_id),
      .forward    (forward),
      .cnt_clear  (cnt_clear),
      .locked     (locked),
      .m_fwd_valid(m_fwd_valid),
      .m_fwd_block(m_fwd_block),
      .m_fwd_ready(m_fwd_ready),
      .cnt_header (cnt_header),
      .cnt_type   (cnt_type),
      .cnt_own    (cnt_own),
      .cnt_lock   (cnt_lock),
      .cnt_full   (cnt_full)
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
  merge_model  model;
  bit    [3:0] own_id;

  // inputs driven
  bit          set_forward;
  bit          clear_req;
  bit          in_rst;
  bit          rst_prev;
  int          rst_until;
  bit          rst_first_forward;
  bit          rst_first_clear;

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

  function automatic void model_messages();
    while (model.errs.size() > 0) fail({"model: ", model.errs.pop_front()});
    while (model.notes.size() > 0) $display("note %0d: %s", cycle, model.notes.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbor: block sources, scrambler and lane gearbox
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_DATA,
    K_IDLE,
    K_REGISTER,
    K_MONITOR,
    K_LUMI_HEADER,
    K_LUMI_DATA,
    K_BREAK,
    K_UNKNOWN,
    K_BAD_HEADER,
    N_KINDS
  } kind_e;

  // id -1 draws an ID other than this chip's, code is the unknown type or the
  // invalid header (0 or 3), -1 to draw it
  typedef struct {
    kind_e kind;
    int    id;
    int    code;
  } spec_t;

  typedef struct {
    bit [1:0]  sync;
    bit [63:0] plain;
    bit [63:0] scr;
    kind_e     kind;
    longint    line_pos;
    int        epoch;
  } nbb_t;

  typedef enum int {
    OP_NONE,
    OP_DROP,
    OP_REPEAT,
    OP_INSERT
  } op_e;

  bit          des_q         [$];
  bit   [31:0] des_last;
  op_e         des_op;
  int unsigned rx_log        [int];
  int          rx_log_first;

  // Received positions where the neighbor stopped in mid-block or the
  // deserializer slipped. A block cut there, or one of the few after it whose
  // wrong headers happen to be valid, is forwarded as received, and is no
  // block the neighbor sent.
  longint      edits         [$];
  int          n_spliced;

  function automatic bit near_edit(longint g);
    foreach (edits[i])
      if (g > edits[i] - FRAME_BITS && g < edits[i] + 16 * FRAME_BITS) return 1'b1;
    return 1'b0;
  endfunction

  bit          nb_on;
  bit   [57:0] nb_scr;
  bit          nb_bits       [$];
  int          nb_next;
  int          nb_epoch;
  int          nb_first;
  int          nb_first_crossing;
  longint      line_total;
  nbb_t        nb_blocks     [int];
  int          nb_by_frame   [bit [65:0]];
  spec_t       plan          [int];
  int          weight        [N_KINDS];
  int          own_pct;

  function automatic spec_t spec(kind_e kind, int id = -1, int code = -1);
    spec_t s;
    s.kind = kind;
    s.id = id;
    s.code = code;
    return s;
  endfunction

  function automatic void set_mix(int data, int idle, int reg_w, int mon, int lh, int ld, int brk,
                                  int unknown, int bad, int own);
    weight[K_DATA] = data;
    weight[K_IDLE] = idle;
    weight[K_REGISTER] = reg_w;
    weight[K_MONITOR] = mon;
    weight[K_LUMI_HEADER] = lh;
    weight[K_LUMI_DATA] = ld;
    weight[K_BREAK] = brk;
    weight[K_UNKNOWN] = unknown;
    weight[K_BAD_HEADER] = bad;
    own_pct = own;
  endfunction

  function automatic spec_t draw_spec();
    int total = 0;
    int r;
    for (int k = 0; k < N_KINDS; k++) total += weight[k];
    r = $urandom_range(0, total - 1);
    for (int k = 0; k < N_KINDS; k++) begin
      if (r < weight[k])
        return spec(kind_e'(k), ($urandom_range(0, 99) < own_pct) ? int'(own_id) : -1);
      r -= weight[k];
    end
    return spec(K_IDLE);
  endfunction

  function automatic bit [3:0] other_id();
    bit [3:0] id;
    do id = 4'($urandom); while (id == own_id);
    return id;
  endfunction

  function automatic bit [7:0] unknown_type();
    bit [7:0] t;
    do t = 8'($urandom); while (known_type(t));
    return t;
  endfunction

  // Payload of block k. The block number goes into free fields, so that every
  // forwardable block of a run is different.
  function automatic void make_block(int k, spec_t s, output bit [1:0] sync, output bit [63:0] p);
    bit [3:0] id = s.id < 0 ? other_id() : 4'(s.id);
    bit [23:0] tag = 24'(k);
    p = {$urandom, $urandom};
    sync = SYNC_CTRL;
    case (s.kind)
      K_DATA: begin
        sync = SYNC_DATA;
        p[63:60] = id;
        p[59] = $urandom_range(0, 3) == 0;
        p[58:35] = tag;
      end
      K_IDLE: p = {BT_IDLE, 56'h0};
      K_REGISTER: begin
        p[63:56] = BT_REGISTER;
        p[55:32] = tag;
        p[31:28] = id;
        p[27:0] = '0;
      end
      K_MONITOR: begin
        p[63:56] = BT_MONITOR;
        p[55:32] = tag;
        p[3:0] = id;
      end
      K_LUMI_HEADER: begin
        p[63:56] = BT_LUMI_HEADER;
        p[55:32] = tag;
        p[7:4] = id;
      end
      K_LUMI_DATA: begin
        p[63:56] = BT_LUMI_DATA;
        p[55:52] = id;
        p[51] = 1'b0;
        p[50:40] = tag[10:0];
        p[39:38] = '0;
        p[37:25] = tag[23:11];
      end
      K_BREAK: begin
        p = '0;
        p[63:56] = BT_BREAK;
        p[55:52] = id;
        p[45:40] = 6'($urandom);
        p[39:16] = tag;
        p[15:0] = 16'($urandom);
      end
      K_UNKNOWN: begin
        p[63:56] = s.code < 0 ? unknown_type() : 8'(s.code);
        p[55:32] = tag;
      end
      default: begin
        sync = s.code < 0 ? ($urandom_range(0, 1) ? 2'b11 : 2'b00) : 2'(s.code);
        p[58:35] = tag;
      end
    endcase
  endfunction

  // x^58 + x^39 + 1 in stream order, bit 63 first, state all ones from reset
  function automatic bit [63:0] scramble(bit [63:0] d);
    bit [63:0] s;
    for (int i = 63; i >= 0; i--) begin
      s[i] = d[i] ^ nb_scr[38] ^ nb_scr[57];
      nb_scr = {nb_scr[56:0], s[i]};
    end
    return s;
  endfunction

  function automatic void nb_make();
    int k = nb_next++;
    spec_t s = plan.exists(k) ? plan[k] : draw_spec();
    nbb_t b;
    bit [1:0] sync;
    bit [63:0] p;
    if (plan.exists(k)) plan.delete(k);
    make_block(k, s, sync, p);
    b.sync = sync;
    b.plain = p;
    b.scr = scramble(p);
    b.kind = s.kind;
    b.line_pos = line_total + nb_bits.size();
    b.epoch = nb_epoch;
    nb_blocks[k] = b;
    if (!nb_by_frame.exists({sync, p})) nb_by_frame[{sync, p}] = k;
    nb_bits.push_back(sync[1]);
    nb_bits.push_back(sync[0]);
    for (int i = 63; i >= 0; i--) nb_bits.push_back(b.scr[i]);
  endfunction

  // the neighbor's lane word of this crossing
  function automatic bit [31:0] nb_word();
    bit [31:0] w = '0;
    if (nb_on) begin
      while (nb_bits.size() < WORD_BITS) nb_make();
      for (int i = 31; i >= 0; i--) w[i] = nb_bits.pop_front();
    end
    return w;
  endfunction

  // A restart sends the sync header of the first block as bit 31 of the
  // neighbor's next word, with the scrambler all ones.
  function automatic void nb_restart();
    nb_on = 1'b1;
    nb_scr = '1;
    nb_bits.delete();
    nb_epoch++;
    nb_first = nb_next;
    nb_first_crossing = now + 1;
  endfunction

  function automatic void nb_reset();
    if (nb_on) edits.push_back(longint'(now + 1) * WORD_BITS + des_q.size());
    nb_on = 1'b0;
    nb_bits.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Deserializer
  // ---------------------------------------------------------------------------
  // The line bits wait in a queue whose length is the delay. A dropped word
  // shortens it by 32, a repeated word lengthens it by 32 and an inserted bit
  // by one. The received bit with global index g is bit 31 - g % 32 of the
  // word of crossing g / 32.

  function automatic void set_delay(int bits);
    des_q.delete();
    repeat (bits) des_q.push_back(1'b0);
  endfunction

  function automatic bit [31:0] des_word(bit [31:0] line);
    bit [31:0] w;
    for (int i = 31; i >= 0; i--) des_q.push_back(line[i]);
    line_total += WORD_BITS;
    if (des_op != OP_NONE) edits.push_back(longint'(now) * WORD_BITS);
    case (des_op)
      OP_REPEAT: w = des_last;
      OP_DROP: begin
        if (des_q.size() < 2 * WORD_BITS) fail("stimulus: word dropped with too short a delay");
        repeat (WORD_BITS) void'(des_q.pop_front());
        for (int i = 31; i >= 0; i--) w[i] = des_q.pop_front();
      end
      OP_INSERT: begin
        w[31] = $urandom_range(0, 1);
        for (int i = 30; i >= 0; i--) w[i] = des_q.pop_front();
      end
      default: for (int i = 31; i >= 0; i--) w[i] = des_q.pop_front();
    endcase
    des_op = OP_NONE;
    des_last = w;
    return w;
  endfunction

  // Words stay while a block queued in the model may still need them.
  function automatic void trim_rx_log();
    int keep = now - 200;
    foreach (model.q[i])
      if (!model.q[i].is_break && model.q[i].gpos / WORD_BITS - 4 < keep)
        keep = model.q[i].gpos / WORD_BITS - 4;
    while (rx_log_first < keep) begin
      if (rx_log.exists(rx_log_first)) rx_log.delete(rx_log_first);
      rx_log_first++;
    end
  endfunction

  function automatic bit rx_bit(longint g);
    int c = int'(g / WORD_BITS);
    int unsigned w;
    if (!rx_log.exists(c)) return 1'b0;
    w = rx_log[c];
    return w[31-int'(g%WORD_BITS)];
  endfunction

  // Line position of neighbor block k. A block not made yet follows the last
  // one made, in the same stream.
  function automatic longint line_pos_of(int k);
    if (nb_blocks.exists(k)) return nb_blocks[k].line_pos;
    if (k < nb_next || nb_next == 0) return -1;
    return nb_blocks[nb_next-1].line_pos + longint'(k - nb_next + 1) * FRAME_BITS;
  endfunction

  // received index of the first bit of neighbor block k, while the delay
  // stays as it is now
  function automatic longint rx_pos_of(int k);
    longint off = longint'(now + 1) * WORD_BITS - (line_total - des_q.size());
    longint l = line_pos_of(k);
    return l < 0 ? -1 : l + off;
  endfunction

  // ---------------------------------------------------------------------------
  // Independent descrambler
  // ---------------------------------------------------------------------------
  // Word-parallel form over the payloads of the block and the one before it,
  // taken from the bench's own log of the received words.
  function automatic bit [63:0] descramble_pair(bit [63:0] prev, bit [63:0] cur);
    bit [127:0] c = {prev, cur};
    bit [127:0] a = c >> 39;
    bit [127:0] b = c >> 58;
    return cur ^ a[63:0] ^ b[63:0];
  endfunction

  function automatic bit [65:0] rx_frame(longint g);
    bit [65:0] f;
    for (int i = 0; i < FRAME_BITS; i++) f[FRAME_BITS-1-i] = rx_bit(g + i);
    return f;
  endfunction

  function automatic void check_received(bit [65:0] seen, longint g);
    bit [65:0] cur = rx_frame(g);
    bit [65:0] prev = rx_frame(g - FRAME_BITS);
    bit [63:0] want = descramble_pair(prev[63:0], cur[63:0]);
    hand(seen[65:64] == cur[65:64], $sformatf("sync header %b as received, %b", seen[65:64],
                                              cur[65:64]));
    hand(seen[63:0] == want, $sformatf("payload %h, the bench's descrambler gives %h", seen[63:0],
                                       want));
  endfunction

  // ---------------------------------------------------------------------------
  // Lane 0
  // ---------------------------------------------------------------------------
  // Its gearbox sends one word per crossing and takes a 66-bit block at phase 7
  // of a crossing whose fill is below a word. A service block goes when none
  // of the seven slots before it carried one, ahead of a forwarded block.
  typedef enum int {
    SVC_IDLE,
    SVC_FULL,
    SVC_RANDOM
  } svc_e;

  int          lane_fill;
  int          lane_slot;
  int          svc_last;
  bit          svc_wait;
  svc_e        svc_mode;
  int          svc_pct;
  bit          lane_hold;
  int          n_slots;
  int          n_svc;
  int          n_taken;

  function automatic void lane_phase(int fill, int svc_ago);
    lane_fill = fill;
    svc_last = lane_slot - svc_ago;
  endfunction

  // lane 0's choice in this cycle, given the offer
  function automatic bit lane_pick(bit valid);
    bit take = 1'b0;
    if (phase == PICK_PHASE && lane_fill < WORD_BITS) begin
      lane_slot++;
      n_slots++;
      if (svc_mode == SVC_FULL) svc_wait = 1'b1;
      else if (svc_mode == SVC_RANDOM && !svc_wait) svc_wait = $urandom_range(0, 99) < svc_pct;
      if (svc_wait && lane_slot - svc_last >= SVC_WINDOW) begin
        svc_wait = 1'b0;
        svc_last = lane_slot;
        n_svc++;
      end else if (valid && !lane_hold) take = 1'b1;
      lane_fill += FRAME_BITS;
    end
    if (phase == PHASES - 1) lane_fill = lane_fill >= WORD_BITS ? lane_fill - WORD_BITS : 0;
    return take;
  endfunction

  // ---------------------------------------------------------------------------
  // Forwarded blocks as taken
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [65:0] frame;
    int        nb;
    bit        is_break;
    int        cycle;
  } fwd_t;

  fwd_t        fwd_log       [$];
  int          last_nb;

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  bit          prev_valid;
  bit   [65:0] prev_block;
  bit          prev_take;
  int          n_lock_checks;
  int          n_cnt_exact;
  logic [15:0] cnt_seen      [N_CNT];

  function automatic void check_take(bit take);
    bit [65:0] seen = m_fwd_block;
    entry_t head;
    bit have;
    if (!take) return;
    n_taken++;
    have = model.q.size() > 0 && model.q[0].frame == seen;
    if (!have && model.searching) begin
      void'(model.search_by_block(cycle, seen));
      have = model.q.size() > 0 && model.q[0].frame == seen;
    end
    if (model.q.size() == 0) begin
      fail($sformatf("block taken with none expected: %s", frame_str(seen)));
      return;
    end
    head = model.q[0];
    if (head.frame != seen)
      fail($sformatf("block taken %s, expected %s", frame_str(seen), frame_str(head.frame)));
    else if (cycle < head.vis_lo)
      fail($sformatf("%s offered in cycle %0d, expected from %0d", frame_str(seen), cycle,
                     head.vis_lo));
    if (!head.is_break) check_received(seen, head.gpos);
    begin
      fwd_t f;
      f.frame = seen;
      f.is_break = head.is_break;
      f.cycle = cycle;
      f.nb = -1;
      if (!head.is_break) begin
        if (!nb_by_frame.exists(seen)) begin
          if (near_edit(head.gpos)) n_spliced++;
          else fail($sformatf("%s was never sent", frame_str(seen)));
        end
        else begin
          f.nb = nb_by_frame[seen];
          if (f.nb <= last_nb)
            fail($sformatf("neighbor block %0d forwarded after block %0d", f.nb, last_nb));
          else if (nb_blocks[f.nb].plain != seen[63:0] || nb_blocks[f.nb].sync != seen[65:64])
            fail($sformatf("neighbor block %0d changed on its way", f.nb));
          last_nb = f.nb;
        end
      end
      fwd_log.push_back(f);
      if (trace) $display("trace %0d: taken %s (neighbor block %0d)", cycle, frame_str(seen), f.nb);
    end
  endfunction

  // an offer stays, unchanged, until it is taken, and a new one comes on time
  function automatic void check_offer();
    if (prev_valid && !prev_take && !(m_fwd_valid && m_fwd_block == prev_block))
      fail($sformatf("offer withdrawn or changed before it was taken: %s", frame_str(prev_block)));
    if (m_fwd_valid && !(prev_valid && !prev_take)) begin
      if (model.q.size() > 0 && model.q[0].frame == m_fwd_block) begin
        entry_t h = model.q[0];
        if (!h.is_break && h.fresh && !model.vis_known && !model.searching) begin
          model.set_visible(cycle - h.t);
          hand(cycle - h.t >= VIS_MIN && cycle - h.t <= VIS_MAX, $sformatf(
               "first block valid %0d cycles after its last word's crossing began, at most %0d",
               cycle - h.t, VIS_MAX));
        end else if (cycle < h.vis_lo || cycle > h.vis_hi)
          fail($sformatf("%s valid in cycle %0d, expected in %0d to %0d", frame_str(m_fwd_block),
                         cycle, h.vis_lo, h.vis_hi));
      end else if (!model.searching) begin
        if (model.q.size() == 0)
          fail($sformatf("block offered with none expected: %s", frame_str(m_fwd_block)));
        else
          fail($sformatf("block offered %s, expected %s", frame_str(m_fwd_block),
                         frame_str(model.q[0].frame)));
      end
    end
    if (!m_fwd_valid && model.q.size() > 0 && model.q[0].vis_hi < cycle &&
        (model.vis_known || model.q[0].is_break))
      fail($sformatf("%s not offered by cycle %0d", frame_str(model.q[0].frame),
                     model.q[0].vis_hi));
  endfunction

  function automatic void check_lock();
    bit want;
    bit sure;
    if (model.searching && locked && model.dut_rise < 0) model.dut_rise = cycle;
    model.lock_expect(cycle, want, sure);
    if (!sure) return;
    n_lock_checks++;
    if (locked !== want) fail($sformatf("locked is %b, expected %b", locked, want));
  endfunction

  function automatic void check_counters();
    int lo;
    int hi;
    cnt_seen[C_HDR] = cnt_header;
    cnt_seen[C_TYPE] = cnt_type;
    cnt_seen[C_OWN] = cnt_own;
    cnt_seen[C_LOCK] = cnt_lock;
    cnt_seen[C_FULL] = cnt_full;
    if (model.searching) return;
    for (int c = 0; c < N_CNT; c++) begin
      model.counter_range(c, cycle, lo, hi);
      if (lo == hi) n_cnt_exact++;
      if (cnt_seen[c] < lo || cnt_seen[c] > hi)
        fail($sformatf("%s is %0d, expected %0d to %0d", cnt_name(c), cnt_seen[c], lo, hi));
    end
  endfunction

  function automatic string cnt_name(int c);
    case (c)
      C_HDR:   return "CNT_MRG_HDR";
      C_TYPE:  return "CNT_MRG_TYPE";
      C_OWN:   return "CNT_MRG_OWN";
      C_LOCK:  return "CNT_MRG_LOCK";
      default: return "CNT_MRG_FULL";
    endcase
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
    bit first_after;
    bit take;
    bit [31:0] w;

    @(posedge clk_per);
    #1;
    cycle++;
    phase = cycle % PHASES;
    now = cycle / PHASES;
    in_rst = cycle < rst_until;
    first_after = !in_rst && rst_prev;
    rst_per = in_rst;
    if (in_rst) begin
      model.reset(cycle);
      set_forward = 1'b0;
    end else if (first_after) begin
      model.start(cycle);
      fwd_log.delete();
    end

    // merge_i changes at the crossing edge
    if (phase == 0) begin
      w = des_word(nb_word());
      merge_i = w;
      rx_log[now] = w;
      trim_rx_log();
      model.word(now, w);
    end
    bx_phase = in_rst ? '0 : phase;
    chip_id = own_id;

    if (first_after && rst_first_forward) set_forward = 1'b1;
    forward = set_forward;
    cnt_clear = in_rst ? 1'($urandom) : clear_req || (first_after && rst_first_clear);
    clear_req = 1'b0;

    // lane 0 looks at the offer
    #1;
    if (in_rst) begin
      take = 1'b0;
      m_fwd_ready = 1'($urandom);
    end else begin
      take = lane_pick(m_fwd_valid);
      m_fwd_ready = take || (first_after && !m_fwd_valid);
    end

    // -------------------------------------------------------------------------
    // Sample
    // -------------------------------------------------------------------------
    #2;
    if (in_rst && rst_prev) begin
      if (m_fwd_valid !== 1'b0 || locked !== 1'b0)
        fail($sformatf("active during the periphery reset: valid %b, locked %b", m_fwd_valid,
                       locked));
      if (cnt_header !== 0 || cnt_type !== 0 || cnt_own !== 0 || cnt_lock !== 0 || cnt_full !== 0)
        fail("counter not zero during the periphery reset");
    end
    rst_prev = in_rst;
    if (in_rst) begin
      prev_valid = 1'b0;
      prev_take = 1'b0;
      return;
    end
    if (first_after && (m_fwd_valid !== 1'b0 || locked !== 1'b0))
      fail($sformatf("active in the first cycle after the periphery reset: valid %b, locked %b",
                     m_fwd_valid, locked));

    take = take && m_fwd_valid;
    check_offer();
    check_take(take);
    check_lock();
    check_counters();
    model.step(cycle, forward, cnt_clear, take);
    prev_valid = m_fwd_valid;
    prev_block = m_fwd_block;
    prev_take = take;
    model_messages();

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

  task automatic to_phase(int p);
    while (phase != p) cyc();
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  // A periphery reset of len crossings, released at a crossing edge as the
  // chip's reset is, so that its first cycle after carries a new word.
  task automatic periph_reset(int len = 2, bit forward_first = 1'b1, bit clear_first = 1'b1);
    to_phase(PHASES - 1);
    rst_until = cycle + 1 + len * PHASES;
    rst_first_forward = forward_first;
    rst_first_clear = clear_first;
    while (cycle < rst_until) cyc();
  endtask

  // FORWARD changes only where no block's decision is near, since the cycle in
  // which the design samples it for a block is not specified.
  task automatic write_forward(bit on);
    quiet();
    set_forward = on;
    cyc();
  endtask

  task automatic write_clear();
    quiet();
    clear_req = 1'b1;
    cyc();
  endtask

  // to a cycle at least 3 after one block time and 15 before the next
  function automatic bit quiet_now();
    longint g;
    int last_t;
    int next_t;
    if (model.recv == null) return 1'b1;
    g = longint'(model.rx.first_crossing) * WORD_BITS + model.recv.pos;
    next_t = int'((g + FRAME_BITS - 1) / WORD_BITS) * PHASES + model.vis_lat;
    last_t = int'((g - 1) / WORD_BITS) * PHASES + model.vis_lat;
    if (cycle + 1 >= last_t - 15 && cycle + 1 <= last_t + 3) return 1'b0;
    if (cycle + 1 >= next_t - 15 && cycle + 1 <= next_t + 3) return 1'b0;
    return 1'b1;
  endfunction

  task automatic quiet();
    int limit = 100;
    for (int i = 0; i < 40 * PHASES && model.searching; i++) cyc();
    while (!quiet_now() && limit > 0) begin
      cyc();
      limit--;
    end
    hand(limit > 0, "stimulus: a quiet cycle for an input change");
  endtask

  task automatic wait_lock(int limit_xings = 1000);
    int start = now;
    while (!locked && now - start < limit_xings) cyc();
    hand(locked, $sformatf("locked within %0d crossings", limit_xings));
  endtask

  task automatic wait_taken(int n, int limit_xings = 5000);
    int start = now;
    int have = n_taken;
    while (n_taken < have + n && now - start < limit_xings) cyc();
    hand(n_taken >= have + n, $sformatf("%0d blocks taken within %0d crossings", n, limit_xings));
  endtask

  // until the model's queue is empty and its blocks decided
  task automatic drain(int limit_xings = 2000);
    int start = now;
    while ((model.q.size() > 0 || model.pend.size() > 0 || m_fwd_valid) &&
           now - start < limit_xings)
      cyc();
    hand(model.q.size() == 0 && !m_fwd_valid, "the queue drained");
  endtask

  // Neighbor restart after zero words: the deserializer's delay is set while
  // the line carries only zeros.
  task automatic nb_restart_at(int offset, int zero_xings = 4);
    nb_reset();
    xings(zero_xings < 4 ? 4 : zero_xings);
    set_delay(DES_BASE + offset);
    nb_restart();
    to_phase(PHASES - 1);
  endtask

  // Lock within the bound from the neighbor stream's first block, counted in
  // blocks of the stream as the deserializer delays it.
  task automatic check_lock_bound(int first_crossing_rx);
    int start = now;
    while (!locked && now - start < 2000) cyc();
    hand(locked, "locked");
    hand(now <= first_crossing_rx + (LOCK_BOUND * FRAME_BITS + WORD_BITS - 1) / WORD_BITS + 5,
         $sformatf("lock in crossing %0d, stream from crossing %0d, bound %0d blocks", now,
                   first_crossing_rx, LOCK_BOUND));
  endtask

  // the first neighbor block that can still be planned, a few crossings ahead
  function automatic int plan_from(int ahead = 4);
    return nb_next + ahead;
  endfunction

  // slot of neighbor block k in the receiver's window, 1 to 64, or -1
  function automatic int window_slot(int k);
    longint g0;
    longint g = rx_pos_of(k);
    longint m;
    if (model.recv == null || !model.recv.locked || g < 0) return -1;
    g0 = longint'(model.rx.first_crossing) * WORD_BITS + model.recv.pos;
    if ((g - g0) % FRAME_BITS != 0 || g < g0) return -1;
    m = (g - g0) / FRAME_BITS;
    return int'((model.recv.win_blocks + m) % UNLOCK_WINDOW) + 1;
  endfunction

  // the first block from plan_from() + ahead whose window slot is s
  function automatic int block_at_slot(int s, int ahead = 4);
    int first = plan_from(ahead);
    for (int k = first; k < first + 2 * UNLOCK_WINDOW; k++)
      if (window_slot(k) == s) return k;
    return -1;
  endfunction

  // Neighbor blocks up to k are made ahead of their crossing, so that their
  // line positions are known. They go out in order as usual.
  function automatic void nb_ensure(int k);
    while (nb_next <= k && nb_on) nb_make();
  endfunction

  function automatic int forwarded(int k);
    foreach (fwd_log[i]) if (fwd_log[i].nb == k) return 1;
    return 0;
  endfunction

  function automatic int n_dut_breaks();
    int n = 0;
    foreach (fwd_log[i]) if (fwd_log[i].is_break) n++;
    return n;
  endfunction

  // Periphery reset, neighbor restart at the offset given and FORWARD set in
  // the first cycle after the reset. The first forwarded blocks place the
  // model's start and its latencies.
  task automatic bring_up(int offset = -1, int forwarded_blocks = 8);
    if (offset < 0) offset = $urandom_range(0, FRAME_BITS - 1);
    nb_reset();
    set_delay(DES_BASE + offset);
    periph_reset();
    nb_restart();
    check_lock_bound(nb_first_crossing + (DES_BASE + offset) / WORD_BITS);
    wait_taken(forwarded_blocks);
    hand(!model.searching, "the model placed the start of the received stream");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_merge_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    int lo;
    int hi;
    model_messages();
    if (!model.searching) begin
      for (int c = 0; c < N_CNT; c++) begin
        model.counter_range(c, cycle + 1000, lo, hi);
        hand(cnt_seen[c] >= lo && cnt_seen[c] <= hi, $sformatf(
             "%s at the end is %0d, expected %0d to %0d", cnt_name(c), cnt_seen[c], lo, hi));
      end
    end
    $display(
        "%s: %0d crossings, %0d hand checks, %0d lock checks, %0d exact counter checks, %0d neighbor blocks, %0d received, %0d qualified, %0d forwarded, %0d break blocks, %0d lost, %0d own ID, %0d unknown type, %0d locks, %0d losses of lock, %0d taken, %0d lane slots, %0d service",
        test_name, now, hand_checks, n_lock_checks, n_cnt_exact, nb_next, model.n_blocks,
        model.n_qualified, model.n_entered, model.n_breaks, model.n_lost, model.n_own,
        model.n_type, model.n_locks, model.n_unlocks, n_taken, n_slots, n_svc);
    $display("counters: header %0d, type %0d, own %0d, lock %0d, full %0d", cnt_header, cnt_type,
             cnt_own, cnt_lock, cnt_full);
    if (n_spliced > 0)
      $display("%0d blocks forwarded as cut by a neighbor reset or a slip", n_spliced);
    if (model.n_maybe > 0)
      $display("%0d counter steps fell on a clear and were taken either way", model.n_maybe);
    if (errors == 0 && n_taken > 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    int id;
    errors = 0;
    hand_checks = 0;
    cycle = -1;
    now = 0;
    phase = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("chip_id=%d", id)) id = $urandom_range(0, 15);
    own_id = 4'(id);
    trace = $test$plusargs("trace");
    watchdog_limit = 4000000;
    $display("test %s, chip ID %0d", test_name, own_id);
    fork
      begin
        #(2 * PER_HALF * (watchdog_limit + 1000));
        fail("watchdog: simulation time limit reached");
        finish_test();
      end
    join_none

    model = new(own_id);
    model.trace = trace;
    set_forward = 1'b0;
    clear_req = 1'b0;
    rst_prev = 1'b0;
    rst_first_forward = 1'b0;
    rst_first_clear = 1'b0;
    nb_on = 1'b0;
    nb_next = 0;
    nb_epoch = 0;
    nb_first = 0;
    line_total = 0;
    des_op = OP_NONE;
    des_last = '0;
    rx_log_first = 0;
    set_delay(DES_BASE);
    set_mix(60, 10, 5, 5, 5, 5, 2, 0, 0, 0);
    lane_fill = 0;
    lane_slot = 0;
    svc_last = -SVC_WINDOW;
    svc_wait = 1'b0;
    svc_mode = SVC_RANDOM;
    svc_pct = 20;
    lane_hold = 1'b0;
    n_slots = 0;
    n_svc = 0;
    n_taken = 0;
    n_spliced = 0;
    last_nb = -1;
    prev_valid = 1'b0;
    prev_take = 1'b0;
    n_lock_checks = 0;
    n_cnt_exact = 0;
    foreach (cnt_seen[c]) cnt_seen[c] = '0;

    // reset from time zero, since registers start at random values
    rst_per = 1'b1;
    bx_phase = '0;
    merge_i = '0;
    chip_id = own_id;
    forward = 1'b0;
    cnt_clear = 1'b0;
    m_fwd_ready = 1'b0;
    rst_until = 3 * PHASES;
    xings(2);

    case (test_name)
      "offsets":         test_offsets();
      "lock_bound":      test_lock_bound();
      "unlock_count":    test_unlock_count();
      "qualify":         test_qualify();
      "zero_words":      test_zero_words();
      "deserializer":    test_deserializer();
      "neighbor_reset":  test_neighbor_reset();
      "payloads":        test_payloads();
      "block_types":     test_block_types();
      "own_id":          test_own_id();
      "queue_bound":     test_queue_bound();
      "queue_beyond":    test_queue_beyond();
      "full_gap":        test_full_gap();
      "forward_switch":  test_forward_switch();
      "reset_periph":    test_reset_periph();
      "clear":           test_clear();
      "saturate":        test_saturate();
      "random":          test_random();
      default:           fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
