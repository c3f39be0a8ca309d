// =============================================================================
// lroc_ccol.v : core column base, regions and drain tree
// =============================================================================
`include "lroc_defs.vh"

module lroc_ccol (
    input  wire                                      clk_bx,
    input  wire                                      rst_bx,
    input  wire                                      rst_any_bx,
    input  wire [                  `LROC_CCOL_W-1:0] col_index,
    input  wire [             `LROC_PIX_PER_COL-1:0] disc_i,
    output wire [             `LROC_PIX_PER_COL-1:0] inj_o,
    output wire [`LROC_PIX_PER_COL*`LROC_TRIM_W-1:0] trim_o,
    input  wire                                      inj_pulse,
    input  wire [                    `LROC_CW_W-1:0] cw_i,
    input  wire [                 `LROC_STAMP_W-1:0] latency_eff,
    input  wire                                      col_masked,
    output wire                                      m_hit_valid,
    output wire [              `LROC_HIT_WORD_W-1:0] m_hit_data,
    input  wire                                      m_hit_ready,
    output wire                                      m_mk_valid,
    output wire [                `LROC_MARKER_W-1:0] m_mk_data,
    input  wire                                      m_mk_ready,
    output wire                                      done,
    output wire [              `LROC_COL_LOSS_W-1:0] loss_sum,
    output wire [              `LROC_COL_HITS_W-1:0] hit_sum,
    output wire                                      stall,
    output wire                                      rvalid,
    output wire [                 `LROC_RDATA_W-1:0] rdata
);
  /*verilator no_inline_module*/

  localparam RROWS = `LROC_RROWS;
  localparam RCOLS = `LROC_RCOLS;
  localparam REGIONS = `LROC_REGIONS;
  localparam PIXELS = `LROC_PIX_PER_REGION;
  localparam PIXROWS = `LROC_PIXROWS;
  localparam TRIM_W = `LROC_TRIM_W;
  localparam RECORD_W = `LROC_RECORD_W;
  localparam LOSS_W = `LROC_LOSS_W;
  localparam RDATA_W = `LROC_RDATA_W;
  localparam COUNT_W = `LROC_HITCNT_W;
  localparam SUM_W = `LROC_COL_LOSS_W;

  // loss tree, eight region rows per group
  localparam GROUP_ROWS = 8;
  localparam GROUPS = RROWS / GROUP_ROWS;
  localparam PART_W = 8;
  localparam HITS_W = `LROC_COL_HITS_W;
  localparam HIT_PART_W = 6;

  // drain record position in the hit word
  localparam RECORD_LSB = 1;

  localparam [RECORD_W-1:0] RECORD_ZERO = {RECORD_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [REGIONS-1:0] REGION_ONE = 1;
  localparam [REGIONS*PIXELS-1:0] PIXEL_ONE = 1;

  integer                     i;

  // ---------------------------------------------------------------------------
  // Control word and region resets
  // ---------------------------------------------------------------------------
  reg     [   `LROC_CW_W-1:0] cw_reg;
  reg     [`LROC_STAMP_W-1:0] latency_eff_reg;
  reg                         col_masked_reg;
  reg                         region_rst_reg;
  reg                         region_flush_reg;

  always @(posedge clk_bx) begin
    if (rst_any_bx) cw_reg <= {`LROC_CW_W{1'b0}};
    else cw_reg <= cw_i;
  end

  // These registers are rewritten every crossing, so they take no reset.
  always @(posedge clk_bx) begin
    latency_eff_reg  <= latency_eff;
    col_masked_reg   <= col_masked;
    region_rst_reg   <= rst_bx;
    region_flush_reg <= rst_any_bx;
  end

  wire [  `LROC_OP_W-1:0] op;
  wire [ `LROC_TAG_W-1:0] op_tag;
  wire [             2:0] cfg_op;
  wire [`LROC_RROW_W-1:0] cfg_rrow;
  wire [`LROC_RCOL_W-1:0] cfg_rcol;
  wire [ `LROC_PIX_W-1:0] cfg_pix;

  assign op       = cw_reg[`LROC_CW_OP];
  assign op_tag   = cw_reg[`LROC_CW_OP_TAG];
  assign cfg_op   = cw_reg[`LROC_CW_CFG_OP];
  assign cfg_rrow = cw_reg[`LROC_CW_CFG_RROW];
  assign cfg_rcol = cw_reg[`LROC_CW_CFG_RCOL];
  assign cfg_pix  = cw_reg[`LROC_CW_CFG_PIX];

  // ---------------------------------------------------------------------------
  // Configuration access decode
  // ---------------------------------------------------------------------------
  wire                      cfg_col_hit;
  wire                      cfg_wr_pixel;
  wire                      cfg_wr_all;
  wire                      cfg_rd;
  wire                      cfg_rd_stamp;
  wire [       REGIONS-1:0] cfg_rd_vec;
  wire [REGIONS*PIXELS-1:0] cfg_we_vec;
  wire                      cfg_in_range;
  wire [`LROC_REGION_W-1:0] cfg_region;

  assign cfg_col_hit = (cw_reg[`LROC_CW_CFG_CCOL] == col_index);
  assign cfg_wr_pixel = (cfg_op == `LROC_CFG_WR_PIXEL) & cfg_col_hit;
  assign cfg_wr_all   = ((cfg_op == `LROC_CFG_WR_CCOL) & cfg_col_hit) |
                        (cfg_op == `LROC_CFG_WR_MATRIX);
  assign cfg_rd_stamp = (cfg_op == `LROC_CFG_RD_STAMP);
  assign cfg_rd = ((cfg_op == `LROC_CFG_RD_PIXEL) | cfg_rd_stamp) & cfg_col_hit;
  assign cfg_in_range = (cfg_rrow < RROWS);
  assign cfg_region = {cfg_rrow, cfg_rcol};

  // Region rows above the last one shift out of the select vectors.
  assign cfg_rd_vec = cfg_rd ? (REGION_ONE << cfg_region) : {REGIONS{1'b0}};
  assign cfg_we_vec = cfg_wr_all ? {(REGIONS * PIXELS) {1'b1}} :
                      cfg_wr_pixel ? (PIXEL_ONE << {cfg_region, cfg_pix}) :
                      {(REGIONS * PIXELS) {1'b0}};

  genvar row;
  genvar col;
  genvar pix;

  // ---------------------------------------------------------------------------
  // Drain priority tree
  // ---------------------------------------------------------------------------
  wire [         REGIONS-1:0] region_req;
  wire [         REGIONS-1:0] region_grant;
  wire [REGIONS*RECORD_W-1:0] region_record;
  wire [  REGIONS*LOSS_W-1:0] region_loss;
  wire [  REGIONS*LOSS_W-1:0] region_dropped;
  wire [         REGIONS-1:0] region_hit;
  wire [ REGIONS*RDATA_W-1:0] region_rdata;

  wire [           RROWS-1:0] row_req;
  reg  [    `LROC_RROW_W-1:0] first_row;
  wire [           RCOLS-1:0] first_row_req;
  reg  [    `LROC_RCOL_W-1:0] first_col;
  wire [  `LROC_REGION_W-1:0] first_region;
  wire                        any_req;
  wire [        RECORD_W-1:0] first_record;

  generate
    for (row = 0; row < RROWS; row = row + 1) begin : g_row_req
      assign row_req[row] = |region_req[row*RCOLS+:RCOLS];
    end
  endgenerate

  // lowest requesting region row, then lowest region column in that row
  always @* begin
    first_row = {`LROC_RROW_W{1'b0}};
    for (i = RROWS - 1; i >= 0; i = i - 1) begin
      if (row_req[i]) first_row = i[`LROC_RROW_W-1:0];
    end
  end

  // The selects below read padded copies with a power-of-two number of regions,
  // so that no index can pass the end of a vector.
  localparam REGIONS_PAD = (1 << `LROC_REGION_W);

  wire [         REGIONS_PAD-1:0] region_req_pad;
  wire [REGIONS_PAD*RECORD_W-1:0] region_record_pad;
  wire [ REGIONS_PAD*RDATA_W-1:0] region_rdata_pad;

  assign region_req_pad    = {{(REGIONS_PAD - REGIONS) {1'b0}}, region_req};
  assign region_record_pad = {{((REGIONS_PAD - REGIONS) * RECORD_W) {1'b0}}, region_record};
  assign region_rdata_pad  = {{((REGIONS_PAD - REGIONS) * RDATA_W) {1'b0}}, region_rdata};

  assign first_row_req = region_req_pad[first_row*RCOLS+:RCOLS];

  always @* begin
    first_col = {`LROC_RCOL_W{1'b0}};
    for (i = RCOLS - 1; i >= 0; i = i - 1) begin
      if (first_row_req[i]) first_col = i[`LROC_RCOL_W-1:0];
    end
  end

  assign any_req      = |row_req;
  assign first_region = {first_row, first_col};
  assign first_record = any_req ? region_record_pad[first_region*RECORD_W+:RECORD_W] : RECORD_ZERO;

  // ---------------------------------------------------------------------------
  // Drain control
  // ---------------------------------------------------------------------------
  reg                    drain_active_reg;
  reg                    drain_active_next;
  reg  [`LROC_TAG_W-1:0] drain_tag_reg;
  reg  [`LROC_TAG_W-1:0] drain_tag_next;
  reg                    marker_wait_reg;
  reg                    marker_wait_next;
  reg  [    COUNT_W-1:0] hit_count_reg;
  reg  [    COUNT_W-1:0] hit_count_next;
  reg  [    COUNT_W-1:0] dropped_count_reg;
  reg  [    COUNT_W-1:0] dropped_count_next;
  reg                    done_reg;
  reg                    stall_reg;
  reg                    drain_continue;
  reg                    drain_start;

  wire                   hit_offer;
  wire                   hit_grant;
  wire                   mk_offer;
  wire                   mk_write;
  wire                   drop_match;
  reg  [    COUNT_W-1:0] drop_sum;
  wire [    COUNT_W-1:0] dropped_total;

  // After the first crossing without a request the drain only offers its
  // marker, so no hit word can follow the marker of its tag.
  assign hit_offer = drain_active_reg & ~marker_wait_reg & ~col_masked_reg & any_req;
  assign hit_grant = hit_offer & m_hit_ready;
  assign mk_offer = drain_active_reg & ~hit_offer;
  assign mk_write = mk_offer & m_mk_ready;
  assign region_grant = hit_grant ? (REGION_ONE << first_region) : {REGIONS{1'b0}};

  // drops of the drain tag
  always @* begin
    drop_sum = COUNT_ZERO;
    for (i = 0; i < REGIONS; i = i + 1) begin
      drop_sum = drop_sum + {{(COUNT_W - LOSS_W) {1'b0}}, region_dropped[i*LOSS_W+:LOSS_W]};
    end
  end

  assign drop_match    = drain_active_reg & (op == `LROC_OP_DROP_ONE) & (op_tag == drain_tag_reg);
  assign dropped_total = drop_match ? dropped_count_reg + drop_sum : dropped_count_reg;

  // A drain op that arrives while a drain runs is ignored.
  always @* begin
    drain_continue = drain_active_reg & ~mk_write;
    drain_start = (cw_i[`LROC_CW_OP] == `LROC_OP_DRAIN) & ~drain_continue;
    drain_active_next = drain_continue | drain_start;
    drain_tag_next = drain_start ? cw_i[`LROC_CW_OP_TAG] : drain_tag_reg;
    marker_wait_next = drain_continue & mk_offer;
    hit_count_next     = drain_start ? COUNT_ZERO : hit_count_reg + (hit_grant ? COUNT_ONE : COUNT_ZERO);
    dropped_count_next = drain_start ? COUNT_ZERO : dropped_total;
  end

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      drain_active_reg  <= 1'b0;
      drain_tag_reg     <= {`LROC_TAG_W{1'b0}};
      marker_wait_reg   <= 1'b0;
      hit_count_reg     <= COUNT_ZERO;
      dropped_count_reg <= COUNT_ZERO;
      done_reg          <= 1'b0;
      stall_reg         <= 1'b0;
    end else begin
      drain_active_reg  <= drain_active_next;
      drain_tag_reg     <= drain_tag_next;
      marker_wait_reg   <= marker_wait_next;
      hit_count_reg     <= hit_count_next;
      dropped_count_reg <= dropped_count_next;
      done_reg          <= mk_write;
      stall_reg         <= hit_offer & ~m_hit_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit words and end markers
  // ---------------------------------------------------------------------------
  reg [`LROC_HIT_WORD_W-1:0] hit_word;
  reg [  `LROC_MARKER_W-1:0] mk_word;

  always @* begin
    hit_word = {`LROC_HIT_WORD_W{1'b0}};
    hit_word[`LROC_HW_RROW] = first_row;
    hit_word[`LROC_HW_RCOL] = first_col;
    hit_word[RECORD_LSB+:RECORD_W] = first_record;
  end

  always @* begin
    mk_word = {`LROC_MARKER_W{1'b0}};
    mk_word[`LROC_MK_TAG] = drain_tag_reg;
    mk_word[`LROC_MK_HITS] = hit_count_reg;
    mk_word[`LROC_MK_DROPPED] = dropped_total;
  end

  assign m_hit_valid = hit_offer;
  assign m_hit_data  = hit_word;
  assign m_mk_valid  = mk_offer;
  assign m_mk_data   = mk_word;
  assign done        = done_reg;

  // Stall leaves as a register, so it is high in the crossing after the one
  // whose grant was held back. Every path into the periphery clock must start
  // at a flop.
  assign stall       = stall_reg;

  // ---------------------------------------------------------------------------
  // Loss sum
  // ---------------------------------------------------------------------------
  reg [PART_W-1:0] loss_part_reg[0:GROUPS-1];
  reg [PART_W-1:0] loss_part_next[0:GROUPS-1];
  reg [SUM_W-1:0] loss_total_next;
  reg [SUM_W-1:0] loss_sum_reg;

  always @* begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      loss_part_next[i] = {PART_W{1'b0}};
    end
    for (i = 0; i < REGIONS; i = i + 1) begin
      loss_part_next[i/(GROUP_ROWS*RCOLS)] = loss_part_next[i/(GROUP_ROWS*RCOLS)] +
          {{(PART_W - LOSS_W) {1'b0}}, region_loss[i*LOSS_W+:LOSS_W]};
    end
  end

  always @* begin
    loss_total_next = {SUM_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      loss_total_next = loss_total_next + {{(SUM_W - PART_W) {1'b0}}, loss_part_reg[i]};
    end
  end

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      for (i = 0; i < GROUPS; i = i + 1) begin
        loss_part_reg[i] <= {PART_W{1'b0}};
      end
      loss_sum_reg <= {SUM_W{1'b0}};
    end else begin
      for (i = 0; i < GROUPS; i = i + 1) begin
        loss_part_reg[i] <= loss_part_next[i];
      end
      loss_sum_reg <= loss_total_next;
    end
  end

  assign loss_sum = loss_sum_reg;

  // ---------------------------------------------------------------------------
  // Hit sum
  // ---------------------------------------------------------------------------
  // Same groups and depth as the loss sum, so the count of the regions'
  // crossing x leaves in crossing x + 2 beside its losses.
  reg [HIT_PART_W-1:0] hit_part_reg[0:GROUPS-1];
  reg [HIT_PART_W-1:0] hit_part_next[0:GROUPS-1];
  reg [HITS_W-1:0] hit_total_next;
  reg [HITS_W-1:0] hit_sum_reg;

  always @* begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      hit_part_next[i] = {HIT_PART_W{1'b0}};
    end
    for (i = 0; i < REGIONS; i = i + 1) begin
      hit_part_next[i/(GROUP_ROWS*RCOLS)] = hit_part_next[i/(GROUP_ROWS*RCOLS)] +
          {{(HIT_PART_W - 1) {1'b0}}, region_hit[i]};
    end
  end

  always @* begin
    hit_total_next = {HITS_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      hit_total_next = hit_total_next + {{(HITS_W - HIT_PART_W) {1'b0}}, hit_part_reg[i]};
    end
  end

  // The hit sum takes no reset, so that the hits that the regions formed
  // before a matrix reset still reach the periphery. Regions in reset give no
  // pulse, so the stages hold zeros two crossings into either reset.
  always @(posedge clk_bx) begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      hit_part_reg[i] <= hit_part_next[i];
    end
    hit_sum_reg <= hit_total_next;
  end

  assign hit_sum = hit_sum_reg;

  // ---------------------------------------------------------------------------
  // Configuration read back
  // ---------------------------------------------------------------------------
  reg                rvalid_reg;
  reg  [RDATA_W-1:0] rdata_reg;
  wire [RDATA_W-1:0] rdata_sel;

  // read data of the addressed region
  assign rdata_sel = (cfg_rd & cfg_in_range) ? region_rdata_pad[cfg_region*RDATA_W+:RDATA_W] :
                     {RDATA_W{1'b0}};

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {RDATA_W{1'b0}};
    end else begin
      rvalid_reg <= cfg_rd;
      rdata_reg  <= rdata_sel;
    end
  end

  assign rvalid = rvalid_reg;
  assign rdata  = rdata_reg;

  // ---------------------------------------------------------------------------
  // Regions
  // ---------------------------------------------------------------------------
  generate
    for (row = 0; row < RROWS; row = row + 1) begin : g_rrow
      for (col = 0; col < RCOLS; col = col + 1) begin : g_rcol
        localparam integer INDEX = row * RCOLS + col;

        wire [       PIXELS-1:0] disc;
        wire [       PIXELS-1:0] inj;
        wire [PIXELS*TRIM_W-1:0] trim;

        // pixel b sits in pixel column 2 col + b mod 2, row 2 row + b / 2
        for (pix = 0; pix < PIXELS; pix = pix + 1) begin : g_pix
          localparam integer PIXEL = (2 * col + pix % 2) * PIXROWS + 2 * row + pix / 2;

          assign disc[pix]                    = disc_i[PIXEL];
          assign inj_o[PIXEL]                 = inj[pix];
          assign trim_o[PIXEL*TRIM_W+:TRIM_W] = trim[pix*TRIM_W+:TRIM_W];
        end

        lroc_region u_region (
            .clk_bx      (clk_bx),
            .rst         (region_rst_reg),
            .flush       (region_flush_reg),
            .disc_i      (disc),
            .inj_o       (inj),
            .trim_o      (trim),
            .inj_pulse   (inj_pulse),
            .masked      (col_masked_reg),
            .latency_eff (latency_eff_reg),
            .tb_valid    (cw_reg[`LROC_CW_TB_VALID]),
            .tb_tag      (cw_reg[`LROC_CW_TB_TAG]),
            .tb_offset   (cw_reg[`LROC_CW_TB_OFFSET]),
            .op          (op),
            .op_tag      (op_tag),
            .reload      (cw_reg[`LROC_CW_RELOAD]),
            .reload_stamp(cw_reg[`LROC_CW_RELOAD_STAMP]),
            .reload_flush(cw_reg[`LROC_CW_RELOAD_FLUSH]),
            .drain_active(drain_active_reg),
            .drain_tag   (drain_tag_reg),
            .drain_req   (region_req[INDEX]),
            .drain_grant (region_grant[INDEX]),
            .drain_record(region_record[INDEX*RECORD_W+:RECORD_W]),
            .loss        (region_loss[INDEX*LOSS_W+:LOSS_W]),
            .dropped     (region_dropped[INDEX*LOSS_W+:LOSS_W]),
            .hit         (region_hit[INDEX]),
            .cfg_we      (cfg_we_vec[INDEX*PIXELS+:PIXELS]),
            .cfg_wdata   (cw_reg[`LROC_CW_CFG_DATA]),
            .cfg_rd_sel  (cfg_rd_vec[INDEX]),
            .cfg_rd_stamp(cfg_rd_stamp),
            .cfg_rd_pix  (cfg_pix),
            .cfg_rdata   (region_rdata[INDEX*RDATA_W+:RDATA_W])
        );
      end
    end
  endgenerate

endmodule
