// =============================================================================
// lroc_lane_chk.sv : handshake, choice, share and stream checks for lroc_lane
// =============================================================================
`include "lroc_defs.vh"

module lroc_lane_chk (
    input wire                     clk_per,
    input wire                     rst_per,
    input wire [`LROC_PHASE_W-1:0] bx_phase,
    input wire                     lane_enable,
    input wire                     s_data_valid,
    input wire [`LROC_BLOCK_W-1:0] s_data_block,
    input wire                     s_data_ready,
    input wire                     s_svc_valid,
    input wire [`LROC_BLOCK_W-1:0] s_svc_block,
    input wire                     s_svc_ready,
    input wire                     s_fwd_valid,
    input wire [`LROC_FRAME_W-1:0] s_fwd_block,
    input wire                     s_fwd_ready,
    input wire [ `LROC_LANE_W-1:0] lane_o,
    input wire                     pick,
    input wire                     data_waiting,
    input wire                     data_taken,
    input wire [              2:0] fifo_level,
    input wire                     frame_valid,
    input wire [              1:0] frame_sync,
    input wire [              6:0] fill
);

  localparam HIST_W = `LROC_SVC_WINDOW - 1;
  localparam [2:0] FIFO_DEPTH = 3'd4;
  localparam [6:0] WORD_BITS = `LROC_LANE_W;

  wire svc_taken;
  wire fwd_taken;
  wire svc_allowed;
  wire choice_ok;
  wire word_edge;

  assign svc_taken = s_svc_valid & s_svc_ready;
  assign fwd_taken = s_fwd_valid & s_fwd_ready;
  assign word_edge = (bx_phase == `LROC_PHASE_LAST);

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg                     data_hold_reg;
  reg [`LROC_BLOCK_W-1:0] data_block_reg;
  reg                     svc_hold_reg;
  reg [`LROC_BLOCK_W-1:0] svc_block_reg;
  reg                     fwd_hold_reg;
  reg [`LROC_FRAME_W-1:0] fwd_block_reg;
  reg                     fwd_loaded_reg;
  reg [       HIST_W-1:0] hist_reg;
  reg                     edge_reg;
  reg [ `LROC_LANE_W-1:0] lane_reg;
  reg                     on_reg;
  reg                     started_reg;
  // The initial value keeps the first formal step, before any reset edge,
  // from checking a word that no reset has cleared yet.
  reg                     rst_reg = 1'b0;

  always @(posedge clk_per) begin
    if (rst_per) begin
      data_hold_reg <= 1'b0;
      svc_hold_reg  <= 1'b0;
      fwd_hold_reg  <= 1'b0;
      fwd_loaded_reg <= 1'b0;
      hist_reg      <= {HIST_W{1'b0}};
      edge_reg      <= 1'b1;
      on_reg        <= 1'b0;
      started_reg   <= 1'b0;
    end else begin
      data_hold_reg <= s_data_valid & ~s_data_ready;
      svc_hold_reg  <= s_svc_valid & ~s_svc_ready;
      fwd_hold_reg  <= s_fwd_valid & ~s_fwd_ready;
      fwd_loaded_reg <= fwd_taken;
      edge_reg      <= word_edge;
      if (!lane_enable) begin
        hist_reg <= {HIST_W{1'b0}};
      end else if (pick) begin
        hist_reg <= {hist_reg[HIST_W-2:0], svc_taken};
      end
      if (word_edge) begin
        on_reg <= lane_enable;
      end
      if (!lane_enable) begin
        started_reg <= 1'b0;
      end else if (word_edge && (fill >= WORD_BITS)) begin
        started_reg <= 1'b1;
      end
    end
    data_block_reg <= s_data_block;
    svc_block_reg  <= s_svc_block;
    fwd_block_reg  <= s_fwd_block;
    lane_reg       <= lane_o;
    rst_reg        <= rst_per;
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

  always @(posedge clk_per) begin
    if (rst_per) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end

  assign check_off = rst_per | ~reset_done;

  // ---------------------------------------------------------------------------
  // Block choice
  // ---------------------------------------------------------------------------
  // At a pick the held service block goes when the share allows, then a
  // forwarded block, then a data block, and otherwise an idle block.
  assign svc_allowed = s_svc_valid & (hist_reg == {HIST_W{1'b0}});
  assign choice_ok = !pick ||
      (svc_taken ? svc_allowed && !fwd_taken && !data_taken :
       fwd_taken ? !svc_allowed && !data_taken :
       data_taken ? !svc_allowed && !s_fwd_valid :
       !svc_allowed && !s_fwd_valid && !data_waiting);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The block sources are other units, so the formal run takes their
  // handshakes as assumptions.
`ifdef FORMAL
  always @(posedge clk_per) begin
    if (!rst_per) begin
      assume (!data_hold_reg || (s_data_valid && (s_data_block == data_block_reg)));
      assume (!svc_hold_reg || (s_svc_valid && (s_svc_block == svc_block_reg)));
      assume (!fwd_hold_reg || (s_fwd_valid && (s_fwd_block == fwd_block_reg)));
      assume (!s_fwd_valid || (s_fwd_block[65:64] == `LROC_SYNC_DATA) ||
              (s_fwd_block[65:64] == `LROC_SYNC_CTRL));
      assert (fifo_level <= FIFO_DEPTH);
      assert (!fwd_taken || pick);
      assert (!data_taken || pick);
      assert (choice_ok);
      assert (!fwd_loaded_reg || (frame_valid && (frame_sync == fwd_block_reg[65:64])));
      assert (!svc_taken || pick);
      assert (!svc_taken || (hist_reg == {HIST_W{1'b0}}));
      assert (!frame_valid || (frame_sync == `LROC_SYNC_DATA) || (frame_sync == `LROC_SYNC_CTRL));
      assert (edge_reg || (lane_o == lane_reg));
      assert (on_reg || (lane_o == {`LROC_LANE_W{1'b0}}));
      assert (!(started_reg && lane_enable && word_edge) || (fill >= WORD_BITS));
    end else if (rst_reg) begin
      assert (lane_o == {`LROC_LANE_W{1'b0}});
    end
  end
`else
  a_data_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !data_hold_reg || (s_data_valid && (s_data_block == data_block_reg)))
  else $error("data block withdrawn or changed before it was taken");

  a_svc_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !svc_hold_reg || (s_svc_valid && (s_svc_block == svc_block_reg)))
  else $error("service block withdrawn or changed before it was taken");

  a_fwd_hold :
  assert property (@(posedge clk_per) disable iff (check_off)
      !fwd_hold_reg || (s_fwd_valid && (s_fwd_block == fwd_block_reg)))
  else $error("forwarded block withdrawn or changed before it was taken");

  a_fwd_at_pick :
  assert property (@(posedge clk_per) disable iff (check_off) !fwd_taken || pick)
  else $error("forwarded block taken outside a block slot");

  a_data_at_pick :
  assert property (@(posedge clk_per) disable iff (check_off) !data_taken || pick)
  else $error("data block taken outside a block slot");

  a_choice_order :
  assert property (@(posedge clk_per) disable iff (check_off) choice_ok)
  else $error("block slot not given to the service, forwarded, data and idle block in that order");

  a_fwd_sync :
  assert property (@(posedge clk_per) disable iff (check_off)
      !fwd_loaded_reg || (frame_valid && (frame_sync == fwd_block_reg[65:64])))
  else $error("forwarded block sent without its own sync header");

  a_fifo_level :
  assert property (@(posedge clk_per) disable iff (check_off) fifo_level <= FIFO_DEPTH)
  else $error("lane block FIFO overflow");

  a_svc_at_pick :
  assert property (@(posedge clk_per) disable iff (check_off) !svc_taken || pick)
  else $error("service block taken outside a block slot");

  a_svc_share :
  assert property (@(posedge clk_per) disable iff (check_off)
      !svc_taken || (hist_reg == {HIST_W{1'b0}}))
  else $error("two service blocks within eight blocks");

  a_sync_header :
  assert property (@(posedge clk_per) disable iff (check_off)
      !frame_valid || (frame_sync == `LROC_SYNC_DATA) || (frame_sync == `LROC_SYNC_CTRL))
  else $error("sync header neither 01 nor 10");

  a_word_at_edge :
  assert property (@(posedge clk_per) disable iff (check_off) edge_reg || (lane_o == lane_reg))
  else $error("lane word changed inside a crossing");

  a_word_off :
  assert property (@(posedge clk_per) disable iff (check_off)
      on_reg || (lane_o == {`LROC_LANE_W{1'b0}}))
  else $error("lane switched off but word not zero");

  a_stream_continuous :
  assert property (@(posedge clk_per) disable iff (check_off)
      !(started_reg && lane_enable && word_edge) || (fill >= WORD_BITS))
  else $error("gearbox ran dry in a running stream");

  a_zero_in_reset :
  assert property (@(posedge clk_per) !(rst_per && rst_reg) || (lane_o == {`LROC_LANE_W{1'b0}}))
  else $error("lane word not zero during reset");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_pick_service :
  cover property (@(posedge clk_per) disable iff (check_off) pick && svc_taken);

  c_pick_forwarded :
  cover property (@(posedge clk_per) disable iff (check_off) pick && fwd_taken);

  c_pick_data :
  cover property (@(posedge clk_per) disable iff (check_off) pick && data_taken);

  c_pick_idle :
  cover property (@(posedge clk_per) disable iff (check_off)
      pick && !svc_taken && !fwd_taken && !data_taken);

  // a service block ahead of a waiting forwarded block, a forwarded block
  // while the share holds a service block back, and one ahead of data
  c_service_over_forwarded :
  cover property (@(posedge clk_per) disable iff (check_off) svc_taken && s_fwd_valid);

  c_forwarded_in_share :
  cover property (@(posedge clk_per) disable iff (check_off) fwd_taken && s_svc_valid);

  c_forwarded_over_data :
  cover property (@(posedge clk_per) disable iff (check_off) fwd_taken && data_waiting);
`endif

endmodule

bind lroc_lane lroc_lane_chk u_lane_chk (
    .clk_per     (clk_per),
    .rst_per     (rst_per),
    .bx_phase    (bx_phase),
    .lane_enable (lane_enable),
    .s_data_valid(s_data_valid),
    .s_data_block(s_data_block),
    .s_data_ready(s_data_ready),
    .s_svc_valid (s_svc_valid),
    .s_svc_block (s_svc_block),
    .s_svc_ready (s_svc_ready),
    .s_fwd_valid (s_fwd_valid),
    .s_fwd_block (s_fwd_block),
    .s_fwd_ready (s_fwd_ready),
    .lane_o      (lane_o),
    .pick        (pick),
    .data_waiting(fifo_m_valid),
    .data_taken  (fifo_m_ready),
    .fifo_level  (fifo_level),
    .frame_valid (frame_valid_reg),
    .frame_sync  (frame_reg[65:64]),
    .fill        (fill_reg)
);
