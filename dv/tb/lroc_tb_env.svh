// =============================================================================
// lroc_tb_env.svh : testbench environment stepped once per crossing
// =============================================================================

class lroc_reset_plan;
  bit periphery;
  int assert_at;
  int release_at;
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

  // pins driven for the current crossing
  bit        [  3:0] cmd_bits;
  bit                rst_per_n;
  bit                rst_bx_n;

  // resets
  lroc_reset_plan    resets[$];
  int                per_low_from = 0;
  int                per_end      = 4;
  int                bx_end       = 4;
  bit                per_low      = 1'b1;
  bit                bx_low       = 1'b1;
  int                first_e      = 4;

  // bookkeeping
  int                crossing     = -1;
  int                busy_count   = 0;
  bit                busy_now     = 1'b0;
  int                last_action  = 0;
  int                trim_probes[$];
  bit                bcr_sent     = 1'b0;

  function new(int n_col, int unsigned seed);
    this.n_col = n_col;
    ctrl       = new;
    monitor    = new;
    sensor     = new(n_col, seed);
    model      = new(n_col);
    merge      = new;
    parser     = new;
    sb         = new(model);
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

  // register write from a crossing on; returns the crossing it takes effect
  function int write(int address, int data, int from);
    int effect;
    effect = ctrl.reg_write(address, data, from) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
  endfunction

  function int read(int address, int from);
    int effect;
    effect = ctrl.reg_read(address, from) + LROC_CMD_EFFECT;
    note(effect);
    return effect;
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

  // ---------------------------------------------------------------------------
  // Crossing start: pins for the crossing, model step
  // ---------------------------------------------------------------------------
  function void begin_crossing(int n);
    lroc_sent_frame sent[$];
    crossing               = n;
    lroc_report::crossing  = n;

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
    end
    foreach (resets[k]) begin
      if (resets[k].assert_at == n) begin
        if (resets[k].periphery) begin
          rst_per_n = 1'b0;
          per_low   = 1'b1;
          model.periphery_reset(n);
          sb.vanished_at = n;
          ctrl.reset_counts();
          monitor.restart();
          per_low_from = n;
          foreach (rx[l]) rx[l] = new(l);
          parser.open_event = null;
          parser.blocks.delete();
          parser.pos = 0;
          merge.restart(1);
        end else begin
          rst_bx_n = 1'b0;
          bx_low   = 1'b1;
          model.matrix_reset(n);
        end
      end
      if (resets[k].release_at == n) begin
        if (resets[k].periphery) rst_per_n = 1'b1;
        else rst_bx_n = 1'b1;
      end
      if (resets[k].release_at + 2 == n) begin
        if (resets[k].periphery) begin
          per_low = 1'b0;
          model.periphery_reset_end(n);
        end else begin
          bx_low = 1'b0;
          model.matrix_reset_end(n);
        end
      end
    end

    // command bits
    cmd_bits = ctrl.emit(n, sent);
    foreach (sent[k]) model.frame_started(sent[k]);
    if (!per_low) begin
      int events_before;
      events_before = monitor.events.size();
      monitor.push(n, cmd_bits);
      for (int k = events_before; k < monitor.events.size(); k++) model.frame_decoded(monitor.events[k]);
      monitor.events.delete();
    end

    // The LANES write is executed by the model step, so the merge restarts
    // after it, in the crossing the write takes effect.
    model.step(n);
    if (model.lanes_changed == n) merge.restart(model.active_lanes());
  endfunction

  // ---------------------------------------------------------------------------
  // Middle of the crossing: discriminators, lanes and busy
  // ---------------------------------------------------------------------------
  function void mid_crossing(int n, bit [127:0] lanes, bit busy, ref lroc_disc_change changes[$]);
    lroc_pulse edges[$];
    sensor.step(n, changes, edges);
    while (sensor.inj_edges.size() > 0) edges.push_back(sensor.inj_edges.pop_front());
    model.hits(n, edges);

    // busy_o
    busy_now = busy;
    if (busy) busy_count++;
    ctrl.see_busy(busy);
    if (per_low && busy) lroc_report::error("busy_o high during the periphery reset");

    // lanes
    for (int l = 0; l < `LROC_LANES; l++) begin
      bit [31:0] w;
      w = lanes[32*l+:32];
      if (per_low) begin
        if (w != 0 && n > per_low_from) lroc_report::error($sformatf("lane %0d not zero in reset", l));
        continue;
      end
      if (l >= model.active_lanes()) begin
        if (w != 0) lroc_report::error($sformatf("inactive lane %0d sends %h", l, w));
        continue;
      end
      rx[l].push_word(n, w);
      while (rx[l].out.size() > 0) merge.take(rx[l].out.pop_front());
    end
    while (merge.merged.size() > 0) parser.take(merge.merged.pop_front());
    while (merge.services.size() > 0) sb.service(merge.services.pop_front());
    while (parser.events.size() > 0) sb.receive(parser.events.pop_front(), n);
  endfunction

  function bit quiet();
    return sb.all_received() && parser.open_event == null;
  endfunction
endclass
