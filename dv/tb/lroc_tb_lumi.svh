// =============================================================================
// lroc_tb_lumi.svh : luminosity counts, nibbles and their blocks
// =============================================================================

// -----------------------------------------------------------------------------
// Timing figures of the specification
// -----------------------------------------------------------------------------
localparam int LROC_LUMI_DEPTH      = 8;      // counts of hit crossing h reach the unit in h + 8
localparam int LROC_LUMI_FIRST      = 197;    // first nibble at an orbit start h >= W + 197
localparam int LROC_LUMI_SWEEP      = 205;    // sweep bit clear from P + 205, and from W + 206
localparam int LROC_LUMI_DONE       = 24;     // last block leaving in h + 24 or earlier: complete
localparam int LROC_LUMI_NOT_DONE   = 27;     // in h + 27 or later: not complete, either between
localparam int LROC_LUMI_LAG        = 4;      // a block leaving in X is decoded by the start of X + 4
localparam int LROC_LUMI_SHOWN      = 9;      // change decided at orbit start h read from h + 9
localparam int LROC_LUMI_SLOTS      = 8;      // lane 0 blocks from one service block to the next
localparam int LROC_LUMI_BLOCK_BITS = 66;
localparam int LROC_LUMI_X0_MAX     = 17;     // held block leaves 16 or 17 crossings before X
localparam int LROC_LUMI_NEAR       = 2;      // reads counted as close to a change
// Allowance where the specification gives no exact crossing
localparam int LROC_LUMI_HDR_WAIT   = 20000;  // header that tells an either-way swap
localparam int LROC_LUMI_BIN_MAX    = (1 << `LROC_LUMI_BIN_W) - 1;
localparam int LROC_LUMI_ORB_MAX    = (1 << `LROC_LH_ORBITS_W) - 1;

typedef class lroc_counter;

