// =============================================================================
// lroc_lumi_sum.v : matrix hit count, delayed bunch count and marks
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi_sum #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                              clk_per,
    input  wire                              rst_per,
    input  wire                              rst_bx_per,
    input  wire [         `LROC_PHASE_W-1:0] bx_phase,
    input  wire [N_COL*`LROC_COL_HITS_W-1:0] col_hits,
    input  wire [          `LROC_BCNT_W-1:0] bcnt,
    input  wire                              bcr,
    input  wire                              orbit_written,
    output wire                              m_cnt_valid,
    output wire [   `LROC_MATRIX_HITS_W-1:0] m_cnt_hits,
    output wire [          `LROC_BCNT_W-1:0] m_cnt_bcnt,
    output wire                              m_cnt_orbit,
    output wire                              m_cnt_mreset
);

  localparam COL_W = `LROC_COL_HITS_W;
  localparam HITS_W = `LROC_MATRIX_HITS_W;
  localparam BCNT_W = `LROC_BCNT_W;
  localparam COLS = `LROC_NCOL_CHIP;
  localparam QUADS = COLS / 4;
  localparam PAIRS = QUADS / 4;
  localparam QUAD_W = COL_W + 2;
  localparam PAIR_W = QUAD_W + 2;

  // Hit crossing h is counted by the columns in crossing h + 4 and its bunch
  // count leaves lroc_mon_bunch in h + 5. The line is written in phase 2 of
  // h + 5 and read three crossings later.
  localparam LINE = 4;
  localparam [`LROC_PHASE_W-1:0] PHASE_SAMPLE = `LROC_PHASE_COL_COUNT;
  localparam [`LROC_PHASE_W-1:0] PHASE_SHIFT = `LROC_PHASE_CMD;
  localparam [`LROC_PHASE_W-1:0] PHASE_RESET_SEEN = `LROC_PHASE_LAST;
  localparam [BCNT_W-1:0] ORBIT_RESET = `LROC_ORBIT_RESET;

  // crossings E - 6 to E - 9 after a periphery reset, so that E has count 0
  localparam [BCNT_W-1:0] BCNT_RESET_0 = ORBIT_RESET - 12'd6;
  localparam [BCNT_W-1:0] BCNT_RESET_1 = ORBIT_RESET - 12'd7;
  localparam [BCNT_W-1:0] BCNT_RESET_2 = ORBIT_RESET - 12'd8;
  localparam [BCNT_W-1:0] BCNT_RESET_3 = ORBIT_RESET - 12'd9;

  integer i;

  // ---------------------------------------------------------------------------
  // Column counts
  // ---------------------------------------------------------------------------
  // Taken in phase 1 like the loss sums, two periods after the crossing edge
  // that launched them. The chip's 32 places are kept, and the layout build
  // leaves the missing columns at zero.
  reg [COL_W-1:0] col_reg[0:N_COL-1];
  wire [COL_W-1:0] col_value[0:COLS-1];

  always @(posedge clk_per) begin
    if (rst_per) begin
      for (i = 0; i < N_COL; i = i + 1) col_reg[i] <= {COL_W{1'b0}};
    end else if (bx_phase == PHASE_SAMPLE) begin
      for (i = 0; i < N_COL; i = i + 1) col_reg[i] <= col_hits[i*COL_W+:COL_W];
    end
  end

  genvar col;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      if (col < N_COL) begin : g_real
        assign col_value[col] = col_reg[col];
      end else begin : g_none
        assign col_value[col] = {COL_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // Three stages of four, four and two inputs. The stages run every cycle, so
  // the sum of phase 1's counts is in total_reg from phase 5 to phase 4 of the
  // next crossing.
  reg [QUAD_W-1:0] quad_reg  [0:QUADS-1];
  reg [PAIR_W-1:0] pair_reg  [0:PAIRS-1];
  reg [HITS_W-1:0] total_reg;

  always @(posedge clk_per) begin
    for (i = 0; i < QUADS; i = i + 1) begin
      quad_reg[i] <= {2'b00, col_value[4*i]} + {2'b00, col_value[4*i+1]} +
          {2'b00, col_value[4*i+2]} + {2'b00, col_value[4*i+3]};
    end
    for (i = 0; i < PAIRS; i = i + 1) begin
      pair_reg[i] <= {2'b00, quad_reg[4*i]} + {2'b00, quad_reg[4*i+1]} +
          {2'b00, quad_reg[4*i+2]} + {2'b00, quad_reg[4*i+3]};
    end
    total_reg <= {1'b0, pair_reg[0]} + {1'b0, pair_reg[1]};
  end

  // ---------------------------------------------------------------------------
  // Marks
  // ---------------------------------------------------------------------------
  // The regions take the matrix reset one crossing after the periphery sees
  // it at the end of a crossing, and form no hit until the stamp reload that
  // follows it. A hit crossing h is lost to the reset when the reset is seen
  // at the end of h or of h + 1, which covers h = m - 1 to E - 1.
  reg  [    LINE:0] reset_seen_reg;
  reg  [BCNT_W-1:0] bcnt_before_reg;
  wire              bcr_moved;
  wire              mreset_mark;

  always @(posedge clk_per) begin
    if (rst_per) begin
      reset_seen_reg  <= {(LINE + 1) {1'b0}};
      bcnt_before_reg <= {BCNT_W{1'b0}};
    end else begin
      if (bx_phase == PHASE_RESET_SEEN) reset_seen_reg <= {reset_seen_reg[LINE-1:0], rst_bx_per};
      if (bx_phase == PHASE_SAMPLE) bcnt_before_reg <= bcnt;
    end
  end

  // the count that the chip had for the BCR's first crossing, before the BCR
  assign bcr_moved   = bcr & (bcnt_before_reg != {BCNT_W{1'b0}});
  assign mreset_mark = reset_seen_reg[LINE] | reset_seen_reg[LINE-1];

  // ---------------------------------------------------------------------------
  // Crossing line
  // ---------------------------------------------------------------------------
  // Entry 0 takes hit crossing c - 5 in phase 2 of crossing c, with its count,
  // its bunch count and the mark of an ORBIT write taking effect now. A BCR
  // taking effect now marks c - 6 on its way from entry 0 to entry 1.
  reg  [HITS_W-1:0] hits_reg   [0:LINE-1];
  reg  [BCNT_W-1:0] bcnt_reg   [0:LINE-1];
  reg  [  LINE-1:0] orbit_reg;
  reg  [  LINE-1:0] mreset_reg;
  reg               valid_reg;
  wire              shift;

  assign shift = (bx_phase == PHASE_SHIFT);

  always @(posedge clk_per) begin
    if (rst_per) begin
      for (i = 0; i < LINE; i = i + 1) hits_reg[i] <= {HITS_W{1'b0}};
      bcnt_reg[0] <= BCNT_RESET_0;
      bcnt_reg[1] <= BCNT_RESET_1;
      bcnt_reg[2] <= BCNT_RESET_2;
      bcnt_reg[3] <= BCNT_RESET_3;
      orbit_reg   <= {LINE{1'b0}};
      mreset_reg  <= {LINE{1'b0}};
      valid_reg   <= 1'b0;
    end else begin
      valid_reg <= shift;
      if (shift) begin
        hits_reg[0] <= total_reg;
        bcnt_reg[0] <= bcnt;
        for (i = 1; i < LINE; i = i + 1) begin
          hits_reg[i] <= hits_reg[i-1];
          bcnt_reg[i] <= bcnt_reg[i-1];
        end
        orbit_reg  <= {orbit_reg[LINE-2:1], orbit_reg[0] | bcr_moved, orbit_written};
        mreset_reg <= {mreset_reg[LINE-2:0], mreset_mark};
      end
    end
  end

  assign m_cnt_valid  = valid_reg;
  assign m_cnt_hits   = hits_reg[LINE-1];
  assign m_cnt_bcnt   = bcnt_reg[LINE-1];
  assign m_cnt_orbit  = orbit_reg[LINE-1];
  assign m_cnt_mreset = mreset_reg[LINE-1];

endmodule
