// =============================================================================
// lroc_region_model.sv : reference model of one region and its buffer
// =============================================================================
package lroc_region_model_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and codes
  // ---------------------------------------------------------------------------
  localparam int ENTRIES = 6;
  localparam int PIXELS = 4;
  localparam int TOT_OVF = 15;

  localparam bit [2:0] OP_NONE = 3'd0;
  localparam bit [2:0] OP_DRAIN = 3'd1;
  localparam bit [2:0] OP_DROP_ONE = 3'd2;
  localparam bit [2:0] OP_DROP_ALL_BUT = 3'd3;
  localparam bit [2:0] OP_DROP_ALL = 3'd4;

  localparam bit [6:0] CFG_RESET = 7'b10000_0_0;

  typedef enum bit [1:0] {
    E_FREE,
    E_HIT,
    E_TAGGED
  } entry_state_e;

  // ---------------------------------------------------------------------------
  // Inputs of one crossing, as the region evaluates them
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       rst;
    bit       flush;
    bit       masked;
    bit [8:0] latency_eff;
    bit       tb_valid;
    bit [5:0] tb_tag;
    bit [1:0] tb_offset;
    bit [2:0] op;
    bit [5:0] op_tag;
    bit       reload;
    bit [8:0] reload_stamp;
    bit       reload_flush;
    bit       drain_active;
    bit [5:0] drain_tag;
    bit       drain_grant;
    bit [3:0] cfg_we;
    bit [6:0] cfg_wdata;
    bit       cfg_rd_sel;
    bit       cfg_rd_stamp;
    bit [1:0] cfg_rd_pix;
  } region_in_t;

  // ---------------------------------------------------------------------------
  // Expected outputs of one crossing
  // ---------------------------------------------------------------------------
  // Counts are given as ranges where the documents leave the count open.
  typedef struct {
    bit        check;
    bit        req_known;
    bit        drain_req;
    bit [21:0] record;
    bit [21:0] record_care;
    int        loss_lo;
    int        loss_hi;
    int        dropped_lo;
    int        dropped_hi;
    bit        rdata_known;
    bit [8:0]  rdata;
    int        granted_entry;
    bit        stored;
    int        alloc_entry;
    bit        lost_hit;
    bit        formed;
  } region_out_t;

  function automatic region_in_t idle_inputs(bit [8:0] latency_eff);
    region_in_t in;
    in = '{default: '0};
    in.latency_eff = latency_eff;
    return in;
  endfunction

  function automatic bit drop_matches(bit [2:0] op, bit [5:0] op_tag, bit [5:0] tag);
    case (op)
      OP_DROP_ONE:     return tag == op_tag;
      OP_DROP_ALL_BUT: return tag != op_tag;
      OP_DROP_ALL:     return 1'b1;
      default:         return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Region model
  // ---------------------------------------------------------------------------
  class region_model;

    // buffer entries
    entry_state_e       state         [ENTRIES];
    bit           [8:0] stamp_of      [ENTRIES];
    bit           [5:0] tag_of        [ENTRIES];
    bit           [1:0] offset_of     [ENTRIES];
    bit           [3:0] map_of        [ENTRIES];
    bit           [3:0] tot_of        [ENTRIES] [PIXELS];

    // stamp counter
    bit           [8:0] stamp;
    bit                 stamp_valid;

    // pixel front
    bit           [6:0] cfg           [ PIXELS];
    bit           [3:0] disc_d1;
    bit           [3:0] disc_d2;
    bit           [3:0] disc_d3;
    bit                 pend_valid    [ PIXELS];
    int                 pend_entry    [ PIXELS];
    int                 pend_count    [ PIXELS];

    // statistics
    int                 hits_stored;
    int                 hits_lost;
    int                 hits_tagged;
    int                 reload_losses;
    int                 hits_formed;

    function new();
      reset_all();
      disc_d1 = '0;
      disc_d2 = '0;
      disc_d3 = '0;
    endfunction

    function void reset_entries();
      for (int e = 0; e < ENTRIES; e++) state[e] = E_FREE;
      for (int p = 0; p < PIXELS; p++) pend_valid[p] = 1'b0;
      stamp_valid = 1'b0;
    endfunction

    function void reset_all();
      reset_entries();
      for (int p = 0; p < PIXELS; p++) cfg[p] = CFG_RESET;
    endfunction

    function int occupancy();
      int n = 0;
      for (int e = 0; e < ENTRIES; e++) if (state[e] != E_FREE) n++;
      return n;
    endfunction

    function int count_state(entry_state_e s);
      int n = 0;
      for (int e = 0; e < ENTRIES; e++) if (state[e] == s) n++;
      return n;
    endfunction

    function bit holds_tag(bit [5:0] tag);
      for (int e = 0; e < ENTRIES; e++) if (state[e] == E_TAGGED && tag_of[e] == tag) return 1'b1;
      return 1'b0;
    endfunction

    // nothing to do but count the stamp
    function bit quiet();
      if (disc_d1 != 0 || disc_d2 != 0 || disc_d3 != 0) return 1'b0;
      for (int e = 0; e < ENTRIES; e++) if (state[e] != E_FREE) return 1'b0;
      return 1'b1;
    endfunction

    function bit [4:0] trim(int p);
      return cfg[p][6:2];
    endfunction

    function bit inj_enable(int p);
      return cfg[p][1];
    endfunction

    function bit [3:0] leading_edges();
      bit [3:0] edges;
      for (int p = 0; p < PIXELS; p++) edges[p] = disc_d2[p] & ~disc_d3[p] & ~cfg[p][0];
      return edges;
    endfunction

    // lowest Tagged entry of the drain tag, or -1
    function int lowest_request(bit drain_active, bit [5:0] drain_tag);
      if (!drain_active) return -1;
      for (int e = 0; e < ENTRIES; e++)
      if (state[e] == E_TAGGED && tag_of[e] == drain_tag) return e;
      return -1;
    endfunction

    function bit [21:0] record_of(int e);
      return {map_of[e], tot_of[e][3], tot_of[e][2], tot_of[e][1], tot_of[e][0], offset_of[e]};
    endfunction

    function bit [21:0] record_care_of(int e);
      bit [21:0] care;
      care = {4'hF, 16'h0000, 2'b11};
      for (int p = 0; p < PIXELS; p++) if (map_of[e][p]) care[2+4*p+:4] = 4'hF;
      return care;
    endfunction

    // -------------------------------------------------------------------------
    // Outputs of the crossing, from the state at its start
    // -------------------------------------------------------------------------
    function region_out_t peek(region_in_t in);
      region_out_t out;
      int          req;
      out = '{default: '0};
      out.granted_entry = -1;
      out.alloc_entry = -1;
      out.check = !in.rst && !in.flush;
      out.req_known = out.check && !in.masked;
      req = lowest_request(in.drain_active, in.drain_tag);
      out.drain_req = req >= 0;
      if (req >= 0) begin
        out.record = record_of(req);
        out.record_care = record_care_of(req);
      end
      out.rdata_known = 1'b1;
      if (!in.cfg_rd_sel) out.rdata = '0;
      else if (in.cfg_rd_stamp) begin
        out.rdata = stamp;
        out.rdata_known = stamp_valid && !in.rst && !in.flush;
      end else out.rdata = {2'b00, cfg[in.cfg_rd_pix]};
      return out;
    endfunction

    // -------------------------------------------------------------------------
    // One crossing: outputs, then the state at its end
    // -------------------------------------------------------------------------
    // disc_now is the discriminator value sampled at the edge that ends the
    // crossing; it reaches the edge detector two crossings later.
    function region_out_t step(region_in_t in, bit [3:0] disc_now);
      region_out_t       out;
      bit          [8:0] expiring;
      bit          [3:0] edges;
      bit          [3:0] high_now;
      bit          [3:0] falls;
      bit                expire       [ENTRIES];
      bit                tag_now      [ENTRIES];
      bit                freed        [ENTRIES];
      bit                reload_frees;
      int                grant_entry;
      int                alloc;

      out = peek(in);
      high_now = disc_d2;
      falls = ~disc_d2 & disc_d3;
      edges = leading_edges();

      // matrix reset
      if (in.rst) begin
        reset_all();
        shift_disc(disc_now);
        return out;
      end

      // either reset
      if (in.flush) begin
        reset_entries();
        stamp = stamp + 9'd1;
        apply_cfg(in);
        shift_disc(disc_now);
        return out;
      end

      // column mask
      if (in.masked) begin
        int untagged = count_state(E_HIT);
        reload_frees = in.reload && stamp_valid &&
            (in.reload_stamp != 9'(stamp + 9'd1) || in.reload_flush);
        for (int e = 0; e < ENTRIES; e++) state[e] = E_FREE;
        for (int p = 0; p < PIXELS; p++) pend_valid[p] = 1'b0;
        out.loss_lo = 0;
        out.loss_hi = reload_frees ? untagged : 0;
        out.dropped_lo = 0;
        out.dropped_hi = ENTRIES;
        advance_stamp(in);
        apply_cfg(in);
        shift_disc(disc_now);
        return out;
      end

      expiring = 9'(stamp - in.latency_eff);
      reload_frees = in.reload && stamp_valid &&
          (in.reload_stamp != 9'(stamp + 9'd1) || in.reload_flush);
      grant_entry = (in.drain_grant && out.drain_req) ?
          lowest_request(in.drain_active, in.drain_tag) : -1;
      out.granted_entry = grant_entry;

      // expiry, tagging, drops, grant and reload
      for (int e = 0; e < ENTRIES; e++) begin
        expire[e]  = stamp_valid && state[e] == E_HIT && stamp_of[e] == expiring;
        tag_now[e] = expire[e] && in.tb_valid;
        freed[e]   = 1'b0;
        if (state[e] == E_TAGGED) begin
          if (e == grant_entry) freed[e] = 1'b1;
          else if (drop_matches(in.op, in.op_tag, tag_of[e])) begin
            freed[e] = 1'b1;
            out.dropped_lo++;
            out.dropped_hi++;
          end
        end else if (state[e] == E_HIT) begin
          if (tag_now[e]) begin
            if (drop_matches(in.op, in.op_tag, in.tb_tag)) begin
              freed[e] = 1'b1;
              out.dropped_lo++;
              out.dropped_hi++;
            end
          end else if (expire[e]) begin
            freed[e] = 1'b1;
          end else if (reload_frees) begin
            freed[e] = 1'b1;
            out.loss_lo++;
            out.loss_hi++;
            reload_losses++;
          end
        end
      end

      // time over threshold of pending pixels
      for (int p = 0; p < PIXELS; p++) begin
        if (pend_valid[p]) begin
          int e = pend_entry[p];
          if (freed[e]) pend_valid[p] = 1'b0;
          else if (tag_now[e]) begin
            tot_of[e][p]  = 4'(TOT_OVF);
            pend_valid[p] = 1'b0;
          end else if (falls[p]) begin
            tot_of[e][p]  = 4'(pend_count[p] > TOT_OVF ? TOT_OVF : pend_count[p]);
            pend_valid[p] = 1'b0;
          end else if (high_now[p]) begin
            if (pend_count[p] < TOT_OVF) pend_count[p]++;
          end
        end
      end

      // A region hit is formed by the leading edges of an unmasked region out
      // of reset with valid stamps, whether it is then stored or lost.
      if (edges != 0 && stamp_valid) begin
        out.formed = 1'b1;
        hits_formed++;
      end

      // allocation against the entries free at the start of the crossing
      // A hit in the crossing of a changing or flushing reload is lost.
      alloc = -1;
      if (edges != 0 && stamp_valid && reload_frees) begin
        out.loss_lo++;
        out.loss_hi++;
        out.lost_hit = 1'b1;
        hits_lost++;
        reload_losses++;
      end else if (edges != 0 && stamp_valid) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (state[e] == E_FREE) begin
            alloc = e;
            break;
          end
        end
        if (alloc < 0) begin
          out.loss_lo++;
          out.loss_hi++;
          out.lost_hit = 1'b1;
          hits_lost++;
        end
      end

      // next state
      for (int e = 0; e < ENTRIES; e++) begin
        if (freed[e]) state[e] = E_FREE;
        else if (tag_now[e]) begin
          state[e] = E_TAGGED;
          tag_of[e] = in.tb_tag;
          offset_of[e] = in.tb_offset;
          hits_tagged++;
        end
      end
      if (alloc >= 0) begin
        state[alloc] = E_HIT;
        stamp_of[alloc] = stamp;
        map_of[alloc] = edges;
        for (int p = 0; p < PIXELS; p++) begin
          tot_of[alloc][p] = 4'd0;
          if (edges[p]) begin
            pend_valid[p] = 1'b1;
            pend_entry[p] = alloc;
            pend_count[p] = 1;
          end
        end
        out.stored = 1'b1;
        out.alloc_entry = alloc;
        hits_stored++;
      end

      advance_stamp(in);
      apply_cfg(in);
      shift_disc(disc_now);
      return out;
    endfunction

    function void advance_stamp(region_in_t in);
      if (in.reload) begin
        stamp = in.reload_stamp;
        stamp_valid = 1'b1;
      end else stamp = stamp + 9'd1;
    endfunction

    function void apply_cfg(region_in_t in);
      for (int p = 0; p < PIXELS; p++) if (in.cfg_we[p]) cfg[p] = in.cfg_wdata;
    endfunction

    function void shift_disc(bit [3:0] disc_now);
      disc_d3 = disc_d2;
      disc_d2 = disc_d1;
      disc_d1 = disc_now;
    endfunction

  endclass

endpackage
