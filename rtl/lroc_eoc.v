// =============================================================================
// lroc_eoc.v : end-of-column hit FIFO and marker queue
// =============================================================================
`include "lroc_defs.vh"

module lroc_eoc (
    input  wire                        clk_bx,
    input  wire                        clk_per,
    input  wire                        rst_any_bx,
    input  wire                        rst_any_per,
    input  wire                        s_hit_valid,
    input  wire [`LROC_HIT_WORD_W-1:0] s_hit_data,
    output wire                        s_hit_ready,
    input  wire                        s_mk_valid,
    input  wire [  `LROC_MARKER_W-1:0] s_mk_data,
    output wire                        s_mk_ready,
    output wire                        m_hit_valid,
    output wire [`LROC_HIT_WORD_W-1:0] m_hit_data,
    input  wire                        m_hit_ready,
    output wire                        m_mk_valid,
    output wire [  `LROC_MARKER_W-1:0] m_mk_data,
    input  wire                        m_mk_ready
);

  localparam HIT_W = `LROC_HIT_WORD_W;
  localparam HIT_DEPTH = `LROC_EOC_HIT_DEPTH;
  localparam HIT_AW = `LROC_EOC_HIT_AW;
  localparam MK_W = `LROC_MARKER_W;
  localparam MK_DEPTH = `LROC_EOC_MK_DEPTH;
  localparam MK_AW = `LROC_EOC_MK_AW;

  localparam [HIT_AW:0] HIT_PTR_ONE = 1;
  localparam [MK_AW:0] MK_PTR_ONE = 1;

  // Pointers carry one wrap bit. Both clocks share their rising edges, so
  // each pointer is compared directly in the other domain without a
  // synchronizer. The write side compares against the read pointer captured
  // at its own edge, because the read pointer moves inside the crossing.

  // ---------------------------------------------------------------------------
  // Read side reset
  // ---------------------------------------------------------------------------
  // The read side takes either reset through a flop of its own, so the valid
  // gating into the builder starts here and not at the shared reset flop.
  // The flop is set at once and released one clk_per cycle after the
  // crossing edge, while both pointers are still zero.
  wire read_rst_n;
  wire read_block;

  assign read_rst_n = ~(rst_any_per | rst_any_bx);

  lroc_sync_rst #(
      .STAGES(1)
  ) u_read_rst (
      .clk  (clk_per),
      .rst_n(read_rst_n),
      .rst  (read_block)
  );

  // ---------------------------------------------------------------------------
  // Hit FIFO, write side
  // ---------------------------------------------------------------------------
  reg  [HIT_AW:0] hit_wr_ptr_reg;
  reg  [HIT_AW:0] hit_rd_seen_reg;
  reg  [HIT_AW:0] hit_rd_ptr_reg;
  wire            hit_full;
  wire            hit_push;

  assign hit_full = (hit_wr_ptr_reg[HIT_AW] != hit_rd_seen_reg[HIT_AW]) &
                    (hit_wr_ptr_reg[HIT_AW-1:0] == hit_rd_seen_reg[HIT_AW-1:0]);
  assign s_hit_ready = ~hit_full & ~rst_any_bx;
  assign hit_push = s_hit_valid & s_hit_ready;

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      hit_wr_ptr_reg  <= {(HIT_AW + 1) {1'b0}};
      hit_rd_seen_reg <= {(HIT_AW + 1) {1'b0}};
    end else begin
      if (hit_push) hit_wr_ptr_reg <= hit_wr_ptr_reg + HIT_PTR_ONE;
      hit_rd_seen_reg <= hit_rd_ptr_reg;
    end
  end

  wire [HIT_W-1:0] hit_ram_rdata;

  lroc_ram #(
      .WIDTH(HIT_W),
      .DEPTH(HIT_DEPTH),
      .AW   (HIT_AW)
  ) u_hit_ram (
      .clk  (clk_bx),
      .we   (hit_push),
      .waddr(hit_wr_ptr_reg[HIT_AW-1:0]),
      .wdata(s_hit_data),
      .raddr(hit_rd_ptr_reg[HIT_AW-1:0]),
      .rdata(hit_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Hit FIFO, read side
  // ---------------------------------------------------------------------------
  reg              hit_head_valid_reg;
  reg  [HIT_W-1:0] hit_head_reg;
  wire             hit_avail;
  wire             hit_pop;
  wire             hit_load;

  assign hit_avail = (hit_rd_ptr_reg != hit_wr_ptr_reg);
  assign hit_pop   = m_hit_valid & m_hit_ready;
  assign hit_load  = hit_avail & (~hit_head_valid_reg | hit_pop) & ~read_block;

  always @(posedge clk_per) begin
    if (read_block) begin
      hit_rd_ptr_reg <= {(HIT_AW + 1) {1'b0}};
    end else if (hit_load) begin
      hit_rd_ptr_reg <= hit_rd_ptr_reg + HIT_PTR_ONE;
    end
  end

  always @(posedge clk_per) begin
    if (read_block) hit_head_valid_reg <= 1'b0;
    else if (hit_load) hit_head_valid_reg <= 1'b1;
    else if (hit_pop) hit_head_valid_reg <= 1'b0;
  end

  always @(posedge clk_per) begin
    if (hit_load) hit_head_reg <= hit_ram_rdata;
  end

  assign m_hit_valid = hit_head_valid_reg & ~read_block;
  assign m_hit_data  = hit_head_reg;

  // ---------------------------------------------------------------------------
  // Marker queue, write side
  // ---------------------------------------------------------------------------
  reg  [MK_AW:0] mk_wr_ptr_reg;
  reg  [MK_AW:0] mk_rd_seen_reg;
  reg  [MK_AW:0] mk_rd_ptr_reg;
  wire           mk_full;
  wire           mk_push;

  assign mk_full = (mk_wr_ptr_reg[MK_AW] != mk_rd_seen_reg[MK_AW]) &
                   (mk_wr_ptr_reg[MK_AW-1:0] == mk_rd_seen_reg[MK_AW-1:0]);
  assign s_mk_ready = ~mk_full & ~rst_any_bx;
  assign mk_push = s_mk_valid & s_mk_ready;

  always @(posedge clk_bx) begin
    if (rst_any_bx) begin
      mk_wr_ptr_reg  <= {(MK_AW + 1) {1'b0}};
      mk_rd_seen_reg <= {(MK_AW + 1) {1'b0}};
    end else begin
      if (mk_push) mk_wr_ptr_reg <= mk_wr_ptr_reg + MK_PTR_ONE;
      mk_rd_seen_reg <= mk_rd_ptr_reg;
    end
  end

  wire [MK_W-1:0] mk_ram_rdata;

  lroc_ram #(
      .WIDTH(MK_W),
      .DEPTH(MK_DEPTH),
      .AW   (MK_AW)
  ) u_mk_ram (
      .clk  (clk_bx),
      .we   (mk_push),
      .waddr(mk_wr_ptr_reg[MK_AW-1:0]),
      .wdata(s_mk_data),
      .raddr(mk_rd_ptr_reg[MK_AW-1:0]),
      .rdata(mk_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Marker queue, read side
  // ---------------------------------------------------------------------------
  reg             mk_head_valid_reg;
  reg  [MK_W-1:0] mk_head_reg;
  wire            mk_avail;
  wire            mk_pop;
  wire            mk_load;

  assign mk_avail = (mk_rd_ptr_reg != mk_wr_ptr_reg);
  assign mk_pop   = m_mk_valid & m_mk_ready;
  assign mk_load  = mk_avail & (~mk_head_valid_reg | mk_pop) & ~read_block;

  always @(posedge clk_per) begin
    if (read_block) begin
      mk_rd_ptr_reg <= {(MK_AW + 1) {1'b0}};
    end else if (mk_load) begin
      mk_rd_ptr_reg <= mk_rd_ptr_reg + MK_PTR_ONE;
    end
  end

  always @(posedge clk_per) begin
    if (read_block) mk_head_valid_reg <= 1'b0;
    else if (mk_load) mk_head_valid_reg <= 1'b1;
    else if (mk_pop) mk_head_valid_reg <= 1'b0;
  end

  always @(posedge clk_per) begin
    if (mk_load) mk_head_reg <= mk_ram_rdata;
  end

  assign m_mk_valid = mk_head_valid_reg & ~read_block;
  assign m_mk_data  = mk_head_reg;

endmodule
