// =============================================================================
// lroc_mon_bunch.v : bunch counter and bunch check
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_bunch (
    input  wire                     clk_per,
    input  wire                     rst_per,
    input  wire [`LROC_PHASE_W-1:0] bx_phase,
    input  wire                     bcr,
    input  wire [ `LROC_BCNT_W-1:0] cfg_orbit,
    input  wire                     orbit_written,
    output wire [ `LROC_BCNT_W-1:0] bcnt,
    output wire [ `LROC_BCNT_W-1:0] bcnt_now,
    output wire                     bc_err,
    output wire                     bc_checked
);

  localparam BCNT_W = `LROC_BCNT_W;
  localparam [BCNT_W-1:0] CMD_DELAY = `LROC_CMD_DELAY;
  localparam [BCNT_W-1:0] ONE = 1;
  // crossing E after a periphery reset has count 0, so E-5 has ORBIT-5
  localparam [BCNT_W-1:0] LAG_RESET = `LROC_ORBIT_RESET - CMD_DELAY;

  // Two counts are kept. The lagging one belongs to crossing c-5, the
  // crossing of a trigger released now and of a BCR taking effect now, and
  // the other one to the current crossing for register reads.
  reg  [BCNT_W-1:0] lag_reg;
  reg  [BCNT_W-1:0] now_reg;
  reg               checked_reg;
  reg               bc_err_reg;
  wire [BCNT_W-1:0] last;

  assign last = cfg_orbit - ONE;

  function [BCNT_W-1:0] advance;
    input [BCNT_W-1:0] count;
    input [BCNT_W-1:0] wrap_at;
    begin
      advance = (count >= wrap_at) ? {BCNT_W{1'b0}} : count + ONE;
    end
  endfunction

  always @(posedge clk_per) begin
    if (rst_per) begin
      lag_reg     <= LAG_RESET;
      now_reg     <= {BCNT_W{1'b0}};
      checked_reg <= 1'b0;
      bc_err_reg  <= 1'b0;
    end else begin
      bc_err_reg <= bcr & checked_reg & (lag_reg != {BCNT_W{1'b0}});
      if (bcr) begin
        lag_reg     <= {BCNT_W{1'b0}};
        now_reg     <= CMD_DELAY;
        checked_reg <= 1'b1;
      end else begin
        if (bx_phase == `LROC_PHASE_LAST) begin
          lag_reg <= advance(lag_reg, last);
          now_reg <= advance(now_reg, last);
        end
        if (orbit_written) checked_reg <= 1'b0;
      end
    end
  end

  // a trigger released with the BCR already sees count 0
  assign bcnt       = bcr ? {BCNT_W{1'b0}} : lag_reg;
  assign bcnt_now   = now_reg;
  assign bc_err     = bc_err_reg;
  assign bc_checked = checked_reg;

endmodule
