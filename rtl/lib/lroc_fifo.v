// =============================================================================
// lroc_fifo.v : single-clock show-ahead FIFO
// =============================================================================
module lroc_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter AW    = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_ready,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_ready,
    output wire [     AW:0] level
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [AW-1:0] LAST_ADDR = LAST_INDEX[AW-1:0];
  localparam [AW:0] FULL_LEVEL = DEPTH[AW:0];

  reg  [AW-1:0] wr_addr_reg;
  reg  [AW-1:0] wr_addr_next;
  reg  [AW-1:0] rd_addr_reg;
  reg  [AW-1:0] rd_addr_next;
  reg  [  AW:0] level_reg;
  reg  [  AW:0] level_next;

  wire          push;
  wire          pop;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  assign s_ready = (level_reg != FULL_LEVEL);
  assign m_valid = (level_reg != {(AW + 1) {1'b0}});
  assign push    = s_valid & s_ready;
  assign pop     = m_valid & m_ready;
  assign level   = level_reg;

  // ---------------------------------------------------------------------------
  // Pointers and level
  // ---------------------------------------------------------------------------
  always @* begin
    wr_addr_next = wr_addr_reg;
    rd_addr_next = rd_addr_reg;
    level_next   = level_reg;

    if (push) begin
      wr_addr_next = (wr_addr_reg == LAST_ADDR) ? {AW{1'b0}} : wr_addr_reg + 1'b1;
    end

    if (pop) begin
      rd_addr_next = (rd_addr_reg == LAST_ADDR) ? {AW{1'b0}} : rd_addr_reg + 1'b1;
    end

    if (push & ~pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop & ~push) begin
      level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_addr_reg <= {AW{1'b0}};
      rd_addr_reg <= {AW{1'b0}};
      level_reg   <= {(AW + 1) {1'b0}};
    end else begin
      wr_addr_reg <= wr_addr_next;
      rd_addr_reg <= rd_addr_next;
      level_reg   <= level_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  lroc_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_addr_reg),
      .wdata(s_data),
      .raddr(rd_addr_reg),
      .rdata(m_data)
  );

endmodule
