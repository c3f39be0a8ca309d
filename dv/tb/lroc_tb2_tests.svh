// =============================================================================
// lroc_tb2_tests.svh : tests of two chips on one command line
// =============================================================================

// -----------------------------------------------------------------------------
// Different configurations by addressed writes, under traffic
// -----------------------------------------------------------------------------
class lroc_two_config extends lroc_two_test;
  int events_per_stage = 20;

  function new();
    super.new("two_config");
    budget = 9000;
    stages = 4;
  endfunction

  // Events with hits of both chips in every crossing of a four-crossing
  // window, requested from the chip in request mode in a shuffled order.
  // Addressed writes go out at the middle event. Column masks go out once the
  // windows of the two middle events are complete and the drains before them
  // have ended, and those events are requested after the masks, so the chip
  // frees their hits in a newly masked column. Returns the last trigger.
  function int traffic(int from, int request_chip, int writes[$], int targets[$]);
    int t;
    int times[$];
    int tags[$];
    int middle;
    int mask_from;
    int mask_done;
    t = frame_start(from + latency);
    for (int k = 0; k < events_per_stage; k++) begin
      times.push_back(t);
      tags.push_back(trig(t));
      t += rng.range(14, 30);
    end

    middle    = events_per_stage / 2;
    mask_from = times[middle+1] + 10;
    if (mask_from < times[middle-1] + 60) mask_from = times[middle-1] + 60;
    mask_done = -1000000;
    for (int k = 0; k + 1 < writes.size(); k += 2) begin
      int chip;
      int d;
      chip = targets[k/2];
      if (writes[k] == `LROC_REG_COLMASK_LO) begin
        int masked;
        masked = writes[k+1] & ~env_of(chip).model.regs[`LROC_REG_COLMASK_LO];
        d      = write(writes[k], writes[k+1], mask_from, id_of(chip));
        if (d > mask_done) mask_done = d;

        // a hit in each newly masked column for both middle events
        for (int c = 0; c < n_col(); c++)
          if (masked[c])
            for (int e = middle; e <= middle + 1; e++)
              hit(chip, 8 * c + rng.below(8), rng.below(192), times[e] - latency, 1 + rng.below(8));
      end else begin
        d = write(writes[k], writes[k+1], times[middle], id_of(chip));
      end
      lroc_report::info($sformatf("write of %h to chip %s takes effect in %0d", writes[k],
                                  chip_name(chip), d));
    end

    foreach (times[k])
      for (int chip = 0; chip < 2; chip++)
        for (int j = 0; j < 4; j++)
          if (rng.chance(2, 3)) random_hits(chip, times[k] - latency + j, 1 + rng.below(3));

    for (int k = 0; k < events_per_stage; k += 2) begin
      int first;
      int from_request;
      first        = rng.below(2);
      from_request = times[k+1] + 8;
      if (k >= middle && from_request < mask_done) from_request = mask_done;
      from_request = request(tags[k+first], from_request, id_of(request_chip)) - 4;
      void'(request(tags[k+1-first], from_request, id_of(request_chip)));
    end
    return times[events_per_stage-1];
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(40, from);
        foreign_traffic();
        void'(write(`LROC_REG_WINDOW, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, 3, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_MODE, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_MODE, 2, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_COLMASK_LO, 2, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_LANES, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_LANES, 3, from, id_of(CHIP_B)));
      end
      1: begin
        // windows swapped, column 0 of A masked and B back to region format
        void'(traffic(from, CHIP_A, '{`LROC_REG_WINDOW, 2, `LROC_REG_WINDOW, 0,
                                      `LROC_REG_COLMASK_LO, 1, `LROC_REG_COLMASK_LO, 0,
                                      `LROC_REG_MODE, 0},
                      '{CHIP_A, CHIP_B, CHIP_A, CHIP_B, CHIP_B}));
      end
      2: begin
        // lanes and readout modes exchanged while no event is in either table
        void'(write(`LROC_REG_LANES, 3, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_LANES, 0, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_MODE, 2, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_MODE, 1, from, id_of(CHIP_B)));
        from = write(`LROC_REG_COLMASK_LO, 0, from, id_of(CHIP_A));
        void'(traffic(from, CHIP_B, '{`LROC_REG_WINDOW, 3, `LROC_REG_WINDOW, 1,
                                      `LROC_REG_COLMASK_LO, 1},
                      '{CHIP_A, CHIP_B, CHIP_B}));
      end
      default: begin
        int list[4] = '{`LROC_REG_WINDOW, `LROC_REG_MODE, `LROC_REG_COLMASK_LO, `LROC_REG_LANES};
        foreach (list[k]) begin
          from = read(list[k], from, id_of(CHIP_A)) + 13;
          from = read(list[k], from, id_of(CHIP_B)) + 13;
        end
      end
    endcase
  endfunction

  virtual function void final_check();
    for (int chip = 0; chip < 2; chip++) begin
      lroc_env e;
      e = env_of(chip);
      expect_true(e.sb.events_checked == 2 * events_per_stage,
                  $sformatf("chip %s sent %0d events, expected %0d", chip_name(chip),
                            e.sb.events_checked, 2 * events_per_stage));
      expect_true(e.sb.tree_events > 0 && e.sb.tree_events < e.sb.events_checked,
                  $sformatf("chip %s sent %0d of its %0d events in tree format", chip_name(chip),
                            e.sb.tree_events, e.sb.events_checked));
    end
    for (int chip = 0; chip < 2; chip++) begin
      lroc_report::info($sformatf("chip %s freed %0d hits of complete windows by a column mask",
                                  chip_name(chip), env_of(chip).model.hits_freed_by_mask));
      expect_true(env_of(chip).model.hits_freed_by_mask > 0,
                  $sformatf("chip %s freed no hit of a complete window by a column mask",
                            chip_name(chip)));
    end
    expect_true(value_read(CHIP_A, `LROC_REG_WINDOW) == 3 &&
                value_read(CHIP_B, `LROC_REG_WINDOW) == 1, "WINDOW read back");
    expect_true(value_read(CHIP_A, `LROC_REG_LANES) == 3 &&
                value_read(CHIP_B, `LROC_REG_LANES) == 0, "LANES read back");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Addressed and broadcast reads, chip IDs and the register-read latency
