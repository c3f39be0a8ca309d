// =============================================================================
// lroc_tb_tests_chip.svh : chip addressing, line registers and rejoin tests
// =============================================================================

// -----------------------------------------------------------------------------
// Line registers written to one chip and to every chip
// -----------------------------------------------------------------------------
// Writes of LATENCY and the injection settings addressed to the own ID and to
// another one change nothing: the latency of an event, the injection command
// and the read-back all stay at the values written before. The same writes
// addressed to 15 take effect, and the automatic trigger of an injection
// follows.
class lroc_test_chip_line_registers extends lroc_injection_test;
  int own;
  int other;

  function new();
    super.new("chip_line_registers");
    budget  = 10000;
    latency = 25;
    stages  = 2;
  endfunction

  function int line_writes(int chip, int base, int from);
    void'(env.write(`LROC_REG_LATENCY, base, from, chip));
    void'(env.write(`LROC_REG_INJ_CTRL, 1, from, chip));
    void'(env.write(`LROC_REG_INJ_DELAY, (4 << 12) | (base / 10), from, chip));
    return env.write(`LROC_REG_INJ_WIDTH, base / 5, from, chip) + 1;
  endfunction

  function int read_back(int from);
    from = spaced_read(`LROC_REG_LATENCY, from);
    from = spaced_read(`LROC_REG_INJ_CTRL, from);
    from = spaced_read(`LROC_REG_INJ_DELAY, from);
    return spaced_read(`LROC_REG_INJ_WIDTH, from);
  endfunction

  virtual function void run_stage(int index, int from);
    int d;
    int p;
    case (index)
      0: begin
        own   = env.chip_id;
        other = env.ctrl.foreign_id();
        from  = env.setup(latency);
        from  = enable_pixels(2, from);

        // addressed to one chip: ignored by every chip
        if (own != 15) from = line_writes(own, 60, from);
        from = line_writes(other, 70, from);
        from = read_back(from);

        // the injection runs with the reset settings: no pulse, no trigger
        void'(env.command(`LROC_CODE_INJECT, 0, from));
        hit_trigger(5, 30, from + 20, 3);
        hit_trigger(9, 31, from + 40, 3);
        env.note(from + 120);
      end
      default: begin
        // addressed to 15: every chip executes them
        d       = env.write(`LROC_REG_LATENCY, 40, from, 15);
        latency = 40;
        from    = settings(3, 4, 5, 1'b1, d + 2);
        from    = read_back(from);
        hit_trigger(6, 40, from + 10, 3);
        p = inject(3, from + 80);
        hit_trigger(10, 44, p + 30, 2);
        void'(spaced_read(`LROC_REG_NEXT_TAG, p + latency + 20));
      end
    endcase
  endfunction

  virtual function void end_reads(int from);
    int injected;
    injected = 0;
    foreach (env.model.all_triggers[k])
      if (env.model.all_triggers[k].injection && env.model.all_triggers[k].received) injected++;
    expect_true(env.model.inj_started == 2, "two injection sequences started");
    expect_true(env.model.inj_triggers == 1 && injected == 1,
                "exactly one automatic trigger, after the broadcast INJ_CTRL write");
    lroc_report::info($sformatf("chip %0d, line registers also written to chip %0d", own, other));
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Chip ID from the pins, and commands addressed to every other ID
// -----------------------------------------------------------------------------
// Run with +CHIP_ID=N. CHIP_ID reads the strap and every register block
// carries it. Each other ID from 0 to 14 gets a HIT_CAP write, a read, a read
// request and a clear in an open window, none of which may change an event,
// and a HIT_CAP write to the chip itself then truncates one. Then the pins
// change: CHIP_ID keeps the old ID until a periphery reset takes the new one.
class lroc_test_chip_strap extends lroc_services_test;
  int own;
  int moved;
  int sent = 0;
  // +FLIP_TAGGED moves the tagged strap with the chip ID
  bit flip_tagged;
  bit tagged_after;

  function new();
    super.new("chip_strap");
    budget  = 12000;
    latency = 20;
    stages  = 2;
  endfunction

  virtual function void run_stage(int index, int from);
    int t;
    int e;
    int reset_at;
    int ready;
    case (index)
      0: begin
        own  = env.chip_id;
        from = env.setup(latency, 4);
        from = spaced_read(`LROC_REG_CHIP_ID, from);
        from = env.read(`LROC_REG_CHIP_ID, from, own) + 12;
        from = env.read(`LROC_REG_CHIP_ID, from, 15) + 12;

        // The clear lands while the four-crossing window is open, and the
        // read request finds the event queued in automatic mode.
        for (int id = 0; id < 15; id++) begin
          if (id == own) continue;
          t = from + 40;
          for (int k = 0; k < 3; k++) env.hit(2 * k + id % 2, 10 + 8 * id + k, t - latency, 2);
          env.trigger(t);
          void'(env.write(`LROC_REG_HIT_CAP, 1, from, id));
          void'(env.read(`LROC_REG_STATUS, from, id));
          void'(env.clear(t + 1, id));
          void'(env.ctrl.read_request(sent++ % 64, t + 1, id));
          from = t + 40;
        end
        from = spaced_read(`LROC_REG_HIT_CAP, from);
        from = spaced_read(`LROC_REG_CNT_REQERR, from);

        // the same write to this chip
        from = env.write(`LROC_REG_HIT_CAP, 1, from) + 2;
        for (int k = 0; k < 3; k++) env.hit(2 * k, 150 + k, from, 2);
        env.trigger(from + latency);
        void'(env.write(`LROC_REG_HIT_CAP, 1023, from + latency + 10));
      end
      default: begin
        // new pins: no effect until the periphery reset
        moved = (own + 6) % 16;
        env.strap(moved);
        flip_tagged  = $test$plusargs("FLIP_TAGGED");
        tagged_after = env.tagged_pins ^ flip_tagged;
        env.strap_tagged(tagged_after);
        from = spaced_read(`LROC_REG_CHIP_ID, from + 10);
        hit_trigger(3, 50, from + 10, 2);
        reset_at = from + 60;
        e        = reset_at + 3 + 2;
        env.reset_pulse(1'b1, reset_at, reset_at + 3);
        ready = env.command_ready(e);
        env.cancel_frames(reset_at - 4, ready);

        // after the reset: the new ID, registers at their defaults
        from    = env.setup(latency, 1, ready);
        from    = spaced_read(`LROC_REG_CHIP_ID, from);
        from    = env.read(`LROC_REG_CHIP_ID, from, moved) + 12;
        from    = env.read(`LROC_REG_CHIP_ID, from, own) + 12;
        hit_trigger(4, 60, from + 10, 2);
        void'(env.write(`LROC_REG_HIT_CAP, 1, from, own == 15 ? moved ^ 1 : own));
        for (int k = 0; k < 3; k++) env.hit(2 * k, 100 + k, from + 70 - latency, 2);
        env.trigger(from + 70);
      end
    endcase
  endfunction

  virtual function void end_reads(int from);
    expect_true(env.chip_id == moved, "chip ID taken from the pins at the periphery reset");
    expect_true(env.tagged_format == tagged_after, "tagged bit taken from the pin at the periphery reset");
    lroc_report::info($sformatf("strap %0d, then %0d", own, moved));
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Rejoin after a periphery reset on a shared line
// -----------------------------------------------------------------------------
// The controller keeps its tag and event counts over the chip's periphery
// reset, and triggers sent while the chip is in reset run its count ahead.
// The first trigger after the lock takes its frame's tag without a tag error
// and keeps the chip's own event count. After the line registers, an ECR and
// a BCR, every header agrees with the controller again.
class lroc_test_chip_rejoin extends lroc_test;
  int reset_at;
  int first_after;
  int ecr_effect;

  function new();
    super.new("chip_rejoin");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int e;
    int ready;
    int from;
    int cols;
    env.shared_line = 1'b1;
    latency = 30;
    cols    = 8 * n_col();
    h       = env.setup(latency);

    // traffic into the reset
    reset_at = h + 700;
    for (int k = 0; 23 * k + latency < 580; k++)
      hit_trigger((3 + 5 * k) % cols, (7 * k) % 192, h + 23 * k, 2 + k % 3);
    void'(env.read(`LROC_REG_STATUS, h + 400));
    void'(env.read(`LROC_REG_EVCNT_LO, h + 450));

    // triggers that only the controller counts
    env.trigger(reset_at + 1);
    env.trigger(reset_at + 2);
    env.reset_pulse(1'b1, reset_at, reset_at + 3);
    e     = reset_at + 3 + 2;
    ready = env.command_ready(e);
    env.cancel_frames(reset_at + 6, ready);

    // locked again: tags not checked until the first trigger
    latency = 400;
    from = env.read(`LROC_REG_STATUS, ready) + 1;
    first_after = from + 4;
    env.trigger(first_after);
    from = env.read(`LROC_REG_STATUS, first_after + 6);
    from = env.read(`LROC_REG_NEXT_TAG, from + 12) + 12;

    // rejoin: line registers to 15, the chip's own registers, ECR and BCR
    from = env.write(`LROC_REG_LATENCY, 30, from, 15);
    from = env.write(`LROC_REG_PACK_HOLD, 20, from, env.chip_id);
    ecr_effect = env.command(`LROC_CODE_ECR, 0, from);
    from = env.bcr(ecr_effect) + 2;
    latency = 30;

    // every later header against the controller
    for (int k = 0; k < 20; k++)
      hit_trigger((11 + 7 * k) % cols, (5 * k + 3) % 192, from + 19 * k, 2 + k % 3);
    from = from + 19 * 20 + latency + 20;
    from = env.read(`LROC_REG_STATUS, from) + 12;
    from = env.read(`LROC_REG_EVCNT_LO, from) + 12;
    void'(env.read(`LROC_REG_CNT_TAGERR, from));
  endfunction

  virtual function void end_reads(int from);
    int first_seen;
    int after;
    first_seen = 0;
    after  = 0;
    foreach (env.model.all_triggers[k]) begin
      lroc_trigger trig;
      trig = env.model.all_triggers[k];
      if (trig.t == first_after) begin
        if (!trig.received || trig.hflags[`LROC_HFLAG_TAG_ERR] || !trig.own_count)
          lroc_report::error("first trigger after the reset: not received, tag error or controller's count");
        first_seen++;
      end
      if (trig.t > ecr_effect) begin
        if (trig.own_count || !trig.received || trig.sent == null)
          lroc_report::error($sformatf("trigger %0d after the ECR not checked against the controller",
                                       trig.t));
        after++;
      end
    end
    if (first_seen != 1 || after != 20)
      lroc_report::error($sformatf("rejoin: %0d first triggers and %0d after the ECR", first_seen, after));
    if (env.model.cnt[`LROC_REG_CNT_TAGERR].total() != 0)
      lroc_report::error("rejoin: the model counts a tag error");
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Commands addressed to other chips in traffic
// -----------------------------------------------------------------------------
// Aborted accesses addressed to another chip first: a trigger and a BCR in
// data slots of writes and a bad address frame of a read, which every chip
// counts. Then random traffic, in automatic and in request mode, in which
// most free frame slots carry reads, writes, clears and read requests
// addressed to other chips.
class lroc_test_chip_foreign_flood extends lroc_test;
  lroc_rng rng;
  int      request_from = -1;
  int      seen         = 0;
  int      want_at[$];
  int      want_tag[$];

  function new();
    super.new("chip_foreign_flood");
    budget = 20000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int slot;
    int other;
    int last_hit;
    int from;
    latency = 60;
    rng     = new(env.sensor.rng.next());
    h       = env.setup(latency);
    other   = env.ctrl.foreign_id();

    // trigger in the high-byte slot of a write
    slot = env.ctrl.find_free(h + 20, 4);
    env.ctrl.plan_access(slot, `LROC_CODE_REG_WRITE, `LROC_REG_HIT_CAP, 1, other);
    env.ctrl.plan.delete(slot + 2);
    env.ctrl.plan.delete(slot + 3);
    t = env.ctrl.slot_first(slot + 2) + 1;
    for (int k = 0; k < 3; k++) env.hit(4 + k, 20 + k, t - latency, 2);
    env.trigger(t);

    // BCR in the address slot of a write
    slot = env.ctrl.find_free(t + 40, 4);
    env.ctrl.plan_access(slot, `LROC_CODE_REG_WRITE, `LROC_REG_MODE, 1, other);
    env.ctrl.plan.delete(slot + 1);
    env.ctrl.plan.delete(slot + 2);
    env.ctrl.plan.delete(slot + 3);
    void'(env.bcr(env.ctrl.slot_first(slot + 1)));
    hit_trigger(9, 40, env.ctrl.slot_first(slot + 4) + 20, 2);

    // bad address frame of a read
    slot = env.ctrl.find_free(env.ctrl.slot_first(slot + 4) + 100, 2);
    env.ctrl.plan_access(slot, `LROC_CODE_REG_READ, `LROC_REG_STATUS, 0, other);
    env.ctrl.plan[slot+1].corrupt = 16'h0040;
    from = env.read(`LROC_REG_CNT_FRAMES, env.ctrl.slot_first(slot + 2) + 10) + 12;

    // traffic, the second half in request mode
    foreign_traffic(600);
    h        = from + 20;
    last_hit = h + 4000;
    env.sensor.background(h, last_hit, 1.5e-4, 2.0e-6);
    t = h + latency;
    while (t < last_hit + latency - 10) begin
      t += rng.exp_gap(30.0);
      env.trigger(t);
    end
    request_from = env.write(`LROC_REG_MODE, 1, h + latency + 2000);
    for (int r = h + 300; r < last_hit + latency; r += 400)
      void'(env.read(r % 800 < 400 ? `LROC_REG_CNT_REQERR : `LROC_REG_STATUS, r));
    env.note(last_hit + latency + 400);
    budget = last_hit + latency + 4000;
  endfunction

  // read requests for the events of request mode, addressed to this chip
  virtual function void on_crossing(int n);
    while (seen < env.model.all_triggers.size()) begin
      lroc_trigger trig;
      trig = env.model.all_triggers[seen++];
      if (!trig.accepted || request_from < 0 || trig.t + LROC_RELEASE_DELAY < request_from)
        continue;
      want_at.push_back(n + rng.range(2, 200));
      want_tag.push_back(trig.tag);
    end
    for (int k = 0; k < want_at.size(); k++) begin
      if (want_at[k] <= n + 1) begin
        void'(env.request(want_tag[k], n + 1));
        want_at.delete(k);
        want_tag.delete(k);
        k--;
      end
    end
    if (want_at.size() > 0) env.note(n + 2);
  endfunction

  virtual function void end_reads(int from);
    if (env.model.cnt[`LROC_REG_CNT_FRAMES].total() != 4)
      lroc_report::error($sformatf("foreign flood: %0d dropped frames in the model, expected 4",
                                   env.model.cnt[`LROC_REG_CNT_FRAMES].total()));
    if (env.ctrl.foreign_total() < 200)
      lroc_report::error($sformatf("foreign flood: only %0d commands to other chips",
                                   env.ctrl.foreign_total()));
    foreach (env.ctrl.foreign_sent[kind])
      lroc_report::info($sformatf("foreign %s: %0d", kind, env.ctrl.foreign_sent[kind]));
    super.end_reads(from);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Upsets of one copy of the chip ID
