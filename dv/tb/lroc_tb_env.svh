// =============================================================================
// lroc_tb_env.svh : testbench environment stepped once per crossing
// =============================================================================

class lroc_reset_plan;
  bit periphery;
  int assert_at;
  int release_at;
  bit short_pulse = 1'b0;
endclass

// Register upset applied by the testbench in the middle of a crossing
class lroc_upset;
  int crossing;
  bit stamp;
  int pixel;
  int delta;
  int address;
  int copies;
  int mask;
endclass

class lroc_env;
  int                n_col;
  lroc_controller    ctrl;
  lroc_frame_monitor monitor;
  lroc_sensor        sensor;
  lroc_model         model;
  lroc_lane_rx       rx[`LROC_LANES];
  lroc_lane_merge    merge;
  lroc_record_parser parser;
  lroc_scoreboard    sb;

  // foreign blocks of lane 0 decoded per chip, fed from merge.foreign
  lroc_tagged_rx     neighbors;
  int                foreign_fed  = 0;

  // pins driven for the current crossing
  bit        [  3:0] cmd_bits;
  bit        [ 31:0] merge_word   = 0;
  bit                rst_per_n;
  bit                rst_bx_n;

  // chip ID taken at the last periphery reset, and the one on the pins
  int                chip_id;
  int                chip_id_pins;

  // tagged strap, taken like the chip ID (+TAGGED=1)
  bit                tagged_format;
  bit                tagged_pins;

  // Shared command line. A follower takes the command bits and sent frames
  // of each crossing from its leader, which steps first. On a shared line a
  // periphery reset leaves the controller's counts alone.
  lroc_env           leader       = null;
  bit                shared_line  = 1'b0;
  lroc_sent_frame    sent_now[$];
  lroc_sent_trigger  inj_now[$];

  // resets
  lroc_reset_plan    resets[$];
  int                per_low_from = 0;
  int                per_end      = 4;
  int                bx_end       = 4;
  bit                per_low      = 1'b1;
  bit                bx_low       = 1'b1;
  int                first_e      = 4;
  bit                short_per    = 1'b0;
  bit                short_bx     = 1'b0;
  lroc_upset         upsets[$];
  lroc_upset         upsets_now[$];

  // bookkeeping
  int                crossing     = -1;
  int                busy_count   = 0;
  bit                busy_now     = 1'b0;
  int                last_action  = 0;
  int                trim_probes[$];
  bit                bcr_sent     = 1'b0;

  // LANES changes (section 7.3): lanes switched on or off settle within a
  // band of crossings after the write
  int                lanes_band_until = -1;
  bit        [  3:0] lanes_settling   = 0;
  int                lane_locks[4];
  longint            blocks_before_change = 0;
  int                lanes_before_change  = 1;

  // receivers joining a lane mid-stream, checked against the lane's own
  lroc_lane_rx       probes[$];
  int                probe_checked[$];
  bit                probe_running[$];
  bit        [ 65:0] lane_log[4][longint];
  bit                keep_lane_log    = 1'b0;

  function new(int n_col, int unsigned seed, int chip_id = -1, int tagged_strap = -1);
    this.n_col = n_col;
    if (chip_id < 0 && !$value$plusargs("CHIP_ID=%d", chip_id)) chip_id = seed % 16;
    if (tagged_strap < 0 && !$value$plusargs("TAGGED=%d", tagged_strap)) tagged_strap = 0;
    this.chip_id       = chip_id & 15;
    chip_id_pins       = this.chip_id;
    tagged_format      = tagged_strap[0];
    tagged_pins        = tagged_format;
    ctrl               = new(seed);
    ctrl.own_id        = this.chip_id;
    ctrl.quiet_until   = LROC_NEVER;
    monitor            = new;
    sensor             = new(n_col, seed);
    model              = new(n_col);
    model.chip_id      = this.chip_id;
    model.chip_id_pins = this.chip_id;
    model.tagged_format = tagged_format;
    model.tagged_pins   = tagged_format;
    merge      = new;
    parser     = new;
    neighbors  = new;
    sb         = new(model);
    take_chip_id();
    foreach (rx[k]) rx[k] = new(k);
    rst_per_n = 1'b0;
    rst_bx_n  = 1'b0;
    model.periphery_reset(0);
    model.matrix_reset(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  // First frame after E at which the decoder is locked (four syncs, section 4.2).
  function int command_ready(int e);
    int slot;
    slot = ctrl.first_slot_from(e);
    return ctrl.slot_first(slot + `LROC_LOCK_SYNCS);
  endfunction

  function void note(int crossing);
    if (crossing > last_action) last_action = crossing;
  endfunction

  // Register write from a crossing on, addressed to chip (-1 the controller's
  // choice). Returns the crossing it takes effect.
  function int write(int address, int data, int from, int chip = -1);
    int effect;
    effect = ctrl.reg_write(address, data, from, chip) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function int read(int address, int from, int chip = -1);
    int effect;
    effect = ctrl.reg_read(address, from, chip) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function int request(int tag, int from, int chip = -1);
    int effect;
    effect = ctrl.read_request(tag, from, chip) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function int clear(int from, int chip = -1);
    int effect;
    effect = ctrl.clear(from, chip) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  // Chip ID on the pins, taken by the chip at the end of the next periphery
  // reset (section 4.5)
  function void strap(int id);
    chip_id_pins       = id & 15;
    model.chip_id_pins = chip_id_pins;
  endfunction

  function void strap_tagged(bit value);
    tagged_pins       = value;
    model.tagged_pins = value;
  endfunction

  // The receivers check every chip ID field, and the tagged format, against
  // the model's register.
  function void take_chip_id();
    chip_id             = model.chip_id;
    tagged_format       = model.tagged_format;
    ctrl.own_id         = chip_id;
    merge.chip_id       = chip_id;
    merge.tagged_format = tagged_format;
    neighbors.own_chip  = chip_id;
    model.lumi.chip_id  = chip_id;
    parser.set_tagged(tagged_format, tagged_format ? chip_id : -1);
  endfunction

  // No foreign command goes out before the decoder can lock after a reset,
  // on this chip's line and on the leader's.
  function void hold_foreign(int earliest);
    if (ctrl.quiet_until < earliest) ctrl.quiet_until = earliest;
    if (leader != null && leader.ctrl.quiet_until < earliest) leader.ctrl.quiet_until = earliest;
  endfunction

  function int bcr(int from);
    int effect;
    effect = ctrl.command(`LROC_CODE_BCR, 0, from) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function int command(bit [3:0] code, bit [9:0] payload, int from);
    int effect;
    effect = ctrl.command(code, payload, from) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function void trigger(int t, int tag_force = -1);
    void'(ctrl.trigger(t, tag_force));
    note(t + 20);
  endfunction

  function void hit(int col, int row, int h, int width);
    sensor.hit(col, row, h, width);
    note(h + width);
  endfunction

  // Pixel configuration write through PIX_ADDR, PIX_DATA and PIX_CMD.
  // Returns the crossing the PIX_CMD write takes effect.
  function int pixel_write(int col, int row, int cfg, int from, int op = `LROC_CFG_WR_PIXEL);
    int pixel;
    int address;
    pixel   = lroc_geom::pixel(col, row);
    address = (lroc_geom::ccol(pixel) << 11) | (lroc_geom::rrow(pixel) << 4) |
        (lroc_geom::rcol(pixel) << 2) | lroc_geom::pix_in_region(pixel);
    void'(write(`LROC_REG_PIX_ADDR, address, from));
    void'(write(`LROC_REG_PIX_DATA, cfg, from));
    return write(`LROC_REG_PIX_CMD, op, from);
  endfunction

  // Standard set-up: BCR, latency and window. Returns the first hit crossing
  // from which hits and their triggers are clear of the latency write.
  function int setup(int latency, int window = 1, int from = -1);
    int start;
    int done;
    start = (from < 0) ? command_ready(first_e) : from;
    done  = start;
    if (!bcr_sent) begin
      done     = bcr(start);
      bcr_sent = 1'b1;
    end
    if (latency != model.regs[`LROC_REG_LATENCY] || from >= 0) begin
      int d;
      d    = write(`LROC_REG_LATENCY, latency, start);
      done = d + 2;
    end
    if (window != 1) done = max2(done, write(`LROC_REG_WINDOW, window - 1, start) + 2);
    return done;
  endfunction

  static function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Drop every planned frame that starts in [from, to).
  function void cancel_frames(int from, int to);
    for (int slot = ctrl.first_slot_from(from); ctrl.slot_first(slot) < to; slot++)
      if (ctrl.plan.exists(slot)) ctrl.plan.delete(slot);
  endfunction

  function void trim_probe(int col, int row);
    trim_probes.push_back(lroc_geom::pixel(col, row));
  endfunction

  // trim_o of a probed pixel, checked away from its configuration writes
  function void check_trim(int n, int pixel, int value);
    int written;
    written = model.pixel_cfg_time(pixel);
    if (n >= written - 1 && n <= written + LROC_CFG_BAND) return;
    if (value != ((model.pixel_cfg(pixel) >> 2) & 5'h1F))
      lroc_report::error($sformatf("trim_o of pixel %0d is %0d, expected %0d", pixel, value,
                                   (model.pixel_cfg(pixel) >> 2) & 5'h1F));
  endfunction

  function void reset_pulse(bit periphery, int assert_at, int release_at);
    lroc_reset_plan plan;
    plan            = new;
    plan.periphery  = periphery;
    plan.assert_at  = assert_at;
    plan.release_at = release_at;
    resets.push_back(plan);
    note(release_at + 2);
  endfunction

  // Pulse on a reset pin that starts and ends inside crossing n
  function void short_reset(bit periphery, int n);
    lroc_reset_plan plan;
    plan             = new;
    plan.periphery   = periphery;
    plan.assert_at   = n;
    plan.release_at  = n;
    plan.short_pulse = 1'b1;
    resets.push_back(plan);
    note(n + 2);
  endfunction

  // Region stamp counter of a pixel's region moved by delta in crossing n
  function void stamp_upset(int n, int col, int row, int delta);
    lroc_upset upset;
    upset          = new;
    upset.crossing = n;
    upset.stamp    = 1'b1;
    upset.pixel    = lroc_geom::pixel(col, row);
    upset.delta    = delta;
    upsets.push_back(upset);
  endfunction

  // Copies (bit 0 a, bit 1 b, bit 2 c) of a voted register flipped by mask
  function void copy_upset(int n, int address, int copies, int mask);
    lroc_upset upset;
    upset          = new;
    upset.crossing = n;
    upset.stamp    = 1'b0;
    upset.address  = address;
    upset.copies   = copies;
    upset.mask     = mask;
    upsets.push_back(upset);
  endfunction

  // Upsets of crossing n, told to the model at its start
  function void take_upsets(int n);
    upsets_now.delete();
    for (int k = 0; k < upsets.size(); k++) begin
      lroc_upset upset;
      upset = upsets[k];
      if (upset.crossing != n) continue;
      upsets_now.push_back(upset);
      upsets.delete(k);
      k--;
      if (upset.stamp) begin
        model.stamp_upset(n, lroc_geom::region(upset.pixel));
        continue;
      end
      model.corrections_modelled = 1'b1;
      model.cnt[`LROC_REG_CNT_CORRECT].add(n);
      if (upset.copies != 3 && upset.copies != 5 && upset.copies != 6) continue;
      if (upset.address == `LROC_REG_CHIP_ID) begin
        int value;
        value = (model.chip_id_reg() ^ upset.mask) & lroc_model::voted_mask(upset.address);
        model.chip_id = value[3:0];
        model.tagged_format = value[`LROC_CHIP_TAGGED];
        take_chip_id();
      end else begin
        model.regs[upset.address] = (model.regs[upset.address] ^ upset.mask) &
            lroc_model::voted_mask(upset.address);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing start: pins for the crossing, model step
  // ---------------------------------------------------------------------------
  function void begin_crossing(int n);
    crossing               = n;
    lroc_report::crossing  = n;
    short_per              = 1'b0;
    short_bx               = 1'b0;

    // reset pins, driven at the edge that starts the crossing
    if (n == 2) begin
      rst_per_n = 1'b1;
      rst_bx_n  = 1'b1;
    end
    if (n == 4) begin
      model.periphery_reset_end(4);
      model.matrix_reset_end(4);
      per_low = 1'b0;
      bx_low  = 1'b0;
      ctrl.quiet_until = 0;
      hold_foreign(command_ready(4) + 16);
    end
    foreach (resets[k]) begin
      if (resets[k].assert_at == n) begin
        if (resets[k].periphery) begin
          rst_per_n = 1'b0;
          per_low   = 1'b1;
          model.periphery_reset(n);
          sb.vanished_at = n;
          if (!shared_line) ctrl.reset_counts();
          hold_foreign(resets[k].release_at + 2 + 100);
          monitor.restart();
          per_low_from = n;
          foreach (rx[l]) rx[l] = new(l);
          parser.drop();
          merge.restart(1);
          sb.restart_monitoring();
        end else begin
          rst_bx_n = 1'b0;
          bx_low   = 1'b1;
          model.matrix_reset(n);
        end
      end
      if (resets[k].release_at == n) begin
        if (resets[k].periphery) rst_per_n = 1'b1;
        else rst_bx_n = 1'b1;
        if (resets[k].short_pulse && resets[k].periphery) short_per = 1'b1;
        if (resets[k].short_pulse && !resets[k].periphery) short_bx = 1'b1;
      end
      if (resets[k].release_at + 2 == n) begin
        if (resets[k].periphery) begin
          per_low = 1'b0;
          model.periphery_reset_end(n);
          take_chip_id();
          hold_foreign(command_ready(n) + 16);
        end else begin
          bx_low = 1'b0;
          model.matrix_reset_end(n);
        end
      end
    end

    // command bits, from the leader on a shared line
    sent_now.delete();
    inj_now.delete();
    if (leader != null) begin
      cmd_bits = leader.cmd_bits;
      foreach (leader.sent_now[k]) sent_now.push_back(leader.sent_now[k]);
      foreach (leader.inj_now[k]) inj_now.push_back(leader.inj_now[k]);
    end else begin
      cmd_bits = ctrl.emit(n, sent_now);
      while (ctrl.inj_sent.size() > 0) inj_now.push_back(ctrl.inj_sent.pop_front());
    end
    foreach (sent_now[k]) model.frame_started(sent_now[k]);
    foreach (inj_now[k]) model.inj_counted[inj_now[k].t] = inj_now[k];
    if (!per_low) begin
      int events_before;
      events_before = monitor.events.size();
      monitor.push(n, cmd_bits);
      for (int k = events_before; k < monitor.events.size(); k++) model.frame_decoded(monitor.events[k]);
      monitor.events.delete();
    end

    sb.note_early(n);
    model.step(n);
    if (model.lanes_changed == n) lanes_change(n);
    sb.note_crossing(n);
    take_upsets(n);
  endfunction

  // A lane switched off or on gets a fresh receiver, and its words are not
  // checked until the change has settled.
  function void lanes_change(int n);
    int now_active;
    now_active = model.active_lanes();
    for (int l = 1; l < `LROC_LANES; l++) begin
      if ((l < merge.n_active) != (l < now_active)) begin
        lane_locks[l] += rx[l].lock_count;
        rx[l] = new(l);
        lanes_settling[l] = 1'b1;
        foreach (probes[k]) if (probes[k].lane == l) probe_running[k] = 1'b0;
      end
    end
    lanes_band_until     = n + LROC_LANES_BAND;
    blocks_before_change = merge.next_k;
    lanes_before_change  = merge.n_active;
    merge.restart(now_active);
  endfunction

  // Starts a receiver on a lane in mid-stream, skip bits into the word.
  function void probe_lane(int lane, int skip);
    lroc_lane_rx probe;
    probe = new(lane, 1'b1, skip);
    probes.push_back(probe);
    probe_checked.push_back(0);
    probe_running.push_back(1'b1);
    keep_lane_log = 1'b1;
  endfunction

  function void check_probes(int l, bit [31:0] w, int n);
    foreach (probes[k]) begin
      if (probes[k].lane != l || !probe_running[k]) continue;
      probes[k].push_word(n, w);
      while (probes[k].out.size() > 0) begin
        lroc_block block;
        block = probes[k].out.pop_front();
        if (block.unsure) continue;
        if (!lane_log[l].exists(block.position)) begin
          lroc_report::error($sformatf("lane %0d mid-stream receiver found a block at bit %0d that the lane receiver did not",
                                       l, block.position));
        end else if (lane_log[l][block.position] != {block.header, block.payload}) begin
          lroc_report::error($sformatf("lane %0d mid-stream receiver decodes %b %h at bit %0d, lane receiver %h",
                                       l, block.header, block.payload, block.position,
                                       lane_log[l][block.position]));
        end
        probe_checked[k]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Middle of the crossing: discriminators, lanes and busy
  // ---------------------------------------------------------------------------
  function void mid_crossing(int n, bit [127:0] lanes, bit busy, ref lroc_disc_change changes[$]);
    lroc_pulse edges[$];
    sensor.step(n, changes, edges);

    // an injection strobe after the middle of crossing n - 1 is a hit of n - 1
    begin
      lroc_pulse late[$];
      while (sensor.inj_edges.size() > 0) begin
        lroc_pulse pulse;
        pulse = sensor.inj_edges.pop_front();
        if (pulse.rise < n) late.push_back(pulse);
        else edges.push_back(pulse);
      end
      if (late.size() > 0) model.hits(n - 1, late);
    end
    model.hits(n, edges);

    // busy_o
    busy_now = busy;
    if (busy) busy_count++;
    ctrl.see_busy(busy);
    model.busy_sample(n, busy);
    if (per_low && busy) lroc_report::error("busy_o high during the periphery reset");

    // lanes
    for (int l = 0; l < `LROC_LANES; l++) begin
      bit [31:0] w;
      w = lanes[32*l+:32];
      if (per_low) begin
        if (w != 0 && n > per_low_from) lroc_report::error($sformatf("lane %0d not zero in reset", l));
        continue;
      end
      if (lanes_settling[l] && n > lanes_band_until) lanes_settling[l] = 1'b0;
      if (l >= model.active_lanes()) begin
        if (w != 0 && !lanes_settling[l])
          lroc_report::error($sformatf("inactive lane %0d sends %h", l, w));
        continue;
      end
      rx[l].push_word(n, w);
      while (rx[l].out.size() > 0) begin
        lroc_block block;
        block = rx[l].out.pop_front();
        if (keep_lane_log) lane_log[l][block.position] = {block.header, block.payload};
        if (l == 0)
          model.lumi.lane0_block(block, !merge.is_foreign(block) && !block.is_data() &&
                                 block.block_type() != `LROC_BT_IDLE);
        merge.take(block);
      end
      if (probes.size() > 0) check_probes(l, w, n);
    end
    while (foreign_fed < merge.foreign.size()) neighbors.take(merge.foreign[foreign_fed++]);
    while (merge.merged.size() > 0) parser.take(merge.merged.pop_front());
    while (merge.services.size() > 0) sb.service(merge.services.pop_front());
    while (merge.lumi_blocks.size() > 0) model.lumi.receive(merge.lumi_blocks.pop_front());
    while (parser.events.size() > 0) sb.receive(parser.events.pop_front(), n);
  endfunction

  function bit quiet();
    return sb.all_received() && parser.open_event == null && model.lumi.all_received() &&
        !model.lumi.reading();
  endfunction
endclass
