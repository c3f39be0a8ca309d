// =============================================================================
// lroc_trig_queue.v : request queue, event descriptors and builder port
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_queue (
    input  wire                                                clk_per,
    input  wire                                                rst_per,
    input  wire                                                rst_bx_per,
    input  wire                                                enq_valid,
    input  wire [                             `LROC_TAG_W-1:0] enq_tag,
    input  wire                                                trunc,
    input  wire                                                drain_start,
    output wire                                                cand_avail,
    output wire                                                cand_redrain,
    output wire [                             `LROC_TAG_W-1:0] cand_tag,
    input  wire                                                desc_we,
    input  wire [                             `LROC_TAG_W-1:0] desc_waddr,
    input  wire [`LROC_EVCNT_W+`LROC_BCNT_W+`LROC_HFLAG_W-1:0] desc_wdata,
    input  wire                                                win_we,
    input  wire [                             `LROC_TAG_W-1:0] win_waddr,
    input  wire [                          `LROC_OFFSET_W-1:0] win_wdata,
    input  wire [                              `LROC_TAGS-1:0] mreset_vec,
    output wire                                                m_ev_valid,
    output wire [                             `LROC_EVD_W-1:0] m_ev_desc,
    input  wire                                                m_ev_ready,
    input  wire                                                s_ev_done,
    output wire                                                m_ev_close,
    output wire                                                m_ev_mreset,
    output wire [                             `LROC_TAG_W-1:0] head_tag,
    output wire                                                ev_free
);

  // Four pointers run over one ring of tags: write, started (one past the last
  // event whose drain ever started), drain and builder. A matrix reset moves
  // the drain pointer back to the builder so that every started drain that the
  // builder still needs runs again.
  localparam TAGS = `LROC_TAGS;
  localparam TAG_W = `LROC_TAG_W;
  localparam PTR_W = TAG_W + 1;
  localparam DESC_W = `LROC_EVCNT_W + `LROC_BCNT_W + `LROC_HFLAG_W;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [1:0] SETTLE_CYCLES = 2'd2;
  localparam [1:0] SETTLE_ONE = 2'd1;

  reg  [         PTR_W-1:0] wr_ptr_reg;
  reg  [         PTR_W-1:0] wr_ptr_next;
  reg  [         PTR_W-1:0] start_ptr_reg;
  reg  [         PTR_W-1:0] start_ptr_next;
  reg  [         PTR_W-1:0] drain_ptr_reg;
  reg  [         PTR_W-1:0] drain_ptr_next;
  reg  [         PTR_W-1:0] build_ptr_reg;
  reg  [         PTR_W-1:0] build_ptr_next;

  reg  [         TAG_W-1:0] cand_tag_reg;
  reg                       cand_avail_reg;
  reg                       cand_redrain_reg;
  reg  [         TAG_W-1:0] head_tag_reg;
  reg  [               1:0] settle_reg;
  reg  [               1:0] settle_next;
  reg                       building_reg;
  reg                       building_next;
  reg                       valid_reg;
  reg                       valid_next;
  reg  [   `LROC_EVD_W-1:0] desc_reg;
  reg  [   `LROC_EVD_W-1:0] desc_next;
  reg                       close_reg;
  reg                       close_next;
  reg                       closed_reg;
  reg                       closed_next;
  reg                       mreset_reg;
  reg                       mreset_next;

  wire [         TAG_W-1:0] drain_rdata;
  wire [         TAG_W-1:0] build_rdata;
  wire [        DESC_W-1:0] desc_rdata;
  wire [`LROC_OFFSET_W-1:0] win_rdata;
  wire                      started;
  wire                      accept;
  wire                      done;
  wire                      offer;

  assign started = (build_ptr_reg != start_ptr_reg);
  assign accept  = valid_reg & m_ev_ready;
  assign done    = s_ev_done & building_reg;
  assign offer   = started & ~building_reg & ~rst_bx_per & (settle_reg == 2'd0) & ~done;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always @* begin
    wr_ptr_next    = wr_ptr_reg;
    start_ptr_next = start_ptr_reg;
    drain_ptr_next = drain_ptr_reg;
    build_ptr_next = build_ptr_reg;

    if (trunc) begin
      wr_ptr_next = start_ptr_reg;
    end else if (enq_valid) begin
      wr_ptr_next = wr_ptr_reg + PTR_ONE;
    end

    if (drain_start) begin
      drain_ptr_next = drain_ptr_reg + PTR_ONE;
      if (drain_ptr_reg == start_ptr_reg) begin
        start_ptr_next = start_ptr_reg + PTR_ONE;
      end
    end

    if (done) begin
      build_ptr_next = build_ptr_reg + PTR_ONE;
    end

    // the event being built is closed, the others are drained again
    if (rst_bx_per) begin
      drain_ptr_next = build_ptr_reg + (building_reg ? PTR_ONE : {PTR_W{1'b0}});
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      start_ptr_reg <= {PTR_W{1'b0}};
      drain_ptr_reg <= {PTR_W{1'b0}};
      build_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      wr_ptr_reg    <= wr_ptr_next;
      start_ptr_reg <= start_ptr_next;
      drain_ptr_reg <= drain_ptr_next;
      build_ptr_reg <= build_ptr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue storage, one copy per read pointer
  // ---------------------------------------------------------------------------
  lroc_ram #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_drain_ring (
      .clk  (clk_per),
      .we   (enq_valid),
      .waddr(wr_ptr_reg[TAG_W-1:0]),
      .wdata(enq_tag),
      .raddr(drain_ptr_reg[TAG_W-1:0]),
      .rdata(drain_rdata)
  );

  lroc_ram #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_build_ring (
      .clk  (clk_per),
      .we   (enq_valid),
      .waddr(wr_ptr_reg[TAG_W-1:0]),
      .wdata(enq_tag),
      .raddr(build_ptr_reg[TAG_W-1:0]),
      .rdata(build_rdata)
  );

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  lroc_ram #(
      .WIDTH(DESC_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_desc (
      .clk  (clk_per),
      .we   (desc_we),
      .waddr(desc_waddr),
      .wdata(desc_wdata),
      .raddr(head_tag_reg),
      .rdata(desc_rdata)
  );

  lroc_ram #(
      .WIDTH(`LROC_OFFSET_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_window (
      .clk  (clk_per),
      .we   (win_we),
      .waddr(win_waddr),
      .wdata(win_wdata),
      .raddr(head_tag_reg),
      .rdata(win_rdata)
  );

  // ---------------------------------------------------------------------------
  // Builder handshake
  // ---------------------------------------------------------------------------
  // The head tag and its descriptor are registered in turn, so a new head is
  // offered two cycles after the builder pointer moves.
  always @* begin
    settle_next   = (settle_reg == 2'd0) ? 2'd0 : settle_reg - SETTLE_ONE;
    building_next = building_reg;
    valid_next    = valid_reg;
    desc_next     = desc_reg;
    closed_next   = closed_reg;
    close_next    = 1'b0;

    if (~valid_reg) begin
      desc_next[`LROC_EVD_EVCNT]  = desc_rdata[DESC_W-1-:`LROC_EVCNT_W];
      desc_next[`LROC_EVD_BCNT]   = desc_rdata[`LROC_BCNT_W+`LROC_HFLAG_W-1:`LROC_HFLAG_W];
      desc_next[`LROC_EVD_TAG]    = head_tag_reg;
      desc_next[`LROC_EVD_WINDOW] = win_rdata;
      desc_next[`LROC_EVD_HFLAGS] = desc_rdata[`LROC_HFLAG_W-1:0];
    end

    if (accept) begin
      valid_next    = 1'b0;
      building_next = 1'b1;
    end else if (~valid_reg) begin
      valid_next = offer;
    end

    // matrix reset: one close per event being built
    if (rst_bx_per & building_reg & ~closed_reg & ~done) begin
      close_next  = 1'b1;
      closed_next = 1'b1;
    end

    if (done) begin
      building_next = 1'b0;
      closed_next   = 1'b0;
      settle_next   = SETTLE_CYCLES;
    end

    mreset_next = started & (mreset_vec[head_tag_reg] | rst_bx_per);
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      cand_avail_reg   <= 1'b0;
      cand_redrain_reg <= 1'b0;
      settle_reg       <= SETTLE_CYCLES;
      building_reg     <= 1'b0;
      valid_reg        <= 1'b0;
      close_reg        <= 1'b0;
      closed_reg       <= 1'b0;
      mreset_reg       <= 1'b0;
    end else begin
      cand_avail_reg   <= (drain_ptr_reg != wr_ptr_reg);
      cand_redrain_reg <= (drain_ptr_reg != start_ptr_reg);
      settle_reg       <= settle_next;
      building_reg     <= building_next;
      valid_reg        <= valid_next;
      close_reg        <= close_next;
      closed_reg       <= closed_next;
      mreset_reg       <= mreset_next;
    end
  end

  // Data registers take no reset, they are read only under valid flags.
  always @(posedge clk_per) begin
    cand_tag_reg <= drain_rdata;
    head_tag_reg <= build_rdata;
    desc_reg     <= desc_next;
  end

  assign cand_avail   = cand_avail_reg;
  assign cand_redrain = cand_redrain_reg;
  assign cand_tag     = cand_tag_reg;
  assign m_ev_valid   = valid_reg;
  assign m_ev_desc    = desc_reg;
  assign m_ev_close   = close_reg;
  assign m_ev_mreset  = mreset_reg;
  assign head_tag     = head_tag_reg;
  assign ev_free      = done;

endmodule
