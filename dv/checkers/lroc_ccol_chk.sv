// =============================================================================
// lroc_ccol_chk.sv : drain tree and marker checks for lroc_ccol
// =============================================================================
`include "lroc_defs.vh"

module lroc_ccol_chk (
    input wire                      clk_bx,
    input wire                      rst,
    input wire [               2:0] op,
    input wire [ `LROC_REGIONS-1:0] region_req,
    input wire [ `LROC_REGIONS-1:0] region_grant,
    input wire                      m_hit_valid,
    input wire                      m_hit_ready,
    input wire                      m_mk_valid,
    input wire                      m_mk_ready,
    input wire [`LROC_MARKER_W-1:0] m_mk_data,
    input wire                      done,
    input wire [ `LROC_REGIONS-1:0] region_hit,
    input wire [`LROC_COL_HITS_W-1:0] hit_sum
);

  localparam COUNT_W = `LROC_HITCNT_W;

  wire               op_drain;
  wire               hit_write;
  wire               mk_write;
  wire [COUNT_W-1:0] hits_now;

  assign op_drain  = (op == `LROC_OP_DRAIN);
  assign hit_write = m_hit_valid & m_hit_ready;
  assign mk_write  = m_mk_valid & m_mk_ready;

  // ---------------------------------------------------------------------------
  // Drain history
  // ---------------------------------------------------------------------------
  // busy_reg: a drain started in an earlier crossing has not written its marker
  // closed_reg: a marker was written and no drain op has come since
  reg               busy_reg;
  reg               closed_reg;
  reg               mk_write_reg;
  reg [COUNT_W-1:0] hits_reg;

  // Region hit pulses of the two crossings before. Like the column's hit sum
  // they pass through a reset, so they agree from the second edge on.
  reg [`LROC_COL_HITS_W-1:0] pulses_reg[0:1];
  /* verilator lint_off PROCASSINIT */
  reg [                 1:0] pulses_edges = 2'b00;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_bx) begin
    pulses_reg[0] <= `LROC_COL_HITS_W'($countones(region_hit));
    pulses_reg[1] <= pulses_reg[0];
    pulses_edges  <= {pulses_edges[0], 1'b1};
  end

  assign hits_now = (op_drain & ~busy_reg) ? {COUNT_W{1'b0}} : hits_reg;

  always @(posedge clk_bx) begin
    if (rst) begin
      busy_reg     <= 1'b0;
      closed_reg   <= 1'b0;
      mk_write_reg <= 1'b0;
      hits_reg     <= {COUNT_W{1'b0}};
    end else begin
      busy_reg     <= (busy_reg | op_drain) & ~mk_write;
      closed_reg   <= mk_write | (closed_reg & ~op_drain);
      mk_write_reg <= mk_write;
      hits_reg     <= hits_now + {{(COUNT_W - 1) {1'b0}}, hit_write};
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

  always @(posedge clk_bx) begin
    if (rst) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end

  assign check_off = rst | ~reset_done;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @(posedge clk_bx) begin
    if (!rst) begin
      assert ($onehot0(region_grant));
      assert ((region_grant & ~region_req) == {`LROC_REGIONS{1'b0}});
      assert ((region_grant == {`LROC_REGIONS{1'b0}}) ||
              ((region_req & (region_grant - 1'b1)) == {`LROC_REGIONS{1'b0}}));
      assert ((region_grant != {`LROC_REGIONS{1'b0}}) == hit_write);
      assert (!m_hit_valid || busy_reg || op_drain);
      assert (!(hit_write && mk_write));
      assert (!(hit_write && closed_reg && !op_drain));
      assert (!mk_write || (m_mk_data[`LROC_MK_HITS] == hits_now));
      assert (done == mk_write_reg);
      assert (!(op_drain && busy_reg));
      if (pulses_edges[1]) assert (hit_sum == pulses_reg[1]);
    end
  end
`else
  a_one_grant :
  assert property (@(posedge clk_bx) disable iff (check_off) $onehot0(region_grant))
  else $error("more than one drain grant in a crossing");

  a_grant_requested :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (region_grant & ~region_req) == {`LROC_REGIONS{1'b0}})
  else $error("drain grant to a region without a request");

  a_grant_priority :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (region_grant == {`LROC_REGIONS{1'b0}}) ||
      ((region_req & (region_grant - 1'b1)) == {`LROC_REGIONS{1'b0}}))
  else $error("drain grant skipped a higher-priority request");

  a_grant_written :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (region_grant != {`LROC_REGIONS{1'b0}}) == hit_write)
  else $error("drain grant without a hit FIFO write, or a write without a grant");

  a_hit_in_drain :
  assert property (@(posedge clk_bx) disable iff (check_off) !m_hit_valid || busy_reg || op_drain)
  else $error("hit word offered outside a drain");

  a_hit_or_marker :
  assert property (@(posedge clk_bx) disable iff (check_off) !(hit_write && mk_write))
  else $error("hit word and end marker written in one crossing");

  a_no_hit_after_marker :
  assert property (@(posedge clk_bx) disable iff (check_off) !(hit_write && closed_reg && !op_drain))
  else $error("hit word written after the end marker of its drain");

  a_marker_hits :
  assert property (@(posedge clk_bx) disable iff (check_off)
      !mk_write || (m_mk_data[`LROC_MK_HITS] == hits_now))
  else $error("end marker hit count differs from the hit words written");

  a_done_once :
  assert property (@(posedge clk_bx) disable iff (check_off) done == mk_write_reg)
  else $error("done is not high exactly in the crossing after a marker");

  a_hit_sum :
  assert property (@(posedge clk_bx) disable iff (check_off || !pulses_edges[1])
      hit_sum == pulses_reg[1])
  else $error("hit sum %0d differs from the %0d region hits two crossings before", hit_sum,
               pulses_reg[1]);

  a_drain_idle :
  assert property (@(posedge clk_bx) disable iff (check_off) !(op_drain && busy_reg))
  else $error("drain op while a drain is active");
`endif

endmodule

bind lroc_ccol lroc_ccol_chk u_ccol_chk (
    .clk_bx      (clk_bx),
    .rst         (rst_any_bx),
    .op          (op),
    .region_req  (region_req),
    .region_grant(region_grant),
    .m_hit_valid (m_hit_valid),
    .m_hit_ready (m_hit_ready),
    .m_mk_valid  (m_mk_valid),
    .m_mk_ready  (m_mk_ready),
    .m_mk_data   (m_mk_data),
    .done        (done),
    .region_hit  (region_hit),
    .hit_sum     (hit_sum)
);
