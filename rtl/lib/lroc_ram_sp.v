// =============================================================================
// lroc_ram_sp.v : one-port RAM, PDK macro or flops
// =============================================================================
module lroc_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter AW    = 4
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // Arrays above this size go to a macro, which the synthesis flow requires.
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer BITS = WIDTH * DEPTH;

  generate
    if (BITS <= FLOP_BITS_MAX) begin : g_flops

      // -----------------------------------------------------------------------
      // Flop array with a registered read, timed like the macro
      // -----------------------------------------------------------------------
      // The array and the read register hold data only, so they take no reset.
      // A write cycle leaves the read data as it was, as in the macro model.
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) mem_reg[addr] <= wdata;
          else rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;

    end else if ((WIDTH == 39) && (DEPTH == 2048) && (AW == 11)) begin : g_macro

      // -----------------------------------------------------------------------
      // ASAP7 macro
      // -----------------------------------------------------------------------
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else begin : g_no_macro

      // The PDK has no macro of this shape. The missing module stops
      // elaboration with its name as the message.
      lroc_ram_sp_shape_has_no_pdk_macro u_error ();

    end
  endgenerate

endmodule
