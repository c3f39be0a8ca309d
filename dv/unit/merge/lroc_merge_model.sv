// =============================================================================
// lroc_merge_model.sv : reference model of the merging input
// =============================================================================
`include "lroc_defs.vh"

// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_merge_model_pkg;

  // ---------------------------------------------------------------------------
  // Codes and sizes
  // ---------------------------------------------------------------------------
  localparam int PHASES = `LROC_PHASES;
  localparam int WORD_BITS = `LROC_LANE_W;
  localparam int SYNC_BITS = `LROC_SYNC_W;
  localparam int PAYLOAD_BITS = `LROC_BLOCK_W;
  localparam int BLOCK_BITS = SYNC_BITS + PAYLOAD_BITS;
  localparam int LOCK_VALID = `LROC_LOCK_VALID;
  localparam int UNLOCK_WINDOW = `LROC_UNLOCK_WINDOW;
  localparam int UNLOCK_INVALID = `LROC_UNLOCK_INVALID;
  localparam int QUALIFY = `LROC_QUALIFY_BLOCKS;
  localparam int DEPTH = `LROC_MERGE_DEPTH;
  localparam int SAT = 16'hFFFF;

  localparam bit [7:0] BT_IDLE = `LROC_BT_IDLE;
  localparam bit [7:0] BT_REGISTER = `LROC_BT_REGISTER;
  localparam bit [7:0] BT_MONITOR = `LROC_BT_MONITOR;
  localparam bit [7:0] BT_LUMI_HEADER = `LROC_BT_LUMI_HEADER;
  localparam bit [7:0] BT_LUMI_DATA = `LROC_BT_LUMI_DATA;
  localparam bit [7:0] BT_BREAK = `LROC_BT_BREAK;
  localparam bit [1:0] SYNC_DATA = `LROC_SYNC_DATA;
  localparam bit [1:0] SYNC_CTRL = `LROC_SYNC_CTRL;

  localparam int CAUSE_FULL = `LROC_CAUSE_FULL;
  localparam int CAUSE_HEADER = `LROC_CAUSE_HEADER;
  localparam int CAUSE_TYPE = `LROC_CAUSE_TYPE;
  localparam int CAUSE_OWN_ID = `LROC_CAUSE_OWN_ID;
  localparam int CAUSE_UNLOCK = `LROC_CAUSE_UNLOCK;
  localparam int CAUSE_ENABLE = `LROC_CAUSE_ENABLE;

  // counters, in the order of their register addresses
  localparam int C_HDR = 0;
  localparam int C_TYPE = 1;
  localparam int C_OWN = 2;
  localparam int C_LOCK = 3;
  localparam int C_FULL = 4;
  localparam int N_CNT = 5;

  // ---------------------------------------------------------------------------
  // Timing left open by the interface
  // ---------------------------------------------------------------------------
  // After a periphery reset the receiver's first block may begin at any bit of
  // the words of the crossing before the first cycle out of reset and the four
  // after it, so every such start is followed until the design's first lock
  // tells them apart.
  localparam int START_WORDS = 5;
  // Latencies in cycles from the first cycle of the crossing whose word holds
  // a block's last bit. The lock output is placed by the first lock and then
  // held within LOCK_TOL. Counters may step anywhere in their window.
  localparam int LOCK_LAT_MIN = -30;
  localparam int LOCK_LAT_MAX = 45;
  localparam int LOCK_TOL = 3;
  localparam int CNT_EARLY = 30;
  localparam int CNT_LATE = 45;
  // A block offered into an empty queue must be valid by phase 6 of crossing
  // x + 3, since lane 0 may then wait two picks and a service block and must
  // still send it by crossing x + 8. The first such block sets the latency,
  // which every later one must keep.
  localparam int VIS_MIN = 1;
  localparam int VIS_MAX = 3 * PHASES + 6;
  // a break block queued by a FORWARD write or after a take
  localparam int BREAK_VIS = 12;
  // cycles after a take in which the next queued block may still be hidden
  localparam int NEXT_VIS = 3;
  localparam int SEARCH_EVENTS_MAX = 4000;

  // one block as the receiver cut it
  typedef struct {
    longint    pos;
    int        x;
    bit [1:0]  sync;
    bit [63:0] scr;
    bit [63:0] payload;
    bit        valid;
    bit        qualified;
    bit        locked_before;
    bit        lock_up;
    bit        lock_down;
    int        slot;
    int        invalid;
  } blk_t;

  // one forwarding queue entry
  typedef struct {
    bit [65:0] frame;
    bit        is_break;
    longint    pos;
    longint    gpos;
    int        epoch;
    int        vis_lo;
    int        vis_hi;
    int        number;
    int        t;
    bit        fresh;
  } entry_t;

  // one counter step, somewhere in [lo, hi]
  typedef struct {
    int lo;
    int hi;
    bit maybe;
  } cev_t;

  typedef struct {
    int t;
    bit up;
  } lev_t;

  // ---------------------------------------------------------------------------
  // Block helpers
  // ---------------------------------------------------------------------------
  function automatic bit known_type(bit [7:0] t);
    return t == BT_IDLE || t == BT_REGISTER || t == BT_MONITOR || t == BT_LUMI_HEADER ||
        t == BT_LUMI_DATA || t == BT_BREAK;
  endfunction

  // chip ID field of a data or known control block
  function automatic bit [3:0] block_id(bit [1:0] sync, bit [63:0] p);
    if (sync == SYNC_DATA) return p[63:60];
    case (p[63:56])
      BT_REGISTER:    return p[31:28];
      BT_MONITOR:     return p[3:0];
      BT_LUMI_HEADER: return p[7:4];
      BT_LUMI_DATA:   return p[55:52];
      default:        return p[55:52];
    endcase
  endfunction

  function automatic bit [63:0] break_payload(bit [3:0] id, bit [5:0] causes, int dropped);
    bit [63:0] p = '0;
    p[63:56] = BT_BREAK;
    p[55:52] = id;
    p[45:40] = causes;
    p[15:0] = 16'(dropped);
    return p;
  endfunction

  function automatic string frame_str(bit [65:0] f);
    bit [63:0] p = f[63:0];
    if (f[65:64] == SYNC_DATA)
      return $sformatf("data id %0d start %0d area %h", p[63:60], p[59], p[58:0]);
    if (f[65:64] != SYNC_CTRL) return $sformatf("header %b payload %h", f[65:64], p);
    if (p[63:56] == BT_BREAK)
      return $sformatf("break id %0d causes %b dropped %0d (payload %h)", p[55:52], p[45:40],
                       p[15:0], p);
    return $sformatf("control type %h id %0d payload %h", p[63:56], block_id(SYNC_CTRL, p), p);
  endfunction

  // ---------------------------------------------------------------------------
  // Received bit stream
  // ---------------------------------------------------------------------------
  // Words from the crossing given at creation, bit 31 of each first. Bit i of
  // the stream is in the word of crossing first_crossing + i / 32.
  class rx_stream;
    int unsigned words     [$];
    longint      base_word;
    int          first_crossing;

    function new(int crossing);
      first_crossing = crossing;
      base_word = 0;
    endfunction

    function void push(int unsigned w);
      words.push_back(w);
    endfunction

    function longint n_bits();
      return (base_word + words.size()) * WORD_BITS;
    endfunction

    function bit get(longint i);
      int wi;
      int bi;
      int unsigned w;
      wi = int'(i / WORD_BITS - base_word);
      bi = WORD_BITS - 1 - int'(i % WORD_BITS);
      w = words[wi];
      return w[bi];
    endfunction

    function int crossing_of(longint i);
      return first_crossing + int'(i / WORD_BITS);
    endfunction

    function void trim(longint keep_from);
      while (words.size() > 1 && (base_word + 1) * WORD_BITS <= keep_from) begin
        void'(words.pop_front());
        base_word++;
      end
    endfunction
  endclass

  // Payload bit j of the block at pos, counted in stream order from its bit
  // 63. Negative j reach the payload of the block before, at the same
  // alignment.
  function automatic bit payload_bit(rx_stream s, longint pos, int j);
    return j >= 0 ? s.get(pos + SYNC_BITS + j) : s.get(pos + j);
  endfunction

  // x^58 + x^39 + 1, self-synchronizing: each data bit is the received bit
  // XOR the received bits 39 and 58 places earlier in the payload stream.
  function automatic bit [63:0] descramble(rx_stream s, longint pos);
    bit [63:0] d;
    for (int j = 0; j < PAYLOAD_BITS; j++)
      d[PAYLOAD_BITS-1-j] = payload_bit(s, pos, j) ^ payload_bit(s, pos, j - 39) ^
          payload_bit(s, pos, j - 58);
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver: block cut, lock and qualification
  // ---------------------------------------------------------------------------
  // A slip moves the boundary one bit later, so the block after a slip starts
  // 67 bits after the one that slipped. Windows of 64 blocks start with the
  // block after the one that locked.
  class merge_rx;
    longint pos;
    bit     locked;
    int     valid_run;
    int     win_blocks;
    int     win_invalid;
    int     lock_x;
    int     first_lock_x;
    int     n_blocks;
    blk_t   events     [$];

    function new(longint start);
      pos = start;
      locked = 1'b0;
      valid_run = 0;
      win_blocks = 0;
      win_invalid = 0;
      lock_x = -1;
      first_lock_x = -1;
      n_blocks = 0;
    endfunction

    function string key();
      return $sformatf("%0d %0d %0d %0d %0d %0d %0d", pos, locked, valid_run, win_blocks,
                       win_invalid, lock_x, first_lock_x);
    endfunction

    function bit step(rx_stream s, output blk_t b);
      bit slip = 1'b0;
      if (s.n_bits() < pos + BLOCK_BITS) return 1'b0;
      b.pos = pos;
      b.x = s.crossing_of(pos + BLOCK_BITS - 1);
      b.sync = {s.get(pos), s.get(pos + 1)};
      for (int j = 0; j < PAYLOAD_BITS; j++) b.scr[PAYLOAD_BITS-1-j] = s.get(pos + SYNC_BITS + j);
      b.valid = b.sync == SYNC_DATA || b.sync == SYNC_CTRL;
      b.locked_before = locked;
      b.lock_up = 1'b0;
      b.lock_down = 1'b0;
      b.payload = '0;
      n_blocks++;

      if (!locked) begin
        if (b.valid) begin
          valid_run++;
          if (valid_run >= LOCK_VALID) begin
            locked = 1'b1;
            win_blocks = 0;
            win_invalid = 0;
            lock_x = b.x;
            if (first_lock_x < 0) first_lock_x = b.x;
            b.lock_up = 1'b1;
          end
        end else begin
          valid_run = 0;
          slip = 1'b1;
        end
      end else begin
        win_blocks++;
        if (b.valid) valid_run++;
        else begin
          valid_run = 0;
          win_invalid++;
          if (win_invalid >= UNLOCK_INVALID) begin
            locked = 1'b0;
            b.lock_down = 1'b1;
            slip = 1'b1;
          end
        end
        b.slot = win_blocks;
        b.invalid = win_invalid;
        if (locked && win_blocks >= UNLOCK_WINDOW) begin
          win_blocks = 0;
          win_invalid = 0;
        end
      end

      b.qualified = b.valid && valid_run >= QUALIFY;
      if (b.qualified) b.payload = descramble(s, pos);
      pos += BLOCK_BITS + slip;
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // The model takes each word of merge_i in its crossing, and in every cycle
  // FORWARD, CNT_CLEAR and lane 0's take. It predicts the lock, every counter
  // within its window, and the forwarding queue entry by entry: received
  // blocks with their payload descrambled, and break blocks with their causes
  // and dropped count.
  class merge_model;
    bit     [ 3:0] chip_id;
    bit            trace;

    // calibration
    bit            vis_known;
    int            vis_lat;
    bit            lock_known;
    int            lock_lat;

    // receiver
    bit            in_reset;
    bit            started;
    int unsigned   last_word;
    int            last_crossing;
    int            epoch;
    rx_stream      rx;
    merge_rx       recv;
    merge_rx       cands          [$];
    bit            searching;
    bit            search_failed;
    int            search_start;
    int            dut_rise;
    bit            warned_unlocked;
    bit            search_told;

    // lock as the model sees it, by block time
    lev_t          lock_events    [$];
    bit            lock_state;
    bit            lock_now;

    // forwarding
    blk_t          pend           [$];
    int            pend_d         [$];
    entry_t        q              [$];
    bit            fwd;
    lev_t          fwd_hist       [$];
    bit            gap_open;
    bit            brk_queued;
    bit     [ 5:0] causes;
    int            dropped;
    int            last_take;
    int            number;

    // counters
    cev_t          cev            [N_CNT] [$];
    int            cbase          [N_CNT];
    int            cmaybe         [N_CNT];

    // results
    int            n_blocks;
    int            n_qualified;
    int            n_entered;
    int            n_breaks;
    int            n_lost;
    int            n_own;
    int            n_type;
    int            n_idle;
    int            n_locks;
    int            n_unlocks;
    int            n_maybe;
    entry_t        breaks         [$];
    string         errs           [$];
    string         notes          [$];

    function new(bit [3:0] id);
      chip_id = id;
      trace = 1'b0;
      vis_known = 1'b0;
      vis_lat = 0;
      lock_known = 1'b0;
      lock_lat = 0;
      epoch = 0;
      number = 0;
      n_blocks = 0;
      n_qualified = 0;
      n_entered = 0;
      n_breaks = 0;
      n_lost = 0;
      n_own = 0;
      n_type = 0;
      n_idle = 0;
      n_locks = 0;
      n_unlocks = 0;
      n_maybe = 0;
      started = 1'b0;
      last_word = 0;
      last_crossing = -1;
      reset(0);
    endfunction

    // -------------------------------------------------------------------------
    // Periphery reset, called in every cycle of it
    // -------------------------------------------------------------------------
    function void reset(int cycle);
      in_reset = 1'b1;
      started = 1'b0;
      searching = 1'b0;
      search_failed = 1'b0;
      recv = null;
      cands.delete();
      lock_events.delete();
      lock_state = 1'b0;
      lock_now = 1'b0;
      pend.delete();
      pend_d.delete();
      q.delete();
      fwd = 1'b0;
      fwd_hist.delete();
      gap_open = 1'b0;
      brk_queued = 1'b0;
      causes = '0;
      dropped = 0;
      last_take = -100;
      dut_rise = -1;
      warned_unlocked = 1'b0;
      search_told = 1'b0;
      for (int c = 0; c < N_CNT; c++) begin
        cev[c].delete();
        cbase[c] = 0;
        cmaybe[c] = 0;
      end
    endfunction

    // first cycle out of reset, before that cycle's word
    function void start(int cycle);
      in_reset = 1'b0;
      started = 1'b1;
      epoch++;
      rx = new(last_crossing);
      rx.push(last_word);
      searching = 1'b1;
      search_start = cycle;
      for (int p = 0; p < START_WORDS * WORD_BITS; p++) begin
        merge_rx c = new(p);
        cands.push_back(c);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Words of merge_i
    // -------------------------------------------------------------------------
    function void word(int crossing, int unsigned w);
      blk_t b;
      last_word = w;
      last_crossing = crossing;
      if (!started) return;
      rx.push(w);
      if (searching) begin
        bit seen[string];
        merge_rx keep[$];
        foreach (cands[i]) begin
          while (cands[i].step(rx, b))
            if (cands[i].lock_x >= 0 && cands[i].events.size() < SEARCH_EVENTS_MAX)
              cands[i].events.push_back(b);
        end
        foreach (cands[i]) begin
          string k = cands[i].key();
          if (!seen.exists(k)) begin
            seen[k] = 1'b1;
            keep.push_back(cands[i]);
          end
        end
        cands = keep;
      end else if (recv != null) begin
        while (recv.step(rx, b)) receive(b);
        rx.trim(recv.pos - 2 * BLOCK_BITS);
      end
    endfunction

    // lock changes and the counts that do not depend on FORWARD
    function void receive(blk_t b);
      int t = b.x * PHASES;
      n_blocks++;
      if (b.lock_up) begin
        lock_events.push_back('{t, 1'b1});
        lock_now = 1'b1;
        n_locks++;
      end
      if (b.locked_before && !b.valid) count(C_HDR, t - CNT_EARLY, t + CNT_LATE);
      if (trace && b.locked_before && !b.valid)
        notes.push_back($sformatf("invalid header at %0d, window slot %0d, %0d invalid", b.pos,
                                  b.slot, b.invalid));
      if (b.lock_down) begin
        lock_events.push_back('{t, 1'b0});
        lock_now = 1'b0;
        n_unlocks++;
        count(C_LOCK, t - CNT_EARLY, t + CNT_LATE);
      end
      if (b.qualified) begin
        n_qualified++;
        if (b.sync == SYNC_CTRL && b.payload[63:56] == BT_IDLE) n_idle++;
        else if (b.sync == SYNC_CTRL && !known_type(b.payload[63:56])) begin
          n_type++;
          count(C_TYPE, t - CNT_EARLY, t + CNT_LATE);
        end else if (block_id(b.sync, b.payload) == chip_id) begin
          n_own++;
          count(C_OWN, t - CNT_EARLY, t + CNT_LATE);
        end
      end
      pend.push_back(b);
      pend_d.push_back(vis_known ? t + vis_lat - 1 : t);
    endfunction

    // -------------------------------------------------------------------------
    // Start search after a reset
    // -------------------------------------------------------------------------
    // The design's first lock picks the start: by its time once the lock
    // latency is known, otherwise by the first block it forwards.
    function void search_by_time(int cycle);
      merge_rx hit[$];
      bit all_locked = cands.size() > 0;
      int latest = 0;
      if (!searching || search_failed) return;
      foreach (cands[i]) begin
        if (cands[i].first_lock_x < 0) all_locked = 1'b0;
        else if (cands[i].first_lock_x * PHASES > latest) latest = cands[i].first_lock_x * PHASES;
      end
      if (dut_rise < 0) begin
        if (all_locked && !warned_unlocked && cycle > latest + LOCK_LAT_MAX) begin
          warned_unlocked = 1'b1;
          errs.push_back($sformatf(
                         "not locked, though every start alignment after the reset locked by cycle %0d",
                         latest));
        end
        return;
      end
      if (!lock_known) return;
      if (cycle <= dut_rise - lock_lat + LOCK_TOL) return;
      foreach (cands[i])
        if (cands[i].first_lock_x >= 0 && cands[i].first_lock_x * PHASES + lock_lat >= dut_rise - LOCK_TOL &&
            cands[i].first_lock_x * PHASES + lock_lat <= dut_rise + LOCK_TOL)
          hit.push_back(cands[i]);
      if (trace && hit.size() != 1 && !search_told) begin
        search_told = 1'b1;
        notes.push_back($sformatf("design locked in cycle %0d, %0d start alignments lock then",
                                  dut_rise, hit.size()));
        foreach (cands[i])
          if (cands[i].first_lock_x >= 0)
            notes.push_back($sformatf("start alignment %s locks in crossing %0d", cands[i].key(),
                                      cands[i].first_lock_x));
      end
      if (hit.size() == 1) resolve(hit[0], cycle);
      else if (hit.size() == 0) fail_search($sformatf("locked in cycle %0d, where no start alignment locks",
                                                      dut_rise));
    endfunction

    // A forwarded block that the model cannot place yet. Returns 1 when it
    // resolved the search.
    function bit search_by_block(int cycle, bit [65:0] frame);
      merge_rx hit[$];
      if (!searching || search_failed) return 1'b0;
      foreach (cands[i]) begin
        foreach (cands[i].events[j]) begin
          blk_t b = cands[i].events[j];
          if (b.qualified && forwardable(b)) begin
            if ({b.sync, b.payload} == frame) hit.push_back(cands[i]);
            break;
          end
        end
      end
      if (hit.size() == 0) begin
        fail_search($sformatf("forwarded %s, the first forwardable block of no start alignment",
                              frame_str(frame)));
        return 1'b0;
      end
      // Starts that lock at different blocks ahead of the same first block are
      // told apart by the lock time, once it is known.
      if (hit.size() > 1 && lock_known && dut_rise >= 0) begin
        merge_rx timed[$];
        foreach (hit[i])
          if (hit[i].first_lock_x * PHASES + lock_lat >= dut_rise - LOCK_TOL &&
              hit[i].first_lock_x * PHASES + lock_lat <= dut_rise + LOCK_TOL)
            timed.push_back(hit[i]);
        if (timed.size() > 0) hit = timed;
      end
      if (hit.size() > 1) begin
        // same lock block, so the same future
        foreach (hit[i])
          if (hit[i].first_lock_x != hit[0].first_lock_x) begin
            fail_search("two start alignments forward the same first block");
            return 1'b0;
          end
      end
      if (dut_rise < 0) begin
        errs.push_back("a block was forwarded before the lock output rose");
      end else if (!lock_known) begin
        lock_known = 1'b1;
        lock_lat = dut_rise - hit[0].first_lock_x * PHASES;
        notes.push_back($sformatf("lock output %0d cycles after the start of the last word's crossing",
                                  lock_lat));
        if (lock_lat < LOCK_LAT_MIN || lock_lat > LOCK_LAT_MAX)
          errs.push_back($sformatf("lock output %0d cycles from its block's last word, outside %0d to %0d",
                                   lock_lat, LOCK_LAT_MIN, LOCK_LAT_MAX));
      end else if (dut_rise < hit[0].first_lock_x * PHASES + lock_lat - LOCK_TOL ||
                   dut_rise > hit[0].first_lock_x * PHASES + lock_lat + LOCK_TOL) begin
        errs.push_back($sformatf("lock output rose in cycle %0d, expected %0d", dut_rise,
                                 hit[0].first_lock_x * PHASES + lock_lat));
      end
      resolve(hit[0], cycle);
      settle(cycle);
      return 1'b1;
    endfunction

    function void fail_search(string msg);
      search_failed = 1'b1;
      errs.push_back({"start search: ", msg});
    endfunction

    function void resolve(merge_rx c, int cycle);
      searching = 1'b0;
      recv = c;
      cands.delete();
      foreach (c.events[i]) receive(c.events[i]);
      c.events.delete();
      rx.trim(recv.pos - 2 * BLOCK_BITS);
      notes.push_back($sformatf("cycle %0d: start resolved, lock block in crossing %0d, %0d blocks after the reset",
                                cycle, c.lock_x, c.n_blocks));
    endfunction

    function bit forwardable(blk_t b);
      if (b.sync == SYNC_CTRL && !known_type(b.payload[63:56])) return 1'b0;
      if (b.sync == SYNC_CTRL && b.payload[63:56] == BT_IDLE) return 1'b0;
      return block_id(b.sync, b.payload) != chip_id;
    endfunction

    // -------------------------------------------------------------------------
    // Gaps and the queue
    // -------------------------------------------------------------------------
    function void cause(int c);
      if (!gap_open) begin
        gap_open = 1'b1;
        brk_queued = 1'b0;
        causes = '0;
        dropped = 0;
      end
      if (!brk_queued) causes[c] = 1'b1;
    endfunction

    function void count_dropped();
      if (gap_open && !brk_queued && dropped < SAT) dropped++;
    endfunction

    function void try_break(int lo, int hi);
      entry_t e;
      if (!gap_open || brk_queued || q.size() >= DEPTH) return;
      e.frame = {SYNC_CTRL, break_payload(chip_id, causes, dropped)};
      e.is_break = 1'b1;
      e.pos = -1;
      e.gpos = -1;
      e.epoch = epoch;
      e.vis_lo = lo;
      e.vis_hi = hi;
      e.number = number++;
      e.t = lo;
      e.fresh = q.size() == 0;
      q.push_back(e);
      breaks.push_back(e);
      brk_queued = 1'b1;
      n_breaks++;
    endfunction

    // FORWARD as the design saw it in cycle d, for blocks decided late after
    // the start search
    function bit fwd_at(int d);
      bit v = fwd;
      for (int i = fwd_hist.size() - 1; i >= 0; i--) begin
        if (fwd_hist[i].t <= d) break;
        v = !fwd_hist[i].up;
      end
      return v;
    endfunction

    function void decide(blk_t b, int d);
      int t = b.x * PHASES;
      bit fwd = fwd_at(d);
      int lo = vis_known ? d + 1 : t + VIS_MIN;
      int hi = vis_known ? d + 1 : t + VIS_MAX;
      if (!b.valid) begin
        if (fwd) begin
          cause(CAUSE_HEADER);
          if (b.lock_down) cause(CAUSE_UNLOCK);
          count_dropped();
          try_break(lo, hi + LOCK_TOL);
        end
        return;
      end
      if (!b.qualified) begin
        if (fwd) count_dropped();
        return;
      end
      if (b.sync == SYNC_CTRL && b.payload[63:56] == BT_IDLE) return;
      if (!forwardable(b)) begin
        if (fwd) begin
          cause(b.sync == SYNC_CTRL && !known_type(b.payload[63:56]) ? CAUSE_TYPE : CAUSE_OWN_ID);
          count_dropped();
          try_break(lo, hi + LOCK_TOL);
        end
        return;
      end
      if (!fwd) return;
      try_break(lo, hi + LOCK_TOL);
      if (q.size() < DEPTH) begin
        entry_t e;
        e.t = t;
        e.fresh = q.size() == 0 && last_take < t;
        e.frame = {b.sync, b.payload};
        e.is_break = 1'b0;
        e.pos = b.pos;
        e.gpos = longint'(rx.first_crossing) * WORD_BITS + b.pos;
        e.epoch = epoch;
        e.vis_lo = lo;
        e.vis_hi = hi;
        e.number = number++;
        q.push_back(e);
        n_entered++;
        gap_open = 1'b0;
      end else begin
        n_lost++;
        count(C_FULL, d - PHASES, d + 3 * PHASES);
        cause(CAUSE_FULL);
        count_dropped();
      end
    endfunction

    // -------------------------------------------------------------------------
    // One cycle, after the design's outputs were sampled
    // -------------------------------------------------------------------------
    // A take frees its entry for a write in the same cycle, and a waiting
    // break block takes it ahead of any block decided then.
    function void step(int cycle, bit forward, bit clear, bit take);
      if (!started) return;
      search_by_time(cycle);
      if (take && q.size() > 0) begin
        void'(q.pop_front());
        last_take = cycle;
        if (q.size() > 0 && q[0].vis_hi < cycle + NEXT_VIS) q[0].vis_hi = cycle + NEXT_VIS;
        try_break(cycle + 1, cycle + BREAK_VIS);
      end
      if (clear) clear_counters(cycle);
      if (forward != fwd) begin
        fwd_hist.push_back('{cycle, forward});
        if (fwd_hist.size() > 16) void'(fwd_hist.pop_front());
      end
      if (forward && !fwd) begin
        fwd = 1'b1;
        gap_open = 1'b0;
        cause(CAUSE_ENABLE);
        try_break(cycle + 1, cycle + BREAK_VIS);
      end else if (!forward && fwd) begin
        fwd = 1'b0;
        gap_open = 1'b0;
      end
      settle(cycle);
    endfunction

    function void settle(int cycle);
      while (pend.size() > 0 && pend_d[0] <= cycle) begin
        decide(pend[0], pend_d[0]);
        void'(pend.pop_front());
        void'(pend_d.pop_front());
      end
    endfunction

    // latency of a block's valid into an empty queue, from the design's first
    function void set_visible(int lat);
      vis_known = 1'b1;
      vis_lat = lat;
      notes.push_back($sformatf("a block into an empty queue is valid %0d cycles after its last word",
                                lat));
    endfunction

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    function void count(int c, int lo, int hi);
      cev[c].push_back('{lo, hi, 1'b0});
    endfunction

    function void clear_counters(int cycle);
      for (int c = 0; c < N_CNT; c++) begin
        cev_t keep[$];
        cbase[c] = 0;
        cmaybe[c] = 0;
        for (int i = 0; i < cev[c].size(); i++) begin
          cev_t e = cev[c][i];
          if (e.lo > cycle) keep.push_back(e);
          else if (e.hi >= cycle && !e.maybe) begin
            e.maybe = 1'b1;
            n_maybe++;
            keep.push_back(e);
          end
        end
        cev[c] = keep;
      end
    endfunction

    // The value read in a cycle holds the steps of the cycles before it.
    function void counter_range(int c, int cycle, output int lo, output int hi);
      while (cev[c].size() > 0 && cev[c][0].hi < cycle - 1) begin
        if (cev[c][0].maybe) cmaybe[c]++;
        else cbase[c]++;
        void'(cev[c].pop_front());
      end
      lo = cbase[c];
      hi = cbase[c] + cmaybe[c];
      for (int i = 0; i < cev[c].size(); i++) begin
        if (cev[c][i].lo < cycle) hi++;
        if (cev[c][i].hi < cycle && !cev[c][i].maybe) lo++;
      end
      if (lo > SAT) lo = SAT;
      if (hi > SAT) hi = SAT;
    endfunction

    // -------------------------------------------------------------------------
    // Lock output
    // -------------------------------------------------------------------------
    // sure is 0 while the search runs or a change is within LOCK_TOL cycles
    function void lock_expect(int cycle, output bit value, output bit sure);
      value = lock_state;
      sure = !searching && lock_known;
      while (lock_events.size() > 0 && lock_events[0].t + lock_lat + LOCK_TOL < cycle) begin
        lock_state = lock_events[0].up;
        void'(lock_events.pop_front());
      end
      value = lock_state;
      if (lock_events.size() > 0 && lock_events[0].t + lock_lat - LOCK_TOL <= cycle) sure = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Queries of the tests
    // -------------------------------------------------------------------------
    function int queued();
      return q.size();
    endfunction

    function bit settled();
      return pend.size() == 0 && !searching;
    endfunction
  endclass

endpackage
