// =============================================================================
// lroc_tb_model.svh : transaction-level reference model of the chip
// =============================================================================

typedef class lroc_trigger;

// -----------------------------------------------------------------------------
// Timing figures of the specification
// -----------------------------------------------------------------------------
localparam int LROC_RELEASE_DELAY = 5;   // trigger for t released in t + 5
localparam int LROC_CMD_EFFECT    = 5;   // command of frame F takes effect in F + 5
localparam int LROC_TAGBUS_DELAY  = 6;   // tag-bus word of t, offset k, evaluated in t + 6 + k
localparam int LROC_UNSEL_FREE    = 5;   // unselected hit of h frees for hits of h + L + 5
localparam int LROC_MARKER_GAP    = 2;   // next drain two crossings after the last end marker
localparam int LROC_NEVER         = 32'h3FFF_FFFF;
// Allowances where the specification gives no exact crossing
localparam int LROC_DROP_SLACK    = 4;   // a drop reaching the regions
localparam int LROC_CFG_BAND      = 3;   // trim_o following a configuration write
localparam int LROC_COUNT_DELAY   = 8;   // a counted event shows in a register read
localparam int LROC_TRAILER_SLACK = 3;   // trailer handed over before its block leaves
localparam int LROC_BUSY_LAG      = 80;  // busy_o checked this many crossings behind
localparam int LROC_LANES_BAND    = 4;   // lanes follow a LANES write (section 7.3)

// entry states seen by an allocation
localparam int LROC_OCC_FREE      = 0;
localparam int LROC_OCC_BUSY      = 1;
localparam int LROC_OCC_UNSURE    = 2;

// -----------------------------------------------------------------------------
// Region hit as predicted
// -----------------------------------------------------------------------------
class lroc_rhit;
  int          h;
  int          region;
  int          ccol;
  int          rrow;
  int          rcol;
  bit    [3:0] map;
  lroc_pulse   pulse[4];
  int          latency;
  int          entry    = -1;
  bit          stored   = 1'b0;
  lroc_trigger owner;
  int          offset   = 0;
  int          offset_alt = -1;
  bit          dropped  = 1'b0;
  // hit crossing from which the entry is free again, once it is known
  int          free_lo  = 32'h3FFF_FFFF;
  int          free_hi  = 32'h3FFF_FFFF;
  bit          entry_open = 1'b0;
endclass

class lroc_rhit_list;
  lroc_rhit items[$];
endclass