// -----------------------------------------------------------------------------
class lroc_two_registers extends lroc_two_test;
  function new();
    super.new("two_registers");
    budget = 6000;
    stages = 3;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
        foreign_traffic();
        void'(write(`LROC_REG_WINDOW, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, 2, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_HIT_CAP, 100, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_HIT_CAP, 200, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_PACK_HOLD, 7, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_PACK_HOLD, 33, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_TIMEOUT, 3000, from, LROC_BROADCAST));
        // monitoring blocks that compete with register blocks for lane 0
        void'(write(`LROC_REG_MON_INTERVAL, 20, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_MON_INTERVAL, 37, from, id_of(CHIP_B)));
      end
      1: begin
        int list[11] = '{`LROC_REG_ID, `LROC_REG_CHIP_ID, `LROC_REG_WINDOW, `LROC_REG_HIT_CAP,
                         `LROC_REG_PACK_HOLD, `LROC_REG_TIMEOUT, `LROC_REG_LATENCY,
                         `LROC_REG_STATUS, `LROC_REG_EVCNT_LO, `LROC_REG_NEXT_TAG,
                         `LROC_REG_CNT_FRAMES};
        int targets[3];
        int t;
        targets = '{id_of(CHIP_A), id_of(CHIP_B), LROC_BROADCAST};

        // traffic under the reads that keeps lane 0 mostly busy, so that
        // register blocks wait for their service slots
        t = frame_start(from + latency);
        while (t < from + 18 * 3 * 11 + 40) begin
          region_event(CHIP_A, t - latency, rng.range(4, 10));
          region_event(CHIP_B, t - latency, rng.range(4, 10));
          void'(trig(t));
          t += rng.range(14, 30);
        end
        foreach (list[k])
          foreach (targets[j]) from = read(list[k], from, targets[j]) + 18 - LROC_CMD_EFFECT;
      end
      default: begin
        // Queues that differ: three reads of A back to back, then a broadcast
        // read that each chip answers from its own queue.
        for (int k = 0; k < 3; k++) from = read(`LROC_REG_PACK_HOLD, from, id_of(CHIP_A)) - 4;
        from = read(`LROC_REG_CHIP_ID, from, LROC_BROADCAST);
        void'(write(`LROC_REG_MON_INTERVAL, 0, from + 40, LROC_BROADCAST));
      end
    endcase
  endfunction

  virtual function void final_check();
    $display("FIGURE register_read_latency_max chip_a=%0d chip_b=%0d bound=40",
             a.sb.reg_spaced_max, b.sb.reg_spaced_max);
    $display("FIGURES monitoring_blocks chip_a=%0d chip_b=%0d", a.sb.mon_blocks, b.sb.mon_blocks);
    for (int chip = 0; chip < 2; chip++) begin
      lroc_env e;
      e = env_of(chip);
      expect_true(e.sb.reg_spaced_max >= 0 && e.sb.reg_spaced_max <= 40,
                  $sformatf("chip %s register read latency %0d", chip_name(chip),
                            e.sb.reg_spaced_max));
      expect_true(value_read(chip, `LROC_REG_CHIP_ID) == id_of(chip),
                  $sformatf("chip %s CHIP_ID read %0d", chip_name(chip),
                            value_read(chip, `LROC_REG_CHIP_ID)));
      expect_true(value_read(chip, `LROC_REG_ID) == `LROC_CHIP_ID, "ID read back");
      expect_true(e.sb.reads_checked == e.model.reg_reads.size(),
                  $sformatf("chip %s answered %0d of %0d reads", chip_name(chip),
                            e.sb.reads_checked, e.model.reg_reads.size()));
    end
    expect_true(value_read(CHIP_A, `LROC_REG_PACK_HOLD) == 7 &&
                value_read(CHIP_B, `LROC_REG_PACK_HOLD) == 33, "PACK_HOLD read back");
    expect_true(a.sb.reads_checked == b.sb.reads_checked + 3,
                $sformatf("chip A answered %0d reads, chip B %0d", a.sb.reads_checked,
                          b.sb.reads_checked));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Request mode with orders of each chip's own, timeouts, and requests to the
// other chip in the crossing of a timeout
// -----------------------------------------------------------------------------
class lroc_two_request extends lroc_two_test;
  localparam int TIMEOUT = 100;
  localparam int GROUPS  = 4;
  localparam int SIZE    = 7;
  int timeouts[2];

  function new();
    super.new("two_request");
    budget = 6000;
    stages = 2;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(20, from);
        foreign_traffic();
        void'(write(`LROC_REG_MODE, 1, from, LROC_BROADCAST));
        void'(write(`LROC_REG_TIMEOUT, TIMEOUT, from, LROC_BROADCAST));
      end
      default: begin
        int base;
        base = frame_start(from + latency);
        for (int g = 0; g < GROUPS; g++) begin
          group(base);
          base = frame_start(base + 2 * TIMEOUT + 80);
        end
      end
    endcase
  endfunction

  // Seven events 8 crossings apart in roles of a random order. Role 0 is met
  // by a request to B in the crossing of its timeout on both chips, role 1 by
  // one to A. Roles 2 to 4 are requested by both chips in orders of their
  // own, role 5 by A only and role 6 by neither.
  function void group(int base);
    int times[SIZE];
    int tags[SIZE];
    int roles[$];
    int order_a[$];
    int order_b[$];
    int from;
    int t;
    roles = '{0, 1, 2, 3, 4, 5, 6};
    shuffle(roles);
    t = base - 8;
    for (int k = 0; k < SIZE; k++) begin
      t = (roles[k] < 2) ? aligned(t + 8, 7 + TIMEOUT) : t + 8;
      times[roles[k]] = t;
      random_hits(CHIP_A, t - latency, 1 + rng.below(3));
      random_hits(CHIP_B, t - latency, 1 + rng.below(3));
      tags[roles[k]] = trig(t);
    end

    // the meetings first, in their exact frames
    request_at(tags[0], times[0] + 7 + TIMEOUT, id_of(CHIP_B));
    request_at(tags[1], times[1] + 7 + TIMEOUT, id_of(CHIP_A));
    timeouts[CHIP_A] += 2;
    timeouts[CHIP_B] += 3;

    order_a = '{2, 3, 4, 5};
    order_b = '{2, 3, 4};
    shuffle(order_a);
    shuffle(order_b);
    from = t + 8;
    for (int k = 0; k < 4; k++) begin
      from = request(tags[order_a[k]], from, id_of(CHIP_A)) - 3;
      if (k < 3) from = request(tags[order_b[k]], from, id_of(CHIP_B)) - 3;
    end
    if (from >= base + 7 + TIMEOUT - 4)
      lroc_report::error("test: requests of a group run into its timeouts");
  endfunction

  function void shuffle(ref int list[$]);
    for (int k = list.size() - 1; k > 0; k--) begin
      int j;
      int v;
      j       = rng.below(k + 1);
      v       = list[k];
      list[k] = list[j];
      list[j] = v;
    end
  endfunction

  virtual function void end_reads(int from);
    end_list = '{`LROC_REG_CNT_TIMEOUT};
    super.end_reads(from);
  endfunction

  virtual function void final_check();
    for (int chip = 0; chip < 2; chip++) begin
      lroc_env e;
      e = env_of(chip);
      expect_true(e.model.cnt[`LROC_REG_CNT_TIMEOUT].total() == timeouts[chip] &&
                  e.model.cnt[`LROC_REG_CNT_REQERR].total() == 0,
                  $sformatf("chip %s: %0d timeouts and %0d refused requests, expected %0d and 0",
                            chip_name(chip), e.model.cnt[`LROC_REG_CNT_TIMEOUT].total(),
                            e.model.cnt[`LROC_REG_CNT_REQERR].total(), timeouts[chip]));
      expect_true(e.sb.events_checked == GROUPS * SIZE - timeouts[chip],
                  $sformatf("chip %s sent %0d events", chip_name(chip), e.sb.events_checked));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Addressed clear on one chip while the other chip reads the same tag
// -----------------------------------------------------------------------------
class lroc_two_clear extends lroc_two_test;
  int cleared_t[2];

  function new();
    super.new("two_clear");
    budget = 7000;
    stages = 4;
  endfunction

  // The reading chip auto-reads a large event of tag T, and the clear
  // addressed to the other chip takes effect while it drains. The clearing
  // chip, with a four-crossing window, holds T Tagged, an earlier large event
  // draining, a Requested event behind it and a Pending one at the clear.
  function int clear_scene(int from, int clearing);
    int reading;
    int t;
    int t_big;
    int t_queued;
    int t_pending;
    int tag_big;
    int tag_queued;
    int tag_t;
    int c;
    reading = 1 - clearing;
    t_big   = frame_start(from + latency);
    region_event(clearing, t_big - latency, 64);
    random_hits(reading, t_big - latency, 2);
    tag_big  = trig(t_big);
    t_queued = frame_start(t_big + 8);
    random_hits(CHIP_A, t_queued - latency, 2);
    random_hits(CHIP_B, t_queued - latency, 2);
    tag_queued = trig(t_queued);
    t = frame_start(t_queued + 8);
    region_event(reading, t - latency, 48);
    random_hits(clearing, t - latency, 3);
    tag_t = trig(t);
    t_pending = frame_start(t + 8);
    random_hits(CHIP_A, t_pending - latency, 2);
    random_hits(CHIP_B, t_pending - latency, 2);
    void'(trig(t_pending));
    void'(request(tag_big, t_big + 8, id_of(clearing)));
    void'(request(tag_queued, t_queued + 8, id_of(clearing)));
    c = clear(t_pending + 4, id_of(clearing));
    if (c != t_pending + 4 + LROC_CMD_EFFECT)
      lroc_report::error($sformatf("test: clear takes effect in %0d, not in %0d", c,
                                   t_pending + 4 + LROC_CMD_EFFECT));
    cleared_t[clearing] = t;
    lroc_report::info($sformatf("clear of chip %s takes effect in %0d, tag %0d triggered in %0d",
                                chip_name(clearing), c, tag_t, t));

    // a request for the cleared tag is refused
    void'(request(tag_t, c + 10, id_of(clearing)));
    return c + 40;
  endfunction

  // events requested by the chip in request mode and auto-read by the other
  function int traffic(int from, int count, int requesting);
    int t;
    t = frame_start(from + latency);
    for (int k = 0; k < count; k++) begin
      int tag;
      random_hits(CHIP_A, t - latency, 1 + rng.below(4));
      random_hits(CHIP_B, t - latency, 1 + rng.below(4));
      tag = trig(t);
      void'(request(tag, t + 8 + rng.below(6), id_of(requesting)));
      t = frame_start(t + rng.range(16, 30));
    end
    return t;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
        foreign_traffic();
        void'(write(`LROC_REG_MODE, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, 3, from, id_of(CHIP_A)));
      end
      1: begin
        from = traffic(from, 6, CHIP_A);
        from = clear_scene(from, CHIP_A);
        void'(traffic(from, 6, CHIP_A));
      end
      2: begin
        void'(write(`LROC_REG_MODE, 0, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, 0, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, 3, from, id_of(CHIP_B)));
        from = write(`LROC_REG_MODE, 1, from, id_of(CHIP_B));
      end
      default: begin
        from = traffic(from, 4, CHIP_B);
        from = clear_scene(from, CHIP_B);
        void'(traffic(from, 4, CHIP_B));
      end
    endcase
  endfunction

  virtual function void end_reads(int from);
    end_list = '{`LROC_REG_CNT_REQERR};
    super.end_reads(from);
  endfunction

  // The reading chip sends its event of the cleared tag with every hit.
  virtual function void final_check();
    for (int clearing = 0; clearing < 2; clearing++) begin
      lroc_env reader;
      bit      found;
      reader = env_of(1 - clearing);
      found  = 1'b0;
      foreach (reader.model.all_triggers[k]) begin
        lroc_trigger trig;
        trig = reader.model.all_triggers[k];
        if (trig.t != cleared_t[clearing]) continue;
        found = 1'b1;
        expect_true(trig.received && trig.hits.size() == 48 && !trig.cleared,
                    $sformatf("chip %s event of crossing %0d: received %0d with %0d hits",
                              chip_name(1 - clearing), trig.t, trig.received,
                              trig.hits.size()));
      end
      expect_true(found, "no event of the cleared tag on the reading chip");
      expect_true(env_of(clearing).model.cnt[`LROC_REG_CNT_REQERR].total() == 1,
                  $sformatf("chip %s: %0d refused requests", chip_name(clearing),
                            env_of(clearing).model.cnt[`LROC_REG_CNT_REQERR].total()));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Injection with automatic triggers on a line where one chip injects