// -----------------------------------------------------------------------------
// Each upset turns one copy into another chip's ID in the crossing in which a
// command to that ID, or a read addressed to this chip, takes effect. The vote
// decides both, every upset is counted once in CNT_CORRECT, and events and
// register blocks go on unchanged.
class lroc_test_chip_id_upset extends lroc_test;
  function new();
    super.new("chip_id_upset");
    budget = 5000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int from;
    int own;
    int other;
    int cols;
    lroc_rng rng;
    latency = 30;
    cols    = 8 * n_col();
    h       = env.setup(latency);
    rng     = new(env.sensor.rng.next());
    own     = env.chip_id;
    from    = h + 20;
    for (int k = 0; k < 6; k++) begin
      other = env.ctrl.foreign_id();
      hit_trigger((5 * k + 1) % cols, 12 + 9 * k, from + 10, 2);
      for (int j = 0; j < 3; j++) env.hit((5 * k + 2 * j) % cols, 60 + 9 * k, from + 20, 2);
      env.trigger(from + 20 + latency);

      // a write that the upset copy would accept, in the upset's crossing
      d = env.write(`LROC_REG_HIT_CAP, 1, from, other);
      env.copy_upset(d, `LROC_REG_CHIP_ID, 1 << (k % 3), own ^ other);

      // a read addressed to this chip in the crossing of an upset
      d = env.read(k % 2 == 0 ? `LROC_REG_CHIP_ID : `LROC_REG_STATUS, d + 20, own);
      env.copy_upset(d, `LROC_REG_CHIP_ID, 1 << ((k + 1) % 3), own ^ other);
      from = d + 80 + latency;
    end
    void'(env.read(`LROC_REG_CNT_CORRECT, from));
    void'(env.read(`LROC_REG_CHIP_ID, from + 20, 15));
    void'(env.read(`LROC_REG_HIT_CAP, from + 40));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_chip;
  static function lroc_test create(string name);
    case (name)
      "chip_line_registers": begin lroc_test_chip_line_registers t = new; return t; end
      "chip_strap":          begin lroc_test_chip_strap t = new; return t; end
      "chip_rejoin":         begin lroc_test_chip_rejoin t = new; return t; end
      "chip_foreign_flood":  begin lroc_test_chip_foreign_flood t = new; return t; end
      "chip_id_upset":       begin lroc_test_chip_id_upset t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
