// =============================================================================
// lroc_mon_svc.v : register, monitoring and luminosity blocks for lane 0
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_svc #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                            clk_per,
    input  wire                            rst_per,
    input  wire [       `LROC_PHASE_W-1:0] bx_phase,
    input  wire [`LROC_MON_INTERVAL_W-1:0] cfg_mon_interval,
    input  wire [     `LROC_RDATA16_W-1:0] status,
    input  wire [     `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire [        `LROC_BCNT_W-1:0] bcnt_now,
    output wire [       `LROC_RADDR_W-1:0] cnt_addr,
    input  wire [         `LROC_CNT_W-1:0] cnt_value,
    input  wire                            s_rb_valid,
    input  wire [       `LROC_RADDR_W-1:0] s_rb_addr,
    input  wire [     `LROC_RDATA16_W-1:0] s_rb_data,
    output wire                            s_rb_ready,
    input  wire                            s_lumi_valid,
    input  wire [       `LROC_BLOCK_W-1:0] s_lumi_block,
    output wire                            s_lumi_ready,
    output wire                            m_svc_valid,
    output wire [       `LROC_BLOCK_W-1:0] m_svc_block,
    input  wire                            m_svc_ready
);

  localparam ADDR_W = `LROC_RADDR_W;
  localparam DATA_W = `LROC_RDATA16_W;
  localparam BLOCK_W = `LROC_BLOCK_W;
  localparam ENTRY_W = ADDR_W + DATA_W;
  localparam ID_W = `LROC_CHIP_ID_W;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam INTERVAL_W = `LROC_MON_INTERVAL_W;
  localparam [COUNT_W-1:0] DEPTH_N = DEPTH;
  localparam [ADDR_W-1:0] EVENT_FIRST = `LROC_REG_CNT_FRAMES;
  localparam [ADDR_W-1:0] EVENT_LAST = `LROC_REG_CNT_TRUNC;
  localparam [ADDR_W-1:0] LOSS_FIRST = `LROC_REG_CNT_LOSS0;
  localparam integer LOSS_COUNT = N_COL;
  localparam [ADDR_W-1:0] LOSS_LAST = LOSS_FIRST + LOSS_COUNT[ADDR_W-1:0] - 8'd1;

  // ---------------------------------------------------------------------------
  // Monitoring interval
  // ---------------------------------------------------------------------------
  reg  [INTERVAL_W-1:0] interval_reg;
  reg                   mon_due_reg;
  reg  [    ADDR_W-1:0] mon_addr_reg;
  wire                  interval_done;
  wire                  mon_fire;
  wire                  mon_take;
  wire                  lumi_take;

  assign interval_done = (interval_reg + {{(INTERVAL_W - 1) {1'b0}}, 1'b1}) >= cfg_mon_interval;
  assign mon_fire      = (bx_phase == `LROC_PHASE_LAST) & (cfg_mon_interval != {INTERVAL_W{1'b0}}) &
                         interval_done;

  always @(posedge clk_per) begin
    if (rst_per) begin
      interval_reg <= {INTERVAL_W{1'b0}};
      mon_due_reg  <= 1'b0;
      mon_addr_reg <= EVENT_FIRST;
    end else begin
      if (bx_phase == `LROC_PHASE_LAST) begin
        if ((cfg_mon_interval == {INTERVAL_W{1'b0}}) || interval_done)
          interval_reg <= {INTERVAL_W{1'b0}};
        else interval_reg <= interval_reg + {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
      end

      // a due block waits for the register queue and is not repeated
      if (cfg_mon_interval == {INTERVAL_W{1'b0}}) mon_due_reg <= 1'b0;
      else if (mon_fire) mon_due_reg <= 1'b1;
      else if (mon_take) mon_due_reg <= 1'b0;

      if (mon_take) begin
        if (mon_addr_reg == EVENT_LAST) mon_addr_reg <= LOSS_FIRST;
        else if (mon_addr_reg == LOSS_LAST) mon_addr_reg <= EVENT_FIRST;
        else mon_addr_reg <= mon_addr_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign cnt_addr = mon_addr_reg;

  // ---------------------------------------------------------------------------
  // Register block queue
  // ---------------------------------------------------------------------------
  // The four places include the output stage, so that exactly four register
  // blocks can wait.
  reg  [ENTRY_W-1:0] queue_reg        [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                out_valid_reg;
  reg                out_register_reg;
  reg  [BLOCK_W-1:0] out_block_reg;
  wire [COUNT_W-1:0] waiting;
  wire               push;
  wire               load;
  wire               pop;
  wire [ENTRY_W-1:0] head;

  assign waiting    = count_reg + {{(COUNT_W - 1) {1'b0}}, out_valid_reg & out_register_reg};
  assign s_rb_ready = (waiting < DEPTH_N) & ~rst_per;
  assign push       = s_rb_valid & s_rb_ready;
  assign load       = ~out_valid_reg | m_svc_ready;
  assign pop        = load & (count_reg != {COUNT_W{1'b0}});
  assign head       = queue_reg[rd_ptr_reg];

  // ---------------------------------------------------------------------------
  // Monitoring and luminosity turns
  // ---------------------------------------------------------------------------
  // Register blocks go first. Monitoring and luminosity blocks alternate when
  // both wait, so neither can hold the other off for more than one block.
  reg lumi_turn_reg;

  assign mon_take     = load & ~pop & mon_due_reg & (~s_lumi_valid | ~lumi_turn_reg);
  assign lumi_take    = load & ~pop & s_lumi_valid & (~mon_due_reg | lumi_turn_reg);
  assign s_lumi_ready = lumi_take;

  always @(posedge clk_per) begin
    if (rst_per) lumi_turn_reg <= 1'b0;
    else if (mon_take) lumi_turn_reg <= 1'b1;
    else if (lumi_take) lumi_turn_reg <= 1'b0;
  end

  integer slot;
  always @(posedge clk_per) begin
    if (rst_per) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) queue_reg[slot] <= {ENTRY_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        queue_reg[wr_ptr_reg] <= {s_rb_addr, s_rb_data};
        wr_ptr_reg            <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (push && !pop) count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      else if (pop && !push) count_reg <= count_reg - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  always @(posedge clk_per) begin
    if (rst_per) begin
      out_valid_reg    <= 1'b0;
      out_register_reg <= 1'b0;
      out_block_reg    <= {BLOCK_W{1'b0}};
    end else if (load) begin
      out_valid_reg    <= pop | mon_take | lumi_take;
      out_register_reg <= pop;
      // The chip ID changes only in a periphery reset, which empties the queue.
      if (pop)
        out_block_reg <= {
          `LROC_BT_REGISTER, head, chip_id, {(BLOCK_W - 8 - ENTRY_W - ID_W) {1'b0}}
        };
      else if (mon_take)
        out_block_reg <= {`LROC_BT_MONITOR, status, bcnt_now, mon_addr_reg, cnt_value, chip_id};
      else if (lumi_take) out_block_reg <= s_lumi_block;
    end
  end

  assign m_svc_valid = out_valid_reg;
  assign m_svc_block = out_block_reg;

endmodule