class lroc_region_state;
  lroc_rhit entry[`LROC_ENTRIES];
endclass

// -----------------------------------------------------------------------------
// Counter with the crossings of its increments
// -----------------------------------------------------------------------------
class lroc_counter;
  int possible[$];
  int certain[$];
  int clears[$];

  // counted in a crossing from first to last; the read sees it after a delay
  function void add(int first, int last = -1);
    possible.push_back(first);
    certain.push_back(((last < 0) ? first : last) + LROC_COUNT_DELAY);
  endfunction

  // counted so that a read sees it from crossing n on
  function void add_shown(int n);
    possible.push_back(n);
    certain.push_back(n);
  endfunction

  // counted at most once, from a crossing on, when the test cannot tell
  function void maybe(int first);
    possible.push_back(first);
    certain.push_back(32'h3FFF_FFFF);
  endfunction

  // an increment already added that may no longer happen
  function void relax(int index);
    certain[index] = 32'h3FFF_FFFF;
  endfunction

  function int last_index();
    return possible.size() - 1;
  endfunction

  // A monitoring block can carry a value sampled before the clear, so the
  // increments are kept and counted from the last clear before the sample.
  function void clear(int crossing);
    clears.push_back(crossing);
  endfunction

  function int last_clear(int n);
    int from;
    from = -1000000;
    foreach (clears[k]) if (clears[k] <= n && clears[k] > from) from = clears[k];
    return from;
  endfunction

  // value certainly reached and value possibly reached by a read at crossing n
  function void range(int n, output int lo, output int hi);
    int from;
    from = last_clear(n);
    lo   = 0;
    hi   = 0;
    foreach (possible[k]) begin
      if (possible[k] < from) continue;
      if (certain[k] <= n) lo++;
      if (possible[k] <= n) hi++;
    end
    if (lo > 16'hFFFF) lo = 16'hFFFF;
    if (hi > 16'hFFFF) hi = 16'hFFFF;
  endfunction

  // increments since the last clear
  function int total();
    int from;
    int count;
    from  = (clears.size() > 0) ? clears[$] : -1000000;
    count = 0;
    foreach (possible[k]) if (possible[k] >= from) count++;
    return count;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Trigger and its event
// -----------------------------------------------------------------------------
class lroc_trigger;
  int               id;
  int               t;
  int               frame_first;
  int               frame_last;
  int               frame_tag;
  lroc_sent_trigger sent;
  bit               confirmed   = 1'b0;
  bit               released    = 1'b0;
  bit               accepted    = 1'b0;
  bit               lost        = 1'b0;
  bit               injection   = 1'b0;
  int               tag         = -1;
  longint           evcnt;
  int               bcnt        = -1;
  int               latency;
  int               window;
  int               weff;
  bit        [ 5:0] hflags      = 0;
  bit        [ 5:0] hflags_free = 0;
  int               complete    = -1;
  int               drain_start = -1;
  int               drain_end   = -1;
  int               dropped_at  = -1;
  int               first_block = -1;
  bit               is_complete = 1'b0;
  bit               queued      = 1'b0;
  int               queued_at   = -1;
  int               state       = `LROC_SLOT_FREE;
  int               tagged_at   = -1;
  bit               dropped     = 1'b0;
  lroc_rhit         hits[$];
  int               hit_cap;
  // relaxed expectations around a matrix reset
  bit               mreset      = 1'b0;
  bit               mreset_free = 1'b0;
  bit               hits_prefix = 1'b0;
  bit               received    = 1'b0;
  int               received_at = -1;
  bit               may_vanish  = 1'b0;
  // slot occupancy for busy and reuse (sections 5.4, 5.5, 5.7)
  int               request_last = -1;
  int               taken_at     = -1;
  int               free_lo      = LROC_NEVER;
  int               free_hi      = LROC_NEVER;
  int               trailer_at   = -1;
  int               marker_at    = -1;
  bit               no_timeout   = 1'b0;
  bit               cleared      = 1'b0;
  // event count of the chip's own after a rejoin, until the next ECR
  bit               own_count    = 1'b0;
endclass

// -----------------------------------------------------------------------------
// Expected register read
// -----------------------------------------------------------------------------
class lroc_reg_expect;
  int address;
  int lo;
  int hi;
  int mask;
  int crossing;
  bit may_drop;
  int chip;
endclass

// -----------------------------------------------------------------------------
// Injection pulse as predicted, in clk_per cycles from crossing 0
// -----------------------------------------------------------------------------
class lroc_inj_pulse;
  int first_cycle;
  int cycles;
  int command_at;
endclass

// -----------------------------------------------------------------------------
// Tree records of an event (section 6.6)
// -----------------------------------------------------------------------------
// Region hits in drain order become one record per region row and window
// offset. A row ends at another row and at a hit of a region that the row's
// record of the same offset already holds. The row ends that only the timing
// of the first block causes are not made here.
class lroc_tree_encoder;
  lroc_tree_rec open[4];
  lroc_tree_rec out[$];

  function void records(lroc_hit_rec hits[$], int window);
    int ccol;
    int rrow;
    out.delete();
    foreach (open[o]) open[o] = null;
    ccol = -1;
    rrow = -1;
    foreach (hits[k]) begin
      lroc_hit_rec h;
      h = hits[k];
      if (h.ccol != ccol || h.rrow != rrow || (open[h.offset] != null &&
                                                open[h.offset].map(h.rcol) != 0)) begin
        row_end(window);
        ccol = h.ccol;
        rrow = h.rrow;
      end
      if (open[h.offset] == null) begin
        open[h.offset]        = new;
        open[h.offset].ccol   = h.ccol;
        open[h.offset].rrow   = h.rrow;
        open[h.offset].offset = h.offset;
      end
      for (int b = 0; b < 4; b++) begin
        if (!h.map[b]) continue;
        open[h.offset].leaves[4*h.rcol+b] = 1'b1;
        open[h.offset].tot[4*h.rcol+b]    = h.tot[b];
      end
    end
    row_end(window);
  endfunction

  // records of the row in ascending offset, in the delta form where it applies
  function void row_end(int window);
    for (int o = 0; o < 4; o++) begin
      lroc_tree_rec r;
      bit           q[$];
      r = open[o];
      if (r == null) continue;
      r.abs_form = !(out.size() > 0 && out[$].ccol == r.ccol && r.rrow >= out[$].rrow &&
                     r.rrow - out[$].rrow <= `LROC_DELTA_MAX);
      r.delta    = r.abs_form ? 0 : r.rrow - out[$].rrow;
      lroc_record_codec::tree(q, r, window);
      out.push_back(r);
      open[o] = null;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
class lroc_model;
  int                n_col;

  // registers and configuration
  int                regs[int];
  int                pix_cfg[int];
  int                pix_cfg_time[int];
  int                pix_mask_prev[int];
  int                ccol_cfg[int];
  int                ccol_cfg_time[int];
  int                matrix_cfg      = 7'h40;
  int                matrix_cfg_time = -1000000;
  int                colmask_time    = -1000000;
  int                colmask_prev    = 0;
  int                pix_rdata       = 0;
  bit                pix_rdata_known = 1'b1;
  int                lanes_changed   = -1;
  int                timeout_written = -1;
  int                timeout_before  = 4000;

  // counters of the periphery
  lroc_counter       cnt[int];
  int                tag_counter     = 0;
  longint            event_counter   = 0;
  int                ecr_at          = -1;
  bit                ecr_pending     = 1'b0;
  int                bcr_crossing    = -1;
  int                orbit_written   = 1'b1;
  bit                bunch_error     = 1'b0;
  bit                lost_pending    = 1'b0;

  // chip ID (section 4.5) and the rejoin after a periphery reset (section
  // 4.6). The ID on the pins is taken at the end of each periphery reset.
  int                chip_id         = 0;
  int                chip_id_pins    = 0;

  // tagged blocks (section 12.1), taken with the chip ID. While merge_i stays
  // at zero the merging input never locks and its counters stay 0, and a test
  // that drives it clears merge_quiet.
  bit                tagged_format          = 1'b0;
  bit                tagged_pins     = 1'b0;
  bit                merge_quiet     = 1'b1;
  bit                tags_checked    = 1'b0;
  int                tags_checked_from = LROC_NEVER;
  bit                counts_apart    = 1'b0;

  // resets
  int                stamps_valid    = 0;
  int                latency_write   = -1000000;
  int                per_reset_from  = -1;
  int                bx_reset_from   = -1;
  int                bx_reset_until  = -1;
  bit                in_per_reset    = 1'b0;
  bit                in_bx_reset     = 1'b0;

  // triggers
  int                next_id         = 0;
  lroc_trigger       announced[int];
  lroc_trigger       release_at[int];
  lroc_trigger       slots[`LROC_TAGS];
  lroc_trigger       last_released;
  lroc_trigger       pending[$];
  lroc_trigger       emit_queue[$];
  lroc_trigger       all_triggers[$];
  lroc_trigger       request_queue[$];
  lroc_trigger       slot_holder[`LROC_TAGS];

  // busy_o and the timeout drops
  lroc_trigger       busy_slots[$];
  int                busy_obs[int];
  int                busy_tag[int];
  int                busy_checked    = -1;
  int                busy_exact      = 0;
  int                busy_open       = 0;
  int                busy_high       = 0;
  int                busy_must[int];
  int                busy_may[int];
  int                busy_count_from = 0;
  int                drop_written    = -1000;

  // matrix
  lroc_region_state  regions[int];
  lroc_rhit_list     by_crossing[int];
  int                last_marker     = -1000;
  int                drain_slack     = 0;
  int                hits_seen       = 0;
  int                hits_lost       = 0;
  int                hits_masked     = 0;
  int                hits_freed_by_mask = 0;
  int                region_losses[int];

  // desync (section 8.3): regions upset by the testbench, and the
  // crossings where the desync status is set for sure or may be set
  int                stamp_upset_at[int];
  int                desync_count_at[int];
  int                desync_may_from = 32'h3FFF_FFFF;
  int                desync_sure_from = 32'h3FFF_FFFF;
  int                desync_end_lo   = 32'h3FFF_FFFF;
  int                desync_end_hi   = 32'h3FFF_FFFF;
  bit                corrections_modelled = 1'b0;
  int                clear_met[int];
  // busy_o and column stalls are not predicted; their counters are expected
  // to stay 0 while neither can occur
  bit                busy_possible  = 1'b0;
  bit                stall_possible = 1'b0;

  // register reads, and the crossings of reads that may find the queue full
  lroc_reg_expect    reg_reads[$];
  bit                read_may_drop[int];

  // scheduled effects
  lroc_frame_event   effects[int][$];
  int                lost_triggers   = 0;

  // injection sequencer (sections 8.2 and 5.11)
  int                inj_running_until = -1;
  lroc_inj_pulse     inj_pulses[$];
  lroc_trigger       inj_release_at[int];
  lroc_trigger       inj_announced[int];
  lroc_sent_trigger  inj_counted[int];
  int                inj_ignored     = 0;
  int                inj_started     = 0;
  int                inj_triggers    = 0;
  int                inj_lost        = 0;

  // monitoring blocks (section 7.4)
  int                mon_written     = -1000000;

  // changes of the FORMAT bit (section 6.6), from the reset value 0
  int                format_at[$];
  bit                format_to[$];

  // luminosity counts
  lroc_lumi          lumi;

  function new(int n_col);
    this.n_col = n_col;
    for (int a = 8'h20; a <= 8'h2B; a++) cnt[a] = new;
    for (int c = 0; c < 32; c++) cnt[`LROC_REG_CNT_LOSS0 + c] = new;
    for (int a = `LROC_REG_CNT_MRG_HDR; a <= `LROC_REG_CNT_MRG_FULL; a++) cnt[a] = new;
    cnt[`LROC_REG_CNT_LUMI_EXT] = new;
    lumi = new(cnt[`LROC_REG_CNT_LUMI_EXT]);
    reset_registers();
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  function void reset_registers();
    regs.delete();
    regs[`LROC_REG_LATENCY]      = 400;
    regs[`LROC_REG_WINDOW]       = 0;
    regs[`LROC_REG_MODE]         = 0;
    regs[`LROC_REG_TIMEOUT]      = 4000;
    regs[`LROC_REG_HIT_CAP]      = 1023;
    regs[`LROC_REG_PACK_HOLD]    = 20;
    regs[`LROC_REG_LANES]        = 0;
    regs[`LROC_REG_COLMASK_LO]   = 0;
    regs[`LROC_REG_COLMASK_HI]   = 0;
    regs[`LROC_REG_ORBIT]        = 3564;
    regs[`LROC_REG_INJ_CTRL]     = 0;
    regs[`LROC_REG_INJ_DELAY]    = 0;
    regs[`LROC_REG_INJ_WIDTH]    = 0;
    regs[`LROC_REG_MON_INTERVAL] = 0;
    regs[`LROC_REG_DSY_INTERVAL] = 64;
    regs[`LROC_REG_PIX_ADDR]     = 0;
    regs[`LROC_REG_PIX_DATA]     = 0;
    regs[`LROC_REG_PIX_CMD]      = 0;
    regs[`LROC_REG_LUMI_CTRL]    = 0;
    regs[`LROC_REG_MERGE]        = 0;
  endfunction

  static function int reg_mask(int address);
    case (address)
      `LROC_REG_LATENCY:      return 16'h01FF;
      `LROC_REG_WINDOW:       return 16'h0003;
      `LROC_REG_MODE:         return 16'h0003;
      `LROC_REG_TIMEOUT:      return 16'hFFFF;
      `LROC_REG_HIT_CAP:      return 16'h03FF;
      `LROC_REG_PACK_HOLD:    return 16'h00FF;
      `LROC_REG_LANES:        return 16'h0003;
      `LROC_REG_COLMASK_LO:   return 16'hFFFF;
      `LROC_REG_COLMASK_HI:   return 16'hFFFF;
      `LROC_REG_ORBIT:        return 16'h0FFF;
      `LROC_REG_INJ_CTRL:     return 16'h0001;
      `LROC_REG_INJ_DELAY:    return 16'hF1FF;
      `LROC_REG_INJ_WIDTH:    return 16'h00FF;
      `LROC_REG_MON_INTERVAL: return 16'hFFFF;
      `LROC_REG_DSY_INTERVAL: return 16'hFFFF;
      `LROC_REG_PIX_ADDR:     return 16'hFFFF;
      `LROC_REG_PIX_DATA:     return 16'h007F;
      `LROC_REG_PIX_CMD:      return 16'h0007;
      `LROC_REG_LUMI_CTRL:    return 16'h00F1;
      `LROC_REG_MERGE:        return 16'h0001;
      default:                return 0;
    endcase
  endfunction

  // bits held in the three copies of a voted register
  static function int voted_mask(int address);
    if (address == `LROC_REG_CHIP_ID) return 16'h001F;
    return reg_mask(address);
  endfunction

  // A chip executes an access, read request or clear addressed to its own ID
  // or to 15, and a line-register write only when addressed to 15.
  function bit executes(int chip, int address = -1);
    if (chip != chip_id && chip != `LROC_CHIP_ID_ALL) return 1'b0;
    return address < 0 || !lroc_frame::line_register(address) || chip == `LROC_CHIP_ID_ALL;
  endfunction

  // CHIP_ID as read, the tagged bit above the ID
  function int chip_id_reg();
    return chip_id | (int'(tagged_format) << `LROC_CHIP_TAGGED);
  endfunction

  // FORWARD acts on a tagged chip only (section 12.4)
  function bit forwarding();
    return tagged_format && regs[`LROC_REG_MERGE][`LROC_MERGE_FORWARD];
  endfunction

  function int latency();
    return regs[`LROC_REG_LATENCY];
  endfunction

  function int window();
    return regs[`LROC_REG_WINDOW] + 1;
  endfunction

  function bit request_mode();
    return regs[`LROC_REG_MODE][`LROC_MODE_REQUEST];
  endfunction

  function bit tree_format();
    return regs[`LROC_REG_MODE][`LROC_MODE_TREE];
  endfunction

  function void format_change(int n, bit value);
    format_at.push_back(n);
    format_to.push_back(value);
  endfunction

  // Values that FORMAT takes in crossings from to last
  function void format_range(int from, int last, output bit may_region, output bit may_tree);
    bit value;
    value      = 1'b0;
    may_region = 1'b0;
    may_tree   = 1'b0;
    foreach (format_at[k]) if (format_at[k] <= from) value = format_to[k];
    if (value) may_tree = 1'b1;
    else may_region = 1'b1;
    foreach (format_at[k]) begin
      if (format_at[k] <= from || format_at[k] > last) continue;
      if (format_to[k]) may_tree = 1'b1;
      else may_region = 1'b1;
    end
  endfunction

  // a change to value in from + 1 to last
  function bit format_written(bit value, int from, int last);
    foreach (format_at[k]) if (format_at[k] > from && format_at[k] <= last && format_to[k] == value)
      return 1'b1;
    return 1'b0;
  endfunction

  function int active_lanes();
    return regs[`LROC_REG_LANES] + 1;
  endfunction

  function bit column_masked(int ccol);
    int mask;
    mask = {regs[`LROC_REG_COLMASK_HI][15:0], regs[`LROC_REG_COLMASK_LO][15:0]};
    return mask[ccol];
  endfunction

  // A COLMASK write taking effect in D applies to hits of D - 1 and later
  // (section 8.4), so a hit looks one crossing ahead at decoded writes.
  function bit column_masked_for_hit(int ccol, int h);
    int lo;
    int hi;
    lo = regs[`LROC_REG_COLMASK_LO];
    hi = regs[`LROC_REG_COLMASK_HI];
    if (effects.exists(h + 1)) begin
      lroc_frame_event list[$];
      list = effects[h+1];
      foreach (list[k]) begin
        if (list[k].kind != "write_done" || !executes(list[k].chip, list[k].address)) continue;
        if (list[k].address == `LROC_REG_COLMASK_LO) lo = list[k].data;
        if (list[k].address == `LROC_REG_COLMASK_HI) hi = list[k].data;
      end
    end
    return (ccol < 16) ? lo[ccol] : hi[ccol-16];
  endfunction

  function int bunch(int crossing);
    if (bcr_crossing < 0) return -1;
    return mod_pos(crossing - bcr_crossing, regs[`LROC_REG_ORBIT] & 12'hFFF);
  endfunction

  // ---------------------------------------------------------------------------
  // Pixel configuration (section 8.4)
  // ---------------------------------------------------------------------------
  function int pixel_cfg(int pixel);
    int value;
    int time_of;
    int cc;
    value   = matrix_cfg;
    time_of = matrix_cfg_time;
    cc      = lroc_geom::ccol(pixel);
    if (ccol_cfg.exists(cc) && ccol_cfg_time[cc] > time_of) begin
      value   = ccol_cfg[cc];
      time_of = ccol_cfg_time[cc];
    end
    if (pix_cfg.exists(pixel) && pix_cfg_time[pixel] > time_of) value = pix_cfg[pixel];
    return value;
  endfunction

  function int pixel_cfg_time(int pixel);
    int time_of;
    int cc;
    time_of = matrix_cfg_time;
    cc      = lroc_geom::ccol(pixel);
    if (ccol_cfg.exists(cc) && ccol_cfg_time[cc] > time_of) time_of = ccol_cfg_time[cc];
    if (pix_cfg.exists(pixel) && pix_cfg_time[pixel] > time_of) time_of = pix_cfg_time[pixel];
    return time_of;
  endfunction

  function void pixel_access(int crossing);
    int address;
    int data;
    int pixel;
    address = regs[`LROC_REG_PIX_ADDR];
    data    = regs[`LROC_REG_PIX_DATA] & 7'h7F;
    pixel   = lroc_geom::region_pixel(
        lroc_geom::region_of(address[15:11], address[10:4], address[3:2]), address[1:0]);
    case (regs[`LROC_REG_PIX_CMD] & 3'h7)
      `LROC_CFG_WR_PIXEL: begin
        if (address[15:11] < n_col) begin
          pix_mask_prev[pixel] = pixel_cfg(pixel) & 1;
          pix_cfg[pixel]      = data;
          pix_cfg_time[pixel] = crossing;
        end
      end
      `LROC_CFG_WR_CCOL: begin
        ccol_cfg[address[15:11]]      = data;
        ccol_cfg_time[address[15:11]] = crossing;
      end
      `LROC_CFG_WR_MATRIX: begin
        matrix_cfg      = data;
        matrix_cfg_time = crossing;
      end
      `LROC_CFG_RD_PIXEL: begin
        pix_rdata       = pixel_cfg(pixel);
        pix_rdata_known = 1'b1;
      end
      `LROC_CFG_RD_STAMP: begin
        pix_rdata_known = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // Configuration written in D applies to hits of D and later (section 8.4),
  // and writes of D are applied before the hits of D are seen.
  function int pixel_masked(int pixel, int h);
    return pixel_cfg(pixel) & 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands from the controller and the frame monitor
  // ---------------------------------------------------------------------------
  // Triggers are announced when their frame starts, so the occupancy rules can
  // see them, and confirmed when the monitor finds the frame executable.
  function void frame_started(lroc_sent_frame frame);
    foreach (frame.triggers[k]) begin
      lroc_trigger trig;
      trig             = new;
      trig.id          = next_id++;
      trig.t           = frame.triggers[k].t;
      trig.frame_first = frame.first;
      trig.frame_last  = frame.last;
      trig.frame_tag   = frame.triggers[k].tag_sent;
      trig.sent        = frame.triggers[k];
      announced[trig.t] = trig;
    end
  endfunction

  function void frame_decoded(lroc_frame_event ev);
    int effect;
    effect = ev.first + LROC_CMD_EFFECT;
    if (ev.kind == "trigger") begin
      for (int k = 0; k < 4; k++) begin
        if (ev.frame[11-k]) begin
          int t;
          t = ev.first + k;
          if (!announced.exists(t)) begin
            lroc_report::error($sformatf("model: decoded trigger at %0d was never sent", t));
            continue;
          end
          announced[t].confirmed = 1'b1;
          release_at[t+LROC_RELEASE_DELAY] = announced[t];
        end
      end
      return;
    end
    if (ev.kind == "bad" || ev.kind == "access_aborted" || ev.kind == "unlock") begin
      cnt[`LROC_REG_CNT_FRAMES].add(ev.first + 4);
      return;
    end
    effects[effect].push_back(ev);
  endfunction

  // ---------------------------------------------------------------------------
  // One crossing, at its start
  // ---------------------------------------------------------------------------
  function void step(int n);
    if (in_per_reset) return;

    // commands taking effect
    if (effects.exists(n)) begin
      lroc_frame_event list[$];
      list = effects[n];
      effects.delete(n);
      foreach (list[k]) execute(n, list[k]);
    end

    // trigger release, a command trigger before an injection trigger
    if (release_at.exists(n)) begin
      lroc_trigger command_trigger;
      command_trigger = release_at[n];
      release_at.delete(n);
      release_trigger(n, command_trigger);
      if (inj_release_at.exists(n)) begin
        injection_lost(n, inj_release_at[n], command_trigger);
        inj_release_at.delete(n);
      end
    end else if (inj_release_at.exists(n)) begin
      lroc_trigger inj_trigger;
      inj_trigger = inj_release_at[n];
      inj_release_at.delete(n);
      inj_trigger.frame_tag = tag_counter;
      inj_triggers++;
      if (inj_counted.exists(inj_trigger.t)) inj_trigger.sent = inj_counted[inj_trigger.t];
      release_trigger(n, inj_trigger);
    end

    complete_due(n);
    timeouts(n);
    start_drains(n);
    note_busy(n);
    lumi.step(n);
  endfunction

  // Section 5.5, from the model's slots, which free later than the chip's.
  function void note_busy(int n);
    int used;
    used = 0;
    foreach (slots[tag]) if (slots[tag] != null) used++;
    if (used >= `LROC_BUSY_SLOTS - 2 || slots[tag_counter] != null ||
        slots[(tag_counter+1)%64] != null)
      busy_possible = 1'b1;
  endfunction

  // A column can stall only when more hits wait for the builder than its
  // end-of-column FIFO holds, less a margin.
  function void note_stall();
    int waiting[int];
    foreach (emit_queue[k]) begin
      if (emit_queue[k].received || emit_queue[k].state != `LROC_SLOT_READING) continue;
      foreach (emit_queue[k].hits[j]) begin
        int c;
        c = emit_queue[k].hits[j].ccol;
        waiting[c] = waiting.exists(c) ? waiting[c] + 1 : 1;
        if (waiting[c] > `LROC_EOC_HIT_DEPTH - 32) stall_possible = 1'b1;
      end
    end
  endfunction

  // Windows completing by crossing n. The hits of crossing n - 1 are allocated
  // before the model steps into crossing n, and a drain grant of n frees an
  // entry for them, so completions are also run one crossing early.
  function void complete_due(int n);
    for (int k = 0; k < pending.size(); k++) begin
      if (pending[k].complete >= 0 && pending[k].complete <= n) begin
        complete_window(pending[k].complete, pending[k]);
        pending.delete(k);
        k--;
      end
    end
    start_drains(n);
  endfunction

  function void execute(int n, lroc_frame_event ev);
    case (ev.kind)
      "write_done": if (executes(ev.chip, ev.address)) write_register(n, ev.address, ev.data);
      "reg_read":   if (executes(ev.chip)) read_register(n, ev.address);
      "bcr": begin
        int previous;
        previous = bunch(n - LROC_CMD_EFFECT);
        if (!orbit_written && previous != 0) begin
          bunch_error = 1'b1;
          cnt[`LROC_REG_CNT_BCERR].add(n);
        end
        orbit_written = 1'b0;
        bcr_crossing  = n - LROC_CMD_EFFECT;
        lumi.bcr(n - LROC_CMD_EFFECT);
        stamps_reloaded(n);
      end
      "ecr": begin
        ecr_pending = 1'b1;
        ecr_at      = n;
      end
      "read_request": if (executes(ev.chip)) read_request(n, ev.frame[7:2], ev.last);
      "clear":        if (executes(ev.chip)) clear(n);
      "injection":    injection(n);
      default:        ;
    endcase
  endfunction

  function void write_register(int n, int address, int data);
    int mask;
    int previous;
    if (address == `LROC_REG_CNT_CLEAR) begin
      if (data[0]) begin
        foreach (cnt[a]) cnt[a].clear(n);
        busy_count_from = n;
      end
      return;
    end
    mask = reg_mask(address);
    if (mask == 0) return;
    if (address == `LROC_REG_COLMASK_LO || address == `LROC_REG_COLMASK_HI) begin
      colmask_prev = {regs[`LROC_REG_COLMASK_HI][15:0], regs[`LROC_REG_COLMASK_LO][15:0]};
      colmask_time = n;
    end
    if (address == `LROC_REG_TIMEOUT) begin
      timeout_written = n;
      timeout_before  = regs[address];
    end
    if (address == `LROC_REG_MODE && data[`LROC_MODE_TREE] != tree_format())
      format_change(n, data[`LROC_MODE_TREE]);
    previous      = regs[address];
    regs[address] = data & mask;
    case (address)
      `LROC_REG_DSY_INTERVAL: desync_interval_write(n, previous);
      `LROC_REG_MON_INTERVAL: mon_written = n;
      `LROC_REG_LATENCY: latency_changed(n);
      `LROC_REG_ORBIT: begin
        // the bunch count is unknown until the next BCR (section 5.3)
        orbit_written = 1'b1;
        bcr_crossing  = -1;
        lumi.orbit_write(n, data);
      end
      `LROC_REG_LUMI_CTRL: lumi.ctrl_write(n, data);
      `LROC_REG_LANES:   lanes_changed = n;
      `LROC_REG_PIX_CMD: pixel_access(n);
      `LROC_REG_COLMASK_LO, `LROC_REG_COLMASK_HI: columns_masked(n, colmask_prev);
      default: ;
    endcase
  endfunction

  function void read_register(int n, int address);
    lroc_reg_expect r;
    r          = new;
    r.address  = address;
    r.crossing = n;
    r.may_drop = read_may_drop.exists(n);
    r.chip     = chip_id;
    r.mask     = 16'hFFFF;
    r.lo       = 0;
    r.hi       = 0;
    if (reg_mask(address) != 0) begin
      r.lo = regs[address];
      r.hi = regs[address];
    end else if (address == `LROC_REG_ID) begin
      r.lo = `LROC_CHIP_ID;
      r.hi = `LROC_CHIP_ID;
    end else if (address == `LROC_REG_PIX_RDATA) begin
      r.lo = pix_rdata;
      r.hi = pix_rdata;
      if (!pix_rdata_known) r.mask = 16'hFE00;
    end else if (cnt.exists(address) && address < `LROC_REG_CNT_LOSS0 + n_col) begin
      counter_expect(address, n, r.lo, r.hi, r.mask);
    end else if (address == `LROC_REG_STATUS) begin
      status_expect(n, r.lo, r.mask);
      r.hi = r.lo;
    end else if (address == `LROC_REG_EVCNT_LO) begin
      r.lo = int'(event_counter & 16'hFFFF);
      r.hi = r.lo;
    end else if (address == `LROC_REG_EVCNT_HI) begin
      r.lo = int'((event_counter >> 16) & 16'hFFFF);
      r.hi = r.lo;
    end else if (address == `LROC_REG_BCNT) begin
      r.lo = bunch(n);
      r.hi = r.lo;
      if (r.lo < 0) r.mask = 0;
    end else if (address == `LROC_REG_NEXT_TAG) begin
      r.lo = tag_counter;
      r.hi = tag_counter;
    end else if (address == `LROC_REG_CHIP_ID) begin
      r.lo = chip_id_reg();
      r.hi = r.lo;
    end
    // checked by the luminosity model once its stream has passed the read
    if (lroc_lumi::is_lumi_register(address)) r.mask = 0;
    reg_reads.push_back(r);
  endfunction

  // ---------------------------------------------------------------------------
  // Trigger release (sections 5.3, 5.4)
  // ---------------------------------------------------------------------------
  function void release_trigger(int n, lroc_trigger trig);
    int d;
    trig.released = 1'b1;
    trig.latency  = latency();
    trig.window   = window();
    trig.weff     = trig.window;
    trig.hit_cap  = regs[`LROC_REG_HIT_CAP];
    all_triggers.push_back(trig);

    // event count, with the event-counter reset
    if (ecr_pending && n >= ecr_at) begin
      event_counter = 0;
      ecr_pending   = 1'b0;
      counts_apart  = 1'b0;
    end

    // tag check, except for the first command trigger after a periphery
    // reset, which takes its frame's tag and the current event count
    trig.tag = trig.frame_tag;
    d        = mod_pos(trig.frame_tag - tag_counter, 64);
    if (d >= 32) d -= 64;
    if (!trig.injection && !tags_checked) begin
      d                 = 0;
      tags_checked      = 1'b1;
      tags_checked_from = n + 1;
      if (trig.sent != null && 32'(trig.sent.evcnt) != 32'(event_counter)) counts_apart = 1'b1;
    end
    trig.own_count = counts_apart;
    trig.evcnt     = event_counter + d;
    if (d != 0) begin
      trig.hflags[`LROC_HFLAG_TAG_ERR] = 1'b1;
      cnt[`LROC_REG_CNT_TAGERR].add(n);
    end
    tag_counter   = (trig.tag + 1) % 64;
    event_counter = trig.evcnt + 1;
    trig.bcnt     = bunch(trig.t);
    // headers follow a write to ORBIT at once (section 5.3)
    if (trig.bcnt < 0) trig.bcnt = lumi.bunch(trig.t);

    // slot
    trig.lost = !slot_free_for_release(trig.tag, n);

    // a newer trigger ends the window of an older one, a lost one as well
    if (last_released != null && !last_released.is_complete && last_released.accepted &&
        trig.t < last_released.t + last_released.window) begin
      last_released.weff     = trig.t - last_released.t;
      last_released.complete = last_released.t + LROC_TAGBUS_DELAY + last_released.weff;
    end
    last_released = trig;

    if (trig.lost) begin
      lost_triggers++;
      lost_pending = 1'b1;
      cnt[`LROC_REG_CNT_LOST].add(n);
      lroc_report::debug($sformatf("model: trigger for %0d lost, tag %0d", trig.t, trig.tag));
      return;
    end
    trig.accepted = 1'b1;
    trig.state    = `LROC_SLOT_PENDING;
    trig.taken_at = n;
    slots[trig.tag] = trig;
    slot_holder[trig.tag] = trig;
    busy_slots.push_back(trig);

    // header flags
    if (trig.injection) trig.hflags[`LROC_HFLAG_INJ] = 1'b1;
    if (bunch_error) trig.hflags[`LROC_HFLAG_BC_ERR] = 1'b1;
    if (lost_pending) trig.hflags[`LROC_HFLAG_LOST] = 1'b1;
    bunch_error  = 1'b0;
    lost_pending = 1'b0;
    gap_flag(trig);
    case (desync_status(n))
      1:       trig.hflags[`LROC_HFLAG_DESYNC] = 1'b1;
      2:       trig.hflags_free[`LROC_HFLAG_DESYNC] = 1'b1;
      default: ;
    endcase
    if (in_bx_reset) begin
      trig.mreset = 1'b1;
    end

    trig.complete = trig.t + LROC_TAGBUS_DELAY + trig.weff;
    pending.push_back(trig);

    if (!request_mode()) begin
      trig.queued    = 1'b1;
      trig.queued_at = n;
      request_queue.push_back(trig);
    end
    emit_note(trig);
  endfunction

  // ---------------------------------------------------------------------------
  // Injection sequence (sections 8.2 and 5.11)
  // ---------------------------------------------------------------------------
  // The settings are taken in D. The sequence runs until the pulse has ended
  // and its automatic trigger, if any, has been released.
  function void injection(int n);
    lroc_inj_pulse pulse;
    int            coarse;
    int            fine;
    int            start;
    if (n <= inj_running_until) begin
      inj_ignored++;
      return;
    end
    inj_started++;
    coarse            = regs[`LROC_REG_INJ_DELAY] & 9'h1FF;
    fine              = (regs[`LROC_REG_INJ_DELAY] >> 12) & 4'hF;
    if (fine > 9) fine = 9;
    start             = n + 1 + coarse;
    pulse             = new;
    pulse.first_cycle = `LROC_PHASES * start + fine;
    pulse.cycles      = regs[`LROC_REG_INJ_WIDTH] & 8'hFF;
    pulse.command_at  = n;
    inj_pulses.push_back(pulse);
    inj_running_until = (pulse.first_cycle + pulse.cycles) / `LROC_PHASES;
    if (regs[`LROC_REG_INJ_CTRL][0]) begin
      lroc_trigger trig;
      trig             = new;
      trig.id          = next_id++;
      trig.t           = start + latency();
      trig.injection   = 1'b1;
      trig.frame_first = trig.t;
      trig.frame_last  = trig.t;
      inj_release_at[trig.t+LROC_RELEASE_DELAY] = trig;
      inj_announced[trig.t]                     = trig;
      if (trig.t + LROC_RELEASE_DELAY > inj_running_until)
        inj_running_until = trig.t + LROC_RELEASE_DELAY;
    end
  endfunction

  // An injection trigger that meets a command trigger takes no tag and no
  // event count, and the command trigger of that crossing carries the flag.
  function void injection_lost(int n, lroc_trigger trig, lroc_trigger command_trigger);
    trig.released = 1'b1;
    trig.lost     = 1'b1;
    lost_triggers++;
    inj_lost++;
    cnt[`LROC_REG_CNT_LOST].add(n);
    if (command_trigger.accepted) command_trigger.hflags[`LROC_HFLAG_LOST] = 1'b1;
    else lost_pending = 1'b1;
  endfunction

  function bit inj_enabled(int pixel);
    return (pixel_cfg(pixel) >> `LROC_PIXCFG_INJ) & 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Status and the monitoring sequence (sections 7.4 and 9.2)
  // ---------------------------------------------------------------------------
  // locked, no desync, stamps valid, BCRs checked after the first BCR
  // locked, stamps valid, BCRs checked after the first BCR, and the desync
  // status where the model knows it
  function void status_expect(int n, output int value, output int mask);
    value = orbit_written ? 16'h0009 : 16'h0019;
    mask  = merge_quiet ? 16'h007D : 16'h003D;
    value[`LROC_ST_TAGS_CHECKED] = n >= tags_checked_from;
    case (desync_status(n))
      1:       value[`LROC_ST_DESYNC] = 1'b1;
      2:       mask[`LROC_ST_DESYNC] = 1'b0;
      default: ;
    endcase
  endfunction

  function int monitor_next(int address);
    if (address == `LROC_REG_CNT_TRUNC) return `LROC_REG_CNT_LOSS0;
    if (address == `LROC_REG_CNT_LOSS0 + n_col - 1) return `LROC_REG_CNT_FRAMES;
    return address + 1;
  endfunction

  // counter value a read in crossing n may return, and the bits that are known
  function void counter_expect(int address, int n, output int lo, output int hi, output int mask);
    lo   = 0;
    hi   = 0;
    mask = 16'hFFFF;
    if (cnt.exists(address)) cnt[address].range(n, lo, hi);
    if ((address == `LROC_REG_CNT_STALL && stall_possible) ||
        (address == `LROC_REG_CNT_CORRECT && !corrections_modelled) ||
        (address >= `LROC_REG_CNT_MRG_HDR && address <= `LROC_REG_CNT_MRG_FULL && !merge_quiet))
      mask = 0;
    if (address == `LROC_REG_CNT_BUSY) busy_count_range(n, lo, hi);
  endfunction

  // Section 3.2: the window starts before the reload or the latency write.
  function void gap_flag(lroc_trigger trig);
    int start;
    start = trig.t - trig.latency;
    trig.hflags[`LROC_HFLAG_GAP] = (start < stamps_valid) || (start < latency_write);
  endfunction

  // Emission order is the queue order, so an event joins it when queued.
  function void emit_note(lroc_trigger trig);
    if (trig.queued) emit_queue.push_back(trig);
  endfunction

  // ---------------------------------------------------------------------------
  // Window completion: the hits are tagged (section 5.1)
  // ---------------------------------------------------------------------------
  function void complete_window(int n, lroc_trigger trig);
    int start;
    trig.is_complete = 1'b1;
    trig.tagged_at   = n;
    trig.state       = trig.queued ? `LROC_SLOT_REQUESTED : `LROC_SLOT_TAGGED;
    trig.no_timeout  = (regs[`LROC_REG_TIMEOUT] == 0);
    if (trig.dropped) return;
    start = trig.t - trig.latency;
    for (int h = start; h < start + trig.weff; h++) begin
      if (!by_crossing.exists(h)) continue;
      foreach (by_crossing[h].items[k]) begin
        lroc_rhit rh;
        rh = by_crossing[h].items[k];
        if (!rh.stored || rh.owner != null || rh.dropped) continue;
        if (column_masked(rh.ccol)) continue;
        // stored under a shorter latency, so expired before a LATENCY raise let
        // a trigger reach back to it
        if (rh.latency < trig.latency) continue;
        rh.owner = trig;
        rh.offset = h - start;
        trig.hits.push_back(rh);
      end
    end
    sort_hits(trig);
  endfunction

  // column, region row, region column, entry
  function void sort_hits(lroc_trigger trig);
    trig.hits.sort() with ((item.ccol << 24) | (item.rrow << 12) | (item.rcol << 4) | item.entry);
    for (int k = 1; k < trig.hits.size(); k++)
      if (trig.hits[k].region == trig.hits[k-1].region &&
          (trig.hits[k].entry_open || trig.hits[k-1].entry_open))
        lroc_report::model_undecided($sformatf(
            "two hits of region %0d in the event of trigger %0d, one in an open entry",
            trig.hits[k].region, trig.t));
  endfunction

  // ---------------------------------------------------------------------------
  // Drains (section 5.9), with a range where the start is not pinned
  // ---------------------------------------------------------------------------
  // A drain reaches the regions in the latest of the crossing after its last
  // tag-bus word, the crossing after its read request and the second crossing
  // after the previous event's last end marker. A column with n entries grants them in its first n crossings and
  // writes its marker in the next one.
  function void start_drains(int n);
    while (request_queue.size() > 0 && request_queue[0].is_complete) begin
      lroc_trigger trig;
      int          per_col[int];
      int          longest;
      int          start;
      trig = request_queue.pop_front();
      trig.state = `LROC_SLOT_READING;
      longest    = 0;
      per_col.delete();
      start = trig.complete;
      if (last_marker + LROC_MARKER_GAP > start) start = last_marker + LROC_MARKER_GAP;
      // a request that finds its window complete writes the drain at once
      if (trig.queued_at + 1 > start) start = trig.queued_at + 1;
      foreach (trig.hits[k]) begin
        lroc_rhit rh;
        rh = trig.hits[k];
        if (!per_col.exists(rh.ccol)) per_col[rh.ccol] = 0;
        rh.free_lo = start + per_col[rh.ccol] - 1;
        rh.free_hi = rh.free_lo + drain_slack;
        per_col[rh.ccol]++;
        if (per_col[rh.ccol] > longest) longest = per_col[rh.ccol];
      end
      trig.drain_start = start;
      trig.marker_at   = start + longest;
      last_marker      = start + longest;
      trig.drain_end   = last_marker;
      note_stall();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request mode, timeout and clear (sections 5.6 to 5.8)
  // ---------------------------------------------------------------------------
  function void read_request(int n, int tag, int last = -1);
    lroc_trigger trig;
    trig = slots[tag];
    if (!request_mode() || trig == null || trig.queued || trig.dropped ||
        !(trig.state == `LROC_SLOT_PENDING || trig.state == `LROC_SLOT_TAGGED)) begin
      cnt[`LROC_REG_CNT_REQERR].add(n);
      return;
    end
    trig.queued       = 1'b1;
    trig.queued_at    = n;
    trig.request_last = last;
    if (trig.state == `LROC_SLOT_TAGGED) trig.state = `LROC_SLOT_REQUESTED;
    request_queue.push_back(trig);
    emit_queue.push_back(trig);
  endfunction

  function void timeouts(int n);
    int          limit;
    int          first;
    lroc_trigger head;
    // a TIMEOUT write applies from the crossing after it takes effect
    limit = (n == timeout_written) ? timeout_before : regs[`LROC_REG_TIMEOUT];
    if (limit == 0) return;

    // oldest due slot, one requested in this crossing while Tagged included
    head = null;
    foreach (slots[tag]) begin
      lroc_trigger trig;
      bit          met;
      trig = slots[tag];
      if (trig == null || trig.dropped || trig.no_timeout || !trig.is_complete) continue;
      met = trig.queued && trig.queued_at == n && trig.tagged_at < n;
      if (trig.state != `LROC_SLOT_TAGGED && !met) continue;
      if (trig.queued && !met) continue;
      if (n - trig.tagged_at < limit) continue;
      if (head == null || trig.tagged_at < head.tagged_at ||
          (trig.tagged_at == head.tagged_at && trig.id < head.id))
        head = trig;
    end

    // A request that meets the head takes the crossing, so nothing times out.
    if (head == null || head.queued) return;

    // The drop is written in the crossing of the timeout at the earliest and
    // evaluated in the next; the slot is Free in the one after.
    first           = (drop_written + 1 > n) ? drop_written + 1 : n;
    drop_written    = first;
    head.dropped    = 1'b1;
    head.state      = `LROC_SLOT_DROPPING;
    head.dropped_at = n;
    head.free_lo    = first + 2;
    head.free_hi    = first + 2;
    cnt[`LROC_REG_CNT_TIMEOUT].add(n);
    foreach (head.hits[j]) begin
      head.hits[j].dropped = 1'b1;
      head.hits[j].free_lo = first;
      head.hits[j].free_hi = first;
    end
    slots[head.tag] = null;
  endfunction

  // A drain that reaches the regions in n + 1 or later was written in n at the
  // earliest, so the clear finds its slot Requested and frees it (section 5.4).
  function void clear(int n);
    bit freed_reading;
    freed_reading = 1'b0;
    count_clear_states(n);
    foreach (slots[tag]) begin
      lroc_trigger trig;
      trig = slots[tag];
      if (trig == null) continue;
      if (trig.state == `LROC_SLOT_READING && trig.drain_start > n) begin
        trig.state    = `LROC_SLOT_REQUESTED;
        freed_reading = 1'b1;
      end
      if (trig.state == `LROC_SLOT_PENDING) drop_tagged_part(n, trig);
      if (trig.state == `LROC_SLOT_PENDING || trig.state == `LROC_SLOT_TAGGED ||
          trig.state == `LROC_SLOT_REQUESTED) begin
        trig.dropped = 1'b1;
        trig.state   = `LROC_SLOT_FREE;
        trig.cleared = 1'b1;
        trig.free_lo = n;
        trig.free_hi = n;
        // dropped by the regions in n + 1, so free for hits of n (section 5.2)
        foreach (trig.hits[k]) begin
          trig.hits[k].dropped = 1'b1;
          trig.hits[k].free_lo = n;
          trig.hits[k].free_hi = n;
        end
        if (!trig.is_complete) trig.complete = -1;
        slots[tag] = null;
        foreach (request_queue[q]) if (request_queue[q] == trig) begin
          request_queue.delete(q);
          break;
        end
        foreach (emit_queue[q]) if (emit_queue[q] == trig) begin
          emit_queue.delete(q);
          break;
        end
      end
    end
    for (int k = 0; k < pending.size(); k++) if (pending[k].dropped) begin
      pending.delete(k);
      k--;
    end

    // the next drain follows the last one still running
    if (freed_reading) begin
      last_marker = -1000;
      foreach (emit_queue[k])
        if (!emit_queue[k].dropped && emit_queue[k].drain_end > last_marker)
          last_marker = emit_queue[k].drain_end;
    end
  endfunction

  // A column masked by a write taking effect in n frees its entries in n + 1
  // and grants no hit from then on (section 8.4), so hits of complete windows
  // leave their events unless they were granted by n.
  function void columns_masked(int n, int previous);
    int          now;
    int          newly;
    lroc_trigger shortened[$];
    now   = {regs[`LROC_REG_COLMASK_HI][15:0], regs[`LROC_REG_COLMASK_LO][15:0]};
    newly = now & ~previous;
    if (newly == 0) return;
    foreach (regions[region]) begin
      for (int e = 0; e < `LROC_ENTRIES; e++) begin
        lroc_rhit    rh;
        lroc_trigger owner;
        rh = regions[region].entry[e];
        if (rh == null || rh.dropped || !newly[rh.ccol]) continue;
        owner = rh.owner;
        if (owner != null && owner.drain_start >= 0) begin
          if (rh.free_hi < n) continue;
          if (rh.free_lo < n) begin
            lroc_report::model_undecided($sformatf(
                "column %0d masked in %0d while the hit of %0d in region %0d may be granted",
                rh.ccol, n, rh.h, rh.region));
            continue;
          end
        end
        if (owner != null) begin
          foreach (owner.hits[k]) if (owner.hits[k] == rh) begin
            owner.hits.delete(k);
            break;
          end
          if (owner.drain_start >= 0) shortened.push_back(owner);
          hits_freed_by_mask++;
        end
        rh.dropped = 1'b1;
        rh.free_lo = n;
        rh.free_hi = n;
        regions[region].entry[e] = null;
      end
    end
    foreach (shortened[k]) drain_shortened(shortened[k]);
  endfunction

  // The marker of a drain that lost hits follows its longest column again.
  // A later drain already placed behind the old marker cannot be moved.
  function void drain_shortened(lroc_trigger trig);
    int per_col[int];
    int longest;
    longest = 0;
    foreach (trig.hits[k]) begin
      int c;
      c = trig.hits[k].ccol;
      per_col[c] = per_col.exists(c) ? per_col[c] + 1 : 1;
      if (per_col[c] > longest) longest = per_col[c];
    end
    if (trig.drain_start + longest == trig.drain_end) return;
    if (last_marker != trig.drain_end) begin
      lroc_report::model_undecided($sformatf(
          "the drain of trigger %0d ends early under a later drain", trig.t));
      return;
    end
    trig.marker_at = trig.drain_start + longest;
    trig.drain_end = trig.marker_at;
    last_marker    = trig.marker_at;
  endfunction

  // Slot states that a clear meets, for the tests' coverage
  function void count_clear_states(int n);
    foreach (slots[tag]) begin
      int state;
      if (slots[tag] == null) continue;
      state = slots[tag].state;
      if (state == `LROC_SLOT_READING && slots[tag].drain_start > n) state = `LROC_SLOT_REQUESTED;
      clear_met[state] = clear_met.exists(state) ? clear_met[state] + 1 : 1;
    end
    foreach (all_triggers[k])
      if (all_triggers[k].state == `LROC_SLOT_DROPPING && all_triggers[k].dropped_at == n - 1)
        clear_met[`LROC_SLOT_DROPPING] = clear_met.exists(`LROC_SLOT_DROPPING) ?
            clear_met[`LROC_SLOT_DROPPING] + 1 : 1;
  endfunction

  // Hits of an open window already tagged by its tag-bus words up to crossing
  // n are dropped with the other tagged entries in n + 1.
  function void drop_tagged_part(int n, lroc_trigger trig);
    int start;
    start = trig.t - trig.latency;
    for (int k = 0; k < trig.weff && trig.t + LROC_TAGBUS_DELAY + k <= n; k++) begin
      if (!by_crossing.exists(start + k)) continue;
      foreach (by_crossing[start+k].items[j]) begin
        lroc_rhit rh;
        rh = by_crossing[start+k].items[j];
        if (!rh.stored || rh.owner != null || rh.dropped || column_masked(rh.ccol)) continue;
        rh.dropped = 1'b1;
        rh.free_lo = n;
        rh.free_hi = n;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Region hits (sections 5.2 and 8.1)
  // ---------------------------------------------------------------------------
  function void hits(int n, lroc_pulse edges[$]);
    lroc_rhit by_region[int];
    if (!in_per_reset) complete_due(n + 1);
    foreach (edges[k]) begin
      lroc_pulse pulse;
      int        region;
      int        index;
      int        masked;
      pulse  = edges[k];
      masked = pixel_masked(pulse.pixel, n);
      if (masked == 2) begin
        lroc_report::model_undecided($sformatf("pixel %0d hit at %0d next to its configuration write",
                                               pulse.pixel, n));
        continue;
      end
      if (masked == 1) begin
        hits_masked++;
        continue;
      end
      region = lroc_geom::region(pulse.pixel);
      index  = lroc_geom::pix_in_region(pulse.pixel);
      if (!by_region.exists(region) && by_crossing.exists(n)) begin
        foreach (by_crossing[n].items[j])
          if (by_crossing[n].items[j].region == region) begin
            by_crossing[n].items[j].map[index]   = 1'b1;
            by_crossing[n].items[j].pulse[index] = pulse;
            index = -1;
            break;
          end
        if (index < 0) continue;
      end
      if (!by_region.exists(region)) begin
        lroc_rhit rh;
        rh         = new;
        rh.h       = n;
        rh.region  = region;
        rh.ccol    = lroc_geom::ccol(pulse.pixel);
        rh.rrow    = lroc_geom::rrow(pulse.pixel);
        rh.rcol    = lroc_geom::rcol(pulse.pixel);
        rh.latency = latency();
        by_region[region] = rh;
      end
      by_region[region].map[index]   = 1'b1;
      by_region[region].pulse[index] = pulse;
    end
    foreach (by_region[region]) allocate(n, by_region[region]);
  endfunction

  // An entry that may or may not be free ahead of every free entry leaves the
  // hit's entry open. That is harmless while the region has room and the hit
  // shares no event with another hit of its region, so the hit takes that
  // entry in the model and is marked; otherwise the model cannot decide.
  function void allocate(int n, lroc_rhit rh);
    lroc_region_state state;
    int               first_free;
    int               first_unsure;
    int               unsure;
    int               busy;
    bit               open_entry;
    hits_seen++;
    if (in_bx_reset || in_per_reset || n < stamps_valid || n < latency_write) return;
    if (column_masked_for_hit(rh.ccol, n)) return;
    lumi.count(n);
    if (!regions.exists(rh.region)) regions[rh.region] = new;
    state        = regions[rh.region];
    first_free   = -1;
    first_unsure = -1;
    unsure       = 0;
    busy         = 0;
    open_entry   = 1'b0;
    for (int e = 0; e < `LROC_ENTRIES; e++) begin
      int occ;
      occ = occupancy(state.entry[e], n);
      if (occ == LROC_OCC_FREE) begin
        state.entry[e] = null;
        if (first_free < 0) first_free = e;
      end else begin
        if (state.entry[e].entry_open) open_entry = 1'b1;
        if (occ == LROC_OCC_UNSURE) begin
          unsure++;
          if (first_free < 0 && first_unsure < 0) first_unsure = e;
        end else busy++;
      end
    end
    if (first_unsure >= 0 || (open_entry && busy + unsure >= 4)) begin
      if (first_free < 0 || busy + unsure > 3) begin
        lroc_report::model_undecided($sformatf(
            "an entry of region %0d may or may not be free for the hit of %0d, with %0d busy and %0d unsure",
            rh.region, n, busy, unsure));
        return;
      end
      if (first_unsure >= 0) begin
        first_free    = first_unsure;
        rh.entry_open = 1'b1;
      end
    end
    if (first_free == -1) begin
      hits_lost++;
      count_loss(n, rh);
      lroc_report::debug($sformatf("model: region %0d loses the hit of %0d", rh.region, n));
      return;
    end
    rh.entry = first_free;
    rh.stored = 1'b1;
    state.entry[first_free] = rh;
    if (!by_crossing.exists(n)) by_crossing[n] = new;
    by_crossing[n].items.push_back(rh);
  endfunction

  // Every region loss, also tallied by region for the stress runs.
  function void count_loss(int n, lroc_rhit rh);
    cnt[`LROC_REG_CNT_LOSS0+rh.ccol].add(n);
    region_losses[rh.region] = region_losses.exists(rh.region) ? region_losses[rh.region] + 1 : 1;
  endfunction

  // State of an entry for an allocation in hit crossing n.
  function int occupancy(lroc_rhit rh, int n);
    int coverage;
    if (rh == null) return LROC_OCC_FREE;
    if (rh.owner != null || rh.dropped) begin
      if (n >= rh.free_hi) return LROC_OCC_FREE;
      if (n < rh.free_lo) return LROC_OCC_BUSY;
      return LROC_OCC_UNSURE;
    end
    if (n < rh.h + rh.latency + LROC_UNSEL_FREE) return LROC_OCC_BUSY;
    coverage = covered(rh);
    if (coverage == 0) return LROC_OCC_FREE;
    if (coverage == 1) return LROC_OCC_BUSY;
    return LROC_OCC_UNSURE;
  endfunction

  // 0 no trigger selects the hit, 1 one will, 2 cannot tell yet
  function int covered(lroc_rhit rh);
    int result;
    result = 0;
    for (int t = rh.h + rh.latency - 3; t <= rh.h + rh.latency; t++) begin
      lroc_trigger trig;
      int          width;
      if (announced.exists(t)) trig = announced[t];
      else if (inj_announced.exists(t)) trig = inj_announced[t];
      else continue;
      if (trig.lost || trig.dropped) continue;
      width = trig.released ? trig.weff : window();
      if (!trig.released) begin
        for (int u = t + 1; u < t + width; u++) if (announced.exists(u)) begin
          width = u - t;
          break;
        end
      end
      if (rh.h >= t - rh.latency && rh.h < t - rh.latency + width) begin
        if (trig.released && trig.accepted) return 1;
        if (!trig.released) result = 1;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stamp reloads (section 8.3): untagged entries are freed and counted
  // ---------------------------------------------------------------------------
  // A LATENCY write works like a stamp reload of every region that reaches the
  // regions in D + 1 (sections 3.2 and 8.3). Hits of D and later are stored
  // with the new latency.
  function void latency_changed(int n);
    latency_write = n;
    foreach (regions[region]) reload_region(n, region, 1'b1);
  endfunction

  // Reload of a region whose stamp changes, in effect in n and reaching the
  // regions in n + 1. Every untagged entry still held is freed and counted,
  // the hit of n - 1 (allocated in n + 1) included, except the entry that
  // expires in n + 1, by the new latency after a LATENCY write.
  function void reload_region(int n, int region, bit latency_write = 1'b0);
    if (!regions.exists(region)) return;
    for (int e = 0; e < `LROC_ENTRIES; e++) begin
      lroc_rhit rh;
      int       expiry;
      rh = regions[region].entry[e];
      if (rh == null || rh.owner != null || rh.dropped) continue;
      expiry = rh.h + rh.latency + LROC_TAGBUS_DELAY;
      if (expiry <= n) begin
        regions[region].entry[e] = null;
        continue;
      end
      if (covered(rh) != 0 && rh.h < n - 1)
        lroc_report::model_undecided("stamps reloaded while a trigger may select a stored hit");
      rh.dropped = 1'b1;
      rh.stored  = 1'b0;
      regions[region].entry[e] = null;
      // the regions expire by the new latency from the reload crossing on
      if (latency_write) expiry = rh.h + latency() + LROC_TAGBUS_DELAY;
      if (expiry == n + 1) continue;
      count_loss(n, rh);
      lroc_report::debug($sformatf("model: reload in %0d frees the hit of %0d in region %0d",
                                   n + 1, rh.h, region));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Desync (section 8.3)
  // ---------------------------------------------------------------------------
  // The testbench moved the stamp counter of one region in crossing n. The
  // check order over the regions is free, so the mismatch is found somewhere
  // within one sweep of every region, and a second check of the region may
  // follow one sweep after the first.
  function int stamp_sweep();
    int interval;
    // a check takes three crossings, so intervals of 1 and 2 give 3 and 4
    interval = regs[`LROC_REG_DSY_INTERVAL];
    if (interval == 1) interval = 3;
    if (interval == 2) interval = 4;
    return n_col * `LROC_REGIONS * interval + LROC_COUNT_DELAY;
  endfunction

  function void stamp_upset(int n, int region);
    stamp_upset_at[region] = n;
    if (regs[`LROC_REG_DSY_INTERVAL] != 0) desync_checks_start(n, region);
  endfunction

  // The first check of an upset region falls within one sweep from n
  function void desync_checks_start(int n, int region);
    stamp_upset_at[region]  = n;
    cnt[`LROC_REG_CNT_DESYNC].add(n, n + stamp_sweep());
    desync_count_at[region] = cnt[`LROC_REG_CNT_DESYNC].last_index();
    if (n < desync_may_from || desync_end_hi < n) desync_may_from = n;
    desync_sure_from = n + stamp_sweep();
    desync_end_lo    = 32'h3FFF_FFFF;
    desync_end_hi    = 32'h3FFF_FFFF;
  endfunction

  // Checks switched on or off while a region is out of step
  function void desync_interval_write(int n, int previous);
    if (previous == 0 && regs[`LROC_REG_DSY_INTERVAL] != 0) begin
      foreach (stamp_upset_at[region])
        if (!desync_count_at.exists(region)) desync_checks_start(n, region);
    end else if (previous != 0 && regs[`LROC_REG_DSY_INTERVAL] == 0) begin
      foreach (desync_count_at[region])
        if (n < stamp_upset_at[region] + stamp_sweep())
          lroc_report::model_undecided(
              "stamp checks switched off before an upset region was checked");
    end
  endfunction

  // Every reload brings the upset regions back in step. A region reloaded
  // before the checks have surely reached it may never be counted, and the
  // desync status is then never sure. The status ends one effective latency
  // after the reload reaches the regions.
  function void stamps_reloaded(int n);
    if (stamp_upset_at.size() == 0) return;
    foreach (stamp_upset_at[region]) begin
      int sweep;
      sweep = stamp_sweep() - LROC_COUNT_DELAY;
      if (desync_count_at.exists(region)) begin
        if (n < stamp_upset_at[region] + stamp_sweep()) begin
          cnt[`LROC_REG_CNT_DESYNC].relax(desync_count_at[region]);
          if (n < desync_sure_from) desync_sure_from = 32'h3FFF_FFFF;
        end
        for (int check = stamp_upset_at[region] + sweep; check < n; check += sweep)
          cnt[`LROC_REG_CNT_DESYNC].maybe(check);
      end
      reload_region(n, region);
    end
    stamp_upset_at.delete();
    desync_count_at.delete();
    desync_end_lo = n + 1 + latency() + `LROC_LAT_OFFSET - 2;
    desync_end_hi = n + 1 + latency() + `LROC_LAT_OFFSET + 2;
  endfunction

  // 0 clear, 1 set, 2 either
  function int desync_status(int n);
    if (n < desync_may_from || n > desync_end_hi) return 0;
    if (n >= desync_sure_from && n < desync_end_lo) return 1;
    return 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Resets (section 3.2)
  // ---------------------------------------------------------------------------
  function void periphery_reset(int n);
    lumi.periphery_reset(n);
    in_per_reset   = 1'b1;
    per_reset_from = n;
    if (tree_format()) format_change(n, 1'b0);
    reset_registers();
    foreach (cnt[a]) cnt[a].clear(n);
    busy_count_from = n;
    tag_counter   = 0;
    event_counter = 0;
    ecr_pending   = 1'b0;
    tags_checked  = 1'b0;
    counts_apart  = 1'b0;
    tags_checked_from = LROC_NEVER;
    bcr_crossing  = -1;
    orbit_written = 1'b1;
    bunch_error   = 1'b0;
    lost_pending  = 1'b0;
    last_released = null;
    latency_write = -1000000;
    colmask_prev  = 0;
    stamp_upset_at.delete();
    desync_count_at.delete();
    desync_may_from  = 32'h3FFF_FFFF;
    desync_sure_from = 32'h3FFF_FFFF;
    desync_end_lo    = 32'h3FFF_FFFF;
    desync_end_hi    = 32'h3FFF_FFFF;
    // events not yet received are lost without a trailer
    foreach (emit_queue[k]) if (!emit_queue[k].received) emit_queue[k].may_vanish = 1'b1;
    foreach (slots[k]) slots[k] = null;
    foreach (busy_slots[k]) begin
      if (busy_slots[k].free_hi > n) busy_slots[k].free_hi = n;
      if (busy_slots[k].free_lo > n) busy_slots[k].free_lo = n;
    end
    foreach (slot_holder[k]) slot_holder[k] = null;
    drop_written = -1000;
    pending.delete();
    request_queue.delete();
    announced.delete();
    release_at.delete();
    effects.delete();
    inj_running_until = -1;
    inj_pulses.delete();
    inj_release_at.delete();
    inj_announced.delete();
    drop_all_entries(n);
  endfunction

  function void periphery_reset_end(int e);
    in_per_reset  = 1'b0;
    chip_id       = chip_id_pins;
    tagged_format        = tagged_pins;
    stamps_valid  = e;
    bcr_crossing  = e;
    orbit_written = 1'b1;
    lumi.periphery_reset_end(e);
  endfunction

  function void matrix_reset(int n);
    lumi.matrix_reset(n);
    in_bx_reset   = 1'b1;
    bx_reset_from = n;
    // a trigger released during the reset has its window before E
    stamps_valid  = 32'h3FFF_FFFF;
    matrix_cfg      = 7'h40;
    matrix_cfg_time = n;
    ccol_cfg.delete();
    pix_cfg.delete();
    pix_cfg_time.delete();
    pix_mask_prev.delete();
    ccol_cfg_time.delete();
    drop_all_entries(n);
    // Every event in the table gets the flag and may lose hits. An event being
    // read may already have handed its trailer over, so it may come either way.
    foreach (slots[k]) begin
      if (slots[k] != null && !slots[k].received) begin
        slots[k].mreset      = 1'b1;
        slots[k].hits_prefix = 1'b1;
        if (slots[k].state == `LROC_SLOT_READING) slots[k].mreset_free = 1'b1;
      end
    end
    foreach (emit_queue[k]) begin
      if (!emit_queue[k].received && !emit_queue[k].mreset) begin
        emit_queue[k].mreset_free = 1'b1;
        emit_queue[k].hits_prefix = 1'b1;
      end
    end
  endfunction

  function void matrix_reset_end(int e);
    in_bx_reset    = 1'b0;
    bx_reset_until = e;
    stamps_valid   = e;
    lumi.matrix_reset_end(e);
  endfunction

  function void drop_all_entries(int n);
    foreach (regions[region]) begin
      for (int e = 0; e < `LROC_ENTRIES; e++) begin
        if (regions[region].entry[e] != null) regions[region].entry[e].dropped = 1'b1;
        regions[region].entry[e] = null;
      end
    end
    foreach (by_crossing[h]) foreach (by_crossing[h].items[k]) by_crossing[h].items[k].dropped = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected ToT (sections 6.3 and 8.1)
  // ---------------------------------------------------------------------------
  // A pulse from h to h + k reports k, and 15 when k is 15 or more or when
  // the pixel is still high as its entry expires (k >= L + 4).
  function int tot_code(lroc_rhit rh, int index, output int alt);
    int length;
    length = rh.pulse[index].length();
    alt    = -1;
    if (length >= 15 || length >= rh.latency + `LROC_LAT_OFFSET) return 15;
    return length;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected event
  // ---------------------------------------------------------------------------
  function lroc_event_rec expected(lroc_trigger trig, output int alt_tot[$]);
    lroc_event_rec ev;
    int            sent;
    int            prev_ccol;
    int            prev_rrow;
    ev        = new;
    ev.evcnt  = int'(trig.evcnt & 16'hFFFF);
    ev.bcnt   = trig.bcnt;
    ev.tag    = trig.tag;
    ev.window = trig.weff;
    ev.hflags = trig.hflags;
    sent      = trig.hits.size();
    if (sent > trig.hit_cap) sent = trig.hit_cap;
    prev_ccol = -1;
    prev_rrow = -1;
    alt_tot.delete();
    for (int k = 0; k < sent; k++) begin
      lroc_rhit    rh;
      lroc_hit_rec hr;
      rh          = trig.hits[k];
      hr          = new;
      hr.ccol     = rh.ccol;
      hr.rrow     = rh.rrow;
      hr.rcol     = rh.rcol;
      hr.map      = rh.map;
      hr.offset   = rh.offset;
      hr.offset_alt = rh.offset_alt;
      hr.abs_form = !(rh.ccol == prev_ccol && rh.rrow - prev_rrow >= 0 &&
                      rh.rrow - prev_rrow <= `LROC_DELTA_MAX);
      hr.delta    = hr.abs_form ? 0 : rh.rrow - prev_rrow;
      for (int b = 0; b < 4; b++) begin
        int alt;
        alt = -1;
        hr.tot[b] = rh.map[b] ? tot_code(rh, b, alt) : 0;
        alt_tot.push_back(alt);
      end
      prev_ccol = rh.ccol;
      prev_rrow = rh.rrow;
      ev.hits.push_back(hr);
    end
    ev.has_trailer = 1'b1;
    ev.t_tag       = trig.tag;
    ev.t_bcnt      = trig.bcnt;
    ev.hit_count   = sent;
    ev.tflags      = 0;
    if (trig.hits.size() > sent) begin
      ev.tflags[2]   = 1'b1;
      ev.trunc_count = trig.hits.size() - sent;
      if (ev.trunc_count > 16'hFFFF) ev.trunc_count = 16'hFFFF;
    end
    ev.tflags[1] = trig.mreset;
    return ev;
  endfunction

  // The chip frees the slot after handing the trailer over.
  function void event_received(lroc_trigger trig, int n);
    trig.received    = 1'b1;
    trig.received_at = n;
    trig.state       = `LROC_SLOT_FREE;
    if (trig.trailer_at >= 0 && trig.free_hi == LROC_NEVER)
      trig.free_hi = trig.trailer_at + LROC_TRAILER_SLACK;
    if (slots[trig.tag] == trig) slots[trig.tag] = null;
    if (trig.hits.size() > trig.hit_cap) cnt[`LROC_REG_CNT_TRUNC].add(trig.t, n);
  endfunction
  // ---------------------------------------------------------------------------
  // Slot occupancy and busy_o (sections 5.4, 5.5)
  // ---------------------------------------------------------------------------
  // A slot that becomes Free in crossing m is known only as a range of m. An
  // event read out frees its slot after its window, its request and its last
  // end marker, and no later than the trailer's block leaving the lane.
  function int slot_free_lo(lroc_trigger trig);
    int from;
    if (trig.free_lo != LROC_NEVER) return trig.free_lo;
    if (!trig.queued || !trig.is_complete || trig.dropped) return LROC_NEVER;
    from = (trig.queued_at > trig.tagged_at) ? trig.queued_at : trig.tagged_at;
    if (trig.marker_at > from) from = trig.marker_at;
    return from + 1;
  endfunction

  function int slot_free_hi(lroc_trigger trig);
    return trig.free_hi;
  endfunction

  // A trigger released in n finds the slot Free when it became Free in n - 1
  // or earlier. A slot freed by a clear in n is Free for a release in n,
  // because the clear is executed first.
  function bit slot_free_for_release(int tag, int n);
    lroc_trigger holder;
    holder = slot_holder[tag];
    if (holder == null) return 1'b1;
    if (holder.cleared) return 1'b1;
    if (slot_free_hi(holder) < n) return 1'b1;
    if (slot_free_lo(holder) >= n) return 1'b0;
    lroc_report::model_undecided($sformatf("slot %0d frees near the release of a trigger in %0d",
                                           tag, n));
    return 1'b1;
  endfunction

  // Busy in crossing s + 1 from the slots at the end of s: must is certain,
  // may is possible.
  function void busy_bounds(int s, output bit must, output bit may);
    bit [`LROC_TAGS-1:0] must_tag;
    bit [`LROC_TAGS-1:0] may_tag;
    int                  next;
    int                  must_count;
    int                  may_count;
    must_tag = 0;
    may_tag  = 0;
    foreach (busy_slots[k]) begin
      lroc_trigger trig;
      trig = busy_slots[k];
      if (trig.taken_at > s) continue;
      if (s < slot_free_lo(trig)) must_tag[trig.tag] = 1'b1;
      if (s < slot_free_hi(trig)) may_tag[trig.tag] = 1'b1;
    end
    must_count = $countones(must_tag);
    may_count  = $countones(may_tag);
    next       = busy_tag[s];
    must = must_count >= `LROC_BUSY_SLOTS || must_tag[next] || must_tag[(next+1)%`LROC_TAGS];
    may  = may_count >= `LROC_BUSY_SLOTS || may_tag[next] || may_tag[(next+1)%`LROC_TAGS];
  endfunction

  // busy_o of crossing n, with the tag counter at the end of n; checked
  // LROC_BUSY_LAG crossings later, when the trailers around it have arrived
  function void busy_sample(int n, bit busy);
    busy_tag[n] = tag_counter;
    busy_obs[n] = in_per_reset ? -1 : int'(busy);
    if (busy) busy_high++;
    if (n - LROC_BUSY_LAG > busy_checked) busy_check_to(n - LROC_BUSY_LAG);
  endfunction

  function void busy_check_to(int last);
    for (int c = busy_checked + 1; c <= last; c++) begin
      bit must;
      bit may;
      busy_checked = c;
      if (!busy_obs.exists(c) || !busy_tag.exists(c - 1) || busy_obs[c] < 0 ||
          busy_obs[c-1] < 0)
        continue;
      busy_bounds(c - 1, must, may);
      busy_must[c] = must;
      busy_may[c]  = may;
      if (must != may) begin
        busy_open++;
        continue;
      end
      busy_exact++;
      if (busy_obs[c] != int'(must))
        lroc_report::error($sformatf("busy_o in crossing %0d is %0d, expected %0d", c, busy_obs[c],
                                     must));
    end
    for (int k = 0; k < busy_slots.size(); k++) begin
      if (busy_slots[k].free_hi < busy_checked - 1) begin
        busy_slots.delete(k);
        k--;
      end
    end
  endfunction

  // CNT_BUSY read in crossing n: the crossings certainly busy up to the
  // counting delay, and those possibly busy up to n
  function void busy_count_range(int n, output int lo, output int hi);
    busy_check_to(n - 1);
    lo = 0;
    hi = 1;
    for (int c = busy_count_from + 1; c < n; c++) begin
      if (!busy_must.exists(c)) continue;
      if (c <= n - LROC_COUNT_DELAY) lo += busy_must[c];
      hi += busy_may[c];
    end
    if (busy_must.exists(busy_count_from)) hi += busy_may[busy_count_from];
    if (lo > 16'hFFFF) lo = 16'hFFFF;
    if (hi > 16'hFFFF) hi = 16'hFFFF;
  endfunction
endclass
