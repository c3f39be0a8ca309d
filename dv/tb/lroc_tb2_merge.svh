// =============================================================================
// lroc_tb2_merge.svh : forwarded stream checks and the merging test base
// =============================================================================

// -----------------------------------------------------------------------------
// Gap predicted by a test, marked by exactly one break block
// -----------------------------------------------------------------------------
class lroc_gap_expect;
  string what;
  int    from;
  int    to;
  int    causes;
  int    dropped_lo;
  int    dropped_hi;
  int    seen = 0;
endclass

// -----------------------------------------------------------------------------
// Forwarded stream of chip A against lane 0 of chip B
// -----------------------------------------------------------------------------
// B's non-idle blocks wait in sent until A forwards them or a later block.
// A forwarded block must equal the next one, or a later one when a break
// block came since the last forwarded block.
class lroc_merge_check;
  // The crossing from which a FORWARD write acts on arriving blocks is not
  // specified, so blocks within SLACK crossings of the write may go either way.
  localparam int SLACK = 3;

  int             id_a;
  int             id_b;
  int             link            = 1;
  int             link_bits       = 32;
  lroc_scoreboard sb_b;

  // B's blocks not yet passed, with the crossing of their last bit on merge_i.
  // A bit that B sends at stream position p reaches merge_i at p + link_bits.
  lroc_block      sent[$];
  int             arrive[$];
  longint         sent_total      = 0;

  // FORWARD writes on A, by the crossing they take effect
  int             set_at[$];
  int             clear_at[$];
  lroc_gap_expect gaps[$];

  // forwarded stream
  int             breaks_since    = 0;
  bit             any_forwarded   = 1'b0;
  int             last_left       = -1000;
  bit             timing_exact    = 1'b1;

  // First block numbers of B after each slip. No block of B within 63 blocks
  // of a stream start or a slip can be qualified (section 12.2).
  int             slip_crossings[$];
  int             barriers[$];

  // figures
  int             forwarded       = 0;
  int             skipped         = 0;
  int             breaks          = 0;
  int             latency_max     = -1;
  int             latency_checked = 0;
  int             reg_latency_max = -1;
  int             reg_forwarded   = 0;
  int             reg_bound       = -1;
  int             lumi_forwarded  = 0;
  int             mon_forwarded   = 0;
  int             data_forwarded  = 0;
  int             last_number     = -1;
  int             resumed_at      = -1;

  static function bit is_idle(lroc_block block);
    return !block.is_data() && block.block_type() == `LROC_BT_IDLE;
  endfunction

  function void expect_gap(string what, int from, int to, int causes, int dropped_lo,
                           int dropped_hi);
    lroc_gap_expect gap;
    gap            = new;
    gap.what       = what;
    gap.from       = from;
    gap.to         = to;
    gap.causes     = causes;
    gap.dropped_lo = dropped_lo;
    gap.dropped_hi = dropped_hi;
    gaps.push_back(gap);
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  function void sent_block(lroc_block block);
    if (is_idle(block)) return;
    sent.push_back(block);
    arrive.push_back(int'((block.position + 65 + link_bits) / 32));
    sent_total++;
    while (slip_crossings.size() > 0 && block.crossing >= slip_crossings[0]) begin
      barriers.push_back(block.number);
      void'(slip_crossings.pop_front());
    end
  endfunction

  // A slip of the deserializer in crossing n moves the stream of the blocks
  // that B sends from crossing n - link + 1 on.
  function void slip(int n, int shift);
    slip_crossings.push_back(n - link + 1);
    link         += shift;
    link_bits    += 32 * shift;
    timing_exact = 1'b0;
  endfunction

  function void qualified_check(lroc_block block, lroc_block original);
    if (original.number < `LROC_QUALIFY_BLOCKS - 1)
      lroc_report::error($sformatf(
          "chip A forwarded block %0d of B's stream in crossing %0d, within the first 64 after its start",
          original.number, block.crossing));
    foreach (barriers[k])
      if (original.number >= barriers[k] && original.number < barriers[k] + `LROC_QUALIFY_BLOCKS - 1)
        lroc_report::error($sformatf(
            "chip A forwarded block %0d of B's stream in crossing %0d, within 63 blocks of the slip before block %0d",
            original.number, block.crossing, barriers[k]));
  endfunction

  function void foreign_block(lroc_block block);
    int k;
    if (!block.is_data() && block.block_type() == `LROC_BT_BREAK) begin
      break_block(block);
      return;
    end
    if (block.chip(1'b1) != id_b) begin
      lroc_report::error($sformatf(
          "chip A forwarded a block with chip ID %0d in crossing %0d (%b %h), only chip B's are expected",
          block.chip(1'b1), block.crossing, block.header, block.payload));
      return;
    end

    k = -1;
    foreach (sent[j])
      if (sent[j].header == block.header && sent[j].payload == block.payload) begin
        k = j;
        break;
      end
    if (k < 0) begin
      lroc_report::error($sformatf(
          "chip A forwarded %b %h in crossing %0d, which chip B did not send after its block %0d",
          block.header, block.payload, block.crossing, sent_total - sent.size()));
      return;
    end
    if (!any_forwarded && breaks_since == 0)
      lroc_report::error($sformatf("first forwarded block in crossing %0d has no break block before it",
                                   block.crossing));
    if (k > 0 && breaks_since == 0)
      lroc_report::error($sformatf(
          "chip A forwarded B's block %0d in crossing %0d after B's block %0d, %0d blocks lost without a break block",
          sent_total - sent.size() + k, block.crossing, sent_total - sent.size() - 1, k));
    skipped += k;

    qualified_check(block, sent[k]);
    if (sent[k].number < last_number) resumed_at = sent[k].number;
    last_number = sent[k].number;
    window_check(block, arrive[k]);
    latency_check(block, arrive[k]);
    if (!block.is_data() && block.block_type() == `LROC_BT_REGISTER)
      register_latency(block, sent[k]);
    if (block.is_data()) data_forwarded++;
    else if (block.block_type() == `LROC_BT_MONITOR) mon_forwarded++;
    else if (block.block_type() != `LROC_BT_REGISTER) lumi_forwarded++;

    for (int j = 0; j <= k; j++) begin
      void'(sent.pop_front());
      void'(arrive.pop_front());
    end
    breaks_since  = 0;
    any_forwarded = 1'b1;
    last_left     = block.crossing;
    forwarded++;
  endfunction

  // A block enters the queue only while FORWARD is set, and a block queued
  // before a periphery reset or a clear of FORWARD is not sent after the next
  // set.
  function void window_check(lroc_block block, int c);
    int s;
    s = -1000000;
    foreach (set_at[k]) if (set_at[k] <= block.crossing && set_at[k] > s) s = set_at[k];
    if (s == -1000000) begin
      lroc_report::error($sformatf("block forwarded in crossing %0d before FORWARD was set",
                                   block.crossing));
      return;
    end
    if (c < s - SLACK)
      lroc_report::error($sformatf(
          "block forwarded in crossing %0d reached merge_i in crossing %0d, before FORWARD was set in %0d",
          block.crossing, c, s));
    foreach (clear_at[k])
      if (clear_at[k] > s && clear_at[k] <= block.crossing && c > clear_at[k] + SLACK)
        lroc_report::error($sformatf(
            "block forwarded in crossing %0d reached merge_i in crossing %0d, after FORWARD was cleared in %0d",
            block.crossing, c, clear_at[k]));
  endfunction

  // A block that finds the queue empty leaves lane 0 by crossing c + 8.
  function void latency_check(lroc_block block, int c);
    int latency;
    if (!timing_exact) return;
    latency = block.crossing - c;
    if (latency <= 0)
      lroc_report::error($sformatf("block forwarded in crossing %0d before it reached merge_i in %0d",
                                   block.crossing, c));
    if (last_left >= c) return;
    latency_checked++;
    if (latency > latency_max) latency_max = latency;
    if (latency > 8)
      lroc_report::error($sformatf(
          "block reaching merge_i in crossing %0d with the queue empty left lane 0 of A in %0d, bound %0d",
          c, block.crossing, c + 8));
  endfunction

  // from the crossing B executed the read to the crossing A sent its block
  function void register_latency(lroc_block block, lroc_block original);
    int latency;
    int read_at;
    read_at = -1;
    foreach (sb_b.reg_crossings[k])
      if (sb_b.reg_crossings[k] == original.crossing && sb_b.reg_data[k] == block.payload[47:32])
        read_at = sb_b.reg_read_at[k];
    if (read_at < 0) begin
      lroc_report::error($sformatf("forwarded register block of crossing %0d matches no read of B",
                                   original.crossing));
      return;
    end
    reg_forwarded++;
    latency = block.crossing - read_at;
    if (latency > reg_latency_max) reg_latency_max = latency;
    if (reg_bound >= 0 && latency > reg_bound)
      lroc_report::error($sformatf(
          "register read of B in crossing %0d answered on lane 0 of A in %0d, %0d crossings, bound %0d",
          read_at, block.crossing, latency, reg_bound));
  endfunction

  function void break_block(lroc_block block);
    bit [63:0] fields;
    int        causes;
    int        dropped;
    int        found;
    fields = 64'hFF00_0000_0000_0000;
    fields[`LROC_BRK_ID]      = '1;
    fields[`LROC_BRK_CAUSE]   = '1;
    fields[`LROC_BRK_DROPPED] = '1;
    causes  = block.payload[`LROC_BRK_CAUSE];
    dropped = block.payload[`LROC_BRK_DROPPED];
    breaks++;
    breaks_since++;
    last_left = block.crossing;
    if (block.chip(1'b1) != id_a)
      lroc_report::error($sformatf("break block in crossing %0d carries chip ID %0d, not A's %0d",
                                   block.crossing, block.chip(1'b1), id_a));
    if ((block.payload & ~fields) != 0)
      lroc_report::error($sformatf("break block %h has bits set outside its fields", block.payload));
    found = -1;
    foreach (gaps[k])
      if (found < 0 && gaps[k].seen == 0 && block.crossing >= gaps[k].from &&
          block.crossing <= gaps[k].to)
        found = k;
    lroc_report::info($sformatf("break block in crossing %0d, causes %b, %0d dropped%s",
                                block.crossing, 6'(causes), dropped,
                                (found >= 0) ? {", ", gaps[found].what} : ""));
    if (found < 0) begin
      lroc_report::error($sformatf("break block in crossing %0d (causes %b) for no predicted gap",
                                   block.crossing, 6'(causes)));
      return;
    end
    gaps[found].seen++;
    if (causes != gaps[found].causes)
      lroc_report::error($sformatf("break block of the gap at %s has causes %b, expected %b",
                                   gaps[found].what, 6'(causes), 6'(gaps[found].causes)));
    if (dropped < gaps[found].dropped_lo || dropped > gaps[found].dropped_hi)
      lroc_report::error($sformatf("break block of the gap at %s counts %0d dropped, expected %0d..%0d",
                                   gaps[found].what, dropped, gaps[found].dropped_lo,
                                   gaps[found].dropped_hi));
  endfunction

  // Break block that no predicted gap covers, taken by a test that checks the
  // breaks of its faults itself.
  function void unplanned_break(lroc_block block);
    bit [63:0] fields;
    fields = 64'hFF00_0000_0000_0000;
    fields[`LROC_BRK_ID]      = '1;
    fields[`LROC_BRK_CAUSE]   = '1;
    fields[`LROC_BRK_DROPPED] = '1;
    breaks++;
    breaks_since++;
    last_left = block.crossing;
    if (block.chip(1'b1) != id_a)
      lroc_report::error($sformatf("break block in crossing %0d carries chip ID %0d, not A's %0d",
                                   block.crossing, block.chip(1'b1), id_a));
    if ((block.payload & ~fields) != 0)
      lroc_report::error($sformatf("break block %h has bits set outside its fields", block.payload));
    lroc_report::info($sformatf("break block in crossing %0d, causes %b, %0d dropped",
                                block.crossing, 6'(block.payload[`LROC_BRK_CAUSE]),
                                int'(block.payload[`LROC_BRK_DROPPED])));
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // FORWARD set at least SLACK crossings before c and not cleared since
  function bit forwarding_since(int c);
    int s;
    s = -1000000;
    foreach (set_at[k]) if (set_at[k] > s) s = set_at[k];
    foreach (clear_at[k]) if (clear_at[k] >= s) return 1'b0;
    return c > s + SLACK;
  endfunction

  function void final_check(int n);
    foreach (gaps[k])
      if (gaps[k].seen != 1)
        lroc_report::error($sformatf("%0d break blocks for the gap at %s, expected one",
                                     gaps[k].seen, gaps[k].what));
    foreach (sent[k])
      if (arrive[k] < n - 20 && forwarding_since(arrive[k])) begin
        lroc_report::error($sformatf(
            "%0d blocks of B never forwarded, the first sent in crossing %0d (%b %h)",
            sent.size() - k, sent[k].crossing, sent[k].header, sent[k].payload));
        break;
      end
    if (forwarded == 0) lroc_report::error("chip A forwarded no block");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Test base with lane 0 of chip B on the merging input of chip A
// -----------------------------------------------------------------------------
// Both chips are strapped to tagged blocks with their own IDs, and B runs one
// lane (section 12.6). A's own blocks go to its environment, and its foreign
// blocks to the check against B's lane 0 and to the event comparison. Chip
// A's merge counters and lock are read by the test, not by the model.
virtual class lroc_two_merge_test extends lroc_two_test;
  // lock within 400 blocks of the first block of B's stream, which leaves B
  // in crossing 4, plus the link and the sampling
  localparam int LOCK_BY = 4 + 825 + 8;
  localparam int BREAK_BY = 100;

  lroc_merge_check   check;
  lroc_lane_rx       b_lane;
  bit                b_was_reset   = 1'b1;
  lroc_record_parser b_parser;
  lroc_event_rec     b_events[$];
  int                foreign_seen  = 0;
  int                events_seen   = 0;
  int                breaks_at_match = 0;
  int                events_matched = 0;
  int                events_skipped = 0;
  int                last_n        = 0;
  int                link_min      = 1;
  int                lanes_a       = 1;
  int                slips[int];
  int                lock_read     = -1;
  int                cnt_lo[int];
  int                cnt_hi[int];

  function new(string name);
    super.new(name);
    merging      = 1'b1;
    tagged_strap = '{1'b1, 1'b1};
    check        = new;
    b_lane       = new(0);
    b_lane.restart_allowed = 1'b1;
    for (int address = `LROC_REG_CNT_MRG_HDR; address <= `LROC_REG_CNT_MRG_FULL; address++)
      expect_counter(address, 0, 0);
  endfunction

  function void expect_counter(int address, int lo, int hi);
    cnt_lo[address] = lo;
    cnt_hi[address] = hi;
  endfunction

  // crossings from B's lane word to A's merge_i (section 12.4)
  function int link_crossings();
    return link_delay + ((link_offset > 0) ? 1 : 0);
  endfunction

  virtual function void build();
    int from;
    start_rng();
    link_offset = rng.below(32);
    link_delay  = rng.range(link_min, 4);
    check.link      = link_crossings();
    check.link_bits = 32 * link_delay + link_offset;
    check.id_a  = id_of(CHIP_A);
    check.id_b  = id_of(CHIP_B);
    check.sb_b  = b.sb;
    b_parser    = new;
    b_parser.set_tagged(1'b1, id_of(CHIP_B));
    a.merge.accept_foreign = 1'b1;
    a.model.merge_quiet    = 1'b0;

    // The event targets are those of one chip on its own lanes. Forwarded
    // blocks go ahead of A's own data on lane 0, so A is held to none.
    a.sb.check_targets = 1'b0;
    b.ctrl.bit_offset = a.ctrl.bit_offset;
    from = a.command_ready(a.first_e);
    void'(both_note(from));
    run_stage(0, from);
    stage         = 1;
    planned_until = last_action();
  endfunction

  // -------------------------------------------------------------------------
  // Set-up and FORWARD
  // -------------------------------------------------------------------------
  // Latency, lanes and monitoring of both chips. Returns the first crossing
  // clear of the writes.
  function int merge_setup(int from, int mon_a = 0, int mon_b = 0);
    from = setup(40, from);
    if (lanes_a > 1) void'(write(`LROC_REG_LANES, lanes_a - 1, from, id_of(CHIP_A)));
    if (mon_a > 0) void'(write(`LROC_REG_MON_INTERVAL, mon_a, from, id_of(CHIP_A)));
    if (mon_b > 0) void'(write(`LROC_REG_MON_INTERVAL, mon_b, from, id_of(CHIP_B)));
    return from;
  endfunction

  function int forward(bit on, int from);
    int d;
    d = write(`LROC_REG_MERGE, on, from, id_of(CHIP_A));
    if (on) begin
      check.set_at.push_back(d);
      check.expect_gap($sformatf("FORWARD set in crossing %0d", d), d, d + BREAK_BY,
                       1 << `LROC_CAUSE_ENABLE, 0, 1);
    end else begin
      check.clear_at.push_back(d);
    end
    lroc_report::info($sformatf("FORWARD of chip A written to %0d in crossing %0d", on, d));
    return d;
  endfunction

  // STATUS of A read once its input must be locked, then FORWARD set
  function int start_forwarding(int from, int lock_from = LOCK_BY);
    if (from < lock_from + link_crossings()) from = lock_from + link_crossings();
    lock_read = read(`LROC_REG_STATUS, from, id_of(CHIP_A));
    return forward(1'b1, lock_read + 1);
  endfunction

  function void slip(int n, int kind);
    slips[n] = kind;
    a.note(n + 200);
  endfunction

  virtual function int slip_at(int n);
    string what;
    if (!slips.exists(n)) return LROC_SLIP_NONE;
    what = (slips[n] == LROC_SLIP_DROP) ? "drops" : "repeats";
    check.slip(n, (slips[n] == LROC_SLIP_DROP) ? -1 : 1);
    lroc_report::info($sformatf("deserializer %s a word in crossing %0d", what, n));
    return slips[n];
  endfunction

  // -------------------------------------------------------------------------
  // Traffic
  // -------------------------------------------------------------------------
  // Random hits of both chips and triggers up to crossing to. Returns the
  // last trigger.
  function int traffic(int from, int to, real gap = 20.0, int hits = 4);
    int t;
    int last;
    t    = frame_start(from + latency);
    last = t;
    while (t < to) begin
      if (rng.chance(3, 4)) random_hits(CHIP_A, t - latency, 1 + rng.below(hits));
      if (rng.chance(3, 4)) random_hits(CHIP_B, t - latency, 1 + rng.below(hits));
      void'(trig(t));
      last = t;
      t += rng.exp_gap(gap);
    end
    return last;
  endfunction

  // -------------------------------------------------------------------------
  // Lanes
  // -------------------------------------------------------------------------
  virtual function void on_lanes(int n, bit [127:0] words_a, bit [127:0] words_b);
    last_n = n;

    // B's lane 0 as the link carries it. The zero words of a reset complete
    // the block that the reset cut, whose header was sent, so that block is
    // part of B's stream. The receiver starts again with B's new stream.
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
      check.sent_block(block);
      if (block.is_data() && !b_was_reset) b_parser.take(block);
    end
    while (b_parser.events.size() > 0) b_events.push_back(b_parser.events.pop_front());
    while (foreign_seen < a.merge.foreign.size()) check.foreign_block(a.merge.foreign[foreign_seen++]);
    while (a.neighbors.events.exists(id_of(CHIP_B)) &&
           events_seen < a.neighbors.events[id_of(CHIP_B)].size())
      forwarded_event(a.neighbors.events[id_of(CHIP_B)][events_seen++]);
  endfunction

  static function string event_text(lroc_event_rec ev);
    string s;
    s = {ev.show_header(), " | ", ev.show_trailer()};
    foreach (ev.hits[k]) s = {s, " | ", ev.hits[k].show()};
    foreach (ev.trees[k]) s = {s, " | ", ev.trees[k].show()};
    return s;
  endfunction

  // An event decoded from A's forwarded stream equals the next event of B's
  // own lane, or a later one when a break block came since the last match.
  function void forwarded_event(lroc_event_rec ev);
    string text;
    int    k;
    text = event_text(ev);
    k    = -1;
    foreach (b_events[j])
      if (event_text(b_events[j]) == text) begin
        k = j;
        break;
      end
    if (k < 0) begin
      lroc_report::error($sformatf("event %s decoded from A's forwarded stream was not sent by B",
                                   ev.show_header()));
      return;
    end
    if (k > 0 && a.neighbors.breaks_seen == breaks_at_match && events_matched > 0)
      lroc_report::error($sformatf("%0d events of B missing from A's forwarded stream before %s, without a break block",
                                   k, ev.show_header()));
    events_skipped += k;
    events_matched++;
    breaks_at_match = a.neighbors.breaks_seen;
    for (int j = 0; j <= k; j++) void'(b_events.pop_front());
  endfunction

  // -------------------------------------------------------------------------
  // End of test
  // -------------------------------------------------------------------------
  virtual function void end_reads(int from);
    for (int address = `LROC_REG_CNT_MRG_HDR; address <= `LROC_REG_CNT_MRG_FULL; address++)
      end_list.push_back(address);
    end_list.push_back(`LROC_REG_MERGE);
    super.end_reads(from);
  endfunction

  function int status_read(int chip, int effect, int address = `LROC_REG_STATUS);
    lroc_scoreboard sb;
    sb = env_of(chip).sb;
    foreach (sb.reg_read_at[k])
      if (sb.reg_read_at[k] == effect && sb.reg_address[k] == address) return sb.reg_data[k];
    lroc_report::error($sformatf("chip %s: no read of %h in crossing %0d", chip_name(chip), address,
                                 effect));
    return 0;
  endfunction

  virtual function void final_check();
    check.final_check(last_n);
    if (lock_read >= 0)
      expect_true(status_read(CHIP_A, lock_read) >> `LROC_ST_MERGE_LOCKED & 1,
                  $sformatf("STATUS of A read in crossing %0d shows no lock of the merging input",
                            lock_read));
    for (int chip = 0; chip < 2; chip++)
      expect_true(value_read(chip, `LROC_REG_CHIP_ID) == (id_of(chip) | 1 << `LROC_CHIP_TAGGED),
                  $sformatf("chip %s reads CHIP_ID %h", chip_name(chip),
                            value_read(chip, `LROC_REG_CHIP_ID)));
    expect_true(value_read(CHIP_A, `LROC_REG_MERGE) == 1, "MERGE of A not 1 at the end");
    expect_true(value_read(CHIP_A, `LROC_REG_STATUS) >> `LROC_ST_MERGE_LOCKED & 1,
                "STATUS of A shows no lock at the end");
    expect_true(!(value_read(CHIP_B, `LROC_REG_STATUS) >> `LROC_ST_MERGE_LOCKED & 1),
                "STATUS of B shows a lock of its idle merging input");
    foreach (cnt_lo[address]) begin
      int value;
      value = value_read(CHIP_A, address);
      $display("FIGURES chip=A counter=%h value=%0d expected=%0d..%0d", address, value,
               cnt_lo[address], cnt_hi[address]);
      expect_true(value >= cnt_lo[address] && value <= cnt_hi[address],
                  $sformatf("chip A counter %h reads %0d, expected %0d..%0d", address, value,
                            cnt_lo[address], cnt_hi[address]));
    end
    $display("FIGURES link offset=%0d delay=%0d crossings=%0d", link_offset, link_delay,
             link_crossings());
    $display("FIGURES forwarded blocks=%0d data=%0d monitoring=%0d registers=%0d lumi=%0d skipped=%0d breaks=%0d",
             check.forwarded, check.data_forwarded, check.mon_forwarded, check.reg_forwarded,
             check.lumi_forwarded, check.skipped, check.breaks);
    $display("FIGURES forwarding latency_max=%0d checked=%0d bound=8", check.latency_max,
             check.latency_checked);
    $display("FIGURES forwarded events matched=%0d skipped=%0d discarded=%0d waiting=%0d",
             events_matched, events_skipped, a.neighbors.events_discarded, b_events.size());
    expect_true(events_matched > 0, "no event of B decoded from A's forwarded stream");
    foreach (b_events[k])
      if (b_events[k].trailer_crossing < last_n - 100 &&
          check.forwarding_since(b_events[k].trailer_crossing + check.link)) begin
        lroc_report::error($sformatf("%0d events of B never decoded from A's stream, the first %s",
                                     b_events.size() - k, b_events[k].show_header()));
        break;
      end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Receiver of the merging input after the block lock rules
// -----------------------------------------------------------------------------
// Cuts chip A's merge_i words into blocks, keeps block lock with the counts of
// the lock table and marks the qualified blocks. The direction of a slip of
// the search is not specified, so a slip skips one bit here, and only what
// follows from a locked alignment is used by the tests.
class lroc_rx_cut;
  lroc_block block;
  bit        valid;
  bit        qualified;
endclass

class lroc_merge_rx_model;
  bit            bits[$];
  longint        base        = 0;
  int            next_word   = -1;
  int            skip        = 0;
  bit            locked      = 1'b0;
  int            run         = 0;
  int            valid_run   = 0;
  int            window      = 0;
  int            window_bad  = 0;
  int            headers_bad = 0;
  int            locks       = 0;
  int            losses      = 0;
  lroc_scrambler descrambler;
  lroc_rx_cut    out[$];

  function new();
    descrambler = new;
  endfunction

  // merge_i stream position 32 n + 31 - i for bit i of the word of crossing n
  function void push_word(int n, bit [31:0] word);
    if (next_word < 0) base = 32 * longint'(n);
    else if (n != next_word)
      lroc_report::error($sformatf("receiver model: word of crossing %0d after %0d", n,
                                   next_word - 1));
    next_word = n + 1;
    for (int i = 31; i >= 0; i--) bits.push_back(word[i]);
    forever begin
      if (skip > 0 && bits.size() > 0) begin
        void'(bits.pop_front());
        base++;
        skip--;
      end else if (skip == 0 && bits.size() >= 66) begin
        cut();
      end else begin
        break;
      end
    end
  endfunction

  function void cut();
    lroc_rx_cut c;
    bit [63:0]  line;
    c                = new;
    c.block          = new;
    c.block.header   = {bits[0], bits[1]};
    c.block.position = base;
    c.block.crossing = int'(base / 32);
    for (int i = 0; i < 64; i++) line[63-i] = bits[2+i];
    c.block.payload = descrambler.descramble(line);
    c.valid         = bits[0] != bits[1];
    c.qualified     = c.valid && valid_run >= `LROC_QUALIFY_BLOCKS - 1;
    valid_run       = c.valid ? valid_run + 1 : 0;
    repeat (66) void'(bits.pop_front());
    base += 66;

    // lock search and windows
    if (!locked) begin
      if (c.valid) begin
        run++;
        if (run == 64) begin
          locked     = 1'b1;
          locks++;
          window     = 0;
          window_bad = 0;
        end
      end else begin
        run  = 0;
        skip = 1;
      end
    end else begin
      window++;
      if (!c.valid) begin
        headers_bad++;
        window_bad++;
      end
      if (window_bad == 16) begin
        locked = 1'b0;
        losses++;
        run    = 0;
        skip   = 1;
      end else if (window == 64) begin
        window     = 0;
        window_bad = 0;
      end
    end
    out.push_back(c);
  endfunction
endclass

// -----------------------------------------------------------------------------
// One slip of the deserializer, as the receiver model and chip A saw it
// -----------------------------------------------------------------------------
class lroc_slip_record;
  localparam int WATCH    = 0;
  localparam int CORRUPT  = 1;
  localparam int DONE     = 2;
  localparam int OPEN      = 0;
  localparam int DISTURBED = 1;
  localparam int RESUMED   = 2;

  int     crossing;
  int     kind;
  longint link_old;
  longint link_new;

  // receiver model: corrupted blocks up to the first invalid header
  int     model_state   = WATCH;
  bit     in_gap        = 1'b0;
  string  predicted[$];
  int     idles         = 0;
  int     types         = 0;
  int     owns          = 0;
  int     forwarded     = 0;
  longint invalid_at    = -1;
  bit     gap_open_at_header = 1'b0;

  // forwarded stream of chip A
  int     state         = OPEN;
  string  seen[$];
  bit     pending       = 1'b0;
  int     corrupted     = 0;
  int     breaks        = 0;
  int     type_breaks   = 0;
  int     own_breaks    = 0;
  int     last_causes   = -1;
  int     last_before   = -1;
  int     resume_number = -1;
  int     resume_crossing = -1;

  static function string block_text(lroc_block block);
    return $sformatf("block %b %h", block.header, block.payload);
  endfunction

  static function string break_text(int causes, int dropped);
    return $sformatf("break causes %b dropped %0d", 6'(causes), dropped);
  endfunction

  // string variables, so that Verilator pads neither name
  function string kind_name();
    string name;
    if (kind == LROC_SLIP_DROP) name = "drop";
    else name = "repeat";
    return name;
  endfunction

  function string what();
    string name;
    if (kind == LROC_SLIP_DROP) name = "dropped";
    else name = "repeated";
    return $sformatf("the slip in crossing %0d (word %s)", crossing, name);
  endfunction
endclass
