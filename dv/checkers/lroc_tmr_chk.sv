// =============================================================================
// lroc_tmr_chk.sv : vote and scrubbing checks for lroc_tmr
// =============================================================================
module lroc_tmr_chk #(
    parameter WIDTH = 1
) (
    input wire             clk,
    input wire             rst,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire [WIDTH-1:0] q,
    input wire             corrected,
    input wire [WIDTH-1:0] copy_a,
    input wire [WIDTH-1:0] copy_b,
    input wire [WIDTH-1:0] copy_c
);

  reg             wr_en_reg;
  reg [WIDTH-1:0] wr_data_reg;
  reg [WIDTH-1:0] q_reg;
  reg             corrected_reg;
  reg             run_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_en_reg     <= 1'b0;
      wr_data_reg   <= {WIDTH{1'b0}};
      q_reg         <= {WIDTH{1'b0}};
      corrected_reg <= 1'b0;
      run_reg       <= 1'b0;
    end else begin
      wr_en_reg     <= wr_en;
      wr_data_reg   <= wr_data;
      q_reg         <= q;
      corrected_reg <= corrected;
      run_reg       <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The disable condition is read after the edge's own updates,
  // which is why the flag is delayed once more. The flags take an initial
  // value so that they are clear before the first edge.
  /* verilator lint_off PROCASSINIT */
  reg  reset_seen = 1'b0;
  reg  reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */
  wire check_off;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end

  assign check_off = rst | ~reset_done;

  // A single upset is gone one cycle later and never reaches q. Formal has no
  // upsets, so there the copies must always agree.
`ifdef FORMAL
  always @(posedge clk) begin
    if (!rst) begin
      assert ((copy_a == copy_b) && (copy_b == copy_c));
      assert (!corrected);
      assert (!run_reg || (q == (wr_en_reg ? wr_data_reg : q_reg)));
    end
  end
`else
  a_scrubbed :
  assert property (@(posedge clk) disable iff (check_off) corrected_reg |-> !corrected)
  else $error("copies still disagree a cycle after a correction");

  a_hold :
  assert property (@(posedge clk) disable iff (check_off) run_reg |-> (q == (wr_en_reg ? wr_data_reg : q_reg)))
  else $error("voted value changed without a write");
`endif

endmodule

bind lroc_tmr lroc_tmr_chk #(
    .WIDTH(WIDTH)
) u_tmr_chk (
    .clk      (clk),
    .rst      (rst),
    .wr_en    (wr_en),
    .wr_data  (wr_data),
    .q        (q),
    .corrected(corrected),
    .copy_a   (copy_a_reg),
    .copy_b   (copy_b_reg),
    .copy_c   (copy_c_reg)
);
