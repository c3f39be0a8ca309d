// =============================================================================
// lroc_tmr.v : triplicated register with majority vote and scrubbing
// =============================================================================
module lroc_tmr #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] q,
    output wire             corrected
);

  // Synthesis must not merge the copies, or the vote protects nothing.
  (* keep *)reg  [WIDTH-1:0] copy_a_reg;
  (* keep *)reg  [WIDTH-1:0] copy_b_reg;
  (* keep *)reg  [WIDTH-1:0] copy_c_reg;

  wire [WIDTH-1:0] vote;
  wire [WIDTH-1:0] copy_next;

  assign vote = (copy_a_reg & copy_b_reg) | (copy_a_reg & copy_c_reg) | (copy_b_reg & copy_c_reg);
  assign copy_next = wr_en ? wr_data : vote;

  // write back every cycle
  always @(posedge clk) begin
    if (rst) begin
      copy_a_reg <= RESET_VALUE;
      copy_b_reg <= RESET_VALUE;
      copy_c_reg <= RESET_VALUE;
    end else begin
      copy_a_reg <= copy_next;
      copy_b_reg <= copy_next;
      copy_c_reg <= copy_next;
    end
  end

  assign q         = vote;
  assign corrected = |((copy_a_reg ^ copy_b_reg) | (copy_a_reg ^ copy_c_reg));

endmodule
