// =============================================================================
// lroc_mon_cnt.v : saturating event and region-loss counters
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_cnt #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                              clk_per,
    input  wire                              rst_per,
    input  wire                              clear,
    input  wire [      `LROC_CNT_EVENTS-1:0] events,
    input  wire                              lumi_ext,
    input  wire                              loss_sample,
    input  wire [N_COL*`LROC_COL_LOSS_W-1:0] col_loss,
    input  wire [         `LROC_RADDR_W-1:0] rd_addr,
    output wire [           `LROC_CNT_W-1:0] rd_value,
    input  wire [         `LROC_RADDR_W-1:0] block_addr,
    output wire [           `LROC_CNT_W-1:0] block_value
);

  localparam CNT_W = `LROC_CNT_W;
  localparam LOSS_W = `LROC_COL_LOSS_W;
  localparam ADDR_W = `LROC_RADDR_W;
  localparam EVENTS = `LROC_CNT_EVENTS;
  localparam [ADDR_W-1:0] EVENT_BASE = `LROC_REG_CNT_FRAMES;
  localparam [ADDR_W-1:0] LOSS_BASE = `LROC_REG_CNT_LOSS0;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  wire [EVENTS*CNT_W-1:0] event_flat;

  genvar idx;
  generate
    for (idx = 0; idx < EVENTS; idx = idx + 1) begin : g_event
      reg [CNT_W-1:0] count_reg;

      always @(posedge clk_per) begin
        if (rst_per || clear) count_reg <= {CNT_W{1'b0}};
        else if (events[idx] && (count_reg != CNT_MAX))
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end

      assign event_flat[idx*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Extended nibbles
  // ---------------------------------------------------------------------------
  // Kept apart from the event counters, which the monitoring blocks step
  // through.
  reg [CNT_W-1:0] lumi_ext_reg;

  always @(posedge clk_per) begin
    if (rst_per || clear) lumi_ext_reg <= {CNT_W{1'b0}};
    else if (lumi_ext && (lumi_ext_reg != CNT_MAX))
      lumi_ext_reg <= lumi_ext_reg + {{(CNT_W - 1) {1'b0}}, 1'b1};
  end

  // ---------------------------------------------------------------------------
  // Region-loss counters
  // ---------------------------------------------------------------------------
  // Only the low add and a select follow the port, because the loss sums
  // arrive late and carry hold buffers. The high part's increment and its
  // saturation test are taken from the register alone.
  localparam HIGH_W = CNT_W - LOSS_W;
  localparam [HIGH_W-1:0] HIGH_MAX = {HIGH_W{1'b1}};
  localparam [LOSS_W-1:0] LOW_MAX = {LOSS_W{1'b1}};

  wire [N_COL*CNT_W-1:0] loss_flat;

  generate
    for (idx = 0; idx < N_COL; idx = idx + 1) begin : g_loss
      reg  [ CNT_W-1:0] count_reg;
      wire [HIGH_W-1:0] high;
      wire              high_full;
      wire [HIGH_W-1:0] high_step;
      wire [  LOSS_W:0] low_sum;
      wire              carry;
      wire [ CNT_W-1:0] count_next;

      // from the register
      assign high = count_reg[CNT_W-1:LOSS_W];
      assign high_full = (high == HIGH_MAX);
      assign high_step = high_full ? HIGH_MAX : high + {{(HIGH_W - 1) {1'b0}}, 1'b1};

      // from the port
      assign low_sum = {1'b0, count_reg[LOSS_W-1:0]} + {1'b0, col_loss[idx*LOSS_W+:LOSS_W]};
      assign carry = low_sum[LOSS_W];
      assign count_next = {
        carry ? high_step : high, (carry && high_full) ? LOW_MAX : low_sum[LOSS_W-1:0]
      };

      always @(posedge clk_per) begin
        if (rst_per || clear) count_reg <= {CNT_W{1'b0}};
        else if (loss_sample) count_reg <= count_next;
      end

      assign loss_flat[idx*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  function [CNT_W-1:0] lookup;
    input [ADDR_W-1:0] addr;
    input [EVENTS*CNT_W-1:0] event_values;
    input [N_COL*CNT_W-1:0] loss_values;
    integer k;
    begin
      lookup = {CNT_W{1'b0}};
      for (k = 0; k < EVENTS; k = k + 1) begin
        if (addr == EVENT_BASE + k[ADDR_W-1:0]) lookup = event_values[k*CNT_W+:CNT_W];
      end
      for (k = 0; k < N_COL; k = k + 1) begin
        if (addr == LOSS_BASE + k[ADDR_W-1:0]) lookup = loss_values[k*CNT_W+:CNT_W];
      end
    end
  endfunction

  assign rd_value = (rd_addr == `LROC_REG_CNT_LUMI_EXT) ? lumi_ext_reg : lookup(
      rd_addr, event_flat, loss_flat
  );
  assign block_value = lookup(block_addr, event_flat, loss_flat);

endmodule
