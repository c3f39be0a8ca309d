// =============================================================================
// lroc_sync_rst.v : reset synchronizer with asynchronous assertion
// =============================================================================
module lroc_sync_rst #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  // Each copy is kept, so that synthesis does not merge the flops of two
  // consumer groups and rebuild one large reset net.
  (* keep *)reg  [STAGES-1:0] stage_reg;
  wire [STAGES-1:0] stage_next;

  generate
    if (STAGES > 1) begin : g_chain
      assign stage_next = {stage_reg[STAGES-2:0], 1'b0};
    end else begin : g_single
      assign stage_next = 1'b0;
    end
  endgenerate

  // The pin sets every stage at once, so a pulse shorter than a clock period
  // still resets the domain. Release passes through all stages. A single stage
  // is used only where the input is already released at an edge of clk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b1}};
    end else begin
      stage_reg <= stage_next;
    end
  end

  assign rst = stage_reg[STAGES-1];

endmodule
