// =============================================================================
// lroc_rst.v : reset synchronizers and cross-domain resets
// =============================================================================
module lroc_rst (
    input  wire clk_bx,
    input  wire rst_per_n,
    input  wire rst_bx_n,
    output wire rst_per,
    output wire rst_bx,
    output wire rst_any_per,
    output wire rst_any_bx,
    output wire rst_bx_per
);

  // Every synchronizer runs on clk_bx so that each internal reset is released
  // at a crossing edge. The clk_per logic sees these flops like any other
  // clk_bx flop, within one clk_per period. Each consumer group has its own
  // flop to keep the reset trees apart.
  wire either_n;

  assign either_n = rst_per_n & rst_bx_n;

  // ---------------------------------------------------------------------------
  // Periphery reset
  // ---------------------------------------------------------------------------
  lroc_sync_rst u_sync_per (
      .clk  (clk_bx),
      .rst_n(rst_per_n),
      .rst  (rst_per)
  );

  // ---------------------------------------------------------------------------
  // Matrix reset, for the matrix and for the periphery
  // ---------------------------------------------------------------------------
  lroc_sync_rst u_sync_bx (
      .clk  (clk_bx),
      .rst_n(rst_bx_n),
      .rst  (rst_bx)
  );

  lroc_sync_rst u_sync_bx_per (
      .clk  (clk_bx),
      .rst_n(rst_bx_n),
      .rst  (rst_bx_per)
  );

  // ---------------------------------------------------------------------------
  // Either reset, one flop per domain
  // ---------------------------------------------------------------------------
  lroc_sync_rst u_sync_any_per (
      .clk  (clk_bx),
      .rst_n(either_n),
      .rst  (rst_any_per)
  );

  lroc_sync_rst u_sync_any_bx (
      .clk  (clk_bx),
      .rst_n(either_n),
      .rst  (rst_any_bx)
  );

endmodule
