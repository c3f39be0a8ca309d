// =============================================================================
// lroc_mon_inj.v : injection pulse sequencer and automatic trigger
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon_inj (
    input  wire                          clk_per,
    input  wire                          rst_per,
    input  wire [     `LROC_PHASE_W-1:0] bx_phase,
    input  wire                          inject,
    input  wire                          cfg_inj_auto,
    input  wire [`LROC_INJ_COARSE_W-1:0] cfg_inj_coarse,
    input  wire [  `LROC_INJ_FINE_W-1:0] cfg_inj_fine,
    input  wire [ `LROC_INJ_WIDTH_W-1:0] cfg_inj_width,
    input  wire [     `LROC_STAMP_W-1:0] cfg_latency,
    output wire                          inj_pulse,
    output wire                          inj_trig
);

  localparam PHASE_W = `LROC_PHASE_W;
  localparam COARSE_W = `LROC_INJ_COARSE_W;
  localparam WIDTH_W = `LROC_INJ_WIDTH_W;
  localparam XCNT_W = 11;
  localparam [PHASE_W-1:0] PHASE_RELEASE = `LROC_PHASE_CMD - 4'd1;
  localparam [XCNT_W-1:0] ONE = 1;
  // the command crossing, the crossing to P and the release delay after P+L
  localparam [XCNT_W-1:0] RELEASE_EXTRA = `LROC_CMD_DELAY + 1;

  // ---------------------------------------------------------------------------
  // Start of a sequence
  // ---------------------------------------------------------------------------
  // Counting starts at the command crossing D. The pulse starts at phase
  // fine of crossing D+1+coarse, so the pulse flop is set in the cycle
  // before, which is phase 9 of the previous crossing when fine is 0.
  wire [PHASE_W-1:0] fine;
  wire [ XCNT_W-1:0] coarse;
  wire [ XCNT_W-1:0] start_crossing;
  wire [PHASE_W-1:0] start_phase;
  wire [ XCNT_W-1:0] release_crossing;

  assign fine = (cfg_inj_fine > `LROC_PHASE_LAST) ? `LROC_PHASE_LAST : cfg_inj_fine;
  assign coarse = {{(XCNT_W - COARSE_W) {1'b0}}, cfg_inj_coarse};
  assign start_crossing = (fine == {PHASE_W{1'b0}}) ? coarse : coarse + ONE;
  assign start_phase = (fine == {PHASE_W{1'b0}}) ? `LROC_PHASE_LAST : fine - 4'd1;
  assign release_crossing = coarse + {{(XCNT_W - `LROC_STAMP_W) {1'b0}}, cfg_latency} + RELEASE_EXTRA;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  reg                active_reg;
  reg                started_reg;
  reg                auto_reg;
  reg                released_reg;
  reg  [ XCNT_W-1:0] crossing_reg;
  reg  [ XCNT_W-1:0] start_crossing_reg;
  reg  [PHASE_W-1:0] start_phase_reg;
  reg  [ XCNT_W-1:0] release_crossing_reg;
  reg  [WIDTH_W-1:0] width_reg;
  reg                pulse_reg;
  reg  [WIDTH_W-1:0] pulse_left_reg;
  reg                trig_reg;
  wire               start;
  wire               release_now;
  wire               done;

  assign start = active_reg & ~started_reg & (crossing_reg == start_crossing_reg) &
                 (bx_phase == start_phase_reg);
  assign release_now = active_reg & auto_reg & ~released_reg &
                       (crossing_reg == release_crossing_reg) & (bx_phase == PHASE_RELEASE);
  assign done = active_reg & started_reg & ~pulse_reg & (~auto_reg | released_reg);

  // An injection command that arrives during a sequence is ignored.
  always @(posedge clk_per) begin
    if (rst_per) begin
      active_reg           <= 1'b0;
      started_reg          <= 1'b0;
      auto_reg             <= 1'b0;
      released_reg         <= 1'b0;
      crossing_reg         <= {XCNT_W{1'b0}};
      start_crossing_reg   <= {XCNT_W{1'b0}};
      start_phase_reg      <= {PHASE_W{1'b0}};
      release_crossing_reg <= {XCNT_W{1'b0}};
      width_reg            <= {WIDTH_W{1'b0}};
      pulse_reg            <= 1'b0;
      pulse_left_reg       <= {WIDTH_W{1'b0}};
      trig_reg             <= 1'b0;
    end else begin
      trig_reg <= release_now;

      if (inject && !active_reg) begin
        active_reg           <= 1'b1;
        started_reg          <= 1'b0;
        released_reg         <= 1'b0;
        auto_reg             <= cfg_inj_auto;
        crossing_reg         <= {XCNT_W{1'b0}};
        start_crossing_reg   <= start_crossing;
        start_phase_reg      <= start_phase;
        release_crossing_reg <= release_crossing;
        width_reg            <= cfg_inj_width;
      end else begin
        if (done) active_reg <= 1'b0;
        if (active_reg && (bx_phase == `LROC_PHASE_LAST)) crossing_reg <= crossing_reg + ONE;
        if (start) started_reg <= 1'b1;
        if (release_now) released_reg <= 1'b1;
      end

      // pulse width in clk_per cycles
      if (start) begin
        pulse_reg      <= (width_reg != {WIDTH_W{1'b0}});
        pulse_left_reg <= width_reg;
      end else if (pulse_reg) begin
        pulse_reg      <= (pulse_left_reg > {{(WIDTH_W - 1) {1'b0}}, 1'b1});
        pulse_left_reg <= pulse_left_reg - {{(WIDTH_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign inj_pulse = pulse_reg;
  assign inj_trig  = trig_reg;

endmodule
