// =============================================================================
// lroc_ccol_model.sv : reference model of one core column and its FIFO
// =============================================================================
package lroc_ccol_model_pkg;
  import lroc_region_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry and codes
  // ---------------------------------------------------------------------------
  localparam int RROWS = 96;
  localparam int RCOLS = 4;
  localparam int REGIONS = RROWS * RCOLS;
  localparam int PIXCOLS = 8;
  localparam int PIXROWS = 192;
  localparam int COL_PIXELS = PIXCOLS * PIXROWS;

  localparam bit [2:0] CFG_NONE = 3'd0;
  localparam bit [2:0] CFG_WR_PIXEL = 3'd1;
  localparam bit [2:0] CFG_WR_CCOL = 3'd2;
  localparam bit [2:0] CFG_WR_MATRIX = 3'd3;
  localparam bit [2:0] CFG_RD_PIXEL = 3'd4;
  localparam bit [2:0] CFG_RD_STAMP = 3'd5;

  // ---------------------------------------------------------------------------
  // Control word
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       tb_valid;
    bit [5:0] tb_tag;
    bit [1:0] tb_offset;
    bit [2:0] op;
    bit [5:0] op_tag;
    bit       reload;
    bit [8:0] reload_stamp;
    bit       reload_flush;
    bit [2:0] cfg_op;
    bit [4:0] cfg_ccol;
    bit [6:0] cfg_rrow;
    bit [1:0] cfg_rcol;
    bit [1:0] cfg_pix;
    bit [6:0] cfg_data;
  } cw_t;

  function automatic bit [54:0] pack_cw(cw_t c);
    bit [54:0] w;
    w        = '0;
    w[0]     = c.tb_valid;
    w[6:1]   = c.tb_tag;
    w[8:7]   = c.tb_offset;
    w[11:9]  = c.op;
    w[17:12] = c.op_tag;
    w[18]    = c.reload;
    w[27:19] = c.reload_stamp;
    w[28]    = c.reload_flush;
    w[31:29] = c.cfg_op;
    w[36:32] = c.cfg_ccol;
    w[43:37] = c.cfg_rrow;
    w[45:44] = c.cfg_rcol;
    w[47:46] = c.cfg_pix;
    w[54:48] = c.cfg_data;
    return w;
  endfunction

  // pixel (column c of 8, row r of 192) to region and pixel-in-region
  function automatic int region_of(int c, int r);
    return (r / 2) * RCOLS + c / 2;
  endfunction

  function automatic int pix_of(int c, int r);
    return 2 * (r % 2) + (c % 2);
  endfunction

  function automatic int bit_of(int c, int r);
    return PIXROWS * c + r;
  endfunction

  // region and pixel-in-region back to the pixel column and row
  function automatic int pixcol_of(int region, int pix);
    return 2 * (region % RCOLS) + pix % 2;
  endfunction

  function automatic int pixrow_of(int region, int pix);
    return 2 * (region / RCOLS) + pix / 2;
  endfunction

  // expected FIFO word with the bits that carry meaning
  typedef struct {
    bit [31:0] word;
    bit [31:0] care;
    int        crossing;
  } word_t;

  // ---------------------------------------------------------------------------
  // Column model
  // ---------------------------------------------------------------------------
  class ccol_model;
    region_model       r             [REGIONS];
    bit          [4:0] col_index;

    // drain state
    bit                drain_active;
    bit          [5:0] drain_tag;
    int                drain_hits;
    int                drain_dropped;

    // read-back answer of the previous crossing
    bit                rvalid;
    bit                rdata_known;
    bit          [8:0] rdata;

    // expected FIFO contents, in write order
    word_t             hits_q        [      $];
    word_t             marks_q       [      $];

    // per crossing results
    bit                granted;
    int                loss_lo;
    int                loss_hi;
    int                hits;

    // statistics
    int                n_hits;
    int                n_markers;
    int                n_dropped;
    int                n_lost;
    int                n_formed;

    function new(bit [4:0] index);
      col_index = index;
      for (int i = 0; i < REGIONS; i++) r[i] = new();
      drain_active = 1'b0;
    endfunction

    function bit [4:0] trim(int c, int row);
      return r[region_of(c, row)].trim(pix_of(c, row));
    endfunction

    function bit inj_enable(int c, int row);
      return r[region_of(c, row)].inj_enable(pix_of(c, row));
    endfunction

    function bit holds_tag(bit [5:0] tag);
      for (int i = 0; i < REGIONS; i++) if (r[i].holds_tag(tag)) return 1'b1;
      return 1'b0;
    endfunction

    function int count_tag(bit [5:0] tag);
      int n = 0;
      for (int i = 0; i < REGIONS; i++)
      for (int e = 0; e < ENTRIES; e++) if (r[i].state[e] == E_TAGGED && r[i].tag_of[e] == tag) n++;
      return n;
    endfunction

    function int occupancy();
      int n = 0;
      for (int i = 0; i < REGIONS; i++) n += r[i].occupancy();
      return n;
    endfunction

    function void clear_outputs();
      hits_q.delete();
      marks_q.delete();
    endfunction

    // -------------------------------------------------------------------------
    // One crossing
    // -------------------------------------------------------------------------
    // cw is the word registered at the edge that started the crossing; masked
    // and latency are the settings seen in it; disc is the column's
    // discriminator vector sampled at the edge that ends it; stall holds the
    // grant of this crossing back.
    function void step(int crossing, cw_t cw, bit masked, bit [8:0] latency, bit rst_matrix,
                       bit rst_any, bit [COL_PIXELS-1:0] disc, bit stall);
      region_in_t        base;
      region_in_t        rin;
      region_out_t       out;
      bit                match;
      int                grant_region;
      bit                read_now;
      int                read_region;
      bit                read_stamp;
      bit          [1:0] read_pix;
      bit                count_drop;
      bit                was_active;

      granted = 1'b0;
      loss_lo = 0;
      loss_hi = 0;
      hits = 0;

      // column base in reset
      if (rst_any) begin
        base = idle_inputs(latency);
        base.rst = rst_matrix;
        base.flush = 1'b1;
        for (int i = 0; i < REGIONS; i++) void'(r[i].step(base, region_disc(disc, i)));
        drain_active = 1'b0;
        rvalid = 1'b0;
        clear_outputs();
        return;
      end

      // common region inputs
      base = idle_inputs(latency);
      base.masked = masked;
      base.tb_valid = cw.tb_valid;
      base.tb_tag = cw.tb_tag;
      base.tb_offset = cw.tb_offset;
      base.op = cw.op;
      base.op_tag = cw.op_tag;
      base.reload = cw.reload;
      base.reload_stamp = cw.reload_stamp;
      base.reload_flush = cw.reload_flush;

      // drain start
      if (cw.op == OP_DRAIN) begin
        drain_active = 1'b1;
        drain_tag = cw.op_tag;
        drain_hits = 0;
        drain_dropped = 0;
      end
      was_active = drain_active;
      base.drain_active = drain_active;
      base.drain_tag = drain_tag;

      // grant: lowest region row, then region column
      grant_region = -1;
      if (drain_active && !masked) begin
        for (int i = 0; i < REGIONS; i++) begin
          if (r[i].lowest_request(1'b1, drain_tag) >= 0) begin
            grant_region = i;
            break;
          end
        end
      end

      // configuration access
      match = cw.cfg_ccol == col_index;
      read_now = match && (cw.cfg_op == CFG_RD_PIXEL || cw.cfg_op == CFG_RD_STAMP);
      read_region = int'(cw.cfg_rrow) * RCOLS + int'(cw.cfg_rcol);
      read_stamp = cw.cfg_op == CFG_RD_STAMP;
      read_pix = cw.cfg_pix;

      count_drop = drain_active && cw.op == OP_DROP_ONE && cw.op_tag == drain_tag;

      rvalid = 1'b0;
      for (int i = 0; i < REGIONS; i++) begin
        rin = base;
        if (i == grant_region && !stall) rin.drain_grant = 1'b1;
        case (cw.cfg_op)
          CFG_WR_PIXEL:  if (match && i == read_region) rin.cfg_we = 4'b0001 << cw.cfg_pix;
          CFG_WR_CCOL:   if (match) rin.cfg_we = 4'b1111;
          CFG_WR_MATRIX: rin.cfg_we = 4'b1111;
          default:       ;
        endcase
        rin.cfg_wdata = cw.cfg_data;
        if (read_now && i == read_region) begin
          rin.cfg_rd_sel   = 1'b1;
          rin.cfg_rd_stamp = read_stamp;
          rin.cfg_rd_pix   = read_pix;
        end
        out = r[i].step(rin, region_disc(disc, i));
        loss_lo += out.loss_lo;
        loss_hi += out.loss_hi;
        hits += out.formed;
        n_formed += out.formed;
        if (out.lost_hit) n_lost++;
        if (count_drop) drain_dropped += out.dropped_lo;
        if (read_now && i == read_region) begin
          rvalid = 1'b1;
          rdata = out.rdata;
          rdata_known = out.rdata_known;
        end
        if (out.granted_entry >= 0) begin
          word_t w;
          w.word = {7'(i / RCOLS), 2'(i % RCOLS), out.record, 1'b0};
          w.care = {9'h1FF, out.record_care, 1'b0};
          w.crossing = crossing;
          hits_q.push_back(w);
          granted = 1'b1;
          drain_hits++;
          n_hits++;
        end
      end

      // end marker once nothing of the tag requests
      if (was_active && grant_region < 0) begin
        word_t m;
        m.word = {drain_tag, 12'(drain_hits), 12'(drain_dropped), 2'b00};
        m.care = {32'hFFFF_FFFC};
        m.crossing = crossing;
        marks_q.push_back(m);
        drain_active = 1'b0;
        n_markers++;
        n_dropped += drain_dropped;
      end
    endfunction

    function bit [3:0] region_disc(bit [COL_PIXELS-1:0] disc, int i);
      bit [3:0] d;
      int       c0;
      int       r0;
      c0   = 2 * (i % RCOLS);
      r0   = 2 * (i / RCOLS);
      d[0] = disc[bit_of(c0, r0)];
      d[1] = disc[bit_of(c0+1, r0)];
      d[2] = disc[bit_of(c0, r0+1)];
      d[3] = disc[bit_of(c0+1, r0+1)];
      return d;
    endfunction

  endclass

endpackage
