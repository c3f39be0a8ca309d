// =============================================================================
// lroc_tb_scoreboard.svh : event and register comparison with figures
// =============================================================================

class lroc_scoreboard;
  lroc_model model;
  int        next_event      = 0;
  int        next_read       = 0;
  int        events_checked  = 0;
  int        hits_checked    = 0;
  int        reads_checked   = 0;
  int        vanished_at     = -1;

  // figures in crossings from the last bit of the trigger frame, or of the
  // read-request frame when that came later
  int        first_block_max = -1;
  int        first_idle_max  = -1;
  int        trailer_max     = -1;
  int        prev_trailer    = -1000000;
  bit        check_targets   = 1'b1;
  bit        check_trailer   = 1'b1;
  int        first_target    = 16;
  int        trailer_target  = 80;

  // register blocks (section 7.4)
  int        reg_latency_max = -1;
  int        reg_spaced_max  = -1;
  int        reg_crossings[$];
  int        reg_data[$];
  int        reg_read_at[$];
  int        reg_address[$];
  int        reg_bound       = 40;
  int        reads_dropped   = 0;

  // monitoring blocks (section 7.4), with the status and bunch count the
  // model gives for each recent crossing
  int        mon_age_bound   = 40;
  int        mon_next        = `LROC_REG_CNT_FRAMES;
  int        mon_blocks      = 0;
  int        mon_crossings[$];
  int        mon_addresses[$];
  int        mon_age_max     = -1;
  int        recent_bunch[int];
  int        recent_early[int];
  int        recent_status[int];

  // hit format of the events received (section 6.6)
  bit        format_seen      = 1'b0;
  bit        format_prev      = 1'b0;
  int        format_prev_from = 0;
  int        tree_events      = 0;
  int        tree_records     = 0;
  int        tree_split_rows  = 0;
  // node codes by level (0 left only, 1 right only, 2 both) and other cases
  int        tree_codes[4][3];
  int        tree_one_pixel   = 0;
  int        tree_sixteen     = 0;
  int        tree_longest     = 0;
  int        tree_offset_rows = 0;
  int        tree_repeat_ends = 0;
  int        tree_early_ends  = 0;
  lroc_tree_encoder encoder   = new;

  // received events and register values, kept for the target runs
  bit            keep_events = 1'b0;
  lroc_trigger   kept_triggers[$];
  lroc_event_rec kept_events[$];
  int            read_values[int];

  function new(lroc_model model);
    this.model = model;
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  function void receive(lroc_event_rec got, int n);
    lroc_trigger trig;
    while (next_event < model.emit_queue.size() && model.emit_queue[next_event].may_vanish &&
           n > vanished_at)
      next_event++;
    if (next_event >= model.emit_queue.size()) begin
      lroc_report::error($sformatf("unexpected event %s", got.show_header()));
      return;
    end
    trig = model.emit_queue[next_event++];
    compare(trig, got);
    figures(trig, got);
    trig.trailer_at = got.trailer_crossing;
    if (keep_events) begin
      kept_triggers.push_back(trig);
      kept_events.push_back(got);
    end
    model.event_received(trig, n);
    events_checked++;
  endfunction

  function void compare(lroc_trigger trig, lroc_event_rec got);
    lroc_event_rec exp;
    int            alt_tot[$];
    string         who;
    bit      [5:0] care;
    bit      [2:0] tcare;
    exp  = model.expected(trig, alt_tot);
    who  = $sformatf("event for trigger %0d (tag %0d)", trig.t, trig.tag);
    care = ~trig.hflags_free;

    // header
    if (got.evcnt != exp.evcnt) field(who, "event count", got.evcnt, exp.evcnt);
    if (exp.bcnt >= 0 && got.bcnt != exp.bcnt) field(who, "bunch count", got.bcnt, exp.bcnt);
    if (got.tag != exp.tag) field(who, "tag", got.tag, exp.tag);
    if (got.window != exp.window) field(who, "window", got.window, exp.window);
    check_format(who, trig, got);
    if ((got.hflags & care) != (exp.hflags & care))
      lroc_report::error($sformatf("%s: header flags %b, expected %b (care %b)", who, got.hflags,
                                   exp.hflags, care));

    // controller's own counts (section 5.3: later triggers agree with the controller)
    if (trig.sent != null) begin
      if (!trig.own_count && got.evcnt != (trig.sent.evcnt & 16'hFFFF))
        field(who, "event count against the controller", got.evcnt, trig.sent.evcnt & 16'hFFFF);
      if (got.tag != trig.sent.tag_sent)
        field(who, "tag against the controller", got.tag, trig.sent.tag_sent);
    end

    // hits
    if (got.tree) begin
      compare_tree_hits(who, trig, got, exp, alt_tot);
      check_tree_records(who, trig, got, exp);
    end else if (trig.hits_prefix) begin
      if (got.hits.size() > exp.hits.size())
        field(who, "hit records (at most)", got.hits.size(), exp.hits.size());
    end else if (got.hits.size() != exp.hits.size()) begin
      field(who, "hit records", got.hits.size(), exp.hits.size());
    end
    for (int k = 0; k < got.hits.size() && k < exp.hits.size() && !got.tree; k++) begin
      compare_hit($sformatf("%s hit %0d", who, k), got.hits[k], exp.hits[k], exp.window, alt_tot,
                  k);
      hits_checked++;
    end
    if (lroc_report::verbosity > 1) begin
      foreach (got.hits[k]) lroc_report::info($sformatf("  got %s", got.hits[k].show()));
      foreach (exp.hits[k]) lroc_report::info($sformatf("  exp %s", exp.hits[k].show()));
    end

    // trailer
    tcare = trig.mreset_free ? 3'b101 : 3'b111;
    if (!got.has_trailer) lroc_report::error($sformatf("%s: no trailer", who));
    if (got.t_tag != exp.t_tag) field(who, "trailer tag", got.t_tag, exp.t_tag);
    if (exp.t_bcnt >= 0 && got.t_bcnt != exp.t_bcnt)
      field(who, "trailer bunch count", got.t_bcnt, exp.t_bcnt);
    if (got.t_bcnt != got.bcnt) field(who, "trailer bunch count against header", got.t_bcnt, got.bcnt);
    if (got.t_tag != got.tag) field(who, "trailer tag against header", got.t_tag, got.tag);
    if (got.hit_count != got.hits.size())
      field(who, "trailer hit count against records", got.hit_count, got.hits.size());
    if (!trig.hits_prefix && got.hit_count != exp.hit_count)
      field(who, "trailer hit count", got.hit_count, exp.hit_count);
    if ((got.tflags & tcare) != (exp.tflags & tcare))
      lroc_report::error($sformatf("%s: trailer flags %b, expected %b", who, got.tflags,
                                   exp.tflags));
    if (!trig.hits_prefix && got.tflags[2] && got.trunc_count != exp.trunc_count)
      field(who, "truncated count", got.trunc_count, exp.trunc_count);
    lroc_report::debug($sformatf("checked %s: %s | %0d hits | %s", who, got.show_header(),
                                 got.hits.size(), got.show_trailer()));
  endfunction

  function void compare_hit(string who, lroc_hit_rec got, lroc_hit_rec exp, int window,
                            int alt_tot[$], int k);
    if (got.record < 0 && got.abs_form != exp.abs_form)
      field(who, "absolute form", got.abs_form, exp.abs_form);
    if (got.ccol != exp.ccol) field(who, "core column", got.ccol, exp.ccol);
    if (got.rrow != exp.rrow) field(who, "region row", got.rrow, exp.rrow);
    if (got.rcol != exp.rcol) field(who, "region column", got.rcol, exp.rcol);
    if (got.map != exp.map) field(who, "hit map", got.map, exp.map);
    if (window > 1 && got.offset != exp.offset && got.offset != exp.offset_alt)
      field(who, "window offset", got.offset, exp.offset);
    for (int b = 0; b < 4; b++) begin
      if (!exp.map[b] || !got.map[b]) continue;
      if (got.tot[b] != exp.tot[b] && got.tot[b] != alt_tot[4*k+b])
        field($sformatf("%s pixel %0d", who, b), "ToT", got.tot[b], exp.tot[b]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Format (section 6.6)
  // ---------------------------------------------------------------------------
  // The builder samples FORMAT when it starts the event, which falls between
  // the drain start and the trailer, so a write in that span allows either
  // value. Events change format at one point: a change from one event to the
  // next needs a write after the earlier event could have started.
  function void check_format(string who, lroc_trigger trig, lroc_event_rec got);
    int from;
    int last;
    bit may_region;
    bit may_tree;
    from  = ((trig.drain_start >= 0) ? trig.drain_start : trig.taken_at) - 2;
    last = got.trailer_crossing + 1;
    model.format_range(from, last, may_region, may_tree);
    if (got.tree ? !may_tree : !may_region)
      lroc_report::error($sformatf("%s: %s format, FORMAT was %0d from crossing %0d to %0d", who,
                                   format_name(got.tree), !got.tree, from, last));
    if (format_seen && got.tree != format_prev &&
        !model.format_written(got.tree, format_prev_from, last))
      lroc_report::error($sformatf("%s: %s format after the other, with no write between", who,
                                   format_name(got.tree)));
    format_seen      = 1'b1;
    format_prev      = got.tree;
    format_prev_from = from;
    if (got.tree) tree_events++;
  endfunction

  // ---------------------------------------------------------------------------
  // Tree-format events (section 6.6)
  // ---------------------------------------------------------------------------
  // Records are split by timing, so the region hits are matched one by one:
  // every expected hit exactly once, or a prefix in drain order when a matrix
  // reset closed the event.
  function void compare_tree_hits(string who, lroc_trigger trig, lroc_event_rec got,
                                  lroc_event_rec exp, int alt_tot[$]);
    bit matched[];
    int count;
    matched = new[exp.hits.size()];
    foreach (got.hits[g]) begin
      lroc_hit_rec h;
      int          best;
      h    = got.hits[g];
      best = -1;
      foreach (exp.hits[e]) begin
        lroc_hit_rec x;
        x = exp.hits[e];
        if (matched[e] || x.ccol != h.ccol || x.rrow != h.rrow || x.rcol != h.rcol) continue;
        if (exp.window > 1 && h.offset != x.offset && h.offset != x.offset_alt) continue;
        if (best < 0) best = e;
        if (x.map == h.map) begin
          best = e;
          break;
        end
      end
      if (best < 0) begin
        lroc_report::error($sformatf("%s: hit %s of record %0d not expected", who, h.show(),
                                     h.record));
        continue;
      end
      matched[best] = 1'b1;
      compare_hit($sformatf("%s hit %0d", who, best), h, exp.hits[best], exp.window, alt_tot, best);
      hits_checked++;
    end
    count = trig.hits_prefix ? got.hits.size() : exp.hits.size();
    foreach (exp.hits[e])
      if (!matched[e] && e < count)
        lroc_report::error($sformatf("%s: hit %0d (%s) missing", who, e, exp.hits[e].show()));
  endfunction

  // Fields, the delta rule, order, and row ends where section 6.6 allows them.
  function void check_tree_records(string who, lroc_trigger trig, lroc_event_rec got,
                                   lroc_event_rec exp);
    int first;
    tree_records += got.trees.size();
    foreach (got.trees[i]) begin
      lroc_tree_rec r;
      lroc_tree_rec p;
      string        where;
      r     = got.trees[i];
      where = $sformatf("%s record %0d (%s)", who, i, r.show());
      if (r.ccol >= model.n_col) lroc_report::error({where, ": core column out of range"});
      if (r.rrow >= `LROC_RROWS) lroc_report::error({where, ": region row out of range"});
      if (got.window > 1 && r.offset >= got.window)
        lroc_report::error({where, ": offset outside the window"});
      if (r.bits < `LROC_TREE_REC_MIN || r.bits > (r.abs_form ? `LROC_TREE_REC_MAX : 102))
        lroc_report::error({where, ": length out of range"});
      tally(r);
      if (i == 0) continue;
      p = got.trees[i-1];
      if (r.ccol < p.ccol || (r.ccol == p.ccol && r.rrow < p.rrow))
        lroc_report::error({where, ": out of drain order"});
      if (r.abs_form && r.ccol == p.ccol && r.rrow >= p.rrow && r.rrow - p.rrow <= `LROC_DELTA_MAX)
        lroc_report::error({where, ": absolute form where the delta form applies"});
    end

    // each row of a core column
    first = 0;
    for (int i = 1; i <= got.trees.size(); i++) begin
      if (i < got.trees.size() && got.trees[i].ccol == got.trees[first].ccol &&
          got.trees[i].rrow == got.trees[first].rrow)
        continue;
      check_row(who, got, first, i);
      first = i;
    end
    compare_late_rows(who, trig, got, exp);
  endfunction

  function void tally(lroc_tree_rec r);
    if ($countones(r.leaves) == 1) tree_one_pixel++;
    if (r.leaves == 16'hFFFF) tree_sixteen++;
    if (r.bits == `LROC_TREE_REC_MAX) tree_longest++;
    for (int level = 0; level < 4; level++) begin
      int size;
      size = 16 >> level;
      for (int first = 0; first < 16; first += size) begin
        bit left;
        bit right;
        left  = |((r.leaves >> first) & ((1 << (size / 2)) - 1));
        right = |((r.leaves >> (first + size / 2)) & ((1 << (size / 2)) - 1));
        if (left || right) tree_codes[level][(left && right) ? 2 : int'(right)]++;
      end
    end
  endfunction

  function int tree_codes_seen();
    int codes;
    codes = 0;
    foreach (tree_codes[level, code]) if (tree_codes[level][code] > 0) codes++;
    return codes;
  endfunction

  function string tree_cover();
    return $sformatf({"node_codes=%0d/12 one_pixel=%0d sixteen_pixels=%0d records_110=%0d ",
                      "four_offset_rows=%0d repeat_row_ends=%0d early_row_ends=%0d"},
                     tree_codes_seen(), tree_one_pixel, tree_sixteen, tree_longest,
                     tree_offset_rows, tree_repeat_ends, tree_early_ends);
  endfunction

  // Offsets ascend within the records of one row end, so a record whose
  // offset does not exceed the one before starts another row end. That row
  // end needs a repeated region (a region column in both records of one
  // offset), or must follow records that began in the header's block or the
  // block after it. Every hit after a row end drains after those before it.
  function void check_row(string who, lroc_event_rec got, int first, int last);
    int starts[$];
    for (int i = first; i < last; i++)
      if (i == first || got.trees[i].offset <= got.trees[i-1].offset) starts.push_back(i);
    starts.push_back(last);
    if (starts.size() > 2) tree_split_rows++;
    begin
      bit [3:0] offsets;
      offsets = 0;
      for (int i = first; i < last; i++) offsets[got.trees[i].offset] = 1'b1;
      if (offsets == 4'hF) tree_offset_rows++;
    end
    for (int k = 0; k + 2 < starts.size(); k++) begin
      int    high;
      int    low;
      bit    repeated;
      bit    early;
      string where;
      high     = -1;
      low      = 4;
      repeated = 1'b0;
      for (int i = starts[k]; i < starts[k+1]; i++) begin
        for (int c = 0; c < 4; c++) if (got.trees[i].map(c) != 0 && c > high) high = c;
        for (int j = starts[k+1]; j < starts[k+2]; j++)
          if (got.trees[j].offset == got.trees[i].offset)
            for (int c = 0; c < 4; c++)
              if (got.trees[i].map(c) != 0 && got.trees[j].map(c) != 0) repeated = 1'b1;
      end
      for (int j = starts[k+1]; j < starts[k+2]; j++)
        for (int c = 3; c >= 0; c--) if (got.trees[j].map(c) != 0 && c < low) low = c;
      early = got.trees[starts[k+1]-1].block <= got.header_block + 1;
      where = $sformatf("%s records %0d and %0d (core column %0d, region row %0d)", who,
                        starts[k+1] - 1, starts[k+1], got.trees[first].ccol,
                        got.trees[first].rrow);
      if (repeated) tree_repeat_ends++;
      else if (early) tree_early_ends++;
      if (!repeated && !early)
        lroc_report::error($sformatf(
            "%s: row split with no repeated region, after a record in block %0d (header in %0d)",
            where, got.trees[starts[k+1]-1].block, got.header_block));
      if (high > low)
        lroc_report::error($sformatf("%s: region column %0d after %0d across a row end", where,
                                     low, high));
    end
  endfunction

  // A row whose first record begins after the block that follows the
  // header's has no row end for timing, so it matches the model's records.
  function void compare_late_rows(string who, lroc_trigger trig, lroc_event_rec got,
                                  lroc_event_rec exp);
    lroc_hit_rec taken[$];
    int          count;
    int          first;
    count = trig.hits_prefix ? got.hits.size() : exp.hits.size();
    for (int e = 0; e < count && e < exp.hits.size(); e++) begin
      if (exp.hits[e].offset_alt >= 0) return;
      taken.push_back(exp.hits[e]);
    end
    encoder.records(taken, exp.window);
    first = 0;
    for (int i = 1; i <= got.trees.size(); i++) begin
      lroc_tree_rec want[$];
      if (i < got.trees.size() && got.trees[i].ccol == got.trees[first].ccol &&
          got.trees[i].rrow == got.trees[first].rrow)
        continue;
      if (got.trees[first].block > got.header_block + 1) begin
        foreach (encoder.out[k])
          if (encoder.out[k].ccol == got.trees[first].ccol &&
              encoder.out[k].rrow == got.trees[first].rrow)
            want.push_back(encoder.out[k]);
        if (want.size() != i - first)
          lroc_report::error($sformatf("%s: column %0d row %0d in %0d records, model %0d", who,
                                       got.trees[first].ccol, got.trees[first].rrow, i - first,
                                       want.size()));
        else
          foreach (want[k])
            if (!got.trees[first+k].same_as(want[k]))
              lroc_report::error($sformatf("%s record %0d: %s, model %s", who, first + k,
                                           got.trees[first+k].show(), want[k].show()));
      end
      first = i;
    end
  endfunction

  function void field(string who, string name, longint got, longint exp);
    lroc_report::error($sformatf("%s: %s %0d, expected %0d", who, name, got, exp));
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function void figures(lroc_trigger trig, lroc_event_rec got);
    int first;
    int trailer;
    int frame;
    bit idle;
    trig.first_block = got.first_block_crossing;
    frame   = (trig.request_last > trig.frame_last) ? trig.request_last : trig.frame_last;
    first   = got.first_block_crossing - frame;
    trailer = got.trailer_crossing - frame;
    idle    = prev_trailer < frame;
    if (first > first_block_max) first_block_max = first;
    if (trailer > trailer_max) trailer_max = trailer;
    if (idle && first > first_idle_max) first_idle_max = first;
    prev_trailer = got.trailer_crossing;
    lroc_report::debug($sformatf("figures for trigger %0d: first block %0d, trailer %0d%s", trig.t,
                                 first, trailer, idle ? " (lane idle)" : ""));
    if (check_targets && idle && first > first_target)
      lroc_report::error($sformatf(
          "trigger %0d: first block left %0d crossings after the frame, target %0d", trig.t, first,
          first_target));
    if (check_targets && check_trailer && trailer > trailer_target)
      lroc_report::error($sformatf(
          "trigger %0d: trailer left %0d crossings after the frame, target %0d", trig.t, trailer,
          trailer_target));
  endfunction

  // ---------------------------------------------------------------------------
  // Register blocks
  // ---------------------------------------------------------------------------
  function void service(lroc_service_block block);
    lroc_reg_expect r;
    int             latency;
    if (block.block_type == `LROC_BT_MONITOR) begin
      monitor_block(block);
      return;
    end

    // a read that may have found the queue full is skipped when unanswered
    while (next_read < model.reg_reads.size() && model.reg_reads[next_read].may_drop &&
           model.reg_reads[next_read].address != block.address) begin
      next_read++;
      reads_dropped++;
    end
    if (next_read >= model.reg_reads.size()) begin
      lroc_report::error($sformatf("unexpected register block, address %h data %h", block.address,
                                   block.data));
      return;
    end
    r = model.reg_reads[next_read++];
    reads_checked++;
    reg_crossings.push_back(block.crossing);
    reg_data.push_back(block.data);
    reg_read_at.push_back(r.crossing);
    reg_address.push_back(r.address);
    latency = block.crossing - r.crossing;
    if (latency > reg_latency_max) reg_latency_max = latency;
    if (spaced_reads(next_read - 1) && latency > reg_spaced_max) reg_spaced_max = latency;
    if (!r.may_drop && reg_bound > 0 && latency > reg_bound && spaced_reads(next_read - 1))
      lroc_report::error($sformatf("register block of the read of %h in crossing %0d left %0d crossings later, bound %0d",
                                   r.address, r.crossing, latency, reg_bound));
    read_values[block.address] = block.data;
    if (lroc_lumi::is_lumi_register(r.address))
      model.lumi.read_later(r.address, r.crossing, block.data, block.crossing);
    if (block.address != r.address) begin
      lroc_report::error($sformatf("register block for address %h, expected %h", block.address,
                                   r.address));
      return;
    end
    if (block.chip != r.chip)
      lroc_report::error($sformatf("register block of the read of %h in crossing %0d carries chip ID %0d, expected %0d",
                                   r.address, r.crossing, block.chip, r.chip));
    if ((block.data & r.mask) < (r.lo & r.mask) || (block.data & r.mask) > (r.hi & r.mask))
      lroc_report::error($sformatf("register %h read in crossing %0d: %h, expected %h..%h mask %h",
                                   r.address, r.crossing, block.data, r.lo, r.hi, r.mask));
    else
      lroc_report::debug($sformatf("register %h = %h", r.address, block.data));
  endfunction

  // The bound holds for reads at least 17 crossings apart, so the read and
  // the four before it must be spaced that way.
  function bit spaced_reads(int k);
    for (int j = k - 4; j < k; j++)
      if (j >= 0 && model.reg_reads[j+1].crossing - model.reg_reads[j].crossing < 17) return 1'b0;
    return 1'b1;
  endfunction

  function bit all_received();
    for (int k = next_event; k < model.emit_queue.size(); k++)
      if (!model.emit_queue[k].may_vanish) return 1'b0;
    for (int k = next_read; k < model.reg_reads.size(); k++)
      if (!model.reg_reads[k].may_drop || model.reg_reads[k].crossing + 4 * reg_bound >
          lroc_report::crossing)
        return 1'b0;
    return model.pending.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitoring blocks
  // ---------------------------------------------------------------------------
  function void note_crossing(int n);
    int mask;
    recent_bunch[n] = model.bunch(n);
    model.status_expect(n, recent_status[n], mask);
    if (recent_bunch.exists(n - 2 * mon_age_bound)) begin
      recent_bunch.delete(n - 2 * mon_age_bound);
      recent_status.delete(n - 2 * mon_age_bound);
      recent_early.delete(n - 2 * mon_age_bound);
    end
  endfunction

  // The order of a sample and a BCR or ORBIT write taking effect in the same
  // crossing is not specified, so a block may carry the count from before.
  function void note_early(int n);
    recent_early[n] = model.bunch(n);
  endfunction

  function void restart_monitoring();
    mon_next = `LROC_REG_CNT_FRAMES;
  endfunction

  // The fields come from one crossing, found by its bunch count, no more than
  // mon_age_bound crossings before the block left.
  function void monitor_block(lroc_service_block block);
    int sample;
    int lo;
    int hi;
    int mask;
    int status_mask;
    int status;
    bit unknown;
    mon_blocks++;
    mon_crossings.push_back(block.crossing);
    mon_addresses.push_back(block.address);
    if (model.regs[`LROC_REG_MON_INTERVAL] == 0 && block.crossing > model.mon_written + mon_age_bound)
      lroc_report::error("monitoring block while MON_INTERVAL is 0");
    if (block.address != mon_next)
      lroc_report::error($sformatf("monitoring block for counter %h, expected %h", block.address,
                                   mon_next));
    mon_next = model.monitor_next(block.address);
    sample   = -1;
    unknown  = 1'b0;
    for (int c = block.crossing; c >= block.crossing - mon_age_bound; c--) begin
      if (recent_bunch.exists(c) && recent_bunch[c] < 0) unknown = 1'b1;
      if (recent_bunch.exists(c) && recent_bunch[c] == block.bunch ||
          recent_early.exists(c) && recent_early[c] == block.bunch) begin
        sample = c;
        break;
      end
    end
    if (sample < 0 && unknown) return;
    if (sample < 0) begin
      lroc_report::error($sformatf(
          "monitoring block at crossing %0d: bunch count %0d of no crossing in the last %0d",
          block.crossing, block.bunch, mon_age_bound));
      return;
    end
    if (block.crossing - sample > mon_age_max) mon_age_max = block.crossing - sample;
    model.status_expect(sample, status, status_mask);
    if ((block.status & status_mask) != (recent_status[sample] & status_mask))
      lroc_report::error($sformatf("monitoring block status %h, expected %h mask %h",
                                   block.status, recent_status[sample], status_mask));
    model.counter_expect(block.address, sample, lo, hi, mask);
    if ((block.data & mask) < (lo & mask) || (block.data & mask) > (hi & mask))
      lroc_report::error($sformatf("monitoring block of counter %h sampled in crossing %0d: %0d, expected %0d..%0d",
                                   block.address, sample, block.data, lo, hi));
    lroc_report::debug($sformatf("monitoring block counter %h = %0d, sampled %0d crossings earlier",
                                 block.address, block.data, block.crossing - sample));
  endfunction

  function void final_check();
    model.busy_check_to(lroc_report::crossing);
    $display("FIGURES busy_high=%0d busy_crossings_checked=%0d busy_crossings_open=%0d",
             model.busy_high, model.busy_exact, model.busy_open);
    for (int k = next_event; k < model.emit_queue.size(); k++) begin
      lroc_trigger trig;
      trig = model.emit_queue[k];
      if (!trig.may_vanish)
        lroc_report::error($sformatf("event for trigger %0d (tag %0d) never arrived", trig.t,
                                     trig.tag));
    end
    for (int k = next_read; k < model.reg_reads.size(); k++)
      if (!model.reg_reads[k].may_drop)
        lroc_report::error($sformatf("register read of %h in crossing %0d never answered",
                                     model.reg_reads[k].address, model.reg_reads[k].crossing));
    model.lumi.final_check();
  endfunction
endclass
