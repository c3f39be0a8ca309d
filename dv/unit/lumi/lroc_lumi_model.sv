// =============================================================================
// lroc_lumi_model.sv : reference model of the luminosity histogram unit
// =============================================================================
// Model arithmetic mixes int with sized fields.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package lroc_lumi_model_pkg;

  // ---------------------------------------------------------------------------
  // Codes and sizes
  // ---------------------------------------------------------------------------
  localparam int BINS = 4096;
  localparam int WORDS = 2048;
  localparam int BIN_MAX = (1 << 19) - 1;
  localparam int ORBITS_MAX = (1 << 20) - 1;
  localparam int K_MIN = 4;
  // sweep of a bank, and crossings from an enable to the first possible nibble
  localparam int SWEEP_CYCLES = WORDS;
  localparam int FIRST_AFTER = 205;

  localparam bit [7:0] BT_HEADER = 8'h55;
  localparam bit [7:0] BT_DATA = 8'h66;

  localparam int FL_EXTENDED = 0;
  localparam int FL_ORBIT = 1;
  localparam int FL_MRESET = 2;
  localparam int FL_SATURATED = 3;

  // one crossing of the delayed count stream
  typedef struct {
    int        hits;
    bit [11:0] bcnt;
    bit        orbit;
    bit        mreset;
  } xing_t;

  // one expected block with what it belongs to
  typedef struct {
    bit [63:0] data;
    int        nibble;
    int        word;
  } blk_t;

  // one nibble as sent, for the tests to inspect
  typedef struct {
    int       number;
    int       orbits;
    int       n_bins;
    bit [7:0] flags;
    int       first;
    int       last;
  } nib_t;

  // ---------------------------------------------------------------------------
  // Block helpers
  // ---------------------------------------------------------------------------
  // the chip ID in bits 7:4 of a header and 55:52 of a data block
  function automatic bit [63:0] header_block(int number, int orbits, int n_bins, bit [7:0] flags,
                                             bit [3:0] chip_id);
    bit [63:0] b = '0;
    b[63:56] = BT_HEADER;
    b[55:40] = 16'(number);
    b[39:20] = orbits > ORBITS_MAX ? 20'(ORBITS_MAX) : 20'(orbits);
    b[19:8] = 12'(n_bins);
    b[7:4] = chip_id;
    b[3:0] = flags[3:0];
    return b;
  endfunction

  function automatic bit [63:0] data_block(int word, int even, int odd, bit [3:0] chip_id);
    bit [63:0] b = '0;
    b[63:56] = BT_DATA;
    b[55:52] = chip_id;
    b[50:40] = 11'(word);
    b[37:19] = 19'(even);
    b[18:0] = 19'(odd);
    return b;
  endfunction

  function automatic string block_str(bit [63:0] b);
    if (b[63:56] == BT_HEADER)
      return $sformatf("header nibble %0d orbits %0d bins %0d chip %0d flags %b", b[55:40],
                       b[39:20], b[19:8], b[7:4], b[3:0]);
    if (b[63:56] == BT_DATA)
      return $sformatf("data chip %0d word %0d bins %0d %0d", b[55:52], b[50:40], b[37:19],
                       b[18:0]);
    return $sformatf("block of type %h: %h", b[63:56], b);
  endfunction

  // the first field in which two blocks differ
  function automatic string block_diff(bit [63:0] seen, bit [63:0] want);
    if (seen[63:56] != want[63:56]) return "type";
    if (want[63:56] == BT_HEADER) begin
      if (seen[55:40] != want[55:40]) return "nibble number";
      if (seen[39:20] != want[39:20]) return "orbits integrated";
      if (seen[19:8] != want[19:8]) return "number of bins";
      if (seen[7:4] != want[7:4]) return "chip ID";
      if (seen[3:0] != want[3:0]) return "flags";
    end else begin
      if (seen[55:52] != want[55:52]) return "chip ID";
      if (seen[50:40] != want[50:40]) return "word index";
      if (seen[37:19] != want[37:19]) return "even bin";
      if (seen[18:0] != want[18:0]) return "odd bin";
    end
    if (seen != want) return "reserved bits";
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // The model takes every clk_per cycle's configuration, each crossing of the
  // count stream in its valid cycle and each block that the lane takes, and
  // predicts the blocks of every readout in order. Crossings are numbered by
  // their valid cycles, and a configuration change applies from the next one.
  class lumi_model;
    // configuration seen
    bit        enable;
    int        k;
    bit  [3:0] chip_id;

    // accumulation
    int        n_valid;
    bit        sweeping;
    bit        sweep_known;
    int        sweep_end;
    int        first_at;
    bit        waiting;
    bit        counting;
    int        number;
    int        next_number;
    int        acc          [BINS];
    int        top;
    int        orbits;
    bit  [7:0] flags;
    int        first;
    int        last_start;

    // readout
    blk_t      exp_q        [$];

    // results
    nib_t      sent         [$];
    int        ext_total;
    int        n_blocks;
    int        n_data;
    int        n_discarded;
    int        n_counted;
    string     errs         [$];

    function new();
      enable = 1'b0;
      n_valid = 0;
      k = K_MIN;
      ext_total = 0;
      n_blocks = 0;
      n_data = 0;
      n_discarded = 0;
      n_counted = 0;
      reset(0);
    endfunction

    // -------------------------------------------------------------------------
    // Periphery reset
    // -------------------------------------------------------------------------
    // Called in every cycle of the reset. Both banks are swept from the cycle
    // after the last one.
    function void reset(int cycle);
      enable = 1'b0;
      sweeping = 1'b1;
      sweep_known = 1'b1;
      sweep_end = cycle + 1 + SWEEP_CYCLES;
      waiting = 1'b0;
      counting = 1'b0;
      next_number = 0;
      number = 0;
      exp_q.delete();
      clear_nibble();
    endfunction

    function void clear_nibble();
      foreach (acc[b]) acc[b] = 0;
      top = -1;
      orbits = 0;
      flags = '0;
    endfunction

    // -------------------------------------------------------------------------
    // Configuration, every cycle
    // -------------------------------------------------------------------------
    function void config_cycle(int cycle, bit en, int kval);
      k = kval < K_MIN ? K_MIN : kval;
      if (en && !enable) begin
        // Only the bank not in readout is swept. Whether an enable during a
        // sweep starts another one is left open, so the sweep bit is not
        // known until both would have ended.
        sweep_known = !sweeping;
        sweeping = 1'b1;
        sweep_end = cycle + SWEEP_CYCLES;
        first_at = n_valid + FIRST_AFTER;
        waiting = 1'b1;
        next_number = 0;
        clear_nibble();
      end else if (!en && enable) begin
        if (counting) n_discarded++;
        counting = 1'b0;
        waiting = 1'b0;
        clear_nibble();
      end
      enable = en;
      if (sweeping && cycle >= sweep_end) begin
        sweeping = 1'b0;
        sweep_known = 1'b1;
      end
    endfunction

    function bit readout_done();
      return exp_q.size() == 0;
    endfunction

    // -------------------------------------------------------------------------
    // One crossing of the count stream, in its valid cycle
    // -------------------------------------------------------------------------
    function void crossing(int cycle, int xc, xing_t x);
      bit start = x.bcnt == 0;
      n_valid++;
      if (enable && waiting && n_valid - 1 >= first_at && start) begin
        waiting = 1'b0;
        counting = 1'b1;
        number = next_number;
        first = xc;
        clear_nibble();
      end else if (counting && start) begin
        if (orbits >= (1 << k) && readout_done()) begin
          swap(xc);
          number = next_number;
          first = xc;
          clear_nibble();
        end else if (orbits >= (1 << k)) begin
          if (!flags[FL_EXTENDED]) ext_total++;
          flags[FL_EXTENDED] = 1'b1;
        end
      end
      if (!counting) return;

      if (start) begin
        orbits++;
        last_start = xc;
      end
      if (x.orbit) flags[FL_ORBIT] = 1'b1;
      if (x.mreset) flags[FL_MRESET] = 1'b1;
      if (acc[x.bcnt] + x.hits >= BIN_MAX) begin
        acc[x.bcnt] = BIN_MAX;
        flags[FL_SATURATED] = 1'b1;
      end else begin
        acc[x.bcnt] += x.hits;
      end
      if (int'(x.bcnt) > top) top = x.bcnt;
      n_counted++;
    endfunction

    // the nibble's header and words go to the readout
    function void swap(int xc);
      int n_bins = top + 1;
      int words = (top >> 1) + 1;
      nib_t n;
      blk_t b;
      n.number = number;
      n.orbits = orbits;
      n.n_bins = n_bins;
      n.flags = flags;
      n.first = first;
      n.last = xc - 1;
      sent.push_back(n);
      b.nibble = number;
      b.word = -1;
      b.data = header_block(number, orbits, n_bins, flags, chip_id);
      exp_q.push_back(b);
      for (int w = 0; w < words; w++) begin
        b.word = w;
        b.data = data_block(w, acc[2*w], acc[2*w+1], chip_id);
        exp_q.push_back(b);
      end
      next_number = (number + 1) & 16'hFFFF;
    endfunction

    // -------------------------------------------------------------------------
    // A block taken by the lane
    // -------------------------------------------------------------------------
    function void take(int cycle, bit [63:0] data);
      blk_t want;
      string why;
      n_blocks++;
      if (exp_q.size() == 0) begin
        errs.push_back($sformatf("block with no readout in progress: %s", block_str(data)));
        return;
      end
      want = exp_q.pop_front();
      if (want.word >= 0) n_data++;
      why = block_diff(data, want.data);
      if (why != "")
        errs.push_back($sformatf(
            "nibble %0d %s: %s differs\n  seen     %s\n  expected %s", want.nibble,
            want.word < 0 ? "header" : $sformatf("word %0d", want.word), why, block_str(data),
            block_str(want.data)));
    endfunction

    // -------------------------------------------------------------------------
    // Outputs
    // -------------------------------------------------------------------------
    function bit [2:0] status();
      return {sweeping, !readout_done(), counting};
    endfunction

    // status bits whose value the specification leaves open
    function bit [2:0] status_open();
      return {!sweep_known, 2'b00};
    endfunction

    function int nibble_out();
      return counting ? number : 0;
    endfunction

    // blocks of the readout in progress still to be taken
    function int pending();
      return exp_q.size();
    endfunction
  endclass

endpackage
