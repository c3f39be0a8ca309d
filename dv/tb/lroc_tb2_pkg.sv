// =============================================================================
// lroc_tb2_pkg.sv : two-chip test base and tests
// =============================================================================
`timescale 1ns / 1ps
`include "lroc_defs.vh"

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Coverage is read from rtl/ alone, so the testbench carries no counters of
// its own.
// verilator coverage_off

package lroc_tb2_pkg;
  import lroc_tb_pkg::*;

  localparam int LROC_BROADCAST = 15;
  localparam int CHIP_A         = 0;
  localparam int CHIP_B         = 1;

  // slips of the merging input's deserializer
  localparam int LROC_SLIP_NONE   = 0;
  localparam int LROC_SLIP_DROP   = 1;
  localparam int LROC_SLIP_REPEAT = 2;

  function automatic string chip_name(int chip);
    case (chip)
      0:       return "A";
      1:       return "B";
      default: return "line";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Upset of one copy of a chip's ID register
  // ---------------------------------------------------------------------------
  class lroc_id_upset;
    int crossing;
    int phase;
    int chip;
    int copy;
    int mask;
  endclass

  // ---------------------------------------------------------------------------
  // Test base
  // ---------------------------------------------------------------------------
  // Chip A's environment drives the line, so every frame is planned on its
  // controller. Hits and resets are planned on the environment of their chip.
  // Stage 0 runs when the decoders are locked, and every later stage in the
  // crossing after both chips have sent everything of the stage before.
  virtual class lroc_two_test;
    string        name;
    lroc_env      a;
    lroc_env      b;
    int           chip_a        = 5;
    int           chip_b        = 10;
    int           budget        = 20000;
    int           latency       = 40;
    int           phase         = 0;
    int           quiet_since   = -1;
    int           quiet_length  = 60;
    int           sent_tags     = 0;
    int           stage         = 0;
    int           stages        = 1;
    int           planned_until = 0;
    int           pulses_seen[2];
    lroc_id_upset id_upsets[$];
    lroc_rng      rng;

    // end-of-test reads of both chips
    int           end_list[$];
    int           end_spacing   = 18;

    // merging input of chip A, fed from lane 0 of chip B
    bit           merging       = 1'b0;
    bit           tagged_strap[2] = '{1'b0, 1'b0};
    int           link_offset   = 0;
    int           link_delay    = 1;

    function new(string name);
      this.name = name;
    endfunction

    pure virtual function void run_stage(int index, int from);

    virtual function void build();
      int from;
      start_rng();
      b.ctrl.bit_offset = a.ctrl.bit_offset;
      from = a.command_ready(a.first_e);
      void'(both_note(from));
      run_stage(0, from);
      stage         = 1;
      planned_until = last_action();
    endfunction

    virtual function void on_crossing(int n);
      if (stage >= stages) return;
      if (n > planned_until && quiet()) begin
        run_stage(stage++, n + 1);
        planned_until = last_action();
      end
      if (stage < stages) a.note(n + 1);
    endfunction

    virtual function void final_check();
    endfunction

    // slip of the deserializer in crossing n
    virtual function int slip_at(int n);
      return LROC_SLIP_NONE;
    endfunction

    // lane words of both chips in the middle of crossing n
    virtual function void on_lanes(int n, bit [127:0] words_a, bit [127:0] words_b);
    endfunction

    // word on chip A's merge_i in the middle of crossing n, after on_lanes
    virtual function void on_merge(int n, bit [31:0] word);
    endfunction

    // -------------------------------------------------------------------------
    // Chips
    // -------------------------------------------------------------------------
    function lroc_env env_of(int chip);
      return (chip == 0) ? a : b;
    endfunction

    function int id_of(int chip);
      return env_of(chip).model.chip_id;
    endfunction

    function int n_col();
      return a.n_col;
    endfunction

    function void start_rng();
      rng = new(a.sensor.rng.next());
    endfunction

    // Commands addressed to neither chip in the free frame slots, per
    // thousand slots, +FOREIGN=N to change the rate
    function void foreign_traffic(int rate = 150);
      void'($value$plusargs("FOREIGN=%d", rate));
      a.ctrl.foreign_rate = rate;
      if (id_of(1) != LROC_BROADCAST) a.ctrl.other_ids[id_of(1)] = 1'b1;
    endfunction

    function void expect_true(bit condition, string what);
      if (!condition) lroc_report::error({name, ": ", what});
    endfunction

    // -------------------------------------------------------------------------
    // Line commands, each returning the crossing it takes effect
    // -------------------------------------------------------------------------
    function int write(int address, int data, int from, int chip);
      return both_note(a.write(address, data, from, chip));
    endfunction

    function int read(int address, int from, int chip);
      return both_note(a.read(address, from, chip));
    endfunction

    function int request(int tag, int from, int chip);
      return both_note(a.request(tag, from, chip));
    endfunction

    function int clear(int from, int chip);
      return both_note(a.clear(from, chip));
    endfunction

    function int command(bit [3:0] code, int from);
      return both_note(a.command(code, 10'd0, from));
    endfunction

    function int both_note(int effect);
      a.note(effect);
      b.note(effect);
      return effect;
    endfunction

    // request taking effect in exactly crossing r
    function void request_at(int tag, int r, int chip);
      int effect;
      effect = request(tag, r - LROC_CMD_EFFECT, chip);
      if (effect != r)
        lroc_report::error($sformatf("test: request for tag %0d takes effect in %0d, not %0d", tag,
                                     effect, r));
    endfunction

    // Triggers are planned in time order, so the k-th one takes tag k mod 64.
    function int trig(int t);
      a.trigger(t);
      b.note(t + 20);
      sent_tags++;
      return (sent_tags - 1) % `LROC_TAGS;
    endfunction

    function int frame_start(int from);
      return a.ctrl.slot_first(a.ctrl.first_slot_from(from));
    endfunction

    // first trigger crossing from a crossing whose request t + offset can go
    // in a frame of its own
    function int aligned(int from, int offset);
      int t;
      t = from;
      while (frame_start(t + offset - LROC_CMD_EFFECT) != t + offset - LROC_CMD_EFFECT) t++;
      return t;
    endfunction

    function void hit(int chip, int col, int row, int h, int width = 3);
      env_of(chip).hit(col, row, h, width);
    endfunction

    // Pixel configuration written addressed to one chip. Returns the crossing
    // the PIX_CMD write takes effect.
    function int pixel_write(int col, int row, int cfg, int from, int chip,
                             int op = `LROC_CFG_WR_PIXEL);
      int pixel;
      int address;
      pixel   = lroc_geom::pixel(col, row);
      address = (lroc_geom::ccol(pixel) << 11) | (lroc_geom::rrow(pixel) << 4) |
          (lroc_geom::rcol(pixel) << 2) | lroc_geom::pix_in_region(pixel);
      void'(write(`LROC_REG_PIX_ADDR, address, from, chip));
      void'(write(`LROC_REG_PIX_DATA, cfg, from, chip));
      return write(`LROC_REG_PIX_CMD, op, from, chip);
    endfunction

    // BCR and latency for the line. Returns the first hit crossing clear of
    // the latency write.
    function int setup(int l, int from = -1);
      int done;
      latency = l;
      done    = a.setup(l, 1, from);
      b.note(done);
      return done;
    endfunction

    // a few hits of random pixels of one chip in crossing h
    function void random_hits(int chip, int h, int count);
      for (int k = 0; k < count; k++)
        hit(chip, rng.below(8 * n_col()), rng.below(192), h, 1 + rng.below(8));
    endfunction

    // four-pixel clusters of one chip in distinct regions, all in crossing h
    function void region_event(int chip, int h, int regions, int width = 3);
      bit used[int];
      for (int k = 0; k < regions; k++) begin
        int region;
        do region = rng.below(n_col() * `LROC_REGIONS); while (used.exists(region));
        used[region] = 1'b1;
        env_of(chip).sensor.cluster(8 * (region / `LROC_REGIONS) + 2 * (region % `LROC_RCOLS),
                                    2 * ((region / `LROC_RCOLS) % `LROC_RROWS), h, width, 4);
      end
      env_of(chip).note(h + width);
    endfunction

    // -------------------------------------------------------------------------
    // Chip ID upsets
    // -------------------------------------------------------------------------
    function void id_upset(int chip, int n, int upset_phase, int copy, int mask);
      lroc_id_upset upset;
      upset          = new;
      upset.crossing = n;
      upset.phase    = upset_phase;
      upset.chip     = chip;
      upset.copy     = copy;
      upset.mask     = mask;
      id_upsets.push_back(upset);
      id_upsets.sort() with (item.crossing);
      env_of(chip).note(n + 20);
    endfunction

    // One copy upset is corrected and counted once (section 9.1).
    function void id_upset_taken(lroc_id_upset upset);
      lroc_model model;
      model = env_of(upset.chip).model;
      model.corrections_modelled = 1'b1;
      model.cnt[`LROC_REG_CNT_CORRECT].add(upset.crossing);
      lroc_report::debug($sformatf("chip %s ID copy %0d flipped by %h in crossing %0d phase %0d",
                                   chip_name(upset.chip), upset.copy, upset.mask, upset.crossing,
                                   upset.phase));
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    function int last_action();
      return (a.last_action > b.last_action) ? a.last_action : b.last_action;
    endfunction

    function bit quiet();
      return a.quiet() && b.quiet();
    endfunction

    // Counters of both chips, read by broadcast reads that both answer.
    virtual function void end_reads(int from);
      int list[$];
      list = '{`LROC_REG_ID, `LROC_REG_CHIP_ID, `LROC_REG_CNT_FRAMES, `LROC_REG_CNT_LOST,
               `LROC_REG_CNT_TAGERR, `LROC_REG_CNT_BCERR, `LROC_REG_CNT_CORRECT,
               `LROC_REG_CNT_REQERR, `LROC_REG_CNT_TIMEOUT, `LROC_REG_CNT_MARKERR,
               `LROC_REG_CNT_TRUNC, `LROC_REG_EVCNT_LO, `LROC_REG_NEXT_TAG, `LROC_REG_STATUS};
      for (int c = 0; c < n_col(); c++) list.push_back(`LROC_REG_CNT_LOSS0 + c);
      foreach (end_list[k]) list.push_back(end_list[k]);
      foreach (list[k]) from = read(list[k], from, LROC_BROADCAST) + end_spacing - LROC_CMD_EFFECT;
    endfunction

    function bit finished(int n);
      case (phase)
        0: if (n > last_action() && quiet()) begin
          end_reads(n + 1);
          phase = 1;
        end
        1: if (n > last_action() && quiet()) begin
          quiet_since = n;
          phase       = 2;
        end
        default: if (n >= quiet_since + quiet_length) begin
          if (a.ctrl.foreign_total() > 0)
            lroc_report::info($sformatf("%0d commands addressed to other chips",
                                        a.ctrl.foreign_total()));
          return 1'b1;
        end
      endcase
      return 1'b0;
    endfunction

    // the value that a chip's last register block of an address carried
    function int value_read(int chip, int address);
      lroc_scoreboard sb;
      sb = env_of(chip).sb;
      if (!sb.read_values.exists(address)) begin
        lroc_report::error($sformatf("chip %s: no register block for address %h", chip_name(chip),
                                     address));
        return -1;
      end
      return sb.read_values[address];
    endfunction
  endclass

  `include "lroc_tb2_merge.svh"
  `include "lroc_tb2_tests.svh"

endpackage

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator coverage_on
