// =============================================================================
// lroc_ram.v : flop array with one write and one read port
// =============================================================================
module lroc_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 128,
    parameter AW    = 7
) (
    input  wire             clk,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The array holds data only, so it takes no reset.
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  assign rdata = mem_reg[raddr];

endmodule