// -----------------------------------------------------------------------------
class lroc_two_inject extends lroc_two_test;
  localparam int COARSE = 6;
  int sequences = 0;

  function new();
    super.new("two_inject");
    budget = 9000;
    stages = 4;
  endfunction

  function int settings(int fine, int width, int from, int chip);
    void'(write(`LROC_REG_INJ_CTRL, 1, from, chip));
    void'(write(`LROC_REG_INJ_DELAY, (fine << 12) | COARSE, from, chip));
    return write(`LROC_REG_INJ_WIDTH, width, from, chip) + 1;
  endfunction

  // Injection command, counted by the controller. Hits of chip B fall in the
  // crossing of the pulse, so that B's event of the automatic trigger is not
  // empty. Returns the crossing of the automatic trigger.
  function int inject(int from);
    int d;
    int p;
    d = command(`LROC_CODE_INJECT, from);
    p = d + 1 + COARSE;
    a.ctrl.expect_injection(p + latency);
    random_hits(CHIP_B, p, 2);
    void'(both_note(p + latency + 40));
    sequences++;
    return p + latency;
  endfunction

  // a command trigger after each automatic one, clear of its frame
  function void traffic(int from, int count);
    for (int k = 0; k < count; k++) begin
      int s;
      int t;
      s = inject(from);
      t = frame_start(s + 12);
      random_hits(CHIP_A, t - latency, 2);
      random_hits(CHIP_B, t - latency, 2);
      void'(trig(t));
      from = s - latency + 30 + rng.below(20);
    end
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(25, from);
        from = settings(3, 8, from, LROC_BROADCAST);
        // injection enables on chip A only, and a pixel of B written with
        // its enable off
        for (int c = 0; c < n_col(); c++)
          for (int k = 0; k < 3; k++) begin
            int col;
            int row;
            col = 8 * c + rng.below(8);
            row = rng.below(192);
            a.sensor.inj_width[lroc_geom::pixel(col, row)] = rng.range(1, 10);
            from = pixel_write(col, row, (rng.below(32) << 2) | 7'h02, from, id_of(CHIP_A)) + 1;
          end
        from = pixel_write(3, 40, 9 << 2, from, id_of(CHIP_B)) + 1;
        b.trim_probe(3, 40);
      end
      1: traffic(from, 6);
      2: begin
        // line registers written addressed to one chip are ignored by both
        int list[4] = '{`LROC_REG_LATENCY, `LROC_REG_INJ_CTRL, `LROC_REG_INJ_DELAY,
                        `LROC_REG_INJ_WIDTH};
        void'(write(`LROC_REG_LATENCY, 70, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_INJ_CTRL, 0, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_INJ_DELAY, 200, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_INJ_WIDTH, 1, from, id_of(CHIP_B)));
        void'(write(`LROC_REG_LATENCY, 90, from, id_of(CHIP_B)));
        from = write(`LROC_REG_INJ_CTRL, 0, from, id_of(CHIP_A));
        foreach (list[k]) begin
          from = read(list[k], from, id_of(CHIP_A)) + 13;
          from = read(list[k], from, id_of(CHIP_B)) + 13;
        end
      end
      default: traffic(from, 4);
    endcase
  endfunction

  virtual function void final_check();
    for (int chip = 0; chip < 2; chip++) begin
      lroc_env e;
      int      injected;
      e        = env_of(chip);
      injected = 0;
      foreach (e.model.all_triggers[k]) begin
        lroc_trigger trig;
        trig = e.model.all_triggers[k];
        if (!trig.injection) continue;
        foreach (trig.hits[j])
          for (int p = 0; p < 4; p++)
            if (trig.hits[j].map[p] && trig.hits[j].pulse[p] != null &&
                trig.hits[j].pulse[p].injected)
              injected++;
        expect_true(!trig.hflags[`LROC_HFLAG_TAG_ERR],
                    $sformatf("chip %s injection event of crossing %0d has a tag error",
                              chip_name(chip), trig.t));
      end
      expect_true(e.model.inj_triggers == sequences,
                  $sformatf("chip %s released %0d automatic triggers of %0d", chip_name(chip),
                            e.model.inj_triggers, sequences));
      expect_true(e.model.cnt[`LROC_REG_CNT_TAGERR].total() == 0,
                  $sformatf("chip %s counted tag errors", chip_name(chip)));
      expect_true((chip == CHIP_A) ? injected > 0 : injected == 0,
                  $sformatf("chip %s: %0d injected hits in its events", chip_name(chip),
                            injected));
      $display("FIGURES chip=%s injection_pulses=%0d injected_hits=%0d", chip_name(chip),
               pulses_seen[chip], injected);
    end
    expect_true(pulses_seen[CHIP_B] == 0 && pulses_seen[CHIP_A] == sequences,
                $sformatf("pulses seen on A %0d, on B %0d", pulses_seen[CHIP_A],
                          pulses_seen[CHIP_B]));
    expect_true(value_read(CHIP_A, `LROC_REG_LATENCY) == latency &&
                value_read(CHIP_B, `LROC_REG_LATENCY) == latency &&
                value_read(CHIP_A, `LROC_REG_INJ_CTRL) == 1 &&
                value_read(CHIP_B, `LROC_REG_INJ_CTRL) == 1,
                "line registers changed by writes addressed to one chip");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Periphery reset of one chip in mid-traffic and its rejoin
// -----------------------------------------------------------------------------
class lroc_two_rejoin extends lroc_two_test;
  // A short orbit, so that the BCR of a rejoin can wait for the line's next
  // orbit start and find the count of the chip that was not reset at 0.
  localparam int ORBIT = 200;

  localparam int NEW_ID = 12;

  int reset_at[2];
  int strap_at = -1;
  int access_first[2];
  int first_trigger[2];
  int status_before[2];
  int status_after[2];

  function new();
    super.new("two_rejoin");
    budget = 8000;
    stages = 4;
  endfunction

  function void events(int from, int to);
    int t;
    t = frame_start(from);
    while (t < to) begin
      random_hits(CHIP_A, t - latency, 1 + rng.below(3));
      random_hits(CHIP_B, t - latency, 1 + rng.below(3));
      void'(trig(t));
      t += rng.range(6, 24);
    end
  endfunction

  // Own registers of each chip, written addressed to it
  function int own_registers(int chip, int from, int id);
    void'(write(`LROC_REG_WINDOW, chip == CHIP_A ? 1 : 2, from, id));
    void'(write(`LROC_REG_PACK_HOLD, chip == CHIP_A ? 9 : 12, from, id));
    return write(`LROC_REG_ORBIT, ORBIT, from, id);
  endfunction

  // The strap pins of B change while it runs, and B keeps its ID until its
  // periphery reset.
  virtual function void on_crossing(int n);
    super.on_crossing(n);
    if (n == strap_at) b.strap(NEW_ID);
  endfunction

  // Traffic, the periphery reset of one chip while events are in flight, and
  // the rejoin: LATENCY to every chip, the chip's own registers, ECR and a
  // BCR on the line's orbit start. STATUS of the chip is read before and
  // after the first trigger that follows.
  function void reset_and_rejoin(int chip, int from);
    int e;
    int d;
    int f;
    int ready;
    int id;
    reset_at[chip] = from + latency + 200;
    events(from + latency, reset_at[chip] + 2);
    id = id_of(chip);
    if (chip == CHIP_B) begin
      strap_at = from + latency + 40;
      void'(write(`LROC_REG_PACK_HOLD, 13, strap_at + 20, id));
      void'(read(`LROC_REG_CHIP_ID, strap_at + 60, id));
      id = NEW_ID;
    end
    env_of(chip).reset_pulse(1'b1, reset_at[chip], reset_at[chip] + 3);
    e = reset_at[chip] + 3 + 2;

    // The decoder locks after four syncs from E, so the line holds no frame
    // from E on until then, and the first access starts at once.
    ready = a.command_ready(e);
    a.cancel_frames(e - 4, ready);
    d = write(`LROC_REG_LATENCY, latency, ready, LROC_BROADCAST);
    access_first[chip] = a.ctrl.slot_first(a.ctrl.first_slot_from(d - LROC_CMD_EFFECT) - 3);
    if (access_first[chip] != ready)
      lroc_report::error($sformatf("test: first access after the reset starts in %0d, not %0d",
                                   access_first[chip], ready));
    d = own_registers(chip, d, id);
    d = command(`LROC_CODE_ECR, d);
    f = a.ctrl.bcr_crossing + ORBIT * ((d - a.ctrl.bcr_crossing) / ORBIT + 1);
    d = command(`LROC_CODE_BCR, f);
    if (d != f + LROC_CMD_EFFECT)
      lroc_report::error($sformatf("test: BCR frame starts in %0d, not on the orbit start %0d",
                                   d - LROC_CMD_EFFECT, f));
    status_before[chip] = read(`LROC_REG_STATUS, d, id);

    first_trigger[chip] = frame_start(status_before[chip] + latency + 10);
    random_hits(CHIP_A, first_trigger[chip] - latency, 2);
    random_hits(CHIP_B, first_trigger[chip] - latency, 2);
    void'(trig(first_trigger[chip]));
    status_after[chip] = read(`LROC_REG_STATUS, first_trigger[chip] + 6, id);
    events(status_after[chip] + 4, status_after[chip] + 300);
    lroc_report::info($sformatf("chip %s reset in %0d, E %0d, first access %0d, BCR %0d, trigger %0d",
                                chip_name(chip), reset_at[chip], e, access_first[chip], f,
                                first_trigger[chip]));
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
        void'(write(`LROC_REG_ORBIT, ORBIT, from, LROC_BROADCAST));
        void'(own_registers(CHIP_A, from, id_of(CHIP_A)));
        void'(own_registers(CHIP_B, from, id_of(CHIP_B)));
      end
      1: reset_and_rejoin(CHIP_B, from);
      2: reset_and_rejoin(CHIP_A, from);
      default: begin
        for (int chip = 0; chip < 2; chip++) begin
          from = read(`LROC_REG_WINDOW, from, id_of(chip)) + 13;
          from = read(`LROC_REG_PACK_HOLD, from, id_of(chip)) + 13;
        end
      end
    endcase
  endfunction

  function int status_read(int chip, int effect);
    lroc_scoreboard sb;
    sb = env_of(chip).sb;
    foreach (sb.reg_read_at[k])
      if (sb.reg_read_at[k] == effect && sb.reg_address[k] == `LROC_REG_STATUS)
        return sb.reg_data[k];
    lroc_report::error($sformatf("chip %s: no STATUS read in crossing %0d", chip_name(chip),
                                 effect));
    return 0;
  endfunction

  virtual function void final_check();
    for (int chip = 0; chip < 2; chip++) begin
      bit [15:0] early;
      bit [15:0] late;
      lroc_env   e;
      early = status_read(chip, status_before[chip]);
      late  = status_read(chip, status_after[chip]);
      $display("FIGURES chip=%s reset=%0d first_access=%0d status_before=%h status_after=%h",
               chip_name(chip), reset_at[chip], access_first[chip], early, late);
      expect_true(!early[`LROC_ST_TAGS_CHECKED] && late[`LROC_ST_TAGS_CHECKED],
                  $sformatf("STATUS bit 5 of chip %s %0d before the first trigger, %0d after",
                            chip_name(chip), early[`LROC_ST_TAGS_CHECKED],
                            late[`LROC_ST_TAGS_CHECKED]));

      // from the first trigger after each rejoin, the counts of the controller
      e = env_of(chip);
      expect_true(e.model.cnt[`LROC_REG_CNT_TAGERR].total() == 0,
                  $sformatf("chip %s counted tag errors", chip_name(chip)));
      foreach (e.model.all_triggers[k]) begin
        lroc_trigger trig;
        trig = e.model.all_triggers[k];
        if (trig.t < first_trigger[CHIP_B] || trig.sent == null) continue;
        if (trig.t > reset_at[CHIP_A] && trig.t < first_trigger[CHIP_A]) continue;
        expect_true(trig.tag == trig.sent.tag_sent && trig.evcnt == trig.sent.evcnt &&
                    trig.own_count == 1'b0,
                    $sformatf("chip %s trigger %0d: tag %0d count %0d, controller %0d and %0d",
                              chip_name(chip), trig.t, trig.tag, trig.evcnt, trig.sent.tag_sent,
                              trig.sent.evcnt));
      end
    end
    expect_true(value_read(CHIP_B, `LROC_REG_CHIP_ID) == NEW_ID && id_of(CHIP_B) == NEW_ID,
                $sformatf("chip B reads CHIP_ID %0d after its reset", value_read(CHIP_B,
                                                                              `LROC_REG_CHIP_ID)));
    expect_true(value_read(CHIP_A, `LROC_REG_NEXT_TAG) == value_read(CHIP_B, `LROC_REG_NEXT_TAG) &&
                value_read(CHIP_A, `LROC_REG_EVCNT_LO) == value_read(CHIP_B, `LROC_REG_EVCNT_LO),
                "tag and event counters of the chips differ at the end");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Upsets of one copy of a chip ID while the other chip is addressed
