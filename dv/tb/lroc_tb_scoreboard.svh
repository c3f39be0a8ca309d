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

  // figures in crossings from the last bit of the trigger frame
  int        first_block_max = -1;
  int        first_idle_max  = -1;
  int        trailer_max     = -1;
  int        prev_trailer    = -1000000;
  bit        check_targets   = 1'b1;
  int        first_target    = 16;
  int        trailer_target  = 80;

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
    if ((got.hflags & care) != (exp.hflags & care))
      lroc_report::error($sformatf("%s: header flags %b, expected %b (care %b)", who, got.hflags,
                                   exp.hflags, care));

    // controller's own counts (section 5.3: later triggers agree with the controller)
    if (trig.sent != null) begin
      if (got.evcnt != (trig.sent.evcnt & 16'hFFFF))
        field(who, "event count against the controller", got.evcnt, trig.sent.evcnt & 16'hFFFF);
      if (got.tag != trig.sent.tag_sent)
        field(who, "tag against the controller", got.tag, trig.sent.tag_sent);
    end

    // hits
    if (trig.hits_prefix) begin
      if (got.hits.size() > exp.hits.size())
        field(who, "hit records (at most)", got.hits.size(), exp.hits.size());
    end else if (got.hits.size() != exp.hits.size()) begin
      field(who, "hit records", got.hits.size(), exp.hits.size());
    end
    for (int k = 0; k < got.hits.size() && k < exp.hits.size(); k++) begin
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
    if (got.abs_form != exp.abs_form) field(who, "absolute form", got.abs_form, exp.abs_form);
    if (got.ccol != exp.ccol) field(who, "core column", got.ccol, exp.ccol);
    if (got.rrow != exp.rrow) field(who, "region row", got.rrow, exp.rrow);
    if (got.rcol != exp.rcol) field(who, "region column", got.rcol, exp.rcol);
    if (got.map != exp.map) field(who, "hit map", got.map, exp.map);
    if (window > 1 && got.offset != exp.offset) field(who, "window offset", got.offset, exp.offset);
    for (int b = 0; b < 4; b++) begin
      if (!exp.map[b] || !got.map[b]) continue;
      if (got.tot[b] != exp.tot[b] && got.tot[b] != alt_tot[4*k+b])
        field($sformatf("%s pixel %0d", who, b), "ToT", got.tot[b], exp.tot[b]);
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
    bit idle;
    first   = got.first_block_crossing - trig.frame_last;
    trailer = got.trailer_crossing - trig.frame_last;
    idle    = prev_trailer < trig.frame_last;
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
    if (check_targets && trailer > trailer_target)
      lroc_report::error($sformatf(
          "trigger %0d: trailer left %0d crossings after the frame, target %0d", trig.t, trailer,
          trailer_target));
  endfunction

  // ---------------------------------------------------------------------------
  // Register blocks
  // ---------------------------------------------------------------------------
  function void service(lroc_service_block block);
    lroc_reg_expect r;
    if (block.block_type == `LROC_BT_MONITOR) begin
      if (model.regs[`LROC_REG_MON_INTERVAL] == 0)
        lroc_report::error("monitoring block while MON_INTERVAL is 0");
      return;
    end
    if (next_read >= model.reg_reads.size()) begin
      lroc_report::error($sformatf("unexpected register block, address %h data %h", block.address,
                                   block.data));
      return;
    end
    r = model.reg_reads[next_read++];
    reads_checked++;
    read_values[block.address] = block.data;
    if (block.address != r.address) begin
      lroc_report::error($sformatf("register block for address %h, expected %h", block.address,
                                   r.address));
      return;
    end
    if ((block.data & r.mask) < (r.lo & r.mask) || (block.data & r.mask) > (r.hi & r.mask))
      lroc_report::error($sformatf("register %h read in crossing %0d: %h, expected %h..%h mask %h",
                                   r.address, r.crossing, block.data, r.lo, r.hi, r.mask));
    else
      lroc_report::debug($sformatf("register %h = %h", r.address, block.data));
  endfunction

  function bit all_received();
    for (int k = next_event; k < model.emit_queue.size(); k++)
      if (!model.emit_queue[k].may_vanish) return 1'b0;
    return next_read >= model.reg_reads.size() && model.pending.size() == 0;
  endfunction

  function void final_check();
    for (int k = next_event; k < model.emit_queue.size(); k++) begin
      lroc_trigger trig;
      trig = model.emit_queue[k];
      if (!trig.may_vanish)
        lroc_report::error($sformatf("event for trigger %0d (tag %0d) never arrived", trig.t,
                                     trig.tag));
    end
    for (int k = next_read; k < model.reg_reads.size(); k++)
      lroc_report::error($sformatf("register read of %h in crossing %0d never answered",
                                   model.reg_reads[k].address, model.reg_reads[k].crossing));
  endfunction
endclass