// -----------------------------------------------------------------------------
// Nibble as predicted
// -----------------------------------------------------------------------------
class lroc_lumi_nibble;
  int       number;
  int       first;
  int       last          = -1;
  int       orbits        = 0;
  int       top           = 0;
  bit [7:0] flags         = 0;
  int       bin[int];
  int       received      = 0;
  int       last_block_at = -1;
  int       header_at     = -1;
  int       ended_at      = -1;
  int       complete_at   = -1;
  bit       cut           = 1'b0;
  // readout still running when the run ends: its blocks are compared as they
  // come, and it need not be complete
  bit       open_end      = 1'b0;

  function int bin_count();
    return top + 1;
  endfunction

  function int words();
    return (bin_count() + 1) / 2;
  endfunction

  function int blocks();
    return cut ? received : words() + 1;
  endfunction

  function int value(int b);
    return bin.exists(b) ? bin[b] : 0;
  endfunction

  function bit [63:0] payload(int index);
    bit [63:0] p;
    p = 0;
    if (index == 0) begin
      p[63:56]         = `LROC_BT_LUMI_HEADER;
      p[`LROC_LH_NIBBLE] = number[15:0];
      p[`LROC_LH_ORBITS] = (orbits > LROC_LUMI_ORB_MAX) ? LROC_LUMI_ORB_MAX : orbits;
      p[`LROC_LH_BINS]   = bin_count();
      p[`LROC_LH_FLAGS]  = flags;
    end else begin
      p[63:56]              = `LROC_BT_LUMI_DATA;
      p[`LROC_LD_WORD]      = index - 1;
      p[`LROC_LD_BIN_EVEN]  = value(2 * (index - 1));
      p[`LROC_LD_BIN_ODD]   = value(2 * (index - 1) + 1);
    end
    return p;
  endfunction

  function string show();
    return $sformatf("nibble %0d (%0d orbits, %0d bins, flags %b, hit crossings %0d to %0d)",
                     number, orbits, bin_count(), flags[3:0], first, last);
  endfunction
endclass

// register read of a luminosity register, checked once the stream has passed it
class lroc_lumi_read;
  int address;
  int crossing;
  int data;
  int block_at;
endclass

// -----------------------------------------------------------------------------
// Register field by the first read crossing of each change
// -----------------------------------------------------------------------------
// Changes are added in the order the model finds them, not in time order. At
// one crossing the change of higher rank wins, and at equal rank the later.
class lroc_lumi_field;
  int from[$];
  int value[$];
  int rank[$];

  function void change(int r, int v, int order = 0);
    from.push_back(r);
    value.push_back(v);
    rank.push_back(order);
  endfunction

  function int at(int n);
    int best;
    best = -1;
    foreach (from[k]) begin
      if (from[k] > n) continue;
      if (best < 0 || from[k] > from[best] || (from[k] == from[best] && rank[k] >= rank[best]))
        best = k;
    end
    return (best < 0) ? 0 : value[best];
  endfunction

  function bit changed_near(int n, int span);
    foreach (from[k]) if (from[k] > n - span && from[k] <= n + span) return 1'b1;
    return 1'b0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Model and checker
// -----------------------------------------------------------------------------
class lroc_lumi;
  // bunch count of each hit crossing (section 5.3): segments from a crossing
  // with the count there and the orbit length after it
  int              seg_from[$];
  int              seg_value[$];
  int              seg_orbit[$];
  int              orbit_reg       = `LROC_ORBIT_RESET;

  // counted region hits and marks by hit crossing
  int              counts[int];
  bit              orbit_marks[int];
  int              mreset_from[$];
  int              mreset_to[$];

  // LUMI_CTRL writes by the crossing they take effect
  int              ctrl_at[$];
  int              ctrl_value[$];
  int              sweep_until     = -1;

  // delayed stream, processed up to hit crossing done_h
  int              done_h          = -10;
  int              stream_from     = 32'h3FFF_FFFF;
  bit              running         = 1'b0;
  bit              armed           = 1'b0;
  int              armed_at        = -1;
  int              next_number     = 0;
  int              prev_bunch      = -1;
  lroc_lumi_nibble nib;
  lroc_lumi_nibble ended[$];
  int              readout         = -1;

  // received blocks and their comparison
  lroc_block       rcv[$];
  int              check_nibble    = 0;
  int              check_block     = 0;
  int              nibbles_checked = 0;
  int              blocks_checked  = 0;
  int              bins_checked    = 0;
  longint          counts_checked  = 0;
  int              extended        = 0;
  int              either          = 0;
  int              dropped_blocks  = 0;
  int              hits_counted    = 0;
  int              service_blocks  = 0;
  lroc_counter     ext_counter;

  // LUMI_STATUS bits 0 and 1 and LUMI_NIBBLE by read crossing, and the
  // sweeps of bit 2 from their first read crossing up to the first clear one
  lroc_lumi_field  counting_bit;
  lroc_lumi_field  readout_bit;
  lroc_lumi_field  number;
  int              sweep_from[$];
  int              sweep_to[$];
  lroc_lumi_read   reads[$];
  int              reads_checked   = 0;
  int              reads_near      = 0;

  // lane 0 blocks by stream bit position, for the block held before the last
  // data block of a readout
  int              lane0_crossing[longint];
  int              chip_id         = 0;
  bit              lane0_service[longint];

  int              crossing        = 0;

  function new(lroc_counter ext_counter);
    this.ext_counter = ext_counter;
    counting_bit     = new;
    readout_bit      = new;
    number           = new;
  endfunction

  // ---------------------------------------------------------------------------
  // Bunch count of a hit crossing
  // ---------------------------------------------------------------------------
  function int segment(int h);
    for (int k = seg_from.size() - 1; k >= 0; k--) if (seg_from[k] <= h) return k;
    return -1;
  endfunction

  static function int step_count(int value, int orbit);
    return (value >= orbit - 1) ? 0 : value + 1;
  endfunction

  function int bunch(int h);
    int k;
    int d;
    int o;
    k = segment(h);
    if (k < 0) return -1;
    d = h - seg_from[k];
    o = seg_orbit[k];
    if (d == 0) return seg_value[k];
    if (seg_value[k] >= o - 1) return (d - 1) % o;
    return (seg_value[k] + d) % o;
  endfunction

  function void add_segment(int from, int value, int orbit);
    while (seg_from.size() > 0 && seg_from[$] >= from) begin
      void'(seg_from.pop_back());
      void'(seg_value.pop_back());
      void'(seg_orbit.pop_back());
    end
    seg_from.push_back(from);
    seg_value.push_back(value);
    seg_orbit.push_back(orbit);
  endfunction

  // A BCR of frame first crossing f, executed in f + 5. The count of f
  // becomes 0, and a BCR that moves it marks the orbit that ends in f - 1.
  function void bcr(int f);
    int k;
    int old;
    old = bunch(f);
    k   = segment(f);
    if (k < 0) return;
    if (old != 0) orbit_marks[f-1] = 1'b1;
    add_segment(f, 0, seg_orbit[k]);
  endfunction

  // An ORBIT write taking effect in w: the count of w - 4 follows the new
  // length, and hit crossing w - 5 carries the mark.
  function void orbit_write(int w, int value);
    int previous;
    orbit_reg = value & 12'hFFF;
    previous    = bunch(w - 5);
    orbit_marks[w-5] = 1'b1;
    if (previous < 0) return;
    add_segment(w - 4, step_count(previous, orbit_reg), orbit_reg);
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs from the chip model
  // ---------------------------------------------------------------------------
  function void count(int h);
    counts[h] = counts.exists(h) ? counts[h] + 1 : 1;
    hits_counted++;
  endfunction

  // The enable bit and k apply to the counts of w - 8 on, the stream
  // crossing w, so the list is kept by stream crossing.
  function void ctrl_write(int w, int value);
    bit was;
    was = enabled_at(w - 1);
    ctrl_at.push_back(w);
    ctrl_value.push_back(value & 16'h00F1);
    if (value[`LROC_LUMI_EN] && !was) begin
      sweep_until = w + LROC_LUMI_FIRST + LROC_LUMI_DEPTH;
      sweep_from.push_back(w + 1);
      sweep_to.push_back(w + LROC_LUMI_SWEEP + 1);
    end
    if (!value[`LROC_LUMI_EN] && was) begin
      counting_bit.change(w + 1, 0);
      number.change(w + 1, 0);
    end
  endfunction

  function void matrix_reset(int n);
    mreset_from.push_back(n);
    mreset_to.push_back(32'h3FFF_FFFF);
  endfunction

  function void matrix_reset_end(int e);
    if (mreset_to.size() > 0) mreset_to[$] = e - 1;
  endfunction

  function bit mreset_mark(int h);
    for (int k = mreset_from.size() - 1; k >= 0; k--)
      if (h >= mreset_from[k] && h <= mreset_to[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Everything ends without a block. The stream up to the reset is processed
  // first, and blocks not received by then are dropped.
  function void periphery_reset(int n);
    process_to(n - 1 - LROC_LUMI_DEPTH, n, 1'b1);
    compare_received();
    foreach (ended[k]) begin
      if (ended[k].received < ended[k].words() + 1 && !ended[k].cut) begin
        dropped_blocks += ended[k].words() + 1 - ended[k].received;
        ended[k].cut = 1'b1;
      end
    end
    foreach (rcv[k])
      lroc_report::error($sformatf("luminosity block %h at crossing %0d expected by no nibble",
                                   rcv[k].payload, rcv[k].crossing));
    rcv.delete();
    nib     = null;
    running = 1'b0;
    armed   = 1'b0;
    readout = -1;
    ctrl_at.delete();
    ctrl_value.delete();
    seg_from.delete();
    seg_value.delete();
    seg_orbit.delete();
    orbit_reg   = `LROC_ORBIT_RESET;
    next_number = 0;
    stream_from = 32'h3FFF_FFFF;
    counting_bit.change(n, 0);
    readout_bit.change(n, 0);
    number.change(n, 0);
    foreach (sweep_to[k]) if (sweep_to[k] > n) sweep_to[k] = (sweep_from[k] > n) ? sweep_from[k] : n;
  endfunction

  function void periphery_reset_end(int e);
    add_segment(e, 0, `LROC_ORBIT_RESET);
    stream_from = e;
    done_h      = e - 1;
    prev_bunch  = -1;
    sweep_until = -1;
    sweep_from.push_back(e);
    sweep_to.push_back(e + LROC_LUMI_SWEEP);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration seen by the delayed stream in crossing c
  // ---------------------------------------------------------------------------
  function int ctrl_of(int c);
    int value;
    value = 0;
    foreach (ctrl_at[k]) if (ctrl_at[k] <= c) value = ctrl_value[k];
    return value;
  endfunction

  function bit enabled_at(int c);
    int value;
    value = ctrl_of(c);
    return value[`LROC_LUMI_EN];
  endfunction

  function int orbits_wanted(int c);
    int value;
    int k;
    value = ctrl_of(c);
    k     = value[7:4];
    if (k < 4) k = 4;
    return 1 << k;
  endfunction

  // ---------------------------------------------------------------------------
  // Delayed stream, one hit crossing after the other
  // ---------------------------------------------------------------------------
  function void step(int n);
    crossing = n;
    process_to(n - LROC_LUMI_LAG - LROC_LUMI_DEPTH, n, 1'b0);
    compare_received();
    check_reads();
  endfunction

  function void process_to(int last, int n, bit forced);
    while (done_h < last) begin
      if (done_h + 1 < stream_from) begin
        done_h = (last < stream_from - 1) ? last : stream_from - 1;
        continue;
      end
      if (!stream_crossing(done_h + 1, n, forced)) return;
      done_h++;
    end
  endfunction

  // Returns 0 when the crossing cannot be decided yet.
  function bit stream_crossing(int h, int n, bit forced);
    int c;
    int b;
    c = h + LROC_LUMI_DEPTH;
    b = bunch(h);
    if (b < 0) return 1'b1;

    // disable discards the nibble being counted
    if (!enabled_at(c)) begin
      if (nib != null)
        lroc_report::debug($sformatf("lumi model: %s discarded", nib.show()));
      nib         = null;
      running     = 1'b0;
      armed       = 1'b0;
      next_number = 0;
    end else if (!running && !armed) begin
      armed    = 1'b1;
      armed_at = c;
    end

    if (b == 0) begin
      if (armed && c >= sweep_until) begin
        armed   = 1'b0;
        running = 1'b1;
        start_nibble(h, c);
      end else if (running && nib != null) begin
        if (nib.orbits >= orbits_wanted(c)) begin
          int done;
          done = readout_done(h, n, forced);
          if (done < 0) return 1'b0;
          if (done == 1) begin
            swap_check(h);
            end_nibble(h - 1, c);
            start_nibble(h, c);
          end else begin
            if (!nib.flags[`LROC_LFLAG_EXTENDED]) begin
              nib.flags[`LROC_LFLAG_EXTENDED] = 1'b1;
              extended++;
              ext_counter.add_shown(h + LROC_LUMI_SHOWN);
            end
            nib.orbits++;
          end
        end else begin
          nib.orbits++;
        end
      end
    end

    if (lroc_report::verbosity > 0 && counts.exists(h))
      lroc_report::debug($sformatf("lumi model: hit crossing %0d, bunch count %0d, %0d region hits%s", h,
                                   b, counts[h], (nib == null) ? ", no nibble" : ""));
    if (nib != null) begin
      if (b > nib.top) nib.top = b;
      if (counts.exists(h)) begin
        int sum;
        sum = nib.value(b) + counts[h];
        if (sum >= LROC_LUMI_BIN_MAX) begin
          sum = LROC_LUMI_BIN_MAX;
          nib.flags[`LROC_LFLAG_SATURATED] = 1'b1;
        end
        nib.bin[b] = sum;
      end
      if (orbit_marks.exists(h)) nib.flags[`LROC_LFLAG_ORBIT] = 1'b1;
      if (mreset_mark(h)) nib.flags[`LROC_LFLAG_MRESET] = 1'b1;
    end
    if (counts.exists(h)) counts.delete(h);
    if (orbit_marks.exists(h)) orbit_marks.delete(h);
    return 1'b1;
  endfunction

  function void start_nibble(int h, int c);
    nib        = new;
    nib.number = next_number;
    nib.first  = h;
    nib.orbits = 1;
    next_number = (next_number + 1) & 16'hFFFF;
    counting_bit.change(h + LROC_LUMI_SHOWN, 1);
    number.change(h + LROC_LUMI_SHOWN, nib.number);
    lroc_report::debug($sformatf("lumi model: nibble %0d starts at hit crossing %0d", nib.number, h));
  endfunction

  function void end_nibble(int h, int c);
    nib.last     = h;
    nib.ended_at = c;
    ended.push_back(nib);
    readout = ended.size() - 1;
    readout_bit.change(h + 1 + LROC_LUMI_SHOWN, 1, 1);
    lroc_report::debug($sformatf("lumi model: %s ends", nib.show()));
    nib = null;
  endfunction

  // Readout of the previous nibble complete at the orbit start of hit
  // crossing h: 1 yes, 0 no, -1 not yet known. Its last data block leaving
  // lane 0 in h + 25 or h + 26 lets the chip decide either way, and the
  // orbits integrated of the chip's next header then tell which it took.
  function int readout_done(int h, int n, bit forced);
    lroc_lumi_nibble prev;
    int              x;
    int              orbits;
    if (readout < 0) return 1;
    prev = ended[readout];
    if (prev.cut) return 1;
    x = prev.last_block_at;
    if (x < 0) begin
      if (n < h + LROC_LUMI_NOT_DONE - 1 + LROC_LUMI_LAG && !forced) return -1;
      return 0;
    end
    if (x <= h + LROC_LUMI_DONE) return 1;
    if (x >= h + LROC_LUMI_NOT_DONE) return 0;
    orbits = header_orbits(nib.number);
    if (orbits < 0) begin
      if (n < h + LROC_LUMI_HDR_WAIT && !forced) return -1;
      lroc_report::model_undecided($sformatf("no header tells the swap at hit crossing %0d", h));
      return 0;
    end
    either++;
    lroc_report::debug($sformatf("lumi model: last block in %0d, orbit start %0d, chip %s", x, h,
                                 (orbits == nib.orbits) ? "swapped" : "extended"));
    return (orbits == nib.orbits) ? 1 : 0;
  endfunction

  // The readout bit is set again at h + 9, so a swap needs the previous
  // readout to be complete by then.
  function void swap_check(int h);
    lroc_lumi_nibble prev;
    if (readout < 0) return;
    prev = ended[readout];
    if (prev.cut || prev.complete_at <= h + LROC_LUMI_SHOWN) return;
    lroc_report::error($sformatf("nibble %0d ends at the orbit start of crossing %0d, but the readout of nibble %0d completes only in crossing %0d",
                                 nib.number, h, prev.number, prev.complete_at));
  endfunction

  // orbits integrated of a received header of this nibble number, or -1
  function int header_orbits(int number);
    foreach (rcv[k])
      if (rcv[k].payload[63:56] == `LROC_BT_LUMI_HEADER && rcv[k].payload[`LROC_LH_NIBBLE] == number)
        return rcv[k].payload[`LROC_LH_ORBITS];
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Received blocks
  // ---------------------------------------------------------------------------
  // Forwarded blocks fill lane 0 slots but are no service blocks of this chip.
  function void lane0_block(lroc_block block, bit service);
    longint position_seen;
    lane0_crossing[block.position] = block.crossing;
    lane0_service[block.position]  = service;
    while (lane0_crossing.first(position_seen) &&
           position_seen < block.position - 2 * LROC_LUMI_SLOTS * LROC_LUMI_BLOCK_BITS) begin
      lane0_crossing.delete(position_seen);
      lane0_service.delete(position_seen);
    end
  endfunction

  // The last data block is handed over when lane 0 takes the service block
  // held before it, the eighth block before it, which leaves in X - 16 or
  // X - 17 by where the last block starts in its lane word.
  function int handover_read(lroc_block last);
    longint held;
    int     x0;
    x0     = last.crossing - ((last.position % 32 < 16) ? LROC_LUMI_X0_MAX : LROC_LUMI_X0_MAX - 1);
    held = last.position - LROC_LUMI_SLOTS * LROC_LUMI_BLOCK_BITS;
    if (!lane0_crossing.exists(held))
      lroc_report::error($sformatf("no lane 0 block eight blocks before the last luminosity block at crossing %0d",
                                   last.crossing));
    else if (!lane0_service[held] || lane0_crossing[held] != x0)
      lroc_report::error($sformatf("lane 0 block eight before the last luminosity block at crossing %0d is %sa service block in crossing %0d, expected one in %0d",
                                   last.crossing, lane0_service[held] ? "" : "not ",
                                   lane0_crossing[held], x0));
    return x0;
  endfunction

  function void receive(lroc_block block);
    service_blocks++;
    rcv.push_back(block);
    compare_received();
  endfunction

  function void compare_received();
    while (rcv.size() > 0) begin
      lroc_lumi_nibble want;
      lroc_block       got;
      bit [63:0]       payload;
      while (check_nibble < ended.size() && check_block >= ended[check_nibble].blocks()) begin
        check_nibble++;
        check_block = 0;
      end
      if (check_nibble >= ended.size()) return;
      want = ended[check_nibble];
      got  = rcv.pop_front();
      payload = want.payload(check_block);
      if (check_block == 0) payload[`LROC_LH_ID] = chip_id;
      else payload[`LROC_LD_ID] = chip_id;
      if (got.payload != payload) begin
        if (check_block == 0)
          lroc_report::error($sformatf("luminosity header %h at crossing %0d, expected %h for %s",
                                       got.payload, got.crossing, payload, want.show()));
        else
          lroc_report::error($sformatf("luminosity block %h at crossing %0d, expected %h (word %0d of %s)",
                                       got.payload, got.crossing, payload, check_block - 1,
                                       want.show()));
      end
      if (check_block == 0) begin
        want.header_at = got.crossing;
      end else begin
        bins_checked += 2;
        counts_checked += want.value(2 * (check_block - 1)) + want.value(2 * (check_block - 1) + 1);
      end
      blocks_checked++;
      check_block++;
      want.received = check_block;
      if (check_block == want.words() + 1) begin
        want.last_block_at = got.crossing;
        want.complete_at   = handover_read(got);
        nibbles_checked++;
        if (readout == check_nibble) readout_bit.change(want.complete_at, 0);
        lroc_report::debug($sformatf("lumi: %s received, last block at %0d", want.show(),
                                     got.crossing));
      end
    end
  endfunction

  // every predicted block received, and none more
  function bit all_received();
    if (rcv.size() > 0) return 1'b0;
    foreach (ended[k])
      if (!ended[k].cut && !ended[k].open_end && ended[k].received < ended[k].words() + 1)
        return 1'b0;
    return reads.size() == 0;
  endfunction

  function bit counting();
    return nib != null || armed;
  endfunction

  function bit reading();
    return readout >= 0 && !ended[readout].cut && !ended[readout].open_end &&
        ended[readout].last_block_at < 0;
  endfunction

  function void final_check();
    foreach (rcv[k])
      lroc_report::error($sformatf("luminosity block %h at crossing %0d expected by no nibble",
                                   rcv[k].payload, rcv[k].crossing));
    foreach (ended[k])
      if (!ended[k].cut && !ended[k].open_end && ended[k].received < ended[k].words() + 1)
        lroc_report::error($sformatf("%s: %0d of %0d blocks received", ended[k].show(),
                                     ended[k].received, ended[k].words() + 1));
    foreach (reads[k])
      lroc_report::error($sformatf("luminosity register %h read in crossing %0d never checked",
                                   reads[k].address, reads[k].crossing));
    $display("FIGURES lumi_nibbles=%0d lumi_blocks=%0d lumi_bins=%0d lumi_counts=%0d lumi_hits_counted=%0d lumi_extended=%0d lumi_either_way=%0d lumi_dropped=%0d lumi_reads=%0d lumi_reads_near_change=%0d",
             nibbles_checked, blocks_checked, bins_checked, counts_checked, hits_counted,
             extended, either, dropped_blocks, reads_checked, reads_near);
  endfunction

  // ---------------------------------------------------------------------------
  // CNT_LUMI_EXT, LUMI_STATUS and LUMI_NIBBLE reads
  // ---------------------------------------------------------------------------
  static function bit is_lumi_register(int address);
    return address == `LROC_REG_LUMI_STATUS || address == `LROC_REG_LUMI_NIBBLE ||
        address == `LROC_REG_CNT_LUMI_EXT;
  endfunction

  function bit sweeping(int n);
    foreach (sweep_from[k]) if (n >= sweep_from[k] && n < sweep_to[k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit sweep_near(int n, int span);
    foreach (sweep_from[k])
      if ((sweep_from[k] > n - span && sweep_from[k] <= n + span) ||
          (sweep_to[k] > n - span && sweep_to[k] <= n + span))
        return 1'b1;
    return 1'b0;
  endfunction

  // An extension shown in the crossing of a counter clear may land on either
  // side of it, and the interface does not say which.
  function int extensions(int n, output bit at_change);
    int lo;
    int hi;
    at_change = 1'b0;
    foreach (ext_counter.possible[k]) begin
      int shown;
      shown = ext_counter.possible[k];
      if (shown > n - LROC_LUMI_NEAR && shown <= n + LROC_LUMI_NEAR) at_change = 1'b1;
      foreach (ext_counter.clears[j])
        if (ext_counter.clears[j] == shown && shown <= n)
          lroc_report::model_undecided($sformatf("extension and counter clear both in crossing %0d",
                                                 ext_counter.clears[j]));
    end
    ext_counter.range(n, lo, hi);
    return lo;
  endfunction

  function void read_later(int address, int n, int data, int block_at);
    lroc_lumi_read r;
    r          = new;
    r.address  = address;
    r.crossing = n;
    r.data     = data;
    r.block_at = block_at;
    reads.push_back(r);
    check_reads();
  endfunction

  // A read is decided once the stream has passed every orbit start that can
  // show in it or near it. A status read also waits while the last block of
  // the readout in progress could still be handed over before it.
  function bit decided(lroc_lumi_read r);
    if (done_h + LROC_LUMI_SHOWN < r.crossing + LROC_LUMI_NEAR) return 1'b0;
    if (r.address != `LROC_REG_LUMI_STATUS || !reading()) return 1'b1;
    return r.crossing + LROC_LUMI_LAG + LROC_LUMI_X0_MAX < crossing;
  endfunction

  function void check_reads();
    for (int k = 0; k < reads.size(); k++) begin
      lroc_lumi_read r;
      int            n;
      int            value;
      bit            at_change;
      r = reads[k];
      if (!decided(r)) continue;
      reads.delete(k);
      k--;
      n = r.crossing;
      case (r.address)
        `LROC_REG_LUMI_STATUS: begin
          value = 0;
          value[`LROC_LUMI_ST_COUNTING] = counting_bit.at(n) != 0;
          value[`LROC_LUMI_ST_READOUT]  = readout_bit.at(n) != 0;
          value[`LROC_LUMI_ST_SWEEP]    = sweeping(n);
          at_change = counting_bit.changed_near(n, LROC_LUMI_NEAR) ||
              readout_bit.changed_near(n, LROC_LUMI_NEAR) || sweep_near(n, LROC_LUMI_NEAR);
        end
        `LROC_REG_LUMI_NIBBLE: begin
          value = number.at(n);
          at_change = number.changed_near(n, LROC_LUMI_NEAR);
        end
        default: value = extensions(n, at_change);
      endcase
      reads_checked++;
      if (at_change) reads_near++;
      if (r.data != value)
        lroc_report::error($sformatf("register %h read in crossing %0d: %h, expected %h", r.address,
                                     n, r.data, value));
      else
        lroc_report::debug($sformatf("register %h read in crossing %0d = %h%s", r.address, n,
                                     r.data, at_change ? ", near a change" : ""));
    end
  endfunction
endclass