// -----------------------------------------------------------------------------
class lroc_two_chip_id_upset extends lroc_two_test;
  int upsets[2];
  int writes_done[2];

  function new();
    super.new("two_chip_id_upset");
    chip_a = 6;
    chip_b = 7;
    budget = 9000;
    stages = 5;
  endfunction

  // First crossing of the access whose last data frame starts in f
  function int access_start(int f, int frames);
    return a.ctrl.slot_first(a.ctrl.first_slot_from(f) - frames + 1);
  endfunction

  // One copy of the upset chip's ID turned into the other chip's ID, in
  // crossings 3 to 5 after the ID frame or the last data frame of a write
  // to the other chip. The 60 writes go through every such crossing and
  // phase once.
  function int addressed_writes(int upset_chip, int address, int value, int count, int from);
    int target;
    target = 1 - upset_chip;
    for (int k = 0; k < count; k++) begin
      int d;
      int f;
      int n;
      int offset;
      d      = write(address, value + k, from, id_of(target));
      f      = d - LROC_CMD_EFFECT;
      offset = (k / 10) % 6;
      n      = (offset < 3) ? access_start(f, 4) + 3 + offset : f + offset;
      id_upset(upset_chip, n, k % 10, k % 3, id_of(CHIP_A) ^ id_of(CHIP_B));
      upsets[upset_chip]++;
      writes_done[target]++;
      from = d + 2;
    end
    return from;
  endfunction

  // reads of the other chip with the same upsets, answered by it alone
  function int addressed_reads(int upset_chip, int count, int from);
    for (int k = 0; k < count; k++) begin
      int d;
      d = read(`LROC_REG_CHIP_ID, from, id_of(1 - upset_chip));
      id_upset(upset_chip, d - 2 + k % 3, (3 * k) % 10, (k + 1) % 3, 4'hF);
      upsets[upset_chip]++;
      from = d + 13;
    end
    return from;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
      end
      1: begin
        from = addressed_writes(CHIP_A, `LROC_REG_HIT_CAP, 500, 60, from);
        from = addressed_reads(CHIP_A, 6, from);
        from = read(`LROC_REG_HIT_CAP, from, id_of(CHIP_A)) + 13;
      end
      2: begin
        from = addressed_writes(CHIP_B, `LROC_REG_TIMEOUT, 1000, 60, from);
        from = addressed_reads(CHIP_B, 6, from);
        from = read(`LROC_REG_TIMEOUT, from, id_of(CHIP_B)) + 13;
        void'(read(`LROC_REG_HIT_CAP, from, id_of(CHIP_B)));
      end
      3: begin
        // in mid-traffic, with writes of WINDOW addressed to each chip
        int t;
        int last;
        t    = frame_start(from + latency);
        last = t + 600;
        while (t < last) begin
          random_hits(CHIP_A, t - latency, 1 + rng.below(3));
          random_hits(CHIP_B, t - latency, 1 + rng.below(3));
          void'(trig(t));
          t += rng.range(8, 30);
        end
        for (int k = 0; k < 8; k++) begin
          int chip;
          int d;
          chip = k % 2;
          d    = write(`LROC_REG_WINDOW, k % 4, from + 60 * k, id_of(1 - chip));
          id_upset(chip, d - 1 - k % 3, (7 * k) % 10, k % 3, id_of(CHIP_A) ^ id_of(CHIP_B));
          upsets[chip]++;
        end
      end
      default: begin
        from = read(`LROC_REG_TIMEOUT, from, id_of(CHIP_A)) + 13;
        from = read(`LROC_REG_HIT_CAP, from, id_of(CHIP_B)) + 13;
        from = read(`LROC_REG_WINDOW, from, id_of(CHIP_A)) + 13;
        void'(read(`LROC_REG_WINDOW, from, id_of(CHIP_B)));
      end
    endcase
  endfunction

  virtual function void end_reads(int from);
    end_list = '{`LROC_REG_HIT_CAP, `LROC_REG_TIMEOUT};
    super.end_reads(from);
  endfunction

  virtual function void final_check();
    $display("FIGURES upsets_a=%0d upsets_b=%0d", upsets[CHIP_A], upsets[CHIP_B]);
    for (int chip = 0; chip < 2; chip++)
      expect_true(value_read(chip, `LROC_REG_CNT_CORRECT) == upsets[chip],
                  $sformatf("chip %s counted %0d corrections for %0d upsets", chip_name(chip),
                            value_read(chip, `LROC_REG_CNT_CORRECT), upsets[chip]));
    expect_true(value_read(CHIP_A, `LROC_REG_HIT_CAP) == 1023 &&
                value_read(CHIP_B, `LROC_REG_HIT_CAP) == 500 + 59 &&
                value_read(CHIP_A, `LROC_REG_TIMEOUT) == 1000 + 59 &&
                value_read(CHIP_B, `LROC_REG_TIMEOUT) == 4000,
                "a write reached the wrong chip");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Bad frames, aborted accesses and a lock loss seen alike by both chips
