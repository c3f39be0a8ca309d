// =============================================================================
// lroc_sync_rst.v : reset synchronizer with asynchronous assertion
// =============================================================================
module lroc_sync_rst (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  reg stage_reg;
  reg rst_reg;

  // The pin clears both flops at once, so a pulse shorter than a clock period
  // still resets the domain. Release passes through both flops.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_reg <= 1'b1;
      rst_reg   <= 1'b1;
    end else begin
      stage_reg <= 1'b0;
      rst_reg   <= stage_reg;
    end
  end

  assign rst = rst_reg;

endmodule
