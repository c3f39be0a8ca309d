// =============================================================================
// lroc_cmd_model.sv : reference model of the command decoder
// =============================================================================
`include "lroc_defs.vh"

// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_cmd_model_pkg;

  // ---------------------------------------------------------------------------
  // Frame fields
  // ---------------------------------------------------------------------------
  localparam bit [15:0] SYNC = `LROC_SYNC_FRAME;
  localparam bit [3:0] BROADCAST_ID = 4'd15;
  localparam int LOCK_SYNCS = `LROC_LOCK_SYNCS;
  localparam int UNLOCK_BAD = `LROC_UNLOCK_BAD;
  localparam int DELAY = `LROC_CMD_DELAY;
  localparam int LOG_DEPTH = 24;

  // data slot order of an access
  localparam bit [1:0] INDEX_ADDR = 2'd2;
  localparam bit [1:0] INDEX_HIGH = 2'd0;
  localparam bit [1:0] INDEX_LOW = 2'd1;

  typedef enum int {
    ACC_NONE,
    ACC_WRITE,
    ACC_READ
  } access_e;

  // pulses and levels of one crossing, expected or seen
  typedef struct {
    int        trig;
    bit [5:0]  trig_tag;
    bit        trig_first;
    int        req;
    bit [5:0]  req_tag;
    int        clear;
    int        bcr;
    int        ecr;
    int        inject;
    int        wr;
    int        rd;
    bit [7:0]  addr;
    bit [15:0] wdata;
    int        bad;
    bit        lock_change;
    bit        locked;
  } events_t;

  // ---------------------------------------------------------------------------
  // Frame helpers
  // ---------------------------------------------------------------------------
  function automatic bit [15:0] with_parity(bit [15:0] f);
    f[1] = ~(^f[15:8]);
    f[0] = ~(^f[7:2]);
    return f;
  endfunction

  function automatic bit [15:0] encode(bit [3:0] code, bit [9:0] payload);
    return with_parity({code, payload, 2'b00});
  endfunction

  function automatic bit parity_ok(bit [15:0] f);
    return (^{f[15:8], f[1]}) && (^{f[7:2], f[0]});
  endfunction

  function automatic bit line_register(bit [7:0] addr);
    return addr == `LROC_REG_LATENCY || addr == `LROC_REG_INJ_CTRL ||
        addr == `LROC_REG_INJ_DELAY || addr == `LROC_REG_INJ_WIDTH;
  endfunction

  function automatic bit known_code(bit [3:0] code);
    return code inside {`LROC_CODE_TRIGGER, `LROC_CODE_READ_REQ, `LROC_CODE_CLEAR,
        `LROC_CODE_BCR, `LROC_CODE_ECR, `LROC_CODE_REG_WRITE, `LROC_CODE_REG_READ,
        `LROC_CODE_INJECT, `LROC_CODE_DATA, `LROC_CODE_SYNC};
  endfunction

  // a frame that parses, data frames included
  function automatic bit well_formed(bit [15:0] f);
    bit [3:0] code = f[`LROC_FR_CODE];
    if (!parity_ok(f) || !known_code(code)) return 1'b0;
    if (code == `LROC_CODE_SYNC) return f == SYNC;
    if (code == `LROC_CODE_TRIGGER) return f[`LROC_FR_PATTERN] != 4'd0;
    return 1'b1;
  endfunction

  function automatic string frame_name(bit [15:0] f);
    bit [3:0] code = f[`LROC_FR_CODE];
    if (!parity_ok(f)) return $sformatf("%04h parity", f);
    case (code)
      `LROC_CODE_TRIGGER:
      return $sformatf("%04h trigger %b tag %0d", f, f[`LROC_FR_PATTERN], f[`LROC_FR_TAG]);
      `LROC_CODE_READ_REQ:
      return $sformatf("%04h read request id %0d tag %0d", f, f[11:8], f[`LROC_FR_TAG]);
      `LROC_CODE_CLEAR: return $sformatf("%04h clear id %0d", f, f[11:8]);
      `LROC_CODE_BCR: return $sformatf("%04h BCR", f);
      `LROC_CODE_ECR: return $sformatf("%04h ECR", f);
      `LROC_CODE_REG_WRITE: return $sformatf("%04h write id %0d", f, f[11:8]);
      `LROC_CODE_REG_READ: return $sformatf("%04h read id %0d", f, f[11:8]);
      `LROC_CODE_INJECT: return $sformatf("%04h injection", f);
      `LROC_CODE_DATA:
      return $sformatf("%04h data %02h index %0d", f, f[`LROC_FR_DATA], f[`LROC_FR_INDEX]);
      `LROC_CODE_SYNC: return f == SYNC ? "sync" : $sformatf("%04h bad sync", f);
      default: return $sformatf("%04h unknown code", f);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class cmd_model;
    bit      [ 3:0] own_id;

    // bit stream since the last reset
    bit      [15:0] window;
    int             seen_bits;

    // alignment and lock
    bit             locked;
    int             offset;
    int             sync_run      [16];
    int             bad_run;
    bit             locked_out;

    // register access in progress
    access_e        access;
    int             slot;
    bit      [ 3:0] access_id;
    bit      [ 7:0] access_addr;
    bit      [ 7:0] access_high;

    bit             first_pending;
    events_t        sched         [int];
    string          errs          [$];
    string          history       [$];
    bit             trace;

    // statistics
    int             n_frames;
    int             n_bad;
    int             n_aborts;
    int             n_locks;
    int             n_unlocks;
    int             search_from;
    int             n_triggers;
    int             n_firsts;
    int             n_exec        [bit [3:0]];
    int             n_ignored     [bit [3:0]];
    int             n_line_writes;
    int             n_line_ignored;
    int             n_accesses_done;

    function new();
      own_id = 4'd0;
      reset();
    endfunction

    function void reset();
      window = '0;
      seen_bits = 0;
      locked = 1'b0;
      offset = 0;
      foreach (sync_run[o]) sync_run[o] = 0;
      search_from = 0;
      bad_run = 0;
      locked_out = 1'b0;
      access = ACC_NONE;
      slot = 0;
      first_pending = 1'b1;
      sched.delete();
    endfunction

    function void err(string msg);
      errs.push_back(msg);
    endfunction

    function void note(string msg);
      history.push_back(msg);
      if (history.size() > LOG_DEPTH) void'(history.pop_front());
      if (trace) $display("model: %s", msg);
    endfunction

    function bit addressed(bit [3:0] id);
      return id == own_id || id == BROADCAST_ID;
    endfunction

    function events_t empty();
      events_t e;
      e = '{default: 0};
      return e;
    endfunction

    function void touch(int c);
      if (!sched.exists(c)) sched[c] = empty();
    endfunction

    // -------------------------------------------------------------------------
    // One crossing: reset, four bits with bit 3 first, events of the crossing
    // -------------------------------------------------------------------------
    function events_t step(int n, bit rst, bit [3:0] bits, bit [3:0] strap);
      events_t e;
      if (rst) begin
        reset();
        own_id = strap;
        e = empty();
        return e;
      end
      for (int k = 0; k < 4; k++) begin
        window = {window[14:0], bits[3-k]};
        seen_bits++;
        if (seen_bits >= 16) frame(window, 4 * n + k);
      end
      if (sched.exists(n)) begin
        e = sched[n];
        sched.delete(n);
      end else begin
        e = empty();
      end
      if (e.lock_change) locked_out = e.locked;
      e.locked = locked_out;
      return e;
    endfunction

    // -------------------------------------------------------------------------
    // One 16-bit window, last bit at global bit position last
    // -------------------------------------------------------------------------
    function void frame(bit [15:0] f, int last);
      int o = last % 16;
      int x = (last - 15) / 4 + DELAY;
      bit [3:0] code = f[`LROC_FR_CODE];

      // search on every offset while unlocked, after a loss from frames that
      // start in a later crossing than the eighth bad frame
      if (!locked) begin
        if ((last - 15) / 4 < search_from) return;
        if (f != SYNC) begin
          sync_run[o] = 0;
          return;
        end
        sync_run[o]++;
        if (sync_run[o] < LOCK_SYNCS) return;
        locked = 1'b1;
        offset = o;
        bad_run = 0;
        foreach (sync_run[i]) sync_run[i] = 0;
        touch(x);
        sched[x].lock_change = 1'b1;
        sched[x].locked = 1'b1;
        n_locks++;
        note($sformatf("lock at offset %0d, crossing %0d", o, x));
        return;
      end
      if (o != offset) return;
      n_frames++;

      // data slot of an access
      if (access != ACC_NONE) begin
        bit [1:0] want;
        want = slot == 0 ? INDEX_ADDR : slot == 1 ? INDEX_HIGH : INDEX_LOW;
        if (well_formed(f) && code == `LROC_CODE_DATA && f[`LROC_FR_INDEX] == want) begin
          note($sformatf("%0d: slot %0d %s", x, slot + 1, frame_name(f)));
          bad_run = 0;
          data_frame(f, x);
          return;
        end
        note($sformatf("%0d: slot %0d %s aborts the access", x, slot + 1, frame_name(f)));
        touch(x);
        sched[x].bad++;
        n_aborts++;
        access = ACC_NONE;
      end

      // bad frame, a stray data frame included
      if (!well_formed(f) || code == `LROC_CODE_DATA) begin
        touch(x);
        sched[x].bad++;
        n_bad++;
        bad_run++;
        note($sformatf("%0d: %s, bad frame %0d in a row", x, frame_name(f), bad_run));
        if (bad_run >= UNLOCK_BAD) begin
          sched[x].bad++;
          sched[x].lock_change = 1'b1;
          sched[x].locked = 1'b0;
          locked = 1'b0;
          access = ACC_NONE;
          foreach (sync_run[i]) sync_run[i] = 0;
          search_from = (last - 15) / 4 + 1;
          n_unlocks++;
          note($sformatf("%0d: lock lost", x));
        end
        return;
      end
      bad_run = 0;
      note($sformatf("%0d: %s", x, frame_name(f)));
      command(f, x);
    endfunction

    // -------------------------------------------------------------------------
    // Good frames other than data
    // -------------------------------------------------------------------------
    function void command(bit [15:0] f, int x);
      bit [3:0] code = f[`LROC_FR_CODE];
      bit [3:0] id = f[11:8];
      case (code)
        `LROC_CODE_TRIGGER: begin
          bit [5:0] tag = f[`LROC_FR_TAG];
          for (int k = 0; k < 4; k++) begin
            if (!f[11-k]) continue;
            touch(x + k);
            if (sched[x+k].trig != 0) err($sformatf("model: two triggers in crossing %0d", x + k));
            sched[x+k].trig++;
            sched[x+k].trig_tag = tag;
            sched[x+k].trig_first = first_pending;
            if (first_pending) n_firsts++;
            first_pending = 1'b0;
            tag++;
            n_triggers++;
          end
          n_exec[code]++;
        end
        `LROC_CODE_READ_REQ, `LROC_CODE_CLEAR: begin
          if (!addressed(id)) begin
            n_ignored[code]++;
            return;
          end
          touch(x);
          if (code == `LROC_CODE_READ_REQ) begin
            sched[x].req++;
            sched[x].req_tag = f[`LROC_FR_TAG];
          end else begin
            sched[x].clear++;
          end
          n_exec[code]++;
        end
        `LROC_CODE_BCR, `LROC_CODE_ECR, `LROC_CODE_INJECT: begin
          touch(x);
          if (code == `LROC_CODE_BCR) sched[x].bcr++;
          else if (code == `LROC_CODE_ECR) sched[x].ecr++;
          else sched[x].inject++;
          n_exec[code]++;
        end
        `LROC_CODE_REG_WRITE, `LROC_CODE_REG_READ: begin
          access = code == `LROC_CODE_REG_WRITE ? ACC_WRITE : ACC_READ;
          slot = 0;
          access_id = id;
        end
        default: n_exec[code]++;
      endcase
    endfunction

    function void data_frame(bit [15:0] f, int x);
      bit [7:0] value = f[`LROC_FR_DATA];
      if (slot == 0) access_addr = value;
      else if (slot == 1) access_high = value;
      slot++;

      // read after its address, write after its low byte
      if (access == ACC_READ) begin
        access = ACC_NONE;
        n_accesses_done++;
        if (!addressed(access_id)) begin
          n_ignored[`LROC_CODE_REG_READ]++;
          return;
        end
        touch(x);
        sched[x].rd++;
        sched[x].addr = access_addr;
        n_exec[`LROC_CODE_REG_READ]++;
      end else if (slot == 3) begin
        access = ACC_NONE;
        n_accesses_done++;
        if (!addressed(access_id)) begin
          n_ignored[`LROC_CODE_REG_WRITE]++;
          return;
        end
        if (line_register(access_addr) && access_id != BROADCAST_ID) begin
          n_line_ignored++;
          n_ignored[`LROC_CODE_REG_WRITE]++;
          return;
        end
        touch(x);
        sched[x].wr++;
        sched[x].addr = access_addr;
        sched[x].wdata = {access_high, value};
        if (line_register(access_addr)) n_line_writes++;
        n_exec[`LROC_CODE_REG_WRITE]++;
      end
    endfunction

    function int executed(bit [3:0] code);
      return n_exec.exists(code) ? n_exec[code] : 0;
    endfunction

    function int ignored(bit [3:0] code);
      return n_ignored.exists(code) ? n_ignored[code] : 0;
    endfunction

    function void dump_history();
      foreach (history[i]) $display("  model: %s", history[i]);
    endfunction

  endclass

endpackage