// -----------------------------------------------------------------------------
class lroc_two_frames extends lroc_two_test;
  int must_release[$];

  function new();
    super.new("two_frames");
    chip_a = 0;
    chip_b = 14;
    budget = 7000;
    stages = 4;
  endfunction

  // An access whose data slot k holds a given frame instead of the planned
  // data frame. Returns the next free crossing.
  function int broken_access(bit write_access, int chip, int k, bit [15:0] frame, int from);
    int d;
    int slot;
    int frames;
    frames = write_access ? 4 : 2;
    d = write_access ? write(`LROC_REG_PACK_HOLD, 50 + k, from, chip) :
        read(`LROC_REG_WINDOW, from, chip);
    slot = a.ctrl.first_slot_from(d - LROC_CMD_EFFECT) - frames + 1;
    a.ctrl.plan.delete(slot + k);
    void'(a.ctrl.raw_frame(frame, a.ctrl.slot_first(slot + k)));
    return d + 8;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
      end
      1: begin
        int targets[3];
        int f;
        targets = '{id_of(CHIP_A), id_of(CHIP_B), LROC_BROADCAST};

        // bad frames: parity, unknown codes, a bad sync, pattern 0000, data
        // outside an access
        f = a.ctrl.raw_frame(lroc_frame::make(`LROC_CODE_ECR, 0) ^ 16'h0001, from);
        f = a.ctrl.raw_frame(lroc_frame::make(4'h8, 10'h055), f + 8);
        f = a.ctrl.raw_frame(lroc_frame::make(4'h0, 10'h3FF), f + 8);
        f = a.ctrl.raw_frame(lroc_frame::make(`LROC_CODE_SYNC, 10'h001), f + 8);
        f = a.ctrl.raw_frame(lroc_frame::trigger(4'b0000, 3), f + 8);
        f = a.ctrl.raw_frame(lroc_frame::data(8'h12, 1), f + 8);
        from = f + 12;

        // writes and reads to A, to B and to every chip, each broken in one
        // data slot by a bad frame, a missing data frame (a sync) or a data
        // frame out of order
        foreach (targets[j]) begin
          for (int k = 1; k < 4; k++) begin
            bit [15:0] bad;
            bit [15:0] order;
            bad   = lroc_frame::data(8'h33, (k == 1) ? 2 : k - 2) ^ 16'h0100;
            order = lroc_frame::data(8'h44, (k == 1) ? 0 : (k == 2) ? 2 : 0);
            from  = broken_access(1'b1, targets[j], k, bad, from);
            from  = broken_access(1'b1, targets[j], k, `LROC_SYNC_FRAME, from);
            from  = broken_access(1'b1, targets[j], k, order, from);
          end
          from = broken_access(1'b0, targets[j], 1, lroc_frame::data(8'h02, 2) ^ 16'h0001, from);
          from = broken_access(1'b0, targets[j], 1, `LROC_SYNC_FRAME, from);
          from = broken_access(1'b0, targets[j], 1, lroc_frame::data(8'h02, 1), from);
          // a new access in a data slot: a read in the second slot of a write
          from = access_in_slot(targets[j], targets[(j+1)%3], from);
          // a trigger and a BCR in a data slot, executed by both chips
          from = trigger_in_slot(targets[j], from);
          from = bcr_in_slot(targets[j], from);
        end
      end
      2: begin
        // seven bad frames and a broken trigger frame end the lock of both
        // chips, and four syncs bring it back
        int slot;
        int relock;
        int f;
        slot = a.ctrl.find_free(from, 14);
        for (int k = 0; k < 7; k++)
          void'(a.ctrl.raw_frame((k % 2 == 0) ? lroc_frame::make(`LROC_CODE_BCR, 0) ^ 16'h0002 :
                                                  lroc_frame::make(4'hC, 10'h1A5),
                                 a.ctrl.slot_first(slot + k)));
        f = a.ctrl.trigger_frame(4'b1000, a.ctrl.slot_first(slot + 7));
        a.ctrl.plan[slot+7].corrupt = 16'h0100;
        sent_tags++;
        random_hits(CHIP_A, f - latency, 2);
        relock = a.ctrl.slot_first(slot + 14);
        for (int k = 0; k < 3; k++) begin
          int t;
          t = relock + 1 + 11 * k;
          random_hits(CHIP_A, t - latency, 2);
          random_hits(CHIP_B, t - latency, 2);
          void'(trig(t));
          must_release.push_back(t);
        end
        from = read(`LROC_REG_CNT_FRAMES, relock + 50, LROC_BROADCAST) + 13;
        void'(read(`LROC_REG_STATUS, from, LROC_BROADCAST));
      end
      default: ;
    endcase
  endfunction

  // The ID frame of an access and, in its first data slot, a whole read
  // addressed elsewhere, which the data slot starts as a new access.
  function int access_in_slot(int chip, int other, int from);
    int slot;
    slot = a.ctrl.find_free(from, 3);
    void'(a.ctrl.raw_frame(lroc_frame::addressed(`LROC_CODE_REG_WRITE, chip),
                           a.ctrl.slot_first(slot)));
    return read(`LROC_REG_LATENCY, a.ctrl.slot_first(slot + 1), other) + 8;
  endfunction

  // The ID frame of a write and a trigger frame in its first data slot
  function int trigger_in_slot(int chip, int from);
    int slot;
    int t;
    slot = a.ctrl.find_free(from, 2);
    void'(a.ctrl.raw_frame(lroc_frame::addressed(`LROC_CODE_REG_WRITE, chip),
                           a.ctrl.slot_first(slot)));
    t = a.ctrl.slot_first(slot + 1) + 1;
    random_hits(CHIP_A, t - latency, 2);
    random_hits(CHIP_B, t - latency, 2);
    void'(trig(t));
    must_release.push_back(t);
    return t + 12;
  endfunction

  // The ID frame of a read and a BCR in its data slot. The BCR comes at a
  // bunch count other than 0, so both chips count a bunch error.
  function int bcr_in_slot(int chip, int from);
    int slot;
    slot = a.ctrl.find_free(from, 2);
    void'(a.ctrl.raw_frame(lroc_frame::addressed(`LROC_CODE_REG_READ, chip),
                           a.ctrl.slot_first(slot)));
    return command(`LROC_CODE_BCR, a.ctrl.slot_first(slot + 1)) + 8;
  endfunction

  virtual function void on_crossing(int n);
    super.on_crossing(n);
    foreach (must_release[k]) begin
      if (must_release[k] + LROC_RELEASE_DELAY + 2 != n) continue;
      for (int chip = 0; chip < 2; chip++) begin
        lroc_model model;
        bit        found;
        model = env_of(chip).model;
        found = 1'b0;
        foreach (model.all_triggers[j]) if (model.all_triggers[j].t == must_release[k]) found = 1'b1;
        if (!found)
          lroc_report::error($sformatf("chip %s did not execute the trigger for crossing %0d",
                                       chip_name(chip), must_release[k]));
      end
    end
  endfunction

  // aborted writes leave PACK_HOLD at its reset value on both chips
  virtual function void end_reads(int from);
    end_list = '{`LROC_REG_PACK_HOLD, `LROC_REG_BCNT};
    super.end_reads(from);
  endfunction

  virtual function void final_check();
    int frames[2];
    for (int chip = 0; chip < 2; chip++) begin
      frames[chip] = env_of(chip).model.cnt[`LROC_REG_CNT_FRAMES].total();
      $display("FIGURES chip=%s cnt_frames_model=%0d cnt_frames_read=%0d", chip_name(chip),
               frames[chip], value_read(chip, `LROC_REG_CNT_FRAMES));
      expect_true(value_read(chip, `LROC_REG_CNT_FRAMES) == frames[chip],
                  $sformatf("chip %s CNT_FRAMES %0d, model %0d", chip_name(chip),
                            value_read(chip, `LROC_REG_CNT_FRAMES), frames[chip]));
    end
    expect_true(value_read(CHIP_A, `LROC_REG_PACK_HOLD) == 20 &&
                value_read(CHIP_B, `LROC_REG_PACK_HOLD) == 20, "an aborted write executed");
    expect_true(a.model.cnt[`LROC_REG_CNT_BCERR].total() == 3 &&
                b.model.cnt[`LROC_REG_CNT_BCERR].total() == 3,
                "BCRs in data slots not executed by both chips");
    expect_true(frames[CHIP_A] == frames[CHIP_B] && frames[CHIP_A] > 0,
                $sformatf("models count %0d and %0d dropped frames", frames[CHIP_A],
                          frames[CHIP_B]));
  endfunction
endclass

// -----------------------------------------------------------------------------
// A chip strapped to 15 beside an addressed one
// -----------------------------------------------------------------------------
// Chip B executes only commands addressed to 15, chip A those addressed to its
// own ID and to 15.
class lroc_two_strap15 extends lroc_two_test;
  localparam int TIMEOUT = 80;
  localparam int EVENTS  = 8;

  function new();
    super.new("two_strap15");
    chip_a = 3;
    chip_b = 15;
    budget = 5000;
    stages = 3;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(30, from);
        foreign_traffic();
        void'(write(`LROC_REG_MODE, 1, from, LROC_BROADCAST));
        void'(write(`LROC_REG_TIMEOUT, TIMEOUT, from, LROC_BROADCAST));
        void'(write(`LROC_REG_WINDOW, 2, from, LROC_BROADCAST));
        void'(write(`LROC_REG_WINDOW, 0, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_HIT_CAP, 300, from, 7));
      end
      1: begin
        // requests to 15 read both chips, and those to A leave B's events to
        // time out
        int t;
        int tags[EVENTS];
        int times[EVENTS];
        t = frame_start(from + latency);
        for (int k = 0; k < EVENTS; k++) begin
          random_hits(CHIP_A, t - latency, 1 + rng.below(3));
          for (int j = 0; j < 3; j++) random_hits(CHIP_B, t - latency + j, 1 + rng.below(2));
          times[k] = t;
          tags[k]  = trig(t);
          t = frame_start(t + rng.range(12, 24));
        end
        for (int k = 0; k < EVENTS; k++)
          void'(request(tags[k], times[k] + 12, (k % 2 == 0) ? LROC_BROADCAST : id_of(CHIP_A)));
        // a clear of A while B still holds Tagged events that must time out
        void'(clear(times[EVENTS-1] + 50, id_of(CHIP_A)));
        from = times[EVENTS-1] + 70;
        from = read(`LROC_REG_CHIP_ID, from, id_of(CHIP_A)) + 13;
        from = read(`LROC_REG_WINDOW, from, LROC_BROADCAST) + 13;
        void'(read(`LROC_REG_HIT_CAP, from, 7));
      end
      default: begin
        from = read(`LROC_REG_CNT_TIMEOUT, from, LROC_BROADCAST) + 13;
        void'(read(`LROC_REG_HIT_CAP, from, LROC_BROADCAST));
      end
    endcase
  endfunction

  virtual function void final_check();
    expect_true(a.model.cnt[`LROC_REG_CNT_TIMEOUT].total() == 0 &&
                b.model.cnt[`LROC_REG_CNT_TIMEOUT].total() == EVENTS / 2,
                $sformatf("timeouts: chip A %0d, chip B %0d",
                          a.model.cnt[`LROC_REG_CNT_TIMEOUT].total(),
                          b.model.cnt[`LROC_REG_CNT_TIMEOUT].total()));
    expect_true(a.sb.events_checked == EVENTS && b.sb.events_checked == EVENTS / 2,
                $sformatf("events: chip A %0d, chip B %0d", a.sb.events_checked,
                          b.sb.events_checked));
    expect_true(value_read(CHIP_B, `LROC_REG_CHIP_ID) == 15 &&
                value_read(CHIP_A, `LROC_REG_WINDOW) == 0 &&
                value_read(CHIP_B, `LROC_REG_WINDOW) == 2 &&
                value_read(CHIP_A, `LROC_REG_HIT_CAP) == 1023 &&
                value_read(CHIP_B, `LROC_REG_HIT_CAP) == 1023,
                "registers of the chip strapped to 15");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random traffic with addressed requests, clears, writes and reads
// -----------------------------------------------------------------------------
// Chip A reads in request mode and leaves about a third of its events to
// time out, and chip B reads in automatic mode. Clears, window writes and
// reads go to either chip or to both, and line-register writes to one chip.
class lroc_two_random extends lroc_two_test;
  int crossings = 8000;

  function new();
    super.new("two_random");
    budget = 30000;
    stages = 2;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = setup(60, from);
        foreign_traffic();
        void'(write(`LROC_REG_MODE, 1, from, id_of(CHIP_A)));
        void'(write(`LROC_REG_TIMEOUT, 150, from, LROC_BROADCAST));
        void'(write(`LROC_REG_WINDOW, rng.below(4), from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, rng.below(4), from, id_of(CHIP_B)));
        void'(write(`LROC_REG_LANES, rng.below(4), from, id_of(CHIP_B)));
      end
      default: begin
        int t;
        int last;
        int times[$];
        int tags[$];
        int reads[6] = '{`LROC_REG_STATUS, `LROC_REG_NEXT_TAG, `LROC_REG_EVCNT_LO,
                         `LROC_REG_WINDOW, `LROC_REG_CNT_TIMEOUT, `LROC_REG_CNT_REQERR};
        int line[4] = '{`LROC_REG_LATENCY, `LROC_REG_INJ_CTRL, `LROC_REG_INJ_DELAY,
                        `LROC_REG_INJ_WIDTH};
        void'($value$plusargs("CROSSINGS=%d", crossings));
        last = from + crossings;
        t    = frame_start(from + latency);
        while (t < last) begin
          for (int j = 0; j < 4; j++) begin
            if (rng.chance(1, 2)) random_hits(CHIP_A, t - latency + j, 1 + rng.below(3));
            if (rng.chance(1, 2)) random_hits(CHIP_B, t - latency + j, 1 + rng.below(3));
          end
          times.push_back(t);
          tags.push_back(trig(t));
          t += rng.exp_gap(20.0);
        end
        foreach (times[k])
          if (rng.chance(2, 3))
            void'(request(tags[k], times[k] + 10 + rng.below(90), id_of(CHIP_A)));
        for (int c = from + 200; c < last; c += rng.range(200, 600)) begin
          int chip;
          chip = rng.chance(1, 3) ? LROC_BROADCAST : id_of(rng.below(2));
          case (rng.below(4))
            0: void'(clear(c, chip));
            1: void'(write(`LROC_REG_WINDOW, rng.below(4), c, chip));
            2: void'(read(reads[rng.below(6)], c, chip));
            default: void'(write(line[rng.below(4)], rng.below(512), c, id_of(rng.below(2))));
          endcase
        end
      end
    endcase
  endfunction

  virtual function void final_check();
    for (int chip = 0; chip < 2; chip++)
      $display("FIGURES chip=%s events=%0d timeouts=%0d refused_requests=%0d lost=%0d",
               chip_name(chip), env_of(chip).sb.events_checked,
               env_of(chip).model.cnt[`LROC_REG_CNT_TIMEOUT].total(),
               env_of(chip).model.cnt[`LROC_REG_CNT_REQERR].total(),
               env_of(chip).model.cnt[`LROC_REG_CNT_LOST].total());
    expect_true(a.model.cnt[`LROC_REG_CNT_TIMEOUT].total() > 0 &&
                b.model.cnt[`LROC_REG_CNT_TIMEOUT].total() == 0,
                "timeouts on the chip in request mode only");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: random traffic on both chips, A at one or four lanes
// -----------------------------------------------------------------------------
// B's monitoring blocks keep the forwarded stream going between stages, so
// A's LANES writes, made while no event is in either trigger table, meet
// forwarded blocks on lane 0.
class lroc_two_merge_random extends lroc_two_merge_test;
  int crossings;

  function new(string name, int lanes);
    super.new(name);
    lanes_a   = lanes;
    crossings = (lanes > 1) ? 2500 : 7000;
    budget  = 30000;
    stages  = (lanes > 1) ? 4 : 2;
  endfunction

  function void stage_traffic(int from);
    int reads[5] = '{`LROC_REG_STATUS, `LROC_REG_NEXT_TAG, `LROC_REG_WINDOW, `LROC_REG_MERGE,
                     `LROC_REG_CNT_FRAMES};
    int last;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    last = traffic(from, from + crossings, 16.0, 5);
    for (int c = from + 100; c < last; c += rng.range(150, 400)) begin
      int chip;
      chip = rng.chance(1, 3) ? LROC_BROADCAST : id_of(rng.below(2));
      if (rng.chance(1, 4)) void'(write(`LROC_REG_WINDOW, rng.below(4), c, chip));
      else void'(read(reads[rng.below(5)], c, chip));
    end
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = merge_setup(from, 0, rng.range(40, 80));
        foreign_traffic(30);
        void'(write(`LROC_REG_WINDOW, rng.below(4), from, id_of(CHIP_A)));
        void'(write(`LROC_REG_WINDOW, rng.below(4), from, id_of(CHIP_B)));
        void'(write(`LROC_REG_MODE, 2 * rng.below(2), from, id_of(CHIP_B)));
        void'(start_forwarding(from));
      end
      1: stage_traffic(from);
      2: begin
        from = write(`LROC_REG_LANES, 1, from, id_of(CHIP_A)) + 2;
        stage_traffic(from);
      end
      default: begin
        from = write(`LROC_REG_LANES, lanes_a - 1, from, id_of(CHIP_A)) + 2;
        stage_traffic(from);
      end
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    expect_true(check.data_forwarded > 0 && check.mon_forwarded > 0,
                "no data or monitoring block of B forwarded");
    expect_true(check.breaks == 1, $sformatf("%0d break blocks in a clean run", check.breaks));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: register reads of B answered through A
// -----------------------------------------------------------------------------
// Reads of B at least 18 crossings apart under traffic and the monitoring of
// both chips. The bound of a read of B that takes effect in crossing R is
// R + 40 + d + 8 on lane 0 of A.
class lroc_two_merge_registers extends lroc_two_merge_test;
  localparam int READS = 60;

  function new();
    super.new("two_merge_registers");
    budget = 12000;
    stages = 2;
  endfunction

  virtual function void end_reads(int from);
    end_list.push_back(`LROC_REG_PACK_HOLD);
    super.end_reads(from);
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        check.reg_bound = 40 + link_crossings() + 8;
        from = merge_setup(from, 23, 37);
        void'(write(`LROC_REG_PACK_HOLD, 11, from, id_of(CHIP_B)));
        void'(start_forwarding(from));
      end
      default: begin
        int list[9] = '{`LROC_REG_ID, `LROC_REG_CHIP_ID, `LROC_REG_PACK_HOLD, `LROC_REG_LATENCY,
                        `LROC_REG_STATUS, `LROC_REG_EVCNT_LO, `LROC_REG_NEXT_TAG,
                        `LROC_REG_MERGE, `LROC_REG_CNT_MRG_HDR};
        int t;
        t = from;
        void'(traffic(from, from + 20 * READS + 100, 18.0, 6));
        for (int k = 0; k < READS; k++) begin
          int chip;
          chip = rng.chance(1, 4) ? LROC_BROADCAST : id_of(CHIP_B);
          t = read(list[rng.below(9)], t, chip) + rng.range(18, 24) - LROC_CMD_EFFECT;
          if (rng.chance(1, 3)) void'(read(`LROC_REG_WINDOW, t - 8, id_of(CHIP_A)));
        end
      end
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    $display("FIGURE merge_register_latency_max=%0d bound=%0d link=%0d reads=%0d",
             check.reg_latency_max, check.reg_bound, link_crossings(), check.reg_forwarded);
    expect_true(check.reg_forwarded >= READS,
                $sformatf("%0d register blocks of B forwarded, %0d reads", check.reg_forwarded,
                          READS));
    expect_true(value_read(CHIP_B, `LROC_REG_PACK_HOLD) == 11, "PACK_HOLD of B read back");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: luminosity counting on both chips with a short orbit
// -----------------------------------------------------------------------------
class lroc_two_merge_lumi extends lroc_two_merge_test;
  localparam int ORBIT = 100;
  int crossings = 5000;

  function new();
    super.new("two_merge_lumi");
    budget = 30000;
    stages = 3;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        int d;
        d    = write(`LROC_REG_ORBIT, ORBIT, from, LROC_BROADCAST);
        from = merge_setup(d + 1, 0, 45);
        void'(write(`LROC_REG_LUMI_CTRL, 8'h41, from, LROC_BROADCAST));
        void'(start_forwarding(from));
      end
      1: begin
        void'($value$plusargs("CROSSINGS=%d", crossings));
        void'(traffic(from, from + crossings, 12.0, 5));
      end
      default: void'(write(`LROC_REG_LUMI_CTRL, 0, from, LROC_BROADCAST));
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    $display("FIGURES lumi nibbles chip_a=%0d chip_b=%0d", a.model.lumi.ended.size(),
             b.model.lumi.ended.size());
    expect_true(check.lumi_forwarded > 0, "no luminosity block of B forwarded");
    expect_true(a.model.lumi.ended.size() >= 2 && b.model.lumi.ended.size() >= 2,
                "fewer than two nibbles on a chip");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: periphery resets of B and of A
