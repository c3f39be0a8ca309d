// =============================================================================
// lroc_region.v : 2x2 pixel region front and hit buffer
// =============================================================================
`include "lroc_defs.vh"

module lroc_region (
    input  wire                                         clk_bx,
    input  wire                                         rst,
    input  wire                                         flush,
    input  wire [             `LROC_PIX_PER_REGION-1:0] disc_i,
    output wire [             `LROC_PIX_PER_REGION-1:0] inj_o,
    output wire [`LROC_PIX_PER_REGION*`LROC_TRIM_W-1:0] trim_o,
    input  wire                                         inj_pulse,
    input  wire                                         masked,
    input  wire [                    `LROC_STAMP_W-1:0] latency_eff,
    input  wire                                         tb_valid,
    input  wire [                      `LROC_TAG_W-1:0] tb_tag,
    input  wire [                   `LROC_OFFSET_W-1:0] tb_offset,
    input  wire [                       `LROC_OP_W-1:0] op,
    input  wire [                      `LROC_TAG_W-1:0] op_tag,
    input  wire                                         reload,
    input  wire [                    `LROC_STAMP_W-1:0] reload_stamp,
    input  wire                                         reload_flush,
    input  wire                                         drain_active,
    input  wire [                      `LROC_TAG_W-1:0] drain_tag,
    output wire                                         drain_req,
    input  wire                                         drain_grant,
    output wire [                   `LROC_RECORD_W-1:0] drain_record,
    output wire [                     `LROC_LOSS_W-1:0] loss,
    output wire [                     `LROC_LOSS_W-1:0] dropped,
    output wire                                         hit,
    input  wire [             `LROC_PIX_PER_REGION-1:0] cfg_we,
    input  wire [                   `LROC_PIXCFG_W-1:0] cfg_wdata,
    input  wire                                         cfg_rd_sel,
    input  wire                                         cfg_rd_stamp,
    input  wire [                      `LROC_PIX_W-1:0] cfg_rd_pix,
    output wire [                    `LROC_RDATA_W-1:0] cfg_rdata
);
  /*verilator no_inline_module*/

  localparam PIXELS = `LROC_PIX_PER_REGION;
  localparam ENTRIES = `LROC_ENTRIES;
  localparam ENTRY_W = `LROC_ENTRY_W;
  localparam TOT_W = `LROC_TOT_W;
  localparam CFG_W = `LROC_PIXCFG_W;
  localparam TRIM_W = `LROC_TRIM_W;
  localparam COUNTS_W = PIXELS * TOT_W;
  localparam HELD_W = 1 << ENTRY_W;

  localparam [CFG_W-1:0] PIXCFG_RESET = {`LROC_TRIM_RESET, 1'b0, 1'b0};

  // ---------------------------------------------------------------------------
  // Leading edges
  // ---------------------------------------------------------------------------
  wire [PIXELS-1:0] disc_sync;
  reg  [PIXELS-1:0] disc_prev_reg;
  wire [PIXELS-1:0] pix_mask;
  wire [PIXELS-1:0] lead;

  lroc_sync #(
      .WIDTH(PIXELS)
  ) u_sync (
      .clk(clk_bx),
      .d  (disc_i),
      .q  (disc_sync)
  );

  always @(posedge clk_bx) begin
    if (rst) disc_prev_reg <= {PIXELS{1'b0}};
    else disc_prev_reg <= disc_sync;
  end

  assign lead = disc_sync & ~disc_prev_reg & ~pix_mask;

  // ---------------------------------------------------------------------------
  // Hit buffer
  // ---------------------------------------------------------------------------
  wire                      hit_stored;
  wire [       ENTRY_W-1:0] hit_entry;
  wire [        PIXELS-1:0] tot_we;
  wire [       ENTRIES-1:0] entry_held;
  wire [ `LROC_STAMP_W-1:0] stamp;
  reg  [      COUNTS_W-1:0] count_reg;
  reg  [PIXELS*ENTRY_W-1:0] entry_reg;

  lroc_rbuf u_rbuf (
      .clk_bx      (clk_bx),
      .rst         (rst),
      .flush       (flush),
      .masked      (masked),
      .latency_eff (latency_eff),
      .tb_valid    (tb_valid),
      .tb_tag      (tb_tag),
      .tb_offset   (tb_offset),
      .op          (op),
      .op_tag      (op_tag),
      .reload      (reload),
      .reload_stamp(reload_stamp),
      .reload_flush(reload_flush),
      .drain_active(drain_active),
      .drain_tag   (drain_tag),
      .drain_req   (drain_req),
      .drain_grant (drain_grant),
      .drain_record(drain_record),
      .loss        (loss),
      .dropped     (dropped),
      .hit_map     (lead),
      .hit_formed  (hit),
      .hit_stored  (hit_stored),
      .hit_entry   (hit_entry),
      .tot_we      (tot_we),
      .tot_entry   (entry_reg),
      .tot_value   (count_reg),
      .entry_held  (entry_held),
      .stamp       (stamp)
  );

  // ---------------------------------------------------------------------------
  // ToT counters
  // ---------------------------------------------------------------------------
  // A nonzero count marks a pending ToT write into the pixel's entry. The
  // count is dropped once that entry stops being Hit, which leaves code 15.
  // The four counters are added as one word, since no nibble can carry.
  wire [HELD_W-1:0] held_pad;
  reg [PIXELS-1:0] counting;
  reg [PIXELS-1:0] full;
  reg [PIXELS-1:0] held;
  wire [PIXELS-1:0] start;
  wire [PIXELS-1:0] hold;
  reg [COUNTS_W-1:0] hold_mask;
  reg [COUNTS_W-1:0] count_step;
  reg [COUNTS_W-1:0] count_start;
  reg [COUNTS_W-1:0] count_next;
  reg [PIXELS*ENTRY_W-1:0] entry_next;
  integer count_index;

  assign held_pad = {{(HELD_W - ENTRIES) {1'b0}}, entry_held};
  assign start    = lead & {PIXELS{hit_stored}};
  assign hold     = counting & held & disc_sync;
  assign tot_we   = counting & ~disc_sync;

  always @* begin
    for (count_index = 0; count_index < PIXELS; count_index = count_index + 1) begin
      counting[count_index] = |count_reg[count_index*TOT_W+:TOT_W];
      full[count_index] = &count_reg[count_index*TOT_W+:TOT_W];
      held[count_index] = held_pad[entry_reg[count_index*ENTRY_W+:ENTRY_W]];
      hold_mask[count_index*TOT_W+:TOT_W] = {TOT_W{hold[count_index]}};
      count_step[count_index*TOT_W+:TOT_W] = {
        {(TOT_W - 1) {1'b0}}, hold[count_index] & ~full[count_index]
      };
      count_start[count_index*TOT_W+:TOT_W] = {{(TOT_W - 1) {1'b0}}, start[count_index]};
      entry_next[count_index*ENTRY_W+:ENTRY_W] = start[count_index] ? hit_entry :
                                                          entry_reg[count_index*ENTRY_W+:ENTRY_W];
    end
    count_next = ((count_reg & hold_mask) + count_step) | count_start;
    if (rst) count_next = {COUNTS_W{1'b0}};
  end

  always @(posedge clk_bx) begin
    count_reg <= count_next;
    entry_reg <= entry_next;
  end

  // ---------------------------------------------------------------------------
  // Pixel configuration
  // ---------------------------------------------------------------------------
  reg     [PIXELS*CFG_W-1:0] pixcfg_reg;
  reg     [PIXELS*CFG_W-1:0] pixcfg_next;
  reg     [PIXELS*CFG_W-1:0] write_mask;
  reg     [       CFG_W-1:0] pixcfg_read;
  integer                    write_index;

  always @* begin
    for (write_index = 0; write_index < PIXELS; write_index = write_index + 1) begin
      write_mask[write_index*CFG_W+:CFG_W] = {CFG_W{cfg_we[write_index]}};
    end
    pixcfg_next = (pixcfg_reg & ~write_mask) | ({PIXELS{cfg_wdata}} & write_mask);
    if (rst) pixcfg_next = {PIXELS{PIXCFG_RESET}};
  end

  always @(posedge clk_bx) begin
    pixcfg_reg <= pixcfg_next;
  end

  genvar out;
  generate
    for (out = 0; out < PIXELS; out = out + 1) begin : g_out
      assign pix_mask[out] = pixcfg_reg[out*CFG_W+`LROC_PIXCFG_MASK];
      assign inj_o[out] = inj_pulse & pixcfg_reg[out*CFG_W+`LROC_PIXCFG_INJ];
      assign trim_o[out*TRIM_W+:TRIM_W] = pixcfg_reg[out*CFG_W+CFG_W-TRIM_W+:TRIM_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read back
  // ---------------------------------------------------------------------------
  always @* begin
    case (cfg_rd_pix)
      2'd0:    pixcfg_read = pixcfg_reg[0*CFG_W+:CFG_W];
      2'd1:    pixcfg_read = pixcfg_reg[1*CFG_W+:CFG_W];
      2'd2:    pixcfg_read = pixcfg_reg[2*CFG_W+:CFG_W];
      default: pixcfg_read = pixcfg_reg[3*CFG_W+:CFG_W];
    endcase
  end

  assign cfg_rdata = ~cfg_rd_sel ? {`LROC_RDATA_W{1'b0}} :
                     cfg_rd_stamp ? stamp :
                     {{(`LROC_RDATA_W - CFG_W) {1'b0}}, pixcfg_read};

endmodule
