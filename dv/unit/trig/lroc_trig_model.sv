// =============================================================================
// lroc_trig_model.sv : reference model of the trigger table
// =============================================================================
// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_trig_model_pkg;

  // ---------------------------------------------------------------------------
  // Codes and fields
  // ---------------------------------------------------------------------------
  localparam int TAGS = 64;
  localparam int MAX_COL = 32;

  localparam bit [2:0] OP_NONE = 3'd0;
  localparam bit [2:0] OP_DRAIN = 3'd1;
  localparam bit [2:0] OP_DROP_ONE = 3'd2;
  localparam bit [2:0] OP_DROP_ALL_BUT = 3'd3;
  localparam bit [2:0] OP_DROP_ALL = 3'd4;

  localparam int FL_TAG_ERR = 5;
  localparam int FL_BC_ERR = 4;
  localparam int FL_LOST = 3;
  localparam int FL_DESYNC = 2;
  localparam int FL_GAP = 1;
  localparam int FL_INJ = 0;

  typedef enum int {
    FREE,
    PENDING,
    TAGGED,
    REQUESTED,
    READING,
    DROPPING
  } slot_e;

  typedef enum int {
    DROP_TIMEOUT,
    DROP_CAP
  } drop_e;

  typedef struct {
    bit [5:0] tag;
    drop_e    kind;
    int       since;
  } drop_t;

  // one valid cycle of the event offer
  typedef struct {
    bit [57:0] desc;
    int        phase;
    bit        taken;
  } offer_t;

  // everything driven and seen in one crossing
  typedef struct {
    int        n;
    bit        rst_per;
    bit        rst_bx;
    bit        rst_bx_next;
    bit        trig;
    bit [5:0]  trig_tag;
    bit        inj;
    bit        req;
    bit [5:0]  req_tag;
    bit        clear;
    bit        ecr;
    bit        bc_err;
    bit        desync;
    bit        gap;
    bit [1:0]  window;
    bit        mode;
    bit [15:0] timeout;
    bit [31:0] done;
    bit [17:0] cw;
    bit        busy;
    bit [5:0]  next_tag;
    bit [31:0] evcnt;
    int        lost_cnt;
    int        tagerr_cnt;
    int        reqerr_cnt;
    int        timeout_cnt;
    int        ev_done;
    int        cap_drop;
    bit [5:0]  cap_tag;
    int        close;
    bit        mreset_at_done;
  } obs_t;

  // event as handed to the builder
  typedef struct {
    int        rel;
    bit [57:0] desc;
    bit [5:0]  tag;
    int        taken_at;
  } taken_t;

  function automatic string state_name(slot_e s);
    case (s)
      FREE:      return "Free";
      PENDING:   return "Pending";
      TAGGED:    return "Tagged";
      REQUESTED: return "Requested";
      READING:   return "Reading";
      default:   return "Dropping";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Trigger table
  // ---------------------------------------------------------------------------
  class trig_model;
    int              n_col;
    string           errs           [$];

    // slots
    slot_e           st             [TAGS];
    bit              queued         [TAGS];
    int              req_at         [TAGS];
    int              rel            [TAGS];
    int              weff           [TAGS];
    int              last_eval      [TAGS];
    int              tagged_at      [TAGS];
    bit              to_armed       [TAGS];
    bit       [31:0] ev             [TAGS];
    bit              ev_known       [TAGS];
    bit       [ 5:0] flags          [TAGS];
    bit       [ 5:0] flag_care      [TAGS];
    int              free_at        [TAGS];
    int              reading_at     [TAGS];
    int              offer_from     [TAGS];
    bit              redrain        [TAGS];
    bit              mres           [TAGS];
    bit              mres_care      [TAGS];

    // counters
    bit       [ 5:0] next_tag;
    bit       [31:0] evcnt;
    bit              evcnt_known;
    bit              lost_pending;
    bit              lost_maybe;
    bit              bc_pending;

    // window on the tag bus
    bit              win_open;
    bit       [ 5:0] win_tag;

    // request queue, builder and drains
    int              q              [$];
    int              building;
    bit              drain_open;
    bit       [ 5:0] drain_tag;
    bit [MAX_COL-1:0] done_seen;
    int              drain_closed_at;
    drop_t           drops          [$];
    bit              cap_optional   [TAGS];
    int              late_ok_until;
    int              offer_missing;
    int              builder_free_at;
    bit              rst_bx_prev;
    bit              rst_per_prev;

    // flag levels of the last crossings
    bit              desync_hist    [3];
    bit              gap_hist       [3];

    // expected and seen pulse totals
    int              exp_lost;
    int              exp_tagerr;
    int              exp_reqerr;
    int              exp_timeout;
    int              got_lost;
    int              got_tagerr;
    int              got_reqerr;
    int              got_timeout;
    int              hist_lost      [$];
    int              hist_tagerr    [$];
    int              hist_reqerr    [$];
    int              hist_timeout   [$];

    bit              busy_exp;
    bit              busy_known;
    int              now;

    // statistics and records for hand checks
    taken_t          taken          [$];
    int              n_accepted;
    int              n_lost;
    int              n_drains;
    int              n_drops;
    int              n_timeouts;
    int              timed_out      [$];
    int              timed_out_at   [$];
    int              n_reqerr;
    int              n_clears;
    int              n_emitted;
    int              n_busy;

    function new(int cols);
      n_col = cols;
      reset();
      rst_per_prev = 1'b0;
    endfunction

    function void err(string msg);
      errs.push_back(msg);
    endfunction

    function void reset();
      for (int t = 0; t < TAGS; t++) begin
        st[t] = FREE;
        queued[t] = 1'b0;
        free_at[t] = -1;
        last_eval[t] = -1;
        redrain[t] = 1'b0;
        mres[t] = 1'b0;
        mres_care[t] = 1'b1;
        cap_optional[t] = 1'b0;
        ev_known[t] = 1'b1;
      end
      next_tag = 0;
      evcnt = 0;
      evcnt_known = 1'b1;
      lost_pending = 1'b0;
      lost_maybe = 1'b0;
      bc_pending = 1'b0;
      win_open = 1'b0;
      q.delete();
      building = -1;
      drain_open = 1'b0;
      done_seen = '0;
      drain_closed_at = -100;
      drops.delete();
      late_ok_until = -1;
      offer_missing = 0;
      exp_lost = got_lost;
      exp_tagerr = got_tagerr;
      exp_reqerr = got_reqerr;
      exp_timeout = got_timeout;
      hist_lost.delete();
      hist_tagerr.delete();
      hist_reqerr.delete();
      hist_timeout.delete();
      busy_exp = 1'b0;
      busy_known = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Queries for the stimulus
    // -------------------------------------------------------------------------
    function int in_use();
      int k = 0;
      for (int t = 0; t < TAGS; t++) if (st[t] != FREE) k++;
      return k;
    endfunction

    // slot state can change to Free in crossing x or x+1
    function bit frees_soon(int t, int x);
      return free_at[t] >= 0 && free_at[t] <= x + 1;
    endfunction

    function bit timeout_near(bit [15:0] timeout, int x, int span);
      if (timeout == 0) return 1'b0;
      for (int t = 0; t < TAGS; t++)
      if (st[t] == TAGGED && !queued[t] && to_armed[t] &&
          tagged_at[t] + int'(timeout) <= x + span)
        return 1'b1;
      return 1'b0;
    endfunction

    function bit quiet();
      return in_use() == 0 && drops.size() == 0 && !drain_open;
    endfunction

    function bit [57:0] expected_desc(int t);
      return {ev[t], 12'd0, 6'(t), 2'(weff[t] - 1), flags[t]};
    endfunction

    // -------------------------------------------------------------------------
    // Drain eligibility of the queue head
    // -------------------------------------------------------------------------
    // 0 not eligible, 1 eligible, 2 may start (queued in its last evaluation
    // crossing, which the documents leave open)
    function int drain_head(output int head);
      // an event taken by the builder after a reset may still wait for its repeated drain
      head = -1;
      if (building >= 0 && redrain[building]) head = building;
      else begin
        foreach (q[i]) begin
          if (st[q[i]] != READING || redrain[q[i]]) begin
            head = q[i];
            break;
          end
        end
      end
      if (head < 0 || drain_open) return 0;
      if (st[head] == REQUESTED) return 1;
      if (st[head] == READING && redrain[head]) return 1;
      if (st[head] == PENDING && queued[head] && last_eval[head] == now)
        return req_at[head] < now ? 1 : 2;
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // One crossing
    // -------------------------------------------------------------------------
    function void step(obs_t o, offer_t offers[$]);
      bit [2:0] op;
      bit [5:0] op_tag;
      int head;
      int elig;
      int to_head;
      bit freed_now[TAGS];
      bit drop_created_now;
      bit op_used;
      int bt;
      now = o.n;
      op = o.cw[11:9];
      op_tag = o.cw[17:12];

      // pulses seen
      got_lost += o.lost_cnt;
      got_tagerr += o.tagerr_cnt;
      got_reqerr += o.reqerr_cnt;
      got_timeout += o.timeout_cnt;

      // busy is low in a periphery reset from its second crossing on
      if (o.rst_per) begin
        if (rst_per_prev && o.busy !== 1'b0) err("busy high during the periphery reset");
        reset();
        rst_per_prev = 1'b1;
        return;
      end
      rst_per_prev = 1'b0;

      // busy of this crossing
      if (busy_known && o.busy !== busy_exp)
        err($sformatf("busy is %b, expected %b (%0d slots in use, next tag %0d)", o.busy, busy_exp,
                      in_use(), next_tag));
      if (o.busy) n_busy++;

      // flag levels
      desync_hist[2] = desync_hist[1];
      desync_hist[1] = desync_hist[0];
      desync_hist[0] = o.desync;
      gap_hist[2] = gap_hist[1];
      gap_hist[1] = gap_hist[0];
      gap_hist[0] = o.gap;

      // column done
      if (o.done != 0 && !o.rst_bx) begin
        if (!drain_open) err($sformatf("col_done %h without an open drain", o.done));
        else begin
          done_seen |= o.done;
          if ((done_seen & col_mask()) == col_mask()) begin
            drain_open = 1'b0;
            drain_closed_at = now;
          end
        end
      end

      // matrix reset marks every event in the table
      if (o.rst_bx) begin
        for (int t = 0; t < TAGS; t++) if (st[t] != FREE) mres[t] = 1'b1;
        drain_open = 1'b0;
        late_ok_until = now + 4;
      end

      // window completions
      for (int t = 0; t < TAGS; t++) begin
        if (last_eval[t] == now - 1 && st[t] == PENDING) begin
          st[t] = queued[t] ? REQUESTED : TAGGED;
          tagged_at[t] = now;
          to_armed[t] = o.timeout != 0;
        end
      end

      if (o.bc_err) bc_pending = 1'b1;

      if (o.ecr) begin
        evcnt = 0;
        evcnt_known = 1'b1;
      end

      // triggers
      if (o.trig) begin
        bit [5:0] tag;
        bit [31:0] count;
        bit terr;
        tag = next_tag;
        count = evcnt;
        terr = o.trig_tag != next_tag;
        if (terr) begin
          bit [5:0] diff;
          diff = o.trig_tag - next_tag;
          tag = o.trig_tag;
          count = evcnt + {{26{diff[5]}}, diff};
          exp_tagerr++;
        end
        release_trigger(o, tag, count, terr, 1'b0);
        if (o.inj) begin
          // the command trigger wins, the injection trigger takes no tag
          exp_lost++;
          n_lost++;
          lost_pending = 1'b1;
          lost_maybe = 1'b1;
          evcnt_known = 1'b0;
          flag_care[tag][FL_LOST] = 1'b0;
        end
      end else if (o.inj) begin
        release_trigger(o, next_tag, evcnt, 1'b0, 1'b1);
      end

      // head of the timeout order, the oldest armed slot left Tagged
      to_head = -1;
      for (int t = 0; t < TAGS; t++)
      if (st[t] == TAGGED && !queued[t] && to_armed[t] &&
          (to_head < 0 || tagged_at[t] < tagged_at[to_head]))
        to_head = t;

      // read requests
      if (o.req) begin
        int t = o.req_tag;
        if (o.mode && !queued[t] && (st[t] == PENDING || st[t] == TAGGED)) begin
          queued[t] = 1'b1;
          req_at[t] = now;
          q.push_back(t);
          if (st[t] == TAGGED) st[t] = REQUESTED;
        end else begin
          exp_reqerr++;
          n_reqerr++;
        end
      end

      // clear
      foreach (freed_now[t]) freed_now[t] = 1'b0;
      if (o.clear) begin
        n_clears++;
        win_open = 1'b0;
        for (int t = 0; t < TAGS; t++) begin
          if (st[t] inside {PENDING, TAGGED, REQUESTED}) begin
            st[t] = FREE;
            queued[t] = 1'b0;
            last_eval[t] = -1;
            freed_now[t] = 1'b1;
          end
        end
        for (int i = q.size() - 1; i >= 0; i--) if (freed_now[q[i]]) q.delete(i);
      end

      // timeouts, one per crossing in Tagged order
      // A request or a clear that takes the head in this crossing leaves no
      // timeout for the slots behind it until the next crossing.
      drop_created_now = 1'b0;
      if (o.timeout != 0 && to_head >= 0 && st[to_head] == TAGGED && !queued[to_head] &&
          now - tagged_at[to_head] >= int'(o.timeout)) begin
        drop_t d;
        st[to_head] = DROPPING;
        d.tag = to_head;
        d.kind = DROP_TIMEOUT;
        d.since = now;
        drops.push_back(d);
        drop_created_now = 1'b1;
        exp_timeout++;
        n_timeouts++;
        timed_out.push_back(to_head);
        timed_out_at.push_back(now);
      end

      // cap drop from the builder
      bt = o.cap_tag;
      if (o.cap_drop > 0) begin
        if (drain_open && drain_tag == bt) begin
          drop_t d;
          d.tag = bt;
          d.kind = DROP_CAP;
          d.since = now;
          drops.push_back(d);
          drop_created_now = 1'b1;
        end else if (drain_closed_at == now && drain_tag == bt) begin
          cap_optional[bt] = 1'b1;
        end
      end
      // a cap drop is discarded once every column is done
      if (!drain_open && drain_closed_at == now) begin
        for (int i = drops.size() - 1; i >= 0; i--) begin
          if (drops[i].kind == DROP_CAP && drops[i].tag == drain_tag) begin
            cap_optional[drain_tag] = 1'b1;
            drops.delete(i);
          end
        end
      end

      // tag-bus word of this crossing
      check_tag_bus(o);

      // operation of this crossing
      elig = drain_head(head);
      op_used = 1'b0;
      if (o.clear) begin
        if (!(op inside {OP_DROP_ALL, OP_DROP_ALL_BUT}))
          err($sformatf("clear without a drop of every tag, operation %0d tag %0d", op, op_tag));
        else if (op == OP_DROP_ALL_BUT && freed_now[op_tag])
          err($sformatf("clear spares tag %0d, which it freed", op_tag));
        else if (op == OP_DROP_ALL && drain_open)
          err($sformatf("clear drops tag %0d, whose drain is in progress", drain_tag));
        else if (op == OP_DROP_ALL_BUT && drain_open && op_tag != drain_tag)
          err($sformatf("clear drops tag %0d, whose drain is in progress", drain_tag));
        op_used = 1'b1;
        n_drops++;
      end else if (op == OP_DROP_ONE) begin
        int found = -1;
        foreach (drops[i]) if (drops[i].tag == op_tag && found < 0) found = i;
        if (found >= 0) begin
          if (drops[found].kind == DROP_TIMEOUT) free_at[op_tag] = now + 2;
          drops.delete(found);
          n_drops++;
        end else if (cap_optional[op_tag]) begin
          cap_optional[op_tag] = 1'b0;
          n_drops++;
        end else begin
          err($sformatf("drop of tag %0d (%s) that no timeout or cap asked for", op_tag,
                        state_name(st[op_tag])));
        end
        op_used = 1'b1;
      end else if (op inside {OP_DROP_ALL, OP_DROP_ALL_BUT}) begin
        err($sformatf("drop of all tags (operation %0d) without a clear", op));
        op_used = 1'b1;
      end else if (op == OP_DRAIN) begin
        if (head < 0 || op_tag != head)
          err($sformatf("drain of tag %0d (%s), queue head is %0d", op_tag, state_name(st[op_tag]),
                        head));
        else if (elig == 0)
          err($sformatf("drain of tag %0d (%s%s) before it may start", op_tag, state_name(st[op_tag]),
                        queued[op_tag] ? ", queued" : ""));
        else begin
          bit waiting;
          waiting = 1'b0;
          foreach (drops[i]) if (drops[i].since < now) waiting = 1'b1;
          if (waiting && !o.rst_bx) err($sformatf("drain of tag %0d while a drop waits", op_tag));
          if (st[op_tag] != READING) reading_at[op_tag] = now;
          offer_from[op_tag] = now;
          st[op_tag] = READING;
          redrain[op_tag] = 1'b0;
          drain_open = !o.rst_bx_next;
          drain_tag = op_tag;
          done_seen = '0;
          n_drains++;
        end
        op_used = 1'b1;
      end else if (op != OP_NONE) begin
        err($sformatf("unknown operation %0d", op));
      end

      // what should have been written instead
      if (!o.clear && op != OP_DROP_ONE) begin
        bit waiting;
        waiting = 1'b0;
        foreach (drops[i]) if (drops[i].since < now) waiting = 1'b1;
        if (waiting && !o.rst_bx && now > late_ok_until)
          err($sformatf("drop of tag %0d waits since crossing %0d", drops[0].tag, drops[0].since));
        if (!waiting && !drop_created_now && elig == 1 && op != OP_DRAIN && !o.rst_bx &&
            now > late_ok_until)
          err($sformatf("drain of tag %0d (%s) not written", head, state_name(st[head])));
      end

      // builder side, an event done before the next one is taken
      for (int k = 0; k < o.close; k++) if (building < 0) err("event close without an event");
      for (int k = 0; k < o.ev_done; k++) begin
        if (building < 0) err("event done without an event");
        else begin
          // an event done as the reset starts may go either way
          if (mres_care[building] && !(o.rst_bx && !rst_bx_prev) &&
              o.mreset_at_done !== mres[building])
            err($sformatf("matrix-reset mark of tag %0d is %b, expected %b", building,
                          o.mreset_at_done, mres[building]));
          free_at[building] = now + 1;
          builder_free_at = now;
          n_emitted++;
          building = -1;
        end
      end
      check_offers(o, offers);

      // frees that take effect in this crossing
      for (int t = 0; t < TAGS; t++) begin
        if (free_at[t] == now) begin
          st[t] = FREE;
          queued[t] = 1'b0;
          free_at[t] = -1;
          last_eval[t] = -1;
          redrain[t] = 1'b0;
        end
      end

      // a write that the matrix does not see while in reset is repeated
      if (o.rst_bx_next) begin
        foreach (q[i]) if (st[q[i]] == READING) redrain[q[i]] = 1'b1;
        drain_open = 1'b0;
      end

      // counters at the ports
      if (o.next_tag !== next_tag)
        err($sformatf("next_tag is %0d, expected %0d", o.next_tag, next_tag));
      if (evcnt_known && o.evcnt !== evcnt)
        err($sformatf("evcnt is %0d, expected %0d", o.evcnt, evcnt));
      check_pulses();

      rst_bx_prev = o.rst_bx;

      // busy of the next crossing
      busy_exp = in_use() >= 63 || st[next_tag] != FREE || st[6'(next_tag + 1)] != FREE;
      busy_known = 1'b1;
    endfunction

    function bit [MAX_COL-1:0] col_mask();
      return (n_col >= MAX_COL) ? '1 : ((MAX_COL'(1) << n_col) - 1);
    endfunction

    // -------------------------------------------------------------------------
    // Trigger release
    // -------------------------------------------------------------------------
    function void release_trigger(obs_t o, bit [5:0] tag, bit [31:0] count, bit terr, bit inj);
      next_tag = tag + 1;
      evcnt = count + 1;
      if (st[tag] != FREE) begin
        exp_lost++;
        n_lost++;
        lost_pending = 1'b1;
        return;
      end
      n_accepted++;

      // a newer trigger ends the open window
      if (win_open && st[win_tag] == PENDING && last_eval[win_tag] > now) begin
        weff[win_tag] = now - rel[win_tag];
        last_eval[win_tag] = now;
      end

      st[tag] = PENDING;
      rel[tag] = now;
      weff[tag] = int'(o.window) + 1;
      last_eval[tag] = now + weff[tag];
      ev[tag] = count;
      ev_known[tag] = evcnt_known;
      flags[tag] = '0;
      flag_care[tag] = '1;
      flags[tag][FL_TAG_ERR] = terr;
      flags[tag][FL_BC_ERR] = bc_pending;
      flags[tag][FL_LOST] = lost_pending;
      flags[tag][FL_DESYNC] = o.desync;
      flags[tag][FL_GAP] = o.gap;
      flags[tag][FL_INJ] = inj;
      if (desync_hist[0] != desync_hist[1] || desync_hist[1] != desync_hist[2])
        flag_care[tag][FL_DESYNC] = 1'b0;
      if (gap_hist[0] != gap_hist[1] || gap_hist[1] != gap_hist[2]) flag_care[tag][FL_GAP] = 1'b0;
      if (lost_maybe && !(o.trig && o.inj)) begin
        flag_care[tag][FL_LOST] = 1'b0;
        lost_maybe = 1'b0;
      end
      bc_pending = 1'b0;
      lost_pending = 1'b0;
      mres[tag] = o.rst_bx;
      mres_care[tag] = !o.rst_bx && now > late_ok_until - 3;
      free_at[tag] = -1;
      redrain[tag] = 1'b0;
      cap_optional[tag] = 1'b0;
      win_open = 1'b1;
      win_tag = tag;
      queued[tag] = !o.mode;
      if (!o.mode) begin
        req_at[tag] = now - 1;
        q.push_back(tag);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Tag bus
    // -------------------------------------------------------------------------
    function void check_tag_bus(obs_t o);
      bit       valid;
      bit [5:0] tag;
      bit [1:0] offset;
      valid = 1'b0;
      if (win_open && st[win_tag] == PENDING && now < last_eval[win_tag]) begin
        valid  = 1'b1;
        tag    = win_tag;
        offset = 2'(now - rel[win_tag]);
      end else begin
        win_open = 1'b0;
      end
      if (o.cw[0] !== valid)
        err($sformatf("tag-bus valid is %b, expected %b", o.cw[0], valid));
      else if (valid && (o.cw[6:1] !== tag || o.cw[8:7] !== offset))
        err($sformatf("tag-bus word tag %0d offset %0d, expected tag %0d offset %0d", o.cw[6:1],
                      o.cw[8:7], tag, offset));
    endfunction

    // -------------------------------------------------------------------------
    // Event offers and handshakes
    // -------------------------------------------------------------------------
    function void check_offers(obs_t o, offer_t offers[$]);
      int head;
      bit seen;
      seen = 1'b0;
      foreach (offers[i]) begin
        bit [5:0] tag;
        tag  = offers[i].desc[13:8];
        seen = 1'b1;
        head = q.size() > 0 ? q[0] : -1;
        if (building >= 0) begin
          if (offers[i].taken) err($sformatf("event %0d taken while %0d is built", tag, building));
        end
        if (head < 0 || tag != head) begin
          err($sformatf("offer of tag %0d, next in request order is %0d", tag, head));
          continue;
        end
        if (st[tag] != READING || (reading_at[tag] == now && offers[i].phase != 9)) begin
          err($sformatf("offer of tag %0d while %s", tag, state_name(st[tag])));
          continue;
        end
        if (offers[i].taken) begin
          bit [57:0] exp;
          bit [57:0] care;
          taken_t rec;
          exp  = expected_desc(tag);
          care = {{32{ev_known[tag]}}, 12'd0, 6'h3F, 2'b11, flag_care[tag]};
          if (((offers[i].desc ^ exp) & care) != 0)
            err($sformatf(
                "descriptor of tag %0d: count %0d window %0d flags %b, expected count %0d window %0d flags %b (care %b)",
                tag, offers[i].desc[57:26], offers[i].desc[7:6], offers[i].desc[5:0], exp[57:26],
                exp[7:6], exp[5:0], flag_care[tag]));
          rec.rel = rel[tag];
          rec.desc = offers[i].desc;
          rec.tag = tag;
          rec.taken_at = now;
          taken.push_back(rec);
          void'(q.pop_front());
          building = tag;
        end
      end

      // an event that is Reading and next in order is offered soon
      head = q.size() > 0 ? q[0] : -1;
      if (!seen && building < 0 && head >= 0 && st[head] == READING && !redrain[head] &&
          now > late_ok_until && now - offer_from[head] >= 3 && now - builder_free_at >= 3) begin
        offer_missing++;
        if (offer_missing == 1)
          err($sformatf("tag %0d Reading since crossing %0d and not offered", head,
                        offer_from[head]));
      end else offer_missing = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Counted pulses, within three crossings of their cause
    // -------------------------------------------------------------------------
    function void check_pulses();
      hist_lost.push_back(exp_lost);
      hist_tagerr.push_back(exp_tagerr);
      hist_reqerr.push_back(exp_reqerr);
      hist_timeout.push_back(exp_timeout);
      if (hist_lost.size() > 4) begin
        void'(hist_lost.pop_front());
        void'(hist_tagerr.pop_front());
        void'(hist_reqerr.pop_front());
        void'(hist_timeout.pop_front());
      end
      pulse_window("trig_lost", got_lost, hist_lost);
      pulse_window("tag_err", got_tagerr, hist_tagerr);
      pulse_window("req_err", got_reqerr, hist_reqerr);
      pulse_window("timeout", got_timeout, hist_timeout);
    endfunction

    function void pulse_window(string name, int got, int hist[$]);
      if (got > hist[$] || got < hist[0])
        err($sformatf("%s counted %0d times, expected %0d (%0d three crossings ago)", name, got,
                      hist[$], hist[0]));
    endfunction

    function void final_pulses();
      if (got_lost != exp_lost) err($sformatf("trig_lost %0d, expected %0d", got_lost, exp_lost));
      if (got_tagerr != exp_tagerr)
        err($sformatf("tag_err %0d, expected %0d", got_tagerr, exp_tagerr));
      if (got_reqerr != exp_reqerr)
        err($sformatf("req_err %0d, expected %0d", got_reqerr, exp_reqerr));
      if (got_timeout != exp_timeout)
        err($sformatf("timeout %0d, expected %0d", got_timeout, exp_timeout));
    endfunction

  endclass

endpackage