// -----------------------------------------------------------------------------
// The reset chip rejoins the line: LATENCY to every chip, its own registers,
// ECR and a BCR on the line's orbit start, as in two_rejoin.
class lroc_two_merge_reset extends lroc_two_merge_test;
  localparam int ORBIT = 200;

  int reset_chip;
  int reset_at       = -1;
  int reset_e        = -1;
  int merge_read     = -1;
  int queued         = -1;
  int discarded_at   = -1;

  function new(string name, int chip);
    super.new(name);
    reset_chip = chip;
    budget     = 16000;
    stages     = 3;
  endfunction

  function int own_registers(int chip, int from);
    void'(write(`LROC_REG_MON_INTERVAL, (chip == CHIP_A) ? 16 : 45, from, id_of(chip)));
    return write(`LROC_REG_ORBIT, ORBIT, from, id_of(chip));
  endfunction

  function int rejoin(int chip, int e);
    int ready;
    int d;
    int f;
    ready = a.command_ready(e);
    a.cancel_frames(e - 4, ready);
    d = write(`LROC_REG_LATENCY, latency, ready, LROC_BROADCAST);
    d = own_registers(chip, d);
    d = command(`LROC_CODE_ECR, d);
    f = a.ctrl.bcr_crossing + ORBIT * ((d - a.ctrl.bcr_crossing) / ORBIT + 1);
    return command(`LROC_CODE_BCR, f);
  endfunction

  // A burst of large events of B, with events of A beside them, and the
  // reset in the middle of B's burst. The burst is beyond the load of the
  // event targets, so B is held to none. B's alignment after its reset differs
  // from the old one, which B's new stream keeps only when E - 4 is a
  // multiple of 33 crossings (16 blocks fill 33 words).
  function void reset_scene(int from);
    int t;
    int first;
    b.sb.check_targets = 1'b0;
    first = frame_start(from + latency);
    t     = first;
    for (int k = 0; k < 12; k++) begin
      region_event(CHIP_B, t - latency, rng.range(16, 24));
      random_hits(CHIP_A, t - latency, 1 + rng.below(4));
      void'(trig(t));
      t += rng.range(6, 10);
    end
    reset_at = first + ((reset_chip == CHIP_B) ? 60 : 200);
    if ((reset_at + 5 - 4) % 33 == 0) reset_at++;
    env_of(reset_chip).reset_pulse(1'b1, reset_at, reset_at + 3);
    reset_e = reset_at + 5;
    if (reset_chip == CHIP_B) begin
      check.expect_gap($sformatf("B's reset in crossing %0d", reset_at), reset_at,
                       reset_at + link_crossings() + BREAK_BY, 1 << `LROC_CAUSE_HEADER, 1, 1);
      expect_counter(`LROC_REG_CNT_MRG_HDR, 16, 31);
      expect_counter(`LROC_REG_CNT_MRG_LOCK, 1, 1);
    end else begin
      check.clear_at.push_back(reset_at);
    end
    lroc_report::info($sformatf("chip %s reset in crossing %0d, E %0d", chip_name(reset_chip),
                                reset_at, reset_e));
  endfunction

  virtual function void on_lanes(int n, bit [127:0] words_a, bit [127:0] words_b);
    super.on_lanes(n, words_a, words_b);
    if (n == reset_at) begin
      queued = 0;
      foreach (check.arrive[k]) if (check.arrive[k] < n - 2) queued++;
    end
    if (discarded_at < 0 && a.neighbors.events_discarded > 0) discarded_at = n;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        int d;
        d    = own_registers(CHIP_A, from);
        d    = own_registers(CHIP_B, d);
        from = merge_setup(d + 1, 0, 0);
        void'(start_forwarding(from));
      end
      1: begin
        int d;
        void'(traffic(from, from + 400, 20.0, 4));
        reset_scene(from + 420);
        d = rejoin(reset_chip, reset_e);
        if (reset_chip == CHIP_A) begin
          d          = read(`LROC_REG_CHIP_ID, d, id_of(CHIP_A));
          merge_read = read(`LROC_REG_MERGE, d, id_of(CHIP_A));
          d          = start_forwarding(merge_read, reset_e + LOCK_BY - 4);
        end
        void'(traffic(d + 20, d + 1200, 20.0, 4));
      end
      default: void'(traffic(from, from + 600, 20.0, 4));
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    $display("FIGURES reset chip=%s crossing=%0d queued_estimate=%0d partial_discarded_at=%0d discarded=%0d",
             chip_name(reset_chip), reset_at, queued, discarded_at, a.neighbors.events_discarded);
    $display("FIGURES first block of B's new stream forwarded=%0d", check.resumed_at);
    if (reset_chip == CHIP_A) begin
      expect_true(status_read(CHIP_A, merge_read, `LROC_REG_MERGE) == 0,
                  "MERGE of A not 0 after its periphery reset");
      expect_true(check.breaks == 2, $sformatf("%0d break blocks, expected 2", check.breaks));
      expect_true(queued > 0, "no block of B waited in A's queue at A's reset");
    end else begin
      expect_true(discarded_at > reset_at && discarded_at < reset_at + BREAK_BY + 20,
                  "B's reset did not cut a forwarded event");
      expect_true(check.resumed_at >= `LROC_QUALIFY_BLOCKS - 1,
                  "forwarding did not resume in B's new stream");
      expect_true(check.breaks == 2, $sformatf("%0d break blocks, expected 2", check.breaks));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: the deserializer drops a word and later repeats one
// -----------------------------------------------------------------------------
class lroc_two_merge_slip extends lroc_two_merge_test;
  int slip_at_crossing[2];

  function new();
    super.new("two_merge_slip");
    link_min = 2;
    budget   = 16000;
    stages   = 2;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = merge_setup(from, 0, 50);
        void'(start_forwarding(from));
      end
      default: begin
        void'(traffic(from, from + 3400, 12.0, 5));
        slip_at_crossing[0] = from + 700 + rng.below(40);
        slip_at_crossing[1] = from + 2300 + rng.below(40);
        slip(slip_at_crossing[0], LROC_SLIP_DROP);
        slip(slip_at_crossing[1], LROC_SLIP_REPEAT);
        foreach (slip_at_crossing[k])
          check.expect_gap($sformatf("the slip in crossing %0d", slip_at_crossing[k]),
                           slip_at_crossing[k], slip_at_crossing[k] + BREAK_BY,
                           1 << `LROC_CAUSE_HEADER, 1, 1);
        expect_counter(`LROC_REG_CNT_MRG_HDR, 32, 62);
        expect_counter(`LROC_REG_CNT_MRG_LOCK, 2, 2);
      end
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    expect_true(check.breaks == 3, $sformatf("%0d break blocks, expected 3", check.breaks));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: FORWARD cleared and set again under traffic
// -----------------------------------------------------------------------------
// Once for a few hundred crossings, and once for the time of two writes, so
// that blocks queued at the clear still leave.
class lroc_two_merge_forward extends lroc_two_merge_test;
  int off_read = -1;

  function new();
    super.new("two_merge_forward");
    budget = 16000;
    stages = 2;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = merge_setup(from, 30, 50);
        void'(start_forwarding(from));
      end
      default: begin
        int d;
        void'(traffic(from, from + 3000, 12.0, 5));
        d        = forward(1'b0, from + 600 + rng.below(50));
        off_read = read(`LROC_REG_MERGE, d + 1, id_of(CHIP_A));
        void'(forward(1'b1, d + 300));
        d = forward(1'b0, from + 1800 + rng.below(50));
        void'(forward(1'b1, d + 1));
      end
    endcase
  endfunction

  virtual function void final_check();
    super.final_check();
    expect_true(status_read(CHIP_A, off_read, `LROC_REG_MERGE) == 0, "MERGE of A read back");
    expect_true(check.breaks == 3, $sformatf("%0d break blocks, expected 3", check.breaks));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Merging: the slips of two_merge_slip against the slip rules of the merging
