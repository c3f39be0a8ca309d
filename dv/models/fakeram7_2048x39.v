// =============================================================================
// fakeram7_2048x39.v : simulation model of the ASAP7 2048x39 RAM macro
// =============================================================================
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  // One access per enabled cycle. A read registers the word at rd_out, and a
  // write stores wd_in and leaves rd_out as it was.
  reg [38:0] mem_reg[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem_reg[addr_in] <= wd_in;
      else rd_out <= mem_reg[addr_in];
    end
  end

endmodule
