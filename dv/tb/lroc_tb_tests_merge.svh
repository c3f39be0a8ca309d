// =============================================================================
// lroc_tb_tests_merge.svh : merging input tests with a behavioral neighbor
// =============================================================================

// -----------------------------------------------------------------------------
// Merging test base
// -----------------------------------------------------------------------------
// The neighbor drives merge_i through the deserializer model from crossing 0.
// Each test runs its scenario from on_crossing, one step at a time, and the
// forwarded stream and the neighbor's events are checked once the end reads
// are in.
virtual class lroc_merge_test extends lroc_services_test;
  lroc_neighbor nbr;
  int           step         = 0;
  int           wait_until   = 0;
  bit           done         = 1'b0;
  bit           reported     = 1'b0;
  int           forward_at   = -1;
  int           orbit        = 100;
  int           lumi_at      = -1;
  int           read_at[$];
  int           read_address[$];
  string        read_label[$];

  // live view of the forwarded stream
  int           foreign_seen = 0;
  int           breaks_seen  = 0;
  bit           await_resume = 1'b1;
  longint       resume_slot  = -1;
  int           resume_at    = -1;

  function new(string name);
    super.new(name);
    latency = 40;
    budget  = 40000;
  endfunction

  virtual function void build();
    int id;
    id  = (env.chip_id + 1 + env.sensor.rng.below(13)) % 15;
    if (id == env.chip_id) id = (id + 1) % 15;
    nbr = new(id, env.chip_id, env.sensor.rng.next());
    lroc_deser_ctl::bit_offset = env.sensor.rng.below(32);
    lroc_deser_ctl::delay      = 2 + env.sensor.rng.below(3);
    lroc_report::info($sformatf("neighbor chip %0d, deserializer offset %0d bits, delay %0d",
                                id, lroc_deser_ctl::bit_offset, lroc_deser_ctl::delay));
    if (!env.tagged_format) lroc_report::error({name, ": the merging tests need +TAGGED=1"});
    env.model.merge_quiet    = 1'b0;
    env.merge.accept_foreign = 1'b1;
    env.sb.check_targets     = 1'b0;
    nbr.active               = 1'b1;
    super.build();
  endfunction

  virtual function void on_crossing(int n);
    env.merge_word = nbr.word(n);
    watch(n);
    super.on_crossing(n);
    if (!done) begin
      if (n >= wait_until) scenario(n);
      env.note(n + 1);
    end
    if (phase == 2 && !reported) begin
      reported = 1'b1;
      final_checks();
    end
  endfunction

  pure virtual function void scenario(int n);

  // A break block of this chip starts a wait for the next forwarded block,
  // whose neighbor slot is noted.
  function void watch(int n);
    while (foreign_seen < env.merge.foreign.size()) begin
      lroc_block b;
      b = env.merge.foreign[foreign_seen++];
      if (!b.is_data() && b.block_type() == `LROC_BT_BREAK &&
          b.payload[`LROC_BRK_ID] == env.chip_id) begin
        await_resume = 1'b1;
        breaks_seen++;
      end else if (await_resume) begin
        for (int k = nbr.sent.size() - 1; k >= 0; k--) begin
          if (nbr.sent[k].header == b.header && nbr.sent[k].payload == b.payload) begin
            resume_slot = nbr.sent[k].slot;
            break;
          end
        end
        resume_at    = n;
        await_resume = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up helpers
  // ---------------------------------------------------------------------------
  function int set_forward(bit value, int from);
    int d;
    d = env.write(`LROC_REG_MERGE, value, from);
    return d;
  endfunction

  // ORBIT and a BCR, monitoring every MON_INTERVAL crossings, and luminosity
  // counting at the shortest nibble of 16 orbits. Returns the enable's crossing.
  function int lumi_setup(int mon_interval, int from);
    int d;
    d = env.write(`LROC_REG_ORBIT, orbit, from);
    d = env.bcr(d);
    if (mon_interval > 0) d = env.write(`LROC_REG_MON_INTERVAL, mon_interval, d);
    lumi_at = env.write(`LROC_REG_LUMI_CTRL, (`LROC_LUMI_K_MIN << 4) | 1, d);
    return lumi_at;
  endfunction

  function int lumi_off(int from);
    return env.write(`LROC_REG_LUMI_CTRL, `LROC_LUMI_K_MIN << 4, from);
  endfunction

  // a few own events of the chip under test, triggered latency later
  function int own_events(int from, int count);
    for (int k = 0; k < count; k++) region_event(from + 30 * k, 1 + k % 4, 3);
    for (int k = 0; k < count; k++) free_trigger(from + 30 * k + latency);
    return from + 30 * count + latency + 20;
  endfunction

  function int merge_read(int address, int from, string label);
    int r;
    r = env.read(address, from);
    read_at.push_back(r);
    read_address.push_back(address);
    read_label.push_back(label);
    return r + 20;
  endfunction

  function int merge_reads(int from, string label, bit all = 1'b1);
    int list[$];
    list = '{`LROC_REG_CNT_MRG_HDR, `LROC_REG_CNT_MRG_TYPE, `LROC_REG_CNT_MRG_OWN,
             `LROC_REG_CNT_MRG_LOCK};
    if (all) list = {list, `LROC_REG_CNT_MRG_FULL, `LROC_REG_STATUS, `LROC_REG_MERGE};
    foreach (list[k]) from = merge_read(list[k], from, label);
    return from;
  endfunction

  // value returned by the read that took effect in crossing r, -1 if none
  function int read_value(int r, int address);
    foreach (env.sb.reg_read_at[k])
      if (env.sb.reg_read_at[k] == r && env.sb.reg_address[k] == address)
        return env.sb.reg_data[k];
    return -1;
  endfunction

  function int labelled(string label, int address);
    foreach (read_at[k])
      if (read_label[k] == label && read_address[k] == address) return read_value(read_at[k], address);
    lroc_report::error($sformatf("%s: no read of %h labelled %s", name, address, label));
    return -1;
  endfunction

  function void expect_read(string label, int address, int value, string what);
    int got;
    got = labelled(label, address);
    expect_true(got == value, $sformatf("%s (%s): register %h read %0d, expected %0d", what, label,
                                        address, got, value));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at the end
  // ---------------------------------------------------------------------------
  virtual function void final_checks();
    nbr.check_forwarded(env.merge.foreign);
    nbr.check_events(env.neighbors);
    nbr.report(name);
    foreach (read_at[k])
      lroc_report::info($sformatf("read %s: %h = %0d", read_label[k], read_address[k],
                                  read_value(read_at[k], read_address[k])));
  endfunction
endclass

// -----------------------------------------------------------------------------
// The neighbor's 64 events in flight, back to back, during a luminosity readout
// -----------------------------------------------------------------------------
// Monitoring every 4 crossings keeps a monitoring block waiting at all times,
// so with the readout lane 0 sends a service block in every eighth slot.
class lroc_test_merge_backlog extends lroc_merge_test;
  function new();
    super.new("merge_backlog");
  endfunction

  virtual function void run_stage(int index, int from);
    from       = env.setup(latency, 1, from);
    from       = own_events(from, 2);
    from       = lumi_setup(4, from);
    forward_at = set_forward(1'b1, lroc_env::max2(from, 1200));
    void'(nbr.forward_gap(-1, -1));
    void'(own_events(forward_at + 20, 4));
    wait_until = forward_at + 60;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: if (env.model.lumi.reading()) begin
        lroc_report::info("luminosity readout in progress: neighbor sends 64 events back to back");
        nbr.service_on = 1'b1;
        nbr.add_control(`LROC_BT_REGISTER);
        nbr.add_control(`LROC_BT_MONITOR);
        nbr.add_control(`LROC_BT_LUMI_HEADER);
        nbr.add_control(`LROC_BT_LUMI_DATA);
        nbr.add_control(`LROC_BT_BREAK);
        nbr.add_events(64, n);
        void'(own_events(n + 10, 6));
        step = 1;
      end
      1: if (nbr.queue.size() == 0) begin
        expect_true(env.model.lumi.reading(), "the readout ended before the neighbor's last block");
        nbr.service_on = 1'b0;
        wait_until     = n + 300;
        step           = 2;
      end
      default: begin
        void'(merge_reads(lumi_off(n + 1) + 20, "end"));
        done = 1'b1;
      end
    endcase
  endfunction

  virtual function void final_checks();
    super.final_checks();
    expect_read("end", `LROC_REG_CNT_MRG_FULL, 0, "no block lost to a full queue");
    expect_read("end", `LROC_REG_CNT_MRG_LOCK, 0, "lock kept");
    expect_true(nbr.events_whole == 64 && nbr.events_cut == 0,
                $sformatf("%0d of 64 events forwarded whole", nbr.events_whole));
    expect_true(nbr.gaps.size() == 1 && nbr.breaks == 1,
                $sformatf("%0d break blocks, only the enabling one expected", nbr.breaks));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Runs at the queue's no-loss bound and beyond it
// -----------------------------------------------------------------------------
// Monitoring every 4 crossings keeps a monitoring block waiting at all times,
// and the luminosity readout adds its blocks, so lane 0 takes a service block
// in every eighth slot and forwarded blocks get exactly seven of eight. A run
// of 304 non-idle slots after an empty queue has at most 38 + floor(7 N / 8)
// forwardable blocks in every N slots, and must lose nothing. A run of 305 has
// one block more in N = 305, which the bound allows the queue to lose but does
// not require. A run of 400 leaves at least 50 blocks in a queue of 40 whatever
// the phase of the service slots, so blocks must be lost, each counted in
// CNT_MRG_FULL and each gap marked by one break block.
class lroc_test_merge_bound extends lroc_merge_test;
  localparam int BOUND_RUN = 304;
  localparam int LONG_RUN  = 400;
  int          runs[3]    = '{BOUND_RUN, BOUND_RUN + 1, LONG_RUN};
  string       labels[3]  = '{"bound", "beyond", "long"};
  lroc_nbr_gap full[3];
  int          run        = 0;
  longint      run_first;

  function new();
    super.new("merge_bound");
  endfunction

  virtual function void run_stage(int index, int from);
    from       = env.setup(latency, 1, from);
    from       = own_events(from, 2);
    from       = lumi_setup(4, from);
    forward_at = set_forward(1'b1, lroc_env::max2(from, 1200));
    void'(nbr.forward_gap(-1, -1));
    void'(own_events(forward_at + 20, 4));
    wait_until = forward_at + 100;
  endfunction

  // The events of the first two runs end within them, and fillers take their
  // remaining slots. The long run holds events throughout, so that losses
  // cut events, and the rest of them follow after it.
  virtual function void scenario(int n);
    case (step)
      0: begin
        lroc_report::info($sformatf("run of %0d non-idle slots", runs[run]));
        nbr.service_on = 1'b1;
        nbr.run_left   = runs[run];
        nbr.add_events((runs[run] == LONG_RUN) ? 120 : 55, n);
        run_first = nbr.slot + 2;
        if (run > 0) begin
          full[run]          = nbr.full_gap(run_first, run_first + runs[run] + 4, -1);
          full[run].optional = (runs[run] <= BOUND_RUN + 1);
        end
        step = 1;
      end
      1: if (nbr.run_left == 0) begin
        if (run > 0) full[run].first_max = nbr.slot - 1;
        nbr.service_on = 1'b0;
        expect_true(nbr.queue.size() == 0 || runs[run] == LONG_RUN, "events of the run left over");
        wait_until = n + 600;
        step       = 2;
      end
      2: begin
        void'(merge_reads(n + 1, labels[run]));
        nbr.run_left = -1;
        wait_until   = n + 200;
        run++;
        step = (run < 3) ? 0 : 3;
      end
      3: begin
        nbr.add_events(6, n);
        wait_until = n + 400;
        step       = 4;
      end
      default: begin
        void'(merge_reads(lumi_off(n + 1) + 20, "end"));
        done = 1'b1;
      end
    endcase
  endfunction

  virtual function void final_checks();
    int beyond;
    int long_run;
    super.final_checks();
    expect_read("bound", `LROC_REG_CNT_MRG_FULL, 0, "no block lost at the bound");
    beyond   = labelled("beyond", `LROC_REG_CNT_MRG_FULL);
    long_run = labelled("long", `LROC_REG_CNT_MRG_FULL) - beyond;
    $display("FIGURE merge_bound run_304_lost=%0d run_305_lost=%0d run_305_breaks=%0d run_400_lost=%0d run_400_breaks=%0d",
             labelled("bound", `LROC_REG_CNT_MRG_FULL), beyond, full[1].breaks, long_run,
             full[2].breaks);
    expect_true(beyond == full[1].lost_seen,
                $sformatf("run of 305: CNT_MRG_FULL %0d, %0d blocks missing", beyond,
                          full[1].lost_seen));
    expect_true(long_run == full[2].lost_seen && long_run > 0,
                $sformatf("run of 400: CNT_MRG_FULL counted %0d, %0d blocks missing", long_run,
                          full[2].lost_seen));
    expect_true(full[2].breaks > 0, "no break block for the losses of the run of 400");
    expect_read("end", `LROC_REG_CNT_MRG_LOCK, 0, "lock kept");
    expect_read("end", `LROC_REG_CNT_MRG_HDR, 0, "no invalid header");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Invalid headers, new alignments, unknown types and own-ID blocks
// -----------------------------------------------------------------------------
// The neighbor sends events back to back with its service share and one idle
// block in eight, so the first block forwarded after a lock is the lock's
// block or the one after it, and the idle blocks let lane 0 send this chip's
// register blocks without a growing queue. The 15 and 16 invalid headers are
// placed 20 slots into a window of 64 counted from that lock. The word drop
// needs a deserializer delay of two crossings or more.
class lroc_test_merge_headers extends lroc_merge_test;
  longint      lock_slot = -1;
  lroc_nbr_gap gap;
  int          fault     = 0;
  int          breaks_before;
  string       labels[$];

  function new();
    super.new("merge_headers");
    budget = 60000;
  endfunction

  virtual function void run_stage(int index, int from);
    from       = env.setup(latency, 1, from);
    from       = own_events(from, 4);
    forward_at = set_forward(1'b1, from);
    void'(nbr.forward_gap(-1, -1));
    nbr.active = 1'b0;
    wait_until = forward_at + 20;
  endfunction

  // slot 20 into the next window that starts at least 40 slots ahead
  function longint window_slot();
    longint at;
    at = nbr.slot + 40 + nbr.queue.size();
    return lock_slot + 64 * ((at - lock_slot + 63) / 64) + 20;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        nbr.active     = 1'b1;
        nbr.fill       = 1'b1;
        nbr.service_on = 1'b1;
        nbr.idle_every = 8;
        step           = 1;
      end
      1: if (!await_resume && resume_slot >= 0) begin
        lock_slot  = resume_slot;
        lroc_report::info($sformatf("neighbor forwarded from slot %0d", lock_slot));
        wait_until = n + 100;
        step       = 2;
      end
      2: begin
        string what;
        fault++;
        case (fault)
          1: begin
            gap  = nbr.bad_headers(15, window_slot(), 1'b0);
            what = "15 invalid headers";
          end
          2: begin
            gap  = nbr.bad_headers(16, window_slot(), 1'b1);
            what = "16 invalid headers";
          end
          3: begin
            gap  = nbr.dropped_block("unknown type", nbr.slot + 30);
            what = "unknown type";
          end
          4: begin
            gap  = nbr.dropped_block("own data", nbr.slot + 30);
            what = "own-ID data block";
          end
          5: begin
            gap  = nbr.dropped_block("own register", nbr.slot + 30);
            what = "own-ID register block";
          end
          6: begin
            gap  = nbr.new_alignment("gearbox restart");
            what = "gearbox restart";
          end
          7: begin
            gap  = nbr.new_alignment("word dropped", lroc_deser_ctl::DROP);
            what = "word dropped";
          end
          8: begin
            gap  = nbr.new_alignment("word repeated", lroc_deser_ctl::REPEAT);
            what = "word repeated";
          end
          default: begin
            gap  = nbr.new_alignment("bit slip", 7);
            what = "bit slip";
          end
        endcase
        lroc_report::info($sformatf("fault %0d: %s", fault, what));
        breaks_before = breaks_seen;
        step          = 3;
      end
      3: if (breaks_seen > breaks_before && !await_resume && gap.last_fault >= 0 &&
             resume_slot > gap.last_fault) begin
        if (gap.fault_rule == lroc_neighbor::FAULT_LOCK) lock_slot = resume_slot;
        lroc_report::info($sformatf("forwarding resumed at slot %0d", resume_slot));
        labels.push_back($sformatf("fault%0d", fault));
        void'(merge_reads(n + 60, labels[$], 1'b0));
        wait_until = n + 260;
        step       = (fault < 9) ? 2 : 4;
      end
      4: begin
        nbr.fill       = 1'b0;
        nbr.service_on = 1'b0;
        wait_until     = n + 400;
        step           = 5;
      end
      5: if (nbr.queue.size() == 0) begin
        void'(own_events(n + 1, 4));
        void'(merge_reads(n + 200, "end"));
        done = 1'b1;
      end
      default: ;
    endcase
  endfunction

  virtual function void final_checks();
    super.final_checks();
    expect_read("fault1", `LROC_REG_CNT_MRG_HDR, 15, "15 invalid headers counted");
    expect_read("fault1", `LROC_REG_CNT_MRG_LOCK, 0, "lock kept with 15 invalid headers");
    expect_read("fault2", `LROC_REG_CNT_MRG_HDR, 31, "16 more invalid headers counted");
    expect_read("fault2", `LROC_REG_CNT_MRG_LOCK, 1, "lock lost at the 16th invalid header");
    expect_read("fault3", `LROC_REG_CNT_MRG_TYPE, 1, "unknown type counted");
    expect_read("fault5", `LROC_REG_CNT_MRG_OWN, 2, "own-ID blocks counted");
    expect_read("end", `LROC_REG_CNT_MRG_LOCK, 5, "lock lost once for each new alignment");
    expect_read("end", `LROC_REG_CNT_MRG_FULL, 0, "no block lost to a full queue");
  endfunction
endclass

// -----------------------------------------------------------------------------
// FORWARD cleared and set again under traffic
// -----------------------------------------------------------------------------
// A burst of events just before the clear leaves blocks in the queue, which
// are still sent, and the write that sets FORWARD again sends a break block.
class lroc_test_merge_forward extends lroc_merge_test;
  int off_at = -1;
  int on_at  = -1;

  function new();
    super.new("merge_forward");
  endfunction

  virtual function void run_stage(int index, int from);
    from       = env.setup(latency, 1, from);
    from       = own_events(from, 2);
    from       = lumi_setup(4, from);
    forward_at = set_forward(1'b1, lroc_env::max2(from, 1200));
    void'(nbr.forward_gap(-1, -1));
    wait_until = forward_at + 60;
  endfunction

  virtual function void scenario(int n);
    case (step)
      0: begin
        // events at 1 MHz on both chips, then a burst before the clear
        for (int k = 0; k < 20; k++) void'(nbr.add_event(nbr.make_event(n + 40 * k), n + 40 * k));
        void'(own_events(n + 10, 10));
        nbr.service_on = 1'b1;
        off_at = set_forward(1'b0, n + 800);
        nbr.add_events(20, off_at - 60);
        step = 1;
        wait_until = off_at + 300;
      end
      1: begin
        void'(merge_read(`LROC_REG_MERGE, n + 1, "off"));
        for (int k = 0; k < 10; k++) void'(nbr.add_event(nbr.make_event(n + 40 * k), n + 40 * k));
        on_at = set_forward(1'b1, n + 200);
        void'(nbr.forward_gap(off_at, on_at));
        for (int k = 0; k < 20; k++)
          void'(nbr.add_event(nbr.make_event(on_at + 40 * k), on_at - 100 + 40 * k));
        void'(own_events(on_at + 10, 10));
        wait_until = on_at + 1200;
        step = 2;
      end
      2: if (nbr.queue.size() == 0) begin
        nbr.service_on = 1'b0;
        void'(merge_reads(lumi_off(n + 1) + 20, "end"));
        done = 1'b1;
      end
      default: ;
    endcase
  endfunction

  virtual function void final_checks();
    super.final_checks();
    expect_read("off", `LROC_REG_MERGE, 0, "FORWARD cleared");
    expect_read("end", `LROC_REG_MERGE, 1, "FORWARD set again");
    expect_read("end", `LROC_REG_CNT_MRG_FULL, 0, "no block lost to a full queue");
    expect_true(nbr.breaks == 2, $sformatf("%0d break blocks, expected 2", nbr.breaks));
    expect_true(nbr.lost > 0, "no block sent while FORWARD was clear");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Full matrix: a neighbor merged at design occupancy, trailer and event size
// -----------------------------------------------------------------------------
// For every trigger of the chip under test the neighbor sends a one-crossing
// event of design-occupancy size 15 to 45 crossings later, about when a chip
// sends its trailer, on a lane of its own without service blocks.
class lroc_test_target_merge extends lroc_target_test;
  localparam int TARGET = 80;
  lroc_neighbor nbr;
  int           send_at[int][$];
  int           full_read = -1;
  int           lock_read = -1;

  function new();
    super.new("target_merge");
    triggers = 1000;
  endfunction

  virtual function void build();
    int ready;
    int id;
    int forward;
    options();
    ready = configure();
    id    = (env.chip_id + 7) % 15;
    if (id == env.chip_id) id = (id + 1) % 15;
    nbr = new(id, env.chip_id, rng.next());
    lroc_deser_ctl::bit_offset = rng.below(32);
    lroc_deser_ctl::delay      = 1 + rng.below(4);
    if (!env.tagged_format) lroc_report::error({name, ": needs +TAGGED=1"});
    env.model.merge_quiet    = 1'b0;
    env.merge.accept_foreign = 1'b1;
    nbr.active               = 1'b1;
    forward = env.write(`LROC_REG_MERGE, 1, env.command_ready(env.first_e) + 400);
    void'(nbr.forward_gap(-1, -1));
    ready = lroc_env::max2(ready, forward + 40);
    poisson_triggers(ready, 40.0);
    foreach (trigger_at[k]) send_at[trigger_at[k] + rng.range(15, 45)].push_back(trigger_at[k]);
  endfunction

  virtual function void on_crossing(int n);
    if (send_at.exists(n)) begin
      foreach (send_at[n][k]) void'(nbr.add_event(nbr.make_event(send_at[n][k]), n, send_at[n][k]));
      send_at.delete(n);
    end
    env.merge_word = nbr.word(n);
    super.on_crossing(n);
  endfunction

  virtual function void end_reads(int from);
    super.end_reads(from);
    from      = env.last_action + 20;
    full_read = env.read(`LROC_REG_CNT_MRG_FULL, from);
    lock_read = env.read(`LROC_REG_CNT_MRG_LOCK, full_read + 20);
  endfunction

  function int read_value(int r, int address);
    foreach (env.sb.reg_read_at[k])
      if (env.sb.reg_read_at[k] == r && env.sb.reg_address[k] == address)
        return env.sb.reg_data[k];
    return -1;
  endfunction

  virtual function void report();
    int     worst;
    longint record_sum;
    real    record_mean;
    real    lane_mean;
    real    share;
    real    neighbor_share;
    int     full;
    int     locks;
    worst      = -1;
    record_sum = 0;
    foreach (env.sb.kept_events[k]) begin
      int latency_seen;
      latency_seen = env.sb.kept_events[k].trailer_crossing - env.sb.kept_triggers[k].t;
      if (latency_seen > worst) worst = latency_seen;
      record_sum += record_bits(env.sb.kept_events[k]);
    end
    $display("FIGURE trailer_max=%0d target=%0d mean_gap=%0.1f merged=1", worst, TARGET, mean_gap());
    if (worst > TARGET)
      lroc_report::error($sformatf("trailer %0d crossings after its trigger, target %0d", worst,
                                   TARGET));
    if (env.sb.kept_events.size() > 0) begin
      record_mean    = real'(record_sum) * lane_bits_per_record_bit() /
          real'(env.sb.kept_events.size());
      lane_mean      = 66.0 * real'(env.merge.data_blocks) / real'(env.sb.kept_events.size());
      share          = 100.0 * lane_mean * 1.0e6 / (real'(`LROC_LANE_W) * 40.0e6);
      neighbor_share = 100.0 * real'(nbr.data_bits) / real'(nbr.events.size()) * 1.0e6 /
          (real'(`LROC_LANE_W) * 40.0e6);
      $display("FIGURE event_bits_mean=%0.1f lane_bits_per_event=%0.1f lane_share_1mhz_percent=%0.1f neighbor_share_percent=%0.1f both_percent=%0.1f blocks=tagged",
               record_mean, lane_mean, share, neighbor_share, share + neighbor_share);
    end
    if (region_losses_read() != 0 || region_losses_model() != 0)
      lroc_report::error("hits lost at design occupancy");
    nbr.check_forwarded(env.merge.foreign);
    nbr.check_events(env.neighbors);
    nbr.report(name);
    full  = read_value(full_read, `LROC_REG_CNT_MRG_FULL);
    locks = read_value(lock_read, `LROC_REG_CNT_MRG_LOCK);
    $display("FIGURE merge neighbor_events=%0d decoded_whole=%0d cut=%0d cnt_mrg_full=%0d cnt_mrg_lock=%0d breaks=%0d",
             nbr.events.size(), nbr.events_whole, nbr.events_cut, full, locks, nbr.breaks);
    if (full != 0) lroc_report::error($sformatf("CNT_MRG_FULL %0d", full));
    if (locks != 0) lroc_report::error($sformatf("CNT_MRG_LOCK %0d", locks));
    if (nbr.events_whole != nbr.events.size())
      lroc_report::error($sformatf("%0d of %0d neighbor events decoded", nbr.events_whole,
                                   nbr.events.size()));
    if (nbr.breaks != 1) lroc_report::error($sformatf("%0d break blocks, expected 1", nbr.breaks));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_merge;
  static function lroc_test create(string name);
    case (name)
      "merge_backlog": begin lroc_test_merge_backlog t = new; return t; end
      "merge_bound":   begin lroc_test_merge_bound t = new; return t; end
      "merge_headers": begin lroc_test_merge_headers t = new; return t; end
      "merge_forward": begin lroc_test_merge_forward t = new; return t; end
      "target_merge":  begin lroc_test_target_merge t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
