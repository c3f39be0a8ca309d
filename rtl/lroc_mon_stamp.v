// =============================================================================
// lroc_mon_stamp.v : reference stamp, stamp reload, gap and desync
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_stamp #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                            clk_per,
    input  wire                            rst_per,
    input  wire                            rst_any_per,
    input  wire [       `LROC_PHASE_W-1:0] bx_phase,
    input  wire                            bcr,
    input  wire                            latency_written,
    input  wire [       `LROC_STAMP_W-1:0] cfg_latency_eff,
    input  wire [`LROC_DSY_INTERVAL_W-1:0] cfg_dsy_interval,
    output wire                            m_stamp_req_valid,
    output wire [ `LROC_REGION_ADDR_W-1:0] m_stamp_req_region,
    input  wire                            m_stamp_req_ready,
    input  wire                            s_stamp_rsp_valid,
    input  wire [       `LROC_STAMP_W-1:0] s_stamp_rsp_data,
    output wire [   `LROC_CW_RELOAD_W-1:0] cw_reload,
    output wire                            gap,
    output wire                            desync,
    output wire                            mismatch,
    output wire                            stamps_valid
);

  localparam STAMP_W = `LROC_STAMP_W;
  localparam SPAN_W = STAMP_W + 1;
  localparam INTERVAL_W = `LROC_DSY_INTERVAL_W;
  localparam RELOAD_W = `LROC_CW_RELOAD_W;
  localparam RL_VALID = 0;
  localparam RL_STAMP = 1;
  localparam RL_FLUSH = `LROC_CW_RELOAD_FLUSH - `LROC_CW_RELOAD;
  localparam [STAMP_W-1:0] ONE = 1;
  localparam [STAMP_W-1:0] RELOAD_AHEAD = 2;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam integer CCOL_LAST_N = N_COL - 1;
  localparam integer RROW_LAST_N = `LROC_RROWS - 1;
  localparam integer RCOL_LAST_N = `LROC_RCOLS - 1;
  localparam [`LROC_CCOL_W-1:0] CCOL_LAST = CCOL_LAST_N[`LROC_CCOL_W-1:0];
  localparam [`LROC_RROW_W-1:0] RROW_LAST = RROW_LAST_N[`LROC_RROW_W-1:0];
  localparam [`LROC_RCOL_W-1:0] RCOL_LAST = RCOL_LAST_N[`LROC_RCOL_W-1:0];

  wire crossing_end;
  wire cw_slot;

  assign crossing_end = (bx_phase == `LROC_PHASE_LAST);
  assign cw_slot      = (bx_phase == `LROC_PHASE_CW);

  // ---------------------------------------------------------------------------
  // Reference stamp
  // ---------------------------------------------------------------------------
  reg [STAMP_W-1:0] ref_reg;

  always @(posedge clk_per) begin
    if (rst_per) ref_reg <= {STAMP_W{1'b0}};
    else if (crossing_end) ref_reg <= ref_reg + ONE;
  end

  // ---------------------------------------------------------------------------
  // Stamp reload
  // ---------------------------------------------------------------------------
  // The word written in crossing c is evaluated by the regions in c+1, and
  // their counters must hold the reference of c+2 after it.
  reg                 reload_reset_reg;
  reg                 reload_bcr_reg;
  reg                 reload_flush_reg;
  reg  [RELOAD_W-1:0] cw_reload_reg;
  wire                reload_write;

  assign reload_write = cw_slot & ~rst_any_per & (reload_reset_reg | reload_bcr_reg | reload_flush_reg);

  always @(posedge clk_per) begin
    if (rst_per) begin
      reload_bcr_reg   <= 1'b0;
      reload_flush_reg <= 1'b0;
    end else begin
      if (bcr) reload_bcr_reg <= 1'b1;
      else if (reload_write) reload_bcr_reg <= 1'b0;
      if (latency_written) reload_flush_reg <= 1'b1;
      else if (reload_write) reload_flush_reg <= 1'b0;
    end
  end

  always @(posedge clk_per) begin
    if (rst_any_per) begin
      reload_reset_reg <= 1'b1;
      cw_reload_reg    <= {RELOAD_W{1'b0}};
    end else if (cw_slot) begin
      reload_reset_reg <= 1'b0;
      cw_reload_reg    <= {RELOAD_W{1'b0}};
      if (reload_write) begin
        cw_reload_reg[RL_VALID]          <= 1'b1;
        cw_reload_reg[RL_STAMP+:STAMP_W] <= ref_reg + RELOAD_AHEAD;
        cw_reload_reg[RL_FLUSH]          <= reload_flush_reg;
      end
    end
  end

  assign cw_reload = cw_reload_reg;

  // ---------------------------------------------------------------------------
  // Stamps valid
  // ---------------------------------------------------------------------------
  // Set from the second crossing after the reload that follows a reset, when
  // the region counters hold the reloaded value.
  reg [1:0] valid_wait_reg;
  reg       stamps_valid_reg;

  always @(posedge clk_per) begin
    if (rst_any_per) begin
      valid_wait_reg   <= 2'd0;
      stamps_valid_reg <= 1'b0;
    end else if (reload_write && reload_reset_reg) begin
      valid_wait_reg <= 2'd1;
    end else if (crossing_end && (valid_wait_reg != 2'd0)) begin
      valid_wait_reg <= (valid_wait_reg == 2'd1) ? 2'd2 : 2'd0;
      if (valid_wait_reg == 2'd2) stamps_valid_reg <= 1'b1;
    end
  end

  assign stamps_valid = stamps_valid_reg;

  // ---------------------------------------------------------------------------
  // Gap
  // ---------------------------------------------------------------------------
  // A trigger for crossing t, released in c = t + 5, has the gap when its
  // window starts before X (t - L < X, so c < X + L + 5), where X is the
  // crossing that ended the reset or took the latency write.
  reg  [SPAN_W-1:0] since_reg;
  reg               latency_written_reg;
  wire [SPAN_W-1:0] span;

  assign span = {1'b0, cfg_latency_eff} + SPAN_ONE;

  always @(posedge clk_per) begin
    if (rst_any_per) begin
      since_reg           <= {SPAN_W{1'b0}};
      latency_written_reg <= 1'b0;
    end else begin
      latency_written_reg <= latency_written;
      if (latency_written) begin
        since_reg <= {SPAN_W{1'b0}};
      end else if (crossing_end && !since_reg[SPAN_W-1]) begin
        since_reg <= since_reg + SPAN_ONE;
      end
    end
  end

  assign gap = (since_reg < span) | latency_written | latency_written_reg;

  // ---------------------------------------------------------------------------
  // Stamp checks
  // ---------------------------------------------------------------------------
  // One check is in flight at a time. Its answer comes two crossings after
  // the request was taken and holds the stamp of the crossing before.
  reg  [  INTERVAL_W-1:0] interval_reg;
  reg                     req_valid_reg;
  reg                     in_flight_reg;
  reg                     check_ok_reg;
  reg  [`LROC_CCOL_W-1:0] ccol_reg;
  reg  [`LROC_RROW_W-1:0] rrow_reg;
  reg  [`LROC_RCOL_W-1:0] rcol_reg;
  reg                     mismatch_reg;
  wire                    interval_done;
  wire                    req_take;

  assign interval_done = (interval_reg + {{(INTERVAL_W - 1) {1'b0}}, 1'b1}) >= cfg_dsy_interval;
  assign req_take      = req_valid_reg & m_stamp_req_ready;

  always @(posedge clk_per) begin
    if (rst_any_per) begin
      interval_reg <= {INTERVAL_W{1'b0}};
    end else if (crossing_end) begin
      if ((cfg_dsy_interval == {INTERVAL_W{1'b0}}) || !stamps_valid_reg || interval_done)
        interval_reg <= {INTERVAL_W{1'b0}};
      else interval_reg <= interval_reg + {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
    end
  end

  // A request already offered stays up through a matrix reset, and its answer
  // is then dropped, so the handshake is never withdrawn.
  always @(posedge clk_per) begin
    if (rst_per) begin
      req_valid_reg <= 1'b0;
      in_flight_reg <= 1'b0;
      check_ok_reg  <= 1'b0;
      ccol_reg      <= {`LROC_CCOL_W{1'b0}};
      rrow_reg      <= {`LROC_RROW_W{1'b0}};
      rcol_reg      <= {`LROC_RCOL_W{1'b0}};
      mismatch_reg  <= 1'b0;
    end else begin
      if (req_take) req_valid_reg <= 1'b0;
      else if (crossing_end && interval_done && stamps_valid_reg && !rst_any_per &&
               (cfg_dsy_interval != {INTERVAL_W{1'b0}}) && !in_flight_reg)
        req_valid_reg <= 1'b1;

      if (req_take) begin
        in_flight_reg <= 1'b1;
        check_ok_reg  <= stamps_valid_reg & ~rst_any_per;
        if (rcol_reg != RCOL_LAST) begin
          rcol_reg <= rcol_reg + {{(`LROC_RCOL_W - 1) {1'b0}}, 1'b1};
        end else begin
          rcol_reg <= {`LROC_RCOL_W{1'b0}};
          if (rrow_reg != RROW_LAST) begin
            rrow_reg <= rrow_reg + {{(`LROC_RROW_W - 1) {1'b0}}, 1'b1};
          end else begin
            rrow_reg <= {`LROC_RROW_W{1'b0}};
            ccol_reg <= (ccol_reg == CCOL_LAST) ? {`LROC_CCOL_W{1'b0}} :
                        ccol_reg + {{(`LROC_CCOL_W - 1) {1'b0}}, 1'b1};
          end
        end
      end else if (s_stamp_rsp_valid) begin
        in_flight_reg <= 1'b0;
      end

      if (rst_any_per) check_ok_reg <= 1'b0;

      mismatch_reg <= s_stamp_rsp_valid & check_ok_reg & stamps_valid_reg & ~rst_any_per &
                      (s_stamp_rsp_data != ref_reg - ONE);
    end
  end

  assign m_stamp_req_valid  = req_valid_reg;
  assign m_stamp_req_region = {ccol_reg, rrow_reg, rcol_reg};
  assign mismatch           = mismatch_reg;

  // ---------------------------------------------------------------------------
  // Desync
  // ---------------------------------------------------------------------------
  // Set by a mismatch. The first reload after it starts a count of one
  // effective latency from the crossing the regions evaluate it, and a new
  // mismatch stops the count.
  reg              desync_reg;
  reg              settle_reg;
  reg [SPAN_W-1:0] settle_left_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      desync_reg      <= 1'b0;
      settle_reg      <= 1'b0;
      settle_left_reg <= {SPAN_W{1'b0}};
    end else if (mismatch_reg) begin
      desync_reg <= 1'b1;
      settle_reg <= 1'b0;
    end else if (reload_write && desync_reg && !settle_reg) begin
      settle_reg      <= 1'b1;
      settle_left_reg <= span;
    end else if (crossing_end && settle_reg) begin
      if (settle_left_reg == SPAN_ONE) begin
        desync_reg <= 1'b0;
        settle_reg <= 1'b0;
      end
      settle_left_reg <= settle_left_reg - SPAN_ONE;
    end
  end

  assign desync = desync_reg;

endmodule