// input
// -----------------------------------------------------------------------------
// A block that chip A forwards and chip B never sent is corrupted. Around each
// slip such blocks may be forwarded, each followed by a break block before
// B's next genuine block, and the last break before forwarding resumes
// carries the invalid-header cause unless a dropped corrupted block began the
// gap in which the first invalid header came. A receiver model on merge_i gives the
// corrupted blocks exactly, with the breaks and the unknown-type and own-ID
// counts that they cause.
//
// A's decoder of foreign blocks is held off, because its record parser
// reports corrupted data blocks as errors. The test decodes B's genuine
// blocks and A's break blocks itself, and the check that a break follows each
// corrupted block stands for the receiver's discard of them.
class lroc_two_merge_slip_spec extends lroc_two_merge_test;
  localparam int FORWARD_OUT = 0;
  localparam int IDLE_OUT    = 1;
  localparam int TYPE_OUT    = 2;
  localparam int OWN_OUT     = 3;

  int                 slip_at_crossing[2];
  lroc_merge_rx_model rx_model;
  lroc_tagged_rx      decoder;
  lroc_slip_record    records[$];
  int                 fed              = 0;
  int                 model_mismatches = 0;

  // B's blocks by stream position and number, and its events by data block
  lroc_block          b_by_pos[longint];
  longint             b_pos[int];
  int                 starts           = 0;
  int                 b_event_of[int];
  int                 b_event_blocks[int];
  int                 b_event_first[int];
  int                 b_event_last[int];
  lroc_event_rec      b_all[$];

  // forwarded data blocks of each event of B
  int                 fwd_blocks[int];
  int                 fwd_breaks[int];
  bit                 fwd_cut[int];

  function new();
    super.new("two_merge_slip_spec");
    link_min = 2;
    budget   = 16000;
    stages   = 2;
    rx_model = new;
    decoder  = new;
  endfunction

  virtual function void build();
    super.build();
    a.foreign_fed = 32'h7FFF_FFFF;
  endfunction

  virtual function void run_stage(int index, int from);
    case (index)
      0: begin
        from = merge_setup(from, 0, 50);
        void'(start_forwarding(from));
      end
      default: begin
        void'(traffic(from, from + 3400, 12.0, 5));
        slip_at_crossing[0] = from + 700 + rng.below(40);
        slip_at_crossing[1] = from + 2300 + rng.below(40);
        slip(slip_at_crossing[0], LROC_SLIP_DROP);
        slip(slip_at_crossing[1], LROC_SLIP_REPEAT);
        expect_counter(`LROC_REG_CNT_MRG_HDR, 32, 62);
        expect_counter(`LROC_REG_CNT_MRG_LOCK, 2, 2);
      end
    endcase
  endfunction

  virtual function int slip_at(int n);
    longint          link_before;
    int              kind;
    lroc_slip_record r;
    link_before = check.link_bits;
    kind   = super.slip_at(n);
    if (kind == LROC_SLIP_NONE) return kind;
    r          = new;
    r.crossing = n;
    r.kind     = kind;
    r.link_old = link_before;
    r.link_new = check.link_bits;
    records.push_back(r);
    return kind;
  endfunction

  // ---------------------------------------------------------------------------
  // B's lane and A's forwarded blocks
  // ---------------------------------------------------------------------------
  virtual function void on_lanes(int n, bit [127:0] words_a, bit [127:0] words_b);
    last_n = n;
    if (b.per_low && n > b.per_low_from) begin
      if (!b_was_reset) b_parser.drop();
      b_was_reset = 1'b1;
    end else if (!b.per_low && b_was_reset) begin
      b_lane      = new(0);
      b_lane.restart_allowed = 1'b1;
      b_was_reset = 1'b0;
    end
    b_lane.push_word(n, words_b[`LROC_LANE_W-1:0]);
    while (b_lane.out.size() > 0) begin
      lroc_block block;
      block = b_lane.out.pop_front();
      b_by_pos[block.position] = block;
      b_pos[block.number]      = block.position;
      check.sent_block(block);
      if (block.is_data() && !b_was_reset) begin
        if (block.start()) starts++;
        if (starts > 0) event_block(starts - 1, block.number);
        b_parser.take(block);
      end
    end
    while (b_parser.events.size() > 0) b_all.push_back(b_parser.events.pop_front());
    while (fed < a.merge.foreign.size()) forwarded_block(a.merge.foreign[fed++]);
  endfunction

  function void event_block(int index, int number);
    b_event_of[number] = index;
    if (!b_event_blocks.exists(index)) begin
      b_event_blocks[index] = 0;
      b_event_first[index]  = number;
    end
    b_event_blocks[index]++;
    b_event_last[index] = number;
  endfunction

  // first slip whose forwarding has not resumed
  function lroc_slip_record open_record();
    foreach (records[k]) if (records[k].state != lroc_slip_record::RESUMED) return records[k];
    return null;
  endfunction

  function int sent_index(lroc_block block);
    foreach (check.sent[j])
      if (check.sent[j].header == block.header && check.sent[j].payload == block.payload)
        return j;
    return -1;
  endfunction

  function void forwarded_block(lroc_block block);
    lroc_slip_record r;
    int              k;
    int              number;
    r = open_record();

    // A's break blocks
    if (!block.is_data() && block.block_type() == `LROC_BT_BREAK && block.chip(1'b1) == id_of(CHIP_A))
        begin
      int causes;
      causes = block.payload[`LROC_BRK_CAUSE];
      decoder.take(block);
      if (r == null) begin
        check.break_block(block);
        return;
      end
      check.unplanned_break(block);
      r.state       = lroc_slip_record::DISTURBED;
      r.pending     = 1'b0;
      r.last_causes = causes;
      r.breaks++;
      if (causes >> `LROC_CAUSE_TYPE & 1) r.type_breaks++;
      if (causes >> `LROC_CAUSE_OWN_ID & 1) r.own_breaks++;
      r.seen.push_back(lroc_slip_record::break_text(causes, block.payload[`LROC_BRK_DROPPED]));
      if (block.payload[`LROC_BRK_DROPPED] == 0)
        lroc_report::error($sformatf("break block in crossing %0d after %s counts no dropped block",
                                     block.crossing, r.what()));
      return;
    end

    // corrupted blocks
    k = sent_index(block);
    if (k < 0) begin
      if (r == null) begin
        lroc_report::error($sformatf(
            "chip A forwarded %b %h in crossing %0d, which chip B did not send, outside a slip",
            block.header, block.payload, block.crossing));
        return;
      end
      lroc_report::info($sformatf("corrupted block %b %h of ID %0d forwarded in crossing %0d",
                                  block.header, block.payload, block.chip(1'b1), block.crossing));
      r.state   = lroc_slip_record::DISTURBED;
      r.pending = 1'b1;
      r.corrupted++;
      r.seen.push_back(lroc_slip_record::block_text(block));
      return;
    end

    // genuine blocks
    number = check.sent[k].number;
    if (r != null && r.state == lroc_slip_record::DISTURBED) begin
      if (r.pending)
        lroc_report::error($sformatf(
            "after %s a corrupted block was forwarded with no break block before B's block %0d in crossing %0d",
            r.what(), number, block.crossing));
      if (!r.gap_open_at_header && !(r.last_causes >> `LROC_CAUSE_HEADER & 1))
        lroc_report::error($sformatf(
            "after %s the last break block before B's block %0d has causes %b, without the invalid-header cause",
            r.what(), number, 6'(r.last_causes)));
      r.resume_number   = number;
      r.resume_crossing = block.crossing;
      r.state           = lroc_slip_record::RESUMED;
      lroc_report::info($sformatf("forwarding resumed after %s at B's block %0d in crossing %0d",
                                  r.what(), number, block.crossing));
    end else if (r != null) begin
      r.last_before = number;
    end
    if (block.is_data() && b_event_of.exists(number)) begin
      int e;
      e = b_event_of[number];
      if (!fwd_blocks.exists(e)) begin
        fwd_blocks[e] = 0;
        fwd_breaks[e] = check.breaks;
        fwd_cut[e]    = 1'b0;
      end
      fwd_blocks[e]++;
      if (fwd_breaks[e] != check.breaks) fwd_cut[e] = 1'b1;
    end
    check.foreign_block(block);
    decoder.take(block);
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver model
  // ---------------------------------------------------------------------------
  virtual function void on_merge(int n, bit [31:0] word);
    rx_model.push_word(n, word);
    while (rx_model.out.size() > 0) model_block(rx_model.out.pop_front());
  endfunction

  function lroc_block b_block_at(longint position, longint link);
    if (!b_by_pos.exists(position - link)) return null;
    return b_by_pos[position - link];
  endfunction

  static function bit same(lroc_block x, lroc_block y);
    return x != null && y != null && x.header == y.header && x.payload == y.payload;
  endfunction

  // class of a qualified block (classification table)
  function int outcome(lroc_block block);
    if (block.is_data()) return (block.chip(1'b1) == id_of(CHIP_A)) ? OWN_OUT : FORWARD_OUT;
    case (block.block_type())
      `LROC_BT_IDLE: return IDLE_OUT;
      `LROC_BT_REGISTER, `LROC_BT_MONITOR, `LROC_BT_LUMI_HEADER, `LROC_BT_LUMI_DATA,
          `LROC_BT_BREAK:
      return (block.chip(1'b1) == id_of(CHIP_A)) ? OWN_OUT : FORWARD_OUT;
      default: return TYPE_OUT;
    endcase
  endfunction

  function lroc_slip_record model_record();
    foreach (records[k]) if (records[k].model_state != lroc_slip_record::DONE) return records[k];
    return null;
  endfunction

  function void model_block(lroc_rx_cut c);
    lroc_slip_record r;
    r = model_record();

    // blocks before the cut still lie at the old link
    if (r != null && r.model_state == lroc_slip_record::WATCH) begin
      if (same(c.block, b_block_at(c.block.position, r.link_old))) return;
      r.model_state = lroc_slip_record::CORRUPT;
    end

    // The first invalid header begins a gap with its own break block, unless
    // a dropped corrupted block has begun one already.
    if (r != null) begin
      if (!c.valid) begin
        r.invalid_at         = c.block.position;
        r.gap_open_at_header = r.in_gap;
        if (!r.in_gap)
          r.predicted.push_back(lroc_slip_record::break_text(1 << `LROC_CAUSE_HEADER, 1));
        r.model_state        = lroc_slip_record::DONE;
        return;
      end
      if (!c.qualified) begin
        lroc_report::error($sformatf("receiver model: block at merge position %0d after %s not qualified",
                                     c.block.position, r.what()));
        return;
      end
      case (outcome(c.block))
        FORWARD_OUT: begin
          r.predicted.push_back(lroc_slip_record::block_text(c.block));
          r.forwarded++;
          r.in_gap = 1'b0;
        end
        IDLE_OUT: r.idles++;
        TYPE_OUT: begin
          r.types++;
          if (!r.in_gap) r.predicted.push_back(lroc_slip_record::break_text(1 << `LROC_CAUSE_TYPE, 1));
          r.in_gap = 1'b1;
        end
        default: begin
          r.owns++;
          if (!r.in_gap)
            r.predicted.push_back(lroc_slip_record::break_text(1 << `LROC_CAUSE_OWN_ID, 1));
          r.in_gap = 1'b1;
        end
      endcase
      return;
    end

    // Away from a slip every qualified block is B's block at the current link.
    if (!c.qualified) return;
    if (!same(c.block, b_block_at(c.block.position, check.link_bits))) begin
      model_mismatches++;
      if (model_mismatches <= 4)
        lroc_report::error($sformatf(
            "receiver model: block %b %h at merge position %0d is not B's block at link %0d bits",
            c.block.header, c.block.payload, c.block.position, check.link_bits));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // first block of B that starts after merge position p at the link
  function int first_after(longint p, longint link);
    foreach (b_pos[number]) if (b_pos[number] + link > p) return number;
    return -1;
  endfunction

  function void slip_checks(output int type_count, output int own_count);
    type_count = 0;
    own_count  = 0;
    foreach (records[s]) begin
      lroc_slip_record r;
      int              first;
      int              limit;
      r = records[s];
      type_count += r.types;
      own_count  += r.owns;
      $display("FIGURES slip crossing=%0d kind=%s corrupted_model=%0d forwarded_model=%0d idle=%0d type=%0d own=%0d corrupted_seen=%0d breaks=%0d",
               r.crossing, r.kind_name(),
               r.forwarded + r.idles + r.types + r.owns, r.forwarded, r.idles, r.types, r.owns,
               r.corrupted, r.breaks);
      if (r.model_state != lroc_slip_record::DONE) begin
        lroc_report::error($sformatf("receiver model saw no invalid header after %s", r.what()));
        continue;
      end
      if (r.gap_open_at_header)
        lroc_report::info($sformatf(
            "after %s the first invalid header follows a dropped corrupted block inside its gap",
            r.what()));
      if (r.resume_number < 0) begin
        lroc_report::error($sformatf("forwarding never resumed after %s", r.what()));
        continue;
      end
      if (r.breaks == 0)
        lroc_report::error($sformatf("no break block after %s", r.what()));

      // no genuine block within 63 blocks of the first invalid header
      first = first_after(r.invalid_at, r.link_new);
      $display("FIGURES slip crossing=%0d invalid_header_position=%0d first_block_after=%0d resumed_at=%0d",
               r.crossing, r.invalid_at, first, r.resume_number);
      if (first < 0 || r.resume_number < first + `LROC_QUALIFY_BLOCKS - 1)
        lroc_report::error($sformatf(
            "after %s forwarding resumed at B's block %0d, within 63 blocks of block %0d, the first after the invalid header",
            r.what(), r.resume_number, first));

      // the corrupted blocks and breaks that the receiver model gives
      if (!same_list(r.seen, r.predicted)) begin
        lroc_report::error($sformatf("after %s chip A forwarded %0d blocks and breaks before resuming, the receiver model gives %0d",
                                     r.what(), r.seen.size(), r.predicted.size()));
        foreach (r.seen[k]) $display("  seen   %s", r.seen[k]);
        foreach (r.predicted[k]) $display("  model  %s", r.predicted[k]);
      end

      // every event of B that begins after resumption, up to the next slip
      limit = (s + 1 < records.size()) ? records[s+1].last_before : 32'h7FFF_FFFF;
      foreach (b_all[e])
        if (b_event_first.exists(e) && b_event_first[e] >= r.resume_number &&
            b_event_last[e] <= limit && !whole(e))
          lroc_report::error($sformatf(
              "event %s of B begins after forwarding resumed after %s and was not forwarded whole",
              b_all[e].show_header(), r.what()));
    end
  endfunction

  static function bit same_list(string x[$], string y[$]);
    if (x.size() != y.size()) return 1'b0;
    foreach (x[k]) if (x[k] != y[k]) return 1'b0;
    return 1'b1;
  endfunction

  function bit whole(int e);
    return b_event_blocks.exists(e) && fwd_blocks.exists(e) &&
        fwd_blocks[e] == b_event_blocks[e] && !fwd_cut[e];
  endfunction

  // B's events forwarded whole are decoded, in order, and no other event
  function void event_checks();
    lroc_event_rec got[$];
    int            next;
    if (decoder.events.exists(id_of(CHIP_B))) got = decoder.events[id_of(CHIP_B)];
    next = 0;
    foreach (b_all[e]) begin
      if (!whole(e)) begin
        events_skipped++;
        continue;
      end
      if (next >= got.size()) begin
        lroc_report::error($sformatf("event %s of B forwarded whole but not decoded",
                                     b_all[e].show_header()));
        continue;
      end
      if (event_text(got[next]) != event_text(b_all[e]))
        lroc_report::error($sformatf("event decoded from A's forwarded stream %s, B sent %s",
                                     event_text(got[next]), event_text(b_all[e])));
      next++;
      events_matched++;
    end
    if (next < got.size())
      lroc_report::error($sformatf("%0d events of B decoded beyond those forwarded whole",
                                   got.size() - next));
    foreach (decoder.events[id])
      if (id != id_of(CHIP_B))
        lroc_report::error($sformatf("%0d events of chip %0d decoded from A's forwarded stream",
                                     decoder.events[id].size(), id));
  endfunction

  virtual function void final_check();
    int type_count;
    int own_count;
    int type_breaks;
    int own_breaks;
    slip_checks(type_count, own_count);
    event_checks();
    type_breaks = 0;
    own_breaks  = 0;
    foreach (records[s]) begin
      type_breaks += records[s].type_breaks;
      own_breaks  += records[s].own_breaks;
    end
    expect_counter(`LROC_REG_CNT_MRG_TYPE, type_count, type_count);
    expect_counter(`LROC_REG_CNT_MRG_OWN, own_count, own_count);
    expect_true(value_read(CHIP_A, `LROC_REG_CNT_MRG_TYPE) >= type_breaks,
                $sformatf("CNT_MRG_TYPE of A below the %0d break blocks with the unknown-type cause",
                          type_breaks));
    expect_true(value_read(CHIP_A, `LROC_REG_CNT_MRG_OWN) >= own_breaks,
                $sformatf("CNT_MRG_OWN of A below the %0d break blocks with the own-ID cause",
                          own_breaks));
    super.final_check();
    $display("FIGURES receiver model locks=%0d losses=%0d invalid_headers_locked=%0d mismatches=%0d",
             rx_model.locks, rx_model.losses, rx_model.headers_bad, model_mismatches);
    $display("FIGURES decoded events of B=%0d discarded=%0d blocks_skipped=%0d",
             decoder.events.exists(id_of(CHIP_B)) ? decoder.events[id_of(CHIP_B)].size() : 0,
             decoder.events_discarded, decoder.blocks_skipped);
    expect_true(records.size() == 2, $sformatf("%0d slips, expected 2", records.size()));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_two_tests;
  static function lroc_two_test create(string name);
    case (name)
      "two_config":        begin lroc_two_config t = new; return t; end
      "two_registers":     begin lroc_two_registers t = new; return t; end
      "two_request":       begin lroc_two_request t = new; return t; end
      "two_clear":         begin lroc_two_clear t = new; return t; end
      "two_inject":        begin lroc_two_inject t = new; return t; end
      "two_rejoin":        begin lroc_two_rejoin t = new; return t; end
      "two_chip_id_upset": begin lroc_two_chip_id_upset t = new; return t; end
      "two_frames":        begin lroc_two_frames t = new; return t; end
      "two_strap15":       begin lroc_two_strap15 t = new; return t; end
      "two_random":        begin lroc_two_random t = new; return t; end
      "two_merge_random_1":  begin lroc_two_merge_random t = new(name, 1); return t; end
      "two_merge_random_4":  begin lroc_two_merge_random t = new(name, 4); return t; end
      "two_merge_registers": begin lroc_two_merge_registers t = new; return t; end
      "two_merge_lumi":      begin lroc_two_merge_lumi t = new; return t; end
      "two_merge_reset_b":   begin lroc_two_merge_reset t = new(name, CHIP_B); return t; end
      "two_merge_reset_a":   begin lroc_two_merge_reset t = new(name, CHIP_A); return t; end
      "two_merge_slip":      begin lroc_two_merge_slip t = new; return t; end
      "two_merge_slip_spec": begin lroc_two_merge_slip_spec t = new; return t; end
      "two_merge_forward":   begin lroc_two_merge_forward t = new; return t; end
      default:             return null;
    endcase
  endfunction
endclass
